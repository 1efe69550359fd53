==============================================================================
Sardonyx-FEC interface specification
==============================================================================

1 Overview
==========

sx_top holds one OTU4 transmit path and one receive path on one clock. The
transmit path inserts FAS and MFAS and the enhanced-FEC parity of the code
definition. The receive path finds the frame, decodes each superframe with
ITERATIONS iterations of horizontal and slope decoding and delivers the
corrected words. Both paths delay every word by a constant and never apply
backpressure.

2 Parameters
============

The top parameters are listed below.

============  =======  ======  ====================================================
Parameter     Default  Range   Meaning
============  =======  ======  ====================================================
ITERATIONS    4        2 to 6  full iterations (two half-iterations each)
DEC_ENGINES   4        2 to 8  syndrome words decoded per cycle
============  =======  ======  ====================================================

A pair is legal when 2·ITERATIONS·SX_HALF + SX_SCAN_CYCLES ≤ 1,880 cycles,
with SX_HALF = ⌈512/DEC_ENGINES⌉ + SX_HALF_DRAIN and SX_SCAN_CYCLES = 48.
SX_HALF_DRAIN is 64 at DEC_ENGINES 2 to 5, 66 at 6, 70 at 7 and 76 at 8.
An illegal pair stops elaboration. The legal pairs are given in the README.

3 Ports
=======

All ports are synchronous to the rising edge of clk, apart from rst_n.

=============  ===  =====  =========================================================
Port           Dir  Width  Meaning
=============  ===  =====  =========================================================
clk            in   1      clock, 533.3 MHz nominal
rst_n          in   1      asynchronous reset, active low
line_rx_data   in   256    received OTU word at any byte offset, bit 255 first
line_rx_valid  in   1      line_rx_data holds a word
sys_rx_data    out  256    decoded, aligned OTU word
sys_rx_valid   out  1      sys_rx_data holds a word
sys_rx_sof     out  1      first word of a frame within a superframe
sys_tx_data    in   256    aligned OTU word to encode
sys_tx_valid   in   1      sys_tx_data holds a word
sys_tx_sof     in   1      first word of a frame
line_tx_data   out  256    encoded OTU word
line_tx_valid  out  1      line_tx_data holds a word
psel           in   1      APB select
penable        in   1      APB enable
pwrite         in   1      APB write
paddr          in   12     APB byte address
pwdata         in   32     APB write data
prdata         out  32     APB read data
pready         out  1      APB ready, high in the second cycle of each access phase
pslverr        out  1      APB error, on unmapped addresses
=============  ===  =====  =========================================================

4 Timing
========

4.1 Latency
-----------

Latency is counted in rising edges. A word sampled on line_rx at edge n is
sampled by the system side on sys_rx at edge n + D, and a word sampled on
sys_tx at edge n is sampled on line_tx at edge n + D_enc. The valid outputs
are the valid inputs delayed by exactly D and D_enc edges, for every input
from the end of reset on.

=========  =====  ==========================================================
Constant   Value  Derivation
=========  =====  ==========================================================
D          4,800  at least SF_MAX (2,550) + syndrome tail (160) + schedule
                  budget (1,880) + one macro of read-out margin (64) +
                  aligner latency (2) = 4,656, at most the data buffer
                  (6,144 words) less the pair skips of three superframes
                  (3 × 135) and one pair (128) = 5,611
D_enc      3,328  at least SF_MAX (2,550) + encoder tail (160) + solve and
                  parity (576) + margin (64) − lead of the first FEC field
                  (119 words) + framer latency (1) = 3,232, at most the delay
                  buffer (4,096 words) less one macro (256) = 3,840
=========  =====  ==========================================================

D is 9.0 µs at 533.3 MHz, below the 14.0 µs limit.

The late-superframe limits of sections 5.4 and 6.1 are given below. Each is
exact at the ports, so a test can place an input on either side of it.

================  =====  ===================================================
Constant          Value  Meaning
================  =====  ===================================================
SX_RX_DEADLINE    4,736  edges from t0 to the read-out deadline (D less the
                         read-out margin of 64)
SX_RX_FLUSH       4,734  edges from t0 at or after which tE flushes its
                         superframe (SX_RX_DEADLINE less SX_ALN_RX_LAT)
SX_RX_START_TAIL  160    edges from t2039 to the earliest schedule start
                         (the syndrome tail)
SX_RX_START_LAT   4      edges from tE to the earliest schedule start
                         (aligner latency and two start stages)
SX_ENC_TAIL       160    edges from the edge at which sx_enc samples the
                         last word of a superframe (t2039 + 1) to the start
                         of its solve
SX_ENC_SOLVE_LAT  519    edges from the solve start to the last page write,
                         which sets the ready flag of the page
SX_ENC_FLAG_LAT   1      edges from the flag write to the first sample of
                         the flag by the FEC mux
SX_ENC_READ_LEAD  4      edges from the flag sample that decides a
                         superframe to t119 + D_enc
SX_TX_LATE_SPAN   2,643  largest t2039 − t119 of a transmit superframe that
                         is not late, D_enc less the framer latency and the
                         four constants above (3,328 − 1 − 160 − 519 − 1 −
                         4)
================  =====  ===================================================

4.2 Valid patterns
------------------

Any valid pattern is accepted on both inputs. Decoding and encoding are
defined when the 2,040 words of every superframe arrive within SF_MAX =
2,550 cycles of its first word (a mean valid duty of 80 % or more). The
nominal gearbox pattern is 9 valid cycles in every 11 (81.8 %). The
maximal gapping used by the tests is 2,040 valid cycles followed by 510
idle cycles, and 4 valid cycles in every 5. The duty is measured over each
superframe alone, from the edge that samples its first word to the edge
that samples its last. A superframe that takes longer than SF_MAX still
leaves at D (or D_enc), every word in place, but its decoding or encoding
may be cut short as sections 5.4 and 6.1 state.

4.3 Reset
---------

rst_n clears every control register, counter and delay line at once. Its
release passes through a synchronizer of SX_RST_SYNC_DEPTH = 2 stages. When
rst_n is sampled high at edge E0, the first edge at which any input is
accepted is E0 + 2 (the end of reset). Inputs sampled before the end of
reset are ignored, and the outputs hold valid low, pready low and prdata
zero. An APB access phase counts from the end of reset on, so the first
transfer completes at E0 + 3. A transfer whose access phase starts in reset
is held by pready low and completes at E0 + 3. Output valid equals input valid
delayed by D (or D_enc) for every input accepted from the end of reset on.
Memory contents are never read before they are written again after reset.
The block has one clock and one reset domain.

5 Receive path
==============

5.1 Frame alignment
-------------------

The aligner searches for the FAS (F6F6F6282828 hex) at all 32 byte offsets
of each word pair. While out of frame (OOF), the in-frame state is entered
after two FAS found 510 words apart at the same offset. In frame, the FAS
is checked only at its expected position: a FAS with 6 or more of its 48
bits wrong is badly errored, and OOF is declared after 5 consecutive
badly errored FAS. Loss of frame (LOF) is declared when OOF persists for
LOF_FRAMES frame periods (LOF rises at the LOF_FRAMES·510-th consecutive
valid word received out of frame, the word that enters OOF included) and is
cleared at the LOF_FRAMES·510-th consecutive word in frame, the word that
enters the in-frame state included. The run, the word that changed the
state included, is compared at every valid word as reached or passed, so
LOF_FRAMES 0 raises LOF with the word that enters OOF and clears it with
the word that enters the in-frame state, and a value written below the run
takes effect at the next valid word.

The realigned word for line word k is bytes o to o+31 of the 64-byte pair
(word k−1, word k), word k−1 first, where o is the offset in force. A FAS
that starts at byte o of word k−1 is found in that pair, so the realigned
word k is the first word of its frame. The offset is 0 after reset and
takes a new value at the word whose pair completes the second FAS of the
search. sof is driven only inside superframes (section 5.1). Output word k is driven
SX_ALN_RX_LAT edges after line word k inside the block, and D counts it.

The search runs only on words that arrive out of frame (not on the word
that enters OOF). The in-frame state is entered at word k when the FAS is
found at offset o in the pair ending at word k and in the pair ending at
word k−510. When several offsets qualify, the lowest is taken. Entering
OOF clears the MFAS lock and its history.

The OOF, LOF and MFAS lock states change SX_ALN_RX_LAT edges after the
line word that causes the change, together with that word's realigned
data. A STATUS read that completes at that edge already returns the new
state. The realigned word built from the first word after reset takes
zeros for the missing previous word.

The MFAS byte (the seventh byte of the frame) locks after two consecutive
frames in sequence. With lock, a flywheel counter predicts the MFAS, and
lock is lost after 5 consecutive mismatches. A superframe starts at the
frame whose flywheel MFAS[1:0] is 0, while in frame with lock (the frame
on which lock is gained included), and only when no superframe is in
progress. sys_rx_sof is high on words 0, 510, 1,020 and 1,530 of every
superframe and low on every other word. A started superframe runs its
2,040 valid words, sof included, whatever the aligner does meanwhile.

5.2 Slips and flushes
---------------------

A slip is a badly errored FAS at the expected position while in frame. The
pattern at another offset is not a slip and is looked for only when out of
frame, so a FAS pattern in the payload has no effect while in frame.

Superframe n is decoded only when the FAS checks of its frames 1 to 3 and
of frame 0 of n+1 are not badly errored and the aligner stays in frame with
MFAS lock up to and including that last check. Otherwise superframe n is
flushed: it passes at D uncorrected and is counted in CNT_FLUSHED. The
decision is taken with the first word after the last word of n. A flushed
superframe is counted as flushed whether or not it was bypassed, and a
bypassed superframe that is not flushed is counted neither as flushed nor
as decoded. Words outside any superframe pass at D uncorrected with
sys_rx_sof low.

5.3 Decoding
------------

Every decoded superframe runs the schedule of the code definition. A
correction that would not complete before its half-iteration deadline, or
that finds its queue full, is refused and counted in CNT_DROPPED. It then
touches neither the data nor the syndromes. Which corrections are refused
is not specified, except that at a random BER of 1e-3 or less none is
expected in a day of line-rate traffic (below 5e-11 a superframe).
Half-iterations and a final scan that would not end before the read-out
deadline of their superframe are skipped and counted in CNT_SKIPPED, as
section 5.4 states. With RX_BYPASS captured at a superframe start, that
superframe is not decoded and passes uncorrected.

5.4 Late superframes
--------------------

Each receive superframe has a read-out deadline, the edge t0 +
SX_RX_DEADLINE, where t0 is the edge that samples its first word on
line_rx, and no flip of the superframe lands at or after it. Let t2039 be
the edge that samples its last word and tE the edge that samples the first
valid word after it, which carries the decision of section 5.2. The
superframe is flushed when tE ≥ t0 + SX_RX_FLUSH, which happens when the
line stops for long enough after the last word or inside the superframe.
A flushed superframe passes at D uncorrected, is counted once in
CNT_FLUSHED and sets the FLUSH alarm, and its decision is ignored whatever
it says.

A superframe decided ok and not bypassed starts its schedule at the edge
tS = max(t2039 + SX_RX_START_TAIL, tE + SX_RX_START_LAT), whatever the
valid pattern of its words, and has L = max(0, t0 + SX_RX_DEADLINE − tS)
cycles, so L is zero when tS is at or after the deadline (a line stop
before the last word can cause this without a flush). Its first n =
min(2·ITERATIONS, ⌊L / SX_HALF⌋) half-iterations run and the others are
skipped. The final scan runs when L − n·SX_HALF ≥ SX_SCAN_CYCLES and is
skipped otherwise. Every skipped half-iteration and
a skipped scan count one each in CNT_SKIPPED, and the rows of a skipped
scan are not counted in CNT_H_UNCORR or CNT_S_UNCORR. The superframe is
counted in CNT_DECODED, because its schedule started.

A superframe whose 2,040 words and the word after them all arrive within
SF_MAX of t0 is never flushed and skips nothing.

6 Transmit path
===============

The first sys_tx_sof after reset starts the transmit framer with MFAS 0,
so its first frame opens a superframe. The framer
counts 510 words a frame, inserts the FAS into bytes 1 to 6 and its MFAS
counter into byte 7 of each frame, and starts a superframe at every frame
whose MFAS[1:0] is 0. A sys_tx_sof on any word other than the expected
first word of a frame is ignored and sets the TX_SOF alarm. The TX_SOF alarm is
raised one edge after the misplaced sys_tx_sof is sampled. Words before
the first sys_tx_sof pass unchanged.

Every superframe leaves with its FEC fields set to the parity of the code
definition when TX_FEC_EN was set at its start and it is not late (section
6.1), or to zero otherwise.

6.1 Late superframes
--------------------

The parity of a superframe is complete a fixed number of edges after its
last word is sampled, and its first FEC field (the lower half of word 119)
leaves D_enc edges after word 119 is sampled. A superframe is late when
t2039 − t119 > SX_TX_LATE_SPAN, where t119 and t2039 are the edges that
sample its words 119 and 2,039 on sys_tx. Every FEC field of a late
superframe is sent as zeros, while FAS, MFAS and payload leave unchanged.
Lateness is judged whatever TX_FEC_EN was at the start of the superframe,
so a late superframe is counted with FEC off too. Its CNT_TX_LATE event is
seen, and the TX_LATE alarm set, at the edge t119 + D_enc (section 7.1),
when its first FEC field leaves. The next superframe is encoded normally.
A superframe that arrives within SF_MAX is never late.

7 Registers
===========

Registers are 32 bits wide at word-aligned byte addresses. An address with
paddr[1:0] nonzero is unmapped. Unused bits read zero. The map is given in
the following table (RO read-only, RW read and write, W1C write one to
clear, RC read-only counter cleared by a write).

=======  ============  ====  ============  ==================================================
Address  Name          Type  Reset         Content
=======  ============  ====  ============  ==================================================
0x000    ID            RO    0x53584643    block identifier
0x004    CONFIG        RO    parameters    [3:0] ITERATIONS, [7:4] DEC_ENGINES
0x008    CTRL          RW    0x00000001    [0] TX_FEC_EN, [1] RX_BYPASS
0x00C    LOF_FRAMES    RW    0x00000A09    [15:0] frames of OOF before LOF (2,569, 3 ms)
0x010    STATUS        RO    0x00000001    [0] OOF, [1] LOF, [2] MFAS_LOCK, [3] TX_FRAMED
0x014    ALARM         W1C   0x00000000    sticky: [0] OOF, [1] LOF, [2] LOM, [3] SLIP,
                                           [4] FLUSH, [5] TX_SOF, [6] DROP, [7] SKIP,
                                           [8] UNCORR, [9] TX_LATE
0x020    CNT_H_ONES    RC    0             corrected bits received as one, horizontal
0x024    CNT_H_ZEROS   RC    0             corrected bits received as zero, horizontal
0x028    CNT_S_ONES    RC    0             corrected bits received as one, slope
0x02C    CNT_S_ZEROS   RC    0             corrected bits received as zero, slope
0x030    CNT_H_UNCORR  RC    0             horizontal rows nonzero at the final scan
0x034    CNT_S_UNCORR  RC    0             slope rows nonzero at the final scan
0x038    CNT_DROPPED   RC    0             refused corrections
0x03C    CNT_SKIPPED   RC    0             skipped half-iterations and scans
0x040    CNT_FLUSHED   RC    0             flushed superframes
0x044    CNT_DECODED   RC    0             superframes decoded
0x048    CNT_TX_LATE   RC    0             late transmit superframes
=======  ============  ====  ============  ==================================================

ALARM bits are set as follows: OOF when the OOF state is entered (not by
reset), LOF when LOF rises, LOM whenever MFAS lock is lost, SLIP on every
badly errored FAS while in frame, FLUSH when a superframe is flushed,
TX_SOF on a misplaced sys_tx_sof, DROP on a refused correction, SKIP on a
skipped half-iteration or final scan, UNCORR on a final scan with a
nonzero count and TX_LATE on a late transmit superframe.

Counters saturate at 0xFFFFFFFF. A bit is counted by the old value it held
when its flip was applied, so a bit flipped twice counts twice.

7.1 Requests that meet
----------------------

The outcome of requests that meet in one cycle is fixed as follows.

* An APB transfer has one wait state. pready is low at the first edge of
  the access phase (psel and penable high) and high at the second, at
  which the transfer completes. paddr, pwrite and pwdata must be held until
  then, as APB requires. A write takes effect at its completion edge, and
  the first edge of the access phase changes no register. Read data and
  pslverr are those of the completion edge.
* CTRL is captured once for each superframe. RX_BYPASS is sampled at
  edge n+3 and TX_FEC_EN at edge n+1, where n is the edge at which the
  first word of the superframe is sampled on line_rx or sys_tx. A write
  that completes at the sampling edge is not seen by that superframe, and
  one that completes an edge earlier is. Because of the wait state, the
  first access edge of a write that a superframe sees is at least two
  edges before its sampling edge.
* Counter events are registered before they are added, so an event seen
  at edge E is added at edge E+1. A read that completes at edge E+1
  returns the value without it, and a clearing write that completes at
  edge E+1 leaves the counter holding it. An event seen at the first edge
  of the access phase of that write is therefore kept, and one seen at
  its completion edge is added after the clear.
* An ALARM write that completes at the edge at which a bit is set leaves
  that bit set.
