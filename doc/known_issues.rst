Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built or a weakness found by a probe or by reasoning, with its reason.
Failing tests listed here stay in the suite and are kept out of the CI
verdict by name (``TOP_KNOWN_FAIL`` in ``dv/tb.mk``, ``known`` rows in
``dv/mutants/mutants.tsv``).

Sign-off
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Whole-design synthesis not completed
     - ``make synth`` on ``mpf_top`` reached technology mapping at about
       509,000 generic gates and was stopped after it could not finish in
       the time available. No whole-design slack, cell count or area exists.
       The per-unit figures in ``synthesis.rst`` are from
       ``make synth-unit``.
   * - ``mpf_req`` not timed as a unit
     - Its ``make synth-unit`` run did not finish technology mapping, first
       on a loaded machine and again on an otherwise idle machine, where it
       was stopped after about 30 minutes in ABC.
   * - ``mpf_dep`` and ``mpf_link`` timed only with hierarchical synthesis
     - With the stock flattened flow, technology mapping of either unit does
       not finish in the time available (``dep.rst`` and ``link.rst``,
       Synthesis). Both units were timed with ``SYNTH_HIERARCHICAL=1`` given
       to ``make synth-unit``, which ``syn/config.mk`` does not set. On such
       a netlist ``syn/sta.tcl`` stops at its first hierarchical instance, so
       the figures come from the same checks applied to every leaf cell.
   * - Second link stage misses 400 MHz
     - In ``make synth-unit UNIT=link SYNTH_HIERARCHICAL=1`` the path from
       the op's hash through the OB selection and the 68-bit subtraction into
       the range check has -81 ps, and the inputs ``ctx_gen`` and
       ``ctx_switch`` reach it with -248 and -191 ps (``link.rst``,
       Synthesis). Two restructurings did not close it.
   * - ``mpf_stride`` timing after the eight-entry miss file
     - The install chain grew from 11 to 16 steps. It is estimated at about
       2.1 ns and has not been synthesized since (the last measured figure,
       +364 ps, is for the four-entry version).
   * - Layout not run
     - ``make pnr`` is written and has not been run, so no routed, hold or
       fast-corner figure exists, and the netlist has not been simulated
       from X.
   * - Mutant ``m28`` survives
     - ``m28`` (the default consumer hash of an unselected observation slot
       in ``mpf_link_ob``) survives ``test-unit-link``. The value is masked
       by the slot's valid bit downstream, but no equivalence proof or
       killing test exists, and the two waivers are used by ``m22`` and
       ``m24``. It is kept out of the mutant verdict by name.
   * - Whole-design equivalence proofs for mutants
     - Only ``m14`` is proved equivalent (eqy on ``mpf_link_update``). The
       waived rows ``m22`` and ``m24`` rest on the written arguments in the
       table.
   * - Formal depth
     - The recent-line filter proofs are bounded (140 cycles with 2-bit
       lines, 6 cycles at full width). No progress bound is proved for the
       chain tracker or the read table.

Design
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Stride training cache of 16 entries
     - A loop with more than 16 load PCs misses the training cache on every
       record, so its loads get no stride verdict and no run-ahead. The 1R1W
       stride RAM gives one refill and one write-back per cycle, which
       sustained misses on both lanes exceed.
   * - Stride miss file
     - A fifth consecutive cycle in which both records miss on new PCs drops
       a training record (``stride.rst`` gives the exact condition). No
       kernel reaches it.
   * - Micro-TLB not tagged with the ASID
     - The micro-TLB assumes the ASID changes only with a context switch
       event, as ``interface.rst`` requires of the core.
   * - Output register of ``mpf_xlat`` and translation enable
     - A request already in the ``mpf_xlat`` output register when
       ``s_ctx_xlat_en`` falls can still issue, one request at most.
   * - Possible second hop chase
     - An op of the same producer that reaches the last link stage within
       about two cycles of a hop-allocating op does not yet see the chase as
       active and could allocate a second hop entry for the producer. Found
       by reading the code, not by a test.
   * - Held chase entry
     - A chase entry that times out with its read still outstanding is not
       reused until that read is answered. If another unit broke the
       one-answer-per-read rule, the entry would stay out of use until the
       next context switch or reset.
   * - Short cyclic lists
     - A cyclic list of four nodes or fewer is answered from the value
       buffer, so the filter does not end its chase. The chase is still
       bounded by the hop limit and the producer's ops, and no line is
       requested twice.
   * - Filter kept across a context switch
     - The first value read of a new context to a line the old context
       requested within the filter window is dropped as a duplicate and
       ends its chain.
   * - Uncounted notice when the value buffer is full
     - When all four value-buffer lines are held with words still to
       deliver, a waiting chase entry gets an ``OTHER`` notice that no
       counter records.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Unit references written beside the RTL
     - The unit references of ``mpf_acc``, ``mpf_regs``, ``mpf_dep``,
       ``mpf_link``, ``mpf_stride`` and ``mpf_xlat`` were written by the
       designer of each unit from the specification. The top-level model is
       independent of the RTL.
   * - Completeness with chasing on
     - Run-ahead and hop candidates, and direct candidates of run-ahead ops,
       are checked as allowed by the model but not as expected, so the
       top-level tests with chasing on check that every request is legal
       much more strongly than that nothing was lost.
   * - ``mpf_req`` unit paths
     - ``mpf_req`` has no testbench of its own. Prefetch-to-L1 through it, a
       translated value read waiting on an outstanding read of its line, the
       ``DROP_WITHDRAW`` count, all four value-buffer lines held, and
       ``DROP_CHASE_EVT`` are not aimed at by any unit case.
   * - Noise target missed on the ``rand_values`` trace
     - The noise target is met on the random-value test (``test-top-noise``,
       0 prefetches in 10,000 loads). On the ``rand_values`` trace, whose
       array of values is itself strided and where a quarter of the pairs
       index a table as ``8 * v + base`` (a real link), the block issues 243
       prefetches (10.8 per 1,000 loads, 54 reported useful) and 1,990 value
       reads over 22,513 loads (``test-top-trace_rand_values``), against a
       target of under 1 prefetch per 1,000 loads.
