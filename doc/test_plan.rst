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

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - targets
     - unit
     - main cases
   * - ``unit-lib-*``
     - library
     - each module against a bitwise or behavioural model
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
     - ones count and syndrome weight against the model, each verdict at its threshold edges
   * - ``test-oc-*``
     - output checker
     - clean frames, syndrome and CRC failures, miscorrection on the twin code, ECC flag, write
       error, drops with writes outstanding
   * - ``unit-regs-*``, ``unit-code-table-*``, ``unit-top-regs-*``
     - registers and code table
     - reset values, access types, PSLVERR cases, each refusal reason, enable only after every
       acknowledgement, in-use counting
   * - ``unit-job-*``, ``unit-axi-*``
     - job manager and AXI manager
     - ring fetch and priority, descriptor checks, aborts, timeouts, exactly-once completion,
       burst splitting, error routing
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

Planned read-path tests
-----------------------

These tests need the read path at the top level, which is not yet integrated. Each row names the
review case it covers.

.. list-table::
   :header-rows: 1

   * - case
     - planned test
   * - 3, 4
     - read throughput at 50 µs sensing time, and a weak die whose reads fail rung 0 while other
       dies keep completing within a bound
   * - 5, 6, 14
     - a dead channel, then a channel reset with stale planes still to arrive: the channel's jobs
       complete ``TIMEOUT`` once, later reads on it succeed, other channels keep running
   * - 11
     - abort and timeout of a read job while the checker has writes outstanding, then firmware
       reuses the buffer for a write job: the codeword carries only the new data
   * - 13
     - small build, two sectors whose four frames fail rung 0, two recovery slots: both sectors
       complete once their frames recover
   * - 15
     - erased-page reads on a tracked page type leave the die's offset unchanged
   * - 16
     - a degraded die whose first reads are skipped to tier 2 while healthy dies keep their rate
   * - 8, 9, 10
     - tier-2 mirrored inputs, the tracker target run, and a ladder with the tracker moving
       mid-ladder
