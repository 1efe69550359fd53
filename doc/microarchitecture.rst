==============================================================================
Sardonyx-FEC microarchitecture
==============================================================================

1 Units and data flow
=====================

The receive path is sx_aln_rx, then sx_ilv (receive instance) and sx_syn,
which accumulate the syndromes of each superframe, sx_itr with its
DEC_ENGINES sx_bdc engines, which runs the iteration schedule, and sx_dat,
which delays every word by a constant and applies the bit flips. The
transmit path is sx_aln_tx and sx_enc, which holds its own sx_ilv and sx_syn
in remainder mode. sx_csr holds the registers and counters. Every unit runs
on the one clock and the synchronized active-low reset ``rst_sync_n``.

Geometry, field and timing constants are in ``rtl/include/sx_geom.vh``,
``sx_field.vh`` and ``sx_params.vh``. Constant tables are generated into
``rtl/tables/`` by ``scripts/gen_tables.py``. Signals are prefixed with the
unit that drives them.

2 Common conventions
====================

A matrix constant M of R output bits by C input bits is a localparam
[R*C-1:0], where out[k] = ^(M[C*k +: C] & in). Bit k of a polynomial word
is the coefficient of x^k. Row numbers, column numbers and positions follow
the code definition. Multi-lane buses pack lane k at [W*k +: W].

3 sx_aln_rx
===========

The receive aligner turns line words at any byte offset into aligned words,
one for each line word, exactly SX_ALN_RX_LAT cycles later. Its outputs are
listed in the following table.

=====================  =====  ================================================
Signal                 Width  Meaning
=====================  =====  ================================================
aln_rx_valid           1      line_rx_valid delayed by SX_ALN_RX_LAT
aln_rx_data            256    realigned word
aln_rx_sof             1      first word of a frame, while in frame
aln_rx_sfs             1      first word of a superframe
aln_rx_sf_end          1      decision for the superframe that just ended
aln_rx_sf_ok           1      the superframe may be decoded
aln_rx_oof             1      out of frame (level)
aln_rx_lof             1      loss of frame (level)
aln_rx_mfas_lock       1      multiframe locked (level)
aln_rx_slip            1      pulse, a slip was detected
aln_rx_lom             1      pulse, MFAS lock was lost
=====================  =====  ================================================

A superframe is always exactly 2,040 valid words and superframes never
overlap. aln_rx_sf_end is asserted with the first valid word after the
2,040th word of each superframe, whatever the state of the aligner, so it
may coincide with the aln_rx_sfs of the next superframe. The aligner never
asserts aln_rx_sfs while a superframe is in progress.

The offset in force is held in eleven copies. One serves the frame search,
the tail of the FAS error count and the realign shifter, six select the
counts of the six FAS bytes, and four select the two halves of the MFAS byte
from the current and the previous word. A single offset register drove 182
select inputs and missed the clock by 272 ps as mapped.

4 sx_ilv
========

The interleaver (parameter TX = 0 receive, 1 transmit) takes aligned words
and gives the syndrome lanes one 32 by 32 sub-block every two cycles.

Inputs are ilv_in_valid, ilv_in_data[255:0], ilv_in_sfs, ilv_in_sf_end and
ilv_in_sf_ok (the aln_rx or aln_tx outputs). Outputs are listed in the
following table.

=====================  =====  ================================================
Signal                 Width  Meaning
=====================  =====  ================================================
ilv_seg_valid          1      one cycle of segments
ilv_seg_set            1      syndrome set of the superframe
ilv_seg_group          5      column group g, 31 first, 0 last
ilv_seg_first          1      first cycle of the superframe (group 31)
ilv_seg_last           1      last cycle of the superframe (group 0)
ilv_seg_hor_row        9      first of the 16 horizontal rows
ilv_seg_hor_data       512    lane k: row hor_row+k, bit j = column 32g+j
ilv_seg_slp_row        9      first of the 16 slope rows
ilv_seg_slp_data       512    lane k: slope row slp_row+k, bit j = column 32g+j
ilv_sf_start           1      pulse, a superframe was opened
ilv_sf_set             1      set given to the opened superframe
=====================  =====  ================================================

Rows hor_row to hor_row+15 always fall in 16 different banks (bank = row
mod 16), and so do the slope rows. Each group is presented in 32 cycles,
every row of both codes once. The receive instance stores the FEC fields
and presents groups 1 and 0 after group 2. The transmit instance presents
groups 1 and 0 as zeros. Fill columns 1020 to 1023 are presented as zeros.

A set passes to the next superframe only when the superframe that held it
ended with aln_rx_sf_ok. The set rule is applied at ilv_in_sfs, with the
decision that arrives in the same cycle. The first superframe after reset
takes set 0.

The page store has two information pages and, in the receive instance, a
two-page FEC store, in 16 banks of 64 by 32 bits. Each bank is one 32-word
sx_ram_2p per page, so a store holds 32 register files. An entry at column c of
sub-block b is placed in bank (b − c) mod 16. The skew is a difference and
not a sum, because one FEC word can end one column and start the next, and
a sum would put two of its entries in one bank. Each group leaves in 32
consecutive cycles, with gaps between groups allowed. At 100 % valid the
last segment of a superframe leaves 94 cycles after its last word and
syn_done follows 3 cycles later (97 against the budget of 160), and the
superframe boundary leaves 8 cycles of slack before group 29 reuses its
page.

5 sx_syn
========

sx_syn (parameter MODE = 0 syndrome, 1 remainder) holds two sets of 2 × 512
words of 32 bits in 64 banks (set, code, bank = row mod 16), each a
32-word 1R1W RAM behind ``sx_ram_2p`` in one fakeregfile_32x46.

Horner port. Every ilv cycle reads the 32 rows it names in the set it
names, applies S ← STEP(S) ⊕ SEG(segment) and writes them back (group 31
starts from zero). Syndrome mode gives the words of the code definition.
Remainder mode gives pH and pS. syn_done (with syn_done_set) pulses once
when the last row of a superframe is written.

Iteration ports. All act on the set named by syn_set, on lane L = code·16
+ bank, and the row on lane L must lie in bank L mod 16. Remainder mode
uses only the read port.

============================  =====================================================
Port                          Behaviour
============================  =====================================================
read (own and scan)           per bank: valid, row, code → data SX_SYN_RD_LAT later
write-back                    per bank: valid, row, code, data (full word)
cross update                  per bank: valid, row, code, delta. Read-modify-write
                              with bypass, so back-to-back updates of one row add
============================  =====================================================

A read and a write of one row of one bank in one cycle return the old word.
A write-back at edge n is seen by a read at edge n+1, and a cross update at
edge n by a read at edge n+1 (the contract for sx_itr is n+3). Updates on
one lane take effect in the order they were requested.

6 sx_bdc
========

One syndrome word in per cycle and one result out exactly SX_BDC_LAT cycles
later.

=====================  =====  ================================================
Signal                 Width  Meaning
=====================  =====  ================================================
bdc_in_valid           1      word present
bdc_in_code            1      0 horizontal, 1 slope
bdc_in_syn             32     syndrome word
bdc_in_tag             TAG_W  passed through
bdc_out_valid          1      result present
bdc_out_tag            TAG_W
bdc_out_code           1
bdc_out_fail           1      word fails, no correction
bdc_out_cnt            2      number of corrections (0 on fail)
bdc_out_pos            3×10   column J of each correction
bdc_out_own            3×32   syndrome contribution to the own row
bdc_out_cross          3×32   contribution to the crossing row of the other code
=====================  =====  ================================================

Slots 0 to cnt−1 are valid, in increasing column order.

sx_bdc is a top without logic over two leaf modules, which divide the
pipeline after stage 7. Both leaves include ``rtl/include/sx_bdc.vh``, which
holds the widths they share and the GF(2^10) and logarithm arithmetic, and
the generated tables of ``rtl/tables/sx_gf_tables.vh``. The leaves are
listed below.

==========  =======  =========================================================
Leaf        Stages   Content
==========  =======  =========================================================
sx_bdc_loc  1 to 7   syndrome products, logarithms, locator case, normalized
                     roots from the tables, error locators
sx_bdc_pos  8 to 12  positions, residue check, column ranking, contribution
                     words, output registers
==========  =======  =========================================================

sx_bdc_pos takes the logarithm of each locator X for its column j and one
antilog for the value Y of the mirrored column 1019 − j. The S3 and S5
parts of the contribution words are then X^3, X^5, Y^3 and Y^5, formed by
multiplication in GF(2^10), so each slot holds two tables.

The signals between the leaves are given in the following table. Each is
driven by a register of sx_bdc_loc and registered again in sx_bdc_pos after
at most one table look-up, so the split adds no cycle and SX_BDC_LAT stays
12.

=================  =====  ===================================================
Signal             Width  Meaning
=================  =====  ===================================================
bdc_valid_s7       1      word present
bdc_code_s7        1      0 horizontal, 1 slope
bdc_tag_s7         TAG_W  passed through
bdc_res_s7         2      residue bits of the input syndrome word
bdc_x_s7           3×10   error locators of slots 0 to 2
bdc_roots_s7       2      number of locators
bdc_roots_ok_s7    1      every root of the locator polynomial was found
=================  =====  ===================================================

7 sx_itr
========

sx_itr runs the schedule on the set whose superframe was decided ok and not
bypassed. Every half-iteration lasts SX_HALF cycles (⌈512/DEC_ENGINES⌉ read
cycles plus SX_HALF_DRAIN), and the final scan SX_SCAN_CYCLES. Every
correction is mapped to its data address (word of the superframe and bit)
and to its crossing row. Admission is the only drop point.

Outputs to sx_dat are up to 3·DEC_ENGINES flips a cycle, each (valid,
superframe base pair, word 0 to 2039, bit 0 to 255, code). sx_dat returns
its per-macro queue occupancy a cycle late.

A set is final only when every superframe opened on it has delivered its
syn_done, since a flushed superframe can still be accumulating when the next
one opens on the same set. RX_BYPASS is captured at ilv_sf_start and the
base pair one cycle later, when sx_dat reports it.

Reads alternate between rows 0 to 255 and rows 256 to 511, DEC_ENGINES
consecutive rows a cycle, so that the flips of one cycle spread over all 32
flip queues. The row offset of a data address needs ⌊n/239⌋, which is taken
by an exact reciprocal multiply. Only words with at least one admitted
correction are written back. A correction that its bank FIFO accepts and
its flip queue refuses leaves an empty FIFO slot, which is popped without an
update.

The write slots, both queue depths and the drain of a half-iteration are
taken by DEC_ENGINES from the tables of ``sx_params.vh`` and are given in
the following table. The drain grows at DEC_ENGINES 6 to 8, where the read
steps are shortest, so that a flip admitted at the last place of a full
queue still lands inside its half-iteration (section 7.2). At DEC_ENGINES 2
and 3 the write slots equal the lanes, and the slot check never refuses.

===========  ===========  ========  ========  =============  =======
DEC_ENGINES  XQ_PUSH_MAX  XQ depth  FQ depth  SX_HALF_DRAIN  SX_HALF
===========  ===========  ========  ========  =============  =======
2            6            16        16        64             320
3            9            17        17        64             235
4            10           18        20        64             192
5            11           21        20        64             167
6            11           22        21        66             152
7            12           24        23        70             144
8            12           27        26        76             140
===========  ===========  ========  ========  =============  =======

The sizes follow from the first half-iteration. At BER 1e-3 it offers 0.94
corrections per row read and the second 0.09, and no later one refused in
the sizing model. Its rows are independent on a binary symmetric channel,
and the corrections of a row depend on the errors of that row only. Rows
of up to three errors are corrected exactly, and rows of four or more
miscorrect at the rate measured with the decoder of the unit reference
(about 4.2 %, nearly always in three positions). ``make -f
dv/units/itr/itr.mk sizing-itr-bound`` follows each bank FIFO and flip
queue alone over the cycle state of the admission rule, with arrivals from
these row distributions and miscorrected positions spread over the row.
Up to the first refusal of a superframe every queue holds what its copy
alone holds, so the summed chance of a refusal of the copies bounds the
chance that a superframe refuses any correction. The results at BER 1e-3
are listed below, as expected refusals per superframe.

===========  ===========  =======  =======  =======  ==================
DEC_ENGINES  Write slots  XQ room  FQ room  Sum      Chance of refusal
===========  ===========  =======  =======  =======  ==================
2            0            7.8e-20  8.4e-20  1.6e-19  1.5e-19
3            0            4.6e-17  4.1e-17  8.7e-17  7.6e-17
4            4.0e-14      3.0e-15  1.6e-17  4.3e-14  4.3e-14
5            2.0e-14      1.1e-15  7.0e-15  2.8e-14  2.7e-14
6            4.4e-13      3.5e-14  1.5e-13  6.3e-13  5.9e-13
7            7.9e-14      1.6e-13  4.3e-13  6.8e-13  5.3e-13
8            6.5e-13      2.3e-13  2.8e-13  1.2e-12  9.9e-13
===========  ===========  =======  =======  =======  ==================

Every figure is below the 5e-11 of the specification, and the target fails
the run if any is not. At BER 5e-4 the sum is at most 5.4e-16 and at 1e-4
at most 8.4e-24. The same computation at the earlier sizes (depths 16 and
15, write slots 6 to 9) gives 4.45e-6 at DEC_ENGINES 8, against 68
refusals in 16,000,000 drawn first half-iterations (4.3e-6) measured on
them. The figures rest on two limits, which are stated here. Miscorrected
positions are taken as spread over the row, which the measured pairs
support (two wrong positions of one row share a bank or a flip queue as
often as two random positions do). If every miscorrected position were put
on the queue under study, the sum would be 1.1e-10 to 3.9e-8 and miss.
After the first refusal of a superframe the queues no longer follow their
copies, so the expected count is exact only up to it. The later
half-iterations are not computed. In the full schedule of 20,000
superframes (``sizing-itr``) they refused none and reached at most place 6
of a bank FIFO and place 5 of a flip queue.

``sizing-itr-tail`` draws first half-iterations row by row from the
decoded superframes, 2,000,000 at each DEC_ENGINES (about 80 minutes on 3
cores), and none refused. ``sizing-itr-check`` sets the computation, fed
the same decoded rows, beside the drawn position tails at the 134 places
with at least 100 offers. 14 of them lie more than two standard errors
off, as nested tails do. The largest, at place 3 of the bank FIFO at
DEC_ENGINES 4, is 0.1 % above the computation (4.1 standard errors), and
8,400,000 more draws fell 1.4 standard errors below it, so it is taken as a
fluctuation, though it was not explained. At the earlier sizes
``sizing-itr-tail-old`` drew 2 refusals at DEC_ENGINES 8 in 2,000,000,
where the computation expects 8.9.

Every entry of a cross-bank FIFO decodes its write slot from its own copy
of the write pointer. A single pointer flop drove 377 inputs and left the
unit 1,013 ps short of the clock as mapped.

7.1 Deadlines and starts
------------------------

Deadlines are kept per set by a down-counter loaded at ilv_sf_start and held
at zero once it gets there, so no deadline can wrap back into range however
long the line stops. After edge e the counter of a superframe holds t0 +
SX_RX_DEADLINE − e, where t0 is the edge that samples its first word on
line_rx. sx_itr counts the aln_rx_valid words from aln_rx_sfs to find word
2,039, and a tail counter started there runs the start tail. The timing of
the start, measured at the sx_itr inputs, is given in the following table.

==================================  =============================================
Event                               Edge
==================================  =============================================
word 0 with aln_rx_sfs sampled      t0 + SX_ALN_RX_LAT
ilv_sf_start sampled, counter load  t0 + SX_ALN_RX_LAT + 1, loaded with 4,733
word 2,039 sampled                  t2039 + SX_ALN_RX_LAT
tail flag set                       t2039 + SX_ALN_RX_LAT + 156
aln_rx_sf_end sampled, wait flag    tE + SX_ALN_RX_LAT
flush point                         t0 + SX_RX_DEADLINE
pick (both flags set, set final)    tS − 1
first half-iteration starts         tS
==================================  =============================================

The open superframe is flushed at the flush point when it is still
undecided, which is where its counter reads 1 or less. The flush point is
the deadline itself, because the decision reaches sx_itr SX_ALN_RX_LAT
edges after tE. itr_flushed pulses once, the superframe is closed as not ok
and a later aln_rx_sf_end for it is ignored. A decision that meets the
flush point in one cycle loses to it. syn_done always comes before the tail
ends (97 cycles after the last word at 100 % valid, against 156), so the
start never waits for it, and an assertion checks it. The set is still
required to be final, so a late syn_done would delay the start rather than
decode partial syndromes.

At the pick the counter reads L + 2, and n and the scan are decided once
there against the constants k·SX_HALF + 2 and k·SX_HALF + SX_SCAN_CYCLES +
2. The n half-iterations then run back to back and the scan follows when it
fits, so every step ends at or before the deadline. The skipped steps pulse
sched_skip once each in the cycles after tS, beside the run. A schedule with
nothing to run waits for its last skip pulse and then pulses itr_decoded.
At most one set waits for a start at a time, and the sequencer is idle by
then, because a schedule ends at least 160 cycles before the next tS.

The counter events are timed as follows. itr_flushed pulses one cycle
after aln_rx_sf_end with sf_ok low, bypassed or not, or one cycle after the
flush point. itr_decoded pulses at the end of every schedule, and
itr_scan_valid with it when the scan ran. itr_drop_cnt is registered two
cycles after the admission decision.

7.2 Admission
-------------

Every correction that leaves the map stage is offered to admission, which
decides it two cycles later. Its bank rank rb and queue rank rq are the
numbers of earlier valid lanes of the same cycle with the same crossing
bank and the same flip queue. The count C of its bank FIFO and the level L
of its flip queue are those of the cycle after the offer. The reserves pb
and pq are the numbers of valid lanes of the cycle before, admitted or not,
with the same bank and the same flip queue. The correction is admitted
exactly when all of the following hold, and it is otherwise refused and
counted.

=====================  ===========================================================
Check                  Admitted when
=====================  ===========================================================
FIFO write slots       rb < XQ_PUSH_MAX
FIFO room              C + pb + rb < XQ depth
queue room             L + pq + rq < FQ depth
=====================  ===========================================================

C and L do not show yet the pushes of the corrections decided one cycle
earlier, and those are at most pb and pq. The reserve therefore follows the
load of the cycle before, rather than a fixed count, and a flip queue takes
as many corrections in one cycle as its room allows. sx_dat counts its
ranks and levels in 5 bits, because at most the FQ depth of them (26 at
DEC_ENGINES 8) can be admitted in one cycle. XQ_PUSH_MAX and both depths
are taken by sx_itr from the tables for its DEC_ENGINES (section 7), and
sx_rxc passes the FQ depth to sx_dat. Elaboration stops when a depth does
not fit its 5-bit count.

The specification drops and counts a correction that cannot be applied
inside its half-iteration, and never delays it. Admission has no check on
the time left, because the room checks already keep every admitted
correction inside its half-iteration. A cross update at FIFO place p (at
most the XQ depth less one) is readable p + SX_XQ_LAND_LAT cycles after the
decision. The 6 cycles of SX_XQ_LAND_LAT are the push, the pop register,
the read-modify-write and the read-back contract of sx_syn. A flip at
queue place p (at most the FQ depth less one) lands within SX_FQ_LAND_LAT
+ SX_FLIP_CYCLES·p cycles, which is the landing bound of section 8 from
the push one cycle after the decision. The latest landings are therefore
ITR_XQ_LAND_MAX = SX_XQ_LAND_LAT + XQ depth − 1 and ITR_FQ_LAND_MAX =
SX_FQ_LAND_LAT + SX_FLIP_CYCLES·(FQ depth − 1) cycles after the decision,
23 and 44 at DEC_ENGINES 4.

A row read in step s of a half-iteration is decided ITR_RANK_LAT = 19
cycles later (request, two cycles of RAM latency, engine input, SX_BDC_LAT,
two map stages and the rank stage), with SX_HALF − s − 19 cycles left. The
last read step is ITR_READ_STEPS − 1, so every decision has at least

   ITR_OFFER_LEFT = SX_HALF − (ITR_READ_STEPS − 1) − ITR_RANK_LAT

cycles left. sx_itr stops elaboration, beside the schedule budget check,
when ITR_OFFER_LEFT is below ITR_XQ_LAND_MAX or ITR_FQ_LAND_MAX. A change of
the engine latency, the drain, a queue depth or the flip timing that could
let an admitted correction land after its half-iteration is therefore
rejected rather than built. ITR_OFFER_LEFT and its margin over the larger
bound for every legal pair are given in the following table. They do not
depend on ITERATIONS or ROWS.

===========  ==========  =======  ==========  ==============  ======
DEC_ENGINES  ITERATIONS  SX_HALF  Read steps  ITR_OFFER_LEFT  Margin
===========  ==========  =======  ==========  ==============  ======
2            2           320      256         46              10
3            2 to 3      235      172         45              7
4            2 to 4      192      128         46              2
5            2 to 5      167      104         45              1
6            2 to 6      152      86          48              2
7            2 to 6      144      74          52              2
8            2 to 6      140      64          58              2
===========  ==========  =======  ==========  ==============  ======

At DEC_ENGINES 3 and 5 the read steps exceed the read cycles by one, which
costs one cycle of margin. The flip queue bound is the larger at every
DEC_ENGINES. The bound checker of sx_itr asserts at every decision that at
least the larger landing bound and at least ITR_OFFER_LEFT cycles are left.

7.3 Reduced row count
---------------------

sx_itr and sx_dat take the parameter ROWS (default 512) for formal proofs
and reduced layouts. It must be a power of two from 32 to 512, and any other
value stops elaboration. The read cycles of a half-iteration
(⌈ROWS/DEC_ENGINES⌉) and so SX_HALF and the budget check, the two read
blocks of ROWS/2 rows, the ROWS/16 scan reads, the superframe length of the
data buffer pointer and the pair skips of the latency check follow ROWS.
Row fields keep their 9 bits and there are still 32 flip queues, so the
ports do not change. At 512 rows the elaborated cells are those of the
fixed design.

Below 512 rows the layout is reduced as follows. The sub-block difference
of the slope map is taken modulo ROWS/32. Bit k of the information field
in transmission order is row k mod ROWS of column 1019 − ⌊k/ROWS⌋, and bit
k of the FEC fields is row k mod ROWS of column 63 − ⌊k/ROWS⌋, so a
superframe holds ROWS/32 OTU rows of 255 half-words (255 words at 64 rows,
128 words at 32 rows with the last half-word unused). At 512 rows these
rules are those of the code definition. A reduced superframe spans fewer
pairs of the data buffer and uses only 4 (64 rows) or 2 (32 rows) of the
32 flip queues, so it refuses corrections at error loads that the full
layout takes without refusal.

8 sx_dat
========

sx_dat writes every valid aligned word into a circular buffer of 6,144
words and reads it out exactly SX_DAT_DELAY cycles later. The buffer is 48
pairs of 64 by 256 single-port macros. Address a (0 to 6143) is in macro
2·⌊a/128⌋ + (a mod 2), row ⌊(a mod 128)/2⌋, so consecutive words alternate
between the two macros of a pair and a write that meets a read on one macro
completes one cycle later from a one-word write buffer.

Every superframe starts on a pair boundary, and the pointer moves to the
next pair boundary after the last word of a superframe, so the 16 pairs of
a superframe hold no other word. The base pair of each superframe is
reported to sx_itr. Word w of a superframe is at address base·128 + w.

Flips go through a queue per macro (read, XOR, write). Each completed flip
reports its code and the old value of the bit for the counters. A flip
pushed at edge n with reported level L and rank k lands by edge
n + 4 + 2(L + k). The valid, sof and
superframe-start delay line is packed 16 cycles a word into a 298 by 48
sx_ram_2p, and its output is held at zero until every word has been written
once after reset. The write buffer is never read from, because a buffered
word is read out about 4,795 cycles after it is buffered, and an assertion
checks that no read-out addresses it.

The lane ranks and entries in front of the flip queues are registered in
eight copies, one for each group of four queues, because a single copy
drove 426 storage inputs. Each bank decodes its flip mask in the read
cycle of a flip into two one-hot registers of 16 bits, one for each half
of the bit index. The write cycle that follows uses them while the bit
register still holds the same bit. Decoded from the bit register itself,
the mask put 266 loads on each bit. These were the paths of −1,054 ps and
−949 ps as mapped.

Each bank registers its own request for the write buffer from its read-out
and write hits a cycle ahead, and the buffer word is loaded under eight
copies of the defer flag, one for each group of twelve banks. A single flag
gated the buffer request of all 96 banks and the 256 enables of the buffer
word, and spent 829 ps on its own output as mapped. The input valid is held
in eight copies in the same way, one for the write hits and the 32 data
enables of each group, because the single flop then led the worst path of
sx_dat (+158 ps as mapped, 887 ps on its own output).

9 sx_enc
========

The encoder's timeline carries valid, superframe start and the captured
FEC enable through a 3,323-cycle delay line (sx_dat_dly). The parity pages
share eight 32 by 256 banks of sx_ram_2p with the page as the top address
bit, and each bank word holds one sub-block by eight columns, placed in bank
(sub-block + column group) mod 8. The solve takes SX_ENC_SOLVE_LAT = 519
cycles from its start to the last page write. Measured against t0, the
edge that samples the first word of a superframe on sys_tx, a superframe
within SF_MAX has its page complete by t0 + 3,230 at the latest, and the
flag sample that decides its first FEC field is taken no earlier than
t0 + 3,443.

The solve of a superframe starts SX_ENC_TAIL = 160 cycles after the input
register of sx_enc samples its last word, not at syn_done, so the page is
complete a fixed time after the last word and the late rule of the
interface specification is exact at the ports. A word counter at the input
finds the last word and a down-counter times the tail. The solver takes
this start on its syn_done port, together with the set of the last
syn_done. syn_done always comes earlier (97 cycles after the last word at
100 % valid, and before it when the line pauses among the FEC words of the
last OTU row), and an assertion checks it.

Each page has a ready flag in sx_enc_par, set by the last tile write of a
solve and cleared when the FEC mux passes the last FEC position of the
superframe that used the page, whether FEC is on or off. The mux registers
the flag of its page every cycle, and the sample it holds at the first FEC
field (the lower half of word 119) decides for the whole superframe. A
superframe that finds its page not ready reads nothing from the page, has
every FEC field zero-filled and raises enc_tx_late for one cycle together
with its word 119 on line_tx, so sx_csr sees the event at t119 + D_enc.

sx_enc holds its own sx_ilv (TX = 1) and sx_syn (remainder mode), the psum
step and the q solver (q = B·psum, one sub-block row group at a time over a
rotating sub-block register, at most 512 cycles a superframe), P = pH +
MH·q, two parity pages written by row and read by column, a circular delay
buffer of 4,096 words in eight pairs of 256-word single-port macros with
the same even and odd interleave and write buffer as sx_dat, and the FEC
mux. Every word leaves exactly SX_ENC_DELAY cycles after it enters. Each
of the 32 remainder lanes is read from its own copy of the read sequence
and its own request register, because one request shared by all lanes is
merged by synthesis into a single read-enable flop per set with more than a
thousand loads.

10 sx_csr
=========

The APB slave, status, sticky alarms and the counters of the interface
specification. The live control bits go to the units that act on them, and
each captures its own copy at the start of every superframe (sx_itr for
RX_BYPASS, sx_enc for TX_FEC_EN), so the captured word travels with the
superframe. The receive aligner keeps a 510 by 32 search history in
sx_ram_2p, one entry for each word slot of the frame period.

The APB decode is registered at the first edge of the access phase, so
psel, penable, pwrite and paddr reach only a small decode into flops, and
the transfer completes at the second edge with pready high. Every write
strobe and the read select come from those flops. CTRL and LOF_FRAMES are
held once for read-back and once more for each receiving unit (sx_enc,
sx_rxc and sx_aln_rx). All copies are written at the same edge, so the
capture edges are unchanged, and no reset gating sits between a copy and
its port. In the linked timing run before this change, penable missed the
clock by 815 ps through the decode and a control register by 437 ps into
sx_aln_rx.

11 RAM wrappers
===============

Every RAM sits behind ``sx_ram_2p`` (one read and one write port) or
``sx_ram_sp`` (one port). Both return read data one cycle after an enabled
read, and the data is defined only in that cycle. A read and a write of one
address of sx_ram_2p at one edge return the old word. Every user takes read
data only in the cycle after its own enabled read. The Horner start of
sx_syn_lane selects zero instead of the read word, and sx_ilv_rd masks the
page it did not read.

sx_ram_2p chooses flops or register file tiles from its shape, as given in
the following table.

=================================================  ===========================
Shape                                              Implementation
=================================================  ===========================
fewer than 32 words and at most 4,096 bits         flops and a read mux
32 words or more and at most 512 bits              flops and a read mux
32 words or more and more than 512 bits            register file tiles
more than 4,096 bits                               register file tiles
=================================================  ===========================

The tile is fakeregfile_32x46 up to 32 words, fakeregfile_64x64 up to 64
words and fakeregfile_128x64 above. Tiles are placed side by side for the
width, with unused data bits written as zero, and stacked for the depth,
with a registered row select on the read side.

Note that the register file Liberty states no read-during-write behaviour.
The old word on a read of the address being written is a property of the
simulation models only, and it must be confirmed with the macro before
sign-off.

sx_ram_sp takes the two platform SRAM shapes (64 by 256 and 256 by 256) and
flops up to 4,096 bits, and any other shape stops elaboration. Its two users
(the data buffer and the encoder delay buffer) are both on SRAMs. The
register files have separate read and write ports, so the rule of sx_ram_2p
has no single-port counterpart.

The macros of sx_top are listed in the following table. They were counted
by Yosys on the elaborated design after ``hierarchy``, the front end of
``make elab``.

==================  =====  ====================================================
Macro               Count  Users
==================  =====  ====================================================
fakeregfile_32x46   272    sx_syn, 64 in each of 2 instances. sx_ilv_store,
                           32 in each of 3 stores (receive information and
                           FEC, transmit information). sx_enc_par, 8 banks of
                           6 tiles.
fakeregfile_128x64  9      sx_aln_rx history (4), sx_dat_dly of sx_dat (3),
                           sx_enc_buf timeline (2)
fakeram7_64x256     96     sx_dat_bank
fakeram7_256x256    16     sx_enc_buf
total               393
==================  =====  ====================================================
