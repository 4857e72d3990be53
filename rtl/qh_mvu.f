rtl/qh_pkg.sv
rtl/qh_tri_if.sv
rtl/qh_vec_if.sv
rtl/qh_fifo.sv
rtl/qh_fifo_checker.sv
rtl/qh_fifo_bind.sv
rtl/qh_mvu_pkg.sv
rtl/qh_mvu_lane.sv
rtl/qh_mvu_norm.sv
rtl/qh_mvu_file.sv
rtl/qh_mvu_tri.sv
rtl/qh_mvu_seq.sv
rtl/qh_mvu_datapath.sv
rtl/qh_mvu.sv
rtl/qh_mvu_checker.sv
rtl/qh_mvu_bind.sv
