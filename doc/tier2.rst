Tier-2 engine
=============

The tier-2 engine (``cel_t2_engine``) decodes one frame of 4-bit LLRs with layered normalized
min-sum. A layer is one block row of the code. Each layer is processed in two passes over its
circulants, two circulants per cycle. Pass 1 reads the a-posteriori values (APP) and the stored
check-to-variable messages of the row and finds, for every check, the two smallest magnitudes,
the position of the smallest and the product of the signs. It hands the variable-to-check value
and the stored message of every edge to pass 2 through the edge FIFO. Pass 2 forms the new
messages from them and writes the new APP values and messages back. In relaxed mode each message
moves only part of the way towards its new value, with β = 2^−m.

Every value in this chapter is an integer, and every rounding and saturation is fixed, so the
engine and the bit-exact model produce the same messages, APP values and decisions after every
layer. Results never depend on stalls or on the timing of the ports.

Number formats
--------------

All LLR-domain quantities share one scale: one LSB of a channel LLR, of a message and of an APP
value is the same. A positive value favours bit 0.

.. list-table:: Widths
   :header-rows: 1

   * - quantity
     - symbol
     - format
     - range
   * - channel LLR
     - L_v
     - 4-bit two's complement
     - −7 to +7 (an input of −8 is taken as −7)
   * - APP value
     - A_v
     - 8-bit two's complement
     - −127 to +127, saturating
   * - stored message
     - R_e
     - 9-bit two's complement, three fraction bits (value R_e/8)
     - −248 to +248
   * - message
     - r_e
     - 6-bit two's complement
     - −31 to +31
   * - variable-to-check value
     - Q_e
     - 9-bit two's complement, exact
     - −158 to +158
   * - magnitude and minima
     - μ_e, min1, min2
     - 8-bit unsigned
     - 0 to 158, 255 as the start value

The message of a stored value is rounded to nearest with ties away from zero:
msg(R) = sign(R)·((abs(R) + 4) >> 3). In normal mode every stored value is a multiple of 8, so
msg(R) = R/8 exactly.

Registers
---------

The engine samples ``T2_CTRL`` when it starts the first layer of a frame. A write during a decode
takes effect from the next frame on. Relaxed mode is chosen per frame by the ``relaxed`` bit of
the frame context.

.. list-table:: Register fields used by the engine
   :header-rows: 1

   * - register
     - field
     - meaning
   * - ``T2_CTRL``
     - [7:0] limit
     - highest iteration I, 1 to 255; 0 is taken as 1
   * - ``T2_CTRL``
     - [9:8] m
     - relaxation β = 2^−m, m = 1 to 3, used only in relaxed mode
   * - ``T2_CTRL``
     - [15:12] n
     - normalization factor α = (16 − n)/16, so 0 gives plain min-sum and 4 gives 0.75

Frame
-----

A frame is decoded from these inputs: the code (one of the resident codes, in the engine's own
copy of the code table), the payload length P = ``payload_bits`` of the frame context, and the
channel LLR of every transmitted bit. Payload columns are block columns 0 to K_p − 1 with
K_p = ⌈P/Z⌉, and parity columns are kb to nb − 1. These are the active columns.

Block columns K_p to kb − 1 are shortened. Their entries are inactive: they are never read or
written, and they take no part in any minimum, sign product or syndrome, which is the exact
treatment of a known zero. In column K_p − 1, lanes P − (K_p − 1)·Z to Z − 1 are shortened lanes.
A shortened lane holds A = +127 after the load and after every write, whatever the update computes,
so its decision is always 0.

Before the first layer, A_v = L_v for every lane of an active column that is not a shortened lane,
and every stored message is 0.

Schedule
--------

Layers are the block rows 0, 1, ..., mb − 1, in this order in every iteration. Iteration i
(i = 1, 2, ...) consists of layers (i − 1)·mb to i·mb − 1 of the frame, layer ℓ being block row
ℓ mod mb.

The entries of block row r are split by the parity of their block column into an even list and an
odd list. Each list holds first the leading entries, whose column also has an entry in block row
(r + 1) mod mb, and then the other entries, each group in ascending column order. Pair j of the
row holds entry j of the even list in slot 0 and entry j of the odd list in slot 1, for j = 0 to
max(e_r, o_r) − 1, where e_r and o_r are the lengths of the two lists. A slot past the end of its
list is empty, and a slot that holds a shortened column is inactive. The two slots of a pair
always lie in different APP banks, so both circulants of a cycle are read and written without
conflict. The position of an edge in the row is 2·j + slot.

The values computed for a layer do not depend on the pair order, because a column appears at
most once in a block row and the minimum rules below have no order-dependent outcome. The order
only sets the timing. A column that layer ℓ passes on to layer ℓ + 1 is written early in pass 2
of layer ℓ, and it is usually read late in pass 1 of layer ℓ + 1.

Layer update
------------

Layer ℓ updates check c (lane c, 0 to Z − 1) of block row r from its active edges. Edge e lies in
block column j with shift s' = shift mod Z and reads lane (c + s') mod Z of that column, as the
codec chapter states. R_e is the edge's stored value, taken as 0 in iteration 1.

Pass 1, for every active edge e of the row:

1. a_e = A_j[(c + s') mod Z], the current APP value.
2. Q_e = a_e − msg(R_e).
3. σ_e = 1 when Q_e < 0, else 0, and μ_e = abs(Q_e).

The row then yields, per check:

* min1, the smallest μ_e, and idx, the lowest position whose μ_e equals min1;
* min2, the smallest μ_e over the edges other than idx (255 when there is no other edge);
* S = XOR of σ_e over the active edges;
* the syndrome bit, the XOR of (a_e < 0) over the active edges.

Pass 2, for every active edge e of the row, with Q_e, σ_e and R_e as pass 1 found them and
a_e = Q_e + msg(R_e):

1. μ* = min2 when e is at position idx, else min1.
2. ρ = min(31, (μ*·(16 − n) + 8) >> 4), the normalized magnitude rounded to nearest with ties
   upward.
3. r_new = −ρ when S ⊕ σ_e = 1, else +ρ.
4. Normal mode: R'_e = 8·r_new, and the message is r' = r_new.
5. Relaxed mode: d = 8·r_new − R_e, step = sign(d)·((abs(d) + 2^(m−1)) >> m), R'_e = R_e + step,
   and the message is r' = msg(R'_e). Because abs(step) ≤ abs(d), R'_e lies between R_e and
   8·r_new and never saturates.
6. A'_j[(c + s') mod Z] = min(127, max(−127, Q_e + r')), or +127 on a shortened lane.
7. R_e ← R'_e and A_j ← A'_j.

Every rounding acts on a magnitude, so mirrored LLRs give exactly mirrored messages and APP
values in both modes. For example, with m = 2, R_e = −13 (−1.625) and r_new = +4, d = 45,
step = (45 + 2) >> 2 = 11, R'_e = −2 and r' = msg(−2) = 0. With mirrored inputs R_e = +13 and
r_new = −4 give R'_e = +2 and r' = 0.

The decision of a bit is x̂_v = 1 when A_v < 0, and 0 otherwise.

Stopping and results
--------------------

Each layer ℓ yields two flags: ok, when the syndrome bit of every check of its row is zero in pass
1, and flip, when pass 2 changes the decision of at least one lane of the row (A'_j < 0 differs
from a_e < 0). A counter g starts at 0 with the frame and, after each layer, becomes g + 1 when ok
is set and flip is clear, and 0 otherwise.

The frame ends after the first layer in which one of these holds:

* g = mb: the last mb layers checked every row against decisions that none of them changed, so
  H·x̂ = 0 for the decisions held at the end, and the frame has converged;
* the layer is the last one of iteration I: the frame has failed, and the decisions are those
  after that layer.

Nothing of a later layer is written. The iteration count of the frame is ⌈(ℓ + 1)/mb⌉ for the
final layer ℓ, which equals I on failure. A frame that converges in iteration i is therefore
reported with i, and the earliest convergence is after layer mb − 1 of iteration 1, when the
channel decisions already satisfy every row and no layer changes them.

.. list-table:: Frame result (``cel_t2_result_t``)
   :header-rows: 1

   * - field
     - width
     - value
   * - ``slot``
     - ``SLOT_W``
     - job slot of the frame context
   * - ``converged``
     - 1
     - the frame ended with g = mb and no uncorrectable memory word
   * - ``stopped``
     - 1
     - the frame ended on a stop request
   * - ``ecc_fail``
     - 1
     - an uncorrectable word was read from a memory of the engine, or the frame's code is bad in
       the engine's copy
   * - ``load_ecc_fail``
     - 1
     - a load word carried ``ecc_fail``
   * - ``iterations``
     - 8
     - iteration count of the final layer, 0 when no layer ran
   * - ``corrected_0to1``
     - 16
     - active bits, shortened lanes excluded, with L_v ≥ 0 and x̂_v = 1
   * - ``corrected_1to0``
     - 16
     - active bits, shortened lanes excluded, with L_v < 0 and x̂_v = 0

When ``stopped``, ``ecc_fail`` or ``load_ecc_fail`` is set, ``converged`` is clear, the counts
are zero, and ``iterations`` and the unloaded decisions are not defined. A frame whose load carried ``ecc_fail`` is
not decoded: it ends after its load with ``iterations`` = 0.

Every frame is unloaded after its result has been accepted: one word per active block column,
payload columns 0 to K_p − 1 and then parity columns kb to nb − 1, each word holding x̂ of its Z
lanes, lane l in bit l. Shortened lanes read as 0.

Memory errors
-------------

Every memory of the engine is protected by SECDED on every 64-bit group. The APP, message and
hard-decision memories and the edge FIFO place ``cel_secded_enc`` and ``cel_secded_dec`` in parts
of their own, and the row lists and the replay queue are ``cel_sram_secded_1r1w`` RAMs. A single
error is corrected on the read and not written back. A double error in a read of an active slot of layer ℓ, by pass 1 from the
APP or message memory or by pass 2 from the edge FIFO, ends the frame with ``ecc_fail`` set, at
the latest when layer ℓ completes, and nothing of a later layer is written. A frame that ends by convergence
or by the limit at a layer before ℓ is not affected. Message reads of iteration 1 are ignored with
their ECC result, since the memory holds no value of the frame yet. A double error in an APP or a
hard-decision word of an active column read by the count scan also sets ``ecc_fail``. A double
error met by the unload sets ``o_unload_ecc_fail`` on that word, and the receiver must fail the
attempt.

Only the slots of a pair that hold an entry are read from the row lists. A row-list read with a
double error, or any row-list read of a code whose copy is bad, gives a pair without active slots,
and the frame ends with ``ecc_fail`` by the rule above, with ℓ the layer of the pair. The first
such double error marks the code bad in ``o_copy_bad`` from the next cycle, and only a
``BC_COMMIT`` of the code clears it, so every later frame on the code fails at its first layer.
``o_copy_corrected`` and ``o_copy_failed`` pulse, registered, for a row-list read with a corrected
word and for the read that marks a code bad. Reads of a code that is already bad give neither.

A pair read back from the replay queue with a double error is not issued to pass 2, because its
flags and columns cannot be trusted. The frame ends with ``ecc_fail`` when the pair reaches the
head of the queue and pass 2 would take it, as a stop request ends it, and nothing more is
written. ``o_queue_corrected`` and ``o_queue_failed`` report the edge FIFO in bit 0, for every
read with a corrected or an uncorrectable word, and the replay queue in bit 1, for every pair with
a corrected or an uncorrectable word as it leaves the queue, in a run or in the drain.

Ports
-----

.. list-table:: cel_t2_engine ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_iter_limit``, ``i_relax_m``, ``i_norm``
     - in
     - 8, 2, 4
     - ``T2_CTRL`` fields limit, m and n
   * - ``i_bcast_valid``, ``i_bcast``, ``o_bcast_ack``
     - in, in, out
     - 1, ``cel_bcast_t``, 1
     - code broadcast; the acknowledgement follows ``BC_COMMIT`` by two cycles
   * - ``i_load_valid``, ``o_load_ready``
     - in, out
     - 1, 1
     - one block column of LLRs per beat
   * - ``i_load_job``, ``i_load_word``
     - in
     - ``cel_t2_job_t``, ``cel_fb_llr_word_t``
     - frame context, held over the frame; column, last flag, ``ecc_fail`` and Z LLRs, lane l in
       ``llr[l]``
   * - ``i_stop``, ``i_stop_slot``
     - in
     - 1, ``SLOT_W``
     - one-cycle stop request for the frame of this job slot
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - out, in, out
     - 1, 1, ``cel_t2_result_t``
     - one result per loaded frame
   * - ``o_unload_valid``, ``i_unload_ready``
     - out, in
     - 1, 1
     - one block column of decisions per beat
   * - ``o_unload_col``, ``o_unload_data``, ``o_unload_last``, ``o_unload_slot``,
       ``o_unload_ecc_fail``
     - out
     - 8, Z, 1, ``SLOT_W``, 1
     - block column, its decisions, last column, job slot, uncorrectable APP word
   * - ``o_ecc_corrected``, ``o_ecc_failed``
     - out
     - 3, 3
     - registered SECDED reports of the reads of the APP, message and hard-decision memories,
       in bits 0, 1 and 2, a double error taking precedence over a single one
   * - ``o_queue_corrected``, ``o_queue_failed``
     - out
     - 2, 2
     - registered SECDED reports of the edge FIFO in bit 0 and of the replay queue in bit 1, a
       double error taking precedence over a single one
   * - ``o_copy_corrected``, ``o_copy_failed``, ``o_copy_bad``
     - out
     - 1, 1, ``NUM_CODES``
     - registered pulses of a corrected row-list read and of the read that marks a code bad, and
       the bad codes of the copy, bit c for code c
   * - ``o_busy``
     - out
     - 1
     - a frame is held anywhere in the engine

.. list-table:: cel_t2_job_t
   :header-rows: 1

   * - field
     - width
     - description
   * - ``slot``
     - ``SLOT_W``
     - job slot, echoed in the result and the unload, matched by stop requests
   * - ``code``
     - ``CODE_W``
     - resident code of the frame
   * - ``payload_bits``
     - 16
     - P, the payload length in bits
   * - ``relaxed``
     - 1
     - decode in relaxed mode

The following rules hold at the ports.

- The engine holds one frame at a time. ``o_load_ready`` is high while no frame is held, that is
  out of reset and from the cycle after the last unload word of a frame has been taken. The context is
  sampled with the first beat.
- A frame is loaded as the soft stream of the frame buffer delivers it: payload columns 0 to
  K_p − 1, then parity columns kb to nb − 1, ``last`` on the final word. The column label of each
  word decides where it is written. Its code must have been acknowledged before the first beat.
- The result is offered after the decode and the count scan, and holds until ``i_result_ready``.
  The unload follows, one column per cycle under ``i_unload_ready``.
- A stop request applies to the frame of its slot while it is being loaded or decoded. A frame
  being loaded is loaded to its end and then ends at once. A decoding frame ends one cycle after
  the request. A request that meets the end of the decode in the same cycle gives the result that
  the decode reached. A request for any other slot, or during the count scan, the result or the
  unload, has no effect.
- The broadcast writes only the entries and the row lists of the code it names, so a frame on
  another code decodes on. ``BC_CANCEL`` leaves that code's copy undefined.
- The reset forgets the frame, and every valid and acknowledge output is low from its first
  edge. The code copy is not cleared by the reset, but its dimensions are, so every code must be
  broadcast again before a frame on it is loaded.

Pipeline and hazards
--------------------

Pass 1 and pass 2 each issue at most one pair per cycle, layer after layer, and pass 1 of layer
ℓ + 1 may run while pass 2 of layer ℓ runs. Pass 1 issues the pairs of a layer in schedule order,
except for one pair that rule 4 sets aside, and pass 2 issues them in the order that pass 1 did.
The flags of the first and the last pair of a layer follow that issue order. Stage numbers count
cycles from the memory read of a pass-1 pair and from the issue of a pass-2 pair. A pass-1 pair is
issued in the cycle before its stage 0, in which the memories load their address registers.

.. list-table:: Pipeline of one pair
   :header-rows: 1

   * - stage
     - pass 1
     - pass 2
   * - −1
     - pair issued, read addresses registered
     -
   * - 0
     - APP and message reads
     - pair issued from the replay queue
   * - 1
     - SECDED correction
     -
   * - 2, 3
     - APP bypass, shift of APP into check order (``cel_circ_shift``, two stages)
     - edge FIFO read requested at stage 3
   * - 4
     - msg(R_e) and Q_e, Q_e and R_e written to the edge FIFO
     - edge FIFO read
   * - 5
     - σ_e, μ_e, pair sorted, decision parity
     - SECDED correction of the FIFO word
   * - 6
     - min1, min2, idx, S and syndrome bits updated
     - μ*, normalization, sign, FIFO ECC result
   * - 7, 8
     -
     - relaxed update, R'_e, and a_e = Q_e + msg(R_e) at stage 8, columns released at stage 8
   * - 9
     -
     - r' and A'
   * - 10
     -
     - shift of A' into column order starts (``cel_circ_shift``, inverse, two stages)
   * - 11
     -
     - flip of the pair, layer flags and the stop decision
   * - 12
     -
     - shortened lanes
   * - 13
     -
     - ECC encoding, APP and message writes

A write in cycle t is seen by every memory read issued in cycle t + 1 and later. The APP bypass
(``cel_t2_bypass``) keeps the pass-2 writes of the last two cycles and sees the write of the next
cycle at stage 12. At stage 2 it replaces the memory word of a pass-1 read made in cycle t by the
youngest pass-2 write of its column made in cycles t to t + 3. The SECDED result of the memory
word still counts for the read. The hazard rules are:

1. Pending writes. A column becomes pending in the cycle after pass 1 issues its pair, and stops
   being pending in the cycle after the pass-2 pair that writes it reaches stage 8. A pass-1 pair
   is not issued while one of its active columns is pending, and the pairs behind it wait too
   unless rule 4 sets it aside. Columns that the two layers do not share are read without
   waiting.
2. Row results. Pass 1 of layer ℓ + 1 issues its last pair no earlier than the cycle in which pass
   2 of layer ℓ issues its last pair, because the row results of layer ℓ are held until pass 2 has
   used them in stage 6.
3. Pass 2 of layer ℓ issues its first pair in the cycle after stage 0 of the last pass-1 pair of
   layer ℓ, and then one pair per cycle without waiting.
4. Set aside. When the next pair of pass 1 waits on a pending column, is not the last pair of its
   layer and no pair is set aside, it is set aside in that cycle, in which no pair is issued, and
   the pair behind it becomes the next one. A pair set aside is issued in the first cycle in which
   none of its columns is pending, ahead of the next pair, and the last pair of the layer waits
   until it has been issued.

A column shared by layers ℓ and ℓ + 1, whose pair in pass 2 of layer ℓ is issued in cycle u, is
therefore read as follows.

.. list-table:: Reads of a shared column by layer ℓ + 1
   :header-rows: 1

   * - read (stage 0) in cycle
     - value taken at stage 2
   * - u + 1 to u + 9
     - none, the column is pending and pass 1 waits
   * - u + 10
     - from stage 12 of pass 2, in cycle u + 12, one cycle before the write
   * - u + 11
     - from the write port, in cycle u + 13 when pass 2 writes the column
   * - u + 12
     - from the bypass register that holds the write of one cycle before
   * - u + 13
     - from the bypass register that holds the write of two cycles before
   * - u + 14 and later
     - from the memory

Pass 2 reads no memory. It takes Q_e and R_e of each edge from the edge FIFO, as pass 1 formed
them, and no write can reach a column of the layer between its two passes, because the column is
pending from its pass-1 issue to its pass-2 write. The engine therefore computes exactly the
layer-by-layer sequence above. Pass 1 writes a pair into the FIFO at its stage 4 and pass 2 reads
it at its own stage 4, at least one cycle later. A FIFO word holds both slots of a pair, with the
stored value R_e taken as 0 in iteration 1.

By rules 2 and 3, the FIFO holds at most the pairs of one layer and one pair of the next. A row
has at most NB_MAX = 160 entries, that is 80 pairs, so the FIFO has 81 words.

A layer of p pairs that shares no column with the layer before it takes p cycles of pass-1 issue.
A shared column read early in the row costs a stall of up to 10 cycles, and less when its pair can
be set aside while the pairs behind it are issued.

The stop flags of layer ℓ are complete when its last pair reaches stage 11. Then the frame either
goes on or ends. The scheduler registers the end of the frame before it stops the passes, so that
no path runs from the layer flags of pass 2 into its issue logic. The pairs issued in the cycle of
the decision are discarded with the other pairs of later layers in flight, none of which has
reached stage 13, and the last writes of layer ℓ complete. The register stage between the issue
of a pass-1 pair and its read is matched by the release at stage 8 and the start of pass 2 one
cycle later, so the cycles per iteration are those of the rules above, and a frame ends one cycle
later than it would without the stage. After the frame ends, the count scan reads the decisions and the hard
decisions of the load at two columns per cycle and the result is offered.

Cycle budget
------------

On ``code_mb9`` (9 block rows, 440 circulants) an iteration takes 297 cycles in both builds, as
measured by ``make test-t2-small`` and ``make test-t2-large``. Two circulants per cycle without
stalls would take 220. The even and odd lists of a row differ in length, so an iteration of
``code_mb9`` holds 237 pairs. The rest comes from rule 1. About a quarter of the entries of a
block row sit in columns that the block row before also holds. A column that is written late in
pass 2 of layer ℓ, or read early in pass 1 of layer ℓ + 1 because it also leads that row, can
still stall pass 1 for up to 10 cycles when its pair cannot be set aside.

Microarchitecture
-----------------

.. list-table:: Memories (Z = 256)
   :header-rows: 1

   * - memory
     - organization
     - use
   * - row lists
     - one RAM per code and column parity, 16 rows × 80 words of 15 bits (column and shift) and
       8 SECDED check bits
     - written by the broadcast, read once per pair
   * - replay queue
     - 165 words of 77 bits (one issued pair) and 16 SECDED check bits
     - written after the issue of a pass-1 pair, read by pass 2
   * - APP
     - 2 banks by column parity × 80 words of Z·8 bits and SECDED
     - read by pass 1, the count scan and the unload, written by the load and pass 2
   * - messages
     - 2 banks × 352 words of Z·9 bits and SECDED
     - read by pass 1, written by pass 2
   * - edge FIFO
     - 2 slots × 81 words of Z·18 bits (Q_e and R_e of every lane) and SECDED
     - written by pass 1 at stage 4, read by pass 2 at stage 4
   * - hard decisions
     - 2 banks by column parity × 80 words of Z bits and SECDED
     - written by the load, read by the count scan

Every memory is held once and sees at most one read and one write per cycle, so each is a
1R1W register file (``cel_sram_1r1w``). Pass 1 reads the APP and message memories, pass 2 writes
them, and pass 2 reads only the edge FIFO.

A code has at most 704 circulants, and both edges of a pair are read in the same cycle, so the
message memory has two banks of 352 words. A pair with both slots takes the next word of each
bank. The edge of a pair with one slot takes the next word of the two banks in turn, so every bank
holds at most half the edges of the code, rounded up. The flag ``mswap`` of the pair tells when
its edge sits in the bank of the other slot. The fetch assigns the words in schedule order from
word 0 at the start of every iteration, so an edge has the same word in every iteration.

Each row takes 80 words of a row-list RAM. The broadcast holds every entry until the next entry
or the commit arrives, which tells whether its column goes on into the next row (for row mb − 1,
the column's first entry tells whether it holds row 0). A leading entry is then written at the front
of the row's words and any other entry at the back, counting down from the last word. The fetch
reads the front words in order and then the back words from the last one down, which gives the
list order of the schedule.

The row-list counts (e_r, o_r and the number of leading entries of each list, for every code and
row) and the code dimensions are flops. Every row-list RAM has its own address registers, and a
list read takes two cycles. The schedule of a frame is read ahead of its issue through a short
queue, so a stall on a pending column costs no extra cycle when it ends.

Every APP, message, FIFO and hard-decision memory is built of parts of eight SECDED groups (576
stored bits), each a module of its own (``cel_t2_ram_part``) with its own read and write address
registers, so no address net drives more than the register files of one part. The registers are
loaded in the cycle before the port is used: from the issue decision of pass 1, from the pass-2
write of the next cycle, from the load, from the count scan and the unload, or from the FIFO
pointers. The load data waits one cycle in a register, and the count scan and the unload see
their words three cycles after the request.

The bypass serves the pass-1 reads only. It holds the writes of the last two cycles of both slots
in 2 × 2 × Z·8 bits of flops, which the reads made in cycles u + 12 and u + 13 of the table
above need, and its data multiplexer at stage 2 has five inputs per slot.

The table gives the RAM bits (data and SECDED, row lists and the replay queue included) and the
flip-flop bits of the engine as written against a design that holds the APP and message memories
once per pass, with message banks of 400 words. The flip-flops are counted by
``make -C syn flops-t2`` before synthesis. The figures of a copy per pass hold the row lists and
the replay queue without their check bits.

.. list-table:: Storage of the engine against a copy of each memory per pass
   :header-rows: 1

   * - build
     - RAM bits, one copy and edge FIFO
     - RAM bits, copy per pass
     - flip-flop bits, one copy and edge FIFO
     - flip-flop bits, copy per pass
   * - small (Z = 128)
     - 2,025,703
     - 2,784,690
     - 84,530
     - 99,902
   * - large (Z = 256)
     - 3,565,681
     - 5,250,300
     - 161,996
     - 192,928

Of the 2,025,703 RAM bits of the small build, 912,384 are messages, 471,040 the row lists,
419,904 the edge FIFO and 184,320 APP values. A copy per pass would hold 2,073,600 bits of
messages and 368,640 of APP values. Pass 1 keeps the stored value R_e of each edge for two more
stages to write it into the FIFO, and pass 2 has no shifter into check order, because it takes Q_e
from the FIFO.
