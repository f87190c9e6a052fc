Known issues
============

Each entry is a failing test, a missed or unmeasured target, a feature not
yet built or a weakness found by a probe, a review or by reasoning, with its
reason. Failing tests listed here stay in the suite and are kept out of the
CI verdict by name (``TOP_KNOWN_FAIL`` and ``TIMING_KNOWN_FAIL`` in
``dv/tb.mk``, ``known`` rows in ``dv/mutants/mutants.tsv``).

Sign-off
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Flattened synthesis does not finish
     - ``mpf_dep``, ``mpf_link``, ``mpf_req`` and ``mpf_top`` finish
       technology mapping only with the module hierarchy kept
       (``SYNTH_HIERARCHICAL`` in ``syn/config.mk``).
   * - Block laid out in runs
     - ``make pnr`` lays out the block in runs of at most about 50,000
       cells, six units whole and ``mpf_link`` and ``mpf_chase`` as their
       submodules, because the whole block is far above what a layout run
       can take here. The ports of a run are timed with the port delays of
       the block moved by the clock latency of ``PNR_IO_LATENCY``, so no run
       times the interfaces between units as they are integrated, and no
       layout of ``mpf_top`` exists.
   * - Modules in no layout run
     - ``mpf_link``, ``mpf_chase`` and ``mpf_top`` are in no layout run.
       The two units are above the limit even at the ``MPF_LAYOUT`` sizes
       (139,362 and 108,632 cells), so ``make pnr`` lays out their
       submodules, and ``mpf_chase`` keeps its entry state and its payload
       arrays (35,972 cells in flops at 16 entries) in the unit itself. It
       needs a layout size of its own or the flow's hierarchical build
       (``BLOCKS``), and neither is set up.
   * - Layout runs not made
     - ``mpf_regs``, ``mpf_acc``, ``mpf_stride`` and ``mpf_xlat`` have
       finished layouts that pass ``make pnr-check`` (``synthesis.rst``,
       Layout results), and so do the submodule runs ``mpf_chase_alloc``,
       ``mpf_chase_engine``, ``mpf_chase_pick``, ``mpf_chase_report``,
       ``mpf_link_count`` and ``mpf_link_queue``. ``mpf_req`` and ``mpf_dep`` (both near
       47,000 cells at the ``MPF_LAYOUT`` sizes), ``mpf_link_bank``,
       ``mpf_link_ob`` and ``mpf_chase_walk`` have not been laid out, for
       want of time. The last ``mpf_req`` run,
       of an earlier RTL, passed clock tree synthesis with the port latency
       and was stopped in global route.
   * - Mutant equivalence proofs
     - Only ``m14`` is proved equivalent (eqy on ``mpf_link_update``). The
       waived rows ``m24`` and ``m46`` rest on the written argument in the
       table. For ``m46`` an eqy run on ``mpf_chase``
       (``dv/mutants/eqy/m46.eqy``, 43,592 partitions, strategy ``sat``)
       had proved about a quarter of its partitions when the session ended,
       none failed. The rows drawn before the RTL splits were moved to the
       new files and have not been rerun since.
   * - Formal depth
     - The recent-line filter proofs are bounded (140 cycles with 2-bit
       lines, 6 cycles at full width). The read-table progress proof and the
       chase entry proof are bounded at 8 cycles, because ``abc pdr`` did not
       close them in 15 minutes, so no timeout, drain, park or full value
       buffer is reached in them. The chase lifetime bound is proved as
       steps (ticks, end at the 64th tick, engine time), and the 4,112-cycle
       figure is derived from them. All proofs run at the ``MPF_SMALL``
       sizes (16 chase entries).

Design
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Tree walks are barely covered
     - In the memory-timing replay 7.2% of the tree kernel's demand L1
       misses are covered (``make test-timing-tree``). A hop chase follows
       the lowest self-link slot only, and a search descends left or right
       by a data-dependent compare, so the chase is ended off its walk at
       about every second level. This cause was found by reading the rules,
       not by a probe.
   * - ``timing_spmv8`` below its floor
     - In the memory-timing replay of ``spmv8`` the covered share of demand
       L1 misses fell from 90.8% to 86.1% (floor 86.6%) and the replay from
       126,066 to 161,035 cycles, while the value reads stayed at 1,037
       and the misses they cover fell from 1,026 to 521
       (``make test-timing-spmv8``). ``spmv8_rows`` fell from 91.9% to
       85.8% and stays above its floor. Builds of the commits between the
       two releases place the change at the request unit's changes (the
       switch cycle, the filter kinds and the read reservations): the
       merge before them gives 90.8%, the merge of them 86.1%. A build of
       this release with the earlier rule for value reads (a value read
       dropped by a prefetch of its line in the filter; scratch copy, not
       kept) gives 90.8% and 126,066 cycles again, so the filter rule
       causes the fall. The likely mechanism, not traced, is K: a run-ahead
       read dropped as a duplicate raised K, which moved a run-ahead that
       trails the producer's own stride stream further ahead. Such a read
       now issues and raises nothing, so K stays lower and the value reads
       come later. A rise of K on a read that meets a prefetch of its line
       would need the word's notice to carry that fact to the chain
       tracker, which was not built. The test
       stays in the suite and is kept out of the verdict
       (``TIMING_KNOWN_FAIL``).
   * - ``colscan`` replay fell with the chase follower fix
     - In the memory-timing replay ``colscan`` covers 81.0% of demand L1
       misses (floor 80.1%) against 85.1% at the previous release, with
       80.9% useful against 82.7% (``make test-timing-colscan``). The
       misses covered by stride prefetches fell from 2,454 to 1,883 and
       those covered by run-ahead consumer prefetches rose from 2,414 to
       2,801. A build of ``1487fc7`` with the follower change reverted
       (scratch copy, not kept) gives 85.1% and 82.7% again, so the
       followers that resend their reads instead of ending uncounted cause
       it. How the resent reads take stride coverage away (value reads go
       first through ``mpf_xlat``) has not been traced.
   * - Dense stride kernel in the memory-timing replay
     - ``make test-timing-stride`` covers 36.6% of demand L1 misses before
       and after the short-stride rule. A probe run (scratch copy, not
       kept) found every uncovered miss of the row-order loop (1,533 of
       1,537) and of the 40-byte record loop (2,555 of 2,560) late: the
       replay's 192-entry window issues their loads about 4 and 31 lines
       ahead of the record that reaches the stride table, while the test
       runs at the reset ``LIMITS.D`` of 4, which the accuracy monitor
       lowers to 1 during the record loop. The largest ``D`` (16) cannot
       reach 31 lines. Nearly all covered misses are in the column loop
       (stride 1,024 bytes), and 4,076 of them were requested while the
       previous column retired, so the share overstates timely coverage.
       With ``LIMITS.D`` set to 8 the row loop is covered (1,138 of 1,537)
       and useful prefetches rise from 67.2% to 87.3%.
       A second probe split the misses by loop. The row loop's 1,537
       misses are all late by about 6 cycles, the column loop covers 6,010
       of 12,288, and the record loop's 2,560 are late by about 200 cycles.
       The accuracy monitor counts a prefetch as useful only when a demand
       hit on its line is fed back, and a record-loop prefetch at ``D`` of
       4 lines is issued about when its own loads retire, so it is seen as
       useless: the record loop's epochs fall from 159 to 17 useful of
       512, and the monitor halves ``D`` to 1 and K to 2, as ``acc.rst``
       specifies. Lateness is read as inaccuracy because no port reports a
       late prefetch. Scratch builds with a larger ``D`` all covered less:
       ``LIMITS.D`` of 16, 32.3% (87.0% useful), ``D`` doubled up to 32,
       22.2%, and ``D`` four times up to 64, 26.9%, because the column
       loop's 1 KiB stride then runs past its rows. A distance that
       adapts to lateness needs a late-prefetch feedback input, which the
       ports do not have. Not changed.
   * - Stride table area
     - The table is held in flops with two read and two write ports, so that
       every record trains without a drop. ``mpf_stride`` has 261,142 cells
       and 30,217.8 um2 (``make synth-unit UNIT=stride``), about 3.3 times
       the area of the earlier version with a training cache and RAM macros.
   * - Micro-TLB not tagged with the ASID
     - The micro-TLB assumes the ASID changes only with a context switch
       event, as ``interface.rst`` requires of the core.
   * - Held chase entry
     - A chase entry that times out with its read still outstanding is not
       reused until that read is answered. If another unit broke the
       one-answer-per-read rule, the entry would stay out of use until the
       next context switch or reset.
   * - Short cyclic lists
     - A chase on a cycle of up to eight nodes ends after one pass, and the
       next op of a producer still walking the cycle starts a new chase. Such
       a producer costs about one read per op, mostly value-buffer hits.
   * - Walk hash aliasing
     - The walk and cycle checks compare 16-bit hashes. Two node VAs that
       differ above bit 15 can share a hash, which ends a chase early as a
       cycle or lets an off-walk op pass. The next op is checked again.
       Because a probe is compared with two reads to follow a dropped op,
       an off-walk op passes when its hash equals either. Lists laid out at
       regular strides alias often: in ``test-unit-chase`` (case
       ``random_walks``) node 207 of the second list and node 203 of the
       third, 16 MiB apart, share a hash.
   * - Filter kept across a context switch
     - The first value read of a new context to a line the old context
       value-read within the filter window is dropped as a duplicate and
       ends its chain, and a prefetch of a line the old context requested
       in the window is dropped.
   * - Hop chase behind a fast producer
     - A producer whose ops come faster than its value reads return passes
       its chase, which is then ended with ``CHASE_OFFWALK`` and restarted
       from the producer's node by the grant of the ending op. Under the
       back-to-back replay this happens every few ops of a list walk, and
       each restarted chase sends about one read
       (``test-top-kernel_list`` reports ``CHASE_OFFWALK``).
   * - Short list value reads fell with the new walk check
     - In the back-to-back replay of ``test-top-trace_cyclic_lists`` the
       node lines of the 64-node list value-read while walked fell from 60
       of 63 to 18 of 63 with the walk check that holds up to two ops behind
       a new chase, while the 1,500-node list rose from 92 to 338 of 866 and
       the memory-timing replay reads 62 of 63. The producer retires four
       ops in five cycles there. A restarted chase sends its first read two
       cycles after its allocation, when two later ops are already held, and
       the op after them ends it with ``CHASE_OFFWALK``. So a chase restarts
       every five cycles, four ops apart, and reads one node. Because 64 is
       a multiple of four, the restarts fall on the same 16 nodes in every
       pass (626 restarts on 18 distinct nodes), and after the first pass
       their lines stay in the recent-line filter, because no other line is
       requested, so every later read of them gets ``DUP``. The 1,500-node
       list locks the same way (625 restarts on 375 nodes in 1.7 passes).
       The period
       comes from the walk rules of ``interface.rst`` and the two-cycle
       issue latency, so no change local to ``mpf_chase`` removes the lock.
       A shorter issue path only changes the period, and lists of another
       length would lock instead. The cause was traced with a monitor bound
       to ``mpf_chase`` in a build outside the repository.
   * - Dropped producer ops
     - The walk check follows one dropped producer op while the chase is at
       least two hops ahead. Two dropped ops in a row, or one dropped op with
       the chase a single hop ahead, end an on-walk chase with
       ``CHASE_OFFWALK``, and the next op restarts it.
   * - Followers served from the value buffer not tested under overflow
     - A follower whose leader took its word reads the line from the value
       buffer (4 lines). If more than four lines are answered while a queue
       of such followers drains one per cycle, the line could be replaced
       first and the follower would get an uncounted ``OTHER`` notice. No
       test reaches that case, and ``test-top-chase_timeout`` shows no such
       notice. Found by reading the RTL.
   * - Walk check rewrite not proved equivalent
     - ``mpf_chase_walk`` now compares the probe with every history slot and
       picks one match bit, in place of selecting two hashes first (25,070 to
       21,118 generic cells). An equivalence run with Yosys did not finish
       in 20 minutes, so the change rests on the unit and top-level chase
       tests, whose figures are unchanged.
   * - Delivery bound of joined value reads not proved
     - Words and notices of the read table are picked round robin, so every
       waiter, owner or joined, gets its word or notice within 34 cycles of
       the answer (``req.rst``, Delivery). The bound is checked by the
       assertions ``a_word_within_entries`` and ``a_note_within_entries`` in
       the unit and top-level simulations and by the ``join_starve`` case
       of ``test-unit-req``, where the earlier owners-first pick held the
       joined word for 103 cycles. No formal proof covers it, because the
       read-table progress proof is bounded at 8 cycles.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Unit references written beside the RTL
     - The unit references of ``mpf_acc``, ``mpf_regs``, ``mpf_dep``,
       ``mpf_link``, ``mpf_stride``, ``mpf_xlat``, ``mpf_chase`` and
       ``mpf_req`` were written with each unit's RTL from the
       specification. The top-level model is independent of the RTL.
   * - Accuracy on the ``rand_values`` trace
     - The trace's consumers load from ``a1 + 16``, ``8 * a2 + base`` and
       ``a5 + 4``, so its links are real and it is not random-value traffic
       in the sense of the noise target (met by ``test-top-noise``). The
       block sends 99.2 requests per 1,000 loads (10.8 prefetches and 88.4
       value reads), and 54 of its 243 prefetches (22.2%) are hit by a later
       demand load (``test-top-trace_rand_values``).
   * - Counters without an exact check
     - No port-visible quantity fixes ``DROP_CHASE_EVT`` or ``DROP_FLIP``.
       ``drop_chase_evt`` checks that the first is reached, and
       ``drop_flip`` that the second lies between 1 and the model's flips.
       ``DROP_QUEUE_STRIDE`` is checked within the eight stride candidates
       that the model allows in ``drop_queue_stride``, and
       ``CHASE_LIFETIME`` against a hand count of 1.
   * - Purges not compared in the kernel tests
     - The kernel tests print the RTL's ``DROP_OB_PURGE`` but do not compare
       it with the model. Only ``ob_supersede`` and ``self_obs_tag_miss``
       compare it, so a purge count that drifts on a kernel would pass.
   * - Per-PC stride check of the kernels
     - Each strided PC's expected stride candidates are matched to requests
       with its own ``pf_id``. One that did not issue counts as a duplicate
       when another request of its line was among the last 64 requests as it
       was formed, or was accepted within 64 cycles after it. A candidate
       that waits longer in the stride queue while a request of higher
       priority takes its line is left unexplained, and the PC then fails
       when such candidates outnumber the drops of reasons other than the
       filter. A run-ahead producer passes on link prefetches with its own
       link index. Value reads carry no ``pf_id``, so they are not tied to a
       PC. The exact count is checked only in ``stride_table``.
   * - Accuracy monitor in the model
     - The model follows the accuracy monitor from the transfers, feedback
       and register writes at the ports, with the cycles of
       ``interface.rst``. The specification does not say in which cycle a
       stride record samples the D limit or a candidate meets the link
       check, so the model takes 16 cycles after the record and 64 cycles
       after the op. Candidates whose limit or link state changes within
       that time are allowed only, and their loss is not checked.
   * - Gate-level runs at the reduced sizes only
     - The netlist checks use the ``MPF_SMALL`` netlist (``verification.rst``,
       Gate-level checks). No full-size netlist and no routed netlist has been
       simulated, and no run is timed with annotated delays.
   * - Part of the top-level tests on the netlist
     - The reference model keeps the full table sizes, so only tests whose
       working set fits the reduced tables can run on the netlist. Of 30
       directed and chase tests run on the ``MPF_SMALL`` RTL, 13 pass and run
       in ``make gls-test``, and 17 fail against full-size expectations
       (``verification.rst``, Gate-level checks). No kernel, trace or drop
       test has been run at the reduced sizes.
   * - Gate-level X checks at reset only
     - ``make gls-test`` is two-state, so X propagation in the netlist is
       checked only by ``make gls-reset``, with idle inputs. Reset in
       mid-traffic runs on the netlist in two-state form only
       (``reset_traffic`` and ``reset_request``).
   * - Walk reference of ``withdraw`` at a chase's first read
     - The reference walk check counts a chase's first read before a probe
       that may share its cycle, so an op at ``hops`` 0 in that cycle ends
       the chase even while an earlier op is held. ``chase.rst`` holds such
       an op instead, and a segment that only that order explains would fail
       ``test-top-withdraw``. ``interface.rst`` states the rule of
       ``chase.rst``. This was found by reading the documents, and no run has
       shown it.
   * - Completeness with chasing on
     - Hop reads and hop consumer prefetches, and run-ahead reads and their
       consumer prefetches at any K, are checked as needs
       (``verification.rst``, Chase needs), and K must step up after a late
       read. Direct candidates of run-ahead ops are still only allowed,
       because whether a run-ahead word has returned before the op depends
       on timing. An unmet need is first tested against the endings of its
       own chase that the ports show (filter, error answer, disabled link,
       a chase behind its producer, instances a run skips when K steps up).
       The rest is an aggregate over the test against the counters that no
       port ties to a chase, so one of those endings can still excuse a need
       of another chase. ``DROP_FILTER`` is not in the aggregate, because
       every filter drop that ends a chase is tied to its need. A
       run may leave as many ops unmet as its K limit less one plus every
       rise of the limit, whether or not K stepped. Consumer needs are made
       only for slots that predicted the same way for the last 16 ops,
       because a chase entry may keep the slots of its allocation. A hop
       chase older than that whose slots differ would leave needs unmet, and
       slots that retrain often make few needs (9 in ``list_payload``). The K step check is made only on runs at a K limit of
       8 or more with at least 8 line-crossing ops after a late one.
   * - Payload writes of ``list_payload`` overlap next pointers
     - The test writes payload words at ``+64`` of each node, which
       overwrites the next pointer of some nodes, so the producer loads
       out-of-range values and the links see mismatches the test did not
       plan. The RTL and the model agree on them, and the test passes, but
       it exercises fewer hop chases than its design intends. Not changed.
   * - Observation buffer timing in the model
     - The model runs every link op in its own retire group, before the
       group's observations are written. An op that waits in a bank queue
       frees its observations later in the RTL, so with a queue backlog the
       two can count different expiries and supersessions, and an op can
       lose to a supersession an observation that it would have applied
       (review case R5-7). For the stale observations lost at a switch
       (R4-2) the model estimates when each bank's ops run, one per bank and
       cycle with no queue overflow, so a test that fills a bank queue
       across a switch can count differently in the two
       (``verification.rst``). ``ob_switch_loss`` keeps about 20 cycles of
       margin from that estimate. Found by reading the rules, and no test
       has probed a queue backlog.
