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
| `rtl/` | RTL, `sx_top.f` file list, `include/` constants, `tables/` generated tables |
| `dv/model/` | C reference model over DPI-C |
| `dv/tb/` | top-level and receive-core testbenches |
| `dv/units/` | unit testbenches |
| `dv/checkers/` | bound SystemVerilog checkers |
| `dv/ram_models/` | behavioural models of the ASAP7 platform macros |
| `dv/tests/cases/` | test inputs written by the project |
| `dv/mutants/` | mutant table (deliberate test bugs) |
| `dv/coverage/` | coverage exclusions and datasheet |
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
(`dv/mutants/README.rst`). The tools are Verilator 5.052 with
verilator_coverage, Yosys with read_slang, SymbiYosys with bitwuzla and
abc, eqy, slang, Icarus Verilog, gcc and Python 3.

Targets outside CI are `make test-long` (target 3 and the BER curve),
`make tb-params` (the top-level BER 1e-3 loop test at the parameter corners,
each with its own build, and the illegal pair rejected), `make synth`
(ASAP7 synthesis and timing of every unit and the linked whole design),
`make pnr` (unit layout with OpenROAD-flow-scripts, `PNR_UNITS` picks
units, `doc/physical.rst`), `make formal-long` (the proofs at shipped
sizes), `make params` (parameter sweep) and `make tables` (regenerate the
constant tables).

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
| sx_itr against an independent Python schedule, queue overflow, same-bank bursts | 170 passed | `test-itr` |
| sx_dat delay, gap restart, flip landing | 20 passed | `test-dat` |
| sx_enc codeword closure and FEC fields against an independent Python encoder | 9 passed | `test-enc` |
| aligners and registers | 46 and 13 passed | `test-aln`, `test-csr` |
| aligner leaves reset with every output known (Icarus, from X) | passed | `test-xprop` |
| transmit path and receive aligner against the model | 73 passed | `test-xchk` |
| receive core against the model (BER, bursts, bank, miscorrection, flush and restart, fill columns, reset, gaps) | every test passed | `tb-rxc-*` |
| every ITERATIONS and DEC_ENGINES pair elaborates or is rejected as the budget says | 35 passed | `make params` |
| sx_itr_xq, sx_dat_fq with sx_dat_bank, sx_itr_adm, sx_syn bypass and sx_dat_dly proved unbounded at the sizes listed in `formal/README.rst`, every cover reached | 13 of 13 passed | `make formal` (outside CI) |
| mutants of sx_bdc, sx_ilv, sx_syn, sx_aln and sx_csr (deliberate test bugs, `dv/mutants/mutants.tsv`) | 15 of 15 killed | `mutants` |
| RTL coverage of the unit tests and a top-level subset, with the cover points of the test plan | 99.77 % of lines, 100 % of branches, 24 of 26 cover points hit (target fails, known issue 14) | `make coverage` |
| mutants of every unit (deliberate test bugs, `dv/mutants/mutants.tsv`) | 30 live rows: 29 killed, m14 proved equivalent with eqy, none waived | `mutants` |

Late superframes, line stops and CTRL writes at their sampling edges are
checked by the tests below at ITERATIONS 4 and DEC_ENGINES 4. The model
takes the edge of every sampled word, so it applies the late-superframe
limits and the CTRL capture edges of the interface specification. Each test
compares every line_tx and sys_rx word, every counter and, at the top, ALARM
with the model. The source of each test ends inside a superframe, which is
therefore flushed on receive and late on transmit and is counted as such.

| check | result | make target |
|---|---|---|
| receive core, line stopped for 3,000, 17,000 and 40,000 cycles after a superframe's last word at BER 1e-3 | passed, the stopped superframe flushed, later words bit-exact | `tb-rxc-linestop-3000`, `-17000`, `-40000` (in `make test`) |
| receive core, tE at t0 + SX_RX_FLUSH − 1 (decoded with nothing run, 9 skipped) and at t0 + SX_RX_FLUSH (flushed), a stop inside a superframe (flushed), one half-iteration left with its scan, no final scan | passed, 17 skipped (9, 7 and 1) and 2 flushed as planned, UNCORR rows of the one-half schedule counted | `tb-rxc-linestop-limits` (in `make test`) |
| top, the same line stops and limits created by pausing sys_tx, BER 1e-3 | words, counters and ALARM equal the model (17 skipped, 3 flushed, UNCORR rows of the one-half schedule counted), failed on bound assertions (known issue 13) | `tb-top-linestop-*` (`make tb-late`) |
| top, sys_tx paused 2,000 cycles after word 1,000, t2039 − t119 at SX_TX_LATE_SPAN and one above, a superframe within SF_MAX, a late superframe with FEC off, clean superframes after each | words, counters and ALARM equal the model, 4 late superframes counted, all 768 FEC fields of the 3 planned late ones zero, parity sent in the 5 others, failed on bound assertions (known issue 13) | `tb-top-txlate` (`make tb-late`) |
| top, maximal gapping, RX_BYPASS and TX_FEC_EN written one edge before, at and after their capture edges (n+3 and n+1), 16 writes over 8 superframes at BER 1e-3 | words, counters and ALARM equal the model, failed on one bound assertion (known issue 13) | `tb-top-ctrledge` (`make tb-late`) |
| top BER 1e-3 loop test at (ITERATIONS, DEC_ENGINES) = (2,2), (2,8), (4,4), (6,6) and (6,8), and (6,2) rejected by the elaboration check | passed at all five, each with 0 refused corrections and 0 residual bits over 6 superframes at BER 1e-3, and (6,2) stopped by `sx_itr_illegal_parameter_pair` | `make tb-params` (`tb-top-params-<i>_<e>`, `tb-top-params-illegal`) |

Synthesis was run unit by unit with `make synth` (Yosys with read_slang,
ABC mapping to the ASAP7 RVT cells at the slow corner, platform macros as
black boxes, OpenSTA at 1,875 ps on data pins). The first slack is the
synthesized netlist as mapped. The second follows `syn/repair.sh`, a rough
placement with OpenROAD repair_design, which buffers high-fanout nets but
counts no wire capacitance, so it is optimistic. Every row below was taken
on the RTL of this tree.

@@OURS
| unit | cells | slack as mapped (ps) | slack after repair_design (ps) |
|---|---|---|---|
| sx_bdc | 47,335 | +267 | +885 |
| sx_syn (MODE 0) | 345,992 | −393 | +959 |
| sx_ilv (TX 0) | 328,416 | −538 | +1,017 |
| sx_itr (with four sx_bdc) | 312,054 | −1,021 | +861 |
| sx_dat | 387,361 | −2,579 | +413 |
| sx_enc | 571,662 | +532 | +427 |
| sx_aln_rx | 9,258 | −4,200 | +275 |
| sx_aln_tx | 442 | +1,208 | +1,285 |
| sx_csr | 3,013 | +570 | +586 |

Every negative figure as mapped is a register output or gate driving
hundreds of loads, which ABC does not buffer (in sx_itr a reset flop spends
1,828 ps on its own output). sx_enc was at −5,661 ps as mapped while the 32
remainder lanes of its sx_syn shared one read request, which Yosys merged
into one read-enable flop per set with 1,248 loads. Each lane now has its
own request register.
The sx_dat figure after repair was taken with the commands of
`syn/repair.sh` before they were placed there.
@@THEIRS
| unit | cells | slack as mapped (ps) | slack after repair_design (ps) | make target |
|---|---|---|---|---|
| sx_bdc | 50,689 | +920 | +979 | `make synth` |
| sx_syn (MODE 0) | 373,282 | +915 | +1,094 | `make synth` |
| sx_ilv (TX 0) | 353,318 | +907 | +1,055 | `make synth` |
| sx_itr (with four sx_bdc) | 312,054 | −1,021 | +861 | `make synth` |
| sx_dat | 429,228 | −1,054 | not measured (run stopped) | `make synth` |
| sx_enc | 570,264 | −5,661 | not measured (run stopped) | `make synth` |
| sx_aln_rx | 9,780 | −272 | +560 | `make synth` |
| sx_aln_tx | 453 | +1,407 | +1,407 | `make synth` |
| sx_csr | 3,080 | +612 | +612 | `make synth` |
| sx_top, linked from the unit netlists | 2,051,474 | −5,661 | not run | `make synth` (`syn/sta_top.sh`) |

Every negative figure as mapped is a register output or gate driving
hundreds of loads, which ABC does not buffer (the sx_enc path starts at a
flop whose output alone takes 4,903 ps). The repair runs of sx_dat and
sx_enc were stopped before they reported.

The whole design is timed by `syn/sta_top.sh`, which `make synth` runs
after the units. It builds a structural sx_top with the units as black
boxes, links the unit netlists under it and runs one OpenSTA pass at the
slow corner on data pins. The worst slack per unit instance, taken at the
unit's endpoints, is listed below. The linked run took 14 minutes and
7.5 GB.

| instance | cells | worst slack as mapped (ps) | start point of that path |
|---|---|---|---|
| u_enc | 570,264 | −5,661 | inside u_enc |
| u_rxc.u_dat | 429,228 | −1,054 | inside u_rxc.u_dat |
| u_rxc.u_itr | 312,054 | −1,021 | inside u_rxc.u_itr |
| u_aln_rx | 9,780 | −272 | inside u_aln_rx |
| u_rxc.u_syn | 373,282 | +194 | u_rxc.u_itr (crosses the boundary) |
| u_rxc.u_ilv | 353,318 | +513 | u_aln_rx (crosses the boundary) |
| u_csr | 3,080 | +612 | inside u_csr |
| u_aln_tx | 453 | +1,219 | input sys_tx_valid |
| top glue (reset synchronizer, ties) | 15 | | |
| total | 2,051,474 | −5,661 | |

Units were laid out with `make pnr` (OpenROAD-flow-scripts, WC and BC
corners, 1,875 ps). The units that passed are listed below, with the worst
slack after extraction. The large units were laid out as their leaves,
and the units and leaves not laid out are listed with the reason in
`doc/physical.rst`.

| unit or leaf | cells | WC setup / hold (ps) | BC setup / hold (ps) | nets routed | DRC | make target |
|---|---|---|---|---|---|---|
| sx_aln_tx | 1,149 | +1,085 / +20.5 | +1,325 / +26.0 | 1,260 of 1,260 | 0 | `make pnr` |
| sx_csr | 3,845 | +465 / +13.1 | +831 / +20.7 | 3,689 of 3,689 | 0 | `make pnr` |
| sx_dat_ptr | 245 | +809 / +63.1 | +983 / +41.2 | 196 of 196 | 0 | `make pnr` |
| sx_itr_map | 1,023 | +966 / +35.0 | +1,294 / +34.8 | 939 of 939 | 0 | `make pnr` |
| sx_itr_sched | 1,157 | +900 / +41.2 | +1,302 / +34.0 | 1,029 of 1,029 | 0 | `make pnr` |
| sx_dat_dly | 1,868 and 3 macros | +1,252 / +20.1 | +1,448 / +19.6 | 1,513 of 1,513 | 0 | `make pnr` |
| sx_enc_mux | 2,646 | +895 / +50.1 | +1,027 / +33.2 | 2,981 of 2,981 | 0 | `make pnr` |
| sx_ilv_wr | 7,067 | +619 / +16.7 | +1,058 / +23.6 | 6,956 of 6,956 | 0 | `make pnr` |
| sx_aln_rx | 13,323 and 4 macros | +341 / +35.1 | +1,095 / +1.4 | 12,715 of 12,715 | 0 | `make pnr` |
@@END


## Known issues

The items below are open. Each is a known gap, not a passing check.

@@OURS
1. Timing is not closed as mapped for sx_syn, sx_ilv, sx_itr, sx_dat and
   sx_aln_rx (see the synthesis table). After repair_design the measured
   units meet 1,875 ps, but that step counts no wire capacitance.
2. The whole design (sx_top) has not been synthesized to the end in one
   run. `make synth` runs it last, and it did not finish in the time this
   tree was measured.
3. `make pnr` and `make coverage` do not exist yet. `make formal` is not
   part of `make ci`.
3. `make pnr` and `make formal` do not exist yet. No SymbiYosys proof is
   written, and only sx_syn takes a reduced row count.
@@THEIRS
1. Timing is not closed as mapped for sx_itr, sx_dat, sx_enc and sx_aln_rx
   (see the synthesis table). After repair_design sx_itr and sx_aln_rx meet
   1,875 ps, but that step counts no wire capacitance. sx_dat and sx_enc
   have no repaired figure, and the sx_enc path from a flop whose output
   alone takes 4,903 ps is not fixed.
2. The whole design (sx_top) has not been synthesized flat to the end. The
   linked run of `make synth` times it from the unit netlists as mapped, so
   its figure carries the unbuffered nets of each unit.
3. `make coverage` and `make formal` do not exist yet. No SymbiYosys proof
   is written, and only sx_syn takes a reduced row count.
@@END
4. The syndrome invariant (every stored syndrome equals its codeword at each
   half-iteration boundary) and the exactly-once rule for admitted
   corrections are checked end to end, by bit-exact data and counters
   against the model and by the sx_itr unit bench, not by concurrent SVA on
   the design.
5. A superframe whose decision never arrives, because the line stops after
   its last word, is neither decoded nor counted as flushed. The rule that a
   missing decision at the read-out deadline flushes the superframe is not
   implemented.
6. Six mutant rows are dropped because their lines are gone, and m31 to
   m36 were drawn in their place. The sx_itr bench has no case with both
   sets ready since the scheduler rework, so the set pick for that case is
   not tested by it.
7. The top-level toggle test keeps CTRL writes at least 16 words away from
   superframe starts. Writes at the sampling edges of RX_BYPASS and
   TX_FEC_EN are tested at the top by `tb-top-ctrledge`, which is outside
   CI (known issue 13).
8. `make ci` took 12 minutes on 8 cores from a clean clone, above the
   ten-minute aim, mostly in Verilator C++ compiles of the wide testbenches.
9. `test-code` runs the galois BCH decoder on 10 patterns per set. Every
   other pattern is checked against directly built error patterns and a
   separate Python version of the decoding rule.
10. The model's counters are compared with the design's at quiet points
    only, because the model adds them when a superframe is decided.
11. The `(* keep *)` attributes that hold register copies apart in sx_syn
    and sx_ilv are Yosys-specific.
@@OURS
12. `make test-enc-late` (the encoder unit case of late superframes, outside
    CI) fails. Its own checks pass (zero fill, the late event at t119 +
    D_enc, both sides of SX_TX_LATE_SPAN), but the assertion
    a_page_not_in_use of the encoder checker fires, because a late
    superframe leaves its page to the solver while the mux is still in it.
    That assertion must allow for late superframes.
13. The top-level tests of `make tb-late` fail on bound checker assertions
    alone, while every word, counter and ALARM equals the model.
    a_page_not_in_use of the encoder checker fires whenever a solve writes
    the page of a superframe whose word 0 has already left, which a sys_tx
    pause after word 0 or a late superframe causes, and a_apb_error_unmapped
    of the top checker still treats CNT_TX_LATE (0x048) as unmapped. These
    tests stay outside CI until the checkers follow the interface
    specification.
12. The flip landing bound of the microarchitecture specification (section
    8), edge n + 3 + 2(L + k) for a non-zero L + k, fails its proof (`make
    formal-known`). A flip with one flip of the same cycle ahead of it in an
    empty queue lands at n + 6. The design meets n + 4 + 2(L + k), which is
    the bound the admission deadline and the sx_dat checker use.
13. The formal proofs run reduced instances (see `formal/README.rst`),
    assume the address plan that keeps the stream off a macro taking a
    flip, and prove sx_syn on one lane with the Horner port on the other
    set. The queue and admission proofs are composed by their shared
    assumptions, not in one harness.
14. `make coverage` fails on two cover points. No test lets both syndrome
    sets become ready on one edge (c_both_sets_ready), and a RX_BYPASS
    write at its capture edge (c_bypass_write_at_sample) is reached only by
    `tb-top-ctrledge`, which fails (known issue 13). Its run took 23 minutes
    on the shared machine, above the aim of about 12, and it measures a
    subset of the top-level tests (`dv/coverage/README.rst`). Verilator
    places line points in procedural code only, so continuous assignments
    are not in the line figure.
@@THEIRS
12. Layout has passed for three whole units (sx_aln_tx, sx_csr and
    sx_aln_rx) and six leaves of sx_itr, sx_dat, sx_ilv and sx_enc.
    sx_bdc, sx_ilv_store and ten other leaves were not laid out (see
    `doc/physical.rst`), so no leaf of sx_syn has a result yet. sx_aln_rx
    keeps only +1.4 ps of hold slack at BC.
13. A unit layout assumes a fifth of the period at each port. The sum
    across a boundary is checked only by the linked run of `make synth`,
    on netlists as mapped.
14. The false path from rst_n also drops the recovery and removal checks
    of the asynchronous reset, which will be timed only once a top-level
    reset tree exists.
@@END
