// =============================================================================
// tb_formal.sv : random stimulus for the formal properties
// =============================================================================

module tb_formal;

  localparam int CYCLES = 20000;

  logic        clk;
  logic        rst_n;
  logic        in_valid;
  logic [ 3:0] in_data;
  logic        out_ready;
  logic [ 3:0] pick;

  logic [ 3:0] qpc_valid;
  logic [ 3:0] qpc_write;
  logic [ 1:0] qpc_qpn          [4];

  logic        cmpl_valid;
  logic        cmpl_cq;
  logic [15:0] cmpl_wqe;
  logic [ 1:0] cmpl_consume;
  logic        cmpl_aw_ready;
  logic        cmpl_w_ready;
  logic        cmpl_b_go;
  logic [ 6:0] cmpl_pick;

  logic        dma_valid;
  logic [10:0] dma_pay;
  logic        dma_inline;
  logic [ 8:0] dma_offset;
  logic [ 9:0] dma_len;
  logic        dma_slot_free;
  logic        dma_region_free;
  logic [ 1:0] dma_new_slot;
  logic [ 1:0] dma_open_slot;
  logic [ 2:0] dma_new_region;
  logic        dma_ar_ready;
  logic        dma_r_go;
  logic [ 1:0] dma_r_tag;
  logic        dma_r_error;
  logic [ 3:0] dma_pick;

  logic        axi_dma_new;
  logic [ 4:0] axi_dma_id;
  logic        axi_wqe_new;
  logic [ 4:0] axi_wqe_id;
  logic [ 3:0] axi_len;
  logic        axi_arready;
  logic        axi_r_new;
  logic [ 5:0] axi_r_id;
  logic [ 7:0] axi_r_data;
  logic        axi_r_last;
  logic        axi_dma_ready;
  logic        axi_wqe_ready;
  logic [ 3:0] axi_pick;

  logic        closer_go;
  logic [ 8:0] closer_beats;
  logic [ 6:0] closer_start;
  logic [ 8:0] closer_safe;
  logic        closer_drop;
  logic        closer_ready;

  logic        region_valid;
  logic        region_inline;
  logic        region_last;
  logic [ 1:0] region_mark;
  logic        region_ret;
  logic [ 1:0] region_ret_pick;
  logic        region_take;
  logic        region_done;
  logic        region_load;
  logic        region_free;
  logic        region_skip;
  logic [ 1:0] region_skip_pick;
  logic [ 3:0] region_pick;

  logic        drop_valid;
  logic        drop_inline;
  logic        drop_last;
  logic        drop_qpn;
  logic        drop_rsp;
  logic        drop_ret;
  logic        drop_fail;
  logic [ 1:0] drop_ret_pick;
  logic        drop_take;
  logic        drop_step;
  logic        drop_restart;
  logic        drop_restart_pick;
  logic [ 3:0] drop_pick;

  lyr_fifo_order #(
      .DEPTH(3)
  ) u_order3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_ready(out_ready),
      .pick     (pick)
  );

  lyr_fifo_order #(
      .DEPTH(4)
  ) u_order4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_ready(out_ready),
      .pick     (pick)
  );

  lyr_qpc_own #(
      .ENTRIES(2)
  ) u_qpc_own2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(qpc_valid),
      .new_write(qpc_write),
      .new_qpn  (qpc_qpn)
  );

  lyr_qpc_own #(
      .ENTRIES(3)
  ) u_qpc_own3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(qpc_valid),
      .new_write(qpc_write),
      .new_qpn  (qpc_qpn)
  );

  lyr_cmpl_order u_cmpl_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(cmpl_valid),
      .new_cq   (cmpl_cq),
      .new_wqe  (cmpl_wqe),
      .consume  (cmpl_consume),
      .aw_ready (cmpl_aw_ready),
      .w_ready  (cmpl_w_ready),
      .b_go     (cmpl_b_go),
      .pick     (cmpl_pick)
  );

  lyr_dma_tags u_dma_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .new_valid  (dma_valid),
      .new_pay    (dma_pay),
      .new_inline (dma_inline),
      .new_offset (dma_offset),
      .new_len    (dma_len),
      .slot_free  (dma_slot_free),
      .region_free(dma_region_free),
      .new_slot   (dma_new_slot),
      .open_slot  (dma_open_slot),
      .new_region (dma_new_region),
      .ar_ready   (dma_ar_ready),
      .r_go       (dma_r_go),
      .r_tag      (dma_r_tag),
      .r_error    (dma_r_error),
      .pick       (dma_pick)
  );

  lyr_axi_route u_axi_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .dma_new   (axi_dma_new),
      .dma_new_id(axi_dma_id),
      .wqe_new   (axi_wqe_new),
      .wqe_new_id(axi_wqe_id),
      .new_len   (axi_len),
      .arready   (axi_arready),
      .r_new     (axi_r_new),
      .r_new_id  (axi_r_id),
      .r_new_data(axi_r_data),
      .r_new_last(axi_r_last),
      .dma_ready (axi_dma_ready),
      .wqe_ready (axi_wqe_ready),
      .pick      (axi_pick)
  );

  lyr_closer_start #(
      .DEPTH  (4),
      .BEAT_W (3),
      .LATENCY(0)
  ) u_closer_start4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (closer_go),
      .new_beats(closer_beats[2:0]),
      .new_start(closer_start[2:0]),
      .new_safe (closer_safe[2:0]),
      .new_drop (closer_drop),
      .tx_tready(closer_ready)
  );

  lyr_closer_start #(
      .DEPTH   (16),
      .BEAT_W  (5),
      .LATENCY (5),
      .SAFE_MAX(2)
  ) u_closer_start16 (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (closer_go),
      .new_beats(closer_beats[4:0]),
      .new_start(closer_start[4:0]),
      .new_safe (closer_safe[4:0]),
      .new_drop (closer_drop),
      .tx_tready(closer_ready)
  );

  lyr_closer_start #(
      .DEPTH  (64),
      .BEAT_W (9),
      .LATENCY(5)
  ) u_closer_start64 (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (closer_go),
      .new_beats(closer_beats),
      .new_start(closer_start),
      .new_safe (closer_safe),
      .new_drop (closer_drop),
      .tx_tready(closer_ready)
  );

  lyr_dma_regions #(
      .REGIONS(3)
  ) u_dma_regions3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .new_valid (region_valid),
      .new_inline(region_inline),
      .new_last  (region_last),
      .new_mark  (region_mark),
      .ret_go    (region_ret),
      .ret_pick  (region_ret_pick),
      .take_go   (region_take),
      .done_go   (region_done),
      .load_go   (region_load),
      .free_go   (region_free),
      .skip_go   (region_skip),
      .skip_pick (region_skip_pick),
      .pick      (region_pick)
  );

  lyr_dma_regions #(
      .REGIONS(5)
  ) u_dma_regions5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .new_valid (region_valid),
      .new_inline(region_inline),
      .new_last  (region_last),
      .new_mark  (region_mark),
      .ret_go    (region_ret),
      .ret_pick  (region_ret_pick),
      .take_go   (region_take),
      .done_go   (region_done),
      .load_go   (region_load),
      .free_go   (region_free),
      .skip_go   (region_skip),
      .skip_pick (region_skip_pick),
      .pick      (region_pick)
  );

  lyr_dma_drop #(
      .REGIONS(3)
  ) u_dma_drop3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .new_valid   (drop_valid),
      .new_inline  (drop_inline),
      .new_last    (drop_last),
      .new_qpn     (drop_qpn),
      .new_rsp     (drop_rsp),
      .ret_go      (drop_ret),
      .fail_go     (drop_fail),
      .ret_pick    (drop_ret_pick),
      .take_go     (drop_take),
      .step_go     (drop_step),
      .restart_go  (drop_restart),
      .restart_pick(drop_restart_pick),
      .pick        (drop_pick)
  );

  lyr_dma_drop #(
      .REGIONS(5)
  ) u_dma_drop5 (
      .clk         (clk),
      .rst_n       (rst_n),
      .new_valid   (drop_valid),
      .new_inline  (drop_inline),
      .new_last    (drop_last),
      .new_qpn     (drop_qpn),
      .new_rsp     (drop_rsp),
      .ret_go      (drop_ret),
      .fail_go     (drop_fail),
      .ret_pick    (drop_ret_pick),
      .take_go     (drop_take),
      .step_go     (drop_step),
      .restart_go  (drop_restart),
      .restart_pick(drop_restart_pick),
      .pick        (drop_pick)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Each run of 200 cycles watches a new transfer, with resets between runs.
  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    pick = '0;
    qpc_valid = '0;
    qpc_write = '0;
    qpc_qpn = '{default: '0};
    {cmpl_valid, cmpl_cq, cmpl_wqe, cmpl_consume, cmpl_aw_ready, cmpl_w_ready, cmpl_b_go, cmpl_pick} = '0;
    {dma_valid, dma_pay, dma_inline, dma_offset, dma_len, dma_slot_free, dma_region_free} = '0;
    {axi_dma_new, axi_dma_id, axi_wqe_new, axi_wqe_id, axi_len, axi_arready, axi_pick} = '0;
    {axi_r_new, axi_r_id, axi_r_data, axi_r_last, axi_dma_ready, axi_wqe_ready} = '0;
    {dma_new_slot, dma_open_slot, dma_new_region, dma_ar_ready, dma_r_go, dma_r_tag, dma_r_error, dma_pick} = '0;
    {closer_go, closer_beats, closer_start, closer_safe, closer_drop, closer_ready} = '0;
    {region_valid, region_inline, region_last, region_mark, region_ret, region_ret_pick, region_take} = '0;
    {region_done, region_load, region_free, region_skip, region_skip_pick, region_pick} = '0;
    {drop_valid, drop_inline, drop_last, drop_qpn, drop_rsp, drop_ret, drop_fail, drop_ret_pick} = '0;
    {drop_take, drop_step, drop_restart, drop_restart_pick, drop_pick} = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n     = (cycle % 200) > 2;
      in_valid  = $urandom_range(0, 3) != 0;
      in_data   = 4'($urandom);
      out_ready = $urandom_range(0, 2) != 0;
      pick      = 4'($urandom);
      qpc_valid = 4'($urandom);
      qpc_write = 4'($urandom);
      for (int client = 0; client < 4; client++) qpc_qpn[client] = 2'($urandom);

      cmpl_valid = $urandom_range(0, 2) != 0;
      cmpl_cq = 1'($urandom);
      cmpl_wqe = 16'($urandom);
      cmpl_consume = 2'($urandom) & 2'($urandom);
      cmpl_aw_ready = $urandom_range(0, 3) != 0;
      cmpl_w_ready = $urandom_range(0, 3) != 0;
      cmpl_b_go = 1'($urandom);
      cmpl_pick = 7'($urandom);

      dma_valid = 1'($urandom);
      dma_pay = 11'($urandom_range(0, 1500));
      dma_inline = $urandom_range(0, 3) == 0;
      dma_offset = 9'($urandom);
      dma_len = 10'($urandom_range(1, 512));
      dma_slot_free = $urandom_range(0, 3) != 0;
      dma_region_free = $urandom_range(0, 3) != 0;
      dma_new_slot = 2'($urandom);
      dma_open_slot = 2'($urandom);
      dma_new_region = 3'($urandom);
      dma_ar_ready = 1'($urandom);
      dma_r_go = $urandom_range(0, 3) != 0;
      dma_r_tag = 2'($urandom);
      dma_r_error = $urandom_range(0, 15) == 0;
      dma_pick = 4'($urandom);

      axi_dma_new = $urandom_range(0, 2) != 0;
      axi_dma_id = 5'($urandom);
      axi_wqe_new = $urandom_range(0, 2) != 0;
      axi_wqe_id = 5'($urandom);
      axi_len = 4'($urandom);
      axi_arready = $urandom_range(0, 3) != 0;
      axi_r_new = 1'($urandom);
      axi_r_id = 6'($urandom);
      axi_r_data = 8'($urandom);
      axi_r_last = 1'($urandom);
      axi_dma_ready = $urandom_range(0, 3) != 0;
      axi_wqe_ready = $urandom_range(0, 3) != 0;
      axi_pick = 4'($urandom);

      // short frames with small start counts, as well as long ones
      closer_go = $urandom_range(0, 3) != 0;
      closer_beats = $urandom_range(0, 1) ? 9'($urandom_range(0, 7)) : 9'($urandom_range(2, 140));
      closer_start = $urandom_range(0, 1) ? 7'($urandom_range(0, 4)) : 7'($urandom_range(1, 64));
      closer_safe = 9'($urandom_range(1, 2));
      closer_drop = $urandom_range(0, 7) == 0;
      closer_ready = $urandom_range(0, 3) != 0;

      region_valid = 1'($urandom);
      region_inline = $urandom_range(0, 3) == 0;
      region_last = 1'($urandom);
      region_mark = 2'($urandom);
      region_ret = $urandom_range(0, 3) != 0;
      region_ret_pick = 2'($urandom);
      region_take = 1'($urandom);
      region_done = 1'($urandom);
      region_load = 1'($urandom);
      region_free = 1'($urandom);
      region_skip = $urandom_range(0, 3) == 0;
      region_skip_pick = 2'($urandom);
      region_pick = 4'($urandom);

      drop_valid = 1'($urandom);
      drop_inline = $urandom_range(0, 3) == 0;
      drop_last = 1'($urandom);
      drop_qpn = 1'($urandom);
      drop_rsp = $urandom_range(0, 3) == 0;
      drop_ret = $urandom_range(0, 3) != 0;
      drop_fail = $urandom_range(0, 7) == 0;
      drop_ret_pick = 2'($urandom);
      drop_take = 1'($urandom);
      drop_step = 1'($urandom);
      drop_restart = $urandom_range(0, 15) == 0;
      drop_restart_pick = 1'($urandom);
      drop_pick = 4'($urandom);
    end
    $display("tb_formal: %0d cycles", CYCLES);
    $finish;
  end

endmodule
