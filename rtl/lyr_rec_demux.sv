// =============================================================================
// lyr_rec_demux.sv : record input split by type
// =============================================================================

module lyr_rec_demux
  import lyr_pkg::*;
#(
    parameter type ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type build_cmd_t = lyr_pkg::build_cmd_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input  logic [REC_W-1:0] rec_tdata,
    input  logic             rec_tvalid,
    output logic             rec_tready,

    output logic             ack_valid,
    output ack_rec_t         ack,
    input  logic             ack_ready,
    output logic             build_valid,
    output build_cmd_t       build,
    input  logic             build_ready,
    input  logic       [6:0] rsp_free,

    output logic ev_rec_drop
);

  // fields that some record type uses
  typedef struct packed {
    logic [7:0]       rtype;
    logic [7:0]       syndrome;
    logic [QPN_W-1:0] qpn;
    logic [PSN_W-1:0] psn;
    logic [MSN_W-1:0] msn;
    logic [7:0]       bth_opcode;
    logic [63:0]      addr;
    logic [LEN_W-1:0] length;
    logic [31:0]      lkey;
  } rec_fields_t;

  // ===========================================================================
  // Input register
  // ===========================================================================

  rec_t        rec_in;
  rec_fields_t fields_in;
  logic        rec_in_unused;
  logic        held_valid;
  rec_fields_t held;
  logic        held_ready;

  assign rec_in               = rec_t'(rec_tdata);
  assign fields_in.rtype      = rec_in.rtype;
  assign fields_in.syndrome   = rec_in.syndrome;
  assign fields_in.qpn        = rec_in.qpn[QPN_W-1:0];
  assign fields_in.psn        = rec_in.psn;
  assign fields_in.msn        = rec_in.msn;
  assign fields_in.bth_opcode = rec_in.bth_opcode;
  assign fields_in.addr       = rec_in.addr;
  assign fields_in.length     = rec_in.length;
  assign fields_in.lkey       = rec_in.lkey;

  // reserved bytes and the QP number above bit 9 are ignored
  assign rec_in_unused        = ^{rec_in.rsvd0, rec_in.rsvd1, rec_in.rsvd_p, rec_in.qpn[15:QPN_W]};

  // ===========================================================================
  // Response queue room
  // ===========================================================================

  // A build command is taken only while the response queue has room for it and
  // for every command already held here. The room flag is computed a cycle
  // early from the queue's free count less the command written to it, which
  // can only understate the room because a queue read adds to it.
  localparam int HELD_W = 2;

  logic              in_is_build;
  logic              in_allowed;
  logic              skid_ready;
  logic              in_fire;
  logic              in_build;
  logic              build_fire;
  logic [HELD_W-1:0] held_builds;
  logic [HELD_W-1:0] held_kept;
  logic [HELD_W-1:0] held_taken;
  logic              room;
  logic              room_kept;
  logic              room_taken;

  assign in_is_build = (fields_in.rtype == REC_BUILD_ACK) || (fields_in.rtype == REC_BUILD_RD);
  assign in_fire     = rec_tvalid && rec_tready;
  assign in_build    = in_fire && in_is_build;
  assign build_fire  = build_valid && build_ready;

  // Both outcomes are prepared from internal state, so the record type selects
  // between them at the end of the input path.
  assign held_kept   = held_builds - HELD_W'(build_fire);
  assign held_taken  = held_kept + 1'b1;
  assign room_kept   = {1'b0, rsp_free} > ({1'b0, 7'(build_fire)} + 8'(held_kept));
  assign room_taken  = {1'b0, rsp_free} > ({1'b0, 7'(build_fire)} + 8'(held_taken));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_builds <= '0;
      room        <= 1'b0;
    end else begin
      held_builds <= in_build ? held_taken : held_kept;
      room        <= in_build ? room_taken : room_kept;
    end
  end

  // ===========================================================================
  // Ready
  // ===========================================================================

  // Ready is driven from registers alone. A record that is refused is offered
  // again in the next cycle with the same tdata, so its type is registered here
  // and lets a refused record that is not a build command pass without room.
  logic offer_refused;
  logic offer_build;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_refused <= 1'b0;
      offer_build   <= 1'b0;
    end else begin
      offer_refused <= rec_tvalid && !rec_tready;
      offer_build   <= in_is_build;
    end
  end

  assign in_allowed = room || (offer_refused && !offer_build);
  assign rec_tready = skid_ready && in_allowed;

  lyr_skid #(
      .T(rec_fields_t)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_tvalid && in_allowed),
      .in_data  (fields_in),
      .in_ready (skid_ready),
      .out_valid(held_valid),
      .out_data (held),
      .out_ready(held_ready)
  );

  // ===========================================================================
  // Split by type
  // ===========================================================================

  logic is_ack;
  logic is_build;

  assign is_ack      = (held.rtype == REC_ACK) || (held.rtype == REC_READ_RSP);
  assign is_build    = (held.rtype == REC_BUILD_ACK) || (held.rtype == REC_BUILD_RD);

  assign ack_valid   = held_valid & is_ack;
  assign build_valid = held_valid & is_build;
  assign ev_rec_drop = held_valid & ~is_ack & ~is_build;

  always_comb begin
    if (is_ack) held_ready = ack_ready;
    else if (is_build) held_ready = build_ready;
    else held_ready = 1'b1;
  end

  // channel fields
  always_comb begin
    ack            = '0;
    ack.is_rd_rsp  = (held.rtype == REC_READ_RSP);
    ack.qpn        = held.qpn;
    ack.psn        = held.psn;
    ack.syndrome   = held.syndrome;
    ack.bth_opcode = held.bth_opcode;
  end

  always_comb begin
    build          = '0;
    build.is_read  = (held.rtype == REC_BUILD_RD);
    build.qpn      = held.qpn;
    build.psn      = held.psn;
    build.msn      = held.msn;
    build.syndrome = held.syndrome;
    build.addr     = held.addr;
    build.length   = held.length;
    build.lkey     = held.lkey;
  end

  assign active = held_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one target per record
  a_one_target :
  assert property (!(ack_valid && build_valid))
  else $error("lyr_rec_demux: record sent to both queues");
  a_drop_one_cycle :
  assert property (ev_rec_drop |-> held_ready)
  else $error("lyr_rec_demux: dropped record not consumed at once");

  // output handshakes
  a_ack_held :
  assert property (ack_valid && !ack_ready |=> ack_valid)
  else $error("lyr_rec_demux: ACK record dropped while waiting");
  a_ack_stable :
  assert property (ack_valid && !ack_ready |=> $stable(ack))
  else $error("lyr_rec_demux: ACK record changed while waiting");
  a_build_held :
  assert property (build_valid && !build_ready |=> build_valid)
  else $error("lyr_rec_demux: build command dropped while waiting");
  a_build_room :
  assert property (rsp_free >= 7'(held_builds))
  else $error("lyr_rec_demux: more build commands held than the response queue takes");
  a_held_builds :
  assert property (held_builds <= 2'd2)
  else $error("lyr_rec_demux: more build commands held than the buffer takes");
  a_build_stable :
  assert property (build_valid && !build_ready |=> $stable(build))
  else $error("lyr_rec_demux: build command changed while waiting");

  // input handshake, which the registered type relies on
  a_offer_held :
  assert property (rec_tvalid && !rec_tready |=> rec_tvalid && $stable(rec_tdata))
  else $error("lyr_rec_demux: record withdrawn or changed while refused");
  a_build_needs_room :
  assert property (in_build |-> room)
  else $error("lyr_rec_demux: build command taken without room");
`endif

endmodule
