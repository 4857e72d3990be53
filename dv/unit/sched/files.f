-f rtl/qh_sched.f
dv/unit/sched/tb_qh_sched.sv
