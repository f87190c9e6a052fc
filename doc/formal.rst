Formal proofs
=============

Three queue and filter modules sit on unit boundaries where a lost, repeated
or reordered item is hard to see from the top level: the op queue of a link
bank (``mpf_link_queue``), the candidate and notice queues of ``mpf_xlat``
(``mpf_xlat_queue``) and the recent-line filter of ``mpf_req``
(``mpf_req_filter``). Each is proved with SymbiYosys against a reference
queue or window written from ``link.rst``, ``xlat.rst`` and ``req.rst``.

Method
------

Every proof reads the unit's RTL file unchanged through ``read_slang``
together with a harness in ``dv/formal/``. The harness drives every input of
the module freely, holds reset in the first cycle and allows a reset in any
later cycle. A shadow model next to the module takes the same inputs and keeps
the expected contents, and the harness compares the module's outputs with it
in immediate assertions, one expression each. Only the shadow and the
assumptions below are written by hand. The module itself is never opened for
the proof, so the proofs need no invariant on internal registers.

A proof is unbounded when the module's parameters allow a small size and
``abc pdr`` closes it. Otherwise a bounded model check from reset is run to
the depth given in the table, and nothing is claimed beyond it.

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

All results were measured with ``make formal``. Each proof must finish within
``FORMAL_TIMEOUT`` (300 s). The proofs run in parallel, the longest
(``link_queue`` and ``req_filter_full_width``) took about 90 s each, and the
whole target two minutes on eight cores.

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
* No progress bound has been proved. The order proof of ``link_queue`` shows
  that an op leaves after at most ``DEPTH - 1`` pops of older ops, so with the
  bank taking one op per cycle it waits at most 31 cycles at full size, but
  the rate of pops is not proved here.
* The chase tracker, the read table of ``mpf_req`` and the miss queue of
  ``mpf_xlat`` have no proof.

Concurrent assertions
---------------------

Each proved property is also written as concurrent SVA in a checker bound to
the module: ``dv/formal/link_queue_props.sv``,
``dv/formal/xlat_queue_props.sv`` and ``dv/formal/req_filter_props.sv``. The
first two reuse the shadow models of the proofs. The filter checker keeps the
last 64 inserted lines itself, so it checks every lookup rather than one
watched line. The assumption of the link queue is an ``assume property``,
which Verilator checks like an assertion.

``dv/formal/props_tb.sv`` binds the checkers to a link queue of 32 entries,
a direct queue (4 entries, two lanes, bypass), a notice queue (10 entries,
four lanes) and the filter, and drives them for 40,000 cycles from
``$urandom`` with seed 11. Push, pop and ready rates change every 500 cycles
so that the queues fill and drain, and reset and clear are asserted at
random. The run fails when an assertion fails, and also when the stimulus
never produced a full-queue drop, a double push, a verdict write, a bypass
pop, or both filter hits and misses.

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
