rtl/qh_pkg.sv
rtl/qh_beat_if.sv
rtl/qh_wread_if.sv
rtl/qh_bf_csr_if.sv
rtl/qh_ram_1r1w.sv
rtl/qh_fifo.sv
rtl/qh_fifo_checker.sv
rtl/qh_fifo_bind.sv
rtl/qh_bf_pkg.sv
rtl/qh_bf_delay.sv
rtl/qh_bf_cmac.sv
rtl/qh_bf_tree.sv
rtl/qh_bf_operand.sv
rtl/qh_bf_array.sv
rtl/qh_bf_acc.sv
rtl/qh_bf_scale.sv
rtl/qh_bf_out.sv
rtl/qh_bf_frame.sv
rtl/qh_bf.sv
rtl/qh_bf_checker.sv
rtl/qh_bf_bind.sv
