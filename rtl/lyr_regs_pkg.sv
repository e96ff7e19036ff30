// =============================================================================
// lyr_regs_pkg.sv : register map and statistics events
// =============================================================================

package lyr_regs_pkg;

  import lyr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int REG_WORD_W = APB_ADDR_W - 2;
  localparam int STAT_W = 32;
  localparam int ACKREQ_LOG_W = 4;
  localparam int ACKREQ_LOG_MAX = 12;
  localparam int ACKREQ_LOG_RULE = 2;
  localparam int ERR_KINDS = 6;
  localparam int EVENT_COUNTERS = 14;

  typedef logic [REG_WORD_W-1:0] reg_word_t;

  // ===========================================================================
  // Register map (word addresses)
  // ===========================================================================

  localparam reg_word_t REG_ID = reg_word_t'(16'h0000 >> 2);
  localparam reg_word_t REG_VERSION = reg_word_t'(16'h0004 >> 2);
  localparam reg_word_t REG_CTRL = reg_word_t'(16'h0008 >> 2);
  localparam reg_word_t REG_STATUS = reg_word_t'(16'h000C >> 2);
  localparam reg_word_t REG_SRC_MAC_LO = reg_word_t'(16'h0010 >> 2);
  localparam reg_word_t REG_SRC_MAC_HI = reg_word_t'(16'h0014 >> 2);
  localparam reg_word_t REG_IP_TTL = reg_word_t'(16'h0018 >> 2);
  localparam reg_word_t REG_TICK_PRESCALE = reg_word_t'(16'h001C >> 2);
  localparam reg_word_t REG_CREDIT_FREE = reg_word_t'(16'h0020 >> 2);
  localparam reg_word_t REG_RSP_FREE = reg_word_t'(16'h0024 >> 2);
  localparam reg_word_t REG_INT_STATUS = reg_word_t'(16'h0028 >> 2);
  localparam reg_word_t REG_INT_ENABLE = reg_word_t'(16'h002C >> 2);
  localparam reg_word_t REG_DOORBELL = reg_word_t'(16'h0030 >> 2);
  localparam reg_word_t REG_ACKREQ_INTERVAL = reg_word_t'(16'h0034 >> 2);
  localparam reg_word_t REG_QP_CMD = reg_word_t'(16'h0040 >> 2);
  localparam reg_word_t REG_QP_CMD_STATUS = reg_word_t'(16'h0044 >> 2);
  localparam reg_word_t REG_QP_DATA = reg_word_t'(16'h0080 >> 2);
  localparam reg_word_t REG_ERR_LOG = reg_word_t'(16'h00C0 >> 2);
  localparam reg_word_t REG_COUNTERS = reg_word_t'(16'h0100 >> 2);
  localparam reg_word_t REG_CQ = reg_word_t'(16'h1000 >> 2);
  localparam reg_word_t REG_END = reg_word_t'(16'h1400 >> 2);

  // counters, word offset from REG_COUNTERS
  typedef enum logic [3:0] {
    CNT_FRAMES            = 4'd0,
    CNT_QPC_ACCESS        = 4'd1,
    CNT_REC_DROP          = 4'd2,
    CNT_ACK_DROP_WINDOW   = 4'd3,
    CNT_ACK_DROP_STATE    = 4'd4,
    CNT_CMPL              = 4'd5,
    CNT_RETX              = 4'd6,
    CNT_TIMEOUT           = 4'd7,
    CNT_RNR_WAIT          = 4'd8,
    CNT_NAK_SEQ           = 4'd9,
    CNT_NAK_RNR           = 4'd10,
    CNT_NAK_REMOTE_ACCESS = 4'd11,
    CNT_NAK_INVALID_REQ   = 4'd12,
    CNT_NAK_REMOTE_OP     = 4'd13,
    CNT_BYTES_LO          = 4'd14,
    CNT_BYTES_HI          = 4'd15
  } counter_e;

  // CQ fields, word offset inside a 32-byte CQ window
  typedef enum logic [2:0] {
    CQ_BASE_LO  = 3'd0,
    CQ_BASE_HI  = 3'd1,
    CQ_LOG_SIZE = 3'd2,
    CQ_CI       = 3'd3,
    CQ_PI       = 3'd4
  } cq_field_e;

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam int STATUS_CQ_STALL = 0;
  localparam int STATUS_QP_CMD_BUSY = 1;
  localparam int STATUS_DB_FULL = 2;

  typedef enum int {
    INT_CQ_STALL,
    INT_REC_DROP,
    INT_ACK_DROP,
    INT_NAK,
    INT_TIMEOUT,
    INT_QP_ERROR,
    INT_CMD_DONE,
    INT_CAUSES
  } int_cause_e;

  localparam int ERR_QP_OVERRUN = 30;
  localparam int ERR_QP_VALID = 31;

  localparam logic [7:0] TTL_RESET = 8'd64;
  localparam logic [15:0] PRESCALE_RESET = 16'd589;
  localparam logic [4:0] CQ_LOG_SIZE_RESET = 5'd4;

  // ===========================================================================
  // Statistics events from the retransmit unit
  // ===========================================================================

  // Every field is zero in a cycle without an event. The error cause is the
  // completion status of the causing WQE, 1 to 6.
  typedef struct packed {
    logic              nak_seq;            // also an implied sequence error
    logic              nak_rnr;
    logic              nak_remote_access;
    logic              nak_invalid_req;
    logic              nak_remote_op;
    logic              drop_window;        // ACK or READ_RSP outside the window
    logic              drop_state;         // ACK or READ_RSP for a QP not in RTS
    logic              timeout;
    logic              rnr_wait;
    logic [CRED_W-1:0] retx;               // PSNs a rewind sends again
    logic              err_valid;
    logic [QPN_W-1:0]  err_qpn;
    cmpl_status_e      err_cause;
    logic [PSN_W-1:0]  err_psn;
  } stat_ev_t;

endpackage
