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
       the end of each test after the lines are cleaned out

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
* Bandwidth: four cores streaming read hits with learned placement, Evicts and prefetch on
  (B1, B2), and miss streams over lines left dirty in MRAM (B4), against the 90% and 80%
  targets; a read-modify-write stream over resident MRAM lines reported beside them (B5).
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
