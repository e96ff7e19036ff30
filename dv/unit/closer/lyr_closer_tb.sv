// =============================================================================
// lyr_closer_tb.sv : closer and CRC-32 side by side, flat ports
// =============================================================================

module lyr_closer_tb
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // closer
    output logic                 active,
    input  logic                 hb_valid,
    input  logic [   DATA_W-1:0] hb_data,
    input  logic [   KEEP_W-1:0] hb_keep,
    input  logic                 hb_last,
    input  logic [          6:0] hb_hdr_len,
    input  logic [PAY_OFS_W-1:0] hb_pay_len,
    input  logic [          1:0] hb_pad,
    input  logic [          7:0] hb_bubbles,
    output logic                 hb_ready,
    input  logic                 pay_valid,
    input  logic [   DATA_W-1:0] pay_data,
    input  logic [   KEEP_W-1:0] pay_keep,
    input  logic                 pay_last,
    input  logic                 pay_drop,
    output logic                 pay_ready,
    output logic [   DATA_W-1:0] tx_tdata,
    output logic [   KEEP_W-1:0] tx_tkeep,
    output logic                 tx_tlast,
    output logic                 tx_tvalid,
    input  logic                 tx_tready,
    output logic                 ev_frame,
    output logic [FRAME_BYTES_W-1:0] ev_frame_bytes,

    // CRC alone
    output logic              crc_busy,
    input  logic              crc_in_valid,
    input  logic              crc_in_sof,
    input  logic              crc_in_eof,
    input  logic [KEEP_W-1:0] crc_in_keep,
    input  logic [DATA_W-1:0] crc_in_data,
    output logic              crc_out_valid,
    output logic [      31:0] crc_out
);

  hdr_beat_t hb;
  pay_beat_t pay;

  always_comb begin
    hb         = '0;
    hb.data    = hb_data;
    hb.keep    = hb_keep;
    hb.last    = hb_last;
    hb.hdr_len = hb_hdr_len;
    hb.pay_len = hb_pay_len;
    hb.pad     = hb_pad;
    hb.bubbles = hb_bubbles;

    pay        = '0;
    pay.data   = pay_data;
    pay.keep   = pay_keep;
    pay.last   = pay_last;
    pay.drop   = pay_drop;
  end

  lyr_icrc_closer u_closer (
      .clk      (clk),
      .rst_n    (rst_n),
      .active   (active),
      .hb_valid (hb_valid),
      .hb       (hb),
      .hb_ready (hb_ready),
      .pay_valid(pay_valid),
      .pay      (pay),
      .pay_ready(pay_ready),
      .tx_tdata (tx_tdata),
      .tx_tkeep (tx_tkeep),
      .tx_tlast (tx_tlast),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .ev_frame (ev_frame),
      .ev_frame_bytes(ev_frame_bytes)
  );

  lyr_crc32_d256 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .busy     (crc_busy),
      .in_valid (crc_in_valid),
      .in_sof   (crc_in_sof),
      .in_eof   (crc_in_eof),
      .in_keep  (crc_in_keep),
      .in_data  (crc_in_data),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

endmodule
