// =============================================================================
// lyr_hdr_builder.sv : Ethernet, IPv4, UDP and IB transport headers
// =============================================================================

module lyr_hdr_builder
  import lyr_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The configuration holds nothing that the headers depend on.
    parameter lyr_cfg_t CFG        = LYR_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type      hdr_desc_t = lyr_pkg::hdr_desc_t,
    parameter type      hdr_beat_t = lyr_pkg::hdr_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // verilator lint_off UNUSEDSIGNAL
    // Only the source MAC and TTL of the global settings are used here.
    input glb_cfg_t glb_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      desc_valid,
    input  hdr_desc_t desc,
    output logic      desc_ready,

    output logic      hb_valid,
    output hdr_beat_t hb,
    input  logic      hb_ready
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int HDR_BEATS = 3;
  localparam int HDR_BYTES = HDR_LEN_RETH;
  localparam int HDR_W = 8 * HDR_BYTES;
  localparam int SUM_W = 18;

  // IPv4, UDP and BTH bytes before the payload, and the ICRC after it
  localparam int IP_FIXED_BYTES = 20 + 8 + 12 + 4;
  localparam int IP_TO_UDP_BYTES = 20;
  localparam int AETH_BYTES = HDR_LEN_AETH - HDR_LEN_BTH;
  localparam int RETH_BYTES = HDR_LEN_RETH - HDR_LEN_BTH;

  localparam logic [7:0] IP_VERSION_IHL = 8'h45;
  localparam logic [15:0] IP_FLAGS_DF = 16'h4000;
  localparam logic [7:0] BTH_MIGREQ = 8'h40;

  localparam logic [KEEP_W-1:0] KEEP_BTH_TAIL = KEEP_W'((64'd1 << (HDR_LEN_BTH - KEEP_W)) - 1);
  localparam logic [KEEP_W-1:0] KEEP_AETH_TAIL = KEEP_W'((64'd1 << (HDR_LEN_AETH - KEEP_W)) - 1);
  localparam logic [KEEP_W-1:0] KEEP_RETH_TAIL = KEEP_W'((64'd1 << (HDR_LEN_RETH - 2 * KEEP_W)) - 1);

  // header in wire order, first byte in the top bits
  typedef struct packed {
    logic [47:0]       dst_mac;
    logic [47:0]       src_mac;
    logic [15:0]       ethertype;
    logic [7:0]        version_ihl;
    logic [7:0]        tos;
    logic [15:0]       total_len;
    logic [15:0]       ident;
    logic [15:0]       flags_frag;
    logic [7:0]        ttl;
    logic [7:0]        protocol;
    logic [15:0]       ip_csum;
    logic [31:0]       src_ip;
    logic [31:0]       dst_ip;
    logic [15:0]       udp_sport;
    logic [15:0]       udp_dport;
    logic [15:0]       udp_len;
    logic [15:0]       udp_csum;
    logic [7:0]        opcode;
    logic [7:0]        bth_flags;
    logic [15:0]       pkey;
    logic [7:0]        bth_rsvd;
    logic [DQPN_W-1:0] dest_qpn;
    logic [7:0]        ackreq;
    logic [PSN_W-1:0]  psn;
    logic [127:0]      ext;
  } wire_hdr_t;

  // ===========================================================================
  // Input buffer
  // ===========================================================================

  logic      in_valid;
  hdr_desc_t in_desc;
  logic      in_ready;

  lyr_skid #(
      .T(hdr_desc_t)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid),
      .in_data  (desc),
      .in_ready (desc_ready),
      .out_valid(in_valid),
      .out_data (in_desc),
      .out_ready(in_ready)
  );

  // ===========================================================================
  // Stage 1: lengths and checksum sum
  // ===========================================================================

  logic [      5:0] head_bytes;
  logic [     15:0] total_len;
  logic [     15:0] udp_len;
  logic [     15:0] sum_part;
  logic [     15:0] sum_fixed;
  logic [     15:0] sum_payload;
  logic [SUM_W-1:0] sum_carry;
  logic [SUM_W-1:0] sum_save;

  // Bytes besides the payload, up to 63, never overlap the TTL byte, so the
  // TTL, these bytes, the partial sum and the payload length make three
  // operands. One carry-save level leaves a single adder in the stage.
  always_comb begin
    head_bytes = 6'(IP_FIXED_BYTES) + 6'(in_desc.pad);
    if (in_desc.has_reth) head_bytes = head_bytes + 6'(RETH_BYTES);
    else if (in_desc.has_aeth) head_bytes = head_bytes + 6'(AETH_BYTES);

    total_len = 16'(in_desc.pay_len) + 16'(head_bytes);
    udp_len = 16'(in_desc.pay_len) + 16'(head_bytes - 6'(IP_TO_UDP_BYTES));

    sum_part = in_desc.ip_csum_part;
    sum_fixed = {glb_cfg.ttl, 2'b00, head_bytes};
    sum_payload = 16'(in_desc.pay_len);
    sum_save = {2'b00, sum_part ^ sum_fixed ^ sum_payload};
    sum_carry = {
      1'b0, (sum_part & sum_fixed) | (sum_part & sum_payload) | (sum_fixed & sum_payload), 1'b0
    };
  end

  logic                  s1_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The QP number and the partial sum are not needed past stage 1.
  hdr_desc_t             s1_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic      [      7:0] s1_ttl;
  logic      [     15:0] s1_total_len;
  logic      [     15:0] s1_udp_len;
  logic      [SUM_W-1:0] s1_sum;
  logic                  s1_advance;
  logic                  s1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_ready) s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_ready && in_valid) begin
      s1_desc      <= in_desc;
      s1_ttl       <= glb_cfg.ttl;
      s1_total_len <= total_len;
      s1_udp_len   <= udp_len;
      s1_sum       <= sum_save + sum_carry;
    end
  end

  assign in_ready = s1_ready;

  // ===========================================================================
  // Stage 2: checksum fold and header image
  // ===========================================================================

  // The end-around carry is added by choosing between the two sums, so the
  // fold costs one adder.
  logic [16:0] fold_plain;
  logic [15:0] fold_carry;
  logic [15:0] ip_csum;

  always_comb begin
    fold_plain = {1'b0, s1_sum[15:0]} + 17'(s1_sum[SUM_W-1:16]);
    fold_carry = s1_sum[15:0] + 16'(s1_sum[SUM_W-1:16]) + 16'd1;
    ip_csum    = ~(fold_plain[16] ? fold_carry : fold_plain[15:0]);
  end

  wire_hdr_t header;

  always_comb begin
    header = '0;

    header.dst_mac = s1_desc.dst_mac;
    header.src_mac = glb_cfg.src_mac;
    header.ethertype = ETHERTYPE_IPV4;

    header.version_ihl = IP_VERSION_IHL;
    header.tos = s1_desc.tos;
    header.total_len = s1_total_len;
    header.flags_frag = IP_FLAGS_DF;
    header.ttl = s1_ttl;
    header.protocol = IP_PROTO_UDP;
    header.ip_csum = ip_csum;
    header.src_ip = s1_desc.src_ip;
    header.dst_ip = s1_desc.dst_ip;

    header.udp_sport = s1_desc.udp_sport;
    header.udp_dport = ROCE_UDP_PORT;
    header.udp_len = s1_udp_len;

    header.opcode = s1_desc.opcode;
    header.bth_flags = {s1_desc.se, 1'b0, s1_desc.pad, 4'h0} | BTH_MIGREQ;
    header.pkey = s1_desc.pkey;
    header.dest_qpn = s1_desc.dest_qpn;
    header.ackreq = {s1_desc.ackreq, 7'h00};
    header.psn = s1_desc.psn;

    if (s1_desc.has_reth) header.ext = {s1_desc.reth_va, s1_desc.reth_rkey, s1_desc.reth_len};
    else if (s1_desc.has_aeth) header.ext = {s1_desc.aeth_syndrome, s1_desc.aeth_msn, 96'h0};
  end

  logic                        s2_valid;
  logic [HDR_BEATS*DATA_W-1:0] s2_bytes;
  logic [          KEEP_W-1:0] s2_tail_keep;
  logic [                 6:0] s2_hdr_len;
  logic                        s2_three_beats;
  logic [       PAY_OFS_W-1:0] s2_pay_len;
  logic [                 1:0] s2_pad;
  logic [                 7:0] s2_bubbles;
  logic [                 1:0] s2_beat;
  logic                        s2_done;

  // lane k of the image is wire byte k
  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_bytes <= '0;
      for (int index = 0; index < HDR_BYTES; index++) begin
        s2_bytes[8*index+:8] <= header[HDR_W-8-8*index+:8];
      end
      s2_pay_len <= s1_desc.pay_len;
      s2_pad     <= s1_desc.pad;
      s2_bubbles <= s1_desc.bubbles;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid       <= 1'b0;
      s2_beat        <= '0;
      s2_three_beats <= 1'b0;
      s2_tail_keep   <= '0;
      s2_hdr_len     <= '0;
    end else begin
      if (s1_advance) begin
        s2_valid       <= 1'b1;
        s2_beat        <= '0;
        s2_three_beats <= s1_desc.has_reth;
        if (s1_desc.has_reth) begin
          s2_tail_keep <= KEEP_RETH_TAIL;
          s2_hdr_len   <= 7'(HDR_LEN_RETH);
        end else if (s1_desc.has_aeth) begin
          s2_tail_keep <= KEEP_AETH_TAIL;
          s2_hdr_len   <= 7'(HDR_LEN_AETH);
        end else begin
          s2_tail_keep <= KEEP_BTH_TAIL;
          s2_hdr_len   <= 7'(HDR_LEN_BTH);
        end
      end else if (s2_done) begin
        s2_valid <= 1'b0;
      end else if (hb_valid && hb_ready) begin
        s2_beat <= s2_beat + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Beat output
  // ===========================================================================

  logic last_beat;

  assign last_beat = (s2_beat == 2'd2) || (s2_beat == 2'd1 && !s2_three_beats);
  assign s2_done = hb_valid & hb_ready & last_beat;
  assign s1_ready = !s1_valid || !s2_valid || s2_done;
  assign s1_advance = s1_valid & (!s2_valid | s2_done);

  always_comb begin
    hb = '0;
    case (s2_beat)
      2'd0:    hb.data = s2_bytes[0+:DATA_W];
      2'd1:    hb.data = s2_bytes[DATA_W+:DATA_W];
      default: hb.data = s2_bytes[2*DATA_W+:DATA_W];
    endcase
    hb.keep    = last_beat ? s2_tail_keep : '1;
    hb.last    = last_beat;
    hb.hdr_len = s2_hdr_len;
    hb.pay_len = s2_pay_len;
    hb.pad     = s2_pad;
    hb.bubbles = s2_bubbles;
  end

  assign hb_valid = s2_valid;
  assign active   = in_valid | s1_valid | s2_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ))
  else $error("lyr_hdr_builder: descriptor changed while waiting");

  a_one_extension :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !(desc.has_reth && desc.has_aeth))
  else $error("lyr_hdr_builder: RETH and AETH on one packet");

  a_pad_aligns :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> 2'(desc.pay_len[1:0] + desc.pad) == 2'd0)
  else $error("lyr_hdr_builder: pad does not close the payload to four bytes");

  a_hb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hb_valid && !hb_ready |=> hb_valid && $stable(
      hb
  ))
  else $error("lyr_hdr_builder: header beat changed while waiting");

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> s2_beat <= 2'd2)
  else $error("lyr_hdr_builder: beat counter out of range");
`endif

endmodule
