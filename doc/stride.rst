mpf_stride: stride table
========================

``mpf_stride`` learns the address stride of every load PC from the records of
``mpf_dep``, gives each record a stride verdict two cycles later, and sends a
prefetch-to-L2 candidate for stride-confident loads that ``mpf_chase`` is not
running ahead. The update rule is the stride recurrence of "Modeling load
address behaviour through recurrences", section III.A, as stated in
``interface.rst`` (`Stride table`).

The table (64 sets of 4 ways) is held in a 1R1W RAM, one word per set.
Training is done in a 16-entry fully associative cache of entries in flops
with two update ports, so two records per cycle can name any two entries or
the same one. A record that misses the cache waits in a miss entry while its
set is read, and is applied when the entry is installed. Both lanes can miss
in one cycle, and their reads of the table are made one after the other.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mpf_stride``
     - Lookup, allocation, update stage, cache slots, miss entries, install,
       run-ahead flags, verdicts, counters.
   * - ``mpf_stride_fill``
     - Table RAM, valid bits, fill order per set, fill lookup, write-back queue
       and read-modify-write.
   * - ``mpf_stride_cand``
     - ``D * stride``, candidate address, new-line check, output queue.
   * - ``mpf_stride_diff``
     - 48-bit difference, range check and saturation (three instances).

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
     - Records of cycle ``t``, lane 0 older. Every record trains.
   * - ``s_rec_int``
     - in
     - 2
     - Not used. FP loads train like integer loads.
   * - ``ctrl_d``
     - in
     - 5
     - Prefetch distance ``D`` (1 to 16), sampled in cycle ``t+2``.
   * - ``ctrl_stride_en``, ``ctx_switch``, ``ctx_gen``
     - in
     - 1, 1, 4
     - Not used (see `Context switch and reset`_).
   * - ``m_verdict_valid``, ``m_verdict_conf``, ``m_verdict_stride``
     - out
     - 2 x (1, 1, 24)
     - Verdict of the record of cycle ``t``, in cycle ``t+2``, same lane, from
       flops. The stride is the entry's stride before the update, or 0 when
       the record did not hit.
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
     - 40 x 3
     - Event counts, see `Counters`_.

Structures
----------

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Structure
     - Size
     - Contents
   * - Table RAM
     - 64 x 336 bits
     - Per way, from bit 0: ``Q`` (2), stride (24), last VA (48), tag (10).
       Way ``w`` is at bits ``84*w`` and up.
   * - Valid bits
     - 64 x 4 flops
     - Way valid. Reset clears them, the RAM is never cleared.
   * - Fill order
     - 64 x 4 x 2 flops
     - Rank of each way, 0 for the way filled last. Reset to 0, 1, 2, 3.
   * - Cache slots
     - 16 x 115 flops
     - State (empty, fill, valid), hash, way and way-known, last VA, stride,
       ``Q``, run-ahead flag, miss entry number, and a row of the 16 x 16
       recency matrix.
   * - Miss entries
     - 8 x 330 flops
     - Busy, record count (1 to 14) and the differences of records 2 to 14.
       The VA of the first record travels with the fill.
   * - Fill queue
     - 4 x 71 flops
     - Miss entry, slot, set, tag and first VA of fills waiting for the read
       port.
   * - Write-back queue
     - 8 x 93 flops
     - Live bit, set, way and the evicted entry.
   * - Write stage and last write
     - 93 + 343 flops
     - The write-back being merged, and the last word written with its set.
   * - Line state
     - 16 x 75 flops
     - Per slot, the VA line of the last candidate and the hash it belongs to.
   * - Output queue
     - 4 x 81 flops
     - Candidates waiting for the output.

Flops come to about 10 kbit, most of it in the miss entries, the cache
slots and the line state.

The number of miss entries is the parameter ``MSHRS`` (6 or 8, default 8).
The record list depth (``MSHRS + 6``), the fill queue (``MSHRS / 2`` fills,
rounded up to a power of two) and the write-back queue (``MSHRS`` rounded up
to a power of two) follow from it. The tables in this document give the
values for eight entries.

Pipeline
--------

Cycle ``t`` is the cycle in which the record is valid on ``s_rec_*``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - ``t``
     - Lookup: compare the hash with the 16 slots and with the records in the
       update stage, pick the slot's last VA (the newer update-stage VA wins,
       and lane 1 uses lane 0's VA when both lanes carry one PC), form
       ``S = VA[47:0] - last``. Each lane that misses chooses a victim slot
       and a miss entry, so up to two allocations are made per cycle. Drops
       are decided here.
   * - ``t+1``
     - Update: a record on a valid slot is applied (lane 1 after lane 0 when
       both name the slot) and its verdict is registered. A record on a
       filling slot is appended to its miss entry. An allocation turns the
       victim into a filling slot, pushes the victim to the write-back queue if
       it was valid, and requests the read of the set. The oldest request
       reads (a queued one, then lane 0, then lane 1) and the others wait in
       the fill queue.
   * - ``t+2``
     - Verdict on ``m_verdict_*``. Fill lookup (F1): tags of the set, with
       queued write-backs merged in, skipping ways held by other slots. The
       way found, or a free way, or the way filled longest ago, is given to the
       slot. Candidate stage 1: ``D * stride`` by shift and add.
   * - ``t+3``
     - F2: difference of the first record against the last VA read from the
       table. Candidate stage 2: ``VA + D * stride`` at 64 bits, with
       ``va_ok`` cleared on signed overflow.
   * - ``t+4``
     - F3, install: the entry read (or stride 0, ``Q = 0`` for an unknown PC),
       then every record held in the miss entry and any record of the slot
       now in the update stage, in record order, in one step. Candidate stage
       3: new-line check and output queue.
   * - ``t+5``
     - Earliest cycle of the candidate on ``m_cand_*``.

Cycles F1 to F3 are counted from the read, which is ``t+1`` for a fill that
does not wait. Fills take the read port ahead of write-backs and read in
allocation order, one per cycle. A fill waits at most ``MSHRS / 2`` cycles
(four with eight entries, reached by the lane 1 fill of the fourth
consecutive cycle of two misses), because every waiting fill holds a miss
entry. A miss entry takes two records in its allocation cycle when both
lanes carry its PC and two per update cycle until the install, so it holds
at most ``MSHRS + 6`` records (14).

Update rule details
-------------------

A difference outside the 24-bit signed range never matches. When it replaces
the stride, the stride takes the saturated value (``0x7fffff`` or
``0x800000``), which a later in-range difference of exactly that value does
match. The difference is taken on VA bits 47:0 modulo 2^48.

The install applies up to sixteen records in one step (fourteen from the miss
entry and two in the update stage). Every difference is compared with every
earlier one and with the stride read from the table in parallel, and the
chain only carries ``Q`` and a one-hot choice of which source is the current
stride. Each step of the chain is a 17-input AND-OR of the one-hot choice
with its row of compares, followed by the ``Q`` step.

Candidates
----------

A record on a valid slot that is stride-confident, whose slot has its
run-ahead flag clear, goes to the candidate pipeline with the stride before
the update. The address is ``VA + D * stride`` and ``pf_id`` is
``{1'b0, 3'b000, set, way}``. The candidate is queued only when its VA line
differs from the line of the last candidate of the same slot and hash. Lane 1
is compared with lane 0 when both come from one entry. The line state is
kept per slot, so an entry that leaves the cache and returns starts without
one. The output queue takes two candidates per cycle and sends one. A
candidate that finds it full is dropped.

A notice on ``s_ra_*`` is registered and then sets (``on = 1``) or clears
the flag of the slot holding that hash, lane 1 last. A notice for a hash not
in the cache is ignored, and a slot starts with the flag clear. Records in
the update stage in the cycle after a notice still see the old flag.

Hazards
-------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Resolution
   * - Two records of one PC in one cycle
     - Same slot, lane 1 applied after lane 0 in the update stage. Both are
       accepted or both dropped.
   * - Record of a PC whose entry is being filled
     - The filling slot is found by the lookup and the record is appended to
       the miss entry (or joins the install in its cycle). Records of a PC are
       applied in order, and no second fill starts.
   * - Record of the PC being allocated in the same cycle
     - Found by comparison with the update stage, so it uses the new slot.
   * - Victim choice
     - Never a filling slot, a slot named by a record in the lookup or update
       stage, or the slot being allocated. Empty slots first, then the least
       recently used.
   * - Two misses on different PCs in one cycle
     - Lane 0 takes the lowest free miss entry and the lowest eligible empty
       slot, or the least recently used eligible slot. Lane 1 takes the
       highest free miss entry and the highest eligible empty slot, or the
       least recently used eligible slot other than lane 0's victim, or the
       next one. Lane 0's fill reads first.
   * - Two misses to one set
     - A slot holds its way from F1, so later fills skip it. With four slots
       already in the set, the victim is taken from those four and its way is
       reused. When both lanes miss in one set, lane 1 counts lane 0's miss as
       a fifth slot, so it takes a slot of the set if the set then holds four.
   * - Fill reads a set with a write-back pending
     - The youngest queued entry of each way replaces that way in the read
       data. The fill that takes the way cancels the queued write-back, which
       saves the RAM write. A write-back already in its write stage is not
       cancelled and writes data that the slot now masks.
   * - Read and write of one set in one cycle (read-first RAM)
     - The word written is kept for one cycle and replaces the read data of
       that set in the next cycle, for fills and for write-back merges.
   * - Back-to-back write-backs to one set
     - The second merges into the word of the first through the same path.
   * - Fill and write-back both need the read port
     - The fill reads, the write-back waits. A cancelled write-back at the
       head is discarded without a read.
   * - Write-back queue full
     - A victim that needs a write-back is not eligible (the queue count of
       the previous cycle and the pushes of the current one are counted, and
       for lane 1 one more when lane 0 misses).
   * - Candidate of a slot reallocated meanwhile
     - The line state is checked against the hash carried with the candidate.

Throughput
----------

Hits are applied at two records per cycle without limit. A miss entry is
busy from the update cycle of its allocation to its install, four cycles for
a fill that does not wait, and it can be given to a record in the lookup
cycle of its install. The read port sustains one miss per cycle (50 % of the
records at two records per cycle). Above that rate the fills queue, and the
eight entries take two misses per cycle for four consecutive cycles from an
idle state. A miss that evicts a valid slot also needs a read of the table
for the write-back merge, and write-backs only read in cycles without a fill,
so misses that evict are sustained at one every two cycles (25 %). The
write-back queue takes the eight evictions of such a burst ahead of their
reads.

A record that needs an allocation is dropped and counted in its lookup cycle
exactly when one of these holds:

* No miss entry is free for it. An entry is free when it is idle or installs
  in the lookup cycle and is not being allocated in the update stage. Lane 1
  needs a second free entry when lane 0 allocates.
* No slot is eligible as its victim. A slot is not eligible while it is
  filling, named by a record in the lookup or update stage, or allocated in
  the update stage. An empty slot is not eligible when the record's set
  already has four slots, and then only the valid slots of that set are. A
  valid slot is not eligible when the write-back queue has no room.

For these checks lane 1 counts lane 0's miss in a shared set and lane 0's
possible write-back whenever lane 0 needs an allocation, even in a cycle
where lane 0 is dropped.

From an idle state (no miss entry busy and no fill waiting), the first
condition is first met by lane 1 in the fifth consecutive cycle in which both
lanes miss on new PCs. With eight entries, the fills of the first four cycles
read in cycles 1 to 8 of the burst (cycle 0 is its first lookup cycle) and
install in cycles 4 to 11, so in cycle 4 exactly one entry is free. Six entries
take three such cycles, and the fourth drops both records. Traffic that
mixes such cycles with cycles of one miss or none drops a record only when
the number of busy entries, counted as above, reaches ``MSHRS``.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Increment
   * - ``DROP_STRIDE_QUEUE``
     - Records dropped at lookup (0 to 2 per cycle), counted two cycles after
       the record.
   * - ``DROP_QUEUE_STRIDE``
     - Candidates dropped at the output queue (0 to 2 per cycle).

A dropped record gets a not-confident verdict and leaves the table unchanged.

Context switch and reset
------------------------

The table, the cache and the line state are kept across a context switch.
Candidates carry the generation of their record, and ``mpf_xlat`` drops the
stale ones. ``ctrl_stride_en`` is not applied here, because ``mpf_xlat``
drops and counts candidates of a disabled source, and verdicts are needed by
the link table whether stride prefetching is enabled or not.

Reset empties the cache, frees the miss entries, the write-back queue and the
output queue, and clears the valid bits, so the table starts empty. Verdict
and candidate outputs are low from the first cycle after ``rst_n`` is sampled
low.

Timing
------

The longest paths expected are the lookup cycle (16-way compare, 16:1 pick
of the last VA and a 48-bit subtraction, beside the two victim searches,
which rank the slots in parallel) and the install. The install is an 8:1
pick of the miss entry's list, parallel 25-bit compares, and a chain of
sixteen small steps (eleven with four miss entries).

Verification
------------

The unit test is in ``dv/unit/stride`` and runs with
``make -C dv/unit/stride`` (Verilator, assertions on, random initial state,
fixed seed). ``MSHRS=6`` on the command line builds the six-entry variant. The reference is an unlimited table written from the update
rule. Records are judged in one of three ways: exact (verdict and stride equal
the reference), implied (a confident verdict must agree with the reference,
used while entries warm up) or never confident. Candidates are checked as an
ordered subsequence of the expected list, and in the exact tests the number
expected must equal the number issued plus ``DROP_QUEUE_STRIDE``. The
testbench also compares the stride, ``Q`` and last VA of a slot with the
reference whenever an entry is installed or evicted, for entries whose set has
had at most four PCs.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Checks
   * - One PC loop, two records per cycle
     - Exact verdicts, no drops, one candidate per new line (stride 8) and a
       full output queue (stride 200, ``D = 16``).
   * - Twelve PCs in rotation
     - Exact verdicts at two records per cycle after a paced warm-up.
   * - Twenty PCs in rotation
     - Paced at one record per two cycles, every record misses, no drops. The
       first twelve then run exact, so their state has gone through
       write-back and refill. At two records per cycle, drops are counted and
       a confident stride must be the pattern's.
   * - Same set
     - Four PCs of one set refilled through write-backs, then exact. Six PCs
       of one set over four ways, never confident when paced.
   * - Two misses per cycle
     - Pairs of new PCs in one cycle, in different sets and in one set, then
       the same-set pairs refilled from the table. Exact verdicts for new
       PCs, no drops and the install state against the reference.
   * - Bursts of two misses
     - Three, four and five consecutive cycles of two new PCs from idle,
       then exact. The expected drops come from the rule above, computed in
       the testbench (none for three and four cycles, one for five, with
       eight entries). In the four-cycle case both lanes then carry the last
       PC of the burst until its install, so its miss entry holds more than
       nine records. A four-cycle burst that evicts sixteen valid slots has no
       drops.
   * - Full set beside a free set
     - A fifth PC of a set whose four slots are still filling on lane 0,
       with a new PC of another set on lane 1, and a set full for lane 1
       only. Exactly one record is dropped in each, and 400 later records are
       judged exactly.
   * - Write-back burst
     - Four entries of one set evicted in consecutive cycles, so that the
       write-back merges meet the previous write, then refilled and judged
       exactly.
   * - Hysteresis
     - Directed and random differences, one and two records per cycle, exact.
   * - Differences outside 24 bits
     - Saturation, 48-bit wrap, both signs, exact.
   * - Run-ahead notices
     - No candidates while the flag is set, other hashes unaffected.
   * - Generation
     - Candidates carry the record's generation.
   * - Reset in mid-traffic
     - Outputs low, table empty, a record in the first cycle after reset.
   * - Random traffic
     - 24 PCs with fixed, zero and random strides and a shared set, rates
       from 25 % to 100 %, ``D`` changed per phase.
   * - Hazard paths
     - Each hazard path of the table above was taken at least once.

The bound checker ``rtl/sva/mpf_stride_checker.sv`` checks the verdict timing,
miss entry and write-back queue overflow and underflow, unique tags and ways
among the slots, at most four slots per set, distinct slots and miss entries
for two allocations of one cycle, a drop only with no free miss entry or no
victim, a fill read in every cycle with a fill waiting and at most ``MSHRS / 2``
waiting, a fill way no slot holds, and the one-step movement of ``Q``.
