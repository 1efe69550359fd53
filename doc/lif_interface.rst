==============================================================================
Sardonyx-FEC line interface specification
==============================================================================

1 Overview
==========

sx_lif_top connects four SerDes lanes to a 256-bit OTU4 word stream, such as
the line ports of sx_top, and can be used alone in front of any OTU4 framer.
On receive it finds the lane marker on each lane at any bit offset, learns
which logical lane each physical lane carries, removes the skew between the
lanes, recombines the OTU4 stream into frame-aligned 256-bit words and
descrambles it. On transmit it locks to the frames of an unscrambled OTU
word stream, scrambles it, deals 16-byte blocks to four lanes and sends them
on one transmit lane clock, which also sets the rate of the source through
the request strobe tx_req.

The receive chain is sx_lif_rxq (one asynchronous FIFO per lane),
sx_lif_lane (one marker aligner per lane), sx_lif_dsk (deskew) and
sx_lif_rxm (lane reorder, recombination, descrambling and fill). The
transmit chain is sx_lif_tx. sx_lif_csr holds the registers. The constants
of this document are in ``rtl/include/sx_lif_params.vh`` and the register
header is ``sw/sx_lif_regs.h``.

2 Ports
=======

The ports are listed below. Lane i of a 256-bit lane bus occupies bits
64·i + 63 down to 64·i. The core ports, including APB, are synchronous to
clk, the receive lane data to its own rx_lane_clk and tx_lane_data to
tx_lane_clk.

==============  ===  =====  =========  ===============================================
Port            Dir  Width  Clock      Meaning
==============  ===  =====  =========  ===============================================
clk             in   1                 core clock, 533.3 MHz nominal
rst_n           in   1                 core reset, asynchronous, active low
rx_lane_clk     in   4                 recovered clock of each receive lane
rx_lane_rst_n   in   4                 reset of each receive lane domain, active low
rx_lane_data    in   256    lane i     one 64-bit word per lane clock, bit 63 first
rx_data         out  256    clk        aligned, descrambled OTU word, bit 255 first
rx_valid        out  1      clk        rx_data holds a word
rx_sof          out  1      clk        first word of a frame of aligned data
tx_data         in   256    clk        unscrambled, frame-aligned OTU word
tx_valid        in   1      clk        tx_data holds a word
tx_req          out  1      clk        one request per transmit lane clock cycle
tx_lane_clk     in   1                 transmit lane clock
tx_lane_rst_n   in   1                 reset of the transmit lane domain, active low
tx_lane_data    out  256    tx lane    one 64-bit word per lane, bit 63 first
psel            in   1      clk        APB select
penable         in   1      clk        APB enable
pwrite          in   1      clk        APB write
paddr           in   12     clk        APB byte address
pwdata          in   32     clk        APB write data
prdata          out  32     clk        APB read data
pready          out  1      clk        APB ready
pslverr         out  1      clk        APB error, on unmapped addresses
==============  ===  =====  =========  ===============================================

3 Clocks and resets
===================

The block has six clock domains, listed below. Every crossing between them
is a gray-coded FIFO pointer or a level passed through the synchronizer
wrapper sx_sync (SX_LIF_SYNC_DEPTH = 2 flops), never a data bus. The lane
resets reach the clk domain as such levels.

=================  =============  ========  ==================================
Domain             Nominal        Period    Contents
=================  =============  ========  ==================================
clk                533.33 MHz     1,875 ps  everything but the lane sides of
                                            the FIFOs
rx_lane_clk[i]     436.76 MHz     2,289 ps  write side of receive FIFO i
tx_lane_clk        436.76 MHz     2,289 ps  read side of the transmit FIFO,
                                            lane output register and lane
                                            cycle count
=================  =============  ========  ==================================

The four receive lanes come from one far-end transmitter, so their long-term
rates are equal. Each lane clock may differ from nominal by up to ±100 ppm
against clk and may carry phase jitter that places each edge within ±40 ps
of its ideal position.

The core reset rst_n resets everything clocked by clk. It is asserted
asynchronously and released through sx_rst_sync. The lane side of receive
FIFO i is reset by rst_n or rx_lane_rst_n[i], and the lane side of the
transmit FIFO by rst_n or tx_lane_rst_n. Each lane side is asserted
asynchronously and released through sx_rst_sync on its own lane clock.

A lane reset reaches the logic clocked by clk only through sx_sync, which
takes the level on a clk edge both when it falls and when it rises, so no
flop of the clk domain changes between clk edges because of a lane reset.
The synchronized level of rx_lane_rst_n[i] resets sx_lif_lane i and the read
side of receive FIFO i. That of tx_lane_rst_n resets the write side of the
transmit FIFO, the request counter that drives tx_req and the core side of
the transmit lane status. The rest of the core stays out of reset.

Clk edges are counted from the change of the reset input: edge 1 is the
first rising edge of clk at or after it. sx_sync takes the new level at
edge 1, or at edge 2 when its first flop resolves late, and the logic it
resets enters or leaves reset at the following edge. Lane clock edges are
counted the same way on the lane clock. A lane reset must be held low for
at least three clk cycles, so that the core side is in reset before the
lane side can write again.

The effect of each reset alone is given below.

==================  ==========================================================
Reset               Effect
==================  ==========================================================
rst_n               The whole interface restarts, including the lane sides of
                    every FIFO. No lane word is taken, tx_req stays low, and no
                    APB transfer completes (pready low) until the core reset
                    ends, two clk edges after rst_n is sampled high.
rx_lane_rst_n[i]    The lane side of receive FIFO i is reset at once. Lane i
                    and the read side of its FIFO are reset at clk edge 2 or
                    3 after the fall. The lane's outputs (lane_valid,
                    lane_locked, lane_active and its events) are low from
                    that edge, and STATUS data registered at edge 4 or later
                    shows LANE_LOCKED[i] and LANE_ACTIVE[i] clear. Lane i
                    raises no event for its own reset. Alignment is lost and
                    lane i hunts again. The other lanes keep their lock.
                    After the rise, the core side leaves reset at clk edge 2
                    or 3, and the first lane word taken is the one sampled
                    at the third rx_lane_clk[i] edge, or the fourth.
tx_lane_rst_n       The lane side of the transmit FIFO, the lane output
                    register and the lane cycle count are reset at once, so
                    tx_lane_data carries the fill pattern. The write side of
                    the FIFO and the request counter are reset at clk edge 2
                    or 3 after the fall, and tx_req is low from that edge
                    until the first request after the rise. TX_RUNNING
                    clears at the same edges. The transmit frame lock is
                    kept.
==================  ==========================================================

After tx_lane_rst_n rises, the lane side counts its first cycle at the third
tx_lane_clk edge, or the fourth. The first tx_req is raised at clk edge 3 or
4 after that lane edge, and never before clk edge 3 after the edge at which
the write side leaves reset (clk edge 2 or 3 after the rise). Every word
that answers a tx_req raised after the rise is taken, and the first of them
is the first entry sent on the lanes after the reset, preceded by the entry
of the even word of its pair when that word was taken before the fall.
Words that answer requests raised before the reset are dropped if they
arrive while the write side is in reset. Whether one that arrives later is
taken is not defined, so a source that needs a clean restart sends no word
from the fall until it answers the first new request.

The lane side of receive FIFO i clears its write pointer at the fall of
rx_lane_rst_n[i] and overwrites its first entry on every lane clock edge
while in reset, so the words that the read side takes from clk edge 1 on
can hold undefined data. The lane reset clears them from sx_lif_lane at
edge 2 or 3, at least two edges before the first of them could leave the
lane at edge 5. No rx_data word therefore carries undefined data. Every
word that leaves rx_data between the fall and the first fill word after it
is aligned data equal to the transmitted stream, and a testbench holds each
of them to the model.

4 Lane format
=============

The format is the project's own, modelled on multilane OTU4 distribution,
and carries no standard's name. Its elements are defined below.

==============  ==============================================================
Item            Definition
==============  ==============================================================
Frame           16,320 bytes, 510 words of 256 bits, 1,020 blocks of 16
                bytes. Word w holds blocks 2w (bits 255 to 128) and 2w + 1
                (bits 127 to 0). Block 0 starts with the six FAS bytes
                (F6 F6 F6 28 28 28) and the MFAS byte.
Dealing         In the frame whose MFAS is m, block b is sent on logical
                lane (b + m) mod 4. Every logical lane carries 255 blocks of
                every frame, in block order, which are 510 lane words.
Lane word       64 bits. The first lane word of a block is its bits 127 to
                64. Bit 63 of a lane word is sent first.
Lane frame      The 510 lane words that a lane carries of one frame. Lane
                frames start together on all lanes at the transmitter.
Lane marker     Block 0 of a frame. It is sent on logical lane m mod 4, so a
                lane carries one marker every four frames (2,040 lane words,
                4.67 µs). Its MFAS gives the logical lane number (MFAS mod
                4) and the frame count.
Scrambler       x^16 + x^12 + x^3 + x + 1, restarted at all ones on the first
                MFAS bit, with the six FAS bytes sent in clear. The output
                bit is the register's bit 15 and the register shifts towards
                bit 15, taking bits 15, 11, 2 and 0 XORed as its new bit 0.
                The lanes carry the scrambled stream, so a marker's MFAS
                is seen XORed with SX_LIF_MFAS_MASK (0xFF) while
                scrambling is on.
Rate            111.81 Gb/s in all, 27.95 Gb/s and 436.76 M lane words a
                second on each lane.
==============  ==============================================================

A receive lane may arrive at any bit offset: lane word n of a receive lane
may hold the transmitted lane bits from any bit position on, and the
offset can differ between lanes.

5 Receive path
==============

5.1 Receive FIFO
----------------

Each lane has an asynchronous FIFO of SX_LIF_RXQ_DEPTH = 16 lane words in
flops. The lane side writes every lane word from the end of its reset. The
core side reads one word a cycle while the FIFO is not empty, which is 1.22
times the lane rate, so the FIFO never fills from a lane within its clock
tolerance. A lane word that arrives while the FIFO is full is dropped. This
overflow is carried to the core as a synchronized toggle, raises the
lane's RXQ_OVF alarm and puts the lane back to hunt.

5.2 Marker search
-----------------

sx_lif_lane searches the 128-bit window formed by the previous and the
current lane word of its lane. The aligned word at offset o (0 to 63) is the
64 bits that start o bits into the previous word. The window is searched
once for every lane word taken from the FIFO, and the position of a search
is the lane word counter of that lane.

A hit at offset o is an aligned word whose bits 63 to 16 equal the FAS
exactly. Where more than one offset hits, the lowest wins. The MFAS of a hit
is bits 15 to 8 of the aligned word XORed with the MFAS mask, which is 0xFF
when CTRL.RX_DESCR_EN is set and zero when it is clear. A good marker at an
expected position and offset is an aligned word whose bits 63 to 16 differ
from the FAS in at most SX_LIF_FAS_TOL = 3 bits and whose MFAS equals the
expected MFAS.

The tolerance keeps a lane in lock at a line BER of 1e-3, where about 4.7 %
of markers carry a FAS error and 0.8 % an MFAS error. Hunting and slip
detection use the exact FAS, so that random data hits one of the 64 offsets
about once in 4·10^12 positions.

5.3 Lane lock
-------------

Each lane has three states, HUNT, CONFIRM and LOCK, and a marker counter c
that counts lane words from 0 to 2,039 and is 0 at the word of the last
marker (a hit in HUNT, an expected marker position in LOCK).

* HUNT. The first hit sets the offset and the candidate MFAS m, sets c to 0
  and enters CONFIRM.
* CONFIRM. At c = 0 (2,040 lane words later) a good marker at the same
  offset with MFAS m + 4 (mod 256) enters LOCK. Otherwise a hit at c = 0
  becomes the new candidate (also at the same offset with another MFAS),
  and with no hit the lane returns to HUNT.
* LOCK. The expected MFAS advances by 4 at every marker position. At c = 0
  a good marker resets the miss count. A marker position without a good
  marker, and without a slip found at it, is a bad marker, counted in
  CNT_BAD_MARKER of the lane and decided at c = 1. After
  SX_LIF_LOSS_MISSES = 5 successive bad markers the lane loses lock and
  returns to HUNT.
* Slip. In LOCK, an exact hit at c = 2,039 at any offset is held as the
  slip candidate, with its offset, its MFAS and its word. Nothing else
  changes at that word, which is passed on as data. At c = 0 a good marker
  at the locked offset discards the candidate and the lane stays in LOCK.
  Without a good marker there, the slip is taken from the first of the
  following that exists:

  1. a hit in the c = 0 word at an offset other than the locked one, which
     is nearest the expected position,
  2. the held candidate,
  3. a hit at c = 1 at any offset.

  With none of these the marker is bad, decided at c = 1.

A slip is decided in the word that finds it, which is c = 0 in the first
two cases and c = 1 in the third. Lock is lost in that word, the slip is
counted in CNT_SLIP of the lane, and the lane enters CONFIRM with the hit as
its candidate (its offset and its MFAS as m) and c = 0 at the hit's word. A
slip to a held candidate is decided one word after the hit, so the deciding
word is c = 1 of the new count. A candidate is held only in LOCK. It is
discarded at c = 0 whatever the outcome, when the lane leaves LOCK and on a
restart. In HUNT and CONFIRM no candidate is held, and a hit at c = 2,039
follows the rules of those states. Bad-marker counting and the loss after
five bad markers do not depend on a candidate.

A one-bit or one-word slip is therefore found at the lane's next marker,
decided at c = 0 or c = 1, and confirmed at the marker after it. A FAS
emulated in the word before the marker position of a locked lane costs
nothing while the lane's own marker is good. When that marker is also
outside the tolerance, the emulated position is taken as a slip.

The logical lane number is the MFAS of the confirming marker mod 4, and
the confirming marker's word is the first word passed on, with the frame
start tag. The word at which a lane leaves LOCK (a slip, or the c = 1 word
of the fifth bad marker) is not passed on, while the c = 0 word of a bad
marker is. At a slip decided at c = 0 the c = 0 word is therefore not
passed on, and the word of a held candidate (c = 2,039) has already been
passed on as data. A restart (FIFO overflow, descramble change or
watchdog) drops the word decided in that cycle. A lane frame starts
at c = 0, 510, 1,020 and 1,530, with frame counts m, m + 1, m + 2 and m + 3
where m is the expected MFAS of the marker at c = 0. The lane passes the
aligned words at its locked offset to the deskew with a frame-start tag
and the frame count.

A change of CTRL.RX_DESCR_EN puts every lane back to HUNT, because the MFAS
mask changes with it.

5.4 Activity watchdog
---------------------

Each lane counts the clk cycles since its last word was taken from the
FIFO. When 64 successive cycles (SX_LIF_ACT_LIMIT) pass without a word the
lane is inactive: it
returns to HUNT, its LANE_INACTIVE alarm is set and its STATUS bit
LANE_ACTIVE clears. The lane becomes active again with its next word. A
lane is inactive from reset until its first word, without an event. A
lane within its clock tolerance delivers a word at least every three clk
cycles, so the watchdog fires only on a stopped or squelched clock.

5.5 Deskew
----------

sx_lif_dsk holds one buffer of SX_LIF_DSK_DEPTH = 128 lane words per
physical lane, each in a fakeregfile_128x64 behind the RAM wrapper.
Alignment starts when all four lanes are in LOCK with four different
logical lane numbers. If two locked lanes carry the same number, alignment
is refused and DUP_LANE is set until they differ.

At the start, the deskew takes as start frame F one more than the highest
frame count that any lane has begun, which every lane is still to reach.
The frame count of a lane is recorded at each of its lane frame starts while
it is locked (a start in the cycle before its lock counts too), and
alignment starts only once every lane has one. A lane frame start that
arrives in the cycle F is chosen is counted in F, so its word is dropped.
Each lane then drops its words up to the start of its lane frame F and
writes every word from there on. The four buffers are read in lockstep:
one word from each in a cycle, and only when all four hold a word. The
first lockstep read must be the start of frame F on every lane, and the
deskew is aligned from that read on (STATUS.ALIGNED). Words are passed on
only while aligned. The skew of each lane, reported in SKEW, is the number
of words its buffer held at the first lockstep read, before that cycle's
writes, less that of the lane that held the fewest.

Alignment is lost, and the deskew starts again from the rule above, on any
of these events:

* a lane leaves LOCK (loss, slip, inactive, FIFO overflow, lane reset),
* a lockstep read in which the four lanes do not all start a frame, or all
  start one with different frame counts (FC_ERR),
* a lane that writes while its buffer holds 128 words, before or after the
  first lockstep read, even in a cycle that also reads it (DSK_OVF),
* a change of CTRL.RX_DESCR_EN.

Every loss of alignment after it was reached counts once in CNT_ALIGN_LOSS
and sets ALIGN_LOSS. The buffers tolerate at least SX_LIF_SKEW_TOL = 79
lane words (180 ns) of skew between any two lanes, with room left for the
jitter of the FIFO crossings.

5.6 Recombination and descrambling
----------------------------------

sx_lif_rxm maps physical to logical lanes from the lane numbers taken at
the start of alignment. Lockstep reads 2q and 2q + 1 of a lane frame carry
block q of every logical lane, so with frame count m, output word 2q is
the blocks of logical lanes m mod 4 and (m + 1) mod 4, and word 2q + 1
those of lanes (m + 2) mod 4 and (m + 3) mod 4. Each lockstep read yields
one output word: word k of a frame leaves with read k + 1 of that frame's
reads, so rx_valid follows the lockstep reads. rx_sof marks word 0 of
every frame of aligned data. Words in flight at a loss of alignment are
dropped, including word 509 of the last frame, which would have left with
the next frame's first read.

When CTRL.RX_DESCR_EN, sampled for each frame with its word 0, is set,
every word is XORed with the frame
scrambler's sequence for its word index, restarted at each frame
(``rtl/tables/sx_lif_scr.vh``, written by ``scripts/gen_lif_tables.py``).
When it is clear, words pass unchanged.

5.7 Loss of alignment and fill
------------------------------

A framer downstream counts valid words only. A stream that stopped and
resumed a whole number of frames later would splice two superframes with
no FAS error, so the output never stops. From reset, and from every loss of
alignment, rx_valid keeps the nominal word rate from a rate accumulator
(SX_LIF_RATE_INC = 53,669 added each clk cycle modulo 2^16, rx_valid on
each carry two edges later, 0.81892 words a cycle, never restarted after
reset), with rx_data equal to the fill word
SX_LIF_FILL_WORD (all ones) and rx_sof low. Aligned data resumes only at
word 0 of an aligned frame, and only after at least SX_LIF_FILL_WORDS =
2,550 fill words (five frames) have been sent since the loss. The count
starts when alignment falls, and a failure before alignment is reached
does not restart it. A downstream
sx_top therefore sees a badly errored FAS where it expects one, flushes its
superframe in progress, goes out of frame and relocks on the resumed
stream. STATUS.RX_DATA is set while rx_data carries aligned data.

5.8 Bounds
----------

The bounds that the tests measure are given below.

=====================  ========================================================
Bound                  Value
=====================  ========================================================
Alignment time         at most SX_LIF_ALIGN_FRAMES = 12 frames (14.0 µs) from
                       clean lanes, from the end of the last reset to the
                       first rx_sof
Realignment after a    at most 12 frames from the marker at which the slip
slip                   is detected to the next rx_sof
Realignment after a    at most 12 frames from the end of the lane-side reset
lane reset             to the next rx_sof
Slip detection         at the slipped lane's next marker, on clean lanes,
                       decided at its marker position (c = 0) or the word
                       after it (c = 1)
Receive latency        at most SX_LIF_RX_LAT_MAX = 48 clk cycles from the
                       rx_lane_clk edge at which the latest of the four
                       lanes samples its word of the lockstep read that
                       completes an output word, to the clk edge at which
                       rx_valid presents that word
Skew tolerance         79 lane words (180 ns) between any two lanes
=====================  ========================================================

Receive latency is not fixed, because the lanes cross asynchronous FIFOs.
Counted from an earlier lane, it adds that lane's skew, up to 79 lane
words.
A FAS emulated in the payload of a lane can cost one marker period (four
frames) of alignment time, because the lane confirms one candidate at a
time.

6 Transmit path
===============

6.1 Request strobe
------------------

The transmit lane clock is the timing master of the transmit chain. The
lane side counts its cycles in a gray-coded counter, which the core side
synchronizes. The core side drives tx_req high for one clk cycle for each
lane cycle counted, at most one a cycle, so tx_req is high about 82 % of
cycles and never gains or loses a request over time. The source uses
tx_req as its valid. With sx_top, the ODU source drives sys_tx_valid from
tx_req, and line_tx_valid then reaches tx_valid as tx_req delayed by D_enc.
Each request is raised no earlier than the third and no later than the
fifth clk edge after the tx_lane_clk edge that counts its lane cycle,
which allows two edges for the synchronizer (SX_LIF_SYNC_DEPTH = 2), one
for the request register, one for a request held back behind the
previous one and one for a count bit that the first synchronizer flop
resolves late.

The input contract is that tx_valid equals tx_req delayed by a number of
cycles that may wander over time, so that the count of valid words stays
within a band of SX_LIF_TX_JITTER = 4 words (peak to peak) around the count
of requests delayed by a constant. A source that keeps the contract never
underflows or overflows the transmit FIFO, because the lane side starts at
nine or ten entries (eight, seen two lane cycles late) and the FIFO holds
sixteen.

6.2 Frame lock
--------------

tx_data must carry frame-aligned OTU words with the FAS at byte 0 (bits 255
to 208) of word 0 of each frame, as sx_top's line_tx does. The transmit
frame lock has the states HUNT, CONFIRM and LOCK and counts valid words from
0 to 509.

* HUNT. A valid word whose bits 255 to 208 equal the FAS exactly sets the
  count to 0 and enters CONFIRM.
* CONFIRM. The word 510 valid words later enters LOCK if its FAS differs in
  at most three bits, and otherwise the lock returns to HUNT.
* LOCK. Word 0 of every frame is checked the same way. After five
  successive frames without a good FAS the lock is lost (TX_LOCK_LOSS) and
  returns to HUNT.

The frame that confirms the lock is the first one sent. STATUS.TX_LOCKED is
set in LOCK.

6.3 Scrambling and dealing
--------------------------

Each frame is scrambled when CTRL.TX_SCR_EN, sampled with the frame's word
0, is set. The MFAS of the frame (bits 207 to 200 of word 0) sets its
rotation. Blocks are dealt as in section 4, so word pair 2q and 2q + 1
carries block q of every logical lane. The transmit FIFO holds
SX_LIF_TXQ_DEPTH = 16 entries of four lane words (4,096 bits of flops), one
lane word for each lane. Every valid input word writes exactly one entry.
The entries of a word pair are written once its odd word has arrived, the
entry of word 2q five edges after word 2q + 1 is sampled and the entry of
word 2q + 1 one edge later. In LOCK, the entry of word 2q holds the first
lane word of each lane's block q and the entry of word 2q + 1 the second. Outside LOCK the entry holds SX_LIF_FILL_LANE (all ones) on every
lane. Logical lane k leaves on tx_lane_data lane k. All four lanes are
read from one entry on the same edge, so the transmit lanes carry no skew.

6.4 Start, underflow and overflow
---------------------------------

The lane side starts reading when the FIFO holds SX_LIF_TXQ_START = 8
entries, and then reads one entry every lane cycle. Until it starts,
tx_lane_data carries the fill pattern on every lane. If the FIFO is empty
when an entry is due, the lane side sends fill, counts an underflow (carried
to the core as a toggle), and starts again at eight entries. An entry
written while the FIFO is full is dropped and counted as an overflow. A
source that keeps the input contract sees neither. After either event the
lanes carry a broken stream, and receivers realign. STATUS.TX_RUNNING is the
started state of the lane side, synchronized to clk.

7 Registers
===========

The APB conventions are those of sx_top: 32-bit registers at word-aligned
byte addresses, unused bits read zero, pready low during reset, pslverr with
a read of zero on an unmapped address, sticky alarms cleared by writing one,
and 32-bit counters that saturate and are cleared by any write. An access
phase takes two cycles: pready is low in the first cycle of the access
phase and high in the second, which completes the transfer. The decode
and the read data are registered at the end of the first cycle, and a
write takes effect at the completing edge. The CTRL outputs come from the
register, which holds its reset value in reset. The map is
given in the following table.

=======  ================  ====  ==========  ==========================================
Address  Name              Type  Reset       Content
=======  ================  ====  ==========  ==========================================
0x000    ID                RO    0x53584C49  block identifier
0x004    CTRL              RW    0x00000003  [0] TX_SCR_EN, [1] RX_DESCR_EN
0x008    STATUS            RO    0x00000000  [0] ALIGNED, [1] RX_DATA, [2] TX_LOCKED,
                                             [3] TX_RUNNING, [7:4] LANE_LOCKED,
                                             [11:8] LANE_ACTIVE
0x00C    LANE_MAP          RO    0x00000000  [2i+1:2i] logical lane of physical lane i,
                                             valid while LANE_LOCKED[i] is set
0x010    SKEW              RO    0x00000000  [8i+6:8i] skew of physical lane i in
                                             lane words, valid while ALIGNED
0x014    ALARM             W1C   0x00000000  sticky: [3:0] LANE_LOSS, [7:4] LANE_INACTIVE,
                                             [11:8] LANE_SLIP, [15:12] RXQ_OVF,
                                             [16] ALIGN_LOSS, [17] DSK_OVF,
                                             [18] DUP_LANE, [19] FC_ERR,
                                             [20] TX_LOCK_LOSS, [21] TX_UNDERFLOW,
                                             [22] TX_OVERFLOW
0x020    CNT_ALIGN_LOSS    RC    0           losses of alignment
0x030    CNT_BAD_MARKER0   RC    0           bad markers of physical lane 0
0x034    CNT_BAD_MARKER1   RC    0           bad markers of physical lane 1
0x038    CNT_BAD_MARKER2   RC    0           bad markers of physical lane 2
0x03C    CNT_BAD_MARKER3   RC    0           bad markers of physical lane 3
0x040    CNT_SLIP0         RC    0           slips of physical lane 0
0x044    CNT_SLIP1         RC    0           slips of physical lane 1
0x048    CNT_SLIP2         RC    0           slips of physical lane 2
0x04C    CNT_SLIP3         RC    0           slips of physical lane 3
0x050    CNT_TX_UNDERFLOW  RC    0           transmit FIFO underflows
0x054    CNT_TX_OVERFLOW   RC    0           transmit FIFO overflows
=======  ================  ====  ==========  ==========================================

The ALARM bits are set as follows. LANE_LOSS[i] when lane i leaves LOCK for
any reason other than its own lane reset, LANE_INACTIVE[i] when the
watchdog of lane i fires, LANE_SLIP[i] on a slip of lane i, RXQ_OVF[i] on
an overflow of receive FIFO i, ALIGN_LOSS on every loss of alignment,
DSK_OVF on a write into a full deskew buffer, DUP_LANE while locked lanes
carry the same logical lane, FC_ERR on a lockstep read at which the four lanes do not all start a frame or start one with different counts,
TX_LOCK_LOSS when the transmit frame lock is lost, TX_UNDERFLOW and
TX_OVERFLOW on the transmit FIFO events of section 6.4.

7.1 Requests that meet
----------------------

* CTRL.TX_SCR_EN is sampled with word 0 of each transmit frame, and a
  write completing at that edge is not seen by that frame.
* A change of CTRL.RX_DESCR_EN takes effect in the cycle after the write
  completes and restarts the hunt on every lane.
* Events are registered before they are counted, so an event seen at edge
  E is added at edge E + 1. A clearing write at E + 1 leaves the counter
  holding it, and an ALARM write that clears a bit in the cycle it is set
  leaves it set.

8 Units
=======

The units and the signals between them are listed below. Signals of the four
lanes are packed with lane i at the lowest index times i.

===========  =====  ==============================================================
Unit         Count  Contract
===========  =====  ==============================================================
sx_sync      many   synchronizer wrapper, SX_LIF_SYNC_DEPTH flops per bit
sx_lif_rxq   4      asynchronous FIFO of section 5.1. Core side: rxq_valid and
                    rxq_data for one cycle per word read, rxq_ovf for one cycle
                    per overflow.
sx_lif_lane  4      sections 5.2 to 5.4. lane_valid and lane_data per aligned
                    word, lane_sof and lane_fcnt on the first word of each lane
                    frame, lane_locked and lane_id in LOCK, lane_active, and one-
                    cycle events lane_loss, lane_slip, lane_bad_marker and
                    lane_inactive.
sx_lif_dsk   1      section 5.5. dsk_valid and dsk_data (physical lane order)
                    per lockstep read, dsk_sof and dsk_fcnt on frame starts,
                    dsk_aligned, dsk_map and dsk_skew captured at the start of
                    alignment, one-cycle events dsk_align_loss, dsk_ovf and
                    dsk_fc_err, level dsk_dup.
sx_lif_rxm   1      sections 5.6 and 5.7, rx_data, rx_valid, rx_sof and
                    rxm_data_mode.
sx_lif_tx    1      section 6, tx_req and tx_lane_data, levels tx_locked and
                    tx_running, one-cycle events tx_lock_loss, tx_underflow and
                    tx_overflow in the clk domain.
sx_lif_csr   1      section 7.
===========  =====  ==============================================================
