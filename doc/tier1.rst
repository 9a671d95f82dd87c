Tier-1 engine
=============

The tier-1 engine (``cel_t1_engine``) decodes one hard read with the Relaxed Half-Stochastic (RHS)
algorithm of the reference chapter on stochastic decoders, section 6.5. Variable nodes work in the
LLR domain. Each edge sends a k-bit stochastic message, check nodes combine messages by XOR, and
each edge tracks what it receives with a piecewise-linear relaxation transfer function. The
engine visits the circulants of the code in column-major order, eight per cycle, and keeps a
running XOR total and a running syndrome bit per check node.

Every value in this chapter is an integer, and every rounding, saturation and random number is
fixed, so a frame decodes the same way on any engine and in the model ``dv/model/t1_model.py``,
pass by pass. The floating-point reference for the algorithm is the sum-product decoder of the
same chapter, section 6.2.2.

Number formats
--------------

All LLR-domain quantities share one scale: one LSB is 1/4 of a natural-log LLR unit. A positive
value favours bit 0.

.. list-table:: Widths
   :header-rows: 1

   * - quantity
     - symbol
     - format
     - range
   * - edge state
     - s_e
     - 6-bit two's complement
     - −31 to +31 (−32 never occurs)
   * - edge message
     - X_e
     - KMAX = 4 bits, bits k to 3 zero
     -
   * - check total
     - T_c
     - KMAX bits per check, bits k to 3 zero
     -
   * - running syndrome
     - S_c
     - 1 bit per check
     -
   * - scaled prior magnitude
     - A
     - 6-bit unsigned
     - 4 to 32
   * - variable LLR
     - Λ_v
     - 9-bit two's complement
     - −187 to +187, never saturates
   * - extrinsic LLR
     - η_e
     - 9-bit two's complement
     - −218 to +218, never saturates
   * - uniform value
     - U
     - W = 16 bits unsigned
     - 0 to 65,535
   * - threshold
     - θ
     - 7-bit two's complement
     - −48 to +47
   * - message count
     - m̂
     - 3 bits
     - 0 to k

Registers
---------

The engine latches its three registers when it starts pass 0 of a frame. A write during a decode
takes effect from the next frame on.

.. list-table:: Register fields used by the engine
   :header-rows: 1

   * - register
     - field
     - meaning
   * - ``T1_CTRL``
     - [2:0] k
     - message bits k, 1 to 4; the engine uses 1 for 0 and 4 for 5 to 7
   * - ``T1_CTRL``
     - [5:4] beta
     - relaxation factor β = 2^−(beta + 1), so 1/2, 1/4, 1/8 or 1/16
   * - ``T1_CTRL``
     - [10:8] alpha
     - noise-dependent scale α = (alpha + 1)/8, prior magnitude A = 4·(alpha + 1)
   * - ``T1_ITER_CAP``
     - [7:0]
     - highest decoding pass; 0 runs pass 0 alone
   * - ``T1_SEED``
     - [31:0]
     - seed of the threshold generators

The recommended setting for hard reads is k = 4, beta = 0 (β = 1/2) and alpha = 5 (A = 24, that
is α = 3/4 of L = 32, or 6.0 in LLR units), with a pass limit of 16 (``T1_CTRL`` = 0x0000_0504).
How these values were chosen is given under `Parameter choice`_.

Frame
-----

A frame is decoded from these inputs: the code (one of the resident codes, in the engine's own
copy of the code table), the payload length P = 8·(``FRAME_DATA_BYTES`` + M_f + 4), the hard read
y of every codeword bit, and the die, the page (the 32-bit ``cel_page_t`` value) and the attempt
number (the ladder rung, 8 bits) that seed the threshold generators.

Payload columns are block columns 0 to K_p − 1 with K_p = ⌈P/Z⌉. Block columns K_p to kb − 1 are
shortened and the engine skips them. In the last payload column, lanes P − (K_p − 1)·Z to Z − 1 are
shortened. A shortened lane is a known zero: its decision is 0 and its message is 0 in every pass,
whatever was loaded, so it never changes a check total or the syndrome. Its edge state is not
observable. Decisions of shortened columns and lanes read as zero at the output.

The prior of variable v is +A when y_v = 0 and −A when y_v = 1. A = α·L is the hard-read
magnitude L = 32 (8.0 in LLR units) scaled by the noise-dependent factor α of section 6.4.2.3 of
the reference chapter on stochastic decoders.

Schedule
--------

Check network
~~~~~~~~~~~~~

The engine issues up to eight entries (circulants) per cycle, one in each of eight slots. The
check totals T and syndrome bits S of block row r are read and updated only by slots r mod 8,
(r + 1) mod 8 and (r + 2) mod 8, so every row has three slots and every slot serves six rows.

.. list-table:: Rows served by each slot
   :header-rows: 1

   * - slot
     - block rows
   * - 0
     - 0, 6, 7, 8, 14, 15
   * - 1
     - 0, 1, 7, 8, 9, 15
   * - 2
     - 0, 1, 2, 8, 9, 10
   * - 3
     - 1, 2, 3, 9, 10, 11
   * - 4
     - 2, 3, 4, 10, 11, 12
   * - 5
     - 3, 4, 5, 11, 12, 13
   * - 6
     - 4, 5, 6, 12, 13, 14
   * - 7
     - 5, 6, 7, 13, 14, 15

Every entry of a block column is issued in the same cycle (W = 1), so no column is held across
cycles, and the entries of one cycle sit in distinct slots.

A network in which every update source reaches every row, and every read slot selects among all
16 rows, needs 12 sources per row, because a column spread over two cycles adds four held parts
to the eight slots. The binding cuts both the update and the read side.
``make -C syn cells-t1-checks`` counts the Yosys generic cells of ``cel_t1_checks`` with its row
and read modules, flattened and mapped by the stock ``synth`` script.

.. list-table:: Bound check network, Yosys generic cells
   :header-rows: 1

   * - build
     - cells
     - of which flip-flops
   * - small (Z = 128)
     - 118,991
     - 10,240
   * - large (Z = 256)
     - 237,775
     - 20,480

Packing
~~~~~~~

The engine packs each code into cycles and slots once, when the code is broadcast, and keeps the
result in its code copy. The packing depends on the code alone. The information columns 0 to
kb − 1 form the first segment and the parity columns kb to nb − 1 the second, and each segment is
packed on its own. Cycles are numbered from 0 over the whole code, the parity segment starting
with the cycle after the last information cycle.

Within a segment the columns are taken in ascending order. The packer keeps up to three open
cycles, the three latest of the segment. A column is placed as follows:

1. Its rows are ordered by row mod 8, then by row.
2. For an open cycle, the column fits when no column of the same bank (column mod 8) is already
   in that cycle, and when each row in turn finds a free slot of its set in the first preference
   order: r mod 8, then (r + 2) mod 8, then (r + 1) mod 8. If a row finds none, the second
   preference order is tried from the start: (r + 2) mod 8, r mod 8, (r + 1) mod 8.
3. The column goes into the oldest open cycle where it fits, in the first order that fits.
4. If it fits no open cycle, a new cycle is opened after the latest one, the oldest open cycle is
   closed when three are already open, and the column goes into the new cycle.

Every set of up to five rows fits an empty cycle in one of the two orders, so every legal code
packs, in at most one cycle per column. A code that crowds its circulants into a few rows costs
cycles, up to nb, but is never refused. The segment sizes I (information cycles) and P (parity
cycles) and, for every information column j, the reach R_j (one more than the highest cycle that
holds a column up to j) are kept with the packing.

Issue order
~~~~~~~~~~~

A frame with K_p payload columns uses the information cycles 0 to R_{K_p − 1} − 1 and then every
parity cycle, so a pass takes N = R_{K_p − 1} + P cycles. Entries of shortened columns that fall
in the information cycles used are not issued. Their slots stay idle, as do empty slots. Step n of
a pass (n = 0 to N − 1) issues information cycle n when n < R_{K_p − 1}, else parity cycle
n − R_{K_p − 1} + I. Pass p + 1 starts in the cycle after the last cycle of pass p. The cycles of
a frame are numbered q = 0, 1, 2, ... from the first cycle of pass 0, so pass p occupies cycles
p·N to (p + 1)·N − 1.

Visibility. Let c be the cycle in which a block column is issued. Its updates of T, S, the
decisions and its edge states are visible to reads issued in cycle c + D and later, and to none
issued before. D = 8. There is no forwarding, and no bubble between passes, so the first cycles of
a pass read totals that still lack the last columns of the previous pass. Every legal frame has at
least 129 payload columns of weight 3 or more, so E ≥ 404 active entries and N ≥ ⌈E/8⌉ ≥ 51 > D.
An edge is therefore always read after its own update of the previous pass is visible.

Pass 0 loads. T and S start at zero. Each column is evaluated as in a decoding pass, with these
differences: the new edge states are 0, the old messages X_e and the old decisions are taken as 0,
and no totals or edge words are read. Once pass 0 is visible, T_c is the XOR of the first
messages of the check's edges and S = H·y.

Edge memory
~~~~~~~~~~~

The edge states s_e and messages X_e of slot j are held in bank j, one word of Z·(6 + KMAX) bits
per packed cycle, so the entry of slot j in cycle w is at word w of bank j whether or not the other
slots of that cycle are filled. A code takes at most one cycle per column, so a bank needs up to
nb ≤ 160 words. Each bank is built from two memories of MAX_CIRC/8 = 88 words: ``u_edges`` holds
words 0 to 87 and ``u_edges_high`` words 88 and above. Every stored word carries one parity bit per
64 data bits, and a parity error in either memory fails the decode attempt as the interface
chapter states.

Two other layouts were compared for one large-build engine. Tiles are ``fakeregfile_128x64``
macros (128 words of 64 bits), and a 2,600-bit word with its parity takes 41 of them side by side.

.. list-table:: Edge memory layouts, one large-build engine
   :header-rows: 1

   * - layout
     - words per bank
     - tiles
     - logic beside the memories
   * - per packed cycle (the engine's layout)
     - 176, of which at most 160 are used
     - 656
     - a 2-to-1 multiplexer per bank between the two memories
   * - per slot, entries of a slot numbered in packing order
     - at least 147 for some legal codes
     - 656
     - a bank address per entry in the code copy
   * - per circulant, entry n of the packing (cycle, then slot) in bank n mod 8 at word ⌊n/8⌋
     - 88
     - 328
     - a crossbar from eight banks to eight slots on the read data and from eight slots to eight
       banks on the write data, 2 × 8 × 2,600 bits through 8-to-1 multiplexers

Numbering entries within their slot cannot go below two tiles deep, because the binding of rows
to slots concentrates some legal codes on a few slots. A code whose information columns all hold
rows 0, 1, 8 and 9 (mb = 16, nb = 160) has 585 entries in rows that only slots 0 to 3 serve, so
one of those banks holds at least 147 of them whatever the packing. Already ``code_w5`` puts 90
entries into slot 4 with the packing rule above. Numbering entries over the whole packing keeps
the eight entries of a cycle in eight different banks and every bank within 88 words, since
E ≤ 704. Bank k then reads word ⌊b/8⌋ + 1 when k < b mod 8 and word ⌊b/8⌋ otherwise, where b is
the number of entries before the cycle. The memory saved is then paid for by the crossbar, which
has 41,600 multiplexers of eight inputs, against 8 × 1,024 multiplexers of six inputs on the read
side of the bound check network.

Edge update
-----------

In a decoding pass (p ≥ 1), a block column j is evaluated for every lane l at once. Edge e of the
column lies in block row r with shift s, and connects lane l to check (l − s) mod Z of that row,
as the codec chapter states.

1. Each edge reads the check total in its issue cycle and removes its own old message:
   Y_e = T_c ⊕ X_e, and m̂ = popcount(Y_e[k−1:0]).
2. Each edge state is updated: s_e ← f(s_e; m̂), as given under `Transfer functions`_.
3. Λ_v = ±A + Σ s_e over the edges of the column, with the new states. The decision x̂_v is 1
   when Λ_v < 0, 0 when Λ_v > 0, and y_v when Λ_v = 0.
4. η_e = Λ_v − s_e, with the edge's new state.
5. X'_e bit i, for i < k, is 1 when η_e ≤ θ_i, where θ_i is the threshold of the edge's slot and
   of message bit i in the edge's issue cycle (see `Thresholds`_). Bits k to 3 are 0. On a
   shortened lane X'_e = 0 and x̂_v = 0.
6. The commit, D cycles after the column's issue cycle, applies T_c ⊕= X_e ⊕ X'_e and
   S_c ⊕= x̂_v(old) ⊕ x̂_v(new) for every edge, and writes s_e, X'_e and x̂_v. Updates of several
   edges of one check in one commit combine by XOR.

S therefore always equals H·x̂ over the decisions that are visible, once pass 0 is visible.

Transfer functions
------------------

The message count m̂ = j selects the transfer function f(x; j) that updates the edge state x. For
j ≤ k/2 the function is

   f(x; j) = min(c_j, max(d_j, g_j(x) + b_j)),  with g_j(x) = x when a_j = 0, and
   g_j(x) = x − round(x·β) when a_j = 1,

where the rounding is to nearest with ties away from zero, on the magnitude, so
round(x·β) = sign(x)·((abs(x) + 2^beta) >> (beta + 1)). a_j = 1 gives the slope 1 − β of the
relaxation filter. For j > k/2 the symmetry rule of the reference chapter on stochastic decoders,
section 6.5.3, applies: f(x; j) = −f(−x; k − j). The middle message j = k/2 has b = 0 and d = −c,
so it is odd by itself. Every result lies in −31 to +31, so mirrored inputs give exactly mirrored
outputs.

The parameters are a constant table indexed by beta, k and j (rows for j ≤ k/2 only). They are
the relaxation update of section 6.5.3 of the reference chapter, written in the LLR domain and
rounded to the LSB of 1/4:

* j = 0: a = 0, b = max(1, round(−4·ln(1 − β))), c = 31, d = round(4·ln(β/(1 − β))).
* 0 < j < k/2, with m = j/k: a = 1, b = round(4·β·ln((1 − m)/m)),
  c = round(4·ln((1 − β·m)/(β·m))), d = round(4·ln(β·(1 − m)/(1 − β·(1 − m)))).
* j = k/2: a = 1, b = 0, c = round(4·ln((1 − β/2)/(β/2))), d = −c.

Here round() of a real is to nearest, ties away from zero. The function ``transfer_params`` in the
model generates the table, which is:

.. list-table:: Transfer-function parameters (a, b, c, d) per message count j
   :header-rows: 1

   * - beta
     - k
     - j = 0
     - j = 1
     - j = 2
   * - 0
     - 1
     - 0, 3, 31, 0
     -
     -
   * - 0
     - 2
     - 0, 3, 31, 0
     - 1, 0, 4, −4
     -
   * - 0
     - 3
     - 0, 3, 31, 0
     - 1, 1, 6, −3
     -
   * - 0
     - 4
     - 0, 3, 31, 0
     - 1, 2, 8, −2
     - 1, 0, 4, −4
   * - 1
     - 1
     - 0, 1, 31, −4
     -
     -
   * - 1
     - 2
     - 0, 1, 31, −4
     - 1, 0, 8, −8
     -
   * - 1
     - 3
     - 0, 1, 31, −4
     - 1, 1, 10, −6
     -
   * - 1
     - 4
     - 0, 1, 31, −4
     - 1, 1, 11, −6
     - 1, 0, 8, −8
   * - 2
     - 1
     - 0, 1, 31, −8
     -
     -
   * - 2
     - 2
     - 0, 1, 31, −8
     - 1, 0, 11, −11
     -
   * - 2
     - 3
     - 0, 1, 31, −8
     - 1, 0, 13, −10
     -
   * - 2
     - 4
     - 0, 1, 31, −8
     - 1, 1, 14, −9
     - 1, 0, 11, −11
   * - 3
     - 1
     - 0, 1, 31, −11
     -
     -
   * - 3
     - 2
     - 0, 1, 31, −11
     - 1, 0, 14, −14
     -
   * - 3
     - 3
     - 0, 1, 31, −11
     - 1, 0, 15, −13
     -
   * - 3
     - 4
     - 0, 1, 31, −11
     - 1, 0, 17, −12
     - 1, 0, 14, −14

For example, with beta = 0 and k = 4, an edge at s = −6 that receives m̂ = 3 uses the mirrored
row j = 1: f(6; 1) = min(8, max(−2, 6 − 3 + 2)) = 5, so the new state is −5.

Thresholds
----------

Generator bank
~~~~~~~~~~~~~~

The engine has 8 × KMAX = 32 threshold generators, generator g = 4·slot + i serving message bit i
of one slot. Each is a 31-bit Fibonacci LFSR with the recurrence of x^31 + x^3 + 1 (primitive). One
step is s ← {s[29:0], s[30] ⊕ s[27]}. In every issue cycle each generator leaps W = 16 steps, which
is

   s'[30:16] = s[14:0],  s'[j] = s[j + 15] ⊕ s[j + 12] for j = 0 to 15,

and the uniform value of that cycle is U = s'[15:0]. The state used in issue cycle q is the seed
leapt q + 1 times. Every generator leaps in every issue cycle, whatever k is and whether its slot
is filled, and no generator moves in a cycle that issues nothing.

Seeds are derived once per frame from ``T1_SEED``, the die d, the page and the rung:

   h_g = ``T1_SEED`` ⊕ page ⊕ (d·0x9E3779B9 mod 2^32) ⊕ (rung << 24) ⊕ g,
   seed_g = mix(h_g)[30:0], or 1 if that is zero,

where mix() is the 32-bit finalizer of MurmurHash3: h ⊕= h >> 16; h = h·0x85EBCA6B mod 2^32;
h ⊕= h >> 13; h = h·0xC2B2AE35 mod 2^32; h ⊕= h >> 16. The die term is the one of the
scrambler seed. The engine number plays no part.

Priority encoder
~~~~~~~~~~~~~~~~

The threshold is the LLR-domain form ln((1 − U')/U') of the uniform value, with U' = (U + 0.5)/2^16,
taken from a table and mirrored for U' > 1/2:

1. When U[15] = 0, v = U[14:0]. When U[15] = 1, v = ~U[14:0] (this maps U' to 1 − U').
2. The group is 0 when v = 0, and p + 1 when the leading one of v is bit p.
3. The mantissa is the two bits below the leading one, v[p−1:p−2], with bits below bit 0 read as
   zero (so p = 1 gives {v[0], 0} and p = 0 gives 0).
4. mag = TH[4·group + mantissa], and θ = mag when U[15] = 0, θ = −1 − mag (the bitwise complement)
   when U[15] = 1.

The threshold θ of U and the threshold of ~U always sum to −1, so the probability that X bit i is 1
is exactly one minus the same probability for −η: P(η ≤ θ) + P(−η ≤ θ) = 1. Entry TH[n] is
⌊4·ln((1 − u)/u)⌋ at the mean u of U' over the values of v in that entry: u = (v + 0.5)/2^16 for
groups 0 to 2, where v is exact (group 2 takes v = 2 + mantissa[1]), and
u = 2^p·(1 + (mantissa + 0.5)/4)/2^16 for groups 3 to 15. The function ``threshold_table`` in the
model generates it:

.. list-table:: Threshold magnitudes TH[4·group + mantissa]
   :header-rows: 1

   * - group
     - mantissa 0
     - 1
     - 2
     - 3
   * - 0
     - 47
     - 47
     - 47
     - 47
   * - 1
     - 42
     - 42
     - 42
     - 42
   * - 2
     - 40
     - 40
     - 39
     - 39
   * - 3
     - 38
     - 37
     - 36
     - 36
   * - 4
     - 35
     - 34
     - 34
     - 33
   * - 5
     - 32
     - 31
     - 31
     - 30
   * - 6
     - 30
     - 29
     - 28
     - 27
   * - 7
     - 27
     - 26
     - 25
     - 25
   * - 8
     - 24
     - 23
     - 22
     - 22
   * - 9
     - 21
     - 20
     - 20
     - 19
   * - 10
     - 18
     - 18
     - 17
     - 16
   * - 11
     - 16
     - 15
     - 14
     - 14
   * - 12
     - 13
     - 12
     - 11
     - 11
   * - 13
     - 10
     - 9
     - 8
     - 8
   * - 14
     - 7
     - 6
     - 5
     - 4
   * - 15
     - 3
     - 2
     - 1
     - 0

Edges of one check that are issued in one cycle sit in different slots and so draw on different
generators, and the edges of one check issued in different cycles draw on different leaps, so
every check sees k·d_c independent thresholds in a pass, as section 6.5.2 of the reference
chapter requires. The Z lanes of a slot share its thresholds because they feed Z different
checks.

Stopping and results
--------------------

The stop check runs in every cycle t from N − 1 + D on, that is once pass 0 is fully visible. It
sees every commit visible in cycle t. A frame ends in the first such cycle in which one of these
holds:

* every S_c is zero: the frame has converged, commits that are not yet visible are discarded, and
  the decision memory holds exactly the x̂ that gives H·x̂ = 0;
* t = (cap + 1)·N − 1 + D with cap = ``T1_ITER_CAP``: the last pass is fully visible and S is not
  zero, so the frame has failed, and the decision memory holds the decisions at the end of pass
  cap.

After pass cap the engine issues nothing more and only waits for the commits of its last cycles.
The end of pass p is cycle (p + 1)·N − 1 + D; there the visible state holds every column of
passes 0 to p and none of pass p + 1, and its syndrome weight (the number of non-zero S_c) and
decisions are the per-pass figures of the model.

.. list-table:: Frame result
   :header-rows: 1

   * - field
     - width
     - value
   * - converged
     - 1
     - S was zero at the end
   * - stopped
     - 1
     - the frame ended on a stop request; the other fields are then not defined
   * - passes
     - 8
     - ⌊(t − D)/N⌋, the last pass with a visible column; equals cap on failure
   * - corrected 0 to 1
     - 16
     - active bits with y_v = 0 and x̂_v = 1
   * - corrected 1 to 0
     - 16
     - active bits with y_v = 1 and x̂_v = 0

Every frame is unloaded after its result, one word per active block column (payload columns in
order, then parity columns), with shortened lanes read as zero. A failed frame holds the
decisions at the end of pass cap, so that they can be checked, and its receiver discards them.

A stop request ends the frame at once. Nothing more is committed or issued, the result says
stopped, and the unloaded decisions are not defined. A request that meets the end of the frame in
the same cycle may end it either way, and the result says which.

Cycle budget
------------

A frame that ends in cycle t uses t + 1 issue cycles. Back to back, the next frame starts pass 0
a fixed G = 6 cycles after the end of the previous one, and its load overlaps the previous decode,
so a codeword costs t + 1 + G cycles, or (passes + 1)·N + D + G at most.

The pass length N of each test code follows from its packing. The figures below hold for both
builds with 64 bytes of metadata (K_p = 131 at Z = 256, and at Z = 128 with half the metadata).
The unbound schedule, which issued the active entries eight per cycle in table order with a
column held over two cycles where needed, is given for comparison.

.. list-table:: Cycles per pass
   :header-rows: 1

   * - code
     - active entries E
     - unbound, ⌈E/8⌉
     - bound, one cycle per column
   * - ``code_mb8``
     - 440
     - 55
     - 69
   * - ``code_mb9``
     - 440
     - 55
     - 69
   * - ``code_mb16``
     - 466
     - 59
     - 71
   * - ``code_twin``
     - 430
     - 54
     - 69
   * - ``code_w5``
     - 688
     - 86
     - 136

A column must sit in one cycle, so two columns share a cycle only when their weights sum to eight
or less. Weight-3 columns therefore pair with a weight-2 or weight-3 column at best, and each
weight-5 column of ``code_w5`` leaves three slots idle. Letting a column spread over two cycles
would bring the passes within two cycles of the unbound ones (56 on ``code_mb9``, 88 on
``code_w5``), at the cost of a variable-node stage that sums over three words and of commits held
for a cycle. One cycle per column meets the target below, and it keeps the variable-node stage to
the slots of one word. Windows of one to four open cycles give 74, 70, 69 and 69 cycles on
``code_mb9``, so three are kept.

Parameter choice
----------------

The parameters were chosen on the model with the 9-row test code (``code_mb9``, E = 440), hard
reads at a raw bit error rate of 10^−3 over the transmitted bits, random payloads with 64 bytes of
metadata, and ``T1_SEED`` = 1. ``make t1-explore`` runs ``python3 dv/model/t1_explore.py``, which
prints the packing figures above, runs the grid of settings and then the finalists on 200 frames.

.. list-table:: Recommended setting on 200 frames (pass limit 16, G = 6, N = 69)
   :header-rows: 1

   * - k
     - beta
     - alpha
     - failed frames
     - average passes
     - most passes
     - average cycles t + 1
     - cycles per codeword
   * - 4
     - 0
     - 5
     - 0
     - 6.59
     - 10
     - 510.5
     - 516.5

The grid covered every k, beta and alpha on 24 frames first. Its ten best settings all have
beta = 0, k of 2 to 4 and alpha of 4 to 7. With β of 1/4 or less, message 0 raises an edge state
by one LSB per pass instead of three, and decoding is several times slower. The recommended
setting (k = 4, β = 1/2, α = 3/4) meets the 600-cycle target with 517 cycles per codeword, and no
frame failed or converged to a wrong codeword.

Sum-product check. ``python3 dv/model/t1_check.py`` decodes the same frames with floating-point
sum-product (flooding, 50 iterations, exact channel LLRs) and with the model at the recommended
setting:

.. list-table:: Model against sum-product, 10 frames per point
   :header-rows: 1

   * - raw BER
     - sum-product failures
     - sum-product iterations
     - model failures (16 passes)
     - model passes
   * - 10^−3
     - 0
     - 2.5
     - 0
     - 6.1
   * - 3·10^−3
     - 0
     - 8.6
     - 7
     - 15.5
   * - 5·10^−3
     - 9
     - 23.0
     - 10
     - 16.0

Tier 1 loses to sum-product well before sum-product itself fails, which is the poor worst case
that the recovery ladder hands to tier 2. The same script tests the model's own invariants: the
symmetry rule of every transfer function, the mirror rule and accuracy of the thresholds, the
generator leap against 16 single steps, the running syndrome against H·x̂ at the end of every
pass, the result counts, and that a lower pass limit ends on exactly the decisions of that pass.

Verification
------------

The model is the reference for the engine. ``make model-t1`` runs ``python3 dv/model/t1_check.py``,
the self-test and sum-product comparison described above. The unit testbench
(``dv/unit/t1/tb_t1_engine.sv``, run by ``make test-t1-large`` and ``make test-t1-small``) drives
the engine through its ports only.
``dv/unit/t1/t1_vectors.py`` encodes random sectors as the codec chapter states, reads them with
bit errors, runs the model and writes the frames and the expected results. The testbench loads the
five test codes through the broadcast, then sends the frames, and compares every result and every
unloaded decision word with the model. It also recomputes H·x̂ from the unloaded decisions and
compares its weight with the model's.

The unit testbench and the top-level testbench verilate the engine as a hierarchical block, so its
C++ is written and compiled once, however many engines the build has. For the large top-level
testbench (``make tb-build``) Verilator writes 101.8 MB of C++ for the engine block and 113.6 MB
for the rest of the testbench.

.. list-table:: Unit test frames
   :header-rows: 1

   * - group
     - frames
     - covers
   * - pass by pass
     - 17
     - one read of ``code_mb9``, ``code_mb16`` and ``code_w5`` at raw BER 4·10^−3, decoded alone
       with every pass limit from 0 up, so that the decisions at the end of every pass are compared;
       the extra cycles of each extra pass must be exactly N
   * - k and β
     - 16
     - every k and beta, random alpha and seed, raw BER 10^−3 to 3·10^−3, pass limit 6
   * - α
     - 8
     - every alpha; alpha = 7 at raw BER 5·10^−3 with 30 passes saturates priors and edge states
   * - shortening
     - 5
     - metadata of 0 to 56 bytes, so whole shortened columns and payloads that end inside a column;
       the shortened lanes of the load carry random bits
   * - early stop
     - 3
     - a clean read (stop at the end of pass 0), one bit error, and the code with a planted
       weight-2 codeword
   * - stop request
     - 8
     - a stop 30 to 251 cycles after the load of a frame that would run 20 passes, each followed by
       a normal frame
   * - back to back
     - 22
     - alternating codes, load and unload overlapping the decode, 30% random stalls on the load,
       result and unload ports
   * - register writes
     - 4
     - two pairs of frames; ``T1_CTRL``, ``T1_ITER_CAP`` and ``T1_SEED`` all change while the first
       frame of a pair decodes, which must keep the old values, and the second frame, loaded at
       once, must decode with the new ones; the second frame is set up before the write in one
       pair and after it in the other, and a write that lands after the first frame's result
       fails the test
   * - target
     - 200
     - ``code_mb9`` at raw BER 10^−3, recommended setting, back to back without stalls

Every frame that is decoded alone must also show the same fixed latency, per code, from its last
load word to its result beyond the model's cycle count. The simulation starts from a random state
(``+verilator+rand+reset+2``).

.. list-table:: Unit test results
   :header-rows: 1

   * - measure
     - large build (Z = 256)
     - small build (Z = 128)
   * - frames compared with the model; every result and decision word equal, every stop request
       honoured
     - 83 and 200
     - 83 (the target group is not run)
   * - cycles of one extra pass on ``code_mb9``, ``code_mb16``, ``code_w5``
     - 69, 71 and 136, equal to N
     - 69, 71 and 136, equal to N
   * - last load word to result, beyond the model's t + 1
     - 71 on ``code_mb9``, 72 on ``code_mb16`` and ``code_w5``
     - 71 on ``code_mb9``, 72 on ``code_mb16`` and ``code_w5``
   * - tier-1 target, 200 codewords back to back on ``code_mb9`` at raw BER 10^−3
     - 523.1 cycles per codeword against 600
     -
