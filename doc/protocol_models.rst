Protocol models
===============

The coherence protocol and the bank pipeline's hazard rules are checked in Murphi with rumur
before their RTL is written. There are two models, both at the smallest size at which requests
collide. ``model/coherence.m`` works at the level of messages between the cores and one bank.
``model/pipeline.m`` works cycle by cycle inside one bank, with its tables. ``model/run.sh``
builds each model (rumur to C, gcc -O2 -mcx16), runs it, and fails on any error or on a run
longer than five minutes. It then applies each planted fault listed below to a copy of its
model in ``build/model/mutants`` and fails if that fault is not found.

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
pass has the same set, so the set-conflict stall lets one pass at a time into P1 to P4. A pass
is selected in P0 by the plan's source priority, samples the address CAMs in P1, moves through
P2 and P3 one step per cycle, and decides and writes in P4. There are no bypasses. Requests
are reads and full-line writes, as a WriteBack makes them.

The model contains one MSHR, one eviction entry, one awaiting-write-response entry, two replay
slots, one migration buffer, an MRAM write queue of two entries and one MRAM read slot. Write
data accepted, write responses, read data and MRAM service are events outside the pipeline and
can fall in any cycle. Memory takes a write when its write response returns. The MRAM
sub-array serves a waiting read before any write that has not started, and forwards from the
write queue at service time. An entry leaves the queue only when its array write completes.
A released blocker wakes its replay entries and marks the pass in P1 to P4 that waits on it,
and that pass enters the replay buffer awake.

The properties are:

* the L2 copy, the eviction entry, the awaiting-write-response entry and a filled MSHR each
  hold the latest write of their line, and memory holds it for a line the bank does not hold;
* every read response is the latest write;
* a line is in at most one way, and in at most one of MSHR, eviction entry and the
  awaiting-write-response list;
* two waiting requests for one line are chained in arrival order;
* liveness: from every reachable state a state with no request outstanding can be reached.
  This finds a lost wake-up, which leaves a request asleep in the replay buffer for ever;
* rumur's own deadlock check.

The checked configuration leaves out the following.

* The patrol scrub and the back-invalidation entry are in the model but switched off in the
  checked run (constants ``SCRUB`` and ``BACK_INVALIDATION``). With either switched on the
  liveness check did not finish within five minutes on the build machine. The safety
  properties were checked by hand with each switched on (table below).
* L1 states. Single writer or many readers is checked in the message model only.
* A second set, so passes of different sets never overlap in P1 to P4.
* The tag-port hold in P0, MRAM compare-before-write, verify failure and retirement, the
  write-queue threshold, placement, ECC, power and maintenance passes.

Results
-------

Both models ran on the build machine (eight threads, shared with other jobs at a load of
about 25). Times are wall clock. A full ``run.sh``, with the nine planted faults, took about
eight minutes.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - time
     - result
   * - coherence.m
     - 566,535
     - 37 s
     - no error, liveness holds
   * - pipeline.m
     - 986,206
     - 36 s
     - no error, liveness holds
   * - pipeline.m with SCRUB
     - over 6,100,000
     - over 300 s
     - stopped at five minutes in the liveness pass, not finished
   * - pipeline.m with SCRUB, liveness removed
     - 6,147,162
     - 170 s
     - no error
   * - pipeline.m with BACK_INVALIDATION
     - over 4,700,000
     - over 300 s
     - stopped at five minutes in the liveness pass, not finished
   * - pipeline.m with BACK_INVALIDATION, liveness removed
     - 4,700,304
     - 137 s
     - no error

The four runs with a switch on were made once by hand and are not part of ``run.sh``.

Counterexamples
---------------

Each planted fault below is a one-line change that removes one rule. ``run.sh`` applies it
to a copy and expects rumur to report the property shown.

.. list-table::
   :header-rows: 1

   * - fault
     - model
     - property that fails
   * - O1: a pass enters replay asleep although its blocker released in flight
     - pipeline
     - liveness
   * - releases compared with P2 to P4 only, not P1
     - pipeline
     - liveness
   * - O3: an Atomic does not snoop its requester
     - coherence
     - every copy holds the latest write
   * - O4: merged ReadShared targets granted E when no other core is listed
     - coherence
     - an exclusive entry names one core
   * - O5: a dropped WriteBack leaves the writer listed
     - coherence
     - the filter is exact at rest
   * - L2: a swap starts while a line is held or owned
     - coherence
     - the home copy is the latest at rest
   * - write-queue forwarding by row instead of by line
     - pipeline
     - written-back data is the latest write
   * - a hit in MRAM does not hold its line
     - pipeline
     - read returns a stale value
   * - the scrub does not hold its line (run with SCRUB)
     - pipeline
     - the L2 copy is the latest write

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
with the old data. The scrub holds its line as a hazard until its correction is queued. With
the scrub switched on the fixed model passes every safety property, but its liveness check did
not finish within five minutes, so freedom from a lost wake-up on a scrub release is not shown.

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

* Releases (write data accepted, write response, MRAM read data, scrub correction queued) are
  compared with passes in P1 to P4.
* The P1 hazard check looks for an earlier waiting request for the line first, so a new
  request always waits behind it, and requests for one line replay in arrival order.
* A pass that lacks a resource (MSHR, eviction entry, write-queue or MRAM read slot, or a
  victim that is not held) commits nothing. A core request stays in its input queue, and a
  replayed request stays in its slot, awake.
* A hit in MRAM is a hazard until its response is queued. The scrub is a hazard from its pass
  until its correction is queued.
* A waiting MRAM read is served before any queued write that has not started, and forwarding
  matches the line address. A write merges only into the youngest entry of its line that has
  not started.
* A miss issues no AR while its line is in an eviction entry or in the awaiting-write-response
  list, and memory is taken to hold a write only from its write response.
