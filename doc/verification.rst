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

Each testbench is built once with Verilator and its C++ is compiled at -O1 through ccache, in a
cache under ``build/ccache`` that ``make test`` and ``make mutants`` share. A mutant changes one
module, which changes one or two of the generated C++ files, so its build recompiles only those.
The top-level testbench runs each test in its own initial block, because one block holding every
test compiled into a single C++ function that took longer to build than the rest of the
testbench.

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
   * - ``dv/ramsyn/tb_ramsyn.sv``
     - synthesis views of the RAM wrappers and the MRAM stand-in (``ramsyn``, ``ramsyn_seed2``)
     - every read of nine ``bt_ram_sp`` sizes, five ``bt_ram_1r1w`` sizes and the stand-in at
       64, 193 and 3,072 rows against the simulation models on the same random traffic. The
       tile buffer cell is modelled in ``dv/ramsyn/cell_models.sv``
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
       compare-before-write, reset in mid-traffic, unloaded latency of exactly 15 cycles, a
       merge of an entry in the cycle of a forwarded read, of an engine start and of each step
       of a retirement, and a fill started under a forwarded read in every cycle (its command
       exactly 3 cycles after ``wr_valid`` alone and at most 3 + 4 under the reads, every
       forwarded read answered in exactly 2)
   * - ``dv/bank/tb_bank.sv``
     - one ``bt_bank`` at 16, 64 and 1,024 sets
     - four L1 models, a line-value scoreboard, single writer or many readers, snoop-filter
       precision, credit and handshake protocol, memory ordering, the review cases O1, O2, O4
       and O5, way masks, error responses, reset in mid-traffic, latency of an idle bank,
       prefetch passes, array-port stalls, write-hit events, and the power and maintenance
       hooks (idle, pairs, quiesce, snoop-filter empty, steps, tag rows, set/way operations),
       maintenance by address (``bank_maint_addr``), one ``op_done`` per operation with
       operations back to back (``bank_maint_flush``), a refetch that waits for the busy entry
       (``bank_refetch_busy``), patrol scrub (``bank_scrub``), a drain step waiting for a
       request in replay (``bank_pwr_step_replay``), the eight-refusal bound of drain and
       maintenance steps (``bank_pwr_drain_busy``, ``bank_bound_maint``), the bypass count of
       dead WriteBacks (``bank_bypass_writeback``), a demotion whose commit forwards a queued
       WriteBack line and merges into its entry in one P4 (``bank_mramc_demote_merge``), an MSHR
       read held on the memory read channel while writers of its line arrive
       (``bank_read_evict``), read hits of a line poisoned by an RRESP error
       (``bank_poison_hit``), a second miss of a set whose one usable way a first miss has
       reserved (``bank_reserved_way_sram``, ``bank_reserved_way_mram``), a ReadShared of a
       poisoned line in a demotion (``bank_poison_demote_read``), a WriteBack or ReadUnique miss
       whose only usable SRAM way a swap holds (``bank_wake_*``), the training event of read
       flows and the eviction event of every pass that removes a valid line (``bank_train_*``,
       ``bank_evict_*``), the signature and reused bit that an MRAM line keeps when a taken
       WriteBack at the write-queue threshold moves it to SRAM, beside a WriteBack below the
       threshold and a line that was never hit (``bank_move_reused``), and set/way operations
       over dirty lines on a gated clock at idle times 0 to 3 (``bank_maint_gated``)
   * - ``dv/mramc/tb_mramc.sv`` (write age)
     - ``bt_mramc``
     - a queued write finishing within its bound under a continuous read stream to its
       sub-array
   * - ``dv/regs/tb_regs.sv``
     - ``bt_regs``
     - every counter and the energy estimate against a model of the events it drives, 64-bit
       reads across a low-word wrap, counter writes in cycles with events, PERF counters, the
       overflow interrupt, one-cycle resets with an interrupt pending and during events
   * - ``dv/ingress/tb_prefetch.sv``
     - ``bt_ingress`` with bank-side models
     - stride training, targets, the two-credit rule, drop rather than queue, demand priority,
       enable, counts, a request to a free bank passing one that waits for a credit, and a
       one-cycle reset that closes both core ports in its first cycle
   * - ``dv/place/tb_place.sv``
     - ``bt_place``
     - see Placement below
   * - ``dv/place_smoke/tb_place_smoke.sv``
     - ``bt_place``
     - a behavioural model of the specification kept beside the design, every touched entry and
       every bank's decision copy
   * - ``dv/pwr/tb_pwr.sv``
     - ``bt_pwr`` with a bank model, 1,024 and 16 sets
     - checkpoint and restore round trip, one to three bit flips and CRC-only changes in shadow
       words, a shadow word failing past the retry limit, deny in each phase, reset in
       mid-checkpoint and mid-restore, pair gating with a busy pair, clock-gate enable, and the
       checkpoint and restore times
   * - ``dv/maint/tb_maint.sv``
     - ``bt_maint`` with four bank responders, 16 and 1,024 sets
     - every (bank, set, way) of a flush offered exactly once, by-address operations reaching the
       hashed bank, busy and done timing, refusal while busy, random ``op_ready`` stalls and
       ``op_done`` delays
   * - ``dv/migrate/tb_migrate.sv``
     - ``bt_migrate`` with a model of four bank sets
     - swaps and demotions with random step stalls, retries, cancels, uncorrectable lines,
       threshold phases and retirements, against the testbench's own model of the buffers
   * - ``dv/energy/tb_energy.sv``
     - ``bt_l2`` at 64 sets
     - see Placement below
   * - ``dv/top/tb_top.sv``
     - ``bt_l2`` at 1,024 and 16 sets
     - four MESI L1 models, an AXI memory with latency, backpressure, out-of-order completion and
       error injection, an APB master and a power controller; the reference model
       ``dv/ref/bt_ref_pkg.sv`` checks every response, grant and atomic result, and memory at
       the end of each test after the lines are cleaned out; an event model sums the bank event
       outputs for counters 0 to 14, and counter 15 is modelled from the accesses that the array
       models and the AXI memory count

Data stage tests
----------------

These bank tests cover the P5 data stage and the review cases O6 to O10 and L6 of
doc/design_review.rst. Each checks every reply, SRAM write and memory write it makes against the
testbench's line values, besides its own checks below.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``bank_p5``, ``bank_p5_sets64``
     - hits, stores, fills and write-backs of neighbouring sets back to back, then rounds in which
       each core cycles through sets 1 to 4 (the four filter sets of a 16-set bank) from its own
       starting set, then random traffic at full rate. At least 100 SRAM reads must come in the
       cycle after another SRAM read
   * - ``bank_p5_demote_error``
     - a demotion victim with a double-bit error in the first word of its line: a clean one is
       dropped and read again from memory, a dirty one is demoted and read back poisoned from
       MRAM. A fill whose memory read failed is read back poisoned from SRAM and from MRAM,
       where its code is good, and an atomic on it answers with poison and leaves it poisoned
   * - ``bank_p5_migrate_order``
     - swaps of sets 1 and 2 in both buffers at once: one result per step pass, in the order
       the passes entered P1 and at most 8 cycles later, and never two step passes in P4 and P5
       together
   * - ``bank_p5_demote_queued``
     - a demotion commit whose MRAM victim D still has its write queued behind a busy macro, so
       the eviction read of D and the merge of the demoted line meet in one P4. D's last write
       must reach memory, and ``a_read_data`` of ``bt_mramc_checker`` checks the read

``bank_p5`` (seed 131) made 998 SRAM reads, 263 of them in the cycle after another, and checked
368 SRAM writes and 162 memory writes. ``bank_p5_sets64`` (seed 132) made 983 reads, 291 of them
back to back. We planted one fault on a throwaway copy of the tree: P5 decoded the row with the
way of the previous SRAM access instead of its own. ``bank_p5`` failed on it at cycle 1,273 with
a ReadShared whose data was not the latest value. The poisoned-fill half of
``bank_p5_demote_error``, run first on the tree before hits took the way's poison bit, failed at
cycle 1,092 with an SRAM hit of a poisoned line that answered without poison.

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
   * - ``top_reset_first_cycle_small``, ``top_reset_one_cycle_small``
     - requests presented in the first cycle of a reset, idle and busy, and resets of exactly one
       cycle at power-up and in mid-run, then traffic against the reference model. The port
       monitor of every top test checks the readies against ``rst_n`` itself, so the first cycle
       of every reset is checked
   * - ``top_gate_flush_small_i0`` to ``_i3``
     - flush all over dirty lines in every bank with clock gating at ``GATE_IDLE`` 0 to 3, memory
       latencies of 20, 60 and 150, checker assertions on, memory against the reference model.
       ``_i3`` also passes on a bank whose clock can stop with operations open, so only ``_i0``
       to ``_i2`` catch that fault
   * - ``top_pair_race_small``
     - a PAIR_GATE write that turns pair 1 back off during pair 0's transition at offsets 3 to
       40, and its mirror. At rest every ``sram_pair_pwr_en`` bit must match PAIR_STATUS and a
       pair reported on must take fills
   * - ``top_train_reads_small``, ``top_evict_events_small``
     - PRED_DATA after a ReadUnique miss and CleanUnique with data (trained as reads), and the
       dead counter after a core's CleanInvalid with no holder, a clean holder and a dirty
       holder, against a clean-invalidate by address. The expected entries come from the
       training rules in the reference model, not from the events the banks send
   * - ``top_move_reused_small``, ``top_move_reused``
     - PRED_DATA of the stored signature after a taken WriteBack moves its MRAM line to SRAM at
       ``WQ_THRESHOLD`` 0 and another core's CleanInvalid removes it, for every core as writer,
       with counter 2 moving by one per WriteBack. A line that is never hit and a WriteBack that
       stays in MRAM are the controls. With ``E_SRAM_WR`` and ``E_MEM_RD`` at 700 and
       ``E_TAG_WR`` at 0 a short and a medium write hit train alike
   * - ``top_replay_wake_small``
     - a WriteBack miss and a ReadUnique miss whose only usable SRAM way is named by a swap, sent
       0 to 45 cycles after the swap's WriteBack, answered within a bound with no later miss in
       the bank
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
     - every counter against the event model after random traffic, and counter 15 against the
       weighted array and memory accesses, with the reset weights and with random weights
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
   * - ``top_power_wake_small``
     - power-down after random traffic with dirty lines in SRAM and MRAM, wake and restore, a
       read of every line touched before, then a reset that must not restore again
   * - ``top_power_deny_small``
     - a core request before quiesce ends, during the checkpoint, after a bank's validity
       record and after accept, each followed by newer writes and a reset that must not
       restore (review case R4)
   * - ``top_power_shadow_small``
     - one to three flips and a CRC-only change in tag-shadow words, flips in validity records
       and a shadow word failing verify past RETRY_LIMIT (review case L3)
   * - ``top_power_pairs_small``
     - way-pair gating under traffic with fills reserved before the request and a core whose
       SRAM mask names only the gated pair, then the pairs back on (review cases L1 and R5)
   * - ``top_power_reset_small``
     - reset in mid-checkpoint, early in the restore and near the clear of the validity
       records, each with a request waiting for the first cycle of ``l2_ready``
   * - ``top_power_mshr_scrub_small``
     - a power-down request with every MSHR waiting on a slow memory while patrol scrub meets
       an uncorrectable MRAM line
   * - ``top_power_measure``
     - checkpoint and restore times at 1,024 sets per bank (below)
   * - ``top_power_counters_small``
     - every counter against the event model before a power-down, at ``l2_ready`` after the
       restore and after traffic over the restored lines, so the tag passes of the restore must
       not reach counters 14 and 15
   * - ``top_place_small``, ``top_place_small_w1``
     - learned placement: PCs with read-only, write-heavy, mixed and streaming behaviour train
       the predictor, every fill of the probes lands where the model's decision puts it, and
       every touched entry reads back through PRED_DATA as the model has it (window 4 and 1)
   * - ``top_long_small_learned``, ``top_long_full_learned``
     - the long random runs with ``CTRL.place_mode`` = 1, and a sample of 128 touched entries
       read through PRED_DATA at the end
   * - ``top_prefetch``, ``top_prefetch_small``
     - stride load streams with ``CTRL.prefetch_en`` = 1, where no prefetch may be dropped
       because the block is idle between steps, then with it cleared, then set again; then one
       serial stream per core, one load at a time with one load on another page halfway, where
       every prefetch the reference prefetcher (``dv/ref/bt_ref_prefetch_pkg.sv``) asks for must
       be sent, and the read hits and demand misses must match the useful prefetches it predicts
   * - ``top_bandwidth_hits_learned``
     - ``top_bandwidth_hits`` in learned mode, with the predictor stall share printed
   * - ``top_maint_small``
     - every maintenance operation, flush all after random traffic, a MAINT_CMD write while
       busy and the ``maint_done`` interrupt
   * - ``top_errors_small``
     - correctable and uncorrectable MRAM data errors on clean and dirty lines, the error log
       and the ``ecc_corrected`` and ``ecc_uncorrectable`` interrupts
   * - ``top_scrub_small``
     - patrol scrub of correctable and uncorrectable MRAM errors with no demand access
   * - ``top_err_overflow``
     - first a burst in bank 0 with flipped bits on tag way 0, SRAM data and MRAM reads under
       streaming read hits, which must fill the bank's report queue: ERR_COUNT must equal the
       rise of counters 12 and 13 less one and ``ERR_COUNT.lost`` must be set; then streaming
       MRAM hits with one flipped bit on every MRAM read, until more than 65,536 errors have
       been logged, then ERR_COUNT.overflow and the clear
   * - ``top_stress_all_small_*``
     - every feature at once (see Stress tests below): four cores with every request kind,
       backpressure on every channel, held snoops, learned placement, prefetch, clock gating,
       patrol scrub with flipped MRAM bits, MIGRATE_THRESHOLD 0 and maintenance over APB under
       traffic, then flush all, memory of every touched line and the counter rules
   * - ``top_stress_power_small_*``
     - the same traffic with way-pair requests and power-down requests that must be denied,
       and three power-down and restore cycles, each followed by a read of every touched line
   * - ``top_stress_hotset_small_*``
     - the same traffic on two sets per bank that share one snoop-filter set, 24 lines per set
   * - ``top_stress_race_small_*``
     - one request per core for one line in the same cycle, from a prepared holder state,
       with fills of the line's set behind them and a clean-invalidate by address or by
       set/way over APB; CleanUnique must be answered with Ack and with Data during the run
   * - ``top_gate_scrub_small``
     - patrol scrub of gated idle banks at the programmed rate (see Stress tests)
   * - ``top_drain_bound_small``
     - a way-pair drain under continuous Atomics from every core on one line of the pair, which
       must end within a bound derived from the eight-refusal rule (see Power)
   * - ``top_stress_snoop_count_small``
     - counter 7 against the snoops the cores accepted and counter 4 against the AXI reads on
       four directed flows: ReadUnique with three S holders, ReadShared with an E holder, an
       Atomic with two holders and a ReadUnique served by another core's dirty copy
   * - ``top_migrate_random_full``
     - write-heavy random scripts at full size with MIGRATE_THRESHOLD 1, so lines filled into
       MRAM by reads are written back over and swap, then the migration counter rules below
   * - ``top_migrate_random_small_bp``
     - the same at 16 sets with MIGRATE_THRESHOLD 0, 50% backpressure on every core and AXI
       channel, and WQ_THRESHOLD 2, 0 and 1 in turn
   * - ``top_migrate_setway``
     - review case L5: set/way clean and clean-invalidate of every way of a set, the first
       command written right after a write hit in MRAM asked for a swap in that set
   * - ``top_migrate_snoop``
     - review case L2 at the top: ReadShared to the hot line and to its possible partners after
       a random delay behind the WriteBack that asked for the swap, then cores that read lines
       two other cores keep rewriting
   * - ``top_energy_migrate_small``
     - counter 15 against the weighted array and memory accesses over runs with migrations,
       with the reset weights and with random weights
   * - ``top_bandwidth_misses_dirty``
     - miss streams over lines left dirty in MRAM and SRAM (review case B4, see Bandwidth)
   * - ``top_probe_order_small``
     - random traffic with heavy response backpressure under the stream-order probe (see Port
       probes)
   * - ``top_probe_axi_interleave_small``
     - random traffic with the R beats of up to four reads interleaved and idle cycles inside
       bursts
   * - ``top_probe_req_noise_small``
     - random traffic with random offset bits, poison, atomic fields and data in every request
       field the opcode leaves unused
   * - ``top_probe_order_full``, ``top_probe_axi_interleave_full``, ``top_probe_req_noise_full``
     - the three tests above at 1,024 sets, with 800 operations per core
   * - ``top_probe_in_flight_small``
     - random traffic with up to 64 requests of each core in flight and backpressure on every
       channel
   * - ``top_probe_id_reuse_small``
     - random traffic in which each core takes its lowest free ID, so IDs come back at once
   * - ``top_probe_pwr_release_small``
     - accept and deny fall in the cycle after ``pwr_req`` falls; a request dropped at three
       points of the power-down and raised again one cycle later must be answered, and the
       next request must be accepted and restore; a request dropped mid-way and left low gets
       no answer and leaves no checkpoint
   * - ``top_probe_maint_pwr_small``
     - ``pwr_req`` first seen in the cycle of a MAINT_CMD start write, and in the cycle after
       it, for reserved, by-address, set/way and flush-all operations, must be denied
   * - ``top_probe_apb_small``
     - misaligned APB accesses fail and change nothing, and refused accesses between the
       EVENT_LO and EVENT_HI reads keep the latched word
   * - ``top_probe_poison_small``
     - a taken WriteBack replaces a line's poison bit with its own, in both regions, and later
       readers and the ``wuser`` bit of the line's memory write follow it on every path to
       memory (see Port probes)
   * - ``top_probe_clean_ack_small``
     - the Ack of CleanShared and CleanInvalid, and ``maint_done`` of a clean by address, come
       after the write response of the line's memory write
   * - ``top_probe_pair_pwr_small``
     - a PAIR_GATE write during a power-down waits for it, and a power-down request during a
       pair drain is denied
   * - ``top_probe_reset_mid_ops_small``
     - reset during a flush all, pair transitions, scrub and traffic, then every register and
       counter at its reset value and the block working again

Port probes
-----------

The ``top_probe_*`` tests watch the ports with three monitors. The stream-order probe records the
line of every accepted request by core and ID. A snoop presented to a core in the same cycle as
a response of the same bank, or between the beats of such a response, fails the test, because
the bank sends both as one ordered stream and the next message leaves only once the previous one
is fully accepted. Error Acks are left out, since the specification does not say which unit sends
them. The power probe fails a test when ``pwr_accept`` or ``pwr_deny`` is high in the cycle after
one in which ``pwr_req`` was low. The clean probe matches each B to the oldest AW of its ID and
fails the Ack of a CleanShared or CleanInvalid taken while an AW of its line waits for its B.

Three knobs of the models serve these tests and are off elsewhere. ``+AXI_R_INTERLEAVE`` makes
the memory model interleave the R beats of up to four reads of different IDs, with the
``+AXI_BP`` chance of an idle cycle before each beat. ``+REQ_NOISE`` fills the fields an opcode
does not use with random values: ``core_req_addr[5:0]`` except for Atomic, ``core_req_poison``
except for WriteBack, the atomic fields except for Atomic and the data except for WriteBack and
Atomic. ``+ID_REUSE`` makes each L1 model take its lowest free ID.

``top_probe_poison_small`` gives a line a poison bit by a taken WriteBack (set over a clean fill,
or cleared over a fill with an RRESP error), reads it from two other cores and then writes it to
memory by one of seven paths: CleanInvalid, CleanShared, clean-invalidate and clean by address,
flush all, a drain of the bank's way pairs and a power-down, the last two for SRAM lines only.
Two more paths let another core's CleanShared or CleanInvalid collect poisoned dirty data from
an L1 by snoop. The memory write must carry the line's bit in ``wuser``. A read after the
snooping CleanShared must be poisoned when it hits the L2 copy and clean when it reads memory,
which the test tells apart by the AXI reads of the line, and a read after the snooping
CleanInvalid must read memory. It fails (seed 408) when the eviction entry of a CleanInvalid or
CleanShared takes the request's poison bit instead of the way's.

``top_probe_pwr_release_small`` drops ``pwr_req`` before any answer and raises it again one
cycle later. The interface says both that the request is held until accept or deny and that the
power-down aborts when it falls, and an abort answers deny while the request is high. We accept
a deny there and require the next request after a release to be accepted and to restore every
line. ``top_probe_in_flight_small`` allows 64 requests per core. Its peak in ``make test`` was
37 per core at 70% response backpressure with a 150-cycle memory and 43 to 44 at 90% with a
300-cycle memory, because the request ports stop
accepting well before the ID space is used up, so the test runs at 90% and asks for a peak of
40.

Late snoop answers
------------------

With ``+SNP_LATE`` each L1 model answers a snoop after a random delay instead of in the cycle
after it takes it. A delay is 0 in 35% of snoops, 1 to 4 cycles in 25%, 5 to 24 in 20%, 25 to 64
in 15%, and 65 to ``+SNP_LATE_MAX`` (300 unless given) in 5%. The answer is worked out when the
delay ends, from the state the line has then, and answers leave in the order their delays end, so
a later snoop can be answered first. The specification returns the snoop's ID with its answer and
states no order among the answers of one core, so we take the ID as the match. The model keeps
taking responses and further snoops and keeps issuing its own requests meanwhile. Once per waiting
snoop, if the line is held and no request of the core uses it, the model drops it with the chance
``+SNP_LATE_DROP`` (30% unless given): a clean line with Evict, a dirty one with WriteBack. The
interface then asks for a miss answer for an evicted line, and a hit-dirty answer with the
buffered data for a line whose WriteBack is not yet acknowledged, which is what the model sends. A
snoop ID reused while its snoop is unanswered fails the test. Each model prints how many snoops it
answered late, the longest wait and how many lines it dropped while their snoop waited.

The plusarg is on every ``top_random_*``, ``top_backpressure_*``, ``top_long_*``,
``top_stress_*`` (except ``top_stress_snoop_count_small``, whose flows count snoops),
``top_migrate_*`` and ``top_power_*`` test (except ``top_power_measure``, which times the
checkpoint of a flushed block).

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
* Streaming hits in learned mode. ``top_bandwidth_hits_learned`` runs the streaming-hit test
  with ``CTRL.place_mode`` = 1 and applies the same 90% target. It also prints PERF[1] over the
  window as a share of the window's bank-cycles (``BANDWIDTH stream_hits place_stall``), with
  no target, and checks PERF[1] against the stall events the banks reported. In the last run
  of ``make test`` the predictor event FIFO held no bank's pipeline in the window (0.0%).
* Miss streams over dirty lines (review case B4). ``top_bandwidth_misses_dirty`` gives core c
  SRAM way c and MRAM way 4 + c only, through WAY_MASK, and 700 stream lines in distinct sets.
  Before the window, with a WQ_THRESHOLD of 31 so that no fill leaves MRAM, every set of a
  stream line gets a dirty line in both of the core's ways (read miss, store, WriteBack for
  MRAM, write miss and WriteBack for SRAM). WQ_THRESHOLD then goes back to 12 and the cores
  read their stream lines, so every fill evicts a dirty line whichever region it goes to. The
  test requires R transfers in 80% of the window's cycles, as for clean misses, and W beats at
  least nine tenths of the R beats, which shows that the victims really were dirty.
* Read-modify-write over MRAM lines (review case B5). Each core stores to its own resident MRAM
  lines, so every ReadUnique hits MRAM and every line comes back as a WriteBack. The test prints
  the share of data beats and the MRAM line writes per bank and cycle, and sets no target.

Each figure is printed on a line that starts with ``BANDWIDTH``.

Power
-----

The power tests drive ``pwr_req`` as the cluster's power controller does. After accept it cuts
the power by asserting reset with the request still high, and drops the request with it. The
reference model then keeps the latest value of every line (``power_wake`` in
``dv/ref/bt_ref_pkg.sv``), because at accept the L1s and the snoop filter are empty and every
SRAM line has been written back, so memory and the MRAM lines hold every value. A set whose
shadow record is expected to fail goes back to memory's value (``lose_set``), and a reset that
must not restore forgets every line, as after any other reset. The L1 models then check every
line read after the wake against the model.

Lines are set up per bank so that each chosen set holds a dirty MRAM line (read miss, store,
WriteBack), a clean MRAM line and a dirty SRAM line (write miss, WriteBack), which static
placement puts where the name says. Before the wake the test requires at least one line whose
latest value is not in memory, so the restore is really needed.

The tests see the checkpoint through the MRAM model's write counters of the tag-shadow
sub-arrays (instances 32 to 47, four per bank). Every accept must have written each of them,
which also confirms the instance numbering that the injections rely on. Phases of the
power-down are found the same way: a bank has written its validity record with valid set once
it has made every shadow write of the attempt. Shadow words are injected through
``dv/models/bt_mram_inject_pkg.sv``. A change that only the CRC sees is a data difference
encoded with ``bt_ecc_bch_enc``, added onto the stored word, so the word still decodes.

Way-pair gating is checked at the ports. With every pair off, no SRAM read or write hit
(counters 0 and 2) may happen, so a line left valid in a pair that is off shows as a hit.

``top_drain_bound_small`` puts one line X in SRAM way 0 of bank 1 and lets every core keep an
Atomic on X in flight, so some request always holds or waits for X, then turns pair 0 of bank 1
off. A drain step is refused at most eight times, after which new requests for X wait behind
it, so the drain must end while the traffic runs. The test allows
``2 * SETS_PER_BANK * 64 + 9 * 4 * A + 4000`` cycles from the PAIR_GATE write to the PAIR_STATUS
bit, where A is the slowest Atomic seen during the test: 64 cycles per step of the pair, nine
rounds (the eight refusals and the step) behind every core's request for X, and the write-backs
of the drain. It prints ``DRAIN`` with the time and the bound.

``bank_pwr_drain_busy`` and ``bank_bound_maint`` check the same rule in one bank, for a drain
step of pair 0 and for a clean set/way maintenance operation. Core 1 stores line X and holds its
snoop answers, so core 2's store of X keeps an MSHR on the line and the step of X's way is
refused until its refusal count reaches eight. A refused step enters P0 again as soon as its
pass leaves P4, ahead of core requests, so a new request for its set would only wait in the
input queue. After the eighth refusal the memory model therefore refuses writes until every
eviction entry is busy, which keeps the step out of P0, and core 0 then sends a load of X. The
tests require that the load waits in the replay buffer behind the step, that it reached the bank
before the step was accepted and was answered after it, and that the step is accepted within
four request times once the answer is let go. ``bank_pwr_drain_busy`` also bounds every other
step of the drain by (8 + NUM_CORES) request times and the 200-cycle hold.

Each test was run against three faults planted in copies of the tree, and both tests failed on
each of them:

* a new request that hits the step's way is not held behind it (``behind_step`` forced low in
  ``bt_bank_request.sv``), so the load is answered before the step;
* the requests behind the step are let go while the step is still refused (``done`` without
  ``ended`` in ``bt_bank_drain.sv``, row M43 of ``dv/mutants.tsv``);
* the refusal count never rises (row M44), so the step never reaches its bound.

``top_power_measure`` prints ``POWER checkpoint_cycles N``, from the last AXI write response
before accept to ``pwr_accept``, and ``POWER restore_cycles N``, from the first cycle after
reset to ``l2_ready``, and fails above the targets of 32,000 and 8,000 cycles.

Counters and energy
-------------------

The event model reads the ``events`` output of every bank through hierarchical references
(``u_dut.g_bank[b].u_bank.events``) and sums them the way the counter table defines for counters 0
to 14, starting at ``l2_ready``. It follows the tests' own counter and weight writes on the APB
bus. Counters are compared with it only at a quiet point, after the cores are idle and no bank has
reported an event for 400 cycles, so the compare does not depend on the counters' internal
pipeline.

Counter 15 is not taken from the bank events. The SRAM and MRAM array models count every read and
write they perform (``reads_done`` and ``writes_done`` in ``dv/models/bt_sram_inject_pkg.sv`` and
``dv/models/bt_mram_inject_pkg.sv``), and the AXI memory model counts every AR and AW it accepts.
``dv/top/tb_array_energy.svh`` turns these into the eight access kinds of the energy weights: line
reads and writes of the four SRAM data ways of every bank, line reads and finished line writes of
the four MRAM data sub-arrays of every bank (the tag-shadow sub-arrays do not count), tag reads
and tag writes, and memory line reads and writes. A bank reads all its tag ways in one pass, so a
tag read is a cycle in which any tag way of the bank was read, and a tag write likewise. Each
access is weighted with the weight in force and added to the model of counter 15 from ``l2_ready``
on, so accesses of the initialization walk and of a restore do not count. A new weight applies
from the cycle after its write. A counter write takes the written word at the edge that ends its
access phase and keeps every event that the banks reported from two cycles before that edge on
(six for counter 15), which is when those events reach the counter. For counter 15 the split is
by report (see the counter table in ``doc/interface.rst``), so at such a write the model adds the
energy the banks reported in those cycles, weighted from their ``events`` outputs, and the
difference between the energy it has counted at the arrays and the AXI memory so far and the
energy reported so far. From the next quiet point on, the array and memory counts alone decide
the value again. A 64-bit read is EVENT_LO
followed by EVENT_HI of the same counter. Under traffic, each such pair must be at least the
previous pair (or the written value) and at most two tag accesses per bank and cycle above it, so
a high word read one low after the low word wrapped shows as a step back of 2^32.

The write-hit, miss, read-hit and bypass checks of ``top_counters`` and ``top_masks`` do not
use the event model. Their expected counts follow from the flows in the specification.

Because the model of counter 15 starts at ``l2_ready`` and ``compare_counters`` compares absolute
values, ``top_energy_small`` and ``top_counters`` also check that the writes of the
initialization walk add nothing to counter 15. The banks make those writes outside the pipeline
and report no access for them.

``bank_bypass_writeback`` checks the bypass rule for WriteBacks in one bank. Core 0 stores 20
lines with no usable way, so it holds them in M with no L2 copy. Every decision entry of the bank
is then written dead, placement is switched to learned mode, and the lines are written back. The
test models the bank's 4-bit bypass counter from the rule in the specification (every decision
counts, and the one made at 15 allocates) and requires the counter, event 11 and the WriteBacks
that reached memory to match it: 19 bypasses, one allocation and a count of 4. On the RTL
before the WriteBack bypass counted as a decision, the test failed with a count of 0, no event
11 and all 20 WriteBacks in memory.

Migration at the top
--------------------

A swap or a demotion is not visible at the ports, so the migration tests make one likely and
then check what the specification guarantees. Static placement fills MRAM on a read, so a
script of load, store and WriteBack over a line that was filled by a read is a write hit in
MRAM, and with MIGRATE_THRESHOLD 0 or 1 it asks for a swap. Half the picks of the random scripts
go to six lines of each set, so these lines are written over and over wherever the last swap
put them, and 20 lines per set keep the SRAM ways full, which brings demotions. Every data
response is checked against the reference model as in every top-level test, and the run ends
with the usual read-back and CleanInvalid of every touched line.

At a quiet point after each run, with static placement, the reset way masks and no injected
fault, the counters must obey these rules. The counts of WriteBacks and of Data and AtomicData
responses are taken at the core ports.

* Counter 10 has moved, so migration really ran.
* Counter 10 is at most counters 3, 4 and 5 together, because a swap starts from a write hit in
  MRAM and a demotion from an allocating pass.
* Counter 9 is above zero and at most counters 3, 4, 5, 7 and 10 together, because an MRAM line
  write comes from a fill, a write hit, snoop data, an allocating WriteBack or a migration, and a
  migration writes at most one line.
* Counter 11 has not moved.
* Counter 5 equals the WriteBacks taken at the core ports.
* Counters 2 and 3 together are at most the WriteBacks and AtomicData responses, and counters 0,
  1 and 4 together at most the Data and AtomicData responses.
* Every counter equals the event model.

``top_migrate_random_small_bp`` sets WQ_THRESHOLD to 0 for a quarter of its scripts. No
migration may start then, and every fill goes to SRAM, so over that phase counter 10 must stand
still and counter 9 may not exceed counters 3 and 7 together. The block is quiet at each change
of the threshold, so no migration is in flight across it.

``top_migrate_setway`` fills one set per round with four dirty SRAM lines and eight MRAM lines
(every other one dirty) at MIGRATE_THRESHOLD 3, so no line swaps. It then sets the threshold to
0, lets one core read, store and write back one of the MRAM lines, and writes the first set/way
command in a random way of the set within six cycles of the WriteBack's Ack, followed by the
other 15 ways. Afterwards memory must hold the latest value of all twelve lines. A read of each
line must then hit after a clean and miss after a clean-invalidate, which would show a commit
that brought a flushed line back. INT_STATUS is read ahead of MAINT_CMD while start reads one,
so a done bit seen then was set early, and maint_done must be set once start reads zero. It is
cleared after every command, and with only maint_done enabled ``irq`` must rise exactly once per
command. The test counts the rounds in which the bank reported a migration while the first
command ran, and fails if there was none.

``top_migrate_snoop`` sets up the same kind of set with clean lines. A core writes back the hot
line, and after a random delay of up to 40 cycles other cores read it, read it twice, read it
and one SRAM line, or read every SRAM line of the set (one of them is the partner). A lone reader
whose ReadShared is accepted after the WriteBack's Ack must be granted E, as the line has no
other holder. The test counts reads of the hot line that were accepted between the WriteBack and
the bank's migration event, and fails if there was none. In the random part cores 0 and 1 run
the write-heavy scripts while cores 2 and 3 only read the same lines, with random gaps.

``top_energy_migrate_small`` first runs directed cases of the write-hit rule, each at a quiet
point. An Atomic over an SRAM or an MRAM line, with no holder, another core in M, the requester
in M or two cores in S, must move counters 2 and 3 together by exactly one. A ReadShared,
ReadUnique, CleanShared or CleanInvalid that takes dirty data from a core in M must move them by
zero, because snoop data written into the L2 copy is not a write hit.

It then checks counter 15 from the counters rather than from the bank events. Over a phase with migrations that starts and ends quiet, counter 15 must move by the
weights times the moves of counters 0, 1, 2, 4, 6 and 9, plus the tag weight times counter 14.
Counter 14 holds tag reads and writes together, so the test keeps both tag weights equal. We read
"its tag, SRAM and MRAM accesses count in the energy estimate like any others" in the
specification's Migration section together with the weight table of counter 15: a migration adds
its tag accesses and its finished MRAM line writes (counters 14 and 9), and its SRAM read and
write and its MRAM read are not weighted, as an eviction's SRAM read is not.

With the engine in the banks, ``top_migrate_random_small_bp``, ``top_migrate_setway``,
``top_migrate_snoop`` and ``top_energy_migrate_small`` pass (414, 24, 323 and 872 migrations).
In every one of the 24 set/way rounds a migration of the bank ended while the first command
ran, and in ``top_migrate_snoop`` 8 reads of a hot line were accepted between its WriteBack and
the migration. ``top_migrate_random_full`` has not yet run on that design.

Placement, prefetch and maintenance at the top
----------------------------------------------

The top-level testbench feeds the predictor's reference model (``dv/ref/bt_ref_place_pkg.sv``)
from a monitor on the bank-to-predictor interfaces inside ``bt_l2``, through hierarchical
references to ``u_dut.place_if[b].event_valid``, ``event_ready`` and ``event_data``, as the
energy testbench does. The model's configuration follows the APB writes to WINDOW, INC and the
energy weights. The monitor runs in every top-level test, and the learned-mode tests compare
PRED_DATA0 to PRED_DATA2 with the model once training has stopped.

The region of a line is not visible at the ports, so ``top_place_small`` observes it through
the event counters. With the block quiet, every bank's decision copy equals the model's
decision, and a probe fills a fresh line with one request of a chosen signature. A second
request from another core then shows the region:

* a ReadShared fill is read by another core, and counter 0 or 1 tells SRAM or MRAM;
* an Atomic fill is followed by an Atomic of another core, and counter 2 or 3 tells the region;
* a ReadUnique fill is written back by its L1, and counter 2 or 3 tells the region;
* counter 11 tells a bypassed fill.

Each probe is checked against the model's decision for the signature before the fill. A dead
signature may allocate once in 16 bypass decisions of a bank, so such a probe may also show the
static rule's region. Fills under random traffic are not checked one by one, because the
decision copy may lag the entry by a few cycles and the region of a fill only shows at its next
hit.

``top_prefetch`` holds a model of the stride prefetchers. It trains on the ReadShared requests
accepted at the core ports while its own copy of ``prefetch_en`` is set and counts every
prefetch asked for. PERF[2] plus PERF[3] must move by exactly that count. The loads step once
per stream with the block idle in between, so a prefetch that was sent has filled before its
line is demanded. A demand load of a line that was read from memory before any core asked for
it must hit, and every other first load must be a demand miss. With ``prefetch_en`` clear the
PERF counters must stand still and no line may be read before its demand, and after it is set
again the model's streams start over, which the counts check. In the last run of
``top_prefetch`` the 16 streams asked for 80 prefetches, of which 59 were sent and 21 dropped, and
48 demand loads hit a prefetched line.

``top_maint_small`` reaches a line's way by applying a set/way operation to every way of its
set, because the way a line occupies is not visible at the ports. The specification gives no
rule for a MAINT_CMD write while an operation runs. We read it as ignored: the running
operation finishes and the written one never starts. The test writes a clean-invalidate by
address while a clean by address of the same line waits for its write response, and then
requires the line to hit.

``top_errors_small`` and ``top_scrub_small`` flip bits in the MRAM rows of a line's set with
the controls of ``dv/models/bt_mram_inject_pkg.sv``: two bits for a correctable error and three
for an uncorrectable one. ERR_COUNT is checked against counters 12 and 13 since the last clear
of the log, minus the logged first error, because a demand read that finds an error may start a
scrub that reads the line again.

A test flips at most three bits of an MRAM row that a checked read will return. The line code
detects every three-bit error, but four flipped bits can decode as a two-bit correction into
another line. The controller then returns that line as corrected, and ``a_mram_read_current`` and
``a_read_data`` fail although the bank did nothing wrong.

The memory read that refetches a clean line with an uncorrectable error is not a demand miss.
``top_errors_small`` checks the refetch on the AXI read channel and requires counter 4 to stand
still.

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

Stress tests
------------

The stress tests run at 16 sets per bank with every feature on: ``CTRL`` = 0xF (learned
placement, prefetch, patrol scrub, clock gating with a GATE_IDLE of 4), a SCRUB_INTERVAL of 24
or 8, MIGRATE_THRESHOLD 0, a random WQ_THRESHOLD from 2 to 12 and every interrupt enabled. The
traffic is the pool of ``top_random_*`` with every opcode, reserved opcodes and refused
atomics included, plus two stride streams per core that train the prefetcher. Pool PCs map to
prefetcher streams 2 and 3 and stream PCs to 0 and 1, so pool loads do not break the strides.
A core holds its snoop channel for 1 to 40 cycles at random, on top of the BFM's backpressure,
and answers its snoops late (``+SNP_LATE``). With ``+PAIRS`` the APB process of
``top_stress_all`` also writes random PAIR_GATE values, and every pair is turned on again
before the end checks.

The long runs are in ``dv/regress.txt`` and run with ``make regress``, not in ``make test``,
because each takes far more than the two minutes a CI test may take. They run ``stress_all``
with 12,500 operations per core (50,000 in all) over the pool of 160 lines and the stride
streams, with ``+PAIRS``, ``+SNP_LATE``, 30 to 50% backpressure on every core and AXI channel
and memory latencies of 30 to 60 cycles: four seeds at 16 sets per bank
(``top_regress_small_s401`` to ``s404``) and four at 1,024 (``top_regress_full_s411`` to
``s414``, with a SCRUB_INTERVAL of 4 so that the final scrub probe walks 1,024 sets in time).

One APB process runs beside the traffic. It starts maintenance operations of every kind and
flush all, and it writes MAINT_CMD only after start has read zero. After each operation it
requires ``INT_STATUS.maint_done`` and clears it. It also reads counters, which must never go
back (counters 14 and 15 start just below a low-word wrap), reads STATUS and INT_STATUS, which
must show no uncorrectable, fatal, write, restore or overflow error, writes random WAY_MASK
values (one in eight empty in both regions, so fills are bypassed), and in
``top_stress_power_small_*`` writes random PAIR_GATE values. The masks go back to their reset
value when the traffic ends.

A flush all walks every set and way of every bank, so at 1,024 sets it keeps MAINT_CMD busy for
about 82,000 cycles on an idle block and for most of a long run's traffic when it is started
under traffic. The APB process therefore takes a flush all (3% of its maintenance picks) only
after the traffic has run 16 cycles per set and way of a bank since it started or since the last
flush all ended (4,096 cycles at 16 sets, 262,144 at 1,024), and picks another operation
otherwise. A run that has started no flush all by nine tenths of its operations starts one
then. At 1,024 sets this is the only flush all under traffic, and it overlaps the end of the
traffic, so the other operations keep their rate.

The specification gives no time for a flush all. The testbench allows one 60,000 cycles plus 16
cycles per set and way of a bank (64,096 cycles at 16 sets, 322,144 at 1,024) and prints how
long each took. After the stress traffic a flush all took about five cycles per set and way
(1,290 to 1,380 cycles at 16 sets, about 82,000 at 1,024), so the allowance is about three times
that. Every other maintenance operation has 60,000 cycles. The wait for the last operation
after the traffic allows the larger of 100,000 cycles and the flush-all time-out, because a
flush all can still be running then.

Back-invalidations come from snoop-filter sets that run out of ways. At 16 sets the pool and the
streams fill all 16 sets of a bank, which share four filter sets of eight ways, so the up to 128
lines the L1 models hold keep the filter close to full. At a larger set count the traffic keeps
to a window of 16 sets per bank that share four filter sets as well: sets 0 to 3 and the same
four sets one, two and three filter-set counts further on (0 to 3, 256 to 259, 512 to 515 and
768 to 771 at 1,024 sets). The pool takes window sets 0, 3, 6 and 9 (sets 0, 3, 258 and 513 at
1,024), and a stride stream walks 16 lines at a time, which fill the window's first four sets in
every bank, before it jumps to the next four. At 16 sets the window is sets 0 to 15 and the
streams are contiguous. At 1,024 sets the jump leaves the 4 KB page, so each stream retrains the
prefetcher every 16 lines. Three of four set/way operations go to window sets and the rest to
any set, and above 16 sets so do three of four sets that get flipped MRAM bits.

Each run prints how many maintenance operations it started under traffic (flush all included,
reserved operations not) and how many back-invalidations counter 8 counted over the traffic and
the wait for its last operation. It fails if either is below its minimum or if no flush all was
started:

.. list-table::
   :header-rows: 1

   * - Count during the traffic
     - Minimum per 1,000 operations
   * - maintenance operations
     - 5
   * - back-invalidations
     - 50

The 16-set long runs make 16 to 19 maintenance operations and 152 to 174 back-invalidations per
1,000 operations. The minimums are about a third of that, low enough for the short CI runs (14
to 31 and 149 to 398 per 1,000 in ``top_stress_all_small_*``, ``top_stress_power_small_*`` and
``top_stress_hotset_small_*``). A 1,024-set run fails them when a flush all holds MAINT_CMD for
most of the traffic (0.2 to 0.7 maintenance operations and about one back-invalidation per
1,000 in seeds 411 to 414 with flush all at a flat 3% of the picks), and when the traffic is
spread over all sets (8 to 9.4 back-invalidations per 1,000 with the spacing rule alone).

With these rules the eight long runs passed in ``make regress`` on the tree that lands:

.. list-table::
   :header-rows: 1

   * - Runs
     - Maintenance operations
     - Flush all under traffic
     - Back-invalidations
     - Seconds per run
   * - ``top_regress_small_s401`` to ``s404`` (16 sets)
     - 857 to 1,064
     - 13 to 14
     - 7,823 to 8,729
     - 37 to 43
   * - ``top_regress_full_s411`` to ``s414`` (1,024 sets)
     - 889 to 1,052
     - 1
     - 8,030 to 9,047
     - 231 to 243

In the runs of these rules before they were merged with the P5 data stage, the prefetcher sent
4,890 to 6,270 prefetches per run at 1,024 sets, against about 9,000 with
contiguous streams, because each stream leaves its page every 16 lines. Counter 12 ended at 536
to 760 corrected errors there (206 to 256 at 16 sets), against 23 to 48 when the flips went to
any set.

Invalidate by set/way discards dirty data, so it only goes to sets that hold no pool line.
Only stream lines live there, and they are never written. Correctable MRAM errors are single
flipped bits in every MRAM row of a random set, and no row gets more than two flips in a test,
so every error stays correctable whether the row was rewritten or not. At the end a fresh line
is read into MRAM with static placement and clock gating off, its set gets one flip per row, and
counter 12 must rise within four scrub walks.

At a quiet point the counters are compared with what the ports saw since the last reset. These
are our reading of the counter table:

* counters 0 to 4 together count at most the ReadShared, ReadUnique, CleanUnique and WriteBack
  requests and legal atomics;
* counter 4 is at most the number of AXI reads, and the AXI reads are at most counter 4 plus
  PERF[2] plus counter 13 (demand misses, prefetches sent and refetches);
* counter 5 equals the WriteBacks accepted, counter 6 the AXI writes and counter 7 the snoops
  the cores accepted, one count per snoop and core, back-invalidations and maintenance by
  address included, and counter 8 is at most counter 7;
* counter 13 is zero, and PERF[2] plus PERF[3] equals the prefetches the prefetcher model asked
  for.

The event model comparison of ``top_counters`` and the PRED_DATA check of the learned tests
run as well. Counter 4 counts memory reads issued for demand misses, so ReadShared requests
merged onto one memory read count once and a miss served by a dirty snoop response without a
memory read does not count.

In the first runs of the stress tests, on the tree before the migration engine came in, no data,
grant, memory or port-protocol check failed. A run made 80 to 142 maintenance operations and up
to 6 flush-all operations under traffic, flipped 108 to 264 MRAM bits, and the race runs
answered CleanUnique 20 and 23 times with Data. Two counter rules failed there and were fixed in
the bank: counter 7 counted at most one snoop per bank and cycle, and counter 4 counted a miss
served by a dirty snoop response without a memory read. ``top_stress_snoop_count_small`` checks
both on single flows. In the ``.ci/run`` run with migration in the banks every stress test
passed except ``top_stress_power_small_s311`` and ``s312``, whose new lines were swapped into
SRAM by MIGRATE_THRESHOLD 0 before the power-down. They now write those lines with a threshold of
3 and pass.

In ``top_gate_scrub_small`` banks 1 to 3 hold a clean MRAM line in every set, and in set 5 that
line has two flipped bits in every MRAM row. Their clocks stop (GATE_IDLE 4) before ``scrub_en``
is set with a SCRUB_INTERVAL of 200, and no request goes to them for 20,000 cycles. The interval
counts on the ungated clock and its expiry wakes a gated bank, so each of them must keep reading
its lines. With one line per set a slot after that line finds no valid way and reads no data,
so each bank must make between ``20000 / (2 * (200 + 16)) - 2`` and ``20000 / 200 + 2`` MRAM
reads (44 to 102), counted at the MRAM model, and its clock must be stopped in at least half of
the window. Counter 12 must rise by at least three and ERR_INFO must hold a report. After
``scrub_en`` is cleared the gated banks must stay stopped (fewer than 20 clock edges in 1,000
cycles). The bank clocks are counted through the banks' clock ports, as in
``top_random_small_gated``. The test prints ``GATE_SCRUB`` lines with the counts.

Planned tests
-------------

These cases are specified but have no test yet, because their unit is not built or the test is
not written.

* Back-invalidation aimed at a line while it is in a swap (L2). ``top_migrate_snoop`` sends
  reads and the snoops they cause at both lines of a swap, but the line that a back-invalidation
  picks is not under the test's control.
* An uncorrectable clean MRAM hit while all MSHRs wait on snoops to the same core (L4).
* A scrub correction racing a WriteBack of the same line at the top (R2). The bank test
  ``bank_scrub`` has a demand store waiting for the scrub of its line.
* Streaming hits with prefetch on (B1 is measured with learned placement in
  ``top_bandwidth_hits_learned``, not with prefetch).

Placement
---------

The predictor has a reference model of its own, ``dv/ref/bt_ref_place_pkg.sv``. It holds the
1,024 entries and applies the rules of the specification's Placement section to each event in the
order the predictor accepts it: the per-reuse energy terms, saturation of the sums, the window end,
the class and the ratio test with its shifts, the log-weight update and normalization, the trained
bit and the dead counter. It also gives the decision bits and the PRED_DATA words of an entry.
Before every unit test the testbench runs the model on a few cases worked out by hand (a
read-only and a write-only window, a medium read, saturated sums, a clipped weight and the dead
counter), so that a slip in the model cannot pass as agreement with the design.

Unit testbench
~~~~~~~~~~~~~~

``dv/place/tb_place.sv`` drives the four ``bt_place_if`` bank ports of one ``bt_place``. Each bank
offers its events with random gaps or back to back, holds an offered event until it is accepted,
and puts random data on the bus while it offers nothing. The testbench checks the following:

* No slice accepts two events in one cycle, and a slice never accepts an event from a bank while
  a lower-numbered bank offers one to the same slice.
* Every offered event is accepted exactly once, and the model applies exactly the accepted events.
* Every decision update names a decision value that the model's entry has had, and the four banks
  receive the same sequence of updates.
* After traffic, each bank's copy of every entry (built from the updates, all zero after reset)
  equals the model's decision.
* After traffic, every one of the 1,024 entries is selected through ``cfg.debug_index`` and
  ``pred_data`` is compared field by field with the model 16 cycles later.

The specification bounds the PRED_DATA lag from the change of an entry, but not the time from the
acceptance of an event to that change. We read the entries once the predictor has accepted nothing
and sent no update for 64 cycles. Configuration changes only between phases, while the predictor
is idle.

.. list-table::
   :header-rows: 1

   * - test
     - focus
   * - ``place_random_s1`` to ``s3``
     - random events over all entries, then random energies and increments on 64 hot entries
       back to back, then mixed traffic with runs to one entry, three seeds
   * - ``place_windows``
     - ``WINDOW`` of 0, 1, 2, 3, 7 and 255 in growing order on 16 entries
   * - ``place_saturation``
     - increments of up to 255 with a window of 1, so the weights clip, then energy weights of
       0xFFFF, so the sums saturate within a window
   * - ``place_ties``
     - energies on both sides of the read-only and write-only ratio boundary and on it, equal
       sums, and equal increments that bring the weights back to a tie
   * - ``place_dead``
     - runs of evictions with and without reuse that saturate the dead counter both ways
   * - ``place_same_entry``
     - the four banks send to one entry, or to a few entries of one slice, in the same cycles
   * - ``place_fair``
     - banks offering to one slice in the same cycles are taken round robin, each bank's own
       events in order, and no bank waits behind more than three events of other banks
   * - ``place_window_lower``
     - ``WINDOW`` lowered below the access count of entries in the middle of a window
   * - ``place_reset``
     - a reset in the middle of traffic, after which every entry and decision must read zero

A run with ``+TRACE_INDEX=n`` prints every event of entry ``n`` as it is accepted, with the
model's PRED_DATA words after it, which is the event sequence of a failing entry.

``place_window_lower`` reads the rules literally. The access count is an 8-bit counter, so an
entry that is past a lowered window counts on, wraps at 256 and ends its window when the count next
equals ``WINDOW``.

Energy testbench
~~~~~~~~~~~~~~~~

``dv/energy/tb_energy.sv`` plays one trace through the four L1 models of the top-level testbench
into ``bt_l2``, first in static mode and then again from reset in learned mode
(``CTRL.place_mode`` = 1), with the same seed. The four traces run in ``make regress``. Every
other register keeps its reset value. Each run is measured between two quiet points: after
initialization, once no array or memory access has happened for 100 cycles, and after the trace,
once the cores are idle, 2,000 cycles have passed and no access has happened for 400 cycles. At
both points the testbench reads the event counters through APB and the access counts of the array
models and the AXI memory (``dv/top/tb_array_energy.svh``, see Counters and energy).

The energy of a run is the weighted sum of those accesses with the reset weights of E_SRAM_RD to
E_MEM_WR, not counter 15. The miss rate is counter 4 over the sum of counters 0 to 4. The test
fails unless learned mode spends at least 15% less energy than static mode with a miss rate at
most one percentage point higher. It also requires, for each run, that counter 15 rose by exactly
the weighted accesses, counter 14 by the tag read and write cycles, counter 9 by the finished MRAM
line writes and counter 6 by the AXI writes. Each run prints its access counts, and the test
prints an ``ENERGY`` line with both energies and the saving, and the saving by counter 15 for
information.

The reference model is fed from a monitor on the bank-to-predictor interfaces inside ``bt_l2``,
through hierarchical references to ``u_dut.place_if[b].event_valid``, ``event_ready`` and
``event_data``, in bank order within a cycle. After each run up to 96 entries that received
events and four untouched ones are read through PRED_INDEX and PRED_DATA and compared with the
model.

The traces are written by ``scripts/gen_traces.py`` (Python standard library, fixed seeds) into
``dv/tests/cases/traces/``, one line per access: core, L or S, byte address and 12-bit PC. A trace
has 8,000 accesses per core, which keeps each test at about a minute of simulation for both runs.
Each core has 32 load and store sites of four kinds:

* read-mostly sites over a region with a hot fifth, some with a rare store, some reading a table
  that every core shares;
* update sites that load a record and then store into the same line, which the L1 model turns
  into ReadShared (and CleanUnique when the grant was S) and later a dirty WriteBack;
* streaming sites that read each line once;
* output sites that store into a ring buffer without reading it.

.. list-table::
   :header-rows: 1

   * - trace
     - read-mostly
     - update
     - streaming
     - output
   * - ``read_heavy``
     - 70%
     - 12%
     - 10%
     - 8%
   * - ``write_heavy``
     - 20%
     - 40%
     - 5%
     - 35%
   * - ``mixed``
     - 40%
     - 25%
     - 15%
     - 20%
   * - ``streaming``
     - 25%
     - 10%
     - 60%
     - 5%

A run of the full 4 MB L2 would need far more traffic than a CI test can afford, so the energy
testbench is built with ``SETS_PER_BANK`` = 64, which gives 256 KB (4,096 lines). Everything that
sets the energy ratio is kept in proportion. Every set still has 4 SRAM and 12 MRAM ways, the
reused regions of the four cores cover about 5,600 lines against 4,096 (about 90,000 against
65,536 at full size), and the L1 model's 32 lines keep the L1 at 1/128 of the L2, as a 32 KB L1
is of 4 MB. Learned and static runs are compared on the same reduced cache, so the saving is a
ratio of two runs of one configuration.

The L1 model absorbs most short reuse, so the L2 sees a high miss rate even on the read-heavy
trace. These are the figures of ``make test`` for the four traces. In every run the PRED_DATA
words of the sampled entries matched the reference model.

.. list-table::
   :header-rows: 1

   * - trace
     - static energy (pJ)
     - static miss rate
     - learned energy (pJ)
     - learned miss rate
     - saving
   * - ``read_heavy``
     - 39,003,710
     - 49.11%
     - 29,354,760
     - 43.69%
     - 24.7%
   * - ``write_heavy``
     - 48,039,280
     - 31.02%
     - 39,886,860
     - 29.05%
     - 17.0%
   * - ``mixed``
     - 48,472,830
     - 44.05%
     - 36,462,010
     - 40.30%
     - 24.8%
   * - ``streaming``
     - 78,937,380
     - 86.51%
     - 60,745,560
     - 84.91%
     - 23.0%

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/proofs.tsv``, two at a time,
each under the time limit given in its row. Yosys reads the units through ``read_slang``, and
each proof wraps one unit in a harness under ``dv/formal`` that drives its inputs freely within
a stated contract, numbers or watches the traffic, and checks each property as a single
expression in every cycle. A proof passes only when SymbiYosys reports PASS. A counterexample,
an undecided induction, an error or a time-out fails the target. Every proof is unbounded:
``abc pdr`` needs no depth, and the k-induction proofs (``smtbmc``) pass their induction step
at the depth given. The units keep their shipped sizes, which are already small (four cores,
four banks, eight MSHRs, eviction and replay entries, four egress entries per core), except
``bt_bank_decide``, which is proved with 16 sets, ``bt_mramc_subarray``, which is proved
with four rows, and ``bt_mramc``, which is proved with 8 sets.

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - property
     - method
     - limit
   * - ``rr_arbiter``
     - ``bt_rr_arbiter`` (four requesters)
     - a held request is granted after at most N - 1 = 3 grants to others, grants are one-hot
       and requested
     - pdr
     - 120 s
   * - ``bank_replay``
     - ``bt_bank_replay``
     - entries are counted in and out, the age order is strict and total, an awake entry is
       always offered and only older entries pass it, and no entry becomes older than a
       waiting one. The request of the pick comes from the RAM row read in the cycle before,
       or from the bypass register when its row was written in that cycle, no row is read
       and written in one cycle, and the RAM is read exactly when the pick among the staying
       entries finds one
     - k-induction, k = 2
     - 300 s
   * - ``bank_egress_order``
     - ``bt_bank_egress``
     - each core's messages leave once each, in allocation order, and only after their MRAM or
       late data is in
     - k-induction, k = 3
     - 600 s
   * - ``ingress_egress_order``
     - ``bt_ingress_egress``
     - each bank's responses and snoops start in the bank's order, none twice or skipped, and
       a snoop starts only after every earlier message of its bank has been fully accepted
     - k-induction, k = 3
     - 600 s
   * - ``mshr_entries``
     - ``bt_mshr``
     - an MSHR is valid exactly from its allocation to its free, ``mshr_freed`` names live
       entries only, and each entry's memory read is issued once
     - pdr
     - 300 s
   * - ``mshr_evictions``
     - ``bt_mshr``
     - eviction entries match allocations less writes, awaiting-write entries match writes
       less responses, and a watched eviction is written once, with its own line, and answered
       once
     - k-induction, k = 3
     - 600 s
   * - ``mshr_read_hazard``
     - ``bt_mshr``, both halves running
     - the read hazard is set exactly when a valid eviction entry or a write awaiting its
       response holds the line of the MSHR read candidate, and a memory read starts only for
       that candidate and only when no such entry held its line
     - k-induction, k = 4
     - 180 s
   * - ``bank_filter_exclusive``
     - ``bt_bank_decide``
     - a snoop-filter row written by any pass lists each line once and gives an exclusive
       entry one holder at most, a grant of E names the only holder of an exclusive entry, and
       a grant of S finds no other core holding the line exclusively
     - k-induction, k = 1 (no state)
     - 600 s
   * - ``mramc_write``
     - ``bt_mramc_subarray`` (four rows)
     - an entry starts only when the engine is free and finishes once, a write follows only a
       failed one, and a freed entry ends on a verified write or was skipped unwritten
     - pdr
     - 600 s
   * - ``mramc_write_bound``
     - ``bt_mramc_subarray`` (four rows)
     - with no restart or verify failure, an entry offered to the idle engine at any time
       finishes within 158 cycles of the first cycle of the offer under a read stream, and the
       finishing entry is the one that started
     - k-induction, k = 2
     - 600 s
   * - ``mramc_queue``
     - ``bt_mramc`` (8 sets, way 0 of each)
     - a forwarded read returns bit 0 of its row as it was when the read was accepted, a merge
       into an active entry or into one that starts in that cycle marks it for a restart, a
       merge keeps its entry unless the retirement hands the line over in that cycle, a merge
       into a finishing entry leaves it valid and queued, a restarted entry ends with a requeue
       and is not popped, and an engine starts only when free and only the valid, queued head
       of its own sub-array's order
     - k-induction with Bitwuzla, k = 1
     - 300 s
   * - ``mramc_queue_order``
     - ``bt_mramc`` (8 sets, way 0 of each)
     - the properties of ``mramc_queue``, and an engine starts the oldest queued entry of its
       sub-array, so a requeued entry stays ahead of later allocations
     - k-induction with Bitwuzla, k = 1
     - 600 s
   * - ``mramc_port_wait``
     - ``bt_mramc`` (8 sets, any row)
     - an idle engine with a queued head starts, and a retirement request is raised, after at
       most 4 cycles of waiting for the queue copy of the lines
     - k-induction, k = 1
     - 120 s

The contracts are the assumptions each harness places on the unit's neighbours, and each is
written beside its ``assume`` in the harness. The ones that carry weight are these:

* ``bt_bank_decide`` gets a filter row that already keeps the rules, and an MSHR pass comes
  after every snoop of its entry has been answered. A ReadUnique or CleanUnique MSHR serves its
  requester alone, and an MSHR that will answer a core finds its line in the filter. The passes
  before and after are not part of this proof, so the simulation assertions in
  ``bt_bank_checker`` check the same rules on every pass of the bank and top-level tests.
* The egress harnesses number the messages in their ID and line fields, which the units only
  copy, and hold the line data at zero.
* ``bank_replay`` assumes that P0 takes a replay only when one is offered and that P4 answers
  a replayed pass once. The harness replaces the register-file wrapper with a flip-flop array
  of the same port timing, and the request data is held at zero. The proof covers which row
  feeds the pick, not the data, because it did not finish in 300 s with the 583-bit requests
  in it. The data is compared in simulation by ``a_pick_request``.
* The MRAM proofs replace the macro with a timing model (one read every two cycles, a
  13-cycle read, a 40-cycle write) whose read data and verify result are free. The read side
  issues only to a free macro and counts at most 16 reads ahead of an aged command. Once the
  engine's command is aged, exactly the reads counted ahead of it issue, one as soon as the
  macro is free. That is a read stream aimed at this sub-array alone. Reads of the other
  sub-arrays share the read issue of ``bt_mramc_read`` and can delay these reads, which is not
  part of the proof. The queue-line port is granted to an idle engine with a queued head within
  4 cycles. ``bt_mramc`` gives that grant in round-robin order, ``a_start_wait`` checks the 4
  cycles in simulation, and ``mramc_port_wait`` proves them on ``bt_mramc`` for any request
  pattern.
* ``mshr_entries`` and ``mshr_evictions`` each hold the other half of ``bt_mshr`` idle, so
  ``mshr_entries`` sees no eviction traffic and ``mshr_evictions`` no MSHR command.
  ``mshr_read_hazard`` runs both halves under the contracts of both, with free lines, so it
  covers the choice of an MSHR read against a pending eviction or awaiting write of the same
  line. An eviction of that line allocated after the choice, while the read waits for
  ``rd_ready``, is not excluded by ``bt_mshr`` and is not part of any proof. The bank excludes
  it upstream, because every request for a line held by an MSHR waits in replay and victim
  choice skips held lines. ``bank_read_evict`` holds such a read for 300 cycles while a store,
  a CleanShared, a CleanInvalid and a clean-invalidate by address of its line arrive, with a
  dirty victim of the same set evicted meanwhile, and requires that no eviction of the line is
  allocated before the read is taken. It then reaches the nearest legal sequence, an atomic
  whose requester has no usable way, whose result is written back as an eviction of the line
  after the MSHR read, and checks that write against the reference value.

The grant bound of the replay buffer is counted in entries rather than cycles, because an older
entry can be replayed, wait again and wake again while a younger one waits.

``mramc_write_bound`` watches every attempt from the first cycle its head is offered to the idle
engine, so it holds for an entry offered at any time. The age of an attempt starts at the
cycles it waited for the queue-line port, at most 4. It is proved by induction over a budget.
From the engine state, the command's age, the reads still counted ahead of it and the macro
counters, the harness computes an upper bound on the cycles left to the finish, and it asserts
that the age plus that bound never exceeds 158. The bound falls by at least one in every cycle.
At a start it is 153 cycles:

* 49 for the compare command to issue (16 of aging, then 16 reads ahead at two cycles each and
  one cycle of read gap);
* 14 for the compare read to return;
* 49 for the write command to issue, as for the compare;
* 41 for the write and its verify.

A start after the full wait of 4 cycles therefore has a budget of 157. The 158 cycles are the
bound of 162 for a write with no other queued write, less the two cycles of accept and start and
the two of the hand-over. With the bound set to 156 the proof fails. A second budget, counted
from the start, holds the attempt itself to 154 cycles, which is the figure the simulation
bound below builds on. Helper assertions tie the macro read pipeline
to the engine's in-flight FIFO and to a copy of the compare reads in the harness, so that the
induction knows which return is the compare. The same proof checks that the finishing entry
is the one that started.

``mramc_queue`` proves the write queue of ``bt_mramc`` at 8 sets per bank. The bank writes and
reads way 0 of every set, so each sub-array owns two rows, all four engines run, and at most 8
of the 16 entries are in use. Bit 0 of each line is free and the other bits are held at zero,
since every data bit passes the accept stage, the stage register, the bypass copy and the line
RAMs under the same controls. The read side (``bt_mramc_read``) is a stand-in with free outputs
under the contract of ``mramc_write``, the check bits are free, and a line RAM returns free
data for a read of the row it writes in that cycle, as the register files leave it undefined
(``dv/formal/bt_mramc_stubs_formal.sv``). The harness follows bit 0 of every row three times,
as accepted at the port, as it leaves the accept stage and as it is written into the line RAMs,
and a forwarded read is compared with the first copy taken when the read was accepted.

The proof is a 1-induction, so every state that satisfies the helper assertions must lead to
one that satisfies them and the properties. The helpers are proved like the properties and
none is assumed:

* the accept and write stages hold the write accepted one and two cycles earlier, the read
  accept stage holds the read accepted one cycle earlier, and the three copies of each row
  differ only at the row those stages hold;
* a valid entry that the stage register does not write holds the stored copy of its row in
  bit 0 of the forward RAM, the stage register writes the entry of its row, valid entries use
  way 0, and no two of them share a row;
* the occupancy and ``wr_space`` add up to the valid entries and the write in the accept stage;
* a retirement request names a valid retiring entry, a restarted entry is active, and no
  entry holds the unused state code;
* every engine is in one of its five states, an entry is active exactly when its sub-array's
  engine is busy with it, and that entry is the head of the sub-array's order;
* each order holds at most its two rows, its write pointer is its read pointer plus its count,
  and its slots from the read pointer on hold exactly the valid entries of its sub-array that
  are not retiring, each at the slot the harness noted when the entry was pushed.

Yosys maps the memories of the stand-ins and FIFOs to flip-flops before the SMT model is
written (``memory_map``). A Yices run on part of these helpers took 147 s to its
counterexample with SMT arrays and 19 s with the memories mapped. With all the helpers,
Boolector did not decide the step within 5 minutes, and Bitwuzla decided it. The proof was
first written for ways 0 and 1 of every set (four rows per sub-array). There the step was
stopped undecided after about 5 minutes with Bitwuzla and with Boolector, with and without the
order helpers below, and after 10 minutes with Boolector for an earlier form of the helpers. A
last run of the final harness with two ways and Bitwuzla was stopped undecided after 20
minutes, so the proof keeps one way. The earlier abc pdr harness on two rows no longer elaborated, because
``bt_mramc`` now takes the bank index as a port.

The arrival order of each sub-array (``a_start_in_order``) has its own proof,
``mramc_queue_order``, which runs the same harness with ``WITH_ORDER`` defined. The harness
then also records which of any two entries was allocated first, asserts that this relation is
strict between valid entries and agrees with their places in a sub-array's order, and checks
that an engine starts the oldest queued entry of its sub-array. It is kept apart from
``mramc_queue`` because it takes two to four times as long.

``mramc_port_wait`` runs the same harness with ``PORT_WAIT_ONLY`` defined, with writes and
reads to any of the 12 ways. It counts, as ``bt_mramc_checker`` does, the cycles that an idle
engine with a queued head waits without a start and that a retirement request waits for its
line, and asserts at most 4. The helper asserts that the round-robin turn is one of the five
requesters and that the wait plus the number of requesters ahead of the waiting one in the turn
order is at most 4.

``mshr_read_hazard`` is the proof of mutant M14 of ``dv/mutants.tsv``. That mutant reads
``evict_valid[8]`` and ``evict_line[8]`` past the end of the eight eviction entries.
Simulation gives those bits a fixed value and cannot see the mutant, while the proof leaves
them undefined and finds a three-cycle counterexample to the hazard assertion. The proof runs
with a depth of 4, so its base case reaches that counterexample from reset; at a depth of 2 the
mutant only fails the induction step, which ``make mutants`` does not count as a kill.

Simulation assertions
~~~~~~~~~~~~~~~~~~~~~

The same properties run in simulation as concurrent assertions in bound checkers, through the
file lists ``rtl/bank/bank.f`` and ``rtl/mramc/mramc.f``, so every bank and top-level test
carries them:

* egress order, MSHR entries, eviction counts and the snoop-filter rules in
  ``bt_bank_checker``;
* the bank order of both channels and the grant bound of their two arbiters in
  ``bt_ingress_egress_checker``;
* the replay age order, the pick, the request it offers and the RAM row rule in
  ``bt_bank_replay_checker``;
* the order of the input queues against a flip-flop copy of every queue, and the RAM row rule,
  in ``bt_bank_inq_checker``;
* the MSHR read hazard in ``bt_mshr_checker``;
* no push into a full predictor event queue, including the eviction event a dropped demotion
  pushes from P5, in ``bt_bank_place_checker``;
* the core, APB, AXI and ``l2_ready`` readies low in every cycle with ``rst_n`` low, in
  ``bt_ingress_checker`` and ``bt_l2_checker``, with no reset disable so that the first cycle of a
  reset is checked;
* no ``op_done``, error report, event, message or memory request from a bank while its clock is
  stopped, in ``bt_bank_checker`` on the ungated clock;
* a pair at rest with its power enable and off request matching PAIR_STATUS, in
  ``bt_pwr_checker``;
* the write-once properties and the write bound of each sub-array engine in
  ``bt_mramc_subarray_write_checker``;
* the write queue of the MRAM controller and its line RAM in ``bt_mramc_checker``, and the
  slot RAMs and response port of its read side in ``bt_mramc_read_checker``.

A property that compares with the previous cycle also requires ``rst_n`` in that cycle, so a
one-cycle reset is not compared with the state from before it.

In simulation the write bound of ``bt_mramc_subarray_checker`` is 218 cycles from the start
rather than 154. Each of the up to 16 reads let ahead of an aged command can wait two more
cycles while the other three sub-arrays take the shared read issue, in the compare phase and in
the write phase. That figure is reasoned from the round-robin issue of ``bt_mramc_read`` and is
not proved. ``a_start_wait`` in ``bt_mramc_checker`` adds at most 4 cycles before the start,
which ``mramc_port_wait`` proves, so a write offered to an idle engine leaves within 222 cycles
in simulation.

The write queue of ``bt_mramc`` (merging into an entry, the restart of an active entry,
forwarding to reads and the per-sub-array arrival order) is proved by ``mramc_queue`` and
``mramc_queue_order`` on one way of every set. Every row and the full line are checked by the
assertions below. Most are written about entry control, entry identity and
order, and the data seen at the controller's ports, so they hold however the queue stores its
lines. The line-RAM and port-wait assertions of ``bt_mramc_checker`` and those of
``bt_mramc_read_checker`` cover the RAMs that hold the queue lines and the read slots.

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``a_start_idle``, ``a_finish_started``
     - an engine starts an entry only when free and finishes exactly the entry it started
   * - ``a_start_queued``
     - a started entry is valid, queued and belongs to the engine's sub-array
   * - ``a_start_in_order``
     - an engine starts the oldest allocation among the live entries of its sub-array that
       are not retiring, so each sub-array works in arrival order and a requeued entry stays
       ahead
   * - ``a_restart_requeues``, ``a_requeue_stays_head``
     - an entry restarted by a newer write ends its attempt with a requeue, never with a free
       or a retirement, and keeps its place at the head
   * - ``a_merge_kept``
     - a write merged into an entry leaves the entry valid, or is passed through the
       retirement handshake of that cycle
   * - ``a_merge_restarts``
     - a write merged into an active entry, or into one that starts in the same cycle, marks
       it for a restart
   * - ``a_merge_at_free``
     - a write merged into an entry as it finishes keeps the entry alive and queued
   * - ``a_read_data``
     - every read response that is not uncorrectable returns the newest line accepted for its
       row in an earlier cycle, whether forwarded from the queue or read from the array
   * - ``a_retire_data``
     - a retirement hands over the newest line accepted for its row
   * - ``a_line_read_one``
     - at most one reader (retirement request or engine start) takes the queue-line RAM in a
       cycle, and the port is read exactly when one does
   * - ``a_line_ram_port``, ``a_forward_ram_port``
     - neither line RAM is read at the row that the stage register writes in that cycle
   * - ``a_line_read_data``, ``a_forward_read_data``
     - every line read from either line RAM equals its entry as it was before the accept stage
       of the read cycle, as the checker's own copy of the accepted lines has it
   * - ``a_start_wait``, ``a_retire_wait``
     - an idle engine with a queued head starts, and a retirement request is raised, within 4
       cycles
   * - ``a_parked_rows_port``, ``a_waiting_lines_port``
     - the parked-row and waiting-line RAMs are never read and written at one row in a cycle
   * - ``a_line_fetch_port_free``
     - a waiting line read from its RAM finds the response port free in the next cycle

``a_read_data`` and ``a_retire_data`` compare only rows that have been written since reset and
not retired since, and they key the outstanding reads by tag.

With every checker above bound and the forward copy of the queue lines in place, these runs
passed:

* ``make test TESTS="tb_mramc tb_mramc_small"``;
* ``make test TESTS="bank_o1_mram bank_random16_seed11 bank_random16_seed12
  bank_random64_seed21 bank_migrate_demote bank_race_scrub_backinv bank_mramc_demote_merge
  bank_latency"``, where ``bank_latency`` measured 5 and 20 cycles for the SRAM and MRAM hit;
* ``make test TESTS="top_latency top_bandwidth_hits top_bandwidth_misses top_bandwidth_rmw
  top_bandwidth_hits_data top_bandwidth_hits_learned top_bandwidth_misses_dirty"``, where
  ``top_latency`` measured 9 and 24 cycles against the targets of 12 and 24;
* ``make test TESTS="top_flows_small top_random_small_s21"``.

The bandwidth figures of that run differ from the README rows, which come from an earlier CI
run, by at most 0.7 points, and every one meets its target. The miss streams kept the R channel
busy 81.7% of the cycles, the miss streams over dirty lines 82.0% (R) and 82.0% (W), the hit
streams 100.0% on every core, and the read-modify-write streams gave 78.2% to 79.3% data beats
per core. The other top-level tests have not run with these checkers.

Run times and faults
~~~~~~~~~~~~~~~~~~~~

``make formal`` ran the ten proofs in 275 s with two jobs on a shared 8-core machine whose load
average stood at about 22. The longest was ``bank_filter_exclusive`` (148 s, most of it
spent reading ``bt_bank_decide``), and the new proofs took 40 s (``mshr_read_hazard``) and
6.5 s (``mramc_write_bound``). On a less loaded machine the first seven proofs had taken 127 s.

``make formal-faults`` applies each row of ``dv/formal/faults.tsv`` (deliberate test bugs, one
or two per proof) to a copy of its file under ``build/formal/faults`` and runs the proof's
harness on it with bmc from reset, to the depth in the row, which must find a counterexample.
A fault that is not caught, or whose run ends in an error or a time-out, fails the target.
All eleven faults were caught in 270 s on the same machine. ``F9`` (a command that never ages)
is caught by the helper assertion that bounds the command's age, within 30 cycles, and ``F11``
(a command that does not age while reads wait) by the budget assertion of the write bound.
``F10`` is mutant M14. ``F12`` (a replay bypass that is never taken) came with the replay
RAM, after that run, and sits on the bypass term of the pick among the staying entries.
``make formal-faults PROOFS=bank_replay`` caught ``F6`` in 4.1 s and ``F12`` in 3.6 s, and
``make formal PROOFS=bank_replay`` passed in 33.8 s. The read-enable property of the harness
and ``a_read_enable`` of the checker have no planted fault of their own. The other proofs and
faults were not rerun.

The write-queue proofs came after those runs. ``make formal`` passed all thirteen proofs in
178 s on the shared machine, with 37.0 s for ``mramc_queue``, 110.5 s for
``mramc_queue_order`` and 6.1 s for ``mramc_port_wait``. Three runs of each proof alone all
passed. ``mramc_queue`` took 75 s, 42 s and 40 s of wall time (28 s to 32 s of CPU time), and
25 s, 27 s and 30 s in three more runs after the harness was reformatted.
``mramc_queue_order`` took 173 s, 103 s and 104 s (92 s to 106 s of CPU time), and an earlier
run with other proof runs of ours on the machine took 400 s (113 s of CPU time).
``mramc_port_wait`` took 9.4 s, 9.4 s and 10.7 s. ``make formal-faults PROOFS="mramc_port_wait
mramc_queue mramc_queue_order"`` caught ``F13`` to ``F16`` in 35 s. With the one-hot grant of
the queue lines, ``F13`` sits on the grant of each requester, and ``make formal-faults
PROOFS="mramc_queue mramc_port_wait"`` caught ``F13``, ``F14`` and ``F15`` again in 9.6 s,
33.8 s and 36.2 s:

* ``F13`` lets no engine start in a cycle with a forwarded read, the fault that
  ``a_start_wait`` found in simulation. Bmc fails the helper on the turn at step 5, and with
  the helper taken out of a copy of the harness, the 4-cycle bound itself fails at step 8;
* ``F14`` never takes the bypass copy for a forwarded read, so the forward RAM is read at the
  row being written, and the forwarding property fails at step 4;
* ``F15`` drops the restart of a merge into an active entry, and the restart property fails at
  step 5;
* ``F16`` makes each order offer its newest entry rather than its oldest. Bmc fails the helper
  that the engine's entry is the head of its order at step 4, when a second entry joins a
  sub-array whose engine is busy. With the helpers taken out of a copy of the harness, bmc
  found no counterexample up to step 14 and was stopped after 400 s. The order property itself
  needs two queued entries when the engine becomes free, so the engine must first finish an
  entry, which takes at least the 13-cycle compare read, and that depth was not reached.

The three proofs have no row in ``dv/mutants.tsv``. ``make mutants`` runs a proof unchanged, and
at k = 1 the base case looks at one step from reset, so a fault would only fail the induction
step, which is not counted as a kill.

Each new simulation assertion should be shown to fire against a deliberate test bug planted in
a copy of the tree, never in the product, with one test run on the copy. The table gives the
faults and what the run on the copy showed.

.. list-table::
   :header-rows: 1

   * - assertion
     - planted fault
     - test
     - result
   * - ``a_merge_restarts``
     - ``bt_mramc`` never marks an active entry for a restart on a merge
     - ``tb_mramc``
     - fired first, at time 149185 (entry 0)
   * - ``a_read_data``
     - ``bt_mramc`` forwards the data of entry 0 to every read that hits the queue
     - ``tb_mramc``
     - fired first, at time 2115 (tag 3)
   * - ``a_start_in_order``
     - ``bt_mramc`` pops the sub-array order when an entry frees under a merge
     - ``tb_mramc``
     - not fired. The testbench check ``wait_idle`` stopped the run first, at time 478946
       (occupancy 1, the entry left out of the order)
   * - ``a_start_in_order``
     - ``bt_mramc`` pops the sub-array order when an entry frees under a merge and pushes the
       entry again at the back, so every entry is still written but a younger one can start
       first
     - ``tb_mramc``
     - fired first, at time 489325 (sub-array 0, entry 7)
   * - ``a_write_bound``
     - ``bt_mramc_subarray`` never ages its command (formal fault ``F9``)
     - ``tb_mramc``
     - fired first, at time 459185 (sub-array 2, 219 cycles)
   * - ``a_line_read_one``
     - ``bt_mramc`` grants an engine start in a cycle whose line read is already taken
     - ``tb_mramc_small``
     - fired first, at time 1175
   * - ``a_start_wait``
     - ``bt_mramc`` grants no start in a cycle with a forwarded read, as the controller with
       one queue-line RAM did
     - ``tb_mramc_small``
     - fired first, at time 461025 (sub-array 1, 5 cycles), in the test of a start under a
       forwarded read in every cycle
   * - ``a_forward_ram_port``
     - ``bt_mramc`` reads the forward-line RAM also when the bypass supplies the line
     - ``tb_mramc_small``
     - fired first, at time 1175 (entry 0)
   * - ``a_forward_read_data``
     - ``bt_mramc`` takes the forward-line RAM output after a bypassed read instead of the
       bypass copy
     - ``tb_mramc_small``
     - fired first, at time 1185
   * - ``a_line_ram_port``
     - ``bt_mramc`` reads the queue-line RAM also when the bypass supplies the line
     - ``tb_mramc_small``
     - fired first, at time 75 (entry 0)
   * - ``a_line_read_data``
     - ``bt_mramc`` takes the RAM output after a bypassed read instead of the bypass copy
     - ``tb_mramc_small``
     - fired first, at time 85
   * - ``a_parked_rows_port``
     - ``bt_mramc_read`` may fetch the slot that a live return is being parked in
     - ``tb_mramc_small``
     - fired first, at time 464035 (slot 3)
   * - ``a_waiting_lines_port``
     - ``bt_mramc_read`` may fetch the slot that a forwarded line is being written to
     - ``tb_mramc_small``
     - fired first, at time 51815 (slot 1)
   * - ``a_line_fetch_port_free``
     - ``bt_mramc_read`` fetches a waiting line in a cycle with decoder input (the fault of
       mutant M05)
     - ``tb_mramc_small``
     - fired first, at time 489795
   * - ``a_read_hazard``
     - ``bt_mshr`` sets the read hazard for any valid eviction entry, whatever its line
     - ``bank_o1_write``
     - fired first, at time 20240 (MSHR 0, its line not queued), and also first in
       ``bank_random16_seed11`` and ``bank_read_evict``. ``bank_smoke`` passed
   * - ``a_read_clear``
     - ``bt_mshr`` reads for the highest-numbered MSHR in the read phase instead of the lowest
     - ``bank_random16_seed11``
     - fired first, at time 10440 (MSHR 2). The message says that the line was queued, but the
       term that failed is the index. ``bank_smoke``, ``bank_o1_write`` and ``bank_read_evict``
       passed
   * - ``a_read_clear``
     - ``bt_mshr`` starts a memory read without looking at the read hazard
     - ``bank_o1_write``
     - not fired. ``bank_smoke``, ``bank_o1_write``, ``bank_random16_seed11`` and
       ``bank_read_evict`` all passed, so this half of ``a_read_clear`` is not shown to fire
   * - ``a_pick_oldest``
     - ``bt_bank_replay`` reads the age matrix transposed when it picks (formal fault ``F6``)
     - ``bank_random16_seed11``
     - fired first, at time 10730 (entry 2)
   * - ``a_pick_request``
     - ``bt_bank_replay`` never takes the offered request from its bypass register
     - ``bank_random16_seed11``
     - fired first, at time 11810 (entry 1)
   * - ``bt_bank_inq_checker.a_head``
     - ``bt_bank_inq`` never marks the request read from its RAM as the next entry
     - ``bank_random16_seed11``
     - fired first, at time 10560 (core 0)
   * - ``bt_bank_inq_checker.a_ram_rows``
     - a refill of ``bt_bank_inq`` reads the row at the core's write pointer
     - ``bank_random16_seed11``
     - not fired. ``a_head`` fired first, at time 10560, and a rerun with the error limit
       raised ended at the testbench's own check before ``a_ram_rows`` fired
   * - ``a_copy_not_superseded``
     - a dirty back-invalidation answer no longer marks the scrub of its line superseded
       (``bt_bank_complete``)
     - ``bank_race_scrub_backinv``
     - fired first, at time 23510 (the scrub's MSHR completion), on the P5 pipeline
   * - ``a_copy_data``
     - ``bt_migrate`` keeps the cold buffer's old data when a swap's read step returns the
       partner line
     - ``bank_migrate_swap``
     - fired first, at time 13720 (the swap commit's MRAM write), on the P5 pipeline
   * - ``a_mram_read_current``
     - ``bt_mramc`` never forwards a read from the write queue
     - ``bank_random16_seed11``, ``bank_migrate_verify``
     - fired first, at times 17820 and 14670
   * - ``a_mram_array_current``
     - ``bt_mramc`` marks no restart when a write merges into an entry whose sub-array write
       has started
     - ``bank_random16_busy``, ``bank_migrate_verify``
     - ``a_merge_restarts`` of the controller's checker fired first. Rerun with
       ``+verilator+error+limit+20``, ``a_mram_array_current`` fired at times 16210 and 20640

The replay and input queue faults were run when a build took under two minutes from the
compiler cache. The three ``bt_mshr`` faults ran on copies of the tree with
``make test TESTS="bank_smoke bank_o1_write bank_random16_seed11 bank_read_evict"``, each copy's
bank testbench build taking 15 to 114 s from the shared compiler cache.

The fault that ignores the read hazard changes nothing the bank tests reach. A probe on a copy
of the unchanged tree counted the cycles in which the read candidate's line was held by an
eviction or awaiting-write entry, and found none in ``bank_o1_write``, ``bank_o1_snoop``,
``bank_random16_seed11``, ``bank_random16_seed12``, ``bank_random16_busy``, ``bank_cover`` and
``bank_read_evict``. A request for a line in either structure waits in replay and allocates no
MSHR, so the check at the choice of a read is a second guard that no bank test exercises. The
other assertions of the new checkers have no planted fault of their own. The copies were run
with the tree's own ``scripts/run_tests.py`` and no known-issue list.

Every assertion of the input queue and replay checkers was also shown to fire with small
throwaway testbenches, which are not part of the tree. Each drove one copy of the unit alone for 20,000 or
30,000 cycles of random traffic under the unit's contract (credits of four per core and at
most one pop per cycle for ``bt_bank_inq``, the P0 and P4 rules of the ``bank_replay``
harness for ``bt_bank_replay``), with the checker bound. The unchanged units ran without an
assertion failing. Two faults were planted in the driver rather than the unit, because the
properties they test are about the unit's neighbours.

.. list-table::
   :header-rows: 1

   * - assertion
     - planted fault
     - result
   * - ``bt_bank_inq_checker.a_head``
     - the request read from the RAM is never marked as the next entry
     - fired (core 3)
   * - ``bt_bank_inq_checker.a_head_valid``
     - ``head_valid`` ignores an arriving request
     - fired (core 0)
   * - ``bt_bank_inq_checker.a_ram_rows``
     - a refill reads the row at the core's write pointer
     - fired 8 times, beside ``a_head``
   * - ``bt_bank_inq_checker.a_no_overflow``
     - the driver sends without a credit
     - fired
   * - ``bt_bank_inq_checker.a_pop_valid``
     - the driver pops an empty queue
     - fired
   * - ``bt_bank_replay_checker.a_pick_request``
     - the offered request always comes from the RAM port, never from the bypass register
     - fired (entry 0)
   * - ``bt_bank_replay_checker.a_pick_request``
     - the RAM reads the row of the current pick rather than the next
     - fired
   * - ``bt_bank_replay_checker.a_pick_request``
     - the bypass is never taken (formal fault ``F12``), run in a copy of the tree with
       ``bank_random16_seed11``
     - fired (entry 0). ``a_ram_rows`` cannot fire on this fault, because the RAM reads only
       entries that stay
   * - ``bt_bank_replay_checker.a_entry_line``
     - the kept line of an entry is taken one address bit too low
     - fired (entry 0)

The four faults of ``bt_bank_copy_checker`` were each built in a copy of the tree under
``build/plant`` and run with the tree's own ``scripts/run_tests.py`` and no known-issue list,
one ``tb_bank`` build per fault. The two MRAM controller faults ran on the pipeline before the
P5 data stage, with a checker that differed from today's only in the order of its declarations
and the names of one function's arguments. The superseded-scrub and cold-buffer faults were
run again on the P5 pipeline with the checker adapted to it, each with
``make test TESTS=<test>`` in its own copy. The checker's older
assertions follow only the MSHRs, so they cannot see the stale cold buffer. Each of the other
seven assertions of the checker has a row of ``dv/mutants.tsv`` (see Checker rows of the mutant
table below).

The checker's cost was measured on ``bank_random16_seed11`` with three ``tb_bank`` builds of
``make test``: one without the copy checker (its bind removed in a copy under ``build/plant``),
one with the checker that followed only the MSHRs, and one with today's. Each ran the test ten
times, in turn with the others, on the shared machine at a load average of about 15. The median
wall times were 1.10 s, 1.10 s and 1.13 s, and the shortest 1.01 s, 0.97 s and 1.07 s, so the
checker adds a few percent, which is within the spread of the runs.

The six faults of the MRAM controller's RAM storage sit in one copy, each behind its own plusarg
of that copy. The copy was built once with ``make test TESTS=tb_mramc_small``, passed with no
plusarg, and was then run once per plusarg.

Mutant M14 cannot be caught by any simulation assertion, because simulation reads the bits
past the end of the eviction entries as a fixed value and the mutant then behaves as the
design does. It is caught by ``mshr_read_hazard`` only.

Checker rows of the mutant table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M45 to M55 of ``dv/mutants.tsv`` were not drawn. Each was written to make one assertion
fire that had no planted fault, or one check of a new bank test fail. ``make mutants`` runs them
as it runs every row, and the table gives the first failure in the log of the row's test in
``make mutants ROWS="M45 M46 M47 M48 M49 M50 M51 M52 M53" JOBS=2``, which killed all nine in
168 s with 133 CPU s of builds, every C++ file from the compiler cache, and in
``make mutants ROWS="M54 M55" JOBS=2``, which killed both in 22 s. A run stops at the first
error, so each mutant's simulation was run once more from its copy with
``+verilator+error+limit+10`` to see what else fails in the same cycle.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - test
     - first failure
   * - M45
     - ``bt_mramc`` never lets the retirement request read the queue line
     - ``bank_migrate_retire``
     - ``a_retire_wait`` at time 16390 (5 cycles), alone
   * - M46
     - a migration pass takes its SRAM write enable from its SRAM access, so the read step of a
       swap writes the partner's way
     - ``bank_migrate_swap``
     - ``a_write_source_known`` at time 13630 (source 9), alone
   * - M47
     - an MSHR is ready to complete as soon as its memory read is taken
     - ``bank_smoke``
     - ``a_copy_known`` at time 10440 (MSHR 0), alone
   * - M48
     - ``bt_migrate`` offers every step with the other buffer's index
     - ``bank_migrate_demote``
     - ``a_migrate_copy_known`` at time 12850 (buffer 1), in the same cycle as
       ``a_demoted_line_in_no_way`` of ``bt_bank_checker``, which is printed first
   * - M49
     - the MSHR pick ignores a pass of the MSHR's set in P5, so the second pass of an atomic
       can take its buffer before the SRAM line of the first pass reaches it
     - ``bank_p5_demote_error``
     - ``a_pass_copy_current`` at time 22450, alone
   * - M50
     - ``bt_mramc`` never loads its copy of the retirement line
     - ``bank_migrate_retire``
     - ``a_mram_retire_current`` at time 16390 (set 6, way 0), in the same cycle as
       ``a_retire_data`` of ``bt_mramc_checker``, which is printed second
   * - M51
     - a miss does not hold the way it reserves for its fill
     - ``bank_reserved_way_sram``
     - ``a_sram_copy_not_older`` at time 11100 (MSHR 0, SRAM way 0), alone
   * - M52
     - victim choice does not see the ways that MSHRs hold
     - ``bank_reserved_way_mram``
     - ``a_mram_copy_not_older`` at time 11100 (MSHR 0, MRAM way 4), alone
   * - M53
     - the migration lookup answers a demoted line from its buffer although the line is
       poisoned
     - ``bank_poison_demote_read``
     - the test's check at cycle 1528, a ReadShared answered before the commit
   * - M54
     - a WriteBack that moves its MRAM line to SRAM does not carry the reused bit to the fill
     - ``bank_move_reused``
     - the test's check at cycle 1339, the moved line's eviction event with reused 0
   * - M55
     - a demotion dropped for uncorrectable SRAM data sends no eviction event
     - ``bank_evict_demote_drop``
     - the test's check at cycle 1601, no eviction event for the dropped line

M48 and M50 are killed by their target assertion, but not by it alone. A demotion commit that names
the wrong buffer also writes its line into a way while the true buffer still holds it, which
``a_demoted_line_in_no_way`` reports. We found no one-line fault that fires ``a_migrate_copy_known``
alone. A swap commit sent before the hot line is back was tried first (the engine goes from the read
step to the commit without waiting for the MRAM line), but in ``bank_migrate_swap`` the hot line
arrived before the commit reached P4, so ``a_rsp_expected`` of ``bt_migrate_checker`` fired instead.
``a_mram_retire_current`` and ``a_retire_data`` check the same handshake against the same writes,
the first with the bank's record of each MRAM row and the second with the controller's. The
controller's assertion also fails on a row with no known write, so every fault that fires the bank's
assertion fires both.

M49 first named ``bank_copies_atomic_store``, which it survived, because the atomic there hits an
MRAM line and its second pass waits for the MRAM read anyway. M50 replaced a first choice (the
retirement line taken from its copy in the first cycle of the request and from the RAM port after
it), which survived ``bank_migrate_retire``, because the handshake there came after the first cycle
and the port still held the line.

The two way-stamp assertions only fire alone when a way takes another line between an MSHR's copy
and its write. A write of the same line also supersedes the copy, which ``a_copy_not_superseded``
reports in the same cycle. ``bank_reserved_way_sram`` and ``bank_reserved_way_mram`` give core 1 one
usable way, in SRAM and in MRAM, and send it two loads of one set. The first memory read is given a
latency of 60 cycles and every later one 54. A second miss that took the reserved way as well would
reach memory a few cycles after the first, so its fill would arrive before the first fill's write
and its own write would come after it. The design holds the second miss in replay until the first
fill has written the way, and each test checks that the second line was read from memory only after
the first fill arrived, then that the second line hits in the way and the first misses.

``bank_poison_demote_read`` writes back four dirty lines into the SRAM ways of one set, flips two
bits of the first word of each, and demotes one of them with a store of a fifth line, with the
write-queue threshold set to 0 at the demotion so that its commit is held. The demoted line is taken
from the engine's request. A ReadShared of it from core 3 must still be waiting 150 cycles later,
with no SRAM hit counted, and once the threshold is back at 12 it must be answered after the commit,
as an MRAM hit and with poison. The poison expected is the testbench's, because it wrote the
double-bit error into a dirty line. On the current tree the read was sent at cycle 1378, the commit
came at cycle 1536 and the answer, with poison, at cycle 1545.

We did not find a bank test that reaches an MSHR read candidate whose line an eviction entry or the
awaiting-write list holds, so the fault that starts a read without looking at the read hazard still
has no row. An MSHR enters the read phase when it is allocated or when the last answer to its snoops
brings no data, and we found no way for a write of its line to be outstanding at either point:

* a request whose line is in an eviction entry or the awaiting list waits in replay
  (``BLOCK_WRITE``), as does one whose line is under back-invalidation, and one whose line is in a
  migration waits unless the buffer answers it;
* once an MSHR holds its line, requests for the line wait behind it, and a prefetch MSHR, which
  holds no filter entry, takes no demand ReadShared;
* a dirty snoop answer for the line gives the MSHR its data, so it goes to ready rather than to a
  read;
* the evictions that do not pass the MSHR match (victims, retirements, steps, scrub and demotions)
  need the line in a way or in a migration buffer, where a line with an MSHR in the read phase never
  is.

This is reasoning over the request, completion and migration decisions, not a proof.

We also took the hazard term out of the read start (``read_candidate_valid && !read_hazard`` in
``bt_mshr.sv`` without its second term) in a copy of the tree under ``build/plant_hazard`` and
ran all 75 bank tests of ``dv/tests.txt`` on it with ``scripts/run_tests.py`` and no known-issue
list. Every one passed. The top-level tests were not run on that copy.

Cover points
------------

The functional cover points are ``cover property`` statements in cover modules, which are bound
into their units as the checkers are (``rtl/<unit>/bt_*_cover.sv`` with
``bt_*_cover_bind.sv``). They sit inside ```ifndef SYNTHESIS``, so elab and synthesis never
read them. Each point is written once, in the unit whose signals it samples, and Verilator
counts it with ``--coverage-user``. A point of a module with several instances, such as the four
banks, is one point whose count is the sum over the instances. ``make coverage`` runs every test
of ``dv/tests.txt`` on builds with coverage, merges the counts and fails if any point was never
hit. Every point samples on the rising clock edge and is off while ``rst_n`` is low.

We prefer a directed phase in a test to a waiver when the tests do not reach a point.
``top_cover_regions_small`` (``dv/top/tb_top_cover.svh``) restricts every core to one SRAM way
and then to one MRAM way and runs each request flow there: hits with each kind of holder, misses
in which the L2 has dropped a line a core still holds, four cores loading one new line in the
same cycle so that three requests merge, and prefetch streams whose first prefetches find their
lines in the L2. Every response, grant and atomic result is checked by the reference model.
``bank_cover`` (``dv/bank/tb_bank_cover.svh``) fills the bank's tables against slow memory:
16 loads of new lines against fills of 300 cycles, twelve stores waiting behind the MSHRs of
four stores of the same lines, 30 dirty MRAM victims evicted while memory accepts no write and
then answers each write after 800 cycles, and four reads that need entries of a full filter set
while no core answers a snoop. A request always leaves one eviction entry spare, so the test
takes the last one with cleans by set/way. It then sends two reads and a prefetch after a miss
on the same line in each region, and runs the misses of ``top_cover_regions_small`` whose fill
goes to the other region: an atomic and a WriteBack with SRAM masked, and a CleanUnique with
MRAM masked from a core whose copy a racing CleanUnique invalidated.

Request outcomes
~~~~~~~~~~~~~~~~

``bt_bank_decision_cover`` counts every request pass from a core or from replay that commits in
P3 with a legal opcode (reserved opcodes and refused atomics are answered with an error and
count nowhere). A hit is placed by the region of its way, a miss by the region of the way its
MSHR fills, and a merge by the region of the MSHR it joins. A miss that bypasses the L2 and a
merge into an MSHR that allocates nothing count in no region. Prefetches are ReadShared passes
with the prefetch bit and have their own row. Only ReadShared and prefetches merge, and Evict,
CleanShared and CleanInvalid allocate nothing on a miss, so these have one miss point each.

.. list-table::
   :header-rows: 1

   * - request
     - hit
     - miss
     - merge
   * - ReadShared
     - ``c_read_shared_hit_sram``, ``c_read_shared_hit_mram``
     - ``c_read_shared_miss_sram``, ``c_read_shared_miss_mram``
     - ``c_read_shared_merge_sram``, ``c_read_shared_merge_mram``
   * - prefetch
     - ``c_prefetch_hit_sram``, ``c_prefetch_hit_mram``
     - ``c_prefetch_miss_sram``, ``c_prefetch_miss_mram``
     - ``c_prefetch_merge_sram``, ``c_prefetch_merge_mram``
   * - ReadUnique
     - ``c_read_unique_hit_sram``, ``c_read_unique_hit_mram``
     - ``c_read_unique_miss_sram``, ``c_read_unique_miss_mram``
     -
   * - CleanUnique
     - ``c_clean_unique_hit_sram``, ``c_clean_unique_hit_mram``
     - ``c_clean_unique_miss_sram``, ``c_clean_unique_miss_mram``
     -
   * - WriteBack
     - ``c_write_back_hit_sram``, ``c_write_back_hit_mram``
     - ``c_write_back_miss_sram``, ``c_write_back_miss_mram``
     -
   * - Evict
     - ``c_evict_hit_sram``, ``c_evict_hit_mram``
     - ``c_evict_miss``
     -
   * - Atomic
     - ``c_atomic_hit_sram``, ``c_atomic_hit_mram``
     - ``c_atomic_miss_sram``, ``c_atomic_miss_mram``
     -
   * - CleanShared
     - ``c_clean_shared_hit_sram``, ``c_clean_shared_hit_mram``
     - ``c_clean_shared_miss``
     -
   * - CleanInvalid
     - ``c_clean_invalid_hit_sram``, ``c_clean_invalid_hit_mram``
     - ``c_clean_invalid_miss``
     -

Each atomic operation has a point for each size, ``c_atomic_<op>_32`` and ``c_atomic_<op>_64``
for swap, add, and, or, xor, smin, smax, umin, umax and cas (20 points). It counts the MSHR pass
that sends the atomic's response.

Snoop filter
~~~~~~~~~~~~

A filter entry is in one of four classes: none (invalid, or valid with no holder), one sharer,
several sharers, or owned (one core in E or M). ``bt_bank_decision_cover`` compares every way of
the row read in P2 with the row written in P3 and counts a transition when the class changes, or
when the class stays and the holders change. A way whose new tag differs from its old one holds
another line, which is a filter eviction and not a transition. A snoop response changes the
entry of its own core only, so a request that snoops moves the entry one holder at a time. Owned
to several sharers is owned to one sharer and then one to several, and owned to owned, several
to owned and several to none pass through none or one sharer in the same way. These four and
none to one (a lone reader is granted E) never happen in one write, so they have no point. The
bank testbench run below hit each of the nine points that remain.

.. list-table::
   :header-rows: 1

   * - from
     - points
   * - none
     - ``c_filter_none_to_owned``, ``c_filter_none_to_many``
   * - one sharer
     - ``c_filter_one_to_many``, ``c_filter_one_to_owned``, ``c_filter_one_to_none``
   * - several sharers
     - ``c_filter_many_to_many``, ``c_filter_many_to_one``
   * - owned
     - ``c_filter_owned_to_one``, ``c_filter_owned_to_none``

A request that evicts a listed filter entry starts a back-invalidation. ``c_backinv_shared``,
``c_backinv_owned`` and ``c_backinv_many`` count it by the victim's holders (shared, owned, more
than one core), and ``c_backinv_done`` counts the pass that ends one.

Bank structures and scrub
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - point
     - hit when
   * - ``c_mshr_full``, ``c_evict_full``, ``c_replay_full``, ``c_backinv_full``, ``c_await_full``
     - all 8 MSHRs, 8 eviction entries, 8 replay entries, 4 back-invalidation entries or 16
       entries of the awaiting-write-response list are valid (``bt_bank_cover``)
   * - ``c_walk``, ``c_bank_ready``
     - the initialization walk runs, and the bank becomes ready
   * - ``c_write_queue_full``, ``c_read_queue_full``, ``c_over_threshold``
     - the MRAM write queue holds 16 lines, the read slots have no space, the queue is above
       WQ_THRESHOLD (``bt_mramc_cover``)
   * - ``c_compare_skip``, ``c_verify_fail``, ``c_retire``, ``c_forward``
     - a compare-before-write skips a sub-array write, a write-verify fails, a retirement is
       requested, a read is forwarded from the write queue
   * - ``c_scrub_corrected``, ``c_scrub_dropped``, ``c_scrub_poisoned``
     - a scrub pass rewrites a corrected line, drops an uncorrectable clean line, or poisons an
       uncorrectable dirty line (``bt_bank_decision_cover``)

Migration, maintenance and power
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - point
     - hit when
   * - ``c_swap``, ``c_demotion``
     - a commit step of a swap or of a demotion is done (``bt_migrate_cover``)
   * - ``c_give_up``
     - a give-up step is done
   * - ``c_cancel_read``, ``c_cancel_swap``, ``c_cancel_demotion``
     - the bank cancels a read step, the commit of a swap or the commit of a demotion
   * - ``c_retry``
     - the bank asks for a step again
   * - ``c_swap_backoff_end``, ``c_demotion_backoff_end``
     - a commit held above the write-queue threshold reaches the end of its backoff
   * - ``c_clean_set_way``, ``c_clean_invalidate_set_way``, ``c_invalidate_set_way``,
       ``c_clean_address``, ``c_clean_invalidate_address``, ``c_flush_all``
     - the maintenance sequencer accepts that operation (``bt_maint_cover``)
   * - ``c_refused``, ``c_done``
     - a command is written while the sequencer is busy, and an operation finishes
   * - ``c_quiesce``, ``c_drain_start``, ``c_drain``, ``c_checkpoint``, ``c_accept``
     - the power sequencer is in that phase (``bt_pwr_cover``)
   * - ``c_deny_at_request``
     - a power-down request is denied at once
   * - ``c_abort_in_quiesce``, ``c_abort_in_drain``, ``c_abort_in_checkpoint``
     - a power-down is abandoned in that phase
   * - ``c_deny_after_abort``
     - an abandoned power-down ends in a deny because the request is still high
   * - ``c_pair_drain_wait``, ``c_pair_drain_busy``, ``c_pair_off_job``, ``c_pair_off_run``,
       ``c_pair_gated``, ``c_pair_on_job``, ``c_pair_on_run``
     - a way pair waits for its drain (and an MSHR still holds it), is cleaned and switched off,
       or is switched on and invalidated (``bt_pwr_pair_cover``)
   * - ``c_wake_empty``, ``c_restore``, ``c_restore_error``
     - a wake finds no valid checkpoint, restores one, or cannot restore a set
       (``bt_pwr_shadow_cover``)
   * - ``c_validity``, ``c_checkpoint``, ``c_finish``, ``c_sealed``, ``c_failed``, ``c_drain``
     - the tag-shadow engine writes a validity record, checkpoints, finishes, seals, fails, or
       drains after an abort
   * - ``c_gate_stop``, ``c_gate_wake``
     - an idle bank's clock stops, and a request wakes it (``bt_pwr_gate_cover``)

Results
~~~~~~~

We counted the points with ``make test COVERAGE=1`` on the bank, power, migration, maintenance
and MRAM controller testbenches and merged the counts with ``verilator_coverage``. The
top-level testbench was not part of this run, so ``top_cover_regions_small`` has not run yet.

.. list-table::
   :header-rows: 1

   * - cover modules
     - tests
     - points
     - hit
   * - ``bt_bank_cover``, ``bt_bank_decision_cover``
     - ``bank_cover``, ``bank_smoke``, ``bank_o2``, ``bank_o2_migrate``,
       ``bank_random16_seed11``, ``bank_random16_busy``, ``bank_errors``, ``bank_refetch``,
       ``bank_prefetch``, ``bank_maint_ops``, ``bank_scrub``, ``bank_pwr_pairs`` and the five
       ``bank_migrate_*`` tests
     - 80
     - 80
   * - ``bt_migrate_cover``
     - the bank tests above and the six ``migrate_*`` tests
     - 9
     - 9
   * - ``bt_mramc_cover``
     - the bank tests above and ``tb_mramc_small``
     - 7
     - 7
   * - ``bt_maint_cover``
     - ``maint_flush``, ``maint_set_way``, ``maint_address``, ``maint_refuse``,
       ``maint_random_s5``
     - 8
     - 8
   * - ``bt_pwr_cover``, ``bt_pwr_pair_cover``, ``bt_pwr_shadow_cover``, ``bt_pwr_gate_cover``
     - the seven ``pwr_small_*`` tests
     - 28
     - 27

``c_failed`` of ``bt_pwr_shadow_cover`` was not hit. The shadow engine fails only when a
validity record write fails its verify twice, and no test injects a fault there. The bank tests
alone leave four migration points (``c_cancel_swap``, ``c_cancel_demotion``, ``c_retry``,
``c_swap_backoff_end``) and ``c_read_queue_full`` to the unit testbenches.

Coverage
--------

``make coverage`` merges the coverage files of the tests of ``dv/tests.txt`` with
``verilator_coverage`` and reports, by unit, the line and branch points of the shipped RTL (every
file of ``rtl/bt_l2.f`` except the bound checkers, cover modules and bind files) and every cover
point. Only the shipped RTL is built with line and branch points, and the cover properties keep
their points in every file. The requirement is at least 90% of lines and 90% of branches, and
every cover point hit.

In ``make ci`` the tests run once, on builds with coverage (``ci`` sets ``COVERAGE=1`` for its
targets), and ``coverage`` then only merges the files they wrote. Run alone, ``make coverage``
runs the tests with coverage first. ``TESTS`` measures a subset, which the summary line names
as a subset, so its figures are never taken for those of the whole list.

An exclusion is a line of ``dv/coverage_waivers.txt``:

.. code-block:: text

   <file> <first line>[-<last line>] <reason>

Exclusions are only for code that cannot be reached. Both ends of a range must hold a point, so
a stale exclusion fails, and so does an exclusion of a point that a test reaches. The file is
empty.

No run of the whole list with this flow has been made yet, so there is no figure for it. One
test alone (``make coverage COVERAGE=1 TESTS=bank_random16_seed11``) gave 86.8% of the 529 line
points and 82.8% of the 946 branch points of the files its testbench builds, and hit 71 of 96
cover points.

The target fails when the list has not run with coverage, when a test that is not a known
failure failed or wrote no file, when a shipped file with an always or initial block is built by
no test, when the data holds no cover point, and on any figure or cover point that misses the
requirement and is not listed as a known miss. A known failing test may end before it writes its
file. Coverage only grows with more tests, so the figures without that file are a lower bound,
which the summary line says.

Known misses
~~~~~~~~~~~~

A known miss is listed in ``dv/known_issues.txt`` with the known failing tests, one line each,
and ``make test`` passes over these lines:

.. list-table::
   :header-rows: 1

   * - line
     - meaning
   * - ``coverage:lines <floor>% <reason>``
     - the line figure may be below 90%, but not below the floor
   * - ``coverage:branches <floor>% <reason>``
     - the same for branches
   * - ``cover:<module>.<point> <reason>``
     - a cover point that no test of the list hits (``cover:bt_pwr_shadow_cover.c_failed``)

A listed miss is reported as ``KNOWN-MISS`` with its figure and reason and does not fail the
target. A figure below its floor fails, so a listed miss cannot hide a further loss, and any
miss that is not listed fails. A listed miss that is met is reported with the request to remove
its line.

Overhead
~~~~~~~~

Coverage makes the builds larger and slower. We built the same testbenches with and without it
through ``make test`` (``JOBS`` of 1 or 2 on a shared machine, so the CPU seconds are the figure
to compare):

.. list-table::
   :header-rows: 1

   * - testbench
     - build without coverage
     - build with coverage
     - test run without and with coverage
   * - ``tb_maint``
     - 51 CPU s
     - 76 CPU s (+49%)
     - ``maint_random_s5``, 0.4 s both
   * - ``tb_migrate``
     - 100 CPU s
     - 123 CPU s (+23%)
     - ``migrate_mixed``, 0.6 s both
   * - ``tb_bank``, tests in line
     - about 1,140 CPU s in the last CI run, not measured here
     - 1,690 CPU s
     - ``bank_random16_seed11``, 7 CPU s with coverage
   * - ``tb_bank``, tests out of line
     - not measured
     - 496 CPU s
     - ``bank_random16_seed11``, 7 CPU s with coverage

Most of the first ``tb_bank`` figure is the one C++ file of the initial block that held every
test, before the tests moved out of line.

Testbench builds
~~~~~~~~~~~~~~~~

The bank and top-level testbenches used to run every test from one initial block, and Verilator
copied every task and function into each of its call sites (13,002 copies in the top-level
testbench, led by ``tick``, ``new_cmd`` and the APB ``access``). The bank testbench became one
coroutine of 355,809 lines in a 23.5 MB file. Every task and the larger scoreboard functions of
``dv/bank``, ``dv/top`` and ``dv/energy`` now carry ``/*verilator no_inline_task*/``, and each
test is its own task behind one ``case`` in ``run_test``. Verilator 5.052 refuses such a task
when it reads module variables (``IMPURE``), so each testbench file waives that warning with its
reason. The logs of the 41 bank tests on ``tb_bank`` are byte for byte the same before and
after, cycle counts included, and the 48 small top-level tests give the same results.

The bank testbench also imports only named items from ``tb_bank_pkg`` and writes the memory
model's controls with the package name, so a declaration in an included test file can no longer
take the place of one of them silently (a flag of that name once stopped the model's write
hold). Hiding one of the imported names is still not a build error. ``verilator -Wall``
(VARHIDDEN) and slang report it, but ``make lint`` lints only the shipped build.

.. list-table::
   :header-rows: 1

   * - build
     - C++ before (largest file)
     - C++ after (largest file)
     - Verilator CPU s, before and after
     - C++ compile CPU s, before and after
   * - ``tb_bank`` (16 sets)
     - 51.6 MB (23.6 MB)
     - 22.5 MB (2.5 MB)
     - 127 and 16
     - 1,399 and about 385
   * - ``tb_bank_sets64``, ``tb_bank_sets1024``, ``tb_bank_gated``
     - 51.1 to 52.1 MB (23.7 MB)
     - 21.9 to 22.9 MB (2.5 MB)
     - 151 to 158 and 15 to 17
     - not measured before, 370 to 382 after
   * - ``tb_top``, ``dv/top/tb_small.f``
     - 214.1 MB (6.1 MB)
     - 133.3 MB (6.4 MB)
     - 130 and 72
     - about 1,860 and about 1,330
   * - ``tb_top``, ``dv/top/tb.f``
     - 210.5 MB (6.1 MB)
     - 129.9 MB (6.5 MB)
     - 133 and 69
     - about 1,840, not measured after
   * - ``tb_energy``
     - 146.7 MB (8.3 MB)
     - 127.7 MB (5.4 MB)
     - 63 and 60
     - not measured

The figures come from ``make test`` builds on an 8-core machine at a load of 20 to 28, so they
are inflated and vary by about 12% between runs. The "before" compile figures are one old build
of ``tb_bank`` and the last CI run for ``tb_top``. On a quiet machine without the compiler cache
``tb_bank`` took 13.9 CPU s in Verilator and 281.9 CPU s to compile.

What is left is the design, about 123 MB of each top-level build, most of it the four banks.
The largest parts are a bank's pipeline (about 13.5 MB), its MRAM controller (about 8 MB) and the
tag-shadow engine (about 6.4 MB). A control file that keeps ``bt_mramc``, ``bt_bank_pipe`` and
``bt_pwr_shadow`` as separate classes took the small build to 105 MB of C++, but its compile was
not measured and it is not used.

Bank copies
~~~~~~~~~~~

The bank index used to be a parameter (``BANK``) of ``bt_bank`` and of every bank module that
builds a line address, and the MRAM model numbers were parameters of the macro wrapper, so the
four banks were four parameterizations. The index is now the static port ``bank_id``, tied off
in ``bt_l2``, and the model numbers are the port ``instance_id``. The banks are one module, but
this did not shrink the testbench builds. Verilator 5.052 inlines the whole design into the root
class and writes the scheduled code of every instance on its own, so it emits one copy of the
bank per instance whether the instances share a module or not. The generated C++ kept its size
to the byte, because Verilator propagates the tied-off ports as constants. In the bank
testbench it differs from the old C++ only in the order of some members and in the source line
of one model check.

We measured both builds with ``make test JOBS=2 TESTS="top_flows_small bank_smoke"`` from an
empty build folder, on the tree before the change and on the tree after it, at a machine load
of about 30 on 8 cores. C++ is the bytes of the generated ``.cpp`` and ``.h`` files, Verilator CPU
s are those Verilator reports, and the compile is the build's CPU s less the Verilator run.

.. list-table::
   :header-rows: 1

   * - build
     - C++ before and after
     - Verilator CPU s, before and after
     - C++ compile CPU s, before and after
   * - ``tb_top``, ``dv/top/tb_small.f``
     - 139,286,346 bytes, both
     - 51.6 and 39.7
     - 833 and 596
   * - ``tb_bank``
     - 23,619,410 bytes, both
     - 10.1 and 8.5
     - 284 and 166

The "before" builds started from an empty compiler cache, and the top-level build took the four
Verilator runtime files from the bank build beside it. The "after" builds ran on the cache of
the "before" builds and took from it only the runtime files and three small files of each
testbench (7 files of 134 and 7 of 78), because the reordered class headers change every other
file. The bank figures therefore differ by the runtime files. The top-level builds compiled the
same C++ apart from three small files, so their 28% gap is the load of the machine, and the
change itself saves nothing.

A control file with ``no_inline -module "bt_bank"`` keeps the bank as its own class, and it does
not share the code either. It took the small build to 118 MB of C++, 78 MB of it in the bank
class, because every instance still gets its own functions. They differ in the instance path
that each assertion message names and in the order of their statements, so Verilator merges none
of them. We did not compile that build.

We also tried two Verilator options on the small top-level build of the new tree. Each
variant's C++ was compiled from scratch with ``make -j1`` at the C++ flags of ``make test``, the
three side by side on the same loaded machine, and ``top_flows_small`` was run on each:

.. list-table::
   :header-rows: 1

   * - Verilator options
     - C++
     - Verilator CPU s
     - C++ compile CPU s
     - ``top_flows_small`` CPU s
   * - ``-O3``, as in ``make test``
     - 139.3 MB
     - 51.1
     - 524
     - 2.16
   * - ``-O3 --output-split-cfuncs 2000``
     - 139.6 MB
     - 45.7
     - 598
     - 2.55
   * - without ``-O3``
     - 118.1 MB
     - 46.3
     - 476
     - 2.53

Splitting the functions (the largest had 38,738 lines, and 8,027 after the split) made both the
compile and the test slower. Without ``-O3`` Verilator no longer inlines every module, so the bank
stays its own class as with the control file above. The C++ is 15% smaller, but the compile gain of
9% is within the load noise, the test runs 17% slower, and the random initial values are drawn in
another order, so the test traces change (``top_flows_small`` passed in 12,620 cycles instead of
12,606). We kept ``-O3``, and ``make test`` builds as before.

Synthesis keeps one bank body. ``read_slang`` still elaborates each bank instance as a module of
its own, and ``syn/share_bank.tcl`` gives all four the body of bank 0. Because the index is now a
port of that body, the shared netlist is exact for every bank, where it used to carry the line
addresses of bank 0 in all four.

Mutants
-------

``dv/mutants.tsv`` lists deliberate one-line test bugs. They are never switched on in the
product: ``make mutants``, which is part of ``make ci``, applies each row to a copy of the tree
under ``build/mutants`` and checks that the row's test or proof catches it. The lines were drawn
with ``shuf`` by ``scripts/mutants.py draw``, half on control logic and half on data, and each
fault comes from the script's fixed operator list. A unit's rows were drawn when its own tests
first passed, and later draws only add rows. Rows M45 to M55 were not drawn. Each was written to
reach one assertion of a bound checker or one check of a new bank test, and Simulation
assertions lists them. A row leaves the table only if it does not build or
its line is gone, and at most two rows may be waived, each with its reason in the table.

The test column of a row says how it is caught:

.. list-table::
   :header-rows: 1

   * - test column
     - run
     - caught by
   * - a test of ``dv/tests.txt``
     - the testbench of that test is rebuilt in the copy and the test runs
     - a failing test, including the testbench's cycle watchdog
   * - ``formal:<proof>``
     - the proof of ``dv/formal/proofs.tsv`` runs unchanged on the copy, within its limit
     - a counterexample only
   * - any, with a waiver that begins with ``equivalent:``
     - the eqy proof of ``make equiv`` runs on the row instead of the test
     - a passing proof (counted as proved equivalent)

A build error, a missing line, the runner's wall-clock limit (900 s), a proof error, a proof
time-out and an undecided equivalence proof are never a kill, and each fails the target. At the
end ``make mutants`` prints how many rows were killed, proved equivalent, waived, survived and
not built, and the rows whose line is gone, that timed out or that a proof did not decide.
``make lint`` checks that every row still finds its text on its line, that its test is on the
list or its proof exists and reads the row's file, and that an ``equivalent:`` row has an eqy
configuration.

Mutant builds
~~~~~~~~~~~~~

A row rebuilds only the testbench of its test, with the flags of ``make test`` (with coverage
in ``make ci``), so every generated C++ file that the fault leaves unchanged comes from the
compiler cache that the test build filled. The generated files are compared with those of the
test build in ``build/test``, and the files that differ are compiled at -O0 instead of -O1.
These are the only files a row compiles.

Whether a file is unchanged depends on how Verilator splits its output. By default it inlines
the modules of the design into the class that instantiates them and splits each class into
files of about 20,000 statements. A fault edits only the expressions that read the mutated
signal, and no numbering moves, so the other files stay byte for byte the same. We compared the
generated C++ of the tree with that of a mutated copy (Verilator only, no C++ compile):

.. list-table::
   :header-rows: 1

   * - testbench, row
     - Verilator options
     - files
     - files changed
     - MB changed of all
   * - ``tb_maint``, M30
     - as ``make test``
     - 10
     - 3
     - 0.82 of 0.83
   * - ``tb_top`` small, M15
     - as ``make test COVERAGE=1``
     - 141
     - 1
     - 4.4 of 147.6
   * - ``tb_bank`` (tests in line), M09
     - as ``make test``
     - 63
     - 1
     - 1.7 of 51.2
   * - ``tb_bank`` (tests in line), M09
     - ``--output-split 3000 --output-split-cfuncs 1000``
     - 160
     - 1
     - 0.17 of 50.7
   * - ``tb_bank`` (tests in line), M09
     - ``-fno-inline``
     - 308
     - 1
     - 0.25 of 47.2

In ``tb_maint`` the whole design is inlined into the root class, so a fault there recompiles
all of it, which is small. In ``tb_bank`` the fault in ``bt_mshr`` changes one file. Finer
splitting or no inlining would cut that file to a tenth, but adds hundreds of files that each
read the 0.37 MB header of the testbench class in every test build, so ``make test`` keeps the
default.

Each row names the test it runs, which killed it in a run on a mutated copy. Five of the seven
rows at the top run ``top_random_small_s21`` on the small configuration, and M20 and M21 run
``top_regs`` and ``top_ecc_errors`` on the full one. We have not run every row against every
shorter test, so a shorter test that also kills a row may exist.

We measured one row of each kind with ``make mutants ROWS=<id> COVERAGE=1 JOBS=2`` (``JOBS=1``
for M30) after ``make test COVERAGE=1`` had built the same testbench, on a machine shared with
several other builds:

.. list-table::
   :header-rows: 1

   * - row
     - testbench
     - mutant build
     - C++ files from the cache
     - outcome
   * - M09 (bank)
     - ``tb_bank``, tests in line
     - 152 CPU s, of which Verilator 140 CPU s (the test build took 1,690 CPU s)
     - 79 of 80, the changed file is 1.7 of 54.0 MB
     - killed by ``bank_random16_seed11`` in 1 s
   * - M09 (bank)
     - ``tb_bank``, tests out of line
     - 28 CPU s, of which Verilator 16 CPU s (the test build took 496 CPU s)
     - 80 of 81, the changed file is 1.7 of 25.1 MB
     - killed by ``bank_random16_seed11`` in 1 s
   * - M30 (unit)
     - ``tb_maint``
     - 3 CPU s, and 16 CPU s in an earlier trial of the row that compiled its three changed
       files (the test build took 76 CPU s)
     - 20 of 20, because the trial had put the three changed files there
     - killed by ``maint_random_s5`` in 0.2 s
   * - M15 (top)
     - ``tb_top``, small
     - Verilator only, 83 CPU s (the C++ compile was not run)
     - 140 of 141 unchanged, the changed file is 4.4 of 147.6 MB
     - not run
   * - M31
     - eqy
     - 146 s of process time
     - none
     - proved equivalent

A row's build is now mostly the Verilator run itself, which the cache cannot save. The
``formal:<proof>`` path was tried with a table of two trial faults on ``bt_rr_arbiter`` against
``formal:rr_arbiter`` (not rows of the table), and both ended in a counterexample within 3 s.

History of the table
~~~~~~~~~~~~~~~~~~~~

We went through ``git log -p dv/mutants.tsv`` and compared every row of today's table with its
first version. Every row faults the same statement with the same operator as when it was
drawn, so no row has been redrawn. The changes were these:

* Line numbers followed edits of their files, and rows followed their statement when a file
  was split: M05 and M06 (``bt_mramc.sv`` to ``bt_mramc_read.sv``), M12 (``bt_bank_atomic.sv``
  to ``rtl/maint/bt_maint_atomic.sv``), M23 (``bt_pwr_shadow.sv`` to
  ``bt_pwr_shadow_checkpoint.sv``) and M32 (``bt_bank_decide.sv`` to ``bt_bank_lookup.sv``). On
  some branches M20 and M21 pointed at other lines of ``bt_regs.sv`` until a merge moved them
  back.
* M05 removed the ``!`` of ``!dec_out_valid`` in the forward send of the read slots, which let
  a forwarded line take a response port that the decoder held. When the read slots moved into
  RAMs that statement went away, and the row now removes the ``!`` of ``!dec_in_valid`` in the
  fetch of a waiting line, the statement that keeps a waiting line off a busy response port.
* When victim choice moved into P2, M13 (a victim found with no candidate) followed its
  statement from ``bt_bank_victim.sv`` to ``bt_bank_candidates.sv``, M37 (the free filter entry
  found by default) followed it to the P2 search of ``bt_snoopf.sv``, and M32 followed the busy
  ways of a swap to ``bt_bank_match.sv``, where they join the held ways under the name of the
  engine's vector, so its old text is now `` | migrate_ways``. All three were killed by their
  tests after the move (``make mutants ROWS="M13 M32 M37"``).
* The test of a row was changed to one that reaches its line and kills it: M08 and M36
  (``bank_random16_seed11`` to ``bank_refetch``), M21 (``top_regs`` to ``top_ecc_errors``), M26
  (``place_random_s1`` to ``place_ties``), M33 (``bank_migrate_snoop`` to
  ``bank_random16_seed11``, then to ``bank_migrate_demote_read``) and M32 (``bank_o2`` to
  ``bank_migrate_fill_busy``).
* Waivers were added to M14 (the out-of-range loop iteration), M16 (the early bank wake, whose
  reason was rewritten when bank clock gating was built and again when the scrub interval moved
  to the ungated clock) and M31 (proved equivalent).
* Later draws added M22 to M42.

Two rows left the table:

* M32 (``way_held | way_busy`` to ``way_held``, the busy ways of a migration dropped from the P3
  victim choice) survived ``bank_o2`` and every bank test of migration, because a fill that
  takes a busy way only makes the swap's commit cancel. It was taken out of the table and listed
  as a known issue, which the table's rule does not allow. It came back, on the same statement,
  with ``bank_migrate_fill_busy``, which drives a store miss into a set whose only empty way of
  the core's SRAM mask is the partner of a swap in flight and checks that the swap commits. The
  bank checker also asserts that no pass but the swap's own commit writes the tag of a way a
  swap holds (``a_busy_way_kept``) and that no miss reserves such a way for its fill
  (``a_busy_way_not_reserved``). The second assertion was added after the mutant run
  that killed the row, and the row has not been run against it.
* M17 (``bank < NUM_BANKS`` to ``bank <= NUM_BANKS`` on the header of the ``g_msg_bank`` loop
  of ``rtl/ingress/bt_ingress.sv``) left the table in the commit that added the bank refetch
  test, with no reason in the table or the commit. We applied the same fault to the same loop
  header of today's file (line 370) in a copy. Verilator lint of ``bt_l2`` and the Verilator
  run of the top-level testbench build (``dv/top/tb_small.f``) both stop with
  ``Can't find definition of 'port_if[4]'``, because the extra iteration selects a fifth bank
  port that does not exist. The row does not build, which is its reason to stay out.

M33 (the P1 migration lookup ignored) survived ``bank_migrate_snoop`` and was then killed by
``bank_random16_seed11``. With the SRAM data access in P4 and its line in P5 it survives
``bank_random16_seed11`` too, on the tree of that change as well as on later ones, and its row
now names ``bank_migrate_demote_read``, which kills it: a ReadShared of the demoted line misses
the buffer and allocates the line in a way while it sits in the buffer, which the bank checker's
``a_demoted_line_in_no_way`` reports (``make mutants ROWS=M33``).

Equivalent and waived rows
~~~~~~~~~~~~~~~~~~~~~~~~~~

``scripts/equiv.py`` applies a row to a copy of ``rtl/`` with the same text replacement as
``make mutants``, and eqy compares the copy with the tree through the unit's flat-port wrapper
in ``syn/eqy``. Only the wrapper ports are matched, so the whole state of both copies sits in
one partition. The wrapper resets the unit in the first cycle and holds the outputs at zero in
that cycle, and every input is free after it, ``rst_n`` included. The abc ``pdr`` engine then
proves that the outputs agree in every later cycle, with no depth bound. As usual in eqy, an
output bit that is unknown in the tree's copy (a data flop without reset before its first
write) is not compared. ``make mutants`` runs this proof for every row whose waiver begins with
``equivalent:``, and ``make equiv ROWS=<id>`` runs it for any row. As a check that the set-up can
fail, ``make equiv ROWS=M30`` (a row that ``maint_random_s5`` kills) ends in a counterexample.

M31, the reset value of the flush flag in the maintenance sequencer, is proved equivalent.
Run as ``make mutants`` runs it (``scripts/mutants.py run`` on the row), the proof passed in
502 s of wall-clock time and 146 s of process time, on a machine shared with several other
builds.

Two rows are waived and not proved: M14, an out-of-range loop iteration, and M16, a fault on the
early bank wake.

M14 reads ``evict_valid[8]`` and ``evict_line[8]``, past the end of their arrays. eqy makes an
unknown value in the mutated copy a free input in every cycle. With the full configuration
(``make equiv ROWS=M14``) the ``pdr`` run timed out after 900 s without a result. A second
configuration that keeps only the memory read outputs (``syn/eqy/bt_mshr_reads.eqy``, run with
eqy in ``build/equiv/M14``) found a counterexample of four cycles, in which the mutated copy
holds back an MSHR read that the design issues. The mutant is therefore not equivalent in this
model. In simulation the unknown condition takes no branch, which hides it.

M16 changes the early wake, which is an output of ``bt_ingress``, so it could only be equivalent
at the ``bt_l2`` ports, and a proof there would take in the whole cache. It is not proved. Its
waiver used to miss one case, clock gating with patrol scrub on, in which a wrong early wake ran
an idle bank's clock and so moved its next scrub read. The scrub interval now counts on the
ungated clock, and ``bank_scrub_gated`` checks that wake pulses without input, which run the
bank clock as a wrong early wake does, leave every patrol pass in its cycle. That test runs the
bank alone, not the mutated ingress.
