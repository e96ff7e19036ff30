// =============================================================================
// lyr_seg_prep.sv : start position of each packet in its SGE list
// =============================================================================

module lyr_seg_prep
  import lyr_pkg::*;
  import lyr_seg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // packets from Decide
    input  logic                         wd_valid,
    input  walk_desc_t                   wd,
    output logic                         wd_ready,
    input  logic       [SEG_ENTRIES-1:0] data_ready,

    // staging RAM read port, the walk goes first
    input  logic                   port_busy,
    output logic                   re,
    output logic [SEG_WRAM_AW-1:0] raddr,
    input  logic [     DATA_W-1:0] rdata,

    // start records to the walk
    output logic        st_valid,
    output walk_start_t st,
    input  logic        st_ready
);

  // A packet that starts inside an SGE adds its offset in two halves, the low half as the SGE
  // is read and the high half from registers in the next cycle. Whether the offset reaches past
  // the SGE is read from the registered difference a cycle later still, so no adder steers the
  // scan.
  typedef enum logic [1:0] {
    PH_SCAN,
    PH_HIGH,
    PH_ADDR
  } phase_e;

  localparam int HALF_W = LEN_W / 2;

  // ===========================================================================
  // Packet in preparation
  // ===========================================================================

  logic                        p_valid;
  walk_desc_t                  p_desc;
  phase_e                      p_phase;
  logic                        p_fresh;
  logic                        p_need_read;
  logic       [    DATA_W-1:0] p_beat;
  logic       [           3:0] p_sge;
  logic       [     LEN_W-1:0] p_ofs;
  sge_pos_t                    p_pos;
  logic       [       LEN_W:0] p_addr_lo;
  logic       [          31:0] p_addr_hi;
  logic       [          31:0] p_addr_hi_inc;
  logic       [       LEN_W:0] p_diff;
  sge_t                        p_raw;
  logic       [      HALF_W:0] p_addr_low;
  logic       [      HALF_W:0] p_diff_low;
  logic       [      HALF_W:0] p_left_low;
  logic       [      HALF_W:0] addr_high;
  logic       [      HALF_W:0] diff_high;
  logic       [    HALF_W-1:0] left_high;

  logic       [    DATA_W-1:0] beat_now;
  sge_t                        raw;
  logic                        open;
  logic                        skip;
  logic                        scanning;
  logic                        high;
  logic                        out_now;
  logic                        p_leave;
  logic                        p_read;

  logic                        needs_beat;
  logic       [SEG_BEAT_W-1:0] first_beat;
  logic                        take;

  assign beat_now = p_fresh ? rdata : p_beat;
  assign raw = sge_t'(p_sge[0] ? beat_now[DATA_W-1:DATA_W/2] : beat_now[DATA_W/2-1:0]);

  // The low halves are summed for the RAM beat and the held beat alike and picked after, because
  // p_fresh selects a whole beat and would otherwise sit in front of the carry chains.
  sge_t            raw_src     [2];
  logic [HALF_W:0] addr_low_src[2];
  logic [HALF_W:0] diff_low_src[2];
  logic [HALF_W:0] left_low_src[2];

  assign raw_src[0] = sge_t'(p_sge[0] ? p_beat[DATA_W-1:DATA_W/2] : p_beat[DATA_W/2-1:0]);
  assign raw_src[1] = sge_t'(p_sge[0] ? rdata[DATA_W-1:DATA_W/2] : rdata[DATA_W/2-1:0]);

  for (genvar k = 0; k < 2; k++) begin : g_low_sums
    assign addr_low_src[k] = {1'b0, raw_src[k].addr[HALF_W-1:0]} + {1'b0, p_ofs[HALF_W-1:0]};
    assign diff_low_src[k] = {1'b0, p_ofs[HALF_W-1:0]} - {1'b0, raw_src[k].length[HALF_W-1:0]};
    assign left_low_src[k] = {1'b0, raw_src[k].length[HALF_W-1:0]} - {1'b0, p_ofs[HALF_W-1:0]};
  end

  assign open = p_sge >= p_desc.last_sge;
  assign scanning = p_valid && (p_desc.mode == WM_SGL) && (p_phase == PH_SCAN) && !p_need_read;
  assign high = p_valid && (p_desc.mode == WM_SGL) && (p_phase == PH_HIGH);

  // the offset reaches past this SGE, which only a rewound send state leaves
  assign skip     = p_valid && (p_desc.mode == WM_SGL) && (p_phase == PH_ADDR) && !p_diff[LEN_W]
      && !p_pos.open;

  // ===========================================================================
  // Output
  // ===========================================================================

  always_comb begin
    out_now = 1'b0;
    if (p_valid && !p_need_read) begin
      if (p_desc.mode != WM_SGL) out_now = 1'b1;
      else if (p_phase == PH_ADDR) out_now = !skip;
      else if (p_phase == PH_SCAN) out_now = p_ofs == '0;
    end
  end

  always_comb begin
    st      = '0;
    st.desc = p_desc;
    st.beat = beat_now;
    unique case (p_desc.mode)
      WM_CONTIG: begin
        st.pos.addr = p_desc.addr;
        st.pos.lkey = p_desc.lkey;
        st.pos.open = 1'b1;
      end
      WM_SGL: begin
        if (p_phase == PH_ADDR) begin
          st.pos      = p_pos;
          st.pos.addr = {p_addr_lo[LEN_W] ? p_addr_hi_inc : p_addr_hi, p_addr_lo[LEN_W-1:0]};
        end else begin
          st.pos.addr   = raw.addr;
          st.pos.left   = raw.length;
          st.pos.length = raw.length;
          st.pos.lkey   = raw.lkey;
          st.pos.index  = p_sge;
          st.pos.open   = open;
        end
      end
      default: ;
    endcase
  end

  assign p_leave = out_now && st_ready;
  assign st_valid = p_leave;

  // ===========================================================================
  // Intake and RAM reads
  // ===========================================================================

  assign needs_beat = (wd.mode == WM_SGL) || (wd.mode == WM_INLINE);
  assign first_beat = (wd.mode == WM_SGL) ? SEG_BEAT_W'(wd.sge_idx[3:1]) + 1'b1 : SEG_BEAT_W'(1);

  // A packet of a grant holds its entry until every beat is in, even with no payload.
  assign take = wd_valid && (!p_valid || p_leave) && (!wd.frees_entry || data_ready[wd.entry])
      && (!needs_beat || !port_busy);
  assign wd_ready = take;

  assign p_read = p_valid && p_need_read && !port_busy;

  always_comb begin
    re    = 1'b0;
    raddr = '0;
    if (p_read) begin
      re    = 1'b1;
      raddr = {p_desc.entry, SEG_BEAT_W'(p_sge[3:1]) + 1'b1};
    end else if (take && needs_beat) begin
      re    = 1'b1;
      raddr = {wd.entry, first_beat};
    end
  end

  // ===========================================================================
  // Scan
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid     <= 1'b0;
      p_phase     <= PH_SCAN;
      p_fresh     <= 1'b0;
      p_need_read <= 1'b0;
      p_sge       <= '0;
      p_ofs       <= '0;
    end else begin
      p_fresh <= 1'b0;

      if (take) begin
        p_valid     <= 1'b1;
        p_phase     <= PH_SCAN;
        p_fresh     <= needs_beat;
        p_need_read <= 1'b0;
        p_sge       <= wd.sge_idx;
        p_ofs       <= wd.sge_ofs;
      end else if (p_leave) begin
        p_valid <= 1'b0;
      end else if (p_read) begin
        p_need_read <= 1'b0;
        p_fresh     <= 1'b1;
      end else if (skip) begin
        // next SGE sits in the other half, or in the next beat
        p_phase     <= PH_SCAN;
        p_ofs       <= p_diff[LEN_W-1:0];
        p_sge       <= p_sge + 1'b1;
        p_need_read <= p_sge[0];
      end else if (scanning && (p_ofs != '0)) begin
        p_phase <= PH_HIGH;
      end else if (high) begin
        p_phase <= PH_ADDR;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) p_desc <= wd;
    if (p_fresh) p_beat <= rdata;
    if (scanning) begin
      p_raw       <= raw;
      p_addr_low  <= addr_low_src[p_fresh];
      p_diff_low  <= diff_low_src[p_fresh];
      p_left_low  <= left_low_src[p_fresh];
      p_pos.index <= p_sge;
      p_pos.open  <= open;
    end
    if (high) begin
      p_diff        <= {diff_high, p_diff_low[HALF_W-1:0]};
      p_pos.left    <= {left_high, p_left_low[HALF_W-1:0]};
      p_pos.length  <= p_raw.length;
      p_pos.lkey    <= p_raw.lkey;
      p_pos.addr    <= '0;
      p_addr_lo     <= {addr_high, p_addr_low[HALF_W-1:0]};
      p_addr_hi     <= p_raw.addr[63:32];
      p_addr_hi_inc <= p_raw.addr[63:32] + 1'b1;
    end
  end

  // high halves, with the carry or borrow of the low halves
  assign addr_high = {1'b0, p_raw.addr[LEN_W-1:HALF_W]} + {1'b0, p_ofs[LEN_W-1:HALF_W]}
      + (HALF_W + 1)'(p_addr_low[HALF_W]);
  assign diff_high = {1'b0, p_ofs[LEN_W-1:HALF_W]} - {1'b0, p_raw.length[LEN_W-1:HALF_W]}
      - (HALF_W + 1)'(p_diff_low[HALF_W]);
  assign left_high = p_raw.length[LEN_W-1:HALF_W] - p_ofs[LEN_W-1:HALF_W]
      - HALF_W'(p_left_low[HALF_W]);

  assign busy = p_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(p_read && take && needs_beat))
  else $error("lyr_seg_prep: two reads in one cycle");
  a_read_not_walk :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> !port_busy)
  else $error("lyr_seg_prep: read while the walk owns the port");
  a_offset_sums :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid && (p_phase == PH_ADDR) |->
      p_diff == {1'b0, p_ofs} - {1'b0, p_pos.length}
      && p_pos.left == p_pos.length - p_ofs
      && {p_addr_lo[LEN_W] ? p_addr_hi_inc : p_addr_hi, p_addr_lo[LEN_W-1:0]}
      == p_raw.addr + 64'(p_ofs))
  else $error("lyr_seg_prep: offset sums differ from the SGE");
  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) st_valid |-> st_ready)
  else $error("lyr_seg_prep: start record pushed with no room");
`endif

endmodule
