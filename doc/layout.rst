..
   ===========================================================================
   layout.rst
   Placement, routing and netlist checks on ASAP7
   ===========================================================================

#############
Layout Report
#############

1. Layouts
==========

The block is laid out on ASAP7 unit by unit, because the full design is far
past the 40,000 cells that one layout run takes in reasonable time. Every
layout is synthesized, placed and routed from one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraints.sdc``) by
``make pnr``. Each unit's ``CFG`` parameter is set at synthesis, so a layout
contains exactly the RTL of that configuration.

Units under 40,000 cells are laid out whole at the size of the large build.
Rate recovery is laid out whole at the large build's size (120,000 cells with
its 7 LLR buffers), so that its layout contains the hold of a job's LLR buffer
until the job starts and the move of a waiting job to the other engine. The
search unit is laid out whole at 91,000 cells, because the only field that
shrinks it (``reorder_depth``) also shortens its critical path through the
reorder window. The encoder is laid out whole at 124,000 cells, because no
field of ``shm_cfg_t`` reduces it without removing a feature. The engine is
laid out whole at 267,000 cells as the small build ships it, engine 0 with its
sort and CRC units, and its two stage memories on 24 register-file macros.
shm_top was not laid out, because the small build holds about 597,000 cells
(``make synth``). The construction store is laid out whole at 4,000 cells
around the eight register files of the large build. The other counts are those of each layout's own synthesis in
``make pnr``.

The layouts and their configurations are listed in the table below. Fields
that are not named have the values of the build given.

=========== ============== ================================================ ===========
Layout      Top            Configuration                                    Laid out
=========== ============== ================================================ ===========
regs        shm_regs       SHM_CFG_LARGE                                    whole
dma         shm_dma        SHM_CFG_LARGE                                    whole
cons        shm_cons       SHM_CFG_LARGE                                    whole
store       shm_cons_store SHM_CFG_LARGE, eight fakeregfile_128x64 macros   whole
rrec        shm_rrec       SHM_CFG_LARGE (two engines, 7 LLR buffers)       whole
search      shm_search     SHM_CFG_LARGE                                    whole
enc         shm_enc        SHM_CFG_LARGE                                    whole
scl         shm_scl        SHM_CFG_SMALL, engine 0, with shm_sort and       whole
                           shm_crc
=========== ============== ================================================ ===========

2. Flow settings
================

The layouts use the stock OpenROAD flow scripts with the settings below. The
netlist of each unit comes from the project's own synthesis step at the slow
corner, with the RVT cells and the platform's register-file macros.

The flow settings are listed in the table below.

============================= ===============================================
Setting                       Value
============================= ===============================================
Platform                      ASAP7, RVT cells
Clock                         ``clk``, 2,500 ps (400 MHz)
Corners                       WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V,
                              25 C), both signed off
Core utilization              40%, placement density 0.60
Repair margins                20 ps setup, 10 ps hold
Macros                        24 ``fakeregfile_32x46`` in the engine
                              layout, in two columns at the left and right
                              core edges, with a halo of 2 um
                              (``syn/pnr_macros.tcl``)
Routing layers                M2 to M7 (platform default)
============================= ===============================================

The register-file macros of the engine are placed by ``syn/pnr_macros.tcl``
rather than by the macro placer. The 12 macros of the lower stage memory form
a column at the left core edge, mirrored so that their pins face right, and
the 12 of the upper stage memory a column at the right core edge with their
pins facing left. Each column spreads its macros over the core height at a
pitch of 19.44 um, and the back of each column lies one halo from the core
edge. The power straps of each macro are connected to the M5 stripes of the
power grid that cross it.

The macro pins are 24 nm deep on M4. The macro's own M4 power straps begin
72 nm further in, which is the spacing that wide M4 metal needs. The M4 pad
of a via from M5 is 46 nm long, so a via placed on the centre of a pin ends
11 nm inside the macro and breaks that spacing. The script therefore places
every macro with its pins on M4 tracks, its origin on a row boundary, and an
M5 track where the pad of a via ends flush with the inner end of the pins. A via on that track stays within the pin, and the next
M5 track inward is too far in for its via to reach a pin.

3. Constraints
==============

Every port has a separate minimum and maximum delay against ``clk``. The
values are listed in the table below.

============================= ============ ============
Item                          Minimum      Maximum
============================= ============ ============
Input delay, every input      50 ps        500 ps
Output delay, every output    0 ps         500 ps
Output load                   2 fF         2 fF
Clock uncertainty             20 ps (hold) 50 ps (setup)
============================= ============ ============

The hold uncertainty is smaller than the setup uncertainty because a hold
check compares two edges of the same clock cycle, so cycle jitter drops out
and only skew variation beyond the propagated clock tree is left.

There is one timing exception. Paths from ``rst_ni`` are false until
placement, because the reset net reaches every flip-flop unbuffered before
the placement stage buffers it. ``syn/pnr_reset.tcl`` removes the exception
ahead of clock tree synthesis, so reset recovery and removal are timed and
repaired at both corners from there on.

4. Results
==========

All figures below were measured by ``make pnr`` on the routed and
extracted layouts. Cells are standard cells after routing, taps included and
fillers left out. Slack is the worst over all endpoints, and TNS the sum of
negative slack, both in picoseconds. DRC counts the violations left by the
detailed router, and unrouted counts signal nets with two or more pins and no
wire.

The size and routing results are listed in the table below.

=========== ========= ======== ========== ============ ===== ========== =============
Layout      Synthesis Cells    Area (um2) Utilization  DRC   Unrouted   Equivalence
            cells
=========== ========= ======== ========== ============ ===== ========== =============
regs        17,968    22,911   2,961      45.6%        0     0          proved
dma         20,008    27,973   3,510      48.7%        0     0          proved (1)
cons        22,602    25,508   3,034      42.9%        0     0          proved
store       3,950     10,203   3,223      23.0%        0     0          proved
rrec        119,645   136,636  18,667     43.0%        0     0          proved
search      90,407    127,523  17,020     48.9%        0     0          proved
enc         124,100   148,604  20,087     44.1%        0     0          proved
scl         267,950   340,793  43,432     45.7%        0     0          proved
=========== ========= ======== ========== ============ ===== ========== =============

(1) The strict check of dma gave no answer (exit 2). Its reference holds
unknown values (the output data of the read-alignment FIFOs), and with those
taken as any value, as section 5 describes, the check passed.

The timing results are listed in the table below, as worst slack and TNS in
picoseconds.

=========== ================ ============== ================ ==============
Layout      WC setup         WC hold        BC setup         BC hold
=========== ================ ============== ================ ==============
regs        695.5 / 0.0      42.3 / 0.0     1,358.8 / 0.0    15.4 / 0.0
dma         775.7 / 0.0      54.9 / 0.0     1,127.5 / 0.0    13.1 / 0.0
cons        1,014.9 / 0.0    47.1 / 0.0     1,375.0 / 0.0    11.0 / 0.0
store       428.7 / 0.0      56.5 / 0.0     965.8 / 0.0      15.1 / 0.0
rrec        711.0 / 0.0      51.1 / 0.0     1,106.3 / 0.0    11.7 / 0.0
search      208.6 / 0.0      50.2 / 0.0     872.4 / 0.0      11.2 / 0.0
enc         174.1 / 0.0      45.2 / 0.0     1,146.3 / 0.0    9.5 / 0.0
scl         212.1 / 0.0      51.8 / 0.0     1,044.3 / 0.0    12.8 / 0.0
=========== ================ ============== ================ ==============

The synthesis cell counts are those of the layout's own synthesis run. The
difference to the routed count is mostly hold buffers at BC and the taps.

The area and utilization of scl include its 24 macros (2,451 um2). No
layout had an antenna violation or an open. Every row is of this revision,
laid out by the layout steps of ``make pnr`` (its ``equiv.ok`` targets, three
layouts at a time, ``PNR_CORES=3``) and reported by ``make pnr-report``. The
eight layouts took about 23 minutes from the first synthesis to the last proof
on a machine shared with other runs. The engine took the longest, 11 minutes
of placement and routing. The layouts of the units whose RTL did not change
since their last layout gave the same figures as before. Rate recovery now
writes zeros to the punctured lanes of a job's first beat. The encoder's RTL
did not change, but its synthesis gave 124,100 cells against 123,521 in its
layout before ``shm_pkg`` took the eight-entry store, and its WC setup slack
fell from 593.8 to 174.1 ps. That path was not traced. The flow gave one
power-grid warning in the engine layout, that the second macro grid found no
instance. The store's core is sized at 20% utilization and 1.8 times as high
as wide (``syn/config.mk``), so that its eight register files fit four to a
column.

An earlier engine layout at a reduced size (two f/g elements per path, with
four ``fakeregfile_128x64`` in one row at x of 50, 90, 130 and 170 um) did
not route clean. Its four runs in ``make pnr`` left 321 to 419 violations
each. A rebuild of one of them left 335, and 329 of these were at the pin edge
of the macro at x 90 um, the only one whose pin centres lay under an M5 track.
The router reached 127 of its 210 pins with a via on the pin centre, whose M4
pad broke the spacing to the macro's straps (24 nm beyond the pins in this
macro shape), and the M5 wires of those vias, all on the same track, shorted
with each other. The other three macros had their pins reached on M4 or by
vias whose pads ended within the pin, and routed clean.

With ``fakeregfile_32x46`` the shipped size also routes clean when the M5
tracks lie on the pin centres, and in that layout the router put no via on a
pin centre. The placement rule of section 2 is kept because it leaves no such
via possible.

5. Equivalence
==============

Each routed netlist in the tables of section 4 is proved equal to its RTL at
the same configuration by ``make pnr``. The reference is the RTL of the
layout's top with the same ``CFG``, the macros are compared at their pins,
and the synthesis stages guide the proof. Registers may be merged or
duplicated. From its first cycle, every start state of the netlist must act
as some start state of the RTL, and an unknown value of the RTL may not be
chosen to suit the netlist. Where that check gives no answer and the
reference holds an unknown value, the check is run again with that value
taken as any value, and the table says so. Only a proof counts. A result of no answer fails
like a difference.

6. Netlist simulation
=====================

The netlist of the small build at full size (``make synth-b1``, 597,002
cells with its 24 ``fakeregfile_32x46`` and 4 ``fakeregfile_128x64``
macros) is tested in two ways by ``make pnr``,
through the targets ``gate-reset`` and ``gate-harness``. Cell timing is not
simulated. The register-file macros run on the models in ``dv/gate``, because
the platform gives none.

``gate-reset`` starts the netlist with every register unknown, in four
states. It checks that the control outputs are unknown before reset, that
every AXI valid and ready output, every AXI4-Lite ready and valid output and
``irq_o`` are low while ``rst_ni`` is low, and that all of them stay known for
64 cycles after ``rst_ni`` rises.

``gate-harness`` runs the top-level test ``e2e_single`` of the C++ harness on
the same netlist in place of the RTL. The test decodes one search set of
four candidates with one hidden DCI and compares every completion and hit
record with the reference model.

The results of ``make gate-test``, the netlist step of ``make pnr``, on this
revision are listed in the table below.

================ ==========================================================
Test             Result
================ ==========================================================
``gate-reset``   PASS, control outputs known for 64 cycles after reset
``gate-harness`` PASS, ``e2e_single``, 1 completion and 1 hit record equal to
                 the model
================ ==========================================================

The netlist tests cover the small build only. The large build's netlist was
not simulated.
