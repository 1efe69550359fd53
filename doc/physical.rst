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

sx_top holds about 1.1 million cells, far above the 40,000 of a whole
layout, so it is laid out unit by unit. Each unit is laid out whole or as
its leaf modules, once for each parameter variant that sx_top
instantiates, as listed below. The cell counts are those of ``make synth``
(section 6.3), and a leaf laid out once stands for all its instances.

=============  =========  ====================================================
Unit           Cells      Laid out as
=============  =========  ====================================================
sx_aln_rx      10,671     whole
sx_aln_tx      453        whole
sx_csr         3,468      whole
sx_ilv         32,719     sx_ilv_wr, sx_ilv_rd and sx_ilv_store (two
                          instances), receive variant (TX 0)
sx_syn         48,143     sx_syn_lane in its decoder variants sx_syn_lane and
                          sx_syn_lane_slp (16 instances each)
sx_itr         410,765    sx_itr_scan, sx_itr_map, sx_itr_adm, sx_itr_xq,
                          sx_itr_sched, and sx_bdc_loc and sx_bdc_pos for
                          each of the DEC_ENGINES decoder engines
sx_dat         502,046    sx_dat_ptr, sx_dat_fq, sx_dat_bank and sx_dat_dly
sx_enc         88,372     sx_enc_mux, sx_enc_par, sx_enc_buf, sx_enc_solve,
                          the encoder variants sx_ilv_wr_tx and sx_ilv_rd_tx
                          of the interleaver leaves with one sx_ilv_store,
                          and sx_syn_lane_enc and sx_syn_lane_enc_slp
=============  =========  ====================================================

sx_ilv, sx_bdc, sx_rxc and sx_top hold no logic of their own beyond the
wiring of their units, except the reset synchronizer of sx_top. sx_syn,
sx_itr, sx_dat and sx_enc hold logic outside their leaves, which is in no
layout (section 5). sx_ilv is below 40,000 cells, but its whole layout
failed twice (section 5), so it is covered by its leaves. The line
interface sx_lif_top is laid out as its units for the same reason as
sx_top (section 7.4). The whole design is timed separately by linking the
synthesized unit netlists under sx_top (section 6).

2 Flow
======

``make pnr`` runs ``syn/pnr/run.sh``, which calls the stock flow
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk``) once per
unit, each in its own folder ``build/pnr/<unit>/`` (WORK_HOME), and then
``syn/pnr/check.py``. Without ``PNR_UNITS`` it lays out the 27 layout
units of sx_top (SX_TOP_UNITS in ``syn/pnr/units.mk``, the table of
section 1) and the six line interface units. ``PNR_UNITS`` selects a
subset, and the name ``lif`` stands for the six line interface units
there and in the arguments of the check.

The check reads the flow's reports and fails when a report or a line in it
is missing or does not parse, so a unit that did not finish is a failure,
never a blank row. It also fails on an unrouted net, a router violation
or a negative setup or hold slack at either corner.

Units run side by side, largest first, while the sum of their peak memory
as listed in ``syn/pnr/units.mk`` (MEM) stays within three quarters of the
memory available at the start (``PNR_MEM_GB`` overrides it), and no more
at once than the cores divided by ``NUM_CORES`` (``PNR_JOBS`` overrides
it). A unit whose listed memory is above the budget runs alone.

``make pnr`` has not been run whole on this tree. Every row of section 4
comes from ``make pnr PNR_UNITS=<unit>``, one or a few units at a time,
and the target fails on sx_enc_buf, sx_ilv_rd and sx_ilv_rd_tx, which
have no finished layout (section 5).

The settings shared by every unit are listed below. The units, their file
lists, their core utilization and, where it is not ``sx.sdc``, their
constraint file are in ``syn/pnr/units.mk``.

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
Macro halo                MACRO_PLACE_HALO = 2 2, 5 2 in sx_enc_par
                          (HALO)
Empty GDS cells           GDS_ALLOW_EMPTY = fake.*
Core                      aspect ratio 1, margin 2 um, utilization per unit
Placement density         flow default plus PLACE_DENSITY_LB_ADDON = 0.10
Cores                     NUM_CORES = 3 by default, 2 or 3 in the runs
                          of section 4.1
Final report hook         ``syn/pnr/corners.tcl`` (POST_FINAL_REPORT_TCL)
Buffer limit              BUFFER_PERCENT = 100 in sx_ilv, sx_ilv_store
                          and every unit with a hold repair target,
                          passed to
                          repair_timing as
                          -max_buffer_percent by ``syn/pnr/buffers.tcl``
                          (PRE_CTS_TCL and PRE_GLOBAL_ROUTE_TCL), flow
                          default 20 elsewhere
Hold repair target        HOLD_MARGIN = 20 ps in the four sx_syn_lane
                          variants, sx_aln_tx, sx_aln_rx, sx_csr,
                          sx_ilv_wr, sx_ilv_wr_tx, sx_ilv_store,
                          sx_itr_adm, sx_itr_xq, sx_enc_par,
                          sx_enc_solve, sx_lif_dsk and sx_lif_rxm,
                          passed to the flow as
                          HOLD_SLACK_MARGIN, flow default 0 elsewhere
========================  ===================================================

Hold repair at the data pins of the fakeregfile_32x46 macros needs
more buffers than the flow allows by default. The macros ask for 50 ps of
hold, and their write data and address come straight from flops. The
sx_ilv_store leaf stopped at the default limit (RSZ-0060 after 1,473
buffers) with −71 ps of hold slack left at BC, and sx_enc_par after 3,691
buffers. These leaves and sx_ilv therefore raise the limit to the
instance count, so hold repair can add the buffers it needs. The limit
applies in the clock tree and global routing stages, where the flow
repairs hold. It cannot be set above 100 %, so ``syn/pnr/buffers.tcl``
runs a repair that reaches it once more on the grown design, where the
limit counts the buffers already placed. sx_ilv_store with its +20 ps
target stopped at the limit after 7,359 buffers without that second
repair.

Hold repair works on the parasitics estimated from placement and global
routing, and the slack after extraction of the detailed routes can fall
a few picoseconds below what the repair reached. sx_lif_dsk ended at
−11.4 ps and sx_syn_lane at −1.5 ps of hold slack at BC this way, both at
the data pins of their register files. With the clock uncertainties of
section 3, sx_aln_tx, sx_ilv_wr, sx_lif_rxm and sx_enc_solve ended
between −0.2 and −1.4 ps at WC at a data input port, and sx_ilv_store at
−10.3 ps at its write address ports. These units therefore repair hold to
+20 ps, which leaves room for that drift without lowering any check. The
target is positive, so it only adds hold buffers. sx_aln_rx, sx_csr,
sx_itr_adm, sx_itr_xq, sx_ilv_wr_tx and sx_enc_par, which also have many
data ports, took the same target before their first run with the
uncertainties. Every unit with the
target also needs the buffer limit raised, because the 20 % default
stopped the repair of sx_lif_dsk at the clock tree stage (RSZ-0060 after
858 buffers).

The final report hook runs after extraction and writes
``6_corners.rpt``, which holds the worst setup and hold slack of each
corner and the count of signal nets with and without routing. The router
violation count is taken from the detailed-route metrics
(``5_2_route.json``) and the cell count, area and utilization from the
final metrics (``6_report.json``).

3 Constraints
=============

``syn/pnr/sx.sdc`` is the constraint file of every decoder unit. The line
interface units take ``syn/pnr/sx_lif.sdc`` instead (section 7.1). The
values of ``sx.sdc`` and the reason for each are listed below.

===================  ==========  ============================================
Constraint           Value       Reason
===================  ==========  ============================================
clk period           1,875 ps    533.3 MHz line clock
clk uncertainty,     50 ps       30 ps of period jitter of the core clock
setup                            source, plus 20 ps of clock tree variation
                                 that the flow does not derate
clk uncertainty,     20 ps       the clock tree variation alone, because
hold                             hold is checked on one edge and the jitter
                                 cancels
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
rst_n                port        driven by a flop of sx_rst_sync, so it
                     budget      takes the input delays above, and its
                                 recovery and removal are checked
===================  ==========  ============================================

The uncertainties are the only margin on the clock. The flow applies no
jitter model and no derate of its own. ``syn/synth.sh`` and
``syn/repair.sh``, which build their own clock, set the same two values,
so that ``make synth`` times against the margins of the layouts.

Port delays are referenced to the clock pin of one of the unit's own flops
(``-reference_pin``) rather than to the clock port. A neighbouring unit is
clocked through a tree of about the same insertion delay. Without the
reference, every input hold check counts this unit's whole tree (about
140 ps at WC in sx_aln_tx) as skew, and hold repair of a unit with
hundreds of ports runs out of buffers. Before the clock tree is built the
reference adds nothing, because clocks are ideal. The remaining skew
between the reference flop and the others is repaired by the flow.

rst_n has no exception. It is timed like a data input, so the flow
buffers the reset net during placement, and the recovery and removal
checks of every flop with an asynchronous reset are part of the setup and
hold slack of section 4 at both corners. The tree that carries the reset
from sx_rst_sync to the units is built only at the top. The sum of the
port budgets across a unit boundary is not checked by a unit layout.
Section 6 times every boundary of the synthesized design.

4 Layout results
================

Every row of this section was measured by ``make pnr PNR_UNITS=<unit>``
and passed the check. Slacks are in ps after extraction, area is the
placed cell area including macros, utilization is the final one of the
core, and time and memory are the wall-clock time and the peak of the
whole flow on a shared machine. Nets routed counts signal nets with at
least two pins, and in every row it equals the number of such nets. The
cell counts include the buffers, clock tree, tap and tie cells added by
the flow but not filler cells.

4.1 Runs with clock uncertainty
-------------------------------

The units below were laid out with the clock uncertainties of section 3
and with rst_n timed as data, so their slacks include the recovery and
removal checks of every flop with an asynchronous reset. Only these rows
sign off the constraints of this tree. The rows from sx_ilv_wr_tx on were
laid out on the RTL and settings of this tree with two or three cores,
beside up to three other layouts or the synthesis runs.
The rows above them had two cores each, beside one other layout and other
work on the machine. sx_itr_adm, sx_itr_xq, sx_itr_sched and sx_dat_fq
were laid out on the RTL with the queue sizes and drain of this tree. The
others ran on earlier RTL, and the changes since then touched no file of
theirs except the shared parameter include, whose changed values none of
them reads, so their rows hold for the RTL of this tree. The settings
added since then (the per-unit halo and memory) do not change theirs.

===================  ======  ======  =====  ====  =======  ====  =======  ====  ======  ===  =====  ====
Unit or leaf         Cells   Macros  Area   Util  WC       WC    BC       BC    Nets    DRC  Time   Mem
                                     (µm²)  (%)   setup    hold  setup    hold  routed       (min)  (GB)
===================  ======  ======  =====  ====  =======  ====  =======  ====  ======  ===  =====  ====
sx_syn_lane          2,052   2       452.5  38.9  994.6    31.2  1,170.7  17.7  1,953   0    4.7    1.7
sx_syn_lane_slp      2,792   2       542.5  37.9  916.6    32.1  1,157.9  18.0  2,658   0    9.6    3.1
sx_syn_lane_enc      2,555   2       497.6  38.9  875.2    24.7  1,160.9  16.0  2,440   0    8.5    1.8
sx_syn_lane_enc_slp  2,270   2       470.4  39.0  878.6    30.6  1,151.1  14.8  2,169   0    6.7    1.7
sx_itr_map           1,036   0       132.7  45.6  966.6    2.5   1,246.3  5.4   950     0    4.6    1.3
sx_dat_ptr           245     0       25.4   49.2  759.0    17.6  932.5    12.0  196     0    2.7    1.1
sx_dat_dly           1,871   3       1,008  31.5  1,188.4  1.0   1,353.5  1.3   1,516   0    6.7    1.9
sx_itr_sched         1,005   0       118.0  45.9  1,041.7  4.8   1,261.8  4.3   889     0    4.1    1.3
sx_aln_tx            1,521   0       193.4  67.9  1,007.3  27.8  1,261.7  18.1  1,630   0    5.2    1.3
sx_itr_scan          1,966   0       172.0  29.5  995.2    14.1  1,243.9  6.8   2,813   0    5.4    1.4
sx_enc_mux           2,708   0       292.0  55.0  828.9    8.5   961.3    6.5   3,045   0    12.1   3.2
sx_ilv_wr            7,385   0       728.7  48.5  581.3    25.5  1,049.2  17.8  7,271   0    21.7   2.6
sx_csr               4,461   0       543.0  45.0  492.2    31.9  959.3    17.8  4,282   0    8.8    2.0
sx_dat_bank          4,309   1       1,885  31.5  747.4    14.0  1,082.9  0.5   4,296   0    10.4   3.0
sx_itr_adm           17,754  0       2,260  47.5  503.6    26.7  1,018.8  15.2  17,987  0    44.0   5.5
sx_dat_fq            12,166  0       1,315  39.5  370.3    9.9   929.6    5.6   11,843  0    78.3   4.5
sx_itr_xq            21,384  0       2,319  25.7  225.7    20.9  876.3    14.8  20,661  0    79.9   8.4
sx_aln_rx            14,221  4       2,685  37.0  228.2    35.1  1,035.9  18.9  13,603  0    32.0   5.4
sx_ilv_wr_tx         5,573   0       571.0  50.5  559.4    33.9  1,041.0  19.7  5,507   0    19.6   2.5
sx_enc_solve         20,839  0       3,540  43.9  792.0    30.4  1,112.9  17.1  20,521  0    63.9   8.6
sx_bdc_pos           19,542  0       2,217  29.8  463.3    1.1   958.7    5.0   18,427  0    67.5   7.6
sx_enc_par           31,954  48      7,729  31.2  542.9    51.2  898.9    9.2   24,850  0    76.5   11.8
sx_bdc_loc           24,182  0       2,570  24.5  691.5    8.5   1,101.5  6.0   22,667  0    86.7   9.6
sx_ilv_store         16,139  32      4,822  37.1  984.6    28.8  1,085.7  11.6  16,647  0    64.1   7.1
===================  ======  ======  =====  ====  =======  ====  =======  ====  ======  ===  =====  ====

The worst removal and recovery slacks of ``6_finish.rpt``, at WC unless
marked, and the hold buffers that the clock tree and global routing stages
placed are listed below.

===================  ============  =============  ============
Unit or leaf         Removal (ps)  Recovery (ps)  Hold buffers
===================  ============  =============  ============
sx_syn_lane          +25.5 (BC)    +1,256.7       185
sx_syn_lane_slp      +19.3 (BC)    +1,231.4       143
sx_syn_lane_enc      +16.0 (BC)    +1,274.1       252
sx_syn_lane_enc_slp  +23.0 (BC)    +1,262.2       254
sx_itr_map           +2.5          +1,417.3       1
sx_dat_ptr           +12.0 (BC)    +1,393.2       0
sx_dat_dly           +9.0 (BC)     +1,266.3       3
sx_itr_sched         +4.3 (BC)     +1,254.1       0
sx_aln_tx            +23.6 (BC)    +1,361.2       369
sx_itr_scan          +6.8 (BC)     +1,290.9       0
sx_enc_mux           +6.5 (BC)     +1,058.7       0
sx_ilv_wr            +18.9 (BC)    +1,210.0       316
sx_csr               +29.5 (BC)    +938.0         58
sx_dat_bank          +6.7 (BC)     +1,286.0       0
sx_itr_adm           +28.7 (BC)    +1,271.7       2,534
sx_dat_fq            +5.6 (BC)     +1,293.0       0
sx_itr_xq            +14.8 (BC)    +1,153.7       0
sx_aln_rx            +25.1 (BC)    +1,019.6       203
sx_ilv_wr_tx         +21.3 (BC)    +1,211.3       511
sx_enc_solve         +20.8 (BC)    +1,105.1       1,683
sx_bdc_pos           +9.3 (BC)     +1,409.4       47
sx_enc_par           +82.7 (BC)    +1,287.1       11,282
sx_bdc_loc           +13.0         +1,406.2       54
sx_ilv_store         +33.2 (BC)    +1,165.2       8,814
===================  ============  =============  ============

sx_bdc_loc and sx_enc_par route with the settings of section 2 and
``syn/pnr/units.mk`` (25 % utilization for sx_bdc_loc, 25 % and a 5 µm
horizontal halo for sx_enc_par). The first detailed-routing pass of
sx_bdc_loc ends with about 10,000 violations, mostly end-of-line keep-out
on M2 at the pins of its table logic, and the router clears them in
further passes. Its time and memory are those of the run from detailed
routing on, which was resumed from the global routing of an earlier run
with the same settings after that run was stopped for memory. The stages
before it took about 17 minutes. The time of sx_ilv_store is likewise that
of the run from the clock tree stage on, resumed from the placement of an
earlier run whose hold repair stopped at the buffer limit (section 2).
Synthesis and placement took about 3 minutes.

The tightest figures are the BC hold slack of sx_dat_bank at +0.5 ps and
the removal check of sx_itr_map at +2.5 ps, which is also its worst WC
hold slack. sx_aln_tx took two runs. The first routed clean with −0.9 ps
of hold slack at WC, at a data input port (sys_tx_data to its output
register), so the second repaired hold to +20 ps with the buffer limit
raised, as in sx_syn_lane (section 2), and passed with 369 hold buffers.
The first run of sx_ilv_wr with the uncertainties routed clean with −1.4
ps of hold slack at WC, again at a data input port (ilv_in_data to its
input register). The second, with the same hold target, passed with 316
hold buffers. sx_itr_adm, sx_itr_sched and sx_dat_fq passed at the first
attempt on the RTL of this tree, and the hold repair of sx_itr_adm placed
2,534 buffers. The netlist of sx_itr_sched is the one of the earlier tree,
with the same slacks, because the drain of DEC_ENGINES 4 did not change.
The first run of sx_itr_xq, at 40 % utilization, still had 3,244
violations after four passes of detailed routing and 78 minutes, when it
was stopped by the kernel for memory, with other jobs on the machine. The
second, at 25 %, passed at a peak of 8.4 GB.

sx_syn instantiates sx_syn_lane in four variants. Each is a layout unit
of its own in ``syn/pnr/units.mk``, with the hold target and buffer limit
of section 2, and they are listed below.

====================  ====  ====  ==================================================
Unit                  MODE  CODE  Lanes
====================  ====  ====  ==================================================
sx_syn_lane           0     0     decoder horizontal lanes 0 to 15
sx_syn_lane_slp       0     1     decoder slope lanes 16 to 31, with the fold stage
sx_syn_lane_enc       1     0     encoder remainder lanes 0 to 15
sx_syn_lane_enc_slp   1     1     encoder remainder lanes 16 to 31
====================  ====  ====  ==================================================

Every variant has DEPTH 32 and ADDR_W 5, from the 512 rows of sx_syn.

4.2 Leaf parameters
-------------------

Each leaf was laid out with the parameter values that its parent
instantiates at the default ITERATIONS 4 and DEC_ENGINES 4. For every leaf
but sx_syn_lane these are its module defaults (sx_dat_dly with DELAY 4,793
and WIDTH 3, for example), and the four sx_syn_lane variants take theirs
from ``syn/pnr/units.mk``. sx_ilv_wr and sx_ilv_rd are laid out as the
receive instance (TX 0), and sx_ilv_wr_tx and sx_ilv_rd_tx as the encoder
instance (TX 1). The macros of sx_aln_rx and sx_dat_dly are
fakeregfile_128x64 tiles, the macro of sx_dat_bank is one
fakeram7_64x256, sx_enc_buf holds 16 fakeram7_256x256, and sx_ilv_store
(32), sx_enc_par (48) and each sx_syn_lane variant (2) hold
fakeregfile_32x46.

The admission, bank FIFO and flip queue leaves grow with DEC_ENGINES (the
queue sizes of microarchitecture, section 7), and only their DEC_ENGINES 4
sizes are laid out. ``make synth-e8`` synthesizes them alone at the sizes of
DEC_ENGINES 8 and times them at the slow corner with the clock
uncertainty, as ``make synth`` does with its units. The results are listed
below.

==========  =======================================  ======  ========
Leaf        Parameters                               Cells   As mapped
                                                             (ps)
==========  =======================================  ======  ========
sx_itr_adm  LANES 24, XQ_PUSH_MAX 12, depths 27, 26  35,604  +111
sx_itr_xq   LANES 24, DEPTH 27, PUSH_MAX 12          34,782  +912
sx_dat_fq   NF 24, DEPTH 26                          22,991  +248
==========  =======================================  ======  ========

5 Logic outside the layouts
===========================

The items below are in no passing layout of ``make pnr``.

==================  ==========  ===============================================
Item                Cells       Reason
==================  ==========  ===============================================
sx_enc_buf          44,223      three runs without a result, the last with
                    after the   the settings of this tree. At 30 %
                    clock tree  utilization detailed placement found no
                                site for four hold buffers (DPL-0036).
                                At 20 % the clock tree
                                stage ended at +15.8 ps of WC setup slack
                                and +0.03 ps of hold slack, with 1,634 hold
                                buffers and 624 ps of clock skew at the 16
                                fakeram7_256x256 macros, and global routing
                                ended without overflow. The repair that
                                follows global routing had reached 2,000 of
                                32,167 nets after 40 minutes, and the run
                                was stopped for time after 1 h 40 min.
                                ``make pnr`` fails on this unit.
sx_ilv_rd and       22,653 and  one run each on this tree, at 40 %
sx_ilv_rd_tx        21,439      utilization, stopped for time in detailed
                    after       routing. After global routing, without
                    global      overflow, the worst WC setup slack was
                    routing     +794 ps and +812 ps and the hold slack
                                +12.2 ps and +9.4 ps, with 27 % of the
                                routing resources used (46 % on M2). The
                                detailed-routing passes of sx_ilv_rd ended
                                at 5,962, 1,264 and 858 violations, and
                                those of sx_ilv_rd_tx at 16,804 and 7,499,
                                when both were stopped after about 80
                                minutes of routing. Each was stopped once
                                before by the kernel for memory beside
                                other layouts. ``make pnr`` fails on both.
sx_ilv, whole       32,719      two runs on an earlier tree, not repeated on
                                this one. The first, at 30 % utilization,
                                stopped in global routing with overflow
                                (GRT-0116, 139 overflowing edges of 5.4 M, at
                                the read data pins of the register files),
                                after hold repair had met hold at the clock
                                tree stage with 6,842 buffers. The second, at
                                20 %, did not finish. sx_ilv holds no logic
                                of its own and is covered by its leaves,
                                but the paths between them are timed only
                                against the port budgets of section 3.
Own logic of        not         in no layout. This is the logic of sx_dat
sx_syn, sx_itr,     counted     outside its leaves (the flip lanes and the
sx_dat and sx_enc               routing from 32 queues to 96 macros), of
                                sx_itr (the ownership pipe and the
                                write-back muxing), of sx_syn (the segment
                                decode and the done flags) and of sx_enc
                                outside its leaves. A layout of it needs the
                                leaves as abstracts in a hierarchical flow,
                                which has not been set up. It is covered
                                only by the linked timing of section 6, with
                                no wire, no clock tree and setup only.
==================  ==========  ===============================================

The cell count of sx_ilv is as mapped by ``make synth``. The line
interface units are listed in section 7.4.

6 Whole-design timing
=====================

The whole design is timed by linking the synthesized unit netlists under a
structural sx_top. ``syn/sta_top.sh`` maps the top-level glue (the reset
synchronizer and tie cells) with the units as black boxes, reads the eight
unit netlists beside it and times the result in one OpenSTA pass at the
slow corner, with ``sx.sdc`` applied at the chip pins. It runs once on the
netlists as mapped and once with ``--repaired`` on the netlists that
``syn/repair.sh`` wrote after repair_design. ``make synth`` runs both after
the unit runs. The unit netlists are those of this tree, with the queue
sizes of DEC_ENGINES 4.

``make synth`` fails when the worst slack of a unit, as mapped or after
repair_design, or of either linked run is negative, and when one of these
figures is missing or does not parse. A unit with negative slack as mapped
is still repaired, so that both linked runs have every netlist.

6.1 Results
-----------

The figures of sections 6.1 and 6.3 were measured by ``make synth`` on the
RTL of this tree with the clock uncertainties of section 3, so every setup
check holds 50 ps of margin. The run took 53 min 20 s (6,700 s CPU) beside
three layouts.

The worst setup slack at the endpoints of each unit instance is listed
below for both runs, with the start point of that path. Cells are those of
each unit netlist, as mapped by Yosys and after repair_design.

=============  =========  =======  ========================  =========  ========  ====================
Instance       Cells,     As       Start point as mapped     Cells,     Repaired  Start point repaired
               as mapped  mapped                             repaired   (ps)
                          (ps)
=============  =========  =======  ========================  =========  ========  ====================
u_rxc.u_syn    48,143     +157     itr_set of u_rxc.u_itr    49,068     +1,071    inside u_rxc.u_syn
u_aln_rx       10,671     +253     inside u_aln_rx           10,922     +588      inside u_aln_rx
u_rxc.u_itr    410,765    +255     inside u_rxc.u_itr        422,452    +728      inside u_rxc.u_itr
u_rxc.u_dat    502,046    +311     inside u_rxc.u_dat        523,584    +645      inside u_rxc.u_dat
u_rxc.u_ilv    32,719     +404     valid flop of u_aln_rx    34,054     +992      inside u_rxc.u_ilv
u_csr          3,468      +559     inside u_csr              3,532      +559      inside u_csr
u_enc          88,372     +698     inside u_enc              91,791     +526      inside u_enc
u_aln_tx       453        +1,169   input sys_tx_valid        454        +1,169    input sys_tx_valid
top glue       15                                            15
total          1,096,652  +157                               1,135,872  +526
=============  =========  =======  ========================  =========  ========  ====================

No data pin has negative setup slack in either run. As mapped, the worst
path starts at a flop of u_rxc.u_itr whose output itr_set is driven by an
INVx1 into 256 unbuffered input pins of u_rxc.u_syn (its syn_set). The
valid output flop of u_aln_rx (aln_rx_valid) reaches u_rxc.u_ilv at
+404 ps. The other worst paths lie inside one unit.

After repair_design every worst path lies inside its unit, except the chip
input of u_aln_tx, and equals the unit's own repaired figure of section
6.3 within 0.5 ps. The design worst path is inside u_enc, from a flop to
the read enables of the sx_enc_par register files. It is 172 ps slower
than as mapped, because repair_design splits that net into BUFx2 fanout
buffers to meet its fanout limit of 16, and at zero wire capacitance
these buffers add more delay than they save.

6.2 Scope of the figures
------------------------

The linked runs leave out much of what a layout of the whole design would
count. Their treatment of each item is listed below.

=========================  ===================================================
Item                       Treatment in both runs
=========================  ===================================================
Corner and check           slow corner (RVT SS Liberty), setup only, no hold
Clock                      ideal, with no tree, insertion delay or skew
Cell loads                 input pin capacitance of cells and macros only
Wire load                  none, because the ASAP7 Liberty defines no wire
                           load model and no parasitics are read
Nets between units         unbuffered and unplaced
Buffers inside a unit      none as mapped, and after repair those of
                           repair_design with the unit's ports ideal
Chip pins                  375 ps input and output budgets of ``sx.sdc``, no
                           drive or load
Reset                      rst_n checked at the synchronizer flops
                           (recovery +1,516 ps) and rst_sync_n cut
=========================  ===================================================

The repaired netlists come from a rough placement of each unit alone, with
zero input and output delay on its ports and no load beyond them. The
wire RC of M3 is not characterised for this platform in OpenROAD, so
repair_design sees zero wire capacitance, and its figures are optimistic.
Each unit buffers the fanout of its own input ports, but the top-level
nets that join the units carry no buffer, and the drive of a unit output
is not sized for the units that it feeds.

In the unit netlists as mapped, net rst_sync_n reaches 16,564
asynchronous set and reset pins and no data pin. It is cut in both runs,
because the top-level net is unbuffered. The recovery and removal checks
of the unit flops are therefore left to the unit layouts, where the flow
buffers the reset (section 3).

6.3 Unit synthesis runs
-----------------------

The unit netlists were synthesized by ``syn/synth.sh`` and repaired by
``syn/repair.sh`` as ``make synth`` runs them, four units at a time
(the default SYNTH_JOBS). Their results are listed below. The slacks are those of
each unit timed alone with ideal ports. sx_bdc is also synthesized alone
and is not linked, because sx_itr holds its engines.

==========  ==================  =========  ========
Unit        Cells, as mapped    As mapped  Repaired
            and repaired        (ps)       (ps)
==========  ==================  =========  ========
sx_csr      3,468 / 3,532       +559       +559
sx_aln_tx   453 / 454           +1,357     +1,357
sx_aln_rx   10,671 / 10,922     +253       +589
sx_ilv      32,719 / 34,054     +868       +992
sx_syn      48,143 / 49,068     +1,044     +1,071
sx_enc      88,372 / 91,791     +698       +526
sx_itr      410,765 / 422,452   +255       +728
sx_dat      502,046 / 523,584   +311       +645
sx_bdc      32,328 / 33,220     +894       +953
==========  ==================  =========  ========

The synthesis of sx_itr reached about 7 GB. The times of single units
were not recorded. Each sx_bdc engine holds 18,385 fewer cells as mapped
than on the earlier tree, because sx_bdc_pos forms its contribution powers
by multiplication (microarchitecture, section 6).

The flat synthesis of sx_top (``syn/synth.sh sx_top``) was not tried again
on this tree. Two earlier attempts under an address-space cap of 9 GiB
were stopped by hand before cell mapping. The first ran 41 minutes to
4.0 GB and stopped in the OPT_EXPR pass after fine technology mapping, when
the shared machine had run out of memory. The second, on the tree with the
admission change, ran 44 minutes to 2.9 GB and stopped in the OPT pass
after MEMORY_MAP, to free memory for test runs (section 8).

6.4 Earlier trees
-----------------

On the netlists of release 1.0 the linked design missed timing by −815 ps,
from penable through the unregistered APB decode of sx_csr, and by −437 ps
from a control register of sx_csr into u_aln_rx. The registered APB decode
and a register copy of each control output for its receiving unit removed
both paths. The tree after that change, before the admission change of
sx_itr and the sx_dat input valid copies, reached +158 ps as mapped (at
the sx_dat input valid flop) and +576 ps after repair_design.

7 Line interface synthesis
==========================

sx_lif_top is synthesized whole by ``make synth-lif`` (``syn/lif.sh``,
included from ``syn/lif.mk``). The netlist comes from the unit flow
(``syn/synth.sh`` on ``rtl/sx_lif_top.f``, flat, ASAP7 RVT cells at the
slow corner, the fakeregfile_128x64 macros of sx_lif_dsk as black boxes),
with the timing of that script skipped, because it knows clk alone.
It is timed by OpenSTA at the slow corner on data pins, with every clock
of ``syn/pnr/sx_lif.sdc``, once as mapped and once after the rough
placement and repair_design of ``syn/repair.sh``. The same steps are run
a second time with the hierarchy kept, to count the cells of each unit.

``make synth-lif`` fails when a slack of section 7.3 or the worst slack of
either run is negative, and when one of these figures is missing or does
not parse.

7.1 Constraints
---------------

``syn/pnr/sx_lif.sdc`` serves synthesis and the layout of each unit
(section 7.4). The clocks and rules are listed below.

======================  =============  ======================================
Constraint              Value          Reason
======================  =============  ======================================
clk                     1,875 ps       core clock
rx_lane_clk0 to 3       2,289 ps       one clock per receive lane
tx_lane_clk             2,289 ps       transmit lane clock
clk uncertainty         50 ps setup,   as in the unit constraints
                        20 ps hold     (section 3)
lane clock              100 ps setup,  each lane clock edge lies within
uncertainty             20 ps hold     ±40 ps of its ideal position, so two
                                       adjacent periods differ by up to
                                       80 ps, plus 20 ps of clock tree
                                       variation. Hold is checked on one
                                       edge, which leaves the tree
                                       variation alone
clock groups            six groups,    the clocks are unrelated, and the
                        asynchronous,  crossings stay timed, because OpenSTA
                        -allow_paths   drops a max delay between asynchronous
                                       groups
hold across domains     false path     no relation between the edges
gray pointers, counts   the shorter    every bit must arrive within one
and sx_sync levels      of the two     period of the receiving clock, so the
                        periods        captured code is at most one step old,
                                       and within one sending period, so two
                                       steps are never in flight at once
FIFO storage to read    receiving      the write pointer takes two read edges
register                period         to cross, so the entry has settled
rst_n into the lane     lane period    release is resynchronized by the
clocks                                 lane-side sx_rst_sync, like any
                                       synchronizer input
lane resets into clk    1,875 ps       each enters clk as data on the D pin
                                       of an sx_sync level, like any
                                       synchronizer input
synchronized lane       recovery and   they leave clk flops, so they are
resets                  removal on     paths inside the clk domain and carry
                        clk            no exception
input, output delay     a fifth of     375 ps on clk ports, 457.8 ps on lane
max                     the period     ports, rst_n and the lane resets
                                       included
input delay min         30 ps          as in the unit constraints
output delay min        0 ps           as in the unit constraints
======================  =============  ======================================

The max delays leave out clock latency (-ignore_clock_latency, the
datapath-only form of OpenSTA). They are attached to the driver pins of the
crossing registers, found by their RTL names, and the file stops with an
error when those names are missing. A crossing without a max delay is
timed against the nearest pair of edges and shows as a violation, so the
crossing slacks of section 7.3 show that the listed crossings are the only
ones. Each timing run also passes check_setup (no unclocked register, no
unconstrained endpoint, no loop). Resets carry no false path of their own.
Before placement their recovery and removal checks are switched off,
because the reset nets are unbuffered, so the synchronized lane resets are
first checked in layout.

A unit read alone gets only the clocks of the clock ports it has. The
receive FIFO unit sx_lif_rxq has one lane clock, named rx_lane_clk on its
port rxq_lane_clk, and sx_lif_tx has clk and tx_lane_clk. The other four
units have clk alone, so they carry no clock groups and no crossing bounds.
A unit with two clocks must hold both kinds of crossing register, or the
file stops with an error. The lane ports of each lane clock are named in
the file (the lane resets and lane data), and every other port is a clk
port with the budgets above. The reset bounds of the table apply to the
ports of sx_lif_top only. A unit receives its resets already synchronized
by the top, so a unit reset that reached another domain would be timed
against the nearest edges and show as a violation. On the netlist of
``make synth-lif`` this form of the file gives the same slacks as the
earlier form that named the ports of sx_lif_top alone.

7.2 Size
--------

The flat netlist is summarized below.

=========================  ==========
Item                       Count
=========================  ==========
cells, as mapped           65,516
flops                      16,295
fakeregfile_128x64         4
tie cells                  2,678
instances after repair     66,090
=========================  ==========

The tie cells come from the hilomap step of ``syn/synth.sh``, which places
one cell per constant pin, mostly on the unused set input of each flop
with an asynchronous reset. The layout flow's synthesis shares one tie
cell (hilomap -singleton), so about 62,800 cells remain. Either figure is
above the 40,000 cells planned for a whole layout of sx_lif_top, which is
therefore laid out unit by unit (section 7.4).

The cells of each unit, with the hierarchy kept and before tie cells, are
listed below. Each unit's count holds its leaves: the receive FIFOs are
part of sx_lif_rxq, sx_lif_lane_srch of sx_lif_lane, and the transmit FIFO,
sx_lif_tx_frm, sx_lif_tx_lane and sx_lif_tx_req of sx_lif_tx.

====================  =========  ============  ==========
Unit                  Instances  Cells each    Cells
====================  =========  ============  ==========
sx_lif_rxq            4          4,478         17,912
sx_lif_afifo, rx      4          4,265         17,060
sx_lif_lane           4          2,738-2,757   11,003
sx_lif_lane_srch      4          2,001         8,004
sx_lif_dsk            1          1,877         1,877
sx_lif_rxm            1          6,752         6,752
sx_lif_tx             1          24,225        24,225
sx_lif_afifo, tx      1          16,526        16,526
sx_lif_tx_frm         1          6,807         6,807
sx_lif_tx_lane        1          818           818
sx_lif_tx_req         1          70            70
sx_lif_csr            1          2,469         2,469
sx_rst_sync           6          4             24
sx_sync, top          5          4             20
sx_lif_top                                     64,287
====================  =========  ============  ==========

The five asynchronous FIFOs hold 33,586 cells, over half of the design.
Each stored bit is a DFFHQx4 flop with an AND2 and AO21 hold mux in front
of it, because the library has no enable flop, and a share of the AND-OR
read mux behind it. The transmit FIFO alone stores 16 words of 256 bits
(4,096 flops). A design below 40,000 cells would keep the FIFO entries in
the platform's 1R1W register files, whose write and read ports have their
own clocks (fakeregfile_32x46: two per receive lane and six for the
transmit FIFO), behind a two-clock wrapper. That removes about 30,000
cells and adds one read cycle to each FIFO. A clock gate per entry instead
of the hold muxes saves at most one cell per stored bit (8,192 bits),
which is not enough alone. Neither option has been synthesized.

7.3 Timing
----------

The worst setup slack of each clock in picoseconds is listed below, for
paths inside the domain (ports included) and for the crossings into it.

==================  ===========  =============  ===========  =============
Clock               Inside,      Inside,        Crossings,   Crossings,
                    mapped       repaired       mapped       repaired
==================  ===========  =============  ===========  =============
clk                 +501.6       +501.6         +1,387.2     +1,387.2
rx_lane_clk0        +1,559.3     +1,559.3       +1,703.7     +1,703.7
rx_lane_clk1        +1,549.7     +1,549.7       +1,705.7     +1,705.7
rx_lane_clk2        +1,559.0     +1,559.0       +1,709.0     +1,709.0
rx_lane_clk3        +1,550.5     +1,550.5       +1,704.0     +1,704.0
tx_lane_clk         +1,502.9     +1,502.9       +1,704.4     +1,704.4
==================  ===========  =============  ===========  =============

No path has negative slack. The figures are those of the RTL of this tree,
in which each lane reset reaches the core side as a level through sx_sync,
with the clock uncertainties of section 7.1. Inside each domain they are
lower than without uncertainty by exactly the setup uncertainty (50 ps on
clk, 100 ps on the lane clocks). The crossing slacks did not change,
because OpenSTA applies no clock uncertainty to a max delay that ignores
clock latency.
The worst path inside clk runs between two registers through 24 cells of
logic and is the same before and after repair_design, which inserted 574
buffers. The worst crossing into clk is the transmit lane reset from its
port to the first flop of its sx_sync level, 457.8 ps against the 1,875 ps
bound. Into each lane clock the worst crossing is the top bit of a gray
pointer from clk, bounded by the 1,875 ps sending period. repair_design
counts wire capacitance as zero, so its figures are optimistic. The reset
max delays from rst_n act only on recovery and removal checks, so they are
not exercised by this run.

``make synth-lif`` took 7 minutes 13 seconds on the shared machine, with
two layouts and other work running beside it, at a peak of 0.6 GB.

7.4 Layout
----------

sx_lif_top is laid out as its units, each by ``make pnr PNR_UNITS=<unit>``
(or ``PNR_UNITS=lif`` for all six) from the shared ``syn/pnr/config.mk``
and from ``syn/pnr/sx_lif.sdc`` in the unit form of section 7.1. Each unit
is laid out once however many instances the top holds, so the four lanes
are covered by one layout of sx_lif_rxq and one of sx_lif_lane. The units
and their settings are listed below.

============  =========  =====  ======  ================================
Unit          Cells      Util   Clocks  Content
============  =========  =====  ======  ================================
sx_lif_rxq    4,478      40 %   2       receive FIFO of one lane
sx_lif_lane   2,738      40 %   1       lane alignment and descrambling
sx_lif_dsk    1,877      20 %   1       deskew, four fakeregfile_128x64
sx_lif_rxm    6,752      40 %   1       recombination
sx_lif_tx     24,225     40 %   2       transmit FIFO, framing and lanes
sx_lif_csr    2,469      40 %   1       registers
============  =========  =====  ======  ================================

The cell counts are those of section 7.2. The utilization of sx_lif_dsk
leaves room for its macros, as in the other units that hold register
files, and its hold repair aims at +20 ps (section 2).

The units below were laid out on the RTL of this tree with the clock
uncertainties of section 7.1 and with the reset ports timed as data, so
their slacks include the recovery and removal checks of the synchronized
resets that the top passes to them. Only these rows sign off the
constraints of this tree. The columns are those of section 4.

===========  =====  ======  =====  ====  =======  ====  =======  ====  ======  ===  =====  ====
Unit         Cells  Macros  Area   Util  WC       WC    BC       BC    Nets    DRC  Time   Mem
                            (µm²)  (%)   setup    hold  setup    hold  routed       (min)  (GB)
===========  =====  ======  =====  ====  =======  ====  =======  ====  ======  ===  =====  ====
sx_lif_lane  3,617  0       493.9  42.5  468.7    9.5   1,098.9  8.4   3,343   0    15.7   2.2
sx_lif_csr   3,359  0       419.2  44.6  783.2    1.8   1,135.6  4.2   3,168   0    9.8    3.7
sx_lif_rxq   7,332  0       1,048  40.9  1,058.1  7.3   1,365.9  3.4   6,773   0    36.4   3.5
sx_lif_rxm   8,669  0       1,427  44.6  1,041.5  27.8  1,280.1  17.1  8,216   0    18.5   3.7
sx_lif_dsk   6,422  4       1,762  24.0  621.6    20.9  1,181.6  5.1   5,975   0    11.0   4.0
===========  =====  ======  =====  ====  =======  ====  =======  ====  ======  ===  =====  ====

The worst removal and recovery slacks of ``6_finish.rpt``, at WC unless
marked, and the hold buffers placed by the clock tree and global routing
stages are listed below.

===========  ============  =============  ============
Unit         Removal (ps)  Recovery (ps)  Hold buffers
===========  ============  =============  ============
sx_lif_lane  +25.9 (BC)    +1,208.5       0
sx_lif_csr   +15.8 (BC)    +1,077.4       9
sx_lif_rxq   +3.4 (BC)     +1,265.4       0
sx_lif_rxm   +26.0 (BC)    +1,174.0       491
sx_lif_dsk   +24.4 (BC)    +1,002.7       2,146
===========  ============  =============  ============

The row below is an earlier run on the RTL of this tree, made before the
uncertainties of section 7.1 were set, with the reset ports timed as data.
It passed, but it does not sign off the constraints of this tree.

=========  ======  ======  =====  ====  =====  ====  =======  ====  ======  ===  =====  ====
Unit       Cells   Macros  Area   Util  WC     WC    BC       BC    Nets    DRC  Time   Mem
                           (µm²)  (%)   setup  hold  setup    hold  routed       (min)  (GB)
=========  ======  ======  =====  ====  =====  ====  =======  ====  ======  ===  =====  ====
sx_lif_tx  28,190  0       4,528  42.2  800.3  6.7   1,252.9  14.8  26,587  0    85.2   11.0
=========  ======  ======  =====  ====  =====  ====  =======  ====  ======  ===  =====  ====

Its worst removal and recovery slacks (WC) and hold buffers are listed
below.

=========  ============  =============  ============
Unit       Removal (ps)  Recovery (ps)  Hold buffers
=========  ============  =============  ============
sx_lif_tx  +25.8         +1,021.4       9
=========  ============  =============  ============

sx_lif_tx, the largest unit, ran 85 minutes with two cores and peaked at
11.0 GB in detailed routing. It runs alone, and there was no time to lay
it out again with the uncertainties.

sx_lif_rxm took two runs with the uncertainties. The first routed clean
with −0.3 ps of hold slack at WC, at a data input port (dsk_data to its
input register), and the second, with the hold target of section 2, passed
with 491 hold buffers.

7.5 Netlist checks
------------------

The netlist of ``make synth-lif`` is checked by ``make gate-lif-xprop``
and ``make gate-lif-sim`` (gate-level simulation datasheet, section 7).
gate-lif-xprop passed, with every control output known after each reset
from X. gate-lif-sim passed the loop case on the netlist, with 19,941
receive words and 24,068 transmit lane words equal to the model under
4,358 channel bit errors.

8 Open items
============

The ``(* keep *)`` attributes that hold register copies apart in sx_syn,
sx_ilv, sx_itr, sx_dat and sx_aln_rx are Yosys-specific. In sx_dat and
sx_aln_rx the copies are one replicated vector in one always block, which
held apart in sx_aln_rx by a named run and in sx_dat only by its slack. The
same form merged in an sx_itr trial.

The register files are characterized with 50 ps of hold at BC, and the
224 that hold the syndrome and interleaver RAMs have about 9,900 driven
input pins. sx_ilv_store and sx_enc_par need more hold buffers for it
than the flow's default limit (section 2). Their Liberty does not state the read of
a word written at the same edge, which the models and the wrapper test
take as the old word.

A second flat synthesis of sx_top (``syn/synth.sh sx_top``), on the tree
with the admission change, under an address-space cap of 9 GiB and beside
the layouts and test runs of other work, was stopped by hand after 44
minutes at a peak of 2.9 GB, in the OPT pass that follows MEMORY_MAP in
``synth`` and before fine technology mapping, to free memory for the test
runs. The whole design is timed by linking the unit netlists (section 6).
