..
   ===========================================================================
   test_plan.rst
   Testbenches, tests and planned tests
   ===========================================================================

#########
Test Plan
#########

1. Structure
============

Every test is self-checking, runs from random initial state
(``+verilator+rand+reset+2`` with ``--x-initial unique``) with assertions on,
uses fixed seeds and has a cycle watchdog. ``make test`` runs all of them on
both builds. Expected values come from the C++ reference model in dv/model or
from an independent model inside the testbench, never from the design.

The reference model contains construction, rate recovery and the fixed-point
list decoder of specification section 6, the project's own 38.212 encoder,
a floating-point CRC-aided list decoder, the SC decision function and
likelihood-ratio recursion of Arikan's "Channel Polarization" (Sections I-C
and VIII), the erasure-channel Bhattacharyya recursion, and the job handling
of specification section 5. The tables of 38.212 are taken from py3gpp 0.6.0.

2. Unit testbenches
===================

The unit testbenches are listed in the table below. Each is named
``<unit>-b0`` (large build) and ``<unit>-b1`` (small build) in the results.

============ =================================================================
Testbench    Contents
============ =================================================================
common       FIFO shapes, skid buffer, both arbiters, RAM wrappers in flop and
             macro mapping against a reference memory, reset in mid-traffic
dma          AXI4 slave model with random stalls on all five channels, random
             read latency, out-of-order return across IDs, SLVERR and DECERR
             by address range, unaligned requests across 4 KB, all clients at
             once, W ahead of AW, protocol checks from the slave side
regs         Reset values, read/write, strobes, W1C, the same-cycle meetings
             of specification section 3.2, AW/W skew, access in the first
             cycle after reset, priority, prefetch, ring order, completion
             ring wrap, phase and full, descriptor and completion errors,
             FENCE with an unfetched descriptor, coalescing
search       Directed and random search sets against a scoreboard written
             from the specification, with behavioural engines, memory and
             hit-write sinks, duplicates, skips, sizes 6 and 10, overflow,
             LLR and table errors, two sets in flight, reset in mid-traffic
rrec         Independent model of specification section 6.2 in all three
             modes, saturation at E = 8,192, unaligned addresses, DMA errors,
             back-to-back requests for every engine and slot
cons         Every A of 1 to 140 over E from K to 8,192 against the model's
             construction, construction cycles per N
scl          Random jobs of every list size and N against the model's
             fixed-point decoder, and the corner cases: all-maximum LLRs,
             two RNTIs disagreeing on a CRC bit, all paths failed, the list-2
             wrong-signed CRC-bit frame, noise-only K = 56 at list 8 without a
             limit, N and list size changing between slots, LLR error
sclsmoke     Noiseless round trips at every list size and N, padding, LLR
             error, noise-only misses, reset in mid-decode, cycle count
============ =================================================================

``make test`` also runs ``header-check``, which compares sw/shm_regs.h with the
register tables of the specification, and ``model-test``, which checks the
model against py3gpp and against Arikan's recursion (section 4).

3. Top-level tests
==================

The top-level tests run shm_top through the C++ harness: an AXI4 memory model
with random stalls, random latency, out-of-order return and error injection, an
AXI4-Lite driver with AW/W skew, a demodulator model writing 6-bit LLRs from
seeded BPSK/AWGN and erasure generators, and a modulator model for coded bits.
Every completion record and hit record is compared with the model. The tests
are listed in the table below.

=================== ==========================================================
Test                Contents
=================== ==========================================================
e2e_single          One candidate from descriptor to completion and interrupt
search_blind        DCIs of several sizes and RNTIs (py3gpp vectors at
                    aggregation levels 8 and 16, the model's encoder below)
                    among noise-only candidates, all found at high SNR
list1_sc            List-1 decisions against the SC decision function
bec_bound           Erasure channel, E = N, list 1: block error under the sum
                    of Bhattacharyya parameters at p = 0.5
round_trip          Noiseless round trips at every list size
rm_modes            Repetition, puncturing, shortening and the switch near
                    K = 7E/16, N from 32 to 512, E up to 8,192
rep_saturation      Repetition combining at saturation
search_corners      Duplicates, skipped sizes (E = 108, A = 100), sizes 6 and
                    10, overflow, all-maximum LLRs
list2_crc_bit       List-2 frame with a wrong-signed CRC-bit LLR
search_random       Random sets on two engines under backpressure
search_max          64 candidates by four sizes
dma_unaligned       Unaligned LLR addresses, 4 KB crossings, eight reads in
                    flight
dma_errors          SLVERR and DECERR on descriptor, candidate table, LLR, hit
                    and completion accesses
axi_extremes        Long stalls and extreme latencies on every channel
regs_reset          Reset values
regs_rw             Read/write and write-one-to-clear
regs_skew           AW before W, W before AW, both together
regs_meet           Same-cycle meetings observable at the ports
regs_after_reset    Access in the first cycle after reset
irq_coalesce        Interrupt by count and by timer
ring_wrap_full      Completion ring wrap, full and phase
ring_priority       Fetch order by priority and round robin
ring_order_random   Exactly-once ring-order completion on all four rings
fence_unfetched     FENCE with an unfetched descriptor on another ring
enable_clear        Ring enable cleared with fetches in flight
reset_midtraffic    Reset in mid-traffic, then an access in the first cycle
perf_cycles         Cycles per candidate, N = 512, K = 164, list 8
perf_busy           Engine busy fraction over 48 mixed candidates
perf_noise          Noise-only decode time against the full decode
=================== ==========================================================

4. Model checks
===============

``model-test`` checks the project's encoder against py3gpp on every
aggregation level 8 and 16 vector, the floating-point list-1 min-sum decoder
against py3gpp's decoder on 200 noisy frames, the fixed-point list-1 decisions
against the SC recursion, noiseless round trips at every list size, that early
exit never changes a result, and the erasure-channel bound. ``make accuracy``
(outside CI) compares the fixed-point and floating-point list-8 decoders at
N = 512.

5. Planned tests
================

The tests below belong to functions that are not in this release. They are
listed so that they are written with the function.

=================== ==========================================================
Function            Test
=================== ==========================================================
PBCH                py3gpp BCH transport blocks over every SFN value and
                    L_max of 4, 8 and 64, exact at high SNR and bit-exact
                    against the model at low SNR
UCI encode          Bit-exact against py3gpp CRC, polar encoding and rate
                    matching over swept K and E, segmented and parity-check
                    sizes; A = 100 with E = 8,128 (full triangle); E = 8,192
                    bit-exact with its cycle count
Ring abort          Abort with candidates in flight: each job completes once
                    with ABORTED in ring order while other rings proceed
=================== ==========================================================
