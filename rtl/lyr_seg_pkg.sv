// =============================================================================
// lyr_seg_pkg.sv : segmenter stage records
// =============================================================================

package lyr_seg_pkg;

  import lyr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int SEG_TOKENS = 8;
  localparam int SEG_CTX = 8;
  localparam int SEG_ENTRIES = 8;
  localparam int SEG_ENTRY_W = $clog2(SEG_ENTRIES);
  localparam int SEG_BEAT_W = 3;
  localparam int SEG_WRAM_DEPTH = SEG_ENTRIES << SEG_BEAT_W;
  localparam int SEG_WRAM_AW = SEG_ENTRY_W + SEG_BEAT_W;
  localparam int SEG_SIDE = 4;
  localparam int SEG_INL_DEPTH = 4;

  localparam int SGE_MAX = 14;
  localparam int INLINE_MAX = 224;
  localparam int READ_BYTES = 512;
  localparam int MIN_MTU = 256;
  localparam int ACKREQ_W = 12;

  // ===========================================================================
  // Front end to Decide
  // ===========================================================================

  typedef enum logic [1:0] {
    TK_PACKET   = 2'd0,
    TK_HOLD_ACK = 2'd1,
    TK_RESPONSE = 2'd2
  } token_kind_e;

  typedef struct packed {
    token_kind_e      kind;
    logic [QPN_W-1:0] qpn;
    logic             rsp_first;
    logic             rsp_wait;   // front end waits for the MTU of this command
    logic [LEN_W-1:0] rsp_ofs;
    logic [PSN_W-1:0] rsp_psn;
    build_cmd_t       cmd;
  } token_t;

  // header fields taken from the context word as they are
  typedef struct packed {
    logic [DQPN_W-1:0] dest_qpn;
    logic [15:0]       pkey;
    logic [47:0]       dst_mac;
    logic [31:0]       src_ip;
    logic [31:0]       dst_ip;
    logic [15:0]       udp_sport;
    logic [7:0]        tos;
    logic [15:0]       ip_csum_part;
  } hdr_static_t;

  typedef struct packed {
    send_state_t send;
    hdr_static_t hs;
    logic [2:0]  pmtu;
  } ctx_t;

  // head WQE fields, decoded when beat 0 arrives
  typedef struct packed {
    logic [1:0]        op;
    logic              inline_data;
    logic              solicited;
    logic [2:0]        slots;
    logic [3:0]        last_sge;
    logic [LEN_W-1:0]  length;
    logic [63:0]       remote_addr;
    logic [31:0]       rkey;
    logic [WIDX_W-1:0] wqe_idx;
  } wqe_info_t;

  // ===========================================================================
  // Decide to the walk and to retire
  // ===========================================================================

  typedef enum logic [1:0] {
    WM_NONE   = 2'd0,
    WM_SGL    = 2'd1,
    WM_INLINE = 2'd2,
    WM_CONTIG = 2'd3
  } walk_mode_e;

  typedef struct packed {
    walk_mode_e             mode;
    logic                   frees_entry;
    logic [SEG_ENTRY_W-1:0] entry;
    logic [PAY_OFS_W-1:0]   pay_len;
    logic [4:0]             lane;
    logic [QPN_W-1:0]       qpn;
    logic [WIDX_W-1:0]      wqe_idx;
    logic                   is_rsp;
    logic [3:0]             sge_idx;
    logic [3:0]             last_sge;
    logic [LEN_W-1:0]       sge_ofs;
    logic [63:0]            addr;
    logic [31:0]            lkey;
  } walk_desc_t;

  typedef struct packed {
    logic        emit_hdr;
    hdr_desc_t   hdr;
    logic        emit_iss;
    issue_rec_t  iss;
    logic        checkin;
    logic        ended;     // the packet ended its WQE
    logic        walk_pos;  // next SGE position comes from the walk
    send_state_t next;
  } side_t;

  // ===========================================================================
  // Walk records
  // ===========================================================================

  // position inside one SGE
  typedef struct packed {
    logic [63:0]      addr;
    logic [LEN_W-1:0] left;
    logic [LEN_W-1:0] length;
    logic [31:0]      lkey;
    logic [3:0]       index;
    logic             open;    // last SGE of the list, never cut at its end
  } sge_pos_t;

  typedef struct packed {
    walk_desc_t        desc;
    sge_pos_t          pos;
    logic [DATA_W-1:0] beat;
  } walk_start_t;

  typedef struct packed {
    logic [7:0]       reads;
    logic [3:0]       index;
    logic [LEN_W-1:0] left;
    logic [LEN_W-1:0] length;
    logic             open;
  } walk_done_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic             ended;
    send_state_t      state;
  } checkin_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Synthesis can map + to a ripple chain, and a 32-bit ripple leaves no room in the stage for
  // the logic around it. The wide sums of the segmenter are written as a parallel-prefix adder
  // instead, so that synthesis starts from a shallow structure.
  function automatic logic [LEN_W:0] add_prefix(input logic [LEN_W-1:0] a,
                                                input logic [LEN_W-1:0] b, input logic carry);
    logic [LEN_W-1:0] half_sum;
    logic [LEN_W-1:0] group_gen;
    logic [LEN_W-1:0] group_prop;
    logic [LEN_W-1:0] next_gen;
    logic [LEN_W-1:0] next_prop;
    logic [  LEN_W:0] carries;
    half_sum     = a ^ b;
    group_gen    = a & b;
    group_prop   = half_sum;
    group_gen[0] = group_gen[0] | (half_sum[0] & carry);
    for (int span = 1; span < LEN_W; span = span * 2) begin
      for (int i = 0; i < LEN_W; i++) begin
        if (i >= span) begin
          next_gen[i]  = group_gen[i] | (group_prop[i] & group_gen[i-span]);
          next_prop[i] = group_prop[i] & group_prop[i-span];
        end else begin
          next_gen[i]  = group_gen[i];
          next_prop[i] = group_prop[i];
        end
      end
      group_gen  = next_gen;
      group_prop = next_prop;
    end
    carries    = {group_gen, carry};
    add_prefix = {carries[LEN_W], half_sum ^ carries[LEN_W-1:0]};
  endfunction

  // a minus b, with bit 32 set when the difference is negative
  function automatic logic [LEN_W:0] sub_prefix(input logic [LEN_W-1:0] a,
                                                input logic [LEN_W-1:0] b);
    logic [LEN_W:0] sum;
    sum        = add_prefix(a, ~b, 1'b1);
    sub_prefix = {~sum[LEN_W], sum[LEN_W-1:0]};
  endfunction

  function automatic logic less_prefix(input logic [LEN_W-1:0] a, input logic [LEN_W-1:0] b);
    logic [LEN_W:0] sum;
    sum         = add_prefix(a, ~b, 1'b1);
    less_prefix = ~sum[LEN_W];
  endfunction

  // Path MTU codes outside 1..5 are taken as the nearest legal size.
  function automatic logic [2:0] pmtu_legal(input logic [2:0] pmtu);
    if (pmtu == 3'd0) pmtu_legal = 3'd1;
    else if (pmtu > 3'd5) pmtu_legal = 3'd5;
    else pmtu_legal = pmtu;
  endfunction

endpackage
