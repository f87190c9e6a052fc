mpf_xlat: candidate queues, checks and micro-TLB
================================================

``mpf_xlat`` takes prefetch and value-read candidates from four sources,
checks each one, translates it through a 16-entry micro-TLB and hands it to
``mpf_req`` as a physical line. One candidate is checked per cycle. A
candidate that hits in the micro-TLB reaches ``m_xreq_valid`` in the cycle
after it arrives, and a miss waits in a four-entry miss queue while a walk
goes to the L2 TLB. Every candidate that is not forwarded is counted once,
and every value read of the current context gets exactly one request or one
drop notice.

The unit is built from six modules, one per file in ``rtl/``, with every port
connected by name.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``mpf_xlat``
     - Translation generation and flush outputs, miss queue replay, output
       register, notice queue, stale backlog and counts. Instantiates the
       others.
   * - ``mpf_xlat_arb``
     - Candidate words and their address flags, the four candidate queues,
       fixed-priority arbitration and the candidate select
   * - ``mpf_xlat_check``
     - Checks 1 to 9 on the selected candidate, its outcome (forward, park
       or drop), queue pop and notice reason
   * - ``mpf_xlat_queue``
     - Multi-push shift queue with optional bypass, used for the four
       candidate queues and the notice queue
   * - ``mpf_xlat_utlb``
     - Micro-TLB: CAM lookup, fill and replacement
   * - ``mpf_xlat_missq``
     - Miss queue, walk slots, walk request register, response matching,
       ``m_tlb_req`` and ``m_tlb_rsp``

The layout of the candidate word is private to ``mpf_xlat_arb``, which hands
the selected candidate out as separate fields. The miss queue word is packed
and unpacked in ``mpf_xlat``.

Candidate queues
----------------

Each source has its own valid-only queue of ``MPF_CAND_QUEUE_DEPTH`` (4)
entries. The direct queue takes one candidate per link bank lane, so up to two
per cycle, lane 0 first. An arrival is accepted when it fits in the slots that
were free at the start of the cycle, counting an earlier lane of the same
cycle. A pop in the same cycle does not make room for it. A rejected arrival is
counted as ``DROP_QUEUE_<source>``, and a rejected value read also gets a
notice with reason ``MPF_NOTE_OTHER``.

When a queue is empty its oldest arrival is offered to the arbiter in the
cycle it arrives, and it is written into the queue only if it is not taken.

.. list-table:: Sources
   :header-rows: 1
   :widths: 16 10 18 26 30

   * - Source
     - Lanes
     - Request type
     - Enable
     - Queue drop counter
   * - value read
     - 1
     - ``VREAD``
     - ``ctrl_chase_en``
     - ``DROP_QUEUE_VREAD``
   * - chase
     - 1
     - ``PF_L2``
     - ``ctrl_chase_en``
     - ``DROP_QUEUE_CHASE``
   * - direct
     - 2
     - ``PF_L1``, or ``PF_L2`` when ``ctrl_l1_en`` is 0
     - ``ctrl_direct_en``
     - ``DROP_QUEUE_DIRECT``
   * - stride
     - 1
     - ``PF_L2``
     - ``ctrl_stride_en``
     - ``DROP_QUEUE_STRIDE``

The canonical, null-page and word-crossing flags are stored with the
candidate. For value-read, chase and stride candidates they are computed from
the input port in the arrival cycle. A direct candidate brings its flags from
the flops of the link's candidate buffer (`Direct candidate path`_), and only
``s_direct_va_ok`` is combined with them here. Only VA[47:0] is kept, because
every forwarded address is canonical.

Pipeline
--------

Cycle N is the cycle a candidate is at the head of its queue, or arrives at an
empty queue. In that cycle the arbiter picks the first valid source in the
order value read, chase, direct, stride. The chosen candidate's page number is
looked up in the micro-TLB, its ``pf_id`` goes to ``mpf_acc`` on
``m_dis_pf_id``, and all checks are resolved. A forwarded candidate is written
into the output register at the end of cycle N, so ``m_xreq_valid`` is high in
cycle N+1, which is cycle 5 of the direct-path budget.

.. list-table:: Cycle split
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - arrival
     - canonical, null-page and crossing flags from the input port (direct
       candidates bring theirs), queue write or bypass
   * - N
     - arbitration, 4:1 candidate select, generation and enable checks, link
       disable query, micro-TLB CAM (16 x 36-bit compare) and PPN select,
       outcome, queue pop, output register or miss queue write
   * - N+1
     - ``m_xreq_*`` from flops

The longest path in cycle N starts at the stage register of the link's direct
candidate buffer, whose first candidate reaches the direct queue in the cycle
it leaves that register. It runs through the source priority and the
candidate select, out to ``mpf_acc`` for the link disable query and back, and
through the checks into the notice queue (`Direct candidate path`_). The
micro-TLB lookup is in parallel with the query. The only logic after the
output flops is the staleness gate on ``m_xreq_valid`` (a 4-bit and a 4-bit
compare).

A hit that finds the output register busy stays at the head of its queue. A
miss or a drop does not need the output register, so it completes in cycle N
even while the register waits for ``m_xreq_ready``.

Direct candidate path
~~~~~~~~~~~~~~~~~~~~~

A direct candidate leaves ``mpf_link_direct`` in the cycle after its op's
sums, and is checked here in that same cycle when both queues on its way are
empty. To keep that cycle short, the buffer compares the slot lines and
computes the address flags before its stage register, so every direct input
below comes from flops through the buffer's bypass and read multiplexers.

.. list-table:: Direct candidate inputs, one lane per link bank
   :header-rows: 1
   :widths: 26 74

   * - Port
     - Meaning
   * - ``s_direct_valid``
     - Candidate of the current generation, one per VA line of the op
   * - ``s_direct_va``
     - Candidate address. Bits 47:0 are used.
   * - ``s_direct_va_ok``
     - The full-width sum fits 64-bit signed
   * - ``s_direct_canon``
     - VA[63:47] all equal
   * - ``s_direct_null``
     - VA[47:12] is 0
   * - ``s_direct_pf_id``, ``s_direct_gen``
     - ``{1, link index, slot}`` and the context generation

Check 4 of a direct candidate is ``s_direct_va_ok`` and ``s_direct_canon``,
and check 5 is ``s_direct_null``. In the whole-design synthesis of
``b029f6b`` the path from the buffer's VA register through its line merge and
bypass, the arbitration, the disable query and the checks into the notice
queue had -87 ps. Moving the line compares and the flags ahead of the
register brought the same path from -346 ps to +150 ps in a wrapper of the
two buffers, this unit and ``mpf_acc`` (``synthesis.rst``, Direct candidate
path into mpf_xlat).

Checks
------

The checks are applied in the order of the table. The first failing check
drops the candidate, increments its counter, and, for a value read of the
current generation, queues a notice with the given reason.

.. list-table::
   :header-rows: 1
   :widths: 5 45 22 28

   * - #
     - Check
     - Counter
     - Notice reason
   * - 1
     - The generation equals ``ctx_gen``.
     - ``DROP_STALE``
     - none
   * - 2
     - ``ctrl_en`` and the source enable are set, and a chase or direct
       candidate with ``pf_id[11]`` set is not disabled (``s_dis_disabled``).
     - ``DROP_DISABLED``
     - ``OTHER``
   * - 3
     - ``s_ctx_xlat_en`` is high.
     - ``DROP_XLAT_OFF``
     - ``OTHER``
   * - 4
     - ``va_ok`` is set and VA[63:47] are all equal.
     - ``DROP_NONCANON``
     - ``NONCANON``
   * - 5
     - VA[47:12] is not 0.
     - ``DROP_NULL``
     - ``NULL``
   * - 6
     - A value read's bytes (size from ``funct3[1:0]``, offset VA[2:0]) lie
       in one aligned 8-byte word.
     - ``DROP_CROSS``
     - ``CROSS``
   * - 7
     - The micro-TLB entry is not a fault entry.
     - ``DROP_FAULT``
     - ``FAULT``
   * - 8
     - The entry has R, U and cacheable set.
     - ``DROP_PERM``
     - ``PERM``
   * - 9
     - On a miss, the miss queue is not full.
     - ``DROP_MISSQ``
     - ``OTHER``

A value read of an old generation gets no notice. Its chase entry was cleared
by the context switch, and a notice could otherwise reach a new entry that
reuses the owner and owner generation.

Micro-TLB
---------

The micro-TLB has ``MPF_UTLB_ENTRIES`` (16) flop entries, fully associative on
VPN (VA[47:12]). An entry holds the VPN, the PPN, a fault bit and a permitted
bit (R and U and cacheable, X ignored). A walk that returns a fault installs a
negative entry, so a bad page costs one walk until the next flush or switch.
A fill takes the lowest invalid entry, otherwise the entry under a
round-robin pointer, which then advances. The micro-TLB holds one ASID. It is
cleared on a context switch and on a TLB flush. A walk is only sent for a page
that missed and has no walk in flight, so a page is never installed twice.

Walks and the miss queue
------------------------

A candidate that passes checks 1 to 6 and misses is parked in the miss queue.
The queue replays strictly in arrival order from its head. Each entry is in
one of three states.

.. list-table:: Miss queue entry states
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - NEED
     - No walk yet. Blocked while a stale walk to the same VPN is in flight.
   * - WAIT
     - A live walk to its VPN is in flight, the entry names the walk id.
   * - DONE
     - The walk answered. PPN, fault and permitted bits are held in the
       entry, so a replay never depends on the micro-TLB still holding the
       page.

A new entry becomes DONE at once when a live answer for its VPN arrives in the
same cycle, WAIT when a live walk to its VPN is in flight or is sent in that
cycle, and NEED otherwise. No second walk is ever sent for a page that has one
in flight.

There are ``MPF_WALKS`` (2) walk slots, and the slot number is
``m_tlb_req_id``. In each cycle the oldest NEED entry that is not blocked takes
the lowest slot that is neither busy nor reserved (`Reset`_), and every NEED
entry of the same VPN moves to WAIT on that slot. The request is raised into a
register, with ``s_ctx_asid`` captured, and is shown on ``m_tlb_req`` from the
next cycle until ``m_tlb_req_ready``. Because the ASID changes only with a
context switch and a walk is never first shown in a switch cycle, the captured
ASID is the one of the cycle in which the walk is first shown. The slot is busy
from the cycle the walk is raised until its answer returns. No walk is raised
in the cycle of a context switch or TLB flush.

An answer is matched on ``m_tlb_rsp_id``, the echoed VPN and ASID, and a slot
whose request has already been accepted. It is live when the slot is not
stale and no flush or switch is being taken in that cycle. A live answer
fills the micro-TLB and moves the WAIT entries of that slot to DONE. Every
other answer is counted as ``DROP_TLB_UNMATCHED``. A matching answer frees its
slot even when it is stale, and the answer to a reserved slot frees the
reservation. ``m_tlb_rsp_ready`` is high in every cycle outside reset.

A NEED entry is blocked while a stale walk or a reserved slot holds its VPN,
so the walks that the L2 TLB holds are always to distinct pages. The entry
gets its walk after that answer.

At the head of the miss queue a DONE entry is replayed. When translation is
disabled it is dropped (``DROP_XLAT_OFF``), a fault entry is dropped
(``DROP_FAULT``), an entry without permission is dropped (``DROP_PERM``), and
otherwise it takes the output register, ahead of any hit of that cycle. A head
entry marked dead by a flush is dropped with ``DROP_TLB_STALE``, one per
cycle. Value reads dropped here get a notice (``FAULT``, ``PERM`` or
``OTHER``).

Output
------

The output register drives ``m_xreq_*``. The fields are the request type,
``pa_line = {PPN, VA[11:6]}``, ``va_line`` (VA[63:6]), ``word`` (VA[5:3]),
``pf_id`` (0 for value reads), ``gen``, ``tgen`` (the translation generation
in force when the request was loaded), and ``owner`` and ``owner_gen`` (0 for
prefetches). The payload never changes while the request waits. ``m_xreq_valid``
is the register's valid bit gated by ``gen == ctx_gen``, by ``s_ctx_switch``
low, by ``tgen == m_tgen`` and by ``s_ctx_xlat_en``, so a request that goes
stale while it waits, that waits in a switch cycle, or that waits while
translation is off, falls without a handshake and is dropped at the next edge.
It is counted as ``DROP_STALE`` when its generation is old or the cycle is a
switch cycle, as ``DROP_TLB_STALE`` when only its translation generation is
old, and as ``DROP_XLAT_OFF`` otherwise. A value read dropped here gets notice
``OTHER``, except in a switch cycle.

Drop notices
------------

Notices leave on ``m_xnote_*`` at one per cycle from a ten-entry queue that
takes up to four per cycle (queue entry, check, replay, output). Every notice
belongs to a value read held in the unit (four in the value-read queue, four
in the miss queue, one in the output register) or arriving in that cycle, and
one leaves in every cycle the queue is not empty. Ten entries therefore never
overflow, and the checker asserts it. No notice is queued in a switch cycle,
and the notice queue is cleared at its end. A notice leaving in the switch
cycle belongs to the old context.

TLB flush
---------

``s_ctx_flush`` is registered. At the edge that samples it, ``m_tgen``
increments and ``m_flush`` is high for the following cycle. At the same edge
the micro-TLB is cleared, both walk slots are marked stale, and every miss
queue entry, including one parked in the flush cycle, is marked dead. A walk
answer arriving in the flush cycle is discarded. ``mpf_req`` takes no request
while ``m_flush`` is high. From the
next cycle on, a request with the old ``tgen`` falls and is dropped, and that
includes one loaded in the flush cycle, which used the old micro-TLB. Dead miss queue entries drain one per
cycle as ``DROP_TLB_STALE``. Nothing is held back in the flush cycle, so the
cost of a flush is the walks that follow it.

Translation off
---------------

``s_ctx_xlat_en`` is used as it arrives by check 3, by the replay of the miss
queue head and by the output register gate, so nothing is loaded or offered
to ``mpf_req`` in a cycle in which it is low. It is also registered, and in
the cycle after it falls ``m_flush`` is high while ``m_tgen`` stays as it
was. ``mpf_req`` withdraws its output queue on that pulse and tells it from a
TLB flush by the unchanged ``m_tgen``. The micro-TLB and the walks are kept.

Context switch
--------------

The unit takes ``s_ctx_switch`` from the port and acts on it in the cycle in
which it is high (the switch cycle, S). ``ctx_gen`` from ``mpf_dep`` still
holds the old generation in S and the new one from S+1. Everything the unit
holds or receives in S is of the old generation.

.. list-table:: Context switch, cycle by cycle
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Effect
   * - S-1
     - A walk raised here would first be shown in S, with the ASID of S-1.
   * - S
     - Nothing is checked, replayed or raised as a walk, and no notice is
       queued. ``m_xreq_valid`` is low. A walk raised in S-1 is not shown. A
       walk shown before S stays on ``m_tlb_req`` and can transfer, with the
       ASID it was first shown with. A walk answer is discarded
       (``DROP_TLB_UNMATCHED``) and frees its slot.
   * - end of S
     - The four candidate queues, the miss queue, the micro-TLB and the notice
       queue are cleared, and arrivals of S are kept. The output register is
       dropped. A walk request that did not transfer in S is withdrawn and
       frees its slot, and the walks the L2 TLB holds are marked stale.
   * - S+1 on
     - ``m_tlb_req_valid`` is low in S+1. Candidates of the old generation,
       those kept from S included, fail check 1. Answers to stale walks are
       discarded, counted as ``DROP_TLB_UNMATCHED`` and free their slots.

Value reads cleared or dropped in S get no notice, since ``mpf_chase`` clears
its entries with the switch.

Every cleared candidate is counted as ``DROP_STALE``. Up to 20 can be cleared
at once, more than one counter increment holds, so the count goes into a
backlog that is emitted at up to five per cycle in the following cycles.

``s_ctx_switch`` has the 500 ps input budget of every port, so it enters late
in the cycle: it gates the candidate valid after the source priority, the
replay, the walk raise, the output valid and one notice lane, and it selects
the clear of the queues and the backlog sum.

Reset
-----

Every valid output (``m_xreq_valid``, ``m_tlb_req_valid``, ``m_xnote_valid``)
and ``m_tlb_rsp_ready`` is gated by ``rst_n``, so they are low in every reset
cycle, including the first. ``rst_n`` resets all other control state except
one reserve bit per walk slot.

A reset by ``rst_n`` alone can come while the L2 TLB holds walks of the unit,
and it answers them after the reset. In each reset cycle a slot whose walk the
L2 TLB accepted and has not answered is marked reserved. The slot's VPN and
ASID are kept with it. A reserved slot takes no walk, and a miss to its page
waits (`Walks and the miss queue`_). Its answer is matched on id, VPN and ASID,
discarded, counted as ``DROP_TLB_UNMATCHED``, and clears the reserve bit. A
walk that was raised but not accepted when the reset came reserves nothing.
``rst_por_n`` clears the reserve bits and is required low with ``rst_n`` at
power-on, when the L2 TLB holds no walk.

.. list-table:: Reset inputs
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Clears
   * - ``rst_n``
     - All control state but the walk slot reserve bits
   * - ``rst_por_n``
     - The walk slot reserve bits

Interface requirements
----------------------

* The L2 TLB must answer every walk it accepts, in any order, also across a
  reset by ``rst_n`` alone. A walk slot is reused only after its answer, so a
  walk that is never answered holds its slot.
* The L2 TLB holds a response while ``m_tlb_rsp_ready`` is low.
* The ASID is expected to change only together with a context switch. The
  micro-TLB is not tagged with the ASID.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Counter
     - Incremented for
   * - ``DROP_QUEUE_VREAD``, ``_CHASE``, ``_DIRECT``, ``_STRIDE``
     - Arrival at a full queue (direct: up to 2 per cycle)
   * - ``DROP_STALE``
     - Check 1, a request whose generation went stale in the output register,
       and candidates cleared by a context switch
   * - ``DROP_DISABLED``, ``DROP_NONCANON``, ``DROP_NULL``, ``DROP_CROSS``,
       ``DROP_MISSQ``
     - Checks 2, 4, 5, 6 and 9
   * - ``DROP_XLAT_OFF``, ``DROP_FAULT``, ``DROP_PERM``
     - Checks 3, 7 and 8, and the same at replay. ``DROP_XLAT_OFF`` also counts
       a request withdrawn from the output register while translation is off
   * - ``DROP_TLB_STALE``
     - Dead miss queue entries and requests whose ``tgen`` went stale in the
       output register
   * - ``DROP_TLB_UNMATCHED``
     - Walk answers that are not live
   * - ``WALKS``
     - Walk requests accepted by the L2 TLB

Assertions
----------

``rtl/sva/mpf_xlat_checker.sv`` is bound to ``mpf_xlat``. The individual
check results it reads (``gen_ok``, ``enable_ok``, ``canon_ok``, ``page_ok``,
``word_ok``) are taken from ``u_check`` by hierarchical reference in the bind.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - Checked
   * - Reset
     - Valid outputs and ``m_tlb_rsp_ready`` low in reset, ready high outside
   * - Output handshake
     - Payload stable while waiting, valid falls only on a stale generation
       or with translation off, never valid with translation off
   * - Output content
     - Current ``gen`` and ``tgen``, canonical, non-null VPN, known type
   * - Translated
     - Every load of the output register comes from a micro-TLB hit that
       passed every check, or from a DONE miss queue entry with permission,
       and carries that PPN
   * - Micro-TLB
     - At most one entry matches a VPN
   * - Queues
     - Candidate and miss queues within depth, no park into a full miss
       queue, notice queue never drops and stays within depth, stale backlog
       bounded
   * - Walks
     - Request stable while waiting unless withdrawn in a switch cycle, ASID
       of the cycle it is first shown, never on a busy or reserved id (at most
       two), never to the VPN of the other outstanding walk (shadowed from the
       ports, the shadow kept across ``rst_n`` and cleared by ``rst_por_n``)
   * - Context switch
     - No walk raised or first shown in a switch cycle, none shown in the
       cycle after it, no ``m_xreq_valid`` in it
   * - Reserved slots
     - A slot is never both busy and reserved, and no walk is raised on a
       reserved slot
   * - Value reads
     - Exactly one request or notice per value read of the current
       generation, never both, never for a read not pending. Reads are told
       apart by owner and ``owner_gen``, which ``mpf_chase`` keeps unique
       among the reads in flight.

Unit test
---------

``make test-unit-xlat`` runs ``dv/unit/run_unit.sh``, which builds the
testbench in ``dv/unit/xlat/`` with
Verilator, assertions on and random initial state, and prints one line per
test and a final ``N passed, N failed`` line (``SEED`` selects the seed, 1 by
default). The testbench holds its own model of the checks and of per-ASID,
per-flush page tables, and an L2 TLB model that answers walks after a random
delay in any order, with occasional unmatched answers, and holds its answers
while ``rst_n`` is low. The model fails a walk sent on an id or to a page it
still holds. Context switches follow the port timing (the new ASID in the
switch cycle, the new generation from the next cycle), and the testbench
checks the switch rules of `Context switch`_ at the ports. Every forwarded request
is matched to an injected candidate and its physical line and permission are
checked against the page table. Every candidate is either forwarded or found
in exactly one counter, and every value read is answered. Without overload the
counters must equal the model's reasons exactly.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - Case
   * - ``latency_hit_next_cycle``
     - A warm direct candidate is presented in the next cycle
   * - ``one_walk_per_page_hit_under_miss``
     - Three candidates on one page make one walk, a hit passes them
   * - ``flush_marks_walk_stale``
     - A walk outstanding across a flush is discarded, its candidate is
       dropped as stale, and the page is walked again
   * - ``random_clean``, ``random_clean_high_half``
     - Bad addresses, faults, permissions and stale candidates, exact counts
   * - ``random_enables_and_xlat_off``
     - Each enable, ``ctrl_l1_en`` and translation off in turn, exact counts
   * - ``random_overload*``
     - All sources near full rate, output and walk backpressure, 32 pages,
       with flushes, switches or both
   * - ``reset_in_mid_traffic``
     - Reset under traffic with walks outstanding, traffic in the first
       cycle after reset
   * - ``xlat_off_withdraws_output``
     - A hit held in the output register by a low ``m_xreq_ready`` when
       ``s_ctx_xlat_en`` falls is withdrawn and counted as ``DROP_XLAT_OFF``,
       ``m_flush`` is high for one cycle and ``m_tgen`` does not move
   * - ``switch_walk_raised_or_waiting``
     - A walk raised in the cycle before a switch is never shown, a walk left
       waiting through the switch cycle is withdrawn, both candidates count as
       ``DROP_STALE``, and both slots take walks afterwards
   * - ``switch_withholds_output``
     - A hit held in the output register is not offered in the switch cycle
       and counts as ``DROP_STALE``
   * - ``reset_keeps_walk_reserved``
     - A walk held by the L2 TLB across a flush and a reset by ``rst_n``
       alone keeps its id, the other page walks on the other id, the held
       page waits, the old answer counts as ``DROP_TLB_UNMATCHED``, and the
       page is forwarded with its new translation
   * - ``power_on_reset_frees_slots``
     - A reset with ``rst_por_n`` low, with the L2 TLB empty, frees a
       reserved slot, so two walks are outstanding again

Synthesis
---------

The figures below are from ``make synth-unit UNIT=xlat`` at the slow corner
before placement. The first column is an earlier run with the flow's
flattened mapping. ``syn/config.mk`` now keeps the module hierarchy, and the
flow flattens the modules under its size threshold, so ``mpf_xlat_arb`` and
``mpf_xlat_check`` are mapped together with ``mpf_xlat`` while the queues,
the micro-TLB and the miss queue are mapped on their own. The second column
is the RTL with the direct candidate flags and before the split into
``mpf_xlat_arb`` and ``mpf_xlat_check``, the third is the RTL after it, and
the fourth is the RTL that takes ``s_ctx_switch`` from the port and reserves
walk slots across a reset by ``rst_n`` alone.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - ``70806ef``, flattened
     - ``df59cc8``
     - ``b673dea``
     - ``686ce22``
   * - Standard cells
     - 19,206
     - 20,734
     - 20,441
     - 20,984
   * - Area (um2)
     - 2,723.8
     - 3,109.1
     - 2,919.8
     - 2,974.6
   * - Worst setup slack (ps)
     - +545
     - +452
     - +326
     - +448
   * - Total negative slack (ps)
     - 0
     - 0
     - 0
     - 0
   * - Register to register (ps)
     - +1,143
     - +653
     - +620
     - +688
   * - Yosys CPU time (s)
     - 135
     - 69
     - 77
     - not recorded

In the hierarchical runs the worst endpoints are the notice queue entries,
reached from an input port with its 500 ps budget (``s_vread_valid`` in the
second run, ``s_direct_valid[1]`` in the third and fourth). In the netlist of
the fourth run the worst path from ``s_ctx_switch`` has +1,122 ps and the
worst from ``rst_por_n`` +1,947 ps. The worst
register-to-register path runs from a candidate queue count through the head
valid, the source priority and the candidate select into the micro-TLB
compare, the hit reduction, the check outcome and the notice queue. The split
does not change the logic, and the differences between the last three
columns were not traced.
