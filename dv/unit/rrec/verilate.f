// Verilator options of the rrec testbench. The shared waivers are given
// here and not in tb.f, because the simulator also reads tb.f and does not
// take a Verilator configuration file.
dv/lint/shm_waivers.vlt
