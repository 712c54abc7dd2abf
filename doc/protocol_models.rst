Protocol models
===============

The coherence protocol and the bank pipeline's hazard rules are checked in Murphi with rumur
before their RTL is written. There are two models, both at the smallest size at which requests
collide. ``model/coherence.m`` works at the level of messages between the cores and one bank.
``model/pipeline.m`` works cycle by cycle inside one bank, with its tables. ``model/run.sh``
builds each model (rumur to C with two verifier threads and unpacked states, gcc -O2 -mcx16),
runs it, and fails on any error or on a run longer than five minutes. It then checks the other
configurations of the pipeline model, applies each planted fault listed below to a copy of its
model in ``build/model/mutants`` and fails if that fault is not found. ``make model`` runs it,
and names given to ``run.sh`` run only those checks.

In both models data is kept as a single bit per copy that says whether the copy holds the
latest write. A write marks every other copy of its line stale. Because every write makes a
new value, this is exact for "every read returns the latest write" and needs far fewer states
than small data values with a ghost copy.

Message model
-------------

The model has two cores, two lines, one bank with one SRAM way and one MRAM way, and a
snoop filter of one entry, so that a request for the second line back-invalidates the first.

* Cores keep an L1 state (I, S, E, M), a data bit, the outstanding request and a write-back
  buffer per line. They follow the L1 obligations: responses and snoops are taken in order
  without waiting on own requests, a snoop for a line not held is answered miss, a line being
  written back is answered from the write-back buffer until its ack, and a core never has two
  requests for one line.
* Every request type is issued: ReadShared, ReadUnique, CleanUnique, WriteBack, Evict, Atomic,
  CleanShared and CleanInvalid. Requests wait in a slot per core and line until the home takes
  them, so snoops cross WriteBacks and Evicts in flight.
* Each core has one ordered queue from the home for responses and snoops. Snoop replies return
  on their own channel.
* The home keeps one transaction per line (MSHR or back-invalidation). A ReadShared that is
  waiting for memory data takes merged ReadShared targets from the other core. The placement
  decision (SRAM way, MRAM way or bypass) is a free choice in the deciding pass, and the way is
  reserved there. The L2 may drop any line that no transaction holds, which makes the L2
  non-inclusive of the L1s.
* Migration swaps the two ways, or moves a line when the other way is empty. It starts by
  reading both ways into a buffer, holds both lines until it commits, and commits by swapping
  the tag entries as they are at the commit, with the data from the buffer.

Every message that a state does not expect is an error: a response with no matching request
outstanding, a CleanUnique ack to a core without a copy, a second snoop for one line, a snoop
reply with no transaction waiting for it.

The properties are:

* single writer or many readers (an E or M copy excludes every other copy);
* every L1 copy, every response and every snoop reply from a write-back buffer holds the
  latest write, and the operand of every Atomic is the latest write;
* a line is in at most one way;
* every core holding a line is listed in the snoop filter, or is being back-invalidated, and
  an exclusive entry names exactly one core;
* at rest (no message, request or transaction in flight) the snoop filter lists exactly the
  cores that hold the line, and the L2 copy, or memory when the L2 has none, is the latest write
  unless a core holds the line in M;
* after CleanShared memory is the latest write unless a core still owns the line, and after
  CleanInvalid it is the latest write;
* liveness: from every reachable state a state with nothing in flight can be reached;
* rumur's own deadlock check (a state whose every rule leaves it unchanged).

The model leaves out the following.

* A core has one request outstanding at a time (over both lines). With one request per line
  the model did not finish in five minutes on the build machine. A run of that size without
  the liveness check was stopped after 11 minutes at 22.4 million states, with no error found
  up to then.
* A store is made once per grant of E (E to M). Further stores in M do not change the model's
  state, because data is only fresh or stale.
* Memory is a single copy per line that is read and written at once. Eviction entries, the
  awaiting-write-response list and AXI ordering are in the pipeline model.
* Snoop data is written into the L2 copy, or into memory when there is none, before the
  requester is answered from there. The RTL may forward it directly, which gives the same data.
* Placement, ECC and poison, prefetch, set/way maintenance, power-down and a second bank.

Pipeline model
--------------

The model has one set with one SRAM way and one MRAM way, two lines and two requesters. Every
pass has the same set, so the set-conflict stall lets one pass at a time into P1 to P5. A pass
is selected in P0 by the plan's source priority, samples the address CAMs and the migration
buffer in P1, and decides and writes in one further step that stands for P2 to P4. No event of
the model is tied to a cycle count, so an event can fall between any two steps, and separate P2
and P3 steps would reach the same orderings. P1 stays a step of its own, because a release in
the P1 cycle is review case P1. There are no bypasses.

The P5 data stage did not change the model. The set-conflict window covers P1 to P5, so a pass
of the set is still alone in the pipeline, and its decide-and-write step now stands for P2 to
P5. In P5 the pass only delivers the SRAM line it read in P4, and hands its migration request or
step result to the engine. No other pass of the set can look at the buffer, the MSHR or the
egress slot that receives it before then, and a release in P5 finds no pass of the set that
could wait on it. We did not run ``make model`` again after the change, because the models had
not changed.

Requests are ReadShared and full-line writes, as a WriteBack makes them. The snoop filter keeps
the exclusive holder of each line, and the way state of a line in the L2 mirrors it (state M).
The model does not track sharers, so a ReadShared is granted E or S as a free choice. A
ReadShared of a line that another core holds exclusively takes the MSHR and snoops the holder,
which stays a sharer, and the read is then answered like a hit, or from memory. A write from a
core other than the exclusive holder is dropped, as a WriteBack from a core that is not listed
exclusive would be. A core does not read a line it holds exclusively or write one that another
core holds exclusively. L1 data is not modelled, so "latest write" means the latest write the
bank has taken.

The model contains one MSHR (for a miss, a snooped read or a scrub), one eviction entry, one
awaiting-write-response entry, two replay slots, one migration buffer, an MRAM write queue of one
entry and one MRAM read slot. Write data accepted, write responses, snoop answers, read data and
MRAM service are events outside the pipeline and can fall in any cycle. Memory takes a write
when its write response returns. The MRAM sub-array serves a waiting read before any write that
has not started, and forwards from the write queue at service time. An entry leaves the queue
only when its array write completes. A released blocker wakes its replay entries and marks the
pass in P1 to P4 that waits on it, and that pass enters the replay buffer awake.

Migration follows the "Migration" section of the architecture notes, with one buffer because
the engine takes one migration per set.

* A write hit in the MRAM way may ask to swap its line H with the line C of the SRAM way, or to
  move H there when that way is empty. The ask is a free choice, standing for the write count
  reaching ``MIGRATE_THRESHOLD`` with the write queue below ``WQ_THRESHOLD``. It is made only
  when the SRAM way is a possible victim for the writer and neither line is in M or held by an
  MSHR, eviction entry or back-invalidation.
* An allocating pass whose SRAM victim V is valid and not in M may hand V to the engine instead
  of evicting it (a free choice for the reused bit). V then has no eviction entry and is in no
  way.
* The steps are the read, the swap commit, the demotion commit and the give-up, with the P3
  checks and work of the architecture's step table. A step that lacks a read slot, queue room,
  an eviction entry or a victim is retried. A retried step, and every commit, is offered again
  after a free delay, which stands for the retry gap and for the write queue at its threshold.
  While a commit waits to be offered its backoff may expire, which ends a swap without a write
  and turns a demotion into its give-up.
* After its last result the buffer stays busy until a separate release event, which is compared
  with the pass in P1 to P4 like every other release.
* While the buffer is busy its lines are hazards in P1, and a ReadShared that needs no snoop
  takes the buffer's copy in P1 once the copy is there and is answered in P4 with the grant
  and filter update of a hit. A swap's ways are skipped by victim and partner choice, and its
  lines by snoop-filter victim choice and the scrub.

The patrol scrub reads either way into the MSHR, which holds the line until the completion pass.
The outcome is a free choice: no error, a corrected rewrite of the data read, or an
uncorrectable line, which is invalidated when clean and poisoned (no change in the model) when
dirty.

With the back-invalidation on, the one-entry filter evicts its line when a ReadShared of the
other line needs the entry. Filter victim choice skips a line held by a request MSHR, the
eviction entry, the back-invalidation, the migration buffer or an MRAM hit, but not a line that
the scrub holds, as in the RTL. When the line had an exclusive holder, the answer may carry
dirty data (a free choice), which stands for stores the core made in its L1. That answer is a
new write of the line: it is written into the L2 copy, makes every older copy stale and marks a
scrub MSHR of the line superseded, and a superseded scrub writes nothing. A dirty answer that
finds no L2 copy, because the scrub dropped the clean line meanwhile, goes to memory through the
eviction entry. The model leaves out a dirty answer for a line that has no L2 copy when the
answer arrives.

The model's MRAM read forwards from the write queue at service time, while the RTL returns the
row as it was when the read was accepted. A scrub read of the MRAM way that waits for the
sub-array therefore sees the answer's queued write in the model and never returns the older row,
so the model shows the scrub race only for the SRAM way. ``bank_race_scrub_backinv`` (``make
test``) stands for the MRAM way.

The properties are:

* the L2 copy, the eviction entry, the awaiting-write-response entry, a filled MSHR and a busy
  migration buffer each hold the latest write of their line, and memory holds it for a line the
  bank does not hold;
* every read response is the latest write, including a ReadShared answered from the migration
  buffer;
* a line is in at most one way, a demoted line is in no way and in no MSHR or eviction entry
  until its commit or give-up, and a line is in at most one of MSHR, eviction entry and the
  awaiting-write-response list;
* no request is decided on a line in migration (an assertion in the deciding pass), except a
  ReadShared answered from the buffer;
* the way state of every line in the L2 agrees with the snoop filter's exclusive holder, except
  for a line under back-invalidation;
* two waiting requests for one line are chained in arrival order;
* liveness: from every reachable state a state with no request outstanding can be reached.
  This finds a lost wake-up, which leaves a request asleep in the replay buffer for ever;
* rumur's own deadlock check.

Configurations
~~~~~~~~~~~~~~

``model/pipeline.m`` is checked as written, and ``run.sh`` checks five more configurations of
it, each a copy in ``build/model/variants`` with some constants changed. A run with two
requesters and migration takes 150 to 190 s. With the back-invalidation added it did not finish
in five minutes, and the scrub did not even without migration, so both are checked with
migration for one requester only (see Results).

.. list-table::
   :header-rows: 1

   * - run
     - requesters
     - queue entries
     - migration
     - scrub
     - back-invalidation
   * - ``pipeline``
     - 2
     - 1
     - on
     - off
     - off
   * - ``pipeline_queue2``
     - 2
     - 2
     - off
     - off
     - off
   * - ``pipeline_migration_scrub``
     - 1
     - 1
     - on
     - on
     - off
   * - ``pipeline_back_invalidation``
     - 2
     - 2
     - off
     - off
     - on
   * - ``pipeline_migration_back_invalidation``
     - 1
     - 1
     - on
     - off
     - on
   * - ``pipeline_scrub_back_invalidation``
     - 1
     - 1
     - off
     - on
     - on

The model leaves out the following.

* A second set, so passes of different sets never overlap in P1 to P4, and a second migration
  buffer, which only ever holds another set.
* Sharers, L1 data, silent stores and Evicts. Single writer or many readers is checked in the
  message model only.
* A third line, so a demotion commit never evicts a valid MRAM line, and with one MSHR it never
  finds the MRAM way reserved.
* A second queue entry in the runs with migration. Two entries of different lines, and a merge
  into a second entry while the first is in its array write, are checked without migration
  (``pipeline_queue2``).
* Retirement, gated pairs and masks, so no step is cancelled for an unusable way, and a swap's
  read and commit cancel only when a P3 check fails.
* Maintenance passes and by-address operations, the replay turn after a step pass, the
  tag-port hold in P0, the P2 registered
  vectors (a release after P2 can only make them stale in the safe direction), MRAM
  compare-before-write, verify failure, placement, ECC beyond the scrub outcome, power,
  prefetch and the scrub of a corrected demand read.

Results
-------

The figures below are from one ``make model`` run of the final models on the shared build
machine (eight cores at a load of about 15 from other work), each verifier with two threads.
Times are wall clock for the check alone, without the rumur and gcc builds. The whole run, with
the twelve planted faults, took 14 minutes.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - time
     - result
   * - ``coherence``
     - 566,535
     - 59 s
     - no error, liveness holds
   * - ``pipeline``
     - 2,933,268
     - 148 s
     - no error, liveness holds
   * - ``pipeline_queue2``
     - 612,491
     - 29 s
     - no error, liveness holds
   * - ``pipeline_migration_scrub``
     - 1,144,826
     - 46 s
     - no error, liveness holds
   * - ``pipeline_back_invalidation``
     - 2,400,252
     - 280 s
     - no error, liveness holds
   * - ``pipeline_migration_back_invalidation``
     - 699,750
     - 55 s
     - no error, liveness holds
   * - ``pipeline_scrub_back_invalidation``
     - 1,139,898
     - 273 s
     - no error, liveness holds

The last three rows are from later runs of those configurations alone (``bash model/run.sh
NAME``) on the model with dirty back-invalidation answers, at a load of about 25 on the same
machine, which puts two of them close to the five-minute limit. The other runs and the whole
``make model`` run were not repeated with that model. With dirty answers on,
``pipeline_back_invalidation`` finished its search without error (about 2,690,000 states at
194 s) but not its liveness check within five minutes, so it runs with ``DIRTY_ANSWERS`` off.
Dirty answers are checked with one requester only, in ``pipeline_migration_back_invalidation``
and ``pipeline_scrub_back_invalidation``.

These runs were made once by hand with the same settings and are not part of ``run.sh``:

.. list-table::
   :header-rows: 1

   * - run
     - states
     - time
     - result
   * - two requesters, one queue entry, scrub on, migration off
     - about 5,250,000
     - over 300 s
     - search finished at 157 s, liveness not finished at five minutes
   * - two requesters, two queue entries, scrub on, migration off
     - over 10,000,000
     - over 300 s
     - search not finished at five minutes
   * - one requester, one queue entry, migration, scrub and back-invalidation on
     - 4,414,892
     - 207 s
     - no error, liveness holds (left out of ``run.sh`` as too close to the limit)
   * - ``pipeline`` with back-invalidation on (two requesters, migration)
     - over 10,400,000
     - over 300 s
     - search not finished at five minutes
   * - ``pipeline`` without the M checks of a swap (planted fault, see below)
     - 2,964,786
     - 166 s
     - no error

The scrub is therefore checked with migration for one requester only, and no run with two
requesters and the scrub finished, so freedom from a lost wake-up on a scrub release is shown
for one requester. The run of ``pipeline`` with the scrub on was not made, since the same run
without migration did not finish.

Counterexamples
---------------

Each planted fault below removes one rule from a copy of its model. ``run.sh`` applies it and
expects rumur to report an error. The table gives the property reported in the final run. With
two threads the first error found can change from run to run (``l2_swap_of_held_line`` has
also stopped on the invariant that the home copy is the latest at rest). The first group are review and model findings
without their fixes, the second are deliberate faults in migration.

.. list-table::
   :header-rows: 1

   * - fault
     - model
     - property that fails
   * - O1: a pass enters replay asleep although its blocker released in flight
       (``o1_lost_wakeup``)
     - pipeline
     - rumur's deadlock check (every request asleep)
   * - releases compared with P2 to P4 only, not P1 (``release_not_seen_in_p1``)
     - pipeline
     - rumur's deadlock check
   * - O3: an Atomic does not snoop its requester (``o3_atomic_keeps_requester``)
     - coherence
     - every copy holds the latest write
   * - O4: merged ReadShared targets granted E when no other core is listed
       (``o4_merged_grant_e``)
     - coherence
     - an exclusive entry names one core
   * - O5: a dropped WriteBack leaves the writer listed (``o5_dropped_writeback_listed``)
     - coherence
     - the filter is exact at rest
   * - L2: a swap starts while a line is held or owned (``l2_swap_of_held_line``)
     - coherence
     - CleanInvalid left memory stale
   * - write-queue forwarding by row instead of by line (``forward_by_row``)
     - pipeline
     - written-back data is the latest write
   * - the scrub MSHR is not a hazard, run with SCRUB (``scrub_without_hazard``)
     - pipeline
     - written-back data is the latest write
   * - a hit in MRAM does not hold its line (``mram_hit_without_hazard``)
     - pipeline
     - read returns a stale value
   * - the demotion commit takes V's way state from the buffer
       (``demotion_state_from_buffer``)
     - pipeline
     - the way state agrees with the snoop filter
   * - victim choice does not skip a busy way (``victim_in_busy_way``)
     - pipeline
     - memory holds the latest write of a line the bank does not hold
   * - the swap commit rewrites the entries from a copy taken at the read step
       (``swap_commit_from_start_copy``)
     - pipeline
     - the way state agrees with the snoop filter
   * - a dirty back-invalidation answer does not mark the scrub superseded, run with scrub and
       back-invalidation (``scrub_over_back_invalidation``)
     - pipeline
     - written-back data is the latest write

A third deliberate fault, a swap started with a line in M (the M checks of the request and of
the read step removed), is not found, and we do not expect the model to find it. A line can
become M during a swap through a ReadShared answered from the buffer, and the commit accepts
that because every write of the line waits until the release. A line that is in M when the swap
starts is in the same position. The holder's WriteBack and any ReadShared that needs a snoop
wait on the buffer, and no snoop or back-invalidation of the line can start. So the check is a
defence that no modelled sequence needs, and the fault is not in ``run.sh``.

The models found three faults in the plan as reviewed.

* The P1 window. A request for X samples the awaiting-write-response entry of X in P1, and the
  write response frees that entry in the same cycle. The P1 CAM has already seen the entry, and
  the release is compared only with P2 to P4, so the pass enters replay asleep and X is never
  served. Releases are therefore compared with passes in P1 to P4.
* An MRAM hit that is not a hazard. A read hit on X in the MRAM way waits for the sub-array.
  X is then chosen as a victim (it is clean), written by another core and filled into the SRAM
  way. The waiting read is served from the old queue entry of X and returns stale data. A hit
  in MRAM therefore holds its line until its data is back and its response is queued, and
  victim choice skips it.
* Forwarding by row (the plan's write-queue entries hold set and way only). A dirty line X in
  the MRAM way is chosen as victim and its read waits for the sub-array. The fill of line Y is
  queued for the same way. The read is served with Y's data, which goes to memory as X. Queue
  entries carry the tag, and forwarding matches the line.

A fourth case was shown with the scrub switched on. A scrub reads X from the MRAM way, a core
then writes X, which merges into the queued entry of X, and the scrub correction merges over it
with the old data. The scrub now holds its line through its MSHR until the completion pass.

The migration model found a fifth. Core 1 misses on Y, and the SRAM victim X is handed over for
demotion. A ReadShared of X from core 0, which holds no copy, is answered from the buffer with
E, so the filter lists core 0 as exclusive holder. The demotion commit then writes X into the
MRAM way with the state handed over (no exclusive holder), and the way state no longer agrees
with the filter. The bank checker asserts that agreement at rest. The commit must take V's way
state from the filter as its own pass reads it, as the swap commit does for both lines.

A sixth was found in the RTL by the top-level stress tests, and the model now has it. The scrub
reads X from the SRAM way, and a ReadShared of Y takes X's filter entry, since the filter skips
request MSHRs but not the scrub. The core's dirty answer is written into the way, and the scrub
then rewrites its older copy. The answer marks the scrub superseded. The model without the mark
fails as the table says.

Rules fixed by the models
-------------------------

Coherence:

* The snoop-filter entry is taken in the deciding pass, and the victim is back-invalidated at
  once. Presence bits are set when the response is issued. An entry with no presence bit exists
  only while its line is held by a transaction and is freed by the pass that empties it.
* A request that needs a filter entry waits while the only candidate entry's line is held.
* A ReadShared merges only into an MSHR that waits for memory data, not one that waits for
  snoop replies. Grants are computed from the presence bits before any target is listed.
* SnpShared and SnpClean: a hit keeps the core listed as a sharer and clears the exclusive flag,
  a miss clears its bit. SnpInvalid: every reply clears the bit.
* SnpClean leaves M or E as S, as the interface specification states. A write-back buffer answers SnpShared or SnpClean with its data once
  and is clean afterwards. After SnpInvalid it answers miss until the WriteBack is acknowledged.
* A WriteBack is taken only from the listed exclusive holder. Taken or dropped, it clears the
  writer's bit, and it is always acknowledged. An Evict from a core not listed is acknowledged
  and changes nothing.
* CleanUnique is answered with data and E when the requester is not listed in the deciding
  pass, and with an ack otherwise. An ack reaches only a core still in S.
* Atomic snoops every holder with SnpInvalid, the requester included, reserves an L2 way in
  the deciding pass (it never bypasses), removes the filter entry when it completes and returns
  the old value. The requester holds no copy after the response.
* CleanShared snoops only the exclusive holder (SnpClean), writes a dirty L2 copy to memory and
  clears its dirty bit. CleanInvalid snoops every holder (SnpInvalid), writes a dirty L2 copy to
  memory, invalidates it and removes the filter entry. Both snoop the requester like any holder.
* A swap starts only when no way of the set is reserved for a fill and neither line is held by
  a transaction or owned by a core.

Pipeline:

* Releases (write data accepted, write response, MRAM read data, a freed MSHR, a released
  migration buffer) are compared with passes in P1 to P4.
* The P1 hazard check looks for an earlier waiting request for the line first, so a new
  request always waits behind it, and requests for one line replay in arrival order.
* A pass that lacks a resource (MSHR, eviction entry, write-queue or MRAM read slot, or a
  victim that is not held) commits nothing. A core request stays in its input queue, and a
  replayed request stays in its slot, awake.
* A hit in MRAM is a hazard until its response is queued. The scrub holds its line through its
  MSHR from the read until the completion pass.
* A waiting MRAM read is served before any queued write that has not started, and forwarding
  matches the line address. A write merges only into the youngest entry of its line that has
  not started.
* A miss issues no AR while its line is in an eviction entry or in the awaiting-write-response
  list, and memory is taken to hold a write only from its write response.

Migration (the first three as the architecture notes have them, the last one new):

* Victim choice skips both ways of a busy swap, including an empty SRAM way that the swap is
  going to fill.
* The swap commit rewrites both tag entries from the row as its own pass reads it.
* A swap starts only when neither line is in M. The model finds nothing without this check
  (see above), so it is kept as a defence and not as a fix.
* The demotion commit writes V's way state from the snoop filter as its own pass reads it, not
  from the state handed over with V. The architecture notes do not say which, and the state
  handed over is wrong after a ReadShared answered from the buffer.
