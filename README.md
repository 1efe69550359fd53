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
  requests of the cycle before, cross updates with bypass, a 6,144-word
  data buffer in 96 single-port macros.
* Latency fixed to the cycle (D = 4,800, D_enc = 3,328) for every valid
  pattern, error load, alignment state and register write, with late
  superframes flushed or sent without FEC at fixed limits and counted.
* FAS search at 32 byte offsets, OOF, LOF, MFAS lock, slip flush, and APB
  registers captured per superframe (`sw/sx_regs.h`).
* Line interface: marker lock at any bit offset with a held slip
  candidate, 128-word deskew, descrambling, five frames of fill after a
  loss, transmit paced by tx_req, lane resets taken on clk edges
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
tree unless stated, with fixed named seeds. The detailed tables, the BER
curve from 1e-4 to 4e-3 and every other check are in the verification and
sign-off document, the physical design document, the formal proofs
datasheet and the line interface verification datasheet.

Decoder and encoder (sx_top):

| target | requirement | measured | make target |
|---|---|---|---|
| 1 | every word at exactly D and D_enc, output valid = input valid delayed | met: every sys_rx word at D = 4,800 and every line_tx word at D_enc = 3,328, equal to the model, clean and at BER 1e-3, with slips, FAS emulation and CTRL toggled every superframe | `tb-top-*`, `tb-top-target3` |
| 2 | back-to-back superframes at line rate and at 100 % valid, no stall | met: 5 back-to-back superframes at 100 % valid, bit-exact | `tb-top-gaps-full`, `tb-rxc-gaps-full` |
| 3 | 200 superframes at BER 1e-3, 4 iterations, no residual error | met: 202 superframes, 106,250 channel bit errors, 0 residual bits | `make test-long` |
| 4 | no dropped correction at or below 1e-3 | met in every RTL run, and not met at DEC_ENGINES 8 in the sizing model: 0 refused at DEC_ENGINES 4 (202 superframes) and at DEC_ENGINES 8 (1,002 superframes, 525,350 corrections, each superframe read alone), and none of the ten corrections of a row burst refused at DEC_ENGINES 8 with the full schedule and with one half-iteration; the sizing model still gives 4.3e-6 refusals per superframe at DEC_ENGINES 8 (known issue 17) | `tb-top-target3`, `tb-top-target4-long`, `tb-top-rowburst8`, `tb-top-rowburst8-half` |

Line interface (sx_lif_top), frames of 510 lane words (1.168 µs):

| target | requirement | measured | make target |
|---|---|---|---|
| 1 | any lane order, bit offset, skew to 180 ns, lane clocks within ±100 ppm, recombined bit-exact | met: all 24 orders, skew 0 and 79 lane words on each lane, ±100 ppm with jitter, every aligned word equal to the model | `test-lif` (`lif-perm-*`, `lif-skew-*`) |
| 2 | alignment within 12 frames from clean lanes and after a slip or lane reset, slip found at the next marker, no mixed superframe decoded | met: 8.03 to 9.17 frames from reset, 5.02 to 5.03 after 32 slips and 52 lane resets, each slip found 11.1 to 13.6 clk cycles after the lane's next marker, 43 emulated FAS beside good markers with no slip | `lif-slip-bits-*`, `lif-li2-slip-*`, `lif-fas-near-*`, `lif-rst-lane-phase-*`, `lif-li3` |
| 3 | sx_top loop through the four-lane channel at BER 1e-3, 20 superframes | met: 10,460 channel bit errors, 0 residual bits | `lif-loop` |
| 4 | 1,875 ps core and 2,289 ps lane clocks, laid out whole | synthesis met with the clock uncertainties (+501.6 ps core, +1,502.9 ps or more on the lane clocks, as mapped); laid out as its six units, because its 65,516 cells exceed the 40,000 of a whole layout, five of which pass with the clock uncertainties and every reset timed, and sx_lif_tx only in an earlier run without them (known issue 2) | `make synth-lif`, `make pnr PNR_UNITS=lif` |

Sign-off summary:

* Constraints: 50 ps setup and 20 ps hold uncertainty on clk, 100 ps and
  20 ps on the lane clocks, whose edges the line interface specification
  allows ±40 ps of jitter (physical design, section 3).
* Synthesis: every unit of this tree meets 1,875 ps as mapped at the slow
  corner with the uncertainty, sx_itr +596 ps and sx_dat +409 ps (`make
  synth`, which fails on any negative slack).
* Linked timing: no negative setup slack on data pins on the unit netlists
  of this tree, +157 ps as mapped and +526 ps after repair_design (`make
  synth`, which runs `syn/sta_top.sh` and `syn/sta_top.sh --repaired`).
* Layout: with the clock uncertainties, 16 decoder units and leaves (the
  four syndrome lane variants among them) and 5 of the 6 line interface
  units pass `make pnr` on this RTL with rst_n timed as data (every net
  routed, no DRC violation, no negative setup or hold slack at WC and BC).
  sx_itr_xq, sx_dat_fq, sx_enc_solve and sx_lif_tx passed only in earlier
  runs without them (known issue 2).
* Proofs: 21 of 21 decoder proofs and 15 of 15 line interface proofs
  (`make formal`).
* Coverage: decoder 99.78 % of lines (900 of 902), 100 % of branches and
  23 of 23 cover points;
  line interface 100 % of lines, 99.58 % of branches and 37 of 37 cover
  points (`make coverage`).
* Mutants (deliberate test bugs): 30 live decoder rows, 29 killed and one
  equivalent; 30 line interface rows, all killed (`make mutants`).
* Gate level: both netlists leave reset with every control output known
  (`make gate-xprop` on release 1.0, `gate-lif-xprop` on this tree); the
  sx_lif_top netlist of this tree passed its loop test against the model
  (`gate-lif-sim`), and sx_top's passed with every unit but sx_itr and
  sx_dat as netlists on release 1.0 and with the sx_itr netlist of the
  tree before the admission change (`gate-sim`).

## Build and test

`make ci` is the test command; `.ci/run` installs what it uses and calls
it. It runs `lint` (Verilator -Wall and slang), `elab` (Yosys structural
checks), `test` (unit, receive-core, top-level and line interface tests),
`formal` (SymbiYosys), `coverage` and `mutants`, for both tops, on one
jobserver sized from the cores and memory present. From a clean clone
with an empty HOME, `.ci/run` passed on this tree in 44 min 38 s on 8
cores shared with two layouts (10,170 s of CPU time). The tree before the
admission change took 18 min 40 s on 8 idle cores and 54 min 9 s on 2
cores (`taskset -c 0,1`), and this tree adds about 16 minutes of one core
for the m14 equivalence proof (verification and sign-off, section 2.3).

Outside CI: `make test-long` (targets 3 and 4, BER curve), `make tb-params`
(parameter corners), `make lif-seeds` (line interface tests at seeds 1 to
5), `make params` (sweep), `make synth` and `make synth-lif` (ASAP7
synthesis and timing), `make pnr` (layout, `PNR_UNITS` picks units), `make
gate` (gate-level checks), `make formal-long` and `make tables`. Tools:
Verilator 5.052, Yosys with read_slang, SymbiYosys with bitwuzla, yices and
abc, eqy, slang, Icarus Verilog, OpenROAD flow scripts, gcc, Python 3 with
numpy and galois.

| folder | content |
|---|---|
| `rtl/` | RTL, `sx_top.f` and `sx_lif_top.f`, `include/`, generated `tables/` |
| `dv/` | model, benches, checkers, unit tests, line interface (`lif/`), coverage, mutants, gate level, `tests/cases/` |
| `formal/` | SymbiYosys harnesses and the formal proofs datasheet |
| `doc/` | specifications, design review, physical design, verification and sign-off |
| `syn/` | synthesis, timing, elaboration and layout scripts, constraints |
| `scripts/`, `sw/` | generators and runners, register headers |

## Changelog

### 1.1.1

* sx_itr admits a correction against the room left after the requests of
  the cycle before, with no push limit on a flip queue and bank FIFO write
  slots sized by DEC_ENGINES. The earlier rule refused corrections at BER
  1e-3 with DEC_ENGINES 8.
* Clock uncertainty for clk and the lane clocks in both constraint files,
  and `make synth` and `make synth-lif` fail on a negative slack.
* The specifications state the points that a reader could not settle
  (interface specification, sections 5 to 7, and line interface
  specification, section 3).

### 1.1

* The four-lane line interface sx_lif_top, with specification, model,
  channel, tests, proofs, coverage and mutant table; every unit passes
  `make pnr`, and its netlist passes its loop test and leaves reset known.
* A lane takes a FAS one word before its marker only as a slip candidate,
  decided at the marker; lane and transmit resets reach clk through
  sx_sync; the transmit request latency is specified and checked.
* The benches give every synchronized reset a falling edge at power-up, so
  the reset checks of both tops start at the first clk edge.

### 1.0.1

1.0.1 and 1.1 are the same tree. 1.0.1 is the sign-off of the decoder.

* sx_itr admits by room alone, with the landing margin checked at
  elaboration; the three invariants are proved by composed contracts.
* APB takes one wait state and control leaves sx_csr from per-unit
  copies, which closed the linked timing on the final netlists.
* Layouts with rst_n timed as data, `gate-sim` with the sx_itr netlist,
  and a `make ci` of 19 minutes on 8 cores and 54 on 2, with ccache. The
  layout misses stay in the known issues.

### 1.0

* Encode, align and decode end to end at line rate at fixed D and D_enc,
  register files for the 32-word RAMs, every unit at 1,875 ps as mapped,
  SVA twins of the formal properties, and `make gate`.

## Known issues

Each item is an open gap with its reason; the section named holds the detail.

1. Layout missed after two attempts each: sx_ilv whole, sx_bdc_loc, sx_bdc_pos and sx_enc_par (+561 ps WC setup, −4.1 ps hold after global routing), and sx_enc_buf (placement at 30 % found no site for four hold buffers; at 20 % it routed globally without overflow at +46 ps WC setup after the clock tree and was stopped there for time); sx_ilv_store and sx_ilv_rd have one failed attempt each (physical design, section 5).
2. sx_itr_xq, sx_dat_fq, sx_enc_solve and sx_lif_tx have no layout with the clock uncertainties, for time; sx_itr_xq and sx_dat_fq passed only on the RTL before the admission change, sx_dat_fq only with the earlier false path from rst_n, and the sx_itr_xq run of this tree was stopped in detailed routing with 1,575 violations left (physical design, section 4.2).
3. The linked timing counts no wire load, ideal clocks and no buffers on the nets between units, and the flat synthesis of sx_top was stopped twice for memory and not tried on this tree (physical design, section 6).
4. `make formal-long` fails: the full-width sx_itr_xq proof is undecided after two 1,200 s attempts and a line interface cover task was stopped (verification and sign-off, section 8.1).
5. Parts of the three invariants (starting syndromes, decoder contributions, most sx_syn lanes, the sx_dat lane stage) rest on simulation, and planted faults fail only bmc tasks (verification and sign-off, section 8.1).
6. The line interface proofs replace the marker search by a stand-in and assume descrambling on (verification and sign-off, section 8.1).
7. `gate-sim` has not run with the sx_dat netlist or on the whole netlist of this tree, because the Verilator front end on the sx_dat netlist needs more than the 10 GB it was given, and not with the sx_itr netlist of this tree for time (gate-level simulation datasheet, section 6).
8. The syndrome-invariant checker reads the syndrome RAM by hierarchical name, so it depends on the RAM model (verification and sign-off, section 8.2).
9. Coverage counts procedural line points only, on a subset of top-level tests, and the receive FIFO overflow branch is not reached (verification and sign-off, section 8.2).
10. m14 is proved equivalent at DEC_ENGINES 4 only, the size eqy handles (mutant datasheet, section 6).
11. Parameter corners run 6 superframes and targets 3 and 4 only ITERATIONS 4, for run time (verification and sign-off, section 8.3).
12. `test-code` runs galois on 10 patterns per set and counters are compared at test end, because of run time and the model's decision point (verification and sign-off, section 8.3).
13. Line interface tests run one Verilator seed in CI and other seeds through `make lif-seeds`; the netlist benches start the reset checks of tx_req and of the sx_top APB response at the second clk edge, and the sx_csr unit bench passes from zero state only (verification and sign-off, section 8.3).
14. An emulated FAS costs a lane one marker period during its search (12.01 frames) and two after a bad marker (13.02), because one candidate is confirmed at a time (verification and sign-off, section 8.3).
15. The `(* keep *)` attributes are Yosys-specific, and the register files' Liberty does not state a read of a word written at the same edge (physical design, section 8).
16. Proof and mutant wall-clock limits can be reached by load alone on a shared machine (verification and sign-off, section 8.4).
17. Target 4 is not met at DEC_ENGINES 8 in the sizing model: the room checks refuse 68 corrections in 16,000,000 drawn first half-iterations (4.3e-6 per superframe at BER 1e-3), because the queue depths of 16 and 15 serve every DEC_ENGINES and a flip queue of 17 needs a wider level port (microarchitecture, section 7).
18. The logic of sx_dat, sx_itr and sx_enc outside their leaves is in no layout and is timed only by the linked synthesis run, with no wire, no clock tree and setup only, and the encoder instance of sx_ilv_wr (TX 1) has not been laid out (physical design, section 5).
