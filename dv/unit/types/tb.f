-f rtl/shm_top.f
dv/unit/types/tb_types.sv
