Design review
=============

The plan was reviewed twice before RTL, by reviewers who saw only the requirements and the plan
and worked concrete cases through it, and its tracker and tier-1 check network were revised after
the first tracker and synthesis runs (rows 17 and 18). Each row gives the failing case, its severity, the fix in
the design, the make targets whose runs show the fix, with what each of them checks for it, and
the result of those runs on the RTL of this release.

.. list-table:: First review
   :header-rows: 1
   :widths: 3 26 6 20 30 15

   * - #
     - failing case
     - severity
     - fix
     - test or run
     - result on this release's RTL
   * - 1
     - With one block column per word in the tier-1 channel and decision memories, an eight-slot
       cycle that starts up to five columns stalls, and a pass takes about 140 cycles instead of 55.
     - high
     - Channel and decision memories are banked eight ways by block column.
     - ``test-t1-large``: the pass time of every frame pair against the model's schedule of the
       9-row code (E = 440), and the perf suite of 200 codewords at raw BER 1e-3 against 600
       cycles per codeword. ``test-t1-small``: the pass time against the model.
     - pass; 523.1 cycles per codeword against 600, 69 cycles per pass on the 9-row code as the model schedules it
   * - 2
     - A single-ported code table cannot feed the precheck and checker at one column per cycle,
       and alternating codes force serial cache reloads in every engine.
     - high
     - Each reader keeps a private copy of all resident codes in its own packing, filled by a
       broadcast on enable.
     - ``test-enc-large``, ``test-enc-small`` (codewords on alternating codes at one column per
       cycle), ``unit-pc-large``, ``unit-pc-small`` (every frame back to back on alternating
       codes, one word per cycle), ``test-oc-large``, ``test-oc-small`` (frames back to back
       without a stall cycle, on one code), ``tb-enc-throughput`` (the top-level encoder rate on
       one code), ``tb-read-codes`` and ``tb-small-read-codes`` (the same reads, with one planted
       error per 500 bits, on one code and then alternating on every channel between two slots
       of that code: equal decodes, and
       a completion span within a quarter of what a code-copy reload on every other decoded frame
       would add) and ``tb-read-throughput`` (the top-level rate at a 50 µs sensing time).
     - all pass in ``make test`` and ``make test-large``; ``tb-read-codes`` 22,472 cycles on one code and alternating, ``tb-read-throughput`` 9.06 GB/s
   * - 3
     - Holding a frame slot from request to data through a 50 µs sensing time limits the block to
       about 1.2 GB/s.
     - high
     - Hard-read slots are bound on the first beat and freed by the engine load; 256 job slots and
       per-channel credits cover the sensing time.
     - ``unit-fb-large``, ``unit-fb-small`` (a slot is bound only for a plane that is being
       written, never twice and never past the share, and ready is held low while every slot is
       bound, then resumed) and ``tb-read-throughput`` (400 reads at a 50 µs sensing time against
       8.9 GB/s).
     - all pass in ``make test`` and ``make test-large``; ``tb-read-throughput`` 9.06 GB/s against 8.9 GB/s
   * - 4
     - Jobs waiting for recovery kept their slots, so a weak die filled every slot and stopped
       first reads on all channels.
     - high
     - Separate recovery slots; a waiting job holds only its ladder state. A per-channel share of
       the hard-read slots (``HARD_SHARE``), and host and GC first reads sharing the tier-1
       passes by ``GC_GUARD`` rather than by frame count.
     - ``tb-read-weak-die`` and ``tb-small-read-weak-die`` (GC reads of one drifted die, whose
       channel may take every recovery slot, are seen holding all of them at once with a queue
       behind them, while host reads on the other channels complete within twice their latency
       alone plus 2,000 cycles), ``test-seq-large`` and ``test-seq-small`` (host over GC with the
       guard counted in passes, for ``GC_GUARD`` 1 and 3) and ``unit-fb-large``, ``unit-fb-small``
       (a channel at its ``HARD_SHARE`` waits while slots are free, and another channel still
       binds).
     - all pass in ``make test`` and ``make test-large``; host reads up to 7,232 cycles beside the weak die against 15,084 (large) and 34,710 against 40,174 (small), every recovery slot seen held with a queue behind it
   * - 5
     - A channel that stops returning data could neither time its jobs out nor keep them off
       the other channels.
     - high
     - Timeouts and aborts end jobs without the data, drop entries own reserved slots,
       per-channel credits and shares, and a channel-reset register.
     - ``tb-abort`` (write side), ``test-seq-large``, ``test-seq-small`` (drops with reads
       outstanding), ``unit-chan-port-large``, ``unit-chan-port-small`` (drop entries, channel
       reset) and ``tb-read-dead`` (the dead channel's reads time out once each while the others
       finish, and a channel reset restores it).
     - all pass in ``make test`` and ``make test-large``
   * - 6
     - After a reset in mid-traffic, planes of old requests were matched by order to new ones.
     - high
     - Request ids echoed in ``TID``, mismatched planes dropped, shared reset of the sequencers.
     - ``tb-reset`` and ``tb-small-reset`` (write side), ``unit-chan-port-large``,
       ``unit-chan-port-small`` (id rules) and ``tb-read-reset``, ``tb-small-read-reset`` (reset
       with reads outstanding, then every page read again and checked against its data).
     - all pass in ``make test`` and ``make test-large``
   * - 7
     - A limit of 640 circulants and 80 per row refused legal weight-5 codes.
     - medium
     - 704 circulants per code, any number per row, larger codes refused at enable.
     - ``test-enc-large``, ``test-enc-small``, ``tb-write-all`` and ``tb-small-write-all`` encode
       the weight-5 code (688 circulants), ``test-t1-large`` and ``test-t1-small`` decode it, and
       ``unit-code-table-large``, ``unit-code-table-small`` refuse a code of 705 circulants.
     - all pass in ``make test`` and ``make test-large``
   * - 8
     - The relaxed tier-2 update on 6-bit values moves down but not up by small steps, biasing
       relaxed mode toward one.
     - medium
     - R is kept with three fraction bits and rounded to nearest, ties away from zero.
     - ``model-t2`` compares messages and APP values of mirrored inputs after every iteration,
       normal and relaxed with m = 1 to 3, and every relaxed step against its rounding rule.
       ``test-t2-large`` and ``test-t2-small`` decode mirrored frame pairs in relaxed mode with
       each m and check the decisions of each pair against each other and against the model.
       ``tb-read-ladder`` and ``tb-small-read-ladder`` read a page that only the relaxed rung
       corrects, and its completion and data are checked against the model at the top level.
       ``tb-read-ladder-ecc`` and ``tb-small-read-ladder-ecc`` read it again with flipped bits in
       tier-2 memories during its relaxed decode.
     - all pass in ``make test`` and ``make test-large``
   * - 9
     - On pages read at an even number of levels, uniform drift moves the disparities in opposite
       directions, so a per-page-type tracker never moves.
     - medium
     - One offset per die, updated only from odd-level page types with their polarity.
     - ``rl-tracker-drift`` reads every page type at four retention levels and counts every read
       after the first 16 of its die. ``unit-trk-large`` and ``unit-trk-small`` check that page
       types 1 to 3 never move the tracker. ``tb-rl-tracker``, ``tb-small-rl-tracker`` and
       ``tb-small-rl-tracker-full`` read drifted pages of all three page types on every die of a
       channel at four retention levels against 95% of counted reads within one step of the best
       level, with every rung-0 offset as the tracker model predicts.
     - ``rl-tracker-drift`` 98.8%, ``tb-small-rl-tracker`` and ``unit-trk-*`` pass; ``tb-rl-tracker-full`` 98.9%; ``tb-rl-tracker`` 64 of 64 reads
   * - 10
     - Retry offsets taken from the live tracker value could repeat one level and skip another
       when the tracker moved mid-ladder.
     - medium
     - The die offset is latched at rung 0.
     - ``test-seq-large`` and ``test-seq-small`` move the offsets every few cycles and check that
       every request of a job carries its latched base. ``tb-read-ladder``,
       ``tb-small-read-ladder`` and the other ladder tests check every retry and soft offset
       against the base read at the doorbell, through the read model. ``tb-rl-tracker-ladder``
       and ``tb-small-rl-tracker-ladder`` move the offset during a ladder by a firmware write and
       by the tracker's own rule, and the requests of the job must be its base and each retry
       entry exactly once.
     - all pass in ``make test`` and ``make test-large``

.. list-table:: Second review
   :header-rows: 1
   :widths: 3 26 6 20 30 15

   * - #
     - failing case
     - severity
     - fix
     - test or run
     - result on this release's RTL
   * - 11
     - An abort or timeout posted while the output checker still had writes pending let those
       writes land in a buffer that firmware had already reused for a new write job, whose
       codeword then carried the mixed data with a valid CRC.
     - high
     - A job ends only when no unit holds it and all its AXI transactions have responded. A write
       job whose codeword has started on the channel completes ``OK``.
     - ``tb-abort``, ``unit-job-large`` and ``unit-job-small`` (write side), ``test-oc-large``,
       ``test-oc-small``, ``test-seq-large`` and ``test-seq-small`` (drops with writes
       outstanding), ``tb-read-abort`` and ``tb-small-read-abort`` (no write reaches the buffers
       of an aborted or timed-out read, whose buffers then carry the data of new write jobs, and
       the next read on the slot of a read aborted with its read outstanding gets its own page),
       ``tb-read-ladder-abort`` and ``tb-small-read-ladder-abort`` (a channel aborted during
       retries and timeouts in the soft and relaxed rungs, each read completing once within the
       interface chapter's bound with no write after it).
     - all pass in ``make test`` and ``make test-large``
   * - 12
     - A job submitted right after enabling a code could be encoded while the broadcast was
       still filling the encoder's copy, giving parity for a mix of old and new shifts.
     - high
     - A code counts as enabled only after every reader has acknowledged its full broadcast.
     - ``tb-code-enable-race``, ``unit-code-table-large`` and ``unit-code-table-small``.
     - all pass in ``make test`` and ``make test-large``
   * - 13
     - In the small build, two sectors whose four frames all failed rung 0 deadlocked: each
       sector's first frame held a recovery slot until the sector completed, and the second
       frames waited for a slot forever.
     - high
     - A frame's recovery slot is freed when its own ladder has ended and its writes are
       answered.
     - ``tb-small-read-weak-die`` (24 sectors whose frames fail rung 0, queued at once on two
       recovery slots, must all complete).
     - pass in ``make test``; up to 41 frames waited behind the two recovery slots and every sector completed
   * - 14
     - After a channel reset, stale planes of the old requests each failed one new request, so the
       channel stayed out of step; keeping the head instead let one lost plane block it.
     - high
     - Request ids are per-channel sequence numbers kept across channel reset. Older planes are
       dropped, a newer plane fails the requests it skipped.
     - ``unit-chan-port-large``, ``unit-chan-port-small`` and ``tb-read-dead`` (stale planes
       returned after a channel reset, ahead of new reads on the channel).
     - all pass in ``make test`` and ``make test-large``
   * - 15
     - Reads of erased pages, nearly all ones, moved the die's tracked offset step by step away
       from the right level.
     - medium
     - The tracker is updated after the precheck verdict and ignores erased reads and read errors.
     - ``unit-trk-large`` and ``unit-trk-small`` (reads flagged erased or failed leave the
       tracker unchanged).
     - all pass in ``make test`` and ``make test-large``
   * - 16
     - First reads skipped to tier 2 kept their hard-read slots while tier 2 fell behind, filling
       every slot and stalling all channels.
     - high
     - A register bounds the hard-read slots waiting for tier 2; past it, the slot is freed and the
       job re-reads the page into a recovery slot.
     - ``test-seq-large`` and ``test-seq-small`` (with tier 2 held, skipped reads wait in their
       hard-read slots within the limit, the next ones are read again in a recovery slot, and
       every skip is logged) and ``model-read`` (a skipped page read again in a recovery slot).
     - all pass in ``make test`` and ``make test-large``
   * - 17
     - A tracker that moved one step per threshold crossing, fed only by the lower page, kept
       84.6% of drifted reads within one step of the best level (65.1% at 240 mV), because a die
       seven or eight steps out needed as many lower-page reads to get there.
     - medium
     - The disparity's magnitude selects up to seven steps through thresholds in the tracker's
       registers, and a success at a retry rung moves its die to that rung's offset unless the
       die's epoch changed (firmware write or freeze) after the job latched its base.
     - ``rl-tracker-drift`` (the 95% target in the model), ``unit-trk-large``,
       ``unit-trk-small`` (steps, saturation, adoption accepted and refused), ``tb-rl-tracker``,
       ``tb-small-rl-tracker`` and ``tb-small-rl-tracker-full`` (the target with the RTL tracker
       at the top level, every rung-0 offset as the tracker model predicts).
     - ``rl-tracker-drift`` 98.8% and ``unit-trk-*`` pass; ``tb-rl-tracker-full`` 98.9% with 38 adoptions checked; ``tb-rl-tracker`` 64 of 64 reads
   * - 18
     - A tier-1 check network from every update source to every block row and from every row to
       every read slot took about 320,000 generic cells at Z = 128. It was most of the engine's
       logic, and the whole engine could not be synthesized within two hours on the 24 GB
       machine.
     - high
     - Each block row is updated from three slots and each slot reads six rows, by a fixed rule
       of the row index. The engine's code copy packs every code's circulants into cycles and
       slots by a fixed greedy rule that the model mirrors.
     - ``test-t1-large`` and ``test-t1-small`` (every pass against the model's packed schedule,
       and the 600-cycle codeword target), ``make -C syn cells-t1-checks`` (the bound network's
       generic cells) and ``make -C syn synth-t1 T1_UNIT=cel_t1_checks`` (the network alone,
       mapped and timed).
     - ``test-t1-*`` pass (69 cycles per pass on the 9-row code, 523.1 per codeword); the network alone +635.0 ps in the small build
