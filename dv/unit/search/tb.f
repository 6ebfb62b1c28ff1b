-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/search/search.f
rtl/cons/shm_cons_store.sv
dv/unit/search/tb_search.sv
dv/formal/shm_fv_bind_move.sv
