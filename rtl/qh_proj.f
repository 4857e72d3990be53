rtl/qh_pkg.sv
rtl/qh_subspace_if.sv
rtl/qh_vec_if.sv
rtl/qh_wproj_if.sv
rtl/qh_solver_csr_if.sv
rtl/qh_proj_quant.sv
rtl/qh_proj.sv
rtl/qh_proj_checker.sv
rtl/qh_proj_bind.sv
