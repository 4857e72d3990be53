rtl/qh_pkg.sv
rtl/qh_beat_if.sv
rtl/qh_slotmap_if.sv
rtl/qh_mark_if.sv
rtl/qh_snap_if.sv
rtl/qh_blank_if.sv
rtl/qh_ingest_csr_if.sv
rtl/qh_ram_1rw.sv
rtl/qh_ingest_frame.sv
rtl/qh_ingest_table.sv
rtl/qh_ingest_clip.sv
rtl/qh_ingest_capture.sv
rtl/qh_ingest.sv
rtl/qh_ingest_checker.sv
rtl/qh_ingest_bind.sv
