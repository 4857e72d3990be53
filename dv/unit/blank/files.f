-f rtl/qh_blank.f
dv/unit/blank/tb_qh_blank.sv
