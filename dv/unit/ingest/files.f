-f rtl/qh_ingest.f
dv/unit/ingest/tb_qh_ingest.sv
