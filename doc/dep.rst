mpf_dep: retire tap and dependence table
=========================================

``mpf_dep`` registers the four-lane retire group, decodes it, and keeps the
dependence table (DT) that tags each integer register with the producer loads
its value came from. It sends at most two load records per cycle to the stride
and link tables, each with an observation that pairs the load with the
producer of its base register. It also owns the context generation.

The unit is split into four modules.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``mpf_dep``
     - Input register, stamps, record choice, DT storage and update,
       chain-select bits, observations, counters, context generation.
   * - ``mpf_dep_decode``
     - Instruction class and register fields of one lane (one instance per
       lane, ahead of the input register).
   * - ``mpf_dep_select``
     - The two-youngest selection network of the DT cycle.
   * - ``mpf_dep_order``
     - Order and equality of two chains (one instance per pair of table
       reads).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_ret_valid``
     - in
     - 4
     - Lane valid, lane 0 oldest. Lanes may be valid in any pattern.
   * - ``s_ret_pc``, ``s_ret_va``, ``s_ret_value``
     - in
     - 4 x 64
     - PC, load address and the 64-bit value written to ``rd``.
   * - ``s_ret_insn``
     - in
     - 4 x 32
     - Uncompressed instruction.
   * - ``s_ret_priv``
     - in
     - 4 x 2
     - Privilege (``00`` U, ``01`` S, ``11`` M).
   * - ``s_ctx_switch``
     - in
     - 1
     - Context switch event, sampled with the retire group.
   * - ``m_ctx_switch``
     - out
     - 1
     - One-cycle pulse in the cycle after ``s_ctx_switch`` is sampled.
   * - ``m_ctx_gen``
     - out
     - 4
     - Context generation. It takes its new value in the same cycle as
       ``m_ctx_switch``.
   * - ``m_rec_valid``
     - out
     - 2
     - Record valid. Lane 1 is never valid without lane 0.
   * - ``m_rec_hash``, ``m_rec_va``, ``m_rec_value``, ``m_rec_funct3``
     - out
     - 2 x (16, 64, 64, 3)
     - PC hash, VA, value and funct3 of the load.
   * - ``m_rec_int``
     - out
     - 2
     - Integer load (LOAD). Zero for an FP load, which is never a producer.
   * - ``m_rec_stamp``
     - out
     - 2 x 10
     - Stamp of the load (see `Stamps`_).
   * - ``m_rec_gen``
     - out
     - 2 x 4
     - Generation, always equal to ``m_ctx_gen``.
   * - ``m_rec_obs_valid``, ``m_rec_obs_hash``, ``m_rec_obs_stamp``
     - out
     - 2 x (1, 16, 10)
     - Observation: producer hash and stamp of the chain picked from ``rs1``.
       Combinational from the DT cycle, so a receiver must register it.
   * - ``s_csel_flip_valid``, ``s_csel_flip_index``
     - in
     - 2 x (1, 8)
     - Chain-select flips from the two link banks.
   * - ``m_cnt_inc``
     - out
     - 45 x 3
     - Counter increments. Only ``LOADS``, ``RECORDS`` and ``DROP_RECORD``
       are ever non-zero.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 0
     - On the way into the input register: PC hash per lane, decode, stamps,
       choice of the two record lanes, one-hot read selects of every source
       and one-hot youngest-writer selects of every ``rd``. The record fields,
       ``s_ctx_switch`` and the generation are registered at the end of the
       cycle.
   * - 1 (DT cycle)
     - ``m_rec_*`` and ``m_ctx_*`` are driven from the input register. The
       table is read through the source selects, the selection network runs,
       the observations are formed, and the table is written at the end of
       the cycle.

The next group is registered while the DT cycle of the previous one runs, so
the unit takes a group every cycle and never stalls. Nothing from a group
reaches the table before its DT cycle, and the DT cycle reads the table as
written by every older group.

Decode
------

Only the opcode, ``funct3`` and, for OP-FP, ``funct5`` (bits 31:27) are used.
Writes to ``x0`` are ignored in every row. ``x0`` as a source contributes
nothing.

.. list-table::
   :header-rows: 1
   :widths: 32 14 22 32

   * - Instruction
     - Class
     - Sources
     - Effect on ``rd``
   * - LOAD, funct3 0 to 6, user mode
     - load
     - ``rs1`` (observation)
     - New chain, stamp advances
   * - LOAD, funct3 0 to 6, S or M mode
     - NLD
     - none
     - NLD
   * - LOAD-FP, funct3 2 or 3
     - none
     - ``rs1`` (observation)
     - No change
   * - OP, OP-32 (M included)
     - arithmetic
     - ``rs1``, ``rs2``
     - Two youngest chains of the sources
   * - OP-IMM, OP-IMM-32
     - arithmetic
     - ``rs1``
     - Two youngest chains of the source
   * - LUI, AUIPC, JAL, JALR, SYSTEM, AMO (LR and SC included)
     - NLD
     - none
     - NLD
   * - OP-FP with funct5 ``10100``, ``11000`` or ``11100``
     - NLD
     - none
     - NLD
   * - Everything else (stores, branches, FP operations writing FP
       registers, MISC-MEM, LOAD funct3 7, LOAD-FP other funct3, unknown
       opcodes)
     - none
     - none
     - No change

A load is a *user load* when it is a LOAD (funct3 0 to 6) or LOAD-FP (funct3 2
or 3) in user mode. Every SYSTEM instruction makes ``rd`` NLD, and the ones
without a destination have ``rd = x0``. Stores and branches do not write the
table even though their ``rd`` field is not zero.

Dependence table
----------------

Each of ``x1`` to ``x31`` holds chain 0 and chain 1, 28 bits each.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 27
     - Chain present. Chain 1 is never valid without chain 0.
   * - ``old``
     - 26
     - Chain is older than the circular stamp window.
   * - ``hash``
     - 25:10
     - Producer PC hash.
   * - ``stamp``
     - 9:0
     - Producer stamp.

A register with no valid chain is not load-dependent (NLD). The two chains of
a register always differ in ``{hash, stamp}``. Chain 0 ranks above chain 1
when they are written, and an observation reads them by position.

Stamps
~~~~~~

The 10-bit stamp counter holds the last stamp given out. Every user-mode
integer load with ``rd != x0`` advances it by one, in lane order, and takes
the new value as its stamp, whether or not its record is dropped. A record of
any other load (FP load, or integer load with ``rd = x0``) carries the counter
value as older lanes of its group left it. The counter is cleared by reset, so
the first load after reset has stamp 1. It keeps counting across context
switches, so a link entry stamp written before a switch is not matched by a
new load of the same producer PC.

Ranking and old chains
~~~~~~~~~~~~~~~~~~~~~~

The age of a chain is ``(c - stamp) mod 1024``, with ``c`` the counter after
the group. A chain ``a`` ranks above a chain ``b`` when the first rule that
tells them apart says so:

1. A young chain ranks above an old chain.
2. The smaller age ranks above.
3. Equal stamps: ``a`` ranks above when ``a.hash > b.hash``.

For young chains rule 2 is the circular order (``a`` is younger when
``(a.stamp - b.stamp) mod 1024`` is in 1 to 511). In hardware a table stamp
above ``c`` is *wrapped* and older than every stamp at or below ``c``, and two
stamps on the same side compare as unsigned numbers. The three rules are
therefore one unsigned compare of the key ``{young, not wrapped, stamp,
hash}`` (28 bits), which is how ``mpf_dep_order`` computes them. A new chain
of the group ranks above every table chain.

When a group moves bits 9:8 of the counter to a new quarter ``q``, every chain
whose stamp bits 9:8 equal ``(q + 2) mod 4`` is marked old in that group's DT
cycle. The mark is applied before the group's own selection, to the chains in
the table and to the copies the group makes of them, so a chain that is
marked takes part in that selection as old. The new chains of the group are
never in that quarter and stay young. With this rule every young chain in the
table is at most 511 stamps behind the counter, which keeps rule 2 the
circular order for young chains.

Update rules
~~~~~~~~~~~~

The lanes are applied in order, and each lane sees the writes of older lanes
of the same group.

* A user-mode integer load writes chain 0 = ``{own hash, own stamp}``, young,
  and an empty chain 1.
* An arithmetic instruction collects the chains of its sources as the older
  lanes left them, keeps one copy of each ``{hash, stamp}`` (the higher
  ranked copy, when a young and an old chain share it), and writes the
  highest ranked chain to chain 0 and the next to chain 1. With no chain
  left ``rd`` becomes NLD.
* An NLD instruction clears both chains.

A context switch clears the table before the group sampled with it is applied
(see `Context switch and reset`_).

Selection network
-----------------

A serial merge of four dependent lanes needs four compare-and-select stages
in a row, which does not fit one cycle. The DT cycle instead finds the whole
source set of every lane from the register fields, and picks its two
youngest chains from a pairwise order computed once for the group.

Every chain any lane can receive is one of 19 items:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Items
     - Content
   * - 0 to 15
     - Table reads. Lane ``k`` source ``s`` chain ``c`` is item
       ``4k + 2s + c``. A source that is unused or ``x0`` reads two empty
       items.
   * - 16 to 18
     - New load chains of lanes 0 to 2.

The network runs in four steps.

1. Producers. For each source of each lane, the youngest older lane of the
   group writing that register is found by comparing register fields. A
   source with no such lane reads the table (*from table*). Lane ``i``
   *reaches* lane ``k`` when a source of ``i`` is produced by ``k``, or by an
   arithmetic lane that reaches ``k``.
2. Members. For an arithmetic lane ``i``, item ``(k, s, c)`` is a member
   when source ``s`` of lane ``k`` is from table and either ``k = i`` or lane
   ``i`` reaches arithmetic lane ``k``. The new chain of lane ``k`` is a
   member when lane ``i`` reaches load lane ``k``.
3. Pairwise order. ``mpf_dep_order`` compares every pair of table items
   (120 pairs) for rank and for equal ``{hash, stamp}``. A new load chain
   ranks above every table item, and a younger lane's new chain ranks above
   an older lane's. Copies with equal ``{hash, stamp}`` are ordered too, the
   higher ranked copy first, then the lower item number, so the order is
   strict.
4. Selection. Among the present members (member and valid), the youngest is
   the item with no present member above it. An item *has a rival* when a
   present member above it has a different ``{hash, stamp}``. The second is
   the item that has a rival while no present member above it has one. Both
   tests are a reduction over the items, so the second is found in parallel
   with the youngest, and each result is an AND-OR over the items. Lane
   ``k`` can only take the table reads of lanes 0 to ``k`` and the new
   chains of lanes 0 to ``k - 1``, so its selection is built over 4, 9, 14
   or 19 items for lanes 0 to 3.

Because a lane's two youngest chains are the same whether its sources are
merged first or all at once, the network gives the serial result. The table
reads carry their old mark, so the copies an arithmetic lane writes keep it.
A load lane's own result is its new chain, and an NLD lane's result is empty.

The table write of register ``r`` takes the result of the youngest lane of
the group writing ``r``. A register that no lane writes keeps its chains with
the old mark applied, or is cleared in a switch cycle.

Records and observations
------------------------

The two oldest user loads of the group become records, in lane order. A third
and fourth user load still update the table, and their records are dropped
and counted. Records are made whatever the translation state.

A record with a chain on ``rs1`` also carries an observation. ``rs1`` is read
as the older lanes of the group left it: the result of the youngest older lane
writing it, or the table read of the record's own lane. Chain 0 is used, or
chain 1 when the consumer's chain-select bit is set. When the selected chain
is empty the other is used, so with the select bit set and only chain 0
present the observation still uses chain 0. No observation is made when
``rs1`` is ``x0`` or NLD.

Chain-select bits
~~~~~~~~~~~~~~~~~

256 flops indexed by the consumer hash bits 7:0. A flip inverts its bit, and
two flips of one index in one cycle leave it unchanged. Flips presented in the
same cycle as a retire group are applied before that group's observations are
formed. The bits are cleared by reset and kept across context switches.

Context switch and reset
------------------------

``s_ctx_switch`` is registered with the retire group. In the next cycle
``m_ctx_switch`` pulses, ``m_ctx_gen`` holds the incremented generation, and
the records of the group carry it. In that DT cycle the table reads of the
group return empty items, every register not written by the group is cleared,
and the group's own writes are kept, so the lanes of the switch cycle belong
to the new context. Two switches in consecutive cycles advance the generation
twice.

A synchronous reset clears the input register (no records, no switch), the
generation, the stamp counter, the table and the chain-select bits. Retire
lanes, switches and flips presented during reset are ignored.

Counters
--------

The increments are registered and appear in the DT cycle of their group.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Counter
     - Range
     - Counts
   * - ``MPF_CNT_LOADS``
     - 0 to 4
     - User loads of the group.
   * - ``MPF_CNT_RECORDS``
     - 0 to 2
     - Records sent.
   * - ``MPF_CNT_DROP_RECORD``
     - 0 to 2
     - Third and fourth user loads.

Timing
------

The input side holds the PC hash, the decode, a 2-bit prefix count and a
10-bit add for the stamps, and the record multiplexer, about 0.6 ns of logic
after the retire ports.

The DT cycle path runs from the table flops through the one-hot read (31-way
AND-OR), the pairwise order (one 28-bit key compare), the test for present
members above each item, the 19-way AND-OR of the result, the per-lane result
multiplexer and the table write select. The producer and member logic works
on register fields only and runs in parallel with the table read and the
order. The observation outputs leave from the same results through a four-way
lane multiplexer and the chain-select choice.

Synthesis
---------

The unit is mapped with the module hierarchy kept (``SYNTH_HIERARCHICAL``
in ``syn/config.mk``), so the flow reports ``mpf_dep`` and
``mpf_dep_select`` separately. The decoders, the PC hashes and the 120
``mpf_dep_order`` instances are flattened into their parents.

.. list-table:: ``make synth-unit UNIT=dep``, slow corner, before placement
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - RTL ``1121e36``
     - RTL ``6a2f906``
   * - Standard cells, macros
     - 50,974, none
     - 46,358, none
   * - ``mpf_dep`` without the selection network
     - 27,502 (3,815.2 um2)
     - 27,502 (3,815.2 um2)
   * - ``mpf_dep_select``
     - 23,472 (2,694.4 um2)
     - 18,856 (2,196.7 um2)
   * - Standard cell area
     - 6,509.6 um2
     - 6,011.9 um2
   * - Worst setup slack
     - +183 ps
     - +244 ps
   * - Total negative slack
     - 0 ps
     - 0 ps
   * - Register to register
     - +849 ps
     - +884 ps
   * - Named path ``dep lane bypass``
     - +850 ps
     - +884 ps

The worst path of both runs runs from ``read_select_reg`` through the table
read and the observation choice to ``m_rec_obs_hash`` or
``m_rec_obs_stamp``, against the 500 ps output delay. The named path runs
from ``read_select_reg`` to ``dt_chain1_reg``. Yosys took 18 and 21 minutes
on a shared machine with a load of about 30.

The cells follow from the size of the table and its ports rather than from
any one structure. In ``mpf_dep`` there are 2,883 flops (1,736 of them the
table and 256 the chain-select bits), 4,464 buffers and 13,325 AND-OR cells
(AO22, AO221, AO222, AO32, AO21 and OR4). Judging by the cell types, the
AND-OR cells are the eight table reads, which select 8 x 56 bits from 31
registers (13,888 product terms), and the table write, in which each of the
1,736 table bits takes one of four lane results or its own marked value. The
old-chain marking is one 2-bit compare per chain. ``mpf_dep_select`` holds
120 pairwise 28-bit order compares and 168 26-bit equality compares (3,892
XOR and XNOR cells) and the per-lane selection. One ``mpf_dep_order`` mapped
alone (``make synth-unit UNIT=dep_order``) has 117 cells, so the compares
are most of the module.

One structure was larger than the design needs. Each lane's selection was
built over all 19 items, although a lane never takes the items of younger
lanes. The member bits that exclude them are constant in ``mpf_dep``, but
the flow maps ``mpf_dep_select`` on its own and does not carry constants
across its ports, so all four lanes were mapped at full size. The lane
range is now applied inside ``mpf_dep_select``, and the pair order is one
``>=`` compare of the two keys. This removed 4,616 cells (9.1%) and
497.7 um2, and the slack rose because the selection network became smaller.
The outputs are unchanged. A SAT proof in Yosys, run once and not kept as a
test, found no input on which the new ``mpf_dep_select`` differs from the
old one given the same members with those outside each lane's range cleared,
and ``make test-unit-dep`` and the top-level tests ``same_cycle_raw``,
``four_lane_chain``, ``dropped_producer``, ``switch_traffic``,
``reset_traffic``, ``kernel_spmv`` and ``kernel_tree`` pass with it when
the stride candidates follow the rule of ``1121e36``, which the model still
uses.
The rest is set by eight read ports and four write ports of 31 two-chain
registers and by the pairwise order of 16 table reads, which the
specification and the one-cycle lane bypass need. The pairwise order cannot
assume that chain 0 ranks above chain 1 of one register in the DT cycle,
because the order of two old chains depends on whether their stamps lie
above the counter, which changes as the counter advances.

Technology mapping of the flattened unit did not finish. At the previous
version the ABC input held 140,381 AND nodes at 150 levels, and the first
step of the flow's ABC script (``&dch``) had not ended after 13 minutes. The
deepest logic was the table read: each of the 448 item bits was a chain of 31
two-input multiplexers (``if (select) item = item | chain``), which ABC
cannot rebalance. With the read written as an AND-OR of the one-hot selects
the flattened input held 113,501 nodes at 90 levels, but its ``&dch`` still
ran for over 20 minutes, and that flat ``make synth-unit`` run was stopped
after 33 minutes in ABC. The table write has since become an AND-OR of the
one-hot lane selects and each pair of the order one key compare. The flat
run of that version (108,684 nodes at 92 levels) was stopped after 41
minutes in ABC. The selection network alone (53,780 nodes) needs
92 s for ``&dch`` and 112 s for each of the five ``&synch2`` passes, so the
cost of the choice computation grows much faster than the size when the
table read and the selection network are mapped as one. These step times
were taken by running ``yosys-abc`` on the flow's ``input.blif`` with the
commands of ``abc_speed.script`` one at a time, on a shared and loaded
machine. With ``SYNTH_HIERARCHICAL=1`` the flow maps ``mpf_dep`` (61,424
nodes) and ``mpf_dep_select`` separately, and both finish.

Verification
------------

The bound checker ``rtl/sva/mpf_dep_checker.sv`` asserts:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - Rule
   * - ``a_record_lanes_in_order``
     - Record lane 1 is never valid without lane 0.
   * - ``a_observation_has_record``
     - No observation without its record.
   * - ``a_record_stamps_in_order``
     - Lane 1 stamp minus lane 0 stamp is 0 to 3.
   * - ``a_record_gen_current_0``, ``_1``
     - Record generation equals ``m_ctx_gen``.
   * - ``a_gen_steps_with_switch``
     - The generation advances by one exactly with ``m_ctx_switch``.
   * - ``a_only_own_counters``, ``a_loads_split``, ``a_records_counted``
     - Counter fields as in `Counters`_.
   * - ``a_chain1_needs_chain0``, ``a_chains_distinct``,
       ``a_chain0_younger``
     - Table invariants on every register.
   * - ``a_young_within_window``
     - Every young chain is 0 to 511 stamps behind the counter the table was
       written with.
   * - ``a_controls_known``, ``a_record_*_known``, ``a_observation_*_known``
     - No unknown value on control outputs, or on payloads while valid.

The unit testbench in ``dv/unit/dep`` drives random retire groups and
directed cases against a serial lane-by-lane reference model written from the
rules above. It compares every record, observation, counter and generation,
and the whole table after every group. It is run with ``make -C dv/unit/dep``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``four_lane_chain``
     - A load, two dependent arithmetic lanes and a load through their result
       in one group, then chain 1 through a chain-select flip of the same
       cycle.
   * - ``switch_with_group``
     - A switch sampled with a group: the table read is empty, the group's
       own write is seen by its younger lane, and two switches in a row.
   * - ``old_duplicate``
     - A young and an old chain with one ``{hash, stamp}`` after 1024 stamps
       are kept once.
   * - ``random_seed1`` to ``3``
     - 20,000 cycles each of mixed instructions, all privileges, switches,
       flips and resets under traffic.
