Code coverage
=============

Code coverage is measured on the top-level testbench of ``verification.rst``.
The testbench in ``build/tb/`` is built once with the bound checkers of
``rtl/sva/`` and Verilator's ``--coverage-line`` and ``--coverage-user``, and
the same binary runs ``make test`` and ``make coverage``. Every run of a test
writes its own data file (``build/tb/<test>.dat``) and its run time in seconds
(``build/tb/<test>.secs``). ``make coverage`` takes the data file of a test of
``TOP_TESTS`` as it is when it is newer than the binary and the test's trace
and the run took at most ``COV_TIMEOUT``, and runs the test again otherwise,
so after ``make test`` no test runs twice. The files are merged with
``verilator_coverage`` and ``dv/scripts/coverage_report.py`` reports the RTL
files of ``rtl/mpf_sim.f``. Checker and testbench files are not counted.

What is counted
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Definition
   * - Line
     - A source line inside a statement block that Verilator instruments in
       ``always`` and ``initial`` processes. It is hit when a block that
       contains it ran at least once.
   * - Branch
     - One arm of an ``if``, a ``case`` item or a ``?:`` operator, in
       processes and in continuous assignments.
   * - Figure
     - Hit lines plus hit branches, over all lines plus all branches.

A continuous assignment without ``?:`` and a module instance carry no line,
so files made only of these (``mpf_top.v``, ``mpf_pc_hash.v``) show no
figure. Points are merged over instances: a branch of ``mpf_xlat_queue`` is
hit when any of its five instances took it. Toggle and expression coverage
are not measured.

The target is 90% of the figure over all RTL files. The check fails when the
figure is below the target, when a test aborts or runs past ``COV_TIMEOUT``
(480 s) and leaves no data file, when the exclusion list has a line that
cannot be parsed or an entry that matches nothing, and when a user cover
point is never hit. A test that finishes with ``FAIL`` still counts toward
the figure, because its data file is complete. Its failure is reported by
``make test-top``.

Cover points
------------

The cover points of the test plan are ``cover property`` statements in
``dv/tb/tb_cover.svh``, which ``tb_top.sv`` includes. They look at the ports
of ``mpf_top`` and at the state of the testbench's own L2 and L2 TLB models,
never inside the RTL. Every point is sampled at the rising edge of ``clk`` and
disabled while ``rst_n`` is low, except the reset points. The point
``reset_with_l2_req`` is sampled at the falling edge, because
``m_l2_req_valid`` is low as soon as ``rst_n`` is low and the request that a
reset removes is only visible in the half cycle before it.

Under ``--coverage-user`` each point is one entry of the data file, named by
its label. The report prints the hits of every point summed over all tests
and fails the check for every point with no hit. The points have no effect on
a test.

.. list-table::
   :header-rows: 1
   :widths: 26 60 14

   * - Cover point
     - Event
     - Hits
   * - ``same_cycle_raw``
     - An older lane of a retire group writes an integer register other than
       ``x0`` that a younger lane of the same group reads.
     - 407216
   * - ``four_loads_in_group``
     - Four user-mode loads in one group, so two records leave and two are
       dropped.
     - 32
   * - ``one_pc_two_loads``
     - Two user-mode loads of one PC in one group.
     - 837
   * - ``switch_with_retire``
     - ``s_ctx_switch`` with at least one retire lane valid.
     - 5
   * - ``switch_read_answered_late``
     - An answer taken after a switch to a value read that the L2 accepted at
       or before the switch.
     - 10
   * - ``flush_walk_in_flight``
     - ``s_ctx_flush`` while a walk accepted by the L2 TLB is not yet
       answered.
     - 1
   * - ``walk_fault``
     - A walk answered with ``m_tlb_rsp_fault``.
     - 566
   * - ``walk_no_user``
     - A walk answered without a fault and with ``m_tlb_rsp_u`` low.
     - 6
   * - ``l2_req_withdrawn``
     - ``m_l2_req_valid`` falls without a transfer.
     - 37
   * - ``l2_req_stalled``
     - ``m_l2_req_valid`` high and ``m_l2_req_ready`` low for 4 cycles in a
       row.
     - 1662
   * - ``l2_rsp_error``
     - An L2 answer taken with ``m_l2_rsp_error``.
     - 20
   * - ``l2_rsp_unmatched``
     - An L2 answer taken that matches no live read (injected, or to a read
       made before a reset).
     - 65
   * - ``issue_pf_l2``
     - A prefetch to the L2 transferred.
     - 50357
   * - ``issue_pf_l1``
     - A prefetch to the L1 transferred.
     - 8676
   * - ``issue_vread``
     - A value read transferred.
     - 9148
   * - ``direct_page_cross``
     - A direct candidate transferred in another page than its producer.
     - 7938
   * - ``apb_slverr``
     - An APB access completed with ``PSLVERR``.
     - 5
   * - ``first_cycle_retire``
     - A retire lane valid in the first cycle after reset.
     - 2
   * - ``first_cycle_switch``
     - ``s_ctx_switch`` in the first cycle after reset.
     - 1
   * - ``first_cycle_flush``
     - ``s_ctx_flush`` in the first cycle after reset.
     - 1
   * - ``first_cycle_feedback``
     - ``s_fb_l1_valid`` or ``s_fb_l2_valid`` in the first cycle after reset.
     - 1
   * - ``first_cycle_l2_rsp``
     - ``m_l2_rsp_valid`` in the first cycle after reset.
     - 2
   * - ``first_cycle_tlb_rsp``
     - ``m_tlb_rsp_valid`` in the first cycle after reset.
     - 1
   * - ``first_cycle_apb``
     - ``s_apb_psel`` (setup phase) in the first cycle after reset.
     - 1
   * - ``reset_with_l2_req``
     - ``rst_n`` asserted while ``m_l2_req_valid`` is high.
     - 1

A request counts as a direct candidate crossing a page when it is a prefetch
to the L1 with a link ``pf_id`` and its physical page differs from that of
the last retired user load whose PC hash has the link index of the
``pf_id``. The last answer of a walk or value read is the testbench's own
record, so an injected answer and an answer to a request made before a reset
are told apart from real ones without looking at the RTL. Stalls are counted
once per cycle from the fourth, so one long stall adds many hits.

Every point is hit. The counts of ``four_loads_in_group``,
``l2_req_withdrawn`` and ``reset_with_l2_req`` come from the run that added
the tests ``four_loads``, ``withdraw`` and ``reset_request``. The other
counts come from the run before it, and those three tests can only add to
them.

Exclusions
----------

``dv/coverage_exclusions.txt`` holds one entry per line with three fields:
the file as named in ``rtl/mpf_sim.f``, a line, a range ``N-M`` or a Python
regular expression between slashes matched against the source line, and the
reason. The file takes no comments. An excluded line also removes every
branch on that line.

The list is empty. Every line and branch missed in the last run can be
reached through the ports of the block (see the gaps below), so none was
excluded.

Results
-------

Measured with ``make coverage``, 33 of 33 tests with data files
(``kernel_spmv`` finished with ``FAIL``), no exclusions.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20

   * - Unit
     - Lines (%)
     - Branches (%)
     - Lines and branches (%)
   * - ``mpf_dep``
     - 100.0
     - 97.7
     - 99.6
   * - ``mpf_stride``
     - 99.8
     - 97.3
     - 99.0
   * - ``mpf_link``
     - 99.6
     - 99.1
     - 99.4
   * - ``mpf_chase``
     - 98.3
     - 97.8
     - 98.1
   * - ``mpf_xlat``
     - 98.7
     - 100.0
     - 99.1
   * - ``mpf_req``
     - 88.4
     - 97.4
     - 91.7
   * - ``mpf_acc``
     - 92.6
     - 88.0
     - 90.4
   * - ``mpf_regs``
     - 100.0
     - 90.0
     - 97.9
   * - RAM wrapper
     - 100.0
     - 100.0
     - 100.0
   * - Total
     - 98.4 (1690 of 1718)
     - 97.4 (795 of 816)
     - 98.1

The run took under three minutes on eight cores, build included.

Gaps
----

The missed points are listed in ``build/cov/missed.txt`` with file, line and
branch. They fall into these groups, each a behaviour that the top-level
tests do not produce.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Behaviour not reached
   * - ``mpf_req``
     - An L2 answer in the same cycle as a value read or local read that
       finds its line in a live read-table entry (the lookup takes the
       answer's outcome at once). A waiter whose read is withdrawn. The
       ``OTHER`` reason of a value read refused at the filter stage.
   * - ``mpf_acc``
     - Accuracy table replacement when no entry is free, the epoch timer,
       saturation of the useful count, and the K and D limit steps.
   * - ``mpf_chase``
     - Byte and halfword producer loads (LB, LH, LBU, LHU) in the word
       engine, more than seven timeouts in one cycle, one event branch.
   * - ``mpf_xlat``
     - The word-crossing check of byte and halfword value reads.
   * - ``mpf_link``
     - A full op queue (``DROP_LINK_QUEUE``), a full direct candidate buffer
       (``DROP_QUEUE_DIRECT``) and the hysteresis-protect branch. The link
       unit testbench fills the op queue (case ``self_loop``), but unit tests
       are not part of this measurement.
   * - ``mpf_stride``
     - Training cache replacement when no entry is free, one candidate
       branch and one confidence saturation.
   * - ``mpf_regs``
     - APB writes to the ``THRESH`` and ``REENABLE`` fields.
   * - ``mpf_dep``
     - One branch of the decoder.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Effect
   * - ``make coverage``
     - Builds the traces and ``build/tb/``, runs in parallel every test whose
       data file cannot be reused, prints ``PASS`` or ``FAIL`` per test with
       ``reused`` or ``run``, the table per file and per unit,
       and ``coverage: NN.N% of RTL lines and branches (target 90%)``. Exits
       non-zero on any failure of the check.
   * - ``make cov-report``
     - Merges the data files already in ``build/tb/`` and prints the report
       again, for example after an edit of the exclusion list.
