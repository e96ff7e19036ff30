// =============================================================================
// tb_gates_reset.sv : netlist reset from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_gates_reset;
  import lyr_pkg::*;

  localparam realtime HALF_PERIOD = 0.870ns;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 2000;
  localparam int APB_TIMEOUT = 16;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                  clk;
  logic                  rst_n;

  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [    ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [AXI_USER_W-1:0] m_axi_awuser;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [    DATA_W-1:0] m_axi_wdata;
  logic [    KEEP_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [    ADDR_W-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic [AXI_USER_W-1:0] m_axi_aruser;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [    DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;

  logic                  s_apb_psel;
  logic                  s_apb_penable;
  logic                  s_apb_pwrite;
  logic [APB_ADDR_W-1:0] s_apb_paddr;
  logic [APB_DATA_W-1:0] s_apb_pwdata;
  logic [           3:0] s_apb_pstrb;
  logic [           2:0] s_apb_pprot;
  logic                  s_apb_pready;
  logic [APB_DATA_W-1:0] s_apb_prdata;
  logic                  s_apb_pslverr;

  logic [    DATA_W-1:0] m_axis_tx_tdata;
  logic [    KEEP_W-1:0] m_axis_tx_tkeep;
  logic                  m_axis_tx_tlast;
  logic                  m_axis_tx_tvalid;
  logic                  m_axis_tx_tready;

  logic [     REC_W-1:0] s_axis_rec_tdata;
  logic                  s_axis_rec_tvalid;
  logic                  s_axis_rec_tready;

  logic                  irq;

  lyr_rnic_tx u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awuser     (m_axi_awuser),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_aruser     (m_axi_aruser),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_tx_tkeep  (m_axis_tx_tkeep),
      .m_axis_tx_tlast  (m_axis_tx_tlast),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tready (m_axis_tx_tready),
      .s_axis_rec_tdata (s_axis_rec_tdata),
      .s_axis_rec_tvalid(s_axis_rec_tvalid),
      .s_axis_rec_tready(s_axis_rec_tready),
      .irq              (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  int cycle;
  int failures;
  bit checking;

  task automatic expect_known(input string name, input logic value);
    if ($isunknown(value)) begin
      failures++;
      if (failures <= 40) $error("%s is %b at cycle %0d", name, value, cycle);
    end
  endtask

  task automatic check_outputs();
    expect_known("m_axi_awvalid", m_axi_awvalid);
    expect_known("m_axi_wvalid", m_axi_wvalid);
    expect_known("m_axi_bready", m_axi_bready);
    expect_known("m_axi_arvalid", m_axi_arvalid);
    expect_known("m_axi_rready", m_axi_rready);
    expect_known("s_apb_pready", s_apb_pready);
    expect_known("s_apb_pslverr", s_apb_pslverr);
    expect_known("m_axis_tx_tvalid", m_axis_tx_tvalid);
    expect_known("s_axis_rec_tready", s_axis_rec_tready);
    expect_known("irq", irq);

    // last flags count only with their valid
    if (m_axi_wvalid === 1'b1) expect_known("m_axi_wlast", m_axi_wlast);
    if (m_axis_tx_tvalid === 1'b1) expect_known("m_axis_tx_tlast", m_axis_tx_tlast);
  endtask

  // sampled mid-cycle, after the stimulus has settled
  always @(negedge clk) begin
    #(HALF_PERIOD * 0.5);
    if (checking) check_outputs();
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    logic [APB_DATA_W-1:0] identity;
    bit                    answered;

    cycle             = 0;
    failures          = 0;
    checking          = 1'b0;
    rst_n             = 1'b0;

    m_axi_awready     = 1'b1;
    m_axi_wready      = 1'b1;
    m_axi_bid         = '0;
    m_axi_bresp       = '0;
    m_axi_bvalid      = 1'b0;
    m_axi_arready     = 1'b1;
    m_axi_rid         = '0;
    m_axi_rdata       = '0;
    m_axi_rresp       = '0;
    m_axi_rlast       = 1'b0;
    m_axi_rvalid      = 1'b0;
    s_apb_psel        = 1'b0;
    s_apb_penable     = 1'b0;
    s_apb_pwrite      = 1'b0;
    s_apb_paddr       = '0;
    s_apb_pwdata      = '0;
    s_apb_pstrb       = '0;
    s_apb_pprot       = '0;
    m_axis_tx_tready  = 1'b1;
    s_axis_rec_tdata  = '0;
    s_axis_rec_tvalid = 1'b0;

    // reset
    // Every flop and RAM word starts unknown. The outputs are checked from the
    // second reset cycle, once the asynchronous clear has reached every flop.
    repeat (2) @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 2) @(negedge clk);
    rst_n = 1'b1;

    // idle
    repeat (IDLE_CYCLES) @(negedge clk);

    // first access
    s_apb_paddr  = REG_ID;
    s_apb_pwrite = 1'b0;
    s_apb_psel   = 1'b1;
    @(negedge clk);
    s_apb_penable = 1'b1;
    answered      = 1'b0;
    for (int wait_cycle = 0; wait_cycle < APB_TIMEOUT && !answered; wait_cycle++) begin
      #(HALF_PERIOD * 0.9);
      if (s_apb_pready === 1'b1) begin
        answered = 1'b1;
        identity = s_apb_prdata;
      end
      @(negedge clk);
    end
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    if (!answered) begin
      failures++;
      $error("the read of ID got no answer within %0d cycles", APB_TIMEOUT);
    end else if (identity !== LYR_ID_VALUE) begin
      failures++;
      $error("ID reads %h, expected %h", identity, LYR_ID_VALUE);
    end
    repeat (16) @(negedge clk);

    // result
    if (failures != 0) begin
      $fatal(1, "reset from unknown state: %0d failures in %0d cycles", failures, cycle);
    end
    $display("reset from unknown state: every control output known for %0d cycles, ID read back",
             cycle);
    $finish;
  end

endmodule

// =============================================================================
// RAM macro enables
// =============================================================================

bind fakeram7_256x256 tb_gates_ram_watch u_watch (
    .select(ce_in),
    .write (we_in)
);

bind fakeram_256x128 tb_gates_ram_watch u_watch (
    .select(ce_in),
    .write (we_in)
);

bind fakeram7_2048x39 tb_gates_ram_watch u_watch (
    .select(ce_in),
    .write (we_in)
);

bind fakeregfile_128x64 tb_gates_ram_watch u_read_watch (
    .select(ren_in),
    .write (1'b0)
);

bind fakeregfile_128x64 tb_gates_ram_watch u_write_watch (
    .select(wen_in),
    .write (1'b0)
);

bind fakeregfile_64x64 tb_gates_ram_watch u_read_watch (
    .select(ren_in),
    .write (1'b0)
);

bind fakeregfile_64x64 tb_gates_ram_watch u_write_watch (
    .select(wen_in),
    .write (1'b0)
);
