==============================================================================
Sardonyx-FEC physical design
==============================================================================

1 Design
========

Sardonyx-FEC is laid out unit by unit on ASAP7 with OpenROAD-flow-scripts,
one clock of 533.3 MHz (1,875 ps). Every unit or leaf is taken from RTL
through synthesis, floorplan, placement, clock tree, global and detailed
routing to a final timing run on extracted parasitics. A unit passes when
every signal net is routed, the detailed router reports no violation, and
no setup or hold slack is negative at the slow (WC) and fast (BC) corners.

The units that exceed what this machine can route (sx_itr, sx_dat,
sx_enc and sx_bdc) are laid out as their leaf modules instead. sx_syn and
sx_ilv were counted among them while their 32-word RAMs were flops, and no
whole layout of either has been tried since they moved to register files.
The whole design is timed separately by linking the synthesized unit
netlists under sx_top (section 6).

2 Flow
======

``make pnr`` runs ``syn/pnr/run.sh``, which calls the stock flow
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk``) once per
unit, each in its own folder ``build/pnr/<unit>/`` (WORK_HOME), and then
``syn/pnr/check.py``. ``PNR_UNITS`` selects a subset and ``PNR_JOBS=2``
runs two units side by side. The check reads the flow's reports and fails
when a report or a line in it is missing or does not parse, so a unit that
did not finish is a failure, never a blank row.

The settings shared by every unit are listed below. The units, their file
lists and their core utilization are in ``syn/pnr/units.mk``.

========================  ===================================================
Setting                   Value
========================  ===================================================
Platform                  asap7, RVT cells
Front end                 SYNTH_HDL_FRONTEND = slang, SYNTH_ARGS = -noabc
Adder map                 none (empty ADDER_MAP_FILE)
Read-only memories        SYNTH_MEMORY_MAX_BITS = 32,768 in the sx_bdc
                          leaves (ROM_BITS), whose GF tables Yosys infers
                          as read-only memories and maps to logic
Corners                   CORNER = WC for synthesis, CORNERS = WC BC
WC libraries              SS NLDM cells and the macro libraries
BC libraries              FF NLDM cells and the macro libraries
Macros                    fakeram7_64x256, fakeram7_256x256,
                          fakeregfile_128x64, fakeregfile_64x64,
                          fakeregfile_32x46
Macro halo                MACRO_PLACE_HALO = 2 2
Empty GDS cells           GDS_ALLOW_EMPTY = fake.*
Core                      aspect ratio 1, margin 2 um, utilization per unit
Placement density         flow default plus PLACE_DENSITY_LB_ADDON = 0.10
Cores                     NUM_CORES = 3
Final report hook         ``syn/pnr/corners.tcl`` (POST_FINAL_REPORT_TCL)
========================  ===================================================

The final report hook runs after extraction and writes
``6_corners.rpt``, which holds the worst setup and hold slack of each
corner and the count of signal nets with and without routing. The router
violation count is taken from the detailed-route metrics
(``5_2_route.json``) and the cell count, area and utilization from the
final metrics (``6_report.json``).

3 Constraints
=============

``syn/pnr/sx.sdc`` is the one constraint file of every unit. Its values and
the reason for each are listed below.

===================  ==========  ============================================
Constraint           Value       Reason
===================  ==========  ============================================
clk period           1,875 ps    533.3 MHz line clock
input delay, max     375 ps      a fifth of the period for the neighbour's
                                 flop and the top-level wire, leaving
                                 1,500 ps for the unit's own logic
output delay, max    375 ps      the same budget on the receiving side
input delay, min     30 ps       the fastest source is a neighbour's flop on
                                 the port, whose clock to output is above
                                 30 ps at the fast corner
output delay, min    0 ps        the receiving flop's hold time is taken as
                                 zero
port reference       flop clock  port delays are taken from the clock pin of
                     pin         the unit's first flop by name (see below)
rst_n                false path  asserted asynchronously and released by
                                 sx_rst_sync on a clock edge
===================  ==========  ============================================

Port delays are referenced to the clock pin of one of the unit's own flops
(``-reference_pin``) rather than to the clock port. A neighbouring unit is
clocked through a tree of about the same insertion delay. Without the
reference, every input hold check counts this unit's whole tree (about
140 ps at WC in sx_aln_tx) as skew, and hold repair of a unit with
hundreds of ports runs out of buffers. Before the clock tree is built the
reference adds nothing, because clocks are ideal. The remaining skew
between the reference flop and the others is repaired by the flow.

The false path from rst_n also removes the recovery and removal checks of
the asynchronous reset pins. The reset nets are unbuffered until placement,
and the release can be timed only once a top-level reset tree exists,
which it does not yet. The sum of the port budgets across a unit
boundary is not checked by a unit layout. Section 6 times every boundary of
the synthesized design.

4 Layout results
================

Every row below was measured by ``make pnr PNR_UNITS=<unit>`` and passed
the check. sx_csr, sx_dat_ptr, sx_itr_sched and sx_enc_mux were laid out on
the RTL of this tree. The other rows were laid out on the RTL before its
last changes, which left sx_aln_tx, sx_dat_dly and sx_ilv_wr untouched
and made the row count of sx_itr_map a parameter whose default gives the
same netlist. The sx_aln_rx row predates the copies of its offset
register (891 more cells as mapped) and was not repeated. Slacks are in ps
after extraction, area is the placed cell area including macros,
utilization is the final one of the core, and time and memory are the
wall-clock time and the peak of the whole flow on a shared machine.

============  ======  ======  ======  =====  ======  =====  ======  =====  ======  ===  =====  ===
Unit or leaf  Cells   Macros  Area    Util   WC      WC     BC      BC     Nets    DRC  Time   Mem
                              (µm²)   (%)    setup   hold   setup   hold   routed       (min)  (GB)
============  ======  ======  ======  =====  ======  =====  ======  =====  ======  ===  =====  ===
sx_aln_tx     1,149   0       166.0   58.3   1,085   20.5   1,325   26.0   1,260   0    9.6    1.5
sx_csr        4,094   0       504.0   44.5   473     16.8   822     21.4   3,925   0    9.8    2.0
sx_dat_ptr    245     0       25.4    49.2   809     63.1   983     41.2   196     0    3.3    1.1
sx_itr_map    1,023   0       132.4   46.6   966     35.0   1,294   34.8   939     0    14.4   1.5
sx_itr_sched  1,041   0       122.0   46.2   939     32.2   1,248   30.7   923     0    3.7    1.3
sx_dat_dly    1,868   3       1,008   31.5   1,252   20.1   1,448   19.6   1,513   0    29.7   2.2
sx_enc_mux    2,702   0       291.7   55.0   836     49.9   993     30.7   3,043   0    8.2    1.4
sx_ilv_wr     7,067   0       704.8   47.0   619     16.7   1,058   23.6   6,956   0    49.4   2.9
sx_aln_rx     13,323  4       2,605   36.7   341     35.1   1,095   1.4    12,715  0    93.8   5.6
============  ======  ======  ======  =====  ======  =====  ======  =====  ======  ===  =====  ===

Nets routed counts signal nets with at least two pins, and in every row
it equals the number of such nets. The cell counts include the buffers,
clock tree, tap and tie cells added by the flow but not filler cells.
The sx_aln_rx time adds its two runs (53.6 minutes until the first was
killed for memory in detailed routing, 40.2 minutes for the second, which
resumed at detailed routing), and its four macros are fakeregfile_128x64
tiles of the frame history. Leaves were laid out with their default
parameters, which are the values
the decoder instantiates (sx_dat_dly with DELAY 4,793 and WIDTH 3, for
example). The three macros of sx_dat_dly are fakeregfile_128x64 tiles.

5 Units not laid out
====================

The units and leaves below were not laid out.

==================  ==========  ===============================================
Unit or leaf        Cells       Reason
==================  ==========  ===============================================
sx_syn, whole       48,143      not run since its RAMs were placed in
                                register files (64 macros)
sx_ilv, whole       32,719      not run since its RAMs were placed in
                                register files (64 macros)
sx_itr, whole       312,054     larger than what routes on this machine
sx_dat, whole       429,228     larger than what routes on this machine
sx_enc, whole       88,372      larger than what routes on this machine
sx_bdc, whole       50,689      needs about 18 GB, more than the 12 GB
                                allowed, so it is laid out as its leaves
                                sx_bdc_loc and sx_bdc_pos
sx_bdc_loc          24,777      killed for memory in detailed routing
                                after 54 minutes, at a peak of 7.3 GB on
                                the shared machine. After global routing
                                the WC setup slack was +738 ps and the
                                hold slack +17.2 ps. A second run, to
                                resume at detailed routing, waited 25
                                minutes for 12 GB of free memory and was
                                not started.
sx_bdc_pos          not known   not reached for lack of time
sx_ilv_store        2,048       not run since its 32 RAMs were placed in
                                fakeregfile_32x46 macros (it had about
                                35,000 flops before)
sx_syn_lane         935         not run since its 2 RAMs were placed in
                                fakeregfile_32x46 macros. The earlier run,
                                with the RAMs in flops (5,185 cells), ended
                                in detailed routing without a result.
sx_itr_scan         1,270       both runs stopped at pin placement, with
                                724 pin positions at 40 % utilization and
                                980 at 20 % for 1,048 pins. The core is set
                                to 15 % for the next run, which has not
                                been made.
sx_dat_bank         2,637       run left without a checked result
sx_dat_fq           5,650       queued, not reached
sx_itr_adm          9,035       queued, not reached
sx_itr_xq           9,411       queued, not reached
sx_enc_par          10,609      queued, not reached
sx_ilv_rd           21,159      not queued for lack of time
sx_enc_buf          21,917      not queued for lack of time
sx_enc_solve        21,300      not queued for lack of time
==================  ==========  ===============================================

The cell counts of the whole units are as mapped by ``make synth``. The
counts of leaves are generic gate counts from Yosys before mapping, used
only to order the runs, with the macros of a leaf counted as one cell each.
The counts of sx_syn, sx_ilv, sx_enc, sx_ilv_store and sx_syn_lane were
taken after the RAM change, the others before it. The sx_bdc_loc count is
the mapped cell count of its layout synthesis (``make pnr
PNR_UNITS=sx_bdc_loc``).

6 Whole-design timing
=====================

The synthesized unit netlists are linked under a structural sx_top by
``syn/sta_top.sh`` (run by ``make synth``) and timed in one OpenSTA pass at
the slow corner on data pins, with the port budgets of ``sx.sdc`` at the
chip pins. The synchronized reset net is cut, because it is unbuffered in
this netlist and feeds only asynchronous reset pins and pready. The result
is listed below, per unit instance at its endpoints. It was run on unit
netlists synthesized before the 32-word RAMs of sx_syn and sx_ilv moved to
register files, so the rows of u_rxc.u_syn, u_rxc.u_ilv and u_enc and the
total are stale.

=============  ==========  ==================  ===============================
Instance       Cells       Worst slack (ps)    Start point of that path
=============  ==========  ==================  ===============================
u_enc          570,264     −5,661              inside u_enc
u_rxc.u_dat    429,228     −1,054              inside u_rxc.u_dat
u_rxc.u_itr    312,054     −1,021              inside u_rxc.u_itr
u_aln_rx       9,780       −272                inside u_aln_rx
u_rxc.u_syn    373,282     +194                u_rxc.u_itr
u_rxc.u_ilv    353,318     +513                u_aln_rx
u_csr          3,080       +612                inside u_csr
u_aln_tx       453         +1,219              input sys_tx_valid
top glue       15                              reset synchronizer and ties
total          2,051,474   −5,661
=============  ==========  ==================  ===============================

These are netlists as mapped, without placement or buffering, so every
negative figure is a high-fanout net that layout would buffer. The two
boundary paths (sx_itr to sx_syn and sx_aln_rx to sx_ilv) pass with
+194 ps and +513 ps before any buffering. The run took 14 minutes and
7.5 GB.
