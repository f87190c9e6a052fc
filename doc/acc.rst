Accuracy monitor
================

The accuracy monitor (``mpf_acc``) measures how many prefetches are used. It
counts the prefetches that ``mpf_req`` issues and the demand hits that the L1D
and the L2 report on prefetched lines. Per link it keeps a short history and
disables a link that is rarely useful. Over the whole block it measures the
accuracy of every 512 prefetches and sets the limits on the run-ahead distance
K and the stride distance D.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``ctrl_k_max``, ``ctrl_d``
     - in
     - 5, 5
     - ``LIMITS.K_MAX`` and ``LIMITS.D``, both 1 to 16.
   * - ``ctrl_link_thresh``
     - in
     - 5
     - ``THRESH.LINK_THRESH``.
   * - ``ctrl_low_thresh``, ``ctrl_high_thresh``
     - in
     - 8, 8
     - ``THRESH.LOW`` and ``THRESH.HIGH``, in 1/256.
   * - ``ctrl_reenable``
     - in
     - 20
     - ``REENABLE.CYCLES``.
   * - ``s_issue_valid``, ``s_issue_type``, ``s_issue_pf_id``
     - in
     - 1, 2, 12
     - One request accepted by the L2, valid-only.
   * - ``s_fb_l1_valid``, ``s_fb_l1_pf_id``
     - in
     - 1, 12
     - Demand hit in the L1D on a prefetched line, valid-only.
   * - ``s_fb_l2_valid``, ``s_fb_l2_pf_id``
     - in
     - 1, 12
     - Demand hit in the L2 on a prefetched line, valid-only.
   * - ``s_dis_pf_id``
     - in
     - 12
     - pf_id of the candidate that ``mpf_xlat`` is checking.
   * - ``s_dis_disabled``
     - out
     - 1
     - The link of ``s_dis_pf_id`` is disabled, in the same cycle.
   * - ``m_k_limit``, ``m_d_limit``
     - out
     - 5, 5
     - Current K and D limits.
   * - ``m_cnt_inc``
     - out
     - 45 x 3
     - Counter increments (``USEFUL_L1`` and ``USEFUL_L2`` only).

Events
------

Every input event is registered before use. An issue counts only when its type
is prefetch-to-L2 or prefetch-to-L1. Value reads are not prefetches and are
ignored. A pf_id with bit 11 set names a link slot (``{1, index[8:0],
slot[1:0]}``) and is tracked per link as well as globally. Any other pf_id is a
stride prefetch and is counted globally only. Every feedback event, whatever
its pf_id, counts as useful in the global epoch and increments ``USEFUL_L1`` or
``USEFUL_L2``. Up to one issue and two feedback events are taken per cycle.

Link table
----------

The table has 64 entries in flops and is searched in full on the low 11 bits of
the pf_id.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Content
   * - valid
     - 1
     - Entry in use.
   * - tag
     - 11
     - pf_id[10:0] of the link slot.
   * - issued
     - 4
     - Issues in the current window, 0 to 15.
   * - useful
     - 5
     - Feedback events in the current window, saturating at 31.
   * - state
     - 2
     - Open, settle or disabled.
   * - timer
     - 20
     - Cycles left in the settle time or while disabled.
   * - age
     - 2
     - Epoch ends since the entry was taken, its link last issued or its
       window last started, saturating at 2.

A link prefetch that finds no entry allocates one, with its issue count set
to 1, its useful count and its age to 0. The lowest-numbered invalid entry is
taken first. When every entry is valid, a round-robin pointer chooses the
first idle entry at or after the pointer, wrapping at 63, and then moves to
the entry after the one it chose. An entry is idle when it is open and its age
is 2. The age is cleared when the entry is taken, on every issue of its link
and when its window starts again, and it is incremented at every epoch end
(`Epoch and limits`_). A clear wins over an epoch end in the same cycle. A
taken idle entry loses the count of its window. Settling and disabled entries
are never taken, so every link that gets an entry reaches its verdict while it
keeps issuing, and a penalty cannot be lifted by eviction. When no entry is
free or idle, the issue is not tracked. Feedback for a link without an entry
is counted only globally.

Every issue of a tracked link increments its issue count, and every feedback
event for it increments its useful count. The 16th issue closes the window and
starts the settle time, in which feedback for the link is still counted for
``MPF_ACC_SETTLE`` (256) more cycles and its issues are not counted. The
settle time is needed because a link that runs ahead issues its prefetches in
bursts, and the first demand hit on such a line often comes hundreds of cycles
after the issue.

The verdict is taken in the last cycle of the settle time. For a 16th issue
on ``s_issue`` in cycle ``t``, feedback on ``s_fb_l1`` and ``s_fb_l2`` up to
cycle ``t + MPF_ACC_SETTLE`` is counted. ``s_issue_valid`` is high in the
cycle after the transfer on ``m_l2_req``, while the feedback inputs are the
block's own ports, so counted from the transfer each of these cycles is one
later (``interface.rst``, Accuracy monitor). When the useful count is below
``LINK_THRESH``, the link is disabled and its timer is loaded from
``REENABLE``. Otherwise a new window starts. The counts restart at zero in
either case. A disabled link ignores issues and feedback. Its timer counts
down, and the link is enabled again with a new window after ``REENABLE``
cycles (one cycle when ``REENABLE`` is 0).

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - State
     - Behaviour
     - Next state
   * - open
     - Issues and feedback are counted.
     - settle at the 16th issue, timer loaded with ``MPF_ACC_SETTLE``
   * - settle
     - Feedback is counted, issues are ignored, the timer counts down.
     - disabled or open when the timer reads 1
   * - disabled
     - ``s_dis_disabled`` answers for the link, the timer counts down.
     - open when the timer reads 0 or 1

``mpf_xlat`` asks for the state of a link in the same cycle.
``s_dis_disabled`` is high when ``s_dis_pf_id`` has bit 11 set and matches a
disabled entry. It is computed from registered table state only, so the path
is one 64-way compare of 11 bits.

Epoch and limits
----------------

An epoch is 512 prefetch issues, link and stride together. The monitor counts
the issues and the useful events of the epoch (saturating at 1023). The 512th
issue closes the epoch, and the accuracy, useful / 512, is compared with the
thresholds by cross-multiplication, with no divider.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Condition at the end of an epoch
     - Effect
   * - ``useful * 256 < LOW * 512``
     - K limit and D limit halve, down to 1, also when the next condition
       holds (``LOW`` above ``HIGH``).
   * - ``useful * 256 > HIGH * 512``, and not the condition above
     - K limit grows by one up to ``K_MAX``, D limit by one up to ``D``.
   * - otherwise
     - No change.

Useful events in the cycle of the 512th issue belong to the closing epoch.
Both counts then restart at zero.

The stored limits reset to 16. ``m_k_limit`` is the smaller of the stored K
limit and ``K_MAX``, and ``m_d_limit`` the smaller of the stored D limit and
``D``, so the outputs follow a lowered register in the next cycle and never
exceed it. The stored limits are clamped the same way in every cycle, so
raising ``K_MAX`` or ``D`` again does not raise a limit at once. Out of reset
the K limit is 16 and the D limit is 4.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event in cycle ``t`` at the ports of ``mpf_acc``
     - First cycle it is seen
   * - 16th issue of a useless link, on ``s_dis_disabled``
     - ``t + 2 + MPF_ACC_SETTLE``
   * - Re-enable of that link
     - ``t + 2 + MPF_ACC_SETTLE + REENABLE``
   * - 512th issue of an epoch, on ``m_k_limit`` and ``m_d_limit``
     - ``t + 2``
   * - Feedback, on ``m_cnt_inc``
     - ``t + 1``
   * - Register write ending in cycle ``w``, on ``m_k_limit`` and
       ``m_d_limit``
     - ``w + 1``

The inputs are registered because ``s_issue_valid`` follows the L2 handshake
and the feedback comes from outside the block. In the next cycle the three
registered pf_ids are compared with every tag, the victim is chosen from
registered state in parallel, and every entry and the epoch counters are
updated. That stage holds an 11-bit compare, a 64-input OR and a 5-bit add and
compare, well inside 2.5 ns.

The table takes about 2,880 flops, the largest part in the 64 timers. The
settle time reuses the timer of the entry and adds one state flop per entry,
and the age adds two. The register slave reads ``m_k_limit`` and
``m_d_limit`` into ``STATUS``.

Verification
------------

``make -C dv/unit/regs`` runs the testbench of ``mpf_acc`` and ``mpf_regs``
together under Verilator, with the bound checkers, against a cycle-level
reference model in C++. It checks ``s_dis_disabled``, ``m_k_limit`` and
``m_d_limit`` in every cycle. Its directed cases cover a never-useful link
disabled for exactly ``REENABLE`` cycles after its settle time and disabled
again after its re-enable, a useful link kept enabled, halving to 1 with no
feedback, growth with full feedback, both threshold boundaries, and lowering
and raising ``K_MAX``. Two cases issue 16 prefetches in a burst with no
feedback in the window. In the first, the useful events arrive during the
settle time, the last of them in its final cycle, while the link keeps
issuing, and the link stays enabled until a second, useless window. In the
second, one event arrives a cycle after the settle time and the link is
disabled. A random case of 20,000 cycles drives 96 pf_ids through the table,
so replacement and both verdicts are exercised.

The checker ``rtl/sva/mpf_acc_checker.sv`` asserts that no two valid entries
hold one tag, that a disabled or settling entry is valid, that
``s_dis_disabled`` matches the table, that a settle time that ends without a
replacement lasts exactly ``MPF_ACC_SETTLE`` cycles, that a link is disabled
only at such a verdict, that the K and D limits stay within 1 and their
register, and that only the two ``USEFUL`` increments are ever non-zero.
