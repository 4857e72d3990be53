rtl/qh_pkg.sv
rtl/qh_regs_pkg.sv
rtl/qh_ingest_csr_if.sv
rtl/qh_bf_csr_if.sv
rtl/qh_wstore_csr_if.sv
rtl/qh_sched_csr_if.sv
rtl/qh_solver_csr_if.sv
rtl/qh_dma_csr_if.sv
rtl/qh_blank_csr_if.sv
rtl/qh_hostrd_if.sv
rtl/qh_regs_counter.sv
rtl/qh_regs_axil.sv
rtl/qh_regs_events.sv
rtl/qh_regs_results.sv
rtl/qh_regs_record.sv
rtl/qh_regs_blank.sv
rtl/qh_regs_control.sv
rtl/qh_regs.sv
rtl/qh_regs_checker.sv
rtl/qh_regs_bind.sv
