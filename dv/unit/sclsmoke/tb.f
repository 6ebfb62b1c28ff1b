-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/scl/scl.f
dv/unit/sclsmoke/tb_sclsmoke.sv
