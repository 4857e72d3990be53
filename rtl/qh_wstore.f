rtl/qh_pkg.sv
rtl/qh_wread_if.sv
rtl/qh_slotmap_if.sv
rtl/qh_wproj_if.sv
rtl/qh_revert_if.sv
rtl/qh_wload_if.sv
rtl/qh_hostrd_if.sv
rtl/qh_wstore_csr_if.sv
rtl/qh_ram_1rw.sv
rtl/qh_wstore_bank.sv
rtl/qh_wstore_stage.sv
rtl/qh_wstore_host.sv
rtl/qh_wstore_ram.sv
rtl/qh_wstore_row.sv
rtl/qh_wstore_read.sv
rtl/qh_wstore.sv
rtl/qh_wstore_checker.sv
rtl/qh_wstore_bind.sv
