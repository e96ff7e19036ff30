rtl/lyr_pkg.sv
rtl/lyr_regs_pkg.sv
rtl/lyr_clock_gate.sv
rtl/lyr_rst_sync.sv
rtl/lyr_fifo.sv
rtl/lyr_skid.sv
rtl/lyr_ram_1p.sv
rtl/lyr_ram_1r1w.sv
rtl/lyr_regs_stats.sv
rtl/lyr_regs_qpcmd.sv
rtl/lyr_regs.sv
rtl/lyr_sched_pick.sv
rtl/lyr_sched.sv
rtl/lyr_wqe_prefetch_pkg.sv
rtl/lyr_wqe_prefetch_slots.sv
rtl/lyr_wqe_prefetch_wait.sv
rtl/lyr_wqe_prefetch_stream.sv
rtl/lyr_wqe_prefetch_decide.sv
rtl/lyr_wqe_prefetch_drain.sv
rtl/lyr_wqe_prefetch_fetch.sv
rtl/lyr_wqe_prefetch_inputs.sv
rtl/lyr_wqe_prefetch_pick.sv
rtl/lyr_wqe_prefetch_ring.sv
rtl/lyr_wqe_prefetch.sv
rtl/lyr_qpc_store.sv
rtl/lyr_seg_pkg.sv
rtl/lyr_seg_front.sv
rtl/lyr_seg_capture.sv
rtl/lyr_seg_decide.sv
rtl/lyr_seg_prep.sv
rtl/lyr_seg_walk.sv
rtl/lyr_seg_retire.sv
rtl/lyr_segmenter.sv
rtl/lyr_dma_aligner.sv
rtl/lyr_dma_rob.sv
rtl/lyr_dma_issue.sv
rtl/lyr_dma_tracker.sv
rtl/lyr_dma_streamer.sv
rtl/lyr_payload_dma.sv
rtl/lyr_hdr_builder.sv
rtl/lyr_crc32_d256.sv
rtl/lyr_closer_fifo.sv
rtl/lyr_icrc_closer.sv
rtl/lyr_rtx_timer.sv
rtl/lyr_rtx_pkg.sv
rtl/lyr_rtx_walk.sv
rtl/lyr_rtx_rows.sv
rtl/lyr_rtx_notify.sv
rtl/lyr_rtx_errors.sv
rtl/lyr_rtx_select.sv
rtl/lyr_rtx_recover.sv
rtl/lyr_rtx_pick.sv
rtl/lyr_rtx_lookup.sv
rtl/lyr_rtx_bound.sv
rtl/lyr_rtx_decide.sv
rtl/lyr_rtx_finish.sv
rtl/lyr_rtx_mem.sv
rtl/lyr_rtx.sv
rtl/lyr_cmpl_writer.sv
rtl/lyr_rec_demux.sv
rtl/lyr_axi_master.sv
rtl/lyr_rnic_tx.sv
