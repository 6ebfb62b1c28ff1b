-f rtl/shm_top.f
dv/lint/shm_lint_top.sv
