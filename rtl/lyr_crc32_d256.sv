// =============================================================================
// lyr_crc32_d256.sv : CRC-32 over 256-bit beats with byte enables
// =============================================================================

module lyr_crc32_d256
  import lyr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    input logic              in_valid,
    input logic              in_sof,
    input logic              in_eof,
    input logic [KEEP_W-1:0] in_keep,
    input logic [DATA_W-1:0] in_data,

    output logic        out_valid,
    output logic [31:0] out_crc
);

  // ===========================================================================
  // Matrices
  // ===========================================================================

  localparam int CRC_W = 32;
  localparam int LANE_W = $clog2(KEEP_W);
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;

  typedef logic [CRC_W-1:0][DATA_W-1:0] beat_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef logic [KEEP_W-1:0][CRC_W-1:0] init_table_t;

  // one zero bit into the reflected register, and its inverse
  function automatic logic [CRC_W-1:0] shift_bit(input logic [CRC_W-1:0] value);
    return (value >> 1) ^ (value[0] ? POLY : '0);
  endfunction

  function automatic logic [CRC_W-1:0] unshift_bit(input logic [CRC_W-1:0] value);
    logic [CRC_W-2:0] prior;
    prior = value[CRC_W-2:0] ^ (value[CRC_W-1] ? POLY[CRC_W-2:0] : '0);
    return {prior, value[CRC_W-1]};
  endfunction

  // Row i of the beat matrix selects the data bits that reach CRC bit i when a
  // full beat enters a zero register. Its first 32 columns are also the state
  // matrix, since a state bit acts like the data bit it lines up with.
  function automatic beat_matrix_t beat_rows();
    beat_matrix_t             rows;
    logic         [CRC_W-1:0] column;
    column = POLY;
    for (int bit_index = DATA_W - 1; bit_index >= 0; bit_index--) begin
      for (int row = 0; row < CRC_W; row++) rows[row][bit_index] = column[row];
      column = shift_bit(column);
    end
    return rows;
  endfunction

  // initial value advanced over the lanes from the first valid lane to the end
  function automatic init_table_t init_terms();
    init_table_t             terms;
    logic        [CRC_W-1:0] value;
    value = INIT;
    for (int lane = KEEP_W - 1; lane >= 0; lane--) begin
      for (int step = 0; step < 8; step++) value = shift_bit(value);
      terms[lane] = value;
    end
    return terms;
  endfunction

  // takes back a run of trailing zero bytes
  function automatic state_matrix_t undo_rows(input int bytes);
    state_matrix_t    rows;
    logic [CRC_W-1:0] column;
    for (int col = 0; col < CRC_W; col++) begin
      column = CRC_W'(1) << col;
      for (int step = 0; step < 8 * bytes; step++) column = unshift_bit(column);
      for (int row = 0; row < CRC_W; row++) rows[row][col] = column[row];
    end
    return rows;
  endfunction

  function automatic logic [CRC_W-1:0] times_beat(input beat_matrix_t rows,
                                                  input logic [DATA_W-1:0] value);
    logic [CRC_W-1:0] result;
    for (int row = 0; row < CRC_W; row++) result[row] = ^(rows[row] & value);
    return result;
  endfunction

  function automatic logic [CRC_W-1:0] times_state(input state_matrix_t rows,
                                                   input logic [CRC_W-1:0] value);
    logic [CRC_W-1:0] result;
    for (int row = 0; row < CRC_W; row++) result[row] = ^(rows[row] & value);
    return result;
  endfunction

  localparam beat_matrix_t BEAT_ROWS = beat_rows();
  localparam init_table_t INIT_TERMS = init_terms();
  localparam state_matrix_t UNDO_1 = undo_rows(1);
  localparam state_matrix_t UNDO_2 = undo_rows(2);
  localparam state_matrix_t UNDO_3 = undo_rows(3);
  localparam state_matrix_t UNDO_4 = undo_rows(4);
  localparam state_matrix_t UNDO_8 = undo_rows(8);
  localparam state_matrix_t UNDO_16 = undo_rows(16);

  function automatic state_matrix_t state_rows();
    state_matrix_t rows;
    for (int row = 0; row < CRC_W; row++) rows[row] = BEAT_ROWS[row][CRC_W-1:0];
    return rows;
  endfunction

  localparam state_matrix_t STATE_ROWS = state_rows();

  // ===========================================================================
  // Stage 1: mask and lane counts
  // ===========================================================================

  logic [DATA_W-1:0] masked;
  logic [LANE_W-1:0] lead;
  logic [LANE_W-1:0] trail;

  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++)
    masked[8*lane+:8] = in_keep[lane] ? in_data[8*lane+:8] : 8'h00;
  end

  always_comb begin
    lead  = '0;
    trail = '0;
    for (int lane = KEEP_W - 1; lane >= 0; lane--) begin
      if (in_keep[lane]) lead = LANE_W'(lane);
    end
    for (int lane = 0; lane < KEEP_W; lane++) begin
      if (in_keep[lane]) trail = LANE_W'(KEEP_W - 1 - lane);
    end
  end

  logic              s1_valid;
  logic              s1_sof;
  logic              s1_eof;
  logic [LANE_W-1:0] s1_lead;
  logic [LANE_W-1:0] s1_trail;
  logic [DATA_W-1:0] s1_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_sof   <= 1'b0;
      s1_eof   <= 1'b0;
      s1_lead  <= '0;
      s1_trail <= '0;
    end else begin
      s1_valid <= in_valid;
      if (in_valid) begin
        s1_sof   <= in_sof;
        s1_eof   <= in_eof;
        s1_lead  <= lead;
        s1_trail <= trail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) s1_data <= masked;
  end

  // ===========================================================================
  // Stage 2: beat contribution
  // ===========================================================================

  logic              s2_valid;
  logic              s2_sof;
  logic              s2_eof;
  logic [LANE_W-1:0] s2_trail;
  logic [ CRC_W-1:0] s2_term;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_sof   <= 1'b0;
      s2_eof   <= 1'b0;
      s2_trail <= '0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_sof   <= s1_sof;
        s2_eof   <= s1_eof;
        s2_trail <= s1_trail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) s2_term <= times_beat(BEAT_ROWS, s1_data) ^ (s1_sof ? INIT_TERMS[s1_lead] : '0);
  end

  // ===========================================================================
  // Stage 3: running register
  // ===========================================================================

  // The register runs as if every beat were full. The zero bytes that a
  // partial last beat adds are taken back in stages 4 and 5.
  logic [ CRC_W-1:0] state;
  logic              s3_valid;
  logic [LANE_W-1:0] s3_trail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= '0;
      s3_valid <= 1'b0;
      s3_trail <= '0;
    end else begin
      s3_valid <= s2_valid & s2_eof;
      if (s2_valid) begin
        state    <= (s2_sof ? '0 : times_state(STATE_ROWS, state)) ^ s2_term;
        s3_trail <= s2_trail;
      end
    end
  end

  // ===========================================================================
  // Stages 4 and 5: trailing byte correction
  // ===========================================================================

  logic [CRC_W-1:0] undo_wide;
  logic [CRC_W-1:0] undo_four;
  logic [CRC_W-1:0] undo_narrow;
  logic [CRC_W-1:0] s4_state;
  logic             s4_valid;
  logic             s4_four;
  logic [      3:0] s4_fine;

  always_comb begin
    undo_wide = state;
    if (s3_trail[4]) undo_wide = times_state(UNDO_16, undo_wide);
    if (s3_trail[3]) undo_wide = times_state(UNDO_8, undo_wide);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_four  <= 1'b0;
      s4_fine  <= 4'b0001;
    end else begin
      s4_valid <= s3_valid;
      if (s3_valid) begin
        s4_four <= s3_trail[2];
        s4_fine <= 4'b0001 << s3_trail[1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) s4_state <= undo_wide;
  end

  // The last zero to three bytes are taken back by one of four products,
  // formed side by side and picked by a one-hot code, so that stage 5 holds
  // two matrix products in series rather than three.
  always_comb begin
    undo_four = s4_four ? times_state(UNDO_4, s4_state) : s4_state;
    undo_narrow = ({CRC_W{s4_fine[0]}} & undo_four) |
        ({CRC_W{s4_fine[1]}} & times_state(UNDO_1, undo_four)) |
        ({CRC_W{s4_fine[2]}} & times_state(UNDO_2, undo_four)) |
        ({CRC_W{s4_fine[3]}} & times_state(UNDO_3, undo_four));
  end

  // the result holds until the next frame ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_crc   <= '0;
    end else begin
      out_valid <= s4_valid;
      if (s4_valid) out_crc <= ~undo_narrow;
    end
  end

  assign busy = s1_valid | s2_valid | s3_valid | s4_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (in_valid) in_frame <= ~in_eof;
  end

  a_keep_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_keep != '0)
  else $error("lyr_crc32_d256: beat without bytes");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid |-> ((in_keep >> lead) & ((in_keep >> lead) + 1'b1)) == '0)
  else $error("lyr_crc32_d256: byte enables not contiguous");

  a_middle_full_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_sof |-> in_keep[0])
  else $error("lyr_crc32_d256: a beat after the first starts past lane 0");

  a_middle_full_end :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_eof |-> in_keep[KEEP_W-1])
  else $error("lyr_crc32_d256: a beat before the last ends short");

  a_fine_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(s4_fine))
  else $error("lyr_crc32_d256: trailing byte code not one-hot");

  // a start of frame may abandon an open frame
  a_continuation :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_sof |-> in_frame)
  else $error("lyr_crc32_d256: beat outside a frame");
`endif

endmodule
