# Sardonyx-FEC

Sardonyx-FEC is an OTU4 enhanced-FEC encoder and decoder with frame
alignment for 111.81 Gb/s lines (top `sx_top`). It carries an interleaved
double-BCH(1020,988) code over GF(2^10), decodes it in hard-decision
horizontal and slope half-iterations, and delays every word by a constant
number of cycles on both paths. Streams are 256 bits wide on one 533.3 MHz
clock, registers sit on APB, and the RTL is Verilog-2005 for ASAP7. A
second top, the four-lane line interface `sx_lif_top`, connects four SerDes
lanes to the line ports of sx_top or of any OTU4 framer.

## Block diagrams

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

## Features

* Proprietary code: generators m1·m3·m5·(x^2+x+1) and m1*·m3*·m5*·(x^2+1),
  diagonal slope map, extra parity solved so that both codes close.
* Decoder: 2·ITERATIONS half-iterations and a final scan on DEC_ENGINES
  closed-form t=3 engines, admission against the room left after the
  requests of the cycle before, correction queues and drain sized per
  DEC_ENGINES, cross updates with bypass, a 6,144-word data buffer in 96
  single-port macros.
* Latency fixed to the cycle (D = 4,800, D_enc = 3,328) for every valid
  pattern, error load, alignment state and register write, with late
  superframes flushed or sent without FEC at fixed limits and counted.
* FAS search at 32 byte offsets, OOF, LOF, MFAS lock, slip flush, and APB
  registers captured per superframe (`sw/sx_regs.h`).
* Line interface: marker lock at any bit offset, 128-word deskew,
  descrambling, fill after a loss, transmit paced by tx_req
  (`sw/sx_lif_regs.h`).

Specifications, code definition and microarchitecture are in `doc/`.

## Parameters

ITERATIONS (2 to 6, default 4) and DEC_ENGINES (2 to 8, default 4). A pair
elaborates only when its schedule fits 1,880 cycles and a correction
admitted at the last read step lands within its half-iteration; `make
params` finds the legal pairs to be those with DEC_ENGINES at least
ITERATIONS.

## Measured results

Every figure names the make target that measured it, on the RTL of this
tree unless stated, with fixed named seeds. The detailed tables and the
BER curve from 1e-4 to 4e-3 are in the verification and sign-off
document, the physical design document, the formal proofs datasheet and
the line interface verification datasheet.

Decoder and encoder (sx_top):

| target | requirement | measured | make target |
|---|---|---|---|
| 1 | every word at exactly D and D_enc, output valid = input valid delayed | met: every sys_rx word at D = 4,800 and every line_tx word at D_enc = 3,328, equal to the model, clean and at BER 1e-3, with slips, FAS emulation and CTRL toggled every superframe | `tb-top-*`, `tb-top-target3` |
| 2 | back-to-back superframes at line rate and at 100 % valid, no stall | met: 5 back-to-back superframes at 100 % valid, bit-exact | `tb-top-gaps-full`, `tb-rxc-gaps-full` |
| 3 | 200 superframes at BER 1e-3, 4 iterations, no residual error | met: 202 superframes, 106,250 channel bit errors, 0 residual bits | `make test-long` |
| 4 | no dropped correction at or below 1e-3 | met: expected refusals of the first half-iteration at BER 1e-3 at most 1.2e-12 per superframe at every DEC_ENGINES against the specification's 5e-11 (known issue 18); 0 refused in 2,000,000 drawn first half-iterations at each DEC_ENGINES, in 1,002 superframes at DEC_ENGINES 8 (525,350 corrections) and in five cuts that the earlier sizes refused, at DEC_ENGINES 4 and 8, with the full schedule and one half-iteration | `sizing-itr-bound`, `sizing-itr-tail`, `tb-top-target4-long`, `tb-top-refuse-*` |

Line interface (sx_lif_top), frames of 510 lane words (1.168 µs):

| target | requirement | measured | make target |
|---|---|---|---|
| 1 | any lane order, bit offset, skew to 180 ns, lane clocks within ±100 ppm, recombined bit-exact | met: all 24 orders, skew 0 and 79 lane words on each lane, ±100 ppm with jitter, every aligned word equal to the model | `test-lif` (`lif-perm-*`, `lif-skew-*`) |
| 2 | alignment within 12 frames from clean lanes and after a slip or lane reset, slip found at the next marker, no mixed superframe decoded | met: 8.03 to 9.17 frames from reset, 5.02 to 5.03 after 32 slips and 52 lane resets, each slip found 11.1 to 13.6 clk cycles after the lane's next marker, 43 emulated FAS beside good markers with no slip | `lif-slip-bits-*`, `lif-li2-slip-*`, `lif-fas-near-*`, `lif-rst-lane-phase-*`, `lif-li3` |
| 3 | sx_top loop through the four-lane channel at BER 1e-3, 20 superframes | met: 10,460 channel bit errors, 0 residual bits | `lif-loop` |
| 4 | 1,875 ps core and 2,289 ps lane clocks, laid out whole | synthesis met with the clock uncertainties (+501.6 ps core, +1,502.9 ps or more on the lane clocks, as mapped); laid out as its six units (65,516 cells exceed the 40,000 of a whole layout), five of which pass with the clock uncertainties, and sx_lif_tx only without them (known issue 2) | `make synth-lif`, `make pnr PNR_UNITS=lif` |

Sign-off summary:

* Constraints: 50 ps setup and 20 ps hold uncertainty on clk, 100 ps and
  20 ps on the lane clocks (physical design, section 3).
* Synthesis: every unit meets 1,875 ps as mapped at the slow corner with
  the uncertainty, sx_aln_rx +253 ps and sx_itr +255 ps (`make synth`, which
  fails on any negative slack); the queue leaves at the DEC_ENGINES 8
  sizes +111 ps or more (`make synth-e8`).
* Linked timing: no negative setup slack on data pins of the unit
  netlists, +157 ps as mapped and +526 ps after repair_design (`make
  synth`).
* Layout: sx_top is laid out as 27 units and leaves and sx_lif_top as its
  six units (physical design, sections 1 and 7.4). With the clock
  uncertainties and rst_n timed as data, 24 of the 27 and 5 of the 6 pass
  (every net routed, no DRC violation, no negative setup or hold slack at
  WC and BC); sx_enc_buf, sx_ilv_rd and sx_ilv_rd_tx have no finished
  layout, and sx_lif_tx passed only without the uncertainties (known
  issues 1 and 2) (`make pnr PNR_UNITS=<unit>`).
* Proofs: 23 of 23 decoder proofs and 15 of 15 line interface proofs
  (`make formal`).
* Coverage: decoder 99.78 % of lines (900 of 902), 100 % of branches and
  23 of 23 cover points; line interface 100 % of lines, 99.58 % of
  branches and 37 of 37 cover points (`make coverage`).
* Mutants (deliberate test bugs): 30 live decoder rows, 29 killed and one
  equivalent; 31 line interface rows, all killed (`make mutants`).
* Gate level: the sx_lif_top netlist leaves reset known and passes its
  loop test (`gate-lif-xprop`, `gate-lif-sim`, on line interface RTL
  unchanged since); the sx_top runs were made on earlier trees (known
  issue 7).

## Build and test

`make ci` is the test command; `.ci/run` installs what it uses and calls
it. It runs `lint` (Verilator -Wall and slang), `elab` (Yosys structural
checks), `test` (unit, receive-core, top-level and line interface tests),
`formal`, `coverage` and `mutants`, for both tops, on one jobserver sized
from the cores and memory present. Its result and run time on this tree,
from a clean clone with an empty HOME, are given in verification and
sign-off, section 2.3.

Outside CI: `make test-long` (targets 3 and 4, BER curve), `make tb-params`
(parameter corners), `make lif-seeds`, `make params`, the sizing targets
of `dv/units/itr/itr.mk`, `make synth`, `make synth-e8`, `make synth-lif`,
`make pnr` (`PNR_UNITS` picks units), `make gate`, `make formal-long` and
`make tables`. Tools: Verilator 5.052, Yosys with read_slang, SymbiYosys
with bitwuzla, yices and abc, eqy, slang, Icarus Verilog, OpenROAD flow
scripts, gcc, Python 3 with numpy and galois 0.4.13 (0.5 drops the
string constructors of its polynomials).

| folder | content |
|---|---|
| `rtl/` | RTL, `sx_top.f` and `sx_lif_top.f`, `include/`, generated `tables/` |
| `dv/` | model, benches, checkers, unit tests, line interface (`lif/`), coverage, mutants, gate level, `tests/cases/` |
| `formal/` | SymbiYosys harnesses and the formal proofs datasheet |
| `doc/` | specifications, design review, physical design, verification and sign-off |
| `syn/` | synthesis, timing, elaboration and layout scripts, constraints |
| `scripts/`, `sw/` | generators and runners, register headers |

## Changelog

### 1.1.4

* `make pnr` lays out every leaf of sx_top and each parameter variant of
  it, several at a time within the memory present.
* sx_bdc_pos forms its contribution powers by multiplication (18,385
  fewer cells per engine). sx_enc_solve, sx_bdc_loc, sx_bdc_pos,
  sx_enc_par, sx_ilv_store and sx_ilv_wr_tx pass their layouts, with hold
  repair targets, more hold buffers, wider macro spacing or more room;
  sx_enc_buf, sx_ilv_rd and sx_ilv_rd_tx do not finish.
* galois is pinned to 0.4.13.

### Earlier

* 1.1.3: `lif-cnt-clear`, every line interface register written while all
  counters hold a count; mutant row l31.
* 1.1.2: queue sizes and drain per DEC_ENGINES, so that no correction is
  expected to be refused at BER 1e-3 in a day; five cuts that the earlier
  sizes refused are top-level tests.
* 1.1.1: admission against the room left after the cycle before; clock
  uncertainty in both constraint files; synthesis fails on negative slack.
* 1.1: the four-lane line interface sx_lif_top. 1.0.1 is the same tree and
  the sign-off of the decoder; 1.0 encodes, aligns and decodes end to end
  at line rate at fixed D and D_enc.

## Known issues

Each item is an open gap with its reason; the section named holds the detail.

1. `make pnr` fails on three leaves without a finished layout: sx_enc_buf after three runs (at 20 % +15.8 ps WC setup after the clock tree, 624 ps of clock skew at its 16 RAM macros, and the repair after global routing stopped for time at 2,000 of 32,167 nets), and sx_ilv_rd and sx_ilv_rd_tx after one run each (+794 and +812 ps WC setup after global routing, detailed routing stopped for time at 858 and 7,499 violations) (physical design, section 5).
2. `make pnr` was not run whole on this tree. Each unit was laid out by `make pnr PNR_UNITS=<unit>`, the rows of units untouched since come from earlier trees, and sx_lif_tx has no layout with the clock uncertainties (physical design, sections 4.1 and 7.4).
3. The linked timing counts no wire load, ideal clocks and no buffers on the nets between units, and the flat synthesis of sx_top was stopped twice for memory and not tried on this tree (physical design, section 6).
4. `make formal-long` fails: the full-width sx_itr_xq proof was undecided after two 1,200 s attempts on the earlier tree, the 15-lane sx_dat_fq proof at 20 entries was undecided at 2,400 s, and a line interface cover task was stopped (verification and sign-off, section 8.1).
5. Parts of the three invariants (starting syndromes, decoder contributions, most sx_syn lanes, the sx_dat lane stage) rest on simulation, and planted faults fail only bmc tasks (verification and sign-off, section 8.1).
6. The line interface proofs replace the marker search by a stand-in and assume descrambling on (verification and sign-off, section 8.1).
7. `make gate` has not run on the netlists of this tree, and `gate-sim` has never run with the sx_dat netlist, whose Verilator build needs more than the 10 GB it was given (gate-level simulation datasheet, section 6).
8. The syndrome-invariant checker reads the syndrome RAM by hierarchical name, so it depends on the RAM model (verification and sign-off, section 8.2).
9. Coverage counts procedural line points only, on a subset of top-level tests, and the receive FIFO overflow branch is not reached (verification and sign-off, section 8.2).
10. m14 is proved equivalent at DEC_ENGINES 4 only, the size eqy handles (mutant datasheet, section 6).
11. Parameter corners run 6 superframes and targets 3 and 4 only ITERATIONS 4, for run time (verification and sign-off, section 8.3).
12. `test-code` runs galois on 10 patterns per set and counters are compared at test end, because of run time and the model's decision point (verification and sign-off, section 8.3).
13. Line interface tests run one Verilator seed in CI and other seeds through `make lif-seeds`; the netlist benches start the reset checks of tx_req and of the sx_top APB response at the second clk edge, and the sx_csr unit bench passes from zero state only (verification and sign-off, section 8.3).
14. An emulated FAS costs a lane one marker period during its search (12.01 frames) and two after a bad marker (13.02), because one candidate is confirmed at a time (verification and sign-off, section 8.3).
15. The `(* keep *)` attributes are Yosys-specific, and the register files' Liberty does not state a read of a word written at the same edge (physical design, section 8).
16. Proof and mutant wall-clock limits can be reached by load alone on a shared machine (verification and sign-off, section 8.4).
17. The logic of sx_syn, sx_itr, sx_dat and sx_enc outside their leaves is in no layout, and sx_ilv, whose whole layout missed twice on an earlier tree, is laid out as its leaves, so the paths between leaves are timed only by the linked synthesis run, with no wire, no clock tree and setup only (physical design, section 5).
18. Target 4 is computed for the first half-iteration, with miscorrected positions spread over the row as measured; later half-iterations rest on 20,000 simulated superframes (microarchitecture, section 7).
