==============================================================================
Sardonyx-FEC design review
==============================================================================

1 Findings
==========

The architecture was reviewed before design work by working concrete cases
through it. A second pass covered the data buffer, the slip rule and buffer
sharing. A third pass covered the late-superframe rules of both paths
(rows S4 and S5) before their RTL, and its findings are rows L1 to L6. A
fourth pass covered the mapping of the 32-word RAMs to register files before
its RTL, and its findings are rows T1 to T6. The plan of the four-lane line
interface (sx_lif_top) was reviewed before its RTL, and its findings are
rows LI1 to LI5. Rows LI6 and LI7 are faults found in its RTL. Row P1 was
found by a formal proof. Row Q1 was found by a long BER run at DEC_ENGINES
8, and its new admission rule was reviewed before it was built into the
checkers and proofs, with findings Q2 to Q4. Row Q5 was found by the sizing
model and confirmed in the RTL, and the queue sizes and drain that mend it
were reviewed before they were laid out, with findings Q6 to Q8. Each
finding below gives the failing case, its severity, the fix and the test
or run that covers it. A test named here is a make target or a
test within one.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 38 9 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - With x^2+x+1 in both generators, the summed checks of one sub-block
       leave the same parity bits on both sides, so no extra parity exists
       for about half of all data.
     - serious
     - The slope generator takes x^2+1.
     - ``test-tables`` (the generator proves A invertible), ``test-code``
       and ``test-enc`` (every codeword of encoded superframes closes).
   * - R1
     - Single-buffered encoder remainders are overwritten by the next
       superframe while the solver still reads them.
     - serious
     - The encoder uses sx_syn with two remainder sets.
     - ``test-enc`` back-to-back superframes at 100 % and 82 % valid,
       ``test-xchk`` and ``tb-top-gaps-full`` (every FEC field equals the
       model's).
   * - R2
     - The group-31 page keeps columns 124 to 127 of the previous superframe
       in the fill columns, giving false syndromes.
     - serious
     - sx_ilv writes zeros into columns 1020 to 1023.
     - ``test-ilvsyn`` and ``test-enc`` fill cases (ones in columns 124 to
       127, then clean traffic), ``tb-rxc-ones``.
   * - R3
     - Eight macros per superframe give 4 flips a cycle, so flips outlive
       the half-iteration and break the syndrome invariant.
     - serious
     - 32 macros per superframe (16 flips a cycle) and admission only of
       flips that land before the deadline.
     - ``test-dat`` landing bound, ``tb-rxc-ber`` and ``tb-top-target4``
       (BER 1e-3, no refusal, bit-exact), and the bound SVA of
       ``sx_rxc_inv_chk`` in every receive-core and top-level test (every
       stored syndrome against a shadow at each half-iteration boundary,
       each admitted flip applied once). No formal proof covers the whole
       iterated path at a reduced row count yet.
   * - R4
     - FIFO push limits were unsized, so same-bank bursts are refused at
       1e-3.
     - serious
     - Push limits and depths are sized in the microarchitecture.
     - ``test-itr`` same-bank and overflow cases, ``tb-rxc-bank``,
       ``tb-rxc-burst``, ``tb-top-bank``, ``tb-top-burst``.
   * - R5
     - Admission of each lane depended on earlier lanes in the same cycle,
       a loop of about 10 ns.
     - serious
     - Ranks are taken a stage early against lagged occupancy less a
       reserve.
     - ``make synth`` (sx_itr slack, see the README).
   * - R6
     - After a flush, an early restart reuses the syndrome set of a
       superframe still iterating.
     - serious
     - A set passes on only when a superframe completes unflushed.
     - ``tb-rxc-flush`` (flushed superframes followed by a restart at the
       next superframe start).
   * - R7
     - A superframe containing a slip was decoded with shifted data.
     - serious
     - The decision for superframe n waits for the FAS of frame 0 of n+1.
     - ``test-aln`` and ``test-xchk`` slip in each frame, ``tb-top-slip``.
   * - m1
     - Inputs before the synchronized reset release were dropped.
     - minor
     - Reset ends two edges after rst_n is sampled high.
     - ``tb-top-reset`` and ``test-csr`` (a word and an APB access in the
       first cycle after reset ends).
   * - m2
     - One control shadow per direction let a register write split a
       superframe.
     - minor
     - Each superframe carries the control word captured at its start.
     - ``tb-top-toggle``, ``test-enc`` toggle, ``test-xchk`` (TX_FEC_EN
       written at the sampling edge and one edge later).
   * - m3
     - Sparse valid puts a read and a write on one single-port macro.
     - minor
     - One-word write buffer with forwarding.
     - ``test-dat`` and ``test-enc`` gap patterns.
   * - m4
     - The latency ceiling ignored buffer reuse at full valid.
     - minor
     - D and D_enc are bounded by capacity, checked at elaboration.
     - ``make params`` and the elaboration check in sx_itr, full-valid
       runs.
   * - m5
     - A 24-input popcount added to a counter in one cycle.
     - minor
     - The popcount is registered before the add.
     - ``make synth`` (sx_csr slack).
   * - S1
     - Words 0 to 31 arrive, valid stays low until the read of word 0, then
       stays high. With contiguous 64-word macros every write meets a read
       on one macro for 32 cycles and the one-word buffer overflows.
     - serious
     - Consecutive words alternate between the two macros of a pair, so a
       blocked write completes on the next cycle.
     - ``test-dat`` and ``test-enc`` resume-after-pause cases.
   * - S2
     - A client payload holding the FAS pattern in the first word of a
       frame was taken as a slip and flushed a healthy superframe.
     - serious
     - In frame, slips are judged only by bit errors at the expected FAS
       position (6 or more of 48). Other offsets serve reacquisition only.
     - ``test-aln``, ``test-xchk`` (rx_emulation) and ``tb-top-fas_emul``.
   * - S3
     - A superframe of 2,040 words shares its last macro with the next
       superframe's first words, so live writes meet flips.
     - serious
     - Superframes start on a pair boundary and the pointer moves to the
       next pair after the last word. D is bounded with the skipped
       addresses.
     - ``tb-rxc-gaps-sfgap`` (150 idle cycles after the first word of
       every superframe), and the sx_dat assertion that a flip never loses
       its port to a live write or a read-out.
   * - S4
     - sys_tx_valid pauses for 2,000 cycles after word 1,000 of a
       superframe and stays high otherwise. The first FEC field leaves at
       D_enc before the last information word has arrived, so the line
       carries a correctly framed superframe with the parity of two
       superframes earlier, and nothing reports it.
     - serious
     - The solve starts a fixed tail after the last word, each parity page
       has a ready flag that the FEC mux samples at the first FEC field,
       and a superframe that finds its page not ready is zero-filled,
       counted in CNT_TX_LATE and sets the TX_LATE alarm.
     - ``test-enc-late`` (the pause above, spans of SX_TX_LATE_SPAN and
       SX_TX_LATE_SPAN + 1, a late superframe with FEC off, a FEC-off
       superframe before a late one on its page), ``test-csr``
       (tx_late_timing) and the top-level test ``tb-top-txlate``.
   * - S5
     - The line stops after the last word of a superframe for more than
       2^14 cycles and resumes in frame. The 14-bit deadline time wraps, so
       the late decision makes the set pending with time apparently left,
       and the schedule places its flips in words of a later superframe. A
       superframe whose decision never arrives is neither decoded nor
       counted as flushed.
     - serious
     - Each set has a saturating down-counter loaded at the superframe
       start. A superframe still undecided at the flush point is flushed
       and its decision ignored. A schedule starts at the later of a fixed
       tail after the last word and a fixed latency after the decision, and
       the half-iterations and the scan that fit are decided once at its
       start.
     - ``tb-top-linestop-3000``, ``-17000``, ``-40000`` and ``-limits``,
       the same ``tb-rxc-linestop-*`` targets, ``test-itr`` (late and
       line-stop cases) and the assertions of ``sx_itr_deadline_chk`` (no
       step runs past the deadline of its set, and no superframe is both
       flushed and decoded).
   * - L1
     - A superframe at full valid followed by a 3,000-cycle line stop is
       flushed by the deadline, yet the draft guaranteed that a superframe
       within SF_MAX is never flushed and skips nothing.
     - serious
     - The guarantee covers a superframe whose 2,040 words and the word
       after them arrive within SF_MAX of its first word.
     - ``tb-rxc-linestop-3000`` and ``tb-top-linestop-3000`` (flushed),
       every CI test at the nominal and maximal gapping (nothing flushed or
       skipped).
   * - L2
     - The schedule started at syn_done, which moves by up to 56 cycles
       with the valid pattern of the last words, so the number of
       half-iterations that fit could not be predicted at the ports.
     - serious
     - The schedule starts at max(t2039 + SX_RX_START_TAIL, tE +
       SX_RX_START_LAT), and the half-iterations and scan that fit are
       decided once from the time left.
     - ``tb-rxc-linestop-limits`` and ``tb-top-linestop-limits`` (one half
       with its scan, no scan, nothing run), ``test-itr``.
   * - L3
     - A decision two edges before the deadline was in time at the ports
       but late inside sx_itr, and a tie could pulse the flush twice.
     - minor
     - SX_RX_FLUSH is stated at the ports, a tie goes to the flush, and a
       flushed superframe is counted once.
     - ``tb-rxc-linestop-limits`` (tE at SX_RX_FLUSH − 1 and at
       SX_RX_FLUSH), the ``sx_itr_deadline_chk`` assertions.
   * - L4
     - The drafted SX_TX_LATE_SPAN of 2,640 did not follow from its terms,
       so spans of 2,641 and 2,642 were late at the ports but carried
       parity.
     - minor
     - The span is derived term by term from the RTL (2,643).
     - ``test-enc-late`` and ``tb-top-txlate`` (spans of SX_TX_LATE_SPAN
       and SX_TX_LATE_SPAN + 1).
   * - L5
     - A page flag cleared only by a read stays set after a superframe
       with FEC off, so a late superframe two later finds it ready and
       sends stale parity.
     - minor
     - The flag is cleared when the mux passes the last FEC position,
       whatever TX_FEC_EN, and lateness is judged with FEC off too.
     - ``test-enc-late`` (a FEC-off superframe before a late one on its
       page), ``tb-top-txlate`` (a late superframe with FEC off).
   * - L6
     - The draft still promised parity whenever TX_FEC_EN was set, and
       counted a late superframe four edges before its first FEC field
       leaves.
     - minor
     - The transmit rule excludes late superframes, and the count is
       stated at edge t119 + D_enc.
     - ``test-csr`` (tx_late_timing), ``tb-top-txlate`` (CNT_TX_LATE and
       ALARM against the model).
   * - P1
     - Three flips pushed in one cycle into an empty flip queue: the one of
       rank 1 lands at edge n + 6, one edge after the bound n + 3 + 2(L +
       k) that the microarchitecture stated.
     - minor
     - The bound is corrected to n + 4 + 2(L + k), which the admission
       deadline and the sx_dat checker already used.
     - ``make formal`` (flip queue landing proof).
   * - T1
     - With 32 by 32 arrays in register files, the ilvsyn bench (its syn,
       rem and lint targets) and the sx_syn proof name no register file
       model, so they stop on a missing module.
     - serious
     - The ilvsyn Makefile names the register file models. The sx_syn proof
       needs none, because it runs at ROWS 32, whose two-word RAMs stay in
       flops. Every other build already named the models, and synthesis and
       layout take the macros from their Liberty as black boxes.
     - ``test-ilvsyn`` and its lint target, ``make lint``, ``make elab``,
       ``make formal``, ``make synth`` (sx_syn, sx_ilv and sx_enc alone).
   * - T2
     - The invariant checker and the sx_syn proof read the syndrome RAM as
       ``u_ram.g_flops.ram_array``, a scope that no longer exists for a 32 by
       32 array.
     - serious
     - sx_rxc_inv_chk reads bits 31 to 0 of the memory of the
       fakeregfile_32x46 model. The proof keeps its path, since its RAMs
       are still flops.
     - ``tb-rxc-ber``, ``tb-rxc-reset``, ``tb-rxc-linestop-limits``,
       ``tb-top-loop`` and ``tb-top-reset`` (every half-iteration boundary
       compared), ``make formal`` (sx_syn prove and cover).
   * - T3
     - The models drive a constant x on read data outside the cycle after
       an enabled read. In a proof that value is left to the optimizer
       rather than made free, so reliance on it could pass.
     - minor
     - Under FORMAL the models drive it from an undriven wire, which the
       proof flow turns into a free value in every cycle.
     - None in the tree, because no harness of ``make formal`` instantiates
       a macro model.
   * - T4
     - A user that takes read data in a cycle not following an enabled read
       sees a held word from flops but unknown data from a register file.
     - minor
     - None needed. The Horner start selects zero, cross updates always
       read, sx_ilv_rd masks the page it did not read, and sx_itr and
       sx_enc_solve use the data exactly two cycles after the request.
     - The Verilator benches, which give unread data a random value
       (``--x-assign unique``): ``test-ilvsyn``, ``test-enc``,
       ``test-enc-late``, ``test-xchk`` and the receive-core and top-level
       tests of T2.
   * - T5
     - The register file clock to output (218 ps) is two to three times that
       of a flop, which lengthens the Horner read-modify-write of
       sx_syn_lane. The 50 ps hold of the macro inputs at BC must be met at
       every driven input pin.
     - minor
     - None needed for setup. The worst path from a macro output, through
       the Horner step to a macro input, arrives at 676 ps as mapped. The
       224 new macros have 44 driven input pins each (the write mask and
       the padding bits are constant), about 9,900 pins that layout must
       check and buffer for hold, which has not been run.
     - ``make synth`` (sx_syn and sx_ilv alone, README).
   * - T6
     - A read and a write of one address at one edge return the old word in
       the simulation model only, and the register file Liberty does not
       state it.
     - minor
     - Stated in sx_ram_2p and in the microarchitecture (section 11), to be
       confirmed with the macro before sign-off.
     - ``test-dat`` (wrapper cases with same-address reads and writes
       against the model only).
   * - LI1
     - The transmit FIFO could not absorb sx_top's line_tx pattern or any
       clock offset. A superframe may take 2,040 to 2,550 cycles, so a
       16-entry FIFO started at 8 underflows after about 423 cycles at the
       slow end, a full-valid burst overflows it in 44 cycles, and a lane
       clock 100 ppm off drifts 8 entries in 183 µs even at an exact mean
       rate.
     - critical
     - The transmit lane clock is the timing master. sx_lif_tx drives one
       request strobe tx_req per lane cycle from a gray-coded lane cycle
       count, and the source uses it as its valid, so the FIFO sees tx_req
       delayed by a constant and absorbs only synchronizer jitter.
     - ``lif-li1`` (sx_top loop at −100 ppm with sys_tx_valid from tx_req,
       then the source paused), ``lif-li1-underflow`` (counted underflow
       and restart), ``lif-loop`` (+100 ppm over 20 superframes).
   * - LI2
     - Lane 2 slips one bit in steady traffic. Its markers come every four
       frames and loss needs five misses, so a quarter of every word is
       wrong for 16 to 20 frames and alignment returns 20 to 29 frames
       after the slip, against a bound of 12.
     - major
     - A marker found at the expected position within one lane word but at
       another bit offset is a slip. Lock is lost at once and that marker
       is the first hit of the new hunt.
     - ``lif-li2-slip-0`` to ``lif-li2-slip-3`` (slips of ±1 and ±64 bits on
       each lane, found at the next marker, realigned within the bound,
       counted).
   * - LI3
     - Output stops at a frame boundary and resumes a whole number of frames
       later with the FAS where sx_top expects it. sx_top counts valid words
       only and its MFAS flywheel rides over one wrong MFAS, so it decodes
       superframes that mix frames from two encoder superframes.
     - major
     - From any loss of alignment until it is regained, the receive output
       keeps the nominal word rate with fill words that carry no FAS, and
       aligned data resumes only after at least five frames of fill. The
       realign request in CTRL is removed.
     - ``lif-li3`` (a loss of alignment placed in each frame of a
       superframe in the sx_top loop).
   * - LI4
     - Scrambling is turned off at both ends. The lanes carry MFAS in
       clear, the lane aligner still removes the scrambler mask of 0xFF,
       reads 255 − m, and the rule of MFAS values 4 apart never holds.
     - major
     - The MFAS mask follows the descramble enable, and a change of that
       enable restarts the hunt on every lane.
     - ``lif-li4-scroff`` (scrambling off from reset),
       ``lif-li4-scrchange`` (the enable changed at both ends in traffic).
   * - LI5
     - Lane 1's recovered clock stops with its reset high. No marker
       position passes, so the five-miss rule never fires, lockstep reads
       stop, the other buffers fill after the lockstep read has started,
       and status shows aligned with no alarm.
     - major
     - A per-lane activity watchdog in the core domain declares a silent
       lane lost with its own alarm, and the deskew overflow rule applies
       after the lockstep read has started too.
     - ``lif-li5-stop`` (lane 1 clock stopped and restarted in traffic).
   * - LI6
     - A payload word of a healthy locked lane emulates the FAS in the word
       before its marker position. The lane declares a slip at once, drops
       lock, and the recombined stream loses alignment and sends fill for
       five frames.
     - major
     - A hit in the word before the marker position is only held as a
       candidate. It is discarded by a good marker at the locked offset and
       taken as the slip only when the marker is bad. A hit in the marker
       word at another offset is preferred to it.
     - ``lif-fas-near-0`` to ``-3`` (an exact FAS one word before, in and
       after a good marker of each lane, no slip), ``lif-fas-slip-0`` to
       ``-3`` (emulated FAS with a corrupted marker), ``lif-slip-bits-0`` to
       ``-3`` and ``lif-li2-slip-0`` to ``-3`` (slips by 1, 31, 63 bits and a
       word), all against the model. On the RTL before the fix
       ``lif-fas-near-*`` failed with a slip and a loss of alignment.
   * - LI7
     - A single lane reset (or the transmit lane reset) reaches the core
       side through a synchronizer that asserts at once. The flops of
       sx_lif_lane, of the receive FIFO read side, of the transmit FIFO
       write side and the tx_req register clear between clk edges while
       sx_lif_dsk, sx_lif_csr and the source, which stay out of reset,
       sample them on clk. Each is a reset-domain crossing.
     - major
     - The core side takes each lane reset as a level through sx_sync,
       reset by rst_n, so it asserts and releases on clk edges. The lane
       resets are timed as data into clk, and the synchronized resets by
       recovery and removal on clk.
     - ``lif-rst-lane-phase-0`` to ``-3`` and ``lif-rst-tx-phase`` (each
       reset at 12 phases of clk in traffic, an APB read in the first cycle
       after release, every word against the model), with the bound checker
       sx_lif_edge_chk, which failed on the RTL before the fix.
   * - Q1
     - BER 1e-3 at DEC_ENGINES 8: ten errors in rows 440 to 447, at most
       three in a row, are all read in one cycle. Six of their corrections
       lie in words 1,309 to 1,407 and share flip queue 21, and admission
       refuses the sixth because a flip queue took at most 5 pushes a
       cycle. With one half-iteration left the bit leaves uncorrected. A
       fixed reserve of 5 or 6 places also shrank the usable depth.
     - serious
     - Admission reserves the requests of the cycle before to the same
       bank and queue instead of a fixed count, a flip queue takes as many
       pushes as its room allows, and the bank FIFO write slots are sized
       per DEC_ENGINES (6 to 9).
     - ``tb-top-rowburst8``, ``tb-top-rowburst8-half`` (both failed on the
       earlier rule), ``tb-top-target4-long`` (1,002 superframes, 7 refused
       on the earlier rule, none now), ``sizing-itr``.
   * - Q2
     - DEC_ENGINES 5, an empty bank FIFO: eight corrections to it in one
       cycle and eight in the next are all admitted, and its count reaches
       15. The bound checker and the proof contract of the FIFO allowed at
       most 14, and the flip queue contract at most 5 pushes a cycle, so
       they would fire on legal behaviour and no longer prove the design.
     - serious
     - The checkers, the admission bench and the proof contracts state the
       new rule. A push fits behind the count of the cycle before plus the
       slots it used, and the FIFO proof runs enough lanes to fill every
       slot.
     - ``test-itr``, ``test-dat``, ``make formal`` (sx_itr_adm, sx_itr_xq,
       sx_dat_fq, sx_itr).
   * - Q3
     - The table of bank FIFO write slots came without sizing, and the
       sizing model still ran the earlier rule. Each extra slot widens all
       16 bank FIFOs.
     - minor
     - The sizing model runs the new rule over 20,000 superframes, and each
       entry is the smallest that keeps the expected refusals from the
       slot limit below 1e-6 per superframe at BER 1e-3 (microarchitecture,
       section 7).
     - ``sizing-itr``.
   * - Q4
     - DEC_ENGINES 8: twelve corrections to bank 5 are all refused for a
       full flip queue. In the next cycle five corrections to bank 5 find
       an empty FIFO, and the fifth is refused, because the reserve counts
       the refused requests too.
     - minor
     - None. It needs more requests to one bank in one cycle than the FIFO
       has slots, which is below 1e-7 per superframe at BER 1e-3, and the
       reserve stays an upper bound.
     - ``test-itr`` (the admission bench case with a reserve made of
       refused requests).
   * - Q5
     - BER 1e-3: superframes that the sizing model refuses in their first
       half-iteration are refused by the RTL too. At DEC_ENGINES 4 eight
       corrections of one read step cross into one bank and the eighth
       fails the 7 write slots. At DEC_ENGINES 8 about 30 corrections
       reach one flip queue or one bank FIFO within a few tens of read
       cycles and fail the room checks at depths 15 and 16. With one
       half-iteration left each refusal leaves a wrong bit.
     - serious
     - Write slots, both depths and the half-iteration drain are set per
       DEC_ENGINES (microarchitecture, section 7), so that the expected
       refusals of the first half-iteration stay below 5e-11 per
       superframe at every DEC_ENGINES. The drain grows at DEC_ENGINES 6
       to 8 so that the larger flip queues still land in time.
     - ``tb-top-refuse-a`` to ``-e`` and their ``-half`` twins (all ten
       failed on the earlier sizes), ``sizing-itr-bound``,
       ``sizing-itr-tail``.
   * - Q6
     - ITERATIONS 6, DEC_ENGINES 8, a late superframe with L = 1,700: a
       drain of 76 gives 12 half-iterations of 140 cycles and leaves 20
       cycles, too few for the scan, while the unit reference, the
       elaboration sweep and the legal-pair script still took a drain of
       64 and expected the scan.
       No test ran a late superframe at DEC_ENGINES 8.
     - serious
     - The model, the unit reference and both scripts read the drain per
       DEC_ENGINES, and every top test checks that the model's SX_HALF
       equals the RTL's.
     - ``test-itr`` (late scenario at ITERATIONS 6, DEC_ENGINES 8),
       ``make params``, ``elab-itr``.
   * - Q7
     - With the first drain values the landing bound of the flip queue
       equalled ITR_OFFER_LEFT at DEC_ENGINES 6 to 8 (48, 50 and 56
       cycles). One more engine pipeline stage would then reject every
       pair at those DEC_ENGINES, and at ITERATIONS 6 and DEC_ENGINES 6 no
       more drain fits the budget.
     - minor
     - The flip queue at DEC_ENGINES 6 holds 21 entries, and the drain is
       70 at DEC_ENGINES 7 and 76 at 8, which leaves at least one cycle of
       margin at every DEC_ENGINES (microarchitecture, section 7.2).
     - elaboration check of sx_itr, ``make params``.
   * - Q8
     - At 214,000 superframes a second, 5e-11 refusals per superframe is
       0.93 expected refusals a day, so the limit alone does not make a
       refusal in a day unlikely.
     - minor
     - None to the limit, which is the specification's. The computed
       figure at the chosen sizes is at most 1.2e-12 per superframe, 0.02
       a day, at every DEC_ENGINES.
     - ``sizing-itr-bound``.
