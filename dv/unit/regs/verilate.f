// Verilator options of the regs testbench. Its optimizer takes about 110 s of
// one core on this testbench and 8 s with gate optimization alone, while the
// run takes about 3 s either way.
-O0 -fgate
