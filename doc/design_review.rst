Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through it (operations meeting on the same state, full queues, errors and resets
in mid-operation) and recomputed its budgets. A second reading of the plan against the
requirements added six more cases, and the protocol models (doc/protocol_models.rst) found three
more. Every case below held for the plan as first written, and the
plan now carries the fix. The last column names the test or run that covers the case, or says
that none exists yet.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - O1. A request matches eviction entry E2 in P1, the write response frees E2 a cycle later,
       and the pass enters replay at P4 waiting on E2, never to be woken.
     - high
     - Releases are compared with passes in P2-P4, and a pass whose blocker has gone enters
       replay awake. The MSHR rechecks the awaiting-write-response list at AR issue. MRAM
       forwarding is decided in ``bt_mramc`` at service time.
     - bank tests ``bank_o1_write`` and ``bank_o1_snoop`` (release offsets -6 to 6) and ``bank_o1_mram``, pipeline model
   * - O2. A WriteBack allocates SRAM way 2 while way 2's line is in a migration buffer, and the
       commit later writes over the new line.
     - high
     - Victim, swap-partner and snoop-filter-victim choice skip every way or entry that is held
       or reserved. No candidate means wait.
     - bank test ``bank_o2`` (ways reserved by fills); ``bank_o2_migrate`` (an MRAM line written
       past the threshold while other cores fill and write back lines of its set, every line read
       back) and ``bank_migrate_snoop`` (lines of the set and of its filter set filled during the
       swap)
   * - O3. A core holding X in E issues an Atomic, only other holders are snooped, and the core
       later writes over the atomic result.
     - high
     - An Atomic snoops every holder, the requester included.
     - message model, top test ``top_o3_lock``
   * - O4. Two cores' ReadShared requests merge into one MSHR and both are granted E.
     - high
     - A fill answering targets of more than one core grants S to all.
     - message model, bank test ``bank_o4``, top test ``top_o4_same_cycle``
   * - O5. A WriteBack crosses a SnpShared, is dropped, and leaves the writer listed for ever,
       which blocks power-down.
     - medium
     - A dropped WriteBack clears the writer's presence bit.
     - message model, bank test ``bank_o5``, top tests ``top_o5_crossing`` and ``top_o5_power``

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - L1. An MSHR reserved way 0 before a pair-gate request, the drain passed the set, the fill
       landed afterwards and the pair was powered off holding a valid line.
     - high
     - The pair leaves allocation, swap and demotion first. The drain waits until nothing names
       its ways, then walks.
     - unit tests ``pwr_pairs`` and ``pwr_gate`` against a bank model, with ``pair_busy`` held
       for 300 cycles, and bank test ``bank_pwr_pairs`` (allocation leaves the pair at once,
       ``pair_busy`` while a fill names a way); top tests ``top_power_pairs_small`` and
       ``top_power_pairs_small_s201`` (fills reserved before the gate request, under traffic),
       and bank test ``bank_pwr_step_replay`` (a drain step waiting for a request in replay)
   * - L2. A back-invalidation returns dirty data for a swap partner in M, and the commit writes
       the other line over it.
     - high
     - A swap starts only when neither line is in M or held. Snoop-filter victim choice skips
       the entries of lines in a migration buffer. The commit swaps the entries as read in the
       commit pass.
     - message model (migration as an atomic move), pipeline model (swap steps, planted fault
       ``swap_commit_from_start_copy``); bank test ``bank_migrate_snoop`` (during a
       swap the partner is read from the buffer and written, read for ownership while two cores
       hold it, and listed while its filter set forces back-invalidations, with every core's data
       checked); bank test ``bank_migrate_backinv``, which chooses the victim: the partner is
       shared by two cores, the swap is held before its commit, and seven misses of slow memory
       hold the other seven entries of the partner's filter set, so the partner's entry is the
       only one victim choice could take. An eighth miss of the filter set then waits, no
       back-invalidation or snoop of the partner starts during the swap, the swap commits and
       every line reads back. The requests wait for the swap, so no test produces a snoop that
       returns dirty data in the middle of one
   * - L3. One flipped bit in a tag-shadow word fails the CRC of two sets and loses their dirty
       MRAM lines. The header did not fit and retries had little room.
     - high
     - Shadow words carry the line BCH, four sub-arrays are written in rotation, a word that
       fails past the retry limit gets its sets' dirty lines written back, and a validity
       record with a sequence number is written last.
     - unit tests ``pwr_flips`` and ``pwr_small_flips`` (one, two and three flips and a change
       that only the CRC sees) and ``pwr_verify_fail`` and ``pwr_small_verify_fail`` (a word
       failing past the retry limit) against a bank model, and top test
       ``top_power_shadow_small``
   * - L4. An uncorrectable clean hit needs an MSHR to refetch while all eight wait on snoops
       queued behind that hit's response.
     - medium
     - One reserved refetch entry per bank outside the eight.
     - bank test ``bank_refetch_busy`` (uncorrectable clean hits back to back); the case with
       every MSHR waiting on snoops is not yet written
   * - L5. A set/way clean-invalidate races a swap in the same set, and the commit brings the
       flushed lines back.
     - medium
     - Set/way and flush passes wait while a migration in their set is in flight.
     - bank test ``bank_migrate_setway`` (clean steps for every way of the set offered during a
       swap, none accepted before it ends, memory then holding the latest data of every dirty
       line of the set), and ``bank_pwr_pairs`` (a pair drain of the set during a swap)

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - B1. One training port takes one event per cycle against 1.8 from four streaming cores.
     - high
     - Four per-core slices, each with its own training pipeline, behind a crossbar.
     - predictor unit tests ``place_same_entry`` and ``place_random_*`` (four banks offering every
       cycle); streaming hits with learned placement at the top are not measured yet
   * - B2. Hits and Evicts wrote the single-port tag array, needing 0.9 to 1.1 port cycles per
       cycle.
     - high
     - Frequently changed state lives in arrays written in P4 apart from the tag array (now
       single-port RAMs, see R6). The tag array is written only on fills, evictions, migrations,
       retirements and maintenance.
     - ``top_bandwidth_hits`` (streaming hits with the L1s' Evicts)
   * - B3. The checkpoint had about 32 spare writes per bank and no room for a header.
     - high
     - As L3.
     - unit tests ``pwr_roundtrip`` (8,929 cycles) and ``pwr_verify_fail`` (9,044 cycles with a
       failing word) at 1,024 sets
   * - B4. Eviction entries held their buffers until BRESP, capping dirty miss streams at about
       65% of AXI read.
     - medium
     - The buffer frees when the AXI master takes the line, and the address waits in the
       awaiting-write-response list.
     - ``top_bandwidth_misses`` (clean miss streams, R channel 82.0%) and
       ``top_bandwidth_misses_dirty`` (miss streams over 5,600 dirty SRAM and MRAM lines, R
       channel 82.0% and W channel 82.2% at 60-cycle memory)
   * - B5. Read-modify-write streams over resident MRAM lines need 0.15 MRAM writes per cycle
       per bank against 0.1.
     - medium
     - Above the write-queue threshold a WriteBack that hits MRAM moves the line to SRAM.
     - ``top_bandwidth_rmw`` (reported, no target)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - R1. The eviction read of dirty X in (s,7) waits for a busy sub-array while the fill of Y
       into (s,7) enters the write queue. Forwarding at service time returns Y's data, so X is
       written to memory with Y's data and X is lost.
     - high
     - A read returns the row as it was when the read was accepted. Writes accepted later for
       the same row are invisible to it.
     - ``tb_mramc`` (a read waiting behind a busy sub-array while the row's new line is queued)
   * - R2. A scrub correction of X is written after a newer WriteBack of X was queued, and merges
       over it.
     - high
     - Scrub holds a hazard on its line and way from the read until its rewrite, poison or
       invalidation commits. A demand read that finds an error starts such a scrub instead of
       rewriting its own data.
     - bank test ``bank_scrub`` (a demand store waits for the scrub of its line, and a corrected
       demand read is rewritten by scrub), top test ``top_scrub_small``
   * - R3. During 160 cycles of failing verify a second write of the same row takes a second
       entry. Retirement then moves the old data to memory and loses the new entry, or, after a
       swap, writes X's data to C's address.
     - high
     - One queue entry per row. A write to a started entry replaces its data and restarts the
       array write. Retirement pairs the current tag with the entry's current data.
     - ``tb_mramc`` (merges into started entries, retry and retirement); ``migrate_retire``
       (retirement of a way mid-swap, engine against a bank model); bank test
       ``bank_migrate_retire`` (the write hit that starts a swap fails verify past the retry limit
       while the core rewrites the line, then clean-invalidates find the newest data in memory)
   * - R4. A power-down denied after its checkpoint leaves a valid checkpoint, and a reset in
       later traffic restores old tags over new data.
     - high
     - After a deny and after a restore, the validity record is cleared and verified before any
       port accepts a request or any tag or MRAM line changes.
     - unit tests ``pwr_deny`` (deny before quiesce, in the drain and in the checkpoint, and a
       request that falls after accept, each followed by a reset that must not restore) and
       ``pwr_reset``, and top test ``top_power_deny_small``
   * - R5. A core whose SRAM mask names only a gated pair misses with an SRAM placement and waits
       for ever, because fallback happens only on an empty mask.
     - high
     - Fallback and bypass are decided from the usable ways (in the mask, not gated, not
       retired). A pass waits only when a usable way is held.
     - bank tests ``bank_masks`` and ``bank_pwr_pairs``, top tests ``top_masks`` and
       ``top_masks_small``
   * - R6. About one megabit of 1R1W state (way state and snoop-filter rows) has no macro and
       would be flip-flops.
     - medium
     - Interleave the set-indexed state arrays over four single-port macros by the low set bits
       and hold P0 on a collision with a P4 write in the same macro, counting the stalls in the
       bandwidth budget.
     - bank checker assertions ``a_row_port_free`` and ``a_tag_port_free`` in every bank test,
       stall fraction printed by ``bank_random1024``

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - P1. As O1, but the write response frees the awaiting-write-response entry of X in the same
       cycle as R1's P1 lookup. Releases compared only with P2-P4 leave R1 asleep.
     - high
     - Releases are compared with passes in P1 to P4.
     - pipeline model; bank tests ``bank_o1_write``, ``bank_o1_snoop`` and ``bank_o1_mram`` sweep
       the release offset from 0
   * - P2. R0's MRAM read hit of X waits in the controller. X is then evicted by a fill of Y into
       the same way, and R1 writes X into SRAM. R0 is answered from X's old queue entry.
     - high
     - The read returns the row as it was when it was accepted, and its response holds its place
       in R0's ordered stream from P4, so the invalidating snoop reaches R0 after the old data.
     - pipeline model (with an MRAM hit as a hazard, a stronger rule than the RTL needs);
       ``tb_mramc`` read and write races of one row
   * - P3. Core 1 misses and its SRAM victim X is handed to the migration engine for demotion.
       Core 0, with no copy, reads X and is answered from the buffer with grant E, so the filter
       lists core 0 as the exclusive holder. A demotion commit that writes X's way state as it
       was handed over then disagrees with the filter.
     - high
     - The demotion commit takes X's MESI state from the snoop filter as read in the commit pass.
     - pipeline model (planted fault ``demotion_state_from_buffer``); bank test
       ``bank_migrate_demote_read`` and the bank checker's ``a_demoted_state_from_filter``

Data stage
----------

The SRAM data access moved from P3 to P4 registers to close timing, and its line is now used in
a new stage P5. The victim search moved from P3 into P2 at the same time. We worked the
following cases through the change before writing it, and numbered them on from the sections
above by the kind of case.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - failing case
     - severity
     - fix
     - covered by
   * - O6. Hits of neighbouring sets follow each other, and P5 writes the line read for the pass
       behind into the egress slot of the pass ahead, or into its eviction entry.
     - high
     - The egress and the eviction entries keep the slot and entry allocated in P4 for one cycle
       and hold them not ready until the P5 line is written. Slots, entries and sequence numbers
       are still handed out in P4, so P0's reservations do not change.
     - bank tests ``bank_p5`` and ``bank_p5_sets64`` (at least 100 SRAM reads in the cycle after
       another, every reply, SRAM write and memory write against the reference model). A copy
       in which P5 decodes the way of the previous SRAM access fails ``bank_p5``. Proofs
       ``bank_egress_order`` and ``mshr_evictions``
   * - O7. A store's fill of X leaves its MSHR in P4 with ``load_sram`` set, and the line comes
       in P5. In that cycle P0 picks the MSHR's completion pass, which takes the old buffer into
       its pass data.
     - high
     - The set-conflict window covers P1 to P5, so no pass of X's set leaves P0 before the line
       is in the buffer. The MSHR keeps the index of the P4 command for one cycle and takes the
       line, ``has_data``, ``poison`` and ``corrected`` in P5.
     - ``bank_p5``, the bank random tests, and ``bt_bank_copy_checker`` in every bank test
   * - O8. A dirty write of D is queued for MRAM way 7 when a demotion commit picks way 7 as its
       victim. In one P4 the eviction read of D is forwarded from D's queue entry while the
       demoted line merges into the same entry, and a read that sees the merge sends the new
       line to memory under D's address.
     - high
     - A forwarded read copies its entry in the cycle it is accepted, so a merge accepted in the
       same cycle stays hidden from it (MRAM path in the architecture notes).
     - bank test ``bank_p5_demote_queued`` (the macro is held busy so that D stays queued, and
       D must reach memory), and ``a_read_data`` of ``bt_mramc_checker`` in every bank test
   * - O9. A read step's result leaves from P5 with its partner line while a commit step's
       result leaves from P4, and both reach the engine in one cycle.
     - medium
     - Every step result and request reaches the engine from P5, in pass order. Step passes
       leave P0 at least two cycles apart, and the swap commit's read of its partner line in P4
       sees the buffer before that cycle's result. The rule is written under "P5 data stage" in
       the architecture notes.
     - bank test ``bank_p5_migrate_order`` (two swaps in flight at once, one result per step
       pass in pass order, never two step passes in P4 and P5), the engine checker in every
       bank test
   * - O10. An atomic or a scrub correction writes its array from P5, after the line arrives,
       and meets a P0 read of the same RAM that the P4 hold rule never checks.
     - medium
     - Every array write stays in P4, and nothing writes an array from P5. What needs the P5
       line first goes through an MSHR and a completion pass, as atomics and scrub corrections
       already did.
     - bank tests ``bank_scrub``, ``bank_race_scrub_backinv``, ``bank_random16_seed11`` (atomics)
       and ``bt_bank_copy_checker`` in every bank test
   * - L6. A clean demotion victim V has a double-bit error in its SRAM line. V goes to the
       engine before its check and is later written into MRAM with a fresh BCH code, so it
       reads back as good data. A dirty V reads back from MRAM without poison.
     - high
     - Every demotion request leaves from P5 with the SECDED flags of its line. A clean V is
       dropped, and a dirty V is handed over with its poison bit. Poison is kept in the way
       state, and every hit ORs the way's poison bit with its own check.
     - bank test ``bank_p5_demote_error`` (clean victim read again from memory, dirty victim
       read back poisoned from MRAM, and a poisoned fill with a good code read back poisoned
       from SRAM and from MRAM and through an atomic)
   * - L7. A demotion in P5 has not yet taken its buffer when a pass in P3 decides another
       demotion against the registered free count, and the engine must refuse it.
     - high
     - P3 subtracts the requests in P4 and in P5 from the engine's free count.
     - the engine checker's assertion that a demotion is never refused, in every bank test
   * - B6. The SRAM hit gains the P4 register and the MRAM hit has no cycle to spare.
     - high
     - SRAM hit: ingress 2, P0 to P3 4, P4 register 1, data array 1, SECDED in P5 1, egress 2,
       11 of 12 cycles. MRAM hit: unchanged at 24 of 24, since its read already left from a P4
       register.
     - ``top_latency`` (10 cycles from SRAM and 24 from MRAM, accept to first beat) and
       ``bank_latency`` (6 and 20 cycles from ``req_valid`` to ``msg_valid``)
   * - B7. Victim choice over 16 ways ran in P3 from the registered row and lay on the worst
       P3 path.
     - medium
     - The search runs in P2 and registers one candidate per SRAM pair and one for the MRAM
       region, and the filter's free entry and victim. P3 only picks the region and compares
       two pair winners.
     - every bank test of ``make test`` and the top tests run on this change; no synthesis run
       of P2 and P3 yet
