// =============================================================================
// lyr_ram_1p.sv : single-port RAM wrapper
// =============================================================================

module lyr_ram_1p #(
    parameter int    DEPTH  = 1024,
    parameter int    WIDTH  = 64,
    // auto, flops, fakeram7_256x256, fakeram_256x128 or fakeram7_2048x39
    parameter string MACRO  = "auto",
    // commands registered ahead of the macro pins, one copy per macro row
    parameter bit    STAGED = 1'b0,
    // write enables, one per equal slice of the word
    parameter int    LANES  = 1,
    localparam int   ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic [ LANES-1:0] we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ===========================================================================
  // Mapping
  // ===========================================================================

  localparam int FAMILY_NONE = -1;
  localparam int FAMILY_FLOPS = 0;
  localparam int FAMILY_256X256 = 1;
  localparam int FAMILY_256X128 = 2;
  localparam int FAMILY_2048X39 = 3;

  localparam int FLOP_LIMIT_BITS = 4096;

  localparam int LANE_W = WIDTH / LANES;

  // macro footprints from the LEF, in units of 0.01 um^2
  localparam int AREA_256X256 = 279300;
  localparam int AREA_256X128 = 140448;
  localparam int AREA_2048X39 = 338698;

  function automatic int macro_words(input int family);
    case (family)
      FAMILY_256X256: return 256;
      FAMILY_256X128: return 256;
      FAMILY_2048X39: return 2048;
      default: return 1;
    endcase
  endfunction

  function automatic int macro_bits(input int family);
    case (family)
      FAMILY_256X256: return 256;
      FAMILY_256X128: return 128;
      FAMILY_2048X39: return 39;
      default: return 1;
    endcase
  endfunction

  function automatic int macro_area(input int family);
    case (family)
      FAMILY_256X256: return AREA_256X256;
      FAMILY_256X128: return AREA_256X128;
      FAMILY_2048X39: return AREA_2048X39;
      default: return 0;
    endcase
  endfunction

  function automatic int tile_count(input int family);
    return ((DEPTH + macro_words(family) - 1) / macro_words(family)) *
        ((WIDTH + macro_bits(family) - 1) / macro_bits(family));
  endfunction

  // smallest total footprint, fewer macros on a tie
  function automatic int cheapest_family();
    int best;
    best = FAMILY_256X256;
    for (int family = FAMILY_256X128; family <= FAMILY_2048X39; family++) begin
      if (tile_count(
              family
          ) * macro_area(
              family
          ) < tile_count(
              best
          ) * macro_area(
              best
          ) || (tile_count(
              family
          ) * macro_area(
              family
          ) == tile_count(
              best
          ) * macro_area(
              best
          ) && tile_count(
              family
          ) < tile_count(
              best
          )))
        best = family;
    end
    return best;
  endfunction

  function automatic int named_family(input string name);
    if (name == "flops") return FAMILY_FLOPS;
    if (name == "fakeram7_256x256") return FAMILY_256X256;
    if (name == "fakeram_256x128") return FAMILY_256X128;
    if (name == "fakeram7_2048x39") return FAMILY_2048X39;
    if (name == "auto")
      return (DEPTH * WIDTH <= FLOP_LIMIT_BITS) ? FAMILY_FLOPS : cheapest_family();
    return FAMILY_NONE;
  endfunction

`ifdef LYR_ASAP7
  localparam int FAMILY = named_family(MACRO);
`else
  localparam int FAMILY = (named_family(MACRO) == FAMILY_NONE) ? FAMILY_NONE : FAMILY_FLOPS;
`endif

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Read data appears on rdata exactly one cycle after a cycle with ce high
  // and every we low, in every mapping. After a cycle without a read its value
  // is not defined, so a caller that needs it later must register it.
  // Staged, every command waits a cycle in a register, so read data appears
  // two cycles after the command.

  logic              cmd_ce;
  logic [ LANES-1:0] cmd_we;
  logic [ADDR_W-1:0] cmd_addr;
  logic [ WIDTH-1:0] cmd_wdata;

  if (STAGED) begin : g_staged
    // The enables load in every cycle, so they are known after the first
    // clock edge in reset, although the wrapper has no reset of its own.
    always_ff @(posedge clk) begin
      cmd_ce <= ce;
      cmd_we <= ce ? we : '0;
      if (ce) begin
        cmd_addr  <= addr;
        cmd_wdata <= wdata;
      end
    end
  end else begin : g_direct
    assign cmd_ce    = ce;
    assign cmd_we    = we;
    assign cmd_addr  = addr;
    assign cmd_wdata = wdata;
  end

  if (FAMILY == FAMILY_NONE) begin : g_bad_macro
    $error("lyr_ram_1p: unknown MACRO %s", MACRO);
  end

  if (LANES < 1 || WIDTH % LANES != 0) begin : g_bad_lanes
    $error("lyr_ram_1p: width %0d does not split into %0d lanes", WIDTH, LANES);
  end

  if (FAMILY == FAMILY_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // an address past a depth that is not a power of two reads as zero
    always_ff @(posedge clk) begin
      if (cmd_ce && cmd_we == '0) rdata <= (32'(cmd_addr) < DEPTH) ? mem[cmd_addr] : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (cmd_ce && cmd_we[lane] && 32'(cmd_addr) < DEPTH) begin
          mem[cmd_addr][lane*LANE_W+:LANE_W] <= cmd_wdata[lane*LANE_W+:LANE_W];
        end
      end
    end

  end

`ifdef LYR_ASAP7
  if (FAMILY > FAMILY_FLOPS) begin : g_macros

    localparam int WORDS = macro_words(FAMILY);
    localparam int BITS = macro_bits(FAMILY);
    localparam int TILE_ADDR_W = $clog2(WORDS);
    localparam int ROWS = (DEPTH + WORDS - 1) / WORDS;
    localparam int COLS = (WIDTH + BITS - 1) / BITS;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int ROW_SLOTS = 2 ** ROW_W;
    localparam int WIDE_ADDR_W = ADDR_W + TILE_ADDR_W;
    localparam int LINE_W = COLS * BITS;

    // A macro has one write enable and no bit mask, so a lane must cover
    // whole macro columns.
    if (LANES > 1 && LANE_W % BITS != 0) begin : g_bad_lane_width
      $error("lyr_ram_1p: lane width %0d is not a multiple of the %0d-bit macro", LANE_W, BITS);
    end

    logic [WIDE_ADDR_W-1:0] addr_wide;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] read_row;
    logic [     LINE_W-1:0] wdata_line;
    logic [     LINE_W-1:0] rdata_line     [ROW_SLOTS];
    logic [     LINE_W-1:0] rdata_selected;

    // address split
    assign addr_wide = WIDE_ADDR_W'(addr);
    assign tile_addr = addr_wide[TILE_ADDR_W-1:0];
    assign row       = ROW_W'(addr_wide >> TILE_ADDR_W);

    // zero pad for the last column
    always_comb begin
      wdata_line            = '0;
      wdata_line[WIDTH-1:0] = wdata;
    end

    // read row, held for the output mux
    always_ff @(posedge clk) begin
      if (cmd_ce && cmd_we == '0) read_row <= ROW_W'(WIDE_ADDR_W'(cmd_addr) >> TILE_ADDR_W);
    end

    // Macro tiles. Staged, each row loads its own copy of a command, to keep
    // the load on each flop small across a spread-out array.
    for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_row
      if (r < ROWS) begin : g_used
        logic [      LANES-1:0] row_ce;
        logic [      LANES-1:0] row_we;
        logic [TILE_ADDR_W-1:0] row_addr;
        logic [     LINE_W-1:0] row_wdata;
        logic [      LANES-1:0] lane_ce;

        // a lane that a write leaves stays idle
        for (genvar l = 0; l < LANES; l++) begin : g_lane_ce
          assign lane_ce[l] = ce && row == ROW_W'(r) && (we == '0 || we[l]);
        end

        if (STAGED) begin : g_staged
          always_ff @(posedge clk) begin
            row_ce <= lane_ce;
            row_we <= (ce && row == ROW_W'(r)) ? we : '0;
            if (ce && row == ROW_W'(r)) begin
              row_addr  <= tile_addr;
              row_wdata <= wdata_line;
            end
          end
        end else begin : g_direct
          assign row_ce = lane_ce;
          assign row_we = we;
          assign row_addr = tile_addr;
          assign row_wdata = wdata_line;
        end

        for (genvar c = 0; c < COLS; c++) begin : g_col
          localparam int LANE = (c * BITS) / LANE_W;

          logic col_ce;
          logic col_we;

          assign col_ce = row_ce[LANE];
          assign col_we = row_we[LANE];

          if (FAMILY == FAMILY_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (col_ce),
                .we_in  (col_we),
                .addr_in(row_addr),
                .wd_in  (row_wdata[c*BITS+:BITS]),
                .rd_out (rdata_line[r][c*BITS+:BITS])
            );
          end else if (FAMILY == FAMILY_256X128) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (col_ce),
                .we_in  (col_we),
                .addr_in(row_addr),
                .wd_in  (row_wdata[c*BITS+:BITS]),
                .rd_out (rdata_line[r][c*BITS+:BITS])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (col_ce),
                .we_in  (col_we),
                .addr_in(row_addr),
                .wd_in  (row_wdata[c*BITS+:BITS]),
                .rd_out (rdata_line[r][c*BITS+:BITS])
            );
          end
        end
      end else begin : g_empty
        assign rdata_line[r] = '0;
      end
    end

    // output mux
    assign rdata_selected = rdata_line[read_row];
    assign rdata          = rdata_selected[WIDTH-1:0];

    // write data that only the flop mapping uses
    logic unused_cmd;
    assign unused_cmd = ^{cmd_wdata};

    if (LINE_W > WIDTH) begin : g_pad
      logic [LINE_W-WIDTH-1:0] rdata_pad_unused;
      assign rdata_pad_unused = rdata_selected[LINE_W-1:WIDTH];
    end

  end
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_W) begin : g_range_check
    a_addr_in_range :
    assert property (@(posedge clk) ce |-> addr < ADDR_W'(DEPTH))
    else $error("lyr_ram_1p: address %0d past depth %0d", addr, DEPTH);
  end
`endif

endmodule
