-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/scl/scl.f
dv/unit/scl/tb_scl.sv
dv/unit/scl/shm_scl_dpi.cpp
dv/model/shm_model.cpp
dv/model/shm_decode.cpp
dv/model/shm_float.cpp
dv/model/shm_tables.cpp
