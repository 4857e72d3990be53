rtl/qh_pkg.sv
rtl/qh_beat_if.sv
rtl/qh_slotmap_if.sv
rtl/qh_blank_if.sv
rtl/qh_blank_csr_if.sv
rtl/qh_blank_snap.sv
rtl/qh_blank_detect.sv
rtl/qh_blank.sv
rtl/qh_blank_checker.sv
rtl/qh_blank_bind.sv
