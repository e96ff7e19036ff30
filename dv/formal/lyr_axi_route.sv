// =============================================================================
// lyr_axi_route.sv : AXI master read routing and fairness checks
// =============================================================================

module lyr_axi_route
  import lyr_pkg::*;
#(
    parameter int SEQ_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                dma_new,
    input logic [         4:0] dma_new_id,
    input logic                wqe_new,
    input logic [         4:0] wqe_new_id,
    input logic [         3:0] new_len,
    input logic                arready,
    input logic                r_new,
    input logic [AXI_ID_W-1:0] r_new_id,
    input logic [         7:0] r_new_data,
    input logic                r_new_last,
    input logic                dma_ready,
    input logic                wqe_ready,
    input logic [   SEQ_W-1:0] pick
);

  // ===========================================================================
  // Clients and host memory
  // ===========================================================================

  // Payload reads use IDs below 32 and WQE fetches the IDs above. Every valid
  // is held with its data until accepted, as AXI requires of both sides.
  logic    dma_ar_valid;
  axi_ar_t dma_ar;
  axi_ar_t dma_ar_new;
  logic    dma_ar_ready;
  logic    wqe_ar_valid;
  axi_ar_t wqe_ar;
  axi_ar_t wqe_ar_new;
  logic    wqe_ar_ready;
  logic    rvalid;
  axi_r_t  r_beat;
  axi_r_t  r_beat_new;
  logic    rready;

  always_comb begin
    dma_ar_new      = '0;
    dma_ar_new.id   = AXI_ID_W'(dma_new_id);
    dma_ar_new.len  = 8'(new_len);
    wqe_ar_new      = '0;
    wqe_ar_new.id   = AXI_ID_WQE_BASE | AXI_ID_W'(wqe_new_id);
    wqe_ar_new.len  = {4'd0, ~new_len};
    r_beat_new.id   = r_new_id;
    r_beat_new.data = {(DATA_W / 8) {r_new_data}};
    r_beat_new.resp = r_new_data[1:0];
    r_beat_new.last = r_new_last;
  end

  lyr_formal_hold #(
      .T(axi_ar_t)
  ) u_dma_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(dma_new),
      .new_data (dma_ar_new),
      .valid    (dma_ar_valid),
      .data     (dma_ar),
      .ready    (dma_ar_ready)
  );

  lyr_formal_hold #(
      .T(axi_ar_t)
  ) u_wqe_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(wqe_new),
      .new_data (wqe_ar_new),
      .valid    (wqe_ar_valid),
      .data     (wqe_ar),
      .ready    (wqe_ar_ready)
  );

  lyr_formal_hold #(
      .T(axi_r_t)
  ) u_r_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(r_new),
      .new_data (r_beat_new),
      .valid    (rvalid),
      .data     (r_beat),
      .ready    (rready)
  );

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                  active;
  logic                  dma_r_valid;
  axi_r_t                dma_r;
  logic                  wqe_r_valid;
  axi_r_t                wqe_r;
  logic                  cw_aw_ready;
  logic                  cw_w_ready;
  logic                  cw_b_valid;
  logic [           1:0] cw_b_resp;
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [    ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [AXI_USER_W-1:0] m_axi_awuser;
  logic                  m_axi_awvalid;
  logic [    DATA_W-1:0] m_axi_wdata;
  logic [    KEEP_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [    ADDR_W-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic [AXI_USER_W-1:0] m_axi_aruser;
  logic                  m_axi_arvalid;

  lyr_axi_master u_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .dma_ar_valid (dma_ar_valid),
      .dma_ar       (dma_ar),
      .dma_ar_ready (dma_ar_ready),
      .dma_r_valid  (dma_r_valid),
      .dma_r        (dma_r),
      .dma_r_ready  (dma_ready),
      .wqe_ar_valid (wqe_ar_valid),
      .wqe_ar       (wqe_ar),
      .wqe_ar_ready (wqe_ar_ready),
      .wqe_r_valid  (wqe_r_valid),
      .wqe_r        (wqe_r),
      .wqe_r_ready  (wqe_ready),
      .cw_aw_valid  (1'b0),
      .cw_aw        ('0),
      .cw_aw_ready  (cw_aw_ready),
      .cw_w_valid   (1'b0),
      .cw_w         ('0),
      .cw_w_ready   (cw_w_ready),
      .cw_b_valid   (cw_b_valid),
      .cw_b_resp    (cw_b_resp),
      .cw_b_ready   (1'b1),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    (AXI_ID_CMPL),
      .m_axi_bresp  (2'b00),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_aruser (m_axi_aruser),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (r_beat.id),
      .m_axi_rdata  (r_beat.data),
      .m_axi_rresp  (r_beat.resp),
      .m_axi_rlast  (r_beat.last),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  // ===========================================================================
  // Scoreboards by sequence number
  // ===========================================================================

  // Requests are numbered as a client hands them over and again as they leave
  // on AR. Beats are numbered as they arrive and again as either client takes
  // one, so the watched beat must reach the client its ID names, unchanged.
  logic               ar_in;
  logic               ar_out;
  logic               r_in;
  logic               r_out;
  axi_ar_t            ar_taken;
  axi_r_t             r_taken;
  logic               r_to_wqe;
  logic [  SEQ_W-1:0] ar_in_count;
  logic [  SEQ_W-1:0] ar_out_count;
  logic [  SEQ_W-1:0] r_in_count;
  logic [  SEQ_W-1:0] r_out_count;
  logic               armed;
  logic [  SEQ_W-1:0] watch;
  logic [  SEQ_W-1:0] watch_now;
  logic               ar_seen;
  logic               ar_done;
  axi_ar_t            ar_watched;
  logic               r_seen;
  logic               r_done;
  axi_r_t             r_watched;

  assign ar_in     = (dma_ar_valid && dma_ar_ready) || (wqe_ar_valid && wqe_ar_ready);
  assign ar_taken  = (wqe_ar_valid && wqe_ar_ready) ? wqe_ar : dma_ar;
  assign ar_out    = m_axi_arvalid && arready;
  assign r_in      = rvalid && rready;
  assign r_to_wqe  = wqe_r_valid && wqe_ready;
  assign r_out     = (dma_r_valid && dma_ready) || r_to_wqe;
  assign r_taken   = r_to_wqe ? wqe_r : dma_r;

  lyr_formal_watch #(
      .SEQ_W(SEQ_W)
  ) u_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (pick),
      .armed    (armed),
      .watch    (watch),
      .watch_now(watch_now)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_in_count  <= '0;
      ar_out_count <= '0;
      r_in_count   <= '0;
      r_out_count  <= '0;
      ar_seen      <= 1'b0;
      ar_done      <= 1'b0;
      ar_watched   <= '0;
      r_seen       <= 1'b0;
      r_done       <= 1'b0;
      r_watched    <= '0;
    end else begin
      if (ar_in) ar_in_count <= ar_in_count + 1'b1;
      if (ar_out) ar_out_count <= ar_out_count + 1'b1;
      if (r_in) r_in_count <= r_in_count + 1'b1;
      if (r_out) r_out_count <= r_out_count + 1'b1;
      if (ar_in && ar_in_count == watch_now && !ar_seen) begin
        ar_seen    <= 1'b1;
        ar_watched <= ar_taken;
      end
      if (ar_seen && ar_out && ar_out_count == watch) ar_done <= 1'b1;
      if (r_in && r_in_count == watch_now && !r_seen) begin
        r_seen    <= 1'b1;
        r_watched <= r_beat;
      end
      if (r_seen && r_out && r_out_count == watch) r_done <= 1'b1;
    end
  end

  // Waits are counted while the host takes requests. The AR buffer's ready is
  // registered, so a client can lose one cycle to it and one to the other
  // client.
  logic [1:0] dma_wait;
  logic [1:0] wqe_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_wait <= '0;
      wqe_wait <= '0;
    end else begin
      dma_wait <= (dma_ar_valid && !dma_ar_ready && arready && dma_wait != '1) ? dma_wait + 1'b1 : '0;
      wqe_wait <= (wqe_ar_valid && !wqe_ar_ready && arready && wqe_wait != '1) ? wqe_wait + 1'b1 : '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  localparam int DEPTH = 2;

  logic [SEQ_W-1:0] ar_inside;
  logic [SEQ_W-1:0] r_inside;
  logic             ar_order_ok;
  logic             r_route_ok;
  logic             bound_ok;
  logic             invent_ok;
  logic             fair_ok;

  assign ar_inside   = ar_in_count - ar_out_count;
  assign r_inside    = r_in_count - r_out_count;

  assign ar_order_ok = !(ar_seen && !ar_done && ar_out && ar_out_count == watch) ||
      (m_axi_arid == ar_watched.id && m_axi_arlen == ar_watched.len && m_axi_araddr == ar_watched.addr &&
       m_axi_aruser == ar_watched.user);
  assign r_route_ok  = !(r_seen && !r_done && r_out && r_out_count == watch) ||
      (r_to_wqe == (r_watched.id >= AXI_ID_WQE_BASE) && r_taken == r_watched);
  assign bound_ok    = ar_inside <= SEQ_W'(DEPTH) && r_inside <= SEQ_W'(DEPTH);
  assign invent_ok   = !(ar_out && ar_inside == '0) && !(r_out && r_inside == '0) &&
      !(dma_r_valid && wqe_r_valid);
  assign fair_ok     = dma_wait <= 2'd2 && wqe_wait <= 2'd2;

  // ===========================================================================
  // Proof lemmas
  // ===========================================================================

  // The induction needs the counts tied to the two buffers, and the watched
  // transfer tied to the entry that its sequence number names.
  logic track_ok;

  function automatic logic inside_ok(input logic seen, input logic done, input logic [SEQ_W-1:0] in_count,
                                     input logic [SEQ_W-1:0] out_count, input logic main_valid,
                                     input logic skid_valid);
    return SEQ_W'(in_count - out_count) == SEQ_W'(main_valid) + SEQ_W'(skid_valid) &&
        (seen || (in_count <= watch && out_count <= in_count)) && (!done || seen) &&
        (!seen || done || SEQ_W'(watch - out_count) < SEQ_W'(in_count - out_count));
  endfunction

  assign track_ok = (armed || (ar_in_count == '0 && r_in_count == '0 && !ar_seen && !r_seen)) &&
      inside_ok(ar_seen, ar_done, ar_in_count, ar_out_count, u_master.u_ar_skid.main_valid,
                u_master.u_ar_skid.skid_valid) &&
      inside_ok(r_seen, r_done, r_in_count, r_out_count, u_master.u_r_skid.main_valid,
                u_master.u_r_skid.skid_valid) &&
      (!ar_seen || ar_done || watch != ar_out_count || u_master.u_ar_skid.main_data == ar_watched) &&
      (!ar_seen || ar_done || watch != ar_out_count + 1'b1 || u_master.u_ar_skid.skid_data == ar_watched) &&
      (!r_seen || r_done || watch != r_out_count || u_master.u_r_skid.main_data == r_watched) &&
      (!r_seen || r_done || watch != r_out_count + 1'b1 || u_master.u_r_skid.skid_data == r_watched) &&
      (!dma_ar_valid || dma_ar.id < AXI_ID_WQE_BASE) && (!wqe_ar_valid || wqe_ar.id >= AXI_ID_WQE_BASE) &&
      (!u_master.u_ar_skid.skid_valid || u_master.u_ar_skid.main_valid) &&
      (!u_master.u_r_skid.skid_valid || u_master.u_r_skid.main_valid);

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (ar_order_ok);
      assert (r_route_ok);
      assert (bound_ok);
      assert (invent_ok);
      assert (fair_ok);
      assert (track_ok);
    end
  end
`else
  a_ar_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_order_ok)
  else $error("lyr_axi_route: request %0d left on AR changed or out of order", watch);
  a_r_route :
  assert property (@(posedge clk) disable iff (!rst_n) r_route_ok)
  else $error("lyr_axi_route: beat %0d with ID %0d reached the wrong client or changed", watch, r_watched.id);
  a_route_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok)
  else $error("lyr_axi_route: more transfers inside than the buffers hold");
  a_route_invented :
  assert property (@(posedge clk) disable iff (!rst_n) invent_ok)
  else $error("lyr_axi_route: transfer left that never entered, or went to both clients");
  a_ar_fair :
  assert property (@(posedge clk) disable iff (!rst_n) fair_ok)
  else $error("lyr_axi_route: a read client waited three cycles while AR was ready");
  a_route_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("lyr_axi_route: transfer %0d is not where its number puts it", watch);
`endif

endmodule
