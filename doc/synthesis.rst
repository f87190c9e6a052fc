Synthesis and timing
====================

Mallee-PF is synthesized for ASAP7 with the stock OpenROAD flow, used where it
is installed (``$FLOW_HOME``), and timed with OpenSTA at the slow corner (WC)
against a 2500 ps clock. The flow configuration is ``syn/config.mk`` and the
constraints are ``syn/constraints.sdc``. Every make target below writes only
under ``build/syn/``.

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Action
   * - ``make synth``
     - Runs the flow's synthesis of ``mpf_top``, then times the netlist at
       the slow corner with ``syn/sta.tcl``. The report is also written to
       ``build/syn/mpf_top_timing.txt``.
   * - ``make synth-unit UNIT=<unit>``
     - The same with one module as the top (``dep``, ``stride``, ``link``,
       ``chase``, ``xlat``, ``req``, ``acc``, ``regs`` or any submodule name
       without ``mpf_``). The report goes to
       ``build/syn/mpf_<unit>_timing.txt``.
   * - ``make pnr``
     - Lays out ``mpf_top`` at the reduced sizes (`Reduced configuration`_)
       through route and the flow's final report, then runs
       ``make pnr-check``. ``PNR_SMALL=0`` selects the full sizes.
   * - ``make pnr-unit UNIT=<unit>``
     - Lays out one unit at its full size in the same way, for the units
       under 40,000 cells (``xlat``, ``acc`` and ``regs``).
   * - ``make pnr-check``
     - Reads the reports of the last layout of ``PNR_TOP`` (``mpf_top``
       unless given) and prints its figures and verdict (`Layout`_).

Synthesis reads every ``rtl/mpf_*.v`` with the slang front end and
``MPF_ASAP7`` defined, and also ``MPF_SMALL`` when the make variable
``SMALL`` is 1. ``SYNTH_ARGS = -noabc`` leaves technology mapping to
the flow's own ABC pass, and ``ADDER_MAP_FILE`` is empty so that ABC maps
adders instead of the platform's full-adder chains.

``SYNTH_HIERARCHICAL = 1`` keeps the module hierarchy through mapping, so ABC
maps one module at a time. Flattened, the block is a single network of about
600,000 cells, and the choice computation (``&dch``, also inside
``&synch2``) of the flow's speed script did not finish on it, nor on
``mpf_dep``, ``mpf_link`` or ``mpf_req`` alone (`Mapping time`_). Timing is
not affected by the choice, because the flow places and times the flattened
netlist either way.

The timing report gives the worst setup slack and the total negative slack,
the worst register-to-register slack (flops and macro pins), the count of
standard cells and of macros with their area from the Liberty files, the 20
worst endpoints grouped by unit, and the named paths of ``syn/paths.tcl``.
It reads flat and hierarchical netlists alike and counts leaf cells only.
The unit is read from the instance path (``u_dep``, ``u_stride``, ``u_link``,
``u_chase``, ``u_xlat``, ``u_req``, ``u_acc``, ``u_regs``). A named path whose
unit is in the netlist but whose registers are not found is reported as not
found, and the target fails.

Constraints
-----------

The clock ``clk`` has a period of 2500 ps (400 MHz). Every input is driven by
a ``BUFx2_ASAP7_75t_R`` and every output drives 4 fF. Each port has its own
minimum and maximum delay.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - Ports
     - Max (ps)
     - Min (ps)
     - Reason
   * - Inputs, except below
     - 500
     - 50
     - Launched by a flop in the core, the L1D or L2 feedback source or
       the APB bridge. The maximum covers clock-to-q and the wire across the
       core, the minimum a fast clock-to-q with no logic after it.
   * - ``m_l2_*`` and ``m_tlb_*`` inputs
     - 750
     - 50
     - The L2 and the L2 TLB sit at the edge of the core, so their responses
       travel further.
   * - Outputs
     - 500
     - -20
     - Every receiver registers the output. The maximum covers its wire and
       setup, and the minimum requires 20 ps of hold with no wire delay
       credited.

Before placement ``rst_n`` is not timed (``set_false_path -from rst_n`` in
``syn/sta.tcl``, not in the SDC). The reset is synchronous and reaches
nearly every flop, and synthesis leaves that net unbuffered, so its slew
before placement means nothing. It is timed in layout once ``repair_design``
has built its buffer tree.

In a unit run the same SDC applies to the unit's ports. Those ports face other
units, not the core, so the unit figures are a guide and only the
``mpf_top`` run times the block as it is integrated.

Memories and macros
-------------------

RAMs are instantiated through ``mpf_ram_1r1w``. With ``MPF_ASAP7`` defined,
an array of more than 4,096 bits is built from fakeregfile 1R1W macros by
``mpf_ram_1r1w_asap7``: 32x46 tiles for up to 32 words, 64x64 tiles for up to
64 words, and rows of 128x64 tiles above that. Smaller arrays stay in flops.
The macros are black boxes in synthesis (the flow takes them from
``ADDITIONAL_LIBS``), and the models in ``rtl/asap7`` are for simulation
only. Every macro's write mask is tied so that whole words are written.

.. list-table::
   :header-rows: 1
   :widths: 30 18 20 16 16

   * - Array
     - Words x bits
     - Macro
     - Tiles
     - Count
   * - Link table, one per bank (``mpf_link_bank``, ``u_table``)
     - 256 x 955
     - ``fakeregfile_128x64``
     - 2 rows x 15
     - 60
   * - Chase payload, one per allocation lane (``mpf_chase``,
       ``u_payload``)
     - 32 x 208
     - ``fakeregfile_32x46``
     - 1 row x 5
     - 10

The stride table is held in flops (64 sets of 4 ways with two read and two
write ports, ``stride.rst``), because a 1R1W RAM cannot give every record
its verdict and its update at two records per cycle. No other array is
inferred as a memory of more than 4,096 bits.

Mapping time
------------

The flattened runs of ``mpf_dep``, ``mpf_link`` and ``mpf_req`` were stopped
in ABC after 41, 19 and 18 minutes of CPU time after the restructuring below.
Before it, three runs side by side on a loaded machine were stopped after 70
minutes in ABC (about 26 minutes of CPU time each). Each unit's ABC input was
mapped step by step with ``yosys-abc`` and the flow's script. Every step
finished within seconds except ``&dch``, whose SAT calls on large cones did
not finish.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Unit
     - Structure behind the long cones
     - Change in the RTL
   * - ``mpf_dep``
     - The table read was 448 chains of 31 two-input multiplexers, 140,381
       AND nodes at 150 levels.
     - And-or table reads and selects, a one-key stamp order (108,684 nodes
       at 92 levels).
   * - ``mpf_link``
     - Serial rank counts, 16-deep priority selects, serial best-``Q`` and
       lowest-``Q`` chains and a serial flip queue, 414,279 nodes at 210
       levels.
     - Popcount ranks, parallel best and lowest ``Q``, and-or selects
       (398,510 nodes at 127 levels, most of them the 11,600 flops of the
       two op queues).
   * - ``mpf_req``
     - The filter and read-table line compares fed 32-step priority chains,
       per-waiter writes at a variable index, a variable part-select of the
       2,048-bit value buffer and the payload flop enables, in one cycle.
     - Waiter table updated one cycle after lookups and answers, one-hot
       picks with OR encoders, payload written ahead of the filter verdict.
       The filter hit must still decide the queue push in its own cycle to
       keep the direct path at 6 cycles, which is why the unit needs the
       hierarchical mapping.

Results
-------

Unit figures were measured by ``make synth-unit UNIT=<unit>``, the whole
design by ``make synth``, at the slow corner on the netlist before
placement, with no wire parasitics. The RTL column gives the commit that
was synthesized. Slacks are setup slacks in picoseconds, and the register
column is the worst path that starts and ends at a flop or macro pin, which
does not depend on the port budgets. Runs marked H used
``SYNTH_HIERARCHICAL=1``, now the setting of ``syn/config.mk``.

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 12 11 8 12 12

   * - Design
     - Worst slack
     - TNS
     - Register to register
     - Standard cells
     - Macros
     - Area (um2)
     - RTL
   * - ``mpf_dep`` (H)
     - +244
     - 0
     - +884
     - 46,358
     - 0
     - 6,011.9
     - ``6a2f906``
   * - ``mpf_stride``
     - +483
     - 0
     - +748
     - 261,142
     - 0
     - 30,217.8
     - ``690b255``
   * - ``mpf_link`` (H)
     - +261
     - 0
     - +261
     - 249,090
     - 60
     - 48,508.1
     - ``2f94a37``
   * - ``mpf_chase``
     - +261
     - 0
     - +272
     - 136,353
     - 10
     - 17,880.0
     - ``d5a6e26``
   * - ``mpf_xlat``
     - +326
     - 0
     - +620
     - 20,441
     - 0
     - 2,919.8
     - ``b673dea``
   * - ``mpf_req`` (H)
     - +763
     - 0
     - +1,361
     - 46,626
     - 0
     - 6,865.1
     - ``b0b0467``
   * - ``mpf_acc``
     - +933
     - 0
     - +1,617
     - 26,360
     - 0
     - 3,459.4
     - ``b5d23c2``
   * - ``mpf_regs``
     - +1,394
     - 0
     - +1,793
     - 12,586
     - 0
     - 1,840.1
     - ``b5d23c2``
   * - ``mpf_top`` (H)
     - -1,383
     - -188,219
     - -1,383
     - 616,123
     - 66
     - 98,031.8
     - ``7bcdd1b``
   * - ``mpf_top`` (H)
     - -108
     - -6,581
     - -108
     - 743,794
     - 70
     - 112,155.6
     - ``b029f6b``

The ``mpf_regs`` figures are for 40 counters, before counters 40 to 44 were
added. The first ``mpf_top`` row is of the design before the stride, chase,
link, dependence and request changes of the unit rows above. Its failing
paths were all in ``mpf_link`` and across to ``mpf_regs``: the observation
purge count (-1,092 ps), the second link stage (-496 ps), and the link's
counter increments added into the ``mpf_regs`` counters in the same cycle
(-1,383 ps).

The second ``mpf_top`` row is of ``b029f6b``, which has those changes but
not the link drain across a context switch and the chase walk check that
came after it. It has 17,335.4 um2 of macros, took 2 hours 1 minute on a
loaded machine, and fails on two paths only. The second link stage misses
by 108 ps (from the op's observation selection through the subtraction into
``s3_obs_fits_reg``), as in the unit run. The direct candidate buffer of
link bank 0 (``va_reg``) reaches the notice queue of ``mpf_xlat``
(``data_reg``) 87 ps late (`Direct candidate path into mpf_xlat`_).
Both paths were changed in the RTL after that run.

Named paths
~~~~~~~~~~~

``syn/paths.tcl`` names two loops that the unit documents single out.

.. list-table::
   :header-rows: 1
   :widths: 26 34 20 20

   * - Path
     - Start and end
     - Unit run
     - ``mpf_top`` run (``b029f6b``)
   * - Link compare-and-update loop
     - From the bank's write-back register (``wb_entry_reg``) through the
       forward multiplexer, slot match, slot choice, beta compare and ``Q``
       update, back into ``wb_entry_reg``
     - +1,166 (``61dec99``)
     - +1,137
   * - Dep lane bypass
     - From the dependence table (``dt_chain0_reg``, ``dt_chain1_reg``) and
       the lane fields of the input register, through the producer search
       across lanes and the selection network, into the table
     - +834 (``837e6a9``)
     - +827

No unit run has a failing register-to-register path. The second link stage,
which two restructurings had brought only to -81 ps, closes at +368 ps since
its 16 ``beta_i`` sums moved to the third stage (``link.rst``, Synthesis).

Direct candidate path into mpf_xlat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the ``make synth`` run of ``b029f6b`` the path from ``va_reg`` in the
direct candidate buffer of link bank 0 to ``data_reg`` of the ``mpf_xlat``
notice queue had -87 ps. The path was traced in a wrapper of the two
``mpf_link_direct`` buffers, ``mpf_xlat`` and ``mpf_acc``, which is not in the
repository, synthesized with the flow, configuration and timing script of
``make synth-unit`` and timed with OpenSTA at the slow corner. The wrapper
drives the buffer inputs and the other ports of ``mpf_xlat`` from ports, so
its register-to-register figures stand for the shape of the path and not for
its slack in ``mpf_top``. In the wrapper the path had -346 ps, and its arrival
times were as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Unit
     - Logic
     - Arrival (ps)
   * - ``mpf_link_direct``
     - 58-bit line compares between the four slots and with the hop line,
       line merge, buffer bypass and the generation gate on ``m_valid``
     - 848
   * - ``mpf_xlat``
     - Direct queue bypass, source priority and its fanout, candidate select
       onto ``m_dis_pf_id``
     - 1,396
   * - ``mpf_acc``
     - ``pf_id`` fanout to the 64 link tags, compare and reduction onto
       ``s_dis_disabled``
     - 1,968
   * - ``mpf_xlat``
     - Enable check and the check chain into the notice lane of the checks
     - 2,311
   * - ``mpf_xlat``
     - Notice queue admission over four lanes, placement and data select
     - 2,838

The notice queue is the end of the path, but the queue pops and the miss
queue write follow the same arbitration and failed in the wrapper as well
(-257 ps into the direct queue, -149 ps into the miss queue). The output
register had +82 ps.

The line compares and the address checks were moved ahead of the buffer's
stage register. ``mpf_link_direct`` now registers, beside each slot's VA, the
equality of its line with each lower slot and with the hop line, the
canonical flag (VA[63:47] all equal) and the null-page flag (VA[47:12] zero),
and carries both flags with the candidate on ``m_canon`` and ``m_null``.
After the register only the merge of the registered match bits, the bypass
and the generation gate remain, and ``mpf_xlat`` takes the two flags instead
of computing them from ``s_direct_va``. The candidates, their order and the
direct-path latency of 6 cycles are unchanged (``make test-top-latency``).

In the wrapper the path now has +150 ps, with ``m_valid`` at 446 ps, and its
worst register-to-register paths are +150 ps into the notice queue, +237 ps
into the direct queue, +347 ps into the miss queue and +554 ps into the
output register.

The compares add about 290 ps between the buffer inputs and the new
registers. In the link bank they follow the ``alpha * V + beta`` sums of the
third stage, so the flow of ``make synth-unit UNIT=link_bank`` was run on the
RTL of ``df59cc8`` to time the bank's side. Its worst register-to-register
path is the hop-line compare, which waits for the choice of the self slot and
the selection of its sum before the 58-bit compare.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Registers in ``u_direct``
     - Worst slack from a bank register (ps)
   * - ``kill_match_reg`` (hop line)
     - +199
   * - ``same_line_reg`` (lower slots)
     - +323
   * - ``canon_reg``
     - +405
   * - ``null_reg``
     - +468
   * - ``va_reg``, unchanged by the move
     - +611

Every one of these paths starts at ``s3_forward_reg``. The bank run's worst
slack, -89 ps, is on the output ``cnt_flip_drop`` with its 500 ps port
budget, outside the logic that was moved. The whole design has not been
synthesized with this change.

Reduced configuration
---------------------

At full size the block has 616,123 cells, too many for the stock flow to lay
out in one session. The define ``MPF_SMALL`` in ``rtl/mpf_defs.vh`` shrinks
the tables listed below and leaves every other define alone. The ports of
``mpf_top`` and their delays are therefore those of the full block, and a
layout at the reduced sizes times the same interface. The link and stride
tags widen as their indexes narrow, so that index and tag together cover the
same hash bits at both sizes.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Define
     - Full
     - Reduced
   * - ``MPF_LINK_ENTRIES``
     - 512
     - 8
   * - ``MPF_LINK_BANK_ENTRIES``
     - 256
     - 4
   * - ``MPF_LINK_IDX_W``
     - 9
     - 3
   * - ``MPF_LINK_BANK_IDX_W``
     - 8
     - 2
   * - ``MPF_LINK_TAG_W``
     - 7
     - 13
   * - ``MPF_LINK_QUEUE_DEPTH``
     - 32
     - 8
   * - ``MPF_LINK_QUEUE_PTR_W``
     - 5
     - 3
   * - ``MPF_CSEL_ENTRIES``
     - 256
     - 32
   * - ``MPF_CSEL_IDX_W``
     - 8
     - 5
   * - ``MPF_STRIDE_SETS``
     - 64
     - 4
   * - ``MPF_STRIDE_SET_W``
     - 6
     - 2
   * - ``MPF_STRIDE_TAG_W``
     - 10
     - 14
   * - ``MPF_CHASE_ENTRIES``
     - 32
     - 16
   * - ``MPF_CHASE_IDX_W``
     - 5
     - 4
   * - ``MPF_UTLB_ENTRIES``
     - 16
     - 4
   * - ``MPF_FILTER_ENTRIES``
     - 64
     - 16
   * - ``MPF_FILTER_IDX_W``
     - 6
     - 4
   * - ``MPF_ACC_ENTRIES``
     - 64
     - 16

Layout
------

``make pnr`` runs the stock flow on the whole ``mpf_top`` at the reduced
sizes, with ``SMALL=1``, the same ``syn/config.mk`` and
``syn/constraints.sdc`` as synthesis, and four threads (``NUM_CORES``). It
goes through floorplan, placement, clock tree synthesis, global and detailed
route and the flow's final report, and writes under ``build/syn/pnr/``.
Synthesis keeps the module hierarchy as in ``make synth``, and OpenROAD
links the netlist flat. The floorplan uses 40% core utilization, a square
core with a 2 um margin, a placement density of 0.55 and a 2 um halo around
each macro.

The final report extracts parasitics from the routed layout and times the
slow (WC) and fast (BC) corners together with the minimum and maximum port
delays of the SDC. The flow repairs setup and hold after clock tree
synthesis and again after global route, with its default margins. Its own
metrics give the worst slack over both corners, so ``syn/pnr_corners.tcl``
runs at the end of the final report (``POST_FINAL_REPORT_TCL``) and writes
the worst slack and total negative slack of each corner and check, and the
number of signal nets with more than one pin and no wire, to
``6_corners.rpt``.

``make pnr-check`` runs ``syn/pnr_check.py`` on the reports. It reads the
cell usage and design area of the final report log, the core area and macro
count of its metrics file, ``6_corners.rpt``, the overflow of the global
route log, the last violation count of the detailed route log (compared with
the route metrics file) and the clock of the final SDC. It prints these
figures and the runtime summed over the stage logs. Standard cells exclude
fill cells and macros and include tap cells. The verdict is PASS only when
all of the following hold:

* The clock period is 2500 ps.
* No signal net is unrouted.
* The detailed router reports no violation.
* Setup and hold slack are not negative at WC or at BC.

A missing report, a missing section or a line that does not parse fails the
check with its name, and so does a macro count that differs between the
cell usage and the metrics file.

Layout results
~~~~~~~~~~~~~~

Neither run reached the final report, so ``make pnr-check`` fails on both
for want of the final SDC, and the figures below are taken from the metrics
files and logs of the last finished stage, named beside each. Those stages
time WC and BC together, so their slacks are the worst over both corners,
with estimated parasitics. Slacks are in picoseconds at 2500 ps. Both runs
are of the RTL and flow configuration of commit ``30386ed`` (RTL as at
``b029f6b``) and ran side by side on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - ``mpf_top``, reduced sizes
     - ``mpf_xlat``, full size
   * - Make target
     - ``make pnr``
     - ``make pnr-unit UNIT=xlat``
   * - Where the run ended
     - Stopped in global placement
     - Stopped in detailed route, in its third iteration
   * - Standard cells
     - 427,234 (floorplan)
     - 24,757 (global route)
   * - Macros
     - 0
     - 0
   * - Core area (um2)
     - 143,804
     - 7,334.9
   * - Utilization
     - 40.1% (floorplan)
     - 44.5% (global route)
   * - Setup, worst and TNS
     - -99.4 and -359.9 (floorplan, no wires)
     - +29.4 and 0 (global route)
   * - Hold, worst and TNS
     - +27.2 and 0 (floorplan, no wires)
     - +22.6 and 0 (global route)
   * - Setup and hold for each corner
     - not reached
     - not reached
   * - Global route overflow
     - not reached
     - 0
   * - Unrouted nets
     - not reached
     - not reached
   * - Router DRC violations
     - not reached
     - 901 after the second iteration, unchanged through the third
   * - Runtime
     - 1 h 39 min to the stop
     - 43 min to the end of global route, then about 1 h 35 min of
       detailed route on a loaded machine

In the global route report of ``mpf_xlat`` the worst hold path starts at
an input port with the 50 ps minimum input delay, so hold is timed with the
port minimums of the SDC.

Synthesis of the whole block at the reduced sizes took 33 minutes and gave
426,714 cells and 57,719.6 um2. At these sizes no array exceeds 4,096 bits,
so no macro is placed, and the link table and chase payload are built from
flops (11,412 um2). The floorplan took 27 minutes, most of it in the setup
repair of the unplaced netlist and in the stage reports, and its worst setup
path ends in the second link stage (``s3_obs_fits_reg``). Global placement
was stopped after 19 minutes at an overflow of 0.63, because detailed route
could not have finished in the session and the machine was needed for the
unit run.

Not run
-------

* ``make synth`` on the RTL after ``b029f6b``, which adds the link drain
  across a context switch and the chase walk check.
* Every stage of ``mpf_top`` at the reduced sizes after the stopped global
  placement (`Layout results`_). The whole block has no routed timing, no
  hold slack at either corner and no DRC count.
* ``make pnr`` at the full sizes, and ``make pnr-unit`` for any unit other
  than ``xlat``.
* Simulation of a routed netlist. The synthesized netlist at the reduced
  sizes is simulated by ``make gls-test`` and ``make gls-reset``
  (``verification.rst``).
