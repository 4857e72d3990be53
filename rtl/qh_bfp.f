rtl/qh_pkg.sv
rtl/qh_close_if.sv
rtl/qh_solve_if.sv
rtl/qh_acc_rd_if.sv
rtl/qh_matrix_if.sv
rtl/qh_tri_if.sv
rtl/qh_ram_1r1w.sv
rtl/qh_tri_lut.sv
rtl/qh_bfp_convert.sv
rtl/qh_bfp_trace.sv
rtl/qh_bfp_store.sv
rtl/qh_bfp.sv
rtl/qh_bfp_checker.sv
rtl/qh_bfp_bind.sv
