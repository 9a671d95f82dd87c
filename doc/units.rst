Units
=====

This chapter gives, unit by unit, the ports and the rules that the neighbouring units rely on.
The behaviour seen at the block's ports is specified in the interface chapter.

Top level
---------

``cel_top`` has exactly the ports of the interface chapter and contains only instances and
wiring. The file lists ``rtl/cel_large.f`` and ``rtl/cel_small.f`` name the package first, then
the library, the units and ``cel_top``. A unit's own package is placed just before its modules.
The small list adds ``+define+CEL_SMALL``.

.. list-table:: Instances
   :header-rows: 1

   * - instance
     - module
     - connected to
   * - ``u_regs``
     - ``cel_regs``
     - APB ports, ``o_irq``, code table and error log windows, job manager settings and status,
       channel resets and credits, tier-1 settings, precheck thresholds, LLR tables, ``TRACKER``
       and ``RL_OFFSET`` writes and reads
   * - ``u_code_table``
     - ``cel_code_table``
     - broadcast to every reader, enables, dimensions and in-use counts to the job manager,
       dimensions to the sequencer
   * - ``u_job_mgr``
     - ``cel_job_mgr``
     - AXI read client 0 and write client 0, encoder jobs, read jobs, drops and results of the
       sequencer
   * - ``u_axi_mgr``
     - ``cel_axi_mgr``
     - AXI4 manager ports, two read clients, two write clients
   * - ``u_encoder``
     - ``cel_encoder``
     - AXI read client 1, code broadcast, codeword beats to the channel ports and their sent
       pulses back
   * - ``u_recovery_seq``
     - ``cel_recovery_seq``
     - read jobs, read requests and drops of the channel ports, frame buffer reports, frees and
       engine, checker and soft streams, precheck jobs, engine and tier-2 loads, stops, results
       and unloads, checker input, drops and results, ladder settings
   * - ``u_frame_buf``
     - ``cel_frame_buf``
     - column words and plane reports of the channel ports, precheck stream, LLR tables
   * - ``u_precheck``
     - ``cel_precheck``
     - code broadcast, thresholds, frame buffer precheck stream
   * - ``g_t1[e].u_t1_engine``
     - ``cel_t1_engine``
     - code broadcast, tier-1 settings
   * - ``u_t2_engine``
     - ``cel_t2_engine``
     - code broadcast, ``T2_CTRL``
   * - ``u_out_check``
     - ``cel_out_check``
     - code broadcast, AXI write client 1
   * - ``g_chan[ch].u_chan_port``
     - ``cel_chan_port``
     - per-channel request, read-data and encoded-data ports
   * - ``u_rl_tracker``
     - ``cel_rl_tracker``
     - ``TRACKER`` settings and ``RL_OFFSET`` writes, offsets to the register file and the
       sequencer
   * - ``u_err_log``
     - ``cel_err_log``
     - error log window, read-job and write-job handshakes, results between the sequencer and the
       job manager, the event sources listed below, tag lookup in the job manager

Every unit resets its control state synchronously with ``i_rst_n``. Handshakes between units are
not gated by the reset. A valid or pulse output comes from a reset register, or passes on the
valid of another unit, so it is low from the first rising edge of ``i_clk`` with ``i_rst_n`` low.
A ready output can be high in reset, and no transfer takes place there because every valid is
low. Only the ready outputs at the block's ports are gated with ``i_rst_n``, as the interface
chapter requires, which keeps the reset input out of the paths between units.

Every unit that keeps its own copy of the codes acknowledges the broadcast on its own bit of
``i_bcast_ack``, and a code is enabled only after every bit has acknowledged its commit.

.. list-table:: Code broadcast readers
   :header-rows: 1

   * - bit
     - name
     - reader
   * - 0
     - ``READER_ENC``
     - encoder
   * - 1
     - ``READER_PC``
     - precheck
   * - 2
     - ``READER_OC``
     - output checker
   * - 3 + e
     - ``READER_T1`` + e
     - tier-1 engine e
   * - 3 + ``NUM_T1``
     - ``READER_T2``
     - tier-2 engine

``NUM_READERS`` is 4 + ``NUM_T1``, which is 8 in the large build and 5 in the small one.

.. list-table:: AXI manager clients
   :header-rows: 1

   * - side
     - index
     - client
     - transfers
   * - read
     - 0 (``RD_CLIENT_DESC``)
     - job manager
     - descriptor fetches
   * - read
     - 1 (``RD_CLIENT_ENC``)
     - encoder
     - sector data and metadata of write jobs
   * - write
     - 0 (``WR_CLIENT_CPL``)
     - job manager
     - completion entries
   * - write
     - 1 (``WR_CLIENT_DATA``)
     - output checker
     - corrected data and metadata of read jobs

The client index is the AXI ID, so completions (``AWID`` 0) and data writes (``AWID`` 1) are
answered in order within each class only.

``IRQ_STATUS`` bits 0 to 3 come from the job manager and bit 4 from the code table. Bits 5 and 6
are the ECC causes that ``log_ecc_causes`` gives for the event of every log source, ORed over the
sources before the merge, so an event that the log drops still sets them. Bit 7 is set when the
sequencer takes a checker result with ``miscorrection``. Bits 8 and 9 come from the error log.

The log sources of ``cel_top`` are listed below, in merge order after the sequencer's results.
Each sets the memory of the interface chapter's memory table and leaves detail 0, unless stated.

.. list-table:: Error log sources in cel_top
   :header-rows: 1

   * - source
     - events
   * - sequencer
     - read errors and wrong lengths of a rung's plane (kind 5), miscorrections (kind 1) and refused
       soft-data writes, with the slot, page, rung and tier of their frame. The sequencer gives a
       refused soft-data write as kind 6 with the checker's first error response (2 SLVERR, 3
       DECERR) as the detail, and ``cel_top`` turns it into kind 11
   * - sequencer, one per tier-2 memory
     - corrected and uncorrectable words of tier 2's APP, message and hard-decision memories
       (memories 13 to 15), with the frame that tier 2 holds
   * - sequencer, one per own memory
     - kind 3 or 4 of its context, state and hold tables (memories 44 to 46, with the job's slot)
       and of its pending reads (memory 48 + c for channel c), from four sources
   * - frame buffer, one per read stream
     - kind 3 or 4 with the stream as its memory, from ``cel_log_buffers``, with the slot, frame
       and rung of the frame that the word's frame-buffer slot holds and the tier of the stream's
       reader (1 for a tier-1 engine, 2 for the soft stream, 0 for the precheck and the checker)
   * - encoder
     - kind 3 or 4 of its code copy (memory 16) with the write job's slot, and of its output
       buffers (memory 56), from two sources
   * - precheck, output checker
     - kind 3 or 4 of their code copies, memories 17 and 18, each with the frame that read the
       word
   * - code table
     - kind 3 or 4 of its entries, memory 12, with the code of the entry as the detail
   * - job manager tables
     - kind 3 or 4 of the stored jobs (memory 57, with the job's slot when uncorrectable) and of
       the time stamps (memory 58), from two sources
   * - job manager ends
     - kind 6, 7, 8 or 9 with the job's slot and rung, marked as the end of its job
   * - tier-1 engine e
     - kind 4 with tier 1 for a parity error of its edge memory (memory 32 + e) and of its frame
       memory (memory 40 + e), and kind 3 or 4 with tier 1 of its code copy (memory 24 + e) with
       the frame that read the word, from three sources per engine
   * - tier-2 engine
     - kind 3 or 4 with tier 2 for a row-list word of its code copy (memory 19)
   * - tier-2 engine, edge FIFO and replay queue
     - kind 3 or 4 with tier 2 (memories 20 and 21), from two sources

Every source raises the events of a job before it releases the job, so no event enters the log
after the job's completion is posted, which the slot hold of the error log relies on.

The job manager raises an end for every completion with ``BUS_ERROR``, ``TIMEOUT``, ``ABORTED`` or
``ECC_ERROR`` whose status it decides: every such write job, every job the scanner completes, and
every read job that the sequencer returns as dropped (``ABORTED``), whose status the job manager
rewrites to ``TIMEOUT``, ``ABORTED`` or ``ECC_ERROR``. A read result that keeps the sequencer's
own status (``UNCORRECTABLE``, ``BUS_ERROR`` or ``ECC_ERROR``) is logged from the result as it
passes the log, and a dropped result is not, so each failed job is logged exactly once. The job
manager answers the log's tag lookup from its tag flops by slot, combinationally.

The bad codes of the copies of the encoder, the precheck, the checker, tier 2 and each tier-1
engine go to the log's ``i_copy_bad`` inputs.

The kind-3, kind-4 and kind-12 events of every code copy name the job of the frame that read
the word. The encoder gives the job slot of its write job. The precheck gives the frame-buffer
slot of the frame it checks, which ``cel_log_buffers`` turns into the job slot, frame and rung.
The checker gives the slot, frame and rung of the frame in flight whose column read the word, and
each tier-1 engine those of the frame being set up (a reach-table read) or decoded (a code-word
read). Tier 2's events, like those of its other memories, carry the frame that tier 2 holds,
which ``cel_top`` takes from the sequencer's tier-2 memory events. A copy reports an uncorrectable
word only when the word makes a code bad, and no read of a bad code after it, so a damaged code
gives one kind-4 and one kind-12 event until it is broadcast again, however often it is read.
Corrected reads of a bad code are not reported either.

``cel_log_buffers`` keeps, for every hard-read and recovery slot of the frame buffer, the job
slot, frame and rung of the last plane report of that slot, which the sequencer gives as
``o_fb_owner`` one cycle after it takes the report. Every read of the slot follows its report, so
a frame-buffer event finds the frame that the slot holds. The table is ``HARD_SLOTS`` +
``RECOVERY_SLOTS`` entries of flops, with one more read port for the precheck's copy events.

To add a log source, append it to the source list of ``cel_top`` after the last entry, raise
``LOG_SOURCES`` by its count, and drive it in the source block.

The ``o_unload_col`` and ``o_busy`` outputs of the tier-1 and tier-2 engines are open, because
the sequencer counts the frames of each engine and the checker counts the columns of a frame
itself.

``cel_top`` asserts that every valid on the AXI address and write-data channels, the read-request
ports and the encoded-data streams stays asserted with a stable payload until it is accepted.

Registers
---------

``cel_regs`` is the APB4 completer and holds every register of the interface chapter except the code
table, the error log window (0x700 to 0x8FF) and the read-level offsets. It forwards the two windows
to ``cel_code_table`` and ``cel_err_log``, and passes each ``RL_OFFSET`` write to ``cel_rl_tracker``
one cycle after the access, reading the offsets back from it. The request is latched in the setup
phase and decoded in the first access cycle. A write to a local register takes effect at the end of
that cycle, and ``o_pready`` is asserted in the second access cycle with the registered read data
and error.

.. list-table:: cel_regs ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_psel`` to ``o_pslverr``
     - 
     - 
     - APB4 completer ports of the block
   * - ``o_ct_valid``, ``o_ct_write``, ``o_ct_addr``, ``o_ct_wdata``
     - out
     - 1, 1, 16, 32
     - code table request, held from the first access cycle until ``i_ct_ready``
   * - ``i_ct_ready``, ``i_ct_rdata``, ``i_ct_err``
     - in
     - 1, 32, 1
     - one-cycle answer, passed to ``o_pready``, ``o_prdata`` and ``o_pslverr``
   * - ``o_log_valid``, ``o_log_write``, ``o_log_addr``, ``o_log_wdata``
     - out
     - 1, 1, 16, 32
     - error log request, held from the first access cycle until ``i_log_ready``
   * - ``i_log_ready``, ``i_log_rdata``, ``i_log_err``
     - in
     - 1, 32, 1
     - one-cycle answer, as for the code table
   * - ``o_job_cfg``, ``i_job_status``
     - out, in
     - ``cel_job_cfg_t``, ``cel_job_status_t``
     - ring and timeout settings, ring indices and halted bits
   * - ``i_axi_busy``
     - in
     - 1
     - AXI transaction outstanding, for ``STATUS.idle``
   * - ``o_abort``
     - out
     - ``cel_abort_cmd_t``
     - command bits are one-cycle pulses, the tag and mask are valid in that cycle
   * - ``o_chan_reset``
     - out
     - ``NUM_CHANNELS``
     - one-cycle pulse per channel set in the write
   * - ``o_chan_credits``
     - out
     - 6
     - ``CHAN_CREDITS``
   * - ``o_t1_k``, ``o_t1_beta``, ``o_t1_alpha``, ``o_t1_iter_cap``, ``o_t1_seed``
     - out
     - 3, 2, 3, 8, 32
     - ``T1_CTRL`` fields, ``T1_ITER_CAP``, ``T1_SEED``
   * - ``o_t2_ctrl``, ``o_erased_threshold``, ``o_skip_threshold``, ``o_ladder``
     - out
     - 16, 16, 16, 16
     - register contents
   * - ``o_tracker``
     - out
     - ``cel_trk_cfg_t``
     - ``TRACKER`` fields
   * - ``o_t2_wait_limit``
     - out
     - 5
     - ``SKIP_THRESHOLD[20:16]``, 1 to ``HARD_SLOTS``
   * - ``o_hard_share``
     - out
     - ``FB_HARD_COUNT_W``
     - ``HARD_SHARE``, 1 to ``HARD_SLOTS``
   * - ``o_llr_table``, ``o_retry_table``
     - out
     - [ch][die] 32, [16] 8
     - table contents, held in flops
   * - ``i_rl_offset``
     - in
     - [ch][die] 8
     - offsets held by the tracker, read as ``RL_OFFSET``
   * - ``o_rl_write_valid``, ``o_rl_write_channel``, ``o_rl_write_die``, ``o_rl_write_offset``
     - out
     - 1, ``CHAN_W``, 3, 8
     - one-cycle pulse with the die and value of an ``RL_OFFSET`` write
   * - ``i_irq_events``
     - in
     - 10
     - a pulse on bit n sets ``IRQ_STATUS`` bit n
   * - ``o_irq``
     - out
     - 1
     - ``IRQ_STATUS & IRQ_ENABLE`` non-zero

The code table and the error log must answer the cycle after their valid rises, which keeps the
single wait state on every address. A request in either window with a partial strobe or a
misaligned address is refused here and never forwarded.

The following rules are not spelled out in the interface chapter:

- An address with ``i_paddr[1:0]`` non-zero is refused with ``o_pslverr``.
- A field with a stated range refuses a write outside it with ``o_pslverr``, as the ring sizes do:
  ``CHAN_CREDITS`` 0, ``T1_CTRL.k`` 0 or above 4, ``T1_ITER_CAP`` 0, ``T2_CTRL.m`` 0, a
  ``LADDER`` soft-read count of 0 or 3, a ``LADDER`` recovery count or per-channel share of 0
  or above the recovery slot count, and a ``HARD_SHARE`` of 0 or above the hard-read slot count.
- ``T2_CTRL`` resets to 0x0000_4114 (limit 20, m = 1, n = 4). ``LADDER`` resets to 0x0000_2424
  in the large build and 0x0000_2224 in the small build, so that every field starts inside its
  range.
- ``STATUS`` reads 0x0000_0008 after reset, because the idle block reports ``idle``.
- ``TRACKER`` resets to 0x0F44_0040 (T1 = 64, c = 2, s = 4, ones term on, M = 7) with the
  tracker disabled, and ``TRACKER_STEP0`` to ``TRACKER_STEP2`` to T2 to T7 = 128, 256, 512,
  1,024, 2,048 and 4,096. ``o_tracker`` carries all four words.
- An ``i_irq_events`` pulse and a write-one-to-clear of the same bit in one cycle leave the bit set.
- ``ABORT_CHAN`` pulses ``o_abort.abort_chan`` on every write, with the mask as written.
  ``FLUSH`` and ``CHAN_RESET`` pulse only for bits written as 1.
- ``o_pready`` is forced low while ``i_rst_n`` is low, from the first cycle of the reset.
  ``o_irq`` comes from the reset status and enable registers.

Code table
----------

``cel_code_table`` holds the dimensions and control state of the eight codes in flops and the
entries in one ``cel_sram_secded_1rw`` of 8,192 words of 20 bits, addressed by code and entry
index (entries 704 to 1023 of each code are unused). It answers a register access the cycle after
``i_ct_valid``. An entry access takes the RAM port ahead of the broadcast, which then waits one
cycle.

.. list-table:: cel_code_table ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_ct_valid`` to ``o_ct_err``
     - 
     - 
     - register window, see `Registers`_
   * - ``o_bcast_valid``, ``o_bcast``
     - out
     - 1, ``cel_bcast_t``
     - broadcast beat, no backpressure
   * - ``i_bcast_ack``
     - in
     - ``NUM_READERS``
     - one pulse per reader and ``BC_COMMIT``, in the commit cycle or later
   * - ``o_code_enabled``, ``o_code_dims``
     - out
     - 8, ``cel_code_dims_t`` [8]
     - per-code enable and dimensions
   * - ``i_inuse_inc``, ``i_inuse_inc_code``, ``i_inuse_dec``, ``i_inuse_dec_code``
     - in
     - 1, 3, 1, 3
     - in-use count pulses, both may come in one cycle
   * - ``o_refused``
     - out
     - 1
     - pulse when a code is refused, raises ``IRQ_STATUS`` bit 4
   * - ``o_ecc_corrected``, ``o_ecc_failed``, ``o_ecc_code``
     - out
     - 1, 1, 3
     - registered pulses, a corrected or an uncorrectable entry read, with the entry's code

An enable request marks the code loading and queues it. The lowest-numbered queued code is
broadcast next, and only one broadcast runs at a time. The broadcast checks the dimensions, sends a
``BC_HEADER`` beat with code, mb, nb and count, then reads the entries in order and sends one
``BC_ENTRY`` beat per entry with row, column and shift. Every beat carries the code and its
dimensions. ``o_bcast_valid`` is low in a cycle in which no beat is ready, for example after an
APB entry access, so a reader must take beats only when it is asserted. After the last entry comes
``BC_COMMIT``, and the code is enabled in the cycle after the last reader has acknowledged it. Its
version is then incremented.

A failing check ends the broadcast at once with ``BC_CANCEL`` in place of the failing entry, so an
entry that a reader receives always has row below mb, column below nb, a strictly ascending
position and at most five entries in its column. A code whose dimensions fail (reasons 1 to 3) is
refused without any beat. Entries are checked in order, and the reason reported is that of the
first entry at which the list can no longer be valid:

.. list-table:: Check order
   :header-rows: 1

   * - at
     - check
     - reason
   * - every entry
     - row below mb, column below nb, position after the previous entry
     - 4
   * - first entry of a column
     - the previous column is complete (information column weight at least 3, first parity column
       3 entries, other parity columns 2)
     - 6 or 5
   * - first entry of a column
     - no column is skipped, the first skipped column decides between 6 (information) and 5
       (parity)
     - 6 or 5
   * - every entry
     - at most five entries in an information column, each parity entry in its place with its
       shift taken modulo Z
     - 6 or 5
   * - end of the list
     - the last column is complete and no column up to nb − 1 is missing
     - 6 or 5

Every entry read of the master copy is checked. A single error is corrected, so the broadcast
and an APB read carry the entry as written. An uncorrectable entry read by the broadcast is
replaced by ``BC_CANCEL``, and the code is refused with reason 7. An uncorrectable entry read
through the register window ends the access with ``o_ct_err`` and returns the word as read. Each
code counts the corrected and the uncorrectable reads of its entries in ``CODE_ECC``, 8 bits
each, saturating, and any write to ``CODE_ECC`` clears both counts of that code. The counts
cover broadcast and APB reads alike.

Writing 0 to ``CODE_CTRL.enable`` of a queued code removes it from the queue. During its
broadcast the write ends it with ``BC_CANCEL``, or, once ``BC_COMMIT`` has been sent, lets the
acknowledgements complete without enabling the code. ``loading`` stays set until then, and the
code is not marked refused. Writing 1 to a disabled code whose in-use count is not zero enables it
at once without a broadcast, because its entries cannot have changed since the last broadcast and
every reader still holds them. Writing 1 to an enabled code changes nothing. Any accepted write to
``CODE_CTRL`` clears ``refused`` and the reason.

The job manager must pulse ``i_inuse_inc`` only in a cycle in which ``o_code_enabled`` of that code
is set, as an assertion checks. The code then can never be disabled, not in use and rewritable
while a job that has just been accepted holds its copy. The count is 9 bits wide, and overflow and
underflow are asserted against.

Job manager
-----------

``cel_job_mgr`` takes descriptors from the host and GC submission rings, checks them, keeps each
accepted job in a slot until its completion entry has been written, and writes the completion
ring. It is built from five parts:

- ``cel_job_fetch`` chooses the ring, reads descriptors and holds up to eight of them.
- ``cel_job_check`` applies the descriptor checks in one register stage.
- ``cel_job_table`` holds the slots, accepts jobs, applies aborts and timeouts and collects results.
- ``cel_job_dispatch`` queues accepted jobs for the encoder and the read path.
- ``cel_job_cpl`` queues results and writes completion entries.

.. list-table:: cel_job_mgr ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_cfg``, ``o_status``
     - in, out
     - ``cel_job_cfg_t``, ``cel_job_status_t``
     - ring and timeout settings, and ring indices, halted bits and jobs active
   * - ``i_abort``
     - in
     - ``cel_abort_cmd_t``
     - abort by tag, by channel mask and flush, one-cycle pulses
   * - ``o_irq_events``
     - out
     - 4
     - pulses of [0] completion posted, [1] host ring fatal, [2] GC ring fatal and [3] completion
       ring fatal
   * - ``i_code_enabled``, ``i_code_dims``
     - in
     - 8, ``cel_code_dims_t`` [8]
     - from ``cel_code_table``
   * - ``o_inuse_inc``, ``o_inuse_inc_code``, ``o_inuse_dec``, ``o_inuse_dec_code``
     - out
     - 1, 3, 1, 3
     - in-use count pulses
   * - ``o_rd_req_valid`` to ``i_rd_err``
     - 
     - 
     - AXI manager read client 0 (descriptors)
   * - ``o_wr_req_valid`` to ``i_wr_resp_err``
     - 
     - 
     - AXI manager write client 0 (completions)
   * - ``o_enc_job_valid``, ``i_enc_job_ready``, ``o_enc_job``
     - out, in, out
     - 1, 1, ``cel_enc_job_t``
     - write jobs, in acceptance order
   * - ``o_enc_drop``, ``o_enc_drop_slot``
     - out
     - 1, ``SLOT_W``
     - drop request for a write job held by the encoder
   * - ``i_enc_done_valid``, ``o_enc_done_ready``, ``i_enc_done``
     - in, out, in
     - 1, 1, ``cel_enc_done_t``
     - encoder results
   * - ``o_rd_job_valid``, ``i_rd_job_ready``, ``o_rd_job``
     - out, in, out
     - 1, 1, ``cel_read_job_t``
     - read jobs, in acceptance order
   * - ``o_rd_drop``, ``o_rd_drop_slot``
     - out
     - 1, ``SLOT_W``
     - drop request for a read job held by the read path
   * - ``i_rd_result_valid``, ``o_rd_result_ready``, ``i_rd_result``
     - in, out, in
     - 1, 1, ``cel_result_t``
     - read-path results
   * - ``o_post_valid``, ``o_post_slot``
     - out
     - 1, ``SLOT_W``
     - completion posted, in the cycle that clears its slot's busy bit
   * - ``o_alloc_valid``, ``o_alloc_slot``
     - out
     - 1, ``SLOT_W``
     - slot taken by an accepted or refused descriptor, one cycle after the acceptance
   * - ``i_slot_draining``
     - in
     - ``JOB_SLOTS``
     - slots that the error log holds after their post, kept out of the free-slot search

Descriptor fetch
^^^^^^^^^^^^^^^^

A fetch reads up to four consecutive descriptors of one ring in one request and never runs past the
end of the ring. It is issued only when the descriptor buffer has room for all of its descriptors,
so up to eight descriptors, in one or more fetches, can be in flight. The ring is chosen per fetch.
Host descriptors are preferred. While the GC ring has work, host descriptors taken in a row are
counted, and a host fetch is cut short so that the count does not exceed ``GC_GUARD``. Once it
reaches ``GC_GUARD``, one GC descriptor is fetched, and the count restarts. The count is cleared
whenever the GC ring has no work. With ``GC_GUARD`` = 0 host and GC descriptors alternate.

The head index of a ring advances as each descriptor arrives. An error response on any beat of a
descriptor drops it and every later descriptor of that ring still in flight, sets the ring's halted
bit and pulses its fatal event. The head then stays on the failed descriptor, and the fetch
pointer returns to it once the outstanding fetches of the ring have returned. Setting the ring
enable from 0 to 1 clears the halted bit, and fetching resumes at the head.

Checks and acceptance
^^^^^^^^^^^^^^^^^^^^^

``cel_job_check`` reports the first failing check in this order: the fields (opcode, ``code_id``
below 8, channel, die, ``meta_len``, alignment of ``data_addr``, of ``meta_addr`` when ``meta_len``
is not 0 and of ``soft_addr`` for reads) give ``BAD_DESCRIPTOR``, a code that is not enabled gives
``BAD_CODE``, and a payload of more than kb·Z bits gives ``BAD_DESCRIPTOR``. A ``code_id`` of 8
or more is a field error. ``flags``, the reserved bytes and ``page.frame`` are not checked.

A checked descriptor takes a free slot, one every other cycle at most. A good one waits for
nothing else, and a refused one also waits for its turn in the completion queue. A slot is free
when it has no job, no entry in a dispatch queue and is not held by the error log
(``i_slot_draining``). A killed job's entry is unlinked from its queue wherever it stands, at most
``JOB_SLOTS`` + 1 cycles after the kill, so its slot is free once the entry is unlinked, the
completion is posted and the log's hold has ended. The log raises its bit in the cycle in which the
post clears the slot's busy bit, so the search, which is registered, never sees the slot free in
between. An assertion checks that no slot is allocated while it is held, and the unit testbench
holds every posted slot for 90 cycles and checks each ``o_alloc_valid`` against the hold of the
acceptance cycle. The code enable is sampled again in the acceptance cycle, and ``o_inuse_inc`` is
pulsed in that same cycle, so a code that has just been disabled turns the job into ``BAD_CODE``. A
refused descriptor also takes a slot, which only carries its completion and counts in jobs active
until it is posted. It is never handed to a unit and does not count as in use. An accepted job's
tick count is stored with it for the timeout. Both the stored job (``u_dispatch.u_jobs``) and the
tick count (``u_table.u_stamps``) are kept in ``cel_sram_secded_1r1w`` RAMs. ``o_ecc_corrected`` and
``o_ecc_uncorrectable`` of ``cel_job_mgr`` are registered pulses, one per corrected or uncorrectable
word of either table. ``o_entry_ecc_corrected`` and ``o_entry_ecc_failed`` give the same pulses for
the stored job alone, with the job's slot in ``o_entry_ecc_slot``, and ``o_stamp_ecc_corrected`` and
``o_stamp_ecc_failed`` give them for the tick counts. ``o_end_valid`` pulses with ``o_end_slot``,
``o_end_status`` and ``o_end_rung`` one cycle after a completion with ``BUS_ERROR``, ``TIMEOUT``,
``ABORTED`` or ``ECC_ERROR`` is queued from the encoder's result, from the scanner, or from a read
result that the sequencer returned ``ABORTED``, whose rung it carries (0 for the others).
``o_end_write`` is 1 when the ended job is a write job, also for a job that was never handed on.
``o_log_tag`` is the tag of slot ``i_log_slot``, read combinationally from the tag flops for the
error log.

Accepted jobs wait in two queues in acceptance order, one for write jobs and one for read jobs, so
that a read path that takes nothing never holds back write jobs. Each queue is a doubly linked list
over the slots, with the next and previous slot of every entry held in flops, so every free slot has
room in either queue. In one cycle the queues can take a job at a tail, move one head towards its
unit and unlink one killed entry. Killed entries are found by a registered search over all slots
that starts after the slot last unlinked, one per cycle, which gives the bound above. A head moves
on only while its job is live, and a killed head waits for its unlink. A job is presented from a
register and leaves the job manager on the handshake. ``o_enc_job_valid`` and ``o_rd_job_valid`` can
fall without a handshake when the presented job is aborted or times out, so a unit must not rely on
the job staying valid. A dispatch takes two cycles. Write jobs take precedence, and read jobs are
dispatched in the cycles in which the write stage is busy. ``o_enc_job.meta_len`` is the
descriptor's sector value.

Aborts and timeouts
^^^^^^^^^^^^^^^^^^^

An abort command is registered and compared with every slot in the next cycle. It kills each job
that matches, has been accepted and has no completion queued. This holds for a command that
follows another in the next cycle and for a command word that carries several commands, and a job
that is already killed is skipped. A job is killed at most once, and the first reason, abort or
timeout, decides its status. Killed jobs leave in one of two ways:

- A job still in the job manager is completed with ``ABORTED`` or ``TIMEOUT`` by a scanner that
  visits one slot per cycle.
- A job held by a unit gets exactly one drop pulse, and its completion waits for the unit's result.
  A search over all slots finds these jobs and sends one drop per cycle, lowest slot first. A drop
  therefore follows the command that killed its job by four cycles when no other drop is waiting.

A write job then completes ``ABORTED`` or ``TIMEOUT`` when the encoder reports ``dropped`` = 1,
and with the encoder's status otherwise. The read path reports a dropped job as a result with
status ``ABORTED``, and the job then completes with its kill reason. A drop pulse may reach a unit
that has already reported the job, and the unit must then ignore it.

Timeouts are counted in ticks of ``TIMEOUT_PRESCALE`` + 1 cycles by a 17-bit tick counter. A job
times out when at least its class's ``TIMEOUT_HOST`` or ``TIMEOUT_GC`` ticks have passed since its
acceptance, and 0 disables the timeout. The registers apply to jobs already in flight. Because the
scanner visits every slot once in ``JOB_SLOTS`` cycles, a timeout is acted on at most
``JOB_SLOTS`` + 3 cycles after its last tick. That is within one tick whenever a tick is at least
``JOB_SLOTS`` cycles long, as with the reset value of ``TIMEOUT_PRESCALE``.

A table error kills its job like an abort, with status ``ECC_ERROR``. An uncorrectable stored job
is found when the job is taken from its queue, so it is discarded before it is presented. An
uncorrectable tick count is found by the scanner on a live slot, and the job is then completed by
the scanner or dropped from its unit. A corrected tick count is written back on the scanner's
visit unless a job is accepted in that cycle. Stamps of free slots are not checked.

Each slot has a done bit, set when its completion is queued. Aborts and timeouts ignore a slot
whose done bit is set, so a completion and an abort in the same cycle leave the completion
standing, and every job completes exactly once.

Completions
^^^^^^^^^^^

Results enter a four-entry queue, unit results ahead of refused descriptors and of the scanner.
Each result is given the next completion ring position while the ring is enabled, not halted and
not full, together with its phase bit, and up to eight entries are written at a time. An entry is
written as a one-beat burst to the bus word that holds it, with ``wstrb`` selecting its 16 bytes.
Entries are retired in ring order on an OKAY response: ``CQ_TAIL`` moves past it, the completion
posted event is pulsed, the slot is released, and ``o_inuse_dec`` follows one cycle later. A slot
becomes free again once its completion is posted, its job has no entry in a dispatch queue and the
error log no longer holds it.

An error response halts the completion ring and pulses its fatal event. Responses to the writes
that followed are ignored, and once they have all returned and the ring enable has gone from 0 to
1, every unretired entry is written again from the failed one on, at its own position and with its
own phase. After a ``CQ_HEAD`` write that frees a full ring, the next entry's address is presented
on ``o_axi_awvalid`` four cycles after the register update.

.. list-table:: Measured job manager rate (``unit-job-large`` and ``unit-job-small``, 200 write
   jobs from the host ring, memory latency 100 to 200 cycles, encoder stand-in always ready, every
   freed slot held for 90 cycles)
   :header-rows: 1

   * - build
     - cycles
     - cycles per job
   * - large
     - 4,791
     - 23
   * - small
     - 5,004
     - 25

AXI manager
-----------

``cel_axi_mgr`` connects the read and write clients of the block to the AXI4 manager port. Its
read half (``cel_axi_rd``) and write half (``cel_axi_wr``) share nothing but ``o_busy``. Each half
splits its requests with its own ``cel_axi_split``, which holds every client's request, sizes the
next burst, arbitrates among the clients and offers one burst at a time to the half's address
register. A client takes part in the arbitration only while its half has room to track one more
burst of it.

.. list-table:: cel_axi_mgr ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_rd_req_valid``, ``o_rd_req_ready``, ``i_rd_req``
     - in, out, in
     - ``NUM_RD``, ``NUM_RD``, ``cel_axi_req_t`` [``NUM_RD``]
     - read requests
   * - ``o_rd_valid``, ``o_rd_data``, ``o_rd_last``, ``o_rd_err``
     - out
     - ``NUM_RD``, ``AXI_DATA_W``, ``NUM_RD``, 1
     - read data, with data and error shared and valid and last per client
   * - ``i_wr_req_valid``, ``o_wr_req_ready``, ``i_wr_req``
     - in, out, in
     - ``NUM_WR``, ``NUM_WR``, ``cel_axi_req_t`` [``NUM_WR``]
     - write requests
   * - ``i_wr_dvalid``, ``o_wr_dready``, ``i_wr_data``, ``i_wr_strb``, ``i_wr_dlast``
     - in, out, in, in, in
     - ``NUM_WR``, ``NUM_WR``, ``AXI_DATA_W`` [``NUM_WR``], ``AXI_STRB_W`` [``NUM_WR``],
       ``NUM_WR``
     - write data, ``i_wr_dlast`` on the last beat of a request
   * - ``o_wr_resp_valid``, ``i_wr_resp_ready``, ``o_wr_resp_err``, ``o_wr_resp_decerr``
     - out, in, out, out
     - ``NUM_WR`` each
     - one response per write request
   * - ``o_busy``
     - out
     - 1
     - a request is being split, or a transaction or response is outstanding
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - 
     - AXI4 manager port of the block

Every client array is packed, indexed by client. The rules below hold at the client ports.

- A request names a bus-word-aligned address and 1 to 4095 beats. A client's request is taken
  when the previous one has been split completely.
- Requests are split into INCR bursts of full-width beats, at most 16 beats long and never
  crossing a 4 KiB boundary. One address is issued per cycle on each of AR and AW, round robin
  among the clients that have bursts left. A client has at most 16 bursts outstanding on each side
  (parameters ``RD_OUTSTANDING`` and ``WR_OUTSTANDING``).
- ``ARID`` and ``AWID`` are the client index. Responses of one ID return in order, so read data
  reaches each client in request order, one cycle after ``RVALID``. ``RREADY`` is always high, and
  a client must take a beat in every cycle in which its ``o_rd_valid`` is set. Beats of different
  clients may interleave at any beat.
- ``o_rd_err`` marks a beat answered SLVERR or DECERR, and ``o_rd_last`` marks the last beat of the
  client's request. An error does not end a request early.
- Write data leaves in burst order, after the burst's address has been granted, and the address
  channel runs at most four bursts ahead of the data. The W channel waits on the client whose burst
  is next, so a write client must deliver every beat of a request without waiting on another
  client.
- A write response is given after every burst of the request has been answered, with
  ``o_wr_resp_err`` set if any burst was answered SLVERR or DECERR, and it is held until
  ``i_wr_resp_ready``. ``o_wr_resp_decerr`` is set when the first of those answers was DECERR.
  EXOKAY counts as OKAY on both sides.
- ``AxSIZE`` is the bus width, ``AxCACHE`` 0011, ``AxPROT`` 000 and ``AxLOCK`` 0.
- ``RREADY`` and ``BREADY`` are low while ``i_rst_n`` is low.

Encoder
-------

``cel_encoder`` turns write jobs into codewords at one block column (Z bits) per cycle. Payload
words arrive from AXI read client 1 and pass in order through the assembler, the CRC and scrambler
stage and the λ accumulator (``cel_qc_accum``), so that each bus word becomes one payload column
u_j. When a frame's last column has been folded, its λ rows are copied to a holding register and
the back-substitution produces one parity block per cycle while the next frame streams in. Payload
columns and parity blocks are written to the output buffer of the job's channel, and a beat packer
per channel sends the finished codeword. The encoder keeps its own copy of every code in a
``cel_code_colmem_ecc`` (read latency 2) and takes the shift a and the row r_mid of the first
parity column from the ``BC_ENTRY`` beats of column kb.

Each channel has two sector contexts, and each context owns ``FRAMES_PER_SECTOR`` buffer RAMs
(``cel_sram_secded_1r1w``, 147 words of Z bits). A context is taken when the job is accepted and freed
when its completion is reported, so a job never waits for buffer space once accepted. The buffer
holds the frame in transmitted order: payload columns 0 to pc − 2 as read, then mb + 1 words in
which the parity blocks follow the last payload bit without a gap.

.. list-table:: cel_encoder ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - in, out, in
     - 1, 1, ``cel_enc_job_t``
     - write job; ready depends on ``i_job.channel``
   * - ``i_drop``, ``i_drop_slot``
     - in
     - 1, ``SLOT_W``
     - one-cycle drop request for the job with this slot
   * - ``o_done_valid``, ``i_done_ready``, ``o_done``
     - out, in, out
     - 1, 1, ``cel_enc_done_t``
     - one result per accepted job
   * - ``o_rd_req_valid``, ``i_rd_req_ready``, ``o_rd_req``
     - out, in, out
     - 1, 1, ``cel_axi_req_t``
     - payload read requests, AXI manager read client 1
   * - ``i_rd_valid``, ``i_rd_data``, ``i_rd_last``, ``i_rd_err``
     - in
     - 1, ``AXI_DATA_W``, 1, 1
     - read data of client 1, taken at one word per cycle without backpressure
   * - ``i_bcast_valid``, ``i_bcast``, ``o_bcast_ack``
     - in, in, out
     - 1, ``cel_bcast_t``, 1
     - code broadcast; the acknowledgement follows ``BC_COMMIT`` by one cycle
   * - ``o_cw_valid``, ``i_cw_ready``, ``o_cw``
     - out, in, out
     - ``NUM_CHANNELS``, ``NUM_CHANNELS``, ``cel_cw_beat_t`` [``NUM_CHANNELS``]
     - codeword beats per channel, to the channel ports
   * - ``i_cw_sent``
     - in
     - ``NUM_CHANNELS``
     - pulse per channel, a ``TLAST`` beat has been accepted on the channel's ``o_wr_*``
   * - ``o_ecc_corrected``, ``o_ecc_uncorrectable``
     - out
     - 1, 1
     - registered pulses, a corrected or an uncorrectable word of the code copy or an output
       buffer
   * - ``o_copy_corrected``, ``o_copy_failed``, ``o_copy_slot``, ``o_copy_bad``
     - out
     - 1, 1, ``SLOT_W``, ``NUM_CODES``
     - the code copy alone: a registered pulse for a corrected word and one for the word that
       makes a code bad (``o_rd_failed``), the job slot of the word read in the cycle before, and
       the copy's ``o_bad``
   * - ``o_buf_corrected``, ``o_buf_failed``
     - out
     - 1, 1
     - the output buffers alone, registered pulses as above

The following rules hold at the ports.

- ``o_job_ready`` is high when one of the two contexts of ``i_job.channel`` is free. Jobs are
  taken in order, so a job for a channel with two sectors in flight holds back the jobs behind it.
- The job's code must be enabled, and its broadcast must have been acknowledged, when the job is
  presented. The dimensions, a and r_mid are copied into the context at acceptance.
- Every frame reads its 128 data words with one request at ``data_addr`` + 2048·f (small build)
  and its metadata words with a second request, skipped when M is 0. Frame 1 of the small build
  reads from ``meta_addr`` + 16·⌊M/32⌋, and its metadata is realigned by (M/2) mod 16 bytes. Bytes
  of the last metadata word past the frame's metadata are ignored.
- A frame has mc = ⌈(M_f + 4)/B⌉ columns past the data, B being the bus word in bytes, and a
  realigned frame needs one metadata word more than it has metadata columns. When mc, plus one for
  a realigned frame, exceeds the number of metadata words read, a third request of one word reads
  the frame's first data word again, and the assembler discards it. This happens when M_f is a
  multiple of B, and for a realigned frame when (M/2) mod 16 is 4 or 8. The payload path
  therefore never stalls, and its reads need no buffer credit.
- ``i_rd_last`` must close each request, which an assertion checks. ``i_rd_err`` on any word
  marks the job, and it then completes ``BUS_ERROR`` without a beat on its channel.
- A column word of the code copy read with ``o_rd_error`` marks the job, and it then completes
  ``ECC_ERROR`` without a beat on its channel. ``BUS_ERROR`` wins when both happen.
- A buffer word that cannot be corrected is sent as read, and ``user.poison`` is set on the last
  beat of its packet and of every later packet of the sector. The packet is never cut short. The
  job then completes ``ECC_ERROR`` after its last beat, as an ``OK`` job would.
- A drop in cycle t is honoured when the channel port has not taken the job's first beat
  (``o_cw_valid`` and ``i_cw_ready``) in any cycle before t, and the job has not presented
  ``o_done`` in any cycle up to and including t. A first beat waiting on ``o_cw_valid`` is then
  withdrawn in cycle t, the only case in which ``o_cw_valid`` falls without a handshake. Because
  the channel port takes the first beat of a packet only into an empty buffer, the event that
  counts is that beat on ``o_wr_tvalid``, and a drop in cycle t is honoured exactly when
  ``o_wr_tvalid`` has not carried the job's first beat in any cycle up to and including t. A job
  still queued is then released without reads. Otherwise it is discarded once all its reads have returned, wherever it
  is. The result then has ``dropped`` = 1 and status ``ABORTED``. A drop that is not honoured, or
  that matches no job, has no effect.
- ``o_done`` reports ``OK`` after ``i_cw_sent`` has reported the sector's last beat (that of its
  second packet in the small build) accepted on the channel, two cycles later at the earliest, and
  ``BUS_ERROR`` after all reads of the job have returned. Results are
  reported as jobs finish, which need not be in acceptance order.
- Packets leave each channel in acceptance order, frame 0 directly followed by frame 1 in the
  small build. ``o_cw.user`` carries the die and the page with ``frame`` = f, and ``o_cw.keep`` is
  all ones except on the last beat, where it is 0x0F when n_tx is an odd multiple of 32.

.. list-table:: Measured encoder throughput (unit test, M = 64, memory latency 20 cycles, no
   backpressure)
   :header-rows: 1

   * - build
     - encoder, cycles per codeword
     - payload columns
     - all channels sending, cycles per codeword
     - channel limit n_tx/(64·channels)
   * - large
     - 131.00
     - 131
     - 138.50
     - 138.75
   * - small
     - 131.00
     - 131
     - 139.25
     - 139.00

The encoder rate is the time from the first to the last payload word of a burst that fills every
context, divided by its codewords. Once every channel is busy, the channels set the rate.

Channel port
------------

``cel_chan_port`` serves one channel. It issues read requests, maps the returned planes to the
requests that caused them and packs each plane into column words for the frame buffer. Its
encoded-data side is a registered pass-through of the encoder's codeword beats.

.. list-table:: Channel port modules
   :header-rows: 1

   * - module
     - role
   * - ``cel_chan_port``
     - the three parts below, connected
   * - ``cel_chan_req``
     - request register, request id and the outstanding FIFO with its drop flags
   * - ``cel_chan_rd``
     - plane mapping, column packing, retirement of entries and the two-entry output queue
   * - ``cel_chan_wr``
     - encoded-data buffer
   * - ``cel_chan_pkg``
     - outstanding entry type and depths

.. list-table:: cel_chan_port ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_chan_reset``
     - in
     - 1
     - pulse, empties the read side
   * - ``i_credits``
     - in
     - 6
     - requests outstanding at most, 1 to 63
   * - ``i_req_valid``, ``o_req_ready``, ``i_req``
     - in, out, in
     - ``cel_chan_req_t``
     - read request with its job slot and geometry
   * - ``i_req_target``
     - in
     - ``cel_fb_target_t``
     - frame-buffer destination, carried to every word and plane report of the request
   * - ``o_rreq_*``, ``i_rreq_ready``
     - out, in
     - 
     - read-request port of the channel
   * - ``i_rd_t*``, ``o_rd_tready``
     - in, out
     - 
     - read-data stream of the channel
   * - ``o_fb_valid``, ``i_fb_ready``, ``o_fb``, ``o_fb_target``
     - out, in, out, out
     - ``cel_plane_word_t``, ``cel_fb_target_t``
     - one column word of a plane
   * - ``o_plane_done_valid``, ``i_plane_done_ready``, ``o_plane_done``, ``o_plane_done_target``
     - out, in, out, out
     - ``cel_plane_done_t``, ``cel_fb_target_t``
     - one report per plane of a live request, and per plane that has sent a word
   * - ``i_drop``, ``i_drop_slot``
     - in
     - 1, ``SLOT_W``
     - pulse, every outstanding request of the job slot becomes a drop entry
   * - ``o_drop_release``, ``o_drop_release_slot``
     - out
     - 1, ``SLOT_W``
     - pulse, a drop entry has ended without a report of its last plane
   * - ``i_cw_valid``, ``o_cw_ready``, ``i_cw``
     - in, out, in
     - ``cel_cw_beat_t``
     - codeword beats from the encoder
   * - ``o_cw_sent``
     - out
     - 1
     - pulse, a ``TLAST`` beat has been accepted on ``o_wr_*``
   * - ``o_wr_t*``, ``i_wr_tready``
     - out, in
     - 
     - encoded-data stream of the channel

Requests
^^^^^^^^

A request is held in an output register until the sequencer takes it, and a new request is taken
only while that register is empty and fewer than ``i_credits`` requests are outstanding. The
request id is an 8-bit count of the requests issued on the channel. It is cleared by the block
reset only, never by a channel reset. Every issued request has an entry in a 64-deep outstanding
FIFO (job slot, target, plane count 1 + ``soft_count``, ``payload_bits``, ``kb``, ``mb`` and a drop
flag), so the ids of the entries are consecutive and the head is the oldest.

``payload_bits`` must be a multiple of 32, which holds for every frame of the codec chapter.

Plane mapping
^^^^^^^^^^^^^

The first beat of a plane is classified by its ``TID`` before it is taken, one cycle after it
appears. With d = (``TID`` − head id) mod 256 and n entries outstanding:

.. list-table:: Plane classification
   :header-rows: 1

   * - case
     - outcome
   * - d = 0, live head
     - the plane is checked and packed for the head
   * - d = 0, drop head
     - the plane is absorbed and counted against the head
   * - 0 < d < n
     - every entry before the matching one retires first (live entries report their remaining
       planes ``PLANE_SKIPPED``, drop entries release unless they have), then the plane goes to
       its entry
   * - d ≥ n (this covers every older id, d ≥ 128)
     - the plane is absorbed to its ``TLAST`` and the entries are not touched

An entry retires after its last plane. A live plane is checked on every beat. The plane index in
``TUSER[1:0]`` must equal the index expected by the entry, ``TUSER[2]`` must be clear, and
``TLAST`` must come on beat ⌈n_tx / 64⌉ with n_tx = P + mb·Z. The report is ``PLANE_READ_ERR`` when
the index or the error bit fails, else ``PLANE_LEN_ERR`` when ``TLAST`` comes early or late, else
``PLANE_OK``. A long plane is absorbed to its ``TLAST`` after the last word. The upper 32 bits of a
last beat that carries 32 valid bits are ignored.

Column words
^^^^^^^^^^^^

Payload columns 0 to ⌈P/Z⌉ − 1 are sent first, the last one zero-padded past P, then the parity
columns ``kb`` to ``kb`` + mb − 1. Shortened columns are not sent. ``o_fb.col`` is the block column,
and ``o_fb.last`` is set on column ``kb`` + mb − 1. A word is sent once it is complete, so a plane
that ends early sends only its complete columns. A plane that has sent a word gets exactly one
report, after its last word and before any release of its entry, whatever drops and channel resets
meet it, because the frame buffer closes a plane only at its report. Words, reports and releases
leave in the order in which they arise, one per cycle at most. The report of a plane can be held by
``i_plane_done_ready``. A release is a pulse and is never held.

Drops
^^^^^

``i_drop`` marks every outstanding entry of the slot, and the request waiting in the output
register, as drop entries. A drop entry absorbs its planes and sends no words and no reports. A
drop takes effect at plane boundaries. A plane of the job already in transfer, or whose ``TLAST``
is taken in the cycle of the drop, is still sent and reported. A drop that finds no entry of the
slot has no effect.

Every entry ends with exactly one signal: the report of its last plane, or a pulse on
``o_drop_release``. A drop entry whose last plane is in transfer at the drop ends with that
plane's report and gives no release. Every other drop entry gives its release as soon as no
report of it can follow. An entry behind the head releases at once. The head releases once the
plane of it in transfer has been reported, and at once when no plane of it is in transfer or
starting. A dropped request in the output register also releases at once, because the channel
need never take it. A release takes a cycle in which the output queue takes nothing else. While
words of a plane are queued and its report is not, a release of the same slot waits for that
report, so it never falls between the words of a plane of its slot and their report. Releases of
other slots do not wait for that report, so a read stream that stops in the middle of a plane
holds back the end of that plane's own job only. A release still needs room in the two-entry
output queue, which drains only as the frame buffer takes the queued words.

A released entry stays in the FIFO. It absorbs its planes, keeps its credit and retires without
a further signal. A released request stays presented on ``o_rreq_*`` until the channel takes it,
also across a channel reset, and then becomes such an entry with its own id and credit. A request
taken in the cycle of its drop, or before its release, becomes a drop entry that still owes the
release. A channel that stops returning data or taking requests therefore ends the reads of its
dropped jobs at once. It still holds their credits until a channel reset, and a held request keeps
the output register, so no other request is taken meanwhile. The slot must not carry a new read
on the channel before every entry of the slot has ended, which is at its report or release.

Channel reset
^^^^^^^^^^^^^

``i_chan_reset`` retires every entry, the one issued in the same cycle included, in order. Live
entries report their remaining planes ``PLANE_SKIPPED``. A drop entry that has not released yet
releases, and one that has retires without a signal. A plane whose ``TLAST`` has been taken is
reported with its own status first. A plane cut in transfer is reported ``PLANE_SKIPPED``, also
when its entry has been dropped. That report ends a drop entry whose last plane was cut, and
otherwise the release of the drop entry follows it. The rest of a plane in transfer is absorbed
to its ``TLAST``. The retirement takes one cycle per report, release or silent entry. Meanwhile
no request is taken and no new plane is started, and a request already in the output register is
still issued and gets a new entry.

When the retirement ends, only a request issued during it is outstanding, so the credits are free
again. Request ids are not reset. The first request after the reset takes the id after the last
one issued, and the head id has moved past every retired entry. A plane of a retired request that
arrives later, also ahead of the planes of new requests, has an older id and is absorbed without
touching the entries. The two-entry output queue is not flushed, and the words and reports in it
are still delivered. This is safe because every queued word is followed by the report of its
plane. The encoded-data side is not affected, so a packet is never cut.

While ``i_rst_n`` is low, ``o_rd_tready`` is low.

Encoded data
^^^^^^^^^^^^

Codeword beats pass through a two-entry buffer. A beat that starts a packet is taken only while
the buffer is empty, so the stream is idle for at least one cycle between packets. That beat
appears on ``o_wr_tvalid`` in the cycle after its handshake on ``i_cw_valid`` and ``o_cw_ready``,
which is the cycle in which the job counts as presented on the channel. ``o_cw_sent`` pulses in
every cycle in which a ``TLAST`` beat is accepted on ``o_wr_*``. ``o_wr_tuser`` carries
``cel_wr_user_t`` (page in bits [31:0], die in bits [34:32]).

Tests
^^^^^

``make unit-chan-port-large`` and ``make unit-chan-port-small`` run
``dv/unit/chan/tb_chan_port.sv``. A model of the port predicts every word, report and release in
order from the requests, the planes and the drops and channel resets that the testbench applies, and
a separate checker enforces the report rule of the column words. Random requests with 0 to 2 soft
reads run through phases with backpressure on every side, read errors, wrong plane indices, short
and long planes, planes of old and of newer ids, drops, channel resets and credits of 63, then a
block reset under traffic with a request in the first cycle after it. Eleven directed cases follow.
Each places a drop, a channel reset or both at a chosen beat of a plane that has sent words, and the
reports of each status and the releases are counted against the expected numbers. Two cases of a
dead channel follow: requests whose planes never come hold every credit (6, then a random count),
their slots are dropped, and every drop entry must release within 20 cycles of the last drop while
the port takes no request. After a channel reset the planes of the old ids come first, and every new
read must be reported ``PLANE_OK`` with no further release. Six cases then hold a request that the
channel does not take, and five of them drop it, with no channel reset, before or after one, or in
the cycle in which the channel finally takes it. The release must come within 4 cycles of the drop.
Eight cases end the run with a plane stopped after at least two words. In three of them another job
is dropped, with an entry behind the plane's, a request held in the output register or both, and
must release within 4 cycles of the last drop while the plane stays stopped for 200 cycles. In the
other five the plane's own job is dropped, with an entry behind, a held request or both. The
testbench checks that the drop found words of the plane waiting for its report and the request still
held. No release of the job may come while the plane is stopped, and the last one must come at most
4 cycles plus one per release after the plane's report. The plane is then completed and reported
with its words, and after each of the five the port must again issue exactly as many requests as it
has credits. Releases are checked per slot against the drop entries that owe one, since their place
among the words and reports depends on when the queue is free. Each target runs the testbench twice:
with the default stimulus and the random initial state of seed 1, and with stimulus and initial
state of seed 3.

.. list-table:: Last results (first run)
   :header-rows: 1

   * - target
     - results
     - outcome
   * - ``unit-chan-port-large``
     - 88,386 words, 1,154 reports, 190 releases, 340 drops, 42 channel resets, 106,737 packets
     - pass
   * - ``unit-chan-port-small``
     - 126,016 words, 1,343 reports, 226 releases, 344 drops, 39 channel resets, 85,328 packets
     - pass

Library
-------

The library holds the memories, queues and datapath pieces that several units share. Every module
has ``i_clk`` and ``i_rst_n`` first, even where it has no state, and resets only its control
state.

.. list-table:: Library modules
   :header-rows: 1

   * - module
     - parameters
     - ports after the clock and reset
   * - ``cel_sram_1rw``
     - ``WIDTH``, ``DEPTH``, ``GROUP_ROWS`` (0)
     - ``i_en``, ``i_we``, ``i_addr``, ``i_wdata``, ``o_rdata``
   * - ``cel_sram_1r1w``
     - ``WIDTH``, ``DEPTH``, ``GROUP_ROWS`` (0)
     - ``i_we``, ``i_waddr``, ``i_wdata``, ``i_re``, ``i_raddr``, ``o_rdata``
   * - ``cel_sram_secded_1rw``
     - ``WIDTH``, ``DEPTH``, ``OUT_REG`` (0)
     - ``i_en``, ``i_we``, ``i_addr``, ``i_wdata``, ``o_rdata``, ``o_corrected``,
       ``o_uncorrectable``
   * - ``cel_sram_secded_1r1w``
     - ``WIDTH``, ``DEPTH``, ``OUT_REG`` (0)
     - ``i_we``, ``i_waddr``, ``i_wdata``, ``i_re``, ``i_raddr``, ``o_rdata``, ``o_corrected``,
       ``o_uncorrectable``
   * - ``cel_sram_parity_1r1w``
     - ``WIDTH``, ``DEPTH``, ``GROUP_W`` (64)
     - ``i_we``, ``i_waddr``, ``i_wdata``, ``i_re``, ``i_raddr``, ``o_rdata``, ``o_error``
   * - ``cel_secded_word``
     - ``WIDTH``, ``OUT_REG`` (0)
     - ``i_wdata``, ``o_wcheck``, ``i_rvalid``, ``i_rdata``, ``i_rcheck``, ``o_rdata``,
       ``o_corrected``, ``o_uncorrectable``
   * - ``cel_fifo``
     - ``WIDTH``, ``DEPTH`` (2 or more), ``FLOP_MAX_BITS`` (4,096)
     - ``i_valid``, ``o_ready``, ``i_data``, ``o_valid``, ``i_ready``, ``o_data``, ``o_count``
   * - ``cel_fifo_ecc``
     - as ``cel_fifo``
     - as ``cel_fifo``, with ``o_corrected`` and ``o_uncorrectable`` before ``o_count``
   * - ``cel_circ_shift``
     - ``LANES``, ``LANE_W``, ``STAGES`` (0 to 3), ``INVERSE``
     - ``i_valid``, ``i_shift``, ``i_data``, ``o_valid``, ``o_data``
   * - ``cel_qc_accum``
     - ``Z``, ``MB_MAX``, ``WEIGHT``, ``SHIFT_STAGES`` (2)
     - ``i_clear``, ``i_valid``, ``i_data``, ``i_col``, ``o_rows``, ``o_busy``
   * - ``cel_code_colmem_ecc``
     - ``RD_LATENCY`` (1 or 2)
     - ``i_bcast_valid``, ``i_bcast``, ``o_bcast_ack``, ``i_rd_valid``, ``i_rd_code``,
       ``i_rd_col``, ``o_rd_word``, ``o_rd_error``, ``o_rd_failed``, ``o_rd_corrected``, ``o_bad``,
       ``o_dims``
   * - ``cel_code_colmem``
     - ``RD_LATENCY`` (1 or 2)
     - ``i_bcast_valid``, ``i_bcast``, ``o_bcast_ack``, ``i_rd_valid``, ``i_rd_code``,
       ``i_rd_col``, ``o_rd_word``, ``o_dims``
   * - ``cel_lfsr``
     - ``WIDTH``, ``TAPS``, ``STEP``
     - ``i_load``, ``i_seed``, ``i_advance``, ``o_bits``, ``o_state``
   * - ``cel_scrambler``
     - ``STEP`` (256)
     - ``i_load``, ``i_die``, ``i_page``, ``i_valid``, ``i_data``, ``o_data``
   * - ``cel_crc32c``
     - ``W`` (64, 128 or 256)
     - ``i_init``, ``i_valid``, ``i_data``, ``i_bytes``, ``o_crc``
   * - ``cel_secded_enc``
     - 
     - ``i_data`` [63:0], ``o_check`` [7:0]
   * - ``cel_secded_dec``
     - ``OUT_REG`` (0)
     - ``i_valid``, ``i_data``, ``i_check``, ``o_valid``, ``o_data``, ``o_single``, ``o_double``

Values in parentheses are the defaults.

Memories
^^^^^^^^

Both RAMs return read data in the cycle after the read and hold it until the next read. A read of
the address written in the same cycle returns the old word. Contents are not reset. Arrays up to
4,096 bits are built from flops. A larger array is tiled from the platform macros of its port kind
(single-port RAMs for ``cel_sram_1rw``, register files for ``cel_sram_1r1w``), and
``cel_macro_pkg`` picks the macro whose tiling has the smallest area, halo included. Benches that
place faults in stored words build with ``CEL_SRAM_BEHAVIOURAL``, which keeps every array in flops.

With ``GROUP_ROWS`` = 0 the request goes straight to the RAM. A wrapper whose request drives many
macros sets ``GROUP_ROWS`` to a number of tile rows, and then registers the request before the RAM,
so read data comes two cycles after the read and a write takes effect one cycle later. Accesses
keep their order, and a read and a write in the same cycle still return the old word. Each group
of ``GROUP_ROWS`` tile rows has its own copy of the address and write enable, loaded only when
the group is addressed, and each tile row has its own enable register, so every register drives
the tiles of one group only. The flop version registers the request once and has the same latency.

Protected memories
^^^^^^^^^^^^^^^^^^

``cel_sram_secded_1rw`` and ``cel_sram_secded_1r1w`` have the ports and timing of the plain RAMs
and add SECDED. A word of ``WIDTH`` bits is split into G = ⌈``WIDTH``/64⌉ groups of 64 bits, the
last one padded with zeros, and each group has the 8 check bits of the Hsiao code below. The RAM
underneath stores ``WIDTH`` + 8·G bits: the data in bits [``WIDTH`` − 1:0] and the check bits of
group g in bits ``WIDTH`` + 8g to ``WIDTH`` + 8g + 7. It is a plain ``cel_sram_1rw`` or
``cel_sram_1r1w`` of that width, so the flop limit and the choice of macro apply to the stored
width. The padding is never stored. ``cel_secded_word`` holds the encoders and decoders of the
groups and is shared by both RAMs.

Each read is decoded group by group. ``o_rdata`` carries the corrected data, and for that read
alone ``o_corrected`` is high when at least one group had a single error and none was
uncorrectable, and ``o_uncorrectable`` is high when any group had a double error or a
correction that would land in the padding, which takes three or more flipped bits. With
``OUT_REG`` = 0 the data and flags come in the cycle after the read, like the data of the plain
RAM. With ``OUT_REG`` = 1 they come one cycle later from registers, which gives the decode a
stage of its own. The data then hold until the next read, and both flags are low in every other
cycle. A word that was never written reads with random flags.

``cel_sram_parity_1r1w`` has the ports and timing of ``cel_sram_1r1w`` and adds one parity bit per
group of ``GROUP_W`` data bits, with G = ⌈``WIDTH``/``GROUP_W``⌉ groups. Data bit i belongs to
group i mod G, so two flipped neighbours fall in different groups and are both seen. The parity
bits are stored in bits [``WIDTH`` + G − 1:``WIDTH``]. ``o_rdata`` is the stored data, never
corrected, and ``o_error`` is high with it when any group has odd parity. The check stays off the
read-data path, which is the reason the tier-1 memories use it.

Memory error outcomes
^^^^^^^^^^^^^^^^^^^^^

Every memory has one outcome for a corrected single error and one for an error that cannot be
corrected. In the parity-protected memories every detected error takes the second outcome. Each
memory reports its events to the error log, with the memory in the entry's ``memory`` field as
given in the interface chapter.

.. list-table:: Outcome of a memory error
   :header-rows: 1

   * - memory
     - protection
     - single error
     - uncorrectable or detected error
   * - frame buffer banks
     - SECDED
     - corrected, event logged
     - the word carries ``ecc_fail`` and the attempt fails; rung 0 is read again once, and a
       second failure ends the frame ``ECC_ERROR``
   * - code table entries
     - SECDED
     - corrected, counted in ``CODE_ECC``
     - the broadcast is cancelled and the code refused with reason 7
   * - code copies of the precheck and the output checker
     - SECDED
     - corrected, event logged
     - the copy is bad until its code is broadcast again, and every frame checked against it
       fails its attempt
   * - encoder code copy
     - SECDED
     - corrected, event logged
     - the copy is bad until its code is broadcast again, and every write job on the code
       completes ``ECC_ERROR`` without sending a beat
   * - encoder output buffers
     - SECDED
     - corrected, event logged
     - the packet is sent whole with ``poison`` on its last beat, as is every later packet of the
       sector, and the job completes ``ECC_ERROR``
   * - job dispatch entries
     - SECDED
     - corrected, event logged
     - the job is never handed to a unit and completes ``ECC_ERROR``
   * - job time stamps
     - SECDED
     - corrected and written back, event logged
     - the job is killed and completes ``ECC_ERROR``, after its unit has dropped it if it holds it
   * - tier-1 edge memory
     - parity
     - —
     - the attempt ends without convergence, the ladder goes on, event logged
   * - tier-1 channel and decision memory
     - parity
     - —
     - read by the decode or the corrected-bit count: as the edge memory; read by the unload:
       event logged, and the checker's syndrome and CRC check of the unloaded frame fails it
   * - tier-1 code copy and reach table
     - SECDED
     - corrected, event logged
     - the engine's copy is bad until its code is broadcast again; the attempt that read the word
       and every decode of the code started on that engine while the copy is bad end without
       convergence, and the ladder goes on
   * - tier-2 code copy (row lists)
     - SECDED
     - corrected, event logged
     - the copy is bad until its code is broadcast again; a decode that reaches the layer of the
       word and every later decode of the code end with ``ecc_fail``, and the ladder goes on
   * - tier-2 APP, message and hard-decision memories
     - SECDED
     - corrected, event logged
     - the decode ends with ``ecc_fail`` as the tier-2 chapter gives it, and the ladder goes on
   * - tier-2 edge FIFO and replay queue
     - SECDED
     - corrected, event logged
     - the decode ends with ``ecc_fail`` as the tier-2 chapter gives it, the ladder goes on, event
       logged
   * - sequencer context, state and hold tables
     - SECDED
     - corrected, event logged
     - the job is stopped as by a drop, gives back every slot it holds and completes
       ``ECC_ERROR``
   * - sequencer pending reads (RAM in the large build)
     - SECDED
     - corrected, event logged
     - the entry is discarded and logged, its slot is rebuilt from the queue, and that job
       completes ``ECC_ERROR`` without its read
   * - other FIFOs held in RAM
     - SECDED
     - corrected
     - passed on as read, because their owners use ``cel_fifo``, which gives no flags

A job that completes ``ECC_ERROR`` does so exactly once, because its completion goes through the
slot's done bit like any other. Parity is used only in the tier-1 edge and frame memories, because
their check must stay off the read-data path of the decode pipeline and a detected error there
only costs an attempt.

FIFO
^^^^

``cel_fifo`` is first-word fall-through: ``o_data`` is valid with ``o_valid`` in the cycle after the
push. Up to ``FLOP_MAX_BITS`` bits of storage it is built from flops. Above that it stores the
words in a ``cel_sram_secded_1r1w`` and keeps two output registers ahead of the RAM, so it still
moves one word per cycle. ``o_ready`` is high while fewer than ``DEPTH`` words are held and depends
only on state, never on ``i_ready``. ``o_count`` counts every word held.

``cel_fifo_ecc`` is the same FIFO with the flags of each word read from the RAM, which are kept
with it in the output registers. ``o_corrected`` and ``o_uncorrectable`` describe the head word
while ``o_valid`` is high, and ``o_data`` then carries the corrected word. A word that never went
through the RAM has both flags low, and so does every word of a FIFO held in flops. An owner that
acts on the flags pops the word once and counts the event then. ``cel_fifo`` is a
``cel_fifo_ecc`` whose flags are not used, so its words are still corrected.

Circulant shift
^^^^^^^^^^^^^^^

``cel_circ_shift`` rotates ``LANES`` lanes of ``LANE_W`` bits, lane r in bits
[r·``LANE_W`` +: ``LANE_W``]. The forward shift gives lane r = x[(r + s) mod ``LANES``], which is
P^s x of the codec chapter, and ``INVERSE`` = 1 gives x[(r − s) mod ``LANES``]. ``LANES`` is a
power of two. The log2(``LANES``) mux levels are split evenly by ``STAGES`` registers, the last one
at the output, so the latency is exactly ``STAGES`` cycles and ``o_valid`` follows ``i_valid``.

Column accumulator
^^^^^^^^^^^^^^^^^^

``cel_qc_accum`` takes one block column u_j per cycle with its column word (up to ``WEIGHT``
entries, each with valid, row and shift) and accumulates o_rows[i] ^= P^s u_j for every valid
entry (i, s). Shifts are taken modulo Z. A column reaches the rows ``SHIFT_STAGES`` + 1 cycles after
``i_valid``. ``o_busy`` is high while a column is in the shifters, so the rows are final in the first
cycle after the last ``i_valid`` in which ``o_busy`` is low. ``i_clear`` zeroes every row at the end
of its cycle, and a column that reaches the rows in that cycle is accumulated onto zero.

Code column memory
^^^^^^^^^^^^^^^^^^

``cel_code_colmem`` is the column-packed code copy of a broadcast reader. It keeps one
``cel_col_word_t`` per code and block column (8 × 160 words in a ``cel_sram_1r1w``), with the
entries of a column in broadcast order, which is ascending row, and unused slots all zero. A read
returns the word of ``i_rd_code``, ``i_rd_col`` after ``RD_LATENCY`` cycles, and reads may go on in
every cycle of a broadcast. An ENTRY is written when the broadcast moves to the next column, and a
COMMIT or CANCEL writes the last column. ``o_bcast_ack`` pulses in the cycle after COMMIT, when
every column is stored. ``o_dims`` of the code takes the HEADER values at COMMIT. A CANCEL gives no
acknowledge and leaves ``o_dims`` alone. The entries of a cancelled code are left partly written,
which is harmless because the code stays disabled. Entries with a column at or above ``NB_MAX``
and the sixth and later entries of a column are ignored, so a broadcast never writes outside its
own code.

The words are stored in a ``cel_sram_secded_1r1w`` of 65 data bits (two check groups), and
``RD_LATENCY`` = 2 uses its output register. ``o_rd_corrected``, ``o_rd_error`` and
``o_rd_failed`` come with ``o_rd_word``. ``o_rd_corrected`` reports a corrected word. ``o_rd_error``
is high when the word read is uncorrectable or its code is marked bad, and the word must then not
be used. The first uncorrectable word of a code sets its bit of ``o_bad`` in the next cycle, and
only a ``BC_COMMIT`` of that code clears it. A job that used the copy therefore fails, and so does
every later job on the code, even if the failing word is never read again, until the code is
broadcast anew. ``o_rd_failed`` is high only for an uncorrectable word of a code that is not yet
bad, so a reader reports each marking once, however often the damaged code is read afterwards.
``cel_code_colmem`` is the same copy without the four error outputs, for a reader without an error
input. It still corrects single errors, but its uncorrectable words are not flagged.

LFSR and scrambler
^^^^^^^^^^^^^^^^^^

``cel_lfsr`` is a Fibonacci LFSR. A step outputs s[``WIDTH`` − 1] and shifts in the XOR of the
state bits marked in ``TAPS``. ``o_bits`` holds the next ``STEP`` outputs of the present state
(``o_bits[0]`` first), and ``i_advance`` moves the state ``STEP`` steps. ``i_load`` takes
``i_seed`` and wins over ``i_advance``. The reset state is 1.

``cel_scrambler`` loads the seed of the codec chapter from ``i_die`` and ``i_page`` on ``i_load``.
``o_data`` is ``i_data`` XORed with the next ``STEP`` outputs, in the same cycle, and ``i_valid``
advances the sequence, so the load must come one cycle before the first beat of a frame.

CRC-32C
^^^^^^^

``cel_crc32c`` computes the CRC-32C of the codec chapter over beats of ``W`` bits and serves both
the encoder and the output checker. Byte b of a beat is ``i_data[8b+7:8b]``, and a beat taken
with ``i_valid`` carries its first ``i_bytes`` bytes (0 to ``W``/8). Every beat of a message that
carries data must be whole except the last, which may be short. A beat with ``i_bytes`` = 0 leaves
the CRC unchanged. ``i_init`` restarts the CRC, and when it comes with ``i_valid`` the beat is the
first of the new message.

``o_crc`` is the final value with the final XOR. When the last data beat of a message (or its
``i_init``, for a message without data) is taken in cycle t, ``o_crc`` holds the result from cycle
t + 2 until cycle u + 1, where u is the cycle of the next ``i_init`` or data beat. The running sum
takes a short beat padded with zero bytes, and the padding is taken out of the registered sum in
the next stage, so the fix-up matrices stay off the beat-to-beat loop.

SECDED
^^^^^^

The (72, 64) Hsiao code takes as data columns the 56 weight-3 patterns of 8 bits in counting order,
then the first 8 weight-5 patterns, kept in ``cel_hsiao_pkg`` for both the encoder and the decoder.
``o_check[c]`` is the parity of the data bits whose column has
bit c set. The decoder corrects any single error in the 72 bits (``o_single``, data corrected or
check bit in error) and flags every even error and any odd syndrome that matches no column as
``o_double``, with the data passed as received. With ``OUT_REG`` = 1 the outputs are registered.

Tier-1 engine microarchitecture
-------------------------------

``cel_t1_engine`` implements the tier-1 chapter. Eight slots are issued per cycle into a pipeline
of fixed depth with no stall, so that a column committed in stage 7 is seen by the row read of a
word issued eight cycles after it, which is the D = 8 of that chapter. The check
totals T and the syndrome S are flops. Edge states and messages, channel bits and decisions are
RAMs behind ``cel_sram_parity_1r1w``. Frame setup, the corrected-bit count, the load and the unload run
beside the decode, so a frame that is loaded in time starts pass 0 six cycles after the previous
frame ends (G = 6).

.. list-table:: Pipeline of one issued word
   :header-rows: 1

   * - stage
     - work
   * - fetch
     - packed code word read, live slots and frame column of each slot
   * - 0
     - row read of T, each slot from its six rows, generators leap
   * - 1
     - shift of T into variable order (``cel_circ_shift``, inverse), edge RAM read
   * - 2
     - message count, row and orientation of the transfer function, relaxation
   * - 3
     - offset, clamp and sign of the new edge state, priors and old decisions read
   * - 4
     - edge states registered for the variable-node stage
   * - 5
     - Λ and η over the slots of the word that hold the same column, decisions, threshold
       compares, edge write
   * - 6
     - shift of the deltas into check order (``cel_circ_shift``, forward)
   * - 7
     - commit to T and S, each row from its three slots
   * - 8
     - decision write, one column per bank

The stop check reads S in the cycle after a commit. A stop, by convergence, by the pass limit or
by request, clears every valid bit of the pipeline in that cycle, so no later commit or decision
write takes place.

The code copy packs every code as the tier-1 chapter states while the code is broadcast. One
column is gathered while the one before is placed. The column's rows are sorted into placing
order when the column is handed from the gather register to the placing register, in the cycle of
the next column's first entry or of the commit. The placing step tries both preference orders on
the three open cycles and on an empty one in parallel, and writes the changed word to the code RAM
and the column's reach to the reach table, one column every two cycles at most, which the weight
of two or more of every column allows. The broadcast is
acknowledged four cycles after the commit, once the last column is written. The issue stage reads
one packed word per cycle: the information words up to the reach of the last payload column, then
the parity words. Slots that are empty or hold a shortened column are issued idle.

The threshold magnitudes, the transfer-function parameters and the prior magnitudes are constant
tables (``cel_t1_thr_rom``, ``cel_t1_xfer_rom``, ``cel_t1_prior_rom``) written from the model by
``dv/model/t1_gen_tables.py``, whose ``--check`` option fails when a committed table is stale.

Channel bits and decisions are stored by frame column, numbered in load order, and banked by
frame column modulo 8. The packing puts no two columns of one bank (column modulo 8) in a word and
never mixes information and parity columns in a word, so the columns of a word fall in different
banks for every payload length. The channel
bits and the decisions of a column share one word, which keeps every bank above the flip-flop
limit of the RAM wrapper in both builds. The wrapper has no write mask, so the load writes the
channel bits with zero decisions, and a decision write in stage 8 carries the column's channel
bits, read in stage 3, along with it.

.. list-table:: Memories (Z = 256)
   :header-rows: 1

   * - memory
     - organization
     - use
   * - code copy
     - 1,280 words of 168 bits (160 per code), SECDED
     - packed words, written by the broadcast, read once per issued word
   * - reach table
     - 1,280 words of 8 bits, SECDED
     - reach of each information column of each code, read once per frame setup
   * - edge state
     - 2 × 8 banks of 88 words of Z·10 bits
     - s_e and X_e in variable order, by packed word, read in stage 1 and written in stage 5; words
       from 88 on sit in the second set of banks
   * - channel bits and decisions
     - 2 buffers, 8 banks of 20 words of 2·Z bits
     - written by the load and in stage 8, read in stage 3, by the count and by the unload

.. list-table:: cel_t1_engine ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_k``, ``i_beta``, ``i_alpha``, ``i_iter_cap``, ``i_seed``
     - in
     - 3, 2, 3, 8, 32
     - ``T1_CTRL`` fields, ``T1_ITER_CAP``, ``T1_SEED``
   * - ``i_bcast_valid``, ``i_bcast``, ``o_bcast_ack``
     - in, in, out
     - 1, ``cel_bcast_t``, 1
     - code broadcast; the acknowledgement follows ``BC_COMMIT`` by four cycles
   * - ``i_load_valid``, ``o_load_ready``
     - in, out
     - 1, 1
     - one block column of a hard read per beat
   * - ``i_load_job``, ``i_load_col``, ``i_load_data``, ``i_load_last``
     - in
     - ``cel_t1_job_t``, 8, Z, 1
     - frame context, held over the frame; block column; its bits, lane l in bit l; last column
   * - ``i_stop``, ``i_stop_slot``
     - in
     - 1, ``SLOT_W``
     - one-cycle stop request for the frame of this job slot
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - out, in, out
     - 1, 1, ``cel_t1_result_t``
     - one result per loaded frame
   * - ``o_unload_valid``, ``i_unload_ready``
     - out, in
     - 1, 1
     - one block column of decisions per beat
   * - ``o_unload_col``, ``o_unload_data``, ``o_unload_last``, ``o_unload_slot``
     - out
     - 8, Z, 1, ``SLOT_W``
     - block column, its decisions, last column, job slot of the frame
   * - ``o_busy``
     - out
     - 1
     - a frame is held anywhere in the engine
   * - ``o_ecc_error``
     - out
     - 1
     - registered pulse, a parity error in a word of the edge or frame memory or an uncorrectable
       word of the code copy or reach table
   * - ``o_edge_error``, ``o_frame_error``
     - out
     - 1, 1
     - registered pulses, a parity error in a word of the edge memory, of the channel and
       decision memory
   * - ``o_copy_corrected``, ``o_copy_failed``
     - out
     - 1, 1
     - registered pulses, a corrected word of the code copy or reach table, or the word that
       makes a code bad; reads of a bad code give neither
   * - ``o_copy_slot``, ``o_copy_frame``, ``o_copy_rung``
     - out
     - ``SLOT_W``, 1, 8
     - job slot, frame and rung (``attempt``) of the frame whose setup or decode made the read,
       with the pulses
   * - ``o_copy_bad``
     - out
     - ``NUM_CODES``
     - bit c is high while the engine's copy of code c is bad

The following rules hold at the ports.

- The edge memory and the channel and decision memory are ``cel_sram_parity_1r1w`` RAMs. A
  parity error on a word read by the decode or the corrected-bit count clears ``converged`` in
  that frame's result, which is then reported as decoded without convergence. Pass 0 reads no
  edge word, and scan words past the frame's last column are not checked, because this frame has
  not written them. An error on a word read by the unload only pulses ``o_ecc_error``.

- The code copy and the reach table are ``cel_sram_secded_1r1w`` RAMs, so a single error is
  corrected and the decode goes on unchanged. An uncorrectable word marks the engine's copy of
  its code bad, from the cycle after the read until the next ``BC_COMMIT`` of that code. The
  frame whose decode read the word, and every frame of the code that starts decoding while the
  copy is bad, reports ``converged`` = 0. A frame whose setup read an uncorrectable reach entry
  fails in the same way. The fields of an uncorrectable word cannot be trusted, so the word is
  issued with all eight slots idle, and an uncorrectable reach entry is replaced by the code's
  number of information words, which keeps the pass length of the failed decode within the code.

- A frame is loaded in the order payload columns 0 to K_p − 1, then parity columns kb to nb − 1,
  and its code must have been acknowledged before its first beat. Lanes of column K_p − 1 past the
  payload are cleared on load. ``o_load_ready`` is high while a buffer is free or being loaded.
  The second buffer becomes free when the previous frame in it has been unloaded, so the next
  frame loads while the current one decodes.
- The registers are sampled when pass 0 starts. The setup of the next frame (column lookup and the
  32 generator seeds, about 40 cycles) runs during the current decode with the values present
  then. If a register has changed by the time the frame starts, the setup is repeated first.
- Results come in load order. After the decode, the corrected bits are counted by a scan of both
  memories at eight columns a cycle, about 25 cycles, while the next frame decodes.
- The decisions of a frame are unloaded after its result has been accepted, in load order, one
  column per cycle under ``i_unload_ready``. The buffer is then free for the frame after next,
  whose load may wait for it.
- A stop request applies to a frame of that slot that is being loaded, is waiting, or is decoding.
  A waiting or loading frame is loaded to its end and then ends in its first cycle. A decoding
  frame ends one cycle after the request. Its result has ``stopped`` set, ``converged`` clear and
  zero counts, and its unloaded decisions are not defined. A request that meets convergence in the
  same cycle gives a converged result.
- The broadcast writes only the entries and the dimensions of the code it names, so frames on
  other codes decode on. ``BC_CANCEL`` leaves that code's dimensions as they were and its entries
  undefined.

Frame buffer
------------

``cel_frame_buf`` holds the planes that the channel ports return until the precheck, the engines,
the output checker and tier 2 have read them. It has ``HARD_SLOTS`` hard-read slots of one plane
and ``RECOVERY_SLOTS`` recovery slots of three planes. A plane holds ``FB_PLANE_WORDS`` = 147 column
words of Z bits, which is enough for the longest payload (131 columns) and 16 parity blocks. Every
64 data bits are stored with 8 check bits of a (72,64) Hsiao code. The check bits are computed at
the write port, and every read corrects a single error and flags a double error.

The planes are numbered q = h for hard-read slot h and q = ``HARD_SLOTS`` + 3r + p for plane p of
recovery slot r (``FB_PLANES`` = 40 in the large build, 10 in the small one). Word k of a plane is
the k-th column word received for it, so payload columns 0 to pc − 1 take words 0 to pc − 1 and
parity block t takes word pc + t, with pc = ⌈P/Z⌉. The ``col`` field of an incoming word is not
used for placement. Words past the 147th are taken and dropped.

The storage is ``FB_BANKS`` = 8 single-port banks (``cel_sram_1rw``). Word k of plane q is at
position n = k + (q mod 8), in bank n mod 8 at row 20q + ⌊n/8⌋. The offset by q places word k of
neighbouring planes in different banks, so the three planes of a recovery slot are read in the
same cycle.

.. list-table:: Frame buffer banks
   :header-rows: 1

   * - build
     - banks
     - rows per bank
     - bits per row
     - bits per bank
   * - large
     - 8
     - 800
     - 288
     - 230,400
   * - small
     - 8
     - 200
     - 144
     - 28,800

.. list-table:: Frame buffer modules
   :header-rows: 1

   * - module
     - role
   * - ``cel_frame_buf``
     - top: channel write ports, slot map, reports, read lanes, banks
   * - ``cel_fb_wr_port``
     - one per channel: binding, word count, check bits, plane reports
   * - ``cel_fb_slots``
     - free map of the hard-read slots, slots held per channel, one binding per cycle, binding
       report
   * - ``cel_fb_rd_lane``
     - one plane stream: address sequence, credits, five-word output queue
   * - ``cel_fb_soft``
     - soft combiner over three lanes
   * - ``cel_fb_bank``
     - one bank: round-robin arbiter, RAM with a registered request, registered correction
   * - ``cel_fb_addr``
     - word address of word k of plane q
   * - ``cel_fb_rr_arb``
     - round-robin arbiter

.. list-table:: cel_frame_buf ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_hard_share``
     - in
     - ``FB_HARD_COUNT_W``
     - ``HARD_SHARE``, the hard-read slots one channel may hold
   * - ``i_wr_valid``, ``o_wr_ready``, ``i_wr``, ``i_wr_target``
     - in, out, in, in
     - ``cel_plane_word_t``, ``cel_fb_target_t``, per channel
     - column words from each channel port
   * - ``i_done_valid``, ``o_done_ready``, ``i_done``, ``i_done_target``
     - in, out, in, in
     - ``cel_plane_done_t``, ``cel_fb_target_t``, per channel
     - plane reports from each channel port
   * - ``o_bind_valid``, ``i_bind_ready``, ``o_bind``
     - out, in, out
     - ``cel_fb_bind_t``
     - a hard-read slot has been bound to a job slot
   * - ``o_plane_valid``, ``i_plane_ready``, ``o_plane``
     - out, in, out
     - ``cel_fb_done_t``
     - a plane is complete: job slot, plane, status, buffer slot and whether it holds the plane
   * - ``i_free_valid``, ``o_free_ready``, ``i_free_slot``
     - in, out, in
     - ``FB_HARD_SLOT_W``
     - frees a hard-read slot without reading it
   * - ``i_pc_req_valid``, ``o_pc_req_ready``, ``i_pc_req``
     - in, out, in
     - ``cel_fb_rd_req_t``
     - precheck stream request
   * - ``o_pc_valid``, ``i_pc_ready``, ``o_pc``
     - out, in, out
     - ``cel_fb_word_t``
     - precheck stream words
   * - ``i_t1_req_valid``, ``o_t1_req_ready``, ``i_t1_req``
     - in, out, in
     - ``cel_fb_rd_req_t``, per engine
     - engine load requests
   * - ``o_t1_valid``, ``i_t1_ready``, ``o_t1``
     - out, in, out
     - ``cel_fb_word_t``, per engine
     - engine load words
   * - ``i_check_req_valid``, ``o_check_req_ready``, ``i_check_req``
     - in, out, in
     - ``cel_fb_rd_req_t``
     - output checker stream request (bypass)
   * - ``o_check_valid``, ``i_check_ready``, ``o_check``
     - out, in, out
     - ``cel_fb_word_t``
     - output checker stream words
   * - ``i_soft_req_valid``, ``o_soft_req_ready``, ``i_soft_req``
     - in, out, in
     - ``cel_fb_soft_req_t``
     - soft stream request, for tier 2 and the soft-data dump
   * - ``i_llr_table``
     - in
     - 32 [``NUM_CHANNELS``][8]
     - LLR tables of the register file, indexed by channel and die
   * - ``o_soft_valid``, ``i_soft_ready``, ``o_soft``
     - out, in, out
     - ``cel_fb_llr_word_t``
     - soft stream columns of Z 4-bit LLRs
   * - ``o_ecc_corrected``, ``o_ecc_uncorrectable``, ``o_ecc_buffer``
     - out
     - ``FB_STREAMS``, ``FB_STREAMS``, ``cel_fb_slot_t`` [``FB_STREAMS``]
     - pulses per read stream, indexed by ``FB_STREAM_PC``, ``FB_STREAM_CHECK``,
       ``FB_STREAM_SOFT`` and ``FB_STREAM_T1`` + engine, with the slot of the word read

The reset frees every hard-read slot and forgets every stream. The banks are not reset, so a
word that has never been written reads as random data with random ECC events.

Writes and binding
^^^^^^^^^^^^^^^^^^

The channel port carries the ``cel_fb_target_t`` of each read request to every word and report of
that request. A target with ``recovery`` set names the recovery slot that the sequencer reserved,
and the words of its plane p go to plane p of that slot. A target with ``recovery`` clear is a
rung-0 read, and its plane (index 0) is bound to a hard-read slot when its first word arrives.
``o_wr_ready`` of that channel stays low until a slot is bound. Bindings are made one per cycle,
channels in turn, to the lowest free slot, and only while the binding report register is empty or
being read. A slot freed in cycle t can be bound in cycle t + 1.

``cel_fb_slots`` keeps the channel of every bound slot and a count of the slots bound per
channel. A channel whose count is not below ``i_hard_share`` takes no part in the turn, so its
plane waits even while other slots are free. The count rises with the binding and falls in the
cycle in which a slot of the channel is freed, so that slot counts against the share until then.
Lowering the share while a channel holds more slots frees none of them, and the channel binds again
once its count has fallen below the new share.

A word is taken in the cycle in which its bank grants the write, so ``o_wr_ready`` is the grant.
After the word with ``last``, the port takes no word of that channel until the plane's report
arrives, and it takes no word in a cycle in which a report is presented. The report ends the
plane, whether or not a word with ``last`` came. It enters a two-entry queue per channel, and the
queues feed ``o_plane`` in turn through a held output register. A hard-read plane whose status is
not ``PLANE_OK`` gives its slot back when its report is taken, and its ``o_plane`` has ``held``
clear. A hard-read plane that ends without a word was never bound and is reported with ``held``
clear. A recovery plane is reported with ``held`` set when its status is ``PLANE_OK``.

The channel port must present every word of a plane before its report and must present a report
for every plane of which it has presented a word, also after a channel reset. The frame buffer
has no channel-reset input of its own, because words of a cut plane can still arrive after the
reset and belong to the plane that the report will end.

Read streams
^^^^^^^^^^^^

A plane stream (precheck, checker, each engine) is requested with a ``cel_fb_rd_req_t``: buffer
slot, plane, ``payload_bits``, ``kb`` and mb. The lane reads words 0 to pc + mb − 1 in order and
labels them with their block column, 0 to pc − 1 and then ``kb`` to ``kb`` + mb − 1, with ``last``
on the final word. A lane holds one stream being read and one request waiting, so the next stream
starts in the cycle after the last word of the previous one is read. A bank returns the corrected
word from registers three cycles after it grants the read, and the first word is offered five
cycles after the request is taken when its bank is free. Words wait in a five-entry queue, and a
lane reads only while the queue and the three reads in flight leave room for the word, so a
consumer can stall at any time. With a consumer that is always ready, a lane reads one word per
cycle.

A request with ``free_at_end`` set on a hard-read slot frees the slot when its last word has been
read from the bank. The slot can then be bound again, while that word still waits in the queue.
``free_at_end`` has no effect on a recovery slot, which the sequencer owns. The sequencer frees a
hard-read slot that will not be read (erased page, a skip beyond ``LADDER[19:16]``, an abort) on
``i_free``. A slot must be freed exactly once after each binding, by a failed report, a stream
with ``free_at_end`` or ``i_free``, and assertions check that no free slot is freed again and no
two sources free one slot in the same cycle.

The soft stream is requested with a ``cel_fb_soft_req_t``. It reads planes 0 to ``planes`` − 1 of
a recovery slot (``planes`` = 1 to 3), or plane 0 of a hard-read slot (``planes`` = 1, the tier-2
skip), on three lanes in step. ``i_llr_table[channel][die]`` is taken with the request. The LLR of
a lane is bits [4i+3:4i] of that table, where i holds the read bit of plane 0 in bit 0, of plane
1 in bit 1 and of plane 2 in bit 2, and a plane that was not read counts as 0. With one plane
only entries 0 and 1 are used, and with two planes entries 0 to 3. The entry is passed on
unchanged, −8 included, which tier 2 takes as −7. The columns leave through a registered output.
The next soft request is taken once the last column of the previous one has left the combiner.
The one stream serves three readers, and the sequencer forwards each stream to the one it
requested it for: tier 2 on a soft rung (1 + soft count planes of the recovery slot), tier 2 on a
skip verdict (one plane of the hard-read or recovery slot that holds the read), and the soft-data
dump of an uncorrectable frame, which goes to the checker's ``i_dump``.

A word whose bank read found a double error has ``ecc_fail`` set, and the consumer must fail the
attempt. A soft column has ``ecc_fail`` set when the word of any plane it folds has, so a double
error in a soft plane fails the rung as one in the hard plane does. ``o_ecc_corrected`` and ``o_ecc_uncorrectable`` pulse once for each word read with at
least one corrected, or one uncorrectable, 64-bit group, and ``o_ecc_buffer`` names the
hard-read or recovery slot of that word. The three outputs are registered, so the pulses come in
the cycle after the word enters the lane queue. A slot freed by that word can already be bound again, but
the error log changes the frame of a slot only with a plane report of the slot, which reaches it
several cycles after the slot is bound again, so the event names the frame that was read. The soft
stream pulses once per cycle for its three lanes together, naming the slot of the lowest lane with
an event. Corrected data is not written back.

Bank arbitration
^^^^^^^^^^^^^^^^

The requesters of every bank are the channel writers, then the precheck, checker, three soft and
``NUM_T1`` engine lanes: R = 13 in the large build and 8 in the small one. Each requester presents
at most one access per cycle, to one bank, and keeps presenting it until it is granted. Each bank
grants one access per cycle by round robin, starting after the requester granted last. A
requester that presents an access therefore sees at most R − 1 grants go to others before its
own, and waits at most R − 1 cycles (12 in the large build, 7 in the small one). A plane of n
words is thus written or read within n·R cycles even when every requester meets it on every bank,
as long as its consumer takes the words. Streams on different planes fall into different banks
after their first conflict, so the waits seen in the unit test stay well below the bound. A
channel waits for a hard-read slot only while every slot is bound or it holds its share, and slots
are freed by units that never wait on a channel.

.. list-table:: Requests that meet in the frame buffer
   :header-rows: 1

   * - case
     - outcome
   * - two requesters on one bank in one cycle
     - round robin; the words of each requester stay in order
   * - a plane report and a binding of the slot that the report frees
     - the binding can be reported first, because the slot is freed when the report is taken and
       reports wait in their queues
   * - a free and a binding in one cycle
     - the freed slot can be bound from the next cycle
   * - a read of a plane and a write to its slot
     - not ordered; the sequencer reads a plane only after its report, and a slot is rebound only
       after its last read

Tests
^^^^^

.. list-table:: Frame buffer unit tests
   :header-rows: 1

   * - target
     - checks
     - last result
   * - ``unit-fb-large``, ``unit-fb-small``
     - four writers (two in the small build) and every read stream at once with random stalls
       and random initial state; data read back against the data written; binding with every
       slot bound (ready held low 214 and 209 cycles, then resumed); a share of
       ``HARD_SLOTS`` / 2 − 1, where the first channel holds exactly its share and waits with
       slots free while the last channel binds its own share, then random traffic under a random
       share, with no binding of a channel that already holds its share; a plane cut by a channel
       reset; single errors in data and check bits corrected and counted per stream, double
       errors flagged, against faults placed in the RAM model by the bank mapping above, on
       every plane of a recovery slot; soft columns against a model of the table lookup, also
       as hard LLRs of hard-read slots; one recovery slot written as three planes whose lanes
       cycle through every table index, so the soft planes disagree with the hard one, read
       back plane by plane and as one, two and three soft planes through a table of distinct
       entries with +7, −7 and −8, every entry of the planes read used and none beyond; on that
       slot a single error in plane 1 and a double error in plane 2, which only the soft lanes
       fold; no bank wait above R − 1; precheck streams back to back at one word per cycle, the
       first word five cycles after its request; a block reset in mid-traffic with a write in the
       first cycle after it
     - pass; worst bank wait 6 of 12 cycles (large), 5 of 7 (small)
   * - ``unit-fb-arb``
     - round-robin arbiter against a model, at 13, 8 and 4 requesters, random and saturated
     - pass; worst wait R − 1 grants, reached under saturation

Precheck
--------

``cel_precheck`` reads a hard plane from the frame buffer at one column per cycle and judges it.
It keeps its own copy of every code in a ``cel_code_colmem_ecc`` (read latency 2). Each word
is masked and its code column is read in the same cycle. The word waits two cycles, so that the
check of the code word has a stage of its own, and is then fed with the column to a
``cel_qc_accum`` (two shift stages), which forms the syndrome rows, and to a
two-stage popcount, which adds to the ones count. When a frame's last column has been folded in,
its rows are copied to a 16-row shift register and the accumulator is cleared in the same cycle,
so the next frame follows without a gap. The copied rows are counted one block row per cycle
while the next frame streams.

Only transmitted bits count. Lanes of column pc − 1 at and past P mod Z (when that is not zero),
and every payload column from pc up to ``kb`` − 1, are cleared before the ones count and the
syndrome, whatever the frame buffer holds there.

.. list-table:: Verdicts, in order of precedence
   :header-rows: 1

   * - verdict
     - condition
   * - ``PC_ERASED``
     - ``ERASED_THRESHOLD`` ≠ 0 and ones count ≥ ``ERASED_THRESHOLD``
   * - ``PC_BYPASS``
     - syndrome weight 0
   * - ``PC_SKIP``
     - ``SKIP_THRESHOLD`` ≠ 0 and syndrome weight ≥ ``SKIP_THRESHOLD``
   * - ``PC_DECODE``
     - otherwise

.. list-table:: cel_precheck ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_bcast_valid``, ``i_bcast``, ``o_bcast_ack``
     - in, in, out
     - 1, ``cel_bcast_t``, 1
     - code broadcast; the acknowledgement follows ``BC_COMMIT`` by one cycle
   * - ``i_erased_threshold``, ``i_skip_threshold``
     - in
     - 16, 16
     - ``ERASED_THRESHOLD`` and ``SKIP_THRESHOLD``
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - in, out, in
     - ``cel_pc_job_t``
     - job slot, code, buffer slot, plane and ``payload_bits``
   * - ``o_fb_req_valid``, ``i_fb_req_ready``, ``o_fb_req``
     - out, in, out
     - ``cel_fb_rd_req_t``
     - to the frame buffer precheck stream, ``free_at_end`` clear
   * - ``i_fb_valid``, ``o_fb_ready``, ``i_fb``
     - in, out, in
     - ``cel_fb_word_t``
     - from the frame buffer precheck stream
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - out, in, out
     - ``cel_pc_result_t``
     - job slot, buffer slot, verdict, ``ecc_fail``, ones count and syndrome weight
   * - ``o_copy_corrected``, ``o_copy_failed``, ``o_copy_buffer``, ``o_copy_bad``
     - out
     - 1, 1, ``cel_fb_slot_t``, ``NUM_CODES``
     - registered pulses, a corrected word of the code copy or the word that makes a code bad
       (``o_rd_failed``), the frame-buffer slot of the frame whose column was read; the copy's
       ``o_bad``

The following rules hold at the ports.

- A job is taken together with its frame buffer request, in the cycle in which
  ``i_fb_req_ready`` is high, so ``o_job_ready`` follows ``i_fb_req_ready``. Its ``kb`` and mb
  come from the precheck's copy of the code, whose broadcast must have been acknowledged. The
  thresholds are sampled when the job is taken.
- Up to four jobs are held from acceptance to their result. Results come in job order, and a
  result is offered 25 cycles after the last word of its frame is taken.
- ``o_fb_ready`` is high except for the last word of a frame while the previous frame is still
  being counted, which a frame of 25 words or more never meets. Every frame of the codec chapter has
  at least 137 words, so the precheck takes one word per cycle across back-to-back frames on any
  mix of codes.
- A word with ``ecc_fail`` sets ``ecc_fail`` in the frame's result. A code word read with
  ``o_rd_error`` does the same, so a frame on a bad code always ends with ``ecc_fail``. The
  verdict is still formed, and the sequencer must treat the attempt as failed.
- The ones count covers payload and parity bits as transmitted, at most 37,408. The syndrome
  weight counts unsatisfied checks, at most mb·Z.

Tests
^^^^^

.. list-table:: Precheck unit tests
   :header-rows: 1

   * - target
     - checks
     - last result
   * - ``unit-pc-large``, ``unit-pc-small``
     - 50 frames over the five test codes with 0, 1 and many errors and garbage in shortened
       lanes, ones count and syndrome weight against the codec model, every verdict and both
       thresholds at and one above their value, once with random stalls and once back to back
       on alternating codes; a reset in mid-traffic with a broadcast beat in the first cycle
       after it; one flipped bit in every column of every code copy (every result exact, every
       word counted as corrected); two flipped bits in a parity column of one code (every frame
       of that code ends with ``ecc_fail``, also after the bench repairs the word, and the other
       codes stay exact), then a new broadcast that clears the mark
     - pass; back to back 7,052 words in 7,052 cycles (large), 7,061 in 7,061 (small); 20
       frames failed on the bad code in both builds

Output checker
--------------

``cel_out_check`` takes the decoded codeword of one frame at one block column per cycle, checks it
again on its own, descrambles it and writes its data and metadata through AXI write client 1
while the frame streams in. A word taken at the port is registered once and then feeds two paths
in parallel. On the syndrome path, the lanes of the last payload column past the CRC are cleared,
because they are shortened and taken as zero whatever the source holds there. The column's
entries come from the checker's own ``cel_code_colmem_ecc`` (read latency 2), read in the cycle
the word is taken, and a ``cel_qc_accum`` (two shift stages) folds the column into the syndrome rows.
The rows are tested for zero in the cycle after the frame's last fold, which is the cycle in
which the next frame's first column is folded into the cleared accumulator, so frames follow each
other without a gap. On the payload path, ``cel_scrambler`` is seeded from die and page when the
first word is taken and descrambles the payload columns, a running CRC-32C is kept over the data
and metadata bytes, and the stored CRC is read from the last payload column. Only the last CRC
column of a frame can be short. The running sum takes it padded with zero bytes, and the padding
is taken back out in the next stage, so the fix-up matrices stay off the column-to-column loop.
Data columns become write beats as they are. Metadata is moved up to its byte position in the bus word, so that a
metadata beat takes its low bytes from the previous column. Beats wait in an eight-word FIFO for
the AXI client. The types of the ports are in ``rtl/oc/cel_oc_pkg.sv``.

A frame arrives as pc = ``FRAME_DATA_BYTES``/(Z/8) + ⌊M_f/(Z/8)⌋ + 1 payload columns in column
order, followed by the mb parity columns ``kb`` to nb − 1, pc + mb words in all. The frame ends
after that count, taken from the checker's copy of the code. The ``last`` flag of each word is
compared with the count, and a word whose flag disagrees fails the frame as a syndrome failure,
because the words checked are then not known to be one codeword.

The write requests of a frame are issued in this order, with f the frame index
(``cel_page_t.frame``, always 0 in the large build) and B = Z/8 the bus word in bytes:

.. list-table:: Write requests of one frame
   :header-rows: 1

   * - request
     - address
     - beats
     - strobes
   * - data r, r = 0 to 7
     - ``data_addr`` + f·``FRAME_DATA_BYTES`` + 16·B·r
     - 16
     - all bytes
   * - metadata, only when M_f > 0
     - A rounded down to a multiple of B, with A = ``meta_addr`` + f·M_f
     - ⌈((A mod B) + M_f)/B⌉
     - bytes A to A + M_f − 1 only

The beats of each request follow its request in order, with ``o_wr_dlast`` on its last beat. The
CRC bytes and the shortened lanes are never written. In the small build the metadata beat of
frame 1 can share a bus word with that of frame 0, and the strobes keep the two apart.

A frame whose first word comes with ``i_dump_job.dump`` set is a soft-data dump. Its words are
the frame buffer's soft columns on ``i_dump``, with their own ``last`` and ``ecc_fail``, and
``i_word`` is ignored. Words are counted and ``last`` is checked as for a decoded frame, and there
is no syndrome or CRC check. The columns are written in the layout of the interface chapter, so
the LLRs of the shortened lanes of column pc − 1 are left out, and in the large build the parity
columns move down by half a bus word. ``cel_oc_dump`` takes a column when it can send it and
sends it as up to four beats, one per cycle, with a held half beat carried to the next column. A
dump takes its first word only once every beat of the frames before it has left the beat FIFO,
and the frame after a dump waits until the packer is empty, so the beats of the two never meet.
A dump issues exactly one write request:

.. list-table:: Write request of a dump
   :header-rows: 1

   * - address
     - beats
     - strobes
   * - ``soft_addr`` + f·S, with S = n_tx/2 = 4·(``FRAME_DATA_BYTES`` + M_f + 4) + mb·Z/2
     - ⌈S/B⌉
     - all bytes, except the upper half of the last beat when S is an odd multiple of B/2, which
       is always the case in the large build

.. list-table:: cel_out_check ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_word_valid``, ``o_word_ready``, ``i_word``
     - in, out, in
     - 1, 1, ``cel_oc_word_t``
     - codeword column: ``data`` (Z bits), ``ecc_fail``, ``last``
   * - ``i_job``
     - in
     - ``cel_oc_job_t``
     - frame context, sampled with the first word of a frame only
   * - ``i_dump_job``
     - in
     - ``cel_oc_dump_job_t``
     - dump flag and ``soft_addr``, sampled with the first word of a frame only; zero when left
       unconnected, which makes every frame a decoded one
   * - ``i_dump``
     - in
     - ``cel_fb_llr_word_t``
     - soft column of a dump, taken on ``i_word_valid`` and ``o_word_ready``; zero when left
       unconnected
   * - ``i_drop``, ``i_drop_slot``
     - in
     - 1, ``SLOT_W``
     - one-cycle drop request for the frames of this job slot
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - out, in, out
     - 1, 1, ``cel_oc_result_t``
     - one result per frame
   * - ``i_bcast_valid``, ``i_bcast``, ``o_bcast_ack``
     - in, in, out
     - 1, ``cel_bcast_t``, 1
     - code broadcast; the acknowledgement follows ``BC_COMMIT`` by one cycle
   * - ``o_wr_req_valid``, ``i_wr_req_ready``, ``o_wr_req``
     - out, in, out
     - 1, 1, ``cel_axi_req_t``
     - write requests, AXI manager write client 1
   * - ``o_wr_dvalid``, ``i_wr_dready``, ``o_wr_data``, ``o_wr_strb``, ``o_wr_dlast``
     - out, in, out
     - 1, 1, ``AXI_DATA_W``, ``AXI_STRB_W``, 1
     - write beats of client 1
   * - ``i_wr_resp_valid``, ``o_wr_resp_ready``, ``i_wr_resp_err``, ``i_wr_resp_decerr``
     - in, out, in, in
     - 1, 1, 1, 1
     - one response per request; ``o_wr_resp_ready`` is high out of reset
   * - ``o_copy_corrected``, ``o_copy_failed``, ``o_copy_bad``
     - out
     - 1, 1, ``NUM_CODES``
     - registered pulses, a corrected word of a code that is not bad or the word that makes a
       code bad (``o_rd_failed``); the copy's ``o_bad``
   * - ``o_copy_slot``, ``o_copy_frame``, ``o_copy_rung``
     - out
     - ``SLOT_W``, 1, 8
     - job slot, frame and rung (``attempt``) of the frame in flight whose column read the word,
       with the pulses

.. list-table:: cel_oc_job_t
   :header-rows: 1

   * - field
     - width
     - description
   * - ``slot``
     - ``SLOT_W``
     - job slot, echoed in the result and matched by drops
   * - ``attempt``
     - 8
     - set by the sender, echoed in the result
   * - ``converged``
     - 1
     - the source reports a converged decode (or a zero syndrome on bypass)
   * - ``code``, ``die``, ``page``
     - 3, 3, 32
     - code, die and ``cel_page_t`` of the frame, with ``frame`` = f
   * - ``meta_len``
     - 7
     - descriptor ``meta_len``
   * - ``data_addr``, ``meta_addr``
     - 64, 64
     - descriptor addresses of the sector, 32-byte aligned

.. list-table:: cel_oc_dump_job_t
   :header-rows: 1

   * - field
     - width
     - description
   * - ``dump``
     - 1
     - the frame is a soft-data dump
   * - ``soft_addr``
     - 64
     - descriptor ``soft_addr`` of the sector, 32-byte aligned

.. list-table:: cel_oc_result_t
   :header-rows: 1

   * - field
     - meaning
   * - ``slot``, ``frame``, ``attempt``
     - the frame's context
   * - ``success``
     - zero syndrome, passing CRC, no ``ecc_fail``, every response OKAY, ``last`` flags as counted,
       not dropped
   * - ``syndrome_fail``
     - H·x̂ ≠ 0 with the shortened bits taken as zero, or a ``last`` flag that disagrees with the
       count
   * - ``crc_fail``
     - the CRC-32C of the descrambled data and metadata differs from the stored CRC
   * - ``miscorrection``
     - ``converged``, no ``ecc_fail``, and ``syndrome_fail`` or ``crc_fail``
   * - ``ecc_fail``
     - a word of the frame carried ``ecc_fail``, or a code word read for its syndrome had
       ``o_rd_error``
   * - ``bus_error``
     - a write response of the frame was an error
   * - ``bus_decerr``
     - the first error response of the frame was DECERR, else SLVERR
   * - ``dropped``
     - the frame was dropped; every other flag is then zero

A dump reports through the same result, and the sender tells it apart by its slot, frame and
``attempt``. Its ``success`` means that every response was OKAY, no column carried ``ecc_fail``
and the ``last`` flags were as counted. ``syndrome_fail`` then stands only for a ``last`` flag
that disagrees with the count, and ``crc_fail`` and ``miscorrection`` are zero.

The following rules hold at the ports.

- Every word of a frame is taken, whatever its checks find. Data written for a frame that fails
  is never reported as a success, and the sender rewrites the sector in full with the rung that
  succeeds.
- ``o_word_ready`` is low only while the beat FIFO, counting the beats still in the pipeline, is
  full, or while four frames are in flight and the word would start a fifth. With a write client
  that takes one beat per cycle the checker takes one word per cycle across back-to-back frames.
- The code of a frame must have been broadcast and acknowledged before its first word is
  offered, and the context must follow the interface chapter (addresses 32-byte aligned,
  ``meta_len`` a multiple of 8 up to 64, ``frame`` zero in the large build, ``soft_addr`` of a
  dump 32-byte aligned). Assertions check both.
- ``o_wr_req_valid`` is asserted only in a cycle in which ``i_wr_req_ready`` is high, so a
  request never waits at the port.
- Results come in the order in which the frames' first words were taken. A result is offered two
  cycles after the last write response of its frame and, for a decoded frame, at least eight
  cycles after its last word, once the results before it have been taken. It holds until ``i_result_ready``.
- Up to four frames are in flight from the first word to the result.
- In reset the checker presents no request, beat or result and forgets every frame. The
  dimensions of its code copies are cleared, so every code must be broadcast again before a
  frame on it is offered.

Drops
^^^^^

A drop in cycle t applies to every frame of slot ``i_drop_slot`` whose first word was taken in
cycle t or earlier and whose result was not offered before cycle t + 1. A drop that applies to no
frame has no effect, and a frame whose first word comes later is checked as usual. From cycle
t + 1 on, a dropped frame presents no further write request. The beats of its requests that the
client has already taken still follow, each with a zero strobe unless it was already being
offered before t + 1, so they change no memory, and the beats of the requests never issued are
discarded. The rest of the frame's words are still taken, and the sender must deliver them. The
result, with ``dropped`` set, is offered after every response of the requests already issued has
returned.

Tests
^^^^^

``make test-oc-large`` and ``make test-oc-small`` run ``dv/unit/oc/gen_oc_vectors.py``, which
encodes sectors with the codec model, corrupts some of them and writes the words with the model's
verdicts and the bytes that must reach memory. For a dump it draws a random LLR for every
transmitted bit and packs the expected bytes straight from the interface chapter's layout. The testbench broadcasts the five test codes,
feeds the words with the context of each frame only on its first word, and models write client 1
with a byte memory. It checks every request against the table above, every beat's ``dlast`` and
strobe, every byte written against the frame's data and metadata ranges, the memory contents at
each result, and each result against the model and the drop rule. It runs from random initial
state with assertions on.

.. list-table:: Output checker unit tests
   :header-rows: 1

   * - phase
     - checks
   * - clean
     - every test code at every metadata length, success and memory equal to the original sector
   * - errors
     - a flipped payload bit, a flipped parity bit, ``twin`` codewords plus a planted weight-2
       codeword (converged and not), ``ecc_fail`` on one word, a misplaced ``last``, ones in the
       shortened lanes, an error response, and a correct converged codeword with ``ecc_fail`` on
       its first, last or a middle word, as a tier-2 unload brings an uncorrectable APP word
   * - drop
     - drops after 1, 2, 40, 120 and 128 words, one word before the end, after the last word
       and 30 cycles later, in the cycle of the first word and in the cycle the result is taken
   * - dump
     - dumps of every frame of a sector at every metadata length, some between decoded sectors,
       with junk LLRs in the shortened lanes and a junk ``i_word``; a refused write, ``ecc_fail``
       on one column, a misplaced ``last`` and drops after 3 words and after the last; the
       request, every strobe and every byte against the layout
   * - stress
     - words offered half of the time, requests, beats and results taken 30% of the time,
       response latency 1 to 120 cycles, drops of slots with no frame, a third of the sectors
       dumps
   * - reset
     - a reset in the middle of a dump with frames and writes in flight, a broadcast beat in the
       first cycle after it, then more frames
   * - throughput
     - back-to-back frames with the write side always ready and a response latency of 20 cycles
   * - single_flip
     - the clean frames again after one bit of every column word of every code in the checker's
       copy has been flipped; every result and byte as in clean
   * - double_flip, repaired
     - the clean frames again after two bits of one group of the last parity column of a code
       have been flipped, then again after the bench has restored the word; every frame of that
       code has ``ecc_fail`` and neither ``success`` nor ``miscorrection``, its data are still
       written, and the other codes are exact
   * - rebroadcast
     - the clean frames again after every code has been broadcast anew; every result exact

.. list-table:: Last results
   :header-rows: 1

   * - target
     - frames
     - outcome
   * - ``test-oc-large``
     - 151, of which 150 report (one is cut by the reset); 32 dumps, every one ending in half a
       beat; then 4 × 45 clean frames with code-copy faults
     - pass; back to back 1,120 words of 8 frames with no stall cycle; 6,348 corrected code
       words, 18 frames failed on the bad code
   * - ``test-oc-small``
     - 302, of which 301 report (one is cut by the reset); 64 dumps; then 4 × 90 clean frames
       with code-copy faults
     - pass; back to back 2,240 words of 16 frames with no stall cycle; 12,696 corrected code
       words, 36 frames failed on the bad code

Error log
---------

``cel_err_log`` (``rtl/oc/cel_err_log.sv``) holds the error log, the corrected-bit histograms, the
rung counts and the refresh-hint counts of the interface chapter, and sets the refresh hint of
each read result on its way from the sequencer to the job manager. Its types are in
``cel_log_pkg``. It is built from ``cel_log_merge``, which takes the events of every source,
``cel_log_drain``, which holds freed job slots back from allocation, and ``cel_log_stats``, which
holds the counters.

.. list-table:: cel_err_log ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_reg_valid``, ``i_reg_write``, ``i_reg_addr``, ``i_reg_wdata``
     - in
     - 1, 1, 16, 32
     - register request of the window 0x700 to 0x8FF, held until ``o_reg_ready``
   * - ``o_reg_ready``, ``o_reg_rdata``, ``o_reg_err``
     - out
     - 1, 32, 1
     - answer in the cycle after the request rises
   * - ``i_read_job_valid``, ``i_read_job_ready``, ``i_read_job_slot``, ``i_read_job_channel``,
       ``i_read_job_die``, ``i_read_job_page``
     - in
     - 1, 1, ``SLOT_W``, ``CHAN_W``, 3, ``cel_page_t``
     - read jobs handed to the sequencer, recorded by slot
   * - ``i_write_job_valid``, ``i_write_job_ready``, ``i_write_job_slot``,
       ``i_write_job_channel``, ``i_write_job_die``, ``i_write_job_page``
     - in
     - 1, 1, ``SLOT_W``, ``CHAN_W``, 3, ``cel_page_t``
     - write jobs handed to the encoder, recorded by slot
   * - ``i_write_done_valid``, ``i_write_done_ready``, ``i_write_done``
     - in
     - 1, 1, ``cel_enc_done_t``
     - write jobs completed by the encoder, seen on their way to the job manager
   * - ``o_tag_slot``, ``i_tag``
     - out, in
     - ``SLOT_W``, 16
     - tag lookup in the job manager, answered in the same cycle
   * - ``i_post_valid``, ``i_post_slot``
     - in
     - 1, ``SLOT_W``
     - completion posted by the job manager, in the cycle that frees its slot
   * - ``i_alloc_valid``, ``i_alloc_slot``
     - in
     - 1, ``SLOT_W``
     - slot allocated to a new descriptor, one cycle after the acceptance
   * - ``o_slot_draining``
     - out
     - ``JOB_SLOTS``
     - slots held after their post, which the job manager must not allocate
   * - ``i_result_valid``, ``o_result_ready``, ``i_result``
     - in, out, in
     - 1, 1, ``cel_log_result_t``
     - result of the sequencer with the tier that decoded it
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - out, in, out
     - 1, 1, ``cel_result_t``
     - the same result with the refresh hint set, to the job manager
   * - ``i_event_valid``, ``i_event``
     - in
     - ``SOURCES``, ``cel_log_event_t`` [``SOURCES``]
     - one event per source and cycle at most, no backpressure
   * - ``i_copy_bad``
     - in
     - ``NUM_CODES`` [``LOG_COPIES``]
     - bad codes of each code copy (encoder, precheck, checker, tier 2, each tier-1 engine), as
       held by the copy
   * - ``i_copy_job``
     - in
     - ``cel_log_event_t`` [``LOG_COPIES``]
     - job of the word that makes a code of the copy bad, in the cycle its bit rises (slot, tier,
       rung and frame)
   * - ``o_irq_events``
     - out
     - 2
     - [0] log not empty, in every cycle, [1] an event dropped

An event carries a log entry and may carry a job slot. With ``slot_valid`` set, the channel and die
are taken from the slot's record as the event enters its merge queue, and the page from the record
and the tag from the job manager as it leaves the merge. The page keeps the ``frame`` that the
source gives, which is 0 for the end of a job. With ``job_end`` also set, the event ends its job,
so the record is marked empty as the event enters its queue. An end carries its job type in the
detail (0 read job, 1 write job), set by the source because a job ended before it was handed on
has no record, and the detail is kept only for kinds 6, 7 and 8. A slot whose record is empty (a job the job manager ended before
handing it on, or a second end) gives channel, die and page 0. The source fills in every other
field. Because the record is read at entry, an event that waits in its queue behind the end of its
job keeps the job's channel and die. The tag and the page are read at the exit, and they are still
the job's there because a posted slot is held back from allocation until every event that entered
the merge before the post has left it (see the slot hold below). The hold covers an event only if
it enters the merge no later than the cycle in which its job's completion is posted. Every unit
therefore raises the events of a job before it releases the job, so an event never enters the log
after its job's completion is posted. The assertion ``a_event_before_post`` checks this at every
merge input and names the slot, the merge input, the memory, the kind and the simulation time of
an event that breaks it. Such an event is given tag 0 as well as channel, die and page 0, so it
never takes the tag of the slot's next job. The kinds, details and memory identifiers are the
constants of ``cel_log_pkg``, named as in the interface chapter, and ``log_ecc_causes`` gives the
``IRQ_STATUS`` ECC causes of one event.

The record of a slot is written when its job is handed to the sequencer or the encoder. It is
emptied by the event that ends the job, by any other read result except a dropped one, and by a
write job that the encoder completes ``OK`` and not dropped, so every job that ends leaves no
record behind. Channel,
die and the record's valid bit are flops (``JOB_SLOTS`` × (``CHAN_W`` + 4) bits).
The pages (``JOB_SLOTS`` × 32 bits) are in a ``cel_sram_1r1w``, read as an ending event leaves the
merge, so the page joins the entry one cycle later, as it is written to the log. The table has one
write port, so a write job handed on in the same cycle as a read job is written one cycle later.
The job manager hands on each kind of job at most every other cycle, so one waiting write is
enough, which an assertion checks. A result or an end is reported before its completion is
posted, which an assertion checks, so it always carries its tag.

A code copy whose bad codes gain a code gives kind 12 with that code as the detail and the copy's
memory, from one merge source per copy, with the slot, tier, rung and frame of its ``i_copy_job``. A copy reads one word per cycle, so it marks at most one
code bad per cycle, which an assertion checks. ``COPY_BAD0`` and ``COPY_BAD1`` read the inputs
directly.

The result passes combinationally. The hint rule of the interface chapter is evaluated on it, the
refresh hint is ORed into the flag, and valid and ready are passed through unchanged. A result with
status ``UNCORRECTABLE``, ``BUS_ERROR`` or ``ECC_ERROR`` also becomes an ending event on the merge's
source 0, ahead of the ``SOURCES`` inputs and the ``LOG_COPIES`` copy sources.

Merge
^^^^^

Each source has a queue of two events (``cel_fifo``). One event per cycle leaves the merge, taken
round robin from the source after the one served last, and is registered. Events of several sources
in one cycle are therefore all kept and enter the log over the following cycles in round-robin
order. An event that finds its source's queue full is dropped and counted, which takes a source
reporting on more than two cycles while its queue waits its turn. The log itself is a 32-entry
``cel_fifo`` of 78-bit entries (2,496 bits, so it is held in flops), written one cycle after the
merge. When it is full the event is dropped and counted, and the log keeps its oldest entries. Up
to ``SOURCES`` + ``LOG_COPIES`` + 2 drops are added to ``LOG_DROPPED`` in one cycle.

The merge never stalls, so a waiting head is served within one round of the round robin, that is
within ``SOURCES`` + ``LOG_COPIES`` + 1 cycles (the merge's source count, ``MERGED``), which an
assertion checks for every queue. An event therefore leaves the merge at most 2 × ``MERGED``
cycles after it entered, and its tag and page are read in that cycle.

Slot hold
^^^^^^^^^

``cel_log_drain`` keeps a slot out of allocation after its completion is posted, for at least the
merge's worst-case delay, so that no event still in the merge can read the tag or the page of the
slot's next job. A count of events per slot would need an increment from every source in one
cycle, so the hold is timed instead. A free-running counter divides time into epochs of
``log_hold_epoch(MERGED)`` = 2 × ``MERGED`` + 4 cycles. A post sets the slot's draining bit and
marks it with the current epoch, and at the end of each epoch every slot marked with the previous
epoch is released. A slot is therefore held for one to two epochs after its post, with no queue,
no backpressure on the completion writer and no dependence on other slots, so a flush of every
job cannot stall on it. ``o_slot_draining`` is a flop output, and the job manager masks its
registered free-slot search with it.

.. list-table:: Slot hold in cel_top
   :header-rows: 1

   * - build
     - merge sources
     - epoch (cycles)
     - hold after the post (cycles)
   * - large
     - 47
     - 98
     - 99 to 196
   * - small
     - 32
     - 68
     - 69 to 136

The same unit keeps a posted bit per slot, set by the post and cleared by ``i_alloc_valid``, which
is what marks an event as late at the merge entry. The state is three flops per slot. Assertions
check that a slot is held for at least one epoch, that a post never finds its slot held or posted,
that no read or write job is handed on for a held or posted slot, and that no event names a posted
slot.

.. list-table:: Log entry, ``cel_log_entry_t``
   :header-rows: 1

   * - bits
     - field
   * - [3:0]
     - kind, ``cel_log_kind_e``
   * - [7:4]
     - detail (plane status of a read error, code of a bad copy, job type of a job end)
   * - [9:8]
     - tier
   * - [12:10], [15:13]
     - channel, die
   * - [23:16]
     - rung
   * - [39:24]
     - tag
   * - [71:40]
     - page
   * - [77:72]
     - memory of an ECC or code-copy event, ``LOG_MEM_*``

Counters
^^^^^^^^

A result's tier, corrected-bit bin, rung (capped at 17), hint and location are registered in the
cycle it passes, and ``cel_log_stats`` counts them in the next. Every counter is 32 bits and
saturates. Its next value is the old value, or 0 in the cycle of a clear, plus its increment, so a
clear and a count in one cycle leave 1. The register reads are registered from a multiplexer over
every counter.

Tests
^^^^^

``make unit-log-large`` and ``make unit-log-small`` run ``dv/unit/log/tb_err_log.sv`` with four
sources from random initial state with assertions on. The testbench keeps its own record of every
event it sends, the job records, the tags it answers the lookup with, the hint rule and every
counter, pops every entry over the register port and matches it against the oldest unmatched event
of one of the sources.

Each target then runs the testbench a second time with ``+LATE_EVENTS``, in which every slot-reuse
round also raises an event on every source after the post, and with the simulator's error limit
raised so that the run continues past a failed assertion. The target passes only when that run
passes its own checks and ``a_event_before_post`` fails exactly once per late event and no other
assertion fails, which shows that the check can fail.

.. list-table:: Error log unit tests
   :header-rows: 1

   * - phase
     - checks
   * - registers
     - writes to read-only words, unmapped and misaligned words refused, an empty head, a pop of an
       empty log
   * - simultaneous
     - every source in one cycle on two cycles in a row: all eight kept, no overflow, the
       not-empty cause while entries are held and not after draining
   * - overflow
     - 39 events into the 32-entry log: exactly 7 dropped and counted with 7 overflow pulses,
       ``LOG_STATUS`` full with its overflow bit, the clear; every source on three cycles in a row:
       logged plus dropped equals sent, and the refused events are third events of a source
   * - burst
     - every source on each of 20 cycles: each source's kept events in order, the counts served
       per source within one of each other
   * - clear race
     - a histogram clear one cycle before, in and one cycle after the cycle that counts a sector
   * - random
     - 600 results of random status, counts, rung and tier through the pass with the hint checked
       combinationally, ``REFRESH`` rewritten every 50 results, random events of every kind 1 to
       12 with random fields and memory, with and without slots, every counter compared at the
       end
   * - copies
     - random codes of every copy marked bad, several copies in one cycle, codes cleared and marked
       again, each with random job fields with or without a slot: one kind-12 event per newly bad
       code with the copy's memory and the job, ``COPY_BAD0`` and ``COPY_BAD1`` after every change
   * - job ends
     - read jobs, write jobs, and both handed on in one cycle with and without a stalled sequencer,
       each ended by a job-manager end of kind 6 to 9, some twice: channel, die, page and tag from
       the record, zeros for the second end, and the detail from the end's job type on both; ``UNCORRECTABLE`` and dropped
       results on neighbouring slots, the dropped ones never logged
   * - ECC causes
     - ``log_ecc_causes`` of every event sent, against the kind
   * - slot reuse
     - two rounds per epoch: a job on a slot raises events on every source on two cycles and
       ends, its completion is posted at once with events on every source in the cycle of the
       post, and the next job is accepted in the first cycle the hold allows and handed on; every
       entry matched with the tag and page of the job that raised it. Each round is timed from the
       previous release so that its post comes a different number of cycles before the end of an
       epoch, and the hold is checked against one to two epochs
   * - late events (``+LATE_EVENTS``)
     - the slot reuse rounds with events on every source while the slot is held after its post:
       each late event logged with tag 0 and ``a_event_before_post`` failing once for each

.. list-table:: Last results
   :header-rows: 1

   * - target
     - checks
     - outcome
   * - ``unit-log-large``
     - 16,681
     - pass; 1,860 entries popped and matched
   * - ``unit-log-large``, ``+LATE_EVENTS``
     - 18,056
     - pass; 2,087 entries popped and matched, ``a_event_before_post`` failed 240 times for 240
       late events
   * - ``unit-log-small``
     - 14,776
     - pass; 1,666 entries popped and matched
   * - ``unit-log-small``, ``+LATE_EVENTS``
     - 15,908
     - pass; 1,854 entries popped and matched, ``a_event_before_post`` failed 192 times for 192
       late events

Recovery sequencer
------------------

``cel_recovery_seq`` runs the ladder of every read job. It holds the ladder state of each job slot
in a table, takes one event per cycle from the units around it, and turns each event into a single
update of the table and the requests that follow from it. Every failed attempt passes through one
place in the update logic, where the next rung is chosen.

.. list-table:: Recovery sequencer modules
   :header-rows: 1

   * - module
     - role
   * - ``cel_recovery_seq``
     - slot table, output queues, drop pulses, engine ports and checker input
   * - ``cel_seq_slots``
     - active, dropped, drop-pending and ECC-failed bits of every slot, and the search for the
       next drop
   * - ``cel_seq_events``
     - event sources and their queues (releases, reads to issue, frames waiting for an engine),
       the event choice and the registers between its three stages
   * - ``cel_seq_pending``
     - in the events unit, one per channel: the queue of jobs with a first read to issue, and the
       recovery of an entry that cannot be corrected
   * - ``cel_seq_chan_req``
     - one read-request register per channel
   * - ``cel_seq_step``
     - the update of one table entry for one event, combinational
   * - ``cel_seq_fields``
     - in the step, the read request, precheck job, stream requests and contexts of the event's
       frame
   * - ``cel_seq_result``
     - in the step, the job result from the new state of its frames
   * - ``cel_seq_recovery``
     - recovery slots in use, per channel and in all, and the queue of frames waiting for one
   * - ``cel_seq_t2_port``
     - the frame held by tier 2 or by a soft-data dump, soft stream request, load context, stop
       and the count of skipped reads waiting in hard-read slots
   * - ``cel_seq_engine_port``
     - one per tier-1 engine: frames held, load request queue, load context, load ECC flag
   * - ``cel_seq_check_mux``
     - output checker input, frame by frame from the bypass stream, an engine unload or the soft
       stream of a dump
   * - ``cel_seq_pkg``
     - ladder state, event and queue entry types

Table
^^^^^

Each job slot has a context word, written when the job is taken (channel, die, page, code, GC
class, metadata length and the three addresses), and a state word with the latched read-level
base and the die's tracker epoch latched with it, the retry count R and soft-read count latched
from ``LADDER`` when the job is taken, and, per frame, its ladder state, outcome, rung, ECC
failure count, hard-read slot, engine, recovery slot, the offset of its last read, the lowest
syndrome weight and its offset, the planes still to report, whether tier 2 holds or last decoded
it, the tier of its last decode, whether it writes its soft data, miscorrection flag, passes and
corrected-bit counts. A third word, the hold word, repeats the fields that say what each frame
holds and where it waits: its ladder state, rung, binding, hard-read slot, engine, recovery slot
and planes still to report, whether it holds a skipped read, and the job's channel, retry count
and first-read order. It is written with every state word. The three words sit in
``cel_sram_secded_1r1w`` RAMs of ``JOB_SLOTS`` entries. The active, dropped, drop-pending and
ECC-failed bits of every slot are flops, so an event of a slot without a job is recognized
without trusting RAM contents, which are not reset.

A single flipped bit in a group of any of the three words is corrected and the job goes on
unchanged. When a word cannot be corrected, the event still knows its job, because the address of
the word is the slot of the event and never comes from RAM data. The held fields of a state word
that cannot be corrected are taken from the hold word, and the channel of a context word from it
as well. The job is then stopped as by a drop from that event on (see Drops), so every frame ends
through the usual path and gives back its hard-read slot, recovery slot and tier-2 hold, and the
job is reported ``ECC_ERROR`` when its last frame has ended. The state and hold words are written
back whole at the event, so only the context word stays bad, and every later event of the job
takes the channel from the hold word again. The two copies of the held fields are in different RAMs, so a single
fault leaves one of them readable. An assertion checks that no event reads a bad hold word
together with a bad context or state word.

An event is chosen in the first stage, which reads the three words. In the second stage the
words are corrected and registered, and the third stage forms the new state and writes it back.
The state RAM does not see the writes of the two events just before, so two registers hold the
last two writes and are used when events of one slot follow each other, the later write taking
precedence. An event is chosen only when every queue it can push to has room for it and for the
events in the second and third stages. No unit that drains one of these queues waits for an event
that needs room in it, so the events cannot block each other.

.. list-table:: Events, highest priority first
   :header-rows: 1

   * - event
     - source
     - update
   * - drop
     - ``i_rd_drop``, kept as a pending bit per slot, lowest slot first
     - stops every unit that holds a frame of the job
   * - release
     - ``i_drop_release`` of a channel, queued per channel
     - a read of a dropped job has ended in the channel port without its report
   * - binding
     - frame buffer ``o_bind``
     - records the hard-read slot of the oldest unbound read of the job
   * - plane
     - frame buffer ``o_plane``
     - read done: precheck job, or a failed attempt
   * - checked
     - output checker result
     - frame done, or a failed attempt
   * - decoded
     - tier-1 engine result, lowest engine first
     - to the checker when converged, else a failed attempt
   * - tier-2 decoded
     - tier-2 result
     - to the checker when converged, else a failed attempt
   * - verdict
     - precheck result
     - erased, bypass, or wait for an engine or tier 2
   * - grant
     - head of the recovery queue
     - the frame takes a recovery slot and queues its read
   * - tier-2 dispatch
     - head of the tier-2 queue, once tier 2 holds no frame
     - a soft stream request and the frame's tier-2 context, or the soft-data dump of the frame
   * - dispatch
     - retry, host and GC decode queues
     - a frame to an engine
   * - issue
     - per channel, the queue of frames holding a recovery slot with a read to issue, then the
       queue of jobs with a first read
     - a read request to the channel port
   * - job
     - ``i_rd_job``
     - a new job, its frames wait for their rung-0 read

A binding report is always taken before a plane report, and the frame buffer presents the binding
of a plane long before its report, so the binding of a plane is in the table when its report is
handled.

.. list-table:: cel_recovery_seq ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_rl_offset``, ``i_rl_epoch``
     - in
     - 8, ``TRK_EPOCH_W`` [``NUM_CHANNELS``][8]
     - ``RL_OFFSET`` of every die and the tracker's epoch of every die
   * - ``i_gc_guard``, ``i_code_dims``
     - in
     - 8, ``cel_code_dims_t`` [8]
     - ``GC_GUARD``, and mb and nb of every code
   * - ``i_ladder``, ``i_retry_table``, ``i_t2_wait_limit``
     - in
     - 16, 8 [16], 5
     - ``LADDER``, ``RETRY_TABLE`` and ``SKIP_THRESHOLD[20:16]``
   * - ``i_t1_iter_cap``, ``i_t2_iter_limit``
     - in
     - 8, 8
     - ``T1_ITER_CAP`` and ``T2_CTRL[7:0]``, read by the assertions only
   * - ``i_rd_job_valid``, ``o_rd_job_ready``, ``i_rd_job``
     - in, out, in
     - ``cel_read_job_t``
     - read jobs from the job manager
   * - ``i_rd_drop``, ``i_rd_drop_slot``
     - in
     - 1, ``SLOT_W``
     - drop pulse from the job manager
   * - ``o_rd_result_valid``, ``i_rd_result_ready``, ``o_rd_result``, ``o_rd_result_tier``
     - out, in, out, out
     - ``cel_result_t``, ``cel_log_tier_e``
     - one result per job, with the highest tier of the frames' last decodes
   * - ``o_req_valid``, ``i_req_ready``, ``o_req``, ``o_req_target``
     - out, in, out, out
     - ``cel_chan_req_t``, ``cel_fb_target_t``, per channel
     - read requests to the channel ports
   * - ``o_chan_drop``, ``o_chan_drop_slot``
     - out
     - 1, ``SLOT_W``, per channel
     - drop pulse to the channel port of the job
   * - ``i_drop_release``, ``i_drop_release_slot``
     - in
     - 1, ``SLOT_W``, per channel
     - release pulse of a channel port
   * - ``i_port_done_valid``, ``i_port_done_ready``
     - in
     - 1, per channel
     - ``o_plane_done_valid`` of the channel port and ``o_done_ready`` of the frame buffer for it
   * - ``i_bind_valid``, ``o_bind_ready``, ``i_bind``
     - in, out, in
     - ``cel_fb_bind_t``
     - frame buffer binding reports
   * - ``i_plane_valid``, ``o_plane_ready``, ``i_plane``
     - in, out, in
     - ``cel_fb_done_t``
     - frame buffer plane reports
   * - ``o_free_valid``, ``i_free_ready``, ``o_free_slot``
     - out, in, out
     - ``FB_HARD_SLOT_W``
     - frees a hard-read slot that will not be read
   * - ``o_fb_t1_req_valid``, ``i_fb_t1_req_ready``, ``o_fb_t1_req``
     - out, in, out
     - ``cel_fb_rd_req_t``, per engine
     - engine load stream requests
   * - ``i_fb_t1_valid``, ``o_fb_t1_ready``, ``i_fb_t1``
     - in, out, in
     - ``cel_fb_word_t``, per engine
     - engine load stream words
   * - ``o_fb_check_req_valid``, ``i_fb_check_req_ready``, ``o_fb_check_req``
     - out, in, out
     - ``cel_fb_rd_req_t``
     - bypass stream request
   * - ``i_fb_check_valid``, ``o_fb_check_ready``, ``i_fb_check``
     - in, out, in
     - ``cel_fb_word_t``
     - bypass stream words
   * - ``o_fb_soft_req_valid``, ``i_fb_soft_req_ready``, ``o_fb_soft_req``
     - out, in, out
     - ``cel_fb_soft_req_t``
     - soft stream request
   * - ``i_fb_soft_valid``, ``o_fb_soft_ready``, ``i_fb_soft``
     - in, out, in
     - ``cel_fb_llr_word_t``
     - soft stream columns
   * - ``o_pc_job_valid``, ``i_pc_job_ready``, ``o_pc_job``
     - out, in, out
     - ``cel_pc_job_t``
     - precheck jobs
   * - ``i_pc_result_valid``, ``o_pc_result_ready``, ``i_pc_result``
     - in, out, in
     - ``cel_pc_result_t``
     - precheck results
   * - ``o_t1_load_*``, ``i_t1_load_ready``
     - out, in
     - per engine
     - engine load port: the load stream words with the frame context ``cel_t1_job_t``
   * - ``o_t1_stop``, ``o_t1_stop_slot``
     - out
     - 1, ``SLOT_W``, per engine
     - engine stop pulses
   * - ``i_t1_result_valid``, ``o_t1_result_ready``, ``i_t1_result``
     - in, out, in
     - ``cel_t1_result_t``, per engine
     - engine results
   * - ``i_t1_unload_*``, ``o_t1_unload_ready``
     - in, out
     - per engine
     - engine unload streams (valid, data, last, slot)
   * - ``o_t2_load_*``, ``i_t2_load_ready``
     - out, in
     - ``cel_t2_job_t``, ``cel_fb_llr_word_t``
     - tier-2 load port: the soft stream columns with the frame context
   * - ``o_t2_stop``, ``o_t2_stop_slot``
     - out
     - 1, ``SLOT_W``
     - tier-2 stop, held until the result of the frame
   * - ``i_t2_result_valid``, ``o_t2_result_ready``, ``i_t2_result``
     - in, out, in
     - ``cel_t2_result_t``
     - tier-2 results
   * - ``i_t2_unload_*``, ``o_t2_unload_ready``
     - in, out
     - 
     - tier-2 unload stream (valid, data, last, slot, ECC failure)
   * - ``i_t2_ecc_corrected``, ``i_t2_ecc_failed``
     - in
     - 3, 3
     - SECDED reports of the tier-2 APP, message and hard-decision memories
   * - ``o_oc_word_valid``, ``i_oc_word_ready``, ``o_oc_word``, ``o_oc_job``
     - out, in, out, out
     - ``cel_oc_word_t``, ``cel_oc_job_t``
     - output checker input
   * - ``o_oc_dump_job``, ``o_oc_dump``
     - out
     - ``cel_oc_dump_job_t``, ``cel_fb_llr_word_t``
     - soft-data dump context and columns, beside the checker input
   * - ``o_oc_drop``, ``o_oc_drop_slot``
     - out
     - 1, ``SLOT_W``
     - output checker drop pulse
   * - ``i_oc_result_valid``, ``o_oc_result_ready``, ``i_oc_result``
     - in, out, in
     - ``cel_oc_result_t``
     - output checker results
   * - ``o_trk_read_valid``, ``o_trk_read``
     - out
     - 1, ``cel_trk_read_t``
     - tracker read events
   * - ``o_trk_success_valid``, ``o_trk_success``
     - out
     - 1, ``cel_trk_success_t``
     - tracker success events
   * - ``o_log_valid``, ``o_log_event``
     - out
     - 8, ``cel_log_event_t`` [8]
     - error-log events: the step's event, one per tier-2 memory, then the context, state and
       hold tables and the pending reads
   * - ``o_fb_owner_valid``, ``o_fb_owner``
     - out
     - 1, ``cel_log_owner_t``
     - frame-buffer slot of each plane report with the job slot, frame and rung it names, one
       cycle after the step, for the frame-buffer events of the log

The reset forgets every job.

Rung 0
^^^^^^

A new job is queued on its channel. When the channel's request register is free, its read is
issued there with soft-read count 0 and a hard-read target, and the first read of a job latches
the die's ``RL_OFFSET`` as the job's base. Every later read of the job, the second frame and a
re-read included, uses the latched base. The channel port enforces its credits.

The plane report ends the read. A report with a status other than ``PLANE_OK`` fails the attempt.
Otherwise the hard-read slot goes to the precheck, and its verdict decides:

.. list-table:: Precheck verdicts
   :header-rows: 1

   * - verdict
     - action
   * - ``PC_ERASED``
     - the slot is freed, and the frame ends ``ERASED`` with no data written
   * - ``PC_BYPASS``
     - the hard plane is read to the output checker with ``free_at_end``
   * - ``PC_DECODE``
     - the frame waits for a tier-1 engine
   * - ``PC_SKIP``
     - the frame goes to tier 2, within the wait limit of ``SKIP_THRESHOLD``

A frame goes to an engine that holds fewer than two frames (one decoding, one loading), an idle
engine first. The sequencer requests the engine's load stream from the frame buffer with
``free_at_end``, so the slot is freed when the load ends, and presents the frame's context on the
engine's load port for the length of the frame. Retry frames are dispatched ahead of host and GC
frames, and host frames share the engines with GC frames by passes as the interface chapter
states. ``cel_seq_events`` sums the passes of the tier-1 results of host frames without a recovery
slot, and keeps the passes of the last such result of a GC frame. Stopped results take no part.
The GC frame at the head of its queue is dispatched when no host frame waits, or when the sum is
at least max(``GC_GUARD``, 1) times the kept passes. The sum is cleared by every GC dispatch and
in every cycle in which no GC frame waits, and the kept passes are 1 after reset. A result is
registered behind the third stage, so a dispatch sees the results whose events reached the third
stage four or more cycles before its own, and a result too late for a GC dispatch counts toward
the next sum.

A converged result sends the engine's unload to the output checker. The decisions of every other
result are unloaded too and drained by ``cel_seq_check_mux``, which serves frames in the order in
which the sequencer granted them and presents each frame's ``cel_oc_job_t`` with its first word.
A checker result with ``success`` ends the frame ``OK`` with the engine's passes and corrected-bit
counts. ``bus_error`` ends it ``BUS_ERROR``. Any other failure, a failed decode and a failed read
fail the attempt, and the frame moves to its next rung. After the last rung it ends
``UNCORRECTABLE`` with poison.

An uncorrectable frame-buffer word on the frame (``ecc_fail`` in the precheck result, on a load
word or in the checker result of a bypass) fails the attempt as well. The first such failure on
rung 0 reads the rung again at the same base, and a second one ends the frame ``ECC_ERROR``.

.. list-table:: Job result
   :header-rows: 1

   * - field
     - value
   * - ``status``
     - the worst frame outcome, ``OK`` < ``ERASED`` < ``UNCORRECTABLE`` < ``ECC_ERROR`` <
       ``BUS_ERROR``, or ``ABORTED`` for a dropped job
   * - ``poison``
     - set with ``UNCORRECTABLE``, and with ``BUS_ERROR`` when a soft-data write was refused
   * - ``miscorrection``
     - any frame had a checker result with ``miscorrection``
   * - ``rung``
     - the highest rung used
   * - ``iterations``
     - the larger of the frames' passes, where a frame counts the passes of the decode on its
       last rung, or 0 when that rung was not decoded (bypass, erased, failed read)
   * - ``corrected_0to1``, ``corrected_1to0``
     - the sums over the frames that end ``OK``, every other frame counting 0

In the small build the two frames of a sector each have their own read and their own rung 0, and
the job completes once, after both.

Later rungs
^^^^^^^^^^^

A failed attempt moves the frame to its next rung. Every rung past 0 reads into a recovery slot.
A frame without one pushes itself onto the recovery queue, and the head of the queue takes the
lowest free slot once fewer slots are in use than ``LADDER[11:8]`` and fewer frames of its channel
hold one than ``LADDER[15:12]``. Every frame that holds a slot counts,
so in the small build a sector can use two. A dropped frame leaves the queue when it reaches the
head, without a slot. A frame with a slot queues its read on its channel, and these reads are
issued before any first read. The frame keeps the slot until its ladder ends, and gives it back in
the event that ends it, so every write of the frame has been answered by then.

.. list-table:: Rungs past 0
   :header-rows: 1

   * - rung
     - read
     - then
   * - 1 to R
     - hard read at base + ``RETRY_TABLE[rung − 1]``, saturated, into the recovery slot
     - precheck, then as on rung 0; retry frames are dispatched before host and GC frames
   * - R + 1
     - soft read at the offset of the read with the lowest weight (the base when there is none),
       soft count from ``LADDER[5:4]`` (0 counts as 1, 3 as 2), every plane into the slot
     - after the report of the last plane, tier 2 on every plane
   * - R + 2
     - none
     - tier 2 in relaxed mode on the same planes, when the soft read was taken whole
   * - end
     - none
     - the soft-data dump when the soft read was taken whole, then ``UNCORRECTABLE`` with poison,
       rung R + 2

The weight of a read is taken from its precheck result when that result has no ``ecc_fail``, so a
read that failed never takes part, and a later read replaces the lowest only with a lower weight.
A soft read fails when any of its planes is reported with a status other than ``PLANE_OK``, and
it then ends the ladder.

A ``PC_SKIP`` verdict on a hard-read slot sends the frame to tier 2 while fewer than
max(1, min(``SKIP_THRESHOLD[20:16]``, ``HARD_SLOTS``)) skipped frames wait in hard-read slots. A
further one frees its slot and joins the recovery queue on the same rung, and its read is taken
again into the recovery slot. A frame waits in its hard-read slot until tier 2 takes its soft
stream request, which frees the slot at the end of the load. A skip on a recovery slot goes to
tier 2 at once.

Tier 2 holds one frame. Frames wait for it in order in a queue of ``HARD_SLOTS`` +
``RECOVERY_SLOTS`` entries. For the head the sequencer requests the soft stream of the slot
(``planes`` 1 for a hard read, 1 + soft count for the soft rung), passes its columns to the load
port with a ``cel_t2_job_t`` whose ``relaxed`` bit is set on rung R + 2, and takes the next frame
once the last unload word has left. The result is handled like a tier-1 result, and the unload
goes through ``cel_seq_check_mux`` in grant order. A tier-2 frame passes its ``o_unload_ecc_fail``
to the checker, and a checker failure with ``ecc_fail`` on a tier-2 frame is a failed attempt, not
a frame-buffer error. A tier-2 result with ``ecc_fail`` is a failed attempt, and one with
``load_ecc_fail`` counts as an uncorrectable frame-buffer word of its rung.

An uncorrectable frame-buffer word reads its rung again once, into the same slot, and a second
one on the rung ends the frame ``ECC_ERROR``. Rung R + 2 has no read, so an uncorrectable word in
its load ends the ladder. Each rung counts its own failures.

``cel_recovery_seq`` asserts that no table write leaves a frame past rung R + 2, that no tier-1
result has more passes than ``T1_ITER_CAP`` and no tier-2 result more iterations than
``T2_CTRL[7:0]`` unless it was stopped, that tier 2 holds at most one frame, and that at most one
recovery slot is given back per event.

Soft data
^^^^^^^^^

A frame whose relaxed rung fails, with its soft read taken whole, keeps its recovery slot and joins
the tier-2 queue once more, marked for its soft data. At the head of the queue it takes the soft
stream of its slot exactly as for its tier-2 loads (1 + soft count planes), but the columns go to
the output checker instead of tier 2. A grant for the frame is pushed with the dispatch, so its
columns reach the checker in grant order, with ``o_oc_dump_job.dump`` set and the descriptor's
``soft_addr``. Tier 2 takes no frame until the last column has left, because the soft stream
serves one request at a time anyway.

The checker's result ends the frame. ``bus_error`` ends it ``BUS_ERROR`` with poison, and any
other result ends it ``UNCORRECTABLE``, so a column read with an uncorrectable frame-buffer word
is written as read. The recovery slot is given back in that event, after every write of the frame
has been answered. A frame whose soft read failed has no relaxed rung and writes no soft data.

Tracker and log events
^^^^^^^^^^^^^^^^^^^^^^

The sequencer reports to the read-level tracker one cycle after the event that decides:

.. list-table:: Tracker events
   :header-rows: 1

   * - event
     - when
     - fields
   * - read
     - a precheck verdict of a hard read (rungs 0 to R), or the failed plane report of one
     - channel, die, page type, the read's offset, the ones count of the verdict (0 for a failed
       plane), n_tx, ``erased`` for a ``PC_ERASED`` verdict, ``failed`` for a failed plane or a
       verdict with ``ecc_fail``
   * - success
     - a checker result with ``success`` on a hard rung (0 to R)
     - channel, die, page type, the offset of the frame's last read, the decode's corrected-bit
       counts (0 on a bypass), ``retry`` on rungs 1 to R, and the epoch latched with the base

The log events of the step are a read error or wrong length of any plane report, a
miscorrection from a checker result, a refused soft-data write, whose detail is the checker's
first error response (2 SLVERR, 3 DECERR), and a skip verdict, whose detail is 0 when the read
waits for tier 2 and 1 when its hard-read slot is freed and the page is read again in a recovery
slot. A tier-2 memory report is logged with the slot, page and rung of the
frame that tier 2 was last given, tier 2, memory 13, 14 or 15 and detail 0. Each event names its
job slot, from which the error log takes the channel and die.

The sequencer's own memories are logged one cycle after the event that read them, with tier 0 and
detail 0. A corrected or uncorrectable word of the context, state or hold table names the job of
the event, memory 44, 45 or 46, the job's highest frame rung, and the page from the context word
(frame 0) unless that word is bad. Only the first uncorrectable word of a job is logged, so a bad
context word that is read at every later event of the job is logged once. Reads for an event
without a job are not logged, and neither is the read for the event that takes a new job, which
writes the slot's context and state words and depends on none of the words read. A pending-read
event has no job slot and gives memory 48 plus the channel of the queue. It is logged at the
issue of a corrected entry and at the discard of an uncorrectable one.

The pending reads of a channel are a ``cel_fifo_ecc`` of ``JOB_SLOTS`` slot numbers, which is held
in a ``cel_sram_secded_1r1w`` in the large build and in the FIFO's own flops in the small one. A
push and a pop of the step are registered and reach the queue in the cycle after their event. An
entry can be issued from the cycle after its push reaches the queue, and a channel issues nothing
from its queue while a pop is registered, because the head is still the entry that was issued. A job
has at most one entry, in the queue or in the push register, so the queue never fills and no event
waits for room in it. An entry that cannot be corrected is taken off the queue as soon as it reaches
the head, one such discard per cycle over all channels, lowest channel first. ``cel_seq_pending``
keeps the exclusive-or of the slots of every entry in the queue, which at the discard equals the
lost slot combined with the slots of the entries behind it, and it takes each of those out as they
issue. Once they have all issued, the lost slot is known and is offered ahead of the queue. Its
issue event stops the job as an uncorrectable table word does, so the job ends ``ECC_ERROR`` without
its read. A second uncorrectable entry of the same queue before the first is recovered cannot be
told apart, and an assertion checks that it does not occur.

Drops
^^^^^

A drop pulse sets the slot's dropped bit at once, so every later event of the job ends its frame
instead of moving it on. The drop event then stops what holds each frame. A read still in the
sequencer's request register is withdrawn, so ``o_req_valid`` can fall without a handshake. A
read in the channel port gets a channel drop and ends with its plane report or its release. A
frame in an engine gets a stop, and a frame in the checker a checker drop, and each ends with
that unit's result. Tier 2 gets a stop that is held until its result, because the engine ignores
a stop before the first load word. A frame at the precheck or waiting for an engine, tier 2 or a
recovery slot ends at its next event, and its hard-read slot is freed then. A frame writing its
soft data gets a checker drop and ends with the checker's dropped result after its last column.
The job is reported ``ABORTED`` once every frame has ended,
which is after the checker's dropped result, so every write of the job has been answered. A drop
for a slot without a job, or for a job already reported, is ignored.

A job with a memory error (see Table) is stopped in the same way. Its event sets the dropped,
drop-pending and ECC-failed bits, and is itself handled as an event of a dropped job. The job is
reported ``ECC_ERROR`` with poison, miscorrection, tier and counts at 0. A drop pulse that meets a
job already stopped by a memory error sets no second drop event, and the job still ends
``ECC_ERROR``.

The reports of a channel reach the table through the frame buffer, which interleaves channels, so
they are counted per channel as they leave the port (``i_port_done_valid`` and
``i_port_done_ready``) and as the table takes them. A release waits until every report that left
its port before it has been taken. The events of one channel are therefore handled in port order.

A read in a channel port ends with exactly one of the report of its plane and its release, so the
sequencer ends a dropped read at whichever of the two it gets. A recovery plane names its slot,
so its report ends the read of that slot, and a soft read ends with the report of its last plane.
A release ends the newest unfinished read of the job, because it can overtake the report of an
older read whose plane is in transfer. When neither read is in transfer, neither writes a buffer
again, so either may end first. The port
releases a drop entry as soon as no report of it can follow, so a dropped read on a channel that
returns nothing ends at once. A dropped job is reported only after every drop entry of it has
ended, and a later job in the same slot never receives a release of an earlier one, even while the
released entry is still waiting in the port for its planes. Assertions count the reads that the
channel ports hold for each slot, from the request handshake to the report or release, and check
that every report and release ends one of them and that a job is reported only when none is left.

Tests
^^^^^

``make test-seq-large`` and ``make test-seq-small`` run ``dv/unit/seq/tb_recovery_seq.sv``, which
models the job manager, the channel ports, the frame buffer with its soft stream, the precheck,
the engines, tier 2 and the checker from their descriptions in this chapter, with random latency
and ready on every port. Each frame has a scenario for each of its reads, and the testbench walks
the ladder of the interface chapter over it to predict every read (rung, offset, soft count,
recovery target), every decode and check, and the job's result. It checks every request, stream
and soft request, load and tier-2 context, the data of every load, tier-2 and checker word, that
no unit holds a job when it is reported (unreleased drop entries and releases in a channel port
included), that every hard-read slot is freed once, that no recovery slot is read into for another
frame before the frame holding it has ended, that the slots in use never exceed ``LADDER[11:8]``
or the channel share, that a skipped read waits for tier 2 only within the wait limit and is read
again only at it, that the soft data of an exhausted ladder is requested with the soft read's
planes and reaches the checker column by column with ``soft_addr`` and no tier-2 load, that a
refused soft-data write ends the frame ``BUS_ERROR`` with poison, that each success carries the
die's epoch, that an aborted job has no tier and a decoded ``OK`` job has one, that each job is
reported once and that no valid or pulse output is asserted after the first edge in reset. Each
target runs the testbench twice with assertions on, from the random initial state and with the
stimulus of seed 5 and of seed 11.

.. list-table:: Recovery sequencer unit tests
   :header-rows: 1

   * - phase
     - checks
   * - verdicts
     - a read error, every verdict, every checker outcome, failed and converged decodes, one and
       two ECC failures at the precheck, on a load and on a bypass, and small-build frames with
       different outcomes
   * - ladder
     - three retries and two soft planes: a retry rung, the soft rung and the relaxed rung that
       converge, an exhausted ladder, a soft read failing on its last plane, a skip that converges
       in tier 2 and one that does not, one and two ECC failures on a retry rung and on the soft
       load, the soft offset from equal weights, a miscorrection followed by a later rung, tier-2
       memory and unload errors, a read error and an erased page on retry rungs, a bus error
       on the soft rung, and an exhausted ladder whose soft-data write is refused
   * - skip limit
     - a wait limit of 1 with tier 2 held, and more skipped reads than hard-read slots
   * - recovery queue
     - every frame fails rung 0 while tier 2 is held, with ``LADDER[11:8]`` below the slot count
       (3 of 8, 1 of 2) and a share of 1; the slots in use must reach the limit
   * - drops in every rung
     - two retries; jobs dropped at the requests of rungs 1, 2 and 3 (the soft read), at the first
       tier-2 load word and at a random time
   * - drops
     - six jobs each dropped at the read request, with the request held in the register, with the
       plane in transfer, at the precheck, at the first load word and at the first checker word
   * - stale drop entry
     - three jobs in one slot and channel, the first dropped with its first plane in transfer and
       every other read queued behind it, the second dropped at its request, with planes long
       enough that a release of the first job arriving late would reach the second, and the third
       reading behind the released entry of the second
   * - priority
     - host and GC frames queued while the engines are held, in rounds (eight in the small build,
       four in the large), with random passes, or 12 to 16 for GC frames and 1 to 4 for host
       frames in every second round, then the dispatch order against the pass rule with the
       registered results; at least two GC turns taken with host frames waiting, and a host run
       longer than the guard
   * - random
     - 400 random jobs on a ladder of two retries, 12% of them dropped at a random point, offsets
       moving every few cycles
   * - memory faults
     - one and then two flipped bits (neighbours in one check group) in the context, state and
       hold word of a job, on its channel in the context and hold words and on frame 0's ladder
       state in the state word, placed in the flop model of the RAM as the job's dispatch,
       decode result or checker result reads the word, and, in the large build, in the RAM entry
       of a pending read queued behind a held request.
       One flip must leave the job's result exact and log corrected events only, two flips must
       end the job ``ECC_ERROR`` exactly once with one uncorrectable event, free every slot it
       held and leave no slot flag set
   * - reset
     - a reset with 150 jobs in flight, a job presented in the first cycle after it, 100 more jobs

.. list-table:: Last results
   :header-rows: 1

   * - target
     - results
     - outcome
   * - ``test-seq-large``, seed 5
     - 793 jobs, 106 aborted, 64 dispatches ordered
     - pass; 13 withdrawn requests, 14 dropped reads ended by their report, 134 reads of a
       rung taken again, 42 soft reads, 15 relaxed decodes, 37 skipped reads taken again,
       7 tier-2 stops, 8 soft-data dumps of which 3 refused; the table and pending-read fault cases as given
   * - ``test-seq-large``, seed 11
     - 796 jobs, 115 aborted, 64 dispatches ordered
     - pass; 14 withdrawn requests, 15 dropped reads ended by their report, 135 reads of a
       rung taken again, 40 soft reads, 14 relaxed decodes, 47 skipped reads taken again,
       5 tier-2 stops, 6 soft-data dumps of which 1 refused; the table and pending-read fault cases as given
   * - ``test-seq-small``, seed 5
     - 658 jobs, 101 aborted, 32 dispatches ordered
     - pass; 9 withdrawn requests, 27 dropped reads ended by their report, 144 reads of a
       rung taken again, 70 soft reads, 29 relaxed decodes, 6 skipped reads taken again,
       6 tier-2 stops, 11 soft-data dumps of which 2 refused; the table fault cases as given
   * - ``test-seq-small``, seed 11
     - 656 jobs, 107 aborted, 32 dispatches ordered
     - pass; 10 withdrawn requests, 27 dropped reads ended by their report, 138 reads of a
       rung taken again, 80 soft reads, 36 relaxed decodes, 6 skipped reads taken again,
       9 tier-2 stops, 16 soft-data dumps of which 9 refused; the table fault cases as given

Read-level tracker
------------------

``cel_rl_tracker`` (``rtl/trk/cel_rl_tracker.sv``, types in ``cel_trk_pkg``) holds the offset,
the disparity and the epoch of every die and applies the rule of the interface chapter. Its events
are given below. The sequencer is their source, because only it knows the die, page type, offset,
rung and latched epoch of a read.

.. list-table:: cel_rl_tracker ports
   :header-rows: 1

   * - port
     - dir
     - type or width
     - description
   * - ``i_cfg``
     - in
     - ``cel_trk_cfg_t``
     - ``TRACKER`` fields and the thresholds T2 to T7
   * - ``i_write_valid``, ``i_write_channel``, ``i_write_die``, ``i_write_offset``
     - in
     - 1, ``CHAN_W``, 3, 8
     - firmware write of ``RL_OFFSET``
   * - ``i_read_valid``, ``i_read``
     - in
     - 1, ``cel_trk_read_t``
     - hard read with its precheck verdict: channel, die, page type, offset used, ones count,
       transmitted bit count, erased and failed flags
   * - ``i_success_valid``, ``i_success``
     - in
     - 1, ``cel_trk_success_t``
     - successful decode of a hard read: channel, die, page type, offset used, ``retry`` (rung 1
       to R), ``epoch`` latched with the job's base and the two corrected-bit counts
   * - ``o_rl_offset``
     - out
     - [ch][die] 8
     - offsets, from flops
   * - ``o_rl_epoch``
     - out
     - [ch][die] ``TRK_EPOCH_W`` (4)
     - epochs, from flops, latched by the sequencer with the base at rung 0

Every input is registered in the first stage, where each event's term is formed (the ones term as an
18-bit difference, its magnitude shifted and the sign restored; the corrected-bit difference shifted
left and saturated to 18 bits). The page types that move the tracker and their polarity are the
constants ``TRK_PAGE_ODD`` and ``TRK_PAGE_INVERTED``. In the second stage each die has its own
20-bit three-input adder and seven threshold comparators, so a read and a success on two dies, or on
one, are applied in the same cycle and no event waits. The comparison with a negative sum uses its
one's complement (the magnitude of D' exceeds T when ¬D' ≥ T), which keeps a negation off the path.
The step is the count of exceeded thresholds, and the new offset is the old one plus or minus the
step, clamped. The die compares the event's offset and epoch with its own in that stage, which makes
a move and a following event of the same die see each other. An offset and an epoch change two
cycles after their event. A freeze is seen as ``enable`` falling between two registered copies, and
increments every epoch in the same cycle as a write of the die would.

Assertions check that D stays within ±0xFFFF, that an offset moves by at most seven steps in a
cycle unless it is written or adopted, that a disabled tracker changes nothing but written
offsets, and that a retry success with a stale epoch leaves the offset alone.

Tests
^^^^^

``make unit-trk-large`` and ``make unit-trk-small`` run ``dv/unit/trk/gen_trk_vectors.py``, which
drives the model ``dv/model/rl_tracker.py`` cycle by cycle and writes each cycle's inputs with the
offsets, disparities and epochs that the model holds after them. ``dv/unit/trk/tb_rl_tracker.sv``
applies the inputs and compares every offset, disparity and epoch of every die two cycles later. It
runs from random initial state with assertions on.

.. list-table:: Tracker unit tests
   :header-rows: 1

   * - phase
     - checks
   * - page types
     - both terms on page types 1, 2 and 3 ignored and on page type 0 taken, with both signs
   * - ignored reads
     - erased and failed reads, a read and a success at an offset other than the die's
   * - threshold
     - a disparity equal to T holds, one above moves, in both directions
   * - rounding
     - ones terms of odd negative and positive differences at shifts 0 to 3, the largest
       difference and corrected-bit weight
   * - freeze and writes
     - events while disabled, a write alone, a write and an event of the same die in one cycle,
       an event at the old offset after a write
   * - saturation
     - offsets driven to −128 and 127 and held there
   * - same cycle
     - a read and a success of one die in one cycle, of two dies, back to back on one die
   * - every die
     - each die of every channel moved down and up
   * - several steps
     - D' just below, at and above each of T1 to T7 in both directions with M = 7, 4, 1 and 0;
       thresholds out of order; a negative D' equal to a threshold
   * - multi-step saturation
     - offsets three and four steps from −128 and 127 moved by up to seven steps into the rail
   * - adoption
     - a retry success adopted, then refused with a stale epoch, after a write, while frozen and
       after a freeze that has ended; an adoption in the cycle of a write of the die, of a read of
       the die and of a read of another die
   * - random
     - 20,000 cycles of reads and successes near each die's offset, 20% at a random offset,
       10% erased and 10% failed, random page types, 15% of successes at a retry rung with the
       die's epoch 70% of the time, occasional writes and freezes, settings and thresholds
       redrawn every 400 cycles

.. list-table:: Last results
   :header-rows: 1

   * - target
     - cycles
     - outcome
   * - ``unit-trk-large``
     - 20,277
     - pass; 648,928 offset, disparity and epoch checks, 2,078 offset changes
   * - ``unit-trk-small``
     - 20,229
     - pass; 323,696 offset, disparity and epoch checks, 2,042 offset changes

``make model-rl-tracker`` checks the model's page-type table against the NAND model's Gray code
and a few hand-computed updates, steps, saturation and adoptions. ``make rl-tracker-drift``
measures the model on ``dv/model/tlc_channel.py``: one channel at each of four retention levels
(60, 120, 180 and 240 mV), 64 reads per die of random page type and wordline, every die starting
at offset 0, with ``TRACKER`` and ``TRACKER_STEP0`` to ``TRACKER_STEP2`` at their reset values
plus the enable. A read decodes when its raw errors are at most 2·10^−3 of its 35,616 bits, about
where the tier-1 model starts to fail in the tier-1 chapter. A page whose rung-0 read does not
decode climbs four retry rungs at base −2, −4, −6 and −8 (``LADDER`` at reset with the retry table
of the ladder tests) until one decodes, and that success is sent to the tracker as a retry
success with the epoch latched at rung 0. The measured figures are in the interface chapter.

The NAND model reads only the lower page at an odd number of levels, so a die sees a disparity on
about a third of its reads. The thresholds double from step to step because the error count of a
lower-page read roughly doubles with every step away from the best level. The ones term is shifted
by 4, which brings the noise of the data itself (a standard deviation of about 190 in 2·ones − n, 12
after the shift) well below T1, so only a large imbalance moves several steps, while the exact
corrected-bit term (weight 4) settles the last steps. On its own the step rule keeps 73.1% of the
counted reads within one step (``dv/model/rl_tracker.py --measure --no-retry``: 99.7%, 100.0%, 63.0%
and 29.7%), because a die far from its level decodes no read at rung 0 and its ones term stays small
against the thresholds. Adopting the offset of the retry rung that decodes brings such a die to
within one step of its level at once.
