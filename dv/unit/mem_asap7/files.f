-DQH_ASAP7
-f rtl/asap7/models.f
-f dv/unit/mem/files.f
dv/unit/mem_asap7/tb_qh_mem_asap7.sv
