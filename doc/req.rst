mpf_req: recent-line filter, read table and L2 channel
======================================================

``mpf_req`` takes translated requests from ``mpf_xlat`` and local reads from
``mpf_chase``, drops repeated lines, keeps value reads in flight toward the L2
and returns the 8-byte word of each answered value read to its chase entry. A
request accepted on ``s_xreq`` in cycle N is in the output queue at the end of
cycle N and shows ``m_l2_req_valid`` in cycle N+1 when the queue was empty.

The unit has two modules. ``mpf_req`` holds the read table, the value buffer,
the waiter table and the output queue, and ``mpf_req_filter`` holds the
recent-line filter. Lookups and answers are decided in the cycle they arrive,
and the waiter table takes their outcome one cycle later, so a word or notice
leaves on ``m_word`` or ``m_rnote`` no earlier than two cycles after its
lookup or answer.

Context and reset inputs
------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Width
     - Description
   * - ``rst_n``
     - 1
     - Reset of the block. Clears everything except the issued flags of the
       read table.
   * - ``rst_por_n``
     - 1
     - Power-on reset, the top-level port. Clears the issued flags.
   * - ``s_ctx_switch``
     - 1
     - The top-level port ``s_ctx_switch``, unregistered.
   * - ``ctx_gen``
     - 4
     - Context generation from ``mpf_dep``. It advances at the end of the
       switch cycle.
   * - ``xlat_flush``, ``xlat_tgen``
     - 1, 4
     - Flush line and TLB generation from ``mpf_xlat``.

Structures
----------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Structure
     - Entries
     - Contents
   * - Recent-line filter
     - 64
     - Full physical line and kind (prefetch or value read) of each of the
       last 64 requests that entered the output queue, replaced oldest first.
       It is kept across a context switch and a TLB flush.
   * - Output queue
     - 2
     - Type, physical line, tag and ``pf_id``. Entry 0 drives ``m_l2_req``.
   * - Read table (ORT)
     - 16
     - Valid, issued and stale flags, physical line and virtual line of each
       value read. The entry index is the L2 tag. The issued flag is kept
       across a reset by ``rst_n`` alone (`Reset`_).
   * - Value buffer
     - 4
     - Physical line, virtual line and the 512-bit data of the last lines
       answered, replaced round robin.
   * - Waiter table
     - 32
     - One slot per chase entry: state, owner flag, read-table index or
       value-buffer index, word index ``VA[5:3]``, entry generation, notice
       reason and a flag for a notice caused by a full value buffer.
   * - Pending updates
     - 3
     - The outcome of this cycle's translated read, local read and answer, for
       the waiter table in the next cycle.

Every structure is in flops. The read table, the value buffer and the waiter
table are searched in parallel with the filter.

Request entry
-------------

``s_xreq_ready`` is high outside reset unless both output-queue entries are
full or the flush line (``xlat_flush``) is high in this cycle. An accepted
request is handled in one cycle. The checks run in the order of the table,
and the first that applies decides.

.. list-table::
   :header-rows: 1
   :widths: 42 30 28

   * - Condition
     - Result
     - Counter
   * - ``s_xreq_gen`` differs from ``ctx_gen``
     - dropped, no notice
     - ``DROP_STALE``
   * - ``s_ctx_switch`` is high (the request is of the old generation)
     - dropped, no notice
     - ``DROP_STALE``
   * - ``s_xreq_tgen`` differs from ``xlat_tgen``
     - dropped, a value read gets notice ``OTHER``
     - ``DROP_TLB_STALE``
   * - Value read, line in the value buffer
     - word served from the buffer
     -
   * - Value read, line in a live read-table entry
     - waits on that entry
     -
   * - Prefetch, line in the filter as either kind
     - dropped
     - ``DROP_FILTER``
   * - Value read, line in the filter as a value read
     - dropped, notice ``DUP``
     - ``DROP_FILTER``
   * - Value read, every read-table entry valid or reserved
     - dropped, notice ``OTHER``
     - ``DROP_ORT_FULL``
   * - Otherwise
     - enters the output queue and the filter with its kind. A value read
       takes the lowest read-table entry that is neither valid nor reserved
       and becomes its owner.
     -

A value read is therefore issued after a prefetch of its line, and the L2
serves it from its own copy. Within the filter window a line is prefetched at
most once and value-read at most once, and a prefetch never follows a value
read of its line.

Prefetches carry tag 0 and value reads carry their read-table index. The
payload of every accepted request is written into the output-queue entry and
read-table entry it would take, and only the valid bits wait for the filter
and the read-table outcome.

Local reads on ``s_lread`` are never refused outside reset and a flush cycle.
One of an older context generation, or one taken while ``s_ctx_switch`` is
high, is dropped (``DROP_STALE``). Otherwise it is served from the value
buffer when its virtual line is there, waits on a live read-table entry of
its virtual line, or gets notice ``OTHER``.

Read table and answers
----------------------

A read-table entry is marked issued when the L2 accepts its request, and the
mark is cleared by the answer. An answer on ``m_l2_rsp`` matches the entry
named by its tag when that entry is issued and its physical line equals the
echoed line. The answer is live when the entry is also valid and not stale.
Every answer that is not live is discarded and counted as
``DROP_RSP_UNMATCHED``, and one that matches a stale or reserved entry frees
the entry.

A good answer frees the entry, is written into the value buffer and, in the
next cycle, moves every waiter of the entry to word delivery. An error answer
frees the entry, is counted once as ``DROP_L2_ERR`` and gives every waiter
notice ``L2_ERR``.

A buffer slot is pinned while a waiter still has a word to take from it,
while a pending update is about to make one, and while a lookup of the same
cycle hits it. The answer goes to the first slot from the round-robin pointer
that is not pinned. When all four are pinned the line is not kept, its
waiters get notice ``OTHER``, and each of these notices is counted as
``DROP_VBUF_FULL``. A lookup that joins a read answered in the same cycle
takes the answer's outcome when its update reaches the waiter table.

Delivery
--------

Words leave on ``m_word`` and notices on ``m_rnote``, at most one of each per
cycle, one cycle after the waiter is picked. Words and notices have a
round-robin pointer each. The waiter picked is the first one with a word (or
notice) at or after the pointer, counting up and wrapping, and the pointer
then moves to the entry after it. A waiter that owns its read and one that
joined it are treated alike. The word is bits ``[64*VA[5:3] +: 64]`` of the
buffered line, and ``mpf_chase`` applies the load size and sign.

A pick is made in every cycle in which a waiter has a word, so at most
``MPF_CHASE_ENTRIES - 1`` (31) other words are picked before a given waiter.
This gives the delivery bound below, which holds under any traffic on the
request, local-read and answer ports. A context switch clears the waiters
instead.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - From
     - Word or notice on ``m_word`` or ``m_rnote`` at the latest in
   * - Cycle N of the answer on ``m_l2_rsp``, for every waiter of the read,
       owner or joined
     - Cycle N + 34 (``MPF_CHASE_ENTRIES`` + 2)
   * - Cycle N of a lookup on ``s_xreq`` or ``s_lread`` that hits the value
       buffer or is dropped
     - Cycle N + 34
   * - First cycle with the waiter in word or notice delivery
     - 32 cycles later

The two extra cycles are the pending-update register and the output register.
The bound is 18 cycles at the ``MPF_SMALL`` size of 16 chase entries.

Every value read accepted on ``s_xreq`` and every local read of the current
generation gets exactly one word or one notice, unless a context switch clears
it or a newer read of the same chase entry replaces its waiter slot (the entry
has then timed out and discards the answer by its generation).

Output queue and issue
----------------------

The head of the queue drives ``m_l2_req`` and holds it until
``m_l2_req_ready``. Each transfer produces one ``m_issue`` event in the next
cycle, with the type and ``pf_id``, and increments ``ISSUE_PF_L2``,
``ISSUE_PF_L1`` or ``ISSUE_VREAD``.

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - State
     - ``rst_n`` alone
     - ``rst_por_n``
   * - Issued flags of the read table, and the lines of issued entries
     - kept
     - cleared
   * - Every other flag, queue, pointer, waiter and counter increment
     - cleared
     - cleared

While ``rst_n`` is low the valid outputs, ``s_xreq_ready``, ``s_lread_ready``
and ``m_l2_rsp_ready`` are low, so no request or answer transfers and the
issued flags do not change. After a reset by ``rst_n`` alone an entry that is
issued and not valid is reserved. It is never allocated, so its tag is not
used again while the L2 holds the read, and its answer, matched on tag and
line, is counted as ``DROP_RSP_UNMATCHED`` and frees it. Until then fewer
than 16 value reads can be outstanding. ``rst_por_n`` must be low with
``rst_n`` at power-on, because the issued flags start unknown, and is never
low while ``rst_n`` is high.

Context switch, TLB flush and translation off
---------------------------------------------

``mpf_req`` acts on the port ``s_ctx_switch`` in the cycle in which it is
high (the switch cycle). ``ctx_gen`` advances at the end of that cycle, so
every request or local read taken in it, and every one of an older
generation later, is dropped. Because the port has 500 ps of input delay
(``syn/constraints.sdc``), it gates only flop enables, clears and counts,
never a lookup.

``mpf_xlat`` raises ``xlat_flush`` for one cycle after a TLB flush, with
``xlat_tgen`` advanced, and for one cycle after ``s_ctx_xlat_en`` falls, with
``xlat_tgen`` unchanged. ``mpf_req`` keeps the previous ``xlat_tgen`` to tell
the two apart. When both come in the same cycle it is handled as a TLB flush.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - State
     - Context switch (``s_ctx_switch``)
     - TLB flush
     - Translation off
   * - Request or local read in the event cycle
     - dropped (``DROP_STALE``), nothing enters the output queue or the
       filter
     - handled as usual
     - handled as usual
   * - Output queue
     - withdrawn at the end of the event cycle, each request counted as
       ``DROP_WITHDRAW``, so ``m_l2_req_valid`` is low in the next cycle
     - withdrawn, each request counted as ``DROP_TLB_STALE``
     - withdrawn, each request counted as ``DROP_WITHDRAW``
   * - Head of the queue in the event cycle
     - can still transfer, and is then not withdrawn
     - held back (``m_l2_req_valid`` low)
     - held back (``m_l2_req_valid`` low)
   * - Read not yet issued
     - entry freed at once
     - entry freed at once, its waiters get notice ``OTHER``
     - entry freed at once, its waiters get notice ``OTHER``
   * - Read accepted by the L2, including in this cycle
     - marked stale at the end of the event cycle, so every answer from the
       next cycle on is counted as ``DROP_RSP_UNMATCHED`` and frees its entry
     - kept live
     - kept live
   * - Value buffer
     - cleared
     - cleared (words already picked from it are still delivered)
     - cleared (words already picked from it are still delivered)
   * - Waiter table and pending updates
     - cleared
     - kept
     - kept

An answer in the event cycle is matched against the read table as it was
before the event. A good answer to a live read in the switch cycle frees its
entry and is not counted, and its word is discarded with the waiters.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Increment
   * - ``DROP_STALE``
     - Request or local read of an older context generation, or taken in the
       switch cycle.
   * - ``DROP_TLB_STALE``
     - Request of an older TLB generation at entry, or withdrawn by a flush.
   * - ``DROP_FILTER``
     - Prefetch whose line is in the filter, or value read whose line is in
       the filter as a value read.
   * - ``DROP_ORT_FULL``
     - Value read with no read-table entry that is free and not reserved.
   * - ``DROP_WITHDRAW``
     - Request withdrawn by a context switch or by translation turned off.
   * - ``DROP_VBUF_FULL``
     - Notice ``OTHER`` to a waiter whose line was not kept because every
       value-buffer slot was pinned, counted when the notice leaves.
   * - ``DROP_RSP_UNMATCHED``
     - Answer matching no live read, including answers to stale reads and to
       reads issued before a reset by ``rst_n`` alone.
   * - ``DROP_L2_ERR``
     - Error answer to a live read.
   * - ``ISSUE_PF_L2``, ``ISSUE_PF_L1``, ``ISSUE_VREAD``
     - Request accepted by the L2.

Counts leave on ``m_cnt_inc`` one cycle after the event.

Assertions
----------

``rtl/sva/mpf_req_checker.sv`` is bound to every instance and checks that:

* ``m_l2_req`` holds its payload until accepted except after a switch or
  flush, and ``m_l2_req_valid`` is low while ``xlat_flush`` is high,
* ``m_l2_req_valid`` and ``m_l2_rsp_ready`` are low in reset,
* the output queue neither overflows nor leaves a hole, and a request
  entering it shows ``m_l2_req_valid`` in the next cycle unless a flush line
  withdraws it,
* the output queue is empty in the cycle after a switch cycle
  (``a_switch_empties_queue``),
* within a 64-request window kept by the checker itself, no prefetch enters
  the queue on a line of the window and no value read on a line with a value
  read in the window, and the filter's hits of each kind agree with that
  window (``a_no_repeat_in_window``, ``a_filter_kinds``),
* nothing of an older context or TLB generation enters the queue,
* no two live read-table entries share a line,
* no entry is allocated while valid or reserved, the issued flags equal the
  reads the checker sees held by the L2, and no value read is presented with
  a tag the L2 still holds, across a reset by ``rst_n`` alone too
  (``a_alloc_not_reserved``, ``a_reserved_matches_held``,
  ``a_tag_not_held``),
* no waiter keeps a word or a notice for ``MPF_CHASE_ENTRIES`` cycles without
  being picked (``a_word_within_entries``, ``a_note_within_entries``).

Unit test
---------

``make test-unit-req`` runs ``dv/unit/run_unit.sh``, which builds the
testbench in ``dv/unit/req/`` with Verilator, assertions on and random initial
state, and ends with an ``N passed, N failed`` line (``SEED`` selects the
seed, 1 by default). The testbench holds a cycle reference of the unit,
written from this document and from the request-path sections of
``interface.rst``. In every cycle it compares every output of the unit with
the reference: both ready signals, the ``m_l2_req`` valid and payload, words,
notices, issue events and all counter increments. It also checks on its own
that within 64 transfers between two withdrawals no line leaves on
``m_l2_req`` as a prefetch after a request of the line, or as a value read
after a value read of the line, and that every valid and ready output is low
in reset. The L2 model accepts requests with a set probability and answers
value reads after a random latency, with optional error answers and answers
that match nothing, and holds an answer presented in reset until it
transfers. A case passes when it ends without a mismatch and its counter
totals are in the stated range.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Stimulus
   * - ``prefetch_l1``
     - Prefetch-to-L1 and prefetch-to-L2 through the unit, then a repeat of the
       first line, which the filter drops
   * - ``read_waits``
     - A translated value read and a local read join an outstanding read of
       their line and are served after its owner, then a read is served from
       the value buffer
   * - ``join_on_answer``
     - A read joins a line in the cycle of its answer, once with a good answer
       and once with an error answer
   * - ``join_starve``
     - 120 value reads, one a cycle, answered 12 cycles later, so answers for
       other lines come one a cycle. Entry 31 joins the read of entry 30
       with a local read, and its word must leave within 34 cycles of the
       answer. The word is compared with the reference in every cycle, and
       at least one other word must leave while entry 31 waits.
   * - ``withdraw``
     - Output queue full with the L2 not ready, withdrawn by a context
       switch, by a TLB flush and by translation turned off
   * - ``vbuf_full``
     - Five lines with 30 waiters answered back to back, so the fifth answer
       finds every slot pinned (``DROP_VBUF_FULL``)
   * - ``filter_window``
     - 64 distinct lines, then repeats inside and just outside the window
   * - ``ort_full``
     - 17 value reads with none answered, then a read after one answer
   * - ``errors_unmatched``
     - Error answer, answers with a wrong line or tag, a repeated answer and
       an answer to a read made stale by a context switch
   * - ``switch_cycle``
     - A switch while the head transfers, with a prefetch and then a value
       read taken in the switch cycle (``DROP_STALE``, not issued, not in the
       filter), and a switch with a value read behind the head, which is
       withdrawn (``DROP_WITHDRAW``) while its line stays in the filter
   * - ``switch_answers``
     - 15 value reads held by the L2, the last accepted in the switch cycle,
       answered one a cycle from the next cycle on. ``DROP_RSP_UNMATCHED``
       must rise by 15, and 16 new reads must then issue.
   * - ``read_after_prefetch``
     - A value read after a prefetch of its line issues, a prefetch after a
       value read or prefetch of its line is dropped, and after a flush has
       emptied the value buffer a second value read of the line is dropped
       with notice ``DUP``
   * - ``reset_reserved``
     - Four reads issued, one answered, then a reset by ``rst_n`` alone with
       the answer of another presented during the reset and taken after it.
       New reads skip the reserved tags, a read of a reserved line gets its
       own tag and its word, the pre-reset answers are counted, and the
       table is full one read earlier while a tag is reserved.
   * - ``random`` (three runs)
     - 4,000 cycles of value reads, local reads and prefetches over 121 lines,
       with stale generations, switches, flushes, translation off and resets
       by ``rst_n`` alone with the L2 still answering, at L2 readiness 100, 50
       and 20 percent and answer latencies of 2 to 8, 5 to 40 and 1 to 3
       cycles

Synthesis
---------

Figures from ``make synth-unit UNIT=req`` at the slow corner before placement.
The first run is on the RTL of commit ``85a02fc`` and was made with
``SYNTH_HIERARCHICAL=1`` on the command line, which keeps ``mpf_req_filter``
as its own module. The second is on the RTL of ``b0b0467``, with the
round-robin delivery, and the flow now keeps the hierarchy by default
(``syn/config.mk``). The third is on the RTL of ``5692ba4``, with the
switch taken from the port, the filter kinds and the issued flags kept across
a reset of the block alone. The default flattened run does not finish (see
`Mapping time`_). The netlists were timed with the checks of
``syn/sta.tcl``, which skip hierarchical instances.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Figure
     - ``85a02fc``
     - ``b0b0467``
     - ``5692ba4``
   * - Standard cells
     - 46,922
     - 46,626
     - 46,910
   * - Area
     - 6,862.7 um2
     - 6,865.1 um2
     - 6,904.8 um2
   * - Worst setup slack
     - +825 ps (``m_l2_rsp_tag`` to a value-buffer line flop)
     - +763 ps (``m_l2_rsp_tag`` to a value-buffer line flop)
     - +778 ps (``m_l2_rsp_tag`` to a value-buffer line flop)
   * - Total negative slack
     - 0 ps
     - 0 ps
     - 0 ps
   * - Register to register
     - +1,424 ps (read-table line to a filter entry enable)
     - +1,361 ps (``word_ptr_reg`` to ``m_word_data``)
     - +1,325 ps (``word_ptr_reg`` to ``m_word_data``)
   * - Yosys CPU time
     - 123 s
     - 217 s
     - 95 s

Mapping time
~~~~~~~~~~~~

The unit as it was before commit ``70806ef`` did not finish technology
mapping: one run was still in ABC after more than 70 minutes, against about
3 minutes for 90,000 cells elsewhere. Run step by step with ``yosys-abc`` on
the netlist that Yosys writes for ABC (68,000 AIG nodes, 131 levels),
``&dc2``, ``&syn2`` and ``&if`` of ``abc_speed.script`` each took under ten
seconds, while the SAT-based choice computation (``&dch``, also inside
``&synch2``) did not finish in 150 s, with or without its light and
no-snapshot options. Cutting the outputs of the line comparators (filter hit,
read-table and value-buffer matches, answer match) into free inputs brought
``&dch`` on the cone of the waiter table from 35 s, with an 11,600-node SAT
cone and 85 undecided SAT calls, to 8 s, with a 1,400-node cone and none
undecided. On the version with the pending-update registers below, cutting
the filter hit alone let ``&dch`` finish on the whole unit in under 100 s.

In that version the comparator results drove the 32 waiter slots, the
value-buffer victim, the index encoders and the write enables of the payload
flops in the same cycle, through 32-step priority chains, per-waiter
variable-index writes and a variable part-select of the 2,048-bit value
buffer. The unit now has these changes:

* The waiter table takes the outcome of lookups and answers one cycle later
  from the pending-update registers.
* Picks are one-hot lowest-bit vectors with OR encoders, and the pins, the
  delivery fields and the word select are AND-OR terms over one-hot vectors.
  The AIG is 79 levels deep before balancing and 53 after.
* Payload flops of the output queue and the read table are written on every
  accepted request, into entries that are free, so only valid bits wait for
  the filter verdict.

With these changes the hierarchical run takes 123 s of CPU time, where the
same run on commit ``70806ef``, which had only the one-hot picks, took 354 s.
The flattened run was stopped after 18 minutes of CPU time in ABC. What
remains is the recent-line filter hit, which must decide the queue push in
its own cycle to keep the direct path at six cycles, and the write enables of
the 3,200 filter line flops behind it. Keeping ``mpf_req_filter`` as its own
module (``SYNTH_HIERARCHICAL=1``) cuts there, so the unit needs that setting,
which ``syn/config.mk`` does not make.
