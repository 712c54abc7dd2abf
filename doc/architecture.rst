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
       crossbar that keeps each bank's per-core order, stride prefetchers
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
   * - ``bt_place``
     - 1
     - predictor: four per-core slices of 256 entries, event crossbar, decision updates
   * - ``bt_pwr``
     - 1
     - bank clock gates, way-pair gating, cluster power-down, tag-shadow checkpoint and restore
   * - ``bt_maint``
     - 1, and the atomic ALU in every bank
     - maintenance sequencer (set/way, by-address and flush-all operations); far atomics
   * - ``bt_migrate``
     - 1 per bank, instantiated in the bank pipeline (``bt_bank_migrate``)
     - write counts, swap and demotion engine with two migration buffers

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

Each core port has two request slots in age order. A slot may be sent when no older slot of the
core names the same bank, so the two slots that may be sent always name different banks and a
core can send to two banks in one cycle. A request that waits for one bank's credit therefore
holds back neither the other slot nor later requests to other banks. The port stops accepting
only when both slots wait. Requests of one core to one bank leave in arrival order, which keeps
the order of every line, and requests to different banks have no order between them.

Stride prefetcher
~~~~~~~~~~~~~~~~~

Every core port has its own prefetcher (``bt_ingress_prefetch``) with the four streams of
doc/interface.rst in flip-flops. A ReadShared accepted in cycle ``t`` goes through three
registered steps:

* cycle ``t + 1``: the stream's owner and last line are read and the 34-bit line difference is
  taken, with its range check;
* cycle ``t + 2``: the stream is written, and the target line and its bank are formed. The target
  only adds twice the stride to the line within the 4 KB page, an 8-bit add;
* from cycle ``t + 3``: the prefetch waits in its stream's entry and can be offered.

The update step writes the owner on every trigger and the last line on every trigger except an
access off the stride of a stream with confidence 2 or 3, which keeps it. A trigger one cycle
behind another on the same stream therefore takes the owner from the update step, and the last
line from the update step unless that step keeps it, in which case the stream's own copy is
already right. The choice is made from the update step's registers before the 34-bit
subtraction. Stride and confidence are read only in the update step, one cycle after the previous
write, and need no forwarding.

Each stream has one entry for a waiting prefetch (line, bank and PC, 48 bits). A new prefetch of
the stream replaces the entry, and if the old one was not taken in that cycle it is counted as
dropped. The core offers the first waiting entry at or after a turn pointer, and the pointer
moves past the offered stream in every cycle with an offer, so a prefetch that its bank refuses
does not hold back the core's other streams. An offer is a 4-way select from registers, and the
ingress answers it in the same cycle.

Each bank has a second round-robin arbiter for prefetches. It grants only in a cycle in which no
demand slot of any core asks for the bank, and only to a core that holds at least two credits for
it. A sent prefetch takes a credit, which the bank returns at P4 like any other.
``prefetch_issued`` pulses in the cycle after the grant and ``prefetch_dropped`` in the cycle
after the displacement, and both can pulse in the same cycle for two streams. While
``prefetch_en`` is 0 the streams, the steps and the waiting entries are cleared, the turn returns
to stream 0 and no drop is counted. The demand path is unchanged, so the unloaded hit latencies
stay as they were.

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
replay buffer, core requests (round-robin over cores) and scrub. Prefetches from the ingress
arrive in the input queue of the core that triggered them and are taken in its turn. After a
step pass, an awake replay request that can go is taken before the next step. A step refused for
a line that a waiting request holds runs again at once and keeps its set busy, so without this
turn the step and the request would wait on each other for ever.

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
     - SECDED check and correction of tag, state and snoop-filter entries; 16-way and 8-way
       compares and the hit ways; ways and filter entries held by MSHRs of the set, ways named
       by a swap of the set, filter entries of lines in migration, ways whose line is under
       back-invalidation, and the table compare of a step's line; victim candidates of each
       SRAM pair and of the MRAM region, the free filter entry and the filter victim; all
       registered for P3
   * - P3
     - hazard resolution and decision from the registered vectors, placement region and the
       victim picked from the registered candidates
   * - P4
     - SRAM data read or write, MRAM read issue, array writes, table allocation, response, snoop
       and event issue
   * - P5
     - SECDED check of the SRAM line read in P4, which goes to the egress slot, eviction entry
       or MSHR allocated in P4, to the refetch entry and to the migration engine

A pass does not leave P0 while any pass in P1 to P5 has the same snoop-filter set, which also
covers its L2 set. Every action of a pass concerns lines of its own set, so each pass is atomic
on its set and the pipeline needs no bypass.

The vectors registered in P2 stay exact in P3 for the same reason. Only a pass of the same set
can allocate an MSHR, an eviction entry, a back-invalidation or a replay entry for a line of the
set, and none is ahead of the pass. A release in P2 or later can only make a vector stale in the
safe direction, and the blocker compare catches it as it catches the P1 matches.

No search over the ways starts in P3. ``bt_bank_candidates`` finds in P2, for each SRAM pair
and for the MRAM region, the way that victim choice would take there (see Replacement), with
its frequency and age, whether the group has a way the core may use, and whether such a way is
under back-invalidation. P3 picks the region from the placement decision, the write-queue
threshold and these flags, and in the SRAM region compares the two pair winners in the order
of the choice itself. The pairs stay apart until P3 because ``pair_off_req`` can rise between
P2 and P3, and a pair counts as gated from that cycle. The snoop filter finds its hit way, a
free entry and its victim in P2 as well. Its victim pointer moves with every P4 row write, so P2
starts from the value the pointer will have in the pass's P3. The way masks are read in P2, so
a mask written through APB applies to passes from P2 on.

P3 ends at registers on every side. The MRAM read leaves from P4 registers (``q_mram_read``, its
tag, way and line), and P0 counts the passes in P1 to P4 against the read queue's free entries
for this reason. A pass in P5 has already pushed its read, which ``mram_read_pushed`` covers
until the controller's free count shows it. The SRAM data RAM takes its enable, write and way
from P4 registers (``q_sram_valid``, ``q_sram_write``, ``q_sram_way``) and its set and write
data from the P4 stage register, so an SRAM hit costs one cycle more than before.

P5 data stage
~~~~~~~~~~~~~

Every allocation stays in P4, and only the SRAM line arrives a cycle later. P0's reservations
and the slot, entry and sequence numbers that P3 hands out are therefore unchanged, and a pass
in P5 reserves nothing. Every array write also stays in P4, and nothing is written to an array
from P5.

.. list-table::
   :header-rows: 1

   * - user of the line
     - P4
     - P5
   * - egress (``bt_bank_egress``)
     - slot allocated with its message and the way's poison bit, not ready
     - line written, its uncorrectable flag added to the poison, slot ready unless the refetch
       entry holds the reply
   * - eviction entry (``bt_mshr``)
     - entry allocated with the victim's line address and poison, not ready
     - line written, its uncorrectable flag added to the poison, entry ready
   * - MSHR line buffer (``bt_mshr``)
     - command applied (allocation or phase change)
     - line, ``has_data``, ``poison`` and ``corrected`` written
   * - refetch entry (``bt_bank_refetch``)
     -
     - the reply of a clean hit whose line is uncorrectable is held and its line refetched
   * - migration engine (``bt_bank_migrate``)
     -
     - every step result and every swap or demotion request, with the line and its SECDED flags
   * - error log (``bt_bank_read_errors``)
     -
     - report of a corrected or uncorrectable SRAM word

Nothing can read the line between P4 and P5. The egress slot and the eviction entry are not
ready, and an MSHR of the pass's set cannot be picked by P0 while the pass is in P5 because the
set-conflict window covers P5. An atomic, a scrub correction and the drop or poison of a line
with an uncorrectable error need the line before they act, so they go through an MSHR and a
completion pass as before.

Every migration request and step result reaches the engine from P5, where the SRAM line read in
P4 and its SECDED flags are known. We keep one rule for what meets at the engine:

* The engine takes requests and results only from P5, in pass order. One pass is in P5 at a
  time, so at most one request or one result arrives in a cycle, and never both.
* The engine offers its next step only after the previous one has been taken and its offer
  cleared, so two step passes leave P0 at least two cycles apart and are never in P4 and P5
  together. A core pass in P5 can carry a request while a step pass is in P4.
* The one access from P4 is the swap commit's read of its partner line (``cold_data``). It sees
  the buffer as it was before the cycle, so it does not see a P5 result of the same cycle. A
  commit is offered only after the result of its own read step has been applied, and a result
  of the other buffer does not touch this one, so the read is always complete.

``bank_p5_migrate_order`` runs swaps of two neighbouring sets in both buffers at once. It checks
that every step pass gives exactly one result, in the order the passes entered P1, and that no
two step passes are in P4 and P5 in the same cycle.

The demotion of a clean victim whose line is uncorrectable is dropped in P5, and a dirty victim
goes to its buffer with its poison bit set. The dropped line has left the L2, so its eviction event
is pushed from P5, ahead of the P4 events of the same cycle, and P0 keeps one more event FIFO
entry free while a pass is in P5. The commit writes the line into MRAM with a fresh
BCH code and the poison bit into the way state (see ECC and errors for where poison is kept). A
demoted line with its poison bit is not answered from its buffer, whose copy carries no poison,
so a ReadShared of it waits for the commit. The engine's free count is registered, and P3
subtracts the requests in P4 and P5 from it. A buffer is allocated a cycle later than before,
which only passes of its set could notice, and no other pass of the set is in P1 to P5 at that
time.

Arrays
~~~~~~

The PDK has no dual-port macro, so every set-indexed array of the bank is single-port
(``bt_ram_sp``). The tag array (tag and signature index) has one RAM per way and is written only
on fills, retirements, tag-row writes and maintenance. Way state (MESI, dirty, poison, reused,
prefetch, write count, frequency, retired), replacement ages and snoop-filter rows are rewritten
by every pass, so each of these three arrays is split over four RAMs by ``set[1:0]``. The
snoop-filter set has the same low bits, so one compare serves all three. The read is issued in P0
with the data in P1, and the row is written back in P4.

A P0 read must never meet a P4 write in the same RAM. P0 therefore holds every source whose
``set[1:0]`` equals that of the pass in P4, and every source while P4 writes the tag array, and a
lower source whose RAMs are free may go instead. A cycle in which no pass enters and a source was
held only by an array port raises ``array_stall`` (PERF counter 0), and one in which a source was
held only because the predictor event FIFO lacks room raises ``place_stall`` (PERF counter 1).
The bank's copy of the decision bits (1,024 x 3 bits) is below the 4,096-bit limit and stays a
1R1W array.

In ``bank_random1024`` (``make test``) P0 was held for an array port in 1,021 cycles against
6,196 passes, 14.1% of the cycles in which a pass entered or was held. The four sets of that
test all have ``set[1:0]`` = 3, so every pass shares its RAMs with the pass in P4 and the figure
is close to the worst case. The 16-set random tests (``bank_random16_*``) print 0.5% to 0.8%.

Power and maintenance passes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The power sequencer and the maintenance port reach the bank through ``bt_pwr_if`` and
``bt_maint_if``. Their set/way steps and tag-row reads and writes are passes of their own, taken
at the priority of power and maintenance steps, and every other hook is a status output.

* A step carries its set and way. P2 compares the way's line with the tables and, while an
  MSHR, eviction entry, awaiting-write-response entry, back-invalidation or replay entry holds
  that line, P3 commits nothing, so the step runs again. ``step_ready`` (``op_ready`` for the maintenance port) is
  given when the step commits in P4, and one step is in the pipeline at a time.
* Two ``bt_bank_drain`` instances count refusals, one for the power sequencer's steps and one for
  set/way maintenance steps. From the eighth refusal on, a new core request that hits the
  step's way waits in the replay buffer with the step as its blocker (``BLOCK_STEP``, id 1 for
  maintenance), and the step's P2 check leaves out the replay entries that wait for it.
  Replayed requests, which were in the bank before, still go first. The commit of the step
  releases the waiting requests, and so does the withdrawal of a power step. The maintenance
  sequencer offers a step until it is taken, so only a commit clears that count.
* A refused step enters P0 again in the first cycle its set is free, and steps rank above core
  requests, so while a step is refused a new core request for its set normally waits in its
  input queue and never reaches P3. The replay wait above catches the requests that enter while
  the step is held out of P0, for example while no eviction entry is free.
* Clean writes a dirty line to memory through an eviction entry and leaves it clean,
  clean-invalidate also invalidates it, and invalidate drops it. The snoop filter is not
  touched.
* ``steps_idle`` is low while the latest write-back of a power step waits for its write response.
  Writes complete in order, so that one stands for all earlier ones.
* Every committed maintenance operation waits in an in-order queue of eight, with the sequence
  number of its write-back if it has one. The head gets its ``op_done`` pulse when that write has
  its response, or at once without a write-back, so every accepted operation gets exactly one
  pulse, at most one per cycle and in acceptance order, at the earliest two cycles after its
  commit. ``op_ready`` stays low while the queue is full, so the sequencer may offer operations
  back to back.
* A by-address operation carries its line and is compared with the tables like a step. When
  cores must be snooped (any holder for clean-invalidate, an exclusive holder for clean), the
  pass allocates a back-invalidation entry for the line and sends CleanInvalid or CleanShared
  snoops through it. Clean-invalidate drops the filter entry at once, as a back-invalidation
  does, and clean leaves it with the exclusive bit cleared when the responses are in. This pass
  does not give ``op_ready``. The operation runs again, waits while the entry holds the line,
  and then cleans or clean-invalidates the L2 copy like a set/way step, now giving
  ``op_ready``. Dirty snoop data goes into the L2 copy, or to memory when the L2 has none, in
  which case the operation waits for that write's response like any other held line.
* A tag-row read or write is accepted in P0. A read returns the set's 12 MRAM ways on
  ``tag_rsp_*`` in the cycle after its P3. A write rewrites the 12 MRAM tags, and each valid way
  becomes E with the given dirty, poison and retired bits, signature index 0, frequency 0 and
  reused 0. The SRAM ways and the ages are not touched.
* ``bank_ready`` rises in the first cycle after the initialization walk in which
  ``restore_busy`` is low, and stays high until reset. Passes of the power port run from the end
  of the walk, so the sequencer restores tags while the core ports are still closed. The ingress
  opens the core request and snoop-response ports only while ``rst_n`` is high and every bank's
  ``bank_ready`` is high. The ``rst_n`` term closes them in the first cycle of a reset, before the
  reset edge clears ``bank_ready``.
* ``quiesce_req`` stops P0 from taking core requests, which stay in the input queues.
  ``quiesced`` is high while ``quiesce_req`` is high and no pass is in P1 to P5 and no MSHR,
  eviction, awaiting-write-response, back-invalidation, replay, refetch or step is pending and
  the MRAM read and write queues are empty.
* ``bank_idle`` additionally needs empty input queues, egress streams and predictor event FIFO.
  An idle bank is woken by a core request, a snoop response, a decision update and any request
  of the power or maintenance port, so those inputs need a running clock.
* ``pair_off_req[p]`` takes SRAM ways ``2p`` and ``2p+1`` out of allocation at once, and
  ``pair_busy[p]`` is high while an MSHR, or the one being allocated in P4, holds or reserves one
  of them.
* ``sf_empty`` is high when no filter entry is valid with a holder. A flag per filter set is
  rewritten with the row in every P4, so the flags never drift from the rows.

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

A prefetch gets no message at all, so P0 reserves no egress entry for it and its credit returns in
P4 like any other. A prefetch that finds its line in the L2 or listed in the snoop filter commits
with no effect. One that would wait (an MSHR it cannot merge into, any other hazard, no free MSHR,
eviction entry or victim) or whose fill would be bypassed is dropped instead, so prefetches never
hold replay entries. A prefetch miss fills the line with its prefetch bit set, and a prefetch
target merged into a ReadShared MSHR is skipped when the fill answers the demand targets.

The protocol models settled a few details of this scheme:

* Releases are compared with passes in P1 as well as P2 to P4. A write response that frees an
  awaiting-write-response entry in the same cycle as a request's P1 lookup would otherwise leave
  the request asleep.
* The P1 lookup checks for an earlier waiting request for the line first, so requests for one
  line replay in arrival order.
* A pass that lacks an MSHR, eviction entry, back-invalidation entry or victim commits nothing
  and waits in the replay buffer for any release that can end the wait. No free MSHR waits for an
  MSHR release, and no free eviction or back-invalidation entry for a release of that kind. When
  every usable victim way or snoop-filter entry is held by an MSHR or a migration buffer, the pass
  waits for an MSHR or a migration-buffer release (``BLOCK_ANY_HOLD``). The pipeline model keeps
  such a pass awake instead, so its liveness check does not cover these waits.
* A read hit takes its place in the core's ordered stream in P4, its SRAM line fills the place in
  P5, and the MRAM controller returns the row as it was when the read was accepted, so a later
  write of the line or of its row cannot change what the read returns.

Replacement
~~~~~~~~~~~

Invalid ways are taken first. Otherwise every way has a 2-bit access-frequency count that
increments on a read hit that needs no snoop and is answered from its way, and a region's counts
halve when one saturates. The victim is the least recently used of the region's ways with the
lowest count. Victim choice skips retired, gated and masked ways, every way whose line is held by
an MSHR, eviction, back-invalidation or migration, and every way reserved for a pending fill.
Fallback to the other region and bypass are decided from the usable ways (in the requester's mask,
not gated, not retired). A pair counts as gated from the cycle its ``pair_off_req`` rises. A pass
waits only when a usable way exists but is held, because that wait is always ended by a release.

Misses, evictions and memory
----------------------------

Every request that cannot finish in its pass holds an MSHR. The region and victim are chosen in
the allocating pass, the victim is evicted at once and its way is reserved for the fill. A fill
writes the array (SRAM directly, MRAM through the write queue), sends the response and frees the
MSHR in the same pass. A dirty victim moves to an eviction entry, whose line buffer frees when the
AXI master takes the line. The line then waits in the 16-deep awaiting-write-response list until
its write response. A miss on a line in either structure issues no read until the response, and
the MSHR checks the list again when it issues the read. The refetch entry reads a clean line whose
data was uncorrectable, so recovery never waits for an MSHR. A reply that finds the entry busy
keeps its egress slot and waits in a queue with one place per egress slot. The entry takes the
queued replies in order, each with its own drop pass and memory read, so every such reply
returns data read again and none returns poison. A waiting reply gets the line as memory holds
it when its read is issued.

``bt_axi`` uses ARID ``{bank, entry}`` and one AWID per bank, so each bank's writes complete in
order and the awaiting-write-response list is a FIFO. R and B are always ready.

The energy estimate (counter 15) is taken from the array ports, not from the hit events. Each
bank reports on ``events`` the SRAM data-port access of its P4 (``sram_read``, ``sram_write``),
the macro reads its MRAM sub-arrays issue, compare reads included (``mram_reads``, from
``bt_mramc``), the finished MRAM line writes, its tag reads and writes, and the line reads its
MSHRs hand to ``bt_mem_if`` (``mem_read``). ``bt_regs_counters`` weighs each of them with its E
register. A read answered from a migration buffer or from the write queue touches no data port,
so it adds no data-array weight although it counts as a hit.

MRAM path
---------

``bt_mramc`` owns four sub-array macros per bank. Reads are tagged and usually go ahead of writes
on each sub-array. A read returns the row as it was when the read was accepted, so a later write
to the same row, such as the fill of the line that replaces the one being read, is never visible
to it. The write queue keeps one entry per row. A later write merges into the entry, and if the
entry's array write has already started it restarts with the new data when the current attempt
ends. Fills write every word. A write into a line already in MRAM reads it first and writes only
the 64-bit words that changed. An entry frees only after its array write has verified. A failing
write is retried up to ``RETRY_LIMIT`` times and then asks the bank to retire the way, pairing the
entry's current data with the tag the bank holds at that moment.
The read slots, read issue, line decoder and response port are in ``bt_mramc_read``, and each
sub-array's write engine is a ``bt_mramc_subarray``.

When the queue holds ``WQ_THRESHOLD`` lines, fills that would go to MRAM go to SRAM, migrations
pause, and a WriteBack that hits an MRAM line moves it to an SRAM way. Such a WriteBack counts as
an SRAM write hit, because its data is written there, and every other taken WriteBack that hits
counts in the region it hits. The moving WriteBack's MSHR carries the line's signature and a reused
flag, and its fill writes both into the SRAM way, because the move is a hit and not a new fill. A dropped WriteBack and snoop data written into the L2 copy count
no write hit.

The BCH decoder passes a line with a zero syndrome in one cycle, so an MRAM hit costs one cycle
of issue, 13 of array and one of check.

The patrol scrub (``bt_ecc_scrub``) is the lowest pass source of its bank. Its pass reads the
line into an MSHR, like the first read of an atomic, and the MSHR holds the line and its way from
the read until the completion pass rewrites, poisons or drops it. Requests for the line wait on
the MSHR, set/way and by-address operations see it held, and a correction can therefore never
merge over a newer write. A rewrite writes the whole line (SRAM data, or an MRAM fill through the
write queue). A pass that finds no free MSHR or a held line skips that line.

A demand read that finds a correctable error in SRAM or MRAM data does not rewrite the line. Its
error report names the line and way, and the scrub takes them as a target ahead of the patrol,
at the same lowest priority, while ``scrub_en`` is set. The target pass reads only that way and
only if it still holds the line. One target waits at a time, and a later one is dropped, since
the patrol reaches its line anyway.

Error reports leave each bank through ``err_report`` from a four-entry queue (``bt_bank_errors``).
The row errors of a pass (tag, way state and filter), the SRAM data read in its P4 and an MRAM
read response can arrive in one cycle. The line and way of an MRAM read are recorded at issue in
a table indexed by the read tag, 32 x 38 bits of flip-flops. A report that finds the queue full
is dropped, and the bank counts it on ``err_lost`` (up to three in a cycle) in the cycle after,
as it would have sent a report. The error log adds these counts to ERR_COUNT and sets its lost
bit, and never logs their addresses.

Each sub-array works on its queued writes in arrival order. Its engine counts the cycles that its
next macro command (the compare read or the array write) waits behind reads. At
``WRITE_WAIT_LIMIT`` (16 cycles) the command is aged, and from then on only the reads already
queued for that sub-array issue before it. New reads wait until the command has taken the macro.
A read of the row being written can only be one of the reads let through, because a read that
arrives while the row has a queue entry is forwarded from the entry. The rule therefore keeps the
read ordering above. The bounds below assume no verify failure:

* An aged command issues at most 16 + 2 x 16 + 2 = 50 cycles after it became ready, since at most
  16 reads (the read slots) can be queued ahead of it and the macro takes one read every two
  cycles.
* An engine whose head entry is queued gets the queue-line port within 4 cycles (see "Queue and
  slot storage").
* A write accepted while its sub-array has no other queued write finishes, and frees its entry,
  within 2 x 50 + 62 = 162 cycles. The 62 cycles are accept and start (2), the wait for the
  queue-line port (4), the compare read (13 plus 1), the array write (40) and the hand-over (2).
* Each queued write ahead of it in the same sub-array adds at most 162 cycles.

With a read offered every two cycles to one sub-array, ``tb_mramc`` (``make test``, test "write
under a continuous read stream") measured 93 cycles for a partial write and 62 for a fill against
the bound of 162, and 456 cycles for four partial writes against 648. The same test run on the
controller before this rule timed out with the write still queued after 80,000 cycles. When no
write command is aged the read path is unchanged, so the unloaded read still takes 15 cycles
(``tb_mramc``, test "latency").

Queue and slot storage
~~~~~~~~~~~~~~~~~~~~~~

The lines of the write queue and of the read slots are kept in four ``bt_ram_1r1w`` RAMs per
bank, each with one read port. The header of a queue entry (valid, state, set, way, full and
restart bits) and the state of a slot stay in flip-flops, so each accepted line is written into
one RAM row once and only its header changes afterwards. The queue lines are kept twice, so that
forwarded reads have a port of their own.

.. list-table::
   :header-rows: 1

   * - RAM
     - size
     - written by
     - read by
   * - forward lines (``bt_mramc``, ``u_forward_lines``)
     - 16 x 533
     - every accepted write, from the stage register in the cycle after its accept stage
     - a forwarded read
   * - queue lines (``bt_mramc``, ``u_queue_lines``)
     - 16 x 533
     - the same writes as the forward lines
     - the retirement request and the four engine starts, in round-robin order
   * - parked rows (``bt_mramc_read``, ``u_parked_rows``)
     - 16 x 533
     - an array return that cannot enter the decoder
     - the decoder feed, one cycle before the row enters the decoder
   * - waiting lines (``bt_mramc_read``, ``u_waiting_lines``)
     - 16 x 512
     - a forwarded line that finds the response port taken by the decoder
     - the response port, in a cycle the decoder cannot use it

An accepted write is held for one cycle in a stage register (533 bits, the line and its check
bits) and is written into its entry's row of both line RAMs in the next cycle. A reader of the
queue lines therefore always finds the entry as it was before the current accept stage, which is
what the flip-flop array gave. The register-file macros leave a read and a write of one row in
the same cycle undefined, so a read of the row that the stage register is writing is not issued.
Its line comes from a copy of the stage register taken in that cycle (the bypass, another 533
bits). Both RAMs bypass the same stage register, so one copy serves both. Every reader gets its
line in the cycle after the read:

* A forwarded read always gets its port, and it leaves on the response port in the next cycle
  unless the decoder holds the port, so a forwarded read answers two cycles after ``rd_valid``
  however many reads and starts are under way.
* The five readers of the queue lines (the engine starts of sub-arrays 0 to 3 and the
  retirement request) take the port in round-robin order. The turn moves past each grant, so a
  waiting reader is granted after at most four grants to the others, within 4 cycles. The
  grant is one-hot, and each reader's entry is compared with the stage register beside the
  grant, so the read enable, the bypass and the address follow from the grant by AND-OR. The
  engine copies the line in the next cycle, and a fill that issues in that cycle takes it
  straight from the RAM port, so a start adds no cycle.
* The retirement request reads its entry as it is raised and keeps the line in a 512-bit copy
  until the handshake. The copy takes every merge while the request is up.

With a forwarded read in every cycle at a line that stays queued, ``tb_mramc`` (``make test``,
test "engine start under a forwarded read in every cycle") measured the fill command of another
sub-array 3 cycles after its ``wr_valid``, as with no reads, and every forwarded read answered in
2 cycles.

We chose the second copy over a turn between forwarded reads and starts on one port. A forwarded
read that gives up its turn must still return the entry as it was at its acceptance, and a merge
of that entry in its accept stage writes the row in the very cycle the delayed read would need,
which takes a snapshot register per delayed read. The copy costs one more 16 x 533 RAM per bank,
which the unit synthesis before this change put at 14 cells and 1,226 um2.

The write queue orders a merge against the readers of its entry as follows, where a write is
accepted in the cycle of ``wr_valid`` and merges in the next (its accept stage):

* Forwarded read. The read returns the entry as it was when the read was accepted. A write
  accepted in the same cycle as the read is not part of the line, even though it merges into the
  entry in the cycle the entry is read. A write accepted one cycle before the read is part of it,
  through the bypass.
* Engine start. A merge whose accept stage is the cycle of the start comes after the start. The
  engine takes the line without the merge, the merge marks the entry for a restart, and the next
  attempt writes the merged line.
* Retirement. Every write accepted before the handshake is part of the retired line. A merge in
  the cycle that reads the entry for the request is taken from the stage register in the next
  cycle, a merge while the request is up updates the copy, and a write in its accept stage at the
  handshake is passed through to ``retire_data``.

On the read side an array return goes straight into the decoder unless a parked row is on the
RAM port or the decoder is busy with a correction, in which case it is parked under its slot. A
parked row is read one cycle before it enters the decoder and goes ahead of a live return in that
cycle. A live return that finds no parked row on the port enters at once, so the unloaded read
still takes 15 cycles (``tb_mramc``, test "latency"). A waiting forwarded line is read only in a
cycle with no decoder input, no correction in the decoder's last stage and no new forwarded read,
which leaves the response port free in the next cycle. Under load a waiting line therefore leaves
later than it did from flip-flops, and only after a cycle without decoder input.

In unit synthesis (``make synth SYNTH_TOP=bt_mramc SYNTH_PARAMS="SETS 1024"``, tree 3a9a6a3)
the worst setup slack is +171.7 ps, from ``rst_n`` to ``evt_read_o``, and every macro input has
more than 300 ps. On tree 2defca4, before the tile buffers, the read enable of the queue lines
had +841.8 ps on 18 cells from a register and the one of the forward copy +902.8 ps on 10. The write pins of
both RAMs come straight from registers.

The bound checkers ``bt_mramc_checker`` and ``bt_mramc_read_checker`` assert that each RAM never
sees a read and a write of one row in the same cycle, that at most one reader takes the queue
lines in a cycle, that every line read from the queue equals the entry as the checker's own copy
has it, and that a waiting line only leaves for a free response port.

ECC and errors
--------------

Tag entries ({tag, signature index}), the way state of each way, snoop-filter entries ({valid,
exclusive, presence, tag}) and each 64-bit SRAM word carry a Hsiao SECDED code and are stored as
{check, data}. Data bit i takes the i-th column of odd weight three or more, in order of weight
and then of value, and check bit j takes the column ``1 << j`` (``bt_ecc_pkg``). The syndrome is
the check recomputed from the data XOR the stored check. A syndrome equal to a column corrects
that bit, and any other non-zero syndrome is uncorrectable. MRAM lines use the DEC BCH code
described under MRAM path, where S1 and S3 are the sums of ``alpha^p`` and ``alpha^3p`` over the
flipped code positions p.

Tag, way-state and filter rows are checked in P2, and their per-way flags and syndromes are
registered into P3 (16 tag, 16 way-state and 8 filter syndromes per bank, 248 flip-flops of
syndrome bits at 1,024 sets). ``bt_bank_pipe`` picks the entry to report in P3 and registers the
row report into P4, so the choice stays off the P3 decision path. SRAM words are checked in P5,
where the syndrome of the first word with the reported kind of error is picked. The MRAM decoder
carries its syndrome bits down its pipeline with the line, and ``bt_bank_errors`` adds them to
the report it builds from the response.

The tag-shadow decoder in ``bt_pwr`` has the same syndrome output, which is not used because
restore failures are not logged.

Poison is kept in the way state and the checkpoint record, never in a data code. A line is
written with a good code whatever its poison bit, as after a demotion of a dirty line with an
uncorrectable error or a fill whose memory read failed. Every user of a line therefore ORs the
way's poison bit with the result of the line's own check:

* A read hit, and a completion that answers from the L2 copy, takes the poison bit into its
  egress slot in P4, and the SRAM check in P5 or the MRAM check on the line's return adds its
  uncorrectable flag.
* An eviction entry takes the poison bit at allocation, and the SRAM or MRAM line adds its flag
  when it arrives, so the write-back carries ``wuser`` poison. A CleanShared or CleanInvalid that
  drains the L2 copy follows the same rule, whether P3 allocates its entry or the completion pass
  does after a snoop. Data that goes to memory without an L2 copy (a bypassed WriteBack, snoop
  data for a line the L2 does not hold, an atomic result with no way) keeps the poison of the
  pass that carries it.
* A demotion carries the poison bit in the cold line's state, with the SRAM flag added in P5.
* An atomic's read of the L2 copy sets its MSHR's poison from the way, and the line's check adds
  its flag when the line arrives, so the atomic answers with poison and writes the line back
  poisoned. A scrub read starts from a clear flag, because its completion drops or poisons the
  line on the check's flag alone.

Tests reach the stored rows through the RAM models. Each SRAM and register-file model instance
registers its hierarchical name at time 0 in ``bt_sram_inject_pkg``, and a testbench finds the
instance that holds a bank's tag, way-state, filter or data rows by parts of that name. It can
flip bits of a stored row, flip bits of the next read only, and copy a row out. The controls
start cleared, and the models do nothing with them until one is set.

Older copies of a line
----------------------

Several places keep a copy of a line's data or state across passes, and every pass that can
change the line may run while such a copy exists. An older copy must never be written back over
a newer one. We use four rules for this:

* The set-conflict stall. Only one pass of a set is in P1 to P4, so a copy taken and used within
  one pass cannot be overtaken.
* A hold. The holder names the line, so requests for it wait in the replay buffer, victim and
  partner choice skip its way, filter victim choice skips its entry, and scrub passes skip it.
* A refusal. A step, a by-address operation, a retirement or a migration step that finds the
  line held commits nothing and runs again later.
* A superseded mark. The change goes ahead and marks the copy, and the holder then writes
  nothing from it.

The table pairs each copy with each kind of change. "No test" means that no test was found that
makes the pair happen and checks the outcome, even where the rule follows from the RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 24 38 20

   * - copy
     - change meanwhile
     - rule
     - shown by
   * - scrub read (MSHR)
     - store, WriteBack or atomic
     - hold: the request waits for the scrub MSHR
     - ``bank_scrub``
   * - scrub read
     - answer to a request's snoop
     - hold: a scrub skips a line that an MSHR holds, and a request for the line waits, so no
       request snoops it
     - ``bank_copies_scrub_snoop``
   * - scrub read
     - back-invalidation answer with dirty data
     - superseded mark: the answer is written into the way and the scrub writes nothing, neither
       a rewrite nor poison
     - ``bank_race_scrub_backinv``, ``pipeline_scrub_back_invalidation``
   * - scrub read
     - migration step
     - hold: the way is held, so no swap or demotion takes it
     - ``bank_copies_scrub_demote`` (demotion only)
   * - scrub read
     - set/way step, by-address operation, power step
     - refusal: the step finds the line held
     - ``bank_copies_scrub_step``
   * - scrub read
     - fill
     - hold: only one MSHR holds a line, and victim choice skips the scrub's way
     - ``bank_copies_scrub_fill``
   * - scrub read
     - retirement of the way
     - refusal: the retirement pass finds the way held
     - no test
   * - atomic ALU
     - any
     - set-conflict stall: the old value is read in P2 and the result written in P4 of the same
       pass
     - ``pipeline`` (one pass of the set in P1 to P4)
   * - atomic read of the L2 copy (MSHR)
     - store, WriteBack, atomic
     - hold
     - ``bank_copies_atomic_store`` (store only)
   * - atomic read of the L2 copy
     - snoop or back-invalidation answer
     - every holder is snooped before the L2 copy is read, and no request for the line can
       make a new holder meanwhile
     - ``bank_copies_atomic_snoop`` (snoop answers only)
   * - atomic read of the L2 copy
     - migration step, maintenance, retirement
     - hold for migration, refusal for the others
     - ``bank_copies_atomic_maint`` (maintenance only)
   * - MSHR line buffer (fill, snoop data, WriteBack data)
     - store, WriteBack, atomic
     - hold
     - ``pipeline``
   * - MSHR line buffer
     - answer to the MSHR's own snoop
     - the answer loads the buffer, and the way if the L2 has the line, in the same pass
     - ``bank_copies_mshr_snoop``
   * - MSHR line buffer
     - back-invalidation
     - hold: the MSHR holds its filter entry, which filter victim choice skips
     - ``bank_copies_mshr_backinv``
   * - MSHR line buffer
     - migration step, maintenance
     - hold for migration, refusal for maintenance
     - ``bank_copies_mshr_maint`` (maintenance only)
   * - refetch entry
     - store or WriteBack that dirties the line
     - the drop pass drops the line only while it is clean
     - no test
   * - refetch entry
     - write of the line to memory
     - hold: the memory read waits for the eviction and awaiting-write-response entries of the
       line
     - ``bank_copies_refetch_write``
   * - migration buffers
     - store, WriteBack, atomic
     - hold: the request waits for the buffer, and a ReadShared that needs no snoop is answered
       from it
     - ``bank_migrate_snoop``, ``bank_migrate_demote_read``
   * - migration buffers
     - snoop or back-invalidation answer
     - hold: filter victim choice skips the lines, and no request sends a snoop of them
     - ``bank_migrate_snoop``, ``bank_migrate_backinv``
   * - migration buffers
     - set/way step, by-address operation
     - refusal for every operation on the set
     - ``bank_migrate_setway``
   * - migration buffers
     - retirement of the MRAM way
     - the commit finds the hot line gone and cancels, and the buffer's copy is dropped
     - ``bank_migrate_retire``, ``migrate_retire``
   * - migration buffers
     - fill
     - hold: victim choice skips the busy ways
     - ``bank_migrate_fill_busy``
   * - eviction entry and awaiting-write-response list
     - store, WriteBack, atomic, miss
     - hold: the request waits, and a miss issues no memory read until the write response
     - ``pipeline``
   * - eviction entry
     - snoop or back-invalidation answer with dirty data for a line not in the L2
     - the answer takes a newer eviction entry, and the bank's writes complete in order
     - ``bank_copies_evict_backinv`` (back-invalidation answer)
   * - eviction entry
     - set/way step, by-address operation
     - refusal
     - ``bank_copies_evict_maint``, ``bank_copies_evict_setway``
   * - eviction entry (MRAM victim)
     - fill of the reserved way
     - the MRAM read returns the row as it was when the read was accepted
     - ``tb_mramc``
   * - MRAM write queue
     - store, snoop answer, fill, swap or demotion commit
     - the later write merges into the entry, and an array write in progress restarts with
       the new data
     - ``tb_mramc``
   * - MRAM write queue
     - read of the row
     - the read is forwarded from the entry
     - ``tb_mramc``
   * - MRAM write queue
     - retirement
     - the entry's current data is paired with the tag the bank holds at that moment
     - ``migrate_retire``, ``bank_migrate_retire``
   * - MRAM read slots
     - any later write of the row
     - the read returns the row as it was when it was accepted, and its holder (scrub,
       atomic, eviction entry, migration buffer) follows its own rule above
     - ``tb_mramc``

The ``bank_copies_*`` tests (``dv/bank/tb_bank_copies.svh``) build each race step by step. A
macro held busy keeps a scrub's or an atomic's MRAM read waiting, a fill latency of 1,500
cycles keeps a miss open, and memory that takes no write keeps an eviction entry. While the copy
is held, each test checks the rule itself (no snoop goes out, no step is accepted, the way
keeps its line, the filter skips the entry), and afterwards the data against the testbench's
reference model. The scrub against a retirement and the refetch entry against a store still
have no test.

The scrub against a back-invalidation answer was the only pair without a rule. Filter victim
choice skips the entries held by a request MSHR and the lines in migration, but not a line that
a scrub holds, so the back-invalidation could start. The core's dirty answer was written into
the way, and the scrub, whose read had a corrected error, then rewrote the whole line from its
older copy. The answer now marks the scrub MSHR of the line (``MSHR_CMD_SUPERSEDE``), and a
superseded scrub frees its MSHR without writing.

Copy checker
~~~~~~~~~~~~

``bt_bank_copy_checker`` is bound into every bank, so it runs in every bank and top-level test.
It sorts each data write into a way by where its data comes from. A core's WriteBack or store
and a snoop answer carry new data. An MSHR completion writes its buffer (an atomic the ALU
result of its buffer), a swap writes its hot buffer into SRAM and its cold buffer into MRAM, and
a demotion writes its cold buffer into MRAM. A data write by any other pass fails
``a_write_source_known``.

For each MSHR and each hot and cold migration buffer the checker keeps the line the buffer
holds, its own copy of the data the buffer took and a superseded bit. A buffer takes its copy
when it loads, except that an MRAM read counts from its issue, because the controller returns
the row as it was then. A write of a line into any way sets the superseded bit of every other
buffer that holds the line. A load in the same cycle clears it again, because it takes the
written data.

The SRAM data RAM is written and read at the end of P4, and the checker takes the way writes
there from the RAM's own enable and way. A buffer that takes an SRAM line (an MSHR load with
``load_sram``, a demotion and the cold line of a swap's read step) counts as loaded in P5,
when the line arrives, but its copy dates from the read in P4. A write of the line in the P5
cycle therefore marks the new copy superseded. The checker registers the MSHR command, the
migration request and the step result of P4 itself to meet the line in P5. A write from a
buffer is then checked as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - assertion
     - fails when
   * - ``a_copy_known``, ``a_migrate_copy_known``
     - the buffer has taken no line
   * - ``a_copy_not_superseded``
     - the line was written into a way after the buffer took its copy
   * - ``a_copy_data``
     - the data written is not the data the buffer took (atomics are left out)
   * - ``a_pass_copy_current``
     - the buffer loaded again between the pass's P0, where the pass took the data, and P4
   * - ``a_sram_copy_not_older``, ``a_mram_copy_not_older``
     - the way an MSHR writes had a data write after the MSHR's buffer took its line, with each
       way's latest write stamped in P4 for SRAM and at the controller port for MRAM

The MRAM side is checked against the latest line the bank sent for each row, as the
controller's accept stage takes it one cycle after the port.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - assertion
     - fails when
   * - ``a_mram_read_current``
     - a read response without an uncorrectable error differs from the row when the read was
       accepted
   * - ``a_mram_array_current``
     - a sub-array write command carries another line than the row's latest, and no newer write
       has marked the entry for a restart
   * - ``a_mram_retire_current``
     - the line handed over at a retirement is not the row's latest

The eviction entries and the refetch entry write no way. The MRAM data of an eviction entry is
covered by ``a_mram_read_current``, but the order of the memory writes is not checked here, and
the refetch entry keeps only the fact that its line was clean. Every comparison is made in an
``always`` block, and the properties read single bits and the eight MSHR entries, never a
stamp, row or data array, which the simulator would otherwise sample every cycle.

Placement
---------

The predictor (``bt_place``) is split into four 256-entry slices by core, each with its own
training pipeline, behind a crossbar from the four banks. Each bank has an event FIFO and stalls
P0 when it is full, so no training event is lost. Decision bits are copied into a small 1R1W
array in each bank, rewritten whenever an entry's decision changes, so a pass reads its
placement in P1 without a shared port. The fixed-point rules are in doc/interface.rst.

Crossbar and order
~~~~~~~~~~~~~~~~~~

Every bank offers the head of its event FIFO each cycle. A slice takes at most one offer per
cycle, so four events can be taken in one cycle when they go to four slices. Each slice has its
own round-robin pointer over the banks (``bt_rr_arbiter``). It takes the first offering bank at
or after the pointer, and the pointer then moves to the bank after the one taken. A bank that
offers to a busy slice therefore waits for at most three events of other banks, and one bank
that keeps offering at the slice's full rate cannot hold the others back. The events of one bank
are still taken in FIFO order, and events taken in one cycle go to different slices and so to
different entries, so the order in which an entry sees its events is the order the slice takes
them. ``place_fair`` checks the rotation and the three-event bound with all four banks on one
slice.

Slice pipeline
~~~~~~~~~~~~~~

An entry is 75 bits (two 8-bit weight magnitudes, dead counter, trained bit, two 8-bit counts
and two 20-bit sums). A slice keeps its entries in two single-port RAMs of 128 entries, one for
even and one for odd indices, and cleans both with a 128-cycle walk after reset. No event is
taken during the walk.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - issue
     - event taken from the crossbar with its two energy terms. It reads its RAM, or reads
       nothing when an older event to the same entry is still in the pipeline
   * - read
     - RAM data, choice of the window forwarding source
   * - accumulate
     - counts, both saturating sums, window end and class
   * - test
     - class test (``S``, its two shifts and ``M`` in one adder tree) and increment, choice of
       the weight forwarding source
   * - weigh
     - weight raise and normalization, trained bit, dead counter, old and new decision
   * - write
     - RAM write, decision update into the slice's queue

The window fields (counts and sums) are final after accumulate, and the weights, dead counter
and trained bit after weigh. Each group closes its loop in one stage. A back-to-back event to
the same entry takes the older event's result from the next stage register, and older results
come from the later stages or from a history of the last four writes. Four covers every write
that can land between an event's RAM read and its weigh stage. A read is five cycles ahead of
its write, an odd distance, so a stream that alternates between even and odd entries never has
a read meet a write of its own RAM. An event that found its entry in
the pipeline at issue always finds it again in both stages, and the slice checker asserts it.

Writes own the RAM port. A read that meets a write to its RAM waits a cycle. A slice therefore
takes one event per cycle for a stream to one entry and for streams that alternate between even
and odd indices, and one every two cycles for distinct entries of one parity. Demand events of
one core are bounded by its request channel, and data responses take four beats each, so half
the peak rate is enough for four streaming cores. The smoke test measures the three rates.

The energy terms are registered from the E registers in two stages (one add each), one pair of
terms per access type and reuse class. A reuse code of 3, which no bank sends, trains as long.
The slices take no event from the cycle a training register changes until the terms follow it
(three cycles), so every event trains with the energy terms in force when it is taken. An
event taken a few cycles before a write of ``WINDOW`` or ``INC`` can still meet the new
value in its accumulate or test stage.
The whole pipeline holds while the write stage has a decision change and the slice's update
queue is full. Every RAM access waits with it, so a read's data stays on the RAM output.

Decision updates and the debug copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A change of an entry's decision bits is queued in a 4-entry queue per slice. The four queues
are merged round robin into one registered update stream, and every bank receives the same
stream, one update per cycle at most. An update follows the event that caused it by about nine
cycles when the queues are empty.

Each slice keeps a registered copy of the entry at ``PRED_INDEX`` (low eight bits). After the
index changes the slice holds its issue stage until the port is free and reads the entry, which
takes at most about ten cycles, and every later write of that entry also updates the copy.
``PRED_DATA`` shows the copy of the slice named by the index's core bits, through one register.

Migration
---------

A line that keeps being written in MRAM is moved to SRAM, and a live line pushed out of SRAM is
moved to MRAM instead of leaving the L2. Each bank has one migration engine (``bt_migrate``) with
two migration buffers. An engine issues its steps into the bank pipeline as passes at the
priority of migration steps, so every change a migration makes to its set happens inside one
pass. The bank decides the swap and demotion requests with the other P3 outcomes, and a step
pass is decided in P3 by ``bt_bank_migration``.

Write counts and requests
~~~~~~~~~~~~~~~~~~~~~~~~~

Every MRAM way has a 2-bit ``write_count`` in its way state. A fill sets it to 0, and a write hit
in MRAM (a taken WriteBack that stays in MRAM, or an Atomic) adds one, saturating at 3. SRAM
ways keep 0. Two kinds of request go from a pass to the engine, in its P5:

* Swap. A write hit in MRAM way ``m`` whose new count is at or above ``MIGRATE_THRESHOLD`` asks
  to swap its line H with a partner line C in SRAM way ``s``. The partner is the way that victim
  choice gives for the writing core in the SRAM region, so it is usable, not held, not reserved
  and not busy, and it may be invalid. The pass asks only when the write queue is below
  ``WQ_THRESHOLD``, neither line is in M, neither is held by an MSHR, eviction entry or
  back-invalidation, and the engine can take the request. A refused swap leaves the count where
  it is, so the next write to H asks again.
* Demotion. An allocating pass whose victim is a valid SRAM line V with its reused bit set and
  not in M hands V to the engine instead of evicting it. This needs the write queue below the
  threshold, a usable MRAM way for the requesting core, and an engine that can take the request.
  V takes no eviction entry, sends no eviction training event, and its SRAM way is reserved for
  the fill as usual. Otherwise V is evicted as before. P3 decides before V's data is decoded, so
  in P5 a clean V with uncorrectable data is dropped instead of handed over, as its eviction
  would have dropped it, and a dirty one is handed over with its poison bit set, as its
  write-back would have carried poison.

The engine takes a request when a buffer is free and no buffer holds the request's set, and it
refuses a swap while ``over_threshold`` is high. The answer (``req_ready``) comes in the cycle of
the request. A new buffer is the lowest free one. ``free_count`` is registered, so P3 must
subtract the requests of the passes in P4 and P5. A demotion is decided in P3, and the engine
asserts that it never refuses one.

Steps
~~~~~

A step is offered on a valid/ready port and stays offered until P0 takes it. The engine offers
one step at a time, alternating between the buffers when both want one. The pass answers the
engine in its P5 with a result: done, retry or cancel. A retried step is offered again no sooner
than 8 cycles later.

.. list-table::
   :header-rows: 1

   * - step
     - P3 checks
     - work when the checks pass
     - results
   * - read
     - way ``m`` valid with H's tag and not retired, way ``s`` holding C (or invalid when there
       is no partner) and usable, neither line in M or held
     - SRAM read of way ``s`` in P4 (data in P5, returned with the result), MRAM read of way ``m``
       tagged with the buffer
     - done, or retry or cancel with no read issued
   * - swap commit
     - the ways as for the read step, on the row as read in this pass. A line may have become M
       through a read answered from the buffer, which is harmless because nothing can write it
       before the commit, so M and holds are not checked again
     - SRAM write of H into way ``s`` from the pass data. In P4 both tag entries are rewritten as
       read in this pass (tag, signature index, MESI state, dirty, poison, reused, prefetch and
       frequency change ways, ``write_count`` becomes 0 in both, ``retired`` stays with the way),
       C enters the write queue for row ``m`` as a full write, and H becomes the youngest SRAM
       way. Without a partner way ``m`` is invalidated and nothing is written to MRAM
     - done, retry, cancel
   * - demotion commit
     - victim choice in the MRAM region for the buffer's core
     - the MRAM victim W is evicted as in an allocating pass, V's tag, signature and state go
       into W's way with ``write_count`` 0, and V's data from the pass enters the write queue as
       a full write. V's MESI state is taken from the snoop filter as read in this pass, because a
       read served from the buffer may have granted V since the handover
     - done, retry (a usable way is held, or W is dirty and no eviction entry is free), cancel
       (no usable MRAM way)
   * - demotion give-up
     - none
     - a dirty V goes to memory through an eviction entry with the pass data, a clean V is
       dropped, and V sends its eviction training event
     - done, retry (no eviction entry)

A swap runs read, then commit. The SRAM line C comes back with the read result and the MRAM line
H later from the controller, so the commit is offered only once both are in the buffer. A read
step that finds an uncorrectable line, or an MRAM response marked uncorrectable, ends the swap
without a write once the MRAM response is in, because a buffer is never freed with a response
still owed to it. The error itself is left to the next demand access of the line. A demotion
starts with V's data in the buffer and runs its commit directly. A cancelled demotion commit is
followed by a give-up step, since the buffer then holds the only copy of V. Counter 10
(``events.migration``) counts a done swap commit or demotion commit, once per migration.

The data of each line at each point:

.. list-table::
   :header-rows: 1

   * - point
     - H (swap)
     - C (swap)
     - V (demotion)
   * - request to read result
     - way ``m`` (its latest write may be in the write queue)
     - way ``s``
     - buffer only
   * - read result to commit
     - way ``m`` and, once the MRAM response is in, the buffer
     - way ``s`` and the buffer
     - buffer only
   * - after the commit
     - way ``s``
     - way ``m``, through the write queue
     - MRAM way W, through the write queue

The MRAM read of H is issued after the write that asked for the swap has entered the write queue,
so the controller forwards that write. No later write of H or C can be accepted before the commit,
so neither way's data changes while it is in a buffer.

Requests, snoops and maintenance meanwhile
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A buffer is busy from the cycle after its request until its release, one cycle after its last
result. ``released`` pulses then, and the replay buffer wakes the requests that wait on it. While
a buffer is busy:

* Its lines are hazards in the P1 lookup. A ReadShared that needs no snoop (no other core holds
  the line exclusively) is answered from the buffer once the buffer holds the line's data
  (``lookup_data_valid``, never set for a buffer with an uncorrectable line), with the grant
  and snoop-filter update of a hit. The data goes into the pass in P1, because a buffer can be
  released, and taken again, before the pass reaches P4. A prefetch commits with no effect.
  Every other request for either line, and a ReadShared that would need a snoop or finds no
  data yet, waits in the replay buffer with the buffer as its blocker. The release is the buffer
  becoming free, and it is compared with passes in P1 to P4 like the other releases.
* Its ways (``m`` and ``s`` of a swap) are skipped by victim choice, partner choice and the
  pair drain, and they count in ``pair_busy``.
* Its lines are skipped by snoop-filter victim choice, so no back-invalidation starts for them.
  Snoops are only sent by requests, which wait, so no snoop of either line is sent either. A
  snoop or back-invalidation already outstanding when a swap would start makes its read step
  cancel.
* Set/way steps of its set, and operations by address on any line of its set, commit nothing
  and run again, so a flush or a pair drain waits for the migration (review case L5). A by-address
  clean of a demoted line would otherwise find no copy in the ways and acknowledge a line whose
  only dirty copy is in the buffer.
* ``quiesced`` and ``bank_idle`` stay low. Quiesce stops requests, not migration steps, so every
  migration in flight finishes.

Threshold and backoff
~~~~~~~~~~~~~~~~~~~~~

P0 reserves an eviction entry for a demotion commit and a give-up, as it does for power and
maintenance steps, so neither retries for want of one.

The commit of a swap and of a demotion is offered only while the controller's
``over_threshold`` is low. A step already offered stays offered, so a commit can push one line
when the queue has just reached the threshold, and P0 still reserves write-queue space for it as
for any pass. While the queue stays at or above the threshold, a buffer ready to commit waits.
After 512 cycles of waiting a swap is ended without a write, which costs nothing because both
lines are still in their ways, and a demotion is given up. A threshold of 0 therefore stops new
migrations and ends the ones in flight.

Verify failure and retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write queue pairs a retirement with the tag the bank holds when the retirement pass runs
(review case R3), and migration passes are ordinary passes of the set, so the two never overlap.

* A retirement of way ``m`` before the commit writes the entry's data (H's latest write) to
  memory with H's address and retires the way. The commit then finds H gone and cancels, and
  the buffer's copy is dropped.
* After the commit, the entry of row ``m`` holds C's data merged over H's, and way ``m`` holds C's
  tag, so a retirement writes C to memory with C's address.
* A demotion's MRAM way is chosen in its commit pass, so a failure of that write is handled
  like one of a fill.

One way per line
~~~~~~~~~~~~~~~~

A line occupies at most one way of its set at any time:

* Before a swap's commit H is only in way ``m`` and C only in way ``s``. The tags are not
  rewritten, no victim or partner choice takes a busy way, and no request for H or C can
  allocate an MSHR (those requests wait), so no fill of H or C exists.
* The commit rewrites both entries in one P4 row write, from the row as read in its own P3,
  so H moves from ``m`` to ``s`` and C from ``s`` to ``m`` in the same cycle.
* A demoted line is in no way from its request to its commit. A request for it is answered from
  the buffer or waits, so it can never miss and be filled into another way, and the commit or the
  give-up places it in exactly one way or none.
* At most one migration per set is in flight, and a line in a buffer cannot ask for another
  migration, because a write hit on it waits. Two migrations therefore never name the same way
  or the same line.

Engine ports
~~~~~~~~~~~~

``bt_migrate_if`` connects the engine to its bank. Lines are named by their key, the line
address above the two bank bits (``{tag, set}``).

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - use
   * - request (P5 to engine)
     - ``req_valid``, ``req_ready``, ``req_demote``, set, core, the two ways, hot and cold tags,
       and for a demotion the cold line's signature, state and data; ``free_count``
     - one request per cycle, answered in the same cycle
   * - step (engine to P0)
     - ``step_valid``, ``step_ready``, ``step_kind``, ``step_buffer`` and the buffer's fields,
       ``step_data``
     - ``step_data`` is H for a swap commit and the cold line otherwise
   * - result (P5 to engine)
     - ``done_valid``, ``done_buffer``, ``done_result``, ``done_data``, ``done_error``
     - at most one per cycle, for a step in flight. A read result carries C
   * - MRAM line (bank to engine)
     - ``rsp_valid``, ``rsp_buffer``, ``rsp_data``, ``rsp_error``
     - the controller's response to the read of H
   * - P1 lookup
     - ``lookup_key`` in, ``lookup_line``, ``lookup_set``, ``lookup_data_valid``, ``lookup_data``
       out
     - hazard, set/way wait and forwarding, combinational on the buffers
   * - busy ways
     - ``busy_set`` in, ``busy_ways`` out
     - ways to leave out of victim and partner choice, for the set of the pass in P2 and
       registered for P3
   * - status
     - ``buffer_valid``, ``hot_valid``, ``hot_key``, ``cold_valid``, ``cold_key``,
       ``cold_data``, ``sram_named``, ``released``, ``idle``, ``migration``
     - snoop-filter victim choice, ``pair_busy``, replay wake-up, ``quiesced``, counter 10. A
       swap commit reads ``cold_data`` of its buffer in P4
   * - control
     - ``over_threshold``
     - from the MRAM controller

The checker bound to the engine asserts one migration per set, that a request never lands in a
busy buffer, that a demotion is never refused, that a step stays offered and unchanged until it
is taken, that a commit is offered only below the threshold and a swap commit only with both
lines in its buffer, that results and MRAM lines come only for a step or read in flight, and that
every buffer is released within 20,000 cycles of its request.

Unit tests
~~~~~~~~~~

``dv/migrate/tb_migrate.sv`` runs the engine against a model of four sets of a bank. The model
takes steps with a random ``step_ready``, answers each in its P4 four cycles later with results
drawn at random (retry, cancel, uncorrectable lines), returns the MRAM line after 8 to 30 cycles,
changes other lines of the sets between steps and moves ``over_threshold`` through short and
long phases. Its own model of the buffers predicts every answer, release, offer, lookup and
migration event. At the end every line must be in at most one way with its latest data, or in
memory with it. The tests are ``migrate_swaps``, ``migrate_demotions``, ``migrate_mixed``,
``migrate_backoff`` (long phases above the threshold), ``migrate_retire`` (the hot line's way
retires while its swap is in flight, review case R3) and ``migrate_faults`` (frequent retries,
cancels and uncorrectable lines), all in ``make test``. The bank's own side, its P3 checks and
the hazard rules above are tested with the engine in the bank testbench (``bank_migrate_*``,
``bank_o2_migrate`` and ``bank_pwr_pairs``).

``bt_maint`` sits beside the banks on the ungated clock and offers operations on each bank's
``bt_maint_if``.

* Each bank has its own offer register, walk position and count of accepted operations that
  still wait for ``op_done``. A flush walks ``{set, way}`` from zero in every bank at once, and
  the next offer follows an accepted one in the next cycle without waiting for its ``op_done``.
* ``op_done`` carries no tag, so the sequencer needs exactly one pulse for every accepted
  operation.
* The operation ends in the cycle in which no bank has an offer left and every count is zero.
  ``busy`` falls and ``done`` pulses at the next edge, so ``INT_STATUS.maint_done`` is set one
  edge later.
* An offer wakes its bank's clock, like the other wake sources.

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
     - tag-shadow sub-arrays, validity records, group buffers, word encoder and decoder, and the
       engine's sequence
   * - ``bt_pwr_shadow_checkpoint``
     - tag-row reads, record packing with CRC-32, word loads into the sub-arrays, clean jobs for
       words that failed
   * - ``bt_pwr_shadow_restore``
     - reads of the validity records and the shadow rows, record checks and tag-row writes
   * - ``bt_pwr_crc32``
     - combinational CRC-32 of a record

The gate enable is combinational from the wake sources, so a bank clock runs in the cycle its
first input arrives. Reset forces every gate open, because the bank flops reset synchronously.
The floor of two idle cycles lets a one-cycle output pulse that the bank registered in its last
busy cycle fall before the clock stops.

The patrol interval of ``bt_ecc_scrub`` is the one counter of a bank that runs on the ungated
clock (``clk_free``). Its expiry raises ``scrub_wake``, which ``bt_l2`` adds to the bank's wake
sources, and the patrol pass is taken at the first bank clock edge after it. A bank clock that
runs for another reason, such as an early wake for a request that never comes, therefore moves
no scrub pass.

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

Memories and macros
-------------------

Simulation reads the behavioral macro models in ``dv/models``. Under ``SYNTHESIS`` the wrappers in
``rtl/lib`` select their synthesis views instead, from ``rtl/lib/synth.f``, and elab reads the
macros and the cells the wrappers instantiate (the clock gate and the tile buffer) as port views (``syn/macro_blackboxes.sv``, generated by
``syn/macro_views.py`` from the Liberty files). A synthesized netlist is simulated with behavioral
macro models that ``syn/macro_views.py --models`` writes from the same Liberty files. They follow
the models in ``dv/models`` and turn the read data, and on a possible write every row, unknown
when an enable or address is unknown.

We tile a wrapper onto the ASAP7 macros by these rules:

- A ``bt_ram_sp`` of 2,048 bits or less and a ``bt_ram_1r1w`` of 4,096 bits or less stay in
  flip-flops, written as the behavioral model. The single-port limit is lower because a
  flip-flop array near 4,096 bits costs about 21,000 cells with its read multiplexer (the
  193 x 21 check bits of a tag-shadow slot), where a few macros do the same job. The register
  files keep the higher limit, because their macros leave a same-row read and write undefined.
- A larger ``bt_ram_sp`` uses one of the fifteen single-port fakeram macros and a larger
  ``bt_ram_1r1w`` one of the three fakeregfile macros. The wrapper takes the macro whose tiles
  cover the array with the least area, counting each macro's LEF footprint with a 2 um halo on
  every side, and the fewest tiles on a tie (``bt_macro_pkg``).
- Rows of macros tile the depth and columns tile the width. The upper address bits enable one
  row, a register holds the row of the last read, and a multiplexer picks that row's output.
  Unused top bits of the last column are written as zero.
- With more than one row, each row's write enable, address and write data are gated by the
  row's enable. A macro ignores them while it is not enabled, so this changes no result, but
  each input then drives one gate per row instead of every tile. Synthesis does not buffer a
  net into macro pins before placement, and the shared net of the four data ways of a bank
  (144 tiles) was the worst path of the full-size netlist.
- With more than one column, every tile takes its enables and addresses through buffers of its
  own (``BUFx2_ASAP7_75t_R``, 20,712 in the block at 1,024 sets). ABC does not see the macro
  pin loads and otherwise drives a whole row from one small gate, whose delay then changes
  from one mapping to the next. Address bits above the array's own address width are tied low
  without a buffer. The layout flow may remove these buffers and buffer the nets itself.
- The logic in front of a multi-tile RAM keeps its enables and addresses a few gates from
  registers. Where a read is chosen among several requesters, each requester's conflict check
  runs beside the choice, not after it (the queue lines of ``bt_mramc`` and the request RAM of
  ``bt_bank_replay``).
- The macros have no write mask, so a masked write is built from separate narrower RAMs, one per
  write-enable group. No wrapper does a read-modify-write.

The fakeram macros return the old row on a write, so in the synthesis view a write into the row
of the last read changes ``rdata_o``. Read data is therefore only defined from the cycle after
its read until the next access, which is how the bank arrays and the AXI store take it. The
register files are not specified for a read and a write of one row in the same cycle, so
read-first holds only in the model and in the flip-flop view. The decision copy is in
flip-flops, and the 1R1W arrays in macros (the input queue, the replay requests and the MRAM
controller RAMs, see "MRAM path") never read and write one row in the same cycle, which their
bound checkers assert (``a_ram_rows`` in ``bt_bank_inq_checker`` and
``bt_bank_replay_checker``), so no design array depends on it.

The MRAM macro stands in as SRAM of its width (``bt_mram_sram``). It keeps the port timing of the
model: ``busy_o``, a read latency of 13 cycles, a read interval of 2 and a 40-cycle write.
``busy_o`` is high in the 40 cycles after a write command and ``wr_done_o`` in the cycle after
them. The row of a read travels down the latency and reads the RAM one
cycle before its data is due. The write is held in a register and written in its last cycle, so
a late read never meets a write commit. There are nine RAMs per sub-array, one per write-enable
group (eight 64-bit words and the 21 check bits). Each group registers its RAM enable, write
and row one cycle ahead from the read delay line and the write counter, so the 114 tiles of a
sub-array are not driven from the write counter through one shared net. ``wr_fail_o`` is tied
low and nothing is injected. A reset in the middle of a write leaves the row unwritten, where
the model damages the written words.

``tb_ramsyn`` (``make test``, ``ramsyn`` and ``ramsyn_seed2``) runs the synthesis views beside
the simulation models on random traffic and compares every read in the window the wrapper
defines. It covers seven ``bt_ram_sp`` sizes (flip-flops, one macro row, several rows and
columns, depths that are not a power of two, the bank data and MRAM check-bit arrays), four
``bt_ram_1r1w`` sizes and the MRAM stand-in at 64, 193 and 3,072 rows, with a reset now and
then. The macros are simulated by models that ``dv/ramsyn/gen_macro_models.py`` writes from the
port views. A same-row read and write of a register-file view is counted and not compared, and
after a reset in a write the MRAM testbench no longer compares the words of that write.

At 1,024 sets per bank the wrappers map as follows. The ``bt_macro_pkg`` rule was applied to
the sizes in the RTL, and the rows for ``bt_bank_rows``, the predictor and the tag shadow were
not counted from an elaborated design.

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
   * - way states, four per bank (``bt_bank_rows`` in ``bt_bank_arrays``)
     - 16
     - 256 x 256
     - 1 x 1 fakeram7_256x256
   * - ages, four per bank (``bt_bank_rows`` in ``bt_bank_arrays``)
     - 16
     - 256 x 64
     - 1 x 1 fakeram_256x64
   * - snoop-filter rows, four per bank (``bt_bank_rows`` in ``bt_snoopf``)
     - 16
     - 64 x 296
     - 1 x 11 fakeram7_64x28
   * - placement decision copy (``bt_bank_place``, 1R1W)
     - 4
     - 1,024 x 3
     - flip-flops
   * - MRAM queue lines, their forward copy and parked rows (``bt_mramc``, ``bt_mramc_read``,
       1R1W)
     - 12
     - 16 x 533
     - 1 x 12 fakeregfile_32x46
   * - MRAM waiting forwarded lines (``bt_mramc_read``, 1R1W)
     - 4
     - 16 x 512
     - 1 x 12 fakeregfile_32x46
   * - predictor entries, two per slice (``bt_place_slice``)
     - 8
     - 128 x 75
     - 2 x 3 fakeram7_64x25
   * - tag-shadow data words, eight per slot (``bt_mram_sram`` in ``bt_pwr_slot``)
     - 128
     - 193 x 64
     - 1 x 1 fakeram_256x64
   * - tag-shadow check bits, one per slot (``bt_mram_sram`` in ``bt_pwr_slot``)
     - 16
     - 193 x 21
     - flip-flops
   * - AXI read first beats (``bt_axi_read``)
     - 1
     - 64 x 257
     - 1 x 12 fakeram_64x22

The way states, ages and snoop-filter rows are interleaved over four single-port RAMs by the
two low bits of the set (``bt_bank_rows``). The decision copy is small enough for flip-flops.

The input queue of a core keeps its two oldest requests in a head and a next register, so P0
sees every core's head in every cycle, and an arriving request still goes straight to P0 when
its queue is empty. Later requests are written once into the core's ring of four rows in the
queue RAM, at most two of them at a time, so the row read and the row written in one cycle
always differ. When a head leaves with more than two requests queued, the oldest RAM row is
read, and in the next cycle its request serves as the next entry from the read port. At most
one head leaves per cycle, so one read port serves all four cores.

The replay buffer must offer its picked request in the cycle of the pick, so it reads the row
of the next cycle's pick one cycle ahead. An inserted request is younger than every entry that
stays, so it is the next pick only when no staying entry will be ready. The read therefore
picks among the staying entries with the registered age matrix, and the read enable is the OR
of those that will be ready. Otherwise the inserted request, if it is awake, is the next pick
and comes from a one-entry bypass register, which loads on every insert. The row read is always
a live entry and the row written a free one. The line of every entry is kept in flip-flops as
well, for the P1 matches.

Both units offer the same heads and the same pick in every cycle as the flip-flop versions
before them. ``top_latency``, ``top_bandwidth_misses``, ``top_bandwidth_rmw`` and
``top_bandwidth_misses_dirty`` (``make test``) print the same log, cycle counts and bandwidth
figures included, on the tree before the change (c16c9f3) and with both RAMs.

Flip-flop arrays
~~~~~~~~~~~~~~~~

These registers hold more than 4,096 bits and stay in flip-flops. Sizes are per instance, and
there is one instance per bank unless the row says otherwise.

.. list-table::
   :header-rows: 1

   * - array
     - size
     - why flip-flops
   * - egress streams (``bt_bank_egress``, ``entry``)
     - 4 cores x 4 x 565 = 9,040
     - each core's stream is 2,260 bits, all four heads are read in every cycle, and MRAM data
       fills the data field of a slot after the entry was written
   * - ingress staging (``bt_ingress_egress``, four ``bt_flop_fifo``), one instance per core
     - 4 banks x 2 x 565 = 4,520
     - all four banks can push a message to the core in the same cycle, and a register-file
       RAM has one write port, so a RAM would take one bank's message per cycle. Each bank's
       part is 1,130 bits. 25,337 to 26,445 cells per core with the response line register
       (``make synth-flow SYNTH_TOP=bt_ingress``)

The input queues and the replay requests have moved into register-file macros (see above).
What stays of them in flip-flops is split by reader: the head and next registers of each core
(2 x 583 bits, read by P0 and by the core's own queue), the snoop-response queue (2 x 521), the
replay bypass register (583) and the kept lines of the replay entries (8 x 34).

The MRAM write-queue lines and read slots (16 x 533 bits each) are no longer flip-flop arrays.
They moved into register-file RAMs (see "MRAM path"), which took ``bt_mramc`` from 343,959 cells
(tree 4771a0d, arrays in flip-flops) to 161,975 cells in unit synthesis (``make synth-flow
SYNTH_TOP=bt_mramc``). A run of the tree just before the move was stopped after 27 minutes on
the loaded machine, so the earlier figure comes from the older tree.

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
     - ingress 2, P0-P3 4, P4 register 1, data array 1, SECDED in P5 1, egress 2: 11 of 12
   * - MRAM read hit
     - ingress 2, P0-P3 4, P4 read register 1, MRAM issue 1, array 13, BCH check 1, egress 2:
       24 of 24
   * - streaming hits
     - one pass per cycle per bank, one line per cycle into the egress streams, each core
       channel drains 128 bits per cycle
   * - miss streams
     - 80% of AXI read bandwidth is 0.4 lines per cycle, about 28 lines in flight at 60 cycles,
       against 32 MSHRs that free at fill hand-off
   * - MRAM writes
     - 4 sub-arrays per bank at one line per 40 cycles, 0.1 lines per cycle per bank
   * - checkpoint, restore
     - 8,929 of 32,000 after the last SRAM write-back and 4,181 of 8,000 from reset, at 1,024
       sets (``make test``, ``pwr_roundtrip``); 9,044 with one word failing past the retry limit
       (``pwr_verify_fail``)

With the P5 data stage, ``top_latency`` (``make test``) measured 10 cycles for the unloaded SRAM
hit and 24 for the MRAM hit, and ``bank_latency`` 6 and 20 cycles from ``req_valid`` to
``msg_valid`` in the bank.

At 480 MHz a cycle is 2.08 ns and a 32-bit add takes about 1.1 ns at the slow corner. Tag ECC
and the compares share P2, because a SECDED decode and a 28-bit equality together are well
below a cycle. The victim search also runs in P2, after the decode, and finds the oldest way of
the lowest frequency by testing every way against all others at once rather than by a chain
over the 16 ways. The decision in P3 starts from registers and ends at them, and its victim
choice is a compare of two registered pair winners. In the unit run of ``bt_bank_pipe`` the
worst path between two registers is in P2 (+192.7 ps, 40 cells), from the P1 tag register
through the tag decode and the compare of a step's line against the MSHR, eviction,
back-invalidation and replay tables, and the P3 decision has +444.1 ps between registers.

The full-size ``make synth`` of ``bt_l2`` on commit 78afa8f meets setup at the slow corner
with +127.5 ps as synthesized and after ``repair_design`` (no cells added, no wire load). The
worst paths run from ``rst_n`` to the AXI and APB readies, and inside a bank from the P2 tag
stage to the step-busy register (+275.2 ps). No macro input has less than 300 ps. The read
enables of the replay request RAM and of the queue-line RAM have +585.4 ps and +889.9 ps. Hold is
-42.2 ps at the fast corner before any hold repair, from the AXI read data port to the
first-beat macro.

The bank parts were also synthesized on their own (``make synth SYNTH_TOP=<module>``, ASAP7 at
2,083 ps, slow corner, before placement, 1,024 sets). Every port carries 30% of the period
outside the module, so the slack of a run is split below into register paths and port paths,
which OpenSTA separated on the run's netlist. The buffered slack is the one after OpenROAD's
``repair_design``, which added no cells in these runs.

.. list-table::
   :header-rows: 1

   * - module (tree)
     - cells
     - worst setup slack
     - worst path
   * - ``bt_bank_pipe`` (bf81f93)
     - 208,496
     - +13.2 ps, +192.7 ps between registers
     - an SRAM data tile's row register through the P5 SECDED check to the ``sram_error``
       port, 31 cells. Between registers, P2 as above
   * - ``bt_bank_data`` (bf81f93)
     - 214,575
     - +482.1 ps, +416.3 ps with the measured arrivals of the P5 outputs
     - ``sram_uncorrectable`` into the refetch queue
   * - ``bt_bank_egress`` (bf81f93)
     - 113,940
     - +512.9 ps, +37.3 ps between registers with the port budgets
     - ``alloc_first`` to ``next_slot``, port to port
   * - ``bt_bank_reports`` (bf81f93)
     - 16,309
     - +364.8 ps, -185.3 ps with ``sram_error`` arriving at 1,444.9 ps
     - the P5 SRAM check to the ECC event counts on ``events`` (4 cells), which ``bt_regs``
       registers across the block
   * - ``bt_bank_inq`` (97a0bee)
     - 39,788, was 55,656
     - +342.4 ps
     - ``req`` to ``head``, port to port. Hold -41.1 ps at the RAM tiles
   * - ``bt_bank_replay`` (3a9a6a3)
     - 5,889, was 22,326
     - +718.1 ps
     - ``blocker`` through the wake-up and the pick among the staying entries to the read
       enable, 14 cells
   * - ``bt_bank_select`` (31c69b6)
     - 17,556
     - -57.3 ps, buffered not measured
     - an MSHR entry to the P0 pass ``p0``, port to port

The path to the event counts passes in the full-size netlist, which has no wire load. With 30%
of the period kept for the wire to ``bt_regs`` it fails, and registering the P5 check result
before it is counted would move counters 12 and 13 and the error log one cycle later.
``bt_bank_inq`` writes an arriving request into its RAM ring whether or not P0 takes it in the
same cycle, so the late pop from P0 selection reaches only the pointers, the head and next
registers and the RAM read. The replay buffer reads its RAM at the pick of the next cycle
among the entries that stay, so the releases and the P4 result reach the RAM address through
the wake-up and one eight-entry pick over the registered age matrix.

The units outside the bank and the RAM views were synthesized on their own
(``make synth SYNTH_TOP=<unit>``, ASAP7 at 2,083 ps, slow corner, before placement, 30% of the
period on every port). A unit with interface ports keeps them as flat ports, and
``SYNTH_PARAMS`` sets a top's parameters. Slacks are the worst setup slack of the run.

.. list-table::
   :header-rows: 1

   * - unit
     - worst setup slack
     - worst path
   * - ``bt_mram_sram`` (MRAM stand-in, 3,072 rows)
     - +1,052.2 ps, was -4,210.4 ps
     - row select of a group's tiles to ``rd_data_o``. Before the fix, the write counter to the
       addresses of all 114 tiles through one shared net
   * - ``bt_ram_sp``, 1,024 x 576 (one SRAM data way)
     - +922.6 ps, was +590.0 ps
     - ``addr_i`` to the tiles of one row
   * - ``bt_regs``
     - +461.8 ps
     - ``paddr`` to ``maint_cmd``
   * - ``bt_pwr_shadow``, 1,024 sets
     - +803.5 ps
     - a stand-in's read valid through the BCH decoder into the group buffers
   * - ``bt_mramc`` (3a9a6a3)
     - +171.7 ps
     - ``rst_n`` to ``evt_read_o``, port to port. Every macro input has more than 300 ps
   * - ``bt_ingress``
     - +534.3 ps
     - ``bank_ready`` of a bank to ``core_snprsp_ready``, port to port
   * - ``bt_axi``
     - +533.8 ps
     - ``rd_valid`` of one bank port to ``rd_ready`` of another, port to port
   * - ``bt_migrate``
     - +342.5 ps
     - ``lookup_key`` to ``lookup_data``, port to port
   * - ``bt_place``
     - +156.8 ps
     - ``cfg`` to a bank's ``event_ready``, port to port
   * - ``bt_maint``
     - +1,020.8 ps
     - a bank's ``op_done`` to the done flag

For the units from ``bt_pwr_shadow`` on, ``repair_design`` added no buffers, so their slacks are
the same before and after it.
A path from an input port to an output port is checked against 40% of the period, because each
side takes 30%. In the full-size netlist of the whole design the tag-shadow registers behind the
banks' ``tag_rd_ready``, ``tag_wr_ready`` and ``tag_rsp_valid`` had -269 to -622 ps. The engine
now sends its tag reads and writes through two-entry queues, and those three signals reach only
queue pointers and a registered count. In the full-size run of 78afa8f no path violates.

Where the cells go
~~~~~~~~~~~~~~~~~~

The full-size ``make synth`` of ``bt_l2`` on commit bf81f93 keeps every module above 2,000
NAND2 equivalents as its own hierarchy, except that the bank body is flattened, mapped once and
counted four times. Macros count as one cell each (3,748 in the block). The block has 3,002,102
cells and 2,178,044 um2, against a budget of 2,000,000 cells. The run of 78afa8f, with the tile
buffers, has 3,017,011 cells and 2,176,341 um2, and the table below keeps the split of
bf81f93.

.. list-table::
   :header-rows: 1

   * - unit
     - cells per instance
     - instances
     - cells in the block
     - what takes the cells
   * - ``bt_bank``
     - 596,916
     - 4
     - 2,387,664
     - see the next table
   * - ``bt_pwr``
     - 295,743
     - 1
     - 295,743
     - four tag shadows of about 73,500 cells, each with its engine and group buffers (about
       30,900), BCH decoder (21,400) and encoder (2,379) and five CRC-32 units, and the
       sequencer (1,902)
   * - ``bt_ingress``
     - 226,447
     - 1
     - 226,447
     - the crossbar and arbitration (57,376), four egress streams (25,434 to 26,158 each),
       four snoop-response ports, four request ports and four prefetchers
   * - ``bt_axi``
     - 35,571
     - 1
     - 35,571
     - the write line buffers (30,694 in ``bt_axi_write``) and the read path
   * - ``bt_place``
     - 32,487
     - 1
     - 32,487
     - four slices of 6,348 cells with two predictor RAMs each, the terms and the crossbar
   * - ``bt_regs``
     - 23,219
     - 1
     - 23,219
     - the 16 event counters (17,173) and the registers
   * - ``bt_maint`` and the top
     - 971
     - 1
     - 971
     - ``bt_maint`` is mapped into the top

The bank body is flat in the block, so its parts come from the unit runs of the same tree, which
keep every port and therefore hold some logic that the block removes. They add up to more than
the bank's 596,916 cells.

.. list-table::
   :header-rows: 1

   * - part of the bank
     - cells
     - what takes the cells
   * - ``bt_bank_data``
     - 214,575
     - the egress streams (113,940 in ``bt_bank_egress``), the MSHRs with their line buffers and
       the eviction buffers (90,769), and the refetch entry
   * - ``bt_bank_pipe``
     - 208,496
     - the P3 decision with the P4 stage registers (70,136), the tag and data arrays with their
       tile gating and SECDED decoders (56,900), the placement table in flip-flops (17,800),
       the P1 and P2 matches, the snoop filter, the migration engine and the stage registers
   * - ``bt_mramc``
     - 164,146 (343,959 with the queue lines and read slots in flip-flops)
     - the tiling of the four sub-array stand-ins (89,880), the engines, the BCH decoder and
       encoder, the write-queue control, the read slots and the queue-line, forward-copy,
       parked-row and waiting-line RAMs as 48 register-file macros
   * - ``bt_bank_inq``
     - 39,788 (97a0bee)
     - the head and next registers of the four cores with their input multiplexers and the
       arrival bypass, the snoop-response queue and a RAM of 13 register-file tiles
   * - ``bt_bank_select``
     - 17,556 (31c69b6)
     - P0 selection
   * - ``bt_bank_reports``
     - 16,309
     - error reports, patrol scrub and event counts
   * - ``bt_bank_replay``
     - 6,026 (172ea45)
     - the age matrix and pick, the blockers, the kept lines, the bypass register and a RAM of
       13 register-file tiles

The unit run of the ingress (``make synth-flow SYNTH_TOP=bt_ingress``) gives 226,643 cells,
split as follows.

.. list-table::
   :header-rows: 1

   * - part of the ingress
     - cells
     - what takes the cells
   * - ``bt_ingress_egress``, four
     - 25,337 to 26,445 each, 103,938 in all
     - per core, the staging queues (two messages of 565 bits for each bank), the response
       line register and the two bank arbiters, 5,116 flip-flops each
   * - ``bt_ingress`` itself
     - 56,298
     - the request crossbar (eight request slots and four prefetches into each bank's 583-bit
       request register), the snoop-response crossbar (four queue heads into each bank's
       521-bit register), credits and arbiters, 4,500 flip-flops
   * - ``bt_ingress_srsp_port``, four
     - 7,107 or 7,108 each, 28,430 in all
     - beat collection and a two-entry queue of 523 bits
   * - ``bt_ingress_req_port``, four
     - 5,862 or 5,863 each, 23,451 in all
     - beat collection and two request slots of 585 bits
   * - ``bt_ingress_prefetch``, four
     - 3,564 to 3,654 each, 14,526 in all
     - stream tables and the trigger and update stages

No register array of the ingress holds more than 4,096 bits behind one write port, so none of it
moves into a RAM. The largest is the staging of ``bt_ingress_egress`` (4,520 bits per core),
which stays in flip-flops for the reason given in "Flip-flop arrays". The request crossbar holds
no array. ``head_req`` (4,664 bits) is the view of the four cores' slot registers of 1,170 bits
each, and its cells are the multiplexers into the four bank registers. A sent slot is not
rewritten before the end of the next cycle, so registering only the grant and reading the slot
in the next cycle would save the bank registers and their hold multiplexers (about 7,000
cells). It would put an eight-way multiplexer in front of the bank's arrival bypass into P0
selection, whose unit run already has -57.3 ps, and it was not done.

The bank figure of 764,135 cells comes from the full-size run, made before the input queues and
the replay requests moved into register-file RAMs. By the unit runs above, the two take
32,168 cells fewer per bank (15,868 and 16,300), about 128,700 in the block, for 26 macros per
bank.

The MRAM controllers and the tag-shadow engines hold half of the block's cells, far more than
their function needs. Both keep arrays of a few thousand bits in flip-flops, and each such array
is read through several wide multiplexers in the same cycle. They are the first candidates for
a cut. The check bits of a tag-shadow slot (4,053 bits) now sit in macros like its data words,
which took ``bt_pwr_shadow`` from 158,372 to 73,770 cells in unit synthesis (``make synth-flow
SYNTH_TOP=bt_pwr_shadow``), about 338,000 cells less in the block. The MRAM write-queue lines
and read slots now sit in register-file RAMs, which took ``bt_mramc`` from 343,959 to 161,975
cells (``make synth-flow SYNTH_TOP=bt_mramc``), about 728,000 cells less in the block. The
stand-ins of the MRAM sub-arrays are now its largest part. The egress streams keep their
flip-flops for the reason given in "Flip-flop arrays".

Boundary timing
---------------

The block is laid out unit by unit (``make pnr``), so each unit is timed against budgets at its
ports rather than against its neighbours. A path between two units is split at the port by what
each side holds. Every port falls into one of the classes below, and the same budgets apply to
every unit and every run (``syn/pnr/constraints.sdc``).

.. list-table::
   :header-rows: 1

   * - port class
     - unit side
     - maximum delay outside the unit
     - minimum delay outside the unit
   * - output launched by a register or macro
     - clock to output
     - 1,458 ps (70% of 2,083 ps)
     - 0 ps
   * - output behind logic
     - half the period
     - 1,042 ps (50%)
     - 0 ps
   * - input that reaches registers and macro pins only
     - setup at the register
     - 1,458 ps (70%)
     - 0 ps
   * - input that reaches logic
     - half the period
     - 1,042 ps (50%)
     - 0 ps
   * - input or output on a path that crosses the unit through logic alone
     - 40% of the period
     - 625 ps (30%) on each side
     - 0 ps
   * - gated clock output (the bank clocks of ``bt_l2``)
     - clock tree
     - none
     - none

A register-launched output leaves most of the period to the receiver, and an input that feeds
only registers does the same for the sender. Two units that meet with logic on both sides of a
port take half each. Where a unit has a register on one side of a port and its neighbour has
logic on the other, the two budgets add up to 80% of the period, so the split is safe in
either direction. A path that crosses a unit combinationally is charged twice, once at each
neighbour. We give it 30% of the period on each side and leave 40% for the crossing. This split
is not safe when both neighbours also take half the period for logic of their own, and such
paths (``paddr`` to ``maint_cmd`` in ``bt_regs``, for example) need a check on the assembled
block.

A gated bank clock leaves ``bt_l2`` as the clock of its bank and is timed as a clock in the
bank's own runs, so it takes no output delay. The clock-gating cell and its output buffer make
a bank's clock arrive later than the ungated clock of the other units (about 100 ps in
``bt_l2_glue``), and the budgets above do not include that skew.

Port delays count from the clock pin of one register of the unit, not from the clock port.
The reference is the first register that OpenSTA lists among those that reach an output
through logic alone, which the removal of dead logic in the floorplan keeps. The registers of
a neighbour hang from the leaves of the same balanced tree as the unit's own, so after clock
tree synthesis their clock edge is taken to arrive with the reference leaf. Timed from the
clock port instead, a minimum input delay of 0 ps would charge the whole insertion delay of the
unit's tree (about 300 ps at WC) to every input as hold. Before clock tree synthesis the clocks
are ideal and both references give the same budgets. A glue run with no register of its own
is timed from the clock port.

The minimum delays give no credit for the neighbour's clock-to-output time or for clock skew.
Hold is then met at every port even with the launching or capturing register right at the
boundary. Inputs are driven by a ``BUFx2_ASAP7_75t_R`` and outputs carry 3.9 fF.

The class of each port is read from the elaborated RTL of the unit (``syn/pnr/boundary.py``)
at the start of every run and written to ``boundary.txt`` in the run folder. An output counts
as register-launched when every bit is driven by a flip-flop or a macro output. An input counts
as register-fed when every load of every bit is a data, enable or reset pin of a flip-flop or a
pin of a macro. The crossing paths are found by walking forward from each input through
combinational cells. A port without a class stops the run. In a glue run the pins of the
black-boxed parts become ports of the glue and are classed in the same way, from the glue side.
