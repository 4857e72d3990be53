rtl/qh_pkg.sv
rtl/qh_snap_if.sv
rtl/qh_close_if.sv
rtl/qh_acc_rd_if.sv
rtl/qh_ram_1r1w.sv
rtl/qh_tri_lut.sv
rtl/qh_acm_load.sv
rtl/qh_acm_entry.sv
rtl/qh_acm_lane_ctrl.sv
rtl/qh_acm_lanes.sv
rtl/qh_acm_rdport.sv
rtl/qh_acm_ctrl.sv
rtl/qh_acm_store.sv
rtl/qh_acm.sv
rtl/qh_acm_checker.sv
rtl/qh_acm_bind.sv
