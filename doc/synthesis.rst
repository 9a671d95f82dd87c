Synthesis
=========

The design is synthesized with the stock OpenROAD flow scripts on the ASAP7 platform and timed
at the slow corner against the 425 MHz clock (2,353 ps). The flow reads the RTL through its slang
frontend, maps every RAM wrapper above 4,096 bits onto the platform's SRAM and register-file
macros, and writes a hierarchical gate-level netlist. OpenSTA then times that netlist with the
block's constraints.

Each unit of an engine is a synthesis run of its own, so that several run side by side and no
single Yosys process holds a whole engine. An engine is then synthesized with its units as black
boxes (``SYNTH_BLACKBOXES``), and its timing run reads the unit netlists ahead of the engine
netlist, so that linking puts the gates of every unit under its instance and the paths between
units are timed. The same timing run writes a Liberty timing model of the engine at each corner
(``write_timing_model``). ``cel_top`` is synthesized with both engines as black boxes, and its
timing run reads the engine models as cell libraries, so every path into and out of every engine
instance is timed against the engine's own port timing. A model also keeps the top's run small,
because four linked large-build engines would not fit in the memory of the build machine.

.. list-table:: Runs of one build
   :header-rows: 1

   * - run
     - design
     - black boxes
     - timing run links
   * - unit
     - one unit of ``T1_UNITS`` or ``T2_UNITS`` (``syn/units.mk``)
     -
     -
   * - engine
     - ``cel_t1_engine`` or ``cel_t2_engine``
     - its units
     - the unit netlists
   * - top
     - ``cel_top``
     - ``cel_t1_engine``, ``cel_t2_engine``
     - the engine timing models

A black box takes the port widths of its module's default parameters, so a unit that the engine
instances with other parameter values cannot be a black box. ``cel_t2_bypass`` (one reader) and
the ``cel_t2_ecc_ram`` memories of tier 2 are therefore synthesized inside the tier-2 engine run.
Yosys writes the parameters of each black-box instance, which the Verilog reader of OpenSTA does
not take, and ``syn/link_units.py`` cuts them from the netlist and lists the instances. The
timing run stops when one of them has no cell or no timed endpoint.

The synthesis is hierarchical (``SYNTH_HIERARCHICAL`` = 1). Every module whose estimated size is
above ``SYNTH_MINIMUM_KEEP_SIZE`` = 1,000 NAND2 equivalents stays a module of its own, and smaller
ones are flattened into their parent. ABC maps one kept module at a time. The engine units use
ABC's area script (``ABC_AREA`` = 1) and the top uses the speed script. On one lane group of
``cel_t1_vn`` (42,295 mapped cells) the area script took 59 s and the speed script six to eight
minutes, and the area mapping had a longest path of 1,090 ps, well inside the clock. Note that
the slang frontend makes one module per instance, so a repeated instance inside a run is
synthesized once per copy.

Running the flow
----------------

``FLOW_HOME`` must point to the ``flow`` directory of the OpenROAD flow scripts. Every run writes
its logs, reports and netlist under ``build/syn/<t1, t2 or top>/``, and the wall time of its
synthesis and timing steps under ``build/syn/times/``.

.. list-table:: Make targets
   :header-rows: 1

   * - target
     - runs
   * - ``make synth``
     - every unit, engine and top run of both builds, ``SYN_JOBS`` (3) at a time, then
       ``syn/read_reports.py``
   * - ``make -C syn synth-t1``
     - the unit named by ``T1_UNIT`` alone, or with ``T1_UNIT`` = ``cel_t1_engine`` (default) the
       engine and its unit runs, in the build ``T1_BUILD`` (small by default, ``CEL_SMALL``, or
       large)
   * - ``make -C syn synth-t2``
     - the same for ``T2_UNIT`` and ``T2_BUILD`` (large by default)
   * - ``make -C syn synth-top``
     - ``cel_top`` of ``TOP_BUILD`` (large by default) with both engines and their units
   * - ``make -C syn netlist-t1``, ``netlist-t2``, ``netlist-top``
     - the synthesis step of one run, without its timing
   * - ``make -C syn flops-t2``
     - flip-flop bits of ``cel_t2_engine`` as written, counted by Yosys before mapping
   * - ``make -C syn cells-t1-checks``
     - Yosys generic cells of ``cel_t1_checks`` alone

``T1_UNIT`` may also name a module below the units (``cel_t1_check_row``), which then runs alone
with its default parameters. ``NUM_CORES`` (4) sets the threads of the timing run, and Yosys runs
on one core.

The timing run ``syn/sta.tcl`` loads the netlist with the Liberty files of both corners (``WC``
and ``BC``) and reports the worst setup and hold paths, the total negative slack, the instance
count and the macro count per type. Before placement the reset net has no buffer tree, so it sets
a false path from ``i_rst_n`` and times the data pins only. The constraint file itself carries no
exception, and the layout times the reset paths. The run writes these files to its report
folder.

.. list-table:: Timing reports
   :header-rows: 1

   * - file
     - contents
   * - ``synth_sta_endpoints.txt``
     - every failing setup endpoint with its slack
   * - ``synth_sta_all_endpoints.txt``
     - every setup endpoint with its slack
   * - ``synth_units.txt``
     - the whole run in the first row, then per unit, one and two levels below the design:
       instances, flip-flops, standard-cell area, macro area (outlines from the LEF views,
       without halo), worst setup slack of the endpoints inside the unit and macros by type. An
       engine model is listed as a macro of type ``(model)``
   * - ``synth_detail.txt``
     - top only: instances, flip-flops, worst setup slack and endpoint count of the deeper
       modules in ``TOP_DETAIL_UNITS``, matched by instance path (a flattened module keeps its
       path in the names of its registers)
   * - ``model_WC.lib``, ``model_BC.lib``, ``model.lef``
     - engine only, in the results folder: the timing model at each corner and an abstract with
       its pins, which OpenROAD needs to link an instance

The timing run fails when a line of the endpoint report is neither a header nor an endpoint
with its slack, when no endpoint is read, and when a unit or model instance that the run links
has no cell or no timed endpoint. ``syn/read_reports.py`` reads the unit summaries of every run
of both builds, the instance lists and the wall times, and prints the tables of this chapter. It
fails on a missing report, row or wall time, on a line it cannot parse, and when the whole design
of either build has negative setup slack. The whole design's slack is the lower of the top run
(with every path into and out of the engines) and the engine runs (every path inside them).

Constraints
-----------

``syn/constraint.sdc`` is shared by synthesis and layout. Times are in picoseconds.

.. list-table:: Port constraints
   :header-rows: 1

   * - item
     - value
   * - clock ``core_clock`` on ``i_clk``
     - period 2,353
   * - input delay, every input except ``i_clk``
     - max 705.9, min 117.65
   * - output delay, every output
     - max 705.9, min 0
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 3.9 fF

RAM mapping
-----------

``cel_sram_1rw`` and ``cel_sram_1r1w`` keep an array of at most 4,096 bits in flip-flops. A larger
array is tiled onto one macro type: tiles are placed side by side for the width, and stacked for
the depth. The upper address bits select the row of tiles, whose chip enable (1RW) or read and
write enables (1R1W) are the only ones asserted. The row of the last read is registered and
selects the read data, so the read latency stays one cycle and the output holds between reads,
as in the flip-flop version. Unused high data bits of the last column are tied to zero on write.

Before placement a net that drives many macro pins has no buffer tree, so its load alone can use
most of the clock period. A wrapper with ``GROUP_ROWS`` set registers its request in front of the
macros: the chip enables (1RW) or read and write enables (1R1W) are decoded before one register
per tile row, and every group of ``GROUP_ROWS`` tile rows has its own address and write-enable
register. Each copy is loaded only when its group is addressed, which also keeps Yosys from merging
the copies. The frame-buffer banks use ``GROUP_ROWS`` = 1, so each register drives the five tiles
of one row.

The macro type is chosen at elaboration as the one with the smallest total footprint, counting
each tile's outline plus the 2 µm placement halo on each side. Single-port wrappers use the
``fakeram7`` macros, and 1R1W wrappers use the ``fakeregfile`` macros with the write mask tied
high and both clock pins on ``i_clk``. ``fakeram7_64x256`` is never the cheapest choice and is
left out.

.. list-table:: Candidate macros (words x bits)
   :header-rows: 1

   * - wrapper
     - macros
   * - ``cel_sram_1rw``
     - ``fakeram7`` 64x21, 64x25, 64x28, 128x64, 256x32, 256x34, 256x256, 2048x39
   * - ``cel_sram_1r1w``
     - ``fakeregfile`` 32x46, 64x64, 128x64

The macros have no behavioural view in the PDK. The simulation models in ``rtl/lib/macro/`` are
written from the pin lists of the LEF and Liberty views, and every ``.f`` file lists them. The
synthesis file list leaves them out, and the flow reads the macros as Liberty black boxes.

.. list-table:: Behaviour of the macro models
   :header-rows: 1

   * - macro
     - behaviour
   * - ``fakeram7``
     - With ``ce_in`` high, a write (``we_in`` high) stores ``wd_in`` and a read updates
       ``rd_out`` one cycle later. ``rd_out`` holds through writes and idle cycles.
   * - ``fakeregfile``
     - ``wen_in`` stores the bits of ``wdata_in`` enabled in ``wmask_in``, and ``ren_in``
       updates ``rdata_out`` one cycle later. A read of the word being written in the same cycle
       returns the old word. ``rdata_out`` holds between reads.

The 1R1W wrapper relies on the old-word rule of the register file, so it has no bypass. A macro
that returns the new word or an undefined value on that collision needs a bypass register in
the wrapper before it is used.

``dv/unit/lib/tb_sram.sv`` runs nine sizes through both wrappers against a reference model, one
in flip-flops and the others chosen so that every candidate macro is selected at least once, with
several rows and columns of tiles and padded widths. Each size also runs through both wrappers
with ``GROUP_ROWS`` = 2, checked against the same model one cycle later.

.. list-table:: Mapped memories of the large build (``make synth``)
   :header-rows: 1

   * - memory
     - words x bits
     - macro
     - tiles
   * - code table master (``u_code_table.u_master``)
     - 8,192 x 20
     - ``fakeram7_2048x39``
     - 4 (4 rows)
   * - encoder column memory (``u_encoder.u_colmem``)
     - 1,280 x 65
     - ``fakeregfile_128x64``
     - 20 (10 rows of 2)
   * - encoder output buffers, 8 of them (``u_outbuf``)
     - 147 x 256
     - ``fakeregfile_128x64``
     - 8 each (2 rows of 4)
   * - job dispatch (``u_job_mgr.u_dispatch.u_jobs``)
     - 256 x 248
     - ``fakeregfile_128x64``
     - 8, of which 6 remain
   * - job table stamps (``u_job_mgr.u_table.u_stamps``)
     - 256 x 17
     - ``fakeregfile_128x64``
     - 2 (2 rows)

Yosys removes a tile whose read data is never used, which is why two tiles of the job dispatch
memory are missing from the netlist.

The check bits of the protected memories are stored beside the data, so the wrapper tiles the
stored width. The table below gives the tiling of every protected memory that the wrappers hold,
before and after its check bits were added. The figures come from the cost function of
``cel_macro_pkg`` evaluated for each stored width, not from a synthesis run. The footprint counts
the macro outlines with their halo, summed over every instance of the memory.

.. list-table:: Tilings with check bits (large build, from ``cel_macro_pkg``)
   :header-rows: 1

   * - memory
     - instances
     - words x data bits
     - check bits
     - macro
     - tiles per instance, before and after
     - footprint (µm²), before and after
   * - encoder output buffers
     - 8
     - 147 x 256
     - SECDED, 32
     - ``fakeregfile_128x64``
     - 8, 10
     - 29,743, 37,179
   * - job dispatch entries
     - 1
     - 256 x 248
     - SECDED, 32
     - ``fakeregfile_128x64``
     - 8, 10
     - 3,718, 4,647
   * - job time stamps
     - 1
     - 256 x 17
     - SECDED, 8
     - ``fakeregfile_128x64``
     - 2, 2
     - 929, 929
   * - tier-1 edge memory banks (``u_edges`` and ``u_edges_high``)
     - 64
     - 88 x 2,560
     - parity, 40
     - ``fakeregfile_128x64``
     - 40, 41
     - 1,189,724, 1,219,468
   * - tier-1 channel and decision banks
     - 64
     - 20 x 512
     - parity, 8
     - ``fakeregfile_32x46``
     - 12, 12
     - 161,022, 161,022
   * - tier-1 code copies
     - 4
     - 1,280 x 168
     - SECDED, 24
     - ``fakeregfile_128x64``
     - 30, 30
     - 55,768, 55,768
   * - tier-1 reach tables
     - 4
     - 1,280 x 8
     - SECDED, 8
     - ``fakeregfile_128x64``
     - 10, 10
     - 18,589, 18,589
   * - code copies of the encoder, precheck and checker
     - 3
     - 1,280 x 65
     - SECDED, 16
     - ``fakeregfile_128x64``
     - 20, 20
     - 27,884, 27,884
   * - code table entries
     - 1
     - 8,192 x 20
     - SECDED, 8
     - ``fakeram7_2048x39``
     - 4, 4
     - 16,603, 16,603
   * - sequencer context table
     - 1
     - 256 x 240
     - SECDED, 32
     - ``fakeregfile_128x64``
     - 8, 10
     - 3,718, 4,647
   * - sequencer state table
     - 1
     - 256 x 125
     - SECDED, 16
     - ``fakeregfile_128x64``
     - 4, 6
     - 1,859, 2,788
   * - sequencer hold table
     - 1
     - 256 x 30
     - SECDED, 8
     - ``fakeregfile_128x64``
     - 2, 2
     - 929, 929

In the small build the sequencer's context and state tables hold 32 words of 239 and 218 bits in
``fakeregfile_32x46`` tiles. Their check bits leave the context table at 6 tiles and take the
state table from 5 to 6. The small build's hold table (32 x 42 bits, 50 with check bits) and the
large build's pending reads (256 x 8 bits per channel, 13 with check bits) stay under the
4,096-bit limit and are built from flops.

SECDED in the output buffers costs no more tiles than parity would, because 260 and 288 bits both
take five 64-bit columns. In the edge memory SECDED would take 45 columns where parity takes 41,
and its decoder would sit on the read path into the check-node stage, so parity is used there. A
detected error only fails the attempt, which the ladder repeats from a new read.

The per-slot and per-row state of the job manager and the encoder stays in flip-flops. No single
array there is above the 4,096-bit limit, and the largest ones are read or written whole in one
cycle, which a RAM cannot do.

.. list-table:: Largest arrays in flip-flops, job manager and encoder (large build)
   :header-rows: 1

   * - array
     - bits
     - access
   * - job table tags (``u_job_mgr.u_table``)
     - 256 x 16
     - every tag is compared with an abort-by-tag command in one cycle
   * - job table flags: busy, held, issued, done, killed, timed out, drop sent, read, host or GC,
       counted
     - 10 x 256
     - free-slot and drop searches, abort compares and ``o_killed`` read every slot at once
   * - job table codes and channels
     - 256 x 3, 256 x 2
     - channels in the abort-by-channel compare, codes read one at a time (768 bits)
   * - dispatch queues of write and read slots (``u_dispatch``)
     - 2 x 256 x 8
     - ``cel_fifo`` below its RAM limit
   * - descriptor buffer (``u_fetch.u_buffer``)
     - 8 x 289
     - ``cel_fifo`` below its RAM limit
   * - parity accumulator rows (``u_encoder.u_parity.u_accum``)
     - 16 x 256
     - up to five rows updated per column, all rows summed for p0
   * - back-substitution rows (``u_encoder.u_parity``)
     - 16 x 256
     - loaded whole from the accumulator, then shifted by one row per step
   * - encoder contexts (``u_encoder.u_ctx``)
     - 8 x 213
     - read in the same cycle by the fetch, parity and output stages, each at its own context

Results
-------

Every figure below is from the synthesized netlist at the slow corner (``WC``), before
placement, with ideal clocks and without wire parasitics. Slack is in picoseconds. Hold figures
before clock-tree synthesis are not meaningful and are not listed.

Tier-1 units, small build
~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit is synthesized alone with ``make -C syn synth-t1 T1_UNIT=<unit>``, with the block's port
constraints on its own ports, so paths that cross units are covered only by the 30 % budgets of
the constraint file. The frame and edge memories were run in the hierarchical set-up described
above. The other units in the table were run earlier with flat synthesis.

.. list-table:: Tier-1 units, small build
   :header-rows: 1

   * - unit
     - instances
     - macros
     - worst setup slack
   * - ``cel_t1_code_copy``
     - 4,792
     - 28 ``fakeregfile_128x64``
     - 1,239.0
   * - ``cel_t1_prep``
     - 8,765
     -
     - 687.5
   * - ``cel_t1_sched``
     - 5,736
     -
     - 283.1
   * - ``cel_t1_word_pipe``
     - 1,611
     -
     - 899.9
   * - ``cel_t1_lfsr_bank``
     - 16,705
     -
     - 1,314.0
   * - ``cel_t1_edge_mem``
     - 168
     - 160 ``fakeregfile_128x64``
     - 1,274.9
   * - ``cel_t1_frame_mem``
     - 50,480
     - 96 ``fakeregfile_32x46``
     - 622.5
   * - ``cel_t1_count``
     - 17,392
     -
     - 982.7
   * - ``cel_t1_unload``
     - 3,376
     -
     - 1,301.0

The synthesis of ``cel_t1_frame_mem`` takes 1 minute 43 seconds of Yosys time and 234 MB. The
channel bits and decisions of a column share a 2·Z-bit word, so each of the 16 banks maps onto 6
``fakeregfile_32x46`` rather than onto 2,560-bit flip-flop arrays, which gave 477,903 instances.
Its worst path ends at a read address of a register file.

The widest units of the engine are built from smaller modules, so that a run of the whole engine
keeps pieces that ABC maps one at a time. Each of the 16 block rows of the check totals is a
``cel_t1_check_row``, which merges the deltas of its three slots into its totals and syndrome
bits. Each of the eight read slots is a ``cel_t1_check_read``, a multiplexer over its six rows.
Each slot of ``cel_t1_front`` is a
``cel_t1_front_slot`` with its own gather shift, and the lanes of each slot of ``cel_t1_vn`` are
mapped 64 at a time by ``cel_t1_vn_lanes``.

Top level without the tier-1 engines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make -C syn synth-top`` times the netlist of ``make synth``'s second step with every tier-1
engine replaced by an empty module (``syn/engine_shell.py``), so paths into and out of the engines
are not timed. The netlist has 947,785 instances and 112,877 flip-flops, and every setup endpoint
meets the clock: the worst slack is +606.9 ps and no endpoint fails. The table lists the units one
level below ``cel_top`` that stay modules of their own, largest first, with the frame-buffer banks
below their unit. Smaller modules are flattened into the top. Macro area is the outline area of
the macros from their LEF views, without the halo.

.. list-table:: ``cel_top`` without its tier-1 engines (``make -C syn synth-top``)
   :header-rows: 1

   * - unit
     - instances
     - flip-flops
     - macros
     - macro area (µm²)
     - worst setup slack
   * - ``u_encoder``
     - 179,116
     - 18,243
     - 84 ``fakeregfile_128x64``
     - 23,595
     - 716.1
   * - ``u_frame_buf``
     - 174,030
     - 15,104
     - 280 ``fakeram7_128x64``
     - 101,123
     - 801.3
   * - ``u_frame_buf.g_bank[0..7].u_bank``, each
     - 6,712 to 6,770
     - 373
     - 35 ``fakeram7_128x64``
     - 12,640
     - 883.3 to 907.1
   * - ``u_out_check`` (syndrome, payload, writer, frames, input)
     - 128,285
     - 11,940
     - 20 ``fakeregfile_128x64``
     - 5,618
     - 708.4
   * - ``u_precheck``
     - 123,137
     - 12,075
     - 20 ``fakeregfile_128x64``
     - 5,618
     - 1,056.3
   * - ``u_job_mgr`` (table, dispatch, fetch, completion, check)
     - 110,507
     - 17,490
     - 10 ``fakeregfile_128x64``
     - 2,809
     - 606.9
   * - ``u_recovery_seq``
     - 103,190
     - 17,419
     - 12 ``fakeregfile_128x64``
     - 3,371
     - 743.6
   * - ``g_chan[0..3].u_chan_port``, request and read sides, each
     - 25,252 to 25,973
     - 3,923 to 4,090
     -
     -
     - 825.5 to 881.0
   * - ``u_regs``
     - 11,762
     - 1,964
     -
     -
     - 842.8
   * - ``u_axi_mgr`` (read splitter, write side)
     - 5,254
     - 782
     -
     -
     - 1,215.7
   * - ``u_code_table``
     - 4,089
     - 535
     - 4 ``fakeram7_2048x39``
     - 13,548
     - 1,222.4
   * - logic flattened into ``cel_top``
     - 5,555
     - 1,289
     -
     -
     - 1,193.8
   * - whole netlist
     - 947,785
     - 112,877
     - 280 ``fakeram7_128x64``, 146 ``fakeregfile_128x64``, 4 ``fakeram7_2048x39``
     - 155,681
     - 606.9

The worst path starts at a release-queue register of the sequencer's event unit, runs through
its event selection into the read-dispatch handshake of the job manager and ends at a slot flag
of the job table. Each frame-buffer bank registers its request in the RAM wrapper
(``GROUP_ROWS`` = 1), so the path from the channel port's read side through the write port's slot
address and the bank arbitration ends at those registers (+883.3 ps in the worst bank), and each
register drives the five macros of one tile row.

Tier-2 engine, small build
~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs of this table and the next paragraphs were made on an engine that held its APP and
message memories once per pass, with message banks of 400 words.
``make -C syn synth-t2 T2_BUILD=small`` was run on that RTL before its list, write-address
and pass-2 bypass changes. The table gives the units one level below ``cel_t2_engine``. The two
banks have the same figures, so they share a row.

.. list-table:: Tier-2 engine, small build (``make -C syn synth-t2 T2_BUILD=small``)
   :header-rows: 1

   * - unit
     - instances
     - flip-flops
     - macros
     - worst setup slack
   * - whole engine
     - 596,785
     - 92,941
     - 576 ``fakeregfile_128x64``
     - −591.3
   * - ``u_pass2``
     - 302,340
     - 60,394
     -
     - 592.5
   * - ``u_pass1``
     - 124,837
     - 18,884
     -
     - 1,074.7
   * - ``g_bank[0..1].u_store1``, ``u_store2``, each
     - 21,475
     - 1,209
     - 84 ``fakeregfile_128x64``
     - −510.1
   * - ``u_code_copy``
     - 20,291
     - 2,050
     - 160 ``fakeregfile_128x64``
     - −591.3
   * - ``u_frame``
     - 11,753
     - 1,671
     -
     - 1,190.7
   * - ``g_bank[0..1].u_app1``, ``u_app2``, each
     - 10,187
     - 1,073
     - 18 ``fakeregfile_128x64``
     - 321.4 to 645.1
   * - ``u_sched``
     - 6,274
     - 814
     - 4 ``fakeregfile_128x64``
     - −75.9
   * - ``g_bank[0..1].u_hard``, each
     - 3
     - 0
     - 2 ``fakeregfile_128x64``
     - 1,375.1
   * - logic of ``cel_t2_engine`` itself
     - 4,636
     - 0
     -
     - 1,262.6

There are 2,878 failing endpoints and the total negative slack is −1,466,247.5 ps. Every failing
path ends in one net that drives 160 or more macro pins across a module boundary, where synthesis
builds no buffer tree: the list read address of ``u_code_copy`` (800 fF, 2,603 ps on the last
gate), the write address of the stores from ``u_pass2`` (840 fF), and ``o_list_pair`` in
``u_sched`` (fanout 163). The RTL now gives each list RAM and each store its own address
register, as in the tier-1 edge memory, and the list read takes two cycles.

The same target on the RTL with those registers and the pass-2 bypass gives 646,725 instances and
99,795 flip-flops, with a worst setup slack of −661.1 ps and 1,358 failing endpoints (total
−503,968.5 ps). ``u_code_copy`` now has +813.9 ps. The stores still fail on their read addresses,
which come from the issue logic one net per RAM copy (−402.3 ps in ``u_store1``, −8.5 ps in
``u_store2``). The worst path runs from a pair register of ``u_pass2`` through the set-aside and
release logic of ``u_sched`` into its replay queue (−661.1 ps, 56 endpoints). Yosys took 49
minutes and 3.6 GB, and the whole target 53 minutes 29 seconds.

The engine of the tier-2 chapter holds every memory once, passes Q_e and R_e from pass 1 to
pass 2 through the edge FIFO, loads every macro address from a register of its own part of eight
SECDED groups, and registers the end of a frame before it reaches the issue logic. The same
target on that RTL meets the clock with +896.2 ps and no failing endpoint. The worst path runs
from the broadcast input ``i_bcast`` to a write-address register of a row-list RAM in
``u_code_copy``. The macro area counts 8.36 µm × 33.6 µm per ``fakeregfile_128x64``, without the
placement halo.

.. list-table:: Tier-2 engine, small build, copy per pass and one copy (``make -C syn synth-t2 T2_BUILD=small``)
   :header-rows: 1

   * - figure
     - copy per pass
     - one copy and edge FIFO
   * - instances
     - 646,725
     - 565,519
   * - flip-flops
     - 99,795
     - 84,193
   * - macros
     - 576 ``fakeregfile_128x64``
     - 414 ``fakeregfile_128x64``
   * - macro area
     - 161,796 µm²
     - 116,291 µm²
   * - worst setup slack
     - −661.1 ps (1,358 failing endpoints)
     - +896.2 ps (none failing)

.. list-table:: Tier-2 engine with one copy of each memory, small build, by unit
   :header-rows: 1

   * - unit
     - instances
     - flip-flops
     - macros
     - worst setup slack
   * - ``u_pass2``
     - 246,445
     - 42,990
     -
     - 1,200.5
   * - ``u_pass1``
     - 140,176
     - 23,494
     -
     - 1,273.6
   * - ``u_fifo``, 10 parts
     - 40,938
     - 170
     - 82 ``fakeregfile_128x64``
     - 1,499.1
   * - ``u_code_copy``
     - 40,456
     - 4,505
     - 160 ``fakeregfile_128x64``
     - 896.2
   * - ``g_bank[0..1].u_store``, 6 parts
     - 32,888
     - 2,550
     - 126 ``fakeregfile_128x64``
     - 1,323.1
   * - ``g_bank[0..1].u_app``, 4 parts
     - 20,924
     - 2,212
     - 36 ``fakeregfile_128x64``
     - 1,355.2
   * - ``u_bypass``
     - 13,822
     - 4,139
     -
     - 2,007.0
   * - ``u_frame``
     - 12,057
     - 1,574
     -
     - 1,208.8
   * - ``u_sched``
     - 7,824
     - 1,090
     - 4 ``fakeregfile_128x64``
     - 1,105.8
   * - logic of ``cel_t2_engine`` itself
     - 7,285
     - 1,167
     -
     - 1,225.5
   * - ``g_bank[0..1].u_hard``, 2 parts
     - 2,704
     - 302
     - 6 ``fakeregfile_128x64``
     - 1,520.3

Yosys took 1 hour 50 minutes and 3.6 GB on the shared machine. The hold check at the fast corner
gives −1.7 ps, with an ideal clock, from a pass-1 register to a data pin of an edge FIFO macro.

These runs were made before the row lists and the replay queue took SECDED check bits. A row-list
word is 23 bits wide with its check bits (15 before) and still fits one column of
``fakeregfile_128x64``, so each of the 16 row-list RAMs is ten macros deep and ``u_code_copy``
keeps its 160 macros. The replay queue of ``u_sched`` holds 91 bits per word in the small build
(75 before) and keeps its four macros. The decoders add logic between the RAM outputs and the
registers they feed, without a register stage of their own.

Run times
~~~~~~~~~

Run times are wall-clock times on the 8-core, 23 GB build machine, which other jobs shared during
every run. Yosys runs on one core, and ABC runs in a second process beside it. Without its four
engines, ``cel_top`` has 939,961 cells in the Yosys count of ``make synth``.

.. list-table:: Run times
   :header-rows: 1

   * - target
     - step
     - wall clock
     - peak memory
   * - ``make synth``
     - Yosys on ``cel_top``, engine as a black box
     - 51 min 33 s
     - 1.9 GB
   * - ``make -C syn synth-top``
     - Yosys on ``cel_top``, engine as a black box, at about 44 % of one core
     - 2 h 0 min
     - 2.0 GB
   * - ``make -C syn synth-t2 T2_BUILD=small``
     - Yosys (read, synthesis, ABC)
     - 56 min 27 s
     - 3.6 GB
   * - ``make -C syn synth-t2 T2_BUILD=small``
     - netlist into OpenDB
     - 51 s
     - 1.9 GB
   * - ``make -C syn synth-t2 T2_BUILD=small``
     - timing run (``sta.tcl``)
     - about 4 min
     - 3.6 GB resident during the endpoint report, peak not recorded

Timing fixes
~~~~~~~~~~~~

A CRC-32C update that handles a short column in one cycle runs from the byte count of the
assembly stage through the masked update matrix and the six matrices that remove the missing
bytes. In ``make synth`` that form gave every failing endpoint of the top level (worst
−246.5 ps). Only the last CRC column of a frame can be short, so the shared ``cel_crc32c`` keeps
the running sum over whole columns, padded with zero bytes, and removes the padding from the
finished sum in the next stage. In ``make -C syn synth-top`` its worst slack is +708.4 ps in the
output checker and +716.1 ps in the encoder.
The tail column waits one more stage for the CRC, and the column lookup of the parity stage
starts one cycle later to match. The encoder's latency grows by one cycle and its rate is
unchanged.

The frame-buffer banks missed by 460.7 ps in ``make -C syn synth-top`` while the bank
arbitration drove the RAM directly. About 1,160 ps of logic ran from the channel port's read side
through the write port's slot address and the arbitration, and one OR4 gate then drove the enables
of the 35 macros of the bank (176 fF, 1,147 ps). The bank now registers its request in the RAM
wrapper with ``GROUP_ROWS`` = 1, and the SECDED correction after the RAM is left unregistered, so
the read data still reaches the lanes two cycles after the grant. A write takes effect one cycle
after its grant.

The edge memory missed by 964.3 ps in its unit run while each of its read and write addresses
fanned out to all 160 register files of the eight banks, because before placement there is no
buffer tree. The read address is registered in ``cel_t1_front`` and the write address in
``cel_t1_vn``, one register per bank, so each drives the 20 tiles of its own bank. With the
addresses split by bank, the unit run gives +1,274.9 ps, with a fanout of 20 on every address
port. The column
sum of ``cel_t1_vn``, which feeds the edge write data and the deltas, is a balanced tree of four
adder levels.
