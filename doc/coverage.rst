Code coverage
=============

Code coverage is measured on the top-level testbench of ``verification.rst``.
The testbench is built a second time into ``build/cov/`` from the same
sources and flags as ``build/tb/``, with the bound checkers of ``rtl/sva/``,
plus Verilator's ``--coverage-line`` and ``--coverage-user``. Every test of
``TOP_TESTS`` runs with its usual seed and trace and writes its own data
file. The files are merged with ``verilator_coverage`` and
``dv/scripts/coverage_report.py`` reports the RTL files of ``rtl/mpf_sim.f``.
Checker and testbench files are not counted.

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

The testbench contains no covergroup and no ``cover property`` yet, so
``--coverage-user`` adds no point and the report prints ``user cover points:
none in the build``. The cases of the test table in ``verification.rst`` are
therefore checked by their own tests, not measured as cover points.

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
     - Builds the traces and ``build/cov/``, runs every test in parallel,
       prints ``PASS`` or ``FAIL`` per test, the table per file and per unit,
       and ``coverage: NN.N% of RTL lines and branches (target 90%)``. Exits
       non-zero on any failure of the check.
   * - ``make cov-report``
     - Merges the data files already in ``build/cov/`` and prints the report
       again, for example after an edit of the exclusion list.
