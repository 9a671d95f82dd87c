Interface
=========

Celestite-LDPC is one synchronous block. Every port is sampled on the rising edge of ``i_clk``,
and ``i_rst_n`` is a synchronous active-low reset of the whole block. Firmware programs it through
APB4, places descriptors in submission rings in buffer memory and reads completions from a
completion ring, all reached through one AXI4 manager. Each NAND channel has a read-request port,
a read-data stream and an encoded-data stream.

Two builds exist. The build is chosen at compile time by the ``CEL_SMALL`` define (file lists
``rtl/cel_large.f`` and ``rtl/cel_small.f``).

.. list-table:: Build parameters
   :header-rows: 1

   * - parameter
     - large
     - small
   * - circulant size Z
     - 256
     - 128
   * - tier-1 engines
     - 4
     - 1
   * - channels ``NUM_CHANNELS``
     - 4
     - 2
   * - AXI data width ``AXI_DATA_W``
     - 256
     - 128
   * - frames per 4 KiB sector
     - 1
     - 2
   * - hard-read frame slots
     - 16
     - 4
   * - recovery frame slots
     - 8
     - 2
   * - job slots
     - 256
     - 32

Ports
-----

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``i_clk``
     - in
     - 1
     - clock, 425 MHz target
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero

.. list-table:: APB4 completer
   :header-rows: 1

   * - port
     - dir
     - width
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
   * - ``i_paddr``
     - in
     - 16
   * - ``i_pwdata``
     - in
     - 32
   * - ``i_pstrb``
     - in
     - 4
   * - ``i_pprot``
     - in
     - 3
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1 each
   * - ``o_prdata``
     - out
     - 32

Every transfer takes one wait state: ``o_pready`` is asserted in the second cycle of the access
phase. ``i_pstrb`` must be all ones on writes, and a write with a partial strobe is refused with
``o_pslverr``. ``i_pprot`` is ignored.

.. list-table:: AXI4 manager
   :header-rows: 1

   * - channel
     - signals
   * - write address
     - ``o_axi_awvalid``, ``i_axi_awready``, ``o_axi_awid[3:0]``, ``o_axi_awaddr[63:0]``,
       ``o_axi_awlen[7:0]``, ``o_axi_awsize[2:0]``, ``o_axi_awburst[1:0]``, ``o_axi_awcache[3:0]``,
       ``o_axi_awprot[2:0]``, ``o_axi_awlock``
   * - write data
     - ``o_axi_wvalid``, ``i_axi_wready``, ``o_axi_wdata[AXI_DATA_W-1:0]``,
       ``o_axi_wstrb[AXI_DATA_W/8-1:0]``, ``o_axi_wlast``
   * - write response
     - ``i_axi_bvalid``, ``o_axi_bready``, ``i_axi_bid[3:0]``, ``i_axi_bresp[1:0]``
   * - read address
     - ``o_axi_arvalid``, ``i_axi_arready``, ``o_axi_arid[3:0]``, ``o_axi_araddr[63:0]``,
       ``o_axi_arlen[7:0]``, ``o_axi_arsize[2:0]``, ``o_axi_arburst[1:0]``, ``o_axi_arcache[3:0]``,
       ``o_axi_arprot[2:0]``, ``o_axi_arlock``
   * - read data
     - ``i_axi_rvalid``, ``o_axi_rready``, ``i_axi_rid[3:0]``, ``i_axi_rdata[AXI_DATA_W-1:0]``,
       ``i_axi_rresp[1:0]``, ``i_axi_rlast``

Bursts are INCR with full-width beats (``axsize`` = log2 of the bus width in bytes), at most 16
beats, and never cross a 4 KiB boundary. ``axcache`` is 0011 (normal, bufferable), ``axprot`` is
000 and ``axlock`` is 0. Write data is issued in address order and never ahead of its address by
more than one burst. The block never waits for ``i_axi_awready``, ``i_axi_wready`` or
``i_axi_arready`` before it raises the matching valid, and a subordinate may wait for the valid
before it raises its ready. Once a write beat is taken, the next beat of its burst is presented
in the following cycle whenever its data is at hand. Reads may be outstanding on several IDs at once, and read data of different
IDs may interleave at burst granularity. A response of SLVERR or DECERR on any beat fails the
operation that caused it (see `Errors, aborts and timeouts`_). An EXOKAY response is treated as OKAY.

.. list-table:: Per-channel ports, each a packed array indexed by channel
   :header-rows: 1

   * - port
     - dir
     - width per channel
     - description
   * - ``o_rreq_valid``, ``i_rreq_ready``
     - out, in
     - 1
     - read-request handshake
   * - ``o_rreq_id``
     - out
     - 8
     - request id, echoed in ``i_rd_tid``
   * - ``o_rreq_die``
     - out
     - 3
     - die on the channel
   * - ``o_rreq_page``
     - out
     - 32
     - page address, ``cel_page_t``
   * - ``o_rreq_offset``
     - out
     - 8
     - signed read-level offset in steps
   * - ``o_rreq_soft``
     - out
     - 2
     - soft-read count 0 to 2
   * - ``i_rd_tvalid``, ``o_rd_tready``
     - in, out
     - 1
     - read-data stream handshake
   * - ``i_rd_tdata``
     - in
     - 64
     - read data, transmitted bit 64k+i in bit i of beat k
   * - ``i_rd_tlast``
     - in
     - 1
     - last beat of a plane
   * - ``i_rd_tid``
     - in
     - 8
     - request id of the plane
   * - ``i_rd_tuser``
     - in
     - 3
     - bits [1:0] plane index, bit 2 read error
   * - ``o_wr_tvalid``, ``i_wr_tready``
     - out, in
     - 1
     - encoded-data stream handshake
   * - ``o_wr_tdata``
     - out
     - 64
     - codeword, transmitted bit 64k+i in bit i of beat k
   * - ``o_wr_tkeep``
     - out
     - 8
     - byte enables, all ones except on the last beat
   * - ``o_wr_tlast``
     - out
     - 1
     - last beat of a codeword
   * - ``o_wr_tuser``
     - out
     - 36
     - bits [31:0] page and bits [34:32] die, constant over the packet; bit 35 poison, which
       can be set on the last beat only

The page address (``cel_page_t``) is ``block`` in bits [15:0], ``wordline`` in [25:16],
``page_type`` in [27:26] (0 lower, 1 middle, 2 upper), ``unit`` in [30:28] (codeword position in
the physical page) and ``frame`` in bit 31. Firmware leaves ``frame`` at zero in descriptors. The
small build sets it to 1 for the second frame of a sector.

A plane is the sequence of beats from the first beat after a ``TLAST`` (or after reset) to the next
``TLAST``. Each plane carries ``n_tx`` bits, packed as on the encoded-data stream. A request with
soft-read count s returns 1 + s planes in order, with plane indices 0 to s. The channel sequencer
returns the planes of its requests in request order.

The encoded-data stream carries one codeword per packet. Once a packet has started it is never cut
short, because AXI4-Stream does not allow a valid beat to be withdrawn. A packet whose last beat
has ``TUSER`` bit 35 (poison) set holds a word that the output buffer could not correct, and must
not be programmed.

Reset
-----

While ``i_rst_n`` is low the block accepts no transfer on any port. The ready outputs
(``o_pready``, ``o_axi_rready``, ``o_axi_bready`` and ``o_rd_tready``) are low in every cycle in
which ``i_rst_n`` is low. The valid outputs (``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_arvalid``, ``o_rreq_valid`` and ``o_wr_tvalid``) and ``o_irq`` come from registers with a
synchronous reset, so they are low from the first rising edge of ``i_clk`` with ``i_rst_n`` low
and stay low until reset ends. Before that first edge their value is undefined, which is harmless
because every partner shares the reset and takes no transfer while it is in reset.

Every register returns to its reset value, every ring is disabled, every code is disabled with an in-use count of zero, and every job is
forgotten without a completion. Contents of the code table entries, of the LLR and retry tables and
of the frame buffer are not reset, and firmware must rewrite them before use. The channel
sequencers and the buffer-memory interconnect share this reset, so nothing issued before the
reset is answered after it. The block accepts an APB access, and starts fetching a ring enabled by
firmware, from the first cycle after ``i_rst_n`` rises.

Register map
------------

Registers are 32 bits wide. RW registers read back what was written, masked to their fields. A
write to a read-only register, an access to an unmapped or misaligned address, a write of a value
outside a field's stated range and the other cases named below end with ``o_pslverr`` asserted
and change nothing. Reads of write-only registers return zero. Reserved bits read as zero. When a
W1C clear and a new event meet on one ``IRQ_STATUS`` bit in the same cycle, the bit stays set.

.. list-table:: Global registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43454C31
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - 0x3481_5448, small 0x1252_4217
     - [3:0] log2 Z, [7:4] tier-1 engines, [11:8] channels, [15:12] log2 AXI bytes,
       [19:16] frames per sector, [23:20] log2 job slots, [27:24] log2 hard-read slots,
       [31:28] log2 recovery slots
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] host ring enable, [1] GC ring enable, [2] completion ring enable
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x8
     - [0] host ring halted, [1] GC ring halted, [2] completion ring halted, [3] idle,
       [24:16] jobs active
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] completion posted, [1] host ring fatal, [2] GC ring fatal, [3] completion ring fatal,
       [4] code refused, [5] ECC corrected, [6] ECC uncorrectable, [7] miscorrection detected,
       [8] error log not empty, [9] error log overflow
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x018
     - ``ABORT_TAG``
     - WO
     - 
     - [15:0] tag; aborts every job in flight with this tag
   * - 0x01C
     - ``ABORT_CHAN``
     - WO
     - 
     - [NUM_CHANNELS-1:0] aborts every job in flight on the channels set
   * - 0x020
     - ``FLUSH``
     - WO
     - 
     - [0] write 1 to abort every job in flight
   * - 0x024
     - ``CHAN_RESET``
     - WO
     - 
     - [NUM_CHANNELS-1:0] empties the read side of the channel ports set
   * - 0x028
     - ``TIMEOUT_PRESCALE``
     - RW
     - 0x1000
     - [15:0] clock cycles per timeout tick, minus one
   * - 0x02C
     - ``TIMEOUT_HOST``
     - RW
     - 0
     - [15:0] host job timeout in ticks, 0 disables
   * - 0x030
     - ``TIMEOUT_GC``
     - RW
     - 0
     - [15:0] GC job timeout in ticks, 0 disables
   * - 0x034
     - ``GC_GUARD``
     - RW
     - 8
     - [7:0] host descriptors fetched in a row while GC work waits before one GC descriptor is
       taken; with 0 the rings alternate, GC first. Also the share of tier-1 passes between host
       and GC first reads, see `Read jobs`_
   * - 0x038
     - ``CHAN_CREDITS``
     - RW
     - 32
     - [5:0] read requests outstanding per channel, 1 to 63

``STATUS.idle`` is set when no job is active and no AXI transaction is outstanding.
``IRQ_STATUS`` bit 8 is set in every cycle in which the error log holds an entry, so clearing it
takes effect only once the log has been emptied. Bit 9 is set whenever an event is dropped.

.. list-table:: Ring registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x100, 0x104
     - ``HSQ_BASE_LO``, ``HSQ_BASE_HI``
     - RW
     - 0
     - host submission ring base; bits [5:0] of LO are zero
   * - 0x108
     - ``HSQ_SIZE``
     - RW
     - 2
     - [3:0] log2 of the entry count, 2 to 12
   * - 0x10C
     - ``HSQ_TAIL``
     - RW
     - 0
     - [11:0] producer index, written by firmware (doorbell)
   * - 0x110
     - ``HSQ_HEAD``
     - RO
     - 0
     - [11:0] consumer index, advanced by the block as descriptors are fetched
   * - 0x120 to 0x130
     - ``GSQ_*``
     - 
     - 
     - GC submission ring, same layout as 0x100 to 0x110
   * - 0x140, 0x144
     - ``CQ_BASE_LO``, ``CQ_BASE_HI``
     - RW
     - 0
     - completion ring base; bits [3:0] of LO are zero
   * - 0x148
     - ``CQ_SIZE``
     - RW
     - 2
     - [3:0] log2 of the entry count, 2 to 12
   * - 0x14C
     - ``CQ_HEAD``
     - RW
     - 0
     - [11:0] consumer index, written by firmware
   * - 0x150
     - ``CQ_TAIL``
     - RO
     - 0
     - [11:0] producer index, advanced by the block as completions are written

A write to a base or size register of an enabled ring, a size outside 2 to 12, a size that would
leave the ring's head or tail at or above the new entry count, or an index at or above the ring
size ends with ``o_pslverr``. Clearing a ring's enable bit stops new fetches (or
new completion writes) after the transactions already issued. Writing 1 to a clear enable bit
resumes the ring at its current indices and clears its halted bit. A halted ring keeps its enable
bit set, so firmware resumes it by writing 0 and then 1.

.. list-table:: Decode and recovery registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x200
     - ``T1_CTRL``
     - RW
     - 0x0000_0504
     - [2:0] k, 1 to 4; [5:4] β select, β = 2^-(1+field); [10:8] NDS scale select
   * - 0x204
     - ``T1_ITER_CAP``
     - RW
     - 16
     - [7:0] tier-1 pass limit, 1 to 255
   * - 0x208
     - ``T1_SEED``
     - RW
     - 0x1
     - [31:0] seed of the tier-1 threshold generators
   * - 0x20C
     - ``T2_CTRL``
     - RW
     - 0x0000_4114
     - [7:0] tier-2 iteration limit; [9:8] relaxed m, 1 to 3; [15:12] normalization
   * - 0x210
     - ``ERASED_THRESHOLD``
     - RW
     - 0
     - [15:0] ones count per frame at or above which a read is judged erased, 0 disables
   * - 0x214
     - ``SKIP_THRESHOLD``
     - RW
     - 0x0002_0000
     - [15:0] syndrome weight at or above which a first read goes to tier 2, 0 disables;
       [20:16] hard-read slots that may wait for tier 2 at once, 1 to the hard-read slot count
   * - 0x218
     - ``LADDER``
     - RW
     - 0x0000_2424, small 0x0000_2224
     - [3:0] retries R, 0 to 15; [5:4] soft-read count 1 or 2; [11:8] recovery jobs in flight,
       1 to the recovery slot count; [15:12] per-channel share of recovery slots, 1 to the
       recovery slot count
   * - 0x21C
     - ``TRACKER``
     - RW
     - 0x0F44_0040
     - [15:0] threshold T1 of one step; [16] tracker enable; [19:17] corrected-bit weight shift
       c; [23:20] ones-count shift s; [24] ones-count term enable; [27:25] maximum step M, 0 to 7
   * - 0x220
     - ``TRACKER_STEP0``
     - RW
     - 0x0100_0080
     - [15:0] threshold T2 of two steps; [31:16] threshold T3 of three steps
   * - 0x224
     - ``TRACKER_STEP1``
     - RW
     - 0x0400_0200
     - [15:0] threshold T4; [31:16] threshold T5
   * - 0x228
     - ``TRACKER_STEP2``
     - RW
     - 0x1000_0800
     - [15:0] threshold T6; [31:16] threshold T7
   * - 0x22C
     - ``HARD_SHARE``
     - RW
     - 16, small 4
     - [4:0] hard-read slots one channel may hold at once, 1 to the hard-read slot count
   * - 0x400 + 4·(8·ch + die)
     - ``LLR_TABLE``
     - RW
     - none
     - eight 4-bit LLRs, entry i in bits [4i+3:4i], indexed by the read bits of the planes; ch
       below ``NUM_CHANNELS``, words of other channels are unmapped
   * - 0x500 + 4·i, i = 0 to 15
     - ``RETRY_TABLE``
     - RW
     - none
     - [7:0] signed offset of retry i, in steps
   * - 0x600 + 4·(8·ch + die)
     - ``RL_OFFSET``
     - RW
     - 0
     - [7:0] signed tracked read-level offset of the die; a write also clears its disparity and
       increments its epoch; ch below ``NUM_CHANNELS``, words of other channels are unmapped

Code table
----------

Eight codes are resident. Each has a dimension register, a control register and a window of 704
entries, one circulant each.

.. list-table:: Code registers, code c = 0 to 7
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x1000 + 0x20·c
     - ``CODE_DIMS``
     - RW
     - 0
     - [4:0] mb, [15:8] nb, [25:16] circulant count
   * - 0x1004 + 0x20·c
     - ``CODE_CTRL``
     - RW
     - 0
     - write: [0] enable. Read: [0] enabled, [1] loading, [2] refused, [7:4] refusal reason,
       [15:8] version, [24:16] in-use count
   * - 0x1008 + 0x20·c
     - ``CODE_ECC``
     - RW
     - 0
     - read: [7:0] corrected and [15:8] uncorrectable reads of the code's entries, each
       saturating at 255. Write: clears both counts
   * - 0x8000 + 0x1000·c + 4·e, e = 0 to 703
     - ``CODE_ENTRY``
     - RW
     - none
     - [7:0] shift, [15:8] block column, [19:16] block row

Entries are listed column-major: column ascending, and row ascending inside a column. Firmware
writes the dimensions and the entries while the code is disabled, then writes 1 to
``CODE_CTRL.enable``. The block then reads the entries in order, checks them and broadcasts them
to the private copy of every reader (encoder, precheck, output checker, each tier-1 engine and the
tier-2 engine), one entry per cycle. ``CODE_CTRL.loading`` is set meanwhile. The code becomes
enabled only when every reader has acknowledged the complete broadcast, so a job on the code can
never use a partly written copy. ``version`` then increments. When a check fails, the code stays
disabled, ``refused`` is set with its reason, and ``IRQ_STATUS.code refused`` is raised.

.. list-table:: Refusal reasons
   :header-rows: 1

   * - reason
     - condition
   * - 1
     - mb outside 8 to 16
   * - 2
     - nb above 160, or kb = nb − mb below 1
   * - 3
     - circulant count above 704
   * - 4
     - an entry out of order or out of range (row ≥ mb, column ≥ nb, a repeated row in a column)
   * - 5
     - the parity columns kb to nb − 1 do not have the dual-diagonal structure of the codec chapter
   * - 6
     - an information column with fewer than 3 or more than 5 circulants
   * - 7
     - an entry read from the table's own memory with an uncorrectable error

Writing 0 to ``CODE_CTRL.enable`` disables the code: later descriptors on it complete
``BAD_CODE``, and jobs already accepted run on with their copies. Writing 0 while the code is
loading ends its broadcast without enabling it. Writing 1 to an enabled code has no effect.
Writing 1 to a disabled code that is still in use enables it at once without a broadcast, because
every reader still holds its entries unchanged. Any accepted write to ``CODE_CTRL`` clears
``refused`` and its reason. When several checks fail, the reason given is that of the first
failure in entry order. When a column ends short at an entry that is itself out of order or out of
range, the reason is 4. Dimension failures (reasons 1 to 3) are found before any entry is sent. The in-use count is the number
of accepted jobs on the code that have not completed. A write to ``CODE_DIMS`` or ``CODE_ENTRY``
while the code is enabled, loading or in use, a write of 1 to ``enable`` while loading, and an
entry index at or above 704 end with ``o_pslverr`` and change nothing. Reads of ``CODE_ENTRY``
are always allowed, and one that finds an uncorrectable error ends with ``o_pslverr``. An entry
that was never written may read that way. Jobs on other codes are never disturbed by a code's rewrite or enable.

Rings
-----

Each ring is an array of ``2^SIZE`` entries at its base address. A ring is empty when head equals
tail and full when tail + 1 equals head modulo the size, so one entry is always left unused.

Firmware fills submission entries and then writes the tail index. The block fetches descriptors
in ring order, advances the head and takes each as a job. Host descriptors are preferred. When
both rings have work, at most ``GC_GUARD`` host descriptors are taken in a row before one GC
descriptor.

The block writes a completion entry at the completion tail and advances the tail. It never writes
into a full completion ring, and it waits until firmware advances ``CQ_HEAD``. The phase bit of
each entry is 1 on the first pass through the ring after reset and inverts on every wrap, so
firmware finds new entries without reading ``CQ_TAIL``. Completions are written in the order in
which jobs complete, which is not the submission order. ``IRQ_STATUS.completion posted`` is set
after each completion write has been acknowledged.

.. list-table:: Submission descriptor, 64 bytes, little-endian
   :header-rows: 1

   * - byte
     - field
     - description
   * - 0
     - ``opcode``
     - 1 write, 2 read
   * - 1
     - ``code_id``
     - code 0 to 7
   * - 2
     - ``channel``
     - channel, below ``NUM_CHANNELS``
   * - 3
     - ``die``
     - die, 0 to 7
   * - 4 to 5
     - ``tag``
     - echoed in the completion
   * - 6
     - ``meta_len``
     - metadata bytes per sector, 0 to 64, a multiple of 8
   * - 7
     - ``flags``
     - reserved, zero
   * - 8 to 11
     - ``page``
     - ``cel_page_t``, ``frame`` zero
   * - 12 to 15
     - reserved
     - 
   * - 16 to 23
     - ``data_addr``
     - 4 KiB of sector data, 32-byte aligned
   * - 24 to 31
     - ``meta_addr``
     - metadata, 32-byte aligned, ignored when ``meta_len`` is 0
   * - 32 to 39
     - ``soft_addr``
     - reads only: where the soft data of an uncorrectable sector is written, 32-byte aligned
   * - 40 to 63
     - reserved
     - 

A descriptor with an unknown opcode, a channel or die out of range, a ``meta_len`` above 64 or not
a multiple of 8, a misaligned address, or a payload that does not fit the code
(8·(data + metadata + 4) bytes above kb·Z per frame) completes ``BAD_DESCRIPTOR``. A descriptor
whose code is not enabled completes ``BAD_CODE``. Neither makes any data access. Tags are chosen by
firmware and should be unique among jobs in flight, because ``ABORT_TAG`` aborts every job in
flight that carries the tag.

.. list-table:: Completion entry, 16 bytes, little-endian
   :header-rows: 1

   * - byte
     - field
     - description
   * - 0 to 1
     - ``tag``
     - descriptor tag
   * - 2
     - ``status``
     - see below
   * - 3
     - ``flags``
     - [0] phase, [1] poison, [2] miscorrection detected, [3] refresh hint, [4] GC ring
   * - 4
     - ``rung``
     - last ladder rung used (reads), 0 for writes
   * - 5
     - ``iterations``
     - passes of the last decode, 0 for writes
   * - 6 to 7
     - ``corrected``
     - corrected bits, total
   * - 8 to 9
     - ``corrected_0to1``
     - bits read as 0 and corrected to 1
   * - 10 to 11
     - ``corrected_1to0``
     - bits read as 1 and corrected to 0
   * - 12 to 15
     - reserved
     - zero

.. list-table:: Status codes
   :header-rows: 1

   * - value
     - name
     - meaning
   * - 0
     - ``OK``
     - write: codeword fully sent on the channel. Read: data and metadata written with zero
       syndrome, passing CRC and OKAY responses
   * - 1
     - ``ERASED``
     - read of an erased page, no data written
   * - 2
     - ``UNCORRECTABLE``
     - ladder exhausted, soft data written, poison set
   * - 3
     - ``BAD_DESCRIPTOR``
     - descriptor refused, no data access
   * - 4
     - ``BAD_CODE``
     - code not enabled, no data access
   * - 5
     - ``BUS_ERROR``
     - AXI error on a payload read or a data write
   * - 6
     - ``TIMEOUT``
     - job timeout
   * - 7
     - ``ABORTED``
     - ``ABORT_TAG``, ``ABORT_CHAN`` or ``FLUSH``
   * - 8
     - ``ECC_ERROR``
     - two uncorrectable memory errors on one rung of a read, or one in a write job's memories
       or the job's table words, see `Memory errors`_

Write jobs
----------

A write job reads the sector data and metadata, adds the CRC, scrambles the payload and encodes it
as described in the codec chapter. The codeword is held in the channel's output buffer until it is
complete and error-free, and only then is it sent on the encoded-data stream with the die and page
in ``TUSER``. The job completes ``OK`` after the last beat has been accepted. If any payload read
returns an error, no beat of the codeword is sent and the job completes ``BUS_ERROR``. The small
build sends two packets for a sector, frame 0 first. The memory errors that end a write job
``ECC_ERROR`` are given in `Memory errors`_. Write jobs reach the encoder in acceptance order over
all channels, so a stalled encoded-data stream also holds back every later write job of the other
channels. A write job aborted or timed out while it waits still completes, and its slot is freed
as for any other job.

Read jobs
---------

A read job reads one page through the ladder of rungs below and writes the corrected sector data
and metadata to ``data_addr`` and ``meta_addr``. In the small build each of the two frames climbs
the ladder on its own, and the sector completes once, after both frames, with the worse outcome
(``OK`` < ``ERASED`` < ``UNCORRECTABLE`` < ``ECC_ERROR`` < ``BUS_ERROR``).

.. list-table:: Ladder
   :header-rows: 1

   * - rung
     - read request
     - decoder
   * - 0
     - hard read at the die's ``RL_OFFSET``, latched as the job's base
     - tier 1, or tier 2 on a syndrome-weight skip
   * - 1 to R
     - hard read at base + ``RETRY_TABLE[rung − 1]``
     - tier 1, or tier 2 on skip
   * - R + 1
     - soft read (``LADDER`` soft count) at the offset of the hard rung with the lowest syndrome
       weight
     - tier 2
   * - R + 2
     - none
     - tier 2 relaxed
   * - end
     - none
     - 4-bit LLRs written to ``soft_addr``, ``UNCORRECTABLE`` with poison

Offsets are signed steps. The base plus a retry entry, and every soft offset, saturate to the
range −128 to 127. The soft rung reads at the offset of the hard rung with the lowest syndrome
weight, the earliest one on a tie. Hard rungs whose read failed (read error, wrong length or an
uncorrectable frame-buffer word) take no part, and when every hard read failed the soft rung reads
at the base.

A rung succeeds only when the output checker finds a zero syndrome over the whole codeword and a
passing CRC, no uncorrectable buffer error touched the frame and every data write was answered
OKAY. A decode that converges but fails the re-check or the CRC sets the completion's
miscorrection flag and the ladder goes on. A zero-syndrome read whose CRC fails counts as a
detected miscorrection (the flag, a kind 1 entry with tier 0 and ``IRQ_STATUS`` bit 7), and the
ladder goes on as well. Data writes of a failed rung are never reported as a
success, and the rung that succeeds writes the data again in full.

The precheck judges each hard read before decoding. A ones count at or above
``ERASED_THRESHOLD`` completes the job ``ERASED`` with no data write. A zero syndrome sends the
read to the output checker without decoding. A syndrome weight at or above ``SKIP_THRESHOLD``
sends it to tier 2. At most ``SKIP_THRESHOLD[20:16]`` hard-read slots may wait for tier 2 at once; a
further skipped read frees its hard-read slot at once, and the job is queued for a recovery slot
and reads the page again there, so healthy reads never wait behind tier 2.

A rung-0 read holds a hard-read slot from the first beat of its plane until the plane has been
read for the last time, or is no longer needed. A channel holds at most ``HARD_SHARE`` hard-read
slots at once. A plane of a channel at its share waits for a slot of that channel to be freed,
even while other slots are free, and holds back the channel's read stream meanwhile. With the
reset value a channel may take every slot. A lower share keeps the first reads of one channel,
such as those of a weak die that wait long for a decoder, from holding the slots that the reads of
the other channels need, at the cost of the rate one channel reaches alone.

First reads of host jobs are decoded ahead of those of GC jobs. While GC first reads wait for
tier 1, a GC first read is taken once the tier-1 results of host first reads since the last GC
first read was taken add up to at least max(``GC_GUARD``, 1) times the passes of the last GC first
read decoded. This shares the engines' passes about ``GC_GUARD`` to 1 between host and GC first
reads, whether a GC frame converges at once or runs to ``T1_ITER_CAP``. When no host first read
waits, a GC first read is taken at once. Frames of later rungs are decoded ahead of both.

Read requests carry a request id that is a per-channel sequence number, incremented for every
request and cleared only by the block reset. The channel port matches each plane with its
outstanding requests by ``TID``: a plane of the oldest request is taken; a plane older than the
oldest request is dropped without effect; a plane of a newer outstanding request fails the
requests before it as read errors and is taken; a plane of no outstanding request is dropped.
A plane with the read-error bit, a wrong plane index or a wrong length fails its rung. At most
``CHAN_CREDITS`` requests are outstanding per channel. ``CHAN_RESET`` retires every outstanding
request of the channel in order as a read error, and the port accepts new requests once the last
one has retired. Request ids continue across it, so a plane of a retired request that arrives
later is dropped as an older one. It does not touch the encoded-data stream.

A frame that fails rung 0 takes a recovery slot, or waits for one in the recovery queue holding no
buffer, and keeps it through its later rungs. The slot is freed when that frame's own ladder has
ended and its writes have been answered, without waiting for the other frame of a small-build
sector, so the frames of two sectors can never hold each other's slots.
Each frame that holds a recovery slot counts once against ``LADDER[11:8]`` and against the share
``LADDER[15:12]`` of its channel. The queue is served in order, and its head waits until both
limits allow it a slot.

.. list-table:: Completion of a read job
   :header-rows: 1

   * - field
     - value of a frame
     - value of a small-build sector
   * - ``status``
     - the frame's outcome
     - the worse outcome of the two frames
   * - ``rung``
     - the last rung the frame used, R + 2 for an ``UNCORRECTABLE`` frame
     - the larger
   * - ``iterations``
     - passes of the decode on the frame's last rung, 0 when that rung did not decode
       (zero-syndrome bypass, erased page, failed read)
     - the larger
   * - ``corrected_0to1``, ``corrected_1to0``
     - the counts of the decode when the frame ends ``OK``, else 0
     - the sums

``corrected`` is ``corrected_0to1`` + ``corrected_1to0``, saturated at 0xFFFF. An ``ABORTED`` or
``TIMEOUT`` completion has the rung the read had reached (0 for a write or a job not yet handed
on), and zero iterations, counts, poison and miscorrection. In the small build ``HIST_CORRECTED``
counts the sector under the higher tier that decoded either frame, and poison is set when the
sector's status is ``UNCORRECTABLE`` or a soft-data write was refused.

The ``refresh hint`` flag of a completion is set when the sector ends ``OK`` and either its
corrected bits are at or above ``REFRESH.corrected`` or its rung is at or above ``REFRESH.rung``.
A field of 0 takes no part in the rule, so the flag stays clear after reset.

Read-level tracker
------------------

Each die has a signed read-level offset (``RL_OFFSET``), a signed disparity D and a 4-bit epoch,
all 0 after reset. Rung 0 of a read job reads at the die's offset, which is latched with the
die's epoch as the job's base. The tracker moves the offset from the reads and successes of rung
0, so that it follows retention drift, and adopts the offset of a retry rung that succeeds.

Only page types read at an odd number of levels add to D. The lower, middle and upper pages of a
TLC wordline are read at one, two and four levels, so only the lower page (``page_type`` 0) does.
On the middle and upper pages a uniform drift pushes the errors of their levels in opposite
directions, so their disparities carry no sign. Lower-page cells below the read level read 1, so
a surplus of ones or of 1-to-0 corrections means the level is too high, and the polarity of the
lower page is +1. The one offset of a die is applied to every page type.

Two events add to the disparity of a die, both only while ``TRACKER.enable`` is set and only when
the offset that the read used equals the die's offset at the time of the update:

.. list-table:: Tracker terms
   :header-rows: 1

   * - event
     - term added to D
     - condition
   * - hard read with its precheck verdict
     - polarity × sign(2·ones − n) × (abs(2·ones − n) >> s), where n is the transmitted bit count of
       the frame and ones its ones count
     - ``TRACKER.ones enable`` set, verdict not erased, no read error, wrong length or
       uncorrectable buffer word
   * - successful decode of that read at rung 0
     - polarity × (``corrected_1to0`` − ``corrected_0to1``) × 2^c, saturated to ±131,071
     - the frame ends ``OK`` at rung 0

The shift of the ones term rounds toward zero for either sign. Both events of one die in one cycle
add both terms to D, giving D'. The step is the number of thresholds among T1 to TM that the
magnitude of D' exceeds, where M is ``TRACKER.max step``, T1 is ``TRACKER.threshold`` and T2 to T7
are held in ``TRACKER_STEP0`` to ``TRACKER_STEP2``. A step of 1 or more moves the offset by that
many steps, down for a positive D' and up for a negative one, saturating at −128 and 127, and clears
D. Otherwise D takes D', saturated to ±65,535 (only reachable with M = 0). The thresholds need not
be in order, because each one that is exceeded counts once.

A success at a retry rung (1 to R) adds no term. Its die's offset takes the offset that the rung
read at, and D is cleared, when ``TRACKER.enable`` is set and the epoch that the job latched with
its base equals the die's epoch. Otherwise the success changes nothing. The epoch of a die
increments, wrapping at 16, on every firmware write of its ``RL_OFFSET`` and, for every die, in
the cycle in which ``TRACKER.enable`` is cleared, so a write or a freeze after the job latched its
base refuses the adoption even when the tracker has been enabled again since. A job whose base was
latched a multiple of 16 epoch changes earlier is not told apart.

In one cycle and for one die a firmware write wins over an adoption, and an adoption wins over
the terms, which are then dropped. Reads judged erased or failed, reads that never reached a
verdict, and reads or rung-0 successes at an offset other than the die's current one (such as
retry reads, and reads issued before the offset last moved) never update the tracker. Clearing
``TRACKER.enable`` freezes every offset and disparity, while firmware writes still apply.

The reset values of ``TRACKER`` and ``TRACKER_STEP0`` to ``TRACKER_STEP2`` are the setting that
the model measured against the target below (T1 to T7 = 64, 128, 256, 512, 1,024, 2,048 and
4,096, M = 7, s = 4, c = 2, ones term on). The tracker itself is disabled after reset.

The model of the tracker is ``dv/model/rl_tracker.py``. Its target is an offset within one step of
the best level on 95% of drifted pages. The best level of a page is the offset with the fewest raw
bit errors for that page, found by sweeping every offset on the NAND model. On a tie any offset
with the fewest errors counts. Every read after the first 16 of its die counts.

.. list-table:: Tracker target in the model (``make rl-tracker-drift``, seed 11, 64 reads per die)
   :header-rows: 1

   * - retention
     - counted reads
     - within one step
     - retry offsets adopted
   * - 60 mV
     - 384
     - 99.7%
     - 5
   * - 120 mV
     - 384
     - 100.0%
     - 5
   * - 180 mV
     - 384
     - 99.5%
     - 13
   * - 240 mV
     - 384
     - 95.8%
     - 8
   * - all
     - 1,536
     - 98.8%
     - 31

Error log and statistics
------------------------

The error log is a FIFO of 32 events. Firmware reads the oldest entry from ``LOG_HEAD`` and
removes it by writing ``LOG_CTRL.pop``. A full log keeps its entries and drops new events, and
every dropped event is counted in ``LOG_DROPPED`` and raises ``IRQ_STATUS`` bit 9.

.. list-table:: Error log and statistics registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x700
     - ``LOG_STATUS``
     - RO
     - 0
     - [15:0] entries held, 0 to 32; [16] an event was dropped since the last clear
   * - 0x704
     - ``LOG_DROPPED``
     - RO
     - 0
     - [31:0] events dropped since the last clear, saturating
   * - 0x708
     - ``LOG_CTRL``
     - WO
     - 
     - [0] pop the oldest entry (no effect on an empty log); [1] clear ``LOG_DROPPED`` and
       ``LOG_STATUS[16]``
   * - 0x70C
     - ``REFRESH``
     - RW
     - 0
     - [15:0] corrected-bit threshold of the refresh hint; [23:16] rung threshold; 0 disables
       either
   * - 0x710
     - ``HIST_CLEAR``
     - WO
     - 
     - [0] clear the corrected-bit histograms; [1] clear the rung counts; [2] clear the refresh
       hint counts
   * - 0x714
     - ``COPY_BAD0``
     - RO
     - 0
     - bit c of each byte set while the copy of code c is bad: [7:0] encoder, [15:8] precheck,
       [23:16] output checker, [31:24] tier 2
   * - 0x718
     - ``COPY_BAD1``
     - RO
     - 0
     - the same for tier-1 engine e in [8e+7:8e]
   * - 0x720
     - ``LOG_HEAD0``
     - RO
     - 0
     - [3:0] kind, [7:4] detail, [9:8] tier, [12:10] channel, [15:13] die, [23:16] rung,
       [29:24] memory, [31] valid; zero when the log is empty
   * - 0x724
     - ``LOG_HEAD1``
     - RO
     - 0
     - [15:0] tag
   * - 0x728
     - ``LOG_HEAD2``
     - RO
     - 0
     - [31:0] page, ``cel_page_t``
   * - 0x740 + 4·r, r = 0 to 17
     - ``RUNG_COUNT``
     - RO
     - 0
     - [31:0] read results that ended at rung r, rung 17 also counting any higher rung: every
       result the sequencer returns, ``ABORTED`` and ``TIMEOUT`` included, at the rung reached. A
       read ended before it was handed on is not counted
   * - 0x800 + 4·(16·t + b), t = 0, 1
     - ``HIST_CORRECTED``
     - RO
     - 0
     - [31:0] sectors ending ``OK`` after a decode by tier t + 1 whose corrected bits fall in bin b
   * - 0x880 + 4·(8·ch + die)
     - ``REFRESH_COUNT``
     - RO
     - 0
     - [31:0] completions of the die with the refresh hint set; ch below ``NUM_CHANNELS``, words
       of other channels are unmapped

Counters saturate at 0xFFFF_FFFF. A clear and a count in the same cycle leave the counter at 1,
so no sector is lost to a clear. Bin 0 holds sectors with no corrected bit, and bin b from 1 to 15
holds 2^(b−1) to 2^b − 1 corrected bits, bin 15 also holding every larger count. A sector read
without a decode (zero-syndrome bypass) is counted in ``RUNG_COUNT`` only. Words of the window
0x700 to 0x8FF not listed above are unmapped.

Every event of the log carries its kind, a detail, the tier, channel, die, rung, tag and page of
the job it belongs to, and for an ECC or code-copy event the memory. Fields that do not apply to an
event are zero. The log records the channel, die, page and type of every job by its slot when the
job is handed to the sequencer or the encoder. A source that reports for a job gives its slot, and
the log takes the channel and die from that record and the tag from the job manager's table of the
slot. For the event that ends a job (a sector outcome or a job manager end) the page also comes
from the record, with ``frame`` 0. A job that ended before it was handed on has no record, and its
event carries channel, die and page 0.

Every entry names the job that raised its event. The tag, page, channel and die are those of the
job that held the slot when the event was raised, however long the event waits before it is
written to the log. To make this hold, a slot whose completion has been posted is not given to a
new descriptor until every event raised before the post has been written. The slot is held for 99
to 196 cycles after the post in the large build and for 69 to 136 cycles in the small build. The
slot of a job killed while it waits to be handed on is also held until the job has left its queue,
at most ``JOB_SLOTS`` + 1 cycles after the kill. The jobs-active count and ``STATUS.idle`` do not
count a held slot, so a descriptor can wait for a slot while the block reports fewer active jobs
than there are slots.

An event that a unit raises for a slot after the slot's completion was posted (for example from an
engine that is still stopping after an abort) is written with tag, channel, die and page 0 as long
as the slot has not been given to a new descriptor. Firmware can match such an entry to its job by
the kind, the memory and the time only. Once the slot has been given to a new descriptor, such an
event cannot be told apart from the new job's own events and carries the new job's fields.

Each failed job is logged once, by the unit that decides its status. The sequencer logs the read
jobs that end ``UNCORRECTABLE``, ``BUS_ERROR`` or ``ECC_ERROR`` on a rung, with the rung and tier
of the result. The job manager logs every write job that ends ``BUS_ERROR``, ``TIMEOUT``,
``ABORTED`` or ``ECC_ERROR``, every job that it ends ``TIMEOUT``, ``ABORTED`` or ``ECC_ERROR``
before a unit has it, and every read job that times out, is aborted or fails its table ECC in the
sequencer, with the rung the job had reached and tier 0. ``BAD_DESCRIPTOR`` and ``BAD_CODE``
completions are not logged.

.. list-table:: Log entry kinds
   :header-rows: 1

   * - kind
     - event
     - detail
     - source
   * - 1
     - detected miscorrection: a decode that converged but failed the re-check or the CRC
     - 0
     - sequencer, from the output checker's result
   * - 2
     - sector ``UNCORRECTABLE``
     - 0
     - sequencer result
   * - 3
     - corrected ECC error
     - 0
     - every protected memory
   * - 4
     - uncorrectable ECC error
     - 0
     - every protected memory
   * - 5
     - read error of a rung's plane
     - 1 read-error bit or wrong plane index, 2 wrong length
     - sequencer, channel port
   * - 6
     - ``BUS_ERROR``
     - 0 read job, 1 write job
     - sequencer result (read jobs), job manager (write jobs)
   * - 7
     - ``TIMEOUT``
     - 0 read job, 1 write job
     - job manager
   * - 8
     - ``ABORTED``
     - 0 read job, 1 write job
     - job manager
   * - 9
     - sector ``ECC_ERROR``
     - 0
     - sequencer result (frame buffer), job manager (its tables)
   * - 10
     - syndrome-weight skip of a hard read
     - 0 decoded by tier 2, 1 read again in a recovery slot
     - sequencer
   * - 11
     - soft-data write answered SLVERR or DECERR
     - AXI response
     - sequencer
   * - 12
     - code copy marked bad, once per code each time the copy becomes bad
     - code number
     - the reader holding the copy, memory named

A request retired by ``CHAN_RESET``, or failed by a plane of a newer request, fails its rung
without an entry.

.. list-table:: Memory of an ECC or code-copy event
   :header-rows: 1

   * - memory
     - protected memory
   * - 0 + i
     - frame buffer, read stream i (0 precheck, 1 output checker, 2 soft combiner, 3 + e tier-1
       engine e)
   * - 12
     - code table entries
   * - 13, 14, 15
     - tier-2 APP, message and hard-decision memories
   * - 16, 17, 18, 19
     - code copy of the encoder, the precheck, the output checker and tier 2
   * - 20, 21
     - tier-2 edge FIFO and replay queue
   * - 24 + e
     - code copy of tier-1 engine e
   * - 32 + e, 40 + e
     - tier-1 engine e edge state memory, and its frame memory of channel bits and decisions
   * - 44, 45, 46
     - sequencer context, state and hold tables
   * - 48 + c
     - sequencer pending reads of channel c
   * - 56
     - encoder output buffers
   * - 57, 58
     - job manager stored jobs and time stamps

The tier of an event is 0 when nothing was decoded, 1 or 2 for the tier that decoded the frame or
owns the memory. The tier of an ``UNCORRECTABLE`` event is that of the last rung's decode, 0 when
that rung decoded nothing (a failed soft read). A frame-buffer event has the tier of the stream's reader (1 for a tier-1 engine,
2 for the soft stream, 0 for the precheck and the output checker). The rung is the rung of the job
when the event happened. Events of the sequencer carry the channel, die, page (with ``frame``) and
rung of their frame, a tier-2 memory event (memories 13 to 15, 20 and 21) those of the frame that
tier 2 holds, and a frame-buffer event those of the frame whose plane the word belongs to. An event
of a code copy (kinds 3, 4 and 12) carries the job that read the word: the write job for the
encoder's copy, the frame checked for the copies of the precheck and the output checker, the frame
set up or decoded by the engine for a tier-1 engine's copy, and the frame that tier 2 holds for
tier 2's copy.

``IRQ_STATUS`` bit 5 is set in every cycle in which a source reports a corrected ECC event, and
bit 6 in every cycle in which a source reports an uncorrectable one, including events that the log
drops when full. A frame-buffer word of the soft data read with an uncorrectable error also sets
bit 6, as described below.

Soft data
---------

A frame that ends ``UNCORRECTABLE`` after its relaxed rung leaves its soft data at ``soft_addr``,
one 4-bit LLR for each of its n_tx transmitted bits (codec chapter), n_tx/2 bytes in all. The LLR
of a bit is entry i of the ``LLR_TABLE`` of the job's channel and die, unchanged, where bit p of i
is the bit as read in plane p of the frame's soft read (rung R + 1), and 0 for a plane above the
soft-read count. A frame whose soft read failed (a plane with a read error or a wrong length)
reaches no relaxed rung and writes no soft data, and it ends ``UNCORRECTABLE`` with poison and
``rung`` R + 2. Transmitted
bit j, numbered as on the read-data stream, is placed in byte ⌊j/2⌋ from the start of the frame's
soft data, in bits [3:0] when j is even and in bits [7:4] when j is odd. In the small build frame 0
is written at ``soft_addr`` and frame 1 directly after it at ``soft_addr`` + n_tx/2, so a sector
takes n_tx bytes. Every byte of that range is written, and no byte outside it.

The soft data is written after the relaxed rung has failed, through the output checker, and the
frame keeps its recovery slot until the write has been answered. The frame ends
``UNCORRECTABLE`` with poison once every soft-data write has been answered OKAY.
When any of them is answered SLVERR or DECERR, the frame ends ``BUS_ERROR`` instead, with poison
set and ``rung`` R + 2, and the bytes at ``soft_addr`` are undefined. A word of the soft data read
with an uncorrectable frame-buffer error is written as it was read and raises the ECC
uncorrectable bit of ``IRQ_STATUS``, and the frame still ends ``UNCORRECTABLE``.

Memory errors
-------------

The frame buffer, the tier-2 memories, the code table's entries, the code copies of the
encoder, the precheck, the output checker, tier 2 and the tier-1 engines, the sequencer's tables,
and every FIFO held in a RAM (among them the sequencer's pending reads in the large build) store
SECDED check bits with every 64-bit group of a word. A single flipped bit in a group is corrected
on every read and changes no result.

An entry of the code table that cannot be corrected stops the broadcast that reads it. The code
stays disabled and is refused with reason 7, which raises ``IRQ_STATUS`` bit 4, and no reader
commits the partial list. A ``CODE_ENTRY`` read of the entry ends with ``o_pslverr``. Firmware
repairs the entry by writing it again. ``CODE_ECC`` counts the corrected and the uncorrectable
reads of each code's entries.

A reader's copy of a code becomes bad at the first read of a word that cannot be corrected and
stays bad until the code is broadcast again. That read is logged once as an uncorrectable ECC
error (kind 4) and once as the marking (kind 12). Later reads of the bad code, of the damaged word
or of any other, are not logged until the code is broadcast again. Every frame that the precheck
or the output checker checks against a bad copy fails, even one that does not read the damaged
word, and so does every frame that tier 1 or tier 2 decodes on it:

.. list-table:: Frames on a bad code copy
   :header-rows: 1

   * - copy
     - outcome of the attempt
   * - precheck
     - fails as one with an uncorrectable frame-buffer word, so on rung 0 the rung is read again,
       and a second failure ends the frame ``ECC_ERROR``
   * - output checker
     - the checker result has ``ecc_fail`` and never ``success``. A bypassed frame then follows
       the rule of the precheck row, and a decoded frame moves on to its next rung
   * - tier-1 engine
     - the decode ends without convergence, and the frame moves on to its next rung. The copy of
       each engine goes bad on its own, so only frames decoded by that engine fail
   * - tier 2
     - the decode ends with ``ecc_fail``, which fails the attempt, and the ladder goes on. The
       decode that finds the damaged word fails once it reaches the layer that needs the word

The encoder's copy goes bad in the same way, and every write job on a bad copy completes
``ECC_ERROR`` without sending a beat. The copy is repaired by the next broadcast of its code.
Firmware starts it by writing 0 and then, once the in-use count of the code is zero, 1 to
``CODE_CTRL.enable``.

The outcome of a word of the encoder's output buffers, the job manager's tables or the sequencer
that cannot be corrected is given below. A read job whose sequencer word is bad ends
``ECC_ERROR`` with ``poison`` and ``miscorrection`` clear and zero counts, after every unit that
held one of its frames has let it go.

.. list-table:: Jobs and table words that cannot be corrected
   :header-rows: 1

   * - memory
     - outcome
   * - encoder output buffer
     - the packet is sent whole with poison on its last beat, every later packet of the sector
       too, and the job completes ``ECC_ERROR`` after its last beat
   * - stored job of the job manager
     - the job is never started and completes ``ECC_ERROR``
   * - time stamp of the job manager
     - the job is stopped as by an abort and completes ``ECC_ERROR``
   * - sequencer context, state or hold table word of a read job
     - the job is stopped as by an abort and completes ``ECC_ERROR``
   * - sequencer pending read of a read job
     - the job completes ``ECC_ERROR`` without its read, once the reads queued behind it on its
       channel have been issued

The tier-1 edge memory and its channel and decision memory store one parity bit per 64 data bits.
A parity error found while a frame is decoded ends that attempt without convergence, and the
ladder goes on. Every corrected or uncorrectable word is logged, except the later reads of a bad
code copy, see the error log.

Errors, aborts and timeouts
---------------------------

A job's timeout counts ticks from the cycle its descriptor is accepted. An abort, a flush or a
timeout ends a job only at a point where no unit holds it any more and every AXI transaction it
issued has responded. The completion is then written with ``ABORTED`` or ``TIMEOUT``. This keeps a
late write from landing in a buffer that firmware has already reused. For a write job the point is
reached before the first beat of its first codeword is presented on the channel, and no codeword of
the job is then sent. Once the first beat has been presented the job can no longer be aborted or time out: it
completes ``OK`` after the last beat. An abort or timeout that meets a job whose completion is
already queued has no effect. A job completes exactly once.

A read job that is aborted or times out on any rung has its completion queued within
``JOB_SLOTS`` + 5·147·R + 100 cycles, 9,911 in the large build and 6,012 in the small one, where R
is the number of frame-buffer requesters (13 and 8). The count starts at the latest of the abort
or timeout, the report of a plane of the job that was in transfer on its channel, and the response
to every AXI write the job issued. Drops are taken one per cycle, so a drop waits at most
``JOB_SLOTS`` cycles. The precheck then holds the longest work, four jobs ahead of the frame and
its own, each a plane of at most 147 words that the frame buffer reads within 147·R cycles. Tier 1
and tier 2 end a stopped frame at the end of its load, which is one such plane. A frame whose
soft data is being written ends after its last column, which is again one such plane. A frame that waits
for tier 2 or for a recovery slot ends when it reaches the head of its queue, which adds the
frames ahead of it in that queue to the bound.

An AXI error on a descriptor fetch halts that ring and raises its fatal bit. The ring's head
stays on the descriptor whose fetch failed, which is fetched again when the ring resumes. An AXI error on a
completion write halts the completion ring and raises its fatal bit, and the entry is written
again when firmware re-enables the ring. Entries written behind the failed one may already hold
their new phase. Firmware consumes in ring order, so it stops at the failed entry until the ring
is re-enabled.

Ordering
--------

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - case
     - outcome
   * - APB write to a code's entries while a job on another code is in flight
     - accepted; the other code is untouched
   * - APB write to an entry or the dimensions of an enabled, loading or in-use code
     - ``o_pslverr``, nothing changes
   * - doorbell for a job on a code that is still loading
     - the job completes ``BAD_CODE``; a code counts as enabled only after its broadcast
   * - two jobs on one channel
     - codewords leave in the order the encoder finishes them, which is the order the jobs were
       accepted
   * - completion of a job and its abort in the same cycle
     - the completion stands, the abort has no effect
   * - ``ABORT_TAG`` and ``FLUSH`` written back to back
     - each job is aborted at most once and completes once
   * - firmware advancing ``CQ_HEAD`` while the ring is full
     - the block issues the next completion write within four cycles of the register write
