Known issues
============

Each entry is a failing test, a missed target, a feature not yet built or a
weakness found by a probe or by reasoning, with its reason. Failing tests
listed here stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Stride training cache of 16 entries
     - A loop with more than 16 load PCs still misses the training cache on
       every record, so its loads get no stride verdict and no run-ahead.
       The 1R1W stride RAM gives one refill and one write-back per cycle,
       which two misses per cycle exceed.
   * - Micro-TLB not tagged with the ASID
     - The micro-TLB assumes the ASID changes only with a context switch
       event, as ``interface.rst`` requires of the core.
   * - Output register of ``mpf_xlat`` and translation enable
     - A request already in the ``mpf_xlat`` output register when
       ``s_ctx_xlat_en`` falls can still issue, one request at most.
   * - Reference model written beside the unit tests
     - The ``mpf_acc``, ``mpf_regs``, ``mpf_link``, ``mpf_stride`` and
       ``mpf_xlat`` unit references were written by the designer of each
       unit from the specification. The top-level model is independent of the
       RTL.
