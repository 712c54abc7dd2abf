Verification plan
=================

We verify the L2 at three levels. The two codec and controller units that are hardest to reach
from the ports have testbenches of their own, the bank has its own testbench driven by a model
of the requesting side, and the top-level testbench checks the whole block against a
transaction-level reference model. Every test is self-checking, runs with assertions on and
from random initial state (``+verilator+rand+reset+2``), and has a cycle watchdog. Tests and
reference models are written from ``doc/interface.rst`` and ``doc/architecture.rst``, and
expected values come from the reference model or from an independent implementation (galois
for the BCH code), never from the design.

``make test`` runs every line of ``dv/tests.txt``. A failing test that is not yet fixed stays in
the list and is named in ``dv/known_issues.txt`` with its reason, and in the README's known
issues.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - testbench
     - device
     - checks
   * - ``dv/lib_tb/tb_ram.sv``
     - RAM wrappers
     - random reads and writes against a model, read-first behaviour of ``bt_ram_1r1w``
   * - ``dv/ecc/tb_ecc.sv``
     - SECDED and BCH codecs
     - every galois vector (0 to 5 flipped bits, check and parity bits included), every single
       and double error on sample words, random triples, back-to-back decoding with tags,
       fast and slow path latency, reset in mid-traffic
   * - ``dv/mramc/tb_mramc.sv``
     - ``bt_mramc`` with the MRAM model, 1,024 and 64 sets
     - a row-content reference captured at read acceptance, read and write races of one row at
       offsets 0 to 20, merge races, a read waiting behind a busy sub-array while the row's new
       line is queued, busy injection, verify failures with retry and retirement,
       compare-before-write, reset in mid-traffic, unloaded latency of exactly 15 cycles
   * - ``dv/bank/tb_bank.sv``
     - one ``bt_bank`` at 16, 64 and 1,024 sets
     - four L1 models, a line-value scoreboard, single writer or many readers, snoop-filter
       precision, credit and handshake protocol, memory ordering, the review cases O1, O2, O4
       and O5, way masks, error responses, reset in mid-traffic, latency of an idle bank
   * - ``dv/top/tb_top.sv``
     - ``bt_l2`` at 1,024 and 16 sets
     - four MESI L1 models, an AXI memory with latency, backpressure, out-of-order completion and
       error injection, an APB master and a power controller; the reference model
       ``dv/ref/bt_ref_pkg.sv`` checks every response, grant and atomic result, and memory at
       the end of each test after the lines are cleaned out; an event model sums the bank event
       outputs for the counter and energy checks

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - purpose
   * - ``top_flows``, ``top_flows_small``
     - every request flow directed, all atomic operations at 32 and 64 bits, illegal requests
   * - ``top_o3_lock``
     - review case O3: a CAS lock taken by cores that hold the lock line
   * - ``top_o4_same_cycle``
     - review case O4: two and four cores miss on one line in the same cycle, then store
   * - ``top_o5_crossing``, ``top_o5_power``
     - review case O5: a WriteBack crossing SnpShared, then a power-down request
   * - ``top_random_*``
     - random traffic at full size and at 16 sets, where evictions and back-invalidations are
       frequent
   * - ``top_backpressure_*``
     - random traffic with 40 to 50% backpressure on every core and AXI channel
   * - ``top_reset_*``
     - reset in mid-traffic and a request in the first cycle of ``l2_ready``
   * - ``top_regs``, ``top_regs_small``
     - reset values and access types of the register map, ``pslverr``
   * - ``top_latency``
     - unloaded read hits from SRAM and MRAM ways against the 12 and 24 cycle targets
   * - ``top_axi_errors``
     - RRESP poison and BRESP interrupt
   * - ``top_atomics``, ``top_atomics_small``
     - every atomic operation at 32 and 64 bits at every aligned offset, CAS with a matching and
       a differing compare value, with the line in the L2 only, held M by another core, held M
       by the requester or held S by two cores; reserved operations and every misaligned
       offset, refused without a snoop and without a change to the line
   * - ``top_masks``, ``top_masks_small``
     - WAY_MASK with one usable way per region, an empty SRAM mask, an empty MRAM mask and both
       empty (bypass), checked by the read-hit, miss and bypass counters, then random traffic
       under the masks
   * - ``top_counters``
     - write-hit counters 2 and 3 on taken WriteBacks over SRAM and MRAM lines and on an
       Atomic, none on a dropped WriteBack, demand misses, read hits, then every counter
       against the event model
   * - ``top_energy_small``
     - every counter and the energy estimate against the event model after random traffic,
       with the reset weights and with random weights
   * - ``top_counter_rules``
     - 64-bit counter reads across a low-word wrap under traffic, counter writes in cycles
       with events
   * - ``top_interrupts``
     - ``counter_overflow`` and ``axi_write_error``: set, masked and unmasked on ``irq``,
       write-one-to-clear bit by bit
   * - ``top_bandwidth_hits``, ``top_bandwidth_misses``, ``top_bandwidth_rmw``
     - the bandwidth measurements below
   * - ``top_long_small``, ``top_long_full``
     - 24,000 and 20,000 random operations over 24 and 48 lines with 30% backpressure on every
       core and AXI channel
   * - ``top_random_small_gated``
     - ``top_random_small_s21`` with ``CTRL.clock_gate_en`` set and a GATE_IDLE of 4; it also
       requires that some bank clock stopped

Bandwidth
---------

The bandwidth tests run at full size with the AXI memory at 60 cycles and no backpressure on
any channel. Each L1 model runs in streaming mode: it holds 16 lines, keeps up to 48 requests in
flight and makes room by evicting its oldest line, so an Evict or WriteBack shares the request
channel with every read. The figures are counted over a window of 4,000 cycles that starts 600
cycles into the stream, and every line returned is still checked by the reference model.

* Streaming hits. Each core owns 128 lines, 32 in every bank, which are read once and dropped
  with Evict, so they sit in MRAM ways and in no L1. The cores then read them round-robin. The
  test requires each core's response channel to be busy in 90% of the window's cycles, and it
  prints the share of data beats beside it.
* Miss streams. Each core reads lines that are in no cache. The test requires R transfers
  (``m_axi_rvalid && m_axi_rready``) in 80% of the window's cycles.
* Read-modify-write over MRAM lines (review case B5). Each core stores to its own resident MRAM
  lines, so every ReadUnique hits MRAM and every line comes back as a WriteBack. The test prints
  the share of data beats and the MRAM line writes per bank and cycle, and sets no target.

Each figure is printed on a line that starts with ``BANDWIDTH``.

Counters and energy
-------------------

The event model reads the ``events`` output of every bank through hierarchical references
(``u_dut.g_bank[b].u_bank.events``) and sums them the way the counter table defines, starting
at ``l2_ready``. It follows the tests' own counter and weight writes on the APB bus. Counters
are compared with it only at a quiet point, after the cores are idle and no bank has reported
an event for 400 cycles, so the compare does not depend on the counters' internal pipeline.

Our reading of the energy estimate is that each bank event is weighted as follows: tag reads
and writes by E_TAG_RD and E_TAG_WR, SRAM read and write hits by E_SRAM_RD and E_SRAM_WR, MRAM
read hits by E_MRAM_RD, every finished MRAM line write by E_MRAM_WR, demand misses by E_MEM_RD
and memory writes by E_MEM_WR. A new weight applies from the cycle after its write.

A counter write is modelled as taking the written word in the cycle in which the APB access
completes, with the events that the banks report in that same cycle added to it. A 64-bit read
is EVENT_LO followed by EVENT_HI of the same counter. Under traffic, each such pair must be at
least the previous pair (or the written value) and at most two tag accesses per bank and cycle
above it, so a high word read one low after the low word wrapped shows as a step back of 2^32.

The write-hit, miss, read-hit and bypass checks of ``top_counters`` and ``top_masks`` do not
use the event model. Their expected counts follow from the flows in the specification.

Way masks
---------

The specification gives the WAY_MASK fields but not their effect at the ports. ``top_masks``
reads them as follows, in line with the replacement rules of doc/architecture.rst:

* A core's mask limits the ways that its own fills and allocating WriteBacks may take. Hits are
  not affected, so every core can hit a line that another core's fill placed.
* When the region chosen by the placement rule has no way in the mask, the fill goes to the
  other region.
* When both fields are empty, a fill is bypassed. The data is returned, nothing is allocated,
  counter 11 counts the fill, and a later read of the line is a demand miss. A WriteBack from
  such a core goes to memory.

Planned tests
-------------

These cases are specified but their units are not built, so they have no test yet. Each joins
the list when its unit lands.

* Way-pair gating with fills in flight, then a read of every line written (review case L1).
* Back-invalidation and snoops aimed at both lines of a forced swap (L2), and set/way
  operations racing a swap in the same set (L5).
* Bit flips and verify failures injected into the tag shadow, then wake and a check of every
  line (L3); checkpoint time with verify failures (B3); a deny after a completed checkpoint
  followed by traffic and a reset, which must initialize and not restore (R4).
* An uncorrectable clean MRAM hit while all MSHRs wait on snoops to the same core (L4).
* A scrub correction racing a WriteBack of the same line (R2).
* Bandwidth with learned placement and prefetch on (B1), and miss streams over lines left dirty
  in MRAM (B4), against the 90% and 80% targets.
* Interrupt sources that are not built: ``ecc_fatal`` (patrol scrub), ``maint_done`` and
  ``restore_error``.
* Learned placement against the static rule on read-heavy, write-heavy, mixed and streaming
  traces, with the predictor's weights compared bit for bit with the reference model.

Mutants
-------

``dv/mutants.tsv`` lists deliberate one-line test bugs. They are never switched on in the
product: ``make mutants`` applies each row to a copy of the tree under ``build/mutants`` and
runs the row's test, which must fail. The lines were drawn with ``shuf`` by
``scripts/mutants.py draw``, half on control logic and half on data, and each fault comes from
the script's fixed operator list. A unit's rows were drawn when its own tests first passed, and
later draws only add rows. A row leaves the table only if it does not build or its line is
gone.

The 30 rows are shared out as follows: bank 8, MRAM controller 3, ECC 3, ingress 3, AXI master
2, registers 2, predictor 3, migration 2, power 2, maintenance 2. The units that are built have
their rows. One ingress row (a loop bound in a generate loop) did not build and left the table,
so the ingress has two rows until a later draw adds one. Two rows are waived, each with its
reason in the table: an out-of-range loop iteration that reads an unknown value, and a fault on
the early bank wake, which nothing reads until bank clock gating is built. When a row survived
its first test, a directed test that reaches its line was written and named in the row
(``bank_refetch`` and ``top_ecc_errors``).
