# Sardonyx-FEC

Sardonyx-FEC is an OTU4 enhanced-FEC encoder and decoder with frame
alignment for 111.81 Gb/s lines. It carries an interleaved double-BCH(1020,988)
code over GF(2^10), decodes it with hard-decision horizontal and slope
half-iterations, and delays every word by a constant number of cycles on both
paths. Both streams are 256 bits wide on one clock of 533.3 MHz, and the
registers sit on APB. The RTL is Verilog-2005 for ASAP7.

A second top, the four-lane line interface sx_lif_top, connects four SerDes
lanes to the line ports of sx_top or to any OTU4 framer, and is described in
its own section below.

## Block diagram

```
 sys_tx ──► sx_aln_tx ──► sx_enc ─────────────────────────────────────────────► line_tx
            FAS, MFAS     ├ sx_ilv (tx) ─► sx_syn (remainders, two sets)
                          └ q solver ─► parity pages ─► FEC mux ◄─ delay buffer

 line_rx ─► sx_aln_rx ──► sx_ilv (rx) ─► sx_syn ◄──► sx_itr ◄──► sx_bdc × DEC_ENGINES
            FAS search,      │           (syndromes,    │
            realignment      │            two sets)     │ bit flips
                             └──────────► sx_dat ◄──────┘ ──────────────────────► sys_rx
 APB ◄──► sx_csr (control, status, alarms, counters)
```

## Features

* Proprietary interleaved double-BCH(1020,988) code: horizontal generator
  m1·m3·m5·(x^2+x+1), slope generator m1*·m3*·m5*·(x^2+1), diagonal slope map,
  extra parity solved so that both codes close over the superframe.
* Encoder with two remainder sets, a constant XOR-network solver over a
  rotating sub-block register (519 cycles a superframe), parity pages with
  ready flags, and zero fill of the FEC fields when FEC is off or the
  superframe is late.
* Decoder with a fixed schedule of 2·ITERATIONS half-iterations and a final
  scan, DEC_ENGINES closed-form t=3 engines, pipelined admission into
  per-bank correction FIFOs, cross-syndrome read-modify-write with bypass, and
  a 6,144-word data buffer in 96 single-port macros with per-macro flip
  queues.
* Latency fixed to the cycle: D = 4,800 on receive, D_enc = 3,328 on
  transmit, for every valid pattern, error load, alignment state and register
  write.
* FAS search at all 32 byte offsets, OOF, LOF and MFAS lock with a flywheel,
  slip detection and deterministic superframe flush.
* Late superframes handled at fixed port limits: a receive superframe whose
  decision misses its read-out deadline is flushed, a schedule that starts
  late runs only the half-iterations that fit, and a transmit superframe
  whose parity is not ready in time leaves with zero FEC fields and is
  counted.
* APB registers with control captured per superframe, sticky alarms and
  saturating counters. The C register header is `sw/sx_regs.h`.

The ports, timing, registers and every rule a user sees are in the
interface specification. The code is defined in the code definition and the
unit contracts in the microarchitecture document, all in `doc/`.

## Parameters

ITERATIONS (2 to 6, default 4) and DEC_ENGINES (2 to 8, default 4) are the top
parameters. A pair elaborates only when its schedule fits the budget of 1,880
cycles. The legal pairs, measured by `make params`, are listed below.

| ITERATIONS | legal DEC_ENGINES |
|---|---|
| 2 | 2 to 8 |
| 3 | 3 to 8 |
| 4 | 4 to 8 |
| 5 | 5 to 8 |
| 6 | 6 to 8 |

## Measured results

Every figure below names the make target that measured it. The simulation
figures were taken on the RTL of this tree, and tests use fixed named
seeds.

| target | requirement | measured | make target |
|---|---|---|---|
| 1 | every word exactly at D and D_enc, output valid = input valid delayed | met in every top-level test: every sys_rx word at D = 4,800 and every line_tx word at D_enc = 3,328, equal to the model, across clean and BER 1e-3 traffic, alignment with slips and FAS emulation, and CTRL toggled every superframe | `tb-top-*` (in `make test`), `tb-top-target3` |
| 2 | back-to-back superframes at line rate and at 100 % valid, never a stall | met: 5 back-to-back superframes at 100 % valid, words bit-exact | `tb-top-gaps-full`, `tb-rxc-gaps-full` |
| 3 | 200 superframes at BER 1e-3, 4 iterations, no residual error | met: 202 superframes, 106,250 channel bit errors, 0 residual bits | `make test-long` (`tb-top-target3`) |
| 4 | no dropped correction at or below 1e-3 | met: 0 refused corrections at DEC_ENGINES 4 (202 superframes) and 8 (6 superframes) | `tb-top-target3`, `tb-top-target4` |

Synthesis, timing and layout are summarized below. Their tables, the
BER curve from 1e-4 to 4e-3 and every other check are in the verification
and sign-off document.

* Synthesis: every unit meets 1,875 ps as mapped at the slow corner, sx_dat
  at +429.5 ps and sx_itr at +672.2 ps (`make synth`).
* Timing: the linked whole design has no negative setup slack on data
  pins, +207.1 ps as mapped with the sx_dat netlist of this tree, and
  +575.9 ps on the netlists after repair_design with the sx_dat netlist of
  its previous change (`make synth`, `syn/sta_top.sh` and
  `syn/sta_top.sh --repaired`).
* Layout: sx_aln_tx, sx_csr, sx_aln_rx and twelve leaves passed with every
  net routed, no DRC violation and no negative slack at WC and BC (two of
  them on older RTL), and sx_bdc, most of sx_enc and sx_ilv whole have no
  layout (`make pnr`, known issue 3).

## Line interface

sx_lif_top is a four-lane line interface, a second top that can be used
alone in front of any OTU4 framer or wired to the line ports of sx_top.
On receive it finds the lane marker of each lane at any bit offset, learns
the logical lane order, removes up to 180 ns of skew, recombines and
descrambles the OTU4 stream into frame-aligned 256-bit words, and keeps the
output at the nominal word rate with fill words while alignment is lost.
On transmit it locks to the frames of an OTU word stream, scrambles it and
deals 16-byte blocks to four lanes on one lane clock, which paces the
source through the request strobe tx_req. Its specification is
`doc/lif_interface.rst` and its register header `sw/sx_lif_regs.h`.

```
 rx_lane_clk[i] │ clk
 lane i ──► sx_lif_rxq ─┼─► sx_lif_lane ×4 ─► sx_lif_dsk ─► sx_lif_rxm ─► rx_data, rx_valid, rx_sof
 (×4)      async FIFO   │   bit align,        deskew in     lane reorder, recombine,
                        │   marker lock       4 reg. files  descramble, fill
 tx_lane_clk            │
 lanes 0-3 ◄────────────┼── sx_lif_tx ◄── tx_data, tx_valid   (tx_req paces the source)
                        │   frame lock, scramble, deal, async FIFO
 APB ◄──► sx_lif_csr (control, status, skew, alarms, counters)
```

* Six clock domains: the core clock (1,875 ps), four receive lane clocks
  and one transmit lane clock (2,289 ps), crossed only by gray-coded FIFO
  pointers and synchronized levels.
* Marker lock with a 3-bit FAS tolerance at the locked offset, loss after
  five bad markers, a slip found at the slipped lane's next marker, a
  per-lane activity watchdog, and the MFAS mask that follows the
  descramble enable.
* Deskew of 128 lane words per lane in fakeregfile_128x64 macros, start
  frame chosen ahead of every lane, lockstep read, frame-count check at
  every frame start.
* Five frames of fill at the nominal rate after any loss of alignment, so
  that sx_top flushes the superframe in progress and never decodes frames
  from both sides of the loss.

The four targets of the line interface and their figures, measured on
the RTL of this tree, are listed below. Frames are 510 lane words
(1.168 µs).

| target | requirement | measured | make target |
|---|---|---|---|
| 1 | any lane order, bit offset, skew up to 180 ns and lane clocks within ±100 ppm recombined bit-exact, nothing lost or duplicated once aligned | met: all 24 lane orders, skew 0 and 79 lane words on each lane, ±100 ppm with jitter, every aligned word equal to the model | `test-lif` (`lif-perm-*`, `lif-skew-*`) |
| 2 | alignment within 12 frames from clean lanes and after a slip or lane reset, slip found at the next marker, no mixed superframe decoded after a loss | met: 8.03 to 9.17 frames from reset, 5.03 after a slip or lane reset, each slip found at the next marker, a loss in each frame of a superframe flushed with none mixed decoded | `lif-li2-slip-*`, `lif-rst-lane-*`, `lif-li3` |
| 3 | sx_top loop through the four-lane channel at BER 1e-3, 20 superframes, no residual error | met: 20 superframes, 10,460 channel bit errors, 0 residual bits | `lif-loop` |
| 4 | 1,875 ps core and 2,289 ps lane clocks on ASAP7, laid out whole | synthesis met (+558 ps core, +1,557 ps lanes as mapped), not laid out (known issue 18) | `make synth-lif` |

* Receive latency from the latest lane: 12.8 to 17.5 cycles against the
  bound of 48 (every `test-lif` test).
* Proofs: the asynchronous FIFO with two unrelated clocks and the deskew
  lockstep read, 7 of 7 proved unbounded in 17 s (`make formal-lif`, part
  of `make formal`).

Every design review finding of the line interface (LI1 to LI5) has its
test, listed in the design review. The benches, model and channel are
described in `dv/lif/README.rst`.

## Build and test

The test command is `make ci`, which `.ci/run` calls after installing the
Python packages it needs (numpy and galois) and checking the tools. It runs
`lint` (Verilator -Wall and slang on `rtl/sx_top.f`), `elab` (Yosys
structural checks) and `test` (every unit and top-level test), then
`formal` (SymbiYosys proofs), `coverage` (line, branch and cover-point
coverage) and `mutants` (the mutant table). The line interface joins
`lint`, `elab`, `test` and `formal` with `lint-lif`, `elab-lif`, `test-lif`
and the proofs of `formal-lif`. All six steps start at once
and share one jobserver of one job per core, at most one per 2 GB of
memory, which `.ci/run` passes to make as `-j` and `SX_JOBS`. From a clean
clone with an empty HOME, `.ci/run` on this tree took 26 minutes 30
seconds on 8 cores of an otherwise idle machine, with 58 line interface
tests, 21 proofs, coverage of 99.78 % of lines and 100 % of branches, and
28 live mutant rows (27 killed, m14 equivalent). It has not been measured
on 2 cores. The step times are in the verification and sign-off
document, section 2. The tools are Verilator 5.052 with verilator_coverage, Yosys
with read_slang, SymbiYosys with bitwuzla and abc, eqy, slang, Icarus
Verilog, gcc and Python 3.

Targets outside CI are `make test-long` (target 3 and the BER curve),
`make tb-params` (the top-level BER 1e-3 loop test at the parameter
corners, each with its own build, and the illegal pair rejected), `make
synth` (ASAP7 synthesis and timing of every unit and the linked whole
design), `make pnr` (unit layout with OpenROAD-flow-scripts, `PNR_UNITS`
picks units), `make formal-long` (the proofs at shipped sizes), `make
params` (parameter sweep), `make tables` (regenerate the constant tables)
and `make gate` (gate-level simulation of the linked netlist). `make gate`
synthesizes every unit whose sources changed, links the unit netlists
under a structural sx_top (`gate-netlist`), runs the Icarus testbench from
X on it (`gate-xprop`) and the top-level loop test against the model in
Verilator (`gate-sim`). `GATE_UNITS` keeps the units not listed as RTL,
and `gate-xprop-groups` runs the Icarus check on groups of units that fit
in memory. `make synth-lif` synthesizes and times sx_lif_top with all six
clocks.

## Repository layout

| folder | content |
|---|---|
| `rtl/` | RTL, `sx_top.f` file list, `include/` constants and shared functions, `tables/` generated tables |
| `dv/model/` | C reference model over DPI-C |
| `dv/tb/` | top-level and receive-core testbenches |
| `dv/lif/` | line interface model, four-lane channel, benches and their make fragment |
| `dv/units/` | unit testbenches |
| `dv/checkers/` | bound SystemVerilog checkers, `lif/` those of the line interface |
| `dv/ram_models/` | behavioural models of the ASAP7 platform macros |
| `dv/tests/cases/` | test inputs written by the project |
| `dv/mutants/` | mutant table (deliberate test bugs) |
| `dv/coverage/` | coverage exclusions and datasheet |
| `dv/gate/` | gate-level testbench, netlist shell and datasheet |
| `formal/` | SymbiYosys proof harnesses and their datasheet |
| `doc/` | specification, design review, physical design, verification and sign-off |
| `syn/` | synthesis, timing and elaboration scripts, `pnr/` layout config and SDC |
| `scripts/` | table generator, code check, parameter sweep, mutant, coverage and formal scripts |
| `sw/` | register headers of both tops |

## Release

The last release is 1.0, tagged `v1.0`. This tree adds the line interface
and the sign-off work listed under "Since 1.0", and is not a release: the
layouts, the gate-level runs with the sx_itr and sx_dat netlists and the
line interface's coverage, mutants and layout are still open. `make ci`
(lint, elab, test, formal, coverage and mutants, for both tops) passes.
Every gap is listed below with its best figure.

## Changelog

### Since 1.0

* The four-lane line interface sx_lif_top: specification, RTL of every
  unit, reference model and four-lane channel, standalone and sx_top loop
  tests, bound checkers, two proofs, six-clock synthesis, all in CI but
  synthesis.
* APB transfers of sx_top complete after one wait state, with pready low
  in the first cycle of the access phase, because the decode of sx_csr is
  registered. sx_csr drives its control outputs from one register copy per
  receiving unit, and sx_dat decodes its write-buffer requests a cycle
  ahead. The linked whole design now has no negative setup slack.
* Admission of sx_itr is tested at every limit by its own bench, and the
  syndrome-bypass twin is seeded from the accumulation result.
* A proof of sx_itr at 32 rows with the decoders cut: every write-back
  holds each admitted own contribution exactly once.
* Layout constraints time rst_n as a port with recovery and removal
  checks, and sx_ilv is set up to be laid out whole.
* CI shares one jobserver across all steps, sized from the cores and
  memory present, and runs each mutant against a narrower test.
* The README keeps the summary, and the detailed tables moved to the
  verification and sign-off document.

### 1.0

* Encode, align and decode end to end at line rate, with D = 4,800 and
  D_enc = 3,328 for every valid pattern, error load, alignment state and
  register write.
* Late superframes on both paths handled at fixed port limits and counted
  (CNT_SKIPPED, CNT_TX_LATE, ALARM).
* The 32-word RAMs of the interleaver and syndrome stores are placed in
  224 fakeregfile_32x46 macros, which took the synthesized design from
  2.05 M to 0.98 M cells.
* sx_bdc is split into its locator and position leaves, proved equivalent
  to the single module with eqy.
* High-fanout registers of sx_itr, sx_dat and sx_aln_rx are copied or
  decoded one cycle ahead, so that every unit meets 1,875 ps as mapped.
* Concurrent SVA twins of the formal properties run in the unit,
  receive-core and top-level tests.
* `make gate` links the unit netlists under a structural sx_top and runs
  the Icarus check from X and the loop test against the model on it.

## Known issues

The items below are open. Each is a known gap, not a passing check.

1. The APB decode and the control outputs of sx_csr are now registered
   (one wait state), which closed the two paths of the linked design that
   failed before (−815 ps from penable, −437 ps into sx_aln_rx). The
   repaired linked run used the sx_dat netlist of the previous sx_dat
   change, because the repair of the final one had not finished. Unit
   timing assumes ideal drivers at the input ports, and no run buffers the
   nets between units or counts wire capacitance. The copies of the FIFO
   write pointer cost sx_itr about 51,000 cells, because every entry
   decodes its own copy.
2. The flat synthesis of sx_top was tried once under a 9 GiB cap and
   stopped by hand after 41 minutes at 4.0 GB, in the expression
   optimization after fine technology mapping and before ABC, because the
   shared machine had run out of memory. The whole design is timed by
   linking the unit netlists.
3. Layout has passed for sx_aln_tx, sx_csr and sx_aln_rx whole and for
   twelve leaves (physical design document, section 4). sx_dat_bank was
   repeated on the RTL of this tree and passed with the reset timed as a
   port (+791.8 / +40.4 ps WC, +1,128.3 / +18.1 ps BC). sx_aln_rx and
   sx_itr_xq still have only rows on older RTL: a repeat of sx_itr_xq was
   stopped three times for memory on the shared machine. sx_ilv whole,
   with the flow's hold-buffer limit raised for it, met hold after the
   clock tree with 6,842 buffers and +883 ps WC setup, then stopped in
   global routing at 30 % utilization on congestion at the register file
   read pins (139 overflowing edges). Its second attempt at 20 % had not
   finished when this tree was written. sx_enc_par was stopped for memory
   in detailed routing (+561 ps WC setup and −4.1 ps hold after global
   routing). sx_enc_buf, sx_enc_solve, sx_bdc_loc and sx_bdc_pos were not
   run on this tree, and neither leaf of sx_bdc has a layout (earlier:
   sx_bdc_loc killed for memory once and stopped for time once, sx_bdc_pos
   stopped for time, +738 ps and +524 ps WC setup after global routing).
   sx_itr_adm keeps +2.5 ps of hold slack at WC and sx_syn_lane +3.9 ps at
   BC.
4. Every layout row but sx_dat_bank was measured with the former false
   path from rst_n, so without the recovery and removal checks that the
   constraints now apply. sx_aln_rx keeps only +1.4 ps of hold slack at BC.
   A unit layout assumes a fifth of the period at each port, and the sum
   across a boundary is checked only by the linked timing run.
5. The gate-level loop test against the model (`gate-sim`) has not run
   with the sx_itr or the sx_dat netlist. It passed with every other unit
   as a netlist (183,666 cells) on the previous release. The build with
   the sx_itr netlist was killed for memory after 34 minutes at 5.3 GB on
   the shared machine, and the one with the sx_dat netlist was not
   started. The sx_itr and sx_dat netlists have therefore been checked
   from X only. The bound checkers other than sx_top_chk cannot bind to a
   netlist and are left out of the gate-level build (gate-level simulation
   datasheet, section 4).
6. The formal proofs cover the correction FIFO, the flip queue with its
   bank, admission, the syndrome bypass of one sx_syn lane at 32 rows, the
   delay line, and sx_itr at 32 rows with its decoders cut, whose own task
   (each write-back holds every admitted own contribution exactly once,
   flips equal to the admitted lanes) is proved. The three invariants of
   the iterated path (syndromes at each boundary, exactly-once corrections
   to data and both syndromes, valid delay of the whole receive path) are
   not proved across sx_syn, sx_itr and sx_dat together. The cross task of
   the sx_itr harness (a tracked correction's cross update exactly once,
   inside its half-iteration) was undecided after 1,800 s at k = 2 and 3,
   so `make formal-long`, which holds it, fails. The planted dropped cross
   update and one-cycle valid slip have no proof to fail, and the doubled
   flip leaves the own task undecided (UNKNOWN) rather than failed.
   The invariants are checked as SVA in simulation. The flip proof assumes the address
   plan that keeps the stream off a macro taking a flip, and the queue and
   admission proofs are composed by shared assumptions, not in one harness.
7. The two slack checks of admission can never refuse inside sx_itr: every
   offer comes at least 45 cycles before the end of its half-iteration,
   while the room checks admit places that need only 21 and 34 cycles
   (microarchitecture, section 7.2, and the assertion a_slack_free). The
   planted faults that remove either slack are therefore killed only by
   the admission bench of `test-itr`, which drives the time left directly,
   and the slack logic is unused in the shipped decoder. The planted faults
   of the older twins each change one line that drives or connects a port
   of the checked unit, not its internal logic.
8. The syndrome-invariant checker, and now the syndrome read twin
   a_syn_read_value when it seeds its shadow, read the syndrome RAM by
   hierarchical name, so it relies on sx_ram_2p placing a 32 by 32 array in one
   fakeregfile_32x46 and on the memory name inside its simulation model. It
   does not check the starting syndromes, which `test-ilvsyn` and the data
   scoreboards check.
9. Coverage counts line points in procedural code only, because Verilator
   places none on continuous assignments, and it runs a subset of the
   top-level tests (RTL coverage datasheet, section 2).
10. The mutant table has 28 live rows, not 30: m29 and m30 were dropped
    when the sx_csr APB decode was rewritten, and no rows have been drawn
    to replace them yet. m14 is proved equivalent by eqy at DEC_ENGINES 4
    only. m12 was dropped
    when its line was rewritten. Two ready syndrome sets on one edge cannot
    occur, which is now an assertion (a_one_set_ready), so the set pick for
    that case has no test.
11. The parameter corners run 6 superframes each at BER 1e-3, outside CI.
    Targets 3 and 4 at 200 superframes are measured at ITERATIONS 4 only.
12. `test-code` runs the galois BCH decoder on 10 patterns per set. Every
    other pattern is checked against directly built error patterns and a
    separate Python version of the decoding rule.
13. The model's counters are compared with the design's at the end of each
    test only, because the model adds them when a superframe is decided.
14. The `(* keep *)` attributes that hold register copies apart in sx_syn,
    sx_ilv, sx_itr, sx_dat and sx_aln_rx are Yosys-specific. In sx_dat and
    sx_aln_rx the copies are one replicated vector in one always block,
    which held apart in sx_aln_rx by a named run and in sx_dat only by its
    slack. The same form merged in an sx_itr trial.
15. The register files are characterized with 50 ps of hold at BC, and the
    224 that hold the syndrome and interleaver RAMs have about 9,900 driven
    input pins. In sx_ilv_store this hold could not be repaired within the
    flow's buffer limit (item 3). Their Liberty does not state the read of
    a word written at the same edge, which the models and the wrapper test
    take as the old word.
16. `.ci/run` took 26 minutes 30 seconds on 8 idle cores, above the aim of
    25 minutes, and its time on 2 cores (`taskset -c 0,1`, under 100
    minutes aimed) has not been measured. The runs of `make ci` on the
    shared machine did not complete at load averages of 27 to 53
    (verification and sign-off document, section 2.3).
17. Each proof task has a wall-clock limit of 1,200 s, each mutant build
    one of 2,400 s and each mutant run one of 900 s. The earlier limits
    (300 s, 900 s and 300 s) were passed on the loaded machine by sx_dat_fq
    prove (301 to 305 s), sx_itr_adm prove and the builds of m17, m18 and
    m33, because every step of `make ci` now shares the machine. A limit
    reached is still a failure, so `make ci` can fail for load alone.
18. sx_lif_top is 65,265 cells as mapped, above the 40,000 cells of a whole
    layout, because its five asynchronous FIFOs are flops (33,586 cells).
    It has no layout, its netlist has not run a test or the check from X,
    and its constraint file has not been tried in the layout flow.
19. The line interface has no coverage figure, no cover points and no
    mutant rows yet, and its proofs do not cover the loss-of-alignment fill
    rule or the lane lock bound. Each test runs one seed. The counter
    update edge of its registers and the exact overflow count are not
    checked.
20. A FAS emulated in the payload of a lane can delay its alignment by one
    marker period (12.01 frames measured, against 12 for clean lanes),
    because a lane confirms one candidate at a time, and an emulated FAS
    one word before a locked lane's marker is taken as a slip.
21. The transmit FIFO starts at eight entries as seen by the lane side, so
    it holds nine or ten when reading starts, and a source may wander by
    four words peak to peak. The reset of a lane domain asserts
    asynchronously into logic whose outputs feed units still running on
    clk, so a sample at that edge may be metastable. The loss of alignment
    it causes is the same either way.
