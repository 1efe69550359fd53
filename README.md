# Sardonyx-FEC

Sardonyx-FEC is an OTU4 enhanced-FEC encoder and decoder with frame
alignment for 111.81 Gb/s lines. It carries an interleaved double-BCH(1020,988)
code over GF(2^10), decodes it with hard-decision horizontal and slope
half-iterations, and delays every word by a constant number of cycles on both
paths. Both streams are 256 bits wide on one clock of 533.3 MHz, and the
registers sit on APB. The RTL is Verilog-2005 for ASAP7.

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

The ports, timing, registers and every rule a user sees are in
`doc/interface.rst`. The code is defined in `doc/code.rst` and the unit
contracts in `doc/microarchitecture.rst`.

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

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, `sx_top.f` file list, `include/` constants and shared functions, `tables/` generated tables |
| `dv/model/` | C reference model over DPI-C |
| `dv/tb/` | top-level and receive-core testbenches |
| `dv/units/` | unit testbenches |
| `dv/checkers/` | bound SystemVerilog checkers |
| `dv/ram_models/` | behavioural models of the ASAP7 platform macros |
| `dv/tests/cases/` | test inputs written by the project |
| `dv/mutants/` | mutant table (deliberate test bugs) |
| `dv/coverage/` | coverage exclusions and datasheet |
| `dv/gate/` | gate-level testbench, netlist shell and datasheet |
| `formal/` | SymbiYosys proof harnesses and their datasheet |
| `doc/` | specification, design review and physical design |
| `syn/` | synthesis, timing and elaboration scripts, `pnr/` layout config and SDC |
| `scripts/` | table generator, code check, parameter sweep, mutant, coverage and formal scripts |
| `sw/` | register header |

## Build and test

The test command is `make ci`, which `.ci/run` calls after installing the
Python packages it needs (numpy and galois) and checking the tools. It runs
`lint` (Verilator -Wall and slang on `rtl/sx_top.f`), `elab` (Yosys
structural checks) and `test` (every unit and top-level test), then
`formal` (SymbiYosys proofs, `formal/README.rst`), `coverage` (line, branch
and cover-point coverage, `dv/coverage/README.rst`) and `mutants`
(`dv/mutants/README.rst`). From a clean clone with an empty HOME, `.ci/run`
took 37 minutes on 8 cores for this tree on an otherwise idle machine, and
44 minutes with two layouts and a synthesis beside it. The tools are Verilator 5.052 with
verilator_coverage, Yosys with read_slang, SymbiYosys with bitwuzla and
abc, eqy, slang, Icarus Verilog, gcc and Python 3.

Targets outside CI are `make test-long` (target 3 and the BER curve),
`make tb-params` (the top-level BER 1e-3 loop test at the parameter corners,
each with its own build, and the illegal pair rejected), `make synth`
(ASAP7 synthesis and timing of every unit and the linked whole design),
`make pnr` (unit layout with OpenROAD-flow-scripts, `PNR_UNITS` picks
units, `doc/physical.rst`), `make formal-long` (the proofs at shipped
sizes), `make params` (parameter sweep), `make tables` (regenerate the
constant tables) and `make gate` (gate-level simulation of the linked
netlist, `dv/gate/README.rst`). `make gate` synthesizes every unit whose
sources changed, one at a time, links the unit netlists under a structural
sx_top (`gate-netlist`), runs the Icarus testbench from X on it
(`gate-xprop`) and the top-level loop test against the model in Verilator
(`gate-sim`). `GATE_UNITS` keeps the units not listed as RTL, and
`gate-xprop-groups` runs the Icarus check on groups of units that fit in
memory.

## Measured results

Every figure below names the make target that measured it. The simulation
figures were taken on the RTL of this tree. Tests use fixed named seeds.

| target | requirement | measured | make target |
|---|---|---|---|
| 1 | every word exactly at D and D_enc, output valid = input valid delayed | met in every top-level test: every sys_rx word at D = 4,800 and every line_tx word at D_enc = 3,328, equal to the model, across clean and BER 1e-3 traffic, alignment with slips and FAS emulation, and CTRL toggled every superframe | `tb-top-*` (in `make test`), `tb-top-target3` |
| 2 | back-to-back superframes at line rate and at 100 % valid, never a stall | met: 5 back-to-back superframes at 100 % valid, words bit-exact | `tb-top-gaps-full`, `tb-rxc-gaps-full` |
| 3 | 200 superframes at BER 1e-3, 4 iterations, no residual error | met: 202 superframes, 106,250 channel bit errors, 0 residual bits | `make test-long` (`tb-top-target3`) |
| 4 | no dropped correction at or below 1e-3 | met: 0 refused corrections at DEC_ENGINES 4 (202 superframes) and 8 (6 superframes) | `tb-top-target3`, `tb-top-target4` |

The BER curve below was printed from RTL runs of the whole loop (4
iterations, DEC_ENGINES 4) by `make test-long` (`tb-top-bercurve`). A
failed superframe is one left with a residual error.

| input BER | superframes | channel bit errors | residual bit errors | failed superframes |
|---|---|---|---|---|
| 1e-4 | 20 | 1,032 | 0 | 0 |
| 2e-4 | 20 | 2,074 | 0 | 0 |
| 5e-4 | 20 | 5,193 | 0 | 0 |
| 1e-3 | 20 | 10,407 | 0 | 0 |
| 2e-3 | 20 | 20,839 | 0 | 0 |
| 3e-3 | 20 | 31,561 | 0 | 0 |
| 4e-3 | 22 | 45,865 | 4 | 1 |

Other checks, all in `make test` unless stated otherwise, are listed here.

| check | result | make target |
|---|---|---|
| generators and single-word decoding against the galois package, encoded superframes close | 24 passed | `test-code` |
| constant tables equal to the generator's output, A invertible, B block-circulant | passed | `test-tables` |
| sx_bdc against the model (every single error, doubles, triples, 4+ errors, shortened roots, residue mismatch) | 20,096 passed | `test-bdc` |
| sx_bdc against independent galois vectors | 6,982 passed | `test-bdc-smoke` |
| sx_ilv and sx_syn against an independent Python computation | 9 runs passed | `test-ilvsyn` |
| sx_itr against an independent Python schedule, queue overflow, same-bank bursts, read-out deadlines and late starts | 206 passed | `test-itr` |
| sx_dat delay, gap restart, flip landing, and the RAM wrappers (including both sides of the flop limits of sx_ram_2p) | 23 passed | `test-dat` |
| sx_enc codeword closure and FEC fields against an independent Python encoder | 9 passed | `test-enc` |
| sx_enc late superframes (the 2,000-cycle pause, spans of SX_TX_LATE_SPAN and one above, FEC off) | 1 run, 12 superframes, 4 late, passed | `test-enc-late` |
| aligners and registers | 46 and 13 passed | `test-aln`, `test-csr` |
| aligner and register block leave reset with every output known (Icarus, from X) | passed | `test-xprop` |
| the whole sx_top netlist of this tree (980,630 cells and 393 macros, linked from the unit netlists) leaves reset with every control output known and answers the first APB read and write after reset as specified, Icarus from X with the platform cell models | passed, 45 checks over 46 edges, compile 3 min 52 s at 10.4 GB, run 1 min 24 s (outside CI) | `make gate-xprop` |
| top-level loop test with the glue, sx_csr, sx_aln_rx, sx_aln_tx, sx_enc, sx_ilv and sx_syn netlists of this tree (183,666 cells), sx_itr and sx_dat RTL, 4 superframes at BER 1e-3 | passed, 13,258 words each way equal to the model, every counter and ALARM equal, 2,194 channel bit errors and 0 residual, build 9 min 53 s at 4.1 GB (outside CI) | `make gate-sim GATE_UNITS="sx_csr sx_aln_rx sx_aln_tx sx_enc sx_ilv sx_syn"` |
| transmit path and receive aligner against the model | 73 passed | `test-xchk` |
| receive core against the model (BER, bursts, bank, miscorrection, flush and restart, fill columns, reset, gaps) | every test passed | `tb-rxc-*` |
| syndrome invariant at every half-iteration boundary, each admitted correction applied exactly once to data and both syndromes and a refused one to none, output valid equal to input valid delayed by D and D_enc, no flip outside the live words of its superframe | bound SVA, held in every receive-core and top-level test, each shown to fire on a planted fault (`dv/checkers/README.rst`) | `tb-rxc-*`, `tb-top-*` |
| concurrent twins of the formal properties: correction FIFO order and exactly-once, admission rank, push limits, room, deadline and refusal count, flip queue order, level, landing and report, macro words after stream writes and flips, syndrome read values, exact delay of every sx_dat_dly | bound SVA, held in `test-itr`, `test-dat`, `test-ilvsyn`, `test-enc` (delay only), the fifteen receive-core tests and the eighteen top-level tests of `make test` (`tb-top-target4` at DEC_ENGINES 8), each shown to fire on a one-line planted fault (`dv/checkers/README.rst`, known issue 7) | `test-itr`, `test-dat`, `test-ilvsyn`, `test-enc`, `tb-rxc-*`, `tb-top-*` |
| every ITERATIONS and DEC_ENGINES pair elaborates or is rejected as the budget says | 35 passed | `make params` |
| sx_itr_xq, sx_dat_fq with sx_dat_bank, sx_itr_adm, sx_syn bypass and sx_dat_dly proved unbounded at the sizes listed in `formal/README.rst`, every cover reached | 13 of 13 passed | `formal` |
| RTL coverage of the unit tests and a top-level subset, with the cover points of the test plan | 99.77 % of lines (869 of 871, the function bodies of `rtl/include` counted), 100 % of branches (552 of 552), 22 of 22 cover points hit | `coverage` |
| mutants of every unit (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 live rows: 29 killed, m14 proved equivalent with eqy, none waived, 6 dropped because their lines are gone | `mutants` |

Late superframes, line stops and CTRL writes at their sampling edges are
checked by the tests below at ITERATIONS 4 and DEC_ENGINES 4, all in `make
test` apart from the parameter corners. The model takes the edge of every
sampled word, so it applies the late-superframe limits and the CTRL
capture edges of the interface specification. Each test compares every
line_tx and sys_rx word, every counter and, at the top, ALARM with the
model. The source of each test ends inside a superframe, which is
therefore flushed on receive and late on transmit and is counted as such.

| check | result | make target |
|---|---|---|
| receive core, line stopped for 3,000, 17,000 and 40,000 cycles after a superframe's last word at BER 1e-3 | passed, the stopped superframe flushed, later words bit-exact | `tb-rxc-linestop-3000`, `-17000`, `-40000` |
| receive core, tE at t0 + SX_RX_FLUSH − 1 (decoded with nothing run, 9 skipped) and at t0 + SX_RX_FLUSH (flushed), a stop inside a superframe (flushed), one half-iteration left with its scan, no final scan | passed, 17 skipped (9, 7 and 1) and 2 flushed as planned, UNCORR rows of the one-half schedule counted | `tb-rxc-linestop-limits` |
| top, the same line stops and limits created by pausing sys_tx, BER 1e-3 | passed, words, counters and ALARM equal the model (17 skipped, 3 flushed) | `tb-top-linestop-3000`, `-17000`, `-40000`, `-limits` |
| top, sys_tx paused 2,000 cycles after word 1,000, t2039 − t119 at SX_TX_LATE_SPAN and one above, a superframe within SF_MAX, a late superframe with FEC off, clean superframes after each | passed, 4 late superframes counted, all 768 FEC fields of the 3 planned late ones zero, parity sent in the 5 others | `tb-top-txlate` |
| top, maximal gapping, RX_BYPASS and TX_FEC_EN written one edge before, at and after their capture edges (n+3 and n+1), 16 writes over 8 superframes at BER 1e-3 | passed, words, counters and ALARM equal the model | `tb-top-ctrledge` |
| top BER 1e-3 loop test at (ITERATIONS, DEC_ENGINES) = (2,2), (2,8), (4,4), (6,6) and (6,8), and (6,2) rejected by the elaboration check | passed at all five, each with 0 refused corrections and 0 residual bits over 6 superframes at BER 1e-3, and (6,2) stopped by `sx_itr_illegal_parameter_pair` | `make tb-params` (outside CI) |

Synthesis was run unit by unit on the RTL of this tree with the scripts
of `make synth` (`syn/synth.sh` and `syn/repair.sh` per unit, then
`syn/sta_top.sh`): Yosys with read_slang, ABC mapping to the ASAP7 RVT
cells at the slow corner, platform macros as black boxes, OpenSTA at
1,875 ps on data pins. The first slack is the netlist as mapped. The second
follows a rough placement with OpenROAD repair_design, which buffers
high-fanout nets but counts no wire capacitance, so it is optimistic. The
repair figures of sx_itr, sx_dat and sx_aln_rx were taken on the same RTL
in an earlier run (sx_itr with the decoder before its split into two
leaves, which eqy proved equivalent).

| unit | cells | flops | macros | slack as mapped (ps) | slack after repair_design (ps) | make target |
|---|---|---|---|---|---|---|
| sx_bdc | 50,713 | 1,601 | 0 | +917 | +942 | `make synth` |
| sx_syn (MODE 0) | 48,143 | 7,428 | 64 | +1,094 | +1,121 | `make synth` |
| sx_ilv (TX 0) | 32,719 | 6,104 | 64 | +918 | +1,042 | `make synth` |
| sx_itr (with four sx_bdc) | 363,912 | 25,629 | 0 | +672 | +845 | `make synth` |
| sx_dat | 433,453 | 21,389 | 99 | +190 | +656 | `make synth` |
| sx_enc | 88,372 | 15,066 | 162 | +748 | +576 | `make synth` |
| sx_aln_rx | 10,671 | 983 | 4 | +303 | +639 | `make synth` |
| sx_aln_tx | 453 | 278 | 0 | +1,407 | +1,407 | `make synth` |
| sx_csr | 3,293 | 435 | 0 | +633 | +633 | `make synth` |
| sx_top, linked from the unit netlists | 981,031 | 77,314 | 393 | −815 | not run | `make synth` (`syn/sta_top.sh`) |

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

The whole design is timed by `syn/sta_top.sh`. It builds a structural
sx_top with the units as black boxes, links the unit netlists under it and
runs one OpenSTA pass at the slow corner on data pins, with the port
budgets of `syn/pnr/sx.sdc` at the chip pins. The worst slack per unit
instance, taken at the unit's endpoints, is listed below. The run took 2
minutes 38 seconds and 4.0 GB.

| instance | cells | worst slack as mapped (ps) | start point of that path |
|---|---|---|---|
| u_csr | 3,293 | −815 | input penable |
| u_aln_rx | 10,671 | −437 | a register of u_csr |
| u_rxc.u_dat | 433,453 | +190 | inside u_rxc.u_dat |
| u_rxc.u_syn | 48,143 | +207 | u_rxc.u_itr (crosses the boundary) |
| u_rxc.u_itr | 363,912 | +435 | u_aln_rx (crosses the boundary) |
| u_rxc.u_ilv | 32,719 | +474 | u_aln_rx (crosses the boundary) |
| u_enc | 88,372 | +748 | inside u_enc |
| u_aln_tx | 453 | +1,219 | input sys_tx_valid |
| top glue (reset synchronizer, ties) | 15 | | |
| total | 981,031 | −815 | |

Units were laid out with `make pnr` (OpenROAD-flow-scripts, WC and BC
corners, 1,875 ps). Units above about 40,000 cells were laid out as their
leaves. The units and leaves that passed are listed below, with the worst
slack after extraction. sx_aln_rx, sx_dat_bank and sx_itr_xq were laid
out on RTL before their last timing changes (copied or predecoded
registers) and were not repeated. The units and leaves not laid out are
listed with the reason in `doc/physical.rst`.

| unit or leaf | cells | WC setup / hold (ps) | BC setup / hold (ps) | nets routed | DRC | make target |
|---|---|---|---|---|---|---|
| sx_aln_tx | 1,149 | +1,085 / +20.5 | +1,325 / +26.0 | 1,260 of 1,260 | 0 | `make pnr` |
| sx_csr | 4,094 | +473 / +16.8 | +822 / +21.4 | 3,925 of 3,925 | 0 | `make pnr` |
| sx_aln_rx (older RTL) | 13,323 and 4 macros | +341 / +35.1 | +1,095 / +1.4 | 12,715 of 12,715 | 0 | `make pnr` |
| sx_dat_ptr | 245 | +809 / +63.1 | +983 / +41.2 | 196 of 196 | 0 | `make pnr` |
| sx_dat_dly | 1,868 and 3 macros | +1,252 / +20.1 | +1,448 / +19.6 | 1,513 of 1,513 | 0 | `make pnr` |
| sx_dat_bank (older RTL) | 3,990 and 1 macro | +589 / +58.5 | +1,086 / +15.0 | 3,983 of 3,983 | 0 | `make pnr` |
| sx_dat_fq | 8,749 | +490 / +44.4 | +1,048 / +34.1 | 8,598 of 8,598 | 0 | `make pnr` |
| sx_itr_map | 1,023 | +966 / +35.0 | +1,294 / +34.8 | 939 of 939 | 0 | `make pnr` |
| sx_itr_sched | 1,041 | +939 / +32.2 | +1,248 / +30.7 | 923 of 923 | 0 | `make pnr` |
| sx_itr_scan | 1,966 | +1,033 / +69.9 | +1,294 / +46.5 | 2,813 of 2,813 | 0 | `make pnr` |
| sx_itr_adm | 11,699 | +613 / +2.5 | +1,092 / +12.3 | 12,030 of 12,030 | 0 | `make pnr` |
| sx_itr_xq (older RTL) | 8,104 | +547 / +87.1 | +1,053 / +39.1 | 8,182 of 8,182 | 0 | `make pnr` |
| sx_syn_lane | 1,867 and 2 macros | +1,056 / +19.7 | +1,220 / +3.9 | 1,768 of 1,768 | 0 | `make pnr` |
| sx_ilv_wr | 7,067 | +619 / +16.7 | +1,058 / +23.6 | 6,956 of 6,956 | 0 | `make pnr` |
| sx_enc_mux | 2,702 | +836 / +49.9 | +993 / +30.7 | 3,043 of 3,043 | 0 | `make pnr` |
## Release

This tree is release 1.0, tagged `v1.0`. Every feature of the requirements
is in, no data corruption or hang is known, and `make ci` (lint, elab,
test, formal, coverage and mutants) passes. The sign-off steps outside CI
are not all met: the linked whole design misses 1,875 ps as mapped on two
sx_csr paths, layout has not passed for sx_bdc, most of sx_enc and parts
of sx_ilv, and the gate-level loop test against the model has run with
every unit but sx_itr and sx_dat as netlists, not on the whole netlist. These and every other gap are listed below with their
best figures.

## Changelog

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

1. Timing of the linked whole design as mapped misses 1,875 ps on two
   paths: −815 ps from the penable input into sx_csr, through an OR3x1 of
   the APB decode that spends 1,923 ps on its unbuffered load, and −437 ps
   from a control register of sx_csr into sx_aln_rx. sx_csr alone meets
   +633 ps as mapped and passed layout with the same port budgets at +473
   ps, but neither path is closed in the RTL. sx_dat keeps only +190 ps as
   mapped. Its worst path starts at the write-defer flag, which gates the
   256-bit write buffer and the buffer request of all 96 banks and spends
   829 ps on its own output. The copies of the FIFO write pointer cost
   sx_itr about 51,000 cells, because every entry decodes its own copy. The
   figures after repair_design count no wire capacitance.
2. The whole design has not been synthesized flat. It is timed by linking
   the unit netlists as mapped (`syn/sta_top.sh`), so it carries the
   unbuffered nets of each unit and no placement.
3. Layout has passed for sx_aln_tx, sx_csr and sx_aln_rx whole and for
   twelve leaves (`doc/physical.rst`), three of them (sx_aln_rx,
   sx_dat_bank, sx_itr_xq) on RTL before their last timing changes.
   Neither leaf of sx_bdc has a layout: sx_bdc_loc (24,777 cells) was
   killed for memory once and stopped for time once in detailed routing,
   and sx_bdc_pos (45,338 cells) was stopped for time there, after global
   routing at +738 ps and +524 ps of WC setup slack. sx_ilv_store stopped at the clock tree stage: the flow's
   limit on hold buffers was reached after 1,473 buffers, with −71 ps of
   hold slack left at the data pins of its 32 register files (BC). sx_ilv_rd
   was killed for memory in detailed routing. sx_enc_par, sx_enc_buf and
   sx_enc_solve were not run, so sx_enc has only its mux laid out and
   sx_ilv only its writer. No whole sx_syn, sx_ilv or sx_enc layout was
   tried, although all three are now below 100,000 cells, and no unit was
   laid out at a reduced row count. sx_itr_adm keeps +2.5 ps of hold slack
   at WC and sx_syn_lane +3.9 ps at BC.
4. sx_aln_rx keeps only +1.4 ps of hold slack at BC after layout. A unit
   layout assumes a fifth of the period at each port, and the sum across a
   boundary is checked only by the linked run on netlists as mapped. The
   false path from rst_n also drops the recovery and removal checks of the
   asynchronous reset.
5. The gate-level loop test against the model (`gate-sim`) has not run on
   the whole netlist. It passed with every unit but sx_itr and sx_dat as
   netlists (183,666 cells), those two as RTL. The whole netlist of this
   tree is 980,630 cells, 797,365 of them in sx_itr and sx_dat, and its
   Verilator build was not tried here, because the partial build took 10
   minutes and 4.1 GB for a fifth of the cells. The sx_itr and sx_dat
   netlists have therefore been checked from X only, not against the
   model. The bound checkers other than sx_top_chk cannot bind to a netlist
   and are left out of the gate-level build (`dv/gate/README.rst`).
6. The formal proofs cover the correction FIFO, the flip queue with its
   bank, admission, the syndrome bypass of one sx_syn lane at 32 rows and
   the delay line, at the reduced sizes argued in `formal/README.rst`. The
   three invariants of the iterated path (syndromes at each boundary,
   exactly-once corrections, valid delay of the whole receive path) are not
   proved across sx_syn, sx_itr and sx_dat together at a small row count.
   They are checked as SVA in simulation. The flip proof assumes the address
   plan that keeps the stream off a macro taking a flip, and the queue and
   admission proofs are composed by shared assumptions, not in one harness.
7. The concurrent twin of the syndrome bypass (a_syn_read_value) learns
   each word from its first read after accumulation, so cross updates that
   reach a slope word before its first read are checked only by the
   syndrome invariant. The planted faults of the twins each change one line
   that drives or connects a port of the checked unit, not its internal
   logic. a_adm_room, a_adm_limits and a_adm_deadline fired only beside
   other assertions, under a fault that admits the last lane in every
   cycle. The two faults that remove the cross-update or the flip slack of
   admission fired nothing in `test-itr`, so no test is known to admit a
   correction close to its deadline.
8. The syndrome-invariant checker reads the syndrome RAM by hierarchical
   name, so it relies on sx_ram_2p placing a 32 by 32 array in one
   fakeregfile_32x46 and on the memory name inside its simulation model. It
   does not check the starting syndromes, which `test-ilvsyn` and the data
   scoreboards check.
9. Coverage counts line points in procedural code only, because Verilator
   places none on continuous assignments, and it runs a subset of the
   top-level tests (`dv/coverage/README.rst`).
10. m14 is proved equivalent by eqy at DEC_ENGINES 4 only. m12 was dropped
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
