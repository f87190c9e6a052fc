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
     - Runs the flow through route and its final report for each unit in
       turn (see `Layout`_). ``PNR_UNITS`` selects a subset.

Synthesis reads every ``rtl/mpf_*.v`` with the slang front end and
``MPF_ASAP7`` defined. ``SYNTH_ARGS = -noabc`` leaves technology mapping to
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
     - +211
     - 0
     - +834
     - 50,036
     - 0
     - 6,475.8
     - ``837e6a9``
   * - ``mpf_stride``
     - +483
     - 0
     - +748
     - 261,142
     - 0
     - 30,217.8
     - ``690b255``
   * - ``mpf_link`` (H)
     - -248
     - -4,132
     - -81
     - 215,814
     - 60
     - 45,218.6
     - ``61dec99``
   * - ``mpf_chase``
     - +442
     - 0
     - +856
     - 100,206
     - 10
     - 13,894.3
     - ``4f7a33e``
   * - ``mpf_xlat``
     - +545
     - 0
     - +1,143
     - 19,206
     - 0
     - 2,723.8
     - ``70806ef``
   * - ``mpf_req`` (H)
     - +825
     - 0
     - +1,424
     - 46,922
     - 0
     - 6,862.7
     - ``85a02fc``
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

The ``mpf_regs`` figures are for 40 counters, before counters 40 to 44 were
added. The ``mpf_top`` run is of the design before the stride, chase, link,
dependence and request changes of the unit rows above, and it has 17,887.2
um2 of macros (60 link tiles and 6 stride tiles of that version). Its
failing paths are all in ``mpf_link`` and across to ``mpf_regs``: the
observation purge count (-1,092 ps into ``u_cnt_purge``), the second link
stage (-496 ps into ``s3_obs_ok_reg``), and the link's counter increments
added into the ``mpf_regs`` counters in the same cycle (-1,383 ps). The
link's event counts are registered before they leave the unit at
``837e6a9``, and the purge count is made from the applied observations at
``df68091``, which the ``mpf_link`` row above includes.

Named paths
~~~~~~~~~~~

``syn/paths.tcl`` names two loops that the unit documents single out.

.. list-table::
   :header-rows: 1
   :widths: 26 34 20 20

   * - Path
     - Start and end
     - Unit run
     - ``mpf_top`` run (``7bcdd1b``)
   * - Link compare-and-update loop
     - From the bank's write-back register (``wb_entry_reg``) through the
       forward multiplexer, slot match, slot choice, beta compare and ``Q``
       update, back into ``wb_entry_reg``
     - +1,166 (``61dec99``)
     - +980
   * - Dep lane bypass
     - From the dependence table (``dt_chain0_reg``, ``dt_chain1_reg``) and
       the lane fields of the input register, through the producer search
       across lanes and the selection network, into the table
     - +834 (``837e6a9``)
     - +780

The one failing register-to-register path of the unit runs is the second
link stage (``link.rst``, Synthesis), which two restructurings brought from
an estimated miss to -81 ps but did not close.

Layout
------

``make pnr`` lays out the block unit by unit with the same
``syn/config.mk`` and ``syn/constraints.sdc``, through route and the flow's
final report, which times both corners (WC and BC) with extracted
parasitics. Its results go to ``build/syn/pnr/``. The floorplan uses 40%
core utilization, a placement density of 0.55 and a 2 um halo around each
macro.

Not run
-------

* ``make synth`` on the current RTL. The ``mpf_top`` row is of ``7bcdd1b``.
* ``make pnr`` for any unit or the whole block. No layout, hold slack at the
  fast corner or routed timing exists.
* Hold analysis of the synthesized netlists and simulation of a netlist.
