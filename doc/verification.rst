Top-level verification
======================

The top-level testbench drives ``mpf_top`` through its ports only and checks
every request, walk and counter against a transaction-level reference model
written in C and called over DPI-C. The model and the tests are written from
``interface.rst`` and the PC hash. They do not depend on the internals of any
unit.

The testbench is plain SystemVerilog for Verilator 5.052. It is built once
into ``build/tb/`` with assertions on, the bound checkers of ``rtl/sva/``
included, and random initial state (``--x-initial unique --x-assign
unique``). Every test runs with ``+verilator+rand+reset+2`` and a fixed
``+verilator+seed`` and ``+SEED``, so each run is repeatable.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``dv/tb/tb_top.sv``
     - Clock, reset, the DUT, the per-cycle driver and monitor loop, watchdog.
   * - ``dv/tb/tb_pkg.sv``
     - DPI-C imports, item types, instruction encoders.
   * - ``dv/tb/tb_retire.svh``
     - Retire and context driver, trace reader.
   * - ``dv/tb/tb_l2.svh``
     - L2 model.
   * - ``dv/tb/tb_tlb.svh``
     - L2 TLB model.
   * - ``dv/tb/tb_feedback.svh``
     - L1D and L2 demand-hit feedback.
   * - ``dv/tb/tb_apb.svh``
     - APB4 driver and counter readout.
   * - ``dv/tb/tb_scoreboard.svh``
     - Request, walk and reset checks, end-of-test checks.
   * - ``dv/tb/tb_tests.svh``
     - Stimulus helpers and the tests.
   * - ``dv/tb/tb_tests_stride.svh``
     - Per-PC stride checks of the kernels with many load PCs.
   * - ``dv/tb/tb_timing.svh``
     - Memory-timing replay: instruction window, register readiness, L1D
       and L2 model.
   * - ``dv/tb/tb_chase_check.svh``
     - Chase needs from the model, checked against the requests and the
       counted endings.
   * - ``dv/tb/tb_tests_chase.svh``
     - Chase tests, the timing replay tests and the cyclic-lists trace
       checks.
   * - ``dv/tb/tb_tests_ob.svh``
     - Observation buffer limit, observation losses at a context switch and
       short strides.
   * - ``dv/tb/tb_tests_ctx.svh``
     - Requests, walks and answers around a context switch, the accuracy
       monitor with more links than entries, and walks and reads held
       across a reset of the block alone.
   * - ``dv/model/mpf_env.c``
     - Page tables per ASID, the memory image, decode and the PC hash.
   * - ``dv/model/mpf_model.c``
     - Reference model at the RTL's sizes, candidate store, and the link op
       and observation buffer writes over a buffer of any size.
   * - ``dv/model/mpf_unlimited.c``
     - Unlimited model used as the coverage baseline.
   * - ``dv/model/mpf_ob_shadow.c``
     - Two link tables trained by the model's link op with an unbounded
       observation buffer, for the check of the per-instance limit.

All inputs change at the falling edge of ``clk`` and outputs are sampled
0.2 ns later, so every transfer seen by a monitor happens at the next rising
edge. Tests wait on the same falling edge and act half a cycle later, which
keeps them free of races with the drivers. ``rst_por_n`` is low with
``rst_n`` at the first reset of a test and high from then on, so every later
reset is a reset of the block alone.

Retire model
------------

Retire traffic comes from a queue of items, filled by a test or read from a
trace file. A trace has one retired instruction per line with five hex fields
(``pc insn priv va value``), where ``priv`` is 0 for user, 1 for supervisor
and 3 for machine mode, ``va`` and ``value`` are 0 for instructions that are
not loads, and lines starting with ``#`` are comments.

The driver packs the queue into retire groups. A group holds up to four
instructions and at most two loads (``LOAD`` or ``LOAD-FP``, any privilege),
in program order. A load is never held back for depending on a recent load,
so a dependent load can retire in the cycle after its producer. Tests may
insert markers that end a group, leave cycles idle, assert a context switch
or a TLB flush in the cycle of the next group, or change the translation
enable level. A test may raise the load limit to four to make dropped
records. Retire is never stalled by the DUT because the tap has no ready.

The same groups are passed to the reference model in the cycle they are
driven. Groups driven while ``rst_n`` is low are not passed to the model.

Memory-timing replay
~~~~~~~~~~~~~~~~~~~~

The back-to-back replay is the worst case for training bandwidth, and the
training-drop target is measured in it. It also lets the producer of a list
or tree walk retire every cycle or two wherever its data is, so the producer
outruns every hop chase. The ``timing_*`` tests replay a trace with memory
timing instead.

Instructions enter a window of 192 in program order. An instruction issues
once the integer registers it reads are ready, taking the register from the
trace's ``rs1`` and ``rs2`` fields. At most two loads issue per cycle. A load's
destination is ready when its data returns, after the latency of the level
that holds its line, and other instructions take one cycle. Retire stays in
program order with at most four instructions and two loads per cycle, and a
load retires only once its data has returned. Branches are taken as
predicted, stores have no timing, and FP registers are not tracked.

.. list-table:: Cache model of the timing replay
   :header-rows: 1
   :widths: 16 16 36 32

   * - Level
     - Size
     - Organization
     - Load-to-use latency (cycles)
   * - L1D
     - 32 KiB
     - 64 sets of 8 ways, LRU
     - 4
   * - L2
     - 1 MiB
     - 1,024 sets of 16 ways, LRU
     - 20 to 40, uniform
   * - Memory
     - unlimited
     -
     - 200

Lines are physical lines, found through the page tables as for feedback. A
demand miss fills both levels, and a load to a line still being filled
waits for the fill. A request of the block placed on ``m_l2_req`` and
accepted puts its line in the L2 at once, and a prefetch to the L1 puts it in
the L1 as well, so a prefetched or value-read line is an L2 hit, and a line
prefetched to the L1 an L1 hit, from the cycle the L2 accepts the request.

Each timing test prints one ``MEASURE timing`` line with these figures:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Figure
     - Definition
   * - Covered misses
     - Demand L1 misses whose line the block requested (any type) before the
       load issued, over all demand L1 misses. The first demand hit on a
       line placed in the L1 by a prefetch to the L1 counts as a covered
       miss. One request covers one miss at most.
   * - Useful prefetches
     - Useful feedback sent, which is the first retired demand load to a
       prefetched line, over prefetches issued of both types.
   * - Requests per 1,000 loads
     - Prefetches and value reads accepted per 1,000 retired user loads.
   * - Cycles
     - From the first to the last retire.

A second ``MEASURE timing`` line divides the covered misses by the source of
the first request of the line and by whether that request was late. The
source is read from ``m_l2_req_type`` and ``m_l2_req_pf_id`` as the request
transfers. The replay runs at the reset value of ``CTRL``, so a direct
candidate is a prefetch to the L1.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Source
     - Request
   * - Stride
     - Prefetch to the L2 with a stride ``pf_id`` (bit 11 clear).
   * - Direct
     - Prefetch to the L1.
   * - Run-ahead
     - Prefetch to the L2 with a link ``pf_id``, whose producer's last chase
       need in the model was a run-ahead need.
   * - Hop
     - Prefetch to the L2 with a link ``pf_id``, whose producer's last chase
       need in the model was a hop need.
   * - Value read
     - Value read, whose line the replay places in the L2.

Run-ahead and hop consumer prefetches carry the same ``{index, slot}``, so
the chase kind is taken from the chase needs of the model (`Chase needs`_)
for the link index in ``pf_id`` bits 10:2. A covered miss whose first
request is a chase prefetch of a link index that the model never chased
fails the test.

The replay places a requested line in the caches at once, so lateness is
computed beside it and changes no other figure. A request returns at the
cycle it transfers for a prefetch to the L2 of a line the replay's L2 holds,
after an L2 latency of 20 to 40 cycles for any other request of such a line,
and after 200 cycles for a line the L2 lacks, and never before the L2 line
itself is ready. The L2 latency is drawn from a generator of its own, so the
draws of the demand loads stay as they were. A covered miss is *late* when
the demand load issued before the return cycle, and *timely* otherwise.
The test fails unless the sources and the two lateness counts each add up
to the covered misses.

The split below was measured with ``make test-timing-<trace>`` for every
trace, on the RTL of ``b3ae6a4`` with the testbench of ``cf5ff7d``, seed 7.
The first ``MEASURE timing`` line of every trace is the same as with the
testbench of ``b3ae6a4``, so the split changes no earlier figure. Late is
also given as a share of the covered misses.

.. list-table:: Covered misses by source and lateness
   :header-rows: 1
   :widths: 16 14 10 9 11 7 11 22

   * - Trace
     - Covered
     - Stride
     - Direct
     - Run-ahead
     - Hop
     - Value read
     - Late
   * - spmv
     - 6,799 (88.6%)
     - 2,295
     - 12
     - 4,010
     - 0
     - 482
     - 1,271 (18.7%)
   * - spmv8
     - 7,413 (91.6%)
     - 2,252
     - 14
     - 4,121
     - 0
     - 1,026
     - 1,818 (24.5%)
   * - colscan
     - 6,309 (85.1%)
     - 2,454
     - 470
     - 2,414
     - 0
     - 971
     - 33 (0.5%)
   * - spmv8_rows
     - 7,306 (90.3%)
     - 2,239
     - 13
     - 4,017
     - 0
     - 1,037
     - 2,163 (29.6%)
   * - list
     - 5,530 (72.8%)
     - 23
     - 0
     - 0
     - 0
     - 5,507
     - 749 (13.5%)
   * - tree
     - 28 (8.7%)
     - 0
     - 0
     - 0
     - 0
     - 28
     - 0 (0.0%)
   * - hash
     - 4,098 (52.3%)
     - 496
     - 1,287
     - 0
     - 38
     - 2,277
     - 54 (1.3%)
   * - isort
     - 46 (5.6%)
     - 45
     - 1
     - 0
     - 0
     - 0
     - 2 (4.3%)
   * - stride
     - 6,015 (36.6%)
     - 6,015
     - 0
     - 0
     - 0
     - 0
     - 0 (0.0%)
   * - cyclic_lists
     - 1,111 (67.8%)
     - 0
     - 0
     - 0
     - 0
     - 1,111
     - 683 (61.5%)
   * - null_lists
     - 4,337 (40.6%)
     - 1
     - 470
     - 174
     - 0
     - 3,692
     - 784 (18.1%)
   * - rand_values
     - 407 (5.5%)
     - 0
     - 17
     - 390
     - 0
     - 0
     - 373 (91.6%)
   * - index_wrap
     - 1,301 (41.7%)
     - 1
     - 11
     - 1,289
     - 0
     - 0
     - 231 (17.8%)
   * - noncanonical
     - 190 (3.1%)
     - 0
     - 0
     - 0
     - 0
     - 190
     - 63 (33.2%)
   * - supervisor
     - 3,759 (62.7%)
     - 0
     - 0
     - 0
     - 0
     - 3,759
     - 767 (20.4%)

Replay floors
~~~~~~~~~~~~~

Each timing test fails when its covered-miss share or its useful share falls
under the trace's floor. The floors are regression floors of this project,
not targets of the specification, which sets none for these figures. Each
was set at the figure of the release that set it less the smaller of 5
percentage points and a fifth of the figure, so a small figure keeps a floor
above 0. A trace without prefetches has no useful floor. The floors are in
``dv/model/mpf_floors.c``, and no floor was changed in this release.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Trace
     - Covered floor
     - Useful floor
   * - spmv
     - 83.6%
     - 88.2%
   * - spmv8
     - 86.6%
     - 94.7%
   * - colscan
     - 80.1%
     - 77.7%
   * - spmv8_rows
     - 85.3%
     - 93.9%
   * - list
     - 67.6%
     - 95.0%
   * - tree
     - 6.9%
     - 95.0%
   * - hash
     - 48.6%
     - 86.5%
   * - isort
     - 3.7%
     - 84.6%
   * - stride
     - 31.6%
     - 62.8%
   * - cyclic_lists
     - 62.8%
     - none
   * - null_lists
     - 35.9%
     - 76.1%
   * - rand_values
     - 9.0%
     - 79.2%
   * - index_wrap
     - 36.6%
     - 93.0%
   * - noncanonical
     - 2.4%
     - none
   * - supervisor
     - 57.7%
     - none

The stride candidate rule for strides under a line changes the stride,
spmv, spmv8 and colscan figures, and their floors are to be raised from the
figures measured with it.

Environment models
------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Model
     - Behaviour
   * - L2
     - Accepts requests with a random ready (a percentage per test, or held
       low). Value reads are answered after 20 to 40 cycles, out of order,
       with the line taken from the memory image at that time. An error rate
       can be set. Answers to reads made before a reset, switch or flush are
       still delivered. Tests can inject answers that match no read.
       Prefetches get no answer. A value read whose tag the L2 still holds
       (accepted, answer not yet taken, a read from before a reset
       included) fails the test.
   * - L2 TLB
     - Accepts walks with a random ready and answers after a set latency
       range, out of order, from the page table of the ASID in the request,
       read when the walk is answered or, in tests that ask for it, when it
       is accepted. An unmapped page or a page marked faulting answers with
       a fault. R, X, U and cacheable come from the page flags. Tests can
       hold the channel and inject unmatched answers. A walk on an id whose
       walk the L2 TLB still holds, one from before a reset included, fails
       the test.
   * - Feedback
     - Remembers the physical line and ``pf_id`` of every issued prefetch.
       When a retired user load touches such a line for the first time
       (through the current ASID's page table), the ``pf_id`` is sent on
       ``s_fb_l1`` for a prefetch to the L1 and on ``s_fb_l2`` otherwise, one
       per port per cycle.
   * - Context
     - ``s_ctx_asid`` and ``s_ctx_xlat_en`` are levels driven every cycle.
       A switch changes the ASID in the cycle of its pulse.
   * - APB4
     - Setup and access phases with the usual handshake. Reads and writes
       report ``PSLVERR``.

Page tables give every ``(ASID, VPN)`` its own physical page, so a physical
line maps back to exactly one virtual line of an ASID. A page that a test
moves to another physical page no longer maps back from the old one, so a
request made with a stale translation is no page of the ASID. The memory
image holds what tests and traces write, and a fixed hash of the address
elsewhere.

Reference model
---------------

The model keeps the dependence table with two chains and old-chain marking,
the stamp counter, the chain-select bits with the empty-chain fallback, the
stride table (64 sets of 4 ways, LRU), the
512-entry link table with its hysteresis bit and four slots of four betas,
and the 16-entry observation buffer. It produces records, observations,
stride verdicts, link ops and their candidates in program order, and the
counters ``LOADS``, ``RECORDS``, ``DROP_RECORD``, ``OBS_RECOGNIZED``,
``LINKS_ALLOCATED``, ``DROP_OB_EXPIRE``, ``DROP_OB_PURGE``, ``OB_SUPERSEDED``
and ``RUNAHEAD``.
It also counts the chain-select flips it sends, and for the link ops since a
test last asked, the fewest and the most expected candidates that one op
formed.

Every expected candidate is given the outcome of the checks that depend on
nothing but its address, the page table of the current ASID, the ``CTRL``
enables and the translation level of its retire group: ``DROP_DISABLED``,
``DROP_XLAT_OFF``, ``DROP_NONCANON``, ``DROP_NULL``, ``DROP_FAULT`` (an
unmapped page included) or ``DROP_PERM``, taken in the order of the candidate
checks, or no drop. A change of the translation level seen within 16 cycles
of the last expected candidate makes these outcomes unsure for the test,
because candidates of the old level may still be in flight.

A candidate is *expected* when its existence does not depend on timing the
specification leaves free, and *allowed* otherwise. Expected candidates are
kept as a multiset and each can match one request. Allowed candidates form a
set. The split is:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Source
     - Expected or allowed
   * - Direct
     - Expected, except when the op allocates run-ahead (suppression starts
       when a run-ahead word returns) or lies in the self-link line while a
       hop chase may be active. Those are allowed.
   * - Stride
     - Expected at the model's D limit when the entry's run-ahead flag has
       not changed and no context switch has come in the last 8 cycles, the
       eligibility of the entry's previous record is known the same way, and
       the D limit has not changed within 16 cycles of the record. Otherwise
       allowed, for every ``D`` from 1 to 16.
   * - Run-ahead
     - Allowed: value reads at ``a + K * stride`` for ``K`` from 1 to 16, and
       each predicting slot's ``alpha * v + beta`` on the word read there.
       The read at ``a + stride`` and its slots' prefetches are also needs,
       at any K (see `Chase needs`_).
   * - Hop chase
     - Allowed: the chain of value reads from the self-link candidate, up to
       64 nodes or the first repeated address, and the other slots' candidates on
       each word. The read of the self-link candidate and the other slots'
       prefetches on its word are also needs.

Requests match on type, virtual line and ``pf_id``, and a value read matches
on its line only. A stride ``pf_id`` is compared with its way, which checks
the replacement order of the stride table at the ports.

A direct candidate of a link that the model's accuracy monitor has disabled
is expected with the outcome ``DROP_DISABLED``. The link check is taken to
come within 64 cycles of the op, so a direct candidate whose link is
disabled or enabled again within that time is allowed only.

Accuracy monitor in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model keeps the accuracy monitor of ``interface.rst`` and ``acc.rst``:
the 64-entry link table with its windows of 16 issues, settle time,
verdicts against ``THRESH.LINK_THRESH``, ``REENABLE`` and replacement, and
the global epochs of 512 prefetch issues with the K and D limits. It is fed
with what the testbench sees and drives, in cycle order: every prefetch that
transfers on ``m_l2_req``, every feedback event on ``s_fb_l1`` and
``s_fb_l2`` outside reset, and every register write. A change takes effect at
the cycle that ``interface.rst`` states for it. The D limit of a stride
record is the model's limit in the record's cycle, and the K limit of a
run-ahead op is used by the chase needs below.

An issue of a link without an entry takes the lowest-numbered free entry, or
else the first idle entry at or after a round-robin pointer, which then moves
past it. An entry is idle as ``interface.rst`` defines it: open, with two
epoch ends counted since it was taken, its link last issued or its window
last started, an epoch end in the cycle of that event not counted. Entry
numbers are not seen at the ports, so when several entries are idle the
model's choice among them can differ from the RTL's.

The stride table follows ``interface.rst`` record by record in retire order.
Every record looks up its own PC in the whole table, so every record has a
verdict. A miss takes the lowest-numbered invalid way of its set, or else its
least recently used way, and every record makes its way the most recently
used. The target is ``a + D * stride``, or ``D`` lines from ``a`` in the
stride's direction for a stride shorter than a line, and the previous record
targeted the target less the stride. An eligible record produces its target
unless the previous record of the entry was eligible with the same ``D`` and
targeted the same line. The
model keeps, per load PC, the records, the stride-confident verdicts, the
expected stride candidates and those matched by a request, and the run-ahead
ops and value reads matched to them.

The link op follows the rules of ``link.rst``. An op sees the observations of
older lanes of its own group and of earlier groups. It takes the
observations whose producer stamp equals the entry's last-value stamp, its
self-observation first and then the buffer's, newest first, four at most, so
newer observations of the producer never crowd out the instance it applies.
Every visible observation of the producer leaves the buffer, and those not
applied count as purged. An op that misses its tag purges them all and its
self-observation too, whether it allocates the entry or clears its
hysteresis bit. Only one consumer without a slot takes a slot in one op. A
``beta_i`` outside the 48-bit signed range is a mismatch like any other:
``Q`` decrements and the beta is marked unusable, so it matches nothing until
a usable ``beta_i`` replaces it, and a slot whose best beta is unusable does
not predict. A slot taken in the op does not predict. The chain-select bit flips when an applied
observation of an existing slot leaves all four ``Q`` at 0.

The ops of a group run before the group's observations are written to the
buffer, because an op frees its producer's observations before the
observations written in the same cycle. A full buffer therefore expires an
observation only after those ops have taken theirs. An observation of the
older lane that the younger lane's op takes or purges is never written,
which in the RTL holds for an op that bypasses its queue. An op
that waits in its bank queue is still taken at once, although the RTL frees
its observations only when it runs, so with a full buffer and a queue backlog
the model can expire fewer observations than the RTL (``known_issues.rst``).

A written observation first replaces an entry of the same producer instance
and consumer. Otherwise, when the buffer already holds four observations of
its producer instance (hash and stamp), the oldest of them is superseded
(``OB_SUPERSEDED``), and otherwise a full buffer expires its oldest entry
(``DROP_OB_EXPIRE``). The two observations of a group are written in lane
order.

Observations lost at a context switch depend on when the queued ops of the
old generation run, so the model times the ops of each bank. The oldest
integer record of a bank in a group runs at once (its cycle 2 is cycle 2 of
the group) when every earlier op of the bank has had its cycle 2 by cycle 1
of the group. Every other op runs from the queue, at the earliest in cycle 4
of its group and one cycle after the previous op of its bank. Queue overflow
is not modelled, so these times hold only while ``DROP_LINK_QUEUE`` is 0.
Buffer entries that a model op took while the RTL op is still to run are kept
with that op's cycle. At a switch these and the model's remaining entries
(which no op of the old generation takes) become the stale entries, oldest
first. An entry is freed in its op's cycle 2. When a new observation grows
the buffer to 16 entries, counting the stale entries and the entries of
queued new ops, the oldest stale entry gives way, and a later switch frees
every stale entry. Either loss counts as ``DROP_OB_EXPIRE`` when the entry's
op has not yet run, and is uncounted otherwise.

Chase needs
-----------

For each producer op the model also lists the requests the chain tracker
owes for it, computed from the same memory image as the L2 model. These
*needs* are checked against the requests seen, not matched one to one,
because the specification leaves free how far ahead of its producer a chase
runs, and whether a read is sent, served from the value buffer, coalesced
with a read in flight or dropped as a duplicate.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Need
     - Made by
     - Met by
   * - Hop read
     - Every op of a self-link producer that is not stride-confident and
       whose self-link slot predicts, with ``CTRL.HOP_EN`` set
     - A value read of the line of the self-link candidate, which is the node
       the producer loads next
   * - Hop consumer
     - Each other predicting slot of such an op, on the word of that node,
       except in the line of the read after it and one per line
     - A prefetch of the line of ``alpha * v + beta`` with the slot's
       ``pf_id``
   * - Run-ahead read
     - Every run-ahead op, at any K
     - A value read of the line of ``a + stride``
   * - Run-ahead consumer
     - Each predicting slot of such an op, on the word at ``a + stride``
       with the load's funct3
     - A prefetch of the line of ``alpha * v + beta`` with the slot's
       ``pf_id``

No need is made while ``CTRL.EN`` is 0 or translation is disabled, or for an
address that fails a check independent of timing (non-canonical, null page,
a read crossing its 8-byte word, unmapped, fault, or a page without R, U and
cacheable), so those drops are never taken as excuses.

A need is met when one of these holds:

* A request of its kind for the line was accepted within the 4,096 cycles
  before the op's retire cycle.
* At the op's retire cycle a read's line is among the last four lines the
  L2 returned (the value buffer) or was put in the filter window (the last
  64 requests, as the scoreboard counts them) by a value read, or a
  consumer prefetch's line is in the filter window.
* A request of its kind for the line is accepted within 512 cycles after
  the op for a read, or 768 cycles for a consumer prefetch.

A read need is met by value reads only: its entry's own read, a read of the
same line that it joins while outstanding, a line in the value buffer, the
read of an entry that ran ahead, or an earlier value read of the line still
in the filter window, which ends a chase on a cyclic list. A prefetch of its
line does not meet it, before or after the op, because a prefetch gives the
chain tracker no value and the consumer prefetches on that value are then
never made. A consumer need, by contrast, is met by any earlier request of
its line, since the filter drops its prefetch as a duplicate of that
request.

A consumer prefetch is of its kind when it is a prefetch to the L2 with the
slot's ``pf_id``. The direct candidate of the same slot carries the same
``pf_id`` but goes to the L1 (``CTRL.L1_EN`` set), so it excuses the need
only through the filter rule below. A run-ahead read made by an earlier op at a K above 1 meets the
need through the lookback, as the read of ``a + stride`` for a K of 1 meets
it after the op.

A need that is not met is then tested against the endings of its own chase
that the ports show:

* Filtered, for a consumer prefetch only: another request of its line was
  accepted no later than 16 cycles after the L2 returned the line of its
  word and was one of the 64 requests before that answer, or no later than
  16 cycles after the op's retire cycle when the value buffer held the line
  of its word then (the word comes from the buffer, not with an answer), or
  its word's
  read met an earlier value read in the filter at the op's retire cycle
  (line put in the filter window by a value read and not in the value
  buffer), so that no word came.
* Errored: the L2 answered the line of the need, or of its word, with an
  error.
* Disabled: the model's accuracy monitor had the consumer's link disabled
  at some cycle from 4,096 cycles before the op to the end of its window.
* Behind, for hop needs (below).

Needs tested this way are reported by outcome and not counted as unmet.

A *walk read* of a producer is a value read of the line of a hop need that
the producer made within the 512 cycles before the read was accepted. A
hop read that is not met is *behind* when the op's retire cycle lies within
a busy interval of its producer. A busy interval runs from 64 cycles before
a walk read to 64 cycles after it (the L2 model's longest latency plus 24),
and it starts 64 cycles before the previous walk read instead when the two
were accepted at most 512 cycles apart. The chase is then working on nodes
the producer has already loaded, and the rules let the producer pass nodes
meanwhile, because an op that finds the chase with ``hops`` at 0 is not
compared and its grant does nothing. A need that is behind is reported and
not counted as unmet.

At the end of the test the unmet needs are turned into the counted endings
they call for. The needs of one op are taken together, because an allocation
lost to a full tracker (``DROP_CHASE_FULL``) or a value read that is lost
takes the read and every consumer prefetch of the entry with it. While none
of the op's consumer prefetches has issued, its unmet needs call for one
ending. Once one has issued while the op's read need is met, the entry had
its word, and each other unmet need of the op calls for its own ending. An
op whose read need is unmet had no word from a value read, so a prefetch of
its consumer's line came from another instance whose target shares the line,
and its unmet needs call for one ending as before.

The run-ahead ops of one producer at one stride, with no other op of the
producer between them, form a run, and the needs are grouped per run as
well. An entry reads ``a + K * stride``, so the first op of a run leaves the
instances up to ``K - 1`` ahead of it unread, and every step up of K skips
one instance. A run may therefore leave as many ops with nothing met as the
model's K limit at its first op less one, plus every later rise of the K
limit during the run. Only the ops of a run beyond that call for endings.

The endings called for must not exceed the sum of ``CHASE_OFFWALK`` and the
drops that depend on timing or state and that no port ties to one chase:
``DROP_CHASE_FULL``, ``DROP_QUEUE_VREAD``, ``DROP_QUEUE_CHASE``,
``DROP_STALE``, ``DROP_MISSQ``, ``DROP_TIMEOUT``, ``DROP_TLB_STALE``,
``DROP_WITHDRAW``, ``DROP_ORT_FULL``, ``DROP_CHASE_EVT`` and
``DROP_VBUF_FULL``. These counters do not say which chase they belong to, so
this part of the check is an aggregate over the test. No counter in it is
also tied to single needs. ``DROP_FILTER``, ``DROP_L2_ERR`` and
``DROP_DISABLED`` are not in it. A filter drop that ends a chase is tied to
its need: a read need whose line a value read holds in the filter window is
met, a consumer need is filtered when another request of its line came
first or its word's read met such a value read, and a hop chase cut at the
filter excuses the needs after the cut (below). A value read that meets only
a prefetch of its line issues (``interface.rst``), so such a drop excuses
nothing. An error answer is tied to the needs of its line and word, and to
the later hop needs of a producer whose walk it hit, and the model knows
which links are disabled.

The ``RESULT`` line of the check also gives how many of the endings called
for belong to ops whose unmet read had its line requested by a prefetch
within the lookback or the need's window. It shows a value read lost to a
prefetch of its line in the filter, and it excuses nothing.

A filter drop on an earlier value read of the node's line, or an error
answer, ends a hop chase before the reads of the nodes after it. A hop read
need whose line a value read put in the filter window (not in the value
buffer, with no read of it in the lookback), or that was errored or fell in
such a cut, marks its producer's chase as cut, and the hop needs of that
producer from 512 cycles before the cut to the end of their window count
as filtered. A hop read that meets a prefetch of its line in the filter
does not cut the chase, so the needs after it are checked as usual. Needs still open at a context switch, a TLB
flush or a reset are set aside and reported, because the event ends the
chases they belong to.

K must step up when a producer instance retires while its own run-ahead
read is still waiting. An op of a run is *late* when a value read of its
own line was accepted from 64 cycles before to 8 cycles after its retire
cycle and not answered by 8 cycles after it. An op whose line differs from
the previous op's is *read ahead* when the value read of its line was
accepted no later than two cycles after the previous op retired, which only
an entry of a K of 2 or more can do, since at a K of 1 the previous op makes
that read. From 64 cycles after a run's first late op, a run of at least
8 such line-crossing ops, all at a K limit of 8 or more and none read
ahead, stayed at a K of 1, and each of its late ops must then have lost its
chase event: their number must not exceed ``DROP_CHASE_EVT``.

The bounds follow from the chase rules:

* The lookback of 4,096 cycles is the entry lifetime. A chase still alive at
  the op made its reads within that time. One that has ended lets the op's
  own allocation start a new chase, which reads the node after the op.
* The forward windows are two and three ``CHASE_TIMEOUT`` periods. A read
  may wait for the answer to its chase's previous read and then for its own
  translation and queueing, and a consumer prefetch also waits for the
  answer to its read. A longer wait ends the entry with ``DROP_TIMEOUT``.
* A chase behind its producer reads one node per answer while the producer
  may pass many, and each of its reads waits at most one ``CHASE_TIMEOUT``
  for the previous answer and one for its own translation and queueing.
  Walk reads closer than two periods are therefore one chase at work, and
  an op that arrives when no chase is working on the walk must start or
  restart one that reads its own node.
* One ``CHASE_OFFWALK`` excuses one need. When the behind chase sends its
  next read, the producer's next op compares with it, finds it off the
  walk, and restarts the chase from its own value, so the node loaded by
  the op before may be left unread outside any busy interval.

The check cannot be weaker without passing a chase that issues nothing,
since such a chase leaves every need unmet with no counted ending, or one
that keeps walking a list its producer has left, whose reads are not walk
reads. A chase that stays behind its producer within these bounds passes,
and how much of each walk it reads ahead is measured by the timing replay
instead (covered misses). It cannot
be stronger without fixing what the specification leaves free: a chase that
runs ahead and one restarted behind its producer, and a read that is sent and
one that is served from the value buffer, meet the same needs.

Completeness figures
~~~~~~~~~~~~~~~~~~~~

The table gives, for each test whose needs leave endings to count, the
counted endings that its unmet needs call for, the endings counted in the
aggregate, how many of the endings called for belong to ops whose read had
its line requested by a prefetch, and whether the completeness check
passes. The figures are of ``make test-top-<name>`` and
``make test-timing-<trace>`` on the RTL of this release (``7d1a6b9``),
seed 7. Every other top-level and timing test leaves no need unmet.
``timing_spmv8`` passes this check and fails its coverage floor
(``known_issues.rst``).

.. list-table::
   :header-rows: 1
   :widths: 30 18 16 20 16

   * - Test
     - Endings called for
     - Counted
     - Of them on reads after a prefetch
     - Check
   * - ``backpressure``
     - 318
     - 1,093
     - 8
     - pass
   * - ``chase_timeout``
     - 465
     - 540
     - 0
     - pass
   * - ``drop_cand_queue``
     - 67
     - 67
     - 0
     - pass
   * - ``drop_chase_evt``
     - 543
     - 805
     - 0
     - pass
   * - ``drop_chase_full``
     - 97
     - 97
     - 0
     - pass
   * - ``drop_vbuf_full``
     - 5
     - 14
     - 0
     - pass
   * - ``kernel_colscan``
     - 884
     - 1,891
     - 0
     - pass
   * - ``kernel_isort``
     - 0
     - 5
     - 0
     - pass
   * - ``kernel_spmv``
     - 0
     - 42
     - 0
     - pass
   * - ``kernel_spmv8``
     - 0
     - 97
     - 0
     - pass
   * - ``kernel_spmv8_rows``
     - 0
     - 98
     - 0
     - pass
   * - ``one_bank_loop``
     - 8
     - 304
     - 0
     - pass
   * - ``page_cross``
     - 0
     - 11
     - 0
     - pass
   * - ``reset_read_reserved``
     - 24
     - 46
     - 0
     - pass
   * - ``reset_traffic``
     - 146
     - 221
     - 16
     - pass
   * - ``runahead_shared_line``
     - 9
     - 35
     - 0
     - pass
   * - ``runahead_split_line``
     - 10
     - 36
     - 0
     - pass
   * - ``runahead_stride_line``
     - 0
     - 0
     - 0
     - pass
   * - ``switch_inflight``
     - 0
     - 158
     - 0
     - pass
   * - ``switch_traffic``
     - 34
     - 443
     - 0
     - pass
   * - ``timing_colscan``
     - 1,154
     - 1,731
     - 0
     - pass
   * - ``timing_cyclic_lists``
     - 16
     - 4,284
     - 0
     - pass
   * - ``timing_index_wrap``
     - 0
     - 44
     - 0
     - pass
   * - ``timing_isort``
     - 0
     - 2
     - 0
     - pass
   * - ``timing_list``
     - 14
     - 3,933
     - 0
     - pass
   * - ``timing_noncanonical``
     - 1
     - 478
     - 0
     - pass
   * - ``timing_null_lists``
     - 820
     - 3,302
     - 0
     - pass
   * - ``timing_rand_values``
     - 13
     - 73
     - 0
     - pass
   * - ``timing_spmv``
     - 2
     - 30
     - 0
     - pass
   * - ``timing_spmv8``
     - 0
     - 48
     - 0
     - pass
   * - ``timing_spmv8_rows``
     - 0
     - 58
     - 0
     - pass
   * - ``timing_supervisor``
     - 15
     - 2,126
     - 0
     - pass
   * - ``timing_tree``
     - 3
     - 7,236
     - 3
     - pass
   * - ``trace_cyclic_lists``
     - 1,473
     - 3,126
     - 0
     - pass
   * - ``trace_index_wrap``
     - 0
     - 431
     - 0
     - pass
   * - ``trace_noncanonical``
     - 470
     - 909
     - 0
     - pass
   * - ``trace_null_lists``
     - 148
     - 3,994
     - 0
     - pass
   * - ``trace_rand_values``
     - 0
     - 439
     - 0
     - pass

Unlimited model
---------------

The unlimited model follows "Modeling load address behaviour through
recurrences", sections II and III.B, on the same retire stream. The
dependence table keeps two chains per register, each carrying the producer
PC, a sequence number and the value the producer instance read, so a consumer
is always paired with the instance that fed it. The link table is keyed by
producer and consumer PC with no limit, there is no observation buffer and
every user load is a record. Betas are exact. A consumer load instance
belongs to the L set when its address matched a beta whose ``Q`` was 2 or 3
before the update. Coverage is ``OBS_RECOGNIZED`` over the size of the L set.

A table of four consumers per producer cannot hold every link of the L set.
The kernel tests give the part of the L set that lies beyond the best four
consumers of each producer, where a producer's consumers are ranked by the
members of the L set they recognized. The ranking is taken over the whole
trace, so a table that replaces consumers over time can still recognize some
members beyond it.

.. list-table:: L set beyond four consumers per producer (``make test-top-kernel_<name>``)
   :header-rows: 1
   :widths: 16 16 20 20 28

   * - Kernel
     - L set
     - Beyond four consumers
     - Producers with more than four
     - Consumer links beyond four
   * - ``spmv``
     - 15,437
     - 0 (0.0%)
     - 0
     - 0
   * - ``spmv8``
     - 16,552
     - 0 (0.0%)
     - 0
     - 0
   * - ``spmv8_rows``
     - 16,936
     - 288 (1.7%)
     - 1
     - 12
   * - ``colscan``
     - 24,558
     - 0 (0.0%)
     - 1
     - 2
   * - ``list``
     - 24,564
     - 0 (0.0%)
     - 0
     - 0
   * - ``tree``
     - 34,831
     - 112 (0.3%)
     - 1
     - 2
   * - ``hash``
     - 26,512
     - 0 (0.0%)
     - 0
     - 0
   * - ``isort``
     - 20,465
     - 0 (0.0%)
     - 0
     - 0
   * - ``stride``
     - 0
     - 0
     - 0
     - 0

Observation limit per producer instance
---------------------------------------

The buffer keeps four observations of one producer instance because an op
applies at most four, the newest first. This is checked to lose nothing. The
model trains two further link tables from its own records, both with an
unbounded buffer (``dv/model/mpf_ob_shadow.c``). The first keeps every
observation, the second supersedes the oldest of an instance's four as the
sized buffer does. Both run the sized model's own op and buffer writes
(``link_step``, ``link_train`` and ``ob_insert``), with the buffer size and
the limit per instance as parameters, and neither sends chain-select flips
back. After every op the observations the op applied (by identity) and the
op's entry are compared, and at the end the whole table. An op applies
only observations of one instance, at most four and the newest first, and
the limit keeps the four newest of every instance, so it never removes an
observation that an op applies. The kernel tests turn the check on and
fail on any difference, and ``MPF_MODEL_OB_CHECK`` turns it on for any test.

.. list-table:: Unbounded buffer with and without the limit (``make test-top-kernel_<name>``)
   :header-rows: 1
   :widths: 16 14 14 18 18 20

   * - Kernel
     - Ops
     - Superseded
     - Ops applying other observations
     - Ops leaving another entry
     - Entries differing at the end
   * - ``spmv``
     - 16,718
     - 0
     - 0
     - 0
     - 0
   * - ``spmv8``
     - 16,568
     - 0
     - 0
     - 0
     - 0
   * - ``spmv8_rows``
     - 17,591
     - 29,056
     - 0
     - 0
     - 0
   * - ``colscan``
     - 24,571
     - 2
     - 0
     - 0
     - 0
   * - ``list``
     - 12,287
     - 0
     - 0
     - 0
     - 0
   * - ``tree``
     - 19,136
     - 0
     - 0
     - 0
     - 0
   * - ``hash``
     - 18,595
     - 0
     - 0
     - 0
     - 0
   * - ``isort``
     - 20,475
     - 0
     - 0
     - 0
     - 0
   * - ``stride``
     - 0
     - 0
     - 0
     - 0
     - 0

The limit is exercised on ``spmv8_rows``, where each ``row_ptr`` instance
has 16 consumers, and twice on ``colscan``. No op applied other observations
and no entry differed on any kernel. The figures are those of the model,
which does not depend on the RTL, and they were taken on the RTL of this
branch.

Scoreboard
----------

Every request transferred on ``m_l2_req`` must satisfy all of:

* its physical line is a page of the current ASID (or of the previous one in
  the cycle of a switch only, when the head of the output queue can still
  transfer) whose page has R, U and cacheable and no fault,
* it matches an expected or allowed model candidate of the current context,
  with the previous context accepted only in the cycle of a switch (the
  model's ``mpf_model_min_epoch``),
* within the previous 64 requests, counting two withdrawn entries for each
  switch or flush, a prefetch's line was not requested and a value read's
  line was not value-read (the rule of ``interface.rst``, Filter and output
  queue),
* a value read tag is not in use by a read the L2 has not answered,
* it did not transfer after the first edge at which ``s_ctx_xlat_en`` is
  low, nor up to the second edge after it is high again (``interface.rst``,
  translation disabled).

The request payload must hold until the transfer, and ``m_l2_req_valid``
may fall without a transfer only within four cycles of a switch or flush, or
at the second edge with ``s_ctx_xlat_en`` low. No request whose line is a
page of the previous ASID only may be presented after the cycle of a switch.
Every walk must carry the current ASID (the previous one only in the cycle of
a switch) and differ in VPN from the other outstanding walk. A waiting walk
must hold its ASID, and a walk waiting in the cycle of a switch must be gone
in the next cycle, as must every walk with the previous ASID. While ``rst_n``
is low every valid and ready output must be low, and outside reset both
response readies must be high. A watchdog fails the test after 4,000 cycles without a
retire, transfer, answer or register access (20,000 for trace tests).

At the end of a test the testbench waits until the retire queue is empty, no
answer is pending and both request channels have been idle for 400 cycles,
then reads every counter over APB and checks:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Counter
     - Rule
   * - ``LOADS``, ``RECORDS``, ``DROP_RECORD``
     - Equal to the model.
   * - ``ISSUE_PF_L2``, ``ISSUE_PF_L1``, ``ISSUE_VREAD``
     - Equal to the transfers seen.
   * - ``USEFUL_L1``, ``USEFUL_L2``
     - Equal to the feedback sent outside reset.
   * - ``WALKS``
     - Equal to the walks seen.
   * - ``DROP_RSP_UNMATCHED``, ``DROP_TLB_UNMATCHED``
     - At least the answers that match no live request: injected answers,
       answers to requests accepted before a reset, answers after a switch
       to requests accepted up to its cycle, and walk answers from the
       cycle of a flush on to walks accepted before it.
   * - ``OBS_RECOGNIZED``, ``LINKS_ALLOCATED``, ``DROP_OB_EXPIRE``,
       ``DROP_OB_PURGE``, ``OB_SUPERSEDED``
     - Equal to the model when the test asks for it and neither side lost an
       op or an observation (``DROP_LINK_QUEUE`` and ``DROP_OB_EXPIRE`` are
       0). A superseded observation is not a loss, because the op would not
       have applied it.
   * - Chase needs
     - Unmet needs at most the counted endings of `Chase needs`_.
   * - Candidate drops
     - Let *D* be the sum of the candidate drop counters (``DROP_QUEUE_*``,
       ``DROP_STALE`` to ``DROP_FILTER``, ``DROP_TLB_STALE``,
       ``DROP_WITHDRAW``, ``DROP_ORT_FULL``), *M* the expected candidates not
       issued, *A* the allowed-only candidate events, *L* the lost link ops
       (``DROP_LINK_QUEUE``) and *cmin*, *cmax* the fewest and most expected
       candidates of one model op. Then *M* must lie between *D* + *cmin* x
       *L* - *A* and *D* + *cmax* x *L*. A test with no allowed candidates
       and no lost op checks *M* = *D*.
   * - ``DROP_DISABLED``, ``DROP_XLAT_OFF``, ``DROP_NONCANON``,
       ``DROP_NULL``, ``DROP_FAULT``, ``DROP_PERM``
     - Each equal to the model's outcome count when nothing can come before
       these checks: no allowed-only candidate, no switch or flush, no
       queue, stale, miss-queue, TLB-stale, withdrawal or lost-op drop, no
       link disabled by the accuracy monitor (``DROP_DISABLED`` equal to the
       model) and no unsure level change. The ``RESULT`` line says whether
       the comparison was made.

Every value read is answered because the end-of-test drain waits for the L2
model to deliver all answers, and the watchdog fails the test if the DUT does
not take them.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and checks beyond the scoreboard
   * - ``same_cycle_raw``
     - Producer, ALU op and consumer of one register in one group, 40 times.
       ``OBS_RECOGNIZED`` and the model's direct candidates equal the hand
       count of 35.
   * - ``four_lane_chain``
     - Load, shift, add with an older load's chain, dependent load in four
       lanes of one group. ``OBS_RECOGNIZED`` equals the hand count.
   * - ``beta_wrap``
     - Three links whose beta lies just inside, just below and just above the
       48-bit range. Only the first is recognized (hand count) and three links
       are allocated.
   * - ``page_cross``
     - Index link over 16 pages with faulting, U=0, uncached and unmapped
       pages, and a misaligned run-ahead producer. ``DROP_FAULT``,
       ``DROP_PERM`` and ``DROP_CROSS`` are counted and at least 10 walks
       are made.
   * - ``noncanon_null``
     - A trained pointer link fed null, non-canonical and overflowing values.
       ``DROP_NULL`` is 10 and ``DROP_NONCANON`` is 20.
   * - ``dropped_producer``
     - Producer records dropped as third loads, and a consumer retiring
       after the next producer instance has trained. ``DROP_RECORD`` equals
       the hand count and training equals the model.
   * - ``one_pc_loop``
     - ``ld``, ``addi``, ``bne`` loop at 1.33 loads per cycle. No stride or
       link queue drops, and stride prefetches keep pace.
   * - ``one_bank_loop``
     - Two index links with all four load PCs in bank 0 at two loads per
       cycle. No link or stride queue drops.
   * - ``switch_traffic``
     - Index loop under four ASIDs with three switches in retire groups and
       two flushes, walks in flight. Requests issue after the last switch.
   * - ``reset_traffic``
     - Reset alone in mid-traffic with ASID 5 and walks and reads in flight.
       Old answers are presented from the first cycle after reset and
       counted as unmatched, and walks after reset carry ASID 5.
   * - ``first_cycle``
     - Retire, switch, flush, both feedback ports, an APB read and L2 and TLB
       answers in the first cycle after reset. All take effect (``STATUS``
       generations, ``USEFUL_*``, ``LOADS``, unmatched counters, ``ID``).
   * - ``priv_perm``
     - Supervisor producers with user values, links into U=0 and uncached
       pages, and trained links with translation disabled. Nothing issues,
       ``DROP_PERM`` and ``DROP_XLAT_OFF`` are counted.
   * - ``backpressure``
     - Index loop and list walk with 40% L2 ready, 30% TLB ready, 10% L2
       errors, faulting pages, 5 to 60 cycle walks and injected unmatched
       answers. ``DROP_L2_ERR`` and ``DROP_FAULT`` are counted.
   * - ``switch_inflight``
     - Switch while value reads are in flight, with answers returning after
       it, then traffic in the new ASID.
   * - ``chase_timeout``
     - L2 and TLB ready held low for over 700 cycles under run-ahead and hop
       traffic. ``DROP_TIMEOUT`` is counted and the block drains.
   * - ``list_walk``
     - 100-node list, 16-byte nodes, next at +0 and value at +8, one node
       retired every 150 cycles. Value reads run 7 to 9 nodes ahead of the
       retiring producer and ``HOPS`` is counted.
   * - ``list_cyclic``
     - 24-node cyclic list walked for 150 steps. The filter ends the chase
       (``DROP_FILTER``) and no line repeats in the window.
   * - ``list_null``
     - 40-node null-terminated list. The chase ends at the null page
       (``DROP_NULL``).
   * - ``noise``
     - 10,000 user loads over 64 PCs at random addresses in 1 MiB of mapped
       pages, with ALU operations between them. A value is a pointer into
       the mapped pages (35%), an index below 1,024 (30%), a recent load's
       address within 256 bytes (30%) or raw 64 bits (5%), so no load address
       is a linear function of any value. Fewer than 1 prefetch per 1,000
       loads.
   * - ``latency``
     - One producer of a trained link with a warm micro-TLB. The cycles from
       ``s_ret_valid`` to ``m_l2_req_valid`` for its candidate are printed and
       must be 6 or fewer.
   * - ``apb_regs``
     - Reset values, clamping of ``LIMITS``, ``PSLVERR`` on writes to
       read-only and unmapped addresses, counting and ``CNT_CLEAR``.
   * - ``four_loads``
     - Groups of four user loads, groups of three, and groups with a
       supervisor load in lane 0. The load feeding one consumer is the second
       user load of its group in odd iterations and the fourth in even ones.
       ``LOADS``, ``RECORDS`` and ``DROP_RECORD`` equal the hand count,
       ``DROP_OB_PURGE`` equals the model, and ``OBS_RECOGNIZED`` exceeds what
       the lane-0 producer alone can reach, which needs the dropped loads'
       register writes.
   * - ``withdraw``
     - A prefetch and a value read wait at ``m_l2_req`` with ready low when a
       switch comes, and ``DROP_WITHDRAW`` rises by 2. Then 18 switches and
       18 flushes each come after one producer op of a hop chase made with
       the L2 held. ``m_l2_req_valid`` falls at every event, and
       ``DROP_WITHDRAW`` at a switch (``DROP_TLB_STALE`` at a flush) rises by
       the reads that the reference walk check (below) leaves in the output
       queue. No line from before an event issues after it, every walk after
       an event issues value reads, and no chase times out after the flushes.
       ``DROP_ORT_FULL`` is 0.
   * - ``reset_request``
     - Reset while a prefetch waits at ``m_l2_req`` with ready low and a value
       read is outstanding at the L2. Outputs are low in reset, loads and an
       APB read in the first cycle after it are taken, the old answer is
       counted as unmatched, no line from before the reset issues, and a new
       link trains and prefetches.
   * - ``stride_table``
     - Stride source only, ``D = 4``, 300 rounds of 40 loads in 40 sets with
       strides from -72 to 4096, three hot loads of one set beside three cold
       ones that take turns in its fourth way, and one load retired twice per
       group. The stride prefetches are also counted by hand from the update
       rule (the fifth record of a load is its first confident one, cold loads
       are never confident because least recently used replacement evicts
       them), and both the model's expected count and the issued prefetches
       plus the candidate drops must equal it. The strides of 8, 16, 24 and
       -8 bytes are shorter than a line and count ``D`` in lines.
       ``OB_SUPERSEDED`` equals the model and the per-PC check of the kernels
       below passes for all 44 strided loads.
   * - ``stride_reset``
     - The rounds of ``stride_table`` with ``D = 8``, a reset when about half
       of 100 rounds have retired, with the rest of them discarded, and all
       300 rounds again from the first cycle after reset under the reset
       values of ``CTRL`` and ``LIMITS``. The table must start empty, so the
       same hand count (``D = 4``) and checks apply to the rounds after the
       reset.
   * - ``stride_switch``
     - The rounds of ``stride_table`` with a context switch after 150 of
       them, to a second ASID with the same virtual pages. The table is kept,
       so every load stays confident across the switch, and the scoreboard
       checks the stride candidates of the first records after it.
   * - ``drop_pf_l1``
     - A trained pointer link with a consumer 30 cycles behind its producer,
       first with ``CTRL.L1_EN`` set and then clear. Prefetches to the L1 and
       then to the L2 equal the model's direct candidates, and
       ``USEFUL_L1`` and ``USEFUL_L2`` equal the prefetched lines.
   * - ``drop_addr``
     - A pointer link fed pointers into faulting, unmapped, U-less, C-less
       and R-less pages, the null page and two non-canonical ranges, then
       with translation off and then with ``CTRL.EN`` clear. The six outcome
       counters equal the model.
   * - ``drop_xlat_wait``
     - Four prefetches wait at ``m_l2_req`` and its input with the L2 not
       ready when ``s_ctx_xlat_en`` falls. ``m_l2_req_valid`` must be low at
       the second edge with the level low, nothing transfers after the L2 is
       ready again, and every candidate is counted.
   * - ``drop_link_queue``
     - Eight trained producers, each with two consumers, all in bank 0, then
       a burst of 320 producer ops at two per cycle. Every burst op forms two
       direct candidates (model), and the missing candidates equal the
       counted drops plus two per ``DROP_LINK_QUEUE``. ``DROP_QUEUE_DIRECT``
       is reached.
   * - ``drop_ob_expire``
     - Five producer instances per round, four with four consumers and one
       with two, eighteen observations before the next round's ops.
       ``DROP_OB_EXPIRE`` (at least two per round after the first in the
       model),
       ``DROP_OB_PURGE``, ``OB_SUPERSEDED``, ``OBS_RECOGNIZED`` and
       ``LINKS_ALLOCATED`` equal the model.
   * - ``drop_flip``
     - Four producers in bank 0, each read by four consumers at unrelated
       addresses, so the four ops of a round send sixteen flips in four
       cycles. ``DROP_FLIP`` is at least 1 and at most the model's flips, and
       training equals the model.
   * - ``drop_chase_full``
     - A run-ahead producer with 200-cycle answers, its loads alone in the
       stride training cache. ``RUNAHEAD`` plus ``DROP_CHASE_FULL`` equals
       the model's run-ahead ops.
   * - ``drop_chase_evt``
     - Twelve run-ahead producers over both banks with ``K`` held at 1 and
       answers after 36 to 40 cycles, so every op is late and about two
       thirds of the allocations find the tracker full. ``DROP_CHASE_EVT``
       is at least 1, and the chase needs pass with each lost allocation
       taking its read and consumer prefetches.
   * - ``drop_ort_wait``
     - Two producers read one physical array through two virtual aliases, so
       the second value read of each line waits on the first one's read
       table entry. Both issue their chase prefetches, no line is read twice,
       ``DROP_FILTER`` and ``DROP_VBUF_FULL`` are 0, and the ends of the
       run-ahead entries add up (below).
   * - ``drop_vbuf_full``
     - Five aliased producers, so that every answered line has five words to
       deliver, and six lines held at the L2 and then answered in six
       cycles. ``DROP_VBUF_FULL`` is at least 1 and the ends add up.
   * - ``drop_cand_queue``
     - One run-ahead producer with 30% L2 errors, then the request channel
       stalled while answers return, then answers held 400 cycles. The ends
       add up, ``DROP_L2_ERR`` equals the error answers, and
       ``DROP_QUEUE_CHASE``, ``DROP_TIMEOUT`` and ``DROP_ORT_FULL`` are
       reached.
   * - ``drop_cross``
     - A run-ahead ``lw`` at byte 6 of its word. ``DROP_CROSS`` equals
       ``RUNAHEAD`` and no value read issues.
   * - ``drop_stale``
     - A pointer link with 24 context switches between two ASIDs of one
       layout, each right behind producer ops. The model has no allowed
       candidate, and the missing candidates equal the counted drops.
   * - ``switch_burst``
     - A list walked at two self-link ops per cycle, so that a bank queue is
       full, and six rounds each closed by 16 context switches in
       consecutive cycles, through an unmapped ASID to the other mapped one.
       No request of an op queued before a burst may issue after it, and
       ``DROP_LINK_QUEUE`` and ``DROP_STALE`` are reached.
   * - ``drop_queue_stride``
     - Eight strided producers over both banks with two consumers each, then
       a burst of producer ops at two per cycle with the accuracy thresholds
       set so that the limits never move. Four direct candidates a cycle
       starve the stride queue, and the counted drops lie between the
       missing candidates and those plus the first stride candidate of each
       producer, which alone the model allows.
   * - ``drop_chase_cycle``
     - A four-node cyclic list walked one node every 100 cycles. Every hop
       chase reads the four nodes and ends on the cycle, so ``HOPS`` equals
       four times ``CHASE_CYCLE``.
   * - ``drop_chase_offwalk``
     - A long list walked in seven runs of 20 nodes, one node every 150
       cycles, with a jump of 40 nodes between runs. ``CHASE_OFFWALK``
       equals the six jumps, and ``HOPS`` equals the value reads issued plus
       the counted drops.
   * - ``drop_chase_lifetime``
     - A 70-node walk at one node every 52 cycles. ``CHASE_LIFETIME`` is 1
       (the first chase's 64th read) and ``HOPS`` is at least 64.
   * - ``drop_stride_train``
     - From reset, five cycles of two stride misses on new PCs in distinct
       sets, then eight more rounds of the same PCs at a stride of 128 bytes.
       Every record trains its entry, so the model's stride candidates and
       the issued prefetches plus the candidate drops equal the hand count of
       five per PC, and ``OB_SUPERSEDED`` equals the model.
   * - ``ob_supersede``
     - Twelve instances of one producer, each read by eight consumers. The
       model supersedes four observations of every instance (48), and
       ``OB_SUPERSEDED``, ``DROP_OB_PURGE`` and ``OBS_RECOGNIZED`` equal the
       model with no training drop.
   * - ``ob_switch_loss``
     - Twice, a producer instance and its four consumers retire behind 44
       self-link ops at two per cycle into the same bank, then the next
       instance, whose op waits about 20 cycles in the queue, and a context
       switch. The first time a second switch follows in two cycles and frees
       the four stale observations. The second time four new producer
       instances with four consumers each fill the buffer, and the stale
       observations give way. ``DROP_OB_EXPIRE`` equals the model after each
       part (4, then 8 in all) and ``DROP_LINK_QUEUE`` is 0.
   * - ``self_obs_tag_miss``
     - Two self-link walks whose PCs share a link entry with different tags,
       first one alone, then taking turns, then the other alone. Every op that
       misses its tag with a self-observation (at least 20 in the model)
       clears the hysteresis bit or allocates, and ``DROP_OB_PURGE`` and
       ``LINKS_ALLOCATED`` equal the model.
   * - ``beta_out_of_range``
     - A producer with values stepping by 4 KiB and a consumer at the value
       plus 16, in retire groups of their own 12 cycles apart, trained to
       ``Q = 3`` over 20 instances, then one producer value of
       ``0xf1bbcdcba182093d`` so that the next observation's ``beta_i`` is
       out of range for every alpha. The consumer's register also carries an
       older load's chain, so that a chain-select flip would pair its later
       observations with that load. The model's ``Q`` of alpha 1 after the
       ops from the out-of-range value on is 3, 2, 1, 2 with the beta
       unusable after the second and 16 after the third, and the model sends
       no flip. ``OBS_RECOGNIZED`` equals the hand count of 22, and the
       prefetches to the L1 are exactly those of the ops that the hand count
       has predicting (5 to 19 and from 24 on).
   * - ``ob_stamp_select``
     - A producer and its consumer trained over eight instances, one more
       instance whose op runs, then four instances of the producer as the
       third user load of their groups (records dropped) each followed by its
       consumer, then the producer alone. Its op applies the observation of
       the instance its entry last saw and purges the four newer ones:
       ``OBS_RECOGNIZED`` rises by 1 and ``DROP_OB_PURGE`` by 4, in the model
       (hand count) and at the counters. A second producer does the same with
       three newer instances and its op's own self-observation of the older
       instance, so ``DROP_OB_PURGE`` rises by 3.
   * - ``stride_short``
     - Loads at strides of +8, -8 and +24 bytes over 240 records each with
       ``D = 4``. The model's per-PC candidates equal the hand count of one
       per new line that the addresses enter, ``D`` lines ahead in the
       stride's direction. The stride prefetches of each PC, told apart by
       ``pf_id``, are lines of that list in its order with none twice, and
       the prefetches plus the candidate drops equal the hand count.
   * - ``switch_head``
     - A stride load at a stride of ``0x3000`` under ASIDs 2378 and 42146,
       walks answered in 8 cycles, and 16 rounds of one confident record
       followed by a switch 1 to 8 cycles after its walk answer, then 60
       idle cycles. No request of the old context is presented after the
       cycle of the switch.
   * - ``switch_walk``
     - The rounds of ``switch_head`` with the switch 1 to 16 cycles after the
       confident record, while its candidate waits for its walk. No walk is
       presented after the switch, because nothing has retired in the new
       context, and no request of the old context is presented after it.
   * - ``switch_answers``
     - A run-ahead producer stepping one line per instance, trained with
       answers returned, then 15 value reads accepted with their answers
       held and the L2 not ready. The L2 answers all 15 from the cycle after
       the switch on, one a cycle, and ``DROP_RSP_UNMATCHED`` rises by 15.
   * - ``acc_many_links``
     - ``THRESH.LINK`` 1, ``REENABLE`` ``0xfffff`` and no feedback. Each
       producer has four consumers at offsets 0, 128, 256 and 384 in retire
       groups of two, two and one, each producer retires three times in a row
       with a value on a new page, for 40 rounds of 32 producers (128 links),
       and after a reset of 8 producers (32 links). No link issues while the
       model's monitor has had it disabled for 128 cycles, every link that
       stops issuing is disabled in the model, at least 64 links stop with
       128 links and all 32 with 32 links, and ``DROP_DISABLED`` rises.
   * - ``reset_walk_reserved``
     - A stride load's walk, accepted and held by the L2 TLB with the
       translation it read, a flush that moves the page, a reset of the
       block alone, and a second stride load whose first target lies on the
       moved page. The held walk is answered right after the new walk is
       accepted. No walk id is sent while its walk is held, the old answer is
       counted in ``DROP_TLB_UNMATCHED``, and prefetches go to the new
       physical page only.
   * - ``reset_read_reserved``
     - The run-ahead loop of ``switch_answers`` with 8 value reads held at
       the L2 across a reset of the block alone, then the loop trained again.
       Value reads issue after the reset on tags the L2 does not hold, the
       held answers come after them, and ``DROP_RSP_UNMATCHED`` equals those
       8 answers.
   * - ``kernel_*``
     - SpMV, list, tree, hash, index sort and dense stride traces. Training
       drops (``DROP_RECORD``, ``DROP_LINK_QUEUE``, ``DROP_OB_EXPIRE``) are 0,
       ``OB_SUPERSEDED`` equals the model and is printed beside them, and
       coverage is at least 85%. The dense stride kernel has no links and
       must issue stride prefetches instead. Retire stalls are 0 by
       construction. The observation buffer limit check and the figure of
       four consumers per producer (below) are printed as ``MEASURE`` lines,
       and the first must find no difference.
   * - ``kernel_spmv8``, ``kernel_spmv8_rows``, ``kernel_colscan``
     - SpMV unrolled by 8 (26 and 27 load PCs in the loop) and a
       twelve-column scan (19 load PCs), with the ``kernel_*`` checks above.
       In addition, every *strided* load PC (at least 64 records, at least
       half of them stride-confident in the model) must have prefetches with
       its own ``pf_id`` (stride set and way). Its expected stride candidates
       are split into those issued with its own ``pf_id``, duplicates (never
       issued, and another request of the line was among the last 64
       requests when the candidate was formed or was accepted within 16
       cycles after it, so the filter dropped it) and the rest, which must
       not exceed the candidate drops of reasons other than the filter.
       Issued plus duplicates must not be 0. A producer that the model runs
       ahead on at
       least half of its confident records has its stride candidates held
       back by the run-ahead flag, so a stride prefetch allowed for its own
       ``pf_id``, or a link prefetch whose ``pf_id`` carries its own link
       index, counts instead. A value read carries no ``pf_id`` and cannot
       be tied to one PC. The number of strided PCs
       must reach the count in the kernel's source (20 for ``spmv8`` and 21
       for ``spmv8_rows``, counting the two loads of the result check, and 12
       for ``colscan``). One ``RESULT`` line per strided PC and a ``MEASURE``
       line with the totals are printed.
   * - ``trace_*``
     - The synthetic traces (random values, null and cyclic lists,
       non-canonical pointers, index wrap, supervisor) under the scoreboard.
       On ``cyclic_lists``, at least a sixteenth of the node lines of the
       64-node list and of the 1,500-node list are value-read while each is
       walked. Only a sixteenth is asked because in this replay the producer
       passes about 16 nodes during one value read, and a chase behind it
       reads one node per read.
   * - ``list_switch``
     - List A of 100 nodes walked for 60 steps, then list B of 100 nodes in
       another region with the same code, one step every 150 cycles, K limit
       1. At least 54 of the nodes 2 to 59 of each walk are value-read, and
       no node of list A past node 69 is read, so the chase follows the
       producer onto list B.
   * - ``list_payload``
     - A 200-node list walked one node every 120 cycles, K limit 1, with a
       consumer that loads a field 64 bytes into each node, so the other
       slot's prefetch on every word of a hop chase ahead of its producer
       lies outside the next read's line. At least 5 hop consumer needs
       are made, and none is left unmet, because nothing in the test can end
       a chase without a tie to it.
   * - ``stride_change``
     - An index producer at a stride of 64 bytes for 100 ops, then 192 bytes
       for 100 ops, 60 idle cycles per iteration, K limit 1. From the fourth
       op after the change every run-ahead read is at the new stride (95 of
       95) and none is at the old one.
   * - ``runahead_stride_line``
     - Four index walks of 150 steps at a stride of 8 bytes, each from its
       own code and array, 6 idle cycles per step, feeding a consumer at
       ``8 * v + base`` through 16 KiB of targets (within the micro-TLB).
       Until a walk's link predicts, its stride prefetches run four lines
       ahead, so its first run-ahead reads fall in lines already requested.
       At least 400 run-ahead read needs are made, every one is met by a
       value read of its line, and every run-ahead consumer need is met.
       The scoreboard checks that no line is requested twice within the
       filter window. A ``MEASURE`` line gives the needs, the consumer
       prefetches issued on run-ahead words (prefetches to the L2 with a
       link ``pf_id``), the stride prefetches, the value reads and
       ``DROP_FILTER``.
   * - ``runahead_shared_line``
     - 3,000 iterations of one retire group of ``ld x9, 8(x12)`` (Q),
       ``ld x5, 0(x10)`` (P, a random index below 16,384), ``slli`` and
       ``add``, then the consumer ``ld x7, 0(x6)`` of ``B[index]`` in the
       next cycle and 3 to 8 idle cycles, with x10 and x12 stepping through
       one array of 16-byte records, P at +0 and Q at +8. Stride, direct and
       run-ahead are on with a K limit of 16 and ``D`` of 4. Q's stride
       prefetches request the lines that P's run-ahead reads need first. At
       least 1,900 of the last 1,999 consumer lines must be requested within
       the 512 cycles before their consumer retires, and no line may repeat
       within the filter window by kind.
   * - ``runahead_split_line``
     - The loop of ``runahead_shared_line`` with Q walking an array of its
       own, the control of that test, with the same coverage bound.
   * - ``timing_*``
     - Every kernel and synthetic trace in the memory-timing replay, under
       the scoreboard and the chase needs, with its ``MEASURE timing`` line.
       Covered misses and useful prefetches must reach the trace's floor
       (`Replay floors`_). On ``cyclic_lists`` at least half of the node
       lines of each of the two long lists are value-read while it is
       walked.

In the run-ahead tests with one line per instance (``drop_ort_wait``,
``drop_vbuf_full``, ``drop_cand_queue``) no entry follows another's read, so
every run-ahead entry ends in exactly one way. ``RUNAHEAD`` must then equal
the link prefetches seen at ``m_l2_req`` plus the candidate drop counters
(without ``DROP_DISABLED`` and ``DROP_QUEUE_STRIDE``, which only stride
candidates reach there), ``DROP_VBUF_FULL``, ``DROP_TIMEOUT`` and
``DROP_L2_ERR``.

In ``withdraw`` the requests left in the output queue depend on whether the
stalled op finds the hop chase on its walk, which depends on L2 and walk
timing. A reference walk check replays the chase of each segment from the
producer ops (the model's hop needs), the value reads seen at ``m_l2_req``
and the L2 answers, with the rules of ``interface.rst``. A chase reads the
node after its last one, and ``hops`` counts its reads less the later ops. An
op with ``hops`` of 1 or more must have loaded the node of the chase's oldest
unmatched read, or with ``hops`` of 2 or more the node of the read after it,
which releases two hops. Up to two ops at ``hops`` 0 before the chase's first
read are held, and each read must then be of the oldest held op's node. Any
other op ends the chase and starts a new one. A read of another node than
the held op's ends the chase, and the producer's next op starts a new one.
The send cycle of
a read is not seen. It comes after the answer to the chase's previous read,
or after the probe of the op that started the chase, and at least two cycles
before the read reaches ``m_l2_req``. A probe is taken to act
three to six cycles after its op retires. Reads are replayed in the order
they were sent, which differs from the order at the port when a read waits
for a walk. Where a read and a probe may come in either order, both are
followed, except that a read that can have been sent in the probe's cycle is
taken first. The stalled op leaves one read when it finds the chase on its walk
and two when it ends the chase after the chase sent a read the L2 has not
taken. A segment whose reads no order explains fails the test, and the
``RESULT`` line gives the stalled ops with one possible outcome and with two.

Kernel and synthetic tests map every page a load touches (and the three
pages after it) and fill the memory image with the values the trace read, so
value reads return what the program loaded.

Counter checks
--------------

Every counter is compared by at least one test with the model, with what the
testbench saw at the ports, or with an exact relation where the order of
events is left free. Tests that reach a counter without such a check are not
listed.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Counter
     - Test
     - Check
   * - ``DROP_RECORD``
     - every test, ``four_loads``
     - Equal to the model, and to the hand count
   * - ``DROP_OB_EXPIRE``
     - ``drop_ob_expire``, ``ob_switch_loss``
     - Equal to the model, also for stale observations lost at a switch
   * - ``DROP_OB_PURGE``
     - ``drop_ob_expire``, ``four_loads``, ``self_obs_tag_miss``,
       ``ob_stamp_select``
     - Equal to the model, and to the hand count in ``ob_stamp_select``
   * - ``DROP_LINK_QUEUE``
     - ``drop_link_queue``
     - Missing candidates equal the counted drops plus two per lost op
   * - ``OB_SUPERSEDED``
     - ``ob_supersede``, every test with exact training, ``kernel_*``
     - Equal to the model
   * - ``DROP_CHASE_FULL``
     - ``drop_chase_full``
     - Plus ``RUNAHEAD``, equal to the model's run-ahead ops
   * - ``DROP_QUEUE_VREAD``, ``DROP_QUEUE_CHASE``
     - ``drop_cand_queue``
     - In the sum of the ends of the run-ahead entries
   * - ``DROP_QUEUE_DIRECT``
     - ``drop_link_queue``
     - In the sum of counted drops equal to the missing candidates
   * - ``DROP_QUEUE_STRIDE``
     - ``drop_queue_stride``
     - In the counted drops, which lie between the missing candidates and
       those plus the eight allowed stride candidates
   * - ``DROP_STALE``
     - ``drop_stale``
     - In the sum of counted drops equal to the missing candidates
   * - ``DROP_DISABLED``, ``DROP_XLAT_OFF``, ``DROP_NONCANON``,
       ``DROP_NULL``, ``DROP_FAULT``, ``DROP_PERM``
     - ``drop_addr``
     - Each equal to the model's outcome count
   * - ``DROP_CROSS``
     - ``drop_cross``
     - Equal to ``RUNAHEAD``
   * - ``DROP_MISSQ``
     - ``drop_ort_wait``, ``drop_vbuf_full``
     - In the sum of ends
   * - ``DROP_FILTER``
     - ``drop_link_queue``, ``drop_ort_wait``
     - In the sum of counted drops, and 0 where every read waits
   * - ``DROP_L2_ERR``
     - ``drop_cand_queue``
     - Equal to the error answers sent to live reads
   * - ``DROP_TIMEOUT``
     - ``drop_cand_queue``, ``withdraw``
     - In the sum of ends, and 0 after the flushes
   * - ``DROP_RSP_UNMATCHED``, ``DROP_TLB_UNMATCHED``
     - ``first_cycle``
     - Equal to the injected unmatched answers
   * - ``DROP_TLB_STALE``
     - ``withdraw``
     - The reads the reference walk check leaves in the output queue, per
       flush
   * - ``DROP_WITHDRAW``
     - ``withdraw``
     - 2 with a full output queue, then the reads the reference walk check
       leaves in the output queue, per switch
   * - ``DROP_ORT_FULL``
     - ``drop_cand_queue``, ``withdraw``
     - In the sum of ends, and 0 where 16 reads suffice
   * - ``DROP_CHASE_EVT``
     - ``drop_chase_evt``
     - At least 1 (see ``known_issues.rst``)
   * - ``ISSUE_PF_L2``, ``ISSUE_PF_L1``, ``ISSUE_VREAD``
     - every test, ``drop_pf_l1``
     - Equal to the transfers seen, and to the model's direct candidates
   * - ``USEFUL_L1``, ``USEFUL_L2``
     - every test, ``drop_pf_l1``
     - Equal to the feedback sent, and to the prefetched lines
   * - ``LOADS``, ``RECORDS``
     - every test
     - Equal to the model
   * - ``OBS_RECOGNIZED``, ``LINKS_ALLOCATED``
     - tests with exact training, ``drop_ob_expire``
     - Equal to the model
   * - ``RUNAHEAD``
     - ``drop_chase_full``, ``drop_cand_queue``
     - Against the model's run-ahead ops, and the sum of ends
   * - ``HOPS``
     - ``drop_chase_cycle``, ``drop_chase_offwalk``
     - Four times ``CHASE_CYCLE``, and the value reads issued plus the
       counted drops
   * - ``WALKS``
     - every test
     - Equal to the walks seen
   * - ``DROP_FLIP``
     - ``drop_flip``
     - Between 1 and the model's flips
   * - ``DROP_VBUF_FULL``
     - ``drop_vbuf_full``
     - At least 1, in the sum of ends
   * - ``CHASE_OFFWALK``
     - ``drop_chase_offwalk``
     - Equal to the jumps of the walk
   * - ``CHASE_CYCLE``
     - ``drop_chase_cycle``
     - A quarter of ``HOPS``
   * - ``CHASE_LIFETIME``
     - ``drop_chase_lifetime``
     - Equal to 1 (hand count)

Deliberate test bugs
--------------------

The chase checks were tried on two deliberate test bugs, each a one-line
change of the RTL applied to a copy of the repository and never committed.
Both were run on the chase tests (``list_switch``, ``stride_change``), the
kernel and synthetic trace tests and the memory-timing replay of every
trace, 32 tests, with ``TB_SEED`` 7.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Deliberate test bug
     - RTL change
     - Result with the checks of ``1121e36``
   * - Hop consumer prefetches suppressed
     - ``mpf_chase_engine``: the emit mask is cleared for hop entries, so a
       hop chase sends its next read and no other slot's prefetch
     - All 32 pass but ``kernel_spmv8_rows``, which fails on its known
       training drops and coverage only. The timing figures equal those of
       the main branch (hash 53.7% covered, 91.7% useful).
   * - K held at 1
     - ``mpf_link_bank``: the run-ahead distance used for an allocation is
       always 1
     - All 32 pass but ``kernel_spmv8_rows`` (same two errors). Covered
       misses fall to 64.9% on colscan and 0.4% on rand_values, and useful
       prefetches to 88.9% on spmv8, with no test failing.

With the checks of this release both deliberate test bugs fail. The K held
at 1 was run on 14 tests with the testbench of ``b2e3107``, whose K step
check and floors are unchanged since. The suppressed hop consumer prefetches
pass the 11 hop kernel, trace and timing tests, because in them the chase
works behind its producer (every hop consumer need met before or behind, and
none issued by the unchanged copy either), so ``list_payload`` was written
for them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Deliberate test bug
     - Failing tests and the check that fails
   * - Hop consumer prefetches suppressed
     - ``list_payload``: "unmet hop consumer needs: seen 8, expected 0".
       The unchanged copy meets all 9 of its needs before their op and
       passes. The aggregate of counted endings (8 called for, 19 counted)
       alone would not have failed it.
   * - K held at 1
     - The K step check in ``kernel_spmv``, ``kernel_spmv8``,
       ``kernel_colscan``, ``kernel_isort``, ``trace_rand_values``,
       ``trace_index_wrap`` and in ``timing_`` spmv, spmv8, spmv8_rows,
       colscan, isort, index_wrap and rand_values (for example 8 runs of
       spmv8 stayed at K of 1 with 4,108 late ops and no chase event
       lost). The replay floors in ``timing_`` colscan (64.9% covered, 73.1%
       useful), index_wrap (35.1%, 90.2%), rand_values (0.4% covered),
       spmv8 (88.9% useful) and spmv8_rows (90.1% useful), and the chase
       needs in ``timing_spmv8`` (178 endings called for, 38 counted).
       ``stride_change`` passes, because it runs at a K limit of 1.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Command
     - Effect
   * - ``make test-top``
     - Builds the traces and the testbench, runs every test in ``TOP_TESTS``
       in parallel, prints one ``PASS`` or ``FAIL`` line each, the measured
       targets, and ``N passed, N failed``. Exits non-zero on any failure.
   * - ``make test-top-<name>``
     - Runs one test. The log is ``build/tb/<name>.log``.
   * - ``make test-timing-<trace>``
     - Runs one trace in the memory-timing replay and prints its
       ``MEASURE timing`` line. The log is ``build/tb/timing_<trace>.log``.
   * - ``make timing-summary``
     - Builds the traces, runs every timing test and prints their results
       and ``MEASURE timing`` lines. The timing tests are not part of
       ``make test-top``.
   * - ``build/tb/Vtb_top +TEST=<name> +TRACE=<file>``
     - Runs a trace test on any trace file. The coverage counters go to
       ``logs/coverage.dat`` unless ``+verilator+coverage+file+<file>``
       names another file.

``+VERBOSE`` prints every request, and the environment variable
``MPF_MODEL_DEBUG`` prints every link op of the model.

The unit testbenches of ``mpf_chase``, ``mpf_link_ob``, ``mpf_req`` and
``mpf_xlat`` are built and run by one script, ``dv/unit/run_unit.sh UNIT SEED
FILE...``, which ``dv/unit.mk`` calls with the file list of each unit.

.. list-table:: ``dv/unit/run_unit.sh``
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Value
   * - Top module
     - ``tb_UNIT``
   * - Include folders
     - ``rtl`` and ``dv/unit/UNIT``
   * - Build folder
     - ``$BUILD/UNIT`` (``build/UNIT`` when ``BUILD`` is unset), with
       ``build.log`` and ``run.log``
   * - Verilator
     - Assertions on, ``--x-initial unique --x-assign unique``, ``NPROC``
       jobs (2 when unset)
   * - Seed
     - ``+verilator+seed`` and ``+seed``: 7 for ``test-unit-chase``, 11 for
       ``test-unit-ob``, ``SEED`` (1 when unset) for ``test-unit-req`` and
       ``test-unit-xlat``
   * - Last line
     - The testbench's ``N passed, N failed``, or ``0 passed, 1 failed`` when
       the build fails or the run ends without that line
   * - Exit status
     - Non-zero when a case failed, the simulation exited non-zero, the
       build failed or the run ended early
   * - ``UNIT_BUILD_ONLY=1``
     - Stops after the build, with a zero exit status only when it built
       (``make build-unit-<unit>``)

Continuous integration
----------------------

``.ci/run`` installs the packages and runs ``make lint elab test coverage
formal mutants``. The targets run one after another, and each prints its own
``N passed, N failed`` line or verdict.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it builds and runs
   * - ``make lint``
     - Verilator, slang and the Verible format check side by side.
   * - ``make elab``
     - One Yosys read of the whole design.
   * - ``make test``
     - The unit tests start at once, each with its own build. Beside them the
       testbench and the traces are built, and once both are there
       ``test-top`` and ``timing-summary`` start. The testbench is built once,
       with the coverage counters of ``coverage.rst``, and every test run
       writes its data file. The closing line sums the ``N passed, N failed``
       lines of all targets.
   * - ``make coverage``
     - No build of its own. A top-level test whose data file from
       ``make test`` is newer than the binary and the test's trace, from a
       run of at most ``COV_TIMEOUT``, is taken as it is, and any other test
       runs again.
   * - ``make formal``
     - The proofs in parallel, longest first, then the Verilator build of the
       bound checkers with ``NPROC`` compile jobs and their random run.
   * - ``make mutants``
     - For each row a copy of the repository with the fault applied, a lint
       of ``mpf_top`` in Verilator and slang, the build of the row's unit
       testbench (``make build-unit-<unit>``) and then its test.
       ``MUTANT_JOBS`` rows run side by side (one per core by default), each
       with ``MUTANT_ROW_JOBS`` compile jobs (the cores divided by the rows).

A mutant is killed only when its test built and then failed, which means a
failed check or the testbench's own cycle watchdog. A row that does not lint
leaves the table (``no-build``). A row whose RTL lints but whose unit
testbench does not build (``test-build-failed``), a survivor and a row that
runs past ``MUTANT_TIMEOUT`` (900 s) each fail ``make mutants``. A scratch
copy of ``dv/unit/chase/tb_chase.sv`` with a syntax error gives
``test-build-failed`` for ``m05`` and a failing target, where the runner
without the build step counted the same row as killed.

The figures below were measured one command at a time with ``NPROC=2`` in a
working tree of its own, on an eight-core machine shared with a synthesis, a
layout and other builds, so the wall times vary with that load. A whole
``bash .ci/run`` on a clean clone of ``0766094`` with an empty home folder
passed in 33 min 51 s on the same machine while two layouts ran, with
lint, elaboration, the tests (430 passed, the known failure
``timing_spmv8`` kept out), coverage (99.3%, 25 of 25 cover points),
``make formal`` (11 passed) and ``make mutants`` (27 killed, 2 waived).

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Command
     - Before
     - After
     - Note
   * - ``make tb-build``
     - 314 s (495 s CPU)
     - 519 s (679 s CPU)
     - now with the coverage counters
   * - ``make cov-build``
     - 538 s (566 s CPU)
     - no build
     - served by ``build/tb/``
   * - ``build/tb/Vtb_top`` on one core: ``list_walk``, ``noise``,
       ``trace_rand_values``, ``timing_rand_values``
     - 2.4, 1.0, 3.2, 26.1 s
     - 3.4, 1.7, 5.5, 44.5 s
     - the binary with the counters, logs equal but for the run time
   * - ``make formal-proofs`` of ``link_queue``, ``chase_entry``,
       ``chase_life``, ``chase_engine``
     - not measured
     - 58, 62, 20, 3 s, all pass
     - the harnesses read the bound checkers
   * - ``make formal-sva``
     - 112 s, its build on one job
     - 53 s, its build on two jobs
     - pass, seed 11
   * - ``dv/mutants/run.sh`` of ``m05`` (``MUTANT_JOBS=1``, two compile jobs)
     - 99 s, killed
     - 93 s, killed
     - the second test build finds nothing to do
   * - ``make test-unit-<unit>``, one after another
     - xlat 26 s, regs 15 s, stride 40 s (one compile job), chase 57 s, dep
       100 s, link 39 s, ob 42 s, req 28 s
     - stride 25 s, the others not measured
     - stride now takes ``NPROC`` compile jobs
   * - ``make lint-verilator``, ``lint-slang``, ``lint-format``, ``elab``
     - 46 s, 1.7 s, 2.5 s, 32 s
     - unchanged
     -

Before, ``make test`` built the testbench and ``make coverage`` built it again
with the counters and ran every top-level test a second time. Now one build
of 679 s CPU takes the place of two of 495 s and 566 s, every top-level and
timing test runs about 1.5 to 1.7 times longer, and no test runs twice.

Gate-level checks
-----------------

The gate-level checks run on a netlist of ``mpf_top`` synthesized at the
reduced table sizes selected by the define ``MPF_SMALL`` in
``rtl/mpf_defs.vh``. At those sizes every RAM wrapper keeps its array in
flops, so the netlist contains standard cells only and no register-file
macro. ``make gls-synth`` produces it by running ``make synth`` with
``-DMPF_SMALL`` in ``build/gls-syn/``. The other targets read the netlist
named by ``GLS_NETLIST``, which defaults to the ``1_2_yosys.v`` of that run
and can name any netlist of ``mpf_top``, for example one from the layout
flow. A missing netlist, or one that instantiates a RAM macro, fails the
target.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Target
     - Build
     - Pass condition
   * - ``make gls-rtl``
     - The top-level testbench and the RTL in Verilator, both with
       ``MPF_SMALL``, bound checkers included.
     - Every test in ``GLS_TESTS`` prints its ``PASS`` line.
   * - ``make gls-test``
     - The same testbench in Verilator with the netlist in place of the RTL
       and the ASAP7 cell models. The bound checkers are left out because
       they reach internal signals.
     - Every test in ``GLS_TESTS`` prints its ``PASS`` line, so any
       scoreboard or counter mismatch fails the target.
   * - ``make gls-reset``
     - ``dv/gls/tb_gls_reset.v`` in Icarus with the netlist and the ASAP7
       cell models, every flop starting at X.
     - Every control output is known after reset and at its specified level
       (table below).

The reference model implements the full table sizes, so at the reduced sizes
a test keeps its expectations only when its working set fits the smaller
tables. ``GLS_TESTS`` lists such tests and defaults to the 13 that pass on the
RTL at ``MPF_SMALL`` (table below). They cover stride and link training, hop
chases with value reads and L2 answers, walks, the null and non-canonical
checks, reset in mid-traffic, the first cycle after reset, the registers and
the noise target.

Verilator does not run UDPs, and the PDK flop models reach ``D`` and ``CLK``
only through the delayed nets of their timing checks. ``make gls-test``
therefore models the flops as plain registers (``dff.v`` of the flow for
``DFFHQN*``, and ``dv/gls/asap7_dff.v`` for ``DFFHQx4``, the only flop of
the synthesized netlist). Verilator did not finish elaborating the netlist
with one instance per cell (stopped after 28 minutes), so Yosys first
replaces every cell by the gates of its PDK model and writes the result with
the module hierarchy of the netlist kept (``build/gls/net/mpf_top_flat.v``).
The timing blocks of the models are stripped for this step, because Yosys
cannot parse them. The run is two-state and every flop starts at a random
value, as in the RTL tests, so X propagation is checked by ``make gls-reset``
alone. No run is timed, because no delays are annotated.

Reset from X
~~~~~~~~~~~~

In ``make gls-reset`` the flops are the PDK's own UDP models, which start at
X, and neither the netlist nor the testbench gives them a value. ``rst_n`` is
held low for 16 cycles (``GLS_RESET_CYCLES``) with every input at its idle
level: no retire lane, switch, flush, feedback, answer or APB select,
``s_ctx_xlat_en`` high, ASID 0 and both ready inputs low. The outputs are
sampled before every rising edge for 200 cycles after the release
(``GLS_CHECK_CYCLES``) and in the last 8 cycles of reset.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Port
     - Last 8 cycles of reset
     - After the release, inputs idle
   * - ``m_l2_req_valid``
     - 0
     - 0
   * - ``m_tlb_req_valid``
     - 0
     - 0
   * - ``m_l2_rsp_ready``
     - 0
     - 1
   * - ``m_tlb_rsp_ready``
     - 0
     - 1
   * - ``s_apb_pready``
     - 0
     - 1 from the second cycle
   * - ``s_apb_pslverr``
     - not checked
     - 0 or 1

A port that is X or Z in any cycle after the release fails, even where only
its level is given. The run prints one ``CHECK`` line per port, a ``FAIL``
line for every port that was unknown or off its level, and ``PASS
gls_reset`` only when there is none. A copy of the testbench that never
asserts ``rst_n`` fails as it should, with both valid outputs X in all 200
cycles and every valid and ready output off its level during reset.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 24 18 30

   * - Check
     - Netlist
     - Make target
     - Result
   * - Synthesis at ``MPF_SMALL``
     - ``1_2_yosys.v``, hierarchy kept
     - ``make synth`` with ``-DMPF_SMALL``, the command of ``make gls-synth``
     - 426,714 standard cells (57,719.6 um2), no macro, 54,986 flops, all
       ``DFFHQx4``. Worst setup slack -207 ps at the slow corner, in
       ``u_link`` bank 1 from ``ob_op_seq`` to ``s3_obs_fits_reg``.
   * - The 13 tests of ``GLS_TESTS`` on the RTL at ``MPF_SMALL``
     - none
     - ``make gls-rtl``
     - All pass.
   * - The 13 tests of ``GLS_TESTS`` on the netlist
     - ``1_2_yosys.v`` of ``make gls-synth``
     - ``make gls-test``
     - All pass, in 40 s. The build takes about 50 minutes and 5.8 GB.
       Its Verilator step was started by hand with the target's command, and
       the target's Yosys step gives the same expanded netlist byte for byte.
       Every ``RESULT`` line equals that of the RTL run.
   * - ``smoke`` on the netlist
     - ``1_2_yosys.v`` of ``make gls-synth``
     - ``make gls-test GLS_TESTS=smoke``
     - Fails with the same errors as on the RTL (filter window, below),
       which shows that a scoreboard error fails the target.
   * - Reset from X
     - ``1_2_yosys.v`` of ``make gls-synth``
     - ``make gls-reset``
     - Pass. All six control outputs are known in the 200 cycles after
       reset and at their specified levels.

The layout flow no longer builds ``mpf_top`` at ``MPF_SMALL``. It lays out
the units one at a time, some at the ``MPF_LAYOUT`` sizes
(``synthesis.rst``), and no unit netlist of the layout flow has been
simulated.

The other directed and chase tests were also run once on the RTL at
``MPF_SMALL`` to find the tests that fit (seed 7, not a make target). They do
not all fit, because the reference model keeps the full sizes.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Tests
     - Result at ``MPF_SMALL``
   * - ``one_pc_loop``, ``list_walk``, ``list_null``, ``list_switch``,
       ``same_cycle_raw``, ``beta_wrap``, ``noncanon_null``,
       ``dropped_producer``, ``first_cycle``, ``reset_traffic``,
       ``reset_request``, ``apb_regs``, ``noise``
     - Pass.
   * - ``smoke``, ``latency``, ``four_lane_chain``, ``four_loads``,
       ``backpressure``, ``one_bank_loop``, ``switch_traffic``,
       ``switch_inflight``, ``chase_timeout``, ``list_cyclic``,
       ``stride_change``
     - Fail on the testbench's 64-line filter window (``FilterWindow`` in
       ``tb_top.sv``). The filter holds 16 lines at this size, and every
       repeat printed comes 17 or more requests after the first request of
       its line.
   * - ``stride_table``, ``stride_reset``, ``stride_switch``
     - Fail, because their 44 strided load PCs thrash the 16-entry stride
       table and no stride prefetch issues.
   * - ``page_cross``, ``priv_perm``
     - Fail on stride prefetches (``page_cross``) and on
       ``OBS_RECOGNIZED`` and ``DROP_OB_PURGE`` (``priv_perm``) that the
       full-size model does not predict. The cause has not been analysed.
   * - ``withdraw``
     - Fails as at the full sizes (``known_issues.rst``).
