// =============================================================================
// lyr_rtx_timer.sv : per-QP ACK and RNR timers
// =============================================================================

module lyr_rtx_timer
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG        = LYR_CFG,
    parameter type      tmr_cmd_t  = lyr_pkg::tmr_cmd_t,
    parameter type      tmr_fire_t = lyr_pkg::tmr_fire_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input logic [15:0] prescale,

    input  logic     cmd_valid,
    input  tmr_cmd_t cmd,
    output logic     cmd_ready,

    output logic      fire_valid,
    output tmr_fire_t fire,
    input  logic      fire_ready
);

  localparam int NUM_QP = CFG.num_qp;
  localparam int WORD_W = 32;
  localparam int WORDS = NUM_QP / WORD_W;
  localparam int WORD_IDX_W = $clog2(WORDS);
  localparam int BIT_IDX_W = $clog2(WORD_W);
  localparam int TICK_W = 36;
  localparam int PRESCALE_W = 16;
  localparam int CODE_W = 5;
  localparam int RNR_W = 20;
  localparam int ACK_BASE = 4;

  typedef struct packed {
    tmr_op_e           kind;
    logic [TICK_W-1:0] deadline;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // RNR NAK timer field to delay, in ticks of 1.024 us rounded up
  function automatic logic [RNR_W-1:0] rnr_ticks(input logic [CODE_W-1:0] code);
    case (code)
      5'd0:    return 20'd640000;
      5'd1:    return 20'd10;
      5'd2:    return 20'd20;
      5'd3:    return 20'd30;
      5'd4:    return 20'd40;
      5'd5:    return 20'd59;
      5'd6:    return 20'd79;
      5'd7:    return 20'd118;
      5'd8:    return 20'd157;
      5'd9:    return 20'd235;
      5'd10:   return 20'd313;
      5'd11:   return 20'd469;
      5'd12:   return 20'd625;
      5'd13:   return 20'd938;
      5'd14:   return 20'd1250;
      5'd15:   return 20'd1875;
      5'd16:   return 20'd2500;
      5'd17:   return 20'd3750;
      5'd18:   return 20'd5000;
      5'd19:   return 20'd7500;
      5'd20:   return 20'd10000;
      5'd21:   return 20'd15000;
      5'd22:   return 20'd20000;
      5'd23:   return 20'd30000;
      5'd24:   return 20'd40000;
      5'd25:   return 20'd60000;
      5'd26:   return 20'd80000;
      5'd27:   return 20'd120000;
      5'd28:   return 20'd160000;
      5'd29:   return 20'd240000;
      5'd30:   return 20'd320000;
      default: return 20'd480000;
    endcase
  endfunction

  // The deadline is one tick past the delay, so the whole delay elapses
  // whatever the prescaler phase at arming.
  function automatic logic [TICK_W-1:0] delay_plus_one(input tmr_op_e kind,
                                                       input logic [CODE_W-1:0] code);
    if (kind == TMR_RNR) return TICK_W'(rnr_ticks(code)) + TICK_W'(1);
    return (TICK_W'(ACK_BASE) << code) | TICK_W'(1);
  endfunction

  function automatic logic [WORD_W-1:0] lowest_bit(input logic [WORD_W-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [BIT_IDX_W-1:0] bit_index(input logic [WORD_W-1:0] one_hot);
    logic [BIT_IDX_W-1:0] index;
    index = '0;
    for (int b = 0; b < WORD_W; b++) begin
      if (one_hot[b]) index |= BIT_IDX_W'(b);
    end
    return index;
  endfunction

  function automatic logic [WORD_IDX_W-1:0] word_index(input logic [WORDS-1:0] one_hot);
    logic [WORD_IDX_W-1:0] index;
    index = '0;
    for (int w = 0; w < WORDS; w++) begin
      if (one_hot[w]) index |= WORD_IDX_W'(w);
    end
    return index;
  endfunction

  // ===========================================================================
  // Command intake
  // ===========================================================================

  logic                  accept;
  logic [WORD_IDX_W-1:0] accept_word;
  logic [    WORD_W-1:0] accept_bit;

  // ready resets low, so nothing is taken in reset or in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_ready <= 1'b0;
    else cmd_ready <= 1'b1;
  end

  assign accept      = cmd_valid && cmd_ready;
  assign accept_word = cmd.qpn[QPN_W-1:BIT_IDX_W];
  assign accept_bit  = WORD_W'(1) << cmd.qpn[BIT_IDX_W-1:0];

  // ===========================================================================
  // Tick counter
  // ===========================================================================

  logic                  counting;
  logic [PRESCALE_W-1:0] prescale_count;
  logic                  tick;
  logic [    TICK_W-1:0] now;

  // The count starts at one, so a prescale of zero ticks every cycle like one.
  assign tick = counting && (prescale_count >= prescale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_count <= PRESCALE_W'(1);
      now            <= '0;
    end else begin
      if (!counting || tick) prescale_count <= PRESCALE_W'(1);
      else prescale_count <= prescale_count + 1'b1;
      if (tick) now <= now + 1'b1;
    end
  end

  // ===========================================================================
  // Arming pipeline
  // ===========================================================================

  logic                 arm_valid;
  logic    [ QPN_W-1:0] arm_qpn;
  tmr_op_e              arm_kind;
  logic    [CODE_W-1:0] arm_code;
  logic                 delay_valid;
  logic    [ QPN_W-1:0] delay_qpn;
  tmr_op_e              delay_kind;
  logic    [TICK_W-1:0] delay_ticks;
  entry_t               write_entry;

  // a later command for the same QP cancels an arming still in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid   <= 1'b0;
      arm_qpn     <= '0;
      arm_kind    <= TMR_DISARM;
      arm_code    <= '0;
      delay_valid <= 1'b0;
      delay_qpn   <= '0;
      delay_kind  <= TMR_DISARM;
      delay_ticks <= '0;
    end else begin
      arm_valid <= accept && (cmd.op == TMR_ACK || cmd.op == TMR_RNR);
      if (accept) begin
        arm_qpn  <= cmd.qpn;
        arm_kind <= cmd.op;
        arm_code <= cmd.code;
      end

      delay_valid <= arm_valid && !(accept && cmd.qpn == arm_qpn);
      if (arm_valid) begin
        delay_qpn   <= arm_qpn;
        delay_kind  <= arm_kind;
        delay_ticks <= delay_plus_one(arm_kind, arm_code);
      end
    end
  end

  assign write_entry.kind     = delay_kind;
  assign write_entry.deadline = now + delay_ticks;

  // ===========================================================================
  // Armed bitmap
  // ===========================================================================

  logic [NUM_QP-1:0] armed;
  logic [ WORDS-1:0] word_armed;
  logic              armed_any;
  logic              armed_recent;
  logic              fire_load;
  logic [ QPN_W-1:0] scan_qpn;

  // An accepted command clears the bit in its own cycle and wins over a set
  // from the write of an older arming of the same QP. The summary lags by a
  // cycle, so a set keeps the unit active until the summary shows it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed        <= '0;
      word_armed   <= '0;
      armed_recent <= 1'b0;
    end else begin
      if (delay_valid) armed[delay_qpn] <= 1'b1;
      if (fire_load) armed[scan_qpn] <= 1'b0;
      if (accept) armed[cmd.qpn] <= 1'b0;

      for (int w = 0; w < WORDS; w++) begin
        word_armed[w] <= |armed[w*WORD_W+:WORD_W];
      end
      armed_recent <= delay_valid;
    end
  end

  assign armed_any = |word_armed;
  assign counting  = armed_any || armed_recent || arm_valid || delay_valid;

  // ===========================================================================
  // Deadline RAM
  // ===========================================================================

  logic               issue;
  logic [  QPN_W-1:0] issue_qpn;
  logic [ENTRY_W-1:0] ram_rdata;

  // arm writes take the port before the scanner
  lyr_ram_1p #(
      .DEPTH(NUM_QP),
      .WIDTH(ENTRY_W)
  ) u_deadline_ram (
      .clk  (clk),
      .ce   (delay_valid || issue),
      .we   (delay_valid),
      .addr (delay_valid ? delay_qpn : issue_qpn),
      .wdata(write_entry),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Scan rounds
  // ===========================================================================

  logic                  round_pending;
  logic                  in_round;
  logic                  round_start;
  logic [  WORD_IDX_W:0] next_word;
  logic [     WORDS-1:0] word_from_next;
  logic [     WORDS-1:0] word_candidates;
  logic [     WORDS-1:0] word_found;
  logic                  search;
  logic                  load_valid;
  logic [WORD_IDX_W-1:0] load_word;
  logic [    WORD_W-1:0] load_clear;
  logic [    WORD_W-1:0] mask;
  logic [WORD_IDX_W-1:0] mask_word;
  logic [    WORD_W-1:0] mask_clear;
  logic [    WORD_W-1:0] issue_bit;
  logic                  scan_busy;

  // A round walks the words in order and starts at most once per tick.
  assign round_start = !in_round && round_pending;

  // words at or after the next one, from the registered summary
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      word_from_next[w] = (WORD_IDX_W + 1)'(w) >= next_word;
    end
  end

  assign word_candidates = word_armed & word_from_next;
  assign word_found = word_candidates & (~word_candidates + 1'b1);
  assign search = in_round && !load_valid && (mask == '0);

  // A command in the cycle of a load is not yet in the bitmap word.
  assign load_clear = (accept && accept_word == load_word) ? accept_bit : '0;
  assign mask_clear = (accept && accept_word == mask_word) ? accept_bit : '0;

  // The next read is picked a cycle ahead into flops, to keep the RAM address
  // off the bit search. A pick whose bit was cleared since waits for a new one.
  assign issue = |(mask & issue_bit) && !scan_busy && !delay_valid && !fire_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_pending <= 1'b0;
      in_round      <= 1'b0;
      next_word     <= '0;
      load_valid    <= 1'b0;
      load_word     <= '0;
      mask          <= '0;
      mask_word     <= '0;
      issue_bit     <= '0;
      issue_qpn     <= '0;
    end else begin
      round_pending <= tick || (round_pending && !round_start);

      if (round_start) begin
        in_round  <= 1'b1;
        next_word <= '0;
      end else if (search) begin
        if (word_candidates == '0) begin
          in_round <= 1'b0;
        end else begin
          next_word <= (WORD_IDX_W + 1)'(word_index(word_found)) + 1'b1;
        end
      end

      load_valid <= search && (word_candidates != '0);
      if (search) load_word <= word_index(word_found);

      if (load_valid) begin
        mask      <= armed[load_word*WORD_W+:WORD_W] & ~load_clear;
        mask_word <= load_word;
      end else begin
        mask <= mask & ~mask_clear & ~(issue ? issue_bit : '0);
      end

      issue_bit <= lowest_bit(mask);
      issue_qpn <= {mask_word, bit_index(lowest_bit(mask))};
    end
  end

  // ===========================================================================
  // Deadline check
  // ===========================================================================

  logic                 read_valid;
  logic                 check_valid;
  logic                 decide_valid;
  logic                 scan_killed;
  logic                 kill_now;
  entry_t               read_entry;
  logic    [TICK_W-1:0] late_by;
  logic                 expired;
  tmr_op_e              scan_kind;

  // Reads are four cycles apart: issue, capture, compare and decide.
  assign scan_busy = read_valid || check_valid || decide_valid;
  assign kill_now  = scan_killed || (accept && cmd.qpn == scan_qpn);
  assign late_by   = now - read_entry.deadline;
  assign fire_load = decide_valid && expired && !kill_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      check_valid  <= 1'b0;
      decide_valid <= 1'b0;
      scan_qpn     <= '0;
      scan_killed  <= 1'b0;
      read_entry   <= '0;
      expired      <= 1'b0;
      scan_kind    <= TMR_DISARM;
    end else begin
      read_valid   <= issue;
      check_valid  <= read_valid;
      decide_valid <= check_valid;

      if (issue) begin
        scan_qpn    <= issue_qpn;
        scan_killed <= accept && cmd.qpn == issue_qpn;
      end else if (scan_busy) begin
        scan_killed <= kill_now;
      end

      if (read_valid) read_entry <= entry_t'(ram_rdata);
      if (check_valid) begin
        expired   <= !late_by[TICK_W-1];
        scan_kind <= read_entry.kind;
      end
    end
  end

  // ===========================================================================
  // Fire output
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_valid <= 1'b0;
      fire       <= '0;
    end else begin
      if (fire_load) begin
        fire_valid <= 1'b1;
        fire.qpn   <= scan_qpn;
        fire.kind  <= scan_kind;
      end else if (fire_ready) begin
        fire_valid <= 1'b0;
      end
    end
  end

  assign active = armed_any || armed_recent || arm_valid || delay_valid || in_round || load_valid
      || scan_busy || fire_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [TICK_W-1:0] shadow_deadline[NUM_QP];
  logic [TICK_W-1:0] shadow_late;

  assign shadow_late = now - shadow_deadline[scan_qpn];

  always_ff @(posedge clk) begin
    if (delay_valid) shadow_deadline[delay_qpn] <= write_entry.deadline;
  end

  // handshakes
  a_cmd_stable :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd))
  else $error("lyr_rtx_timer: command changed while waiting");
  a_cmd_op :
  assert property (cmd_valid |-> cmd.op inside {TMR_DISARM, TMR_ACK, TMR_RNR})
  else $error("lyr_rtx_timer: unknown command op %0d", cmd.op);
  a_fire_stable :
  assert property (fire_valid && !fire_ready |=> fire_valid && $stable(fire))
  else $error("lyr_rtx_timer: fire changed while stalled");

  // firing
  a_fire_armed :
  assert property (fire_load |-> armed[scan_qpn])
  else $error("lyr_rtx_timer: fire of unarmed QP %0d", scan_qpn);
  a_fire_deadline :
  assert property (fire_load |-> !shadow_late[TICK_W-1])
  else $error("lyr_rtx_timer: QP %0d fired before its deadline", scan_qpn);
  a_fire_slot_free :
  assert property (fire_load |-> !fire_valid)
  else $error("lyr_rtx_timer: fire loaded over a pending fire");

  // scanner
  a_read_spacing :
  assert property (issue |=> !issue [* 3])
  else $error("lyr_rtx_timer: deadline reads closer than four cycles");
  a_read_armed :
  assert property (issue |-> armed[issue_qpn])
  else $error("lyr_rtx_timer: read of unarmed QP %0d", issue_qpn);
  a_issue_word :
  assert property (issue |-> issue_qpn[QPN_W-1:BIT_IDX_W] == mask_word)
  else $error("lyr_rtx_timer: read picked from a stale scan word");
  a_mask_armed :
  assert property (!load_valid |-> (mask & ~armed[mask_word*WORD_W+:WORD_W]) == '0)
  else $error("lyr_rtx_timer: scan word holds an unarmed QP");
  a_idle_quiet :
  assert property (!active |-> !tick && !issue && !delay_valid)
  else $error("lyr_rtx_timer: activity while idle");
`endif

endmodule
