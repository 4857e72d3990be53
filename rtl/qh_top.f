rtl/qh_pkg.sv
rtl/qh_regs_pkg.sv
rtl/qh_bf_pkg.sv
rtl/qh_mvu_pkg.sv
rtl/qh_mgs_pkg.sv
rtl/qh_beat_if.sv
rtl/qh_slotmap_if.sv
rtl/qh_wread_if.sv
rtl/qh_mark_if.sv
rtl/qh_snap_if.sv
rtl/qh_close_if.sv
rtl/qh_acc_rd_if.sv
rtl/qh_solve_if.sv
rtl/qh_matrix_if.sv
rtl/qh_tri_if.sv
rtl/qh_vec_if.sv
rtl/qh_subspace_if.sv
rtl/qh_wproj_if.sv
rtl/qh_revert_if.sv
rtl/qh_wload_if.sv
rtl/qh_hostrd_if.sv
rtl/qh_ingest_csr_if.sv
rtl/qh_bf_csr_if.sv
rtl/qh_wstore_csr_if.sv
rtl/qh_sched_csr_if.sv
rtl/qh_solver_csr_if.sv
rtl/qh_dma_csr_if.sv
rtl/qh_blank_if.sv
rtl/qh_blank_csr_if.sv
rtl/qh_ram_1rw.sv
rtl/qh_ram_1r1w.sv
rtl/qh_fifo.sv
rtl/qh_tri_lut.sv
rtl/qh_rsqrt_seed.sv
rtl/qh_ingest_frame.sv
rtl/qh_ingest_table.sv
rtl/qh_ingest_clip.sv
rtl/qh_ingest_capture.sv
rtl/qh_ingest.sv
rtl/qh_blank_snap.sv
rtl/qh_blank_detect.sv
rtl/qh_blank.sv
rtl/qh_bf_delay.sv
rtl/qh_bf_cmac.sv
rtl/qh_bf_tree.sv
rtl/qh_bf_operand.sv
rtl/qh_bf_array.sv
rtl/qh_bf_acc.sv
rtl/qh_bf_scale.sv
rtl/qh_bf_out.sv
rtl/qh_bf_frame.sv
rtl/qh_bf.sv
rtl/qh_wstore_bank.sv
rtl/qh_wstore_stage.sv
rtl/qh_wstore_host.sv
rtl/qh_wstore_ram.sv
rtl/qh_wstore_row.sv
rtl/qh_wstore_read.sv
rtl/qh_wstore.sv
rtl/qh_acm_load.sv
rtl/qh_acm_entry.sv
rtl/qh_acm_lane_ctrl.sv
rtl/qh_acm_lanes.sv
rtl/qh_acm_rdport.sv
rtl/qh_acm_ctrl.sv
rtl/qh_acm_store.sv
rtl/qh_acm.sv
rtl/qh_sched_window.sv
rtl/qh_sched_close.sv
rtl/qh_sched.sv
rtl/qh_bfp_convert.sv
rtl/qh_bfp_trace.sv
rtl/qh_bfp_store.sv
rtl/qh_bfp.sv
rtl/qh_mvu_lane.sv
rtl/qh_mvu_norm.sv
rtl/qh_mvu_file.sv
rtl/qh_mvu_tri.sv
rtl/qh_mvu_seq.sv
rtl/qh_mvu_datapath.sv
rtl/qh_mvu.sv
rtl/qh_mgs_fpu.sv
rtl/qh_mgs_coef.sv
rtl/qh_mgs_scalar.sv
rtl/qh_mgs_cmd.sv
rtl/qh_mgs_qstore.sv
rtl/qh_mgs_ctrl.sv
rtl/qh_mgs.sv
rtl/qh_proj_quant.sv
rtl/qh_proj.sv
rtl/qh_dma_load.sv
rtl/qh_dma_stats.sv
rtl/qh_dma_export.sv
rtl/qh_dma.sv
rtl/qh_regs_counter.sv
rtl/qh_regs_axil.sv
rtl/qh_regs_events.sv
rtl/qh_regs_results.sv
rtl/qh_regs_record.sv
rtl/qh_regs_blank.sv
rtl/qh_regs_control.sv
rtl/qh_regs.sv
rtl/qh_top.sv
