Codec
=====

A frame is the unit that is encoded, stored on the die and decoded as one codeword. Its payload
holds sector data, metadata and a CRC-32C. The payload is scrambled and then encoded with a
shortened quasi-cyclic LDPC code whose parity part is dual-diagonal. The large build carries one
sector per frame at Z = 256. The small build splits a sector into two frames at Z = 128, so a frame
fills the same number of block columns in both builds and the same base matrices serve both.

Frame format
------------

The payload of a frame contains, in order, ``FRAME_DATA_BYTES`` bytes of data, M_f bytes of
metadata and the four bytes of the CRC-32C, least significant byte first. It is
P = 8·(``FRAME_DATA_BYTES`` + M_f + 4) bits long. M is the descriptor's ``meta_len`` (0 to 64, a
multiple of 8).

.. list-table:: Frame parameters
   :header-rows: 1

   * - parameter
     - large build
     - small build
   * - circulant size Z
     - 256
     - 128
   * - frames per sector
     - 1
     - 2
   * - ``FRAME_DATA_BYTES``
     - 4,096
     - 2,048
   * - metadata bytes per frame M_f
     - M
     - M/2
   * - P at M = 0
     - 32,800
     - 16,416
   * - P at M = 64
     - 33,312
     - 16,672
   * - block columns holding payload, M = 0 and M = 64
     - 129 and 131
     - 129 and 131

Byte b of the payload, bit i (bit 0 being the least significant), is payload bit 8b + i. The CRC
value c therefore fills payload bits 8·(``FRAME_DATA_BYTES`` + M_f) to P − 1, with c[0] first.

Small build frames
~~~~~~~~~~~~~~~~~~

Frame f (0 or 1) of a sector carries data bytes 2048·f to 2048·f + 2047 and metadata bytes
f·M/2 to (f + 1)·M/2 − 1. Each frame has its own CRC over its own data and metadata, and its page
address has ``cel_page_t.frame`` = f, so the two frames are scrambled with different seeds. Frame
0 is sent first. Each frame is read and decoded on its own.

CRC-32C
-------

The CRC is the Castagnoli CRC-32C, computed over the unscrambled data bytes followed by the
unscrambled metadata bytes, bit 0 of each byte first.

.. list-table:: CRC-32C parameters
   :header-rows: 1

   * - parameter
     - value
   * - polynomial
     - 0x1EDC6F41 (0x82F63B78 reflected)
   * - initial value
     - 0xFFFFFFFF
   * - input and output
     - reflected
   * - final XOR
     - 0xFFFFFFFF
   * - check value, ASCII "123456789"
     - 0xE3069283

Scrambler
---------

The scrambler is a 32-bit Fibonacci LFSR s[31:0] for x^32 + x^22 + x^2 + x + 1
(``cel_pkg::SCRAMBLER_TAPS`` = 0x80200003 marks bits 31, 21, 1 and 0). Each step outputs
o = s[31] and then loads s with {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]}. The first output o_0 is
s0[31] of the seed.

The seed is s0 = page ^ K(die), where page is the 32-bit ``cel_page_t`` value of the frame and
K(d) = (d · 0x9E3779B9) mod 2^32. A seed of zero is replaced by 1. Payload bit n, for n = 0 to
P − 1, is XORed with o_n. This covers data, metadata and CRC alike. The CRC is computed before
scrambling, and the parity is computed over the scrambled payload and is sent unscrambled.

.. list-table:: Scrambler examples, outputs o_0 to o_63 packed with o_n in bit n
   :header-rows: 1

   * - die
     - page
     - K(die)
     - s0
     - o_63 … o_0
   * - 3
     - 0x18450123 (block 0x123, wordline 0x45, page type 2, unit 1, frame 0)
     - 0xDAA66D2B
     - 0xC2E36C08
     - 0x85E62E261036C743
   * - 0
     - 0x00000000
     - 0x00000000
     - 0x00000001
     - 0xC516DB6D80000000

Codes
-----

A code is given by a base matrix of mb block rows and nb block columns, of which the first
kb = nb − mb are information columns and the last mb are parity columns. Each non-zero entry
(row i, column j, shift s) stands for a Z × Z circulant permutation with shift s' = s mod Z. Check
r of block row i is connected to lane (r + s') mod Z of block column j. With
(P^s x)[r] = x[(r + s) mod Z], the checks of row i see P^s x_j from column j. Shifts are stored as
8-bit values for Z = 256, and the small build uses the same values modulo 128.

.. list-table:: Code limits
   :header-rows: 1

   * - item
     - limit
   * - block rows mb
     - 8 to 16
   * - block columns nb
     - at most 160, with kb ≥ 1
   * - non-zero circulants
     - at most 704
   * - information column weight
     - 3 to 5, no row repeated in a column
   * - row weight
     - any, up to nb

Entries are listed column-major, with columns ascending and rows ascending inside a column.

The parity part has a fixed structure. Column kb holds three circulants, in rows 0, r_mid and
mb − 1, with shifts a, 0 and a, where 1 ≤ r_mid ≤ mb − 2 and a is any shift. Column kb + t, for
t = 1 to mb − 1, holds the identity in rows t − 1 and t. A code whose parity columns differ from
this is refused when it is enabled.

Shortening and transmission
---------------------------

Codeword bit n lies in block column n / Z (integer division), lane n mod Z. Payload bit n is
codeword bit n for n < P. Bits P to kb·Z − 1 are shortened. They are known to be zero and are
neither stored nor sent. Parity block t (t = 0 to mb − 1) is block column kb + t. A job whose
payload does not fit, with P > kb·Z, completes ``BAD_DESCRIPTOR``.

A frame is sent as the P payload bits in order, followed by the parity blocks t = 0 to mb − 1,
each from lane 0 to lane Z − 1. It is n_tx = P + mb·Z bits long. On the 64-bit streams, beat k
carries transmitted bits 64k to 64k + 63, with bit 64k + i in ``TDATA[i]``. Because n_tx is a
multiple of 32, the last beat holds either 4 or 8 valid bytes, and ``TKEEP`` is 0x0F or 0xFF on
it. The read-data planes use the same packing.

.. list-table:: Transmitted length and rate at M = 64
   :header-rows: 1

   * - mb
     - n_tx, Z = 256
     - n_tx, Z = 128
     - rate P/n_tx
   * - 8
     - 35,360
     - 17,696
     - 0.942
   * - 9
     - 35,616
     - 17,824
     - 0.935
   * - 16
     - 37,408
     - 18,720
     - 0.891

Encoding
--------

Let u_j be block j of the scrambled payload, with zeros past bit P. The parity blocks p_0 to
p_{mb−1} are found from the information syndromes λ_i by back-substitution:

1. λ_i = ⊕ P^s u_j over the information entries (i, j, s) of row i, for every row i.
2. p_0 = λ_0 ⊕ λ_1 ⊕ … ⊕ λ_{mb−1}.
3. p_1 = λ_0 ⊕ P^a p_0.
4. p_{t+1} = p_t ⊕ λ_t, XORed also with p_0 when t = r_mid, for t = 1 to mb − 2.

Step 2 holds because the sum of all block rows cancels every staircase block and both P^a p_0
terms. Row mb − 1 (λ_{mb−1} ⊕ P^a p_0 ⊕ p_{mb−1} = 0) then holds without being used, so the
parity part is invertible for every a and r_mid. The codeword c satisfies H·c = 0 over GF(2), with
the shortened bits taken as zero.

Code files
----------

Test codes are kept as text files in ``dv/tests/cases/code_<name>.txt``. Lines that start with
``#`` are comments. The first other line holds mb, nb and the circulant count. It is followed by
one line ``row column shift`` per circulant, in column-major order, with shifts for Z = 256.

Test codes
----------

The test codes are written by ``python3 dv/model/gen_codes.py`` from fixed seeds, and
``python3 dv/model/gen_codes.py --check`` fails if a committed file differs from its regenerated
text. Every code has kb = 131 or more, so every metadata length fits in both builds. ``full16``
and ``full9`` fill the code table's 704 entries exactly, with nb = 160. Rows of the information
columns are chosen to balance row weights, and shifts are drawn at random, keeping only draws
that close no 4-cycle at Z = 256 or Z = 128 and, among those, the one that closes the fewest
6-cycles. The generator recounts both kinds of cycle on the finished code and refuses any 4-cycle
that was not planted.

.. list-table:: Test codes
   :header-rows: 1

   * - name
     - mb
     - nb
     - circulants
     - information weights
     - r_mid, a
     - rate at M = 64
     - girth, Z = 256 and 128
     - zero-sum 6-cycles, Z = 256 and 128
   * - ``mb9``
     - 9
     - 140
     - 440
     - 103 × 3, 28 × 4
     - 4, 1
     - 0.935
     - 6 and 6
     - 301 and 781
   * - ``mb8``
     - 8
     - 139
     - 440
     - 101 × 3, 30 × 4
     - 6, 37
     - 0.942
     - 6 and 6
     - 573 and 1,429
   * - ``mb16``
     - 16
     - 147
     - 466
     - 91 × 3, 40 × 4
     - 7, 200
     - 0.891
     - 6 and 6
     - 10 and 41
   * - ``w5``
     - 16
     - 147
     - 688
     - 131 × 5
     - 8, 129
     - 0.891
     - 6 and 6
     - 1,781 and 4,152
   * - ``twin``
     - 8
     - 139
     - 430
     - 111 × 3, 20 × 4
     - 1, 3
     - 0.942
     - 4 and 4
     - 418 and 1,056
   * - ``full16``
     - 16
     - 160
     - 704
     - 49 × 4, 95 × 5
     - 7, 200
     - 0.891
     - 6 and 6
     - 1,437 and 3,386
   * - ``full9``
     - 9
     - 160
     - 704
     - 70 × 4, 81 × 5
     - 4, 1
     - 0.935
     - 6 and 6
     - 11,367 and 24,160

The 6-cycles are counted in the base graph, and each one stands for Z cycles of the lifted graph.
The parity parameters vary between codes so that r_mid = 1, r_mid = mb − 2 and shifts a of 128
and above (taken modulo 128 in the small build) are all exercised.

``twin`` is the code for the miscorrection case. Its information columns 5 and 69 hold the same
rows and shifts, so lane l of column 5 together with lane l of column 69 is a codeword of weight
2 for every l. Both columns lie in the payload for every metadata length. A single bit error in
either column leaves a syndrome that is met equally well by flipping the other column's bit, so
a hard decoder can converge to the wrong codeword. The CRC-32C detects every 2-bit error at this
length and flags the result. The only 4-cycles of ``twin`` are the three between these two
columns.

Model and encoder log
---------------------

``dv/model/codec.py`` is the reference model of this chapter. Run alone, it checks the CRC check
value, the scrambler examples above, the bit order and the beat packing, and encodes random
payloads on every test code at both Z and at metadata lengths 0 and 64, each of which must give
H·c = 0.

``python3 dv/model/check_encoded.py <log>`` checks the encoder log of a testbench run. For every
job it recomputes the transmitted stream with the model and compares it with the logged beats bit
for bit (bytes outside ``TKEEP`` are ignored). It also builds H over GF(2) with galois from the
code file, independently of the model, and checks H·c = 0 on the logged codeword. An empty log, an
unparsable line or any mismatch fails the check.

.. list-table:: Encoder log lines
   :header-rows: 1

   * - line
     - meaning
   * - ``codefile <code_id> <file>``
     - code file used for a code id, written at the top of the log
   * - ``job <tag> code <code_id> die <die> page <hex32> meta <M> z <Z>``
     - start of one frame, with the frame's ``cel_page_t`` value and the descriptor's ``meta_len``
   * - ``payload <hex>``
     - unscrambled data and metadata bytes of the frame, byte 0 first, two hex digits per byte
   * - ``beats <n>``
     - followed by n lines ``<hex16> <hex2>``, the 64-bit ``TDATA`` (most significant nibble
       first) and ``TKEEP`` of each beat
   * - ``end``
     - end of the frame
