mpf_req: recent-line filter, read table and L2 channel
======================================================

``mpf_req`` takes translated requests from ``mpf_xlat`` and local reads from
``mpf_chase``, drops repeated lines, keeps value reads in flight toward the L2
and returns the 8-byte word of each answered value read to its chase entry. A
request accepted on ``s_xreq`` in cycle N is in the output queue at the end of
cycle N and shows ``m_l2_req_valid`` in cycle N+1 when the queue was empty.

The unit has two modules: ``mpf_req`` holds the read table, the value buffer,
the waiter table and the output queue, and ``mpf_req_filter`` holds the
recent-line filter.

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
     - Full physical line of each of the last 64 requests that entered the
       output queue, of every type, replaced oldest first. It is kept across a
       context switch and a TLB flush.
   * - Output queue
     - 2
     - Type, physical line, tag and ``pf_id``. Entry 0 drives ``m_l2_req``.
   * - Read table (ORT)
     - 16
     - Valid, issued and stale flags, physical line and virtual line of each
       value read. The entry index is the L2 tag.
   * - Value buffer
     - 4
     - Physical line, virtual line and the 512-bit data of the last lines
       answered, replaced round robin.
   * - Waiter table
     - 32
     - One slot per chase entry: state, owner flag, read-table index or
       value-buffer index, word index ``VA[5:3]``, entry generation and notice
       reason.

Every structure is in flops. The read table, the value buffer and the waiter
table are searched in parallel with the filter.

Request entry
-------------

``s_xreq_ready`` is high outside reset unless both output-queue entries are
full or a context switch or TLB flush is in progress in this cycle. An
accepted request is handled in one cycle. The checks run in the order of the
table, and the first that applies decides.

.. list-table::
   :header-rows: 1
   :widths: 42 30 28

   * - Condition
     - Result
     - Counter
   * - ``s_xreq_gen`` differs from ``ctx_gen``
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
   * - Line in the filter
     - dropped, a value read gets notice ``DUP``
     - ``DROP_FILTER``
   * - Value read, read table full
     - dropped, notice ``OTHER``
     - ``DROP_ORT_FULL``
   * - Otherwise
     - enters the output queue and the filter. A value read takes the lowest
       free read-table entry and becomes its owner.
     -

Prefetches carry tag 0 and value reads carry their read-table index.

Local reads on ``s_lread`` are never refused outside a switch or flush cycle.
One of an older context generation is dropped (``DROP_STALE``). Otherwise it
is served from the value buffer when its virtual line is there, waits on a
live read-table entry of its virtual line, or gets notice ``OTHER``.

Read table and answers
----------------------

A read-table entry is marked issued when the L2 accepts its request. An answer
on ``m_l2_rsp`` matches the entry named by its tag when that entry is valid
and issued and its physical line equals the echoed line. Every other answer is
discarded and counted as ``DROP_RSP_UNMATCHED``. An answer that matches a
stale entry frees the entry and is counted the same way.

A good answer frees the entry, is written into the value buffer and moves
every waiter of the entry to word delivery. An error answer frees the entry,
is counted once as ``DROP_L2_ERR`` and gives every waiter notice ``L2_ERR``.

A buffer slot is pinned while a waiter still has a word to take from it, and
while a lookup of the same cycle hits it. The answer goes to the first slot
from the round-robin pointer that is not pinned. When all four are pinned the
line is not kept and its waiters get notice ``OTHER``. A lookup in the cycle of
an answer to the entry it hits takes the answer's outcome at once.

Delivery
--------

Words leave on ``m_word`` and notices on ``m_rnote``, at most one of each per
cycle, one cycle after the waiter is picked. Owners of a read are picked
before waiters that joined it, and the lowest chase index goes first within
each group. The word is bits ``[64*VA[5:3] +: 64]`` of the buffered line, and
``mpf_chase`` applies the load size and sign.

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

Context switch and TLB flush
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - State
     - Context switch (``ctx_switch``)
     - TLB flush (``xlat_flush``)
   * - Output queue
     - withdrawn, each request counted as ``DROP_WITHDRAW``
     - withdrawn, each request counted as ``DROP_TLB_STALE``
   * - Read not yet issued
     - entry freed at once
     - entry freed at once, its waiters get notice ``OTHER``
   * - Read accepted by the L2, including in this cycle
     - marked stale, freed by its answer
     - kept live
   * - Value buffer
     - cleared
     - cleared (words already picked from it are still delivered)
   * - Waiter table
     - cleared
     - kept

The head of the queue can still transfer in the cycle of the event. An answer
in that cycle is matched against the read table as it was before the event.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Increment
   * - ``DROP_STALE``
     - Request or local read of an older context generation.
   * - ``DROP_TLB_STALE``
     - Request of an older TLB generation at entry, or withdrawn by a flush.
   * - ``DROP_FILTER``
     - Prefetch or value read whose line is in the filter.
   * - ``DROP_ORT_FULL``
     - Value read with no free read-table entry.
   * - ``DROP_WITHDRAW``
     - Request withdrawn by a context switch.
   * - ``DROP_RSP_UNMATCHED``
     - Answer matching no live read, including answers to stale reads.
   * - ``DROP_L2_ERR``
     - Error answer to a live read.
   * - ``ISSUE_PF_L2``, ``ISSUE_PF_L1``, ``ISSUE_VREAD``
     - Request accepted by the L2.

Counts leave on ``m_cnt_inc`` one cycle after the event.

Assertions
----------

``rtl/sva/mpf_req_checker.sv`` is bound to every instance and checks that
``m_l2_req`` holds its payload until accepted except after a switch or flush,
that the output queue neither overflows nor leaves a hole, that a request
entering the queue shows ``m_l2_req_valid`` in the next cycle, that no line enters
the queue twice within a 64-request window (kept by the checker itself), that
nothing of an older context or TLB generation enters the queue, that no two
live read-table entries share a line and that a live read has at most one
owner.
