// =============================================================================
// lyr_wqe_prefetch_pkg.sv : WQE prefetch operations and ring entry
// =============================================================================

package lyr_wqe_prefetch_pkg;

  import lyr_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int OP_SOURCES = 6;
  localparam int FID_W = 2;
  localparam int RING_W = 128;
  localparam int BASE_W = 56;

  // ===========================================================================
  // Operations
  // ===========================================================================

  // values double as arbiter source numbers
  typedef enum logic [2:0] {
    OP_DONE  = 3'd0,
    OP_REL   = 3'd1,
    OP_CFG   = 3'd2,
    OP_DB    = 3'd3,
    OP_FETCH = 3'd4,
    OP_FLUSH = 3'd5
  } op_e;

  typedef struct packed {
    op_e               kind;
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] idx;       // doorbell PI, ring start index or flush index
    logic [BASE_W-1:0] base;
    logic [3:0]        log_size;
    logic [FID_W-1:0]  fid;
    logic              drain;     // release after a flush record
  } op_t;

  // ===========================================================================
  // Ring table entry
  // ===========================================================================

  typedef struct packed {
    logic [RING_W-BASE_W-6-2*WIDX_W-1:0] rsvd;
    logic                                stop;      // reset, fetches nothing
    logic                                drain;     // flush mode
    logic [WIDX_W-1:0]                   fi;
    logic [WIDX_W-1:0]                   pi;
    logic [3:0]                          log_size;
    logic [BASE_W-1:0]                   base;
  } ring_entry_t;

endpackage
