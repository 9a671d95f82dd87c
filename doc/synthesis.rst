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
ones are flattened into their parent. ABC maps one kept module at a time, with its area script
(``ABC_AREA`` = 1). The speed script's repeated resynthesis passes take several times as long on
the wide modules (Results), and the area mappings measured there stay well inside the clock. Note that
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
and ``BC``), buffers and sizes it for the library's slew, capacitance and fanout limits
(``repair_design``, without wire parasitics) and reports the worst setup and hold paths, the
total negative slack, the instance count and the macro count per type. Every timing run, of a
unit, an engine or the top, times the paths from ``i_rst_n``: those into the synchronous reset of
each flip-flop and those through the four ready outputs at the block's ports that the reset gates
(``o_pready``, ``o_axi_rready``, ``o_axi_bready`` and ``o_rd_tready``). It also reports the worst
of them at each corner. ABC buffers the reset tree inside each module, but the net of ``i_rst_n``
itself reaches every module of a hierarchical run and is buffered only in placement, so the run
gives that one net no load, as an ideal clock net has none, and charges the tree as 300 ps more
input delay on ``i_rst_n`` (five buffer levels of fanout 12 at about 45 ps each at the slow
corner, and wire). This allowance is an estimate, not a measured tree. The unit layouts
(``make pnr``) time the buffered tree without that assumption. The repair leaves the net of
``i_rst_n`` alone for the same reason. It is there for the nets that no synthesis run buffers:
those between the kept modules of one run and those between units synthesized on their own. The
tier-1 frame control's start signal, for one, reaches the load input of every LFSR of the bank
(197 pins) from one inverter, and unbuffered it took 1,188 ps. The figures of the Results section
before the linked runs were taken before the repair was added. Neither the constraint file nor a
timing script carries a timing exception. The run writes these files to its report folder.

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
   * - ``model_WC.lib``, ``model_BC.lib``, ``cel_t1_engine.lef`` or ``cel_t2_engine.lef``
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
     - 256 x 239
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
     - 256 x 239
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
   * - dispatch lists, next and previous slot of every entry (``u_dispatch``)
     - 2 x 256 x 8
     - read at both heads and at the entry being unlinked, written at up to three entries a cycle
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
placement, with ideal clocks and without wire parasitics. Slack is in picoseconds and areas in
µm². Run times are wall-clock times on the 8-core, 23 GB build machine, which other jobs shared
during every run at a load average of 23 to 30, so Yosys had 30 % to 40 % of one core.

.. list-table:: ABC scripts on one module (ABC alone on the input that the flow writes)
   :header-rows: 1

   * - module
     - mapped cells (area script)
     - area script, wall and CPU time
     - area script, longest path
     - speed script, wall time
   * - one lane group of ``cel_t1_vn``, small build
     - 42,295
     - 59 s, 25 s
     - 1,090 ps
     - more than 8 min
   * - ``cel_rl_tracker``, large build
     - 57,357
     - 6 min 40 s, 1 min 19 s
     - 1,723 ps
     - more than 33 min

The speed figures come from ``make -C syn synth-t1 T1_UNIT=cel_t1_vn T1_BUILD=small`` and
``make -C syn netlist-top TOP_BUILD=large`` run with ``ABC_AREA`` = 0. With the speed script the
small-build ``cel_t1_vn`` had mapped 3 of its 16 lane groups after 45 minutes.

.. list-table:: Unit runs
   :header-rows: 1

   * - run
     - instances
     - flip-flops
     - cell area
     - worst setup slack
     - synthesis
     - timing
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_checks T1_BUILD=small`` (speed script)
     - 119,535
     - 10,240
     - 16,719
     - +635.0
     - 8 min 43 s
     - 1 min 27 s

   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_vn T1_BUILD=small``
     - 701,744
     - 17,608
     - 76,374
     - −452.5
     - 50 min 32 s
     - 11 min 54 s

   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_front T1_BUILD=small``
     - 635,655
     - 31,845
     - 70,949
     - +582.2
     - 18 min 20 s
     - 2 min 38 s
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_back T1_BUILD=small``
     - 126,486
     - 9,240
     - 16,092
     - +522.0
     - 1 min 40 s
     - 54 s
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_code_copy T1_BUILD=small``
     - 20,581
     - 1,294
     - 2,426
     - −231.9
     - 39 s
     - 11 s
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_edge_mem T1_BUILD=small``
     - 23,921
     - 9
     - 3,585
     - +1,180.6
     - 50 s
     - 39 s
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_prep T1_BUILD=small``
     - 9,588
     - 1,386
     - 1,324
     - +736.2
     - 18 s
     - 7 s
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_sched T1_BUILD=small``
     - 1,891
     - 323
     - 275
     - +761.7
     - 9 s
     - 7 s
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_word_pipe T1_BUILD=small``
     - 1,629
     - 1,432
     - 538
     - +899.7
     - 15 s
     - 11 s
   * - ``make -C syn synth-t1 T1_UNIT=cel_t1_unload T1_BUILD=small``
     - 3,533
     - 632
     - 483
     - +1,310.7
     - 7 s
     - 5 s

``cel_t1_edge_mem`` holds 168 ``fakeregfile_128x64`` (47,191 µm²) and ``cel_t1_code_copy`` 40
(11,236 µm²). The other units in the table have no macro. ``cel_t1_checks`` has no macro. Its 16 rows and 8 read slots stay modules of their own. The worst
endpoint is the output ``o_rd_total`` against the 30 % output budget of the constraint file, and
the worst register inside a row has +1,276.2 ps.

The 743 failing endpoints of ``cel_t1_code_copy`` are bits of its placement window ``words_r``. The
path starts at the placed rows (``place_row_r``) and runs through the row ranking, the sorted
entries, the slot chains of every candidate cycle and the choice of the cycle into the placed word,
all in one cycle (2,577 ps).

Every failing endpoint of ``cel_t1_vn`` alone (4,096 of them) is a bit of ``o_edge_wdata``, on a
path from the input ``i_fc5`` through the column compare and a lane's column sum to the edge write
data. Both ends are ports, so the path has only the 40 % of the period that the input and output
budgets leave (941 ps) and takes 1,392 ps. In the engine ``i_fc5`` comes from a register of
``cel_t1_word_pipe`` and the write data goes to the parity wrapper of ``cel_t1_edge_mem``, which the
engine run times. The worst register inside ``cel_t1_vn`` has +200.1 ps and the worst other output
+776.6 ps. Yosys took 2.5 GB.

``make -C syn netlist-top TOP_BUILD=large`` took 2 hours 12 minutes 44 seconds of Yosys wall time
with the speed script (52 minutes of CPU) and 3.07 GB.

Top level alone, large build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make -C syn synth-top-alone TOP_BUILD=large`` times the top with both engines as empty modules
(speed-script netlist). It has 1,614,987 instances and 148,514 flip-flops, 198,751 µm² of
standard cells and 162,985 µm² of macros (280 ``fakeram7_128x64``, 172 ``fakeregfile_128x64``, 4
``fakeram7_2048x39``). Synthesis took 2,003 s and the timing run 330 s. The worst setup slack is
+199.9 ps, from a flip-flop of the recovery wait queue in ``u_recovery_seq`` into the drop
registers of ``u_recovery_seq/u_slots``. The worst path from ``i_rst_n`` has +455.2 ps and
ends at ``o_pready``, after the reset arrives 1,005.9 ps into the cycle with the tree allowance.
The hold check at the fast corner gives +1.7 ps with ideal clocks. The table gives the larger units one level below
``cel_top``, with the worst slack of any path that ends in the unit, reset paths included. A unit
written with a dot was flattened into the top.

.. list-table:: ``cel_top`` with empty engines, large build
   :header-rows: 1

   * - unit
     - instances
     - flip-flops
     - cell area
     - macro area
     - worst setup slack
   * - ``u_err_log``
     - 222,925
     - 16,356
     - 26,612.6
     - 561.8
     - +628.0
   * - ``u_encoder``
     - 261,877
     - 18,308
     - 32,589.1
     - 28,089.6
     - +647.0
   * - ``u_recovery_seq``
     - 202,082
     - 31,706
     - 27,384.3
     - 5,056.1
     - +199.9
   * - ``u_frame_buf``
     - 202,378
     - 15,241
     - 23,171.9
     - 101,122.6
     - +649.5
   * - ``u_precheck``
     - 172,163
     - 12,435
     - 20,677.2
     - 5,617.9
     - +601.3
   * - ``u_out_check.u_syndrome``
     - 146,974
     - 7,408
     - 16,996.7
     - 5,617.9
     - +1,057.0
   * - ``u_job_mgr.u_table``
     - 70,857
     - 8,371
     - 8,832.1
     - 561.8
     - +370.5
   * - ``u_job_mgr.u_dispatch``
     - 51,637
     - 5,088
     - 6,513.9
     - 2,809.0
     - +496.2
   * - ``u_rl_tracker``
     - 58,585
     - 1,128
     - 6,188.1
     - -
     - +504.3
   * - ``u_regs``
     - 9,691
     - 1,839
     - 1,471.0
     - -
     - +1,030.4
   * - ``u_code_table``
     - 6,000
     - 673
     - 778.0
     - 13,547.9
     - +740.7
   * - logic flattened into ``cel_top``
     - 7,021
     - 1,335
     - 951.4
     - -
     - +434.1

.. list-table:: Modules of ``TOP_DETAIL_UNITS``, large build, top alone
   :header-rows: 1

   * - module
     - setup endpoints
     - worst setup slack
   * - slot share ``u_frame_buf/u_slots`` (``HARD_SHARE``)
     - 85
     - +649.5
   * - event unit ``u_recovery_seq/u_events`` (pass-counted GC guard)
     - 22,317
     - +628.6
   * - encoder code copy ``u_encoder/u_colmem``
     - 1,444
     - +1,163.7
   * - precheck code copy ``u_precheck/u_code``
     - 1,444
     - +1,167.7
   * - checker code copy ``u_out_check/u_syndrome/u_colmem``
     - 1,444
     - +1,163.7
   * - code table entries ``u_code_table/u_master``
     - 159
     - +1,111.5
   * - sequencer context table ``u_recovery_seq/u_ctx_ram``
     - 947
     - +700.7
   * - sequencer state table ``u_recovery_seq/u_state_ram``
     - 506
     - +415.2
   * - sequencer hold table ``u_recovery_seq/u_hold_ram``
     - 140
     - +483.0

The small build's top alone (``make -C syn synth-top-alone TOP_BUILD=small``) has 699,964
instances. Synthesis took 769 s and the timing run 149 s. Its worst setup slack is +347.5 ps, on
a path from the sequencer's event register into its hold table. The worst path from ``i_rst_n``
has +437.1 ps and ends at ``o_pready``. The hold check gives −1.6 ps at the write data of a
frame-buffer macro with ideal clocks.

Linked runs, small build
~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` ran on the RTL before the frame-buffer bank's registered read outputs and the
reset fixes of the AXI manager and the channel port, none of which is inside an engine. Every unit
run of both builds finished. The engine and top runs of the small build give these figures.

.. list-table:: Linked runs of ``make synth``, small build
   :header-rows: 1

   * - run
     - instances
     - worst setup slack
     - worst hold slack (BC, ideal clocks)
     - timing run
   * - ``cel_t1_engine`` with its 14 unit netlists
     - 1,876,678
     - −114.1 (32 endpoints)
     - +19.1
     - 1,490 s, 9.7 GB
   * - ``cel_t2_engine`` with its 6 unit netlists
     - 700,977
     - +596.1
     - −1.9
     - 577 s
   * - ``cel_top`` with both engine models
     - 699,966
     - +347.5
     - −1.6
     - 348 s

Every failing endpoint of the tier-1 engine is a write-data pin of a ``fakeregfile_32x46`` tile
of the frame memory. The path starts at ``i_load_job`` under the 30 % input budget, runs through
the frame control (700 ps) and then through the write parity of ``cel_sram_parity_1r1w``, which
ABC's area script mapped as a chain of 15 XOR gates instead of a tree. The top's worst path runs
from the sequencer's event register into its hold table, and paths into and out of the tier-1
engine model have +380.4 ps. The negative hold figures are at macro write data with ideal clocks.
They are timed again only in the unit layouts, and no layout covers either engine or the top
whole.

The large build's engines and top were not timed. The large tier-1 engine links 3,571,244
instances, about twice the small one, and its timing run would need about 20 GB, which the 23 GB
build machine does not hold beside any other job.

Unit layouts
~~~~~~~~~~~~

The block is far past 40,000 cells, so ``make pnr`` lays it out unit by unit with the stock flow,
from the one configuration ``syn/config.mk`` and the constraint file above. ``syn/pnr.mk`` lists
every unit of ``cel_top`` and every unit of both engines (``T1_UNITS`` and ``T2_UNITS``), 34 in
all, with the frame buffer's bank (``cel_fb_bank``) beside the frame buffer. Each unit is
synthesized on its own for its layout. The 16 units under 40,000 cells in the large build (the code
table, the register file, the AXI manager, the channel port, the frame-buffer bank, the read-level
tracker, eight tier-1 units and two tier-2 units) are laid out at the large build's size, with the
parameters that their parent gives them there. The other 18 are laid out at the small build's size
(``CEL_SMALL``), the reduced size of the requirements. ``make pnr`` runs ``PNR_JOBS`` (2) layouts
at once with two threads each, because the detailed routers of the bank and the tracker take about
7 GB each, and ``make pnr PNR_UNIT=<unit>`` lays out one. The logic that an engine holds between
its units (the tier-1 engine's own multiplexers, and the tier-2 bypass and message memories) is in
no unit of the list.

The sign-off run ``syn/pnr_sta.tcl`` reads the routed database and its extracted parasitics,
propagates the clock and writes the unit's summary, and ``syn/read_pnr.py`` reads every unit of the
list. It fails a unit on a negative setup or hold slack at either corner, a router DRC violation,
an unplaced macro, a signal net without a wire, a driver with loads whose net was not extracted,
a driver whose extracted net misses a load, and a missing or unreadable figure, so a unit whose
layout has not run fails ``make pnr``. ``make gls`` then runs the netlists of the code table, the
register file, the AXI manager and the channel port from X in Icarus and through their unit
benches in Verilator.

The layouts share these settings of the flow.

.. list-table:: Layout settings
   :header-rows: 1

   * - setting
     - value
     - reason
   * - utilization
     - 50 % unless ``syn/pnr.mk`` gives another
     - lower for the units whose ports need more edge than their cells give (about 0.1 µm per
       port bit), 55 % for the frame-buffer bank and 65 % for the code table
   * - clock pin
     - middle of the bottom edge (``syn/clock_pin.tcl``)
     - placed by the pin placer, the clock pin of the frame-buffer bank landed near a corner, and
       the unbuffered wire to the root buffer alone took about 100 ps at the fast corner
   * - clock tree
     - buffers every 40 µm, leaf clusters of at most 10 sinks within 20 µm
     - with the defaults the bank's register tree had 370 ps of insertion delay at the fast corner
   * - cells
     - the platform's list without the hold buffers ``HB1xp67`` to ``HB4xp67``
     - an input captured by a flop must outlast the clock tree's insertion delay beyond the 5 %
       input hold budget, and with ``BUFx2`` alone hold repair reached the resizer's buffer limit
       on the bank's write data

The hold budget of the inputs is the reason for the last three rows. Every input of the
frame-buffer bank's write data goes through the arbitration into the RAM wrapper's request
register, whose clock arrives 240 ps to 290 ps after the clock pin at the fast corner, while the
constraint file lets an input change 117.65 ps after the edge. Before these settings, hold repair
stopped at the buffer limit with −174.5 ps left after 3,054 buffers. With them, the same paths
start at about −120 ps and take 171 hold buffers.

.. list-table:: Unit layouts
   :header-rows: 1

   * - unit
     - build
     - instances
     - utilization
     - setup WC
     - hold BC
     - setup BC
     - hold WC
     - DRC, unrouted, open
     - layout and sign-off (s)
   * - ``cel_axi_mgr``
     - large
     - 8,575
     - 37.1 %
     - +563.9
     - +49.0
     - +769.5
     - +45.6
     - 0, 0, 0
     - 5,016
   * - ``cel_chan_port``
     - large
     - 28,786
     - 52.2 %
     - +289.1
     - +50.3
     - +781.4
     - +53.1
     - 0, 0, 0
     - 8,568 (earlier RTL and settings)
   * - ``cel_code_table``
     - large
     - 5,569 and 4 macros
     - 65.5 %
     - +114.1
     - +19.0
     - +822.6
     - +23.0
     - 0, 0, 0
     - 5,875
   * - ``cel_fb_bank``
     - large
     - 13,660 and 35 macros
     - 57.0 %
     - +75.5
     - +0.1
     - +546.3
     - +52.8
     - 0, 0, 0
     - 13,565
   * - ``cel_regs``
     - large
     - 12,465
     - 34.3 %
     - +595.7
     - +44.5
     - +803.6
     - +40.9
     - 0, 0, 0
     - 3,329 (earlier settings)
   * - ``cel_t1_frame_ctrl``
     - small
     - 3,276
     - 63.8 %
     - +17.6
     - +50.0
     - +514.1
     - +84.1
     - 0, 0, 0
     - 2,024
   * - ``cel_t1_prep``
     - small
     - 10,861
     - 58.0 %
     - +489.5
     - +35.6
     - +739.8
     - +53.0
     - 0, 0, 0
     - 3,732
   * - ``cel_t1_sched``
     - small
     - 2,329
     - 60.5 %
     - +523.1
     - +30.4
     - +754.0
     - +36.1
     - 0, 0, 0
     - 941
   * - ``cel_t1_unload``
     - small
     - 3,435
     - 54.6 %
     - +816.8
     - +35.2
     - +1,237.4
     - +59.2
     - 0, 0, 0
     - 2,016
   * - ``cel_t1_word_pipe``
     - small
     - 3,472
     - 36.2 %
     - +581.9
     - +26.1
     - +780.4
     - +28.7
     - 0, 0, 0
     - 2,312

The times are wall-clock times of layout and sign-off on two threads (one from detailed routing on),
taken while synthesis, simulation and other layouts shared the build machine. The layouts of the
register file and the channel port were made before the clock-pin, clock-tree and hold-cell
settings above, the channel port's also from the RTL before its write TLAST was qualified with
TVALID, and neither has been run again. The rows of the small build's size are tier-1 units that
``syn/pnr.mk`` has since moved to the large build, so they are no sign-off of the configured size.
No other unit of ``syn/pnr.mk`` has a finished layout (README, known issues).

The frame-buffer bank's worst setup path at the slow corner runs from a request input through the
arbitration to a grant output, between the two 30 % port budgets. Its tightest hold path at the
fast corner (+0.1 ps) runs from a write-data register of the RAM wrapper to its macro, whose clock
arrives later. Its register tree has 171 hold buffers from clock-tree synthesis and 21 from global
routing. The detailed router took 3 hours 21 minutes and 7.2 GB on one thread for its 35 macros
and 13,660 instances.

The routed netlists of the code table, the register file and the AXI manager pass their unit
benches (``make gls-code-table``, ``make gls-regs`` and ``make gls-axi`` with
``GLS_NETLIST=6_final.v``) and leave reset from X with their 7, 8 and 15 control outputs known. The
synthesized netlists of the AXI manager and the channel port (``GLS_NETLIST=1_2_yosys.v``) pass
both parts of ``make gls-axi`` and ``make gls-chan-port``, with 15 and 10 control outputs known
after reset. The channel port's routed netlist comes from the RTL before that fix.

Timing structure
----------------

A CRC-32C update that handles a short column in one cycle runs from the byte count of the
assembly stage through the masked update matrix and the six matrices that remove the missing
bytes, which is longer than the clock period. Only the last CRC column of a frame can be short, so
the shared ``cel_crc32c`` keeps the running sum over whole columns, padded with zero bytes, and
removes the padding from the finished sum in the next stage. The tail column waits one more stage
for the CRC, and the column lookup of the parity stage starts one cycle later to match. The
encoder's latency grows by one cycle and its rate is unchanged.

Before placement a net that drives many macro pins has no buffer tree. When the frame-buffer bank
arbitration drove the RAM directly, about 1,160 ps of logic ran from the channel port's read side
through the write port's slot address and the arbitration, and one gate then drove the enables of
the 35 macros of the bank. The bank therefore registers its request in the RAM wrapper with
``GROUP_ROWS`` = 1. A write takes effect one cycle after its grant.

For the same reason the tier-1 edge memory takes its read address from a register in
``cel_t1_front`` and its write address from a register in ``cel_t1_vn``, one register per bank, so
each drives the 20 tiles of its own bank instead of all 160. The column sum of ``cel_t1_vn``,
which feeds the edge write data and the deltas, is a balanced tree of four adder levels.

The read path of the frame-buffer bank runs from the wrapper's row register through the read select
of the tile rows and the SECDED correction to the lanes. When the correction was left unregistered,
that path had to fit in what the output budget leaves of the period, and ``o_rd_single`` missed
setup after routing. The decoders therefore use their output register. ``o_rd_data`` leaves the bank
from flops, and ``o_rd_valid``, ``o_rd_single`` and ``o_rd_double`` through one AND or OR over the
flops of the ECC groups, so the read outputs have the whole output budget. Read data reaches the
lanes three cycles after the grant. Each lane keeps three reads in flight and a five-entry queue, so
it still reads one word per cycle.
