-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/regs/regs.f
dv/unit/regs/tb_regs.sv
