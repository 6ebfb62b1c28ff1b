..
   ===========================================================================
   design_review.rst
   Review findings, fixes and covering tests
   ===========================================================================

#############
Design Review
#############

1. Scope
========

The plan of the block was reviewed before design work by reading only.
Concrete cases were worked through it (operations that meet on the same state,
full queues, errors and resets in mid-operation), and its cycle budgets were
recomputed. The figures in the failing cases are estimates of the plan at the
time, made by reading, and not measurements unless a make target is named. A
second review of the plan followed with the same method. Every fault that was
shown with a failing case is listed below with its fix and the test or run that
covers it. Test names are those of doc/test_plan.rst. Ring abort, PBCH decoding
and UCI encoding were reviewed again in the same way when they were designed,
and findings 17 to 20 come from that review. Early exit was reviewed in the
same way when a limit that grows with the bit index was proposed, and findings
21 to 26 come from that review. The LLR prefetch ahead of slot allocation,
largest-N dispatch and the handshake of aborted engine results were reviewed in
the same way from the specification and the package, and findings 27 to 36 come
from that review. The move of a waiting job between engines, the pick over the
whole window and its growth to 32 entries were reviewed in the same way from
the requirements, the specification and the change, apart from their design,
and findings 37 to 42 come from that review. The cases worked and found to hold
as section 5.6 gives them were a move that meets the start, a kill, a result or
an abort, aborts of either decode ring during and after a move, an LLR read
error on a moved job and on a job dispatched ahead of it, duplicates, a full
window and pool, every buffer held, reset in mid-move, and the small build's
single engine. Fast decoding (specification section 6.8) was reviewed in the
same way from the requirements and the plan, with its node walk rebuilt at
N 512 and K 164, and findings 43 to 47 come from that review. The construction
store and the feed sizing of ``make feed-model`` were reviewed from the
requirements, the specification and the change, apart from their design, and
findings 48 to 52 come from that review. The cases worked and found to hold as
section 5.6 gives them were a start on one engine in the cycle in which the
other would start the same job (two slots never hold one job), aborts of either
decode ring while a job waits, loads, moves or has its construction running, an
LLR read error on a moved job, a construction reused after an abort, a full
window, reset in mid-load and in mid-construction, the small build, the sizes
11 and 8 on one candidate, every entry in use, a fill for an entry whose jobs
were all dropped, four references given back in one cycle, an encode
construction among store constructions, and every exit path of a job. LLR
sharing, eight store entries and the start in the cycle after a decode ends
were reviewed in the same way from the requirements, the plan and the change
to the specification, apart from their design, and findings 56 to 63 come from
that review. The cases worked and found to hold were sharing within one set
with a read error of either job, the order of sharing jobs across two sets of
a ring, duplicates, skipped jobs and jobs left undispatched after an error as
sources, one address at two modes, LLR memory reused by software, buffers held
by sources and sharers in both builds, a source that moves, a third job with
one key, the store's reference counts with eight entries, and the start
meeting a move or an abort. Adaptive list escalation (specification section 8)
was reviewed in the same way from the requirements, the plan and the
specification of release 1.1, with the node walk rebuilt from the NR
reliability sequence at N 512 and K 164 (12 repetition, 11 rate-1 and 12 SPC
nodes, and 119 sorts at list 8, 77 at list 4 and 35 at list 2), and findings
64 to 67 come from that review. The cases worked and found to hold were aborts
in mid-attempt and at a restart, LLR errors, the held result, list-1 starts, a
start list at or above the list size, two RNTIs that disagree on a CRC bit,
reset in mid-retry, the small build and a waiting job that moves during a
retry. Section 8 of the specification was then reviewed again in the same way
from the requirements, the plan, findings 64 to 67 and the sections that it
cites, and findings 68 to 79 come from that review. Findings 68 to 72 are
faults shown with a failing case, and findings 73 to 79 are statements that
could be built or reported in two ways. The cases worked and found to hold
were EE_DIS against the retry decision and every record, aborts in the first
attempt, at the restart, in the retry and with the result held, a move during
a retry, a retry with an earlier result held, reset, LLR errors of the job and
of an earlier job, start lists and list sizes that change between jobs,
duplicates, the buffers and store entries, the list-1 rule and the field
positions. Escalation is not built, so none of the covering tests and runs of
findings 64 to 79 exists yet. Findings 80 and 81 were found after release 1.1,
the first by a top-level run from a random start state and the second by
reading the equivalence step of the layout flow against doc/layout.rst,
section 5.

2. Findings
===========

The findings are listed in the table below. Severity is Major when a result can
be wrong or a target missed, and Minor otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - CRC bits checked after the sort. At list 2, with the transmitted path at
       metric 0 and a wrong-signed CRC-bit LLR, both failing children survive
       and the DCI is missed.
     - Major
     - Each candidate's RNTI mask is computed before the sort. Superseded in
       part by finding 12, which keeps failed candidates in the ranking.
     - ``scl`` testbench (list-2 case), ``list2_crc_bit``
   * - 2
     - No check of K against E. E = 108 with A = 100 gives 16 RNTI-masked CRC
       bits without a position, and a hit is reported with an unchecked RNTI.
     - Major
     - Sizes with K above E and candidates with E of 0 or above 8,192 are
       skipped and counted in the set's completion.
     - ``search_corners``, ``search`` testbench
   * - 3
     - Normalizing after every metric update puts an 8-way minimum in the
       one-cycle frozen pair, so the large build needs about 1,861 cycles.
     - Major
     - Normalization only at sorts, with the rank-0 metric.
     - ``perf_cycles``, ``scl`` testbench (all-maximum LLRs), ``search_corners``
   * - 4
     - First-free-slot dispatch, 200-cycle construction and a small reorder
       window leave the engines at about 82% busy.
     - Major
     - Dispatch to an idle engine, else the one with fewer occupied slots, else
       the one predicted to finish first. Construction at 16 entries a cycle.
       Reorder window of 16 jobs.
     - ``perf_busy``
   * - 5
     - Reset in mid-traffic with a hit write half sent and two LLR bursts
       outstanding. Stale read data is taken as the next job's LLRs and the
       block hangs.
     - Major
     - ``rst_ni`` must be asserted together with the AXI fabric and
       register-bus resets (specification section 2.4). The testbench resets its
       memory model and register driver in the same cycle.
     - ``reset_midtraffic``
   * - 6
     - PBCH descrambling started the Gold sequence at c(0) and ignored the
       offset v M, and a one-step generator is too slow for the 1,600-step start.
     - Major
     - A many-steps-per-cycle generator and descrambling with c(j + v M) after
       selection.
     - ``scl`` testbench (py3gpp blocks), ``pbch_vectors``, ``pbch_low_snr``
   * - 7
     - FENCE waited only for fetched jobs, so a search set posted before it but
       not yet read ran after the FENCE completed.
     - Major
     - FENCE records every other ring's producer index when read and completes
       once those rings have completed every descriptor below it.
     - ``fence_unfetched``, ``regs`` testbench
   * - 8
     - The large build's LLR stages, 6 rows of 2,048 bits, tile into 128
       register-file macros at about 9% use.
     - Major
     - The RAM wrapper maps an instance onto macros only when it is at least
       half as deep as the macro. Otherwise it stays in flops.
     - ``common`` testbench (mapping), macro count of ``make synth``
   * - 9
     - The triangular channel interleaver cannot read a 32-bit column from a
       word-wide RAM, so E = 8,192 takes 7,931 reads.
     - Minor
     - 32 one-bit banks, bit (row, column) in bank (row + column) mod 32.
     - ``encout`` testbench, ``uci_max``, ``perf_uci``
   * - 10
     - DCI sizes below 12 bits decoded their padding as information, so a
       size-10 DCI also hit at size 6.
     - Minor
     - Padding positions are known zeros.
     - ``search_corners``, ``search`` testbench
   * - 11
     - Repetition combining saturated at 8 bits and could give -128.
     - Minor
     - Symmetric saturation at +/-127.
     - ``rep_saturation``, ``rrec`` testbench
   * - 12
     - Removing the failing child of every parent at each CRC bit leaves only
       passing paths after the last CRC bit, so noise decodes as a hit with a
       valid RNTI. A noise-only PBCH block at list 8 always passes, and the
       undetected error rate approaches the block error rate.
     - Major
     - Failing candidates are marked failed and ranked by metric like any
       other. Descendants of a failed path stay failed. Early exit when every
       survivor has failed. Only unfailed paths are selected (specification
       sections 6.5 and 6.6). Ranking passing candidates first would bring the
       fault back, so a failed candidate can displace a passing one. The
       reference model loses a DCI this way in 30 of 71,387 noisy list-2 and
       list-4 frames (``make rank-study``).
     - ``scl`` testbench (noise-only K = 56 at list 8), ``search_blind``
   * - 13
     - An unsegmented encode with A = 100 and E = 8,128 fills the triangle
       (T = 127). Bank 30 of the (row + column) mod 32 banks receives 316 bits
       but holds 256.
     - Major
     - 32 banks of 512 bits each, bit (row, column) at address
       4 row + floor(column / 32).
     - ``encout`` and ``enc`` testbenches, ``uci_triangle``
   * - 14
     - After an LLR read error, which hits were written and the reported
       candidate depended on engine and AXI timing, so the completion record
       could not be predicted.
     - Major
     - The error takes effect when the failing job retires in expansion order.
       Earlier hits are written, later results are discarded, and the first
       failing candidate and the skips before it are reported.
     - ``dma_errors``, ``search`` testbench
   * - 15
     - Construction scanned all 1,024 reliability entries for every job, about
       83 cycles for N = 128, while an early-exit N = 128 decode lasts about 70,
       so the engines idle between jobs.
     - Major
     - The reliability sequence is stored per N, so construction time scales
       with N.
     - ``cons`` testbench (cycles per N), ``perf_busy``
   * - 16
     - A completion for a descriptor that was never read carried a cookie the
       block did not have, and the plan did not give the value written.
     - Major
     - The cookie is written as 0 with COOKIE_VALID clear, so software
       identifies the job by ring and descriptor index.
     - ``dma_errors``, ``regs`` testbench
   * - 17
     - Abort of the search ring while a dispatch is half done. The engine slot
       already holds the job, and its construction request is still offered
       to shm_cons. A receiver that refused requests of the aborted ring would
       leave the slot waiting for rows that never come, and the abort would
       never end.
     - Major
     - Receivers take every item of a dispatch already started. shm_cons
       finishes every construction it accepts, shm_rrec ends an aborted fill
       with a last row, and the engine frees a killed slot once both fills
       have ended.
     - ``scl``, ``rrec`` and ``search`` testbenches, ``abort_search``,
       ``abort_random``
   * - 18
     - A hit record at 0x0FF0 crosses 4 KB and is written as two bursts. If the
       abort stopped the second burst, the first would never get its response,
       and if it did not, the record would land after the abort.
     - Major
     - The DMA has no abort input. It issues and completes every burst of a
       client request it has accepted, and units stop offering new requests.
       Such a record may hold any value (specification section 5.7).
     - ``abort_random``, ``search`` testbench, ``encout`` testbench (abort
       with the last write awaiting its response)
   * - 19
     - A descriptor read is issued, ABORT is written, then the read returns
       without error. One rule gave COOKIE_VALID 1 and another 0.
     - Minor
     - A descriptor read that completes after the ABORT write gives
       COOKIE_VALID 0 (specification section 5.7).
     - ``regs`` testbench (abort with reads in flight), ``abort_corners``
   * - 20
     - Four decode constructions are queued when a search set starts on four
       free slots, so an encode construction could wait for all of them,
       against the stated wait of one.
     - Minor
     - shm_cons takes at most one decode request while an encode waits, so the
       encode waits for the construction in progress and one more (specification
       section 7.4).
     - ``cons`` testbench
   * - 21
     - A shape table scaled the metric limit by bit-index segment, with entries
       below 256 fitted on DCIs of A 40 only. At list 8, A 81 to 140, E 864 and
       limit 34, a clean DCI with one wrong-sign LLR of magnitude 12 at bit 0
       reaches its first information bit (127) with metric 12 against a
       checkpoint limit of 11 and is rejected. At list 4, A 40 or a single
       limit it is a hit.
     - Major
     - The shape table was dropped. It stopped noise-only decodes no earlier
       than a single limit at any of the three operating points
       (specification section 6.6), so the engine keeps its single limit, and
       each point's prescribed limit is searched over every list size and
       DCI sizes of 12 to 140 bits.
     - ``make accuracy`` (settings search), model check ``one wrong LLR kept
       at limit 34`` of ``model-test``, ``ee_search_p2``, ``ee_search_p3``
   * - 22
     - The noise-only decode-time target was not judged at any stated point or
       by any test on the engine, and the specification's own estimate misses
       it at P1 (85.2% of the full decode in ``make ee-study``).
     - Major
     - Section 6.6 states the three points, their limits and the tests that
       judge the target. The miss at P1 is a known issue.
     - ``perf_noise_p1``, ``perf_noise_p2``, ``perf_noise_p3``
   * - 23
     - PBCH noise at list 8 with every path failed at bit 511, the last
       information bit. EARLY_EXIT and ENG_EARLY could be read either way,
       because no bit was left to skip.
     - Minor
     - EARLY_EXIT is set and ENG_EARLY counts the job also at the last
       information bit (section 6.6).
     - ``scl`` testbench (noise-only PBCH blocks at list 8), ``ee_counters``
   * - 24
     - ENG_JOBS and ENG_EARLY could not be predicted after an LLR read error
       in a set, or for a finished early-exit result held when an abort of
       its ring arrives.
     - Minor
     - Section 6.6 states when each counter increments, that a result held in
       the first cycle of an abort is counted in neither, and which sums are
       free because they depend on engine and bus timing.
     - ``ee_counters``, ``llr_error_order`` and ``move_llr_error`` (bounds
       after an LLR error), ``scl`` testbench (no counter strobe for a taken
       aborted result)
   * - 25
     - K is at least 36, so N 32 cannot be decoded from the ports, yet the
       specification gave decode N as 32 to 512.
     - Minor
     - Decode N at the ports is 64 to 512 (section 1).
     - None needed (wording)
   * - 26
     - Two figures of the early-exit section named no make target, and the
       study and the settings used different frame counts without saying so.
     - Minor
     - Every figure of section 6.6 names its make target and frame count.
     - None needed (wording)
   * - 27
     - Abort of the search ring in the cycle after a slot dispatch was half
       taken. The engine and construction take the job, rate recovery holds
       the bind off, and the abort then drops the job as unbound. Either the
       slot never receives LLR rows and is lost until reset, or the bind goes
       to the next unbound job, a PBCH job, whose LLRs land in a slot that is
       dropped.
     - Major
     - The search unit raises a bind only in the cycle in which it commits
       the job to a slot and only while rate recovery is ready, so the bind
       is taken in that cycle and is never held into an abort. The engine
       and construction requests follow from the committed job, and a slot
       committed before the abort is killed after its fills, as before.
     - ``rrec`` testbench (binds at every distance from an abort),
       ``search`` testbench (aborts with prefetched and bound jobs),
       ``abort_random``
   * - 28
     - Abort meeting a prefetch request. A job taken by rate recovery in the
       first cycle of the abort could be dropped by one unit and kept by the
       other, so the next bind would name the wrong LLRs.
     - Major
     - One drop rule for both units (section 5.7): a dispatched job of the
       ring that has no slot in any cycle in which RING_STAT.ABORTING is set
       is dropped, and no job of the ring is given a slot in such a cycle.
       Both units skip dropped jobs when they match a bind.
     - ``rrec`` testbench (abort in the cycle of a prefetch), ``search``
       testbench, ``abort_search``
   * - 29
     - A bind in the same cycle as its own prefetch had no defined target.
     - Minor
     - Rate recovery binds the job taken in the same cycle when no older job
       is unbound. The search unit binds only jobs taken in an earlier cycle.
     - ``rrec`` testbench (request and bind in one cycle)
   * - 30
     - Abort meeting a result handshake. A result taken in the first abort
       cycle with its aborted bit still clear would be counted, and a bit
       that rose later would change a result while it was offered.
     - Minor
     - The aborted bit follows the ring's abort from its first cycle, a
       taken aborted result is never counted, and the stream assertion lets
       only that bit rise while a result waits.
     - ``scl`` testbench, which checks in every cycle that an offered result
       changes only by its aborted bit and that a taken aborted result gives
       no counter strobe, and whose meeting cases place the abort of the
       search or the PBCH ring one cycle before, in and one cycle after the
       handshake of one or two held results of either ring
   * - 31
     - PBCH jobs kept out of a full reorder window by search expansion.
     - Major
     - None needed in the design, because a PBCH job already takes a free
       window entry ahead of the expansion and at most four are open.
       Section 5.6 now says so.
     - ``pbch_mixed``, ``search`` testbench (PBCH beside a full pool)
   * - 32
     - A job bound behind a long decode. A slot frees when its engine starts
       its other job, so the next job is bound at once, and when that job is
       a full hit decode of about 1,200 cycles the bound job waits while the
       other engine runs out of work near the end of the queue.
     - Major
     - Binding later would cost a slot preparation on every early exit, so a
       bound job that has not started moves instead to the other engine when
       that engine is idle with nothing left to bind, keeping its LLRs in its
       rate-recovery buffer (section 5.6). The pick spans the whole reorder
       window, which grew to 32 entries, because a long hit at the window
       head otherwise kept the last jobs of a set out of the window.
     - ``perf_busy``, ``perf_busy_lat150`` (seed 1 in ``make test``, seeds
       2 to 21 in ``make regress``), ``move_tail``
   * - 33
     - Largest N first does not order jobs by decode length, because at P3 a
       hit at N 128 outlasts a noise-only decode at N 512.
     - Minor
     - The rule is kept, because it still places every N 512 job ahead of
       the smaller jobs expanded with it and only its tail effect depends on
       the hits. The busy tests measure it with the split of idle causes.
     - ``perf_busy``, ``perf_busy_lat150``, ``dispatch_order``
   * - 34
     - Hits waiting behind an undispatched window head would hang the set if
       the window kept fewer hit payloads than entries.
     - Major
     - None needed in the design, because the window keeps a payload for each
       of its entries (16 then, 32 now). Section 5.6 now says so.
     - ``search`` testbench (mixed N with the pool full, dispatched out of
       order with hits), ``dispatch_order``
   * - 35
     - The feed budget left out queueing at the shared construction unit and
       the limit of eight read bursts, which allows four reads at E 432.
     - Minor
     - Section 5.6 gives both, and no longer claims that an engine never
       waits.
     - ``perf_busy``, ``perf_busy_lat150``
   * - 36
     - The descriptor AR bound of sections 3.2 and 5.7 cannot be met while
       another client's AR is stalled on the bus, because the DMA issues
       every request it has accepted.
     - Minor
     - See the fix of the descriptor fetch path in the DMA and the register
       block (section 5.7).
     - ``desc_read_after_write``, ``enable_clear``, ``regs`` testbench (stop
       in each cycle of a descriptor fetch)
   * - 37
     - The pool of 32 jobs was one array of 5,824 bits, above the limit of
       4,096 bits for an array that the synthesis keeps in flops, so
       ``make synth`` stopped.
     - Major
     - The pool's jobs are held as one vector, because every entry is compared
       in each cycle and a RAM would not serve the pick.
     - ``make synth``, ``make elab``
   * - 38
     - The window's hit payloads grew to 32 entries of 158 bits (5,056 bits),
       which the RAM wrapper maps onto four register-file macros that the
       search unit's layout does not place.
     - Major
     - The payload store is split into two halves of at most 4,096 bits, so
       both stay in flops as the architecture gives for the window.
     - ``make synth``, ``make pnr`` (search layout)
   * - 39
     - A move in the last cycles of a decode. The predicted rest at N 512 is
       65 to 80 cycles above the real one, so with a move limit of 64 cycles a
       job could move in the cycle in which the decode beside it ended and
       start about 55 cycles later than on its own engine.
     - Minor
     - The move limit is 128 cycles, above the prediction's excess, so a job
       moves at the end of a decode only when the decode ends early. Section
       5.6 gives the outcome of that meeting.
     - ``search`` testbench (move at the end of a decode), ``scl`` testbench
       (move in the cycle of the decode's end), ``perf_busy``,
       ``idle_beside_waiting_job`` assertion (dv/tb/shm_tb_top.sv, every
       top-level test of the large build)
   * - 40
     - A job dispatched just after a move goes to the engine that took the
       moved job, because an engine that has not started its job reports no
       remaining time, and the job can then wait behind the moved job's full
       decode and move again.
     - Minor
     - None. Reporting the waiting job's predicted full decode instead would
       overstate noise-only decodes about four times at P3 and send jobs
       behind long hits. A job placed behind a moved job moves in turn when
       the other engine goes idle, and the busy tests measure the result.
     - ``perf_busy``, ``perf_busy_lat150``, ``move_tail``
   * - 41
     - The feed sizing of section 5.6 counted every buffer as a feed buffer,
       although a buffer is now held from the end of its read-out until its
       job starts, one beside each decoding engine and up to two per engine
       while an engine waits to start. The area comparison with a third slot
       no longer held with seven buffers.
     - Minor
     - Section 5.6 gives the rate with the feed buffers (five in the large
       build) and the measured reason for seven.
     - ``rrec`` testbench (rate over the feed buffers with jobs held until
       they start)
   * - 42
     - The move also waits until the idle engine's last result has been taken
       by the search unit, which section 5.6 did not list.
     - Minor
     - Section 5.6 lists the condition.
     - ``search`` testbench (move beside a held result)
   * - 43
     - Construction reused by A' and E. DCI sizes 11 and 8 on one candidate of
       E 108 both pad to A' = 12, so a size-8 job with the size-11 roles
       decodes a8 to a10 freely and reports a real 11-bit DCI as a size-8 hit,
       and in the other order misses it.
     - Major
     - Constructions are reused only from the construction store, whose key
       holds A, A', K, E, N, the rate-matching mode and the CRC kind, so a
       job's roles, known-zero marks and node types are those of its own A
       and E.
     - ``fast_f1``, ``fast_reuse_f1``, ``store`` testbench (A 11 and A 8 at
       E 108 against a fresh construction), ``cons`` testbench
   * - 44
     - The feed was sized for construction only. At P3 a fast noise-only
       decode takes some 40 to 60 cycles, so two engines ask for a job every
       20 to 30 cycles, more than the LLR reads, construction and slot fill
       of the current feed give at a read latency of 150 cycles.
     - Major
     - The feed was sized with ``make feed-model`` (section 5.6). A
       construction store prepares constructions at dispatch and reuses them
       on equal keys. At a read latency of 150 cycles the eight reads in
       flight bound the feed below the target (known issues).
     - ``perf_busy_fast``, ``perf_busy_fast_lat150`` (seeds 1 to 21),
       ``make feed-model``
   * - 45
     - Jobs bound to an engine at pick time. With short fast decodes a job
       picked beside a long hit waits while the other engine takes later
       jobs, and forcing start order would reload a job at every short
       decode.
     - Major
     - Not taken. Binding a job when an engine can start it, with a copy of
       the oldest waiting job in both engines, was modelled with
       ``make feed-model`` and fell to 63.9% busy, because most jobs were
       written into two slots one after the other. Binding at pick with the
       move of a waiting job is kept (section 5.6).
     - ``make feed-model``, ``perf_busy_fast``, ``move_tail``, ``feed_tail``
   * - 46
     - Fast decoding made the default with limits found for bitwise metrics.
       A rate-0 node of two LLRs of -100 costs 200 under the fast rule and
       127 under the bitwise rule, so a DCI at the edge of a bitwise limit
       could be rejected.
     - Major
     - One limit per rule and point, found by the same search. The search
       gives the same limits for both rules. Accuracy, the early-exit study
       and the noise-only tests run with fast decoding on.
     - ``make accuracy``, ``make ee-study``, ``perf_noise_fast_p1`` to
       ``perf_noise_fast_p3``, ``model-test`` (the -100, -100 rate-0 node)
   * - 47
     - List 4, a rate-1 node of four leaves with two live paths, A with LLRs
       (10, 20, 30, 40) at metric 0 and B with (40, 5, 50, 60) at metric 12.
       After the first split slot 1 holds A's flipped child, but a lane that
       kept its own next position flips position 0 again and gives a copy of
       slot 0's value with a false metric of 20.
     - Major
     - The least reliable positions and their magnitudes are formed once per
       path at node entry and are path state, taken by every survivor from
       its parent at each split with the node value.
     - ``scl`` testbench (forks through a node at lists 2, 4 and 8),
       ``model-test`` (the same case against a brute force)
   * - 48
     - The lookup of the construction store sits in the pool's pick loop. The
       pool's pick, its E and address, the key compare against four entries,
       the store's ready, the fetch and the pool's next largest-N pick run in
       one cycle. It is the worst path of the search unit and the store
       together: slack -64 ps before repair at the slow corner, 2 ps by the
       synthesis estimate of the layout.
     - Major
     - The store's ready depends on its free entries alone, so the key
       compare only forms the entry number that the dispatched job keeps. A
       job whose key equals an entry's then waits while no entry is free.
     - ``make synth`` (slack of the whole build), ``store`` testbench (a hit
       and a miss wait while every entry is held)
   * - 49
     - The feed model predicts the chosen feed below 92% in 7 of 42 busy
       figures at the test's memory settings and at most 82.3% at a read
       latency of 150 cycles, and the known issues did not list it.
     - Major
     - Listed in the known issues with the model's figures and the measured
       ones. Fills that start ahead of a fill whose construction runs, and
       faster slot fills, were not built (known issues).
     - ``perf_busy_fast``, ``perf_busy_fast_lat150`` (seeds 1 to 21, both
       orders), ``make feed-model``
   * - 50
     - A slot was said to be loaded N / 16 + 12 cycles after it is given. The
       store fill adds the job handshake, its queue, the RAM read and two
       output stages, so the last row arrives about N / 16 + 16 cycles after
       the bind, and the model used the shorter time.
     - Minor
     - Section 5.6 gives the time, and the model adds the store's four
       cycles of latency.
     - ``make feed-model``
   * - 51
     - Section 5.6 said that no job is dispatched while no entry is free,
       although a job whose key hits is, and it did not say that an entry
       under construction is not replaced, or that a waiting miss holds back
       the other ring's job.
     - Minor
     - Section 5.6 gives the rules. With the fix of finding 48 no job of
       either ring is dispatched while no entry is free, whether its key
       equals an entry's or not.
     - ``store`` testbench (a hit and a miss wait while every entry is held,
       an entry under construction), ``search`` testbench (a fifth key waits
       while four entries are held)
   * - 52
     - Finding 43 said that no construction is reused, which the store no
       longer holds.
     - Minor
     - Finding 43 now names the store's key of A, A', K, E, N, mode and CRC
       kind.
     - ``store`` testbench (A 11 and A 8 at E 108), ``search`` testbench
   * - 53
     - 64-beat LLR bursts do not lift the feed at a read latency of 150
       cycles. The busy mix reads 8 to 28 beats a job, so its bursts stay
       short, and each read needs an LLR buffer that it holds for about 200
       cycles from the read to the slot fill. With five of the seven buffers
       free for reads this gives one job every 40 cycles, where noise-only
       runs ask for one every 17 to 47.
     - Major
     - The bursts are kept, because they shorten every read longer than
       16 beats and the search mix reads up to 109 beats a job. Section 2.2
       no longer says that they cover the latency, and the miss at 150 cycles
       stays in the known issues with the model's figures for the bursts.
     - ``perf_busy_fast_lat150``, ``perf_busy_real_lat150``,
       ``make feed-model``
   * - 54
     - Section 2.2 said that eight 64-beat bursts cover a read latency of 150
       cycles and pointed to a 2 KB figure that section 5.6 did not give.
     - Minor
     - Section 2.2 gives what the bursts hold, and section 5.6 the model's
       figures for both burst rules.
     - ``make feed-model``
   * - 55
     - With one E 8,192 LLR read holding all eight read slots, the descriptor,
       candidate-table and payload reads wait for the slots to free one at a
       time, up to about 150 + 4 x 64 cycles, and section 2.2 did not say in
       which order they are then issued.
     - Minor
     - Section 2.2: each freed slot takes one waiting burst, and the order
       among clients is free.
     - ``dma`` testbench (eight 64-beat bursts in flight with other clients
       waiting), ``ring_priority``
   * - 56
     - LLR sharing across the sets of a ring let a one-off read error of the
       source reach a job of a later set (two sets over one candidate, the
       first read failing once). Whether the later set completed with
       READ_ERR or OK then depended on whether its job was dispatched before
       the source started.
     - Major
     - Section 5.6: no copy is made from a read that failed, and every job
       that waits to share it reads its own LLRs, so each job has the outcome
       of its own read.
     - Not yet run in the ``rrec`` testbench, because LLR sharing is not
       built. ``share_llr_error`` passes with every job reading its own LLRs
   * - 57
     - The port check that every beat of a decoded job is read while the job
       is open failed a correct design, because a job of a set posted after
       the source's read shares that read.
     - Medium
     - Section 5.6 checks that every beat is read by the job or by an earlier
       job of its ring with the same address, E, N and mode.
     - ``share_sizes``, ``share_abort``
   * - 58
     - An abort during a copy had two outcomes. A copy that stopped could leave
       a bound slot waiting for rows forever, and a copy that ran on could
       write into a buffer freed at once and taken by a job of another ring.
     - Major
     - Section 5.6: a copy that has started runs to its end and its buffer is
       freed then, and a copy that has not started is not made.
     - Not yet run in the ``rrec`` testbench, because LLR sharing is not
       built. ``share_abort`` passes with every job reading its own LLRs
   * - 59
     - A source whose read failed was never recovered, so its copies never
       ended and its buffer and its sharers' slots were held for good.
     - Medium
     - Fixed with finding 56: a failed source read ends the wait of its
       sharers, which read their own LLRs.
     - Not yet run, because LLR sharing is not built
   * - 60
     - A source buffer freed in the cycle in which rate recovery takes a job
       with its key had no outcome, so the job could copy the LLRs of the
       buffer's next job.
     - Medium
     - Section 5.6: such a buffer is not a source.
     - Not yet run, because LLR sharing is not built
   * - 61
     - The port checks pass a share keyed without E (two candidates at one
       address with E 864 and E 600). Only a record check with a DCI hidden
       in the shorter candidate tells them apart.
     - Minor
     - The directed case is in the tests.
     - ``share_sizes`` (one address at two values of E, a DCI in the shorter)
   * - 62
     - The start in the cycle after a decode ends gave no cycle when the
       result buffer is full then, as when both engines end in one cycle.
     - Minor
     - Section 5.6: the first cycle after that in which the buffer has room.
       The feed model does not count this wait.
     - ``scl`` testbench (start with a full result buffer)
   * - 63
     - Section 5.6 still said that the LLR reads bound the feed of the search
       mix, which sharing changes.
     - Minor
     - Section 5.6 gives the read rate with sharing, 22.0 cycles a job
       against 43.9, and says that sharing does not shorten the time for
       which buffers are held.
     - ``perf_busy_real``, ``make feed-model``
   * - 64
     - A retry after the metric limit. At P2 (limit 1,162), A 40, E 864 and
       start list 2, a noise-only candidate that escalated by doubling ran
       three attempts that each stopped near the same node, about 125% of a
       full decode against the 70% target. A DCI whose list-2 attempt crosses
       the limit ends with no hit, while with EE_DIS set the attempt runs on,
       fails the CRC and the retry hits, so EE_DIS changed a record.
     - Major
     - Section 8.3: an attempt whose smallest metric is above the limit at its
       stop point is final, and the stop point is tracked also under EE_DIS,
       so that EE_DIS changes only the decode time, EARLY_EXIT and ENG_EARLY.
       ``make accuracy`` decides whether the descriptor's limit keeps the
       0.3 dB target at the first attempt, and otherwise the specification
       scales it.
     - Not yet run: escalation is not built. Planned: EE_DIS pairs of the
       same frames with escalation on, bit-exact against the model,
       ``make accuracy`` with escalation, and the noise-only tests over both
       attempts
   * - 65
     - Buffers and store entries held until the last attempt. The two
       decoding jobs hold 2 of the large build's 7 LLR buffers (1 of 3 in the
       small build), and a set of four sizes at E 864 fills the store with
       decoding jobs, so dispatch stops until a retry ends. An abort frees the
       buffers only of jobs without a slot, so the buffer of a decoding job
       leaks.
     - Major
     - Section 8.6: the buffer and the store entry are freed by the start of
       the first attempt, as in release 1.1, and the retry reads only the
       slot.
     - Not yet run: escalation is not built. Planned: busy tests with
       escalation on, an abort during a retry with the buffer and store counts
       checked, and a set of four sizes
   * - 66
     - Doubling from list 2 through 4 to 8 takes about 1,725 cycles at N 512
       and K 164 in the large build, 2.3 times the list-8 decode, and about
       2,796 in the small build, above the 2,200 of the requirements. At A 40
       a list-2 attempt is about 68% of the list-8 decode, not 55 to 65%, and
       K 164 at P2 lies 1.4 dB below its 1% point, so a list-2 block error
       well under 10% does not hold there.
     - Medium
     - Section 8.2: two steps, the start list and then the list size (about
       1,150 cycles large and 1,830 small, section 8.8). The aim for hit
       candidates is judged 1 dB above each K's list-8 1% point, at K 64 and
       K 164 (section 8.9).
     - Not yet run: escalation is not built. Planned: ``make perf`` cycles of
       a candidate that fails both attempts in both builds, and the hit cycles
       at K 64 and K 164
   * - 67
     - False alarms cannot be measured as planned. A false pass has a
       probability of about (checked paths x RNTIs x 2^-24) per decode, so a
       few thousand noise-only candidates expect about 0.003 false passes
       with or without escalation, and both runs would report 0.
     - Minor
     - Section 8.9: ``make accuracy`` reports the mean count of CRC-checked
       paths per noise-only candidate over both attempts and the false-alarm
       rate that follows.
     - Not yet run: escalation is not built. Planned: the ``make accuracy``
       report
   * - 68
     - A search-set job at N 512, K 164, list size 8, EE_DIS and FAST_DIS set
       and start list 2 on a noise-only candidate takes about 1,588 cycles for
       each bitwise attempt, about 3,176 in all against 1,800 in the large build
       and 3,816 against 2,200 in the small build, while section 8.8 said that
       the limits hold at every start list. With a DCI found at list 2 the
       record carries LIST 2 and the list-2 result, against the promise of
       section 6.8 that FAST_DIS gives the records of release 1.0 bit for bit.
     - Major
     - Escalation stays under both rules, because both builds support both rules
       and every pair of lists. Section 6.8 promises the records of release 1.0
       only for jobs without escalation. Section 8.8 states that the limits are
       met only under the fast rule, gives the bitwise figures as a known miss
       of the design, and no longer says that the limits hold at every start
       list. The limits stay those of the requirements.
     - Not yet run: escalation is not built. Planned: ``make perf`` cycles of a
       candidate that fails both attempts under each rule in both builds, with
       the bitwise miss in the known issues, and FAST_DIS sets at start list
       codes of 0 and at or above the list size, bit-exact against the release
       1.0 model
   * - 69
     - An abort of ring 0 while the engines decode a set of 10 jobs of which the
       model retries 3. The testbench cannot know which retries began before the
       abort, section 8.5 gave no bound that it could check, and it counted
       retries started while a row of section 8.7 let a retry that never ran be
       counted.
     - Minor
     - Section 8.5: ENG_RETRY counts restarts entered, in cycle R of the job.
       After an abort of a ring its sum is exact for the other rings' jobs, plus
       0 up to the model's retried jobs of the aborted ring.
     - Not yet run: escalation is not built. Planned: ``abort_random`` and
       ``abort_search`` with escalation on, ENG_RETRY checked against the bound
       of section 8.5
   * - 70
     - The plan said that a smaller list's best metric is at or above the full
       list's, and the limit of the first attempt rested on it. A correct prefix
       that list 8 drops for six cheaper paths, while list 2 keeps it, gives m
       of 10 at list 2 and at least 23 at list 8 at the next test, so with a
       limit of 15 list 8 crosses it and list 2 does not.
     - Minor
     - Section 8.3 keeps that a smaller list can cross the limit where the full
       list would not, says that neither smallest metric bounds the other, and
       leaves T1 to ``make accuracy``.
     - Not yet run: escalation is not built. Planned: ``make accuracy`` at start
       lists 1 and 2 with T1 = T at the P1 and P2 limits
   * - 71
     - The plan said that the busy target holds with escalation on, which no run
       supports. At P3 a start list of 2 should bring almost no retries and only
       shorter hit decodes, and the built feed gives 87.4% at the lowest without
       escalation (``make feed-model``).
     - Minor
     - Section 8.9 claims no busy figure with escalation. The figure is measured
       with start list 2, and a miss is listed as a known issue.
     - Not yet run: escalation is not built. Planned: the busy tests of ``make
       perf`` with start list 2
   * - 72
     - Section 8.8 cited section 6.4 for a sort loop of four cycles at every
       list size of 2 and above, a figure that section 6.4 does not give, and
       nothing gave the cost of a decision at list 1, on which the budget of
       start list 1 depends.
     - Minor
     - Section 8.8 cites no section for a cycle figure. It gives the list-size
       dependence of the sort loop as the design's figures of ``make perf`` and
       says that the cost of an attempt at list 1 is not yet known.
     - Not yet run: escalation is not built. Planned: ``make perf`` cycles of a
       candidate that fails both attempts at start lists 1, 2 and 4 in both
       builds
   * - 73
     - Small build, N 512, K 164, EE_DIS set and start list 1, a candidate that
       fails both attempts. If a list-1 decision passes through the sort loop of
       four cycles, the list-1 attempt takes at least 587 + 164 x 4 = 1,243
       cycles, and both attempts at least about 2,306 against 2,200. If it is a
       one-cycle SC decision the limit is likely met.
     - Major
     - Section 8.8: the cost of the list-1 attempt is not yet known, and ``make
       perf`` measures the budget of start list 1 in both builds. A start list
       of 1 may miss the small build's 2,200 if a list-1 decision costs a sort
       loop, which is why start list 2 is recommended.
     - Not yet run: escalation is not built. Planned: ``make perf`` cycles of a
       candidate that fails both attempts at start list 1 in both builds, with a
       miss in the known issues
   * - 74
     - ENG_RETRY counted "in the cycle in which the engine restarts", which can
       be the first cycle of the restart of a few cycles or the cycle that
       re-enters the root. An abort whose first cycle is the second restart
       cycle is counted under the first reading and not under the second, and
       the rows of section 8.7 for an abort at the restart and during the retry
       overlapped there.
     - Minor
     - Section 8.2 names cycle R, the first restart cycle, after the first
       attempt's last step. ENG_RETRY is incremented in R. An abort whose first
       cycle is R stops the job, the retry does not run, and ENG_RETRY has
       counted it. Section 8.7 gives its rows for aborts before, at and after R.
     - Not yet run: escalation is not built. Planned: ``scl`` testbench aborts
       with first cycles R - 1, R and R + 1, ENG_RETRY read after each
   * - 75
     - The accuracy row of section 8.9 read "early exit off and at the P1 and P2
       limits", which can mean a limit of 0 or EE_DIS set with the point's
       limit. A first attempt that crosses the limit is retried under the first
       reading and final under the second, so the records and the block-error
       figures differ.
     - Minor
     - Section 8.9: early exit off means the limit disabled (T = 0), as in the
       accuracy runs of section 6.6, and the P1 and P2 runs have EE_DIS clear
       with the point's limit.
     - Not yet run: escalation is not built. Planned: ``make accuracy`` at start
       lists 1 and 2 with T = 0 and at the P1 and P2 limits
   * - 76
     - Section 8.6 set the predicted rest again at the restart "as at a job
       start", which can be read as from N and K alone or from N, K and the
       attempt's list. The two readings give different moves and busy figures,
       though the same records.
     - Minor
     - Section 8.6: the predicted rest is set from N and K as at a job start
       (section 5.6), so the restart sets the value that the job's start set.
     - Not yet run: escalation is not built. Planned: ``scl`` testbench check of
       the predicted rest at the restart against that at the job's start, and
       the move tests with escalation on
   * - 77
     - The paths "whose CRC is checked at the end of an attempt" can be every
       surviving path at the last information bit, only the unfailed ones, or
       under EE_DIS every path of an attempt that ran on. The false-alarm rate
       that ``make accuracy`` reports differs by orders of magnitude between
       them.
     - Minor
     - Section 8.9: the checked paths of an attempt are the paths not failed at
       its last information bit, for each enabled RNTI. An attempt that stopped
       before its last bit checks none, and under EE_DIS an attempt that runs on
       counts the paths not failed at its last bit all the same.
     - Not yet run: escalation is not built. Planned: the ``make accuracy``
       report of checked paths at start lists 1 and 2 against list 8 without
       escalation, with EE_DIS set and clear
   * - 78
     - Section 8.5 bounded ENG_RETRY after an LLR read error by the jobs
       "dispatched after the failing job", where section 6.6 takes the jobs
       after it in expansion order that were already dispatched. Dispatch is
       largest-N first, so the two are different sets of jobs.
     - Minor
     - Sections 8.5 and 8.7 use the wording of section 6.6, later in expansion
       order and already dispatched.
     - Not yet run: escalation is not built. Planned: ``llr_error_order`` with
       escalation on, ENG_RETRY checked within the bounds of section 8.5
   * - 79
     - The mean decode cycles of "hit candidates" can be taken over candidates
       that carry a DCI or over jobs that ended as a hit. The second leaves out
       the frames that fail both attempts, so the figure reads lower against the
       aim of 75%.
     - Minor
     - Section 8.9: hit candidates are the candidates that carry a DCI, whether
       or not their job ends as a hit.
     - Not yet run: escalation is not built. Planned: the hit-cycle figures of
       ``make perf`` at K 64 and K 164
   * - 80
     - The first job after reset punctures at K 67, E 216 and N 256 (N - E =
       40). The lanes below the shift of its first beat take carry_q, which has
       no reset, and a start value of -128 in bank lane 0 or 15 fires
       sum_in_range. The lanes are punctured and read as 0, so no record is
       wrong, but the simulation stops.
     - Minor
     - The lanes below the shift of a job's first beat are written as 0. The
       assertions of every unit were read for other registers without reset
       that a check can read before they are written, and one more was found,
       the feed's unit checks after a job of smaller N, which now take only
       units of the started job.
     - ``rrec`` testbench (first job after reset with -128 in every lane of
       carry_q), ``sclsmoke`` testbench in ``make sim-test``
   * - 81
     - The equivalence step of ``make pnr`` ran the check again with the RTL's
       unknown values taken as any value after any failing exit, so a netlist
       that the strict check proved different through such a value would be
       reported as proved.
     - Major
     - The check is run again only after the strict check gave no answer, and
       the result keeps the strict exit. The report refuses any other retry.
     - ``make pnr``, every layout of doc/layout.rst

3. Specification check
======================

Before the first release the specification and the ports of shm_top alone were
read, apart from the design and the tests, for every outcome that was not given,
every meeting on one resource without an outcome and every two statements that
disagreed. The findings are listed in the table below with the
outcome now given and the test that covers it. S26 changed the register block.
For S35 the specification now states what the block does.

.. list-table::
   :header-rows: 1
   :widths: 5 35 35 25

   * - No.
     - Finding
     - Outcome now given
     - Covering test or run
   * - S1
     - rst_ni is asserted asynchronously, while every port was said to be
       synchronous to clk.
     - Section 2.1 excepts the assertion of rst_ni.
     - ``regs_reset``, ``reset_midtraffic``
   * - S2
     - The fields of the bus structs and the rule for a type that overrides
       one were not given.
     - Section 2.1 lists the default fields and the override rule.
     - ``types`` testbench (shm_top with reordered AXI4 and AXI4-Lite
       types carrying region and user fields)
   * - S3
     - Bursts were said to interleave on every channel, W included, against W
       in AW order.
     - Section 2.2 separates AR and AW order from R interleaving, and W is
       never interleaved.
     - ``dma`` testbench, ``axi_extremes``
   * - S4
     - The beats that an unaligned read covers were not given.
     - Section 2.2: reads cover the 16-byte beats that hold data, aligned to
       16.
     - ``dma_unaligned``, ``dma`` testbench
   * - S5
     - Buffers that run past 2^32 had no outcome.
     - Section 2.2 makes it a software rule.
     - None, software rule
   * - S6
     - Hit writes after a failed one, and bursts after a failed read, had no
       outcome.
     - Sections 2.2 and 5.4: later hit records are written and counted, and a
       failed read still completes on the bus.
     - ``dma_errors``
   * - S7
     - An access with address bits [1:0] set had no outcome.
     - Section 2.3: the bits are ignored.
     - ``regs`` testbench (address bits [1:0] set)
   * - S8
     - The response to ignored writes, SIZE written 0 and the meaning of
       enabled were not given.
     - Sections 2.3 and 3.1.
     - ``regs`` testbench (read and write checks)
   * - S9
     - The shortest reset pulse was not given.
     - Section 2.4: at least two rising edges of clk.
     - ``reset_midtraffic``, ``regs_after_reset``
   * - S10
     - RING_PROD written backwards could leave a FENCE waiting.
     - Section 3.1 makes it a software rule.
     - None, software rule
   * - S11
     - CPL_CONS outside the ring, or CPL_SIZE lowered, could overwrite unread
       records.
     - Section 3.1 makes it a software rule.
     - None, software rule
   * - S12
     - STATUS.IDLE during an abort or with a record waiting was not given.
     - Section 3.1.
     - ``regs`` testbench (abort meetings), ``e2e_single``
   * - S13
     - ENG_BUSY could not be predicted and was not declared free.
     - Section 6.6 gives its rules and leaves its value and split free.
     - ``move_tail``, ``window_deep`` (bounds)
   * - S14
     - A write-one-to-clear of ABORT_DONE in the cycle of its set had no
       outcome.
     - Section 3.2: the bit stays set.
     - ``regs`` testbench (ABORT_DONE cleared as the abort sets it), cover
       point ``abort_done_clear_meets_set``
   * - S15
     - A restart or an ABORT in the cycle in which ABORTING clears had no
       outcome.
     - Sections 2.3 and 3.2.
     - ``regs`` testbench (restart and ABORT at the end of ABORTING)
   * - S16
     - When a FENCE samples RING_PROD was not exact.
     - Sections 3.2 and 5.1.
     - ``fence_unfetched``, ``regs`` testbench (FENCE)
   * - S17
     - CPL_CTRL.EN cleared with a record write outstanding had no outcome.
     - Section 3.2: the write completes and counts.
     - ``regs`` testbench (completion ring disabled during a record write),
       cover point ``cpl_en_clear_meets_write``
   * - S18
     - Word 3 of the PBCH descriptor was described by the search-set layout.
     - Section 4.1 marks bits 7:0 reserved.
     - ``regs`` testbench (PBCH descriptors)
   * - S19
     - COOKIE_VALID was defined as read without error, against the abort rule.
     - Sections 4.4 and 5.7 list the cases that give 0.
     - ``abort_corners``, ``abort_random``, ``cover_abort_stages``
   * - S20
     - The counts of WRITE_ERR, OVERFLOW, PARAM_ERR and DESC_ERR records were
       not given.
     - Sections 4.4 and 5.5.
     - ``dma_errors``, ``search_corners``, ``search`` testbench
   * - S21
     - The tracker's size and what open means for the PBCH limit were not
       given.
     - Sections 5.1 and 5.6.
     - formal-ring:job and formal-ring:maint, ``regs`` testbench
       (prefetch)
   * - S22
     - Round robin among rings of equal priority had no start or bound.
     - Section 5.1: the order is free within a stated bound.
     - ``ring_priority``
   * - S23
     - A descriptor discarded after a read error is read twice but is one job.
     - Section 5.1: every index completes exactly once.
     - ``dma_errors``, ``cover_desc_errors``
   * - S24
     - The number of completion writes outstanding was not given.
     - Section 5.2: one at a time.
     - The harness memory model in every top-level test, which fails a
       test when a write into the completion ring is accepted before the
       previous one's B, ``ring_wrap_full``
   * - S25
     - The irq_o equation could be read as an OR of all bits.
     - Section 5.3.
     - ``irq_coalesce``, ``regs`` testbench
   * - S26
     - COAL_COUNT lowered below the completions counted never fired without a
       new completion.
     - Section 5.3, and the register block fires the count at once.
     - ``regs`` testbench (COAL_COUNT and COAL_TIMER lowered), cover point
       ``coal_count_lowered_to_count``
   * - S27
     - A count or timer reached while CPL is set had no outcome.
     - Section 5.3: both restart each time.
     - ``regs`` testbench (restart while CPL is set)
   * - S28
     - Latencies visible at the ports and the meaning of accepted were not
       given.
     - Sections 2.3 and 3.2 give a latency table.
     - ``regs`` testbench (coalescing, same-cycle meetings), ``irq_coalesce``
   * - S29
     - A candidate table error after part of the table had no outcome.
     - Section 5.5: the table is read whole before expansion.
     - ``dma_errors``, ``search`` testbench
   * - S30
     - A move in the cycle in which the decode beside it ends was stated
       without its condition.
     - Section 5.6.
     - ``search`` and ``scl`` testbenches, formal-move:cover
   * - S31
     - What of the move can be checked at the ports was not given.
     - Section 5.6 lists the checks and leaves the rest free.
     - ``move_tail``, ``move_abort``, ``move_llr_error``
   * - S32
     - The ENG_JOBS bound after an LLR error counted a job that is not
       decoded.
     - Section 6.6.
     - ``llr_error_order``, ``move_llr_error``
   * - S33
     - The status of a job of an aborted ring depended on an internal event.
     - Section 5.7 gives it at the ports.
     - ``abort_search``, ``abort_random``, ``abort_corners``
   * - S34
     - The end of an abort with no records, or with an own-status last record,
       was not given.
     - Sections 3.2 and 5.7.
     - ``abort_corners``, ``regs`` testbench (idle abort)
   * - S35
     - Transfers of an aborted ring after the abort were not bounded.
     - Section 5.7: requests formed before the abort, at most three for each
       client, are sent whole and awaited. Cancelling them would change the
       DMA and every client, which was not done.
     - ``abort_random``, ``cover_abort_stages`` (records and the wait)
   * - S36
     - A descriptor read error in the cycle of the ABORT write had no outcome.
     - Section 5.7: the outcome is free.
     - ``abort_corners``
   * - S37
     - K for the encoder's N and mode could be read as K_r or K_r + n_PC.
     - Section 7.2: K_r.
     - ``uci_rm_switch``, ``uci_pc_sizes``, ``enc`` testbench
   * - S38
     - A payload error of a two-block UCI job could leave coded bits written.
     - Sections 5.5 and 7.4: the payload is read whole first.
     - ``uci_errors``, ``enc`` testbench
