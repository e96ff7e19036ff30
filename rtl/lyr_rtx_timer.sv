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
  localparam int HALF_W = TICK_W / 2;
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

  // lowest set bit, through a prefix OR of the bits below each one
  function automatic logic [WORD_W-1:0] lowest_bit(input logic [WORD_W-1:0] bits);
    logic [WORD_W-1:0] below;
    below = bits << 1;
    for (int step = 1; step < WORD_W; step *= 2) below |= below << step;
    return bits & ~below;
  endfunction

  function automatic logic [WORDS-1:0] lowest_word(input logic [WORDS-1:0] words);
    logic [WORDS-1:0] below;
    below = words << 1;
    for (int step = 1; step < WORDS; step *= 2) below |= below << step;
    return words & ~below;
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
  logic [PRESCALE_W-1:0] prescale_reload;
  logic [PRESCALE_W-1:0] prescale_left;
  logic                  tick;
  logic [    HALF_W-1:0] now_low;
  logic [    HALF_W-1:0] now_high;
  logic [    TICK_W-1:0] now;

  // The prescaler counts down to a tick at zero and reloads, so a new prescale
  // applies from the next tick. A first tick early by a stale reload is covered
  // by the extra tick in every deadline.
  assign tick = counting && (prescale_left == '0);
  assign now  = {now_high, now_low};

  // The count is split in halves to keep the increment chain short. The high
  // half adds its own one, selected by the low half wrapping.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_reload <= '0;
      prescale_left   <= '0;
      now_low         <= '0;
      now_high        <= '0;
    end else begin
      prescale_reload <= (prescale == '0) ? '0 : prescale - 1'b1;
      if (!counting || tick) prescale_left <= prescale_reload;
      else prescale_left <= prescale_left - 1'b1;
      if (tick) now_low <= now_low + 1'b1;
      if (tick && &now_low) now_high <= now_high + 1'b1;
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
  logic                 sum_valid;
  logic    [ QPN_W-1:0] sum_qpn;
  tmr_op_e              sum_kind;
  logic    [  HALF_W:0] sum_low;
  logic    [HALF_W-1:0] sum_now_high;
  logic    [HALF_W-1:0] sum_delay_high;
  logic                 write_valid;
  logic    [ QPN_W-1:0] write_qpn;
  entry_t               write_entry;

  // A later command for the same QP cancels an arming still in flight. The
  // deadline sum is split over two stages, low half with its carry first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_valid      <= 1'b0;
      arm_qpn        <= '0;
      arm_kind       <= TMR_DISARM;
      arm_code       <= '0;
      delay_valid    <= 1'b0;
      delay_qpn      <= '0;
      delay_kind     <= TMR_DISARM;
      delay_ticks    <= '0;
      sum_valid      <= 1'b0;
      sum_qpn        <= '0;
      sum_kind       <= TMR_DISARM;
      sum_low        <= '0;
      sum_now_high   <= '0;
      sum_delay_high <= '0;
      write_valid    <= 1'b0;
      write_qpn      <= '0;
      write_entry    <= '0;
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

      sum_valid <= delay_valid && !(accept && cmd.qpn == delay_qpn);
      if (delay_valid) begin
        sum_qpn        <= delay_qpn;
        sum_kind       <= delay_kind;
        sum_low        <= {1'b0, now_low} + {1'b0, delay_ticks[HALF_W-1:0]};
        sum_now_high   <= now_high;
        sum_delay_high <= delay_ticks[TICK_W-1:HALF_W];
      end

      write_valid <= sum_valid && !(accept && cmd.qpn == sum_qpn);
      if (sum_valid) begin
        write_qpn <= sum_qpn;
        write_entry.kind <= sum_kind;
        write_entry.deadline <= {
          sum_now_high + sum_delay_high + HALF_W'(sum_low[HALF_W]), sum_low[HALF_W-1:0]
        };
      end
    end
  end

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
      if (write_valid) armed[write_qpn] <= 1'b1;
      if (fire_load) armed[scan_qpn] <= 1'b0;
      if (accept) armed[cmd.qpn] <= 1'b0;

      for (int w = 0; w < WORDS; w++) begin
        word_armed[w] <= |armed[w*WORD_W+:WORD_W];
      end
      armed_recent <= write_valid;
    end
  end

  assign armed_any = |word_armed;
  assign counting  = armed_any || armed_recent || arm_valid || delay_valid || sum_valid
      || write_valid;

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
      .ce   (write_valid || issue),
      .we   (write_valid),
      .addr (write_valid ? write_qpn : issue_qpn),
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
  assign word_found = lowest_word(word_candidates);
  assign search = in_round && !load_valid && (mask == '0);

  // A command in the cycle of a load is not yet in the bitmap word.
  assign load_clear = (accept && accept_word == load_word) ? accept_bit : '0;
  assign mask_clear = (accept && accept_word == mask_word) ? accept_bit : '0;

  // The next read is picked a cycle ahead into flops, to keep the RAM address
  // off the bit search. A pick whose bit was cleared since waits for a new one.
  assign issue = |(mask & issue_bit) && !scan_busy && !write_valid && !fire_valid;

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
  logic    [HALF_W-1:0] late_high;
  logic                 late_borrow;
  logic                 late_sign;
  tmr_op_e              scan_kind;

  // Reads are four cycles apart: issue, capture, compare and decide. The
  // deadline has passed when now less the deadline is not negative modulo
  // 2^36. The halves are compared in the check cycle, and the borrow from the
  // low half reaches the sign bit only when the rest of the high difference
  // is zero.
  assign scan_busy = read_valid || check_valid || decide_valid;
  assign kill_now  = scan_killed || (accept && cmd.qpn == scan_qpn);
  assign late_sign = late_high[HALF_W-1] ^ (late_borrow && late_high[HALF_W-2:0] == '0);
  assign fire_load = decide_valid && !late_sign && !kill_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      check_valid  <= 1'b0;
      decide_valid <= 1'b0;
      scan_qpn     <= '0;
      scan_killed  <= 1'b0;
      read_entry   <= '0;
      late_high    <= '0;
      late_borrow  <= 1'b0;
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
        late_high   <= now_high - read_entry.deadline[TICK_W-1:HALF_W];
        late_borrow <= now_low < read_entry.deadline[HALF_W-1:0];
        scan_kind   <= read_entry.kind;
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

  assign active = armed_any || armed_recent || arm_valid || delay_valid || sum_valid || write_valid
      || in_round || load_valid || scan_busy || fire_valid;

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
    if (write_valid) shadow_deadline[write_qpn] <= write_entry.deadline;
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
  assert property (!active |-> !tick && !issue && !write_valid)
  else $error("lyr_rtx_timer: activity while idle");
`endif

endmodule
