==============================================================================
Sardonyx-FEC verification and sign-off
==============================================================================

1 Design
========

Sardonyx-FEC is checked against one C reference model, which the Verilator
testbenches call over DPI-C, and at the unit level against independent
Python computations and the galois package. Unit testbenches exist for
sx_bdc, sx_ilv with sx_syn, sx_itr, sx_dat with the RAM wrappers, sx_enc,
the aligners, sx_csr and the transmit path. The receive-core testbench
(``sx_rxc_tb``) runs sx_ilv, sx_syn, sx_itr and sx_dat from the aligned
line stream to sys_rx, and the top-level testbench (``sx_top_tb``) runs the
whole loop from sys_tx through the line back to sys_rx. Assertions sit in
bound SystemVerilog checkers and are enabled in every run. Tests use fixed
named seeds, and the receive-core and top-level tests start from random
initial state.

Every figure in this document names the make target that measured it. The
simulation figures were taken on the RTL of this tree.

2 Continuous integration
========================

``make ci`` is the test command, and ``.ci/run`` calls it from a clean
clone after installing the Python packages (numpy and galois) and checking
that every tool is present. A missing tool, file or report line fails the
run. The steps of ``make ci`` are listed below.

.. list-table:: Steps of make ci
   :header-rows: 1
   :widths: 15 85

   * - Target
     - Content
   * - ``lint``
     - Verilator -Wall and slang on ``rtl/sx_top.f`` and
       ``rtl/sx_lif_top.f`` (``lint-lif``)
   * - ``elab``
     - Yosys structural checks of the whole design (no unintended latch,
       combinational loop, undriven or multiply driven net), for sx_top
       and for sx_lif_top (``elab-lif``)
   * - ``test``
     - every unit test and the top-level and receive-core tests of
       section 3 and 4, and the line interface tests of ``test-lif``
       (described in the line interface verification datasheet,
       ``dv/lif/README.rst``)
   * - ``formal``
     - the SymbiYosys proofs of the main table in the formal proofs
       datasheet, and the line interface proofs (``formal-lif``)
   * - ``coverage``
     - line, branch and cover-point coverage of the unit tests and a
       top-level subset, as the RTL coverage datasheet describes
   * - ``mutants``
     - every live row of the mutant table (deliberate test bugs) on a copy
       of the tree against its catching test

``.ci/run`` sets one job per core, and at most one per 2 GB of memory, and
passes that count to make as ``-j`` and as SX_JOBS. ``make ci`` starts all
six steps at once. Every Verilator build started from a recipe, including
those of the coverage runs and of the mutant rows, joins the jobserver of
that make, so the compile jobs of all builds share the same slots. SX_JOBS
also sets the number of C++ groups of each bench. The proofs run a quarter
of SX_JOBS at a time, and coverage and the mutant runner each run half as
many tests or rows in parallel.

Make starts the recipe of a target whose prerequisites have just finished
only on its next pass over the goals, after it has started every other
step. With 2 jobs the first pass of the earlier ``ci`` rule lasted 26
minutes, and ``test-bdc``, the runs of ``test-dat``, ``test-aln`` and
``test-csr`` and the mutant runner waited for it. ``ci`` therefore lists
the mutant runner first, as ``ci-mutants``. This target runs a sub-make of
its own for the unit tests whose builds the runner reuses, for
``test-enc-late``, which shares the encoder build, and for the runner,
which starts as soon as those tests have passed. ``ci-tests`` holds the
other tests of ``make test``, so every test still runs exactly once.

A further top joins CI from its own makefile fragment, included by the
Makefile, with one line per list: ``CI_LINT``, ``CI_ELAB`` and
``CI_TESTS``. Its Verilator builds then share the jobserver and SX_JOBS
like every other build.

2.1 Builds
----------

Each bench is built once and its tests select their case with plusargs.
The builds of ``make test`` that carry more than one test are listed below.

.. list-table:: Shared builds of make test
   :header-rows: 1
   :widths: 30 45 25

   * - Build
     - Tests
     - C++ optimization
   * - ``sx_top_tb``, ITERATIONS 4, DEC_ENGINES 4
     - the nineteen ``tb-top-*`` tests of ``make test`` but the three at
       DEC_ENGINES 8
     - -O1, run-once code -O0
   * - ``sx_top_tb``, ITERATIONS 4, DEC_ENGINES 8
     - ``tb-top-target4``, ``tb-top-rowburst8`` and
       ``tb-top-rowburst8-half``, and ``tb-top-target4-long`` outside CI
     - -O1, run-once code -O0
   * - ``sx_rxc_tb``, ITERATIONS 4, DEC_ENGINES 4
     - the fifteen ``tb-rxc-*`` tests
     - -O1, run-once code -O0
   * - ``tb_sx_itr`` per parameter pair
     - the scenarios of that pair in ``test-itr``
     - -O0
   * - ``sx_ilvsyn_tb`` in receive and in remainder mode
     - seven and two runs of ``test-ilvsyn``
     - -O1
   * - ``tb_sx_enc``
     - the nine tests of ``test-enc`` and the overdue test of
       ``test-enc-late``
     - -O1, run-once code -O0

The top-level benches were compiled at -O2 before. The loop test took 13.7
s of CPU time on the -O1 build against 15.0 s on the -O2 build, so the
lower level costs the long tests nothing. The two line interface benches
were compiled at -O2 throughout and now use the levels of the top-level
benches. The loop bench of ``test-lif`` took 1,251 s of CPU time to build
at -O2 and 567 s at the lower levels, both without the compiler cache, and
``lif-li3`` ran for 52.5 s and 44.9 s on them. ``lif-loop`` and ``lif-li1``
ran for 42.5 s and 47.1 s at the lower levels. Before the latest change to
sx_lif_afifo_chk, ``lif-li3`` failed at both levels on a_rd_level_bound and
a_rd_empty_after_reset. On this tree it passes at the lower levels.
Coverage builds its own instrumented copy of every bench at -O0 (section
2.3 gives why -O1 was tried and dropped). The runs of the mutant runner without a mutant
use the builds of ``make test`` in the working tree.

The small unit benches keep their levels, because their C++ compile is
mostly the Verilator headers and run-time library. The aligner bench took
56.4 s of CPU time to build at -O0 against 52.7 s at the default -Os
(``make build-aln``), and its run took 14.1 s against 3.3 s (``test-aln``).

All Verilator C++ is compiled through ccache. ``.ci/run`` installs it with
apt-get and fails without it, and the Makefile sets OBJCACHE to ccache
whenever ccache is on PATH. The cache is placed in ``build/ccache`` of the
clone (CCACHE_DIR), starts empty in every clone, and is inherited by the
tree copies of coverage and of the mutant rows. CCACHE_BASEDIR is the clone,
so the include paths of a copy hash the same as those of the working tree.
A hit returns the object file that the same compiler made from the same
preprocessed source and flags, so a miss costs time and never changes a
result. The figures below were measured on the sx_bdc and aligner benches
in tree copies with one shared cache.

.. list-table:: CPU time of a bench build with the compiler cache (s)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - Empty cache
     - Copy of the same tree
     - Copy with one mutant
   * - ``make build-bdc``
     - 34.1
     - 3.8
     - 11.6 (m01)
   * - ``make build-aln``
     - 52.7
     - 4.9
     - not measured

Verilator writes the path of each source file into the C++ of every
assertion, so a copy hits only where the paths are the same. The sx_dat
benches are therefore built from relative paths. The benches of
``test-ilvsyn``, ``test-itr``, ``test-enc`` and ``test-bdc-smoke`` are
built by their own scripts from absolute paths, and in a mutant copy the
files that hold their assertions are compiled again.

2.2 Mutant tests
----------------

Each live row runs against the shortest test that kills it. The rows whose
test is a part of a unit test are listed below. The other rows keep the
whole unit test (``test-bdc``, ``test-enc``, ``test-aln`` and
``test-csr``), and m14 keeps its eqy proof.

.. list-table:: Narrowed tests of the mutant table
   :header-rows: 1
   :widths: 25 25 50

   * - Rows
     - Test
     - Content
   * - m05, m06, m07, m10, m31, m32
     - ``test-ilvsyn-syn``
     - the seven receive-mode runs of ``test-ilvsyn`` on the receive-mode
       build, without the remainder-mode build and its two runs
   * - m11, m15, m33, m34
     - ``test-itr-pair44``
     - the pair (4, 4) of ``test-itr`` with its seven scenarios and the map
       checks, without the pair (6, 8)
   * - m17, m18, m35, m36
     - ``test-dat-unit``
     - the sx_dat bench of ``test-dat``, without the RAM wrapper bench and
       the lint

Every one of these fourteen rows was killed on its new test by
``scripts/run_mutants.sh``, and each new test passed without a mutant. On
the loaded machine the builds of m17, m18 and m33 first ran past the build
limit of 900 s, which is an error and not a kill, so twelve rows were run
again with ``MUTANTS_BUILD_TIMEOUT=3600``. The failing checks are listed
below.

.. list-table:: Kills on the narrowed tests
   :header-rows: 1
   :widths: 15 85

   * - Rows
     - Failing check
   * - m05, m10, m31
     - 6, 6 and 7 of the 7 receive-mode runs of ``test-ilvsyn-syn``
   * - m06, m07, m32
     - 3, 3 and 1 of those runs
   * - m11, m33
     - a_flips_in_schedule and a_adm_drop_count in the ber scenario
   * - m15
     - the late scenario, superframe 1 not decoded once
   * - m34
     - a_decoded_once in the ber scenario
   * - m17, m18
     - a_valid_delay and a_storage_bound
   * - m35, m36
     - a_flip_pushed_live and a_flip_own_pairs

2.3 Run time
------------

``make ci`` is meant to finish within 25 minutes on an idle machine with 8
cores and within 100 minutes on 2 cores, under the CI limit of 120
minutes. Each whole run below was made by ``.ci/run`` from a clean clone
with an empty HOME and an empty compiler cache, and passed every step.
For the second 8-core run the layouts and simulations of other trees were
stopped (SIGSTOP) and resumed after it, so no other job used a core,
though they kept 12 GB of memory. The 4-core and 2-core runs were made
on the tree before the power-up module of section 8.3 joined the benches,
a change of the testbench alone. The four runs of the table were made on
the tree before the admission change of sx_itr and sx_dat. On this tree
``.ci/run`` passed in 20 min 40 s on 8 cores with no layout or synthesis
beside it (6,935 s of user and 594 s of system CPU time). Since
the table, the m14 equivalence proof (867 s of one core on this tree), the
row-burst and refusal tests, the late scenario of ``test-itr`` at
DEC_ENGINES 8 and the queue proofs at two sizes (the formal table took
1,228 s, two tasks at a time) were added. The 2-core time was not measured
again. Scaled from the CPU time of the runs in the table, it is estimated
at about 56 minutes, below the CI limit of 120 minutes.

.. list-table:: Whole runs of .ci/run on the tree before the admission change
   :header-rows: 1
   :widths: 34 18 16 16 16

   * - Cores
     - Wall clock
     - User CPU (s)
     - System CPU (s)
     - Largest process
   * - 8, idle machine, the final tree
     - 18 min 40 s
     - 6,935
     - 388
     - 2.3 GB
   * - 8, every other job stopped
     - 19 min 16 s
     - 7,395
     - 407
     - 2.3 GB
   * - 4 (``taskset -c 0-3``), layouts and synthesis on the other 4
     - 29 min 21 s
     - 6,007
     - 255
     - 2.6 GB
   * - 2 (``taskset -c 0,1``), layouts and simulations on the other 6
     - 54 min 9 s
     - 6,194
     - 243
     - 3.6 GB

The 4-core run was made with a shell wrapper on make that logged the wall
and CPU time of every recipe. Its steps are listed below, each from the
start of the run. The CPU times include the builds that a step made for
itself and its share of the compiler cache.

.. list-table:: Steps of the 4-core run
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step
     - Start (s)
     - End (s)
     - CPU (s)
   * - ``lint-sx_top``, ``elab-sx_top``
     - 0
     - 32
     - 46
   * - ``formal`` (decoder), then ``formal-lif``
     - 61
     - 451
     - 267
   * - ``ci-mutants`` (the unit tests the runner reuses, both tables)
     - 1
     - 1,176
     - 1,513
   * - ``tb-test`` (33 top-level and receive-core tests and their three
       builds)
     - 238
     - 1,388
     - 1,094
   * - ``test-lif`` (two bench builds and 77 tests)
     - 575
     - 1,232
     - 506
   * - ``coverage``
     - 3
     - 1,752
     - 2,781

``coverage`` is the longest chain, because it builds its own instrumented
copy of every bench at -O0 and runs the unit tests, 17 top-level tests and
19 line interface tests on them. The loop test took 195.6 s of CPU time
on the instrumented build against 13.7 s on the -O1 build of ``make
test``. The coverage benches were built at -O1 once, and the run-once
file of the instrumented sx_bdc bench (``Vsx_bdc_tb___024root__9__Slow.cpp``)
was still compiling after 44 minutes, so they stay at -O0. The compiler
cache serves 60 % of all compiles of a run: the coverage copies and the
mutant copies reuse the objects of the working tree, and a decoder mutant
row spends 3 to 65 s of CPU time on its build.

The tree before the compiler cache and the step order of section 2 took
26 minutes 30 seconds on 8 idle cores and 2 hours 33 minutes on 2 cores
(15,181 s of user CPU time), over the CI limit.

3 Unit and top-level checks
===========================

The checks below are all in ``make test`` unless stated otherwise.

.. list-table:: Unit and top-level checks
   :header-rows: 1
   :widths: 50 30 20

   * - Check
     - Result
     - Make target
   * - generators and single-word decoding against the galois package,
       encoded superframes close
     - 24 passed
     - ``test-code``
   * - constant tables equal to the generator's output, A invertible, B
       block-circulant
     - passed
     - ``test-tables``
   * - sx_bdc against the model (every single error, doubles, triples, 4+
       errors, shortened roots, residue mismatch)
     - 20,096 passed
     - ``test-bdc``
   * - sx_bdc against independent galois vectors
     - 6,982 passed
     - ``test-bdc-smoke``
   * - sx_ilv and sx_syn against an independent Python computation
     - 9 runs passed
     - ``test-ilvsyn``
   * - sx_itr against an independent Python schedule, queue overflow,
       same-bank bursts, read-out deadlines and late starts, and the
       admission bench with every room and push limit at its last
       admitting and first refusing value, each with the offers of the
       cycle before it
     - 250 passed
     - ``test-itr``
   * - sx_dat delay, gap restart, flip landing, and the RAM wrappers
       (including both sides of the flop limits of sx_ram_2p), more than
       five flips into one queue in one cycle
     - 24 passed
     - ``test-dat``
   * - sx_enc codeword closure and FEC fields against an independent Python
       encoder
     - 9 passed
     - ``test-enc``
   * - sx_enc late superframes (the 2,000-cycle pause, spans of
       SX_TX_LATE_SPAN and one above, FEC off)
     - 1 run, 12 superframes, 4 late, passed
     - ``test-enc-late``
   * - aligners and registers
     - 46 and 13 passed
     - ``test-aln``, ``test-csr``
   * - aligner and register block leave reset with every output known
       (Icarus, from X)
     - passed
     - ``test-xprop``
   * - the whole sx_top netlist of this tree (980,630 cells and 393 macros,
       linked from the unit netlists) leaves reset with every control
       output known and answers the first APB read and write after reset as
       specified, Icarus from X with the platform cell models
     - passed, 45 checks over 46 edges, compile 3 min 52 s at 10.4 GB, run
       1 min 24 s (outside CI)
     - ``make gate-xprop``
   * - top-level loop test with the glue, sx_csr, sx_aln_rx, sx_aln_tx,
       sx_enc, sx_ilv and sx_syn netlists of this tree (183,666 cells),
       sx_itr and sx_dat RTL, 4 superframes at BER 1e-3
     - passed, 13,258 words each way equal to the model, every counter and
       ALARM equal, 2,194 channel bit errors and 0 residual, build 9 min
       53 s at 4.1 GB (outside CI)
     - ``make gate-sim GATE_UNITS="sx_csr sx_aln_rx sx_aln_tx sx_enc sx_ilv
       sx_syn"``
   * - transmit path and receive aligner against the model
     - 73 passed
     - ``test-xchk``
   * - receive core against the model (BER, bursts, bank, miscorrection,
       flush and restart, fill columns, reset, gaps)
     - every test passed
     - ``tb-rxc-*``
   * - receive core with the last offers of a half-iteration past the room
       limit of one bank FIFO and of one flip queue
     - 13 passed, 72 planted errors, 46 refused and counted, 0 residual
       bits
     - ``tb-rxc-limit``
   * - top, one superframe at full-rate valid with ten errors in rows 440
       to 447, (442,238) (444,242) (442,292) (442,360) (444,369) (446,391)
       (440,404) (440,405) (444,405) (441,480), at most three in any
       horizontal row, six of whose corrections share flip queue 21 in one
       cycle at DEC_ENGINES 8, full schedule
     - passed at DEC_ENGINES 8 and 4, ten horizontal corrections equal to
       the model, CNT_DROPPED 0, ALARM.DROP clear, 0 residual bits. The
       earlier admission rule refused one correction at DEC_ENGINES 8.
     - ``tb-top-rowburst8``, ``tb-top-rowburst4``
   * - top, the same superframe with the line stopped after its last word
       until t0 + SX_RX_DEADLINE − SX_RX_START_LAT − SX_HALF, so that L =
       SX_HALF (one half-iteration, no scan, not flushed)
     - passed at DEC_ENGINES 8 and 4, all ten corrected in the one
       half-iteration and the superframe left as sent. The earlier rule
       left the bit (446,391) wrong at DEC_ENGINES 8.
     - ``tb-top-rowburst8-half``, ``tb-top-rowburst4-half``
   * - top, five cuts of superframes at BER 1e-3 that the earlier queue
       sizes refused, each alone in one superframe at full-rate valid:
       eight corrections of one read step into bank 11 (a) and bank 15 (b)
       at DEC_ENGINES 4, 28 and 34 corrections into one flip queue within
       29 and 41 read steps (c, d) and 28 into bank FIFO 13 within 14
       steps (e) at DEC_ENGINES 8, each with the full schedule and with L =
       SX_HALF. The errors are in ``dv/tests/cases/refuse_*.txt``.
     - passed, all ten, CNT_DROPPED 0, ALARM.DROP clear, corrections and
       words equal to the model. On the earlier sizes each of the ten
       refused one correction, and each half run left one wrong bit.
     - ``tb-top-refuse-a`` to ``-e``, each with its ``-half`` twin
   * - expected refusals of the first half-iteration at BER 1e-3, 5e-4 and
       1e-4 from the exact row distributions, every DEC_ENGINES
       (outside CI)
     - at most 1.2e-12 per superframe at BER 1e-3, against 5e-11, the
       table of microarchitecture section 7, 3.8 minutes on 3 cores
     - ``sizing-itr-bound``
   * - first half-iterations drawn row by row from 20,000 decoded
       superframes, 2,000,000 at each DEC_ENGINES, and the computation
       beside their position tails (outside CI)
     - 0 refused at every DEC_ENGINES, about 80 minutes on 3 cores; tails
       as microarchitecture section 7 states
     - ``sizing-itr-tail``, ``sizing-itr-check``
   * - target 4 at ITERATIONS 4 and DEC_ENGINES 8: 1,002 superframes at BER
       1e-3 and full-rate valid in three seeds, each followed by a clean
       superframe, with the counters and ALARM read once per errored
       superframe (outside CI)
     - passed, 0 refused, 522,916 channel bit errors, 525,350 corrections
       equal to the model in every superframe, 0 residual bits, 16 min
       58 s on 3 cores with the build, beside other jobs. The earlier
       admission rule refused 7 corrections in 7 of the same superframes.
     - ``tb-top-target4-long``
   * - syndrome invariant at every half-iteration boundary, each admitted
       correction applied exactly once to data and both syndromes and a
       refused one to none, output valid equal to input valid delayed by D
       and D_enc, no flip outside the live words of its superframe
     - bound SVA, held in every receive-core and top-level test, each shown
       to fire on a planted fault (bound checkers datasheet)
     - ``tb-rxc-*``, ``tb-top-*``
   * - concurrent twins of the formal properties: correction FIFO order and
       exactly-once, admission rank, push limits, room and refusal
       count, time left at every admission decision, flip queue order,
       level, landing and report, macro words after stream writes and
       flips, syndrome read values, exact
       delay of every sx_dat_dly
     - bound SVA, held in ``test-itr``, ``test-dat``, ``test-ilvsyn``,
       ``test-enc`` (delay only), the fifteen receive-core tests and the
       top-level tests of ``make test`` (``tb-top-target4``, the two
       row-burst tests and six refusal cases at DEC_ENGINES 8), each shown
       to fire on a one-line planted fault
       (bound checkers datasheet, known issue 7 of the README)
     - ``test-itr``, ``test-dat``, ``test-ilvsyn``, ``test-enc``,
       ``tb-rxc-*``, ``tb-top-*``
   * - every ITERATIONS and DEC_ENGINES pair elaborates or is rejected as
       the budget says
     - 35 passed
     - ``make params``
   * - the three invariants of the iterated path by composed contracts
       (sequencer, correction FIFO, own and cross tasks of sx_itr at 32
       rows, valid and sof delay of sx_rxc and sx_aln_rx), and sx_itr_xq,
       sx_dat_fq with sx_dat_bank, sx_itr_adm, the sx_syn bypass and
       sx_dat_dly, unbounded at the sizes of the formal proofs datasheet,
       every cover reached
     - 23 of 23 passed, one task at a time at a load average of 9 to 12,
       in about 1,200 s of one core (the queue proofs at the DEC_ENGINES
       4 and 2 sizes among them); each planted fault of the iterated path
       fails its bmc task with a trace (earlier tree). ``make
       formal-long`` fails (section 8.1)
     - ``formal``, ``formal-long``
   * - sx_lif_afifo with two unrelated clocks in both orientations and with
       the lane resets, the deskew lockstep read and frame counts of
       sx_lif_dsk, the fill rule of sx_lif_rxm and the lane lock bound of
       sx_lif_lane, unbounded, covers reached
     - 15 of 15 passed in 310 s at a load average of about 30
     - ``formal-lif`` (in ``formal``)
   * - RTL coverage of the unit tests and a top-level subset, with the
       cover points of the test plan
     - 99.78 % of lines (891 of 893, the function bodies of
       ``rtl/include`` counted), 100 % of branches (564 of 564), 22 of 22
       cover points hit; line interface 100 % of lines (357 of 357),
       99.58 % of branches (237 of 238), 37 of 37 cover points
     - ``coverage``
   * - mutants of every unit (deliberate test bugs,
       ``dv/mutants/mutants.tsv``)
     - 38 rows, 30 live: 29 killed, m14 proved equivalent with eqy, none
       waived, 8 dropped because their lines are gone
     - ``mutants``

4 Late superframes, line stops and control edges
================================================

Late superframes, line stops and CTRL writes at their sampling edges are
checked by the tests below at ITERATIONS 4 and DEC_ENGINES 4, all in ``make
test`` apart from the parameter corners. The model takes the edge of every
sampled word, so it applies the late-superframe limits and the CTRL
capture edges of the interface specification. Each test compares every
line_tx and sys_rx word, every counter and, at the top, ALARM with the
model. The source of each test ends inside a superframe, which is
therefore flushed on receive and late on transmit and is counted as such.
The results are listed below.

.. list-table:: Late-superframe, line-stop and control-edge tests
   :header-rows: 1
   :widths: 50 30 20

   * - Check
     - Result
     - Make target
   * - receive core, line stopped for 3,000, 17,000 and 40,000 cycles
       after a superframe's last word at BER 1e-3
     - passed, the stopped superframe flushed, later words bit-exact
     - ``tb-rxc-linestop-3000``, ``-17000``, ``-40000``
   * - receive core, tE at t0 + SX_RX_FLUSH − 1 (decoded with nothing run,
       9 skipped) and at t0 + SX_RX_FLUSH (flushed), a stop inside a
       superframe (flushed), one half-iteration left with its scan, no
       final scan
     - passed, 17 skipped (9, 7 and 1) and 2 flushed as planned, UNCORR
       rows of the one-half schedule counted
     - ``tb-rxc-linestop-limits``
   * - top, the same line stops and limits created by pausing sys_tx, BER
       1e-3
     - passed, words, counters and ALARM equal the model (17 skipped, 3
       flushed)
     - ``tb-top-linestop-3000``, ``-17000``, ``-40000``, ``-limits``
   * - top, sys_tx paused 2,000 cycles after word 1,000, t2039 − t119 at
       SX_TX_LATE_SPAN and one above, a superframe within SF_MAX, a late
       superframe with FEC off, clean superframes after each
     - passed, 4 late superframes counted, all 768 FEC fields of the 3
       planned late ones zero, parity sent in the 5 others
     - ``tb-top-txlate``
   * - top, maximal gapping, RX_BYPASS and TX_FEC_EN written one edge
       before, at and after their capture edges (n+3 and n+1), 16 writes
       over 8 superframes at BER 1e-3
     - passed, words, counters and ALARM equal the model
     - ``tb-top-ctrledge``
   * - top BER 1e-3 loop test at (ITERATIONS, DEC_ENGINES) = (2,2), (2,8),
       (4,4), (6,6) and (6,8), and (6,2) rejected by the elaboration check
     - passed at all five, each with 0 refused corrections and 0 residual
       bits over 6 superframes at BER 1e-3, and (6,2) stopped by
       ``sx_itr_illegal_parameter_pair``
     - ``make tb-params`` (outside CI)

5 BER curve
===========

The BER curve below was printed from RTL runs of the whole loop (4
iterations, DEC_ENGINES 4) by ``make test-long`` (``tb-top-bercurve``). A
failed superframe is one left with a residual error.

==========  ===========  ==================  ===================  ===========
Input BER   Superframes  Channel bit errors  Residual bit errors  Failed
                                                                  superframes
==========  ===========  ==================  ===================  ===========
1e-4        20           1,032               0                    0
2e-4        20           2,074               0                    0
5e-4        20           5,193               0                    0
1e-3        20           10,407              0                    0
2e-3        20           20,839              0                    0
3e-3        20           31,561              0                    0
4e-3        22           45,865              4                    1
==========  ===========  ==================  ===================  ===========

6 Synthesis
===========

The figures of this section are those of release 1.0. The units changed
since then were synthesized and linked again, as section 6 of the physical
design document lists.

Synthesis was run unit by unit on the RTL of release 1.0 with the scripts
of ``make synth`` (``syn/synth.sh`` and ``syn/repair.sh`` per unit, then
``syn/sta_top.sh``): Yosys with read_slang, ABC mapping to the ASAP7 RVT
cells at the slow corner, platform macros as black boxes, OpenSTA at
1,875 ps on data pins. The first slack is the netlist as mapped. The second
follows a rough placement with OpenROAD repair_design, which buffers
high-fanout nets but counts no wire capacitance, so it is optimistic. The
repair figures of sx_itr, sx_dat and sx_aln_rx were taken on the same RTL
in an earlier run (sx_itr with the decoder before its split into two
leaves, which eqy proved equivalent). The results per unit are listed
below, all measured by ``make synth``.

=====================================  =======  ======  ======  ========  =============
Unit                                   Cells    Flops   Macros  Slack as  Slack after
                                                                mapped    repair_design
                                                                (ps)      (ps)
=====================================  =======  ======  ======  ========  =============
sx_bdc                                 50,713   1,601   0       +917      +942
sx_syn (MODE 0)                        48,143   7,428   64      +1,094    +1,121
sx_ilv (TX 0)                          32,719   6,104   64      +918      +1,042
sx_itr (with four sx_bdc)              363,912  25,629  0       +672      +845
sx_dat                                 433,453  21,389  99      +190      +656
sx_enc                                 88,372   15,066  162     +748      +576
sx_aln_rx                              10,671   983     4       +303      +639
sx_aln_tx                              453      278     0       +1,407    +1,407
sx_csr                                 3,293    435     0       +633      +633
sx_top, linked from the unit netlists  981,031  77,314  393     −815      not run
=====================================  =======  ======  ======  ========  =============

The 32-word RAMs of more than 512 bits sit in fakeregfile_32x46 macros,
224 of them in the syndrome and interleaver stores. Before that change the
design had 2.05 M cells as mapped (sx_syn 373,282, sx_ilv 353,318, sx_enc
571,662). The worst path that starts at a register file is the Horner
read-modify-write of sx_syn_lane, which arrives at 676 ps as mapped (218 ps
of it the macro clock to output). The high-fanout registers that failed as
mapped earlier (the write pointer of every cross-bank FIFO of sx_itr at
−1,013 ps, the flip-queue lane entries and the bank flip bit of sx_dat at
−1,054 ps, and the byte offset of sx_aln_rx at −272 ps) are now copied or
decoded one cycle ahead, as the microarchitecture document describes in
its sections 3, 7 and 8. sx_itr paid 51,412 cells for its copies.

7 Whole-design timing and layout
================================

The linked whole-design timing of release 1.0 and of this tree, the layout
of every unit and leaf, and the line interface synthesis, constraints,
layout and netlist checks are given once, in the physical design document
(sections 4 to 7), each figure with the make target that measured it.

8 Open items
============

The items below are known gaps of verification, not passing checks. The
README lists each in one line and points here.

8.1 Proofs
----------

``make formal-long`` fails. The sx_itr_xq proof at the full entry width of
41 bits passed its base case to depth 4, and its induction step reached
the limit of 1,200 s in both of two attempts on the earlier tree. It was
not run on the queue sizes of this tree. The sx_dat_fq proof at 15 lanes,
now with 20 entries, passed its base case and left its induction step
undecided when it was stopped at 2,400 s, where the earlier 15 entries
took about 1,155 s. The sx_itr_xq proof at 12 lanes passed in 101 s. The
cover task of sx_lif_dsk_frame needs more than 128 steps and was stopped
at step 21 of 140.

The three invariants of the iterated path are proved by composed contracts
(formal proofs datasheet, section 3.11), with these parts left to
simulation: the starting syndromes of the Horner accumulation and the rule
that it never writes the set being iterated, the decoder contributions and
the map (the decoders are free in every proof), the sx_syn lanes other
than lane 21, the sx_dat lane stage for all 32 queues and 96 macros and its
base pair, the read-out after the last half-iteration, the delay line at
DELAY 4,793 (proved at reduced sizes), the reset synchronizer and a second
reset. Each planted fault of the iterated path leaves its prove task
UNKNOWN and fails its bmc task with a trace, which adds assumptions to
reach the fault quickly. The bound-checker twins of the sequencer and FIFO
contracts have not been shown to fire on a fault, are not bound in the
sx_itr unit bench, and the sequencer twins read internal state by name.

The line interface proofs replace the marker search by a stand-in that
reports what the real search reports on a clean lane, assume descrambling
on and no FIFO overflow in the lane lock proof, do not constrain the
64-cycle watchdog limit, and assume frame starts at least 128 words apart
in the deskew frame proof, where the real spacing is 510.

8.2 Checkers and coverage
-------------------------

The syndrome-invariant checker, and the syndrome read twin when it seeds
its shadow, read the syndrome RAM by hierarchical name, so they rely on
sx_ram_2p placing a 32 by 32 array in one fakeregfile_32x46 and on the
memory name inside its simulation model. They do not check the starting
syndromes, which ``test-ilvsyn`` and the data scoreboards check.

Coverage counts line points in procedural code only, because Verilator
places none on continuous assignments, and it runs a subset of the
top-level tests (RTL coverage datasheet, section 2). In the line interface
the receive FIFO overflow branch is not reached, so RXQ_OVF has no test.

8.3 Tests
---------

The parameter corners run 6 superframes each at BER 1e-3, outside CI.
Targets 3 and 4 at 200 superframes are measured at ITERATIONS 4 only, and
target 4 at DEC_ENGINES 8 over 1,002 superframes outside CI. Below that,
target 4 rests on the computation of the first half-iteration and on
drawn first half-iterations in the sizing model, with the limits that
microarchitecture section 7 states, and each queue limit is reached in CI
only by directed cases.
``test-code`` runs the galois BCH decoder on 10 patterns per set. Every
other pattern is checked against directly built error patterns and a
separate Python version of the decoding rule. The model's counters are
compared with the design's at the end of each test only, because the
model adds them when a superframe is decided.

In CI each line interface test runs at Verilator seed 11. ``make
lif-seeds`` runs the 78 tests other than lif-model at each seed of
LIF_SEEDS (1 to 5 by default) on the benches already built, outside CI. On
this tree it passed 390 of 390 runs at seeds 1 to 5 in 1 min 38 s of wall
time with LIF_JOBS = 6 on 8 cores (588 s of CPU time). On the tree before
lif-cnt-clear it passed 385 of 385 runs at seeds 1 to 5 in 7 min 34 s on
2 cores (905 s of CPU time), and 462 of 462 at seeds 6 to 11 in 8 min 23 s
(1,004 s of CPU time). lif-cnt-clear alone passed at seeds 6 to 10 as
well. The counter update edge of the line
interface registers and the exact overflow count are not checked. The
clock-edge checker sx_lif_edge_chk cannot flag a change that falls exactly
on a clk edge.

In two-state simulation a reset synchronizer flop that starts at 0 never
falls when the reset input does, so the flops that it resets
asynchronously show their random values at the first clk edge. Driving
rst_n and the lane resets high at time zero and low at 100 ps does not
change this. The sx_top bench and both line interface benches therefore
bind a power-up module that holds every sx_rst_sync output high for the
first picosecond, and the line interface benches bind a second one for the
core-side reset of the transmit FIFO (line interface bench README, section
1). The reset checks of both tops hold from the first edge of a reset, as
the interface specification gives them. Before it, 305 of the 385 line
interface runs failed, each only at the first clk edge (6,037.5 ps), on the
checks of the first three rows below. The last two rows are the checks
that had started at the second edge, run from the first edge in the 74
runs of the sx_lif_top bench at seeds 1 to 5 and 11.

=============================================  ===================  ===============
Check at the first edge                        Bench                Seeds failing
=============================================  ===================  ===============
a_ready_low_in_reset                           sx_lif_top           1, 2, 4, 5
a_ready_low_in_reset                           sx_top loop          2, 3
a_reset_quiet, a_pre_active_quiet of sx_top    sx_top loop          2, 5
a_req_in_reset and tx_req in the core reset    sx_lif_top           4, 11
a_fill_in_reset, first tx_lane_clk edge        sx_lif_top           2, 11
=============================================  ===================  ===============

In the sx_top bench the module lets four checks start at the first edge
that had started at the second: a_outputs_low_in_reset and a_copies_equal
of sx_csr_chk, and a_apb_quiet_before_active and a_apb_ready_in_access of
sx_top_chk. ``tb-top-reset`` passed at Verilator seeds 1 to 20 with the
module. The same bench built without it failed at the first clk edge
(1 ns) at seeds 6, 8, 13, 15 and 17 to 20, as the table below gives. Each
of those runs also failed a check that had always started at the first
edge. The tree before this change was not run at these seeds. Seed 7 of CI
passes either way.

=========================================================  ================
Check failing at the first edge, bench without the module  Seeds
=========================================================  ================
a_copies_equal                                             6, 8, 13, 15,
                                                           17 to 20
a_reset_quiet, a_pre_active_quiet and the bench count of   6, 13, 15,
the outputs in reset                                       17 to 20
a_outputs_low_in_reset                                     8, 18 to 20
a_slverr_only_with_ready, a_apb_error_with_ready           8, 18, 20
=========================================================  ================

sx_rxc has no reset synchronizer, and its bench drops rst_n at 0.5 ns,
so the receive-core bench binds no module. ``tb-rxc-reset`` passed at
seeds 1 to 5.

The netlist benches of ``gate-sim`` and ``gate-lif-sim`` cannot bind the
module. In ``gate-sim`` a_apb_quiet_before_active and
a_apb_ready_in_access start at the second edge, because the flag
powerup_bound of the bench package stays low, and ``gate-lif-sim`` counts
tx_req from the second edge. ``gate-sim`` has not been run with this
change. The sx_csr unit bench binds no module either and runs from zero
initial state in ``test-csr``, where both checks of sx_csr_chk hold from
the first edge. Its own count of the outputs in reset starts at the second
edge of each reset. From random initial state, which CI does not use, that
bench fails at its first edge at seeds 1, 2, 4 and 5 on
a_outputs_low_in_reset and a_copies_equal, and at seed 1 also on
a_slverr_only_with_ready, which has always started at the first edge.

An exact FAS emulated in the payload of a lane during its search can delay
alignment by one marker period (12.01 frames measured by ``lif-fas-emul``,
against 12 for clean lanes), because a lane confirms one candidate at a
time. A FAS one word after a bad marker of a locked lane is taken as a
slip and costs two marker periods (13.02 frames), for which the
specification gives no bound.

8.4 Run time
------------

Each proof task has a wall-clock limit of 1,200 s (1,800 s for the sx_itr
tasks and 2,400 s for the sx_dat_fq tasks), each mutant build one of
2,400 s and each mutant run one of 900 s, because every step of ``make
ci`` shares the machine. A limit reached is still a failure, so ``make
ci`` can fail for load alone.
