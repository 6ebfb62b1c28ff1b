..
   ===========================================================================
   test_plan.rst
   Testbenches and tests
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

CI runs ``make lint test elab coverage formal mutants`` through ``.ci/run``.
Every unit testbench and both harness builds are built once, with the coverage
instrumentation of section 8, so that each test runs once for ``make test`` and
``make coverage``. The unit testbenches are compiled at ``-O0``, because most
of them run for seconds, and the scl testbench and the harness at ``-O1``,
because their runs are long enough to repay the longer compile. The regs
testbench is converted with Verilator's gate optimization alone
(dv/unit/regs/verilate.f), because its full optimization took about 110 s of
one core against 8 s, for a run of about 3 s either way. On four cores
or more ``make formal`` runs beside the other targets, which run at a lower
priority so that no proof is slowed towards its time limit. On a clean clone
with an empty HOME, ``.ci/run`` took 1,221 s (20 minutes) on 8 cores (commit
36d58a4) and 4,450 s (74 minutes) confined to two cores (commit 038f9e8),
against an aim
of about 30 minutes on 8 cores and under 100 minutes on two. The README gives
each target's time.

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
             once, W ahead of AW, protocol checks from the slave side,
             cancels on every read client and the descriptor AR raised in
             the cycle after its issue, requests of 1 to 65,535 bytes at
             four offsets, one 8 KB read and one 4 KB write at full bus rate,
             every AR against the burst rule, every byte offset of the first
             and last beat across 1 KB and 4 KB boundaries, eight 64-beat LLR
             bursts in flight at a latency of up to 150, an error inside a
             64-beat burst and a cancel after a long burst issued
             within 552 cycles, and reset in mid-traffic with one request
             per client waiting through it
regs         Reset values, read/write, strobes, W1C, the same-cycle meetings
             of specification section 3.2, AW/W skew, access in the first
             cycle after reset with the ready flops, priority, prefetch, ring
             order, completion ring wrap, phase and full, descriptor and
             completion errors, FENCE with an unfetched descriptor,
             coalescing, PBCH and UCI descriptor checks at every boundary,
             both result ports in one cycle, second results for jobs already
             done dropped, RING_CTRL.EN cleared with a fetch in flight,
             results sent after an abort took effect dropped, an abort
             waiting on a disabled or full completion ring, every abort
             meeting of
             specification section 5.7 with exactly-once ring-order records,
             an abort or enable clear placed in every cycle of a descriptor
             fetch's path (request raised, held at the DMA port, waiting in
             the DMA, AR stalled) with no descriptor AR raised after the cycle
             after the write, and random aborts until at least 100 aborted
             records, VERSION, and ENG_MOVED per engine with a read in the
             cycle of its increment, the 2^32 wrap (the counter is forced
             near the top) and reset in mid-traffic, address bits [1:0] set
             on every register, COAL_COUNT and COAL_TIMER lowered to or below
             the count or time already reached, the count and timer
             restarting while IRQ_STATUS.CPL is set, ABORT_DONE and
             IRQ_STATUS.ABORT cleared before, in and after the cycle of their
             set, a restart or ABORT in the last cycle of ABORTING and the
             next, CPL_CTRL.EN cleared during a record write, and a per-cycle
             model of IRQ_STATUS.CPL checked against irq_o and every
             IRQ_STATUS read
search       Directed and random search sets against a scoreboard written
             from the specification, with behavioural engines, memory and
             hit-write sinks, duplicates, skips, sizes 6 and 10, overflow,
             LLR and table errors, two sets in flight, reset in mid-traffic,
             PBCH jobs alone and beside sets, ring priority at the decode
             queue, PBCH records field by field, aborts of either ring
             with jobs queued, in engines and in the window, and aborts of
             either ring held open for 4,000 cycles by stalled write
             responses while the other ring's jobs take the freed slots and
             tags, each slot freed within 2 x engines + 1 cycles of its kill,
             the dispatch order checked on every dispatch against the jobs
             waiting, mixed N with the pool full, LLR errors with the failing
             job dispatched before and after its neighbours, duplicates
             across the pool, aborts with prefetched unbound and bound jobs
             and an aborted result offered, and PBCH beside a full pool at
             every priority relation, a full window of 32 waiting jobs, two
             LLR read errors of one set 1 to 5 cycles apart in either order
             (which fails on a copy whose pool keeps the newest error as the
             set's stop point), the prefetches that fill every LLR buffer
             after a held pool taken on consecutive cycles,
             and in the large build a waiting job moved to the idle engine
             after a hit and with an LLR error, a move after an earlier job's
             LLR error, aborts of either ring in and one cycle after a move,
             a move at the end of the decode beside it, a move beside a held
             result and beside a dropped queue head, and in the small build
             a job that waits beside a decode and never moves. The design's
             construction store is placed beside the search unit and fed by
             a construction model that sends each construction's rows after
             a random delay, every row marked with its key and position.
             Every prefetch must look its job up in the same cycle with the
             job's key and ring, every job that an engine takes must come
             with one fill to its engine and slot from the entry that the job
             looked up (also after a move), every row that reaches a slot
             must belong to that slot's job, no store reference or fill
             may be left once the unit is idle, and a job offered to an
             engine must keep its ring busy in the dispatch itself. An expected move may be put
             off only while the job register holds a job or the store's fill
             queue has no room. Store cases: two candidates of one key in one
             entry with one construction, DCI sizes 11 and 8 on one candidate
             at E 108 in two entries that are both built, an abort of two
             unbound waiting jobs that gives back both references, and five
             new keys whose jobs are held from starting, where the fifth
             lookup waits at least 50 cycles and is taken only after a start.
             The run fails unless jobs shared a construction, a lookup waited
             for a free entry and, in the large build, a moved job was filled
             again from its entry. The move proof's assertions are bound into
             the dispatch
rrec         Independent model of specification section 6.2 in all three
             modes, saturation at E = 8,192, unaligned addresses, DMA errors,
             back-to-back requests for every engine and slot, several reads
             outstanding at a read latency of 150 cycles, aborted fills,
             prefetch requests and binds with random gaps (a bind in the
             request's cycle, late binds, every buffer taken before a bind),
             drops of unbound jobs and kills of bound ones at every distance
             from an abort, and the sustained rate of one buffer per job at
             a read latency of 150 cycles, and in the large build buffers held
             until the engine takes the job (2 to 4 cycles after the last row,
             up to four held at once and taken out of order), a move that
             reads the same LLRs into the new slot bit for bit (also moved
             back, after a failed read, and ahead of a younger read), aborts
             that meet a held buffer or come one and two cycles after a move,
             reset with two buffers held, the sustained rate over the feed's
             buffers (five large, three small), and in the small build no
             buffer held and no move. Also the cycles per job of each shape
             from an empty unit, and reset during a fill with a request
             waiting through it. The first job after reset punctures with
             N - E = 40 while every lane of the fill unit's carry register
             holds -128, placed before reset ends
cons         Every A of 1 to 140 over E from K to 8,192 against the model's
             construction, construction cycles per N, encode constructions
             with parity-check positions (K 18 to 1,023, N up to 1,024, both
             n_PC^wm values) against a reference written from 38.212, decode
             requests arriving beside a waiting and a running encode, K 164
             with E 100 ending with every free position carrying information,
             every row carrying the store entry of its request, the ring's
             busy from the cycle after an encode request to its last row and
             never for a decode construction, which belongs to no ring, the
             threshold scan empty from reset to its first start, and the node
             types of every decode role row against the model over DCI sizes
             1 to 140 and PBCH, with every type seen at every node size it
             can have and known-zero leaves inside special nodes
store        shm_cons_store with a shm_cons behind it, every port checked in
             every cycle against a model of the entries (key, construction
             ended, references, queued fills and order of use), and the rows
             of every fill compared with those that a second shm_cons gives
             for the same key directly, over twelve keys from A 1 at E 36 to
             A 140 at E 8,192 and PBCH. The constructions themselves are
             checked by the cons testbench. Construction requests must carry
             the key of their miss, in miss order, and fills must start only
             after their construction ends and run without a gap. Cases: a
             hit on a complete entry with two references given back in one
             cycle, a hit during construction with fills to both engines
             queued while it runs, misses taking the least recently used free
             entry, a hit held while every entry is referenced until one is
             freed and a miss then given the freed entry, an entry kept by a
             queued fill after its job's reference is given back (a new key
             waits for the first fill to end and takes that entry), DCI sizes
             11 and 8 at E 108, whose constructions must differ, in two
             entries with a second lookup of size 11 hitting, reset in the
             middle of a fill (no row after it, and the key misses again),
             and 3,000 rounds of random lookups, fills and up to four
             references given back in one cycle with encode constructions
             beside, whose rows the store must ignore. No entry may be left
             referenced or pinned at the end. The run fails unless a hit
             during construction, a lookup held by a pinned entry, two and
             four references given back in one cycle, encode rows,
             back-to-back fills and, in the large build, fills to both
             engines were seen
scl          Random jobs of every list size and N against the model's
             fixed-point decoder, every sort's survivors against the model's
             trace and every list-1 decision against the SC function, and the
             corner cases: the cycle target at N 512, K 164 and list 8 with
             EE_DIS set, all-maximum LLRs, two and four enabled RNTIs
             disagreeing on a CRC bit, all paths failed, the list-2
             wrong-signed CRC-bit frame, frames that ranking failed
             candidates last would decode differently, noise-only K = 56 at
             list 8 without a limit, short DCIs at N 64, N and list size
             changing between slots, LLR error, PBCH blocks from py3gpp,
             random and noise-only PBCH blocks, results held back while the
             next job runs, kills while decoding (at nine points), while
             filling and with a result held, held results of an aborted ring
             offered until taken with the aborted flag and left out of the
             counters, one abort meeting a held result, a loading slot and a
             decode of the other ring, 30 cases placing the abort of either
             ring one cycle before, in and one cycle after the handshake of
             one or two held results of either ring (aborted bit, ENG_JOBS
             and ENG_EARLY strobes and the handshake cycle), and an
             early-exit sweep over N 64 to
             512, every list size and limits 0, 40, 600 and 65,535, each
             frame decoded with EE_DIS set and clear: every sort's smallest
             metric, all-failed flag and decision to stop against the model,
             the stop point, and the same hit, RNTI, payload and metric
             either way. Moves: a loaded
             job beside a long decode moved at once and after 1 to 40
             cycles (slot free in the next cycle, the moved pulse a cycle
             later, never started and no result), a move of a job whose LLR
             fetch failed, a move with a result held, a move in the cycle in
             which the decode beside it ends, movable low under an abort of
             the waiting job's ring and of the decoding job's ring, movable
             and wait_slot checked against the slots in every cycle, a taken
             pulse for every start and LLR-error return, and one waiting job
             in eight moved at random. Every case above runs under both
             decoding rules (the directed block and the early-exit sweep in
             full under each, random jobs half under FAST_DIS), with every
             node split compared with the model's trace. Fast-rule cases:
             the cycle targets of both rules, every node type decoded whole
             at its smallest and largest size at lists 2, 4 and 8 (rate-0
             also at list 1) with the model's node counts confirmed by an
             independent walk, all-maximum and zero LLRs, equal magnitudes
             among the least reliable positions, SPC nodes with odd parity,
             CRC bits and the last CRC bit inside rate-1 and SPC nodes, two
             RNTIs that disagree on a CRC bit inside a node, every path
             failing at a node beside a job that hits, early exit at a node
             that holds the last information bit, forks through a node by
             paths that left their entry slot at lists 2, 4 and 8 (review
             finding 47), aborts between the splits of a node, an LLR
             error, FAST_DIS changing between consecutive jobs, repetition
             combining at saturation and the puncturing and shortening
             switch
sclsmoke     Noiseless round trips at every list size and N, all-maximum
             LLRs, padding, two slots back to back with different N and list
             size, LLR error, noise-only misses, reset in mid-decode, cycle
             count, all under the bitwise rule, for which its tables were made
enc          shm_enc with the real shm_cons against a bit-serial reference
             of 38.212 in the testbench: every A of 12 to 25, the
             segmentation and CRC boundaries, K near E on both sides of the
             puncturing and shortening switch, A = 100 with E = 8,128,
             A = 1,706 with E = 8,192, random A and E, unaligned addresses,
             read and write errors, aborts, with decode constructions running
             beside, and the cycles per job alone and back to back
encout       Rate matching, the coded-bit interleaver and packing against a
             bit-serial reference, one- and two-block jobs, odd and even E,
             E_r = 8,128 and 8,192, write errors, aborts at random points,
             with the last write awaiting its response, with a completion on
             offer and with nothing to remove, and the cycles per block
             without stalls
types        shm_top with the AXI4 and AXI4-Lite types overridden by structs
             whose fields are reordered and which add region and user
             fields, driven by a memory model with random ready, valid and
             non-zero response user fields and a Lite driver with random
             prot: the further request fields at 0 and the AXI4 attributes
             of specification section 2.2 in every cycle of a valid, VERSION
             and ID, and a NOP, FENCE, NOP sequence on the maintenance ring
             with its three completion records, RING_CONS and the interrupt
============ =================================================================

Same-cycle meetings that cannot be seen at the ports (a counter read against
its increment, a restart against a new error, a write-one-to-clear against a
hardware set) are tested in the regs testbench only, which also supplies their
cover points.

``make test`` also runs ``header-check``, which compares sw/shm_regs.h with the
register tables of the specification, and ``model-test``, which checks the
model against py3gpp and against Arikan's recursion (section 4).

``make sim-test`` runs outside CI. It runs every unit testbench on both builds
once more in the four-state event-driven simulator, under the same PASS rule.

3. Top-level tests
==================

The top-level tests run shm_top through the C++ harness: an AXI4 memory model
with random stalls, random latency, out-of-order return and error injection, an
AXI4-Lite driver with AW/W skew, a demodulator model writing 6-bit LLRs from
seeded BPSK/AWGN and erasure generators, and a modulator model for coded bits.
Every completion record and hit record is compared with the model. The memory
model also follows the completion ring's registers on the Lite port and fails a
test when a write into the ring is accepted before the previous one's B
(specification section 5.2). The tests
are listed in the table below. ``make test`` runs all of them on both builds
with seed 1, and ``make perf`` runs the perf tests alone.

===================== ==========================================================
Test                  Contents
===================== ==========================================================
e2e_single            One candidate from descriptor to completion and interrupt
search_blind          DCIs of several sizes and RNTIs (py3gpp vectors at
                      aggregation levels 8 and 16, the model's encoder below)
                      among noise-only candidates, all found at high SNR
list1_sc              List-1 decisions against the SC decision function
bec_bound             Erasure channel, E = N, list 1: block error under the sum
                      of Bhattacharyya parameters at p = 0.5
round_trip            Noiseless round trips at every list size
rm_modes              Repetition, puncturing, shortening and the switch near
                      K = 7E/16, N from 32 to 512, E up to 8,192
rep_saturation        Repetition combining at saturation
search_corners        Duplicates, skipped sizes (E = 108, A = 100), sizes 6 and
                      10, overflow, all-maximum LLRs
list2_crc_bit         List-2 frame with a wrong-signed CRC-bit LLR
search_random         Random sets on two engines under backpressure
search_max            64 candidates by four sizes
dma_unaligned         Unaligned LLR addresses, 4 KB crossings, eight reads in
                      flight
dma_errors            SLVERR and DECERR on descriptor, candidate table, LLR, hit
                      and completion accesses
axi_extremes          Long stalls and extreme latencies on every channel
regs_reset            Reset values
regs_rw               Read/write and write-one-to-clear
regs_skew             AW before W, W before AW, both together
regs_meet             Same-cycle meetings observable at the ports
regs_after_reset      Access in the first cycle after reset
irq_coalesce          Interrupt by count and by timer
ring_wrap_full        Completion ring wrap, full and phase
ring_priority         Fetch order by priority and round robin
ring_order_random     Exactly-once ring-order completion on all four rings
fence_unfetched       FENCE with an unfetched descriptor on another ring
enable_clear          Ring enable cleared with fetches in flight
dispatch_order        Sets with N of 128, 256 and 512 in several orders, noise,
                      hidden DCIs, duplicates and skipped sizes, with LLR data
                      held back: no job's first LLR read before that of an
                      earlier job of its set with N at least as large, no read
                      for skipped or duplicate jobs, records against the model
llr_error_order       LLR read errors early and late in expansion order, with
                      smaller or larger N around the failing job: the record
                      and the hits before it against the model, ENG_JOBS and
                      ENG_EARLY within the bounds of section 6.6
desc_read_after_write ABORT, RING_CTRL.EN clear and CTRL.EN clear at every
                      offset of 0 to 40 cycles after a doorbell, with and
                      without other rings' traffic and with AR stalls: no
                      descriptor AR raised after the cycle after the write,
                      RING_CONS, the cookies and exactly-once ring-order
                      completion
reset_midtraffic      Reset in mid-traffic, then an access in the first cycle
uci_pc_sizes          Every A of 12 to 25 over several E, both n_PC^wm values
uci_boundaries        A = 19/20, 359/360 with E = 1,087/1,088, 1,012/1,013
uci_rm_switch         K near E on both sides of the puncturing/shortening switch
uci_triangle          A = 100 with E = 8,128 (full triangle), E = 8,129, 8,192
uci_max               A = 1,706 with E = 8,192
uci_random            Random A and E
uci_unaligned         Unaligned payload and output addresses
uci_errors            Payload read error and coded-bit write error
uci_queue             Several UCI jobs queued under random backpressure
pbch_vectors          py3gpp BCH blocks over SFN bits 3 to 0, both half-frame
                      values, L_max 4, 8 and 64, k_SSB and several cell
                      identities, every list size, fields exact at high SNR
pbch_low_snr          Low-SNR PBCH blocks bit-exact, CRC failures included
pbch_noise            Noise-only PBCH blocks at list 8 with metric limit 0
pbch_errors           LLR read error and result write error
pbch_mixed            PBCH jobs with search sets and UCI jobs on all engines,
                      ring priority seen in the order of LLR reads
pbch_kill_beside_hit  One candidate with every path failed beside a hit on the
                      other engine
abort_search          Abort of the search ring with candidates decoding and
                      queued, PBCH and UCI jobs completing on other rings
abort_random          Aborts at random cycles with long read stalls outstanding,
                      restart and new sets on the same ring
abort_corners         Abort of an idle ring, of the PBCH ring, of the
                      maintenance ring with a FENCE waiting, a FENCE waiting
                      on an aborted ring, and a descriptor read held over the
                      ABORT write, once clean and once ending in SLVERR
abort_llr_error       LLR read error on one ring while the other rings proceed,
                      then aborts of the search ring with an LLR error in flight
abort_hold_other_ring Abort of the PBCH ring held open by a stalled descriptor
                      read while two sets of 48 mixed candidates decode on the
                      search ring, every engine busy at least 90% from the ABORT
                      write to the last decode
ee_search_p2          Sets of hidden DCIs under two RNTIs and noise at point
                      p2 (N = 512), records bit-exact, a DCI found wherever the
                      model finds it, counter increments per set
ee_search_p3          Sets of hidden DCIs under four RNTIs and noise at point
                      p3 (N = 128, 256 and 512), every hidden DCI found
ee_pbch               Coded and noise-only PBCH blocks at p2 and p3, EARLY_EXIT
                      of every result record against the model, both values
                      seen
ee_counters           ENG_JOBS and ENG_EARLY increments per set and per PBCH
                      group against the model's decodes and early exits, at
                      every point with early exit on and with EE_DIS
ee_dis_invariance     One set and four PBCH blocks per point, run with early
                      exit and again with EE_DIS: completion fields, hit
                      records and PBCH records equal apart from EARLY_EXIT
ee_limit_edge         Single-candidate sets at every list size and N = 128 to
                      512 with the limit at the found path's final metric (a
                      hit) and one below it (no hit), with early exit and with
                      EE_DIS, the frame chosen in the model from up to 128
                      noisy frames
cover_abort_stages    Aborts of rings 1, 0 and 2 swept over the life of PBCH,
                      search and UCI jobs on a bus without stalls, cycle by
                      cycle ahead of the result write and through UCI fetch,
                      CRC, transform and output with a second job queued
cover_abort_maint     Abort of ring 3 with a FENCE waiting on a disabled ring,
                      and NOP reads met unread and in flight
cover_desc_errors     Unmapped counter reads, then descriptor read
                      errors on rings 0, 1 and 2, each ring restarted and a
                      job completed after it
move_tail             Sets whose tails put long hits (A 140, N 512) beside N 512
                      and N 128 noise that exits early, on the default bus and
                      at read latency 150: records and hits against the model,
                      ENG_JOBS and ENG_EARLY exact, ENG_BUSY within its bounds,
                      every candidate's LLR beats read once, ENG_MOVED at least
                      1 in the large build and 0 in the small build
move_abort            Ring 0 aborted from 300 cycles before to 120 after the
                      move of a reference pass, in three scenes (long hit
                      behind a PBCH decode, PBCH behind a long hit, search job
                      behind a long hit), with a PBCH job posted during the
                      abort: every job once in ring order with its code, PBCH
                      records exact, abort-done state, restart decodes again
move_llr_error        An LLR read error on a long hit that waits behind a long
                      decode, moves, precedes a move or leads the set: record
                      by the expansion-order rule, ENG_JOBS and ENG_EARLY within
                      the bounds of specification section 6.6, LLR beats read
                      once
window_deep           Sets of 17 to 48 expanded jobs with duplicates, sizes
                      equal in A, an unused size in masks, E of 0, 20, 50 and
                      above 8,192, shorter re-reads, LLR data held back, PBCH
                      jobs beside and a set hiding at least five DCIs for a
                      hit buffer of four (OVERFLOW): records against the model,
                      ENG_JOBS and ENG_EARLY exact, ENG_BUSY within its bounds,
                      ENG_MOVED at most the jobs finished plus one per engine
                      (0 in the small build)
feed_tail             Sets whose long hits (A 140 and A 40 at N 512 and 256)
                      are dispatched first and leave a third long job waiting
                      beside one of them while N 128 noise that exits early
                      follows, nine fixed plans and one random, on the default
                      bus, at read latency 150 and on a random bus, the two
                      rules in turn: records and hits against the model in
                      expansion order, every hidden DCI found, each
                      candidate's LLR beats read once, ENG_JOBS and ENG_EARLY
                      exact, ENG_BUSY of each engine within the set's span and
                      its sum between one cycle a sort and the cycle target of
                      each decode, ENG_MOVED at most the jobs finished plus one
                      per engine (0 in the small build), every job of the set
                      started exactly once and nothing else started, and each
                      engine's ENG_JOBS equal to its starts. Moves are
                      reported, not required
fast_mixed            Search sets and PBCH blocks under backpressure with
                      FAST_DIS set on a random 20% to 60% of descriptors, one
                      set per batch posted again with FAST_DIS inverted (the
                      model's records must differ between the rules at least
                      once), every node type decoded whole at least once
fast_f1               DCI sizes {11, 8}, {8, 11} and {8, 12, 1, 11} at E 108
                      under both rules at lists 1, 2 and 8: an 11-bit DCI with
                      a non-zero bit among a8 to a10 is found at size 11 in
                      every order and never at size 8 (review finding 43)
fast_reuse_f1         DCI sizes 11 and 8 on every candidate, in both size
                      orders with a hidden DCI of either size, at lists 2 and
                      8 under both rules. Candidates at E 108 come back after
                      E 216 and E 432, whose jobs fill and turn over the four
                      store entries, and an 11-bit DCI has a 1 among a8 to
                      a10. Records against the model and every noiseless DCI
                      found. The stimulus fails unless the model shows that
                      the other size's construction would change at least one
                      record of each size. Then a set of A 32 at E 864 (the K
                      and N of PBCH) beside three PBCH blocks, its noiseless
                      DCIs found and the PBCH records against the model
                      (review finding 43)
fast_corners          The requirements' corner cases and invariants under the
                      fast rule: repetition combining at saturation and
                      all-maximum LLRs at every list size, two RNTIs that
                      differ on a parity bit inside a rate-1 or SPC node,
                      every path killed beside a hit at lists 2 and 4,
                      noiseless round trips at every list size at the
                      puncturing and shortening switch and at K near E, list-1
                      decisions against the SC decision function with zero and
                      saturated channel LLRs, the erasure-channel bound, and
                      exactly-once ring-order completion on rings 0, 1 and 3
perf_cycles           Cycles per candidate, N = 512, K = 164, list 8, bitwise
                      rule (FAST_DIS set)
perf_cycles_fast      The same under the fast rule, against 900 (large) and
                      1,100 (small), with K = 64 and a PBCH job reported
perf_busy             Engine busy fraction, bitwise rule (FAST_DIS set), over
                      48 mixed candidates, hidden
                      DCIs and noise at p3 with its limit, every DCI found,
                      and each engine's idle cycles in the window split by
                      cause (no job ready for a slot, slot loading, result
                      buffer full, start, no job left)
perf_busy_lat150      The same with a fixed read latency of 150 cycles
perf_noise_p1         Noise-only decode time with early exit against EE_DIS on
                      the same candidates at p1 (N = 512), against 70%
perf_noise_p2         The same at p2 (N = 512)
perf_noise_p3         The same over the p3 mix (N = 128, 256 and 512)
perf_busy_fast        perf_busy under the fast rule (FAST_DIS clear) at p3
                      with the fast rule's limit, in both orders
perf_busy_fast_lat150 The same with a fixed read latency of 150 cycles
perf_busy_real        Engine busy fraction of each engine under the fast rule
                      at p3 with its limit, over 48 candidates at aggregation
                      levels 1 to 16 (12, 12, 12, 8 and 4 at E 108 to 1,728),
                      each tried at A 39 and A 60 (96 jobs, ten (A, E)
                      pairs), six hiding a DCI, in aggregation-level order
                      and in a random order. Every record against the model,
                      hits in candidate order, the sums of ENG_JOBS,
                      ENG_EARLY, ENG_BUSY and ENG_MOVED, every job started
                      exactly once (by LLR address and A), its LLRs read
                      once, and each engine's idle split. The 92% target is
                      judged in the large build only
perf_busy_real_lat150 The same with a fixed read latency of 150 cycles
store_pairs_overflow  Two N 512 decodes with EE_DIS hold both engines while
                      ten jobs of ten other (A, E) pairs are dispatched, more
                      pairs than the store's entries (eight in the large
                      build, four in the small). Every record against
                      the model, every DCI found, every job started exactly
                      once, its LLRs read once, and the engine counters
store_eight_pairs     Two long decodes hold both engines while the jobs behind
                      them bring the set to 5 to 8 distinct (A, E) pairs, as
                      many as the large build's store holds, and then to 9 and
                      12, each pair tried by one to three candidates. Every
                      record against the model, every hidden DCI found, hits
                      in candidate order, the engine counters, every job
                      started exactly once and the set's LLR reads
share_sizes           Search sets whose candidates carry two to four of the
                      sizes A 20, 39, 60 and 100 at E values that give some
                      sizes the same N and mode and others not, posted again
                      with masks drawn anew. Records against the model, LLR
                      reads checked by class (address, E, N and mode), so that
                      the jobs of one class may share one read, and every job
                      started exactly once
share_llr_error       An SLVERR or DECERR on one byte of a candidate whose
                      sizes fall in one class, in plans of clean, noisy,
                      skipped and large-N candidates around it: the record by
                      the expansion-order rule and the candidates after it
                      decoded
share_abort           Ring abort swept around the last R beat of the first
                      candidate of a set whose sizes share at E 432, 864 and
                      216: every job once in ring order with its code, and the
                      restarted ring decodes the set again
share_rings           A PBCH job and a search candidate on one LLR address:
                      both records against the model
perf_noise_fast_p1    perf_noise_p1 under the fast rule with its limit,
                      against the fast rule's full decode
perf_noise_fast_p2    The same at p2
perf_noise_fast_p3    The same over the p3 mix
perf_uci              UCI cycles from doorbell to completion
===================== ==========================================================

The harness wrapper dv/tb/shm_tb_top.sv holds one assertion,
``idle_beside_waiting_job``, which is active in every top-level test of the
large build. An engine that is idle with both slots free while the other engine
has a movable job, and no dispatched job waits, must not stay so for more than
136 cycles, which is the move limit of 128 cycles plus the status and job
registers. The wrapper also reports each engine's idle cause in every cycle,
which the busy tests split, and each job that an engine takes with its LLR
address and A, from which ``feed_tail`` and the tests of the search mix count
the starts.

In every abort test the memory model logs each AR with its cycle, ID, address
and length, and the cycle and response of each R beat. From this log the test
tells, for every descriptor of the aborted ring, whether its read was issued
and whether all of its data returned before the ABORT write was taken. A
descriptor whose read returned without error before the write must complete
with COOKIE_VALID 1 and its cookie, either with the model's record or with
ABORTED. Every other descriptor must complete with ABORTED, COOKIE_VALID 0 and
a zero cookie. The records must cover every open index once, in ring order.
The specification does not order a last R beat taken in the same cycle as the
ABORT write, so either cookie is accepted there and the case is counted in the
test's log. Where that boundary falls follows the DMA's fixed latency of three
cycles from the R beat to the register block, so a change of that pipeline
moves it, and ``desc_read_after_write`` checks the outcome at the ports. ``abort_llr_error`` completes most of its jobs without an abort,
and those records are compared with the model bit for bit.

The busy threshold of ``abort_hold_other_ring`` is derived from the
sustained-rate target of 92%, which holds from the first start to the last
finish. The test's window opens at the ABORT write instead, when the slots of
the stopped PBCH jobs are empty, so every engine makes one refill that the
target's window does not contain. A refill is at most one construction (110
cycles), which the construction store saves when it already holds the job's
key, and one LLR fetch with rate recovery, about 400 cycles in all, or 2% of
the roughly 20,000 cycles that 96 candidates take on two engines. The
threshold is therefore 90% on every engine, in both builds. The sets use the
harness's metric limit of 160 at 6 dB rather than point p3, so that the figure
depends on the abort and not on the early-exit setting. The stalled read is
a descriptor read on ID 0, so the search ring's LLR reads do not queue behind
it, and the test checks that RING_STAT.ABORTING is still set when the stall is
released.

The points p1, p2 and p3 and their metric limits are the generated settings of
dv/model/shm_ee_settings.h, written by ``make accuracy``. Point p1 is the 1%
block-error point of ``make accuracy`` at N = 512 (K = 64, E = 864, list 8,
LLR scale 8), p2 is p1 plus 3 dB, and p3 is the sustained-rate mix at 6 dB and
scale 2 (E = 108, 216 and 432, A = 40). Noise-only candidates are defined in
specification section 5.6 and are drawn at the point's Es/N0 and LLR scale.
The functional tests run at no point, and their noise-only candidates are drawn
at 0 dB and scale 4.

A figure with a numeric target fails its test when it misses, and the log then
holds the figure and a FAIL line that names it. A figure whose target is in
parentheses is reported only. A known miss is listed in dv/known_failing.txt
with its test, the build and the seeds on which it misses, the start of the
figure's name and the reason. A failing test is reported as a known failure
only when its run ended normally and every FAIL line of its log is the miss of
a listed figure. Any other failure of the same test fails it, such as a record
that differs from the model, a hidden DCI that is not found, an expired cycle
watchdog, a crash or a time-out. The bench prints only its first twelve
failures, so a log with twelve FAIL lines or more also fails. The rule is
applied by dv/harness/shm_known.sh for ``make test``, ``make coverage`` and
``make regress``.

4. Model checks
===============

``model-test`` first compares the committed tables of dv/model with a fresh
dump from py3gpp (``model-tables``), then runs the model checks listed in the
table below. Each check prints its name with ``ok`` or ``FAIL``, and any FAIL
fails the target. The UCI stages that py3gpp lacks (puncturing, shortening,
parity-check bits, segmentation, the coded-bit interleaver) are checked against
the 38.212 text only.

================================== ==========================================================
Check                              Contents
================================== ==========================================================
encoder vs py3gpp                  The project's encoder on every aggregation level 8 and 16
                                   vector
float SC vs py3gpp                 The floating-point list-1 min-sum decoder against py3gpp's
                                   decoder on 200 noisy frames
list-1 vs SC recursion, fixed      Fixed-point list-1 decisions against the exact fixed-point
                                   SC recursion on AWGN frames
list-1 vs SC LR recursion, BEC     The same against the likelihood-ratio recursion on the
                                   erasure channel, exact up to the first wrong decision
list-1 vs SC LR recursion, AWGN    The same on AWGN frames, at least 95% of the bits equal
noiseless round trips              Every third A of 1 to 140 at six E each, every list size,
                                   four enabled RNTIs, zero metric and no early exit, under
                                   each rule
early exit changes no result       400 noisy and random jobs with random limits, decoded with
                                   early exit on and with EE_DIS
EE_DIS changes no result           Hit, RNTI, payload and hit metric equal with EE_DIS set and
                                   clear, lists 1 to 8, N 64 to 512
early exit follows the single      The stop point and outcome against a replay of the
limit                              single-limit rule on the full decode's sorts, limits 0, 1
                                   and 65,535 among them
one wrong LLR kept at limit 34     Clean DCIs with one wrong-sign LLR (A 81 and 140 at E 864,
                                   A 72 at E 216) found at every list size with a limit of 34
BEC block error under sum of Z     Erasure channel, N = E = 128, list 1, p = 0.5: block error
                                   under the sum of Bhattacharyya parameters, under each rule
UCI CRC6/CRC11 vs py3gpp           CRC6 and CRC11 against py3gpp
UCI transform+repetition vs py3gpp Polar transform at N = 1,024 and repetition against py3gpp
UCI bit selection vs py3gpp        Rate-matching bit selection against py3gpp
UCI coded-bit interleaver          The interleaver against 38.212, and the bank fill of the
                                   full triangle (T 127 and 316 bits in bank 30 at E 8,128)
UCI construction has room          Every accepted descriptor has K + n_PC free positions
UCI segmentation and limits        Segmentation, CRC length, n_PC^wm and PARAM_ERR boundaries
UCI blocks, CRC and concatenation  Blocks carry the payload and pass their CRC, two-block jobs
                                   concatenate
UCI parity-check bits              Each parity-check bit against the cyclic register of 38.212
UCI noiseless SC round trips       Noiseless SC decodes after undoing the interleaver
UCI job outcomes                   Status, counts and written data with no fault, a payload
                                   read error and a write error, 168 cases
PBCH descriptor, errors and record Descriptor round trip, hit, read error, write error and the
                                   record layout
PBCH encoder vs nrBCH              The PBCH encoder against py3gpp's BCH encoder
PBCH high SNR, lists 1 to 8        Every field exact at high SNR at every list size
PBCH list 1 vs nrBCHDecode         List-1 decisions against py3gpp's SC min-sum BCH decoder at
                                   low SNR
PBCH list 8 at low SNR             List-8 hits at least as many as the SC passes, none with a
                                   wrong a-bar
abort acceptance rules             Nine constructed ring outcomes judged as allowed or refused
fast list-1 vs SC recursion, fixed Fast-rule list-1 decisions against the fixed-point SC
                                   recursion, with zero LLRs and all +31 and all -31 frames
fast rule vs reading of the rule   The decoder against a second reading of section 6.8 in the
                                   test file, which forms node LLRs and the CRC from scratch,
                                   on every result field and node and sort count
FAST_DIS gives the bitwise decode  Digests of hit, payload, metric, u, stop and every sort
                                   with FAST_DIS set against digests recorded from the
                                   bitwise decoder of release 1.0, at every list size
FAST_DIS at word 3 bit 13          The bit in search-set and PBCH descriptors
node types of the role rows        node_row against the roles of every node of 2 to 16 leaves
nodes with several live paths      Node decoding against a brute force over every candidate
                                   value: rate-1 with differing positions per path (review
                                   finding 47), SPC with odd parity and tied magnitudes, the
                                   rate-0 node of -100 and -100, and random nodes
node walk counts                   Nodes of each type and sorts at N 512, K 164, list 8
no escalation equals release 1.1   Digest of 384 decodes (both rules, lists 1 to 8, up to four
                                   RNTIs, drawn EE_DIS and limits, every sort) against one
                                   recorded from the model before escalation, with the start
                                   list unset, 0, at the list size and at 8
escalation retry count             Retries of 720 escalating jobs against a replay of the
                                   retry rule on the first attempt's sorts, never more than
                                   two attempts
first attempt kept at start list   A final first attempt equals a plain decode at the start
                                   list, with that list in the result
retry equals a list-L decode       A retried job equals a plain decode at its list size, and
                                   its trace is the first attempt's sorts and then the
                                   retry's
EE_DIS changes no escalated result Record, list and retry equal with EE_DIS set and clear on
                                   720 escalating jobs, among them first attempts above the
                                   limit whose paths all fail later
list-1 attempts vs SC recursion    List-1 first attempts against the SC decision on every
                                   bit, both rules
================================== ==========================================================

``make accuracy`` (outside CI) finds point p1, searches the prescribed limit of
each point over DCI sizes and list sizes, and compares the fixed-point list-8
decoder, with early exit off and at each setting, against the floating-point
list-8 decoder at N = 512 for K = 64 and K = 164. It does the same for
adaptive list escalation from list 1 and from list 2 to list 8 under the fast
rule, and reports the share of frames retried and, for noise-only candidates,
the mean count of paths that reach the last information bit within the limit
over both attempts, with the false-alarm rate that follows. ``make ee-study`` (outside CI)
compares early-exit rules on noise-only candidates and reports figures only.
``make rank-study`` (outside CI) draws noisy list-2 and list-4 frames until 30
decode differently when failed candidates are ranked last, counts the frames
drawn and the DCIs lost and gained, and checks that its first three frames are
those of the ``scl`` testbench's case file.

``make feed-model`` (outside CI) runs a cycle model of the decode feed over the
mix of the busy test. It models the LLR reads with their bursts and latency, the
LLR buffers, construction with and without the construction store, slot fills
and both engines. Decode times come from the reference model's decodes on the
engine's schedule, offset so that a full fast-rule decode at N 512, K 164 and
list 8 takes the 743 cycles that ``make perf`` measured in the large build. The
model runs eleven feed variants under the fast rule, and the feed of release 1.0
also under the bitwise rule, at the busy test's memory settings and at a read
latency of 150 cycles, over seeds 1 to 21 in both orders. It writes the rate of
each feed resource, each variant's busy figure and idle split on seed 1, and the
lowest and mean busy figure with the count below 92% over all seeds to
``$(BUILD_DIR)/model/feed_model.md``. It reports figures only and checks
nothing. Its output is the source of the feed tables of specification section
5.6. ``FEED_THREADS`` sets its thread count (3 by default), which does not
change a figure.

The same target runs the feed built in this revision (G1, B64 and E8) with
adaptive list escalation from list 2 to list 8 on every job of both mixes
(specification section 8). The first attempt of a job is the reference model's
list-2 decode of the job's own bytes at the P3 limit, timed on the list-2 node
walk with the list-8 offset. The job is retried when that attempt stops where
every path has failed and the smallest metric is not above the limit
(specification section 8.3). A retried job keeps its slot, restarts one cycle
after its first attempt ends, as a job starts under G1, and then decodes for
its list-8 time. The restart counts as busy, and the predicted rest is set
again there. The model writes the retried jobs by kind, the mean decode cycles
of both attempts, and the lowest and mean busy figures with the counts below
94% and 92%, with and without escalation. It also writes the cycles of a
candidate that fails both attempts at N 512 and K 164 with early exit off, in
both builds. The small build's list-2 attempt is the node walk at eight f/g
elements, with the offset that gives its measured list-8 decode.

5. Seed regression
==================

``make regress`` runs outside CI. It runs every unit testbench and every
top-level test of ``make test`` on both builds with seeds 2 to 21
(``REGRESS_SEEDS``), one run for each test, build and seed. Of the perf tests
it runs only the busy tests (``REGRESS_PERF``: ``perf_busy``,
``perf_busy_lat150``, ``perf_busy_fast``, ``perf_busy_fast_lat150``,
``perf_busy_real`` and ``perf_busy_real_lat150``), on the same seeds
(``REGRESS_PERF_SEEDS``), and prints the lowest busy figure of each test and
build with the number of figures below 92%, counting as below every figure
that its test judged a miss. A unit testbench takes its
seed through ``+verilator+seed``. The harness takes it through ``--seed`` and
``+verilator+seed``, so the stimulus and the random initial state both change.
A run passes under the rules of ``make test``. A run that exceeds its
wall-clock limit (``UNIT_TIMEOUT`` for a unit testbench, ``REGRESS_TIMEOUT``
for a top-level test) fails. Runs are queued seed by seed, and logs and
results are kept in ``$(BUILD_DIR)/regress``. A failure that
dv/known_failing.txt excuses under the rules of ``make test`` is reported but
does not fail the target. A run that
fails is added to ``REGRESS_PINNED`` in dv/regress.mk, so that ``make test``
runs it again on its own seed (target ``pinned-seeds``), and it is listed in
dv/known_failing.txt as ``<name>@<seed>`` until it passes.

The runs pinned in ``REGRESS_PINNED`` are listed in the table below.

==================== ======== =================
Test                 Build    Seeds
==================== ======== =================
enable_clear         large    11
enable_clear         small    18
ee_limit_edge        large    18
ee_limit_edge        small    18
perf_busy            large    6
perf_busy_lat150     large    6
uci_queue            large    3, 5, 11, 14, 16
uci_queue            small    3, 5, 11, 14, 16
window_deep          large    10
window_deep          small    10
==================== ======== =================

The runs of ``ee_limit_edge`` and ``window_deep`` failed on their stimulus, not
on the design. ``ee_limit_edge`` found no frame with a metric above 1 at list
code 1 and E 108 in 32 tries, and the overflow set of ``window_deep`` hid only
as many DCIs as its hit buffer holds. Both tests were corrected and pass on
every seed, and the two seeds stay pinned. The runs of ``enable_clear`` failed
on the design, which took a descriptor read more than one cycle after the write
that cleared the ring's enable. Descriptor reads not yet on the bus are now
cancelled (doc/interface.rst, section 5.1), and both runs pass. The runs of
``uci_queue`` were pinned when the seed regression was added, and the record
of this repository gives no reason for them. They pass. Only the two
``perf_busy`` runs are listed in dv/known_failing.txt.

6. Formal proofs
================

``make formal`` proves properties of five blocks with SymbiYosys at reduced
sizes, in six proofs of 18 tasks (section 6.1), and runs the same properties as
concurrent assertions in the simulator. The harnesses in dv/formal instantiate the RTL unchanged, with the sizes set
through the configuration struct, and state their properties as immediate
assertions, because the prover's front end takes no SVA sequences. The RTL is
read with ``SYNTHESIS`` defined, so its own assertion blocks are left out of
the proofs. Every property task is a k-induction proof and holds for traces of
any length. The induction step needs invariants on the design's counters,
pointers and FIFOs, which are written in the harness next to the property and
proved with it. They name internal signals by their hierarchical names, so a
change of those names in the RTL needs the harness to follow.

A task passes only when its log ends with ``DONE (PASS, rc=0)`` within
``FORMAL_LIMIT`` (900 s). A failed, undecided or timed-out task, a missing log,
.sby file or harness, and a missing prover or solver fail the target. A task
listed in dv/known_failing.txt is run and reported, but does not fail it.

6.1 Proofs
----------

The proofs are listed in the table below. The depth of a k-induction task is
its induction length. A cover task shows that the harness reaches the cases
named, so that the proof is not vacuous.

======================= ============================== ====================== ================================================
Task                    Design and size                Engine and depth       Properties
======================= ============================== ====================== ================================================
formal-llr:prove        shm_scl_ctrl and shm_scl_llr,  k-induction, depth 12  A write reaches no bank that another live path
                        2 f/g elements per path, N =   (smtbmc, Yices)        points to. A live path reads the rows that its
                        32, 8 paths, RAM stages 3 and                         own line of paths wrote last. The crossbar uses
                        4, list size and FAST_DIS                             the stage that was read. No operation, RAM
                        free, nodes decoded whole of                          write or claim runs inside a node, and after
                        up to four leaves                                     every split of a node each live path's pointer
                                                                              row equals its parent's.
formal-llr:cover        as above                       cover, depth 40        A live path reads the tracked rows through a
                                                                              pointer copied from another path, and through
                                                                              a pointer that it gained over two or more
                                                                              splits of one node.
formal-ring:job         shm_regs_ring, PBCH ring       k-induction, depth 8   Records leave in ring order, one descriptor
                                                       (smtbmc, Yices)        index after the other, never more than four
                                                                              behind CONS.
formal-ring:maint       shm_regs_ring, maintenance     k-induction, depth 8   As above, with NOP and FENCE descriptors.
                        ring                           (smtbmc, Yices)
formal-ring:cover_job   PBCH ring                      cover, depth 30        An ABORTED record taken as the third record, a
                                                                              result arriving under an abort, and a record
                                                                              taken after a cancel dropped an unissued read.
formal-ring:cover_maint maintenance ring               cover, depth 30        An ABORTED record taken as the third record, a
                                                                              FENCE closing, and a record taken after a
                                                                              cancel dropped an unissued read.
formal-progress:job     shm_regs_ring, PBCH ring, with k-induction, depth 8   The oldest descriptor in the tracker closes
                        the latencies of section 6.2   (smtbmc, Yices)        within 60 cycles, under aborts, cancels, read
                                                                              errors and NOPs.
formal-progress:maint   shm_regs_ring, maintenance     k-induction, depth 8   As above, with FENCE descriptors.
                        ring                           (smtbmc, Yices)
formal-progress:cover   PBCH ring                      cover, depth 30        A record taken under an abort as the third
                                                                              record, and one taken after a cancel.
formal-window:order     shm_search_window, 4 entries,  k-induction, depth 6   Entries retire in allocation order, each once
                        2 engines                      (smtbmc, Yices)        and only while live.
formal-window:outcome   as above                       k-induction, depth 6   Entries are launched, flushed and answered in
                                                       (smtbmc, Yices)        any order. A search entry retires with exactly
                                                                              one retire record, with a hit only after its
                                                                              engine returned a hit and no LLR error of its
                                                                              set retired before it, and with an LLR error
                                                                              only after its engine returned one. A flushed
                                                                              (duplicate, skipped or stopped) entry is never
                                                                              decoded and writes no record.
formal-window:cover     as above                       cover, depth 12        A hit retires after a later entry that
                                                                              overtook it has its result, and after a later
                                                                              entry of its set returned an LLR error. An LLR
                                                                              error retires after a later entry overtook it,
                                                                              and with the next entry of its set flushed. An
                                                                              aborted result is taken for a tag that a new
                                                                              job holds.
formal-dma:bursts       shm_dma_rd, 4 clients,         k-induction, depth 4   At most read_bursts bursts between the AR
                        read_bursts = 2                (smtbmc, Yices)        handshake and the last R beat. An LLR burst
                                                                              stays inside 1 KB and every other burst inside
                                                                              256 bytes, so no burst crosses 4 KB.
formal-dma:delivery     as above                       k-induction, depth 3   The first burst issued for a client belongs to
                                                       (smtbmc, Bitwuzla)     its oldest waiting request, which no cancel of
                                                                              that cycle matches. Every response beat of a
                                                                              client carries the tag of its oldest open
                                                                              request and bytes of that client's R beats
                                                                              only, and a request closes once.
formal-dma:cover        as above                       cover, depth 10        Two bursts in flight, a burst that ends at a
                                                                              4 KB boundary, a 64-beat LLR burst, and a
                                                                              request of client 0 or 1 closed after a cancel
                                                                              dropped a later one.
formal-move:prove       shm_search_dispatch, 2         k-induction, depth 4   No tag is in two places among the job register
                        engines, 3 LLR buffers, 32     (smtbmc, Bitwuzla)     and the four slots, in the dispatch's records or
                        tags, 4 store entries, with                           in the engines. A bound job stays in exactly one
                        the construction store                                place until its release or an abort of its ring.
                        modelled                                              A job starts once, never on the engine it moved
                                                                              from. A move leaves a decoding engine with a
                                                                              loaded job beside it and a predicted rest above
                                                                              128 cycles for an idle engine, and the job is
                                                                              offered to the slot named. The references of
                                                                              every store entry balance: the count kept from
                                                                              lookups and the four return ports equals the
                                                                              jobs that hold the entry, waiting, in the job
                                                                              register or in a slot that has not started (an
                                                                              unlabelled assertion). A fill is offered only
                                                                              while the store's fill queue has room
                                                                              (fill_fits), and the watched job's fill names
                                                                              the entry of its lookup (fill_of_lookup).
formal-move:cover       as above                       cover, depth 20        A move, one in the cycle in which the decode
                                                                              beside it ends, a moved job released or
                                                                              returning an LLR error from the engine that took
                                                                              it, a moved job filled again from its entry,
                                                                              and a job that moves back.
formal-move:feed        as above                       k-induction, depth 12  As prove, and no move while a dispatched job of
                                                       (smtbmc, Bitwuzla)     a ring that is not aborting waits for a slot.
======================= ============================== ====================== ================================================

The invariants that the induction steps of the window, DMA and tracker
proofs and of the move proof need are listed in the table below. The
lazy-copy proof keeps its own.

======================= ==================================================================================
Task                    Invariants
======================= ==================================================================================
formal-window:outcome   The live entries run from the head and carry their allocation numbers in turn. A
                        tag is launched exactly when the harness has asked its engine. A held tag is
                        launched and dropped, and a launched, dropped tag is held. A launched tag that was
                        not dropped is live and not done. A dropped live entry is done. For a live entry
                        that was not dropped, done, hit and LLR error match what the harness saw, it was
                        answered or flushed but not both, and it is neither while launched.
formal-dma:bursts       The DMA's outstanding count equals the bursts on the bus plus those in the AR skid
                        buffer, and is at most read_bursts. Every burst in the skid buffer is in its block.
                        The slave's beat count of a client is zero while none of its bursts is on the bus
                        and within the length of its oldest burst otherwise. A burst of a client other
                        than the LLR client is at most 16 beats long while it is on the bus.
formal-dma:delivery     The bursts above, plus a record of every issued burst with its length and the
                        issue number of its request, which matches the bus and the skid buffer in order.
                        The round-robin pointer is one-hot and a held grant points at a requester. The
                        waiting requests are the splitter's two stages, and the open requests are the
                        closing ones (a last response beat or a flush) followed by the realignment FIFO,
                        with their tags in order. The FIFO pointers and count agree. A partly issued
                        request is the FIFO's last entry. Each open request is owed exactly the beats
                        still in the beat register, the recorded bursts and the splitter. A request with
                        an extra AXI beat has two beats at least. The previous beat, the beat register and
                        the flush stage hold data of their own client.
formal-ring:job,        Every open tracker entry is being read, held by a unit, a FENCE or done. A FENCE
formal-ring:maint       appears on the maintenance ring only. A done slot was issued, an issued newer slot
                        has an issued older one, the harness's issue flags match the slots, and its oldest
                        open read is the slot at the read pointer. The tracker is closed and the slots are
                        empty once an abort stops waiting. These come in addition to the invariants on
                        the tracker entries and slots that the order proof already had.
formal-move:prove,      Every slot that the engine model occupies is busy in the dispatch, with the same tag
formal-move:feed        and ring there and in the job copy kept for a move. Each result waits for a busy slot
                        of its engine that the engine has freed and the dispatch has not killed, and every
                        such slot has its result. A killed slot is busy and its ring aborted in the previous
                        cycle. Each busy slot's tag points back to it, and all rings are 0 or 1. The job
                        register targets a free slot. The queue pointers are one-hot, and the tags of
                        undropped queue entries appear nowhere else. The watched tag's ring, store entry,
                        start and move records agree with where it is. A slot whose job the engine model
                        decodes is either recorded as started or taken in that cycle, another occupied slot
                        is neither, a taken slot is busy and not started, and at most one slot of an engine
                        is taken. A busy slot that the engine left without a kill was started or taken. The
                        fills that the store model counts equal the dispatch's count, at most four and below
                        four while the job register holds a job.
formal-progress:job,    The above, the wait counters of section 6.2 at most at their limits, quiet_q at
formal-progress:maint   most 4, every open entry's recorded FENCE indices equal to the stable producer
                        indices, and the wait of the oldest descriptor plus its remaining time below 60.
======================= ==================================================================================

The remaining time is an upper limit that falls by one at least in every
cycle until the record of the oldest descriptor is taken. Its reads count two
cycles for each unissued read and each missing beat, in issue order. A job
held by a unit waits for one result per unfinished tracker entry, three cycles
each. An abort waits for busy_i to stay low and four quiet cycles after it,
and for every read of the ring to return, and 22 cycles cover the longest
abort wait, which is added to the normal path because an abort can start at
any time.

6.2 Assumptions
---------------

Each assumption below is written in its harness with the reason that it holds
in the shipped design.

* Lazy copy: the sorter is replaced by free parents and a free next live set,
  with the rule that a surviving path has a live parent, because the sorter's
  candidates are valid only for live paths. A job starts only after an idle
  cycle, because the engine registers its start. N is 32. The metric limit is
  zero, because an exit by the limit takes the same step as an exit with all
  paths failed, which the free CRC input gives at every sort. Leaf roles,
  selection and kills are free.
* Job tracker: a grant answers a request. The DMA issues the ring's
  descriptor reads in grant order and never in the cycle of a cancel, a cancel
  drops every read that is not yet issued, and each issued read returns four
  beats to its own slot, where the two slots may interleave. A unit holds a
  job from its hand-over to its result, drops it only under an abort of the
  ring, and reports the ring busy while it holds it. Results carry the ring's
  number, and records are taken only when offered. Producer index, ring size,
  enable, abort requests, cancels, descriptor contents, read errors and FENCE
  indices are free.
* Tracker progress: the environment answers within the latencies listed in
  the table below, beats come in issue order (the descriptor reads share one
  AXI ID), and the other rings are idle and complete, so that every FENCE is
  met. The specification gives no latencies, so the bound of 60 cycles holds
  for these only.
* Reorder window: entries are allocated only into room, launched or flushed
  once while live and not done, in any order and never while their ring
  aborts, and released only while held. An engine answers only a launched tag
  that it was not told to drop, and two engines never hold one tag. A result
  marked aborted can come at any time with any tag. A set starts in a context
  only when none of its entries is left, and is marked failed when its LLR
  error retires, as the search unit does. Aborts, room, write handshakes and
  engine results are otherwise free.
* DMA read path: the AXI slave keeps each ID in order and interleaves IDs
  freely, with random AR stalls and response codes. Every request has a length.
  Each client numbers its requests in its tags, which the DMA only carries and
  compares with a cancel. Cancels, their tags and masks, and the enable are
  free.
* Waiting-job move: an engine takes a job into a free slot, loads it after a
  free number of cycles, and starts a loaded job of a ring that is not
  aborting while it decodes nothing and its two-entry result buffer has room.
  A decode ends after a free number of cycles, and a job with an LLR error
  returns its result at its start. An engine is movable while it decodes a job
  of a ring that is not aborting with such a job loaded beside it, and frees
  that slot on eng_move_o. Under an abort the decode stops, a loaded slot is
  freed at once and a loading one later, and waiting results are dropped.
  Results are released oldest first, one a cycle, never under an abort of
  their ring. An abort lasts until nothing of its ring is left in the dispatch
  or the engines. The search pool offers no job while its ring aborts, and a
  fetched job carries a tag not in use. The construction store is written as a
  queue of four fills, whose oldest fill ends when a free input says so, and a
  reference count for each entry. The predicted rest, wait_slot when not
  movable, the readiness of rate recovery and of the store's lookup, the entry
  that a lookup returns, priorities and the other rings' aborts are free.

The latencies of the progress proof are listed in the table below. A limit of
one cycle means that the answer comes in the cycle of the request or in the
next one.

=============================================== =========================================
Answer                                          Limit
=============================================== =========================================
Fetch grant to a request of the ring            1 cycle
DMA issue of a granted descriptor read          1 cycle
Next beat of an issued read                     1 cycle
Job taken by the search unit or the encoder     1 cycle
Result while a unit holds a job of the ring     2 cycles without a result at most
Record taken by the completion writer (the      1 cycle
completion write answered, the completion ring
not full and served in turn)
busy_i low under an abort                       from the third cycle of the abort
=============================================== =========================================

6.3 Simulator copies
--------------------

The properties are also written as concurrent assertions, at the end of the
modules or in a checker that dv/formal/shm_fv_bind_<unit>.sv binds into the
module, as listed below. ``make formal`` runs the unit testbenches scl, regs,
search and dma on both builds in the event-driven simulator with the bind file
of the unit compiled after the testbench, and a failed assertion fails the
run. The search testbench also compares the window's records with its
scoreboard (section 2).

================ ============================================================ ==========
Proof            Assertions                                                   Testbench
================ ============================================================ ==========
Lazy copy        lazy_copy_exclusive and lazy_copy_lineage (shm_scl_llr),     scl
                 survivor_of_live_path (shm_sort) for the assumption on
                 the sorter, node_quiet and node_copy (shm_fv_bind_scl.sv
                 in shm_scl), which fail the run when no node with two
                 splits was checked
Tracker order    completes_in_ring_order, done_index_steps and cons_bound     regs
                 (shm_regs_ring)
Tracker progress oldest_closes (shm_fv_bind_regs.sv in shm_regs_ring)         regs
Window order     live_from_head and retire_of_live (shm_search_window)        search
Window outcome   outcome_search_record, outcome_hit, outcome_llr_error,       search
                 outcome_flushed and outcome_answered (shm_fv_bind_search.sv
                 in shm_search_window)
DMA bursts       outstanding_bound and ar_in_block (shm_dma_rd)               dma
DMA delivery     r_of_a_client, issue_of_oldest, response_of_oldest and       dma
                 response_data (shm_fv_bind_dma.sv in shm_dma_rd),
                 push_has_room (shm_dma_rd_align)
Dispatch move    move_tag_once, move_launched_kept, move_start_once,          search
                 move_ports, move_from_decode, move_to_idle and move_lands
                 (shm_fv_bind_move.sv in shm_search_dispatch, in the search
                 testbench's file list)
================ ============================================================ ==========

The store properties of the move proof (fill_fits, fill_of_lookup and the
reference balance) have no copy in the bind file. In their place the search
testbench checks that every fill names the entry of its job's lookup and that
no store reference or fill is left once the unit is idle (section 2).

The progress assertion is checked only while the simulated environment has
kept to the latencies of section 6.2 since the tracker was last idle, because
the bound holds for those latencies only. The regs testbench answers more
slowly, so in ``make formal`` on seed 1 of both builds the check is armed in a
few hundred cycles per ring and never while the oldest descriptor has waited
more than one cycle.
response_data compares every byte of a response with the request's own R
beats at its offset, which is more than the proof's byte pattern per client.

6.4 Results and limits
----------------------

Every task passes. The run time of each task is printed in the summary of
``make formal``. The whole target, with its eight simulation runs, took 99 s
at ``-j8`` beside the other targets in the CI run on 8 cores that the README
gives (commit 36d58a4), and 238 s in the run confined to two cores (commit
038f9e8). In the first, the longest tasks were formal-move:feed (96 s),
formal-dma:delivery (92 s), which checks the 64-beat LLR bursts, and
formal-move:cover (80 s).

The realignment FIFO of each DMA read client has one place more than the burst
limit. An entry is popped one cycle after the last burst of its request
retires, so in that cycle a client can hold one entry more than it has bursts
open. With the FIFO only as deep as the limit, formal-dma:delivery fails on a
copy of the DMA, and a bounded run from reset, outside ``make formal``, loses
an open request. The request whose
first burst issues in that cycle is not queued, its data goes out under the
next request's tag, and it never closes.

The proofs have the following limits.

* The lazy-copy proof covers N = 32 with two elements per path, so two RAM
  stages, and takes the sorter and the feeder as free inputs. Nodes decoded
  whole are limited to four leaves there, the flop stages of that size, where
  the shipped builds take nodes of up to 16 leaves from theirs. The flop
  stages and the channel stage are outside the pointer table and are not
  checked.
* The reorder window is proved with 4 entries and the DMA with two bursts in
  flight, against 32 and eight in the shipped builds. The move proof runs the
  dispatch with three LLR buffers, against seven in the large build, and with
  engines, rate recovery and the construction store written from the
  specification. The store's entry choice and the length of its fills are free
  there, so the proof shows that references balance but not that an entry holds
  the right construction, which the store testbench checks.
* The progress bound of 60 cycles is the largest wait plus remaining time that
  the harness counts, not the longest wait. Bounded runs from reset outside
  ``make formal`` reached a wait of 34 cycles and found none of 40 within 52
  cycles.
* The window and the DMA have no progress proof.


7. Deliberate test bugs
=======================

``make mutants`` runs the deliberate test bugs of dv/mutants/mutants.csv. Each
row is a one-line fault, given as the line's old and new text and the test
that must catch it. A row names the test with the smallest build that was
seen to kill it in a run of dv/mutants/run.sh, so many engine rows name the
engine smoke test (``sclsmoke-b0``) rather than the engine testbench. The
faults are applied to copies of the tree under ``$(BUILD_DIR)/mutants`` and
are never built into the design. The lines are
drawn with shuf from a fixed random source by dv/mutants/draw.sh, half of
them on control logic, and each line takes its fault from a fixed list of
operators. Later draws only add rows, with ids that continue after the
highest. A row leaves the table only when it does not build or its line is
gone. dv/mutants/follow.sh moves a row with its line when edits above the line
move it or change only its spacing.

A mutant is killed when its test prints a FAIL line, fails an assertion or
calls ``$fatal``, or when the test's cycle watchdog ends it. A build error, a
run past the wall-clock limit (``MUTANT_TIMEOUT``, 600 s) or an exit without
any report is not a kill, and fails the target as a survivor does. Every test
named in the table first runs without a fault in the same run, and its
mutants count only when that run passes. A mutant's build starts from a copy
of that build, and only the generated C++ files whose text the fault changes
are compiled again. The C++ is compiled at the optimization of the unit
tests, through ccache where it is installed, with its cache in
``$(BUILD_DIR)/ccache`` unless ``CCACHE_DIR`` names another. Every run is
given the plusarg ``+stop_at_fail``, on which the engine testbench ends at its
first error with a FAIL line instead of finishing its job list.

The runs, the builds without a fault and the proofs share one pool of
``MUTANT_JOBS`` slots, one for each core unless set. A mutant or a proof takes
one slot, and a build without a fault compiles on up to half of them. The
builds without a fault start first, the longest first by the times of the
last run, and then the proofs and the mutants, grouped by test in the same
order. Each run writes the wall and CPU seconds of its Verilator run, its
copy of the build, its compile and link, and its simulation to the file
``steps`` beside its logs.

A survivor needs a new test that kills it or a proof that it is equivalent
to the design, so each row ends killed, proved equivalent or waived. A row with
proof settings in dv/mutants/proofs/ (``<id>.eqy`` or ``<id>.sby``) is proved
by dv/mutants/prove.sh in the same run of ``make mutants``, and counts as
proved equivalent when its test does not kill it and its proof passes. Each
proof reads the RTL once as it is and once with the fault applied. An eqy
proof takes both to the state that one reset cycle leaves. A SymbiYosys proof
runs a miter (``<id>.sv``) of the original module and the mutated one, renamed
with the suffix ``_mutant``, under the same free inputs. Reset is assumed in the
first cycle, registers without a reset power up alike, and the outputs and a
register invariant are asserted equal by k-induction. A row that is neither
killed nor proved may be waived in dv/mutants/waived.txt with its reason, for
at most two rows. A proof that fails, is undecided, runs past
``MUTANT_PROOF_TIMEOUT`` (1,200 s) or cannot run fails the target. So do a
third waiver, a waiver without a reason, a waiver of a row with a proof, and a
killed row whose proof passes or that is still waived.

The proved rows are listed in the table below.

====== =================== ================================ ============================================
Row    Module              Fault                            Proof
====== =================== ================================ ============================================
m024   shm_rrec_fill       Reset value of s1_last_q is 1    eqy, s1_last_q and s1_valid_q unmatched,
                                                            induction to depth 4
m034   shm_enc_out_pack    count_q + 128 for count_q - 128  eqy, the 8-bit count wraps
m036   shm_search_dispatch Default drop slot is 1           eqy over the dispatch and the window joined
                                                            by the unhold port, the drop search and the
                                                            unhold port unmatched, large build
m043   shm_search_pool     Reset of stop_tag_q[1] written   Miter, the tag of set 1 compared only while
                           to index 2                       its stop flag is set, and the stop flag rule
                                                            checked on shm_search in both builds
m051   shm_regs_ring       slot_sent_q kept through reset   Miter, the sent flags compared only on busy
                                                            slots, all four rings
m071   shm_scl_ctrl        next_pair taken from             eqy, the 8-bit next_pair keeps only the low
                           pair_end[8:0]                    8 bits of pair_end
====== =================== ================================ ============================================

The line of m043 writes index 2 of a two-entry array. The simulator and the
synthesis drop the write with a warning, and the proof reads the same design
with slang's index check as a warning, so stop_tag_q[1] keeps its value
through reset in all three. The reset branch of m051 assigns the register its
own value, which the proof maps to an enable (dv/mutants/proofs/aload_hold.v)
before its registers are made synchronous.

Row m029 (reset value of the stage-2 valid of the threshold scan) shows at no
port of the construction unit, because the unit reads the scan only after a
start. The construction testbench checks in the hierarchy that every stage of
the scan stays empty from reset to its first start, and this check kills it.

Row m044 (the pool's pick keeps only the entry being taken) adds one idle
cycle after every dispatch from the pool and changes no record. The search
testbench holds rate recovery until the pool holds eight jobs, then keeps it
ready and checks that the first prefetches, one for each LLR buffer, are taken
on consecutive cycles. This check kills the row.

Thirteen rows (m054 to m066) were drawn on the lines changed by the move of a
waiting job, the rate-recovery hold, the 32-entry window and pool, VERSION,
ENG_MOVED and the COAL_COUNT fix, in the dispatch, pool, window, rate-recovery,
engine and register units, with draw.sh's changed-line mode taken against the
table's state before those changes. All thirteen are killed in ``make
mutants``, seven of them by the design's own assertions or the testbench
watchdog, as the first report that the target prints for each row shows.

Twelve rows (m067 to m078) were drawn on the lines changed by fast decoding in
the engine's controller, feed, node unit, partial sums, CRC and cycle count,
with draw.sh's changed-line mode taken against the table's state of release
1.0. The ten engine rows drawn before them were moved with their lines by
follow.sh. Of the twelve, nine are killed, m071 is proved equivalent and two
are waived. Row m067 (the engine's predicted rest not cleared at the end of a
decode) survived the engine testbench at first, which now checks that an idle
engine holds no predicted rest. Rows m068 (the node column lookups not
stopped by a stop or a start) and m077 (the node's stage and type latched in
every cycle of an operation) change no value that is read, by the reasons in
dv/mutants/waived.txt, and were not proved.

Ten rows (m079 to m088) were drawn on the construction store and on the lines
of the dispatch and the construction unit that changed with it. They are listed
in the table below. Eleven rows of the dispatch, the search unit and the
construction unit (m016, m031, m036, m038 to m042, m056, m058 and m062) were
moved with their lines by follow.sh, and the miter of m036 follows the
dispatch's new store ports.

====== ======================= ================================================ ==========
Row    File                    Fault                                            Test
====== ======================= ================================================ ==========
m079   shm_cons_store.sv       Reset value of run_q (a fill under way) is 1     store-b0
m080   shm_cons_store.sv       The entry of a missed key is left invalid        store-b0
m081   shm_cons_store.sv       A lookup hits an entry whose key differs         store-b0
m082   shm_cons_store.sv       pins_q kept through reset                        store-b0
m083   shm_cons_store.sv       Parameter and role rows of a fill swap kinds     store-b0
m084   shm_search_dispatch.sv  A ring's busy raised by the job register's job   search-b0
                               of the other ring
m085   shm_search_dispatch.sv  Head entry of the wait queue read from place 1   search-b0
                               while the head is place 0
m086   shm_search_dispatch.sv  The entry of a discarded job's reference         search-b0
                               written to index 4 of the four return ports
m087   shm_search_dispatch.sv  The valid of a dropped slot's reference driven   search-b0
                               on return port 3, which the discard drives
m088   shm_cons.sv             An encode construction's busy raised while the   cons-b0
                               unit is idle instead of while it runs
====== ======================= ================================================ ==========

Row m084 survived the search testbench at first, because the window's own busy
hides the dispatch's at the unit's port. The testbench now checks the
dispatch's busy for every job it offers to an engine, which kills it. The miter
of m036 compares the dispatch's store reference returns as one code each, zero
without a valid, because the store reads an entry only with its valid.

Five rows were drawn on the lines changed by the 64-beat LLR bursts and the
shared sub-block pattern. They are listed in the table below. Row m053 left the
table with its proof, because its line of the burst splitter is gone, and rows
m000, m052 and m026 were moved with their lines by follow.sh. Thirteen engine
rows (m004 to m010, m049, m070, m073, m074, m076 and m078) name the engine
smoke testbench, sclsmoke-b0, which kills each of them in a fraction of the
engine testbench's time. The other engine rows keep scl-b0.

====== ======================= ================================================ ==========
Row    File                    Fault                                            Test
====== ======================= ================================================ ==========
m089   shm_enc_out_pkg.sv      The sub-block position subtracts the offset      enc-b0
                               within a block instead of adding it
m090   shm_dma_split.sv        The last burst's length loses the top bit of     dma-b0
                               its block
m091   shm_dma_split.sv        The beats to the next block boundary add the     dma-b0
                               start offset instead of subtracting it
m092   shm_dma_split.sv        The beats left after a burst subtract the        dma-b0
                               burst's start offset instead of adding it
m093   shm_dma_split.sv        The next burst's block address steps backward    dma-b0
====== ======================= ================================================ ==========

Six rows were drawn on the lines changed by the eight-entry store and the start
in the cycle after a decode ends. They are listed in the table below.

====== ======================= ================================================ ==========
Row    File                    Fault                                            Test
====== ======================= ================================================ ==========
m094   shm_cons_store.sv       The chosen entry is the victim on a hit and the  store-b0
                               hit entry on a miss
m095   shm_cons_store.sv       A take lowers the chosen entry's reference count store-b0
                               instead of raising it
m096   shm_cons_store.sv       The entry given back is the victim on a hit and  store-b0
                               the hit entry on a miss
m097   shm_scl.sv              Room at a decode's end read from the other       scl-b0
                               result-buffer signal, swapped with the one used
                               at other times
m098   shm_scl.sv              The job beside a decode is never taken in the    scl-b0
                               decode's last cycle
m099   shm_scl_hold.sv         The result buffer's spare room read from the     scl-b0
                               wrong entry
====== ======================= ================================================ ==========

The results of all rows are given in the table below. They are those of the
run of ``make mutants`` in the CI run on 8 cores that the README gives (commit
36d58a4), and the run on two cores (commit 038f9e8) gave the same.

=============================================== ============ ===================== ================
Figure                                          Result       Target                Make target
=============================================== ============ ===================== ================
Rows in the table                               97           30 or more            ``make mutants``
Killed                                          89           every row not proved  ``make mutants``
                                                             or waived
Proved equivalent                               6            every survivor        ``make mutants``
Waived                                          2            at most 2             ``make mutants``
Survived or not judged                          0            0                     ``make mutants``
=============================================== ============ ===================== ================

8. Coverage
===========

``make coverage`` measures line and branch coverage of rtl/ and the cover
points of section 8.4. The unit testbenches of both builds and both harness
builds of ``make test`` are built with Verilator's line and user coverage
(``--coverage-line --coverage-user``) and the bind modules of dv/cover, and
every run of a unit testbench and of a top-level or perf test leaves its
coverage file in build/cover/data. ``make coverage`` merges these files with
dv/cover/cover_report.py. It builds and runs only the testbenches whose
coverage file is missing or older than their build, so after ``make test`` in
the same tree it only merges, and in a clean tree it runs every test itself.
The bind modules connect to internal signals by name, so the RTL is compiled
unchanged. On seed 1 the 90 figure lines of the top-level tests and every
top-level result were the same from the instrumented harness builds as from
builds without coverage. A test that fails or crashes fails ``make coverage`` unless
dv/known_failing.txt excuses it as in ``make test``. A listed
test is reported, and its coverage file is still required.

8.1 Counting
------------

A line is a source line of rtl/ inside a statement block that Verilator
instruments. It is covered when a block that holds it ran in any test, build or
instance. A branch is one arm of an ``if``, an ``else``, a case item or a
conditional operator, and it is covered when it was taken. Every module counts
once, however many instances and builds it has. Testbenches, the harness and
the bind modules are not counted. The package holds types, constants and
functions only, whose statements are counted where they are called, so it has
no points of its own.

The target is 90% of lines and 90% of branches over rtl/. The target fails
when either total is below 90%, when a coverage file is missing or has a line
that cannot be parsed, when an exclusion matches nothing or removes a point that
was hit, or when a cover point has no hit or is missing from the data.

8.2 Results
-----------

The figures below are those of ``make coverage`` in the CI run of this
revision confined to two cores on a clean clone (commit 038f9e8, seed 1), over
the unit testbenches
and the top-level tests of both builds. The construction store is counted with
cons. Lines and branches are counted after the exclusions of section 8.3, and
283 lines and 272 branch arms are left out as not counted by the simulator.

======== ============= ========= ================ ========= ==============
Unit     Lines         Lines %   Branch arms      Arms %    Make target
======== ============= ========= ================ ========= ==============
common   139 of 139    100.0%    81 of 81         100.0%    make coverage
cons     674 of 674    100.0%    248 of 249       99.6%     make coverage
dma      235 of 235    100.0%    99 of 99         100.0%    make coverage
enc      746 of 746    100.0%    376 of 378       99.5%     make coverage
regs     527 of 527    100.0%    310 of 310       100.0%    make coverage
rrec     324 of 324    100.0%    126 of 126       100.0%    make coverage
scl      1071 of 1085  98.7%     461 of 473       97.5%     make coverage
search   897 of 897    100.0%    322 of 322       100.0%     make coverage
top      4 of 4        100.0%    none             -         make coverage
pkg      34 of 34      100.0%    9 of 12          75.0%     make coverage
Total    4651 of 4665  99.7%     2032 of 2050     99.1%     make coverage
======== ============= ========= ================ ========= ==============

All 135 cover points were hit. The code that stays uncovered is listed with
its reasons in section 8.5. The functions of shm_pkg (34 lines and 12 branch
arms) are counted in this run and were not counted in the run of release 1.1,
since the package took the sub-block pattern. Why the simulator now counts
them was not looked into. ``make coverage`` took 4 s in that
run, because ``make test`` had built and run every test with the
instrumentation.

8.3 Exclusions
--------------

The exclusions are kept in dv/cover/exclusions, each with its reason, and are
listed in the table below. Only code that no shipped build can execute is
excluded.

============================ ========================== ==============================================
Code                         Files                      Reason
============================ ========================== ==============================================
Localparam table functions   shm_cons, shm_enc_crc,     17 functions, such as crc_columns and
                             shm_rrec_read, shm_crc,    pick_width, evaluated in elaboration only.
                             shm_scl_pbch, shm_ram_1rw  Nothing of them runs in simulation
Default arms of state cases  shm_cons, shm_enc_ctrl,    Four arms. The state register is reset and
                             shm_regs_cplw              only loaded with named states, and every
                                                        named state has its own arm
W burst checker              shm_dma                    Simulation only (between ifndef SYNTHESIS
                                                        and endif), fires on a protocol fault that
                                                        an assertion reports
Decode cycle count caps      shm_scl                    Three arms. The counts saturate at 65,535,
                                                        and a decode ends within a few thousand
                                                        cycles
============================ ========================== ==============================================

The entries marked unmeasured in dv/cover/exclusions are reachable code that
the simulator does not count. Verilator 5.052 never counts a branch arm whose
statement returns from a function, even when it is taken, which was seen on a
two-line function. Such arms are taken out of the figures and reported as a
separate number by ``make coverage``. They are listed in the table below with
the test that checks them instead.

============================ ========================== ==============================================
Code                         File                       Checked by
============================ ========================== ==============================================
Generated table rows         shm_cons_rom_pkg           The constructions of the cons testbench
                                                        against the model and a 38.212 reference
Payload masks                shm_enc_fetch              The enc testbench at every A of 12 to 25
                                                        and unaligned payload addresses
Zero penalty arm             shm_sort                   Every sort of the scl testbench against
                                                        the model's trace
Unscrambled PBCH positions   shm_scl_pbch               pbch_vectors at L_max 4, 8 and 64
Saturation of g              shm_scl_fg                 Bit-exact results against the model's
                                                        fixed-point decoder
============================ ========================== ==============================================

8.4 Cover points
----------------

The cover points are written as cover properties and covergroups in the bind
modules of dv/cover and are listed in the table below. A covergroup bin is one
point. Every point must be hit at least once over all runs. ``make coverage``
counts 135 points, 33 cover properties and 102 covergroup bins. The bind module
shm_cov_regs.sv holds the register points and ``cg_status``, shm_cov_scl.sv the
engine points, ``cg_decode``, ``cg_dec_rate``, ``cg_node`` and ``cg_node16``,
shm_cov_rrec.sv the two
saturation points, and shm_cov_top.sv ``kill_beside_hit``, ``cg_enc_rate``,
``cg_uci`` and ``cg_abort``.

================================ =============== ==================================================
Point                            Sampled in      Shows
================================ =============== ==================================================
``repeat_saturate_high``         shm_rrec_fill   Repetition combining clips a sum above +127
``repeat_saturate_low``          shm_rrec_fill   Repetition combining clips a sum below -127
``rnti_split_at_crc_bit``        shm_crc         Two enabled RNTIs of one live path expect
                                                 different values at a distributed CRC bit
``kill_beside_hit``              shm_top         Every path of one engine failed in a job while
                                                 the other engine hands over a hit
``normalize_all_max``            shm_scl         A sort subtracts a non-zero best metric in a job
                                                 whose channel LLRs all have magnitude 31 or more
``early_exit_all_failed``        shm_scl_ctrl    Early exit because every survivor failed
``early_exit_metric_limit``      shm_scl_ctrl    Early exit by the metric limit with a survivor
                                                 unfailed
``early_exit_node_all_failed``   shm_scl_ctrl    Early exit after a node decoded whole because
                                                 every survivor failed
``early_exit_node_metric_limit`` shm_scl_ctrl    Early exit after a node decoded whole by the
                                                 metric limit with a survivor unfailed
``cg_node`` (13 bins)            shm_scl         A rate-0 node decoded whole at every list size,
                                                 and repetition, rate-1 and SPC nodes at lists
                                                 2, 4 and 8, at the node's load
``cg_node16`` (4 bins)           shm_scl         Each of the four types at 16 leaves
``cg_decode`` (24 bins)          shm_scl         Every list size, every decode N from 64 to 512
                                                 and their cross, at the job handshake (K is at
                                                 least 36, so N = 32 never occurs)
``cg_dec_rate`` (5 bins)         shm_scl         Repetition, puncturing and shortening of decode
                                                 jobs, and each side of the switch at the nearest
                                                 E (7 E - 16 K below 7, 16 K - 7 E at most 7)
``cg_enc_rate`` (5 bins)         shm_top         The same for encode code blocks, at the
                                                 construction request
``cg_uci`` (4 bins)              shm_top         One block without parity-check bits, one block
                                                 with them for each value of n_PC^wm, two blocks
                                                 (two blocks never carry parity-check bits)
``cg_status`` (23 bins)          shm_regs        Every completion status that a ring can produce,
                                                 on every ring, at the record's write response
``cg_abort`` (24 bins)           shm_top         A ring abort starting while a job of the ring is
                                                 unread, in a descriptor read, queued, in rate
                                                 recovery, decoding, held in an engine or in the
                                                 reorder window, for UCI in payload fetch, CRC and
                                                 construction, transform or output, and for ring 3
                                                 with a FENCE waiting
``prod_write_meets_fetch``       shm_regs        RING_PROD written in a fetch decision cycle
``irq_clear_meets_set``          shm_regs        IRQ_STATUS cleared as hardware sets the bit
``err_clear_meets_set``          shm_regs        ERR_STATUS cleared as hardware sets the bit
``abort_done_clear_meets_set``   shm_regs        RING_STAT.ABORT_DONE cleared as hardware sets
                                                 the bit
``ring_restart_meets_error``     shm_regs        RING_STAT restart with a new descriptor error
``cpl_restart_meets_error``      shm_regs        CPL_STAT restart with a new record write error
``cpl_cons_meets_full``          shm_regs        CPL_CONS written while the completion ring is
                                                 full
``coal_count_lowered_to_count``  shm_regs        COAL_COUNT written at or below the completions
                                                 already counted, in a cycle without a completion
``read_meets_write``             shm_regs        Read and write of one register in one cycle
``counter_read_meets_step``      shm_regs        Engine counter read as it increments
``aw_before_w``                  shm_regs_lite   AW taken before W
``w_before_aw``                  shm_regs_lite   W taken before AW
``aw_with_w``                    shm_regs_lite   AW and W taken together
``ctrl_en_clear_meets_read``     shm_regs        CTRL.EN cleared with a descriptor read in flight
``ring_en_clear_meets_read``     shm_regs        RING_CTRL.EN cleared with a read of that ring in
                                                 flight
``cpl_en_clear_meets_write``     shm_regs        CPL_CTRL.EN cleared while a completion record
                                                 write is in progress
``abort_meets_aborting``         shm_regs        RING_CTRL.ABORT written while ABORTING
``restart_meets_aborting``       shm_regs        RING_STAT restart written while ABORTING
``prod_write_meets_aborting``    shm_regs        RING_PROD written while ABORTING
``fetch_priority_tie``           shm_regs_fetch  Two or more rings with a descriptor to read at
                                                 the same highest priority
``cpl_ring_full``                shm_regs_cplw   A completion waits on a full completion ring
``pbch_lmax_4``                  shm_regs_ring   PBCH descriptor with L_max 4
``pbch_lmax_8``                  shm_regs_ring   PBCH descriptor with L_max 8
``pbch_lmax_64``                 shm_regs_ring   PBCH descriptor with L_max 64
================================ =============== ==================================================

The meeting points cover every row of specification section 3.2, the
write-one-to-clear and restart rows once for each register.

8.5 Uncovered code
------------------

The code that stays uncovered after ``make coverage`` is listed in the table
below with its reason. ``make coverage`` writes the full list to
``$(BUILD_DIR)/cover/uncovered.txt``.

====================================== ====================================================
Code                                   Reason
====================================== ====================================================
shm_cons_ilv.sv:80, else arm           Not reached. Decode and PBCH jobs use the input-bit
                                       interleaver, and encode jobs seem to issue no
                                       interleaver rows, which was not proved
shm_enc_out_ilv.sv:121, then arm       Unreachable as far as read: E_r below the triangle
                                       side T needs T(T-1)/2 < E_r < T, which no E_r of 1
                                       or more meets. Not excluded, because not proved
shm_enc_out_ilv.sv:316, else arm       Not reached. No test held the interleaver without
                                       an advance in that branch
shm_scl_cycles.sv:95, else arm         The predicted rest never falls below the bound of
                                       a node decoded whole. Not reached
shm_scl_ctrl.sv:337 to 340, else arm   A leaf pair whose feed entry arrives only after the
                                       walk reached it. Not reached
shm_scl_ctrl.sv:185 to 188,            Arms that return from a function (node_splits,
shm_scl_cycles.sv:62 to 71,            node_saving and whole), which Verilator 5.052 does
shm_scl_feed.sv:103 to 107             not count, taken by every node of the scl
                                       testbench. Not excluded, so counted as uncovered
shm_pkg.sv:669, then arm               The floor of N at 32 in shm_n_log. Unreachable as
                                       far as read, because K of at least 18 gives n2 of
                                       8 or more and n1 of 5 or more. Not excluded,
                                       because not proved
shm_pkg.sv:678 and 679, then arms      Arms that return from shm_rm_mode, which Verilator
                                       5.052 does not count, although the repetition and
                                       puncturing jobs of rm_modes take them
====================================== ====================================================

9. Netlist tests
================

``make pnr`` proves every routed unit netlist equal to its RTL and then runs
the netlist tests of dv/gate on the small build's full netlist of
``make synth-b1``, which are listed in the table below. doc/layout.rst gives
the equivalence rules (section 5) and the details of both tests (section 6).

=============== ===============================================================
Target          Contents
=============== ===============================================================
gate-reset      tb_gate_reset starts the netlist from unknown register values
                in four states. The control outputs are unknown before reset,
                low while ``rst_ni`` is low, and known for 64 cycles after it
                rises
gate-harness    The top-level test ``e2e_single`` on the netlist in place of
                the RTL, with the register-file macros on the model
                dv/gate/fakeregfile_32x46.sv
=============== ===============================================================
