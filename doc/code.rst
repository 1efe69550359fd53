==============================================================================
Sardonyx-FEC code definition
==============================================================================

1 Superframe array
==================

A superframe is four OTU frames (2,040 bus words) whose first frame has
MFAS[1:0] = 0. Its bits form an array of 512 rows (index I, 0 to 511) by
1,024 columns (index J, 0 to 1023). Column group g holds columns 32g to
32g+31 and sub-block b holds rows 32b to 32b+31.

The columns are used as follows.

========================  =====================================================
Columns                   Content
========================  =====================================================
1020 to 1023              fill, always zero, never transmitted
64 to 1019                information (489,472 bits)
32 to 63 (group 1)        extra parity q
0 to 31 (group 0)         final parity P
========================  =====================================================

The horizontal codeword of row I is the polynomial
c_I(x) = sum of b(I,J)·x^J for J = 0 to 1019.

2 Field and generators
======================

The field is GF(2^10) built on p(x) = x^10 + x^3 + 1, with primitive element
α. A field element is held as 10 bits, bit i being the coefficient of α^i.
m1, m3 and m5 are the minimal polynomials of α, α^3 and α^5, and m* is the
reciprocal polynomial of m.

The two generators are given in the following table.

============  =====================================  ======
Code          Generator                              Degree
============  =====================================  ======
horizontal    gH = m1·m3·m5·(x^2+x+1)                32
slope         gS = m1*·m3*·m5*·(x^2+1)               32
============  =====================================  ======

Each code is a binary BCH(1023,991) code with one extra factor, shortened by
three positions to length 1,020. The slope generator takes x^2+1 and not
x^2+x+1, because a factor common to both generators leaves the extra-parity
system of section 5 without a solution for half of all data.

3 Slope map
===========

Bit (I,J) of the horizontal array is bit (R,J) of the slope array, where

   R = 32·((⌊I/32⌋ − ⌊J/64⌋) mod 16) + ((I − J − 1) mod 32).

The map is applied to every column, parity included. For a fixed J it is a
permutation of the 512 rows. Parity columns 0 to 63 keep their sub-block, so
slope row R = 32b + r holds, in column J < 64, the bit of horizontal row
I = 32b + ((r + J + 1) mod 32).

The slope codeword of slope row R is c_R(x) = sum of bS(R,J)·x^J for J = 0
to 1019 and is a multiple of gS. A horizontal row and a slope row share
exactly two positions, which lie in the one 64-column span where their
sub-blocks meet, or fewer where those positions fall in fill.

4 Transmission order
====================

Every 128-bit half of a bus word holds 128 consecutive rows of one column,
the lowest row transmitted first. Bit 255 of a word is transmitted first,
so the first half-word is bits 255 to 128 and row 128q+k of that half-word
sits in bit 255−k.

The superframe carries 16 OTU rows (r = 0 to 15, four per frame) of 255
half-words each, so half-word h of the superframe (0 to 4079) is position
p = h mod 255 of OTU row r = ⌊h/255⌋. Positions 0 to 238 are information and
positions 239 to 254 are the FEC field.

Information half-word n = 239·r + p (0 to 3823) carries column
J = 1019 − ⌊n/4⌋, rows 128·(n mod 4) to 128·(n mod 4) + 127. Equivalently,
information bit k in OTU order (FEC fields skipped) is bit
(I = k mod 512, J = 1019 − ⌊k/512⌋).

FEC half-word f = p − 239 (0 to 15) of OTU row r carries column
J = 63 − 4r − ⌊f/4⌋, rows 128·(f mod 4) to 128·(f mod 4) + 127. OTU rows 0
to 7 therefore carry q (group 1) and OTU rows 8 to 15 carry P (group 0).

The OTU overhead, FAS and MFAS included, is information to the code.

5 Encoding
==========

Encoding runs in three steps.

1. For every row, the horizontal remainder pH(I) = (sum over J ≥ 64 of
   b(I,J)·x^J) mod gH and the slope remainder pS(R) = (sum over J ≥ 64 of
   bS(R,J)·x^J) mod gS are formed. Both are 32-bit polynomials, bit k being
   the coefficient of x^k.

2. For each sub-block b, the partial syndrome of slope row r (0 to 31) is
   psum(r) = pS(32b+r) + sum over J = 0 to 31 of pH(32b + ((r+J+1) mod 32))[J]·x^J.
   The extra parity of the 32 rows of the sub-block, as a 1,024-bit vector
   q with bit 32i+j = b(32b+i, 32+j), is q = B·psum, where psum is the
   1,024-bit vector with bit 32r+k = psum(r)[k].

3. The final parity of every row is P(I) = pH(I) + MH·q(I), where q(I) is
   the 32-bit extra parity of row I, MH is the 32 by 32 matrix whose column
   k is x^(32+k) mod gH, and bit j of P(I) is b(I,j).

B is the inverse of the 1,024 by 1,024 matrix A that maps q to psum through
step 3 and the slope map. A is the same for every sub-block and is
invertible, so every superframe has exactly one encoding. The table
generator (``scripts/gen_tables.py``) builds A, proves that it has full
rank and writes B, which is block-circulant: B is made of 32 by 32 blocks,
and block (u, v) (output row group u, input row group v) depends only on
(v − u) mod 32, so 32 blocks (32 Kbit) are stored.

6 Syndromes
===========

Every codeword keeps one 32-bit syndrome word, laid out as follows.

======  ==========  =========================================================
Bits    Field       Content
======  ==========  =========================================================
9:0     S1          c(α)
19:10   S3          c(α^3)
29:20   S5          c(α^5)
31:30   residue     remainder of c modulo the extra factor, bit 30 = x^0
======  ==========  =========================================================

For a horizontal row, c is c_I(x) and the residue is taken modulo x^2+x+1.

For a slope row, c is the reversed row c'_R(x) = sum of bS(R,J)·x^(1019−J),
position j' = 1019 − J. The reversed row is a multiple of m1·m3·m5·(x^2+1),
so its S1, S3 and S5 vanish like those of a horizontal codeword, and its
residue is taken modulo x^2+1. One decoder therefore serves both codes, and
only the residue check depends on the code.

A syndrome word of zero means that the row is a codeword. The syndrome
contribution of a single bit is the syndrome word of a row holding only that
bit, which is (α^j, α^3j, α^5j, x^j mod e(x)) with j the position (J for
horizontal rows, 1019 − J for slope rows) and e(x) the extra factor.

7 Decoding rule
===============

A syndrome word is decoded as follows, with all arithmetic in GF(2^10).

1. D = S1^3 + S3.
2. If S1 = S3 = S5 = 0, the locator degree ν is 0.
3. Otherwise, if D = 0: when S1 ≠ 0 and S5 = S1^5, ν = 1 and
   Λ(x) = x + S1. In every other case with D = 0 the word fails.
4. Otherwise σ2 = (S5 + S1^2·S3)/D and σ3 = D + S1·σ2. If σ3 ≠ 0, ν = 3
   and Λ(x) = x^3 + S1·x^2 + σ2·x + σ3. If σ3 = 0, ν = 2 and
   Λ(x) = x^2 + S1·x + σ2.
5. The error locations are the distinct roots X of Λ in GF(2^10). The word
   fails when the number of distinct nonzero roots differs from ν.
6. Each root X = α^j gives position j (0 to 1022). The word fails when any j
   lies in 1020 to 1022.
7. The residue of the found pattern, the sum of x^j mod e(x) over its
   positions, must equal the stored residue, or the word fails. For ν = 0
   this means that the stored residue must be zero.
8. Otherwise the word is corrected at its positions, as columns J = j for a
   horizontal row and J = 1019 − j for a slope row.

A word that fails is left as it is. The decoder never corrects more than
three bits of a word.

8 Iterative decoding
====================

A superframe is decoded in 2·ITERATIONS half-iterations, horizontal first,
then slope, alternately. A half-iteration decodes every row of its code from
the syndrome words held at its start and applies every correction it finds,
to the data and to both syndrome words that hold the corrected bit. Rows of
one code share no bit, so the order of the rows within a half-iteration
does not change the result. After the last half-iteration a final scan
counts, per code, the rows whose syndrome word is nonzero.

A correction found in a half-iteration may be refused by the hardware when
its queues are full (see the interface specification). With no refusal,
the result depends only on the received superframe and ITERATIONS.
