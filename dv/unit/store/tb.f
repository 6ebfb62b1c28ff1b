-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/cons/cons.f
dv/unit/store/tb_store.sv
