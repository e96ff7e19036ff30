// =============================================================================
// lyr_rtx_pkg.sv : retransmit engine states, jobs, entries and records
// =============================================================================

package lyr_rtx_pkg;

  import lyr_pkg::*;

  // walk stage; configuration, issue and flush records end in the row stage
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DECIDE,
    ST_WALK,
    ST_FINISH,
    ST_HEAD,
    ST_SEARCH,
    ST_CTX,
    ST_TRUNC,
    ST_APPLY,
    ST_RELEASE
  } state_e;

  typedef enum logic [2:0] {
    JOB_APPEND,
    JOB_EXTEND,
    JOB_CONFIG,
    JOB_ACK,
    JOB_REC,
    JOB_FIRE,
    JOB_FLUSH,
    JOB_LIVE
  } job_e;

  // recovery kinds, one per held QP
  typedef enum logic [2:0] {
    REC_SEQ,
    REC_RNR,
    REC_FATAL,
    REC_RD_ERR,
    REC_TIMEOUT,
    REC_TO_ERROR,
    REC_TO_RESET,
    REC_IMPLIED
  } rec_kind_e;

  // ===========================================================================
  // Tracking entries and record fields
  // ===========================================================================

  typedef struct packed {
    logic [WIDX_W-1:0] wqe_idx;
    logic [2:0]        slots;
    logic [1:0]        op;
    logic [PSN_W-1:0]  first_psn;
  } entry_head_t;

  typedef struct packed {
    entry_head_t      head;
    logic [PSN_W-1:0] last_psn;
    logic             done;
  } entry_t;

  // error cause, completed by the flush record of its WQE
  typedef struct packed {
    logic              valid;
    logic [2:0]        status;
    logic [7:0]        syndrome;
    logic [WIDX_W-1:0] wqe_idx;
  } cause_t;

  // replay state, kept while the QP is in RTS
  typedef struct packed {
    logic             replay;   // records may name PSNs not sent again yet
    logic             ignore;   // out-of-order records wait for the expected response
    logic [PSN_W-1:0] horizon;
    logic [PSN_W-1:0] live;     // one past the newest PSN sent
  } replay_t;

  // Read messages whose last response has not arrived, oldest in slot 0. A
  // rewind frees the entries of the Reads it leaves unsent, so their first
  // PSNs are kept here until their responses arrive. An unsent one lies within
  // 4,096 PSNs past the oldest unacknowledged PSN, so its low bits place it. A
  // rewind into the oldest one's PSNs puts the rewind PSN in slot 0.
  localparam int READ_SLOTS = 16;
  localparam int READ_POS_W = 12;
  localparam int READ_CNT_W = $clog2(READ_SLOTS + 1);

  typedef struct packed {
    logic [READ_SLOTS-1:0][READ_POS_W-1:0] first;
    logic [READ_CNT_W-1:0]                 count;
    logic [READ_CNT_W-1:0]                 tracked;  // the oldest ones, sent since the last rewind
  } read_queue_t;

  typedef struct packed {
    logic [$bits(replay_t)-$bits(cause_t)-1:0] pad;
    cause_t                                    cause;
  } error_t;

  // A QP in error keeps its cause where a QP in RTS keeps its replay.
  typedef union packed {
    replay_t run;
    error_t  fail;
  } mode_t;

  // retry state
  typedef struct packed {
    logic [2:0]       retry_left;
    logic [2:0]       rnr_left;
    logic             rnr_wait;    // blocked until the RNR delay expires
    logic             nak_valid;   // no PSN acknowledged since the last NAK rewind
    logic [PSN_W-1:0] nak_psn;
  } retry_t;

  // record fields, carried from stage to stage
  typedef struct packed {
    job_e              job;
    logic [QPN_W-1:0]  qpn;
    logic              known;
    logic              check_nak;
    logic              is_rsp;
    rec_kind_e         kind;
    logic [PSN_W-1:0]  psn;
    logic [7:0]        syndrome;
    logic [WIDX_W-1:0] idx;
    logic [PSN_W-1:0]  psn_plus;   // newest PSN of the record plus one
    logic [PSN_W-1:0]  walk_psn;   // newest PSN the record acknowledges
  } record_t;

  // ===========================================================================
  // PSN arithmetic
  // ===========================================================================

  localparam int PSN_LOW_W = PSN_W / 2;
  localparam int PSN_HIGH_W = PSN_W - PSN_LOW_W;

  // A PSN subtract is split in two halves, with the upper half formed for
  // both carries, because synthesis maps a 24-bit subtract to a ripple chain
  // that takes most of the cycle.
  function automatic logic [PSN_W-1:0] psn_minus(input logic [PSN_W-1:0] a,
                                                 input logic [PSN_W-1:0] b, input logic borrow);
    logic [PSN_LOW_W:0] low;
    logic [PSN_HIGH_W-1:0] high_carry;
    logic [PSN_HIGH_W-1:0] high_plain;
    low = {1'b0, a[PSN_LOW_W-1:0]} + {1'b0, ~b[PSN_LOW_W-1:0]} + (PSN_LOW_W + 1)'(!borrow);
    high_plain = a[PSN_W-1:PSN_LOW_W] + ~b[PSN_W-1:PSN_LOW_W];
    high_carry = a[PSN_W-1:PSN_LOW_W] + ~b[PSN_W-1:PSN_LOW_W] + 1'b1;
    return {low[PSN_LOW_W] ? high_carry : high_plain, low[PSN_LOW_W-1:0]};
  endfunction

endpackage
