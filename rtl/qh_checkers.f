rtl/qh_acm_bind.sv
rtl/qh_acm_checker.sv
rtl/qh_bf_bind.sv
rtl/qh_bf_checker.sv
rtl/qh_bfp_bind.sv
rtl/qh_bfp_checker.sv
rtl/qh_blank_bind.sv
rtl/qh_blank_checker.sv
rtl/qh_dma_bind.sv
rtl/qh_dma_checker.sv
rtl/qh_fifo_bind.sv
rtl/qh_fifo_checker.sv
rtl/qh_ingest_bind.sv
rtl/qh_ingest_checker.sv
rtl/qh_mgs_bind.sv
rtl/qh_mgs_checker.sv
rtl/qh_mvu_bind.sv
rtl/qh_mvu_checker.sv
rtl/qh_proj_bind.sv
rtl/qh_proj_checker.sv
rtl/qh_regs_bind.sv
rtl/qh_regs_checker.sv
rtl/qh_sched_bind.sv
rtl/qh_sched_checker.sv
rtl/qh_top_bind.sv
rtl/qh_top_checker.sv
rtl/qh_wstore_bind.sv
rtl/qh_wstore_checker.sv
rtl/qh_commit_model_checker.sv
rtl/qh_formal_props_checker.sv
