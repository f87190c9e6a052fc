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
   * - ``dv/tb/tb_timing.svh``
     - Memory-timing replay: instruction window, register readiness, L1D
       and L2 model.
   * - ``dv/tb/tb_chase_check.svh``
     - Chase needs from the model, checked against the requests and the
       counted endings.
   * - ``dv/tb/tb_tests_chase.svh``
     - Chase tests, the timing replay tests and the cyclic-lists trace
       checks.
   * - ``dv/model/mpf_env.c``
     - Page tables per ASID, the memory image, decode and the PC hash.
   * - ``dv/model/mpf_model.c``
     - Reference model at the RTL's sizes, candidate store.
   * - ``dv/model/mpf_unlimited.c``
     - Unlimited model used as the coverage baseline.

All inputs change at the falling edge of ``clk`` and outputs are sampled
0.2 ns later, so every transfer seen by a monitor happens at the next rising
edge. Tests wait on the same falling edge and act half a cycle later, which
keeps them free of races with the drivers.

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
       Prefetches get no answer.
   * - L2 TLB
     - Accepts walks with a random ready and answers after a set latency
       range, out of order, from the page table of the ASID in the request.
       An unmapped page or a page marked faulting answers with a fault. R, X,
       U and cacheable come from the page flags. Tests can hold the channel
       and inject unmatched answers.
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
line maps back to exactly one virtual line of an ASID. The memory image holds
what tests and traces write, and a fixed hash of the address elsewhere.

Reference model
---------------

The model keeps the dependence table with two chains and old-chain marking,
the stamp counter, the chain-select bits with the empty-chain fallback, the
stride table (64 sets of 4 ways, LRU) and its 16-entry training cache, the
512-entry link table with its hysteresis bit and four slots of four betas,
and the 16-entry observation buffer. It produces records, observations,
stride verdicts, link ops and their candidates in program order, and the
counters ``LOADS``, ``RECORDS``, ``DROP_RECORD``, ``OBS_RECOGNIZED``,
``LINKS_ALLOCATED`` and ``DROP_OB_EXPIRE``.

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
     - Expected once the entry's previous candidate line is known, the
       training cache has held the entry for 8 cycles, no cache or table
       eviction has happened in the test and the run-ahead flag has been
       steady for 8 cycles. Otherwise allowed, for every ``D`` from 1 to 16.
   * - Run-ahead
     - Allowed: value reads at ``a + K * stride`` for ``K`` from 1 to 16, and
       each predicting slot's ``alpha * v + beta`` on the word read there.
       With the K limit at 1 the read at ``a + stride`` and its slots'
       prefetches are also needs (see `Chase needs`_).
   * - Hop chase
     - Allowed: the chain of value reads from the self-link candidate, up to
       64 nodes or the first repeated address, and the other slots' candidates on
       each word. The read of the self-link candidate is also a need.

Requests match on type, virtual line and ``pf_id``. The way bits of a stride
``pf_id`` are not compared, because the replacement order of the stride table
is not specified, and a value read matches on its line only.

The link op follows the rules of ``link.rst``. An op sees the observations of
older lanes of its own group and of earlier groups. It takes its
self-observation first and then the buffer's observations of its hash, newest
first, four at most. Every visible observation of the producer leaves the
buffer, and those not applied count as purged. Only one consumer without a
slot takes a slot in one op. An unusable ``beta_i`` leaves ``Q = 0``. A slot
taken in the op does not predict. The chain-select bit flips when an applied
observation of an existing slot leaves all four ``Q`` at 0.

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
   * - Run-ahead read
     - Every run-ahead op while ``LIMITS.K_MAX`` is 1, when the model's
       stride verdict does not depend on training-cache timing
     - A value read of the line of ``a + stride``
   * - Run-ahead consumer
     - Each predicting slot of such an op, on the word at ``a + stride``
       with the load's funct3
     - A prefetch to the L2 of the line of ``alpha * v + beta``

No need is made while ``CTRL.EN`` is 0 or translation is disabled, or for an
address that fails a check independent of timing (non-canonical, null page,
a read crossing its 8-byte word, unmapped, fault, or a page without R, U and
cacheable), so those drops are never taken as excuses.

A need is met when one of these holds:

* At the op's retire cycle its physical line is in the filter window (the
  last 64 requests, as the scoreboard counts them) or among the last four
  lines the L2 returned (the value buffer), or a request of its kind for
  the line was accepted within the previous 4,096 cycles.
* A request of its kind for the line is accepted within 512 cycles after
  the op for a read, or 768 cycles for a consumer prefetch.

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

At the end of the test the unmet needs must not exceed the sum of
``CHASE_OFFWALK`` and the drops that depend on timing or state:
``DROP_CHASE_FULL``, ``DROP_QUEUE_VREAD``, ``DROP_QUEUE_CHASE``,
``DROP_STALE``, ``DROP_DISABLED``, ``DROP_MISSQ``, ``DROP_FILTER``,
``DROP_L2_ERR``, ``DROP_TIMEOUT``, ``DROP_TLB_STALE``, ``DROP_WITHDRAW``,
``DROP_ORT_FULL``, ``DROP_CHASE_EVT`` and ``DROP_VBUF_FULL``. Needs still
open at a context switch, a TLB flush or a reset are set aside and reported,
because the event ends the chases they belong to.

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

Scoreboard
----------

Every request transferred on ``m_l2_req`` must satisfy all of:

* its physical line is a page of the current ASID (or the previous one up to
  two cycles after a switch) whose page has R, U and cacheable and no fault,
* it matches an expected or allowed model candidate of the current context,
  with the previous context accepted only up to two cycles after a switch,
* its line was not requested among the previous 64 requests, counting two
  withdrawn entries for each switch or flush,
* a value read tag is not in use by a read the L2 has not answered,
* it was not issued while translation was disabled, with 8 cycles of slack
  for a level change.

The request payload must hold until the transfer, and ``m_l2_req_valid``
may fall without a transfer only within four cycles of a switch or flush.
Every walk must carry the current ASID, use an id that is not outstanding
and differ in VPN from the other outstanding walk. While ``rst_n`` is low
every valid and ready output must be low, and outside reset both response
readies must be high. A watchdog fails the test after 4,000 cycles without a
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
     - At least the injected unmatched answers.
   * - ``OBS_RECOGNIZED``, ``LINKS_ALLOCATED``
     - Equal to the model when the test asks for it and neither side lost an
       op or an observation.
   * - Chase needs
     - Unmet needs at most the counted endings of `Chase needs`_.
   * - Candidate drops
     - Expected candidates not issued must not exceed the sum of the
       candidate drop counters (``DROP_QUEUE_*``, ``DROP_STALE`` to
       ``DROP_FILTER``, ``DROP_TLB_STALE``, ``DROP_WITHDRAW``,
       ``DROP_ORT_FULL``) plus four per lost link op. The drop counters must
       not exceed the missing expected candidates plus the number of
       allowed-only candidate events, so a test with no allowed candidates
       checks equality.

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
     - 10,000 user loads with random values and addresses over 64 PCs. Fewer
       than 1 request per 1,000 loads.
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
       switch comes, then 18 switches and 18 flushes each meet one stalled
       value read of a hop chase. ``m_l2_req_valid`` falls at every event,
       ``DROP_WITHDRAW`` rises by 2, then by 1 per switch, and a flush counts
       ``DROP_TLB_STALE`` instead. No line from before an event issues after
       it, every walk after an event issues value reads, and no chase times
       out after the flushes. ``DROP_ORT_FULL`` is 0.
   * - ``reset_request``
     - Reset while a prefetch waits at ``m_l2_req`` with ready low and a value
       read is outstanding at the L2. Outputs are low in reset, loads and an
       APB read in the first cycle after it are taken, the old answer is
       counted as unmatched, no line from before the reset issues, and a new
       link trains and prefetches.
   * - ``kernel_*``
     - SpMV, list, tree, hash, index sort and dense stride traces. Training
       drops (``DROP_RECORD``, ``DROP_LINK_QUEUE``, ``DROP_STRIDE_QUEUE``,
       ``DROP_OB_EXPIRE``) are 0 and coverage is at least 85%. The dense
       stride kernel has no links and must issue stride prefetches instead.
       Retire stalls are 0 by construction.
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
   * - ``stride_change``
     - An index producer at a stride of 64 bytes for 100 ops, then 192 bytes
       for 100 ops, 60 idle cycles per iteration, K limit 1. From the fourth
       op after the change every run-ahead read is at the new stride (95 of
       95) and none is at the old one.
   * - ``timing_*``
     - Every kernel and synthetic trace in the memory-timing replay, under
       the scoreboard and the chase needs, with its ``MEASURE timing`` line.
       On ``cyclic_lists`` at least half of the node lines of each of the
       two long lists are value-read while it is walked.

Kernel and synthetic tests map every page a load touches (and the three
pages after it) and fill the memory image with the values the trace read, so
value reads return what the program loaded.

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
     - Runs a trace test on any trace file.

``+VERBOSE`` prints every request, and the environment variable
``MPF_MODEL_DEBUG`` prints every link op of the model.
