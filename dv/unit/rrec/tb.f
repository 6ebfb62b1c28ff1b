rtl/pkg/shm_pkg.sv
-f rtl/common/common.f
-f rtl/rrec/rrec.f
dv/unit/rrec/tb_rrec.sv
