-f rtl/qh_acm.f
rtl/qh_solve_if.sv
rtl/qh_matrix_if.sv
rtl/qh_tri_if.sv
rtl/qh_bfp_convert.sv
rtl/qh_bfp_trace.sv
rtl/qh_bfp_store.sv
rtl/qh_bfp.sv
rtl/qh_bfp_checker.sv
rtl/qh_bfp_bind.sv
dv/unit/acm/tb_qh_acm.sv
