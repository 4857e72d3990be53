rtl/qh_pkg.sv
rtl/qh_mark_if.sv
rtl/qh_slotmap_if.sv
rtl/qh_close_if.sv
rtl/qh_solve_if.sv
rtl/qh_wproj_if.sv
rtl/qh_revert_if.sv
rtl/qh_sched_csr_if.sv
rtl/qh_sched_window.sv
rtl/qh_sched_close.sv
rtl/qh_sched.sv
rtl/qh_sched_checker.sv
rtl/qh_sched_bind.sv
