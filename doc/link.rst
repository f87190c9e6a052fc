Link table (mpf_link)
=====================

The link table learns linear links ``a = alpha * v + beta`` between the value
``v`` of a producer load and the address ``a`` of a consumer load, following
"Modeling load address behaviour through recurrences", section III.B. It holds
512 direct-mapped producer entries in two banks of 256, selected by
``hash[0]``. Each bank keeps its entries in one ``mpf_ram_1r1w`` of 256 words
of 955 bits, with the valid bits in flops, and runs one producer op per cycle.
Training is applied when the producer's own entry is read, so one producer
instance costs one read-modify-write. Observations made by consumers wait in
a 16-entry observation buffer (OB) until that op.

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mpf_link``
     - Record and observation registers, producer test, bank queues and
       table read selection, verdict routing, event counts
   * - ``mpf_link_ob``
     - Observation buffer with its age order, candidate selection for the
       two banks, insertion, replacement and expiry
   * - ``mpf_link_queue``
     - Op queue of one bank, two pushes and one pop per cycle
   * - ``mpf_link_bank``
     - One bank: table RAM, valid, pending-K and proven arrays, the stage
       registers of the op pipeline with forwarding, tag check, K step and
       hop chase lookup, the written entry and the write-back register, and
       the event counts of the bank; it connects the five modules below
   * - ``mpf_link_select``
     - Second stage: the op's observations (its own when it pairs with the
       entry's stamp, then those the OB selected), the OB entries the op
       frees and its purge count
   * - ``mpf_link_beta``
     - Third stage: the 16 ``beta_i`` sums of 47 bits and their range and
       marker test
   * - ``mpf_link_update``
     - Third stage: compare and update of the four slots, slot choice and
       predictions
   * - ``mpf_link_out``
     - Third stage onwards: run-ahead, hop and grant decisions, ``K *
       stride``, the allocation, probe and notice registers, direct
       candidates through ``mpf_link_direct``
   * - ``mpf_link_flip``
     - Chain-select flip queue of one bank and the count of flips it loses
   * - ``mpf_link_direct``
     - Line merge, the direct candidate buffer of one bank and its count of
       candidates of an old generation
   * - ``mpf_link_count``
     - Carries event counts above 7 per cycle over to later cycles
   * - ``mpf_link_add``
     - Parallel-prefix adder used for the ``beta_i``, candidate and run-ahead
       sums
   * - ``mpf_link_sumeq``
     - Test of ``a + b == k`` without the sum, for the range and marker test
       and the beta compare

Entry format
------------

.. list-table:: Table word (955 bits)
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 6:0
     - tag
     - ``hash[15:9]`` of the producer
   * - 70:7
     - value
     - Last value of the producer
   * - 80:71
     - stamp
     - Stamp of that value's producer instance
   * - 85:81
     - K
     - Run-ahead distance, 1 to 16
   * - 86
     - hyst
     - Replacement hysteresis bit
   * - 303:87
     - slot 0
     - See below; slot ``s`` starts at bit ``87 + 217 * s``
   * - 954:738
     - slot 3
     -

.. list-table:: Slot (217 bits, offsets within the slot)
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 0
     - valid
     -
   * - 16:1
     - hash
     - Consumer PC hash
   * - 17 + 50a +: 48
     - beta[a]
     - 48-bit two's complement, ``alpha = 1 << a`` for ``a`` = 0 to 3
   * - 65 + 50a +: 2
     - Q[a]
     - Confidence of ``beta[a]``

A beta that could not be stored is kept as the value ``-2^47``, the unusable
marker. This value is reserved: a ``beta_i`` of exactly ``-2^47`` is treated like one
outside the 48-bit range, so the marker never matches and never predicts.

Operation
---------

Producers and ops
~~~~~~~~~~~~~~~~~

A record with ``s_rec_int`` set performs an op on its entry (index
``hash[8:0]``) when any of these holds:

* the entry is valid, or an earlier op on that index has been issued,
* the OB, or an older lane of the same retire group, holds an observation
  whose producer hash equals the record's hash,
* the record carries its own observation (its observation hash equals its own
  hash, a self-observation).

Other records do not enter the bank. A self-observation travels with its
record's op and never enters the OB. Every other observation, including one
made by an FP load, is written into the OB.

Observation buffer
~~~~~~~~~~~~~~~~~~

An OB entry holds the producer hash and stamp, the consumer hash and address,
the retire group and lane that made it, and a count of the queued ops that
will see it. Entries are kept in program order. Entries with the same
producer hash and stamp belong to one producer instance. An observation is
written by the first of these rules that applies:

#. An observation with the same producer hash, producer stamp and consumer
   hash as a live entry replaces it and becomes the youngest.
#. When four live entries already belong to its instance, it takes the place
   of the oldest of them, which is counted as ``OB_SUPERSEDED``. An op applies
   at most four observations, so a fifth one of an instance could never be
   applied, and it is not a training drop.
#. It takes a free entry.
#. It takes the place of the oldest entry, which expires
   (``DROP_OB_EXPIRE``).

The two observations of a retire group are written in lane order. Lane 1 sees
the buffer as lane 0 left it, so lane 0's new entry counts toward lane 1's
instance, and an entry that lane 0 replaced, superseded or expired is no
longer there for lane 1. When both lanes have the same instance and consumer,
only lane 1 is written, which leaves the same entries and counts as writing
lane 0 and then replacing it.

The observations of a retire group are written at the end of the group's
cycle 2, and entries used or purged by an op are freed at the end of the op's
cycle 2, before the writes of that cycle. Supersession and expiry are decided
by the writes, so the order of the two matters when an instance already has
four entries or the buffer is full:

* A bypassed op has its cycle 2 together with its own group. It frees its
  entries before the group's observations are written, including those of
  older lanes of its group, although those come first in program order.
* An op that waits in its bank queue frees its entries only when it runs, so
  observations of later groups may already have been written.

For example, let 16 entries be live, some of them waiting for producer ``P``,
whose entry is valid. A retire group has an instance of ``P`` in lane 0, and
its base register carries the chain of another producer. ``P``'s op bypasses
and frees ``P``'s observations, and ``P``'s own observation then takes a
freed entry without an expiry. A strict record-by-record order would write
``P``'s observation first and expire the oldest entry.

An op sees only observations made by records older than its own record: those
of earlier retire groups and of older lanes of its own group. This holds also
for an op that waited in the queue. A replacement moves the observation to the
replacing record, so an older op that is still queued no longer sees it.

A context switch marks every entry stale, including those written in the
switch cycle by the records of the old generation. A stale entry is seen only
by ops of an old generation, so the ops that drain across the switch apply
and purge their observations as before, while ops of the new generation and
the producer test of new records ignore it. A stale entry belongs to no
instance, so it is never replaced or superseded. It gives way when an
observation needs its place (stale entries are always the oldest), and it is
freed at the next switch.

An entry is marked awaited when a record that will see it is pushed into a
bank queue: a record of the entry's producer hash pushed while the entry is
live and not stale, and a lane 1 record pushed in the cycle its group's lane 0
observation is written. The first such op to reach its second stage frees the
entry, whether or not its tag matches, so the mark is cleared only with the
entry. A stale entry that gives way, or that a switch frees, while it is
awaited is counted as ``DROP_OB_EXPIRE``, because an op of the old generation
would have found it. A stale entry that is not awaited goes without a count,
since only ops of the new generation remain for its producer and they cannot
see it.

.. list-table:: OB counts
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counted
   * - ``OB_SUPERSEDED``
     - Entry whose place a fifth observation of its instance took (up to 2
       per cycle)
   * - ``DROP_OB_EXPIRE``
     - Live entry expired from a full OB, and stale entry that gave way or
       was freed by a switch while it was awaited (up to 16 per cycle,
       carried over)

``OB_SUPERSEDED`` is presented one cycle after the write and
``DROP_OB_EXPIRE`` two cycles after it, because the expired and freed
entries are registered before they are summed.

The age order is held as one flag for each pair of entries, which tells
which of the two was written first. The write logic of both lanes runs in the
write cycle, on the registered entries, the staged observations and the
removals of the two banks. The oldest entry of a set (the live entries, or the live entries of a lane's
instance) has no older entry in the set and the second oldest has exactly
one, which a tree of any and many flags over the older entries tells, so
the oldest and second oldest entries of every set are known at once. The
instance sizes are popcounts. Lane 1 chooses among these from flags of lane
0's decision rather than from lane 0's entry vector, so the two lanes are
decided side by side. The awaited marks are set from the producer test
compare and feed only the counts, so neither the observation selection of
the banks nor the write logic waits on them.

.. list-table:: ``make synth-unit UNIT=link_ob`` at ``4a7534a``, slow corner, 500 ps input and output delays
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Standard cells, area
     - 32,674, 4,034.6 um2
   * - Worst setup slack (op hash to the selected observations)
     - +264 ps
   * - Entry stamp of the op to the selected observations
     - +779 ps
   * - Removals of the banks to the OB registers
     - +848 ps
   * - Staged observations to the OB registers
     - +766 ps
   * - Removals to ``superseded``
     - +553 ps
   * - Register to register
     - +1,169 ps

The rows below the worst slack come from a worst-path search between the
ports named, run on the same netlist. The removals may therefore arrive up to
about 1.35 ns into the cycle, and the entry stamp, which the bank takes from
the table read through its forwarding multiplexers, up to about 1.28 ns. The
unit run does not include the bank, so the whole write path and the stamp
path are timed only by ``make synth-unit UNIT=link``, which was not run for
this version.

Op rules
~~~~~~~~

The op reads its entry and compares the tag. Its candidate observations are
its self-observation and the visible OB observations of its hash.

On a tag match:

#. The candidate observations whose producer stamp equals the entry's stamp
   are applied, at most four: the self-observation first, then the OB
   observations newest first. Every other candidate observation is purged
   (``DROP_OB_PURGE``), because after this op the entry holds a younger
   stamp. These are the observations of older producer instances, those of
   newer instances whose records never reached the table, and any of the
   entry's stamp beyond the four.
#. An applied observation updates the slot of its consumer hash. Among
   applied observations without a slot only the first takes one, and the
   others are purged. The slot taken is the lowest invalid slot not used by
   another observation of the op, or else the slot whose best ``Q`` is lowest
   (lowest index on a tie).
#. For each ``alpha``, ``beta_i = a - alpha * last_value`` at 68 bits. A
   ``beta_i`` is usable when it fits the 48-bit signed range and is not
   ``-2^47``. A usable ``beta_i`` that equals ``beta[a]`` is a match: ``Q``
   increments, saturating at 3. Every other ``beta_i`` is a mismatch:
   ``Q`` decrements, saturating at 0, and ``beta[a]`` takes ``beta_i``, or
   the marker when ``beta_i`` is unusable. A newly taken slot stores every
   ``beta_i`` (or the marker) with ``Q = 0``.
#. An observation is recognized (``OBS_RECOGNIZED``) when some ``alpha``
   matched while its ``Q`` was 2 or 3.
#. When an applied observation of an existing slot leaves all four ``Q`` at 0,
   a chain-select flip is sent with index ``consumer hash[7:0]``. This repeats
   on every such observation.
#. If a pending-K event is set for the index, ``K`` becomes
   ``min(K + 1, ctrl_k_limit)`` and the event is cleared.
#. The entry takes the record's value and stamp, and the hysteresis bit is set
   when any valid slot holds a ``Q`` of 2 or 3 after the update.

On a tag mismatch (or an invalid entry) with at least one candidate
observation, a valid entry with the hysteresis bit set only clears the bit.
Otherwise the entry is allocated (``LINKS_ALLOCATED``): tag, value and stamp
of the record, ``K = 1``, hysteresis 0, all slots invalid, and the pending-K
and proven flags of the index cleared. In both cases the op applies nothing
and purges every candidate observation, its self-observation and all the
visible OB observations of its hash, each counted as ``DROP_OB_PURGE``. Its
OB entries are freed at the end of its second stage, as for a tag match. None
of these observations could be applied later. Each was made by a record older
than the op's own, so its stamp is older than the one an allocated entry
takes, and an entry that keeps its tag belongs to another producer. Without a
candidate observation a mismatching op changes nothing.

Predictions
~~~~~~~~~~~

Predictions use the slots as the op found them. A slot predicts when the op
hit, the slot is valid and was not taken for a new consumer in this op, its
best ``alpha`` (highest ``Q``, ties to the smaller ``alpha``) has ``Q >= 2``
and a usable beta, and the slot's observation in this op, if any, matched at
that ``alpha``. Its candidate is ``alpha * V + beta`` at 68 bits with ``V``
the record's value, and ``va_ok`` is 0 when the sum does not fit 64-bit
signed. A slot whose consumer hash equals the record's hash is a self slot.

Let ``conf`` be a valid, confident stride verdict for the record.

.. list-table:: Outputs of one op
   :header-rows: 1
   :widths: 22 38 40

   * - Output
     - Condition
     - Content
   * - Run-ahead allocation
     - ``ctrl_runahead_en``, ``conf`` and a predicting slot
     - Kind RUNAHEAD, ``va = record VA + min(K, ctrl_k_limit) * stride`` at
       68 bits, funct3, predicting slots
   * - Hop allocation
     - ``ctrl_hop_en``, a predicting self slot, not ``conf``, no hop chase
       active for the index
     - Kind HOP, ``va`` = candidate of the lowest predicting self slot,
       funct3, predicting slots
   * - Grant
     - As for a hop, but a chase is active for the index
     - Kind GRANT, with the same fields as a hop allocation
   * - Run-ahead notice
     - ``conf``
     - Producer hash, ``on`` = run-ahead allocated
   * - Probe
     - Tag match
     - Index, record VA (line and offset), generation
   * - Direct candidates
     - ``ctrl_direct_en``, and not (run-ahead allocated and proven)
     - One per predicting slot and VA line, lowest slot first, pf_id
       ``{1, index, slot}``, prefetch to L1

When a self slot predicts and a hop chase is active for the index, or the op
allocates one, no direct candidate is sent in that self slot's line (the self
slot's own candidate included). Allocation payload slots carry the best
``alpha`` code, its beta and the self flag.

A hop chase is active for the index when any ``s_hop_valid`` entry has that
``s_hop_index``. A chase event of kind LATE or DUP sets the pending-K flag of
its index, DUP also clears the proven flag, and WORD sets it. On the same edge
an allocation clears both flags, and an event wins over the clearing of a
consumed pending-K flag.

Pipeline
--------

The record bus is valid in cycle 1, the DT cycle of mpf_dep. Its observation
fields are combinational from the DT update, so they are registered before
any use, and the producer test runs in cycle 2. To keep the read in cycle 1,
the oldest integer record of each bank reads its entry at once when that bank
has no queued op and no record of the previous group waiting to be pushed. In
cycle 2 such an op is kept or killed by the producer test. Any other producer
op is pushed into its bank queue in cycle 2 and reads the table when it reaches
the head, which is then its cycle 1.

.. list-table:: Op pipeline of one bank (op read in cycle 1)
   :header-rows: 1
   :widths: 8 67 25

   * - Cycle
     - Work
     - Modules
   * - 1
     - Table read issued (queue head, else the bypassing record). Record and
       observation fields registered.
     - ``mpf_link``, ``mpf_link_bank``
   * - 2
     - Producer test and queue push. Table data, forwarding, tag check, OB
       selection, stamp pairing, OB removal and purge count, K step, hop
       chase lookup. The four selected observations (consumer hash and
       address) and the last value are registered.
     - ``mpf_link_bank``, ``mpf_link_ob``, ``mpf_link_select``
   * - 3
     - Stride verdict of a bypassed op arrives. 16 ``beta_i`` subtractions of
       47 bits, beside them the high-bit and marker tests without the sums.
       Slot match, slot choice, sum-addressed compare and ``Q`` update,
       write-back to the RAM. Best ``alpha`` on the old ``Q`` and four
       ``alpha * V + beta`` sums. ``K * stride`` by shift and add. Notice,
       probe and flips registered.
     - ``mpf_link_beta``, ``mpf_link_update``, ``mpf_link_bank``,
       ``mpf_link_out``, ``mpf_link_flip``
   * - 4
     - Line merge. The first direct candidate leaves on ``m_cand`` when the
       bank's candidate buffer is empty. Probe, notice and flip outputs are
       valid. Run-ahead address ``VA + K * stride``.
     - ``mpf_link_out``, ``mpf_link_direct``, ``mpf_link_flip``
   * - 5
     - Allocation output valid.
     - ``mpf_link_out``

For a bypassed op a direct candidate is therefore on ``m_cand`` in cycle 4,
which is the cycle the block budget gives to the candidate queue in mpf_xlat.
Note that ``m_cand`` is combinational from the cycle-4 registers through the
line compare and the buffer bypass (about 0.5 ns), which mpf_xlat's input
logic must allow for. Every other output comes straight from a register. The
allocation leaves one cycle after the probe of the same op, because the
run-ahead address is added in cycle 4. A hop or grant allocation waits with it
so that allocations stay in op order.

The stride verdict of a record arrives two cycles after it on the same lane.
A bypassed op takes it from ``s_verdict_*`` in cycle 3. For a queued record
the lane remembers its queue slot and writes the verdict into that slot, or
passes it straight to the op when the slot is popped in that very cycle.

Hazards and forwarding
----------------------

The RAM is read-first with one cycle of latency, and an op writes its entry at
the end of cycle 3, so the two ops ahead of an op on the same bank may hold
newer data than the RAM returns. The op in cycle 2 takes its entry from, in
this order:

#. the op now in cycle 3 on the same index: tag, valid, value, stamp and K
   are taken from that op's record and registered decisions (allocation
   depends only on registered state), and the slots are taken one cycle
   later from its write-back register,
#. the write-back register of the op that left cycle 3 one cycle ago,
#. the RAM and the valid flops.

The subtraction in cycle 3 uses the forwarded last value, which is the
previous record's value and is registered in cycle 2, so it stays outside the
compare-and-update loop. The loop itself runs from the write-back register
through the 2:1 forward multiplexer, slot match, slot choice, the
sum-addressed beta compare and ``Q`` update, back into the write-back
register. An op that is killed never writes and is never
forwarded. An op of an old generation writes and forwards like any other.

OB candidate selection runs in cycle 2 on the registered OB state, and the
entries used or purged are freed at the end of that cycle, so a back-to-back
op on the same producer sees the buffer without them. The staged observation
of the older lane of the same group is offered to the younger lane's bypassed
op in cycle 2. If that op uses or purges it, it is not written into the OB.

Two records of one bank in one group run in order: the older bypasses, the
younger is pushed, and no later record bypasses until the queue and the push
are empty.

Queues and buffers
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Structure
     - Depth
     - Full
   * - Bank op queue (flops, 207 bits per entry)
     - 32
     - The push is dropped (``DROP_LINK_QUEUE``); the older lane is admitted
       first
   * - Direct candidate buffer, per bank
     - 4
     - Candidates that do not fit are dropped (``DROP_QUEUE_DIRECT``)
   * - Chain-select flip queue, per bank
     - 8
     - Flips that do not fit are lost and counted (``DROP_FLIP``); the lower
       slot is queued first

A bank serves one op per cycle and receives at most two. The queue depth
covers the worst burst the block is specified for: a 256-entry reorder buffer
of a three-instruction list loop retires about 85 loads at 1.33 per cycle into
one bank over about 64 cycles, which leaves about 21 ops waiting, inside 32.
A stream above one op per cycle into one bank for longer is not sustainable
and is dropped and counted. An op waits at most about 33 cycles, well inside
the 64 cycles for which the 8-bit group order of the OB is exact.

Context switch and reset
------------------------

A context switch does not stop the link ops already made. Records of the old
generation, including those registered in the switch cycle, still become ops.
The bank queues and the verdict routing are kept, and every op runs through
the table as it would have without the switch, so the table is trained as if
the switch had come after the last of them. Records of the switch cycle
carry the new generation and never overtake the old ops of their bank.

Each direct candidate of an op of an old generation is counted as
``DROP_STALE`` after the line merge and goes no further. The candidate buffer
is cleared at the switch and each candidate in it is counted the same way.
Allocations of an old generation go on to mpf_chase, which drops and counts
each of them (``DROP_STALE``). Probes of an old generation are discarded,
because the switch also clears every chase entry. Run-ahead notices and
chain-select flips of draining ops are sent, since the stride table and the
chain-select bits are kept. How the observation buffer serves the draining
ops is described under `Observation buffer`_.

Two cases train differently. An op more than one switch old finds its
buffered observations freed by the second switch and applies only its own
self-observation, which travels with its record. The drain takes
at most about 35 cycles (the queue depth and the pipeline), so this needs two
switches that close. A stale observation also gives way to a new one when
the buffer is full, so an old op still queued then no longer finds it.

Reset clears every valid flag, the queues, the OB, the pending and proven
arrays and the pipeline valids. The table RAM is not cleared, because its
valid bits are in flops.

Event counts
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counted
   * - ``DROP_OB_EXPIRE``
     - Observation expired from a full OB, and stale observation lost while
       an op of its producer is queued (up to 16 per cycle)
   * - ``OB_SUPERSEDED``
     - Observation given up for a newer one of the same producer instance
       beyond four (up to 2 per cycle)
   * - ``DROP_OB_PURGE``
     - Visible observation or self-observation that an op did not apply
       (every one of an op whose tag misses), and applied observation left
       without a slot
   * - ``DROP_LINK_QUEUE``
     - Producer op dropped at a full bank queue
   * - ``OBS_RECOGNIZED``
     - Applied observation that matched a beta with ``Q`` of 2 or 3
   * - ``LINKS_ALLOCATED``
     - Entry allocations
   * - ``DROP_QUEUE_DIRECT``
     - Direct candidate dropped at a full candidate buffer
   * - ``DROP_FLIP``
     - Chain-select flip lost to a full flip queue (up to 4 per bank and
       cycle)
   * - ``DROP_STALE``
     - Direct candidate of an op of an old generation, and candidate in the
       buffer cleared by a switch (up to 8 per bank and cycle)

Counts above 7 in one cycle are carried over and reported in later cycles, so
the totals are exact. ``OBS_RECOGNIZED``, ``DROP_QUEUE_DIRECT``,
``DROP_FLIP`` and ``DROP_STALE`` leave one cycle after their event,
``DROP_OB_EXPIRE`` and ``OB_SUPERSEDED`` two cycles after it, and
``DROP_OB_PURGE`` two cycles after the op's second stage, because their
increments are registered to keep the counting off the stage paths.

Timing
------

The four candidate sums, the run-ahead address and the 16 ``beta_i`` sums use
``mpf_link_add``, one adder with the carry in placed on an extra low bit,
which the flow maps as a parallel-prefix adder.

The second stage runs from the OB and the bank registers to the registers
of the selected observations. A bank runs only ops whose hash bit 0 is its
own, so an OB entry is a candidate of one bank at most. Each entry's rank
is a popcount of the younger candidates of that bank with the same stamp,
computed once per entry. The stamps are compared in pairs from the OB
registers, so the entry's stamp, which comes from the table read through
the forwarding multiplexers, does not feed the count. It qualifies each
entry, and the same-group entry, after the count, in the AND-OR over the
one-hot ranks that forms each of the four selected observations of a bank.
The same-group entry, which depends on the record registers and the context
generation, shifts the ranks by one through a late select after the count. Purges are counted from the
applied observations and registered before the event counts. The stage
registers the selected consumer hashes and addresses, the applied flags and
the last value, not ``beta_i``.

The subtraction moved out of the second stage, which it shared with the OB
selection, into the third. The selection did not move into the first stage
instead, beside the table read, although the op's hash is known there. An op
frees the OB entries it applies or purges at the end of its second stage, by
their index in the OB. A selection made a cycle earlier would name entries by
indices that the buffer's writes of that cycle may already have given to other
observations: the observations of the previous retire group are written then,
and each may replace an entry, take a freed one or expire the oldest, and the
bank does not see where they go. A bypassed op also needs exactly those
observations (a consumer in the previous group of its producer's previous
instance, the common case of a loop), and would have to free them by an index
it never learns. Moving the selection would have needed the OB to report its
write places, which the buffer's interface does not offer, or would have
changed which observations an op applies, purges and expires. With the
subtraction in the third stage the OB is read as before and every op sees the
same observations.

The third stage therefore does not wait for ``beta_i`` on any path that
decides the update. Each ``beta_i`` is one 47-bit sum of the address and the
inverted ``alpha * V`` with a carry in, and its bit 47 is formed from the
carry out of that sum. The range test, which decides between a decrement and
the unusable marker, takes the same carry and tests the 21 high bits
carry-free for that carry being 0 or 1 (``mpf_link_sumeq``: if ``x + y ==
k``, the carry into each bit is ``x ^ y ^ k`` there, and it must equal the
carry the bit below makes). The marker test is a carry-free equality on the
low 48 bits, which is enough because a ``beta_i`` in range has its high bits
equal to bit 47. The compare of a slot's beta with its observation is
sum-addressed in the low 48 bits: ``a - alpha * V == beta`` is tested as
``a + ~(alpha * V) + ~beta + 2 == 0``, one carry-save step and a carry-free
equality. It is qualified by the observation's range and marker flag, which
covers the high bits and keeps the marker beta from matching. Only the betas
written on a mismatch and into a new slot wait for the 16 sums, on their way
into the write-back register and the RAM. The bound checker asserts on every
op that the range and marker flag, the sum-addressed compare and ``beta_i``
equal the same results made from the full 68-bit sums.

The third stage holds the compare-and-update loop. The best and lowest
``Q`` are found in parallel rather than by running maxima, and because a
victim slot is never matched, the beta compare uses the matched observation
alone and runs beside the slot choice. Flips find their queue place from a
count of the lower flips, so the four slots do not wait on each other.

Synthesis
---------

.. list-table:: ``make synth-unit UNIT=link SYNTH_HIERARCHICAL=1``, slow corner
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - RTL ``b8e4d76`` (subtraction in the second stage)
     - RTL ``2f94a37`` (subtraction in the third stage)
   * - Standard cells, macros
     - 216,481, 60
     - 249,090, 60
   * - Standard cell, macro and total area (um2)
     - 28,744.6, 16,511.3, 45,255.9
     - 31,996.8, 16,511.3, 48,508.1
   * - Worst setup slack
     - -97 ps (register to register)
     - +261 ps (register to register)
   * - Total negative slack
     - -403 ps
     - 0 ps
   * - Register to register
     - -97 ps (``s2_hash_reg`` to ``s3_obs_fits_reg``, bank 1)
     - +261 ps (``s3_forward_reg`` to ``u_flip.flip_count_reg``)
   * - Named path ``link compare-and-update loop``
     - +1,162 ps
     - +976 ps
   * - Second stage into the third-stage registers
     - -97 ps (into ``s3_obs_fits_reg``)
     - +368 ps (``s2_hash_reg`` to ``s3_purge_reg``); +872 ps into
       ``s3_obs_valid_reg``, +1,156 ps into ``s3_obs_va_reg``
   * - Third stage into the flip queue, outputs and write-back
     - not measured
     - +261 ps into ``u_flip``, +507 ps into ``u_out``, +636 ps into
       ``wb_entry_reg``
   * - Third stage from the selected observations
     - not applicable
     - +738 ps (``s3_obs_va_reg`` through the range test to
       ``u_flip.flip_count_reg``)

The macros are ``fakeregfile_128x64``. ``s2_hash_reg`` is named
``ob_op_hash`` in the netlist. Inputs and outputs carry 500 ps of delay.

The run of ``2f94a37`` took 29 minutes 36 seconds in Yosys, mapping
included, on a shared machine, that of ``b8e4d76`` 30 minutes 54 seconds. The
report applies the checks of ``syn/sta.tcl`` to every leaf cell of the
hierarchical netlist. The stage rows of ``2f94a37`` use the same worst-path
search between the register groups named, run on the same netlist.

With the 16 ``beta_i`` sums in the third stage (`Timing`_) no path of the
unit fails at the slow corner. The second stage, which missed by 81 to 189 ps
in every run since ``4b26ee1`` (-97 ps at ``b8e4d76``, where its report spent
about 330 ps in the hash compare, 500 ps in the rank count and compare,
340 ps in the selection, 180 ps in the bank's multiplexer, 990 ps in the
subtraction and 220 ps in the range check), now ends at the selected
observations: the stamp pairing and the purge count are its longest paths
(+368 ps into ``s3_purge_reg``, +872 ps into the applied flags) and the
selected addresses have 1,156 ps to spare. In the third stage the range test
from the registered addresses reaches the flip queue with 738 ps to spare, so
the worst path stays the one through the forward multiplexer, slot match and
``Q`` update into the flip count (+261 ps, +292 ps at ``61dec99``), and the
compare-and-update loop keeps +976 ps with the sum-addressed compare in it.
The fast tests cost 32,609 cells and 3,252.2 um2 of standard-cell area: per
bank 16 carry-save compares and 64 carry-free equalities of up to 68 bits and
16 sums of 47 bits. The stage registers hold 464 flops fewer per bank: the
four addresses and the last value (320 bits) in place of the 16 betas and
range bits (784).

Technology mapping of the flattened unit did not finish. The ABC input of
the previous version held 414,279 AND nodes at 210 levels, with 30,238
inputs. Its deepest logic was the second stage: the OB visibility compare,
a rank built as 16 saturating increments in a row, a 16-deep priority
selection, the stamp pairing and a serial purge count into the event
counters. The third stage added serial best-``Q`` and lowest-``Q`` chains
and a flip queue whose four slots waited on each other. With those written
as popcounts, one-hot AND-ORs, parallel maxima and prefix counts, the input
held 398,510 nodes at 127 levels, and that flat ``make synth-unit`` run was
stopped after 19 minutes in ABC. Most of the remaining size is storage and
its multiplexers (the two 32-entry op queues alone hold about 11,600 flops),
which the flow's ABC script, with its six choice computations over the whole
unit, does not map in reasonable time. With ``SYNTH_HIERARCHICAL=1`` each
module is mapped on its own and the run finishes.

Verification
------------

The unit testbench in ``dv/unit/link`` drives the record, verdict, hop and
event inputs of ``mpf_link`` directly and compares every bank lane output
(direct candidates, allocations, probes, run-ahead notices, flips) and the
event counts with a reference model written from this document
(``link_ref.h``), which handles records one at a time in program order. The
checker ``rtl/sva/mpf_link_checker.sv`` is bound in and asserts queue bounds,
one op per bank and cycle, forwarding source, that ``Q`` moves by one step
at most except in a newly taken slot and that a marker beta never holds
``Q = 3``, generation of
outgoing candidates, the OB age order, that stale OB entries
are older than all others, that an op frees exactly the OB entries it sees,
that a push is lost only to a full queue, and
that the third stage's range and marker test, sum-addressed compare and
``beta_i`` equal the same results from the full ``beta_i`` sums.
Every case also requires the ``DROP_FLIP`` total to
equal the reference flips that did not leave the bank.

Run it with ``make -C dv/unit/link``. It prints one line per case and ends
with ``N passed, N failed``.

.. list-table:: Cases
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Checks beyond the reference comparison
   * - stamp_pairing
     - A dropped producer record and a consumer retiring after the next
       producer instance: three purges, and every candidate is a true
       consumer address
   * - beta48
     - Betas at ``2^47 - 64`` train, a beta of ``-2^47`` never predicts, a
       sum past 64 bits leaves with ``va_ok = 0``, a ``beta_i`` wrapping past
       ``2^47`` stops predictions
   * - beta_range
     - A producer value that puts ``beta_i`` out of range for every
       ``alpha`` reaches a slot at ``Q = 3``. No chain-select flip is sent,
       ``Q`` goes 3, 2, 1, 2, so the slot predicts again at the third op
       after the one that applied it, and the direct candidates and
       ``OBS_RECOGNIZED`` (22) equal hand counts
   * - stamp_select
     - An observation of the entry's stamp waits behind four newer ones of
       dropped producer records. It is applied and the four are purged
       (``OBS_RECOGNIZED`` 6, ``DROP_OB_PURGE`` 5 by hand). The same with a
       self-link producer, whose op carries a self-observation of the
       newest dropped instance, behind three newer ones (10 and 7)
   * - back_to_back
     - Ops on one entry every cycle with the consumer in the older lane, then
       two entries of one bank alternating
   * - line_merge
     - Two consumers in one line give one candidate
   * - slot_replace
     - A fifth consumer replaces the slot with the lowest best ``Q`` and the
       confident consumers keep predicting
   * - slot_keep
     - With every slot valid, a known consumer whose slot has the lowest
       best ``Q`` and a new consumer are applied in one op. The reference
       keeps the known consumer in slot 0 and places the new one in slot 1,
       and the known consumer's later predictions match it
   * - self_loop
     - 85 self-link ops at 1.33 per cycle into one bank without a drop; 240
       ops drop within 4 of a queue count
   * - hysteresis
     - First conflict clears the bit, the second allocates
   * - self_miss
     - Self-observations of ops whose tag misses: the first op of a self-link
       producer allocates, and another producer on a confident entry's index
       first clears its hysteresis bit, then allocates. Each of the three
       self-observations counts as ``DROP_OB_PURGE`` (four purges in all) and
       three entries are allocated
   * - flip
     - First flip after three mismatches, with the consumer's index
   * - flip_overflow
     - Two producers of one bank with four mismatching consumers each give
       four flips per op, more than one per cycle. The flips that leave are
       the reference flips in order less exactly the counted ``DROP_FLIP``
       losses, and at least one is lost
   * - runahead
     - Distances for ``K`` = 1, 2, 3 after LATE and DUP events; direct
       candidates stop while proven
   * - hop
     - Hop allocation, no allocation while a chase runs, grant when parked,
       nothing in the hop line
   * - context_switch
     - Nothing leaves after a switch from records before it
   * - switch_drain
     - A switch while producer ops wait behind a self-link burst, one of
       them with a changed consumer address in the buffer, and one
       observation of the last old instance left behind. Old candidates that
       leave are the reference's in order, ``DROP_STALE`` equals the rest,
       and the new context's candidates and the counts equal a reference
       that drops the observations at the switch
   * - random
     - 2,500 producer instances of five producers, seed 20261, with dropped
       records, late consumers, FP consumers, noise and betas near
       ``±2^47``. Direct candidates must equal the reference stream less
       exactly the counted buffer drops
   * - ob_expire
     - Sixteen observations of silent producers fill the OB, then one and two
       pushes per cycle expire the oldest. The ``DROP_OB_EXPIRE`` total and
       the surviving producers match the reference
   * - miss_purge
     - Four observations of a producer and twelve of silent producers fill
       the OB. The producer's next op allocates and frees its four, and the
       observation in the op's own group and three in the next cycle take
       their places. After training, an op of another producer on the
       confident entry only clears the hysteresis bit and frees the
       observation it sees. No observation expires (``DROP_OB_EXPIRE`` 0),
       every silent producer still allocates (17 allocations), and
       ``DROP_OB_PURGE`` is 21

The reference does not model cycles, so apart from ``ob_expire`` and
``miss_purge`` the cases keep the OB below 16 live observations and, except
where stated, the bank queues short. All 20 cases pass on this version, with
the checker bound.

The observation buffer alone is driven by ``dv/unit/ob`` (``make
test-unit-ob``) against a list model of the write and selection rules, with
``rtl/sva/mpf_link_ob_checker.sv`` bound in. Case ``select_stamp`` and a
check in every cycle of case ``random`` require each op's selection to be
the newest observations of the entry's stamp, the same-group one first, and
the checker asserts the same.
