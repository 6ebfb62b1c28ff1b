dv/unit/common/tb_waivers.vlt
-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common/tb_common_fifo.sv
dv/unit/common/tb_common_skid.sv
dv/unit/common/tb_common_arb.sv
dv/unit/common/tb_common_ram_1r1w.sv
dv/unit/common/tb_common_ram_1rw.sv
dv/unit/common/tb_common.sv
