Test plan
=========

Every test is a make target that prints ``PASS: <name>`` or ``FAIL: <name>: <reason>``. ``make
test`` runs them all through ``dv/run_tests.py``. Expected values come from the Python models in
``dv/model/`` or from models written in the testbench from the specification, never from the
RTL. Simulations start from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) on fixed seeds, with assertions enabled.

Models
------

.. list-table::
   :header-rows: 1

   * - target
     - checks
   * - ``model-codec``
     - CRC-32C check value, scrambler examples, bit and byte order, H·c = 0 for every test code at
       Z = 256 and Z = 128
   * - ``model-gen-codes``
     - the committed codes are what the generator writes, with girth 6 where not planted
   * - ``model-t1``
     - tier-1 model invariants (symmetry rule, threshold mirror, generator leap, running syndrome)
       and a comparison with floating-point sum-product
   * - ``model-read``
     - the read-path model on hand-built logs, see `Read-path model`_
   * - ``model-rl-tracker``
     - the tracker model's page-type table against the NAND model's Gray code, hand-computed
       updates, steps, saturation, and adoptions accepted and refused
   * - ``rl-tracker-drift``
     - the tracker model on the NAND channel model, with the retry rungs of the ladder tests,
       against the 95% target of the interface chapter

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - targets
     - unit
     - main cases
   * - ``unit-lib-*``
     - library
     - each module against a bitwise or behavioural model; the protected RAMs in every tiling
       either RAM can choose, with single and double flips placed by the bench
   * - ``unit-chan-port-*``
     - channel port
     - request ids and credits, id matching (older, newer, unmatched), plane checks, drops,
       channel reset in mid-plane, a report for every plane that reached the frame buffer
   * - ``test-enc-*``
     - encoder
     - every code and metadata length against the codec model and galois, alternating codes,
       read errors, drops at every stage, throughput
   * - ``unit-fb-*``
     - frame buffer
     - all writers and readers at once, the wait bound, slot binding when full, SECDED single and
       double errors, soft combining
   * - ``unit-pc-*``
     - precheck
     - ones count and syndrome weight against the model, each verdict at its threshold edges,
       single and double flips in the code copy
   * - ``test-oc-*``
     - output checker
     - clean frames, syndrome and CRC failures, miscorrection on the twin code, ECC flag, write
       error, drops with writes outstanding, single and double flips in the code copy
   * - ``unit-regs-*``, ``unit-code-table-*``
     - registers and code table
     - reset values, access types, PSLVERR cases, each refusal reason, enable only after every
       acknowledgement, in-use counting, single and double flips in the code table's entries
   * - ``unit-job-*``
     - job manager
     - ring fetch and priority, descriptor checks, aborts, timeouts, exactly-once completion,
       jobs killed at the head, in the middle and at the tail of a stalled dispatch queue (slot
       free once unlinked and held, order of the survivors kept, new job on the slot run once),
       rounds of aborts behind a stalled write head well past 2 × ``JOB_SLOTS`` with every round
       accepted, a flush, random kills against pushes and pops, the job type of every end event
   * - ``unit-axi-*``
     - AXI manager
     - reads and writes on every client against a memory model with random latency, ready and
       read order, the data, last and error of every beat and response, burst splitting, error
       routing, channel stability, fairness, ``o_busy``, reset in mid-traffic, traffic on every
       client against a memory that raises its address and write-data readies only in the cycle
       after one with the matching valid high (at full rate and at random, reached on each of
       the three channels, and a failure if a ready is high after a cycle without its valid),
       each beat of a write burst taken in the cycle after the previous one whenever its client
       offers it with the memory's ready at 100%, and a failure after 20,000 cycles without
       progress
   * - ``unit-trk-*``
     - read-level tracker
     - every offset, disparity and epoch of every die against the model in every cycle: odd and
       even page types, polarity, ignored reads, threshold, rounding, freeze, writes, saturation,
       moves of several steps, adoption accepted and refused, random
   * - ``unit-log-*``
     - error log
     - simultaneous events, overflow and drop count, interrupt causes, a clear in the cycle of a
       count, the refresh-hint rule, every histogram and count against the bench's record
   * - ``unit-log-buffers``, ``unit-log-buffers-small``
     - the log's frame-buffer owner table
     - the job slot, frame and rung that every plane report leaves for its frame-buffer slot, and
       the lookup of each event's slot, against a reference of the owner table
   * - ``test-t1``
     - tier-1 engine
     - every pass against the bit-exact model, every k and β, shortened lanes, early stop,
       iteration cap, stop on request, overlapping load and unload, alternating codes, the
       cycles-per-pass and 600-cycle measurements

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - target
     - case
   * - ``tb-write-all``
     - write jobs on every channel at once with backpressure, all code rates, metadata lengths 0
       to 64, both rings; every codeword against the model and galois
   * - ``tb-write-buserr``
     - payload read error: ``BUS_ERROR`` and no codeword on the channel
   * - ``tb-bad-desc``
     - each ``BAD_DESCRIPTOR`` case and ``BAD_CODE``, with no data access
   * - ``tb-meta-zero``
     - descriptors with ``meta_len`` 0 and a ``meta_addr`` eight bytes off its alignment, which
       the block must ignore: a read of a page with two planted errors on each of two channels
       must complete ``OK`` with its data and two corrected bits, and a write job on each channel
       ``OK`` with its codeword. No job may make an access from eight bytes before its
       ``meta_addr`` to 64 bytes after it.
   * - ``tb-code-rewrite``
     - rewrite of one code while jobs on another are in flight
   * - ``tb-code-enable-race``
     - a doorbell right after enable: ``BAD_CODE`` or a codeword of the new code, never a mix
   * - ``tb-abort``
     - aborts by tag, by channel and flush, and timeouts, of queued and running write jobs
   * - ``tb-reset``
     - reset in mid-traffic, then an APB access and a submission in the first cycle after it
   * - ``tb-enc-throughput``
     - encoder rate at the top level
   * - ``tb-irq``
     - interrupt causes and masking
   * - ``tb-gc-guard``
     - fetch order between the host and GC rings for ``GC_GUARD`` 0, 1 and 3
   * - ``tb-fatal``
     - descriptor-fetch and completion-write errors halt their rings, the other ring runs on, and
       every job completes once after the ring resumes
   * - ``tb-nand-model``
     - the NAND die model alone: programming, drift and quantization at read offsets
   * - ``tb-regs``
     - the register file and code table through ``cel_top`` with no job submitted: outputs in
       reset, ``ID``, ``BUILD`` (the exact value of the build), ``STATUS``, ``CHAN_CREDITS``,
       ``T1_CTRL`` and ``SKIP_THRESHOLD`` after reset, a code loaded and enabled through the
       encoder's copy, a code refused for an entry in row 15 (``o_irq`` high with the refusal
       enabled, low after its ``IRQ_STATUS`` bit is cleared, the enabled code untouched), and 40
       entry reads of an enabled code while a third code is broadcast. Every access must end
       without ``PSLVERR`` after exactly one wait state, and more than 100 checks must run.
   * - ``tb-read-all``
     - pages written on every channel and die with every code and metadata length, read back in a
       shuffled order from both rings at four drift levels (0, 50, 100 and 160 mV of retention
       loss), with backpressure on every interface. Reads without drift must complete ``OK``.
   * - ``tb-read-special``
     - a clean page (zero-syndrome bypass, no passes and no corrections), an unprogrammed page
       above ``ERASED_THRESHOLD`` (``ERASED``, no data write), three pages of the ``twin`` code
       with planted errors in columns 5 and 69 (never ``OK`` with wrong data, and the two-bit
       twin codeword completes ``UNCORRECTABLE`` with the miscorrection flag), and heavily
       drifted pages read with saturated LLR tables on one channel and ordinary ones on another
   * - ``tb-read-abort``
     - aborts by tag, by channel mask and by flush, a tag abort and a flush back to back, and host
       timeouts on a slow channel, all with reads outstanding at a sensing time of 2,500 cycles
       and more. The buffers of ended reads are then reused by write jobs. Two directed cases
       follow with nothing else in flight: a read aborted before its data and one aborted at the
       first beat of its first plane (in the small build with the second frame's read queued
       behind it). The next read on that channel is submitted as soon as the completion is seen,
       so that it can take the freed job slot while the old read is still outstanding, and must
       complete ``OK`` with its own page. A monitor on the channel ports checks that every
       ``ABORTED`` or ``TIMEOUT`` read completes within 4,000 cycles of its kill, or of the end of a
       plane of it that was in transfer at the abort, which must come first, and that every other
       read completes after the last plane of each read it issued. A burst on the channel with
       ``CHAN_CREDITS`` at 4 must then hold four requests, so the dropped reads kept no credit.
   * - ``tb-read-dead``
     - one sequencer stops returning data with ``CHAN_CREDITS`` at 6: its reads complete
       ``TIMEOUT``, the other channels finish first, and the dead channel holds exactly its credits.
       After ``CHAN_RESET`` the sequencer returns the stale planes first, and new reads of spare
       pages on the channel complete ``OK``.
   * - ``tb-read-reset``
     - reset with reads outstanding on every channel, an APB read of ``ID`` in the first cycle
       after it, then every page read again. No old job completes, and nothing is written to
       their buffers after the reset.
   * - ``tb-read-codes``
     - reads alternating between two codes back to back on every channel, then a rewrite of a
       third code while reads on the first are in flight, then reads of pages on the new code.
       Last, the same pages are read twice with every read queued at once, first all on code 4
       and then alternating on every channel between code 4 and code 5, which both hold
       ``code_w5``, so the decode work is the same. The dies read without noise, and frame 0 of
       every page carries one planted error per 500 transmitted bits. Frame 1 of a small-build
       page reads clean and goes to the checker without a decode, so a completion gives the
       passes of the one decode of its sector. Both groups must give the same status, passes and
       corrections page by page, and the second group's span from first to last completion may
       exceed the first's by at most n·E/(8·``NUM_T1``) cycles, for n decoded sectors and
       E = 688 circulants. A reader that reloaded its copy of a code on a switch would stall E
       cycles (the broadcast rate), and with at least every other decoded frame following the
       other code on its engine the second group would take n·E/(2·``NUM_T1``) cycles more when
       the engines set the pace, four times the bound. The test also fails when the first group's
       engine work plus such a stall, shared over the engines, stays within the bound, since the
       groups could then not show it. Each decode counts at its least length p·N + D + 1 + G for
       p passes, with N from the packing of the page's payload columns, and the work an engine
       can have done before the first completion (the cycles from the doorbell to it, less the
       sensing time and the transfer of one plane) is left out. The weight-5 code is used
       because a pass takes about 136 cycles, where a 9-row code's decode at a raw bit error
       rate near 1e-3 is no longer than the transfer of its plane, and the large build's four
       channels then set the pace. The large build reads 24 pages per channel and the small
       one 16, so that every engine decodes at least 24 frames, because the margin of the
       sensitivity check grows with them. ``+CODES_PAGES``, ``+CODES_ERROR_RATE`` and
       ``+CODES_TIMED`` set the pages per channel, the bits per planted error and the code file.
   * - ``tb-t1-ctrl``
     - ``T1_CTRL`` after reset, then 0x504 written and read back, and 4·``NUM_CHANNELS`` pages on
       noiseless dies with one planted error per 250 to 700 bits in every frame, read at k = 4,
       then all read again after 0x501 has been written. The read model checks the passes of each
       completion against the k in force, and the passes of the two groups must differ on some
       page, so that the check tells k = 4 from k = 1. Last, 0x502, 0x503 and 0x504 are written.
       Every write must end without ``PSLVERR`` and read back as written.
   * - ``tb-t2-full-code``
     - tier 2 on the two codes of 704 circulants with nb 160 (``code_full16`` and
       ``code_full9``), which must be enabled without refusal. ``SKIP_THRESHOLD`` is 0x20010, so
       a first read of a page with 25 planted errors on a noiseless die goes to tier 2. Two pages
       of each code are read one at a time, and each must complete ``OK`` at rung 0 with 25
       corrected bits and one skip entry in the error log (kind 10, detail 0), and match the read
       model. ``+FULL_CODE_MB9_FIRST`` reads the pages of ``code_full9`` first.
   * - ``tb-read-buserr``
     - reads of clean pages on every channel and both rings, four in five with SLVERR or DECERR on
       one write beat of their data (first, middle or last beat) or metadata (last beat), shuffled
       among the others. Each of them must complete ``BUS_ERROR`` and the others ``OK`` with their
       data, and no write may reach a read's buffers after its completion.
   * - ``tb-axi-ready-wait``
     - write and read jobs against a memory model that asserts ``i_axi_awready``,
       ``i_axi_wready`` and ``i_axi_arready`` only in the cycle after one with its valid high, as
       an AXI4 subordinate that waits for the valid may. Six pages are written on channels 0 and 1
       and read back, every third job from the GC ring, first with the bench's usual ready
       percentages and then with every ready following its valid one cycle later. Every job must
       complete ``OK`` exactly once, each read with its data. In each round, on each of the three
       channels, a transfer must be taken after its valid was raised with ready low, and ready
       must never be high after a cycle with valid low. A manager that waits for ready before it
       asserts valid takes no transfer on that channel.
   * - ``tb-read-ecc``
     - frame-buffer storage faults placed by the bench hook in frame 0 of one read at a time,
       while reads of other pages run on every channel: one flipped bit on a bypassed and on a
       decoded page (``OK`` with the data exact, one rung-0 read, ``IRQ_STATUS`` bit 5 and not 6),
       two flipped bits once on each kind (rung 0 read again at the same offset, then ``OK``, bit
       6 and not 5) and two flipped bits twice (``ECC_ERROR``, bit 6). ``o_irq`` must be high
       with both causes enabled.
   * - ``tb-hook-probe``
     - one tier-1 engine alone, built as the bench builds it (a hierarchical block with the hook
       in every RAM), idle after reset. Its 34 RAMs must be registered under their design names,
       the code copy with its stored 1,280 words of 192 bits, flips of an edge bank, a frame bank
       and the code copy at cycles 20, 25 and 30 must be placed by the hooks inside the block (5
       bits, the first in cycle 20), and a flip on the next read of the reach
       table, which the idle engine never reads, must stay open and be reported by the
       end-of-test check, whose error line is therefore part of a passing run.
   * - ``tb-ram-fault``
     - flips placed with ``ram_flip_on_read`` in the memories of the first tier-1 engine, which the
       bench builds as a hierarchical block: two bits of an edge-memory bank and of two banks of
       the channel and decision memory, one bit of the code copy and of the reach table, then two
       bits of the code copy once code 0 has been loaded again to clear the single flips. Reads of
       noisy pages run in rounds until each flip is placed. After each double flip
       ``IRQ_STATUS`` bit 6 must be set, the reads may end ``UNCORRECTABLE``, and after a single
       flip they must end ``OK`` with their data. Code 0 is then loaded again, and every read after
       that must end ``OK``. All 10 bits must have been flipped. The read model
       is not run, because the faults change outcomes that it does not predict.
   * - ``tb-read-ladder``
     - pages of ``dv/tests/cases/ladder_cases.txt`` (see `Ladder cases`_), each programmed with
       its own data and read alone at its drift with its own ``LADDER``, ``RETRY_TABLE`` and
       ``T2_CTRL``: rung 0 fails and a retry succeeds; only the soft rung succeeds (R = 0); only
       the relaxed rung succeeds (R = 0, normalization 0); the ladder is exhausted and the soft
       data is compared word for word with the model's LLRs; and R = 15 with a retry table whose
       last entry alone reads near the drifted levels. Each must end ``OK`` or ``UNCORRECTABLE``
       at the rung the generator found. The retry page is then read again with two bits flipped
       in its first retry plane (that rung is read again at the same offset), the soft page with
       saturated LLR tables (entries of −8 and 7), the soft page with its die drifted 12 mV further
       once its hard read has been sensed (plane 0 of the soft read must differ from the hard read
       at the same offset), and a planted ``twin`` codeword on a noiseless
       die with R = 2, which converges to the wrong codeword on every rung and must end
       ``UNCORRECTABLE`` at rung 4 with the miscorrection flag.
   * - ``tb-read-weak-die``
     - design review finding 4: 48 pages (24 in the small build) on one die of channel 0 are read
       from the GC ring at 210 mV of retention loss with R = 4, all queued at once, while host
       reads of 24 pages on the other channels run beside them. ``LADDER`` allows every recovery
       slot (8, 2 in the small build) to the weak die's channel, so every slot is taken and the
       rest wait in the recovery queue. ``GC_GUARD`` is 2, and ``HARD_SHARE`` is set to
       ``HARD_SLOTS`` / ``NUM_CHANNELS`` (4, 2 in the small build), the value firmware uses
       beside a weak die, so every channel keeps its own hard-read slots. A frame holds its slot
       at least from the acceptance of its second read request to the end of its last plane, and
       the most frames held at once that way must equal the slot count. At such a moment some
       frame must be waiting in the queue, seen as a frame whose rung-0 plane ended more than
       20,000 cycles earlier (longer than its rung-0 decode) and whose retry is requested later.
       At least half of the weak-die reads must end past rung 0.
       Every host read must complete within twice the longest latency of the same reads run alone
       just before, plus 2,000 cycles.
   * - ``tb-read-ladder-abort``
     - pages on channels 0 and 1 at 520 mV of retention loss with R = 4, so every read climbs the
       whole ladder. Channel 0 is aborted once one of its reads has issued a retry, and every
       aborted read must complete within the bound that the interface chapter gives for aborts
       and timeouts on any rung (9,911 cycles, 6,012 in the small build), counted from the abort
       or from the end of a plane of the read that was in transfer. Then a page is read once to
       time its rungs, and read again with a host timeout set to expire 1,500 cycles after its
       soft read is taken, and once more to expire 1,500 cycles before the untimed read's
       completion, during the relaxed decode. Both must complete ``TIMEOUT`` exactly once within
       the same bound of the expiry, and no write may land after a completion.
   * - ``tb-kill-waiting``
     - jobs killed while no unit holds them. A read on a channel whose ``i_rreq_ready`` is held low
       presents its request, which is never taken, and is aborted 300 cycles later. It must
       complete ``ABORTED`` within the bound of the interface chapter (9,911 cycles, 6,012 in the
       small build) from the abort. ``CHAN_RESET`` of the channel must not complete it again, and
       once the channel takes requests again its planes must be absorbed with no write to its
       buffers, and a new read on the channel must complete ``OK``. The same follows with a host
       timeout of 12 ticks of 256 cycles in place of the abort, whose expiry is counted from the
       first descriptor read with one tick added. Then ``JOB_SLOTS`` write jobs on channel 0, whose
       ``i_wr_tready`` is held low, take every slot (``STATUS`` must show them all), and a read on
       channel 1 waits for a slot. The last write, still queued, is aborted, and the jobs-active
       count must drop by one at its post, seen as the response to the completion write. The
       read's request must follow the post by the error log's hold (99 to 196 cycles, 69 to 136
       in the small build) plus at most the time from the first descriptor read to the request
       of the same read submitted alone on the idle block, and 16 cycles. Once channel 0 is
       released, every other write must complete ``OK`` exactly once with its codeword, the
       aborted one ``ABORTED`` with none, and the read ``OK``.
   * - ``tb-kill-stalled-plane``
     - reads killed while a plane of another read on their channel stops in the middle of its
       transfer. The sequencer of the last channel starts every plane 800 cycles after its
       request. Read X from the GC ring, whose timeout is off, and then read Y of another die
       have every request taken. ``i_rreq_ready`` is then held low, and read Z of a third die
       presents its request. Once four beats of X's first plane have been taken, ``i_rd_tvalid``
       stays low, and 50 cycles later Y and Z are aborted with ``ABORT_TAG``. The case must be
       reached as stated (X's plane stopped after exactly four beats, Y's requests taken with no
       plane started, Z's request presented and not taken). Y and Z must each complete
       ``ABORTED`` within the bound of the interface chapter (9,911 cycles, 6,012 in the small
       build) from their abort, while X's plane stays stopped and no request is taken. The rest
       of X's plane is then sent, and X must complete ``OK`` with its data. Once the channel
       takes requests again, the planes of Y and Z must be absorbed with no write to their
       buffers, every read must have completed exactly once, and a new read on the channel must
       complete ``OK``. The same follows with a host timeout of 12 ticks of 256 cycles in place
       of the aborts, counted from each first descriptor read with one tick added, and neither
       timeout may expire within 50 cycles of the stop.
   * - ``tb-kill-queue-room``
     - room for new jobs while killed write jobs wait behind a stalled head. Rings of 256 entries
       are enabled, ``i_wr_tready[0]`` is held low, and eight write jobs on channel 0 are
       submitted, of which the first must be presented. Then 64 write jobs (16 in the small build)
       on random channels are submitted in each round, and every round must be taken in full:
       ``STATUS`` must reach 72 jobs active (24 in the small build) and ``HSQ_HEAD`` the tail,
       and while it has not, the count must rise within 500 cycles. The jobs are then aborted with
       ``ABORT_TAG``, each must complete ``ABORTED`` exactly once with no codeword, and
       ``STATUS`` must return to 8 jobs active. The next round starts once the error log's hold
       of the freed slots has ended. The rounds abort 3 × ``JOB_SLOTS`` jobs in all (768, 96 in
       the small build). A read of a page on the last channel is then submitted behind them on
       the host ring. Its request must be presented within 500 cycles more than that of the same
       read submitted alone before the writes, and it must complete ``OK`` within twice the
       time of that read plus 2,000 cycles. Channel 0 must take no beat and keep its first
       codeword presented throughout. Once it is released, the eight writes must complete ``OK``
       exactly once with their codewords.
   * - ``tb-read-ladder-ecc``
     - tier-2 memory faults placed by the bench hook while a ladder case page is read alone. On
       the ``relaxed`` case, whose frame 0 succeeds only on the relaxed rung, one flipped bit in a
       hard-decision word of the relaxed decode (``OK`` with the data exact, ``IRQ_STATUS`` bit 5
       and not 6, an error-log event of kind 3 for memory 15), then two flipped bits there and
       two in an APP word (``UNCORRECTABLE`` at rung 2 with the soft data, bit 6 and not 5, an
       event of kind 4 for memory 15 or 13). In the large build, two flipped bits in an APP word
       of the soft decode of the ``soft`` case, after which the relaxed rung decides. The read
       model predicts each outcome.
   * - ``tb-ladder-attribution``
     - the job of every tier-1 and tier-2 memory event of a read that is aborted or times out
       while an engine holds it. Write jobs held behind channel 0 fill every job slot but one per
       tier-1 engine, which the victim reads of a case take, and one read of a noiseless page per
       victim waits in the host ring for the slot that the victim frees. Eight cases put a fault
       in tier 2 while the ``relaxed`` ladder case is read (the other free slots of the large
       build take reads of noiseless pages): one or two flipped bits in an APP, message or
       hard-decision word written by the load of a normal or relaxed decode, or in the next
       edge-FIFO word read. Six cases read
       pages at 520 mV with R = 4 and put one or two flipped bits, in different parity groups, in
       the frame memory of every tier-1 engine on its next read, or in an edge word on its first
       read after pass 0. Once a fault is placed the victims are aborted with ``ABORT_TAG``, or
       ``TIMEOUT_GC`` is set to one tick with a prescale of 0, either at once or after the
       event's ``IRQ_STATUS`` cause. Reads at 150 mV then place any fault that is still open.
       Firmware pops the log throughout. Every ECC event of those memories must have the kind of
       its fault (kind 3 for one bit in a SECDED word, kind 4 otherwise) and name, with its
       channel, die and page, a victim that was in flight when a fault of that memory was
       placed, and every end must name its victim. A tier-1 frame-memory fault, an edge fault
       placed in the decode of its marker before the kill, an edge-FIFO fault and a tier-2 hook
       fault whose cause was raised must each have an event, unless ``LOG_DROPPED`` accounts for
       it. The held writes are then aborted, and each write-job end must name a held write.
       The read model is not run, because it knows no RAM fault.
   * - ``tb-rl-tracker``
     - the tracker target with the RTL tracker. ``trk_pages.py`` encodes 48 pages per die of a
       channel for each retention level (60, 120, 180 and 240 mV) with the codec model, page
       types drawn at random, and the bench programs them straight into the NAND model. Level g
       is read on channel g (in the small build, levels 0 and 1 and then 2 and 3 on channels 0
       and 1, with every ``RL_OFFSET`` written to 0 in between), with the model's ``TRACKER``
       reset word plus the enable bit. Each die has one read in flight, so every read sees the
       offset its predecessor left. At submission the bench sweeps every offset from −40 to 24
       on the NAND model, outside the block, and counts the raw bit errors of the sector. A read
       after the first 16 of its die counts, and is within one step when its rung-0 offset is
       within one step of an offset with the fewest errors. Every read after the 16th of each die
       must count, the counted reads must hold all three page types, and 95% of them must be
       within one step. At full length (``tb-rl-tracker-full``) at least 1,000 reads must count.
       The large build's short run may take 520,000 cycles, the small build's 1,100,000 and
       the full runs 20,000,000 (``+MAX_CYCLES``), against the bench's 3,000,000 for every
       other test. The runner gives the short runs 1,500 s of wall-clock time and the full runs
       12,000 s, in place of its 2,400 s for every other target. ``trk_check.py`` then replays every
       hard read and success of the run through ``rl_tracker.py`` and compares the die's
       predicted offset with every rung-0 request. The two frames of a small-build sector may
       report in either order, so every order the ladder allows is tried and the states are
       narrowed by the next request. An adopted retry offset is checked by the rung-0 request
       that follows it, so the check also fails when no adoption came before a later read of its
       die. It runs even when the bench has failed the target. The bench prints the counted reads
       within one step by level and page type.
   * - ``tb-rl-tracker-ladder``
     - design review finding 10: two pages on one die at 520 mV of retention loss climb the whole
       ladder with R = 4 and the tracker enabled. During the first, ``RL_OFFSET`` is written once
       its first retry has been requested. During the second, eight lower pages of the same die
       are queued behind its rung-0 read, and their reads must move the die's offset (polled
       over APB) before its last retry. For both, the hard requests of each frame must be the
       base and then base + ``RETRY_TABLE[i]`` for each retry, each exactly once and in order,
       and the soft request must be at one of them.
   * - ``tb-trk-freeze``
     - twelve lower pages on one die at 160 mV of retention loss, read with the tracker enabled.
       Once the first of six reads has been requested, ``TRACKER.enable`` is cleared, and the
       die's offset must then stay where it was until every read has completed. The next read is
       held in flight while firmware writes the die's ``RL_OFFSET``. ``RL_OFFSET`` must read back
       the written value, the held read must keep the frozen offset as its base, and the five
       reads submitted after the write must request rung 0 at the written offset.
   * - ``tb-err-log``
     - every kind of the log entry table, each raised alone and matched field by field (kind,
       detail, tier, channel, die, rung, tag, page and memory) with the entries the bench
       predicts from the interface chapter: a ``twin`` codeword that miscorrects on every rung
       and ends ``UNCORRECTABLE``, one flipped frame-buffer bit on a bypassed page (found by the
       precheck and the output checker), two flipped bits once and twice (``ECC_ERROR``), a
       read-error plane on rung 0, a first read skipped to tier 2 with ``SKIP_THRESHOLD`` at 1,
       a page read with sixteen more metadata bytes than it holds (every plane of the wrong
       length), an ``UNCORRECTABLE`` page, a refused soft-data write (kind 11 for each frame and
       the ``BUS_ERROR`` result), a refused data write, a write job's refused payload read, a
       host timeout and an abort of a read job, the abort and the timeout of two write jobs held
       behind a codeword that the channel does not take, and two flipped bits in the encoder's
       code copy (kinds 4 and 12, memory 16). Flipped bits in the other memories carry the job of
       the frame that read them: one in the checker's code copy (kind 3 for each frame of the
       sector, memory 18), one each in the tier-2 edge FIFO and replay queue on a skipped read
       (memories 20 and 21), and two in the code copy of tier-1 engine 0 on a page at 520 mV
       with R = 0 (kinds 4 and 12 once, memory 24, although both frames of a small-build sector
       read the word, then ``UNCORRECTABLE``). After each scenario ``IRQ_STATUS`` bits 5, 6 and 7
       must be set exactly when an entry of kind 3, 4 or 1 is expected. Last, 37 write jobs with
       a refused payload read, one at a time with nothing popped: the log keeps the first 32
       entries in order, ``LOG_DROPPED`` counts 5, ``IRQ_STATUS`` bits 8 and 9 and ``o_irq``
       are set, and the clear empties both.
   * - ``tb-log-queued-kill``
     - the log entries of write jobs ended before they are handed on. Five write jobs queue on a
       channel whose ``i_wr_tready`` is held low, and once the first is presented the fourth and
       fifth are aborted. Two GC write jobs then queue behind them with a timeout of 20 ticks of
       64 cycles. Each end must be logged once, with kind 8 (``ABORTED``) or 7 (``TIMEOUT``),
       detail 1 (write job), tier and rung 0 and the job's tag, and channel, die and page either
       0 or the job's own. Once the channel is released the first three jobs must complete ``OK``
       and log nothing.
   * - ``tb-log-stats``
     - 48 pages on dies 0 to 3 of every channel at 0, 90, 170 and 250 mV of retention loss read
       with R = 3 from both rings, the first half with ``REFRESH`` at 0 (no hint may be set) and
       the second with 24 corrected bits and rung 2. Every completion's hint is checked against
       the rule, and ``HIST_CLEAR`` clears every count while half of the second group is still
       in flight. ``RUNG_COUNT``, ``HIST_CORRECTED`` and ``REFRESH_COUNT`` must then equal the
       scoreboard's count of the completions after the clear, where a completion within 1,000
       cycles of the clear may fall on either side, and a second clear leaves every count at 0.
       Some read must climb past rung 0.
   * - ``tb-err-attribution``
     - the job of every log entry while job slots are handed on at once. Write jobs held behind
       a channel that takes no codeword fill every job slot but 24 (10 in the small build), so a
       slot freed by a completion can only go to the next read, and at least 16 more
       descriptors stay queued. 400 reads (300 in the small build) of pages on the other
       channels, each on another die than the reads placed next to it, end ``BUS_ERROR`` on a
       refused data write, half of them on noiseless dies that bypass the decoders, and every
       4,000 cycles ``ABORT_CHAN`` ends the reads in flight on those channels at once. One
       corrected flip in every word of the code copies of the precheck, the checker and each
       tier-1 engine and in every hard-read plane keeps many log sources reporting while the
       reads end, and firmware pops the log throughout. Every end entry must carry the tag and
       page (frame 0) of the read that completed with that status (zeros in place of the
       channel, die and page for an abort of a read not yet handed on), and every other entry
       must name a read whose channel, die and page it carries. At least 10 ends must be
       logged, ``STATUS`` must show every job slot held at some point, and the held writes must
       then complete ``OK``. A first read alone gives the cycles from its end entry's log write
       to its completion's response. ``+ATTR_READS``, ``+ATTR_FREE``, ``+ATTR_ABORT_EVERY``
       (0 for none), ``+ATTR_FLOOD`` (0 for no flips) and ``+ATTR_HOLD_READS`` (reads of a
       channel that returns no data in place of the held writes) change the run.
   * - ``tb-ram-ecc``
     - one and then two flipped bits, placed by the RAM hook on the next read of a RAM drawn from
       each memory class: frame-buffer banks, tier-1 edge memories, tier-1 channel and decision
       memories, the code copies of the encoder, the precheck, the checker, tier 2 and every
       tier-1 engine, the encoder output buffers, the job manager's dispatch entries and time
       stamps, the sequencer's context and state tables and, in the large build, its pending-read
       FIFOs, and the tier-2 APP, message, hard-decision and edge FIFO memories. Each fault is met
       by rounds of reads, writes or both on two codes (tier 2 by reads of the ``relaxed`` ladder
       case) until it is placed, at most six. An edge-memory fault is placed on the second read of
       a word in a decode, because the pass-0 read is not checked, and a time-stamp fault in
       every stamp while the round's jobs are in flight, because stamps of free slots are not
       checked. A single flip in a SECDED memory must leave every job ``OK`` with exact data and
       codewords, raise ``IRQ_STATUS`` bit 5 and not 6, and log a corrected event for the memory
       of the interface chapter. Two flips in one check group, and any parity error, must raise
       bit 6 and not 5, log an uncorrectable event, and end as the units chapter gives: a job
       ``ECC_ERROR`` for the encoder's copy and output buffers, the job tables and the sequencer
       tables; for a code copy, a bad-copy event, and every job submitted on that code afterwards
       failing while every job on the other code ends ``OK``. A read may carry the
       miscorrection flag only in the uncorrectable case of the tier-1 channel and decision
       memory, whose word read by the unload fails the checker's re-check. The code table's
       entries are then flipped during a broadcast (enabled with ``CODE_ECC`` counting a
       corrected read, then refused with reason 7), and two flips in different parity groups are
       placed in the middle word of a tier-1 edge memory once a decode has run a pass. A RAM class missing
       from the hook's registry, a stored width with no SECDED or parity layout, and a flip never
       placed all fail the test. The read model is not run, because it knows no RAM fault.
   * - ``tb-ram-ecc-sweep``
     - 24 batches of mixed reads and writes on two codes, each preceded by one to four faults of
       one or two bits (two in one check group) placed at random cycles in random words of random
       RAMs of the hook's registry. Every code is broadcast again after each batch, and a page is
       read only once its write has completed ``OK``. Every read must end ``OK`` with exact data,
       ``UNCORRECTABLE`` or ``ECC_ERROR``, every write ``OK`` or ``ECC_ERROR``, no job may end
       ``OK`` after a poisoned packet, and every codeword sent unpoisoned is checked against the
       model by ``check_encoded.py``. A flipped word can make a decode converge to a wrong
       codeword, which the checker rejects before the ladder goes on, so a read may carry the
       miscorrection flag once a fault has been placed, and an ``OK`` read with the flag must
       still return exact data.
   * - ``tb-read-throughput``
     - 400 reads queued with a sensing time of 21,250 cycles (50 µs at 425 MHz), 63 credits,
       full-rate models and 57 mV of retention loss (raw bit error rate near 1e-3). The sustained
       rate of corrected data must reach 8.9 GB/s. Every read must end ``OK``, so every sector
       counts in the rate. It is kept out of ``make test`` because of its length.

Small-build bench
-----------------

The same bench is also built from ``rtl/cel_small.f`` in its own folder (``tb-small-build``), and
its tests run as ``tb-small-<test>``: ``write-all``, ``reset``, ``write-buserr``, ``bad-desc``,
``code-rewrite``, ``abort``, ``irq``, ``fatal``, ``read-all``, ``read-special``,
``read-abort``, ``read-dead``, ``read-reset``, ``read-codes``, ``read-buserr``, ``read-ecc``, ``regs``,
``ram-fault``, ``read-ladder``, ``read-weak-die``, ``read-ladder-abort``, ``read-ladder-ecc``, ``rl-tracker``,
``rl-tracker-ladder``, ``trk-freeze``, ``err-log``, ``log-stats``, ``err-attribution``,
``ladder-attribution``, ``ram-ecc``, ``ram-ecc-sweep``, ``kill-waiting``, ``kill-stalled-plane``,
``kill-queue-room``, ``log-queued-kill``, ``t1-ctrl``, ``meta-zero``, ``t2-full-code`` and
``axi-ready-wait``. The bench takes the channel count, Z, the AXI width and the frames per sector
from ``cel_pkg``. A small-build write job must send two packets, frame 0 and then frame 1, each
with its own length, and each frame is logged for ``check_encoded.py`` with its own page value and
payload bytes. The read model reads the build from the ``build`` line of the job log.

Test selections
---------------

``make test`` runs every model test, every unit test except ``test-t1-large``, and the
small-build bench with its tests. ``make test-large`` builds the large bench and runs its tests
and ``test-t1-large``. ``make test-all`` runs both selections in one pass. ``make test-full``
builds both benches and runs the full-length form of every test that ``make test`` runs short
(see Short runs). Every selection reads the same known-failure list and the same durations table,
``dv/test_durations.txt``, which gives the wall and the CPU seconds of each target. The runner
starts the targets with the most CPU seconds first and writes the table of its own run to
``durations.txt`` in its log folder.

Formal proofs
-------------

Each proven unit has a checker module in ``dv/formal`` (``cel_<unit>_props.sv``), bound into the
unit by ``cel_<unit>_bind.sv``. The checker keeps a reference of the unit's owners (who holds each
slot, how many requests were issued and retired, which jobs completed since their allocation) and
states every property as a clocked ``assert property`` of one expression. The unit benches
compile the checker and its bind file, so Verilator checks the same properties in every cycle of
those benches. The inputs that the unit's neighbours drive are bound by ``assume property`` in a
proof and are checked by ``assert property`` in the bench, so each assumption of a proof is also
tested against the real neighbour.

Every proof reads its unit at the small build's sizes (``CEL_SMALL``): 4 hard-read slots,
2 recovery slots, 2 channels and 32 job slots, with the 64-entry outstanding FIFO of the channel
port. Reset is asserted in the first cycle and may be asserted again at any later cycle. The
unit's own assertions use implications that Yosys does not read, so a proof reads the unit with
its assertions ignored and the checker left empty, and then reads the checker with its
assertions. A target passes only when SymbiYosys ends with ``PASS``. Any other verdict, a time-out
(600 s) or a missing tool fails it. ``make formal`` runs the targets below.

.. list-table::
   :header-rows: 1

   * - target
     - unit, bench
     - property
     - method and depth
     - run time
   * - ``prove-seq-recovery``
     - ``cel_seq_recovery``, ``test-seq-*``
     - A recovery slot is never granted while a frame holds it. The busy map equals the held
       slots, the used count equals their number, and each channel's count equals the slots
       charged to it.
     - k-induction, depth 6, Yices
     - 5 s
   * - ``prove-fb-slots``
     - ``cel_fb_slots``, ``unit-fb-*``
     - At most one channel is granted a binding in a cycle, and a bound slot is never bound
       again. The free map is the complement of the bound slots, the owner table names the
       channel of every bound slot, and each channel's held count equals the slots that are not
       free and that the owner table gives it.
     - k-induction, depth 6, Yices
     - 4 s
   * - ``prove-chan-credits``
     - ``cel_chan_req``, ``unit-chan-port-*``
     - The outstanding count equals the requests issued minus the requests retired and stays
       below 64. Together with a request that waits to issue, it never exceeds 63, nor
       ``i_credits`` while the credits are unchanged since the port was last idle.
     - k-induction, depth 8, Yices
     - 11 s
   * - ``prove-job-done``
     - ``cel_job_table``, ``unit-job-*``
     - A slot completes at most once between two allocations, and the done bit equals that
       record. Lemmas tie the held, issued and busy bits to the jobs that the dispatch queues
       and the units hold.
     - k-induction, depth 2, Bitwuzla
     - 20 s

.. list-table:: Assumptions of the proofs, asserted in the benches
   :header-rows: 1

   * - target
     - the neighbour
   * - ``prove-seq-recovery``
     - The sequencer takes only a granted head, pushes only while the wait queue has room, and
       frees only a slot that one of its frames holds, with the channel that it was charged to.
   * - ``prove-fb-slots``
     - The lanes free only bound slots.
   * - ``prove-chan-credits``
     - The reader retires only an outstanding request. The lower bound of the count rests on
       this.
   * - ``prove-job-done``
     - The dispatch queues hand out or discard only jobs that they hold, never a completed one,
       each unit reports only a job that it was handed, and a completion is posted only once
       after it entered the completion queue.

A lower ``CHAN_CREDITS`` applies to new requests at once, while the requests taken before it stay
outstanding, so the credit limit is checked only once the port has been idle since the change.

Library proofs
~~~~~~~~~~~~~~

Each proof is a make target that runs SymbiYosys on a harness in ``dv/formal`` and prints
``PASS: <target>`` only when the engine proves every assertion. A counterexample, a time-out, a
crash or a missing tool prints ``FAIL``. ``make formal`` runs the proofs of ``PROVE_TARGETS``,
and ``make formal-all`` adds those of ``PROVE_LONG_TARGETS``.

The data word, the state and the flip positions are free inputs of each harness, so one call of
the engine covers every value. A flip position past the stored word places no flip, which lets
the same call cover zero, one and two flips. The harnesses hold no assumption. The SECDED words
are proved at every width that the two builds instantiate, and ``prove-lib-widths`` elaborates
both builds with slang and fails when the design uses a width that has no proof. The CRC-32C
reference runs the bit-serial update (polynomial 0x82F63B78, reflected) over each unit vector of
state and data while the harness is elaborated, which gives the rows of its matrix, and the
proof compares that matrix applied to the beat with the word update. The serial loop unrolled
on free inputs gives an XOR miter that the SAT engines do not close.

The parity and FIFO proofs read a model of ``cel_sram_1r1w`` from ``dv/formal`` in place of the
RAM wrapper, and each write through it can flip up to two bits at free positions. The parity
model returns the word written in the same cycle, which keeps the check combinational for the
engine, so the read latency of the RAM is left to ``unit-lib-sram_parity``. The FIFO model holds
four words that start at zero, and the FIFO is reset in the first cycle and compared with a
reference queue that records the flips placed in each word. Run times were measured on a loaded
machine shared with other runs.

.. list-table:: Formal proofs
   :header-rows: 1

   * - target
     - property
     - method and depth
     - run time
   * - ``prove-lib-secded``
     - ``cel_secded_enc`` into ``cel_secded_dec`` over all 72 code bits: a clean word passes
       unflagged, every single flip is corrected and flagged single, every double flip is
       flagged double, and no flip leaves the word wrong or unflagged
     - ``abc pdr``, unbounded
     - 10 s
   * - ``prove-lib-secded-word-<width>``, width 8, 15, 17, 20, 30, 42, 65, 75, 77, 125 and 128
     - ``cel_secded_word`` over data and check bits: a clean word passes, every single flip is
       corrected, a double flip in one group is uncorrectable, one in two groups is corrected,
       and no flip gives a wrong word without the uncorrectable flag or goes unflagged
     - ``abc pdr``, unbounded
     - 3 to 52 s each
   * - ``prove-lib-secded-word-<width>``, width 168, 218, 239, 240, 244, 248 and 256
     - as above, in ``PROVE_LONG_TARGETS``
     - ``abc pdr``, unbounded
     - 1 to 6 min each
   * - ``prove-lib-crc32c-<width>``, width 128 and 256
     - ``cel_crc32c`` running sum: the beat is masked to its byte count and starts from all
       ones on ``i_init``, and the word update equals the bit-serial update of the beat, short
       beats padded with zero bytes, for every state and data word
     - ``abc pdr``, unbounded
     - 2 and 4 s
   * - ``prove-lib-parity-256``
     - ``cel_sram_parity_1r1w`` with 64-bit groups: a read is flagged exactly when some parity
       group holds an odd number of flips, so every single flip is flagged
     - ``abc pdr``, unbounded, in ``PROVE_LONG_TARGETS``
     - 102 s
   * - ``prove-lib-fifo-ecc-8``
     - ``cel_fifo_ecc`` held in its RAM, depth 4: the head is valid exactly when the reference
       queue holds a word, the count agrees, and the head gives its word with no flag, its word
       corrected after one flip, or the uncorrectable flag after two
     - ``smtbmc yices``, bounded, depth 8 from reset, in ``PROVE_LONG_TARGETS``
     - 96 s
   * - ``prove-lib-widths``
     - every width of ``cel_secded_word`` and ``cel_crc32c`` in the large and the small build has
       its proof
     - slang elaboration
     - 5 s

Short runs
----------

The longest tests run in ``make test`` in a short form: fewer pages, batches or reads, on the
same seed and with the same checks. Each also runs at its full length as ``<target>-full``, in
``make test-full`` and outside CI. The top-level short runs are set by the plusarg ``+SECTORS``
in ``dv/tb/tb.mk``, on the seed ``TB_SEED`` (1). ``TB_SHORT_<test>`` applies to both builds and
``TB_SMALL_SHORT_<test>`` to the small build only, whose large-build runs keep their full length in
``make test-large``. A short run keeps every phase and every check of its test, and is sized so
that each check still sees the fault it is written for:

.. list-table::
   :header-rows: 1

   * - test
     - short run
     - what it still sees
     - only the full run
   * - ``write-all``
     - 36 write jobs instead of 56
     - job i uses code i mod 4 and metadata length 8·((i/4) mod 9), so the first 36 jobs hold
       every pair of code and metadata length, and the 16-entry completion ring still fills
     - each pair a second time, with the ring wrapped more often
   * - ``read-all``
     - 32 pages instead of 64
     - every code eight times and every channel eight times (16 in the small build) on both rings,
       with dies drawn at random over the four drift levels and read back shuffled, which is the
       mix of the full run
     - twice as many random die and level draws
   * - ``read-reset``
     - 24 pages instead of 40
     - the reset still falls once six reads have completed and the others are outstanding, and
       every page is read again after it
     - more reads outstanding at the reset
   * - ``read-abort``
     - 48 pages instead of 64
     - 30 reads for the tag and channel aborts, 9 for the flush pair and 9 for the timeouts, with
       host reads on the slow channel in both builds. Channel 0 still holds more than four pages
       for the ``CHAN_CREDITS`` burst, and the stale drop cases are unchanged.
     - 16 more reads in flight around the aborts
   * - ``read-codes``
     - 16 pages instead of 12 per channel before the timed groups
     - the codes still alternate on every channel, and code 0 still has reads in flight during
       the rewrite. The timed groups keep their pages, so the switch-cost bound and its
       sensitivity check are those of the full run.
     - more pages of each code before the rewrite
   * - ``rl-tracker``
     - the first 32 pages of die 0 of each retention level instead of 48 pages of all eight
       dies (``TB_TRK_SHORT_READS``, ``TB_TRK_SHORT_DIES``, plusarg ``+TRK_DIES``), 128 reads of
       which 64 count instead of 1,024. The first 16 reads of every die are not counted, so one
       die gives the 64 counted reads in fewer reads than more dies with fewer pages each. On
       seed 1 the large build's run takes 460,915 cycles and the small build's 869,905.
     - every die read still starts at offset 0 with 16 uncounted reads to converge, and the
       counted reads are held to the same 95% share, which allows three of the 64 to be more
       than one step from the best. With the enable bit of ``TRACKER`` clear every offset
       stays at 0, at least five steps from the best level of every page at 180 and 240 mV
       (best offsets −8 to −5 on seed 1), so at most the counted reads at 60 and 120 mV can be
       within one step, half of them. The first reads at 180 and 240 mV still succeed at a
       retry rung, and the read after them checks ten adopted offsets in the small build and
       three in the large one on seed 1.
     - dies 1 to 7, and the share over 1,024 counted reads
   * - ``gc-guard``
     - host and GC rings of 8 and 16 entries instead of 16 and 32
     - each phase still fills both rings, wraps them and ends on a GC descriptor, and
       ``GC_GUARD`` 3 still shows its three-host run twice before the host ring empties
     - longer runs between wraps
   * - ``read-weak-die`` (small build)
     - 12 pages of the weak die instead of 24, beside the same 24 host pages
     - the test fails unless both recovery slots are seen held at once, a frame is seen waiting
       behind them and half the weak-die reads climb past rung 0, so each of these is reached.
       The host reads keep their latency bound under the load.
     - a longer recovery queue behind the slots
   * - ``read-ladder-abort`` (small build)
     - 12 pages on channels 0 and 1 instead of 24
     - the abort of channel 0 still falls while one of its reads is in the retries, with six
       reads of channel 0 in flight on seed 1, and the aborted reads meet the kill bound.
       The timeouts in the soft and the relaxed rung use pages 1 and 3 as in the full run.
     - more reads of channel 0 in flight at the abort
   * - ``ram-ecc-sweep`` (small build)
     - 8 batches instead of 24
     - every batch places one to four single or double flips in RAMs drawn at random, reads and
       writes on two codes through them, and checks every completion, the miscorrection flag and
       every codeword sent, as in the full run
     - 16 more batches, so more RAM classes and bit positions
   * - ``rl-tracker-drift``
     - 24 reads per die and retention level instead of 64 (``TRK_DRIFT_SHORT_PAGES``)
     - all eight dies at all four levels, with 16 uncounted reads per die to converge, 64
       counted reads per level held to the same 95% share, and retry offsets adopted at every
       level (98.8% within one step on seed 11)
     - 384 counted reads per level

``tb-read-dead`` keeps its full length, because its cycles are spent waiting for the dead
channel's timeouts and not on its pages. ``tb-read-ladder``, ``tb-read-special``,
``tb-ram-ecc``, ``tb-err-log`` and ``tb-rl-tracker-ladder`` run a fixed list of cases, each
written for one rung, code, RAM class or log entry, and keep their full length.

The other unit tests at the head of the durations table spend their CPU time compiling their
bench and not simulating, so they keep their full length. On a cold compile cache
``test-seq-small`` took 177 CPU seconds, of which its two seeds simulated 6, ``unit-job-small``
94, of which 6 simulated, and ``test-t2-small`` 189, of which 6 simulated and 5 wrote the vectors.
The vector generators of the two engines (``test-t1-*``, ``test-t2-*``) write a fixed set of
frames and take no frame count, and each frame of the tier-1 functional suite is written for one
of its cases (pass limits, settings, shortened lanes, stop requests, stalls and register writes).
``test-t2-target-short`` is already the short form of ``make t2-target`` (150 frames on four
points instead of 2,000 on six), with the same 0.25 dB limit. ``model-read`` checks a fixed list
of hand-built runs.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults of the
RTL, each with the test that must catch it. A row is applied to a copy of the tree and never to
the product. The table has 206 rows, 123 on control lines and 83 on data lines. Every RTL file
with flip-flops or arithmetic on signals has at least one row, except ``cel_t1_word_pipe`` and
the RAM macro models, in which no line takes an operator of the list below. Every row names a
unit test, so that it builds only its unit bench.

.. list-table:: Columns of the mutant table
   :header-rows: 1

   * - column
     - content
   * - ``id``
     - row number, never reused after a row has left the table
   * - ``file``, ``line``
     - RTL file and line of the fault. A row whose line has moved is found again by its old
       text, which is unique in its file.
   * - ``old``, ``new``
     - text of the line without its indent, as it stands and with the fault
   * - ``test``
     - make target that must fail on the faulty copy, the cheapest unit test that reaches the
       line
   * - ``kind``
     - ``control`` for a line of valid, ready, state, count, flag or condition logic, ``data``
       for any other line

Rows are drawn by ``dv/mutants/draw_mutants.py TABLE --unit PREFIX TEST COUNT [PATTERN]``, with
one ``--unit`` per unit. It adds COUNT rows on the RTL files whose path starts with PREFIX, picked
by ``shuf`` from a random source fixed per unit, half of them from control lines where the unit
has enough. A pattern narrows the unit to the lines that match it, so that a row can be aimed at
one path of a large file. Each picked line takes the first operator of a fixed list that
applies: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` made ``<=``, ``>`` made
``>=``, ``+`` and ``-`` swapped, a one-bit constant inverted, ``!`` or ``~`` removed, ``&`` made
``|`` and ``^`` made ``|``. Declarations, assertions, lint sinks, generate loop headers, lines that
end in ``begin`` and lines whose text occurs twice in their file are never picked. A draw only
adds rows, and the table is committed before its new rows are run. A row leaves the table only
when its fault does not build or its line is gone. Rows 209 to 211 were written by hand, not
drawn. Each makes the output register of one AXI address or write-data channel wait for its
ready before it takes a transfer, so that the block waits for ready before it raises valid.

``make mutants``, which CI runs, takes the 30 rows listed in ``dv/mutants/ci_rows.txt``, and
``make mutants-all`` takes every row of the table. The list was picked once by
``draw_mutants.py TABLE --ci 30 --out dv/mutants/ci_rows.txt --pending dv/mutants/pending.txt
--known dv/known_failures.txt``, whose command stands in the list's header. The rows of each unit
(RTL folder) are shuffled by ``shuf`` from a random source fixed per unit and kind, and the units,
in an order shuffled the same way, give one row in turn, first 15 control rows and then 15 data
rows. Rows that ``make mutants`` would not run (pending, or on a known failure) and rows on a
top-level bench test are not picked. Run time plays no part in the pick. A row stays on the list
when the table grows, and a new list is picked only with a new command in its header.

Both run the rows through ``dv/mutants/run_mutants.py``: ``JOBS`` rows at a time, each built
with two compile jobs through the compile cache, rows on the longest tests first. ``--list``
takes a file whose lines start with row ids.
``--ids`` takes ids and ranges (``--ids 87-109 196``) and ``--root`` the folder of the copies,
where each row's log stays. A row whose test is listed in ``dv/known_failures.txt`` is reported
as not run.

.. list-table:: Verdicts of a mutant row
   :header-rows: 1

   * - verdict
     - meaning
   * - ``KILLED``
     - the test failed at run time, by a ``FAIL`` line, a failed assertion or the bench's cycle
       watchdog
   * - ``SURVIVED``
     - the test passed. The row passes only when it is waived or proved equivalent.
   * - ``BUILD-ERROR``, ``NO-VERDICT``, ``TIMEOUT``, ``LINE-GONE``
     - the copy did not build, the test ended without a verdict, the row reached its
       1,800-second wall-clock limit, or the old text is no longer on the row's line. None of
       these is a kill.

A surviving row gets a test that kills it, or is proved equivalent and listed in
``dv/mutants/equivalent.txt`` with the make target of its proof, or is waived in
``dv/mutants/waivers.txt`` with its reason. At most two rows are waived. The proofs use
``dv/mutants/prove_equivalent.py`` with one of four methods.

.. list-table:: Equivalence proof methods
   :header-rows: 1

   * - method
     - proof
   * - ``equiv``
     - Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on both versions of the
       module that holds the line
   * - ``sec``
     - miter of both versions from all flip-flops at zero, proved by ABC's ``dprove``
   * - ``relational``
     - a harness takes both versions of a combinational module, and SAT shows that they give
       equal outputs outside a named field and that the harness can tell them apart
   * - ``cut``
     - the module is cut at its child instances and its own flip-flops, which become ports.
       Without ``--relate`` ABC proves both versions equal, outputs and next states, from any
       state. With ``--relate PORT:RELATION`` the second copy sees a related value on each
       named input, or any value for the relation ``free``, and SAT shows the named outputs
       related and every other output equal

.. list-table:: Mutant proof targets
   :header-rows: 1

   * - target
     - rows
     - runs in
   * - ``mutant-proof-49``, ``mutant-proof-65``, ``mutant-proof-76``
     - 49, 65, 76
     - ``make test``, seconds each
   * - ``mutant-proof-95``, ``mutant-proof-110``, ``mutant-proof-124``, ``mutant-proof-125``
     - 95, 110, 124, 125
     - ``make mutant-proofs``
   * - ``mutant-proof-31``, ``mutant-proof-111``
     - 31, 111
     - ``make mutant-proofs``, several minutes each

Row 65 rests on two proofs. ``cel_seq_step`` is shown by the relational method to give the same
outputs from two states that differ only in ``skip_held`` of ended frames, and next states that
again differ only there. ``cel_recovery_seq`` is then cut at its children, and its two copies must
pass such states only between the step, the state and hold tables and the two bypass words.

Fault hooks
-----------

Tests can place three kinds of fault, all in the bench models and never in the block.

.. list-table:: Bench fault hooks
   :header-rows: 1

   * - call
     - effect
   * - ``fb_fault_arm(channel, bits, count = 1, tag = -1, frame = -1)``
     - the next ``count`` hard-read planes (plane 0 of a request with soft count 0) that the
       channel writes into the frame buffer, of read job ``tag`` and of frame ``frame`` only when
       they are given, each get ``bits`` (1 or 2) data bits flipped in one stored 64-bit word,
       one hit per plane. The word lies in columns 0 to 15, and the bits are flipped in the RAM
       model's array on the falling clock edge after the word is written, so the check bits
       still hold the written data. Word and bits are drawn from the bench's random generator.
   * - ``fb_fault_left(channel)``, ``fb_fault_hits()``
     - hits still armed on the channel, faults placed since the start of the test
   * - ``t2_fault_arm(memory, bank, part, word, bits, tag, frame, relaxed)``
     - once the tier-2 engine starts to load a frame whose context has the given ``relaxed``
       bit, the first write of word ``word`` (of any word when it is negative) into part ``part``
       of bank ``bank`` of memory ``app``, ``message`` or ``hard`` (instances
       ``u_t2_engine.g_bank[bank].u_app``, ``u_store`` and ``u_hard``, each with its parts
       ``g_part[part].u_part``) gets ``bits`` (1 or 2) bits flipped among the first eight stored
       bits of the word, four cycles after the write. Those bits belong to one SECDED group. The
       job and frame are those the test names, so the test reads that page alone.
   * - ``t2_fault_left()``
     - 1 while a tier-2 fault is armed and not placed
   * - ``cel_tb_ram_fault_pkg::ram_flip_at(ram, word, bit_a, bit_b, cycle)``
     - flips bit ``bit_a``, and ``bit_b`` unless it is −1, of stored word ``word`` of RAM
       ``ram`` on the falling edge in bench cycle ``cycle``
   * - ``cel_tb_ram_fault_pkg::ram_flip_on_read(ram, word, bit_a, bit_b)``
     - the same flip on the falling edge before the next read of ``word``, or of any word when
       ``word`` is −1, so that read returns the flipped word
   * - ``ram_count()``, ``ram_name(i)``, ``ram_width(i)``, ``ram_depth(i)``
     - registered RAMs of ``cel_tb_ram_fault_pkg``, each with its full hierarchical name and its
       stored width and depth
   * - ``ram_fault_count()``, ``ram_fault_placed_at(i)``
     - faults queued so far in order, and the bench cycle in which fault i was placed (−1 while
       it is open)
   * - ``mem.add_error(low, high, write, resp)``
     - AXI beats in [``low``, ``high``) of reads (``write`` 0) or writes (``write`` 1) are
       answered with ``resp`` (``RESP_SLVERR`` or ``RESP_DECERR``). Such a write beat is not
       stored, and its burst's response carries ``resp``.

Every flip that is queued must be applied, or the test fails. A double-bit fault on rung 0 makes
the block read the rung again, so a test that expects ``ECC_ERROR`` arms two hits on the job.

Every ``cel_sram_1rw`` and ``cel_sram_1r1w`` of the design carries a bench module bound into it,
which registers the RAM under its hierarchical name and flips bits in whatever holds the word:
the flop array, or the macro model of the tile that holds the bit in any tiling. ``ram`` names
the RAM by the end of its hierarchical name, at a dot, for example
``u_dut.u_job_mgr.u_dispatch.u_jobs``. A protected wrapper is found through its ``u_ram``. A name
that matches no RAM or more than one, or a word or bit outside the stored word, fails the test.
Bits count in the stored word: data bits from 0, then the check or parity bits as the units
chapter places them. The frame-buffer hook places its flips through ``ram_flip_at``. Every flip
applied is printed with its cycle, RAM, word and bits. The registry and the queue of flips are
kept in C (``dv/tb/cel_tb_ram_fault.cpp``) and reached through DPI, because each Verilator
hierarchical block of the bench is a model of its own with its own copy of every package
variable. The bench gives the C side its cycle count, and a RAM inside a block is named as in the
design hierarchy, without the block's module name that Verilator adds to ``%m``.

The channel sequencer model takes ``TUSER`` bit 35 (poison) on the last beat of a packet only. A
poisoned packet is neither programmed into the NAND model nor logged for ``check_encoded.py``,
and its write job must complete ``ECC_ERROR`` with every packet of its sector sent. A job that
completes with any other status after a poisoned packet fails the test.

Read-path checks
----------------

The read tests first program pages through write jobs, so every page holds a codeword that
``check_encoded.py`` has checked against H. The NAND model senses each plane from per-cell
threshold voltages at the requested offset, with planes 1 and 2 of a soft read at offset − δ and
offset + δ (offset + δ alone for a soft count of 1), δ = 4 steps. A wordline is programmed with
its three pages at once, so the pages of it that a test does not write hold unrelated data, and
the raw bit error rate of every page type follows its read levels. A die can be made noiseless,
and errors can be planted at fixed bit positions of a page, where they appear at every read
level. The channel sequencer model accepts requests with random backpressure, holds each for the
sensing time of its die (per die in turn, or overlapped in the throughput test), returns its
planes in request order with random gaps and the request id in ``TID``, sets the read-error bit on
request, and can stop returning data altogether.

Every read completion is checked in the bench against the interface chapter, and then by
``dv/model/read_model.py``, which predicts each read job from the logs below and fails the target
on any mismatch. Both expect the whole ladder of the interface chapter in every read test.

.. list-table:: Bench checks on read jobs
   :header-rows: 1

   * - check
     - rule
   * - exactly once
     - every job completes once with its own tag, and no job from before a reset completes after it
   * - success
     - ``OK`` only on a programmed page, with data and metadata equal to what was written, so the
       codeword has a zero syndrome and a passing CRC
   * - corrections
     - ``corrected`` is the sum of the two directions. In the large build they are zero unless
       the read ends ``OK``. On rung 0 they equal the bits in which the hard read differs from the
       programmed page, and a clean read takes no pass.
   * - flags
     - ``poison`` exactly with ``UNCORRECTABLE``, the miscorrection flag only on pages with planted
       twin errors
   * - erased
     - no write to the data or metadata buffer
   * - uncorrectable
     - soft data written at ``soft_addr``
   * - late writes
     - after an abort, a timeout or a reset, no write reaches the job's buffers
   * - credits
     - read requests outstanding on a channel never exceed ``CHAN_CREDITS``, and a channel reset
       retires every request taken before it

.. list-table:: Logs of a read test, in the bench folder
   :header-rows: 1

   * - file
     - line
     - content
   * - ``tb-<test>.nand.log``
     - ``read <ch> <tid> <die> <page> <offset> <plane> <nbits> <bits> <soft> <error> <cycle>``
     - one plane as sent, with plane bit n in bit n of the hexadecimal ``bits``
   * - ``tb-<test>.job.log``
     - ``seed``, ``build``, ``delta``
     - run settings
   * -
     - ``codefile <id> <file>``, ``reg <cycle> <addr> <data>``, ``reset <cycle>``
     - code loads, every register write accepted, reset releases
   * -
     - ``job tag .. op .. ring .. code .. ch .. die .. page .. meta .. cycle .. z ..``
     - every job at its doorbell
   * -
     - ``expect <tag> <hex>``
     - data and metadata written to the page of a read job
   * -
     - ``cpl tag .. status .. flags .. rung .. iter .. corrected .. c01 .. c10 .. cycle ..``
     - every completion entry
   * -
     - ``got <tag> <hex>``, ``writes <tag> <n>``, ``soft <tag> <hex>``
     - a read job's buffers at its completion, the writes that reached them, and the soft data of
       an uncorrectable read
   * -
     - ``fbfault tag .. frame .. ch .. die .. page .. col .. word .. bits <b0> [<b1>] cycle ..``
     - a frame-buffer fault: the bits of 64-bit word ``word`` of column ``col`` of the hard read
       of that frame page
   * -
     - ``t2fault tag .. frame .. mem .. part .. word .. bits <b0> [<b1>] relaxed .. cycle ..``
     - a tier-2 memory fault in a decode of that frame in the mode ``relaxed``
   * -
     - ``axierr tag .. frame .. addr .. beats .. resp .. cycle ..``
     - a write burst answered with an error, with the job and frame whose data or metadata holds
       its first refused byte (frame −1 for a soft buffer, tag −1 outside every job)

Read-path model
~~~~~~~~~~~~~~~

``dv/model/read_model.py`` predicts every read job of a run from the planes its reads returned.
The reads of a job are the NAND lines with its channel, die and page (frame bit aside) between its
doorbell and its completion, grouped into requests at each plane 0. Register values are the reset
values of the interface chapter with the logged writes applied, as they stood at the doorbell.

Each frame is taken through the ladder over its requests. The offset of every rung is checked
against ``RL_OFFSET`` and ``RETRY_TABLE``, and that of the soft read against the hard rung with
the lowest syndrome weight. The hard plane is judged as the precheck does, with the ones count and
the syndrome weight from ``codec.py``, and decoded with ``t1_model.py``, seeded with the die, the
page with its frame bit and the rung. A skipped plane, the soft rung and the relaxed rung are
decoded with ``t2_model.py`` under ``T2_CTRL``, on the LLRs of the die's ``LLR_TABLE`` indexed by
the read bits of the planes (plane p in index bit p, a plane not read counting as 0). A converged
or bypassed word is then checked again on its own: H·x̂ with galois over a separate parse of the
code file, descrambling and CRC-32C. The expected completion follows from the frames by the rules
of the interface chapter, and the soft data of an ``UNCORRECTABLE`` frame must equal its soft-rung
LLRs.

.. list-table:: Model checks on read jobs
   :header-rows: 1

   * - item
     - expected
   * - status, rung, iterations, corrected counts
     - equal to the prediction
   * - poison, miscorrection and GC flags
     - poison exactly with ``UNCORRECTABLE`` and with a ``BUS_ERROR`` after a refused soft-data
       write, miscorrection when a converged word failed its
       re-check, GC flag on GC ring jobs
   * - data and metadata on ``OK``
     - equal to the decoded data and to the ``expect`` line
   * - writes
     - none for ``ERASED``, ``BAD_DESCRIPTOR`` and ``BAD_CODE``
   * - soft data on ``UNCORRECTABLE``
     - n_tx/2 bytes per frame, frame 0 first. In each ``UNCORRECTABLE`` frame, byte j holds the
       4-bit LLR of transmitted bit 2j in bits [3:0] and of bit 2j + 1 in bits [7:4], as the
       table gives it
   * - reads
     - each NAND line belongs to a read job, and no frame reads past the rung that ends it
   * - ``BAD_CODE``, ``BAD_DESCRIPTOR``
     - only on a code without an enable write, or on a descriptor field out of range
   * - ``ABORTED``, ``TIMEOUT``
     - only after an abort, channel abort or flush in the job's window, or once its timeout can
       have expired
   * - completions
     - exactly one per job, except for jobs cut by a reset
   * - frame-buffer faults
     - a single-bit fault changes nothing. A double-bit fault fails its read, the rung is read
       again at the same offset, and a second one on the rung ends the frame ``ECC_ERROR``
   * - tier-2 memory faults
     - a single-bit fault changes nothing. A double-bit fault fails the tier-2 decode it met, and
       the ladder goes on with the next rung. When that decode was the frame's last, its passes
       are not checked. A fault that meets no tier-2 decode of its frame fails the target
   * - refused writes
     - a frame whose attempt at the output checker had a write refused ends ``BUS_ERROR``, and a
       refused write of a frame that reaches the checker on no rung fails the target

A fault is tied to the last hard plane of its frame page read before it, and a tier-2 fault to
the tier-2 decode of its frame in its mode whose read (the skipped hard read or the soft read)
came last before it. A refused write to
the frame's last attempt at the output checker whose read came before it. A refused write outside
every read job's buffers is counted but not judged.

A skipped rung-0 plane followed by a hard read at the same offset, where the next rung would
read elsewhere, is taken as the page read again in a recovery slot past the tier-2 wait limit,
and the frame goes on from that read. A soft read with a read error or a wrong length ends the
frame ``UNCORRECTABLE`` at rung R + 2 with no passes and no soft data. Some frames cannot be
predicted bit for bit: a refused soft-data write of a small-build sector (the log
does not say which frame it belongs to), and a job whose decode registers
(``T1_*``, ``T2_CTRL``, the thresholds, ``LADDER``, ``TRACKER``) are written in flight or whose
channel is reset. For them the status and rung must be among those the remaining rungs can
give, the miscorrection flag must be set after a failed re-check, and the data of an ``OK``
completion must equal the ``expect`` line. An unparsed line, an empty NAND log, a log without a
read job, or a job without a completion fails the target.

With ``--rate`` the model
computes the sustained rate of corrected user data, 4,096 bytes per ``OK`` read completion over the
window from the ``OK`` completion at one tenth of their count to the last, at 425 MHz. The target
fails when the rate is below 8.9 GB/s, when the window is shorter than two sensing times (42,500
cycles) or holds fewer than ten completions, when the raw bit error rate of the hard planes
against the model's encoding of each ``expect`` sector is below 0.9e-3, when a job's first
plane returned sooner than 21,250 cycles (50 µs) after its doorbell, or when a read job did not
end ``OK``, so that its sector would be missing from the rate.

``make model-read`` runs ``dv/model/read_model_test.py``. It writes logs by hand for a clean read,
an erased page, three noisy reads, a failed rung 0 followed by a clean retry read, a planted
``twin`` codeword that converges to itself on the soft and relaxed rungs, a small-build sector of
two frames, single-bit and double-bit frame-buffer faults (corrected, read
again, ``ECC_ERROR``), refused writes on a bypassed, a miscorrected and a small-build frame, two
hard rungs that fail followed by a soft rung that succeeds (one with a tie of syndrome weights),
an exhausted ladder with R = 0 in each build (in the small build after frame 0 decoded) and one
whose soft-data write is refused (``BUS_ERROR`` with poison at rung 2), a skip to tier 2 on the
first read and on a read made again, and a relaxed rung that succeeds where the soft rung fails
with normalization 0, and a soft rung met by a double-bit tier-2 fault (the relaxed rung then
succeeds) next to one met by a single-bit fault, and a soft read with a read error on one plane.
The expected corrected counts are the injected errors
or the counts of the tier-2 model, and the expected passes come from the tier-1 and tier-2 models
called directly. Each of these logs must pass, and each of 46 damaged copies must fail: a wrong
status, pass count, corrected count, data byte, flag or retry offset, a write on an erased read,
a second or a missing completion, a read of no job, a job on a disabled code, short soft data, an
unparsed line, a fault that is not corrected or is taken as a success, a missing or misplaced
re-read, a fault on another job, a three-bit fault, a refused write taken as a success or without
its miscorrection flag, a refused write on an erased page or in the soft buffer of an ``OK`` job,
a refused frame's counts in the sum, a soft read away from the lowest weight or at the later of
two tied rungs, a soft success at the wrong rung, tier-2 passes and counts, a missing soft read
and one with a plane missing, one changed LLR of the soft data (each build), an exhausted ladder
reported at rung 1, a read after the ladder ended, a skip reported with tier-1 passes, a skipped
page read again at another offset, a relaxed success reported at the soft rung or with other
passes, a refused soft-data write reported ``UNCORRECTABLE`` or without poison, a soft success
reported after a double-bit tier-2 fault, the relaxed rung reported after a single-bit one, and a
tier-2 fault on a decode that never ran or on a job without tier 2, and a failed soft read
reported at rung 1. An empty
NAND log and a frame that ends ``UNCORRECTABLE`` at rung 0 with no later rung must fail too.
Encoder logs of
both builds written from ``codec.py`` must pass ``check_encoded.py``, which fails a small-build
sector whose frame 1 comes first or twice and a wrong beat. The rate is checked on completions
at known cycles, on the target and each of its conditions, on the raw bit error rate
and sensing time of a run of eight reads (two of them corrected by tier 1), and on that run being
too short for a rate.

Ladder cases
~~~~~~~~~~~~

``dv/model/gen_ladder_cases.py`` finds the pages of ``tb-read-ladder`` and writes them to
``dv/tests/cases/ladder_cases.txt``. It mirrors the bench's NAND model for bench seed 1 (cell
voltages from the channel seed, the filler pages of each wordline, the read levels and the soft
offsets), encodes a sector whose byte b is ``mix64(data_seed ^ b) & 0xFF``, and predicts every
rung with ``t1_model.py`` and ``t2_model.py`` under the bench's tables, drawing die, page and
drift until a page ends as the case requires. No two cases of a build share a wordline of a die,
because the bench programs them in one run. ``make model-ladder-cases`` predicts every case in
the file again and fails on a difference.

.. list-table:: Ladder cases of each build
   :header-rows: 1

   * - case
     - R
     - ``T2_CTRL``
     - outcome of every frame
   * - ``retry``
     - 4
     - 0x4114
     - ``OK`` at a retry rung
   * - ``soft``
     - 0
     - 0x4114
     - ``OK`` at rung 1
   * - ``relaxed``
     - 0
     - 0x0114
     - ``OK`` at rung 1 or 2, and rung 2 in at least one frame
   * - ``exhausted``
     - 2
     - 0x4114
     - ``UNCORRECTABLE`` at rung 4
   * - ``late``
     - 15
     - 0x4114
     - ``OK`` at rung 15, with ``RETRY_TABLE`` 2, 4, 6, 8, 10, 12, 14, 16, 3, 5, 7, 9, 11, 13, −7,
       0

Soft rung on drifted upper pages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make soft-trace`` runs ``dv/model/soft_trace.py``, which takes the upper pages of the tracker
run at 180 and 240 mV (``trk_pages.py``, bench seed 1, the first 48 upper-page sectors of each
level) through the soft and relaxed rungs on the models, in both builds. It is kept out of
``make test``. The bench's NAND model and ``tlc_channel.py`` share the cell model term for term:
state means and widths, read levels and their steps, the retention shift with its spread, the
hash of the wordline key (frame bit included), the filler pages of a wordline, and the soft
planes at offset − δ and offset + δ. The target fails when the exact index probabilities of the
channel model differ from the read indices of its frames by more than six standard deviations.

Each sector is swept for the offset with the fewest raw errors over its frames, and its frames
are read from a rung-0 base one step below that offset, at it and one step above it. Rungs 1 to
4 read at the base plus −2, −4, −6 and −8, and the soft read (δ = 4) is taken at the rung with
the lowest syndrome weight. It is decoded by sum-product (100 iterations) from the exact LLRs of
the channel model and from the bench's ``LLR_TABLE`` (6, −6, 2, −2, 2, −2, 2, −6) taken as
LLRs, and by the tier-2 model under ``T2_CTRL`` = 0x4114 with three tables: the bench's, a
tracked table built by ``tlc_channel.llr_table`` for the die's retention from the offsets
where the soft rung reads (the base and two steps below it, all page types pooled), and a table
built at the offset of the read itself.

.. list-table:: Upper pages at the best offset (``make soft-trace``)
   :header-rows: 1

   * - retention
     - best offset
     - raw BER, small and large build
     - information of the hard and soft read
     - with an offset per level
     - of the cell voltage
   * - 180 mV
     - −6
     - 7.11e-3, 7.04e-3
     - 0.943, 0.969
     - 0.977, 0.986
     - 0.991
   * - 240 mV
     - −8
     - 1.57e-2, 1.57e-2
     - 0.890, 0.937
     - 0.954, 0.973
     - 0.980

Information is given in bits per cell, and the code rate of a frame is 0.934 in both builds. The
offsets per level are those of the upper page's four levels that split their drifted states
with the fewest errors (0, −6, −8 and −10 steps at 240 mV).

.. list-table:: Frames decoded from the soft read (``make soft-trace``)
   :header-rows: 1

   * - build, retention, base
     - sum-product, exact LLRs
     - sum-product, bench table
     - tier 2, bench table
     - tier 2, tracked table
     - tier 2, table of the read
     - sectors lost, bench table
   * - small, 180 mV, best − 1
     - 96
     - 48
     - 31
     - 96
     - 96
     - 41 of 48
   * - small, 180 mV, best
     - 96
     - 94
     - 94
     - 93
     - 96
     - 2 of 48
   * - small, 180 mV, best + 1
     - 96
     - 94
     - 94
     - 96
     - 96
     - 2 of 48
   * - large, 180 mV, best − 1
     - 48
     - 21
     - 7
     - 48
     - 48
     - 41 of 48
   * - large, 180 mV, best and best + 1
     - 48
     - 48
     - 48
     - 48
     - 48
     - 0 of 48
   * - both, 240 mV, every base
     - 0
     - 0
     - 0
     - 0
     - 0
     - 48 of 48

Each base reads 96 small-build and 48 large-build frames. Tier-2 counts are those of the normal
rung followed by the relaxed rung, and the relaxed rung decodes no frame that the normal rung
leaves.

At 240 mV the soft read is beyond the code. Its information at the best common offset is
0.937 bit per cell against the code rate of 0.934, and sum-product with exact LLRs decodes none
of the frames of either build from any base. The cell voltages still carry 0.980 bit per cell.
The information is lost in the read, which applies one offset to the four levels of the page
while retention moves state s by s/7 of the drift, so the four levels would need 0, −6, −8 and
−10 steps.

At 180 mV sum-product with exact LLRs decodes every frame. The loss is in the bench's
``LLR_TABLE``, which assumes a soft window centred on each crossing. A soft read one step below
the best level sees an exact LLR of −0.65 for index 4 (plane 0 reads 0 and plane 2 reads 1),
where the table gives +2, and 3.6 and −5.7 for indices 2 and 5, where it gives 2 and −2.
Sum-product on the same table decodes about as few frames as tier 2, and tier 2 with a table
built for the read decodes every frame, so tier-2 scaling and saturation lose nothing here.
The frames of a small-build sector fail alike (30 and 35 of 48), and the large build loses the
same sectors, so the frame split plays no part.

Coverage
--------

With ``TB_COVERAGE`` set, both top-level benches are built with ``--coverage-user`` and
``--coverage-line``, in a build folder of their own (for example ``make BUILD=build/cov
TB_COVERAGE=1 test test-large coverage``). ``make test`` and ``make test-large`` build them
without coverage. Each run writes its data next to its log, as ``<target>.cov.dat`` in the bench folder
(plusarg ``+verilator+coverage+file+``). Line and branch points are counted in the RTL only,
because ``dv/tb/cel_tb_cov.vlt`` turns them off in the bench files. The benches have a main of
their own (``dv/tb/cel_tb_main.cpp``) that writes the data before the final processes run,
because the final process of the hierarchical tier-1 block deletes the block's model and its
counters. A run that ends in ``$fatal`` writes no data.

The unit benches are built again with line coverage by ``make coverage-unit`` in
``build/cov-unit``, one target at a time, outside ``make test``. The tier-1 unit bench is built
with the generated main and no coverage, so the engine's points come from the top-level benches.

``make coverage`` merges the data files of every run of each bench folder with
``verilator_coverage`` and writes ``build/coverage/report.txt`` through
``dv/coverage_report.py``. A run counts when its log is in the folder, so the tests of a build
must run before its report. ``COV_BENCHES`` selects the folders: ``small`` and ``large`` by
default, ``unit-large`` and ``unit-small`` for the unit runs. The target fails when a run's data
file is missing, empty or unparsable, when ``verilator_coverage`` fails, when a bin has no hit and
no waiver, when the line or the branch coverage of a build is below 90%, and when a waiver has no
reason or matches nothing.

Functional coverage
~~~~~~~~~~~~~~~~~~~

The covergroups are in ``dv/tb/cel_tb_cov.sv``, a monitor instantiated in the bench. It samples
what the bench itself sees: completion entries from the ring poller, the APB transfers of the
firmware model (register writes and the data of every register read), the AXI channels of the
memory model and the request, read-data and encoded-data streams of the channel models. Nothing
is taken from inside the block. Verilator ignores ``binsof``, so every cross is plain and a
cross bin that cannot occur is named in the waiver list.

.. list-table::
   :header-rows: 1

   * - covergroup
     - bins
     - sampled on
   * - ``cg_completion``
     - status × ring, status × opcode
     - every completion entry
   * - ``cg_ladder``
     - rung class × status: rung 0, retries 1 to 4 and 5 to 15, soft rung with one and with two
       soft reads, relaxed rung, and the dump (rung R + 2 with poison, soft data written)
     - every read completion, with R and the soft count of the last ``LADDER`` write
   * - ``cg_read_path``
     - syndrome-weight skip to tier 2 and read again in a recovery slot (log kind 10, detail 0
       and 1), erased page, zero-syndrome bypass (``OK`` at rung 0 with zero passes)
     - log entries read from ``LOG_HEAD0``, read completions
   * - ``cg_stop``
     - cause (``ABORT_TAG``, ``ABORT_CHAN``, ``FLUSH``, timeout) × where the job was
     - ``ABORTED`` and ``TIMEOUT`` completions
   * - ``cg_stop_log``
     - log kind 7 and 8 × the rung class in the entry
     - log entries read from ``LOG_HEAD0``
   * - ``cg_chan_reset``
     - channel × requests retired by ``CHAN_RESET`` (none, one, 2 to 7, 8 or more), and a plane of
       a retired request that arrives after the reset
     - ``CHAN_RESET`` writes, read-data planes
   * - ``cg_code_write``
     - dimension or entry write accepted or refused × jobs in flight (none, on the same code, on
       other codes only)
     - code table writes
   * - ``cg_memory``
     - every memory number of the build × corrected and uncorrectable (log kinds 3 and 4)
     - log entries read from ``LOG_HEAD0``
   * - ``cg_axi_error``
     - access kind (descriptor, payload, data, metadata, soft data, completion) × SLVERR and
       DECERR
     - AXI responses other than OKAY
   * - ``cg_bus_stall``, ``cg_chan_stall``
     - AR, AW, W, R and B held off, and read request, read data and encoded data held off on each
       channel
     - the first cycle of every stall
   * - ``cg_tracker``
     - offset steps of 1 to 7, adoption of a retry offset, a freeze (enable cleared) with reads in
       flight, an ``RL_OFFSET`` write while a read of the die is in flight
     - rung-0 read requests, completions at a retry rung, register writes
   * - ``cg_log_drop``
     - ``LOG_DROPPED`` reading 1, 2 to 15, 16 or more, and saturated
     - ``LOG_DROPPED`` reads
   * - ``cg_irq``
     - each ``IRQ_STATUS`` cause × ``o_irq`` low and high
     - ``IRQ_STATUS`` reads, once for each bit set

The bench sees a job only through its descriptor fetch, the requests and planes of its page, its
AXI accesses, its completion and the error log, so the place of a stopped job is the furthest of
these that it had reached when the stop was written (at the completion for a timeout):

.. list-table::
   :header-rows: 1

   * - bin
     - last seen
     - where the job can be
   * - ``queued``
     - descriptor fetched, no read request
     - the job manager or the sequencer's queue
   * - ``reading``
     - a read request whose planes have not all arrived
     - waiting for the die or in transfer
   * - ``first_read``
     - every plane of the first hard read
     - precheck, tier 1, waiting for tier 2 after a skip, in tier 2, or in the recovery queue
   * - ``retry_read``
     - every plane of a later hard read
     - tier 1 or tier 2 in a recovery slot
   * - ``soft_read``
     - every plane of the soft read
     - tier 2 on the soft or relaxed rung, or the soft data being written
   * - ``write_queued``, ``write_payload``
     - a write job before and after its first payload read
     - the job manager, the encoder

Tier 1, the wait for tier 2 and the wait for a recovery slot are not told apart after the first
read, and neither are a frame in tier 2 and one whose soft data is being written. The log entry
of a stopped job (``cg_stop_log``) adds the rung that the job manager recorded. The tracker's
steps are the change of a die's offset between the rung-0 requests of two of its jobs with no
firmware write in between, so two moves between the requests count as one step of their sum.

Report
~~~~~~

The report has three parts for each build. The bin list gives the hit count of every bin, summed
over instances, with ``GAP`` on a bin that no run reached and the reason of a waived bin. Verilator
numbers the bins of an array from 0, so ``retry[0]`` is rung 1 and ``frame_buffer[3]`` is
memory 3. The
table gives, for every RTL file, the line and branch points hit and their share. A point counts
as hit when any instance of the module hits it, and waived points leave the share. The last part
lists every point not hit and not waived as ``file:line`` with its kind (``block``, ``if``,
``else``, ``case``). A summary line per build ends the report.

``dv/coverage_waivers.txt`` holds one waiver a line: ``bin`` or ``code``, the builds it applies to
(``small``, ``large``, ``unit-large``, ``unit-small``, or ``all``), the bin name or ``file:line``
(``*`` matches any text), and the reason why the bin or point cannot be reached.
