// =============================================================================
// lyr_pkg.sv : shared configuration, layouts and unit channels
// =============================================================================

package lyr_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned num_qp;         // queue pairs
    int unsigned wqe_slots;      // shared WQE buffer slots
    int unsigned qp_slot_cap;    // slots one QP may hold
    int unsigned read_tags;      // payload read tags
    int unsigned rob_regions;    // 512-byte reorder regions
    int unsigned track_entries;  // tracking pool entries
    int unsigned psn_credits;    // unacknowledged PSNs
    int unsigned rsp_queue;      // build command queue depth
    int unsigned frame_fifo;     // frame FIFO beats
    int unsigned checkout;       // checkout buffer entries
    int unsigned num_cq;         // completion queues
  } lyr_cfg_t;

  localparam lyr_cfg_t LYR_CFG = '{
      num_qp:        1024,
      wqe_slots:     128,
      qp_slot_cap:   16,
      read_tags:     32,
      rob_regions:   48,
      track_entries: 5120,
      psn_credits:   4096,
      rsp_queue:     64,
      frame_fifo:    64,
      checkout:      8,
      num_cq:        32
  };

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int QPN_W = $clog2(LYR_CFG.num_qp);
  localparam int TAG_W = $clog2(LYR_CFG.read_tags);
  localparam int CRED_W = $clog2(LYR_CFG.psn_credits) + 1;
  localparam int CQN_W = $clog2(LYR_CFG.num_cq);
  localparam int PSN_W = 24;
  localparam int MSN_W = 24;
  localparam int WIDX_W = 16;
  localparam int DQPN_W = 24;
  localparam int ADDR_W = 64;
  localparam int LEN_W = 32;
  localparam int DATA_W = 256;
  localparam int KEEP_W = DATA_W / 8;
  localparam int QPC_W = 512;
  localparam int REC_W = 256;
  localparam int AXI_ID_W = 6;
  localparam int AXI_USER_W = 32;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int PAY_OFS_W = 13;
  localparam int FRAME_BYTES_W = 13;

  // ===========================================================================
  // Fixed values
  // ===========================================================================

  localparam logic [15:0] ROCE_UDP_PORT = 16'd4791;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [31:0] LYR_ID_VALUE = 32'h4C59_5254;
  localparam logic [31:0] LYR_VERSION_VALUE = 32'h0001_0000;
  localparam int HDR_LEN_BTH = 54;
  localparam int HDR_LEN_AETH = 58;
  localparam int HDR_LEN_RETH = 70;

  // AXI read IDs
  localparam logic [AXI_ID_W-1:0] AXI_ID_WQE_BASE = 6'd32;
  localparam logic [AXI_ID_W-1:0] AXI_ID_CMPL = 6'd0;

  // ===========================================================================
  // Opcodes
  // ===========================================================================

  // BTH opcodes, RC transport
  typedef enum logic [7:0] {
    OP_SEND_FIRST      = 8'h00,
    OP_SEND_MIDDLE     = 8'h01,
    OP_SEND_LAST       = 8'h02,
    OP_SEND_ONLY       = 8'h04,
    OP_WRITE_FIRST     = 8'h06,
    OP_WRITE_MIDDLE    = 8'h07,
    OP_WRITE_LAST      = 8'h08,
    OP_WRITE_ONLY      = 8'h0A,
    OP_READ_REQUEST    = 8'h0C,
    OP_READ_RSP_FIRST  = 8'h0D,
    OP_READ_RSP_MIDDLE = 8'h0E,
    OP_READ_RSP_LAST   = 8'h0F,
    OP_READ_RSP_ONLY   = 8'h10,
    OP_ACKNOWLEDGE     = 8'h11
  } bth_op_e;

  // WQE opcodes
  typedef enum logic [7:0] {
    WQE_SEND  = 8'd0,
    WQE_WRITE = 8'd1,
    WQE_READ  = 8'd2
  } wqe_op_e;

  // packet position in its message
  typedef enum logic [1:0] {
    POS_FIRST  = 2'd0,
    POS_MIDDLE = 2'd1,
    POS_LAST   = 2'd2,
    POS_ONLY   = 2'd3
  } pkt_pos_e;

  // QP states
  typedef enum logic [2:0] {
    QPS_RESET = 3'd0,
    QPS_INIT  = 3'd1,
    QPS_RTR   = 3'd2,
    QPS_RTS   = 3'd3,
    QPS_ERROR = 3'd6
  } qp_state_e;

  // completion status
  typedef enum logic [7:0] {
    CST_SUCCESS        = 8'd0,
    CST_LOCAL_ACCESS   = 8'd1,
    CST_REMOTE_ACCESS  = 8'd2,
    CST_REMOTE_INVALID = 8'd3,
    CST_REMOTE_OP      = 8'd4,
    CST_RETRY_EXCEEDED = 8'd5,
    CST_RNR_EXCEEDED   = 8'd6,
    CST_FLUSHED        = 8'd7
  } cmpl_status_e;

  // record types on the record input
  typedef enum logic [7:0] {
    REC_ACK       = 8'd1,
    REC_READ_RSP  = 8'd2,
    REC_BUILD_ACK = 8'd3,
    REC_BUILD_RD  = 8'd4
  } rec_type_e;

  // QP command window
  typedef enum logic [3:0] {
    QPCMD_NONE   = 4'd0,
    QPCMD_WRITE  = 4'd1,
    QPCMD_READ   = 4'd2,
    QPCMD_MODIFY = 4'd3
  } qp_cmd_e;

  // ===========================================================================
  // Host memory layouts
  // ===========================================================================

  // WQE control and remote segments, first 32 bytes of slot 0
  typedef struct packed {
    logic [31:0]       rsvd;
    logic [31:0]       rkey;
    logic [63:0]       remote_addr;
    logic [63:0]       wr_id;
    logic [LEN_W-1:0]  length;
    logic [7:0]        sge_count;
    logic [7:0]        slot_count;
    logic [7:0]        flags;
    logic [7:0]        opcode;
  } wqe_hdr_t;

  localparam int WQE_FLAG_INLINE = 0;
  localparam int WQE_FLAG_SOLICITED = 1;

  typedef struct packed {
    logic [31:0]       lkey;
    logic [LEN_W-1:0]  length;
    logic [63:0]       addr;
  } sge_t;

  // completion entry, 32 bytes
  typedef struct packed {
    logic              phase;
    logic [126:0]      rsvd1;
    logic [63:0]       rsvd0;
    logic [7:0]        rsvd_b7;
    logic [7:0]        syndrome;
    logic [7:0]        status;
    logic [7:0]        opcode;
    logic [15:0]       qpn;
    logic [WIDX_W-1:0] wqe_idx;
  } cqe_t;

  // ===========================================================================
  // QP context word
  // ===========================================================================

  // The replay fields are written by a rewind and cleared by the segmenter once
  // the live PSN reaches the horizon.
  typedef struct packed {
    logic [PSN_W-1:0]  psn;        // live PSN
    logic [WIDX_W-1:0] wqe_idx;    // head WQE ring index
    logic [LEN_W-1:0]  msg_ofs;    // bytes of the head message already issued
    logic [3:0]        sge_idx;
    logic [LEN_W-1:0]  sge_ofs;
    logic              replay;     // a replay is running
    logic [PSN_W-1:0]  horizon;    // live PSN before the replay's rewind
  } send_state_t;

  typedef struct packed {
    send_state_t       send;           // bits 511:379
    logic [95:0]       rsvd;
    logic [15:0]       ip_csum_part;   // ones' complement partial sum
    logic [4:0]        max_rd;         // outstanding Read request limit, 0 means 16
    logic [2:0]        rnr_retry;
    logic [2:0]        retry_cnt;
    logic [4:0]        timeout;
    logic [3:0]        ring_log_size;
    logic [55:0]       ring_base;      // bits 63:8 of the ring address
    logic [CQN_W-1:0]  cqn;
    logic [3:0]        weight;         // weight minus one
    logic [7:0]        tos;
    logic [15:0]       udp_sport;
    logic [31:0]       dst_ip;
    logic [31:0]       src_ip;
    logic [47:0]       dst_mac;
    logic [15:0]       pkey;
    logic [DQPN_W-1:0] dest_qpn;
    logic [2:0]        pmtu;           // 1 = 256 ... 5 = 4096
    logic [2:0]        state;          // [2:0]
  } qpc_t;

  // ===========================================================================
  // Records on the record input
  // ===========================================================================

  typedef struct packed {
    logic [31:0]       lkey;       // build read only
    logic [LEN_W-1:0]  length;     // build read only
    logic [63:0]       addr;       // build read only
    logic [23:0]       rsvd1;
    logic [7:0]        bth_opcode; // read response report
    logic [7:0]        rsvd0;
    logic [MSN_W-1:0]  msn;
    logic [7:0]        rsvd_p;
    logic [PSN_W-1:0]  psn;
    logic [15:0]       qpn;
    logic [7:0]        syndrome;
    logic [7:0]        rtype;
  } rec_t;

  // ===========================================================================
  // Global configuration from the registers
  // ===========================================================================

  typedef struct packed {
    logic              enable;
    logic [47:0]       src_mac;
    logic [7:0]        ttl;
    logic [15:0]       prescale;
  } glb_cfg_t;

  // ===========================================================================
  // Channels between units
  // ===========================================================================

  // registers to prefetch
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] pi;
  } doorbell_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [55:0]       base;
    logic [3:0]        log_size;
    logic [WIDX_W-1:0] start_idx;
  } ring_cfg_t;

  // registers to scheduler
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [3:0]        weight;
    logic              weight_wr;
    logic              blocked;
  } sched_cfg_t;

  // registers to retransmit
  typedef struct packed {
    logic              modify;     // MODIFY command, else a context WRITE
    logic [QPN_W-1:0]  qpn;
    logic [CQN_W-1:0]  cqn;
    logic [2:0]        pmtu;
    logic [4:0]        timeout;
    logic [2:0]        retry_cnt;
    logic [2:0]        rnr_retry;
    logic [4:0]        max_rd;
    logic [PSN_W-1:0]  psn;
    logic [2:0]        state;
  } rtx_cfg_t;

  // hold request, one owner bit each
  localparam int HOLD_OWNERS = 2;
  localparam int HOLD_RTX = 0;
  localparam int HOLD_REGS = 1;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic              set;        // 1 hold, 0 release
  } hold_req_t;

  // scheduler to segmenter
  typedef enum logic [1:0] {
    GNT_PACKET   = 2'd0,
    GNT_HOLD_ACK = 2'd1
  } grant_kind_e;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    grant_kind_e       kind;
  } grant_t;

  // prefetch to scheduler
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic              has_work;
    logic              clear_busy;
  } work_upd_t;

  // scheduler to prefetch
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
  } fetch_req_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic              more;       // fetch index still short of the producer index
  } fetch_ack_t;

  // segmenter to prefetch
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
  } head_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [2:0]        beat;       // beat of the WQE, two per slot
    logic              last;
    logic [WIDX_W-1:0] wqe_idx;
  } wqe_beat_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
  } release_t;

  // QP context store requests
  typedef enum logic [1:0] {
    QPC_READ     = 2'd0,
    QPC_WRITE    = 2'd1,
    QPC_CHECKOUT = 2'd2,
    QPC_CHECKIN  = 2'd3
  } qpc_op_e;

  // Halves of the context word that a write replaces, one RAM lane each. The
  // other half keeps its stored value, so a rewind and a QP command that meet
  // on one QP cannot undo each other. Every other field of a half is static
  // between context WRITE commands.
  typedef enum logic [1:0] {
    QPC_PART_ALL   = 2'd0,         // whole word
    QPC_PART_SEND  = 2'd1,         // upper half, bits 511:256, with the send state
    QPC_PART_STATE = 2'd2          // lower half, bits 255:0, with the QP state
  } qpc_part_e;

  typedef struct packed {
    qpc_part_e         part;       // write only
    qpc_op_e           op;
    logic [QPN_W-1:0]  qpn;
    logic [QPC_W-1:0]  wdata;      // full word on write, send state in the top bits on check-in
  } qpc_req_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [QPC_W-1:0]  rdata;
  } qpc_rsp_t;

  // segmenter and scheduler, extra Read credits
  typedef struct packed {
    logic [8:0]        want;
  } cred_req_t;

  typedef struct packed {
    logic [8:0]        got;
  } cred_rsp_t;

  // segmenter to payload DMA
  typedef struct packed {
    logic              first;      // first command of the packet
    logic              last;       // last command of the packet
    logic              is_inline;  // bytes come from the inline FIFO
    logic [4:0]        lane;       // frame lane of the first payload byte
    logic [PAY_OFS_W-1:0] pay_len; // packet payload bytes
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] wqe_idx;
    logic              is_rsp;     // response packet, errors are not reported
    logic [63:0]       addr;
    logic [9:0]        len;        // read bytes, 1 to 512
    logic [31:0]       lkey;
  } dma_cmd_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;       // bytes from lane 0
    logic              last;
  } inline_beat_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              drop;       // with last, the packet failed and must not be sent
  } pay_beat_t;

  // payload DMA to retransmit
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] wqe_idx;
  } rd_err_t;

  // segmenter to header builder
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [7:0]        opcode;
    logic              se;
    logic              ackreq;
    logic [1:0]        pad;
    logic [PSN_W-1:0]  psn;
    logic [PAY_OFS_W-1:0] pay_len;
    logic [7:0]        bubbles;    // streamer stalls the walk counted
    logic              has_reth;
    logic              has_aeth;
    logic [63:0]       reth_va;
    logic [31:0]       reth_rkey;
    logic [31:0]       reth_len;
    logic [7:0]        aeth_syndrome;
    logic [MSN_W-1:0]  aeth_msn;
    logic [DQPN_W-1:0] dest_qpn;
    logic [15:0]       pkey;
    logic [47:0]       dst_mac;
    logic [31:0]       src_ip;
    logic [31:0]       dst_ip;
    logic [15:0]       udp_sport;
    logic [7:0]        tos;
    logic [15:0]       ip_csum_part;
  } hdr_desc_t;

  // header builder to closer
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;       // last header beat
    logic [6:0]        hdr_len;
    logic [PAY_OFS_W-1:0] pay_len;
    logic [1:0]        pad;
    logic [7:0]        bubbles;
  } hdr_beat_t;

  // segmenter to retransmit
  typedef enum logic [1:0] {
    ISS_MESSAGE  = 2'd0,           // a message started
    ISS_READ     = 2'd1,           // a further Read request of a message
    ISS_HOLD_ACK = 2'd2,
    ISS_REPLAY   = 2'd3            // a later packet, or a Read request before the replay horizon
  } iss_kind_e;

  typedef struct packed {
    iss_kind_e         kind;
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] wqe_idx;
    logic [2:0]        slots;
    logic [1:0]        wqe_op;
    logic [PSN_W-1:0]  first_psn;
    logic [PSN_W-1:0]  last_psn;
    logic              done;       // no further Read request follows for this WQE
  } issue_rec_t;

  // record input to retransmit
  typedef struct packed {
    logic              is_rd_rsp;
    logic [QPN_W-1:0]  qpn;
    logic [PSN_W-1:0]  psn;
    logic [7:0]        syndrome;
    logic [7:0]        bth_opcode;
  } ack_rec_t;

  // record input to segmenter
  typedef struct packed {
    logic              is_read;
    logic [QPN_W-1:0]  qpn;
    logic [PSN_W-1:0]  psn;
    logic [MSN_W-1:0]  msn;
    logic [7:0]        syndrome;
    logic [63:0]       addr;
    logic [LEN_W-1:0]  length;
    logic [31:0]       lkey;
  } build_cmd_t;

  // retransmit to completion writer
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [CQN_W-1:0]  cqn;
    logic [WIDX_W-1:0] wqe_idx;
    logic [7:0]        opcode;
    logic [7:0]        status;
    logic [7:0]        syndrome;
  } cmpl_t;

  // completion writer and CQ table
  typedef struct packed {
    logic [63:0]       base;
    logic [4:0]        log_size;
    logic [WIDX_W-1:0] pi;
    logic [WIDX_W-1:0] ci;
    logic              phase;
  } cq_state_t;

  // AXI read address, shared by the read clients
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
    logic [7:0]            len;
    logic [AXI_USER_W-1:0] user;
  } axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
  } axi_aw_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic              last;
  } axi_w_t;

  // ===========================================================================
  // Recovery channels
  // ===========================================================================

  // retransmit to prefetch: drop the QP's slots, then refetch from idx
  typedef enum logic [1:0] {
    FLUSH_REWIND = 2'd0,           // refetch and send again
    FLUSH_ERROR  = 2'd1,           // refetch in flush mode, one flush record per WQE
    FLUSH_RESET  = 2'd2            // stop fetching until the ring is configured again
  } flush_mode_e;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] idx;
    flush_mode_e       mode;
  } wqe_flush_t;

  // prefetch to retransmit: a complete WQE of a QP in flush mode
  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] wqe_idx;
    logic [2:0]        slots;
    logic [1:0]        wqe_op;
  } flush_rec_t;

  // timers of the retransmit unit, one deadline per QP
  typedef enum logic [1:0] {
    TMR_DISARM = 2'd0,
    TMR_ACK    = 2'd1,             // local ACK timeout, code is the QP's timeout
    TMR_RNR    = 2'd2              // RNR delay, code is the NAK's timer field
  } tmr_op_e;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    tmr_op_e           op;
    logic [4:0]        code;
  } tmr_cmd_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    tmr_op_e           kind;
  } tmr_fire_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [12:0] mtu_bytes(input logic [2:0] pmtu);
    mtu_bytes = 13'd128 << pmtu;
  endfunction

  function automatic logic [3:0] mtu_shift(input logic [2:0] pmtu);
    mtu_shift = 4'd7 + {1'b0, pmtu};
  endfunction

endpackage
