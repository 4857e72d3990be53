-f rtl/qh_solver.f
dv/unit/solver/tb_qh_solver.sv
dv/unit/solver/tb_qh_solver.cpp
-CFLAGS -O2
-CFLAGS -std=c++17
