-f rtl/qh_bf.f
dv/unit/bf/tb_qh_bf.sv
