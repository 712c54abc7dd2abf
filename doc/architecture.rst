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

Migration and maintenance
-------------------------

At most one migration per set is in flight. A swap starts only when neither line is in M or held
by an MSHR, eviction or back-invalidation, and the commit pass swaps the two tag entries as read
in that pass. Set/way and flush passes wait while a migration in their set is in flight.

Power
-----

``bt_pwr`` sits beside the banks on the ungated clock. It has one clock-gate control, one pair
sequencer, one step walker and one tag-shadow engine per bank, and a cluster sequencer that runs
the power-down and answers ``pwr_req``.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``bt_pwr``
     - cluster sequencer: deny rules, quiesce, drain, checkpoint start, accept, abort and clear;
       status towards the registers
   * - ``bt_pwr_gate``
     - idle count and clock enable of one bank
   * - ``bt_pwr_pair``
     - off and on sequences of the two SRAM way pairs of one bank
   * - ``bt_pwr_walk``
     - set/way steps over a range of sets and ways, one step per cycle
   * - ``bt_pwr_shadow``
     - tag-shadow sub-arrays, checkpoint writes with verify and retry, validity records, restore
       reads and tag-row writes
   * - ``bt_pwr_crc32``
     - combinational CRC-32 of a record

The gate enable is combinational from the wake sources, so a bank clock runs in the cycle its
first input arrives. Reset forces every gate open, because the bank flops reset synchronously.
The floor of two idle cycles lets a one-cycle output pulse that the bank registered in its last
busy cycle fall before the clock stops.

The power sequencer expects these rules of the bank side of ``bt_pwr_if``:

* ``bank_idle`` is high only when no bank output will change without a new input.
* ``tag_rsp_valid`` returns the rows in the order of the accepted ``tag_rd_valid`` requests, and
  the rows do not change while ``quiesced`` is high except through steps.
* ``tag_wr_ready`` stays low until the initialization walk has ended.
* ``steps_idle`` is low from the cycle after a step is accepted until the step's pass has
  finished and its write-back, if any, has its write response.
* ``quiesced`` covers the passes of steps, so it is low while a step is in flight.

Each bank's input-queue occupancy is counted in ``bt_pwr`` from the requests the ingress presents
and the credits the bank returns, because ``quiesced`` does not cover requests that wait in the
input queues.

Checkpoint. The engine reads the tag rows of one group of sets (four sets at 384-bit records),
packs the records with their CRC into a group buffer and hands its three words to the four
sub-array slots in rotation. A slot holds its word with the check bits until the write has
verified, so a retry needs no second read, and the next group is read while the slots write. The
sub-arrays write in parallel, so 768 words take about 192 writes of 40 cycles each. A word that
fails past the retry limit queues a clean step job for its sets in a four-entry FIFO, which holds
the failing slot while it is full. The step walker runs these jobs while the words are written, and the
validity record is written after the last word, the last job and ``steps_idle``. Before the
first word a validity record with the new sequence number and valid clear is written, so every
attempt has its own sequence number. A stale word left over from an aborted attempt therefore
never carries the sequence number of a later checkpoint.

Restore. Shadow reads are issued only on every other cycle, so the decoded words reach the BCH
decoder two cycles apart. A word with errors takes four cycles in the decoder and blocks its input
only in the third cycle after it, which then never meets a new word, so no skid buffer is needed.
Two group buffers take the decoded words by their decoder tag, because a corrected word comes out
after clean words that followed it. Each full group is unpacked one record per cycle into tag-row
writes, which wait for the end of the initialization walk.

We use flip-flops for the group buffers (two of 1,536 bits per bank) and the four slot registers
(533 bits each), each below the 4,096-bit limit.

If both validity records are unreadable, the sequence number restarts from zero. A stale word
with a matching sequence number could then pass if a later write of that word failed without
changing the row, and its sets would be restored from old tags. This needs two independent
faults and is left open.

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
     - 8,929 of 32,000 after the last SRAM write-back and 4,214 of 8,000 from reset, at 1,024
       sets (``make test``, ``pwr_roundtrip``); 9,044 with one word failing past the retry limit
       (``pwr_verify_fail``)

At 480 MHz a cycle is 2.08 ns and a 32-bit add takes about 1.1 ns at the slow corner, so tag ECC,
the 16-way compare and the victim choice each get their own stage.
