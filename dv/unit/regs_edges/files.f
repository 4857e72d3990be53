rtl/qh_pkg.sv
rtl/qh_regs_pkg.sv
rtl/qh_ingest_clip.sv
rtl/qh_regs_counter.sv
rtl/qh_regs_events.sv
rtl/qh_regs_axil.sv
dv/unit/regs_edges/tb_qh_regs_edges.sv
