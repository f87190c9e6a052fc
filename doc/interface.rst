Mallee-PF interface specification
==================================

Mallee-PF is a data prefetcher placed beside the retire stage of a four-wide
RV64 out-of-order core. It watches retired loads, learns the stride of each
load and linear links ``a = alpha * v + beta`` between the value ``v`` of a
producer load and the address ``a`` of a consumer load, and sends prefetches
and value reads to the L2 through its own micro-TLB and recent-line filter.
The algorithm follows "Modeling load address behaviour through recurrences"
(sections II, III and VII).

This document specifies what is seen at the ports of ``mpf_top`` and in the
registers, with every number that verification needs. Unit internals are in
the unit documents (``dep.rst``, ``stride.rst``, ``link.rst``, ``chase.rst``,
``xlat.rst``, ``req.rst``, ``acc.rst``). The register map is in
``registers.rst``.

Clock and reset
---------------

The block has one clock, ``clk``, which is the core clock (400 MHz target).
``rst_n`` is a synchronous active-low reset for the whole block, including the
APB slave, so a reset of the clock domain is a reset of the block. It can be
asserted alone, while the L2 and the L2 TLB go on running. ``rst_por_n`` is
the power-on reset. It must be low in every cycle in which ``rst_n`` is low
at power-on, it may be low only in cycles in which ``rst_n`` is low too, and
only while the L2 and the L2 TLB hold no request of the block. Both resets
are synchronous and active low.

A reset by ``rst_n`` alone keeps one piece of state: the walk slots and
read-table entries whose request the L2 TLB or the L2 accepted and has not
answered. Each stays reserved until its answer arrives, and that answer is
discarded and counted (``DROP_TLB_UNMATCHED``, ``DROP_RSP_UNMATCHED``). No
walk id or read tag is used again while the L2 TLB or the L2 still holds its
request. ``rst_por_n`` clears these reservations too. The block keeps no
other state across a reset.

While ``rst_n`` is low:

* every valid output (``m_l2_req_valid``, ``m_tlb_req_valid``) is low,
* every ready output (``m_l2_rsp_ready``, ``m_tlb_rsp_ready``,
  ``s_apb_pready``) is low,
* retire lanes, context events, feedback and responses are ignored.

In the first cycle after reset (the first rising edge with ``rst_n`` high),
every input is accepted with its normal meaning. ``m_l2_rsp_ready`` and
``m_tlb_rsp_ready`` are high in every cycle outside reset. The context levels
``s_ctx_asid`` and ``s_ctx_xlat_en`` are sampled from that first cycle on, so
a reset of the block alone while the core runs a process with a non-zero ASID
walks with the right ASID. A response to a request made before the reset
matches no live request and is discarded and counted. A reserved walk slot or
read tag is skipped until its answer, so after a reset by ``rst_n`` alone
fewer than two walks or sixteen value reads may be outstanding for a while.

Ports
-----

Every bus is little-endian with lane ``i`` of a lane bus at bits
``[i*W +: W]``. Valid-only inputs are never refused. Valid/ready channels
transfer when both are high at a rising edge, and a valid request holds its
payload stable until it transfers, except for the withdrawal described under
`Context switch`_.

.. list-table:: Clock, reset and retire tap
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset of the block.
   * - ``rst_por_n``
     - in
     - 1
     - Synchronous active-low power-on reset. Also clears the walk slots and
       read tags that ``rst_n`` keeps reserved.
   * - ``s_ret_valid``
     - in
     - 4
     - Lane valid, valid-only. Lane 0 is the oldest instruction of the group.
   * - ``s_ret_pc``
     - in
     - 4 x 64
     - Program counter.
   * - ``s_ret_insn``
     - in
     - 4 x 32
     - Instruction encoding (uncompressed).
   * - ``s_ret_priv``
     - in
     - 4 x 2
     - Privilege: ``00`` user, ``01`` supervisor, ``11`` machine.
   * - ``s_ret_va``
     - in
     - 4 x 64
     - Load virtual address (ignored for other instructions).
   * - ``s_ret_value``
     - in
     - 4 x 64
     - Value written to ``rd`` by a load (the loaded bits of an FP load).

.. list-table:: Context
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_ctx_asid``
     - in
     - 16
     - Current ASID, a level valid in every cycle.
   * - ``s_ctx_xlat_en``
     - in
     - 1
     - Translation enabled (``satp`` not Bare), a level valid in every cycle.
   * - ``s_ctx_switch``
     - in
     - 1
     - Context switch event, one cycle.
   * - ``s_ctx_flush``
     - in
     - 1
     - TLB flush event (``sfence.vma``), one cycle.

.. list-table:: L2 channel
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_l2_req_valid``
     - out
     - 1
     - Request valid.
   * - ``m_l2_req_ready``
     - in
     - 1
     - Request accepted by the L2.
   * - ``m_l2_req_type``
     - out
     - 2
     - ``0`` prefetch to L2, ``1`` prefetch to L1, ``2`` value read.
   * - ``m_l2_req_line``
     - out
     - 50
     - Physical line address (PA[55:6]).
   * - ``m_l2_req_tag``
     - out
     - 4
     - Read tag of a value read (0 for prefetches).
   * - ``m_l2_req_pf_id``
     - out
     - 12
     - Prefetch source identifier (see `Prefetch identifier`_).
   * - ``m_l2_rsp_valid``
     - in
     - 1
     - Value read response valid.
   * - ``m_l2_rsp_ready``
     - out
     - 1
     - High in every cycle outside reset.
   * - ``m_l2_rsp_tag``
     - in
     - 4
     - Tag of the value read answered.
   * - ``m_l2_rsp_line``
     - in
     - 50
     - Echo of the request's physical line.
   * - ``m_l2_rsp_data``
     - in
     - 512
     - The 64-byte line, byte ``n`` at bits ``[8n +: 8]``.
   * - ``m_l2_rsp_error``
     - in
     - 1
     - The read failed. The data is ignored.

.. list-table:: L2 TLB channel
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_tlb_req_valid``
     - out
     - 1
     - Walk request valid.
   * - ``m_tlb_req_ready``
     - in
     - 1
     - Walk accepted.
   * - ``m_tlb_req_id``
     - out
     - 1
     - Walk slot (two walks may be outstanding).
   * - ``m_tlb_req_vpn``
     - out
     - 36
     - Virtual page number, VA[47:12].
   * - ``m_tlb_req_asid``
     - out
     - 16
     - ASID of the walk (``s_ctx_asid`` in the cycle in which the walk is
       first presented).
   * - ``m_tlb_rsp_valid``
     - in
     - 1
     - Walk response valid.
   * - ``m_tlb_rsp_ready``
     - out
     - 1
     - High in every cycle outside reset.
   * - ``m_tlb_rsp_id``, ``_vpn``, ``_asid``
     - in
     - 1, 36, 16
     - Echo of the request.
   * - ``m_tlb_rsp_ppn``
     - in
     - 44
     - Physical page number, PA[55:12].
   * - ``m_tlb_rsp_fault``
     - in
     - 1
     - The walk found no valid leaf. The other fields are ignored.
   * - ``m_tlb_rsp_r``, ``_x``, ``_u``
     - in
     - 1 each
     - Page permissions.
   * - ``m_tlb_rsp_cacheable``
     - in
     - 1
     - The page is cacheable memory.

.. list-table:: Feedback and APB
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_fb_l1_valid``, ``s_fb_l1_pf_id``
     - in
     - 1, 12
     - First demand hit in the L1D on a line this block prefetched, valid-only.
   * - ``s_fb_l2_valid``, ``s_fb_l2_pf_id``
     - in
     - 1, 12
     - First demand hit in the L2 on a line this block prefetched, valid-only.
   * - ``s_apb_psel`` ... ``s_apb_pslverr``
     - APB4
     - 12-bit address, 32-bit data
     - Register slave (``registers.rst``). PREADY is low in reset and in the
       first cycle after it, and high from then on, so every access has zero
       wait states. An access whose setup phase falls in the first cycle
       after reset completes in its access phase.

Retire tap
----------

The retire tap is valid-only and is never backpressured. Every overload inside
the block becomes a counted drop. Instructions are decoded from ``s_ret_insn``
as RV64IMAFD. A *load* is an instruction with opcode ``LOAD`` (integer, funct3
0 to 6) or ``LOAD-FP`` (FP, funct3 2 and 3). Only loads with privilege user
train and issue. Supervisor and machine lanes still update the dependence
table, and their loads make ``rd`` not load-dependent.

Dependence table
~~~~~~~~~~~~~~~~

The dependence table holds, for each of ``x1`` to ``x31``, two chains of
``{producer PC hash, stamp}``, or is marked not load-dependent (NLD). A stamp
is a 10-bit count of user-mode integer loads with ``rd != x0``, advanced once
per such load in lane order. A stamp ``a`` is younger than ``b`` when
``(a - b) mod 1024`` lies in 1 to 511. A younger lane sees the writes of older
lanes of the same group.

.. list-table:: Dependence table update
   :header-rows: 1
   :widths: 45 55

   * - Instruction
     - Effect on ``rd`` (never on ``x0``)
   * - User-mode integer load
     - Chain 0 = ``{own hash, new stamp}``, chain 1 empty.
   * - OP, OP-IMM, OP-32, OP-IMM-32 (M included)
     - The two youngest distinct chains among the source registers' chains.
       ``x0`` and NLD sources contribute nothing. NLD when none remains.
   * - LUI, AUIPC, JAL, JALR, SYSTEM (CSR), AMO, LR, SC, OP-FP writing an
       integer register, any load not in user mode
     - NLD.
   * - FP loads, stores, branches, FP operations writing FP registers
     - No change.

Chains do not expire by themselves, so a chain is marked *old* once its age
could make the circular comparison wrong. When the stamp counter enters a new
quarter ``q`` (its bits 9:8 change), every chain whose stamp has bits 9:8 equal
to ``(q + 2) mod 4`` is marked old, including a copy made by an instruction of
that cycle's group. A chain created by a load of the group is never in that
quarter, so it stays young. Old chains rank below every young chain when the
two youngest are picked, and among themselves in a fixed order that is not
specified.

The stamp counter holds the last stamp given out and starts at 0 after reset,
so the first load after reset gets stamp 1. It is not cleared by a context
switch. A record that is not a producer (an FP load, or an integer load with
``rd = x0``) carries the counter as older lanes of its group left it, and its
integer flag is set for every integer load, ``rd = x0`` included.

A context switch marks every register NLD. Reset does the same.

Records and observations
~~~~~~~~~~~~~~~~~~~~~~~~

Every user-mode load (integer or FP) yields a record ``{PC hash, VA, value,
funct3, integer flag, stamp, generation}``. At most two records leave per
cycle, the two oldest. A third or fourth user-mode load of a group still
updates the dependence table, but its record is dropped (counter
``DROP_RECORD``).

A record whose ``rs1`` carries a chain also yields an observation
``{producer hash, producer stamp, consumer hash, consumer VA}``. Chain 0 is
used, or chain 1 when the consumer's chain-select bit is set. When the
selected chain is empty, the other chain is used, so a select bit can never
stick on an empty chain. The 256 chain-select bits are indexed by consumer
hash bits 7:0, cleared by reset and kept across context switches. A flip that
arrives in the same cycle as a retire group applies to that group's
observations. When a record retires in cycle ``r`` and its op sends a flip,
the retire group of cycle ``r + 4`` is the first to use the flipped bit, if
the op's bank queue and the bank's flip queue are idle. A busy queue delays
it.

PC hash
~~~~~~~

.. code-block:: text

   hash[15:0] = pc[17:2] ^ pc[33:18] ^ {pc[1], 1'b0, pc[47:34]}

Bit ``i`` of the hash follows ``pc[i+2]``, so 4-byte-aligned code spreads over
every set and both banks.

.. list-table:: Hash fields
   :header-rows: 1

   * - Use
     - Bits
   * - Link table index, bank, tag
     - ``hash[8:0]``, ``hash[0]``, ``hash[15:9]``
   * - Stride table set, tag
     - ``hash[5:0]``, ``hash[15:6]``
   * - Chain-select bit
     - consumer ``hash[7:0]``

Prediction rules
----------------

Stride table
~~~~~~~~~~~~

The stride table has 256 entries, 64 sets of 4 ways, indexed by the PC hash.
An entry holds a 10-bit tag, the last VA (bits 47:0), a 24-bit signed stride,
a 2-bit confidence ``Q``, a run-ahead flag and the state of its last target
(an eligible bit and the distance ``D`` it used). Every record looks up the
entry of its PC in the whole table and trains it. No record is dropped, at
any rate up to two records per cycle and for any mix of PCs. Records are
applied in retire order, lane 0 before lane 1 within a cycle, and a record
sees the updates of every older record, including the other lane of its
cycle.

For a record with address ``a`` that finds its entry (a *hit*), the
difference is ``S = (a[47:0] - last) mod 2^48``, read as a signed 48-bit
number. ``S`` is in range when ``-2^23 <= S < 2^23``, and it *matches* when
it is in range and equals the stride.

* Match: ``Q`` increments, saturating at 3.
* Mismatch: ``Q`` decrements, saturating at 0, and the stride takes ``S``
  unless ``Q`` was 3 before the update. An ``S`` out of range is stored
  saturated (``0x7fffff`` when positive, ``0x800000`` when negative). A later
  in-range difference of exactly that value matches it.
* ``last = a[47:0]`` in both cases.

A record that finds no entry (a *miss*) allocates one. The way taken is the
lowest-numbered invalid way of the set, or else the least recently used way.
The new entry has the record's tag, ``last = a[47:0]``, stride 0, ``Q = 0``,
the run-ahead flag clear and the eligible bit clear. Every record, hit or
miss, makes its way the most recently used of its set. Reset invalidates
every entry and sets the recency order of each set to ways 0, 1, 2, 3 from
least to most recent. A context switch keeps the table.

A record is *stride-confident* when it hit, ``Q`` was 2 or 3 before the
update, ``S`` matched and the stride is non-zero. Its verdict (confident, and
the stride before the update, or 0 on a miss) reaches the link table two
cycles after the record, for every record.

A stride-confident record whose entry has the run-ahead flag clear is
*eligible*, and its target is ``T = a + D * stride``, computed at full width
from ``a`` as a 64-bit two's complement number, with ``D`` from ``LIMITS.D``
clamped by the accuracy monitor. A stride shorter than a line
(``-64 < stride < 64``) counts its distance in lines instead:
``T = a + 64 * D`` for a positive stride and ``T = a - 64 * D`` for a
negative one, so the target lies ``D`` lines ahead in the stride's direction.
In both cases the previous record of the entry, whose address was
``a - stride``, targeted ``P = T - stride``. An eligible record produces one
prefetch to the L2 at ``T`` unless the previous record of the same entry
was also eligible with the same ``D`` and ``T[63:6]`` equals ``P[63:6]``. A
short stride therefore produces one candidate for each new line that its
addresses enter. Its ``pf_id`` is ``{1'b0, 3'b000, set, way}``. A ``T`` that
does not fit 64-bit signed is still produced and is dropped at the canonical
check. Each record writes its own eligible bit and ``D`` into
the entry, so a record that was not eligible (not confident, or run ahead)
lets the next eligible record produce its target. ``CTRL.STRIDE_EN`` gates
stride candidates at the checks only, so training and verdicts go on while
it is clear.

The run-ahead flag is set and cleared by the run-ahead notices of the link
table (one per stride-confident producer op, ``on`` when the op allocated a
run-ahead entry). A notice in cycle ``n`` is applied at the end of cycle
``n + 1`` to the entry that holds its hash in the table written by records of
cycle ``n - 2`` and older. A notice for a hash not found there is ignored.
Records of cycle ``n + 1`` and older use the old flag, and records of cycle
``n + 2`` and later the new one. When a record of cycle ``n - 1`` allocates
the way that the notice found, the allocation wins and the flag is clear.

Link table
~~~~~~~~~~

The link table has 512 direct-mapped producer entries. An entry holds a tag,
the last value read by the producer and its stamp, the run-ahead distance
``K`` (1 to 16), a replacement hysteresis bit and four consumer slots. A slot
holds a consumer hash and, for each ``alpha`` of 1, 2, 4 and 8, a 48-bit
``beta`` with a 2-bit ``Q``.

A record performs an *op* on its producer entry when the entry is valid or
observations for its hash are pending. Observations wait in a 16-entry buffer
until their producer's next op, in program order. A newer observation of the
same producer instance and consumer replaces the older. When an op applies
the newer one from an older lane of its own retire group, the older one still
in the buffer is given up. It is not counted when the consumer has a slot,
and it is counted as ``DROP_OB_PURGE`` when the newer one takes a new slot.
The buffer holds at most four observations of one producer instance (the same
producer hash and stamp), because an op applies at most four, the newest
first. A fifth observation of an instance takes the place of the oldest of
its four, which is counted as ``OB_SUPERSEDED``. Two observations of one
instance in one retire group are taken in lane order. When the buffer is full
the oldest observation expires (``DROP_OB_EXPIRE``). Each bank has a 32-entry
op queue (``DROP_LINK_QUEUE`` when full).

Observations are also lost around a context switch. A stale observation (one
written before the switch) belongs to no producer instance after it. A stale
observation that gives way to a new one, or that a later switch frees, counts
as ``DROP_OB_EXPIRE`` while an op of its producer, made after it and before
the switch, is still in its bank queue or in its table read, whether or not
that op's tag will match. A self-observation carried by an op whose tag
misses, so that the op allocates or skips the entry, counts as
``DROP_OB_PURGE``.

Expiry and supersession follow the cycles of the link pipeline, not a strict
record order. Let cycle 0 be the cycle in which a retire group is valid on
``s_ret``. Its observations are written at the end of cycle 2, after the ops
whose table read came in cycle 1 have freed the observations they apply or
purge. Those ops are the queued ops at the head of their bank queues and, in
a bank with no queued op and no push pending, the oldest integer record of
the bank in the group. So an op can free room for the observations of its
own group, those of older lanes included, while an op that waits in its
queue frees its observations only when it runs (``link.rst``, Observation
buffer).

An op on a matching entry applies the observations whose producer stamp equals
the entry's last-value stamp, pairing each consumer address with the value of
the producer instance that fed it. Older observations of the producer are
purged (``DROP_OB_PURGE``). For each applied observation and each ``alpha``:

* ``beta_i = a - alpha * last_value``, computed at full width with both as
  64-bit two's complement numbers. A ``beta_i`` outside the 48-bit signed
  range is a mismatch and leaves that beta unusable until it is replaced by
  a usable one.
* Match: ``Q`` increments, saturating at 3.
* Mismatch: ``Q`` decrements, saturating at 0, and ``beta = beta_i`` at once.

The observation is *recognized* (``OBS_RECOGNIZED``) when it matched a beta
whose ``Q`` was 2 or 3 before the update. A consumer with no slot takes an
invalid slot, or else the slot whose best ``Q`` is lowest. When every ``Q`` of
a slot reaches 0 after a mismatch, the consumer's chain-select bit flips.

On a tag mismatch with observations pending for the producer, the entry is
allocated (``LINKS_ALLOCATED``) unless its hysteresis bit protects a confident
entry: the first conflict clears the bit, the second replaces. A new entry
stores the value and stamp and applies nothing. Every op writes the record's
value and stamp as the entry's last value.

The following rules settle the cases above in detail. An op applies at most
four of the observations whose stamp equals the entry's last-value stamp, its
own self-observation first when it is one of them and then the newest, and at
most one new consumer takes a slot per op. On a tag match every pending
observation of the producer that is not applied is purged, and an op whose
tag misses, allocating or not, purges every pending observation of its
producer. The beta value ``-2^47`` marks an unusable beta, so a ``beta_i``
of exactly ``-2^47`` is unusable too. An unusable beta never matches and
never predicts.
A chain-select flip is sent on every mismatch that leaves all ``Q`` of a
slot at 0. Each bank queues up to 8 flips toward the dependence table, one
leaving per cycle, and a flip that finds the queue full is lost and counted
(``DROP_FLIP``). The hysteresis bit is set when some ``Q`` of the entry is 2 or
more after the op. A slot taken over in an op does not predict in it. Probes
toward the chain tracker, and the pending K increment, apply only on a tag
match. Allocating an entry clears its pending K increment and its run-ahead
proven flag.

A slot *predicts* when its best ``alpha`` (highest ``Q``, ties to the smaller
``alpha``) had ``Q >= 2`` before the update and the slot's observation in this
op, if any, matched. The candidate address is ``alpha * V + beta`` with ``V``
the record's value, computed at full width with ``V`` and ``beta`` as 64-bit
two's complement numbers.

Candidates
~~~~~~~~~~

.. list-table:: Candidate sources
   :header-rows: 1
   :widths: 18 18 64

   * - Source
     - Type
     - When
   * - Direct
     - prefetch to L1
     - Every predicting slot of a producer op, one per distinct line. Not
       sent while the producer is run ahead and a run-ahead read of it has
       returned a word. None in the self-link slot's line while a hop chase
       is active for the producer.
   * - Value read
     - value read
     - A run-ahead or hop chase entry needs the producer's value, one read
       per line among live entries.
   * - Chase
     - prefetch to L2
     - Each slot of a chase entry on its returned word, ``alpha * v + beta``.
   * - Stride
     - prefetch to L2
     - See `Stride table`_.

When ``CTRL.L1_EN`` is 0, direct candidates issue as prefetches to the L2.
When ``CTRL.DIRECT_EN`` is 0 the link table forms no direct candidates, and
when ``CTRL.RUNAHEAD_EN`` or ``CTRL.HOP_EN`` is 0 it makes no allocation of
that kind, so nothing is counted for them. Stride candidates are still formed
while ``CTRL.STRIDE_EN`` is 0 and are dropped at the checks
(``DROP_DISABLED``), as is every candidate while ``CTRL.EN`` is 0.

Run-ahead and hop chases
~~~~~~~~~~~~~~~~~~~~~~~~

A stride-confident producer with at least one predicting slot is *run ahead*
when ``CTRL.RUNAHEAD_EN`` is set: a chase entry reads the producer's value
``K`` instances ahead, at ``a + K * stride``, applies the load's size and sign
(funct3) to the returned word and issues each slot's ``alpha * v + beta`` as a
prefetch to the L2. ``K`` starts at 1 and increments, up to the K limit, when
a producer instance retires while its own run-ahead read of that line is still
waiting (the prefetch was late) or when a run-ahead read is dropped as a
duplicate of a line already value-read within the filter window.

A run-ahead entry reads one value and ends, so it never carries a stride
forward. When a stride-confident producer changes its stride or its base,
the op that sees the change is not stride-confident and allocates nothing.
Run-ahead reads at the new stride or base start with the first op that is
stride-confident again. While the producer stays in the stride training
cache, that op comes at most four ops after the change: the worst case is a
base change at ``Q = 2``, which takes two mismatches and two matches before
``Q`` is 2 again. Entries allocated before the change still make their one
read each and end within the entry lifetime below.

A producer whose slot names its own hash is a *self-link*. An op of a
self-link producer that is not stride-confident, with ``CTRL.HOP_EN`` set,
sends a hop allocation whose address is its self-link candidate, of kind
GRANT when the link table sees a chase active for the producer. Either kind
starts a hop chase unless a live hop chase already holds the producer's link
index and context generation, in which case it does nothing. The chase reads the candidate, then on each word sends
the next hop's read first and the other slots' candidates after it, except
those in the next read's line. A chase runs at most ``LIMITS.HOP_LIMIT`` hops
ahead of the retiring producer (a limit above 8 acts as 8) and then parks with
the next address unrequested. Each later op of the producer releases one hop.

A hop chase follows the producer's actual walk. It keeps ``hops``, the reads
it has sent less the producer's later ops (never below 0), and the hashes of
the VAs of its last eight reads. The hash of a VA is ``VA[15:0] ^ VA[31:16] ^
VA[47:32]``, so two node VAs that differ only in bits 15:0, such as two nodes
in one line, never share a hash. A read sent in the cycle of an op's probe
counts before the probe. Every later op of the producer with ``hops`` of 1 or
more is compared, by the hash of the VA it loaded, with the chase's oldest
read that no op has matched yet, which is the chase's address for that
instance. A match releases one hop. With ``hops`` of 2 or more, a match with
the read after that one releases two hops, because the op before was dropped
before the link table. Any other hash means the chase is off the walk. It
ends (``CHASE_OFFWALK``) and stops holding the producer from the next cycle,
so the op's own hop allocation or grant, which follows its probe by one
cycle, starts a new chase from the op's value.

An op with ``hops`` at 0 has caught up with the chase. Up to and including
the cycle in which the chase sends its first read, up to two such ops are
held, oldest first, and each read the chase sends must match the oldest of
them, or the chase ends (``CHASE_OFFWALK``). An op at ``hops`` 0 in a later
cycle, or a third one before it, ends the chase in the same way, because a
chase that its producer has passed cannot catch up. The op's grant then starts a new chase from the
op's position.

A hop chase ends, with its last word's candidates still sent, in these cases:

* The next hop's VA has the hash of one of the chase's last eight reads
  (``CHASE_CYCLE``). A cycle of up to eight nodes ends after one pass.
* It has sent 64 reads (``CHASE_LIFETIME``). No chase makes a 65th read, so a
  cycle of any length ends within 64 hops, whether its nodes come from the
  value buffer or the L2.

Every chase entry, run-ahead or hop, ends within 4,096 cycles of its
allocation (``CHASE_LIFETIME``). A free-running 6-bit count starts at 0 with
reset and advances every cycle. Entry ``i`` ages by one in each cycle in which
the count equals ``2 * i``, and it ends in the cycle in which it ages for the
64th time. An entry that is in the middle of sending a read or processing a
word when it is ended by an op or by its age finishes that step first, at
most a few cycles later, and sends no further read.

A value read that is dropped, answered with an error, or found in the filter
as a value read ends its chain. This ends a null-terminated list at the null page and stops a
cyclic list at the filter. A chase entry whose read has no answer within
``CHASE_TIMEOUT`` cycles, or that stays parked that long, is freed
(``DROP_TIMEOUT``), and a late answer to it is discarded. A chase that ends
for one of the reasons above is counted under that reason only.

Request path
------------

Checks
~~~~~~

One candidate per cycle is taken, in the order value reads, chase, direct,
stride, from per-source queues of four entries (``DROP_QUEUE_*`` when full).
Checks are applied in the order of the table. The first that fails drops the
candidate and increments exactly one counter.

.. list-table:: Candidate checks
   :header-rows: 1
   :widths: 6 60 34

   * - #
     - Check
     - Counter on failure
   * - 1
     - Generation is the current context generation.
     - ``DROP_STALE``
   * - 2
     - ``CTRL.EN`` and the source's enable bit are set, and a link source is
       not disabled by the accuracy monitor.
     - ``DROP_DISABLED``
   * - 3
     - ``s_ctx_xlat_en`` is high.
     - ``DROP_XLAT_OFF``
   * - 4
     - The full-width address fits 64-bit signed and bits 63:47 are equal.
     - ``DROP_NONCANON``
   * - 5
     - The page number VA[47:12] is not 0.
     - ``DROP_NULL``
   * - 6
     - A value read's bytes lie in one aligned 8-byte word.
     - ``DROP_CROSS``
   * - 7
     - The micro-TLB entry for the page is not a fault.
     - ``DROP_FAULT``
   * - 8
     - The page has R, U and cacheable set.
     - ``DROP_PERM``
   * - 9
     - On a micro-TLB miss, the four-entry miss queue has room.
     - ``DROP_MISSQ``
   * - 10
     - Translated under the current TLB generation when it reaches the
       output queue.
     - ``DROP_TLB_STALE``
   * - 11
     - The physical line is not in the 64-entry recent-line filter, or, for
       a value read, is there only as a prefetch (`Filter and output queue`_).
     - ``DROP_FILTER``
   * - 12
     - A value read that needs the L2 finds a free read-table entry (16).
     - ``DROP_ORT_FULL``

A candidate is translated for its own page only. The 16-entry micro-TLB holds
translations of the current ASID, including fault entries, so a bad page costs
one walk. A miss sends a walk (at most two outstanding, to distinct pages)
and parks the candidate in the miss queue, which replays in arrival order
while hits go on. A walk response that does not match a live walk by id, VPN
and ASID, or that belongs to an older TLB or context generation, is discarded
(``DROP_TLB_UNMATCHED``). The L2 TLB must answer every walk it accepts,
because a walk slot is reused only after its answer. A slot reserved across a
reset by ``rst_n`` alone counts as outstanding, and a miss to its page waits
for its answer before it sends a walk of its own (the page is compared by VPN
only). The ASID may change only
together with a context switch, since the micro-TLB holds translations of one
ASID.

Translation disabled
~~~~~~~~~~~~~~~~~~~~

While ``s_ctx_xlat_en`` is low every candidate fails check 3. A request that
has already been translated is withdrawn as well:

* A request in the ``mpf_xlat`` output register is withdrawn in every cycle in
  which ``s_ctx_xlat_en`` is low and is counted as ``DROP_XLAT_OFF``.
* Requests in the ``mpf_req`` output queue are withdrawn in the cycle after
  the enable falls and are counted as ``DROP_WITHDRAW``. ``m_l2_req_valid`` is
  low in that cycle.

A withdrawn value read gets notice ``OTHER`` and frees its read-table entry.
Let cycle T be the first cycle in which ``s_ctx_xlat_en`` is low at the clock
edge, and cycle U the first later cycle in which it is high again. A transfer
on ``m_l2_req`` can still complete in cycle T. No transfer completes in cycles
T+1 to U+1. Reads that the L2 accepted before cycle T+1 are answered and
delivered as usual.

Value reads
~~~~~~~~~~~

A value read is served from the last four returned lines when it finds its
line there, waits on an outstanding read of the same line, is dropped with
``DROP_FILTER`` when a value read of its line is in the filter, and is
otherwise issued with its read-table index as ``m_l2_req_tag``. A prefetch of
the line in the filter does not stop a value read, because a prefetch returns
no data. The L2 must answer every value read
it accepts, in any order. An answer is matched on tag and echoed line. One that
matches no live read is discarded (``DROP_RSP_UNMATCHED``). An answer with
``m_l2_rsp_error`` ends the chains waiting on it (``DROP_L2_ERR``). Every
chase read that waits on an outstanding read, its own or one it joined, gets
its word or notice within 34 cycles of the answer.

An answered line is kept in a four-line value buffer only while a slot is
free of words still to be delivered. When all four slots are held, the line
is not kept and every chase entry waiting on it gets notice ``OTHER``. Each
such notice is counted once as ``DROP_VBUF_FULL``, one cycle after it leaves
on the notice port.

Filter and output queue
~~~~~~~~~~~~~~~~~~~~~~~

The recent-line filter holds the physical lines of the last 64 requests that
entered the two-entry output queue, of every type, each marked as a prefetch
or a value read. A prefetch (``PF_L2`` or ``PF_L1``) is dropped when its line
is in the filter as either. A value read is dropped only when its line is in
the filter as a value read. So while a line is in the filter window it is
prefetched at most once and value-read at most once, and a value read can
follow a prefetch of its line, which the L2 then serves from its own copy.
Candidates for one line from several sources reach the filter in arbitration
order, so the first one issues and the later ones follow these rules.

Issued requests are counted by type (``ISSUE_PF_L2``, ``ISSUE_PF_L1``,
``ISSUE_VREAD``) when the L2 accepts them. A request waiting in the output
queue is withdrawn without a transfer by a context switch, a TLB flush or
translation being turned off. The head can still transfer in the cycle of a
context switch, but not in the cycle in which ``mpf_req`` sees a TLB flush or
translation turned off. No request enters the output queue in the cycle of a
context switch. Requests withdrawn from the output queue keep their filter
entries, so the filter window counts them. When ``mpf_req`` sees a TLB flush
or translation turned off in the cycle of a switch, the head does not
transfer and the queued requests are counted once, as ``DROP_WITHDRAW``. ``DROP_WITHDRAW`` counts requests withdrawn by a
context switch or by translation turned off, and ``DROP_TLB_STALE`` those
withdrawn by a TLB flush.

Prefetch identifier
~~~~~~~~~~~~~~~~~~~

.. list-table:: ``pf_id`` format
   :header-rows: 1

   * - Source
     - Bit 11
     - Bits 10:0
   * - Stride table
     - 0
     - ``{3'b000, set[5:0], way[1:0]}``
   * - Link (direct and chase)
     - 1
     - ``{index[8:0], slot[1:0]}``
   * - Value read
     - 0
     - 0

The reduced configurations (``MPF_SMALL`` and ``MPF_LAYOUT``, ``synthesis.rst``)
has a narrower ``set`` and ``index``. Their fields keep the same low bit
and the bits above them are 0.

Accuracy monitor
----------------

The accuracy monitor counts, for up to 64 links (link ``pf_id``, bit 11 set),
the prefetches issued and the useful ones reported on ``s_fb_l1`` and
``s_fb_l2``. Value reads are not counted. A link's window closes at its 16th
issue. Feedback is then collected for ``MPF_ACC_SETTLE`` (256) more cycles
before the verdict, because the first demand hit on a prefetched line comes
long after the issue when a link runs ahead. Issues during the settle time
are not counted. A link whose useful count is below ``THRESH.LINK`` at the
verdict is disabled for ``REENABLE`` cycles, and its candidates are dropped
(``DROP_DISABLED``). Otherwise, and after a re-enable, a new window starts.

An issue of a link that has no entry takes a free entry if there is one.
Otherwise it takes, round robin, an idle entry. An entry is idle when its
window is open and two epoch ends (below) have passed since it was taken, its
link last issued, or its window last started, whichever is latest. An epoch
end in the cycle of such an event does not count. An entry in its settle
time or disabled is never taken, so every link that gets an entry reaches
its verdict while it keeps issuing. The epoch end that an issue causes counts
only after that issue's entry choice. When no entry can be taken, the issue is
not tracked.

Global issued and useful counts run over epochs of 512 prefetch issues of
every source. At the end of an epoch, an accuracy below ``THRESH.LOW`` / 256
halves the K limit (minimum 1) and the D limit (minimum 1), and an accuracy
above ``THRESH.HIGH`` / 256 raises each by one, up to ``LIMITS.K_MAX`` and
``LIMITS.D``. When both hold, the limits halve. Both limits start at their
register values after reset.

The changes take effect at fixed cycles after the port events that cause
them. For a 16th issue at ``m_l2_req`` in cycle ``t``, feedback up to cycle
``t + 257`` is counted, and a link found useless is disabled from cycle
``t + 259`` until cycle ``t + 259 + REENABLE`` (one cycle when ``REENABLE``
is 0). For the 512th issue of an epoch in cycle ``t``, feedback up to cycle
``t + 1`` belongs to that epoch, and the new K and D limits apply from cycle
``t + 3``. A ``LIMITS`` write ending in cycle ``w`` lowers a limit above its
new maximum from cycle ``w + 1``, and a raised maximum does not raise a limit
until an epoch ends.

Context switch
--------------

A context switch (``s_ctx_switch``) starts a new context generation. Lanes
retiring in the same cycle as the event belong to the new context. The block
then:

* clears the dependence table, every chase entry, every candidate queue, the
  miss queue, the micro-TLB and the value buffer,
* lets the link ops of the old generation that are queued or in the link
  pipeline drain. They train the link table against the observations their
  records saw, as they would have without the switch, and each direct
  candidate and chase allocation they form is dropped and counted
  (``DROP_STALE``). Ops of the
  new generation see no observation made before the switch. An old
  observation is still lost when the buffer is full before its op drains, or
  when a second switch comes first (``link.rst``),
* drops items of the old generation still in pipelines where they are
  checked (``DROP_STALE``). A value read of the old generation gets no
  notice, since its chase entry is cleared by the same switch,
* withdraws any request waiting in the output queue (``DROP_WITHDRAW``), so
  ``m_l2_req_valid`` falls without a transfer, as it also does at a TLB flush
  and when translation is turned off (`Filter and output queue`_). A value
  read withdrawn this way frees its read-table entry at once,
* marks value reads already accepted by the L2 (including one accepted in the
  cycle of the event) and walks in flight as stale, so their answers are
  discarded, counted (``DROP_RSP_UNMATCHED``, ``DROP_TLB_UNMATCHED``) and
  free their entries. This holds for every answer from the cycle after the
  event on.

The switch takes effect at the request and walk ports in the cycle in which
``s_ctx_switch`` is high (cycle S):

* In cycle S no request enters the output queue, and no walk is first
  presented on ``m_tlb_req``. A walk presented before S can still transfer in
  S, with the ASID it was presented with (``m_tlb_req_asid`` holds the ASID of
  the cycle in which the walk was first presented). A walk that has not
  transferred by the end of S is withdrawn, and ``m_tlb_req_valid`` is low in
  cycle S + 1.
* A walk answer in cycle S or later, for a walk accepted before the end of S,
  is discarded and counted (``DROP_TLB_UNMATCHED``).
* From cycle S + 1 no walk or request of the old generation is presented.

The dependence, stride, link and chase units see the switch one cycle later,
in S + 1. Candidates of the old generation that they still send in S + 1 are
dropped at the checks and counted (``DROP_STALE``).

The stride table, the link table and the chain-select bits are kept. Nothing
derived from retire traffic before the switch issues after it.

TLB flush
---------

A TLB flush (``s_ctx_flush``) starts a new TLB generation. The micro-TLB is
cleared, walks in flight are marked stale, and every candidate translated
under the old generation and not yet issued is dropped (``DROP_TLB_STALE``),
including a request waiting in the output queue, which is withdrawn as for a
context switch. Value reads dropped this way end their chains.

Order and outcome where requests meet
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two records of one PC in one cycle
     - The stride entry is updated by both, in program order. The link ops run
       in program order on the same bank, and the second sees the first's
       value.
   * - Two ops on one link entry in consecutive cycles
     - The second sees the first's write (forwarded). The result equals
       applying them one after the other.
   * - Candidates for one line from several sources
     - Resolved by the filter in arbitration order (value read, chase,
       direct, stride). The first issues, and a value read that follows a
       prefetch of the line issues too.
   * - Value read meets a prefetch of its line in the filter
     - The value read is issued and enters the filter as a value read. A
       later value read of the line within the window is served from the
       value buffer or from the outstanding read, or else dropped
       (``DROP_FILTER``).
   * - Prefetch meets a value read of its line in the filter
     - The prefetch is dropped (``DROP_FILTER``).
   * - Value read meets an outstanding value read of its line
     - It waits for that line and is served from it.
   * - L2 answer in the cycle of a context switch or TLB flush
     - The answer is matched against the read table as it was before the
       event. A word for a chase entry cleared by the switch is discarded.
   * - Walk answer in the cycle of a flush
     - Discarded (``DROP_TLB_UNMATCHED``).
   * - Walk answer or L2 answer after a reset by ``rst_n`` alone, for a
       request accepted before it
     - Discarded and counted (``DROP_TLB_UNMATCHED``, ``DROP_RSP_UNMATCHED``).
       Its walk slot or read-table entry stays reserved until then.
   * - Retire lane in the cycle of a context switch
     - Belongs to the new context.

Drop reasons
------------

Every candidate or record that does not issue is counted exactly once. The
counter indices and offsets are in ``registers.rst``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Counter
     - Reason
   * - ``DROP_RECORD``
     - Third or fourth user-mode load of a retire group.
   * - ``DROP_OB_EXPIRE``
     - Observation expired from a full observation buffer, or stale
       observation lost at a context switch while an op of its producer is
       queued (`Link table`_).
   * - ``DROP_OB_PURGE``
     - Observation of an older producer instance purged by an op whose tag
       matches, any observation, the self-observation included, seen by an
       op whose tag misses, or an observation given up for a newer one of the
       same producer instance and consumer that takes a new slot.
   * - ``DROP_LINK_QUEUE``
     - Link op queue full.
   * - ``DROP_FLIP``
     - Chain-select flip queue of a link bank full.
   * - ``OB_SUPERSEDED``
     - Observation given up for a newer one of the same producer instance
       beyond the four an op can apply (`Link table`_). Not a drop of
       training, because the op would not have applied it.
   * - ``DROP_CHASE_FULL``
     - Chase allocation with no free entry.
   * - ``DROP_QUEUE_VREAD``, ``_CHASE``, ``_DIRECT``, ``_STRIDE``
     - Candidate queue of that source full (direct includes the link's own
       candidate buffer, stride the stride table's own output queue).
   * - ``DROP_STALE``
     - Old context generation.
   * - ``DROP_DISABLED``
     - Source or block disabled, or link disabled by the accuracy monitor.
   * - ``DROP_XLAT_OFF``
     - Translation disabled.
   * - ``DROP_NONCANON``, ``DROP_NULL``, ``DROP_CROSS``
     - Address checks.
   * - ``DROP_FAULT``, ``DROP_PERM``, ``DROP_MISSQ``
     - Translation checks.
   * - ``DROP_FILTER``
     - Line in the recent-line filter.
   * - ``DROP_L2_ERR``
     - Value read answered with an error.
   * - ``DROP_TIMEOUT``
     - Chase entry freed after ``CHASE_TIMEOUT``.
   * - ``DROP_RSP_UNMATCHED``, ``DROP_TLB_UNMATCHED``
     - Answer matching no live request.
   * - ``DROP_TLB_STALE``
     - Translated under an older TLB generation.
   * - ``DROP_WITHDRAW``
     - Request withdrawn from the output queue by a context switch or by
       translation turned off.
   * - ``DROP_ORT_FULL``
     - No free read-table entry.
   * - ``DROP_CHASE_EVT``
     - A chase-to-link event (late, duplicate, word) lost for lack of a cycle.
   * - ``DROP_VBUF_FULL``
     - Waiting chase read answered with a notice because every value-buffer
       line is held.
   * - ``CHASE_OFFWALK``, ``CHASE_CYCLE``, ``CHASE_LIFETIME``
     - Hop chase ended off its producer's walk, on a repeated node, or at the
       read or lifetime limit of its entry (`Run-ahead and hop chases`_).

Numbers
-------

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Parameter
     - Value
     - Define
   * - Retire lanes, records per cycle
     - 4, 2
     - ``MPF_LANES``, ``MPF_REC_LANES``
   * - Stamp width
     - 10 bits
     - ``MPF_STAMP_W``
   * - Context and TLB generation width
     - 6 and 4 bits
     - ``MPF_GEN_W``, ``MPF_TGEN_W``
   * - Stride table
     - 64 x 4
     - ``MPF_STRIDE_*``
   * - Link table, banks, slots
     - 512, 2, 4
     - ``MPF_LINK_*``
   * - Observation buffer, op queue per bank
     - 16, 32
     - ``MPF_OB_ENTRIES``, ``MPF_LINK_QUEUE_DEPTH``
   * - Chase entries, hop limit, ``CHASE_TIMEOUT``
     - 32, 8, 256 cycles
     - ``MPF_CHASE_*``, ``MPF_HOP_MAX``
   * - Chase lifetime, reads per hop chase, walk history
     - 4,096 cycles, 64, 8 reads
     - ``MPF_CHASE_LIFE_*``, ``MPF_CHASE_HOP_LIFE``, ``MPF_CHASE_RING``
   * - Candidate queue, miss queue, walks
     - 4, 4, 2
     - ``MPF_CAND_QUEUE_DEPTH``, ``MPF_MISSQ_DEPTH``, ``MPF_WALKS``
   * - Micro-TLB, filter, read table, value buffer
     - 16, 64, 16, 4
     - ``MPF_UTLB_ENTRIES`` ...
   * - Output queue
     - 2
     - ``MPF_OUTQ_DEPTH``
   * - Accuracy table, issues before a verdict, settle time, epoch
     - 64, 16, 256 cycles, 512
     - ``MPF_ACC_*``
   * - Direct-path latency target
     - 6 cycles
     - from ``s_ret_valid`` to ``m_l2_req_valid`` on a micro-TLB hit

Every chase entry completes or is freed within ``CHASE_TIMEOUT`` cycles of its
last read or park, and within 4,096 cycles of its allocation. The L2 value-read latency the tracker is sized for is 20
to 40 cycles.

.. include:: registers.rst
