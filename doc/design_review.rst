Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the plan added the cases
marked R2, a review of the rewritten chain tracker and stride table the
cases marked R3, and a review of the link ops that drain across a context
switch the cases marked R4. A review of the limit of four observations per
producer instance added the cases marked R5, and a review of the
observation purge at a tag miss, the chain tracker's followers and the
producer's stride stream under run-ahead the cases marked R6. A review of
the context switch at the ports in its own cycle, the filter kinds, the
reservations across a reset of the block alone, the accuracy monitor's entry
choice and the stamp selection of observations added the cases marked R7. Each row gives the failing case,
its severity, the fix now in the specification, and the test or run that
covers it. Tests are named by make
target and test name (``make test-top-<name>`` runs one top-level test).

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A hop chase over 16-byte list nodes prefetches the next node's line
       and then value-reads the same line, which hits the filter and ends
       the chain after one hop. A parked chain's first grant hit the filter
       too.
     - high
     - The next-hop read is sent first and no consumer candidate goes to
       its line. A parked entry holds an unrequested address. No direct
       candidate goes to the self-link line while a hop chase is active.
     - ``test-top-list_walk``, ``test-top-list_cyclic``, unit test
       ``test-unit-chase``
   * - 2
     - A one-PC loop at 1.33 loads per cycle, or four hot PCs in one bank,
       overflow a bank lane of one op per cycle. A plain XOR fold made
       ``hash[0]`` constant for 4-byte-aligned code.
     - high
     - Stride training runs in a two-port flop cache in front of the RAM.
       Link ops are made only for producers. Every hash bit follows
       ``pc[2]`` and above. Op queues of 32 per bank (see R2-4).
     - ``test-top-one_pc_loop``, ``test-top-one_bank_loop``, every
       ``test-top-kernel_*`` (training drops reported)
   * - 3
     - SpMV needs 1.4 candidates per cycle against one, and fixed priority
       drops every chase candidate.
     - high
     - Value reads coalesce by line in the chain tracker. No direct
       candidate for a producer whose run-ahead is proven. Arbitration
       order reads, chase, direct, stride.
     - ``test-top-kernel_spmv``
   * - 4
     - A confident record queued at a context switch predicts from the old
       value and issues with the new ASID. Switch-cycle lanes were
       ambiguous.
     - high
     - A context generation on every item, checked at chase allocation, at
       translation and at the output queue. Lanes in the switch cycle belong
       to the new context.
     - ``test-top-switch_traffic``, ``test-top-switch_inflight``
   * - 5
     - The block is reset alone while the core runs a process. Walks carry
       ASID 0 until the next switch.
     - high
     - ASID and translation enable are levels sampled from the first cycle
       after reset.
     - ``test-top-reset_traffic``, ``test-top-first_cycle``
   * - 6
     - Kernel pages are cached as permitted and a user value selects which
       kernel line is prefetched.
     - high
     - Privilege per retire lane. Only user loads train and issue. The
       micro-TLB keeps R, X and U, and a candidate needs R, U and cacheable.
       Nothing issues with translation disabled.
     - ``test-top-priv_perm``, ``test-top-trace_supervisor``
   * - 7
     - A chase entry's read outlives the timeout, the entry is reused, and
       the old word is applied to the new payload.
     - high
     - Exactly one word or notice per value read and a generation per
       entry, advanced on timeout, so stale words are discarded.
     - ``test-top-chase_timeout``, ``mpf_chase_checker``
   * - 8
     - A dropped producer record, or a consumer retiring after the next
       producer instance, pairs a consumer address with the wrong value and
       replaces a confident beta with garbage.
     - medium
     - The entry stores its last value's stamp and applies only
       observations of that stamp. Older ones are purged and counted.
     - ``test-top-dropped_producer``, ``test-unit-link``
   * - 9
     - Forwarding, a 64-bit subtraction, compare, update and slot choice in
       one cycle come to about 2.8 ns.
     - high
     - The subtraction runs in the stage after the RAM read. Predictions use
       the old beta.
     - ``make synth-unit UNIT=link_update`` (``synthesis.rst``). The
       whole link unit is not yet timed (``known_issues.rst``).
   * - 10
     - Serial merging of four dependent lanes takes about 4.4 ns.
     - medium
     - The group is registered and each lane's two youngest chains come
       from a pairwise stamp order computed in parallel.
     - ``make synth-unit UNIT=dep_select`` (``synthesis.rst``),
       ``test-top-four_lane_chain``, ``test-unit-dep``
   * - R2-1
     - A value read withdrawn at a context switch keeps its read-table
       entry, which no answer will free. Sixteen such switches stop all
       value reads.
     - high
     - A withdrawn read frees its entry at once. Only reads the L2 accepted
       are marked stale and are freed by their answer. A TLB flush that
       drops a queued read also ends its chain.
     - ``test-top-withdraw`` (18 switches and 18 flushes with a stalled
       value read), ``test-top-switch_inflight``
   * - R2-2
     - A consumer's chain-select bit flips to an empty chain, no observation
       is made from then on, and the bit never flips back.
     - medium
     - When the selected chain is empty, the other chain is used.
     - ``test-unit-dep`` (random chain-select flips against its reference)
   * - R2-3
     - A stride prefetch of a line ahead of a run-ahead read makes every
       read a duplicate. K never grows, and direct prefetches stay
       suppressed, so the consumer gets nothing.
     - medium
     - A duplicate notice on a run-ahead read raises the producer's K.
       Direct candidates are suppressed only after a run-ahead read has
       returned a word.
     - ``test-unit-link`` (case ``runahead``), ``test-unit-chase`` (case
       "Run-ahead duplicate"). No top-level graph kernel exists yet.
   * - R2-4
     - Dependent loads retire back to back behind an older miss. A one-PC
       list loop then feeds one bank at 1.33 ops per cycle and overflows a
       four-entry queue. The replay spaced dependent loads 4 cycles apart
       and hid it.
     - high
     - The replay has no hold. Op queues hold 32 entries per bank, enough
       for the burst a 256-entry reorder buffer can release.
     - ``test-top-one_pc_loop``, ``test-top-kernel_list``
   * - R2-5
     - SpMV unrolled by four has twelve load PCs that thrash an 8-entry
       training cache, so every record misses and no stride verdict or
       run-ahead starts.
     - medium
     - The training cache and the miss file are gone. The 256-entry table
       is held in flops with two read and two write ports, and every record
       gets its verdict from, and trains, its own entry (see R3-9).
     - ``test-unit-stride``, ``test-top-kernel_spmv8``,
       ``test-top-kernel_colscan``, ``test-top-stride_table``
   * - R2-6
     - A pointer loaded once stays in a register while 512 more loads
       retire, and its 10-bit stamp then looks younger than every new
       index load.
     - medium
     - Chains are marked old before their age reaches half the stamp range
       and rank below every young chain.
     - ``test-unit-dep``
   * - R3-1
     - A hop entry is ended by a probe or its age while in SENDING, so its
       read still leaves. If the entry were freed without drain, the 3-bit
       entry generation could wrap while that read is held behind a slow
       walk, and its word would be taken by a later chase in the entry.
     - high
     - The entry still sends its read, moves to WAIT and is freed from there
       with drain set (``chase.rst``, Ending an entry).
     - ``test-unit-chase`` (cases ``end_in_sending``, ``timeout_reuse``);
       ``a_sending_completes``,
       ``a_unanswered_wait_drains`` and the owner and generation assertions
       of ``mpf_chase_checker``
   * - R3-2
     - A probe ends a WAIT entry in the cycle its word arrives. Taking the
       word and also draining the entry would hold it until the next
       context switch.
     - high
     - An answer taken in the freeing cycle cancels the drain
       (``chase.rst``, Ending an entry).
     - ``test-unit-chase`` (case ``end_at_answer``); ``a_answer_no_drain``
   * - R3-3
     - Ops of a self-link producer one cycle apart reach the tracker before
       the chase has read ahead, so their probes are lost at hops 0 and a
       later op ends the chase off its walk, every few ops.
     - medium
     - Until a new chase has sent its first read, a probe at hop count 0
       enters a behind queue of up to two producer ops, and each read the
       chase sends is compared with the oldest of them. A probe in the cycle
       of the allocation enters the new entry's queue. A later probe at hop
       count 0 ends the chase, and the op's grant restarts it from the
       producer (``chase.rst``, Walk check).
     - ``test-unit-chase`` (cases ``producer_burst``, ``second_hop``,
       ``overtaken``), ``test-top-kernel_list`` (``CHASE_OFFWALK``
       reported), ``make test-timing-list`` (``chase.rst``, Walk check
       results)
   * - R3-4
     - A producer op dropped before the link table sends no probe, so the
       next op is compared with the wrong history slot and an on-walk chase
       is ended.
     - medium
     - A probe that matches the read after the one made for its instance
       releases two hops, so one dropped op is followed. Two dropped ops in
       a row, or one with the chase a single hop ahead, still end the chase
       (``known_issues.rst``).
     - ``test-unit-chase`` (case ``dropped_op``)
   * - R3-5
     - One entry is free and both allocation lanes pick it in one cycle.
     - medium
     - Lane 0 takes the entry, and lane 1's allocation is dropped with
       ``DROP_CHASE_FULL`` (``chase.rst``, Allocation).
     - ``test-unit-chase`` (case ``last_entry``); ``a_alloc_distinct``,
       ``a_last_entry_to_lane0``
   * - R3-6
     - A probe in the SENDING cycle at hops 0 was not ordered against the
       increment, so two readings gave different walk checks.
     - low
     - The read sent in the probe's cycle is counted first, and the probe is
       compared with it.
     - ``test-unit-chase`` (case ``probe_sending``)
   * - R3-7
     - An entry ended by a probe while in the engine could also count a
       cycle or lifetime end.
     - low
     - Ends that meet are taken in a fixed order and only the first is
       counted, and an ending entry's stage-3 result counts nothing. Its
       candidates are still sent (``chase.rst``, Ending an entry).
     - ``test-unit-chase`` (case ``lifetime``); ``a_one_end_reason``
   * - R3-8
     - The register map listed ``CNT[0..39]``, so counters 40 to 44 read as
       unmapped under one reading.
     - low
     - The map covers ``CNT[0..44]`` at ``0x100`` to ``0x1b0``.
     - ``test-unit-regs``
   * - R3-9
     - The stride rows of ``interface.rst`` and ``registers.rst`` still
       described the training cache and its drop counter.
     - low
     - Both describe the flop table. Counter 4, which stayed at zero, is now
       ``OB_SUPERSEDED``.
     - ``test-top-drop_stride_train``
   * - R4-1
     - Link ops wait up to about 37 cycles after a context switch. Sixteen
       switches in consecutive cycles wrapped the 4-bit context generation,
       and a queued op of the first context then issued its candidates with
       the new ASID.
     - medium
     - The context generation is 6 bits wide (``MPF_GEN_W``), so it cannot
       wrap while an op drains.
     - ``test-top-switch_burst``, which fails with a 4-bit generation (an
       old op's candidate issues in a context where its page is unmapped)
   * - R4-2
     - A stale observation gives way to new ones while its producer op is
       still queued, and no counter records the loss.
     - low
     - Each OB entry is marked awaited while an op that will see it is
       queued. A stale entry that gives way, or that the next switch frees,
       while awaited counts as ``DROP_OB_EXPIRE`` (``link.rst``, Observation
       buffer). The model counts it the same way.
     - ``test-unit-ob`` (cases ``switch_give_way``, ``switch_free``,
       ``switch_op_frees``), ``test-top-ob_switch_loss``;
       ``a_ob_awaited_flagged``, ``a_ob_awaited_freed`` of
       ``mpf_link_ob_checker``
   * - R4-3
     - A self-observation of an op that misses its tag is neither applied
       nor counted.
     - low
     - Fixed. An op whose tag misses, whether it allocates the entry or only
       clears its hysteresis bit, counts its self-observation as
       ``DROP_OB_PURGE`` in the second stage (``link.rst``, Op rules), and
       the model counts it the same way.
     - ``test-unit-link`` (``self_miss``), ``test-top-self_obs_tag_miss``
   * - R4-4
     - An op two switches old was said to apply nothing, but it still
       applies its own self-observation.
     - low
     - ``link.rst`` states that such an op applies only its own
       self-observation.
     - document only
   * - R4-5
     - A switch arrives with old ops queued in both banks and direct
       candidates in the buffers.
     - high
     - None needed. The ops drain in order, each of their candidates is
       counted once as ``DROP_STALE``, and no observation reaches a new op.
     - ``test-unit-link``, ``test-top-drop_stale``
   * - R4-6
     - For up to 32 cycles after a switch, new ops are dropped at a bank
       queue held by old ops whose output is all dropped.
     - low
     - None needed. The drops are counted as ``DROP_LINK_QUEUE``, which is
       the cost of training from the drain.
     - none yet
   * - R4-7
     - An old allocation and a live allocation arrive for the last free
       chase entry in the same cycle.
     - medium
     - None needed. The stale allocation is dropped before the pick, so the
       live one takes the entry.
     - none yet
   * - R5-1
     - An instance holds three entries and both lanes of a group observe it.
       Tested against the registered buffer, each lane finds three and takes
       a free entry, so the instance holds five and the extra entry can push
       out an observation of another producer.
     - medium
     - Lane 1 sees the buffer as lane 0 left it, so lane 0's new entry
       counts toward lane 1's instance and lane 1 supersedes.
     - ``test-unit-ob`` (case ``two_lanes``); ``a_ob_instance_limit``
   * - R5-2
     - A fifth observation of an instance arrives while the buffer is full.
       If the full test came first, it would expire the oldest entry, an
       observation of another producer, and leave five entries of the
       instance.
     - medium
     - The instance limit is tested before the free and full tests, so the
       fifth takes the place of its instance's oldest entry and nothing
       expires.
     - ``test-unit-ob`` (case ``fifth_full``)
   * - R5-3
     - A bypassed op of ``P`` frees ``P``'s four entries in the cycle that
       ``P``'s next observation is written. Counted on the registered
       entries, the instance would look full, and an entry that the op has
       just applied would be counted as superseded.
     - low
     - The instance is counted on the entries that remain after the
       removals of both banks, as for expiry.
     - ``test-unit-ob`` (case ``freed_same_cycle``)
   * - R5-4
     - The oldest entry has the instance and consumer of lane 1's
       observation while the buffer is full and lane 0 needs an entry. The
       earlier RTL kept lane 1's replacement out of lane 0's expiry and
       expired the next entry instead, one expiry where lane order and the
       model give two. The same holds when lane 0 supersedes that entry.
     - low
     - Lane 0 decides on the buffer alone. When it takes lane 1's
       replacement entry, lane 1 is written as a new observation.
     - ``test-unit-ob`` (cases ``replace_lost``, ``random``)
   * - R5-5
     - A switch comes in the cycle that an old observation of ``P`` is
       written, and later a new observation carries ``P``'s hash and a stamp
       equal to that of four stale entries. Counted with them, it would
       supersede an entry that an old op still drains against.
     - low
     - A stale entry belongs to no instance. It is never replaced or
       superseded and only gives way as the oldest entry.
     - ``test-unit-ob`` (case ``switch_give_way``)
   * - R5-6
     - Whether an op will apply or purge a stale entry is known only at its
       tag check, after the entry may have given way, so "the op that would
       apply or purge it" could not be built.
     - low
     - ``interface.rst`` counts the loss while an op of the producer, made
       after the observation and before the switch, is in its bank queue or
       table read, whether or not its tag will match.
     - ``test-unit-ob`` (case ``switch_free``)
   * - R5-7
     - An op of ``P`` waits in its bank queue when a fifth observation of the
       instance it will apply is written. The fifth is younger than the op,
       so the op would have applied the superseded entry, and the loss is
       counted as ``OB_SUPERSEDED`` rather than as a training drop. The
       model runs each op in its own group and sees no supersession here.
     - low
     - Open (``known_issues.rst``, Observation buffer timing in the model).
     - none yet
   * - R6-1
     - An op whose tag does not match, because it allocates the entry or
       the hysteresis bit protects another producer's entry, left its
       producer's observations in the OB, where no later op could apply
       them. On ``spmv8_rows`` they filled the OB at start-up and 8
       observations of other producers expired, which missed the zero
       training drop target.
     - medium
     - Every op frees the OB entries it sees, whether its tag matches or
       not, and counts those it does not apply as ``DROP_OB_PURGE``
       (``link.rst``, Op rules). The model follows the same rule.
     - ``test-unit-link`` (cases ``miss_purge``, ``self_miss``),
       ``test-unit-ob`` (cases ``freed_then_full``, ``switch_op_frees``),
       ``test-top-kernel_spmv8_rows`` (0 training drops),
       ``test-top-self_obs_tag_miss``; ``a_ob_free_0``, ``a_ob_free_1`` of
       ``mpf_link_checker``
   * - R6-2
     - Under a long L2 and TLB stall, run-ahead entries share an index line
       and wait on one leader's value read. The leader's read is dropped at
       a full queue or times out in ``mpf_xlat``, and each follower's local
       read finds neither the line nor a live read and gets an uncounted
       ``OTHER`` notice. ``chase_timeout`` lost 256 entries this way (902
       unmet needs called for 481 counted endings, 311 were counted).
     - medium
     - A follower goes to LOCAL only after its leader took its word.
       Otherwise it sends its own value read, which is not counted again as
       a hop or entered in the walk history (``chase.rst``, Read issue).
     - ``test-top-chase_timeout``, ``test-unit-chase`` (case
       ``follow_resend``)
   * - R6-3
     - A stride-confident producer under run-ahead, or another load on its
       lines, has its lines prefetched by the stride unit up to ``D`` lines
       ahead. The run-ahead value read of such a line K instances later
       hits the recent-line filter, is dropped with ``DUP`` and returns no
       value, so its consumer prefetch is never made. On ``rand_values``
       2,358 value reads were dropped on lines requested by a stride
       prefetch about 49 cycles earlier, and 5,503 of 9,330 run-ahead read
       needs are unmet in the memory-timing replay. A directed case
       (``runahead_stride_line``) loses the reads of the line that the
       stride stream reached before the link predicted.
     - high
     - The filter marks each entry as a prefetch or a value read, and a
       value read is dropped only by a value read of its line in the window,
       so it gets its value from the L2 after the prefetch, and no line is
       prefetched twice or value-read twice in the window
       (``interface.rst``, Filter and output queue).
     - ``test-top-runahead_stride_line``, ``test-top-runahead_shared_line``,
       ``test-top-trace_rand_values``, ``make test-timing-rand_values``,
       ``test-unit-req`` (case ``read_after_prefetch``), proof
       ``req_filter_narrow_line``
   * - R7-1
     - ``rst_por_n`` low with ``rst_n`` high in the cycle in which a value
       read transfers clears the read's issued flag, so its answer is
       counted unmatched, and after a switch its tag can be given to a new
       read while the L2 still holds the old one.
     - high
     - ``rst_por_n`` may be low only in cycles in which ``rst_n`` is low
       (``interface.rst``, Clock and reset), so no transfer can meet it.
     - Requirement on the environment, no test drives ``rst_por_n`` alone.
   * - R7-2
     - A value read withdrawn from the output queue by a flush or a switch
       keeps its filter entry as a value read, so the next read of its line
       within the window is dropped as a duplicate and raises K, although
       the line never reached the port.
     - medium
     - The specification counts withdrawn requests in the filter window and
       gives the K rule as a duplicate of a line already value-read in the
       window (``interface.rst``, Filter and output queue, Run-ahead and
       hop chases).
     - ``test-unit-req`` (case ``switch_cycle``)
   * - R7-3
     - An observation with ``beta_i`` of exactly ``-2^47`` lies inside the
       48-bit range but equals the unusable marker, and a slot whose best
       ``alpha`` holds the marker would predict ``V - 2^47``.
     - medium
     - A ``beta_i`` of ``-2^47`` is unusable, and an unusable beta never
       matches or predicts (``interface.rst``, Link table).
     - ``test-unit-link`` (case ``beta_range``) and
       ``test-top-beta_out_of_range`` for a ``beta_i`` out of range. No test
       drives a ``beta_i`` of exactly ``-2^47``.
   * - R7-4
     - The 512th issue of an epoch comes from a link with no entry while an
       entry has seen one epoch end since its link last issued. Whether the
       entry is idle for that issue was open.
     - medium
     - The epoch end an issue causes counts only after that issue's entry
       choice (``interface.rst``, Accuracy monitor).
     - Reasoning only, no test reaches the case.
   * - R7-5
     - A TLB flush in cycle F and a switch in cycle F + 1 with two requests
       queued: the rules gave both ``DROP_WITHDRAW`` and ``DROP_TLB_STALE``,
       and the head could transfer by the switch rule while the flush held
       it.
     - medium
     - The head does not transfer and the queued requests are counted once,
       as ``DROP_WITHDRAW`` (``interface.rst``, Filter and output queue).
     - Reasoning only, no test reaches the case.
   * - R7-6
     - A walk raised in the cycle before a switch would first be presented
       in the switch cycle with the old ASID, and an L2 answer in the cycle
       after a switch found its read not yet stale and was neither delivered
       nor counted.
     - high
     - The switch takes effect at the request and walk ports in its own
       cycle, a walk not transferred by its end is withdrawn, and every
       answer from the next cycle on to an older read or walk is counted
       (``interface.rst``, Context switch).
     - ``test-top-switch_head``, ``test-top-switch_walk``,
       ``test-top-switch_answers``, ``test-unit-xlat``, ``test-unit-req``
   * - R7-7
     - More links issue in turn than the accuracy monitor has entries, and
       every issue of an untracked link replaced an open or settling entry,
       so no window reached its verdict.
     - high
     - Only a free or an idle open entry is taken (``interface.rst``,
       Accuracy monitor).
     - ``test-top-acc_many_links``
   * - R7-8
     - A reset of the block alone while the L2 TLB holds a walk reused its
       id, and the pre-reset answer was taken for the new walk.
     - high
     - Walk slots and read tags outstanding at the reset stay reserved until
       their answers, which are discarded and counted, and a miss to a
       reserved walk's page waits for it (``interface.rst``, Clock and
       reset).
     - ``test-top-reset_walk_reserved``, ``test-top-reset_read_reserved``,
       ``test-unit-xlat``, ``test-unit-req``
