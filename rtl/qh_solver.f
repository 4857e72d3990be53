rtl/qh_pkg.sv
rtl/qh_tri_if.sv
rtl/qh_vec_if.sv
rtl/qh_matrix_if.sv
rtl/qh_subspace_if.sv
rtl/qh_slotmap_if.sv
rtl/qh_hostrd_if.sv
rtl/qh_solver_csr_if.sv
rtl/qh_wproj_if.sv
rtl/qh_ram_1rw.sv
rtl/qh_fifo.sv
rtl/qh_fifo_checker.sv
rtl/qh_fifo_bind.sv
rtl/qh_rsqrt_seed.sv
rtl/qh_mvu_pkg.sv
rtl/qh_mvu_lane.sv
rtl/qh_mvu_norm.sv
rtl/qh_mvu_file.sv
rtl/qh_mvu_tri.sv
rtl/qh_mvu_seq.sv
rtl/qh_mvu_datapath.sv
rtl/qh_mvu.sv
rtl/qh_mgs_pkg.sv
rtl/qh_mgs_fpu.sv
rtl/qh_mgs_coef.sv
rtl/qh_mgs_scalar.sv
rtl/qh_mgs_cmd.sv
rtl/qh_mgs_qstore.sv
rtl/qh_mgs_ctrl.sv
rtl/qh_mgs.sv
rtl/qh_proj_quant.sv
rtl/qh_proj.sv
rtl/qh_mvu_checker.sv
rtl/qh_mvu_bind.sv
rtl/qh_mgs_checker.sv
rtl/qh_mgs_bind.sv
rtl/qh_proj_checker.sv
rtl/qh_proj_bind.sv
