Formal proofs
=============

Three queue and filter modules sit on unit boundaries where a lost, repeated
or reordered item is hard to see from the top level: the op queue of a link
bank (``mpf_link_queue``), the candidate and notice queues of ``mpf_xlat``
(``mpf_xlat_queue``) and the recent-line filter of ``mpf_req``
(``mpf_req_filter``). Each is proved with SymbiYosys against a reference
queue or window written from ``link.rst``, ``xlat.rst`` and ``req.rst``.

Two units hold ownership that simulation rarely stresses. The read table and
waiter table of ``mpf_req`` must answer every value read once, and the chain
tracker ``mpf_chase`` must give each allocation one entry, each producer one
hop entry, each entry one read in flight, and end every entry within its
lifetime. Both are proved at the reduced sizes of ``MPF_SMALL``.

Method
------

Every proof reads the unit's RTL file unchanged through ``read_slang``
together with a harness in ``dv/formal/``. The harness drives every input of
the module freely, holds reset in the first cycle and allows a reset in any
later cycle. A shadow model next to the module takes the same inputs and keeps
the expected contents, and the module's outputs are compared with it, one
expression each. Only the shadow and the assumptions below are written by
hand.

The proofs of the link queue, the chase entries, the chase lifetime and the
chase engine read the checker of the concurrent-assertion run (below) with
its ``bind``, so the shadow, the assumptions and the assertions are written
once for both tools, and the harness only adds the DUT and reset in the first
cycle. ``read_slang`` takes a concurrent assertion whose property is a plain
expression with ``disable iff``, but not ``|->``, so these checkers write an
implication as ``!a || b``. The xlat queue, filter and read-table harnesses
still compare the outputs in immediate assertions of their own.

Except in the lifetime proof below, the module itself is never opened for the
proof, so the proofs need no invariant on internal registers.

A proof is unbounded when the module's parameters allow a small size and
``abc pdr`` closes it. Otherwise a bounded model check from reset is run to
the depth given in the table, and nothing is claimed beyond it.

The read-table and chase proofs read the RTL with ``MPF_SMALL`` defined, so
``mpf_chase`` has 16 entries, and ``mpf_req`` keeps its 16 read-table
entries and four value-buffer lines and serves 16 chase entries through a
filter of 16 lines. For ``mpf_req`` the harness also includes
``dv/formal/req_read_defs.vh`` ahead of the RTL, which narrows the physical
and virtual lines to 3 bits, the word to 2 bits, the line data of an answer
to 16 bits and ``pf_id`` to 2 bits. The lines are compared only for equality, so the
narrow lines make every hit and miss reachable without changing the control.
``mpf_chase`` hashes fixed VA bits (47:0), so its widths stay as built.

The lifetime proof is the one proof that looks inside a module. A checker is
bound into ``mpf_chase`` and reads the entry fields that ``chase.rst``
specifies (state, ending, age and the lifetime count), the register of the
entry being sent and the entry of each engine stage. It is proved by
k-induction (``smtbmc yices``, three steps), so it holds in every reachable
state and not only near reset.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Proof
     - Property
     - Size
     - Depth and result
   * - ``link_queue``
     - The head is the oldest accepted push that has not been popped, with
       its data, its slot and the last verdict written to that slot (0 when
       none). No push is lost or repeated. The older lane is admitted first,
       a push is accepted while the queue has room at the start of the cycle,
       the queue never holds more than ``DEPTH``, and a new push never takes
       the slot of a live entry.
     - ``DEPTH`` 8, ``PTR_W`` 3, two push lanes, 2-bit data and verdict
     - unbounded, pass
   * - ``xlat_queue_direct``
     - An arrival is dropped exactly when it does not fit in the room at the
       start of the cycle, counting earlier lanes. ``m_valid`` and ``m_data``
       are the oldest stored entry, or the oldest arrival of an empty queue.
       ``count`` equals the reference. A clear removes the stored entries and
       keeps the arrivals of its cycle.
     - ``DEPTH`` 4, two lanes, bypass, 2-bit data (the direct queue)
     - unbounded, pass
   * - ``xlat_queue_notice``
     - As above, without bypass.
     - ``DEPTH`` 10, four lanes, no bypass, 2-bit data (the notice queue)
     - unbounded, pass
   * - ``req_filter_narrow_line``
     - A lookup of a line hits exactly when the line was inserted among the
       last 64 inserts since reset.
     - 64 entries, 2-bit lines, an insert in every cycle
     - bounded, depth 140, pass
   * - ``req_filter_full_width``
     - As above.
     - 64 entries, 50-bit lines
     - bounded, depth 6, pass
   * - ``req_read_safety``
     - Every word on ``m_word`` and every notice on ``m_rnote`` goes to a
       chase entry that has an unanswered value read or local read of the
       current generation, with that read's ``owner_gen``, and no entry gets
       a word and a notice in one cycle, so no read is answered twice. A
       value read never leaves on ``m_l2_req`` with a tag that an earlier
       read still holds at the L2. Every L2 answer is counted once,
       ``DROP_L2_ERR`` for an error answer to a live read and
       ``DROP_RSP_UNMATCHED`` for any answer that matches no live read or
       matches a stale one, and ``ISSUE_VREAD`` once per value read that the
       L2 accepts.
     - ``MPF_SMALL`` (16 read-table entries, 16 chase entries, 4 buffer
       lines, 16 filter lines), 3-bit lines
     - unbounded, pass
   * - ``req_read_progress``
     - No waiter is lost. After two cycles in which no request or local read
       was accepted, no request waited in the output queue and no value read
       was out at the L2, a word or a notice leaves in every cycle while any
       read is still unanswered.
     - as above
     - bounded, depth 8, pass
   * - ``chase_entry``
     - No two live hop entries (``m_hop_valid``) hold the same producer
       index. Every hop entry that becomes live comes from a hop allocation
       or grant of the previous cycle for that producer that no live entry
       held. Every allocation of the current generation that needs an entry
       takes exactly one or is counted once, so new hop entries plus
       ``RUNAHEAD`` plus ``DROP_CHASE_FULL`` equal those allocations. A
       value read or local read never leaves for an entry that already has a
       read out, and the two never leave for one entry in the same cycle.
     - ``MPF_SMALL`` (16 entries, 8 producers), full VA and payload widths
     - bounded, depth 8, pass
   * - ``chase_life``
     - The lifetime count advances by one every cycle. A live entry that stays
       allocated ages by one at its tick (count equal to twice its index)
       and keeps its age otherwise, and a new entry starts at age 0. A live
       entry that takes its tick at age 63 is ending or free in the next
       cycle. An ending entry that is not in SENDING or BUSY is free in the
       next cycle, and SENDING lasts one cycle. The entry being sent is in
       SENDING, every engine stage holds a BUSY entry, no two stages hold the
       same entry, and every BUSY entry is in a stage.
     - ``MPF_SMALL`` (16 entries)
     - unbounded (k-induction, 3 steps), pass
   * - ``chase_engine``
     - ``s_ready`` of ``mpf_chase_engine`` is never low for more than 4
       cycles in a row, an entry accepted on ``s_valid`` leaves on
       ``m_done_valid`` within 10 cycles unless a switch clears it, and
       ``m_done_valid`` never comes without an accepted entry.
     - ``MPF_SMALL``, free inputs
     - unbounded, pass

All results were measured with ``make formal``. Each proof must finish within
``FORMAL_TIMEOUT`` (300 s). With ``NPROC=2`` on a shared machine the whole
target took 7 min 46 s, the concurrent-assertion run included. The longest
proofs were ``req_filter_full_width`` (147 s), ``link_queue`` (136 s) and
``req_read_safety`` (134 s), then ``chase_entry`` (81 s),
``req_read_progress`` (47 s), ``chase_life`` (23 s) and ``chase_engine``
(6 s).

The filter has no parameter for its size, so it is checked at its full 64
entries. Its line width comes from ``MPF_PA_LINE_W`` in ``mpf_defs.vh``. The
narrow-line task reads the module with that define set to 2 (and
``MPF_FILTER_ENTRIES`` kept at 64), resets it once and inserts a line in
every cycle. Its 140 cycles take the replacement pointer around twice, so the
hit across the whole window and the miss just after it are both reached. The
full-width task keeps 50-bit lines, free inserts and resets in any cycle, and
catches a compare that ignores some line bits, but its 6 cycles cover only
the first few inserts after reset. Both tasks use ``abc bmc3``. The
full-width check does not get much deeper within the time limit.

Harness assumptions
-------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Assumption
   * - ``link_queue``
     - A verdict is written only to the slot of a live entry, and the two
       verdict lanes never name the same slot in one cycle. This is how
       ``mpf_link`` routes verdicts to queued records.
   * - ``xlat_queue_*``
     - None beyond reset.
   * - ``req_filter_*``
     - The watched line is one arbitrary line, fixed for the whole trace.
       Every other input is free, except that the narrow-line task has one
       reset and an insert in every cycle.
   * - ``req_read_*``
     - A chase entry sends no value read or local read of the current
       generation while its previous one is unanswered, and the two inputs
       never carry the same entry in one cycle. ``mpf_chase`` keeps this by
       draining an entry that timed out before it is allocated again. L2
       answers, their tags, lines and errors, and every other input are free.
   * - ``chase_entry``, ``chase_life``
     - ``ctx_gen`` changes exactly in the cycles of ``ctx_switch``. The two
       allocation lanes never carry the same producer index in one cycle,
       because each lane serves one link bank. A word or notice comes only
       for a read still out, with its owner and ``owner_gen``, at most one
       per entry in a cycle, and reads that left up to a switch are never
       answered, as ``interface.rst`` states for mpf_xlat and mpf_req.
       Probes, payloads, VAs, words, ``m_lread_ready`` and the hop limit are
       free. The lifetime proof runs under the same assumptions.
   * - ``chase_engine``
     - None beyond reset.

What is left out
----------------

* ``link_queue``: a push in the cycle of ``clear`` is taken as removed by
  the clear, and the proof does not check whether it is reported as accepted.
  Whether a pop in the same cycle makes room for a push is left free, because
  ``link.rst`` does not state it. The proof runs at 8 entries with narrow
  fields, not at the 32 entries and 207-bit payload of the design.
* ``xlat_queue_*``: the data is 2 bits wide. The checks that ``mpf_xlat``
  applies to the head are not part of the queue.
* ``req_filter_*``: the full-width proof stops after 6 cycles. The
  narrow-line proof stops after two passes of the replacement pointer, sees
  2-bit lines only and never leaves cycles without an insert, so a fault that
  depends on an idle cycle, a later reset or a wide line past the sixth cycle
  is not excluded. The use of the filter by ``mpf_req``
  (the order of checks, the insert of every request that enters the output
  queue) is outside the module and is checked by ``mpf_req_checker``.
* The order proof of ``link_queue`` shows that an op leaves after at most
  ``DEPTH - 1`` pops of older ops, so with the bank taking one op per cycle
  it waits at most 31 cycles at full size, but the rate of pops is not
  proved here.
* ``req_read_safety`` checks owners and generations, not the word itself,
  and it runs at 16 chase entries rather than 32. The case of a newer read
  of one entry that replaces an unanswered one (allowed by ``req.rst``
  after a chase timeout) is excluded by the assumption above.
* ``req_read_progress`` stops at 8 cycles, which covers reads answered from
  the filter, the read table and a short L2 round trip, but not a full
  value buffer or 16 waiters on one line. ``abc pdr`` did not close it in
  15 minutes at these sizes. The random run checks it, and the stronger
  statement that every read is answered within ``OWNERS + 4`` quiet cycles,
  at full size.
* ``chase_entry`` stops at 8 cycles, which reaches allocations, grants,
  coalesced reads and answers but no timeout, drain or park, and not the
  last free entry (see `Deliberate test bugs`_). ``abc pdr`` did not close
  it in 12 minutes. For a run-ahead allocation the taking of
  an entry is seen only through ``RUNAHEAD``, so two run-ahead allocations
  sharing one entry would pass. The same fault on hop allocations fails the
  proof.
* ``chase_life`` and ``chase_engine`` prove the steps of the lifetime
  bound, and the bound itself follows from them by induction over the
  ticks rather than from one proof. An entry takes its first tick within
  64 cycles of allocation and one tick every 64 cycles after it, so its
  64th tick comes at most 4,095 cycles after allocation. In the next cycle
  it is ending or free. An ending entry outside SENDING and BUSY is freed
  one cycle later, SENDING lasts one cycle, and a BUSY entry sits in the
  engine input register or an engine stage, from which it leaves within 4
  plus 10 cycles. Every entry is therefore freed within 4,112 cycles of its
  allocation, inside the 4,096 + 32 cycles that ``mpf_chase_checker``
  asserts. The random run has no entry that reaches its 64th tick.
* The miss queue of ``mpf_xlat`` has no proof.

Deliberate test bugs
--------------------

Each new property was shown to fail on a copy of the RTL with one deliberate
fault, never committed. For the read-table and chase entry proofs the copy of
the harness kept only the assertion under test, so the result names that
property. The lifetime proof kept all its assertions, because the helper
properties are needed for the induction, and the result names the first
assertion that failed. A k-induction failure means the property no longer
follows from the three cycles before it, and the proof is then undecided,
which ``make formal`` counts as a failure.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Property
     - Fault
     - Result
   * - word to a waiting entry
     - ``mpf_req``: a waiter keeps its state after its word or notice leaves
     - fails, trace of 11 cycles
   * - notice to a waiting entry
     - as above
     - fails, trace of 5 cycles
   * - no word and notice together
     - ``mpf_req``: ``note_pending`` also set for waiters in word delivery
     - fails, trace of 6 cycles
   * - tag free at issue
     - ``mpf_req``: a flush also frees read-table entries already accepted by
       the L2
     - fails, trace of 5 cycles
   * - ``DROP_L2_ERR``
     - ``mpf_req``: error answers counted without a live match
     - fails, trace of 2 cycles
   * - ``DROP_RSP_UNMATCHED``
     - ``mpf_req``: answers to stale reads not counted
     - fails, trace of 4 cycles
   * - ``ISSUE_VREAD``
     - ``mpf_req``: every transfer counted as a value read
     - fails, trace of 3 cycles
   * - progress
     - ``mpf_req``: a read that joins a line in the cycle of its answer never
       takes the answer
     - fails, trace of 7 cycles
   * - one hop entry per producer
     - ``mpf_chase``: a hop allocation ignores a live hop entry of its
       producer
     - fails, trace of 3 cycles
   * - hop entry from an allocation
     - ``mpf_chase``: ``m_hop_valid`` set for run-ahead entries too
     - fails, trace of 2 cycles
   * - allocations accounted
     - ``mpf_chase``: hop allocations counted as ``RUNAHEAD``
     - fails, trace of 2 cycles
   * - allocations accounted
     - ``mpf_chase``: lane 1 takes the last free entry together with lane 0
     - passes at depth 8, fails at depth 11 (trace of 10 cycles)
   * - value read owner free
     - ``mpf_chase``: an entry goes back to ISSUE after its value read
     - fails, trace of 6 cycles
   * - local read owner free
     - ``mpf_chase``: ``m_lread`` stays valid after it is taken
     - fails, trace of 3 cycles
   * - reads for distinct entries
     - ``mpf_chase``: ``m_vread_owner`` shows the local read's owner while
       one is pending
     - passes at depth 8, fails at depth 11 (trace of 8 cycles)
   * - lifetime count
     - ``mpf_chase``: the count advances by two
     - fails, trace of 2 cycles
   * - age step
     - ``mpf_chase``: the age never advances
     - induction fails on this property
   * - age start
     - ``mpf_chase``: allocation keeps the old age
     - fails, trace of 2 cycles
   * - end at the last tick
     - ``mpf_chase``: only hop entries end by age
     - induction fails on this property
   * - ending entry freed
     - ``mpf_chase``: an ending entry in PARK is not freed
     - induction fails on this property
   * - SENDING for one cycle
     - ``mpf_chase``: the coalescing stage skips every second pick
     - induction fails on this property
   * - entry being sent
     - ``mpf_chase``: the coalescing stage records the entry after the pick
     - induction fails on this property
   * - engine stages BUSY
     - ``mpf_chase``: a picked entry stays READY
     - induction fails on this property
   * - engine stages distinct
     - ``mpf_chase``: the engine input stays valid after its entry moves on
     - induction fails on this property
   * - BUSY entry in a stage
     - ``mpf_chase``: entry 0 is never loaded into the engine
     - induction fails on this property
   * - engine input stall
     - ``mpf_chase_engine``: a continuing hop holds its candidates three
       cycles instead of two
     - fails, trace of 10 cycles
   * - engine pass time
     - as above
     - fails, trace of 15 cycles
   * - engine done from an entry
     - ``mpf_chase_engine``: ``m_done_valid`` follows the sum stage valid
       instead of its move
     - fails, trace of 8 cycles

Concurrent assertions
---------------------

Each proved property is also run as concurrent SVA in a checker bound to
the module: ``dv/formal/link_queue_props.sv``,
``dv/formal/xlat_queue_props.sv``, ``dv/formal/req_filter_props.sv``,
``dv/formal/req_read_props.sv``, ``dv/formal/chase_entry_props.sv``,
``dv/formal/chase_life_props.sv`` and ``dv/formal/chase_engine_props.sv``.
The link queue and chase checkers are the ones their proofs read. The entry
assertions of ``chase_entry_props.sv`` are left out of the lifetime proof
(``MPF_ENTRY_CHECKS`` set to 0) and the busy bound of
``chase_life_props.sv`` is checked by the random run alone
(``MPF_LIFE_BUSY_CHECK`` set to 0 in the proof). All but the filter checker
reuse the shadow models of the proofs. The filter checker keeps the
last 64 inserted lines itself, so it checks every lookup rather than one
watched line. The assumptions of the link queue and the chase checkers are
``assume property`` statements, which Verilator checks like assertions.

``dv/formal/props_tb.sv`` binds the checkers to a link queue of 32 entries,
a direct queue (4 entries, two lanes, bypass), a notice queue (10 entries,
four lanes) and the filter, and drives them for 40,000 cycles from
``$urandom`` with seed 11. Push, pop and ready rates change every 500 cycles
so that the queues fill and drain, and reset and clear are asserted at
random. The run fails when an assertion fails, and also when the stimulus
never produced a full-queue drop, a double push, a verdict write, a bypass
pop, or both filter hits and misses.

The same run drives a full-size ``mpf_req`` (32 chase entries) and
``mpf_chase`` (32 entries). Value reads, local reads and prefetches go to
``mpf_req`` over 160 lines, with stale generations, switches and flushes, and
an L2 model answers each issued read after 1 to 20 cycles, with errors and
stray answers. A 200-cycle stretch without new reads every 2,000 cycles lets
every waiter drain. ``mpf_chase`` gets allocations of all three kinds for six
producers per lane, probes, and answers on the three answer inputs 2 to 90
cycles after each read. The run also fails when it never produced a word, a
notice, an L2 error, an unmatched answer, a drained stretch, a chase read or
answer, two live hop entries at once or ``DROP_CHASE_FULL``. It prints the
number of ``CHASE_LIFETIME`` ends, which is 0 with seed 11.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Effect
   * - ``make formal``
     - Runs every proof in parallel in ``build/formal/<proof>/`` and the
       concurrent-assertion run, prints one ``PASS`` or ``FAIL`` line each
       with the depth, and ``N passed, N failed``. A proof that fails, is
       undecided or exceeds ``FORMAL_TIMEOUT`` is a failure.
   * - ``make formal-proofs``
     - The proofs only.
   * - ``make formal-sva``
     - Builds ``build/formal/sva/`` with Verilator and runs the bound
       checkers (``FORMAL_SEED`` sets the seed).
