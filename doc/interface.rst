Buttress-L2 interface specification
===================================

Buttress-L2 is a 4 MB, 16-way shared L2 for four cores. It is split into four banks, each the
home node of a quarter of the lines, with 1,024 sets per bank. Ways 0 to 3 of a set are SRAM and
ways 4 to 15 are STT-MRAM. Lines are 64 bytes. The cores reach it through four port sets, memory
sits behind a 256-bit AXI4 master, and software configures it through APB4.

This document is what is seen at the ports and registers of ``bt_l2``. It is written so that a
reference model and the top-level tests can be built from it alone. Where two requests can meet
on one line or resource, the outcome is given here, or it is stated that the order is free.

Clock and reset
---------------

Everything runs on ``clk`` (480 MHz target) with one synchronous active-low reset, ``rst_n``.
APB is synchronous to ``clk``. There is no other clock domain.

While ``rst_n`` is low, and afterwards until initialization ends, no port accepts a transfer.
``core_req_ready``, ``core_snprsp_ready``, ``pready``, ``l2_ready`` and the AXI ready outputs
(``bready``, ``rready``) are low in every cycle in which ``rst_n`` is low, including the first.
Valid outputs are low from the first rising edge of ``clk`` at which ``rst_n`` is low until
initialization ends. ``l2_ready`` rises when initialization has ended. Initialization writes every
tag, state, snoop-filter and placement-decision entry invalid and takes about
``max(SETS_PER_BANK, 1024)`` cycles. A request presented in the first cycle in which ``l2_ready``
is high is accepted in that cycle. Event counters read zero after reset. The
initialization walk and the tag reads and writes of a restore (see Power) are not counted, so
every counter, counter 15 included, still reads zero when ``l2_ready`` rises.

A reset loses the contents of the L2 as seen by the cores: after reset every line is invalid and
the next read of any address returns memory's data. MRAM arrays keep their bits across reset, but
no MRAM line is reused unless a valid checkpoint is restored (see Power). The cores must drop
their L1 contents when the L2 is reset, because the snoop filter starts empty. A reset in the
middle of traffic abandons every transaction in flight, including AXI transactions, so the
memory model must be reset with the L2.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``SETS_PER_BANK``
     - 1024
     - sets per bank, a power of two from 16 to 1024. Smaller values are used by tests to force
       evictions. The snoop filter then has ``SETS_PER_BANK/4`` sets per bank.

Address mapping
---------------

Addresses are 40-bit physical byte addresses. A line address is ``addr[39:6]``.

* The bank is ``addr[7:6]`` XOR the exclusive-or of every 2-bit group ``addr[9:8]``,
  ``addr[11:10]``, ..., ``addr[39:38]``. Power-of-two strides from 128 B to 64 KB therefore
  spread over all four banks.
* The set within the bank is ``addr[8 + S - 1 : 8]`` with ``S = log2(SETS_PER_BANK)``, and the tag
  is the rest of ``addr[39:8]``.
* The snoop-filter set is ``addr[8 + S - 3 : 8]``, the low bits of the set.

Two lines are in the same set exactly when their bank and set fields match.

Ports
-----

All per-core signals are packed arrays indexed by core number 0 to 3, for example
``core_req_addr[c]``. Every channel is valid/ready: a transfer happens in a cycle where both are
high, a valid output never waits for ready, and its payload is stable while valid is high and
ready is low.

Clock, reset and status
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``test_mode``
     - in
     - 1
     - forces every internal clock gate open; tie low in functional use
   * - ``l2_ready``
     - out
     - 1
     - initialization or restore has ended; ports accept transfers
   * - ``l2_restored``
     - out
     - 1
     - valid with ``l2_ready``: MRAM tags were restored from a checkpoint
   * - ``irq``
     - out
     - 1
     - level interrupt, ``INT_STATUS & INT_ENABLE`` is non-zero

Core request channel (core to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width per core
     - meaning
   * - ``core_req_valid``, ``core_req_ready``
     - 1
     - handshake
   * - ``core_req_opcode``
     - 4
     - request opcode (table below)
   * - ``core_req_id``
     - 6
     - transaction ID, returned in the response
   * - ``core_req_addr``
     - 40
     - byte address; bits [5:0] are ignored except for Atomic
   * - ``core_req_pc``
     - 12
     - PC hash of the instruction that caused the request
   * - ``core_req_amo_op``
     - 4
     - atomic operation (Atomic only)
   * - ``core_req_amo_size64``
     - 1
     - atomic size: 0 for 32 bits, 1 for 64 bits
   * - ``core_req_poison``
     - 1
     - WriteBack only: the line is poisoned
   * - ``core_req_data``
     - 128
     - WriteBack data beat, or Atomic operands
   * - ``core_req_last``
     - 1
     - last beat of the request

A WriteBack takes four beats with the same opcode, ID, address, PC and poison on every beat, and
idle cycles may come between them. Beat ``i`` carries bytes ``16*i`` to ``16*i+15`` of the line,
and ``core_req_last`` is high on beat 3 only. Every other request is one beat with
``core_req_last`` high. Beats of one request are never interleaved with another request on the
same port.

For Atomic, ``core_req_data[63:0]`` is the operand (the compare value for compare-and-swap) and
``core_req_data[127:64]`` is the swap value of compare-and-swap. A 32-bit atomic uses bits [31:0]
of each. The address must be aligned to the size.

.. list-table:: Request opcodes
   :header-rows: 1

   * - code
     - request
     - meaning
     - response
   * - 0
     - ReadShared
     - load miss
     - Data, grant S or E
   * - 1
     - ReadUnique
     - store miss
     - Data, grant E
   * - 2
     - CleanUnique
     - upgrade from S
     - Ack with grant E, or Data with grant E
   * - 3
     - WriteBack
     - eviction of a dirty line (4 beats)
     - Ack
   * - 4
     - Evict
     - eviction of a clean line
     - Ack
   * - 5
     - Atomic
     - far atomic
     - AtomicData
   * - 6
     - CleanShared
     - make the line clean at the point of coherence
     - Ack
   * - 7
     - CleanInvalid
     - clean the line and remove it from every cache
     - Ack
   * - 8-15
     - reserved
     - illegal
     - Ack with ``error``

.. list-table:: Atomic operations
   :header-rows: 1

   * - code
     - operation
     - new value
   * - 0
     - swap
     - operand
   * - 1
     - add
     - old + operand (wraps)
   * - 2
     - and
     - old & operand
   * - 3
     - or
     - old | operand
   * - 4
     - xor
     - old ^ operand
   * - 5
     - smin
     - signed minimum
   * - 6
     - smax
     - signed maximum
   * - 7
     - umin
     - unsigned minimum
   * - 8
     - umax
     - unsigned maximum
   * - 9
     - cas
     - swap value if old equals the compare value, else old
   * - 10-15
     - reserved
     - Ack with ``error``, no change

An Atomic with a reserved operation or a misaligned address is answered with Ack and ``error``
and changes nothing.

Core response channel (L2 to core)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width per core
     - meaning
   * - ``core_rsp_valid``, ``core_rsp_ready``
     - 1
     - handshake
   * - ``core_rsp_opcode``
     - 2
     - 0 Data (4 beats), 1 Ack (1 beat), 2 AtomicData (1 beat)
   * - ``core_rsp_id``
     - 6
     - the request's ID
   * - ``core_rsp_grant``
     - 2
     - 0 none, 1 S, 2 E
   * - ``core_rsp_data``
     - 128
     - data beat; for AtomicData the old value, zero-extended, in bits [63:0]
   * - ``core_rsp_last``
     - 1
     - last beat
   * - ``core_rsp_poison``
     - 1
     - the data is poisoned (uncorrectable error or memory error)
   * - ``core_rsp_error``
     - 1
     - illegal request

Data responses carry the line in four beats in the same order as WriteBack data. Every request
receives exactly one response. An Ack carries grant 0 (none), except the Ack to CleanUnique,
which carries E.

Core snoop channel (L2 to core)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width per core
     - meaning
   * - ``core_snp_valid``, ``core_snp_ready``
     - 1
     - handshake
   * - ``core_snp_opcode``
     - 2
     - 0 SnpShared, 1 SnpInvalid, 2 SnpClean
   * - ``core_snp_id``
     - 6
     - snoop ID, returned in the snoop response
   * - ``core_snp_addr``
     - 40
     - line address, bits [5:0] zero

A core's unanswered snoops have distinct IDs.

Snoop response channel (core to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width per core
     - meaning
   * - ``core_snprsp_valid``, ``core_snprsp_ready``
     - 1
     - handshake
   * - ``core_snprsp_id``
     - 6
     - the snoop's ID
   * - ``core_snprsp_resp``
     - 2
     - 0 miss, 1 hit clean, 2 hit dirty
   * - ``core_snprsp_poison``
     - 1
     - hit dirty only: the data is poisoned
   * - ``core_snprsp_data``
     - 128
     - data beat (hit dirty)
   * - ``core_snprsp_last``
     - 1
     - last beat

A hit-dirty response has four data beats, and idle cycles may come between them. The others have
one beat with ``core_snprsp_last`` high.

AXI4 master
~~~~~~~~~~~

The master has a 256-bit data bus and 6-bit IDs. Only these signals exist; the unlisted AXI
signals take their defaults at the slave.

.. list-table::
   :header-rows: 1

   * - channel
     - signals
   * - AW
     - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_awid[5:0]``, ``m_axi_awaddr[39:0]``,
       ``m_axi_awlen[7:0]``, ``m_axi_awsize[2:0]``, ``m_axi_awburst[1:0]``, ``m_axi_awcache[3:0]``,
       ``m_axi_awprot[2:0]``
   * - W
     - ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_wdata[255:0]``, ``m_axi_wstrb[31:0]``,
       ``m_axi_wlast``, ``m_axi_wuser[0:0]``
   * - B
     - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid[5:0]``, ``m_axi_bresp[1:0]``
   * - AR
     - ``m_axi_arvalid``, ``m_axi_arready``, ``m_axi_arid[5:0]``, ``m_axi_araddr[39:0]``,
       ``m_axi_arlen[7:0]``, ``m_axi_arsize[2:0]``, ``m_axi_arburst[1:0]``, ``m_axi_arcache[3:0]``,
       ``m_axi_arprot[2:0]``
   * - R
     - ``m_axi_rvalid``, ``m_axi_rready``, ``m_axi_rid[5:0]``, ``m_axi_rdata[255:0]``,
       ``m_axi_rresp[1:0]``, ``m_axi_rlast``

Every transaction is one whole line: a line-aligned address, ``len`` 1 (two beats), ``size`` 5
(32 bytes), INCR burst, cache 4'b0011, prot 3'b000, and ``wstrb`` all ones. Beat 0 carries bytes
0 to 31. ``m_axi_wuser[0]`` is high on both beats of a poisoned line's write.

* ARID is ``{bank, entry}``, with entry 0 to 7 for the bank's MSHRs and 8 for its refetch entry.
  Reads of different IDs may complete in any order.
* AWID is ``{bank, 4'b0000}``. The writes of one bank complete in order. W beats follow AW order.
* ``m_axi_rready`` is high whenever the L2 is out of reset and initialized, because every read
  owns its buffer. ``m_axi_bready`` is likewise always high. R beats of different IDs may be
  interleaved. AW is issued no later than its first W beat.
* No AR is issued for a line while an AW for the same line is outstanding (issued and without
  its B response).
* An RRESP other than OKAY on either beat poisons the line. A BRESP other than OKAY sets
  ``INT_STATUS.axi_write_error``, and the data is lost.

APB4 slave
~~~~~~~~~~

``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``,
``pprot[2:0]`` in; ``prdata[31:0]``, ``pready``, ``pslverr`` out. Accesses are 32-bit and
word-aligned. ``pstrb`` is honoured per byte on writes and ``pprot`` is ignored. ``pready`` is high
in the access phase of every transfer (no wait states) once initialization has ended. An access
that starts earlier waits with ``pready`` low until ``l2_ready`` rises. An access to an
unmapped address, an access with ``paddr[1:0]`` not zero, or a write to a read-only register
completes with ``pslverr`` and has no effect. Such a read returns zero.

Power controller and way-pair enables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``pwr_req``
     - in
     - 1
     - request cluster power-down; held until accept or deny
   * - ``pwr_accept``
     - out
     - 1
     - the L2 has checkpointed and may lose power; held until ``pwr_req`` falls
   * - ``pwr_deny``
     - out
     - 1
     - the request is refused; held until ``pwr_req`` falls
   * - ``sram_pair_pwr_en``
     - out
     - 8
     - power enable of SRAM way pair ``p`` of bank ``b`` at bit ``2*b + p``; high after reset

Coherence protocol
------------------

The L2 keeps, per bank, a snoop filter that lists which cores may hold each line, with a
presence bit per core and an exclusive flag. The filter is precise because clean evictions are
announced with Evict. It is not inclusive with the L2 data: a line can be in an L1 and not in
the L2, and the reverse.

Each L2 way holds a line state as seen from the cluster: I, E (current, no core holds it),
S (current, cores may hold shared copies) or M (one core was granted the line exclusively, so the
L2 copy may be stale), and a dirty bit against memory.

L1 obligations
~~~~~~~~~~~~~~

A core connected to the L2 must:

* accept responses and snoops without waiting on its own requests;
* answer a snoop for a line it does not hold with miss;
* keep a line it is writing back and answer snoops for it from its write-back buffer until the
  WriteBack is acknowledged (a snoop that hits the write-back buffer is answered hit-dirty with
  the buffered data, and the buffered copy stays until the Ack);
* never have two requests for one line outstanding;
* hold a line in E or M only after a grant of E, and write it only in E or M;
* send Evict for a clean line it drops and WriteBack for a dirty one.

Grants and flows
~~~~~~~~~~~~~~~~

All requests for one line are ordered by the line's bank. The effect of each request, at the
point the bank decides it, is as follows.

ReadShared
   If another core holds the line exclusively, it is sent SnpShared. Its dirty data, if any, is
   returned to the requester and written into the L2 copy, or to memory when the L2 has no copy.
   Otherwise the data comes from the L2 copy, or from memory on a miss. The grant is E when no
   other core holds the line, else S. When ReadShared requests from several cores for one line
   are answered by one memory read, every one of them is granted S.

ReadUnique
   Every other holder is sent SnpInvalid and the requester is granted E with the current data.

CleanUnique
   Every other holder is sent SnpInvalid. If the requester is still listed, the answer is Ack
   with grant E. If it is no longer listed (its copy was invalidated while the request was in
   flight), the answer is Data with grant E, as for ReadUnique.

WriteBack
   The data is taken only if the writer is listed as the exclusive holder. It updates the L2
   copy, or allocates a line, or goes to memory when the placement decision is bypass. The writer
   is removed from the snoop filter. If the writer is not the exclusive holder, a snoop has
   already collected the data, so the WriteBack is acknowledged and dropped, and the writer's
   presence bit is cleared.

Evict
   The core is removed from the snoop filter.

Atomic
   Every holder, the requester included, is sent SnpInvalid, and dirty data returned is merged
   first. The operation is then performed on the L2 copy, allocating it if needed, and the old
   value is returned. No core holds the line afterwards.

CleanShared
   An exclusive holder is sent SnpClean and keeps a clean copy in S. A dirty L2 copy is written to
   memory and becomes clean. The Ack is sent after the write response.

CleanInvalid
   Every holder is sent SnpInvalid, dirty data is written to memory, and the L2 copy is
   invalidated. The Ack is sent after the write response.

After a snoop the core's state is: SnpShared, S if it held the line; SnpInvalid, I; SnpClean, S
if it held the line. A snoop-response with data never allocates an L2 line.

A snoop response changes the line's snoop-filter entry for the answering core only, and the grant
of a request is written in a pass of its own after the last response. An entry therefore never
goes in one pass from several holders to one exclusive holder, from an exclusive holder to
several holders, or from one exclusive holder to another. ReadUnique, CleanUnique and Atomic
remove every other holder with SnpInvalid before the grant, and the SnpShared response to a
ReadShared that finds an exclusive holder makes that core a sharer, or removes it when it answers
miss, before the grant adds the requester. An entry with several holders can lose all of them
in one pass, because a clean-invalidate by address drops the entry as it sends SnpInvalid to the
holders (see Maintenance).

Ordering
~~~~~~~~

* Each bank keeps, per core, one ordered stream of responses and snoops. A snoop is never
  presented to a core before every earlier response from the same bank to that core has been
  fully accepted. There is no ordering between banks, and none between different cores.
* Requests for one line from different cores are served in the order the bank accepts them,
  which is free between ports.
* A read returns the data of the latest write to its line that the bank ordered before it,
  whether that write is in the SRAM, in the MRAM write queue, in migration or in memory.
* A memory write for a line is always issued before any later memory read of that line, and the
  read waits for the write response.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - condition
     - outcome at the ports
   * - reserved opcode, reserved atomic operation, misaligned atomic
     - Ack with ``error``, no state change
   * - single-bit error in a tag, state or snoop-filter entry
     - corrected, no visible effect
   * - uncorrectable tag, way-state or snoop-filter entry
     - the way is dropped (a dirty line is lost), logged as fatal, ``INT_STATUS.ecc_fatal``
   * - correctable error in SRAM or MRAM data (up to 1 bit per SRAM word, up to 2 per MRAM line)
     - corrected data returned, counted
   * - uncorrectable data error, clean line
     - the line is invalidated and read again from memory; the requester sees good data
   * - uncorrectable data error, dirty line
     - the line is poisoned: every data response carries ``poison``, and its write-back carries
       ``wuser`` poison
   * - RRESP error
     - the filled line is poisoned. A later full-line write (a taken WriteBack) replaces the
       poison bit with the writer's ``core_req_poison``
   * - BRESP error
     - ``INT_STATUS.axi_write_error``

A poisoned line answers every later read hit with ``poison``, in either region and after a
demotion, and its write-back carries ``wuser`` poison, until a taken WriteBack replaces the line
and its poison bit.

Every error report of a bank (see below) is counted once, a corrected one in counter 12 and an
uncorrectable or fatal one in counter 13, whether the report reaches the log or is dropped. The
row read by a pass, the SRAM line it reads and an MRAM line read each give at most one report, of
the most severe kind found in them, and all three can arrive in one cycle, so a bank can add up
to three errors to these counters in a cycle.

A dropped snoop-filter entry leaves the cores that held the line unlisted, and the line's L2 way
keeps its state. The cores are not snooped for the line again, and a WriteBack from a core that
held it in M is dropped as from any writer that is not listed, so its dirty data is lost.

Patrol scrub and error reports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``CTRL.scrub_en`` is set, each bank starts a scrub read ``SCRUB_INTERVAL`` + 1 cycles after
the previous one started, or later while that read has not finished or the pipeline has another
pass. The reads walk the sets in order. A read takes the first valid
way of its set at or after the position the walk has reached, so invalid ways cost no read, and
a read that finds none moves the walk to the next set. The line is checked with its code
(SECDED for SRAM, BCH for MRAM) and then:

.. list-table::
   :header-rows: 1

   * - data
     - outcome
   * - no error
     - nothing is written
   * - correctable
     - the corrected line is written back
   * - uncorrectable, clean line
     - the line is invalidated, so its next read fills it from memory
   * - uncorrectable, dirty line
     - the line is poisoned, as after a demand read

A request for the line waits from the scrub read until the outcome is written. A demand read that
returns corrected data also has its line rewritten by a scrub read of that line, which goes ahead
of the walk while ``scrub_en`` is set. Scrub reads stop while the power sequencer holds
``quiesce_req``, and a scrub read already started finishes first. The interval is counted on the
ungated clock, in every cycle while ``scrub_en`` is set, whether the bank clock runs or not. When
the count expires in a gated bank, the expiry is a wake source (see Bank clock gating), and the
scrub read starts as soon as the bank's pipeline has no other pass, so a gated idle bank is
scrubbed at the programmed rate. A scrub read keeps its bank from being idle until its outcome is
written. A bank has one scrub read in flight at a time, and a value of 0 or 1 in
``SCRUB_INTERVAL`` starts the next read as soon as the previous one has finished and the bank has
no other pass, which keeps its clock running.

Every error found by a bank is reported to the log as one ``err_report`` with its type, store,
way, line address and syndrome. A tag or way-state error names its way (0-15) and a filter error
its filter way (0-7). A corrected tag or filter error names the line of its entry, and every
other tag, way-state or filter error names the set (tag bits zero). When several entries of the
row read by one pass fail, the pass reports one of them: an uncorrectable entry before a
corrected one, then tag before way state before filter, then the lowest way.

The syndrome of a tag, way-state or filter error is the SECDED syndrome of its entry, and that
of an SRAM data error is the SECDED syndrome of the lowest 64-bit word of the line with the
reported kind of error, both zero-extended to 16 bits. For MRAM data the syndrome is
``{parity, S3[4:0], S1}`` of the line's BCH code, where S1 and S3 are the 10-bit syndromes and
parity is the overall parity check, so only the low five bits of S3 are kept. A line without
error has syndrome zero. The code matrices are given in ``doc/architecture.rst`` (ECC and
errors).

A bank reports at most one error per cycle. Errors found in the same cycle are reported in the
following cycles in the order tag, way state and filter, SRAM data, MRAM data, so the log keeps
the first and ``ERR_COUNT`` counts every other one. Up to four reports wait in a bank. A report
that finds them full is dropped, but not silently: it is counted in ``ERR_COUNT`` like any report
after the first, and it sets ``ERR_COUNT.lost`` (bit 30), so software knows that an error it
cannot see in ERR_ADDR and ERR_INFO happened. The ECC counters 12 and 13 count it as well. After
a clear of the log, once the banks are quiet, the rise of counters 12 and 13 therefore equals
ERR_COUNT plus one for the logged report, as long as ERR_COUNT has not stopped at 0xFFFF.

Latency and bandwidth
---------------------

An unloaded read hit returns its first data beat within 12 cycles of the cycle its request is
accepted when the line is in an SRAM way, and within 24 cycles when it is in an MRAM way. Four
cores streaming read hits get at least 90% of their response channels. Miss streams, each core
reading consecutive lines of its own, reach at least 80% of AXI read bandwidth with a 60-cycle
memory. Misses to random lines spread unevenly over the banks and reach less of the R channel.

Placement
---------

Every line has a region (SRAM ways 0-3 or MRAM ways 4-15) chosen when it is filled. In static
mode (``CTRL.place_mode`` = 0) reads fill MRAM and writes fill SRAM: ReadShared, CleanUnique
with data and prefetches go to MRAM, and ReadUnique, WriteBack and Atomic go to SRAM. In learned
mode the predictor chooses per signature. The signature of a request is ``{core, pc[7:0] ^
{4'b0, pc[11:8]}}``, a 10-bit index.

The learned policy follows section 4 of "Energy optimization and evaluation of a hybrid cache
based on reinforcement learning". The predictor has 1,024 entries, one per signature. Each entry
holds an SRAM and an MRAM log weight, a dead counter, a trained bit, and the state of its current
window: an access count, a write count and two energy sums.

Training events
~~~~~~~~~~~~~~~

A pass trains when it decides a demand access: ReadShared, ReadUnique and CleanUnique with data
train as reads, and Atomic and a taken WriteBack train as writes. Prefetches, Evicts,
CleanShared, CleanInvalid, dropped WriteBacks, CleanUnique answered with Ack and requests
answered with ``error`` do not train. A hit trains the signature stored with the line, and a miss
trains the request's own signature. The reuse class is short for a hit in SRAM, medium for a hit
in MRAM and long for a miss. A hit on a line whose prefetch bit is set trains as long and clears
the bit.

A line that leaves the L2 (eviction, invalidation or retirement) sends an eviction event to the
signature stored with it, carrying its reused bit. A line's reused bit is set by the first hit
after its fill, including a read hit that waits for snoops. A line dropped for an uncorrectable
tag or way-state error sends no eviction event, because its stored signature or reused bit cannot
be trusted.

Each bank sends its events in the order its pipeline decides them. The predictor applies the
events of one signature in the order it accepts them, and it accepts at most one event per cycle
for each of the four per-core slices. When several banks offer events for one slice in the same
cycle, the slice takes them round robin, starting after the bank it took last (bank 0 first after
reset).

Fixed-point rules
~~~~~~~~~~~~~~~~~

Energy weights are the 16-bit ``E_*`` registers, in picojoules. For an access of type ``x`` (RD for
a read, WR for a write) the two sums of the entry grow as follows. A miss reads the line from
memory and writes it into the region it is placed in, so its memory term is the read energy and
its region term the region's write energy, whatever the access type.

.. list-table::
   :header-rows: 1

   * - reuse
     - SRAM sum adds
     - MRAM sum adds
   * - short (hit in SRAM)
     - ``E_SRAM_x``
     - ``E_MRAM_x``
   * - medium (hit in MRAM)
     - ``E_MEM_RD``
     - ``E_TAG_x + E_MRAM_x``
   * - long (miss)
     - ``E_TAG_x + E_SRAM_WR + E_MEM_RD``
     - ``E_TAG_x + E_MRAM_WR + E_MEM_RD``

* Sums are 20 bits and saturate at 0xFFFFF. The access count and the write count are 8 bits.
* An access first adds one to the access count, one to the write count if it is a write, and its
  energy to both sums. If the access count then equals ``WINDOW`` (a ``WINDOW`` of 0 acts as 1), the
  window ends.
* At the end of a window the entry is classed read-only (write count 0), write-only (write count
  equal to the access count) or read-write. With ``S`` and ``M`` the two sums, the test is
  ``S + (S >> 5) + (S >> 6) > M`` for read-only, ``S - (S >> 5) - (S >> 6) > M`` for write-only and
  ``S > M`` for read-write, computed without overflow. When the test holds, the MRAM log weight is
  increased by the class's increment (``INC_RO``, ``INC_WO`` or ``INC_RW``), else the SRAM log
  weight is.
* Each log weight is non-positive and is held as an 8-bit magnitude ``m`` meaning ``-m``. After the
  increase of one weight by ``inc``, with ``a`` and ``b`` the two signed values, both become
  ``min(255, max(a, b) - a)`` and ``min(255, max(a, b) - b)`` as magnitudes, so the larger weight is
  zero.
* The window then clears the access count, the write count and both sums, and sets the trained
  bit.
* An eviction event with the reused bit clear increments the 2-bit dead counter, saturating at 3.
  With the reused bit set it decrements the counter, saturating at 0. Eviction events do not
  touch the window.
* Entries start with zero weights, counts and sums, a dead counter of 0 and the trained bit
  clear.
* The counts wrap at 256. When ``WINDOW`` is lowered below an entry's access count, the count
  runs on, wraps, and the window ends when the count next equals ``WINDOW``.
* A write to ``WINDOW``, ``INC`` or an ``E_*`` register applies to every event the predictor
  takes after the write, so events still queued in the banks train with the new values.
  Software changes these registers while no requests are outstanding when it needs results that
  can be predicted exactly.

Decision
~~~~~~~~

In learned mode a fill is placed as follows.

* A signature whose dead counter is 3 bypasses the L2, except that one bypass decision in 16
  allocates anyway. Each bank counts its bypass decisions in a 4-bit counter, and the decision
  made while the counter is 15 allocates. A bypassed fill is returned to the requester and not
  allocated. A WriteBack that misses the L2 is placed like a fill, so its bypass decision counts
  in the same counter and in counter 11, and the bypassed data goes to memory.
* Otherwise, when the entry is trained and its weights differ, the fill goes to the region with
  the larger log weight (MRAM when the MRAM magnitude is the smaller). On a tie, for an entry not
  yet trained, and for a bypass decision that allocates, the static rule applies.
* The write-queue threshold overrides the region: while the MRAM write queue of the bank holds
  ``WQ_THRESHOLD`` or more lines, fills go to SRAM. A taken WriteBack that hits an MRAM line while
  the queue holds ``WQ_THRESHOLD`` or more lines, as the bank decides it, moves the line to the
  SRAM way that victim choice gives for the writing core and counts as an SRAM write hit. The
  move is not a fill, so the line keeps its signature, and its reused bit is set by the WriteBack
  as by any hit. The WriteBack trains as a hit in MRAM (medium). When victim choice finds no SRAM way, the line is written in MRAM. An Atomic stays in MRAM.

Way masks apply in both modes and only to the fills of the requesting core. A fill goes to the
other region when the chosen region has no usable way for the core (in its ``WAY_MASK`` field,
not gated and not retired), and it is bypassed, as above, when neither region has one. A WriteBack
that would allocate is then written to memory. Hits are not affected by the masks.

Each bank holds a copy of every entry's decision (trained with differing weights, MRAM larger,
dead) that is rewritten a few cycles after the entry changes. A fill uses the copy as it is when
its pass reads it.

``PRED_INDEX`` selects an entry, and ``PRED_DATA0`` to ``PRED_DATA2`` show it. The shown value
follows the entry within 16 cycles of a change or of a write to ``PRED_INDEX``, so software reads
it after training has stopped.

Migration
---------

A line can change region after its fill. A line written often in MRAM swaps ways with an SRAM
line of its set, and a line that was hit in SRAM and is pushed out by a fill can move to MRAM
instead of leaving the L2 (a demotion).

* A write hit in MRAM (a taken WriteBack that stays in MRAM, or an Atomic) adds one to the line's
  2-bit write count, which saturates at 3. A fill sets the count to 0 and a migration sets it to
  0 in both ways it touches. When the new count is at or above ``MIGRATE_THRESHOLD``, the bank
  swaps the line with the SRAM line that victim choice gives for the writing core. A threshold
  of 0 makes every write hit in MRAM ask for a swap.
* Migration only starts while the MRAM write queue holds fewer than ``WQ_THRESHOLD`` lines, and a
  migration not yet committed waits while the queue is at or above it. After 512 cycles of waiting
  a swap ends with both lines in their ways, and a demotion is given up, so its line leaves the L2
  and a dirty one is written to memory. A demotion and a swap each write at most one line into the
  queue.
* Way masks apply to migration as to fills, with the masks of the core whose request started it.
  Gated pairs and retired ways take no migrated line.
* Counter 10 counts every completed swap and demotion once. A migration sends no training event,
  because its lines stay in the L2. In the energy estimate (counter 15) a migration adds the
  weight of every array access it makes, as every other pass does: its tag reads and writes, its
  SRAM line read and write and its MRAM line read and write.

A core observes nothing of a migration except timing. No message is sent and no grant or
snoop-filter entry changes. While a line is in migration (a few tens of cycles, longer when the
write queue is at the threshold):

* a ReadShared that needs no snoop is answered from the migration buffer with the usual grant.
  It counts as a read hit in the region the line was read from (counter 0 for a line leaving
  SRAM, counter 1 for a line leaving MRAM) and trains its signature as that hit, but reads no
  data array, so it adds no data-array weight to counter 15;
* a prefetch of the line completes without effect;
* every other request for the line waits in the bank and is decided after the migration, in its
  order among the requests for that line;
* no snoop or back-invalidation of the line starts;
* set/way maintenance operations on its set, clean and clean-invalidate by address of any line
  of its set, and the drain of a way pair that the migration names, wait until the migration has
  finished.

Prefetch
--------

Each core has a stride prefetcher that brings lines into the L2 ahead of the core's load misses.
It runs while ``CTRL.prefetch_en`` is 1 and is off after reset. A prefetch fills the L2 only. The
core receives no response for it, gets no snoop-filter entry, and its L1 state does not change.
The line is placed as a prefetch by the placement rules, in the triggering core's signature, and
its prefetch bit is set. A prefetch for a line that is in the L2, is listed in the snoop filter or
has a miss in flight completes without any effect.

Training
~~~~~~~~

A core's prefetcher trains on the ReadShared requests that its request channel accepts while
``prefetch_en`` is 1. No other opcode trains it. It holds four streams, and a request with line
address ``L`` (``addr[39:6]``) and PC ``p`` uses stream ``p[1:0] ^ p[3:2] ^ p[5:4] ^ p[7:6] ^
p[9:8] ^ p[11:10]``. A stream holds a valid bit, the PC that owns it, the last line address, a
stride in lines from -63 to 63, and a confidence from 0 to 3. With ``D = L - last`` as a signed
difference, the request updates its stream as follows.

.. list-table::
   :header-rows: 1

   * - condition
     - update
   * - stream invalid, or owned by another PC
     - valid, owner ``p``, last ``L``, stride 0, confidence 0
   * - ``D`` = 0
     - none
   * - ``D`` equals the stride
     - last ``L``, confidence + 1, saturating at 3
   * - any other ``D``, confidence 2 or 3
     - confidence - 1, last and stride kept
   * - any other ``D`` from -63 to 63, confidence 0 or 1
     - last ``L``, stride ``D``, confidence 1
   * - ``D`` below -63 or above 63, confidence 0 or 1
     - last ``L``, stride 0, confidence 0

The rows are taken in order, and the confidence in a condition is the one before the update. A
single access off the stride therefore costs an established stream one step of confidence and
leaves its last line where it was, so the next access on the stride matches again.

A request whose ``D`` equals the stride and that leaves the confidence at 2 or more asks for a
prefetch of line ``T = L + 2 * stride``, as long as ``T`` is in the same 4 KB page as ``L``
(``T[33:6]`` equals ``L[33:6]``). No other request asks for a prefetch. The prefetcher does not
cross a page because the L2 sees physical addresses, and the next page may belong to another
mapping. A stream that has seen the line addresses ``A``, ``A + s`` and ``A + 2s`` therefore asks
for ``A + 4s``, and every further step of the stream asks for the line two strides ahead.

Every stream is invalid after reset and in every cycle in which ``prefetch_en`` is 0. Software
changes ``prefetch_en`` while the cores have no request in flight, because a ReadShared accepted
within four cycles of the change may or may not train.

Issue and counting
~~~~~~~~~~~~~~~~~~

A prefetch goes to the line's bank as a ReadShared with the core's number and the trigger's PC.
It never delays a demand request and never takes an input-queue slot that a demand request
needs.

* A prefetch is sent to a bank only in a cycle in which no demand request goes to that bank, and
  only while the core holds at least two credits for it, so a demand request of that core always
  finds a slot.
* Each stream holds at most one prefetch waiting to be sent, from the third cycle after the
  ReadShared that asked for it was accepted. It waits until it is sent, or until its stream asks
  for the next prefetch, which displaces it. A displaced prefetch is dropped.
* A core offers one waiting prefetch per cycle and takes its streams in turn. The offer goes to
  the first waiting stream after the one offered in the last cycle that had an offer, in the
  order 0, 1, 2, 3 and around. Stream 0 comes first after reset and after ``prefetch_en`` was 0.
  An offer that is not sent leaves its prefetch waiting.
* While ``prefetch_en`` is 0 no prefetch is sent, and the waiting ones are discarded without
  being counted.

``PERF[2]`` counts the prefetches sent to a bank and ``PERF[3]`` those dropped, over all cores.
Every prefetch asked for while ``prefetch_en`` stays 1 is counted in exactly one of the two.

Register map
------------

Offsets are from the APB base. Fields not listed read zero and ignore writes. RW registers are
read back as written. W1C bits clear when written with one.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x42544C32
     - block identifier
   * - 0x004
     - CONFIG
     - RO
     - note 1
     - [15:0] sets per bank, [19:16] banks, [27:20] ways
   * - 0x008
     - CTRL
     - RW
     - 0x0
     - [0] place_mode (0 static, 1 learned), [1] prefetch_en, [2] scrub_en, [3] clock_gate_en
   * - 0x00C
     - STATUS
     - RO
     - note 2
     - [0] l2_ready, [1] l2_restored, [2] maint_busy, [3] pwr_busy
   * - 0x010
     - WQ_THRESHOLD
     - RW
     - 12
     - [4:0] MRAM write-queue occupancy at which fills go to SRAM
   * - 0x014
     - RETRY_LIMIT
     - RW
     - 3
     - [2:0] MRAM write-verify retries before retirement
   * - 0x018
     - WINDOW
     - RW
     - 20
     - [7:0] predictor window length in accesses
   * - 0x01C
     - MIGRATE_THRESHOLD
     - RW
     - 3
     - [1:0] MRAM write count that asks for a swap
   * - 0x020
     - GATE_IDLE
     - RW
     - 64
     - [15:0] idle cycles before a bank clock stops
   * - 0x024
     - SCRUB_INTERVAL
     - RW
     - 0x10000
     - [31:0] the walk's scrub reads in each bank start at least ``SCRUB_INTERVAL`` + 1 cycles
       apart (see Patrol scrub)
   * - 0x028
     - INC
     - RW
     - 0x030201
     - [7:0] INC_RO, [15:8] INC_WO, [23:16] INC_RW
   * - 0x030
     - E_SRAM_RD
     - RW
     - 180
     - [15:0] SRAM read energy, pJ
   * - 0x034
     - E_SRAM_WR
     - RW
     - 180
     - [15:0] SRAM write energy, pJ
   * - 0x038
     - E_MRAM_RD
     - RW
     - 80
     - [15:0] MRAM read energy, pJ
   * - 0x03C
     - E_MRAM_WR
     - RW
     - 690
     - [15:0] MRAM write energy, pJ
   * - 0x040
     - E_TAG_RD
     - RW
     - 10
     - [15:0] tag read energy, pJ
   * - 0x044
     - E_TAG_WR
     - RW
     - 10
     - [15:0] tag write energy, pJ
   * - 0x048
     - E_MEM_RD
     - RW
     - 2000
     - [15:0] memory line read energy, pJ
   * - 0x04C
     - E_MEM_WR
     - RW
     - 2000
     - [15:0] memory line write energy, pJ
   * - 0x050 + 4c
     - WAY_MASK[c]
     - RW
     - 0x0FFF000F
     - core c (0-3): [3:0] SRAM ways 0-3, [27:16] MRAM ways 4-15
   * - 0x060
     - MAINT_CMD
     - RW
     - 0x0
     - [2:0] operation, [3] flush all, [31] start (reads 1 while busy)
   * - 0x064
     - MAINT_ADDR_LO
     - RW
     - 0x0
     - [31:0] address bits [31:0], or [9:0] set and [19:16] way for set/way operations
   * - 0x068
     - MAINT_ADDR_HI
     - RW
     - 0x0
     - [7:0] address bits [39:32]; [9:8] bank for set/way operations
   * - 0x070
     - PAIR_GATE
     - RW
     - 0x0
     - bit ``2*b + p`` requests SRAM way pair ``p`` of bank ``b`` off
   * - 0x074
     - PAIR_STATUS
     - RO
     - 0x0
     - bit ``2*b + p``: the pair is drained and off
   * - 0x080
     - INT_STATUS
     - W1C
     - 0x0
     - [0] ecc_corrected, [1] ecc_uncorrectable, [2] ecc_fatal, [3] axi_write_error,
       [4] restore_error, [5] maint_done, [6] counter_overflow
   * - 0x084
     - INT_ENABLE
     - RW
     - 0x0
     - same bits as INT_STATUS
   * - 0x090
     - ERR_ADDR_LO
     - RO
     - 0x0
     - first logged error: line address bits [31:6] in [31:6]
   * - 0x094
     - ERR_ADDR_HI
     - RO
     - 0x0
     - [7:0] address bits [39:32]
   * - 0x098
     - ERR_INFO
     - RO
     - 0x0
     - [0] valid, [2:1] type (0 corrected, 1 uncorrectable, 2 fatal), [5:3] store (0 tag,
       1 snoop filter, 2 SRAM data, 3 MRAM data, 4 tag shadow), [9:6] way, [11:10] bank,
       [31:16] syndrome
   * - 0x09C
     - ERR_COUNT
     - RW
     - 0x0
     - [15:0] errors after the first, [30] lost (a bank dropped a report), [31] overflow. Any
       write clears the whole log (see Error log)
   * - 0x0A0
     - PRED_INDEX
     - RW
     - 0x0
     - [9:0] predictor entry to read
   * - 0x0A4
     - PRED_DATA0
     - RO
     - 0x0
     - [7:0] SRAM log weight magnitude, [15:8] MRAM log weight magnitude, [17:16] dead counter,
       [18] trained, [26:19] access count
   * - 0x0A8
     - PRED_DATA1
     - RO
     - 0x0
     - [19:0] SRAM energy sum
   * - 0x0AC
     - PRED_DATA2
     - RO
     - 0x0
     - [19:0] MRAM energy sum, [27:20] write count
   * - 0x0C0 + 4n
     - PERF[n]
     - RW
     - 0x0
     - [31:0] statistics counter n (0-3, table below). It wraps, and a write sets it
   * - 0x100 + 8n
     - EVENT_LO[n]
     - RW
     - 0x0
     - counter n bits [31:0]. A read latches bits [63:32] for EVENT_HI[n]
   * - 0x104 + 8n
     - EVENT_HI[n]
     - RW
     - 0x0
     - counter n bits [63:32], or the latched word (see Event counters)

Note 1: the CONFIG value is ``SETS_PER_BANK | 4 << 16 | 16 << 20``. Note 2: STATUS follows the
ports.

Event counters
~~~~~~~~~~~~~~

The 16 counters are 64 bits wide and count every event of all four banks. A counter wraps to
zero and sets ``INT_STATUS.counter_overflow``.

Software reads a counter as EVENT_LO[n] and then EVENT_HI[n], and gets one consistent 64-bit
value:

* An APB read samples its register at the clock edge that ends its setup phase. A read of
  EVENT_LO[n] also latches bits [63:32] of counter n at that edge.
* The latch serves exactly one access. If the next access to an EVENT_LO or EVENT_HI register is a
  read of EVENT_HI[n], it returns the latched word. Any other access to these registers, read or
  write, drops the latch. Accesses to other registers leave it in place, and an access that
  fails with ``pslverr`` does not count.
* A read of EVENT_HI[n] without a latched word returns bits [63:32] as they are at its setup edge.
  Both halves of a counter change at the same edge, so this read never sees a carry half done.

A write to EVENT_LO[n] or EVENT_HI[n] takes effect at the edge that ends its access phase. It
replaces the bytes selected by ``pstrb`` in that half of the counter, and the events that reach the
counter at the same edge are added to the result, carry into bits [63:32] included. No event is
lost or counted twice. Inside the L2 an event reaches counters 0 to 14 two cycles after the bank
reports it, and counter 15 six cycles after. PERF[n] follows the same write rule and counts two
cycles after the event.

.. list-table::
   :header-rows: 1

   * - n
     - event
   * - 0
     - read hits in SRAM (ReadShared, ReadUnique, CleanUnique with data)
   * - 1
     - read hits in MRAM
   * - 2
     - write hits in SRAM (WriteBack taken, Atomic); snoop data written into the L2 copy is not
       a write hit
   * - 3
     - write hits in MRAM
   * - 4
     - demand misses, counted as memory reads issued for requests that missed in the L2. One
       read serves every request merged into it and counts once. A miss answered by a core's
       snoop data reads no memory and is not counted, nor are reads for prefetches alone and the
       refetch of a clean line with uncorrectable data
   * - 5
     - WriteBacks received
   * - 6
     - memory writes
   * - 7
     - snoops sent, one for each core snooped, back-invalidation snoops included
   * - 8
     - back-invalidations
   * - 9
     - MRAM array line writes
   * - 10
     - migrations
   * - 11
     - bypassed fills, a WriteBack that misses and goes to memory by a bypass decision included
   * - 12
     - corrected ECC errors
   * - 13
     - uncorrectable ECC errors
   * - 14
     - tag array accesses
   * - 15
     - energy estimate in pJ: the weight of every tag, SRAM, MRAM and memory access as it
       happens

Miss rate in the energy targets is counter 4 over the sum of counters 0 to 4. Counter 9 counts
every MRAM line write that finishes, so two sub-arrays finishing in one cycle count two. Counter 14
counts tag reads and tag writes, two in a cycle where a bank does both.

Counter 15 adds the weight of every access to a tag or data array and to memory as it
happens, in every bank and cycle:

.. list-table::
   :header-rows: 1

   * - weight
     - access
   * - E_SRAM_RD
     - each line read of an SRAM data way (read hits, dirty victims, migrations, scrub reads)
   * - E_SRAM_WR
     - each line write of an SRAM data way, partial or whole (fills, write hits, snoop data,
       atomics, migrations, scrub rewrites)
   * - E_MRAM_RD
     - each line read of an MRAM data sub-array (read hits, compare-before-write reads, dirty
       victims, migrations, scrub reads)
   * - E_MRAM_WR
     - each line write of an MRAM data sub-array that finishes, a write-verify retry included
       (counter 9)
   * - E_TAG_RD, E_TAG_WR
     - tag read, tag write (counter 14)
   * - E_MEM_RD
     - each line read issued on AXI (demand misses, prefetches and refetches)
   * - E_MEM_WR
     - each line write issued on AXI (counter 6)

Only the arrays of the banks count, not those of the tag shadow, and a request served from a
queue or buffer (MRAM write-queue forwarding, a migration buffer) reads no array. The writes of
the initialization walk are not counted either, so after a reset without a restore counter 15
reads zero when ``l2_ready`` rises. Between two points at which the block is quiet, counter 15
therefore rises by exactly the sum of each weight times the number of such accesses the arrays
and the AXI port performed, which the testbench counts at the array models and the AXI memory.

Counter 15 takes every access from its bank's report of it, and a bank reports each access
exactly once:

.. list-table::
   :header-rows: 1

   * - access
     - reported in the cycle
   * - tag read or write
     - its pass is in P4
   * - SRAM or MRAM data-array read or write
     - its array is enabled for it (an MRAM write when it finishes)
   * - memory read
     - the bank hands it to the AXI master
   * - memory write
     - the dirty line takes its eviction entry, in P4

A write to EVENT_LO[15] or EVENT_HI[15] follows the write rule above for these reports, which
reach the counter six cycles after they are made, so the written value gains exactly the
accesses reported from the sixth cycle before the write's edge on. The report cycle decides only
on which side of a counter write an access falls, because the arrays and the AXI port carry out
the access up to a few cycles before its report (a tag access four cycles) or after it (memory
accesses, which wait in the AXI master). Between two quiet points without a counter write, the
counter rises by the weighted accesses themselves.

A weight write applies to events the banks report from the cycle after the write's access
phase.

The four PERF counters are 32 bits wide, count over all banks or cores, and raise no interrupt.

.. list-table::
   :header-rows: 1

   * - n
     - event
   * - 0
     - cycles in which a bank's P0 holds a pass because its array read meets a P4 write in the
       same single-port RAM
   * - 1
     - cycles in which a bank's P0 holds a pass because its predictor event FIFO is full
   * - 2
     - prefetch requests sent to a bank
   * - 3
     - prefetch requests dropped for lack of resources

Error log
~~~~~~~~~

Each bank reports at most one ECC error per cycle. The log keeps the first error after a clear
in ERR_ADDR and ERR_INFO and counts every later one in ERR_COUNT.

* When several banks report in one cycle and the log is empty, the report of the lowest-numbered
  bank is logged and the others are counted. One cycle can therefore add up to four reports to
  the count, besides the dropped reports below.
* The count stops at 0xFFFF. A report that finds it there sets the overflow bit instead.
* A report that a bank drops because its report queue is full adds one to the count and sets the
  lost bit in the cycle after it is dropped. It is never logged in ERR_ADDR and ERR_INFO.
* Any write to ERR_COUNT clears ERR_ADDR, ERR_INFO and ERR_COUNT. A report at the edge of that
  write goes into the cleared log.
* Restore failures of the tag shadow set ``INT_STATUS.restore_error`` but are not logged.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set by
   * - 0
     - ecc_corrected
     - an error report of type corrected, or a corrected data error (counter 12)
   * - 1
     - ecc_uncorrectable
     - an error report of type uncorrectable, or an uncorrectable data error (counter 13)
   * - 2
     - ecc_fatal
     - an error report of type fatal
   * - 3
     - axi_write_error
     - a BRESP error
   * - 4
     - restore_error
     - a set that was not restored from the checkpoint
   * - 5
     - maint_done
     - the end of a maintenance operation
   * - 6
     - counter_overflow
     - a wrap of an event counter

A source sets its bit whatever INT_ENABLE holds. Writing one to a bit clears it, and an event at
the edge of that write keeps the bit set. ``irq`` is registered, so it is high from the cycle
after ``INT_STATUS & INT_ENABLE`` becomes non-zero until the cycle after it becomes zero.

Maintenance
-----------

Software starts one operation at a time by writing MAINT_CMD with start set, after setting
MAINT_ADDR. Operations: 0 clean by set/way, 1 clean-invalidate by set/way, 2 clean by address,
3 clean-invalidate by address, 4 invalidate by set/way (discards dirty data). With flush all
set, operation 1 is applied to every set and way of every bank. Start reads one until every
write-back the operation caused has its write response; then ``INT_STATUS.maint_done`` is set.
A clean writes a dirty L2 copy to memory and leaves it clean. A by-address operation also snoops
the cores as CleanShared or CleanInvalid does. Set/way operations do not snoop the cores.
A by-address operation on a line that is being filled, evicted, written to memory,
back-invalidated or waited for by a request starts only when that has finished, and the same
holds for a set/way operation on the line in its way.

A set/way operation that finds its line held in this way is refused and tried again, and it is
refused at most eight times. From its eighth refusal on, a new request for the line waits in the
bank behind the operation, as behind any other blocker, while requests that already hold or
wait for the line finish first. Continuous traffic on the line therefore delays a set/way
operation by a bounded time and never stops it. A by-address operation has no such bound and
waits until no request holds its line.

* A set/way operation goes to the bank in MAINT_ADDR_HI[9:8]. Set bits above the bank's set
  count are ignored.
* A by-address operation goes to the bank of its line, by the bank hash.
* Flush all ignores the operation field and runs in the four banks at once.
* Operations 5 to 7 are reserved. They reach no bank and end at once with ``maint_done``.
* A MAINT_CMD write while start reads one is ignored, operation and flush-all fields included.
* Start reads one from the cycle after the write that started the operation, and
  ``maint_done`` is set one cycle after start returns to zero.
* A power-down request is denied in the cycle a start is written, as well as while start reads
  one. MAINT_CMD must not be written while a power-down runs.

Power
-----

Bank clock gating
~~~~~~~~~~~~~~~~~

With ``CTRL.clock_gate_en`` set, the clock of a bank stops once the bank has reported itself
idle for ``GATE_IDLE`` consecutive cycles (a value below 2 acts as 2) with no wake source
present. Idle means that nothing is queued or in flight in the bank, its egress streams and MRAM
queues are empty, and none of its outputs will change until one of its inputs does. A bank is
therefore not idle while a committed maintenance operation waits for its write responses or its
``op_done``, in the cycle of that ``op_done``, or while a write-back of a power-sequencer step waits
for its response. The clock
runs again in the same cycle as any wake source:

* the ingress decodes a core request for the bank, or presents a request or a snoop response to
  it;
* the predictor sends a decision update to the bank;
* the maintenance sequencer offers an operation to the bank;
* the bank's scrub interval expires while ``scrub_en`` is set;
* the power sequencer presents a step, a tag-row read or a tag-row write to the bank, holds or
  changes ``quiesce_req``, ``restore_busy`` or a ``pair_off_req`` bit.

The idle count restarts at every wake source. ``test_mode`` opens every gate, and so do reset
and a cleared ``CTRL.clock_gate_en``. Because the clock runs from the cycle in which the ingress
decodes a request, one cycle after the request is taken at the core port, and every later input
of the bank is itself a wake source, gating adds no cycle to any latency, and no transfer is lost
or reordered: the bank sees every input in the cycle it would have seen it without gating.

Way pairs
~~~~~~~~~

SRAM ways 0 and 1 form pair 0 and ways 2 and 3 pair 1. Setting a PAIR_GATE bit turns the pair
off as follows:

#. The pair leaves allocation, migration and demotion.
#. When no fill, migration or allocating WriteBack names one of its ways any more, every line in
   the pair is cleaned and invalidated, one set and way at a time, so dirty lines are written to
   memory. Set/way operations do not snoop the cores. Requests for lines of the pair are served
   during the drain, and a step of a line that a request holds or waits for goes after that
   request. A step is refused at most eight times: from its eighth refusal on, a new request for
   its line waits in the bank behind the step, as behind any other blocker, and requests that
   already hold or wait for the line finish first. Continuous traffic on a line of the pair
   therefore delays its drain by a bounded time and never stops it.
#. Once every write-back of the drain has its write response, the pair's ``sram_pair_pwr_en``
   bit falls and its PAIR_STATUS bit rises.

Clearing the PAIR_GATE bit raises ``sram_pair_pwr_en`` again, invalidates both ways in every set
(their tags are unknown after power-up), returns the pair to allocation and then clears its
PAIR_STATUS bit. A PAIR_GATE change that arrives during a transition takes effect when the
transition has ended. A bank runs one pair transition at a time, pair 0 first. When one write
changes both pairs, only pair 0 starts, and pair 1 keeps its enable, allocation and PAIR_STATUS
until its own transition starts, so a change withdrawn before then has no effect. With no
transition running, a pair's ``sram_pair_pwr_en`` bit is the inverse of its PAIR_STATUS bit, and
the pair is out of allocation exactly when that bit is set. Pair transitions
wait while a cluster power-down is in progress. ``STATUS.pwr_busy`` is high while a pair
transition that has started, a power-down or a restore is in progress. It can be low for a cycle
between two pair transitions while a PAIR_GATE change still waits, so software waits for
PAIR_STATUS to equal PAIR_GATE.

Cluster power-down
~~~~~~~~~~~~~~~~~~

``pwr_req`` is answered with ``pwr_deny`` in the cycle after it is first seen high when any of
these holds at that time:

* a core presents a request (``core_req_valid``) or the ingress presents one to a bank;
* a bank's input queues hold a request;
* a bank's snoop filter lists a line;
* a maintenance operation or a way-pair transition is in progress;
* a restore is still in progress after reset (the request then waits instead, and is judged
  when the restore has ended).

Otherwise the L2 runs the power-down:

#. Every bank stops taking core requests from its input queues and finishes everything else,
   including misses and the MRAM write queue (quiesce).
#. Each bank's snoop filter must still be empty and its input queues must still be empty.
#. Every SRAM way of every set is cleaned and invalidated, so dirty SRAM lines go to memory.
#. Once every write-back has its write response, each bank writes a checkpoint of the MRAM tags
   of every set into its tag shadow (below) and then its validity record.
#. ``pwr_accept`` rises when the validity records of all four banks have verified, and is held
   until ``pwr_req`` falls.

The power-down aborts when ``pwr_req`` falls, a core presents a request or the ingress presents
one to a bank before ``pwr_accept``, a condition of step 2 fails, or a validity record cannot be
written. An abort answers ``pwr_deny`` if ``pwr_req`` is still high, and holds it until
``pwr_req`` falls. If ``pwr_req`` falls after ``pwr_accept`` without a reset, the L2 resumes as
after an abort. In both cases, when a validity record may already have been written, it is
cleared and verified before the banks take core requests again, so a later reset does not restore
tags that traffic has since made stale (review case R4). ``pwr_accept`` and ``pwr_deny`` are never
high together and are low in every cycle after one in which ``pwr_req`` was low.

The power-down takes, after the last SRAM write-back, at most 32,000 cycles at 1,024 sets per bank
with no verify failure.

Tag shadow and checkpoint
~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank has a tag shadow of four MRAM sub-arrays written with the line BCH code. A set's 12
MRAM way entries are packed into a record with the bank's sequence number and a CRC-32:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - ``E*i`` to ``E*i + E - 1``, ``i`` = 0 to 11
     - way ``4 + i``: tag (low bits), valid, dirty, poison, retired (top bit), ``E = TAG_W + 4``
   * - ``12*E`` to ``12*E + 15``
     - sequence number
   * - up to ``R - 33``
     - zero
   * - ``R - 32`` to ``R - 1``
     - CRC-32 of ``{set, bits R - 33 to 0}``, with the set number as 16 bits

CRC-32 is the IEEE 802.3 CRC (reflected polynomial 0xEDB88320, initial value and final XOR
0xFFFFFFFF) taken over the bits from bit 0 upward. The record is ``R`` = 384 bits when
``12*E + 48`` fits in 384 bits (``SETS_PER_BANK`` of 256 or more), and 512 bits otherwise.
Records are laid end to end in 512-bit shadow words, four records in three words (one record per
word at 512 bits), so a bank at 1,024 sets has 768 words. Word ``w`` sits in sub-array ``w mod 4``
at row ``w / 4``. A failed write of a word is retried up to RETRY_LIMIT times. A word that still
fails has the dirty MRAM lines of the sets whose records it holds written back, by clean set/way
steps, before the validity record is written, so losing that word costs only clean lines
(review case L3).

Each bank has two validity records, at the row after the last word row (row 192 at 1,024 sets) of
sub-arrays 0 and 1, each a full shadow word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [31:0]
     - 0x53484457
   * - [47:32]
     - generation, one more than that of the newest record at every write
   * - [63:48]
     - sequence number
   * - [64]
     - valid: the checkpoint with this sequence number is complete
   * - [80:65]
     - ``SETS_PER_BANK``
   * - [95:81]
     - zero
   * - [127:96]
     - CRC-32 of bits [95:0]
   * - [511:128]
     - zero

A validity record is readable when its word decodes, its first field and ``SETS_PER_BANK`` match
and its CRC holds. The newest readable record is the one with the larger generation, compared
modulo 2^16. Every write of a validity record goes to the row that does not hold the newest
readable record, so a reset in the middle of the write leaves the older one readable. If the
write fails past the retry limit, it is made once more in the other row. A checkpoint first writes
a record with the next sequence number and valid clear, then the shadow words with that sequence
number, and last the same sequence number with valid set. A clear writes the sequence number of
the newest record with valid clear.

Wake and restore
~~~~~~~~~~~~~~~~

After reset each bank runs its initialization walk, which leaves every tag invalid, while its
power sequencer reads both validity records. If the newest readable one has valid set, the bank
reads its shadow words, corrects them with the BCH code, and for every record whose words decode,
whose sequence number matches and whose CRC holds, writes the set's MRAM way entries back after
the walk. Restored lines are in state E with their dirty, poison and retired bits, and no core
holds them. A set whose record fails stays invalid and sets ``INT_STATUS.restore_error``, and its
MRAM lines are not used. The validity record is then cleared and verified. Only then does
the bank become ready, so ``l2_ready`` rises after the restore and the clear, and
``l2_restored`` is high with it when any set of any bank was restored. The snoop filter starts
empty, because the L1s lose their contents with the cluster. A reset during a checkpoint finds no
valid record and initializes. A reset during a restore, before the clear has verified, restores
again from the same checkpoint. Each bank clears its record as its own restore ends, which the
ports cannot see, and the last clear has verified from the third cycle before the one in which
``l2_ready`` rises. A reset asserted in any of those three cycles, or in the one in which
``l2_ready`` would have risen, therefore finds no valid record and initializes every bank.

Restore takes at most 8,000 cycles from the end of reset to ``l2_ready`` at 1,024 sets per bank.
