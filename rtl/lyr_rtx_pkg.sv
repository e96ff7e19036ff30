// =============================================================================
// lyr_rtx_pkg.sv : retransmit engine states, jobs and recovery kinds
// =============================================================================

package lyr_rtx_pkg;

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

endpackage
