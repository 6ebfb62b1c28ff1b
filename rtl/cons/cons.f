rtl/cons/shm_cons_rom_pkg.sv
rtl/cons/shm_cons_frozen.sv
rtl/cons/shm_cons_count.sv
rtl/cons/shm_cons_ilv.sv
rtl/cons/shm_cons_role.sv
rtl/cons/shm_cons_node.sv
rtl/cons/shm_cons.sv
rtl/cons/shm_cons_store.sv
