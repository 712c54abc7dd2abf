Buttress-L2 microarchitecture
=============================

The L2 is four address-interleaved banks, each a complete home node for its lines. A bank holds
the tags, the data, a slice of the snoop filter, its own miss and eviction buffers and its own
MRAM controller, so every coherence decision for a line is taken in one place and two banks
never need to agree on anything. Shared units sit around the banks.

.. code-block:: text

      core 0..3 ports (req, rsp, snp, snprsp)              APB4
                 |                                          |
           +-----------+                                +--------+
           | bt_ingress|  credits, crossbar, egress      | bt_regs|--> bank_cfg, irq
           +-----------+                                +--------+
             |  |  |  |   bt_bank_port_if                   ^ events
        +------+------+------+------+                        |
        |bank 0|bank 1|bank 2|bank 3|  bt_bank: tag pipeline, snoop filter,
        |      |      |      |      |  MSHRs, eviction, MRAM controller
        +------+------+------+------+
             |  |  |  |   bt_mem_if
           +-----------+
           |  bt_axi   |  AXI4 master, 256 bit
           +-----------+

The block runs on one clock with one synchronous reset. Bank clocks are gated through a
clock-gate wrapper, which does not make a separate domain.

Organization
------------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - banks
     - 4, selected by the hash in doc/interface.rst
   * - sets per bank
     - 1,024 (``SETS_PER_BANK``)
   * - ways
     - 16: ways 0-3 SRAM in two gated pairs, ways 4-15 MRAM
   * - snoop filter
     - per bank ``SETS_PER_BANK/4`` sets of 8 ways (8,192 entries in all)
   * - MSHRs, eviction entries, awaiting-write-response list
     - 8, 8 and 16 per bank, plus one refetch entry
   * - replay buffer, back-invalidation entries
     - 8 and 4 per bank
   * - MRAM
     - 4 sub-arrays per bank, sub-array = ``set[1:0]``, row = ``set[9:2] * 12 + way``, 3,072 rows
       of 512 data bits and 21 BCH check bits
   * - MRAM write queue
     - 16 lines per bank
   * - predictor
     - 1,024 entries in four per-core slices, decision bits copied in every bank

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - instances
     - job
   * - ``bt_ingress``
     - 1
     - core ports, bank hash, per-(core, bank) credits, request crossbar, response and snoop
       crossbar that keeps each bank's per-core order
   * - ``bt_bank``
     - 4
     - tag pipeline, tag and state arrays, replacement, hazards and replay, SRAM data, egress
       streams; contains the three units below
   * - ``bt_snoopf``
     - 1 per bank
     - snoop-filter rows, snoop issue, response collection, back-invalidation
   * - ``bt_mshr``
     - 1 per bank
     - MSHRs with merging, eviction entries, awaiting-write-response list, refetch entry
   * - ``bt_mramc``
     - 1 per bank
     - MRAM sub-array scheduling, write queue, forwarding, merging, compare-before-write,
       write-verify and retirement
   * - ``bt_ecc``
     - codecs in every bank
     - SECDED for tags, state, snoop-filter entries and SRAM words; DEC BCH for MRAM lines
   * - ``bt_axi``
     - 1
     - AXI4 master, ID assignment, write ordering
   * - ``bt_regs``
     - 1
     - APB4 registers, event counters, energy estimate, interrupts
   * - ``bt_place``, ``bt_migrate``, ``bt_pwr``, ``bt_maint``
     - 1 each
     - predictor, migration, power sequencing, maintenance and atomics (see the README for what is
       built)

Inside ``bt_l2`` the units connect through interfaces with modports (``rtl/if``). The package
``bt_pkg`` holds the shared widths, opcodes and message types. RAMs, clock gates and MRAM macros
are reached only through the wrappers in ``rtl/lib``, whose behavioral views are in
``dv/models``.

Ingress and egress
------------------

A core's request is registered at the port and decoded to its bank. The ingress holds four
credits per core and bank, one per slot of that bank's input queue for the core, and sends at
most one request per bank per cycle, round-robin over the cores. A WriteBack is collected into a
whole line before it is sent, so a bank always sees complete requests.

Each bank keeps one ordered stream per core for its responses and snoops. An entry is allocated
in P4 in decision order and its data may arrive later (two cycles for SRAM, about fifteen for
MRAM), so the head waits for its data and order is kept. The ingress drains each stream into the
core's response or snoop channel and takes the next message of a stream only when the previous
one from that bank has been fully accepted. That is how a snoop can never overtake the data that
installs a line. Streams of different banks interleave freely between the two channels.

Bank pipeline
-------------

One pass enters the pipeline per cycle. Sources, highest priority first: snoop responses and
back-invalidation completions, MSHR fills, migration steps, power and maintenance steps, the
replay buffer, core requests (round-robin over cores), prefetches and scrub.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - P0
     - source select, set-conflict stall, egress and queue reservations
   * - P1
     - read tag, way-state, replacement, snoop-filter and decision arrays; CAMs of MSHRs,
       eviction entries, awaiting-write-response list, back-invalidation entries, migration
       buffers and replay buffer
   * - P2
     - SECDED check and correction of tag, state and snoop-filter entries
   * - P3
     - 16-way and 8-way compares, hazard resolution, decision, victim choice, data read issue
   * - P4
     - array writes, table allocation, response, snoop and event issue

A pass does not leave P0 while any pass in P1 to P4 has the same snoop-filter set, which also
covers its L2 set. Every action of a pass concerns lines of its own set, so each pass is atomic
on its set and the pipeline needs no bypass.

The tag array (tag and signature index per way) and the SRAM data arrays are single-port and are
written only on fills, evictions, migrations, retirements and maintenance. A P4 write takes the
port, so P0 holds a read that would collide with it. Way state (MESI, dirty, poison, reused,
prefetch, write count, frequency, retired), replacement state, snoop-filter rows and the bank's
copy of the decision bits change on most passes and live in 1R1W arrays read in P1 and written in
P4.

Hazards and replay
~~~~~~~~~~~~~~~~~~

A request for a line held by an MSHR, an eviction entry, the awaiting-write-response list, a
back-invalidation, a migration or an earlier waiting request enters the replay buffer with the ID
of its blocker. Releases happen outside the pipeline, so every release is also compared with the
passes in P2 to P4, and a pass whose blocker has gone enters the buffer already awake. Requests
for one line replay in arrival order. A ReadShared or prefetch merges into an MSHR already reading
the line for ReadShared or prefetch, one target per core, and every other conflict waits. A
request leaves its input queue only when its pass commits or it enters the replay buffer, and the
input queues hold while the buffer is full.

The protocol models settled a few details of this scheme:

* Releases are compared with passes in P1 as well as P2 to P4. A write response that frees an
  awaiting-write-response entry in the same cycle as a request's P1 lookup would otherwise leave
  the request asleep.
* The P1 lookup checks for an earlier waiting request for the line first, so requests for one
  line replay in arrival order.
* A pass that lacks an MSHR, eviction entry, queue slot or victim commits nothing. A core request
  stays in its input queue and a replayed one stays in its slot, awake.
* A read hit takes its place in the core's ordered stream in P4, and the MRAM controller returns
  the row as it was when the read was accepted, so a later write of the line or of its row
  cannot change what the read returns.

Replacement
~~~~~~~~~~~

Invalid ways are taken first. Otherwise every way has a 2-bit access-frequency count that
increments on a hit, and a region's counts halve when one saturates. The victim is the least
recently used of the region's ways with the lowest count. Victim choice skips retired, gated and
masked ways, every way whose line is held by an MSHR, eviction, back-invalidation or migration,
and every way reserved for a pending fill. Fallback to the other region and bypass are decided
from the usable ways (in the requester's mask, not gated, not retired). A pass waits only when a
usable way exists but is held, because that wait is always ended by a release.

Misses, evictions and memory
----------------------------

Every request that cannot finish in its pass holds an MSHR. The region and victim are chosen in
the allocating pass, the victim is evicted at once and its way is reserved for the fill. A fill
writes the array (SRAM directly, MRAM through the write queue), sends the response and frees the
MSHR in the same pass. A dirty victim moves to an eviction entry, whose line buffer frees when the
AXI master takes the line. The line then waits in the 16-deep awaiting-write-response list until
its write response. A miss on a line in either structure issues no read until the response, and
the MSHR checks the list again when it issues the read. The refetch entry reads a clean line whose
data was uncorrectable, so recovery never waits for an MSHR.

``bt_axi`` uses ARID ``{bank, entry}`` and one AWID per bank, so each bank's writes complete in
order and the awaiting-write-response list is a FIFO. R and B are always ready.

MRAM path
---------

``bt_mramc`` owns four sub-array macros per bank. Reads are tagged and go ahead of writes on each
sub-array. A read returns the row as it was when the read was accepted, so a later write to the
same row, such as the fill of the line that replaces the one being read, is never visible to it.
The write queue keeps one entry per row. A later write merges into the entry, and if the entry's
array write has already started it restarts with the new data when the current attempt ends.
Fills write every word. A write into a line already in MRAM reads it first and writes only the
64-bit words that changed. An entry frees only after its array write has verified. A failing
write is retried up to ``RETRY_LIMIT`` times and then asks the bank to retire the way, pairing the
entry's current data with the tag the bank holds at that moment.

When the queue holds ``WQ_THRESHOLD`` lines, fills that would go to MRAM go to SRAM, migrations
pause, and a WriteBack that hits an MRAM line moves it to an SRAM way.

The BCH decoder passes a line with a zero syndrome in one cycle, so an MRAM hit costs one cycle
of issue, 13 of array and one of check.

The patrol scrub reads each valid line at a programmed interval. It holds a hazard on its line
and way from the read until its rewrite, poison or invalidation commits, so a correction can
never merge over a newer write. A demand read that finds an error starts such a scrub instead
of rewriting the line itself.

Placement
---------

The predictor is split into four 256-entry slices by core, each with its own training pipeline,
behind a crossbar from the four banks, so it trains up to four events per cycle. Decision bits are
copied into a small 1R1W array in each bank, rewritten whenever an entry's decision changes, so a
pass reads its placement in P1 without a shared port. Each bank has an event FIFO and stalls P0
when it is full, so no training event is lost. The fixed-point rules are in doc/interface.rst.

Migration, power and maintenance
--------------------------------

At most one migration per set is in flight. A swap starts only when neither line is in M or held
by an MSHR, eviction or back-invalidation, and the commit pass swaps the two tag entries as read
in that pass. Set/way and flush passes wait while a migration in their set is in flight.

A cluster power-down drains the bank and checkpoints each set's 12 MRAM tag entries, with a
sequence number and a CRC-32, into a 384-bit record, four records to three 512-bit words, 768
words per bank, written with the line BCH across four shadow sub-arrays in rotation (about 7,700
cycles). A validity record written last makes the checkpoint usable. It is cleared and verified
after a deny and after a restore, before any tag or MRAM line changes, so a later reset never
restores stale tags.

Memories and macros
-------------------

Simulation reads the behavioral macro models in ``dv/models``. Under ``SYNTHESIS`` the wrappers in
``rtl/lib`` select their synthesis views instead, from ``rtl/lib/synth.f``, and elab reads the
macros themselves as port views (``syn/macro_blackboxes.sv``, generated by
``syn/macro_views.py`` from the Liberty files).

We tile a wrapper onto the ASAP7 macros by these rules:

- An array of 4,096 bits or less stays in flip-flops, written as the behavioral model.
- A larger ``bt_ram_sp`` uses one of the fifteen single-port fakeram macros and a larger
  ``bt_ram_1r1w`` one of the three fakeregfile macros. The wrapper takes the macro whose tiles
  cover the array with the least area, counting each macro's LEF footprint with a 2 um halo on
  every side, and the fewest tiles on a tie (``bt_macro_pkg``).
- Rows of macros tile the depth and columns tile the width. The upper address bits enable one
  row, a register holds the row of the last read, and a multiplexer picks that row's output.
  Unused top bits of the last column are written as zero.
- The macros have no write mask, so a masked write is built from separate narrower RAMs, one per
  write-enable group. No wrapper does a read-modify-write.

The fakeram macros return the old row on a write, so in the synthesis view a write into the row
of the last read changes ``rdata_o``. Read data is therefore only defined in the cycle after its
read, which is how the bank arrays and the AXI store take it. The register files are not specified for a read and a
write of one row in the same cycle, so read-first holds only in the model.

The MRAM macro stands in as SRAM of its width (``bt_mram_sram``). It keeps the port timing of the
model: ``busy_o``, a read latency of 13 cycles, a read interval of 2 and a 40-cycle write that
raises ``wr_done_o`` at its end. The row of a read travels down the latency and reads the RAM one
cycle before its data is due. The write is held in a register and written in its last cycle, so
a late read never meets a write commit. There are nine RAMs per sub-array, one per write-enable
group (eight 64-bit words and the 21 check bits). ``wr_fail_o`` is tied low and nothing is
injected.

At 1,024 sets per bank the wrappers map as follows (``bt_macro_pkg`` rule, counted from the
elaborated design).

.. list-table::
   :header-rows: 1

   * - array
     - instances
     - size
     - view
   * - SRAM data, one per SRAM way (``bt_bank_arrays``)
     - 16
     - 1,024 x 576
     - 4 x 9 fakeram_256x64
   * - tags, one per way (``bt_bank_arrays``)
     - 64
     - 1,024 x 39
     - 2 x 5 fakeram_512x8
   * - MRAM data words, eight per sub-array (``bt_mram_sram``)
     - 128
     - 3,072 x 64
     - 12 x 1 fakeram_256x64
   * - MRAM check bits, one per sub-array (``bt_mram_sram``)
     - 16
     - 3,072 x 21
     - 6 x 3 fakeram_512x8
   * - way states (``bt_bank_arrays``, 1R1W)
     - 4
     - 1,024 x 256
     - 8 x 4 fakeregfile_128x64
   * - ages (``bt_bank_arrays``, 1R1W)
     - 4
     - 1,024 x 64
     - 8 x 1 fakeregfile_128x64
   * - snoop-filter rows (``bt_snoopf``, 1R1W)
     - 4
     - 256 x 296
     - 2 x 5 fakeregfile_128x64
   * - placement decision copy (``bt_bank_place``, 1R1W)
     - 4
     - 1,024 x 3
     - flip-flops
   * - AXI read first beats (``bt_axi_read``)
     - 1
     - 64 x 257
     - 1 x 12 fakeram_64x22

The way states, ages and snoop-filter rows are about 1.2 Mbit of register file over the four
banks. They are the arrays that move to single-port RAMs, after which only small 1R1W arrays
remain.

Flip-flop arrays
~~~~~~~~~~~~~~~~

These registers hold more than 4,096 bits and stay in flip-flops. Sizes are per instance and
there is one instance per bank.

.. list-table::
   :header-rows: 1

   * - array
     - size
     - why flip-flops
   * - input queues (``bt_bank_inq``, ``queue``)
     - 4 cores x 4 x 583 = 9,328
     - each core's queue is its own FIFO of 2,332 bits, and all four heads are read in every
       cycle for the round-robin request choice
   * - egress streams (``bt_bank_egress``, ``entry``)
     - 4 cores x 4 x 565 = 9,040
     - each core's stream is 2,260 bits, all four heads are read in every cycle, and MRAM data
       fills the data field of a slot after the entry was written
   * - MRAM write queue data (``bt_mramc``, ``wq_data_q``)
     - 16 x 533 = 8,528
     - read in one cycle for the issue head, a read hit and a retirement, and merged by later
       writes. Whether it moves to a single-port RAM is decided with the MRAM controller.
   * - MRAM read slots (``bt_mramc``, ``slot_data_q``)
     - 16 x 533 = 8,528
     - written from the write queue or the array and read for the decoder and for forwarding in
       the same cycle
   * - replay buffer (``bt_bank_replay``, ``request``)
     - 8 x 583 = 4,664
     - the picked entry is read combinationally in the cycle of its pick. The line data part
       alone is 4,096 bits.

The MSHR line buffers (``bt_bank``, 8 x 512), the eviction buffers (``bt_mshr``, 8 x 512) and
the AXI write line buffers (``bt_axi_write``, 4 banks x 2 x 512) hold exactly 4,096 bits each
and stay in flip-flops. The list comes from ``syn/arrays.py`` on slang's elaborated design of
``bt_l2`` with ``SYNTHESIS`` defined, checked against the RTL for wires (the ingress crossbar view
``msg`` is one). The flip-flop FIFOs typed by a parameter (``bt_flop_fifo``) hold at most two
entries of about 600 bits and were sized by hand. Units that were not in the design at the time
(predictor, power sequencer) are not included.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - path
     - cycles
   * - SRAM read hit, accept to first beat
     - ingress 2, P0-P3 4, data array 1, SECDED 1, egress 2: 10 of 12
   * - MRAM read hit
     - ingress 2, P0-P3 4, MRAM issue 1, array 13, BCH check 1, egress 2: 23 of 24
   * - streaming hits
     - one pass per cycle per bank, one line per cycle into the egress streams, each core
       channel drains 128 bits per cycle
   * - miss streams
     - 80% of AXI read bandwidth is 0.4 lines per cycle, about 28 lines in flight at 60 cycles,
       against 32 MSHRs that free at fill hand-off
   * - MRAM writes
     - 4 sub-arrays per bank at one line per 40 cycles, 0.1 lines per cycle per bank
   * - checkpoint, restore
     - about 7,700 of 32,000, about 2,600 of 8,000

At 480 MHz a cycle is 2.08 ns and a 32-bit add takes about 1.1 ns at the slow corner, so tag ECC,
the 16-way compare and the victim choice each get their own stage.
