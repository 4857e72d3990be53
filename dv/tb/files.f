// testbench sources; the include paths follow the source directories that Verilator
// records relative to its build directory, so they hold for any build folder
-CFLAGS $(VM_USER_DIR:%=-I%)
-CFLAGS $(VM_USER_DIR:%=-I%/sw)
dv/tb/tb_main.cpp
dv/tb/harness.cpp
dv/tb/tests_beam.cpp
dv/tb/cov_bench.cpp
dv/tb/tests_cov.cpp
dv/tb/tests_solver.cpp
dv/tb/tests_review.cpp
dv/tb/tests_close.cpp
dv/model/qh_model_beam.cpp
dv/model/qh_model_cov.cpp
dv/model/qh_model_blank.cpp
dv/tb/tests_regs.cpp
dv/tb/tests_host_gaps.cpp
dv/tb/stats_bench.cpp
dv/tb/tests_stats.cpp
dv/tb/tests_stress.cpp
dv/tb/tests_edge.cpp
dv/tb/tests_datapath_gaps.cpp
dv/model/qh_model_stats.cpp
dv/tb/tests_base.cpp
dv/tb/tests_export_ring.cpp
dv/tb/tests_axi_edges.cpp
dv/tb/tests_reg_meet.cpp
dv/tb/tests_reset.cpp
dv/tb/tests_ring_meet.cpp
dv/tb/tests_window_wait.cpp
dv/tb/scene_bench.cpp
dv/tb/tests_solver_params.cpp
dv/tb/blank_bench.cpp
dv/tb/tests_blank.cpp
dv/tb/tests_blank_long.cpp
dv/tb/tests_window_short.cpp
