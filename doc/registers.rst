Registers
---------

Software reaches the block through an APB4 slave with a 12-bit byte address
and 32-bit data. Every register is 32 bits wide at a word-aligned offset. The
C header ``sw/mpf_regs.h`` carries the same offsets, fields and counter
indices and is kept in step with ``rtl/mpf_defs.vh`` by hand.

APB access
~~~~~~~~~~

Every transfer completes without wait states. ``s_apb_pready`` is low while
``rst_n`` is low and in the first cycle after reset, and high in every later
cycle. A transfer whose setup phase falls in the first cycle after reset
therefore completes in its access phase. A transfer started during reset is
held in its access phase until ``s_apb_pready`` rises.

A read returns the register as it was in the setup phase. A write takes effect
at the end of the access phase, so a transfer that follows it sees the new
value. Byte strobes (``s_apb_pstrb``) are honoured on every read-write
register, and a byte whose strobe is low keeps its value. Reserved bits read
as zero and ignore writes. ``s_apb_pprot`` is not checked.

``s_apb_pslverr`` is asserted only in the access phase, together with
``s_apb_pready``, in these cases:

* the address is not the offset of a register in the table below (this
  includes an address that is not a multiple of 4),
* the transfer writes a read-only register (``STATUS``, ``ID`` or a counter).

A read that fails returns zero, and a write that fails changes nothing.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 14 10 16 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x000``
     - ``CTRL``
     - RW
     - ``0x0000003f``
     - Enables and counter clear.
   * - ``0x004``
     - ``LIMITS``
     - RW
     - ``0x00080410``
     - Run-ahead, stride distance and hop limits.
   * - ``0x008``
     - ``THRESH``
     - RW
     - ``0x00a04002``
     - Accuracy thresholds.
   * - ``0x00c``
     - ``REENABLE``
     - RW
     - ``0x0000ffff``
     - Time a disabled link stays disabled.
   * - ``0x010``
     - ``STATUS``
     - RO
     - ``0x00000410``
     - Current limits and generations.
   * - ``0x014``
     - ``ID``
     - RO
     - ``0x4d500100``
     - Block identifier.
   * - ``0x100`` to ``0x1b0``
     - ``CNT[0..44]``
     - RO
     - ``0x00000000``
     - Event counters, ``CNT[n]`` at ``0x100 + 4 * n``.

CTRL
~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - ``EN``
     - RW
     - 1
     - Block enable. When 0, every candidate is dropped as ``DROP_DISABLED``.
   * - 1
     - ``STRIDE_EN``
     - RW
     - 1
     - Stride candidates enabled.
   * - 2
     - ``DIRECT_EN``
     - RW
     - 1
     - Direct link candidates enabled.
   * - 3
     - ``RUNAHEAD_EN``
     - RW
     - 1
     - Run-ahead chases enabled.
   * - 4
     - ``HOP_EN``
     - RW
     - 1
     - Hop chases along self-links enabled.
   * - 5
     - ``L1_EN``
     - RW
     - 1
     - Prefetch-to-L1 allowed. When 0, prefetch-to-L1 candidates are sent as
       prefetch-to-L2.
   * - 8
     - ``CNT_CLEAR``
     - W1
     - 0
     - Writing 1 (with ``PSTRB[1]`` high) clears every counter. Reads as 0.
   * - 31:9, 7:6
     - reserved
     - RO
     - 0
     -

The other fields of a ``CTRL`` write that sets ``CNT_CLEAR`` are written as
usual. The clear discards every event presented up to and including the cycle
of the write's access phase, and counting restarts with the events of the next
cycle.

LIMITS
~~~~~~

A written field is clamped to its range after the byte strobes are applied, so
a value of 0 becomes the minimum and a value above the maximum becomes the
maximum. Reads return the clamped value.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 4:0
     - ``K_MAX``
     - RW
     - 16
     - Highest run-ahead distance K, clamped to 1..16. The accuracy monitor
       keeps the K limit at or below it.
   * - 12:8
     - ``D``
     - RW
     - 4
     - Highest stride prefetch distance D, clamped to 1..16. The accuracy
       monitor keeps the D limit at or below it.
   * - 19:16
     - ``HOP_LIMIT``
     - RW
     - 8
     - Hops a chase may run ahead of the retiring producer, clamped to 1..8.
   * - 31:20, 15:13, 7:5
     - reserved
     - RO
     - 0
     -

THRESH
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 4:0
     - ``LINK_THRESH``
     - RW
     - 2
     - A link whose useful count over 16 issues is below this value is
       disabled. 0 never disables a link.
   * - 15:8
     - ``LOW``
     - RW
     - 64
     - Accuracy in 1/256 below which the K and D limits halve.
   * - 23:16
     - ``HIGH``
     - RW
     - 160
     - Accuracy in 1/256 above which the K and D limits grow by one, unless
       it is also below ``LOW``.
   * - 31:24, 7:5
     - reserved
     - RO
     - 0
     -

REENABLE
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 19:0
     - ``CYCLES``
     - RW
     - 65535
     - Cycles a disabled link stays disabled. 0 acts as 1.
   * - 31:20
     - reserved
     - RO
     - 0
     -

A new value applies to links disabled after the write. A link that is already
disabled keeps the time it was given.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 4:0
     - ``K_LIMIT``
     - RO
     - 16
     - Current K limit from the accuracy monitor.
   * - 12:8
     - ``D_LIMIT``
     - RO
     - 4
     - Current D limit from the accuracy monitor.
   * - 21:16
     - ``GEN``
     - RO
     - 0
     - Context generation.
   * - 27:24
     - ``TGEN``
     - RO
     - 0
     - Translation generation.
   * - 31:28, 23:22, 15:13, 7:5
     - reserved
     - RO
     - 0
     -

ID
~~

``ID`` is a constant, ``0x4d500100``, that software can read to find the block.

Counters
~~~~~~~~

The 45 counters are 32 bits wide, read-only, and wrap from ``0xffffffff`` to
zero. Every unit presents a 3-bit increment for every counter in every cycle,
and the counter adds the sum of the seven units' increments, so several events
in one cycle are all counted. An event presented in cycle ``t`` is seen by a
read whose setup phase is in cycle ``t + 2`` or later. The accuracy monitor
registers the feedback ports before it presents the ``USEFUL`` increments, so
a feedback event in cycle ``t`` is seen from cycle ``t + 3``. ``mpf_req``
registers its increments, so a transfer on ``m_l2_req`` or an answer on
``m_l2_rsp`` in cycle ``t`` (``ISSUE_PF_L2``, ``ISSUE_PF_L1``,
``ISSUE_VREAD``, ``DROP_RSP_UNMATCHED``, ``DROP_L2_ERR``) is seen from cycle
``t + 3``, while a walk transfer or walk answer (``WALKS``,
``DROP_TLB_UNMATCHED``) is seen from cycle ``t + 2``. Reset and
``CNT_CLEAR`` set every counter to zero.

.. list-table::
   :header-rows: 1
   :widths: 6 9 26 12 47

   * - Index
     - Offset
     - Name
     - Unit
     - Incremented for
   * - 0
     - ``0x100``
     - ``DROP_RECORD``
     - mpf_dep
     - Each third or fourth user-mode load of a retire group, whose record is
       dropped.
   * - 1
     - ``0x104``
     - ``DROP_OB_EXPIRE``
     - mpf_link
     - Each observation expired from a full observation buffer, and each
       stale observation lost at a context switch while an op of its
       producer is queued.
   * - 2
     - ``0x108``
     - ``DROP_OB_PURGE``
     - mpf_link
     - Each observation of an older producer instance purged, each
       observation of its producer, the self-observation included, purged
       by an op whose tag misses, and each observation given up for a newer
       one of the same producer instance and consumer that takes a new slot.
   * - 3
     - ``0x10c``
     - ``DROP_LINK_QUEUE``
     - mpf_link
     - Each link op lost to a full bank queue.
   * - 4
     - ``0x110``
     - ``OB_SUPERSEDED``
     - mpf_link
     - Each observation given up because a newer one of the same producer
       instance took its place beyond the four that an op can apply. This
       is not a training drop.
   * - 5
     - ``0x114``
     - ``DROP_CHASE_FULL``
     - mpf_chase
     - Each chase allocation that finds no free entry.
   * - 6
     - ``0x118``
     - ``DROP_QUEUE_VREAD``
     - mpf_xlat
     - Each value read lost to a full candidate queue.
   * - 7
     - ``0x11c``
     - ``DROP_QUEUE_CHASE``
     - mpf_xlat
     - Each chase consumer candidate lost to a full candidate queue.
   * - 8
     - ``0x120``
     - ``DROP_QUEUE_DIRECT``
     - mpf_link, mpf_xlat
     - Each direct candidate lost to a full link candidate buffer or candidate
       queue.
   * - 9
     - ``0x124``
     - ``DROP_QUEUE_STRIDE``
     - mpf_xlat
     - Each stride candidate lost to a full candidate queue.
   * - 10
     - ``0x128``
     - ``DROP_STALE``
     - mpf_link, mpf_chase, mpf_xlat, mpf_req
     - Each item dropped for an old context generation.
   * - 11
     - ``0x12c``
     - ``DROP_DISABLED``
     - mpf_xlat
     - Each candidate of a disabled source or block, or of a link disabled by
       the accuracy monitor.
   * - 12
     - ``0x130``
     - ``DROP_NONCANON``
     - mpf_xlat
     - Each candidate with a non-canonical address.
   * - 13
     - ``0x134``
     - ``DROP_NULL``
     - mpf_xlat
     - Each candidate in the null page.
   * - 14
     - ``0x138``
     - ``DROP_CROSS``
     - mpf_xlat
     - Each value read whose bytes do not lie in one aligned 8-byte word.
   * - 15
     - ``0x13c``
     - ``DROP_FAULT``
     - mpf_xlat
     - Each candidate hitting a faulting micro-TLB entry.
   * - 16
     - ``0x140``
     - ``DROP_PERM``
     - mpf_xlat
     - Each candidate on a page without R, U or cacheable.
   * - 17
     - ``0x144``
     - ``DROP_MISSQ``
     - mpf_xlat
     - Each micro-TLB miss lost to a full miss queue.
   * - 18
     - ``0x148``
     - ``DROP_XLAT_OFF``
     - mpf_xlat
     - Each candidate while translation is disabled.
   * - 19
     - ``0x14c``
     - ``DROP_FILTER``
     - mpf_req
     - Each request whose line is in the recent-line filter.
   * - 20
     - ``0x150``
     - ``DROP_L2_ERR``
     - mpf_req
     - Each value read answered with an error.
   * - 21
     - ``0x154``
     - ``DROP_TIMEOUT``
     - mpf_chase
     - Each chase entry freed after ``CHASE_TIMEOUT``.
   * - 22
     - ``0x158``
     - ``DROP_RSP_UNMATCHED``
     - mpf_req
     - Each L2 response matching no live read.
   * - 23
     - ``0x15c``
     - ``DROP_TLB_UNMATCHED``
     - mpf_xlat
     - Each walk response matching no live walk.
   * - 24
     - ``0x160``
     - ``DROP_TLB_STALE``
     - mpf_xlat, mpf_req
     - Each request translated under an older TLB generation.
   * - 25
     - ``0x164``
     - ``DROP_WITHDRAW``
     - mpf_req
     - Each request withdrawn from the output queue by a context switch or by
       translation turned off.
   * - 26
     - ``0x168``
     - ``DROP_ORT_FULL``
     - mpf_req
     - Each value read that finds no free read-table entry.
   * - 27
     - ``0x16c``
     - ``DROP_CHASE_EVT``
     - mpf_chase
     - Each chase-to-link event lost for lack of a cycle.
   * - 28
     - ``0x170``
     - ``ISSUE_PF_L2``
     - mpf_req
     - Each prefetch-to-L2 accepted by the L2.
   * - 29
     - ``0x174``
     - ``ISSUE_PF_L1``
     - mpf_req
     - Each prefetch-to-L1 accepted by the L2.
   * - 30
     - ``0x178``
     - ``ISSUE_VREAD``
     - mpf_req
     - Each value read accepted by the L2.
   * - 31
     - ``0x17c``
     - ``USEFUL_L1``
     - mpf_acc
     - Each ``s_fb_l1`` event.
   * - 32
     - ``0x180``
     - ``USEFUL_L2``
     - mpf_acc
     - Each ``s_fb_l2`` event.
   * - 33
     - ``0x184``
     - ``LOADS``
     - mpf_dep
     - Each user-mode load, whether its record is made or dropped.
   * - 34
     - ``0x188``
     - ``RECORDS``
     - mpf_dep
     - Each record made.
   * - 35
     - ``0x18c``
     - ``OBS_RECOGNIZED``
     - mpf_link
     - Each observation matching a beta whose Q was 2 or 3.
   * - 36
     - ``0x190``
     - ``LINKS_ALLOCATED``
     - mpf_link
     - Each link entry allocated.
   * - 37
     - ``0x194``
     - ``RUNAHEAD``
     - mpf_chase
     - Each run-ahead allocation.
   * - 38
     - ``0x198``
     - ``HOPS``
     - mpf_chase
     - Each hop read sent.
   * - 39
     - ``0x19c``
     - ``WALKS``
     - mpf_xlat
     - Each page walk sent.
   * - 40
     - ``0x1a0``
     - ``DROP_FLIP``
     - mpf_link
     - Each chain-select flip lost to a full flip queue.
   * - 41
     - ``0x1a4``
     - ``DROP_VBUF_FULL``
     - mpf_req
     - Each waiting chase read answered with a notice because every value-buffer line is held.
   * - 42
     - ``0x1a8``
     - ``CHASE_OFFWALK``
     - mpf_chase
     - Each hop chase ended because its producer loaded a node other than the one the chase holds for that instance.
   * - 43
     - ``0x1ac``
     - ``CHASE_CYCLE``
     - mpf_chase
     - Each hop chase ended on a node it has already visited.
   * - 44
     - ``0x1b0``
     - ``CHASE_LIFETIME``
     - mpf_chase
     - Each chase entry ended at its lifetime bound.
