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

Units under 40,000 cells are laid out whole at the size of a shipped build.
The search unit is laid out whole at 49,000 cells, because the only field that
shrinks it (``reorder_depth``) also shortens its critical path through the
reorder window. The encoder is laid out whole at 124,000 cells, because no
field of ``shm_cfg_t`` reduces it without removing a feature. The engine is
laid out at a reduced size with two f/g elements per path in place of 8 or
32. Its eight paths, its pipeline stages and the width of every element are
those of both builds, and its stage memories map onto register-file macros
as in the small build. shm_top was not laid out, because at the reduced engine
size it is still about 380,000 cells.

The layouts and their configurations are listed in the table below. Fields
that are not named have the values of the build given.

=========== ============ ================================================ ===========
Layout      Top          Configuration                                    Laid out
=========== ============ ================================================ ===========
regs        shm_regs     SHM_CFG_LARGE                                    whole
dma         shm_dma      SHM_CFG_LARGE                                    whole
cons        shm_cons     SHM_CFG_LARGE                                    whole
rrec        shm_rrec     SHM_CFG_SMALL (one engine)                       whole
search      shm_search   SHM_CFG_LARGE                                    whole
enc         shm_enc      SHM_CFG_LARGE                                    whole
scl         shm_scl      SHM_CFG_SMALL with ``fg_per_path`` 2, engine 0,  reduced
                         with shm_sort and shm_crc
=========== ============ ================================================ ===========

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
Macros                        ``fakeregfile_128x64`` in the engine layout,
                              with a halo of 2 um by 2 um, in one row near
                              the bottom edge (``syn/pnr_macros.tcl``)
Routing layers                M2 to M7 (platform default)
============================= ===============================================

The four register-file macros of the engine are placed by
``syn/pnr_macros.tcl`` rather than by the macro placer. Their pins lie on the
left edge, 0.02 um from the macro's own M4 power straps. The script puts them
in one row, 40 um apart, with every pin edge facing open core area.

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
regs        17,484    22,080   2,859      45.3%        0     0          proved
dma         19,914    29,156   3,574      49.9%        0     0          proved (1)
cons        22,767    25,762   3,049      42.9%        0     0          proved
rrec        39,204    45,211   6,018      43.4%        0     0          proved
search      49,345    65,610   8,524      47.1%        0     0          proved
enc         123,521   150,879  20,258     44.6%        0     0          proved
=========== ========= ======== ========== ============ ===== ========== =============

(1) The strict check of dma gave no answer. Its reference holds unknown
values (the output data of the read-alignment FIFOs), and with those taken as
any value, as section 5 describes, the check passed.

The timing results are listed in the table below, as worst slack and TNS in
picoseconds.

=========== ================ ============== ================ ==============
Layout      WC setup         WC hold        BC setup         BC hold
=========== ================ ============== ================ ==============
regs        716.0 / 0.0      51.2 / 0.0     1,369.1 / 0.0    15.8 / 0.0
dma         929.2 / 0.0      55.1 / 0.0     1,472.8 / 0.0    12.7 / 0.0
cons        1,063.3 / 0.0    46.9 / 0.0     1,353.1 / 0.0    11.1 / 0.0
rrec        995.7 / 0.0      54.7 / 0.0     1,340.8 / 0.0    13.0 / 0.0
search      720.9 / 0.0      54.2 / 0.0     1,134.8 / 0.0    11.6 / 0.0
enc         593.8 / 0.0      45.1 / 0.0     1,168.9 / 0.0    9.6 / 0.0
=========== ================ ============== ================ ==============

The synthesis cell counts are those of the layout's own synthesis run. The
difference to the routed count is mostly hold buffers at BC and the taps.

The engine layout (scl, 107,581 cells in synthesis) does not close, and it
has no sign-off figures. In each of four runs, detailed routing left between
321 and 419 violations (spacing, end-of-line and shorts on M4 and M5), nearly
all at the pin edge of one macro of the lower stage memory. The run with the
macro placer's own placement left 419. The three runs with the row of
``syn/pnr_macros.tcl``, at two positions and once with an 8 um placement
blockage beside each pin edge, left 321, 335 and 371. Extraction refuses a
layout with shorts, so the final report stops there, and ``make pnr`` fails
on this layout. The router reaches the pins from M5 with vias whose M4
enclosure ends 0.011 um inside the macro, next to its power straps. The other
three macros of the same shape route cleanly in the same runs.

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

The netlist of the small build at full size (``make synth-b1``, 423,000
cells with its 24 register-file macros) is tested in two ways by ``make pnr``,
through the targets ``gate-reset`` and ``gate-harness``. Cell timing is not
simulated. The register-file macros run on the model in ``dv/gate``, because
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

The netlist tests cover the small build only. The large build's netlist was
not simulated.
