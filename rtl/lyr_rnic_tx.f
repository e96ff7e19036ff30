rtl/lyr_pkg.sv
rtl/lyr_clock_gate.sv
rtl/lyr_rst_sync.sv
rtl/lyr_fifo.sv
rtl/lyr_ram_1p.sv
rtl/lyr_ram_1r1w.sv
rtl/lyr_regs.sv
rtl/lyr_sched.sv
rtl/lyr_wqe_prefetch.sv
rtl/lyr_qpc_store.sv
rtl/lyr_segmenter.sv
rtl/lyr_payload_dma.sv
rtl/lyr_hdr_builder.sv
rtl/lyr_icrc_closer.sv
rtl/lyr_rtx_walk.sv
rtl/lyr_rtx.sv
rtl/lyr_cmpl_writer.sv
rtl/lyr_rec_demux.sv
rtl/lyr_axi_master.sv
rtl/lyr_rnic_tx.sv
