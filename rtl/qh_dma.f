rtl/qh_pkg.sv
rtl/qh_wload_if.sv
rtl/qh_close_if.sv
rtl/qh_acc_rd_if.sv
rtl/qh_dma_csr_if.sv
rtl/qh_dma_load.sv
rtl/qh_dma_stats.sv
rtl/qh_dma_export.sv
rtl/qh_dma.sv
rtl/qh_dma_checker.sv
rtl/qh_dma_bind.sv
