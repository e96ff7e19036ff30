// =============================================================================
// lyr_rtx_rows.sv : retransmit QP table row updates
// =============================================================================

module lyr_rtx_rows
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter  lyr_cfg_t CFG         = LYR_CFG,
    parameter  type      row_t       = logic,
    parameter  type      cause_t     = logic,
    parameter  type      issue_rec_t = lyr_pkg::issue_rec_t,
    parameter  type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    localparam int       PTR_W       = $clog2(CFG.track_entries),
    localparam int       CNT_W       = $clog2(CFG.track_entries + 1)
) (
    // records in the row, walk and finish stages
    input job_e                   write_job,
    input job_e                   job,
    input job_e                   finish_job,
    input rec_kind_e              rec_kind,
    input logic                   known_q,
    input row_t                   row_rdata,
    input row_t                   row_walk,
    input row_t                   row_q,
    input issue_rec_t             iss_head,
    input rtx_cfg_t               cfg_head,
    input logic       [PTR_W-1:0] alloc_ptr,
    input logic       [PSN_W-1:0] psn_plus,

    // retirement walk
    input logic [PSN_W-1:0] una_abs,
    input logic             retired_any,
    input logic [PTR_W-1:0] new_head,
    input logic             new_empty,
    input logic [CNT_W-1:0] retired_cnt,
    input logic             read_freed,
    input logic             read_done,
    input logic [PSN_W-1:0] rel_una,
    input logic             walk_implied,
    input logic             is_rsp,
    input logic             replay_on,
    input logic [PSN_W-1:0] rel_horizon,

    // recovery
    input row_t              row_rewound,
    input logic [ PSN_W-1:0] live_psn,
    input logic [WIDX_W-1:0] oldest_idx,
    input logic [ PSN_W-1:0] cause_psn,
    input logic [WIDX_W-1:0] rec_idx,
    input logic [       7:0] rec_syndrome,
    input logic [ PSN_W-1:0] rec_psn,
    input logic              rec_is_nak,

    // rows to write
    output logic               list_was_empty,
    output row_t               row_update,
    output row_t               row_finish,
    output row_t               row_trunc,
    output row_t               row_fired,
    output logic               move_error,
    output logic               move_reset,
    output cause_t             cause_new,
    output logic   [PSN_W-1:0] err_psn,
    output logic   [PSN_W-1:0] horizon_new,
    output logic               replay_after,
    output logic               gate_issue,
    output logic               gate_walk
);

  localparam logic [2:0] RNR_UNLIMITED = 3'd7;

  logic             live_cut;
  logic [PSN_W-1:0] live_next;
  logic             read_request;
  logic [      4:0] reads_issued;
  logic [      4:0] reads_left;
  logic [      4:0] read_limit;
  logic [      4:0] read_limit_q;
  logic             seq_like;
  logic             retry_out;
  logic             rnr_out;
  logic             start_replay;
  logic             move_any;
  read_queue_t      queue_in;
  read_queue_t      queue_issued;
  logic             queue_new;

  // ===========================================================================
  // Issue records and configuration
  // ===========================================================================

  // A Send or Write record stands for its first packet only, and each packet
  // after it brings a live record of its own.
  assign live_cut = iss_head.kind == ISS_MESSAGE && iss_head.wqe_op != 2'(WQE_READ);
  assign live_next = live_cut ? iss_head.first_psn + 1'b1 : psn_plus;

  function automatic logic [4:0] read_cap(input logic [4:0] max_rd);
    return (max_rd == '0 || max_rd > 5'(READ_SLOTS)) ? 5'(READ_SLOTS) : max_rd;
  endfunction

  // Read requests in the list, against the QP's limit (0 and values above 16
  // stand for 16, the depth of the Read queue)
  assign read_request = iss_head.wqe_op == 2'(WQE_READ);
  assign reads_issued = (list_was_empty ? '0 : row_rdata.reads) + 5'(read_request);
  assign reads_left = row_q.reads - 5'(read_freed);
  assign read_limit = read_cap(row_rdata.max_rd);
  assign read_limit_q = read_cap(row_q.max_rd);
  assign gate_issue = read_request && reads_issued < read_limit;
  // A retirement opens the gate only for a QP held at its limit. Below the
  // limit the gate can be closed by a Read request whose issue record is still
  // on its way, and opening it then would let one more request out.
  assign gate_walk = read_freed && row_q.reads >= read_limit_q && reads_left < read_limit_q;
  assign list_was_empty = !known_q || row_rdata.empty;

  // Read queue, one place per Read message. A Read appended while every queued
  // Read is tracked is a new one. Otherwise it is the oldest unsent one sent
  // again, because a replay sends in PSN order. A Read that a rewind cut back
  // inside its responses is sent again by extension.
  assign queue_in = known_q ? row_rdata.read_queue : '0;
  assign queue_new = queue_in.tracked == queue_in.count;

  always_comb begin
    queue_issued = queue_in;
    if (read_request && write_job == JOB_APPEND) begin
      if (queue_new) begin
        queue_issued.first[queue_in.count[READ_CNT_W-2:0]] = iss_head.first_psn[READ_POS_W-1:0];
        queue_issued.count = queue_in.count + 1'b1;
      end
      queue_issued.tracked = queue_in.tracked + 1'b1;
    end else if (read_request && queue_in.tracked == '0 && queue_in.count != '0) begin
      queue_issued.tracked = READ_CNT_W'(1);
    end
  end

  always_comb begin
    row_update = row_rdata;
    unique case (write_job)
      JOB_APPEND, JOB_EXTEND: begin
        if (list_was_empty) begin
          row_update.head = alloc_ptr;
          if (!known_q) row_update.una = iss_head.first_psn;
        end
        row_update.tail  = alloc_ptr;
        row_update.empty = 1'b0;
        row_update.count = list_was_empty ? CNT_W'(1) : row_rdata.count + 1'b1;
        row_update.nxt   = psn_plus;
        row_update.reads = reads_issued;
        row_update.read_queue = queue_issued;
        if (row_rdata.state == QPS_RTS) row_update.mode.run.live = live_next;
        if (write_job == JOB_APPEND) begin
          row_update.tail_entry.wqe_idx   = iss_head.wqe_idx;
          row_update.tail_entry.slots     = iss_head.slots;
          row_update.tail_entry.op        = iss_head.wqe_op;
          row_update.tail_entry.first_psn = iss_head.first_psn;
        end
      end
      JOB_LIVE: if (row_rdata.state == QPS_RTS) row_update.mode.run.live = psn_plus;
      JOB_CONFIG: begin
        if (cfg_head.modify) begin
          row_update.state = cfg_head.state;
        end else begin
          if (list_was_empty) begin
            row_update       = '0;
            row_update.empty = 1'b1;
            row_update.una   = cfg_head.psn;
            row_update.nxt   = cfg_head.psn;
          end
          row_update.state            = cfg_head.state;
          row_update.cqn              = cfg_head.cqn;
          row_update.pmtu             = cfg_head.pmtu;
          row_update.timeout          = cfg_head.timeout;
          row_update.retry_cnt        = cfg_head.retry_cnt;
          row_update.rnr_retry        = cfg_head.rnr_retry;
          row_update.max_rd           = cfg_head.max_rd;
          row_update.retry.retry_left = cfg_head.retry_cnt;
          row_update.retry.rnr_left   = cfg_head.rnr_retry;
        end
      end
      default:  ;
    endcase
  end

  // ===========================================================================
  // Acknowledgements
  // ===========================================================================

  // new PSNs acknowledged by an ACK or Read response reload the retry counts
  always_comb begin
    row_finish     = row_q;
    row_finish.una = una_abs;
    if (retired_any) begin
      row_finish.head  = new_head;
      row_finish.empty = new_empty;
      row_finish.count = row_q.count - retired_cnt;
      row_finish.reads = reads_left;
    end
    if (read_done) begin
      row_finish.read_queue.first   = row_q.read_queue.first >> READ_POS_W;
      row_finish.read_queue.count   = row_q.read_queue.count - 1'b1;
      row_finish.read_queue.tracked = row_q.read_queue.tracked - 1'b1;
    end
    if (finish_job == JOB_ACK && rel_una != '0 && !walk_implied) begin
      row_finish.retry.retry_left = row_q.retry_cnt;
      row_finish.retry.rnr_left   = row_q.rnr_retry;
      row_finish.retry.nak_valid  = 1'b0;
      if (is_rsp) row_finish.mode.run.ignore = 1'b0;
    end
    if (replay_on && rel_una >= rel_horizon) begin
      row_finish.mode.run.replay = 1'b0;
      row_finish.mode.run.ignore = 1'b0;
    end
  end

  always_comb begin
    row_fired                = row_walk;
    row_fired.retry.rnr_wait = 1'b0;
  end

  // ===========================================================================
  // Recovery
  // ===========================================================================

  // outcome, from the row after the walk of a NAK
  assign seq_like = rec_kind == REC_SEQ || rec_kind == REC_TIMEOUT || rec_kind == REC_IMPLIED;
  assign retry_out = seq_like && row_q.retry.retry_left == '0;

  // A timeout or an implied sequence error starts a replay, and a rewind
  // during a replay moves its horizon on to the live PSN if that is further.
  assign start_replay = rec_kind == REC_TIMEOUT || rec_kind == REC_IMPLIED;
  // A replay whose horizon is the rewind PSN itself has nothing to replay.
  assign replay_after = (start_replay || replay_on) && horizon_new != row_q.una;
  assign horizon_new = replay_on && live_psn - row_q.una <= row_q.mode.run.horizon - row_q.una
      ? row_q.mode.run.horizon : live_psn;
  assign rnr_out = rec_kind == REC_RNR && row_q.retry.rnr_left == '0;
  assign move_error = job == JOB_REC && (rec_kind == REC_FATAL || rec_kind == REC_RD_ERR
      || rec_kind == REC_TO_ERROR || retry_out || rnr_out);
  assign move_reset = job == JOB_REC && rec_kind == REC_TO_RESET;
  assign move_any = move_error || move_reset;

  always_comb begin
    cause_new          = '0;
    cause_new.valid    = rec_kind != REC_TO_ERROR;
    cause_new.wqe_idx  = (rec_kind == REC_RD_ERR) ? rec_idx : oldest_idx;
    cause_new.syndrome = rec_is_nak ? rec_syndrome : '0;
    err_psn            = row_q.una;
    unique case (rec_kind)
      REC_FATAL: begin
        cause_new.status = 3'(CST_REMOTE_INVALID);
        if (rec_syndrome[4:0] == 5'd2) cause_new.status = 3'(CST_REMOTE_ACCESS);
        if (rec_syndrome[4:0] == 5'd3) cause_new.status = 3'(CST_REMOTE_OP);
        err_psn = rec_psn;
      end
      REC_RNR: begin
        cause_new.status = 3'(CST_RNR_EXCEEDED);
        err_psn          = rec_psn;
      end
      REC_RD_ERR: begin
        cause_new.status = 3'(CST_LOCAL_ACCESS);
        err_psn          = cause_psn;
      end
      default: cause_new.status = 3'(CST_RETRY_EXCEEDED);
    endcase
  end

  always_comb begin
    row_trunc                  = row_rewound;
    row_trunc.reads            = '0;
    row_trunc.mode.run.live    = row_q.una;
    row_trunc.mode.run.replay  = replay_after;
    row_trunc.mode.run.horizon = replay_after ? horizon_new : row_q.mode.run.horizon;
    if (move_any) begin
      row_trunc       = row_q;
      row_trunc.empty = 1'b1;
      row_trunc.count = '0;
      row_trunc.una   = live_psn;
      row_trunc.nxt   = live_psn;
      row_trunc.state = move_reset ? QPS_RESET : QPS_ERROR;
      row_trunc.mode  = '0;
      if (!move_reset) row_trunc.mode.fail.cause = cause_new;
      row_trunc.reads           = '0;
      row_trunc.read_queue      = '0;
      row_trunc.retry.rnr_wait  = 1'b0;
      row_trunc.retry.nak_valid = 1'b0;
    end else if (rec_kind == REC_RNR) begin
      row_trunc.retry.rnr_wait = 1'b1;
      if (row_q.retry.rnr_left != RNR_UNLIMITED) begin
        row_trunc.retry.rnr_left = row_q.retry.rnr_left - 1'b1;
      end
    end else begin
      row_trunc.retry.retry_left = row_q.retry.retry_left - 1'b1;
      if (start_replay && replay_after) row_trunc.mode.run.ignore = 1'b1;
      if (rec_kind == REC_SEQ) begin
        row_trunc.retry.nak_valid = 1'b1;
        row_trunc.retry.nak_psn   = rec_psn;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{iss_head.qpn, iss_head.last_psn, iss_head.done, cfg_head.qpn};

endmodule
