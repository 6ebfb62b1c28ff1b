rtl/search/shm_search_fetch.sv
rtl/search/shm_search_expand.sv
rtl/search/shm_search_pool.sv
rtl/search/shm_search_dispatch.sv
rtl/search/shm_search_window.sv
rtl/search/shm_search_pbch.sv
rtl/search/shm_search.sv
