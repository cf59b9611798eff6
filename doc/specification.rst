===========================================
Duddon-BSC Block-Sorting Compression Engine
===========================================

Functional Specification
========================

1. Design
=========

Duddon-BSC compresses a job, a buffer of up to 2^32 - 1 bytes in memory,
into one output stream. The job is cut into blocks of a power-of-two size B
from 1 KiB to 16 MiB, and the last block can be shorter, down to one byte.
Every block passes through three steps:

1. A limited-order sort transform of order k (1 to 8) that permutes the block.
2. A move-to-front recoder, plain or second-chance, whose zero ranks are merged
   into run tokens.
3. An adaptive binary range coder with 12-bit probabilities and a statistics
   reset rule.

The engine has one AXI4 master with 256-bit data for all memory traffic, one
AXI4-Lite slave for its registers, and one interrupt. Sorting and coding run at
the same time on consecutive blocks, also across job boundaries. The ports,
registers and descriptor layouts are given in the interface document
(interface.rst). This document defines what the engine computes, so that a
decoder and a reference model can be written from it, and the timing rules that
make the transform time independent of the data.

All multi-byte fields in memory are little-endian. Block positions, slots and
lengths are counted in bytes from zero. ceil(a/b) is the integer ceiling.

2. Sort Transform
=================

2.1 Definition
--------------

For a block x[0..n-1] and order k, position i has the symbol x[i] and the key
K(i) of k bytes, whose byte j is x[(i + 1 + j) mod n] for j = 0 to k-1. Byte 0
is the most significant. The output L lists the symbols x[i] in ascending order
of the pair (K(i), i), so ties between equal keys are broken by position. The
output slot of position i is its rank in that order.

The primary index is the output slot of position n-1, whose key is the first k
bytes of the block, repeated cyclically when n < k.

This is the transform of the reference paper, A Fast Block Sorting Algorithm for
Lossless Data Compression, section 3 (limited order contexts), with the context
to the right of the symbol. It is inverted as that section describes. As a check
of the convention, the block "ababbabaab" (n = 10) at k = 2 gives
L = "bbbababaaa" and primary index 4.

2.2 Lane quarters
-----------------

The sort and the coder split their work into four lanes. Lane q (0 to 3) owns the
slots [Q(q), Q(q+1)), where

  Q(q) = min(q · ceil(n/4), n),  q = 0 to 4.

A lane can own no slots, for example lanes 1 to 3 when n = 1.

2.3 Passes and records
----------------------

The sort is a least-significant-digit radix sort of k passes. The pass on key
byte m is called pass m. Pass k-1 runs first and pass 0 last. Every pass is a
stable scatter, so records with equal digits keep their input order, and the
first pass starts from position order.

A record entering pass m holds the symbol and key bytes 0 to m. The pass takes
key byte m as its digit and writes a record of the symbol and key bytes 0 to
m-1 into a slot of s(m) bytes, given by the following table.

.. table:: Record size written by pass m

   ==============  ========  ========  =====  =====
   Pass m          7 to 4    3 and 2   1      0
   ==============  ========  ========  =====  =====
   s(m) in bytes   8         4         2      1
   ==============  ========  ========  =====  =====

Byte 0 of a record is the symbol, byte 1 + j is key byte j, and the bytes past
key byte m-1 are written as zero. The record of output slot t lies at byte
offset t · s(m) of the pass's output array. Pass 0 writes the symbols alone,
which is L.

The first pass, pass k-1, is fused with the key former. It reads the block
from the source buffer and writes array A. The later passes alternate between
arrays A and B, and pass 0 writes the L buffer of the block's slot instead. At
order 1 the key former's pass is pass 0 and writes L directly. The following
table gives the arrays for each pass.

.. table:: Pass input and output arrays

   =========================  =================  ==================
   Pass                       Reads              Writes
   =========================  =================  ==================
   k-1 (key former)           source block       A, or L when k = 1
   m < k-1, (k-1-m) odd       A                  B, or L when m = 0
   m < k-1, (k-1-m) even      B                  A, or L when m = 0
   =========================  =================  ==================

Every byte of [0, n · s(m)) of a pass's output array is written exactly once
by that pass.

2.4 Pre-read, histogram and CRC
-------------------------------

Key byte j over all positions is a rotation of the block, so every pass has the
same digit histogram, the byte histogram h[b] of the block. Its prefix sums give
the bucket starts

  C[b] = sum over b' < b of h[b'],

which hold for every pass of the block.

Before the first pass the engine reads the block once (the pre-read). Lane q
reads the bytes x[Q(q) .. Q(q+1)+k-1], taken cyclically, at four bytes per
cycle. It counts the first pass's digit x[(i + k) mod n] for each of its
positions i, and it computes the CRC-32C of its own quarter x[Q(q) .. Q(q+1)-1].
The block CRC is combined from the four quarter CRCs.

The CRC is CRC-32C (Castagnoli, polynomial 0x1EDC6F41, reflected, initial value
and final XOR 0xFFFFFFFF) of the block's input bytes.

2.5 Scatter
-----------

In every pass, lane q reads the records of the pass input slots [Q(q), Q(q+1))
in order, and in the key former's pass the slot equals the position. Let
cnt(q', b) be the number of records in input quarter q' whose digit is b. Lane q
writes the records of digit b to the contiguous output slots starting at

  P(q, b) = C[b] + sum over q' < q of cnt(q', b),

one after another. The counts of a pass are gathered during the pass before it.
Every record written to output slot t is counted under its next digit in the
section of the quarter that contains t. The counts of the key former's pass
come from the pre-read.

Writes leave as bursts inside one 128-byte aligned line. A line can hold records
of two adjacent sub-buckets, and then the two bursts on that line carry disjoint
strobes. Arrays A, B and L are 4 KiB aligned.

2.6 Primary index
-----------------

The key former knows the output slot of position n-1 in pass k-1. In every later
pass the lane whose input quarter holds that slot notes where it writes that
record. The slot written by pass 0 is the primary index. No record carries a
flag.

2.7 Transform time
------------------

The transform time of a block is the number of cycles from the one in which
the sort engine accepts the block up to the one before it offers its result,
both counted, and is reported in SORT_CYCLES. It must depend only on n and k.
The engine therefore pads every phase to a fixed count. A phase that takes
longer than its count, because the memory is slower than the one assumed below,
ends when its work is done.

The counts assume the memory of the requirements, with 200 cycles of read
latency and of write response latency and with one read beat and one write beat
per cycle. With c = ceil(n/4), the phases are given by the following table.

.. table:: Padded phase lengths

   ===========================================  ====================================
   Phase                                        Cycles
   ===========================================  ====================================
   Pre-read                                     T_pre = ceil((c + k) / 4) + 512
   Histogram, bucket starts and block CRC       T_hist = 1,024
   Pass m, including its table setup            T_pass(m) = 320 + c + w(m) + T_tail
   ===========================================  ====================================

The term w(m) is ceil(c/8) when pass m reads or writes 8-byte records (m ≥ 3
for later passes, m ≥ 4 for the key former's pass), and zero otherwise. The
tail of a pass is

  T_tail = 512 + 16 · min(c, 512),

and the transform time is

  T(n, k) = T_pre + T_hist + sum over m = 0 to k-1 of T_pass(m).

The tail covers the writes that are still open when the lanes have taken their
last record. The bound counts bursts. A line can be written as several bursts,
one for each bucket that has bytes in it, but every burst holds at least one of
the lane's records, so a lane issues at most c bursts in a pass. After its last
record it can still have at most 512 bursts to issue, one for each of the 256
complete lines that its flush FIFO can hold and one for the partial line of
each of its 256 buckets. Each burst is given four cycles whatever its length. A
complete line takes four write beats, and a short burst still occupies one of
the 64 outstanding write bursts for the response round trip of about 205
cycles, which allows one burst every 3.2 cycles. The four lanes share the write
port and the outstanding bursts, so every burst a lane may issue adds 16
cycles. The record size does not shorten the bound, because a burst can hold a
single record at any record size. The fixed 512 cycles cover the sweep of the
256 buckets at one per cycle, the 200-cycle response latency of the last burst
and 56 cycles of pipeline margin. From c = 512 (n of 2,045 bytes and more) the
tail is 8,704 cycles.

Records of 8 bytes move 32 bytes per cycle over the four lanes, the full width
of a beat, so those passes get one eighth more for the traffic of the coding
lanes. At n = 1 MiB and k = 4, T = 1,151,745 cycles, or 1.10 cycles per input
byte. A 1 KiB block at k = 8 takes 43,234 cycles.

3. Move-to-Front and Zero Runs
==============================

3.1 Move-to-front
-----------------

Coding lane q recodes the L symbols of its quarter [Q(q), Q(q+1)). At the start
of the quarter its list holds the byte values 0 to 255 in ascending order and
the second-chance flag F is 1. For each symbol s, its rank r is its index in the
list, and r is output. The list is then updated by one of the two variants that
the descriptor selects.

In the plain variant, s moves to index 0 and the entries at indices 0 to r-1
move up by one.

In the second-chance variant the update is given by the following table. The
entries between the old and the new index of s move up by one.

.. table:: Second-chance update

   =========  ======  ===========================  ======
   Rank r     Flag F  List update                  New F
   =========  ======  ===========================  ======
   0          any     none                         0
   1          0       none (s stays at index 1)    1
   1          1       s moves to index 0           1
   2 to 255   0       s moves to index 1           1
   2 to 255   1       s moves to index 0           1
   =========  ======  ===========================  ======

This is the flag of the reference paper, section 4, cleared by rank 0 and set
by every other rank.

3.2 Tokens
----------

The ranks of a quarter become tokens. A maximal run of m ≥ 1 consecutive zero
ranks becomes one run token RUN(m), and a rank r ≥ 1 becomes a rank token
RANK(r). A run is therefore always followed by a rank token or by the end of the
quarter. A quarter of c symbols gives at most c tokens, and m never exceeds
4,194,304.

4. Range Coding
===============

4.1 Binarization
----------------

Each token is coded as a sequence of binary decisions, each with a context. A
context selects one 12-bit probability from a table of 99 entries per lane. For
a value v ≥ 1, e(v) is floor(log2 v) and the mantissa of v is its e(v) bits below
the leading one, most significant first.

A token is coded in up to three parts:

1. The kind flag, 1 for RUN and 0 for RANK. It is not coded when the previous
   token of the quarter was a run, because the token is then always a rank. Its
   context is FLAG(g), where g is 0 for the first token of the quarter, 1 after
   RANK(1), 2 after RANK(2) or RANK(3), and 3 after a rank of 4 or more.
2. The exponent e = e(v) in unary, for v = r or v = m. For j = 0, 1, ... the bit
   (j < e) is coded until a 0 has been coded. For a rank, the bits stop after
   j = 6 without a terminating 0 when e = 7.
3. The mantissa, e bits.

The contexts of the exponent and mantissa bits are given by the following table,
with the context numbers that the probability table uses. The class h of a rank
token is 0 when the previous token was a run or there was none, 1 after RANK(1)
and 2 after any other rank.

.. table:: Contexts

   ===================================  ======================  ==========
   Decision                             Context number          Count
   ===================================  ======================  ==========
   Kind flag                            g                       4
   Rank exponent bit j (0 to 6)         4 + 3j + h              21
   Rank mantissa bit of weight 2^i      25 + e(e-1)/2 + i       28
   Run exponent bit j (0 to 22)         53 + j                  23
   Run mantissa, most significant bit   76 + (e-1)              22
   Run mantissa, other bits             98                      1
   ===================================  ======================  ==========

As an example, RANK(5) after RANK(1) is coded as the flag 0 in context 1, the
exponent bits 1, 1, 0 in contexts 5, 8 and 11, and the mantissa bits 0, 1 in
contexts 27 and 26.

4.2 Probabilities
-----------------

A probability p is the chance of a 0 bit in units of 1/4096. Every context
starts at p = 2048. After a decision with bit b the probability of its context
becomes

  p + ((4096 - p) >> 5) when b = 0, and p - (p >> 5) when b = 1.

p stays within [31, 4065], so no decision has a zero range.

4.3 Statistics reset
--------------------

The statistics reset sets every probability of the lane back to 2048. Its rule
uses only the tokens already coded, so the decoder applies it in the same place.
Each token has a cost class a, which is 0 for a run and 1 + e(r) for RANK(r).
The lane keeps two averages S and L and a count N, all integers, and starts each
quarter with S = L = 131,072 and N = 0. After every token:

1. S becomes S + ((a · 65,536 - S) >>> 5).
2. L becomes L + ((a · 65,536 - L) >>> 10).
3. N becomes min(N + 1, 1,024).
4. If N = 1,024 and the magnitude of S - L is at least 163,840, the reset
   fires. Every probability becomes 2048, L becomes S and N becomes 0.

The shift >>> is arithmetic, so it rounds toward minus infinity. A reset takes
effect from the next token's first decision. S follows about the last 32 tokens
and L about the last 1,024, in units of 1/65,536 of a cost class, so the reset
fires when the recent cost of the ranks moves 2.5 classes away from its long
average. A quarter of L whose first part comes from text and whose second
part comes from random data fires it within 32 tokens of the change, and the
count N keeps it from firing twice within 1,024 tokens.

4.4 Range encoder
-----------------

The encoder is the carry-propagating range coder with a cached byte. Its state
is low (33 bits), range (32 bits), cache (8 bits) and pending (a count). A
substream starts with low = 0, range = 0xFFFFFFFF, cache = 0 and pending = 1.

A decision with bit b and probability p computes bound = (range >> 12) · p. For
b = 0, range becomes bound. For b = 1, low becomes low + bound and range becomes
range - bound. Then, while range < 2^24, range is shifted left by 8 bits and the
low byte is shifted out. This happens at most twice per decision.

Shifting out the low byte works as follows. If low < 0xFF000000 or low ≥ 2^32,
the carry c = low >> 32 is known. In that case the byte (cache + c) mod 256 is
written, followed by pending - 1 bytes of value (0xFF + c) mod 256, then
pending becomes 0 and cache becomes bits 31:24 of low. In every case pending
then increases by one and low becomes (low mod 2^24) · 256. A carry therefore
reaches every pending 0xFF byte, however long the run.

A substream ends with five low-byte shifts, the flush. The first byte of a
non-empty substream is always 0x00. A lane with no symbols writes an empty
substream of length zero, and its coder is never started.

4.5 Decoding
------------

A decoder reads the block header, then decodes each substream with the matching
range decoder, which skips the first byte, loads the next four into its code
value and compares the code with bound for each decision. It rebuilds the
tokens from the binarization of section 4.1, applies the statistics reset of
section 4.3 after each token, inverts the move-to-front of section 3.1 for the
lane's quarter, and concatenates the four quarters into L. The block is then
rebuilt from L and the primary index by the inverse transform of the reference
paper, section 3, and checked against the CRC-32C of the header.

5. Container
============

5.1 Stream
----------

The output of a job is one stream: a stream header, one block section per
block in order, and an end marker. A block section is a block header followed
by the four substreams in lane order, with no padding. A job of length zero
gives the stream header and the end marker only, 24 bytes.

5.2 Stream header
-----------------

The stream header is 16 bytes, laid out as given in the following table.

.. table:: Stream header

   ======  =====  ===================================================
   Offset  Bytes  Field
   ======  =====  ===================================================
   0       4      Magic 0x43534244 (the characters "DBSC" in order)
   4       1      Version, 1
   5       1      Order k
   6       1      Block size code, block size 1024 << code
   7       1      Options: bit 0 second-chance move-to-front, bits 7:1 zero
   8       4      Job length in bytes
   12      4      Zero
   ======  =====  ===================================================

5.3 Block header
----------------

The block header is 32 bytes, laid out as given in the following table.

.. table:: Block header

   ======  =====  ===================================================
   Offset  Bytes  Field
   ======  =====  ===================================================
   0       4      Block length n, 1 to 16,777,216
   4       4      Primary index
   8       4      CRC-32C of the block's input
   12      1      Order k
   13      1      Options, as in the stream header
   14      1      Substream count, 4
   15      1      Zero
   16      4      Length of substream 0 in bytes
   20      4      Length of substream 1
   24      4      Length of substream 2
   28      4      Length of substream 3
   ======  =====  ===================================================

5.4 End marker
--------------

The end marker is 8 bytes long. It holds a block length of zero (4 bytes)
followed by the number of blocks in the stream (4 bytes). The output length of
a job is the size of its stream.

6. Scratch Memory
=================

Each instance owns a scratch area in memory, set by SCRATCH_BASE (4 KiB aligned),
SCRATCH_SIZE and SCRATCH_BLOCK. The layout is fixed by SCRATCH_BLOCK, the code
of the largest block size that the area is laid out for, Bmax = 1024 << code.
It does not follow a job's own block size, so jobs of different block sizes can
overlap in the engine without touching each other's arrays.

With R(x) = 4096 · ceil(x / 4096), the arrays lie at the offsets of the
following table.

.. table:: Scratch layout

   =================================  ====================================  ===========
   Array                              Offset                                Size
   =================================  ====================================  ===========
   Record array A                     0                                     R(8 · Bmax)
   Record array B                     R(8 · Bmax)                           R(8 · Bmax)
   Slot s (0 or 1)                    2 · R(8 · Bmax) + s · D               D
   L buffer of slot s                 slot + 0                              R(Bmax)
   Substream area of lane q (1 to 3)  slot + R(Bmax) + (q-1) · R(Bmax/2)    R(Bmax/2)
   =================================  ====================================  ===========

Here D = R(Bmax) + 3 · R(Bmax/2) is the size of a slot. The area needed is

  S(Bmax) = 2 · R(8 · Bmax) + 2 · D,

which is 49,152 bytes for 1 KiB, 65,536 bytes for 2 KiB, 98,304 bytes for
4 KiB and 21 · Bmax from 8 KiB on. Block j of the engine's sequence (counted
over every block that the sort engine has accepted since reset, also one that
is stopped) uses slot j mod 2.

7. Block Pipeline
=================

7.1 Scheduling
--------------

Jobs are taken from the descriptor ring in order, and the blocks of a job in
order. Block j of a job starts at source offset j · B and has length
min(B, length - j · B). The sort of a block starts when the sort engine is idle
and the block's slot is free. The coding of a block starts when it is sorted
and the four coding lanes are idle. A slot is free again when its block has
been coded and its substreams have been copied into the destination.

When a block is sorted, its record (job, n, order, options, CRC and primary
index) is latched into its slot, because the sort of the next block overwrites
the sort engine's own copies.

7.2 Stream writing
------------------

The stream header is written when a job starts. For each block, the 32 bytes of
its header are reserved in the destination, and coding lane 0 writes its
substream directly after them. Lanes 1 to 3 write into their substream areas in
the slot. When all four lanes have every write response, their substreams are
copied behind lane 0's substream, and the block header is written. The end
marker follows the last block. The completion is written after every write of
the job has its response.

Lane 0 may write at most capacity - (offset + 32) bytes, where offset is the
destination offset of the block header. Lanes 1 to 3 may write at most
R(Bmax/2) bytes each. No byte is ever written at or beyond dst + capacity.

8. Status and Errors
====================

Every job gets exactly one completion, in ring order. Its status is one of the
codes of the following table.

.. table:: Completion status

   =====  ==========  ===========================================================
   Code   Name        Cause
   =====  ==========  ===========================================================
   0      OK          The stream is complete and its length is reported
   1      INVALID     Order outside 1 to 8, block size code above 14 or above
                      SCRATCH_BLOCK, SCRATCH_SIZE below S(Bmax), or a range
                      that reaches 2^ADDR_W (see below). The job does not run.
   2      MEM_ERROR   A read or write of the job returned SLVERR or DECERR
   3      OVERFLOW    The stream, or a substream in scratch, would exceed its space
   4      ABORTED     The job was aborted by the ABORT register or a halt with abort
   =====  ==========  ===========================================================

The ranges checked are the source address plus the length, the destination
address plus the capacity, and SCRATCH_BASE plus SCRATCH_SIZE, where ADDR_W is
the AXI4 address width (interface document, section 2.1). A sum of 2^ADDR_W or
more makes the job INVALID. The descriptor's addresses enter the sums with all
64 bits of their fields. Note that a sum of exactly 2^ADDR_W is refused,
although the last byte of such a range could be addressed. A job that meets a
cause of INVALID completes INVALID whatever its capacity, because it does not
run, unless it is aborted before it enters the engine (interface document,
section 5).

A job that ends with a status other than OK stops at once. Its units issue no
more requests, the engine waits until no transaction of the job is in flight,
its later blocks are skipped, and the engine returns to a clean state before
the next block is accepted. After a stopped block the sort engine clears its
histogram sections with the same sweep as after reset (interface section 6).
The reported output length of such a job is zero, and the bytes already written
to the destination are not defined.
