mpf_chase: chain tracker
========================

``mpf_chase`` runs dependent prefetch chains ahead of the core. Each of its
32 entries reads the value a producer load will return, waits for the 8-byte
word, applies the load's size and sign, and turns each payload slot into a
consumer prefetch ``alpha * v + beta``. A run-ahead entry does this once for a
stride-confident producer and frees itself. A hop entry follows a self-link
(a list or tree walk), sending the next node's read before its consumer
candidates, and parks at the hop limit until the producer catches up.

The unit has seven modules. ``mpf_chase`` holds the entry state and connects
the others by name.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``mpf_chase``
     - Entry state and fields, payload RAMs, read issue and coalescing, local
       reads, answers, timeouts, drain, ends and the engine hand-off
   * - ``mpf_chase_alloc``
     - Allocation: stale and held checks, free entry per lane, full drops
   * - ``mpf_chase_walk``
     - Probe hashes, walk check, behind queues, walk history, hop counts and
       the cycle check of the next hop
   * - ``mpf_chase_report``
     - Late check, event lanes, the event queue instance and the event counts
   * - ``mpf_chase_engine``
     - Word pipeline: size and sign, full-width sums, hop selection and
       candidate emission
   * - ``mpf_chase_event``
     - Event queue toward ``mpf_link``, with merging
   * - ``mpf_chase_pick``
     - Round-robin pick of one entry out of 32, used three times

The reads count, walk history, hop count and behind queue of each entry are
held in ``mpf_chase_walk``, and ``mpf_chase`` reads the hop count back to park
and release the entry.

Entry
-----

The payload (208 bits) is held in two 32-word 1R1W RAMs behind
``mpf_ram_1r1w``, one per allocation lane, because two allocations can arrive
in one cycle. The entry records which lane's RAM holds its payload. The RAM is
read in the cycle an entry is picked for the engine and read again at the same
address while the engine stalls. Every other field is in flops, about 350 bits
per entry.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Field
     - Bits
     - Meaning
   * - state
     - 4
     - See `Entry states`_.
   * - kind
     - 1
     - Run-ahead or hop.
   * - producer index
     - 9
     - Link-table index of the producer.
   * - context generation
     - 4
     - ``ctx_gen`` at allocation.
   * - entry generation
     - 3
     - Sent as ``owner_gen`` with each read. Advances whenever the entry is
       freed, for any reason.
   * - VA, ``va_ok``, funct3
     - 68
     - Address of the value to read, and the producer load's size and sign.
   * - hops
     - 4
     - Hops a hop entry is ahead of its producer: reads sent, less the
       producer's later ops, never below 0.
   * - timer
     - 9
     - Cycles in the current state.
   * - leader
     - 5
     - Entry whose read this entry follows.
   * - word
     - 64
     - Returned word.
   * - payload lane
     - 1
     - Allocation lane whose payload RAM holds the four slots of valid,
       self, ``alpha`` code and 48-bit ``beta``.
   * - reads
     - 7
     - Reads sent by a hop entry since its allocation (0 to 64).
   * - walk history
     - 128
     - Hashes of the VAs of the last eight reads of a hop entry, read ``n``
       (counted from 1) in slot ``(n - 1) mod 8``.
   * - behind queue
     - 34
     - Count (0 to 2) and hashes of producer ops ahead of a hop entry. See
       `Walk check`_.
   * - age
     - 6
     - Lifetime ticks since allocation. See `Lifetime`_.
   * - ending
     - 1
     - Set when an entry is ended by the walk check or by its age, until it
       is freed. See `Ending an entry`_.
   * - drain
     - 1
     - Set in a FREE entry whose read was abandoned by a timeout or an end
       and is not yet answered. See `Timeouts`_.
   * - resend
     - 1
     - Set in a follower sent back to ISSUE (see `Read issue`_), until the
       entry leaves the read states.

Entry states
------------

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - State
     - Meaning
     - Leaves to
   * - FREE
     - Unused.
     - ISSUE on allocation (never while drain is set).
   * - ISSUE
     - Needs its read. Timed.
     - SENDING when picked.
   * - SENDING
     - Picked, in the coalescing stage for one cycle.
     - WAIT after a value read candidate, FOLLOW when a live read covers its
       line.
   * - FOLLOW
     - Waits for its leader's answer. Timed.
     - LOCAL once the leader has taken its word, ISSUE once the leader has
       left WAIT without it.
   * - LOCAL
     - Needs a local read. Timed.
     - WAIT when the local read is loaded into ``m_lread``.
   * - WAIT
     - Read outstanding. Timed.
     - READY on its word, FREE on a notice.
   * - READY
     - Word held, waits for the engine. Timed.
     - BUSY when picked.
   * - BUSY
     - In the engine.
     - FREE (run-ahead, no self slot, cycle, read limit or ending), ISSUE
       (hop below the limit) or PARK (hop at the limit).
   * - PARK
     - Holds the next hop's VA unrequested. Timed.
     - ISSUE once the hop count is below the hop limit.

Any state other than FREE, SENDING and BUSY leaves to FREE in the cycle after
the entry is ended by the walk check or by its age (see `Ending an entry`_).

Timeouts
--------

A timed state left unchanged for ``CHASE_TIMEOUT`` (256) cycles frees the
entry and counts ``DROP_TIMEOUT``. An answer in the last cycle wins over the
timeout, and so does the release of a parked entry.

An entry freed from WAIT still has its read in ``mpf_xlat`` or ``mpf_req``,
and that read will get its one word or notice later, possibly long after the
timeout when the L2 or the walker is stalled. The entry is marked drain and is
not allocated until an answer arrives with its previous entry generation
(one less than the current one). Allocating it earlier would let the 3-bit
generation wrap while the old read is out, so that two reads in flight carry
the same owner and ``owner_gen`` and the old answer could be taken by the new
chain. Drain flags are cleared by a context switch, because reads of the old
context are never answered after the switch.

Allocation
----------

Allocations arrive valid-only on two lanes. Lane 0 takes the lowest free
entry and lane 1 the highest, so the two lanes never take the same entry. When
both lanes need an entry and exactly one is free, lane 0 takes it and lane 1's
allocation is dropped. An allocation whose generation differs from
``ctx_gen`` is dropped (``DROP_STALE``), and an allocation that needs an entry
and finds none free is dropped (``DROP_CHASE_FULL``). ``RUNAHEAD`` counts the
run-ahead allocations taken.

A hop allocation or a grant is compared with every live hop entry, that is
every hop entry that is not FREE and not ending. When one holds the same
producer index and context generation, the allocation is a grant and needs no
action, because the probe of the same producer op has already released the
hop (see `Hop chase`_). Otherwise it starts a hop chase from its VA, whatever
its kind. The first rule keeps the ops that reach the last link stage within
two cycles of a hop-allocating op, before ``m_hop_valid`` shows the new
entry, from starting a second chase. The second restarts a chase in the cycle
after an op has ended it (see `Walk check`_). An allocation of the new
generation in the cycle of a context switch is taken after the entries are
cleared.

Read issue
----------

One ISSUE entry per cycle is picked (cycle 0). In cycle 1 its VA line is
compared with every entry in WAIT. On a match (both with ``va_ok``) the entry
follows the lowest matching entry. Otherwise the value read candidate is
registered and shows on ``m_vread`` in cycle 2 with the entry index as owner
and the entry generation as ``owner_gen``. Both outcomes count a hop read
(``HOPS``) for a hop entry.

A follower sends its local read once the leader has taken its word, so the
line is normally in the value buffer of ``mpf_req`` by then. When the leader
leaves WAIT without its word (a notice, a timeout or an end), the follower
goes back to ISSUE and sends its own value read, or follows another read of
the line. A local read would find neither the line nor a live read and get
notice ``OTHER``, which ends the chain with no count. The follower instead
ends with its own word or its own counted drop. A resent read is not counted
in ``HOPS``, the hop count or the walk history, because the hop was counted
when the entry first sent it.

``m_lread`` is a valid/ready register loaded with one LOCAL entry at a time.
A value read whose ``va_ok`` is 0 is still sent, and ``mpf_xlat`` answers it
with a notice.

Answers
-------

A word on ``s_word`` or a notice on ``s_xnote`` or ``s_rnote`` is taken only
by an entry in WAIT whose entry generation equals the answer's ``owner_gen``.
Anything else is discarded without a count. A notice of any reason frees the
entry, which ends the chain.

Word pipeline
-------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - A READY entry is picked.
   * - 1
     - The word is shifted by ``VA[2:0]`` bytes, cut to the funct3 size and
       sign- or zero-extended.
   * - 2
     - Each slot computes ``(v << alpha) + beta`` at 68 bits. ``va_ok`` is
       set when bits 67:63 are equal.
   * - 3
     - The next hop is the lowest valid self slot of a hop entry. The entry is
       updated, and the candidate mask drops the next hop's slot, every slot
       in the next hop's line and every slot in the line of a lower slot.
   * - 4 on
     - One consumer candidate per cycle, lowest slot first, on ``m_cand``
       with ``pf_id = {1'b1, index, slot}`` and the entry's generation.

The engine accepts a new entry every cycle while each carries at most one
candidate. An entry with more candidates holds stage 3 for one cycle per
extra candidate. The candidates of a hop that continues wait two cycles so
that its next read, which goes to the ISSUE pick at once, normally reaches
``mpf_xlat`` first.

Hop chase
---------

The hop count of an entry is the number of hops it runs ahead of the retiring
producer. It increments when a read of the entry is sent (the SENDING cycle,
not again for a resent read) and decrements for every probe whose index and
generation equal the entry's producer index and generation and that passes
the walk check. Each later op of the producer sends such a probe, so it
releases one hop wherever the entry is, walking or parked. The allocating
op's own probe leaves ``mpf_link`` one cycle before its allocation and is not
counted. A probe in the cycle of the allocation comes from the next op and is
the first op ahead of the new chase (see `Walk check`_).

A hop entry updated in stage 3 goes to ISSUE with the next VA when its hop
count is below the hop limit, and to PARK with the next VA otherwise. The
hop limit is ``ctrl_hop_limit``, and a value above ``MPF_HOP_MAX`` (8) acts as
8, so the hops ahead of the producer always fit the walk history. A
parked entry goes back to ISSUE in the cycle after its hop count falls below
the limit, so the chase stays at most the hop limit ahead of the producer.
A lower limit written while the chase is further ahead parks it until the
producer has caught up. A notice (non-canonical, null page, duplicate line in
the filter, fault, L2 error) ends the chain, which is how a null-terminated
list ends at the null page and how a cyclic list stops at the filter.

``m_hop_valid`` and ``m_hop_index`` decode the entry registers: valid for
every live hop entry.

Walk check
----------

A probe carries the full VA of the producer op's load (``s_probe_line`` and
``s_probe_offset``). It is compared, as a 16-bit hash
``VA[15:0] ^ VA[31:16] ^ VA[47:32]``, with the walk of every live hop entry
whose producer index and generation equal the probe's. A read sent in the
probe's cycle is counted first, so a probe in the SENDING cycle of a chase
at hop count 0 is compared with the read being sent.

When the hop count is 1 or more, the chase is ahead of the producer, and the
probe must match one of the two oldest reads that no probe has yet matched.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Probe matches
     - Result
   * - The oldest unmatched read, history slot ``(reads - hops) mod 8``
     - One hop is released.
   * - The next read, with a hop count of 2 or more
     - Two hops are released. The op before this one was dropped before
       the link table and sent no probe.
   * - Neither
     - The entry ends with ``CHASE_OFFWALK``.

When the hop count is 0, the producer has caught up with the chase or passed
it, and the probe's node has not been read yet. Up to the cycle in which the
entry sends its first read, the probe hash is placed in the entry's behind
queue, which holds the hashes of up to ``BEHIND_MAX`` (2) producer ops ahead
of the chase, oldest first. This covers the ops that reach the tracker
before a new chase has read anything. While the queue is not empty, each
read that the entry sends is compared with the oldest hash in it instead of
raising the hop count. A match removes that hash, and a mismatch ends the
entry with ``CHASE_OFFWALK``. A probe in the cycle of a hop allocation that
starts a chase is placed in the new entry's queue.

A probe at hop count 0 ends the entry with ``CHASE_OFFWALK`` when the queue
is full or the entry sent its first read in an earlier cycle. A chase that
its producer has passed reads one node per value-read latency and cannot
catch up, so it is restarted rather than followed from behind. The grant
that the same op sends one cycle later finds no live entry and starts a new
chase from the op's self-link candidate. The link bank sends a grant from
every op of a self-link producer with an active chase, parked or not.

Ending an entry
---------------

An entry ended by the walk check or by its age is marked ending and leaves
the live set in the next cycle. An ending entry is not picked for a read, a
local read or the engine. What happens next depends on its state in that
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Result
   * - SENDING
     - The read is still sent (value read or follow), and the entry moves to
       WAIT or FOLLOW as usual. It is freed from there in the next cycle.
   * - WAIT
     - Freed. The entry is drained (see `Timeouts`_) unless its word or
       notice is taken in the cycle it is freed, which cancels the drain.
   * - BUSY
     - The engine finishes the word and sends its candidates. The result
       frees the entry, with no next hop and no cycle or read-limit end.
   * - Any other
     - Freed, with no drain because no read of the entry is outstanding.

The SENDING case keeps the read's answer tied to a drained entry. Freeing
the entry at once would let its 3-bit entry generation wrap while the read
waits behind a slow walk, and a later chase in the entry could then take the
old word. The WAIT case never drains an entry that has its answer, because
no second answer will come to release it.

Every chase end is counted once, under one of ``DROP_TIMEOUT``,
``CHASE_CYCLE``, ``CHASE_LIFETIME`` and ``CHASE_OFFWALK``, or under the drop
reason of a notice, which the unit that dropped the read counts. Ends that
meet in one cycle are taken in this order, and only the first is counted:

#. a notice taken by the entry,
#. a timeout,
#. a cycle or read-limit end in stage 3,
#. a walk-check end,
#. the 64th lifetime tick.

A word taken in the cycle of a walk-check or age end is kept, and the entry ends
as in the table. An entry that is already ending counts nothing more, so a
stage-3 result of an entry ended in BUSY is neither a cycle nor a read-limit
end.

Cycle and read limit
--------------------

In stage 3 the next hop VA of a hop entry is hashed and compared with the
valid slots of its walk history (``min(reads, 8)`` of them). A match ends the
entry with ``CHASE_CYCLE``. Otherwise an entry that has sent
``MPF_CHASE_HOP_LIFE`` (64) reads ends with ``CHASE_LIFETIME``. In both cases
the candidates of the last word are still sent.

Lifetime
--------

A 6-bit cycle count runs from reset. Entry ``i`` takes a lifetime tick in
each cycle in which the count equals ``2 * i``, so no two entries tick
together, and a live entry that takes its 64th tick ends with
``CHASE_LIFETIME``. Every entry therefore ends within 4,096 cycles of its
allocation and, when it was sending a read or in the engine, is freed a few
cycles later. Run-ahead entries are normally freed far sooner by their word
or by ``CHASE_TIMEOUT``.

Late check and events
---------------------

Each probe is compared with every run-ahead entry that has not yet taken its
word (ISSUE, SENDING, FOLLOW, LOCAL or WAIT). A match on producer index,
generation and VA line makes a ``LATE`` event. A ``DUP`` notice taken by a
run-ahead entry makes a ``DUP`` event, and a word taken by one makes a
``WORD`` event.

Up to four events can arise in one cycle (``DUP``, late on probe lane 0, late
on probe lane 1, ``WORD``). They are registered and then enter an 8-entry
queue in that order, and the oldest queued event leaves on ``m_cevt`` each
cycle. An event whose index and kind are already queued, or arrive earlier in
the same cycle, is merged with that event, because ``mpf_link`` treats a
repeated event as one (both set a flag). The exception is a ``WORD`` and a
``DUP`` of one index, which act in opposite directions on the proven flag. An
event is not merged while the other kind of the pair is queued for its index,
so that the two reach ``mpf_link`` in order. An event that is neither merged
nor finds room is lost and counted as ``DROP_CHASE_EVT``.

With merging, each index occupies at most a few entries, and a burst is
limited by ``mpf_req``, which delivers one word per cycle. Eight entries
lose no event in the six kernel traces of the top-level testbench.

Context switch
--------------

``ctx_switch`` frees every entry, advances the generation of every entry that
was in use, and clears the engine, the coalescing stage, the local read
register and the pending events. Answers to reads of the old context then
carry an old ``owner_gen`` and are discarded. A value read or candidate
already in an output register carries the old context generation and is
dropped by ``mpf_xlat``.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Increment
   * - ``DROP_STALE``
     - Allocation or grant of an older context generation.
   * - ``DROP_CHASE_FULL``
     - Run-ahead or hop allocation with no free entry.
   * - ``DROP_TIMEOUT``
     - Entry freed after ``CHASE_TIMEOUT``. Several in one cycle are counted
       over the following cycles, up to seven per cycle.
   * - ``DROP_CHASE_EVT``
     - Event lost to a full event queue. Up to four per cycle.
   * - ``RUNAHEAD``
     - Run-ahead allocation taken.
   * - ``HOPS``
     - Read sent by a hop entry, value read or local read.
   * - ``CHASE_OFFWALK``
     - Hop entry ended by the walk check (see `Walk check`_). At most one
       per probe lane and one for the read being sent.
   * - ``CHASE_CYCLE``
     - Hop entry ended on a next VA already in its walk history.
   * - ``CHASE_LIFETIME``
     - Hop entry ended after 64 reads, or entry ended by its 64th lifetime
       tick. At most two per cycle.

Assertions
----------

The checker ``rtl/sva/mpf_chase_checker.sv`` is bound to ``mpf_chase`` and
holds these concurrent assertions. The checker tracks the ``owner_gen`` of
each entry's last read from ``m_vread`` and ``m_lread``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``a_entry_bounded``
     - No entry stays in a timed state for more than ``CHASE_TIMEOUT``
       cycles.
   * - ``a_entry_lifetime``
     - No entry stays out of FREE for more than 4,096 + 32 cycles. The 32
       cover a read or an engine step finished after the end.
   * - ``a_one_hop_per_producer``
     - No two live hop entries share a producer index and context
       generation.
   * - ``a_word_own_generation``
     - An entry moves to READY only on a word whose ``owner_gen`` equals
       that of its own read.
   * - ``a_word_not_to_free``
     - A word for a FREE entry never moves it to READY.
   * - ``a_vread_id_unique``, ``a_lread_id_unique``
     - A value read or local read never leaves with an owner and
       ``owner_gen`` still carried by an unanswered read.
   * - ``a_sending_completes``
     - An entry in SENDING moves to FOLLOW, or to WAIT with its value read
       on ``m_vread`` in the next cycle, whether or not it is ending.
   * - ``a_ending_frees``
     - An ending entry outside SENDING and BUSY is FREE in the next cycle.
   * - ``a_unanswered_wait_drains``
     - An entry that leaves WAIT for FREE without its answer is drained.
   * - ``a_answer_no_drain``
     - An entry that takes its answer is not drained in the next cycle.
   * - ``a_drain_only_free``
     - Only a FREE entry is drained.
   * - ``a_behind_only_at_zero``
     - A hop entry with producer ops in its behind queue has a hop count of
       0, and the queue holds at most two.
   * - ``a_one_end_reason``
     - At most one counted end per entry and cycle, and none after an end
       or a notice of the same allocation.
   * - ``a_alloc_distinct``
     - The two allocation lanes never take the same entry.
   * - ``a_last_entry_to_lane0``
     - With one entry free and both lanes allocating, lane 0 takes it and
       ``DROP_CHASE_FULL`` counts exactly one in the next cycle.

Unit testbench
--------------

``make test-unit-chase`` runs ``dv/unit/run_unit.sh`` (build folder
``$BUILD/chase``, default ``build/chase``), which builds ``mpf_chase`` with ``mpf_req``, both checkers, a
translation stand-in with identity pages and the null and canonical checks,
and an L2 model that answers value reads from a memory image after 20 to 40
cycles unless a case says otherwise (fixed seed). Verilator builds it with
``NPROC`` jobs (2 when unset). Expected reads and candidates come from a
reference of the chase rules in ``chase_ref.svh``. The script prints
``N passed, N failed`` last and exits non-zero on a failure. The simulation
binary (``$BUILD/chase/obj/Vtb_chase``) runs a single case when given
``+CASE=<name>``, the name printed as ``case <name>``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Checks
   * - List walk
     - 100 nodes of 16 bytes (next at +0, val at +8): eight reads, park,
       one read per producer op (probe followed by its grant), no read for a
       probe of another index or generation, parked entry times out.
   * - List lead
     - Two producer ops while the chase walks its first hops: ten reads, then
       park.
   * - Cyclic list
     - Six-node cycle: each line read once, and the word of the sixth read
       ends the chain with ``CHASE_CYCLE``.
   * - Cycles
     - Cycles of 1, 2, 3 and 64 nodes, four nodes to a line (value buffer)
       and three lines apart (L2), walked by producer ops: cycles of up to
       three nodes end with ``CHASE_CYCLE`` after one pass, the 64-node
       cycles end at the 64th read (``CHASE_LIFETIME``, or a ``DUP`` notice
       when that read returns to a line still in the filter).
   * - Shared lines
     - A null-terminated list of 24 nodes, four to a line: every node is
       read, no cycle end.
   * - Off-walk restart
     - Walk A, then the producer loads the first node of list B: one
       ``CHASE_OFFWALK``, the op's grant starts a chase that reads B, and
       the next op on B releases one hop.
   * - One-node cycle, then a list
     - Each op on the one-node cycle starts a chase that ends with
       ``CHASE_CYCLE`` after one read, and the op that moves to list B gets
       eight value reads on B.
   * - Second hop
     - Three hop allocations of one producer in four cycles, with probes:
       one live hop entry, one chain of reads that parks eight nodes ahead
       of the third op.
   * - Probe in sending
     - A probe in the SENDING cycle of the first read at hop count 0, once
       on the walk and once on another list: the first releases the read
       (nine reads, then park), the second ends the chase with
       ``CHASE_OFFWALK`` and the op's grant starts a chase on the other
       list. Expected ends come from a reference of the walk check.
   * - Producer burst
     - Ops one cycle apart from the allocating op, each probe beside the
       previous op's grant. Three ops are followed from behind (eleven
       reads, then park). Five ops end the chase at the fourth, and the
       fourth op's grant restarts it.
   * - Overtaken
     - Two ops while the first word of a new chase is out: the second ends
       the chase with ``CHASE_OFFWALK`` and its grant restarts it two nodes
       on. Only the restarted chase sends candidates.
   * - End in sending
     - An off-walk probe in the cycle a released chase is picked for its
       read: the entry is ending in SENDING, the read still leaves, its word
       is discarded, and the entry is freed once the answer releases the
       drain.
   * - End at answer
     - An off-walk probe one cycle before the first word arrives, and one in
       the word's cycle: the word is taken, no candidate is sent, the entry
       is freed without drain and is allocated again at once.
   * - Dropped op
     - A parked chase and ops on nodes 1, 3 and 4: the op on node 3 releases
       two hops and nothing ends. A later op two nodes past the expected one
       ends the chase.
   * - Lifetime
     - A parked chase released every 200 cycles ends with
       ``CHASE_LIFETIME`` between 4,032 and 4,100 cycles after allocation.
   * - Lost events
     - Late probes on 32 producers, two a cycle: ``DROP_CHASE_EVT`` is
       counted, and delivered plus lost events make 32.
   * - Stride change
     - Verdicts from a stride-table reference: after a stride change and a
       base change the run-ahead reads follow the new stride or base within
       four ops, one read per confident op.
   * - Random walks
     - Two producers (one per bank), each making 40 ops over three lists and
       jumping to an unread node of another list at about one op in five:
       the reads and the ``CHASE_OFFWALK`` count equal those of the walk
       reference in ``chase_ref.svh``, which compares hashes as the RTL does.
   * - Null-terminated list
     - Five nodes: the read at VA 0 gets ``NULL`` and the chain ends.
   * - Follower resend
     - A hop entry follows a run-ahead read on the null page and sends its
       own read when the leader is noticed: two ``NULL`` notices, no
       ``OTHER``, one ``HOPS``. With the L2 never ready and the request unit
       full, a follower joins a read held ahead of ``mpf_req`` 100 cycles
       after it was sent, sends its own read when the leader times out, and
       times out itself: four ``DROP_TIMEOUT`` for four entries, no notice,
       every drain released once the L2 answers.
   * - Run-ahead
     - Two entries on one line (one value read, one local read), LW with
       sign at byte offset 4, all four alphas, a sum that does not fit 64
       bits, a late probe and a probe of another line.
   * - Timeout
     - Answer held 300 cycles: entry freed at 256, late word discarded, entry
       reused.
   * - Timeout reuse
     - Answer held 600 cycles while twelve short entries on the null page come
       and go: no owner and generation reused while the old read is out, every
       null read noticed, the late word discarded.
   * - Event burst
     - Two producers probed late on both lanes every cycle while sixteen
       run-ahead words return: one ``WORD`` per producer, ``LATE`` for both,
       no ``DROP_CHASE_EVT``.
   * - Context switch
     - Four reads in flight: no word, candidate or event after the switch,
       stale answers counted, old-generation allocation dropped.
   * - L2 error and backpressure
     - ``m_l2_req_ready`` random: four reads issued and counted, one answered
       with an error ends its entry with ``L2_ERR``, the others complete.
   * - Full tracker
     - 34 allocations: 32 taken, two ``DROP_CHASE_FULL``, 16 reads in the
       read table and 16 ``DROP_ORT_FULL`` notices, answered reads complete.
   * - Last entry
     - 31 allocations, then one on each lane with one entry free: lane 0's
       allocation is taken and read, lane 1's is dropped with
       ``DROP_CHASE_FULL``.
   * - TLB flush
     - Reads held in the output queue and at its input are withdrawn or
       dropped with a notice and ``DROP_TLB_STALE``, every read is answered
       once and nothing times out.
   * - Reset in mid traffic
     - Reset alone while a hop chase has reads in flight: answers after the
       reset are discarded and counted, an allocation in the first cycle after
       reset completes.
   * - Random run-ahead
     - About 240 allocations over 48 lines with random funct3, offsets,
       ``alpha`` and ``beta`` and a random ``m_l2_req_ready``: every entry
       gets exactly one word or notice, every candidate matches the reference,
       nothing times out.
   * - Run-ahead duplicate
     - Run-ahead reads of lines already in the recent-line filter get a
       ``DUP`` notice and a ``CEVT_DUP`` event for their producer, in order
       with the ``CEVT_WORD`` events. ``NULL`` and ``L2_ERR`` notices and
       hop entries give no ``CEVT_DUP``.

Walk check results
------------------

The walk check was measured on the kernel and synthetic traces of the
top-level testbench. Before is commit ``530a8b1``, which did not compare a
probe at hop count 0, and after is the walk check described above. Covered
L1 misses come from the memory-timing replay (``make test-timing-<trace>``),
and the list figures of the back-to-back replay come from
``make test-top-kernel_list`` and ``make test-top-trace_cyclic_lists``.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Figure
     - Before
     - After
     - Trace
   * - Covered L1 misses, list
     - 66.0%
     - 72.6%
     - ``list``
   * - Covered L1 misses, tree
     - 6.9%
     - 8.7%
     - ``tree``
   * - Covered L1 misses, hash
     - 47.7%
     - 53.6%
     - ``hash``
   * - Covered L1 misses, cyclic lists
     - 66.4%
     - 67.8%
     - ``cyclic_lists``
   * - Covered L1 misses, SpMV
     - 74.1%
     - 74.1%
     - ``spmv``
   * - Value reads issued, back-to-back list walk
     - 413
     - 2,926
     - ``list``
   * - ``CHASE_OFFWALK``, back-to-back list walk
     - 73
     - 3,072
     - ``list``
   * - Node lines of the 64-node cyclic list value-read while walked,
       back-to-back
     - 49 of 63
     - 18 of 63
     - ``cyclic_lists``
   * - Node lines of the 1,500-node cyclic list value-read while walked,
       back-to-back
     - 92 of 866
     - 338 of 866
     - ``cyclic_lists``

In the back-to-back replay the list producer retires an op every one or two
cycles, so it passes every chase within a few ops, and each restarted chase
sends about one read. Over the whole cyclic-lists trace, ``DROP_FILTER``
rose from 168 to 478 and ``CHASE_CYCLE`` fell from 378 to 0, since restarted
chases end before they complete a pass of a short cycle.

The 64-node list loses value reads to a lock between the restart period and
the list length. The producer retires four ops in five cycles, and a
restarted chase sends its first read two cycles after its allocation, with
two later ops in its behind queue, so the op after them ends it. Each chase
therefore reads one node, and the next one starts four ops further on.
With 64 nodes the restarts fall on the same 16 nodes in every pass, and
their lines stay in the recent-line filter after the first pass, because
the walk requests no other line. A monitor trace of the run showed 626
restarts on 18 distinct nodes, all four ops apart after the first few.

Synthesis
---------

The unit was synthesized alone with ``make synth-unit UNIT=chase`` before
and after the payload moved into RAM. The run of ``7bcdd1b`` was given
``SYNTH_MEMORY_MAX_BITS=8192``, as earlier runs of the unit were, but its
memory check shows that the largest array inferred as a memory has 2,048 bits
(``slot_beta_reg`` is a flat vector there). A second run with the stock limit
gave the same figures.
The run of ``4f7a33e`` used the stock flow, and its largest inferred memory
also has 2,048 bits (the word and VA arrays, which are mapped to flops). Slacks
are setup slacks at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 14 12 12 14 14

   * - Commit
     - Cells
     - Macros
     - Cell area (um2)
     - Macro area (um2)
     - Total (um2)
     - Worst slack (ps)
     - Reg-to-reg slack (ps)
   * - ``7bcdd1b``
     - 109,623
     - 0
     - 14,140.6
     - 0
     - 14,140.6
     - 591
     - 1,001
   * - ``4f7a33e``
     - 100,206
     - 10
     - 13,070.2
     - 824.1
     - 13,894.3
     - 442
     - 856
   * - ``377395c``
     - 132,407
     - 10
     - 16,369.2
     - 824.1
     - 17,193.3
     - 199
     - 518
   * - ``d5a6e26``
     - 136,353
     - 10
     - 17,055.8
     - 824.1
     - 17,880.0
     - 261
     - 272

The run of ``d5a6e26`` is the first after the split into seven modules, and
the chase RTL has no other change since ``377395c``. The flow keeps the
module hierarchy (``SYNTH_HIERARCHICAL`` in ``syn/config.mk``), so ABC maps
``mpf_chase_alloc``, ``mpf_chase_walk`` and ``mpf_chase_report`` apart from
the entry state, which costs 3,946 cells and 686.7 um2. The total negative
slack is 0 ps. The worst path runs from the ``s_probe_index`` input through
the walk check into the ``CHASE_LIFETIME`` and ``CHASE_OFFWALK`` counts of
``mpf_chase_report``, and the register-to-register path from a flop of
``mpf_chase`` whose name the netlist does not keep into the
``CHASE_OFFWALK`` count. Yosys took 35 minutes of elapsed time on a shared
machine.

The run of ``377395c`` holds the walk check with its behind queues and the
two-slot compare. Its worst path starts at the ``s_rnote_owner`` input and
ends at an entry timer, and its register-to-register path runs from the
engine's slot valid bits to the event counts. No run between ``4f7a33e``
and ``377395c`` is recorded, so the growth in cells is not split between the
walk check and the changes before it.

Commit ``4f7a33e`` already holds the walk history, the lifetime counters and
the payload RAMs. The worst path starts at the ``s_rnote_owner`` input and ends
at an entry timer. The register-to-register path runs from an entry
generation to an entry timer.

The cells were traced in the netlists: flops by register name, and each
other cell to the registers whose inputs it feeds. Before the change the
payload took 6,656 flops, 17,233 cells of write selection (1,612 um2) and
13,511 cells of 32-way read selection (1,125 um2), over a third of the unit.
The two payload RAMs (ten 32 x 46 register files) replace all of it. After
the change the largest items are these.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Item
     - Flops
     - Other cells
     - Other area (um2)
   * - Walk history, write selection
     - 4,096
     - 9,658
     - 835.0
   * - VA per entry, write selection (allocation lanes and next hop)
     - 2,048
     - 10,082
     - 1,031.8
   * - Word per entry, write selection
     - 2,048
     - 4,731
     - 404.8
   * - Word selection, size and sign (engine input)
     -
     - 5,169
     - 438.2
   * - Late check (line compare on every entry, both lanes)
     -
     - 5,503
     - 747.6
   * - Walk check and end counts
     -
     - 6,129
     - 727.6
   * - Coalescing compare and read issue
     -
     - 6,281
     - 690.9
   * - Local read VA selection
     -
     - 3,372
     - 306.1

The word per entry is the next candidate: at 2,048 bits it stays in flops
behind ``mpf_ram_1r1w``, whose macro threshold is the flow's 4,096 bits, and
two 32 x 46 register files would replace about 1,500 um2. Selecting one
probe lane per entry by its bank bit instead of comparing both lanes was
tried and measured larger (102,985 cells, 13,146.8 um2 of cells), so it was
not kept. ``mpf_chase_engine`` alone has 9,379 cells (1,190.6 um2) and
``mpf_chase_event`` 2,099 cells (275.2 um2), from ``make synth-unit
UNIT=chase_engine`` and ``UNIT=chase_event`` at ``4f7a33e``.
