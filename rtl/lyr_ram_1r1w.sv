// =============================================================================
// lyr_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module lyr_ram_1r1w #(
    parameter int    DEPTH  = 256,
    parameter int    WIDTH  = 256,
    // auto, flops, fakeregfile_128x64 or fakeregfile_64x64
    parameter string MACRO  = "auto",
    // commands registered ahead of the macro pins, one copy per macro row
    parameter bit    STAGED = 1'b0,
    localparam int   ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // ===========================================================================
  // Mapping
  // ===========================================================================

  localparam int FAMILY_NONE = -1;
  localparam int FAMILY_FLOPS = 0;
  localparam int FAMILY_128X64 = 1;
  localparam int FAMILY_64X64 = 2;

  localparam int FLOP_LIMIT_BITS = 4096;

  // macro footprints from the LEF, in units of 0.01 um^2
  localparam int AREA_128X64 = 28090;
  localparam int AREA_64X64 = 23408;

  localparam int MACRO_BITS = 64;

  function automatic int macro_words(input int family);
    case (family)
      FAMILY_128X64: return 128;
      FAMILY_64X64: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int macro_area(input int family);
    case (family)
      FAMILY_128X64: return AREA_128X64;
      FAMILY_64X64: return AREA_64X64;
      default: return 0;
    endcase
  endfunction

  function automatic int tile_count(input int family);
    return ((DEPTH + macro_words(family) - 1) / macro_words(family)) *
        ((WIDTH + MACRO_BITS - 1) / MACRO_BITS);
  endfunction

  // smallest total footprint, fewer macros on a tie
  function automatic int cheapest_family();
    int deep_cost;
    int shallow_cost;
    deep_cost    = tile_count(FAMILY_128X64) * AREA_128X64;
    shallow_cost = tile_count(FAMILY_64X64) * AREA_64X64;
    if (shallow_cost < deep_cost) return FAMILY_64X64;
    if (shallow_cost == deep_cost && tile_count(FAMILY_64X64) < tile_count(FAMILY_128X64))
      return FAMILY_64X64;
    return FAMILY_128X64;
  endfunction

  function automatic int named_family(input string name);
    if (name == "flops") return FAMILY_FLOPS;
    if (name == "fakeregfile_128x64") return FAMILY_128X64;
    if (name == "fakeregfile_64x64") return FAMILY_64X64;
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

  // Read data appears on rdata exactly one cycle after a cycle with re high,
  // in every mapping, and is not defined after a cycle without a read. A read
  // of the address being written in the same cycle returns the old word.
  // Staged, every command waits a cycle in a register, so read data appears
  // two cycles after the command. A read then returns the word of a write
  // commanded in the same cycle, taken from the write register.

  logic              cmd_re;
  logic [ADDR_W-1:0] cmd_raddr;
  logic              cmd_we;
  logic [ADDR_W-1:0] cmd_waddr;
  logic [ WIDTH-1:0] cmd_wdata;
  logic [ WIDTH-1:0] store_rdata;

  if (STAGED) begin : g_staged
    logic             landed;
    logic [WIDTH-1:0] landed_data;

    always_ff @(posedge clk) begin
      cmd_re <= re;
      cmd_we <= we;
      if (re) cmd_raddr <= raddr;
      if (we) begin
        cmd_waddr <= waddr;
        cmd_wdata <= wdata;
      end
      if (cmd_re) begin
        landed      <= cmd_we && cmd_waddr == cmd_raddr;
        landed_data <= cmd_wdata;
      end
    end

    assign rdata = landed ? landed_data : store_rdata;
  end else begin : g_direct
    assign cmd_re    = re;
    assign cmd_raddr = raddr;
    assign cmd_we    = we;
    assign cmd_waddr = waddr;
    assign cmd_wdata = wdata;
    assign rdata     = store_rdata;
  end

  if (FAMILY == FAMILY_NONE) begin : g_bad_macro
    $error("lyr_ram_1r1w: unknown MACRO %s", MACRO);
  end

  if (FAMILY == FAMILY_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // an address past a depth that is not a power of two reads as zero
    always_ff @(posedge clk) begin
      if (cmd_re) store_rdata <= (32'(cmd_raddr) < DEPTH) ? mem[cmd_raddr] : '0;
    end

    always_ff @(posedge clk) begin
      if (cmd_we && 32'(cmd_waddr) < DEPTH) mem[cmd_waddr] <= cmd_wdata;
    end

  end

`ifdef LYR_ASAP7
  if (FAMILY > FAMILY_FLOPS) begin : g_macros

    localparam int WORDS = macro_words(FAMILY);
    localparam int TILE_ADDR_W = $clog2(WORDS);
    localparam int ROWS = (DEPTH + WORDS - 1) / WORDS;
    localparam int COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int ROW_SLOTS = 2 ** ROW_W;
    localparam int WIDE_ADDR_W = ADDR_W + TILE_ADDR_W;
    localparam int LINE_W = COLS * MACRO_BITS;

    logic [WIDE_ADDR_W-1:0] raddr_wide;
    logic [WIDE_ADDR_W-1:0] waddr_wide;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [      ROW_W-1:0] read_row;
    logic [      ROW_W-1:0] write_row;
    logic [      ROW_W-1:0] read_row_q;
    logic [     LINE_W-1:0] wdata_line;
    logic [     LINE_W-1:0] rdata_line     [ROW_SLOTS];
    logic [     LINE_W-1:0] rdata_selected;

    // address split
    assign raddr_wide = WIDE_ADDR_W'(raddr);
    assign waddr_wide = WIDE_ADDR_W'(waddr);
    assign tile_raddr = raddr_wide[TILE_ADDR_W-1:0];
    assign tile_waddr = waddr_wide[TILE_ADDR_W-1:0];
    assign read_row   = ROW_W'(raddr_wide >> TILE_ADDR_W);
    assign write_row  = ROW_W'(waddr_wide >> TILE_ADDR_W);

    // zero pad for the last column
    always_comb begin
      wdata_line            = '0;
      wdata_line[WIDTH-1:0] = wdata;
    end

    // read row, held for the output mux
    always_ff @(posedge clk) begin
      if (cmd_re) read_row_q <= ROW_W'(WIDE_ADDR_W'(cmd_raddr) >> TILE_ADDR_W);
    end

    // Macro tiles, always written whole. Staged, each row loads its own copy
    // of a command, to keep the load on each flop small across a spread-out
    // array.
    for (genvar r = 0; r < ROW_SLOTS; r++) begin : g_row
      if (r < ROWS) begin : g_used
        logic                   row_re;
        logic                   row_we;
        logic [TILE_ADDR_W-1:0] row_raddr;
        logic [TILE_ADDR_W-1:0] row_waddr;
        logic [     LINE_W-1:0] row_wdata;

        if (STAGED) begin : g_staged
          always_ff @(posedge clk) begin
            row_re <= re && read_row == ROW_W'(r);
            row_we <= we && write_row == ROW_W'(r);
            if (re && read_row == ROW_W'(r)) row_raddr <= tile_raddr;
            if (we && write_row == ROW_W'(r)) begin
              row_waddr <= tile_waddr;
              row_wdata <= wdata_line;
            end
          end
        end else begin : g_direct
          assign row_re    = re && read_row == ROW_W'(r);
          assign row_we    = we && write_row == ROW_W'(r);
          assign row_raddr = tile_raddr;
          assign row_waddr = tile_waddr;
          assign row_wdata = wdata_line;
        end

        for (genvar c = 0; c < COLS; c++) begin : g_col
          if (FAMILY == FAMILY_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (row_raddr),
                .rdata_out(rdata_line[r][c*MACRO_BITS+:MACRO_BITS]),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (row_waddr),
                .wdata_in (row_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (row_raddr),
                .rdata_out(rdata_line[r][c*MACRO_BITS+:MACRO_BITS]),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (row_waddr),
                .wdata_in (row_wdata[c*MACRO_BITS+:MACRO_BITS]),
                .wmask_in ({MACRO_BITS{1'b1}})
            );
          end
        end
      end else begin : g_empty
        assign rdata_line[r] = '0;
      end
    end

    // output mux
    assign rdata_selected = rdata_line[read_row_q];
    assign store_rdata    = rdata_selected[WIDTH-1:0];

    // commands that only the flop mapping and the forwarding use
    logic unused_cmd;
    assign unused_cmd = ^{cmd_we, cmd_waddr, cmd_wdata};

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
    a_raddr_in_range :
    assert property (@(posedge clk) re |-> raddr < ADDR_W'(DEPTH))
    else $error("lyr_ram_1r1w: read address %0d past depth %0d", raddr, DEPTH);
    a_waddr_in_range :
    assert property (@(posedge clk) we |-> waddr < ADDR_W'(DEPTH))
    else $error("lyr_ram_1r1w: write address %0d past depth %0d", waddr, DEPTH);
  end
`endif

endmodule
