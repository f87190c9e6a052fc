mpf_stride: stride table
========================

``mpf_stride`` learns the address stride of every load PC from the records of
``mpf_dep``, gives each record a stride verdict two cycles later, and sends a
prefetch-to-L2 candidate for eligible loads. The update rule is the stride
recurrence of "Modeling load address behaviour through recurrences", section
III.A, as stated in ``interface.rst`` (`Stride table`).

The whole table (64 sets of 4 ways) is held in flops as flat vectors, with
two read ports and two write ports, so every record reads and trains its own
entry wherever it is in the table. There is no training cache, no miss entry
and no table RAM. Each lane runs a three-stage pipeline: read the set,
compare and update, write. A record that meets older records of its set
still in the pipeline takes their results by forwarding, so two records per
cycle are applied in retire order for any mix of PCs and never dropped.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mpf_stride``
     - Table flops, set reads, merge of the write stage, forwarding
       differences, write stage, run-ahead notices, verdicts, counters.
   * - ``mpf_stride_read``
     - One set of a flat table vector, selected by a 64:1 mux tree (four
       instances).
   * - ``mpf_stride_update``
     - Compare and update of both lanes: overlay of the forwarded ways, hit,
       victim, ``Q`` and stride, recency, verdicts and candidate requests.
   * - ``mpf_stride_match``
     - Carry-free test of ``a == last + stride`` modulo 2^48.
   * - ``mpf_stride_diff``
     - 48-bit difference, range check and saturation.
   * - ``mpf_stride_cand``
     - Target step (``D * stride``, or ``D`` lines for a stride shorter than a
       line), target, new-line check, output queue.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_rec_valid``, ``s_rec_hash``, ``s_rec_va``, ``s_rec_gen``
     - in
     - 2 x (1, 16, 64, 4)
     - Records of cycle ``t``, lane 0 older, from registers in ``mpf_dep``.
       Every record trains.
   * - ``s_rec_int``
     - in
     - 2
     - Not used. FP loads train like integer loads.
   * - ``ctrl_d``
     - in
     - 5
     - Prefetch distance ``D`` (1 to 16), sampled in cycle ``t+1``.
   * - ``ctrl_stride_en``, ``ctx_switch``, ``ctx_gen``
     - in
     - 1, 1, 4
     - Not used (see `Context switch and reset`_).
   * - ``m_verdict_valid``, ``m_verdict_conf``, ``m_verdict_stride``
     - out
     - 2 x (1, 1, 24)
     - Verdict of the record of cycle ``t``, in cycle ``t+2``, same lane, from
       flops. Valid for every record. The stride is the entry's stride before
       the update, or 0 on a miss.
   * - ``m_cand_valid``, ``m_cand_va``, ``m_cand_va_ok``, ``m_cand_pf_id``,
       ``m_cand_gen``
     - out
     - 1, 64, 1, 12, 4
     - Stride candidate, valid-only, at most one per cycle.
   * - ``s_ra_valid``, ``s_ra_hash``, ``s_ra_on``
     - in
     - 2 x (1, 16, 1)
     - Run-ahead notices from the link banks.
   * - ``m_cnt_inc``
     - out
     - 45 x 3
     - Event counts, see `Counters`_.

Structures
----------

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Structure
     - Size
     - Contents
   * - Entry vector
     - 256 x 90 flops
     - Per way, from bit 0: ``Q`` (2), stride (24), last VA (48), tag (10),
       eligible bit (1), ``D`` (5). Way ``w`` of set ``s`` is at bit
       ``90 * (4 * s + w)``. Not reset.
   * - Valid vector
     - 256 flops
     - Way valid. Cleared by reset.
   * - Recency vector
     - 64 x 6 flops
     - One bit per pair of ways of a set, set when the lower-numbered way was
       used less recently. Reset to all ones (way 0 least recent).
   * - Run-ahead vector
     - 256 flops
     - Run-ahead flag per way. Cleared by reset.
   * - Read stage
     - 2 x 492 + 2 flops
     - The record, the set image of each lane (four ways, recency, flags),
       hit, match and merge bit per way, the forwarding difference, and
       whether the two lanes share a set or a hash.
   * - Write stage
     - 2 x 122 flops
     - Set, way, new entry, new recency of the set, allocation bit, hash.
   * - Candidate stages and output queue
     - about 1,000 flops
     - Three stages of two lanes, four-entry output queue.

Flops come to 25,926 in the synthesized netlist, 23,936 of them in the
table.

Pipeline
--------

Cycle ``t`` is the cycle in which the record is valid on ``s_rec_*``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - ``t`` (read)
     - The set ``hash[5:0]`` is selected from the flat vectors by a 64:1 mux
       tree. A way written by the write stage in this cycle is replaced by the
       written value. Tags are compared and, per way, ``a[47:0] == last +
       stride`` is tested without carry propagation. The difference of the
       record's VA against the newest older record of the same hash still in
       the pipeline (write stage, update stage, or lane 0 of the same cycle)
       is formed. All of it is registered.
   * - ``t+1`` (update)
     - Ways written by the records now in the write stage are overlaid on the
       image, and lane 1 also takes lane 0's result when both are in one set.
       Hit or victim, match, ``Q`` and stride update, recency update,
       verdict, eligibility and the candidate request. Verdicts and the new
       entries are registered.
   * - ``t+2`` (write)
     - Verdict on ``m_verdict_*``. The entry, valid bit and recency of the set
       are written (lane 1 wins when both lanes write one way or one set), and
       an allocation clears the run-ahead flag. Candidate stage 1: the step
       ``T - a`` and the step ``P - a`` of the previous target (see
       `Candidates`_).
   * - ``t+3``
     - Candidate stage 2: ``T`` and ``P`` at 64 bits, with ``va_ok`` cleared
       on signed overflow of ``T``.
   * - ``t+4``
     - Candidate stage 3: new-line check and output queue.
   * - ``t+5``
     - Earliest cycle of the candidate on ``m_cand_*``.

The table seen by the read stage in cycle ``t`` holds every record of cycle
``t-2`` and older once the write-stage merge is applied. The records of cycle
``t-1`` are in the write stage when the record is updated and are overlaid
there, so a record is forwarded from the two previous cycles and from lane 0
of its own cycle.

Forwarding and hazards
----------------------

Each record writes exactly one way, its hit way or its victim, and the
recency of its set. Its result is computed from a complete view of its set,
so the newest older writer of a way holds that way's true content and the
newest older record of a set holds its true recency. The overlay takes, per
way, the newest of lane 0 of the same cycle (lane 1 only), write-stage lane
1, write-stage lane 0 and the read image.

A way taken from a record has ``last`` equal to that record's VA. When a
record hits such a way, the record that wrote it is the newest older record
of the same hash, so the difference formed in the read stage against that
record is the record's ``S``, and its match is ``S == stride`` with the
record's new stride. A way taken from the read image uses the match computed
in the read stage, and ``S`` is formed in the update stage from the image's
last VA, because ``S`` is needed only for the new stride.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Resolution
   * - Two records of one PC in one cycle
     - Lane 1 starts from lane 0's result: ``last`` is lane 0's VA, ``Q`` and
       the stride are lane 0's new values. Lane 1 can only be confident when
       lane 0 kept the stride (a match, or ``Q`` was 3), because a stride
       change leaves ``Q`` below 2, so its verdict needs only the compare of
       ``S1 = a1 - a0`` with the old stride. Its update compares ``S1`` with
       lane 0's saturated ``S`` when lane 0 took a new stride.
   * - Two records of one set in one cycle, different PCs
     - Lane 1 sees lane 0's way as most recent. If lane 0 allocated the way
       lane 1 would have hit, lane 1 misses. Lane 1's victim is the least
       recent way after lane 0's use.
   * - Both lanes write one way
     - Only possible for one PC, and lane 1's entry already contains lane 0's
       update, so lane 1's write is kept.
   * - Record of a PC allocated one or two cycles earlier
     - The allocating record is the newest writer of the way, so the record
       hits it through the overlay or the write-stage merge.
   * - Entry evicted by an older record still in the pipeline
     - The evicting record is the newest writer of the way, so the tag no
       longer matches and the record misses and allocates.
   * - Run-ahead notice for a way written in the same cycle
     - A notice compares tags of the table as written, so it finds only
       records of cycle ``n - 2`` and older. An allocation in the cycle of the
       flag write wins and leaves the flag clear.

The run-ahead flag that a record uses is read in its read stage. When its way
comes from an allocation still in the pipeline (the write-stage merge, the
overlay or lane 0), the flag is taken as clear, because that allocation
clears it and no notice can find the new entry before the record reads it.

Candidates
----------

An eligible record (confident, flag clear) sends its VA, its stride before the
update, ``D``, set, way, generation and a line-check bit to the candidate
pipeline. The line-check bit is set when the entry's eligible bit was set
before the update and its ``D`` equals the current one. For the next record
of the entry the record writes its own eligibility and ``D``. Lane 1 uses
lane 0's written values when both carry one PC.

Candidate stage 1 forms two steps from the stride and ``D``, both in
29-bit two's complement.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Stride
     - Target step ``T - a``
     - Previous step ``P - a``
   * - 64 or more, or -64 or less
     - ``D * stride``
     - ``(D - 1) * stride``
   * - 1 to 63
     - ``64 * D``
     - ``64 * D - stride``
   * - -63 to -1
     - ``-64 * D``
     - ``-64 * D - stride``

The long products are sums of the shifted stride, one per bit of ``D`` and
of ``D - 1``. The short steps are ``D`` shifted by six, negated for a
negative stride, and a 12-bit subtraction of the stride. They are formed
beside the products, and the stride's range selects between them at the
stage register. ``P`` is ``T - stride`` in both cases, so a short stride
produces one candidate for each new line its addresses enter, and a long
stride one for every eligible record.
When the line-check bit is set, the candidate is dropped without a count if
``T[63:6]`` equals ``P[63:6]``. The output queue takes two candidates per
cycle and sends one. A candidate that finds it full is dropped
(``DROP_QUEUE_STRIDE``).

Throughput
----------

Every record is read, updated and written in its own lane in three cycles,
and nothing waits for a shared resource, so the table takes two records per
cycle indefinitely for any mix of PCs, sets and ways. No condition drops a
record. Only candidates can be lost, at the output queue, when eligible
records that each start a new line arrive at more than one per cycle.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Increment
   * - ``DROP_QUEUE_STRIDE``
     - Candidates dropped at the output queue (0 to 2 per cycle).

Every other field of ``m_cnt_inc`` is held at zero.

Context switch and reset
------------------------

The table is kept across a context switch. Candidates carry the generation of
their record, and ``mpf_xlat`` drops the stale ones. ``ctrl_stride_en`` is not
applied here, because ``mpf_xlat`` drops and counts candidates of a disabled
source, and verdicts are needed by the link table whether stride prefetching
is enabled or not.

Reset clears the valid, run-ahead and pipeline valid bits, sets every
recency order to ways 0, 1, 2, 3 from least to most recent and empties the
output queue. The entry vector is not reset, because no entry is read while
its valid bit is clear. Verdict and candidate outputs are low from the first
cycle after ``rst_n`` is sampled low, and a record in the first cycle after
reset is looked up in an empty table.

Because invalid ways are never used, every invalid way of a set is less
recent than every valid way, so taking the least recent way is the same as
taking the lowest-numbered invalid way first.

Timing and size
---------------

The read stage is a 64:1 mux tree on the set index, which comes from
registers in ``mpf_dep``, the write-stage merge, 10-bit tag compares and the
carry-free match test. The forwarding difference is a 48-bit subtraction of
the record's VA and a registered VA. The update stage starts from registers
only: overlay selects from set and way compares, hit or victim, the
subtraction of the image's last VA for the new stride, and for lane 1 the
compare with lane 0's result. The verdict never waits for a subtraction,
because the match of a table way was found in the read stage and the match of
a forwarded way compares registered values.

The flop table was chosen over banks of 1R1W macros because every record then
needs no more than its own read and write port, and no write path has to be
shown to keep up. It costs area. The table alone is 23,936 flops, and the two
set reads and the write enables are built from standard cells.

.. list-table:: ``make synth-unit UNIT=stride``, slow corner, before placement, RTL of ``690b255``
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Worst setup slack
     - +483 ps (input ``s_rec_hash`` to the forwarding difference)
   * - Register to register
     - +748 ps (candidate stage 1, ``(D - 1) * stride``)
   * - Read stage from the inputs (set image, hits, matches)
     - +839 ps
   * - Update stage (``rd_*`` to ``wr_*``)
     - +822 ps
   * - Standard cells
     - 261,142, of which 25,926 flops
   * - Area
     - 30,217.8 um2, no macros

The stage figures were read from the same netlist with OpenSTA. The unit
with the 16-entry training cache and the table in six ``fakeregfile_64x64``
macros had 61,144 cells and 9,066.0 um2.

The short-stride steps were added to candidate stage 1 after that run, and
the whole unit has not been synthesized with them. ``mpf_stride_cand``
mapped on its own shows what they cost.

.. list-table:: ``make synth-unit UNIT=stride_cand``, slow corner, before placement
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Without short steps (``1121e36``)
     - With short steps
   * - Register to register
     - +870 ps (stage 1 into ``c2_product_reg``)
     - +828 ps (stage 1 into ``c2_previous_reg``)
   * - Standard cells
     - 8,961
     - 9,437
   * - Area
     - 1,197.8 um2
     - 1,238.1 um2

Short strides in the memory-timing replay
-----------------------------------------

Counting the distance of a short stride in lines moves its target ``D``
lines ahead. At ``D`` strides the target of a short stride often lay in the
load's own line or the next. The replay figures below were taken with
``make test-timing-<trace>`` before the change (``1121e36``) and with it
(``1285f32``, which also held the dependence selection change of
``6a2f906``). With the change every one of these runs reports FAIL, because
the model still uses the old rule (see ``known_issues.rst``). The figures
are the design's own.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Trace
     - Covered L1 misses
     - Useful prefetches
     - Requests per 1,000 loads
   * - ``stride``
     - 36.6% to 36.6% (6,014 to 6,015 of 16,432)
     - 67.8% to 67.2%
     - 236.8 to 237.1
   * - ``spmv``
     - 74.1% to 87.9%
     - 92.9% to 93.4%
     - 334.1 to 333.8
   * - ``spmv8``
     - 85.0% to 90.7%
     - 98.6% to 99.7%
     - 329.4 to 329.1
   * - ``colscan``
     - 77.0% to 85.1%
     - 81.2% to 88.5%
     - 166.4 to 150.5

Verification
------------

The unit test is in ``dv/unit/stride`` and runs with ``make test-unit-stride``
(Verilator, assertions on, random initial state, fixed seed). Its reference
is a 256-entry table written from the rules in ``interface.rst``. It applies
the records in retire order, the run-ahead notices with the timing stated
there, and a reset at the cycle it is sampled. Every record's verdict and
stride are compared with the reference, and the issued candidates (address,
``va_ok``, ``pf_id`` with the way, generation) must be the expected list in
order, less exactly the number counted in ``DROP_QUEUE_STRIDE``. Every test
requires every other counter to stay at zero.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Stimulus
   * - 64 PCs one per set
     - 64 PCs, one in each set, interleaved at two records per cycle for 12
       rounds. At least 512 confident verdicts.
   * - 64 PCs with random hashes
     - 64 distinct random hashes at two records per cycle.
   * - 256 PCs
     - Every way of every set in use, at two records per cycle, once with
       the two records of a cycle in two sets and once in one set. At least
       1,536 confident verdicts each.
   * - Pairs in one set
     - Two and then four PCs of one set on both lanes every cycle. Five PCs
       of one set in rotation, which must never be confident.
   * - One PC on both lanes
     - A regular stride, then irregular differences (repeats, zero,
       negative, random), with lane 1 idle one cycle in eight.
   * - Forwarding
     - Six PCs of one set at random distances, so entries are met one and
       two cycles after their last record and evicted by records still in
       the pipeline. Four PCs of one set in a fixed pattern.
   * - Hysteresis and range
     - Directed sequences at one and two records per cycle, differences of
       exactly ``2^23 - 1``, ``2^23``, ``-2^23``, ``-2^23 - 1`` and larger,
       48-bit wrap with differing upper bits, and random sequences.
   * - Candidates
     - Strides of 8, -8 and 24 with ``D`` changed between 1 and 16, two new
       lines per cycle overflowing the output queue, targets that do not fit
       64-bit signed, and the record generation.
   * - Line distance
     - One PC at one record per cycle with strides of +8, -8, +24 and -40
       (short), +64 and -64, and strides that change from +8 to +200, -24 to
       -4096, +200 to +8 and +63 to +65. Before the design is compared, the
       reference's targets must equal a list counted by hand from the rule
       that a short stride sends ``a + 64 * D`` (or ``a - 64 * D``) once per
       new line and a long stride sends ``a + D * stride`` for every eligible
       record.
   * - Run-ahead notices
     - Random notices for table PCs and absent hashes, and notices on
       entries that are being replaced.
   * - Reset in mid-traffic
     - Two resets under traffic, with records in the first cycle after each.
   * - Random streams
     - Six phases of 16 to 64 PCs over 4 to 16 sets, random rates, strides,
       jumps, generations, notices and ``D``.

The bound checker ``rtl/sva/mpf_stride_checker.sv`` checks the verdict
timing, tags unique within every set written, an invalid way taken first, a
write of one way by both lanes only for one PC, the one-step movement of
``Q``, a new entry at ``Q = 0``, the output queue bound and drop condition,
and that no counter other than ``DROP_QUEUE_STRIDE`` is counted.
