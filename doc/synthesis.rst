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
     - The same with one unit module as the top (``dep``, ``stride``,
       ``link``, ``chase``, ``xlat``, ``req``, ``acc`` or ``regs``). The
       report goes to ``build/syn/mpf_<unit>_timing.txt``.
   * - ``make pnr``
     - Runs the flow through route and its final report for each unit in
       turn (see `Layout`_). ``PNR_UNITS`` selects a subset.

Synthesis reads every ``rtl/mpf_*.v`` with the slang front end and
``MPF_ASAP7`` defined, so a unit's new files are found before they are
added to ``rtl/mpf_syn.f``. The flow setting ``SYNTH_ARGS = -noabc`` leaves
technology mapping to the flow's own ABC pass, and ``ADDER_MAP_FILE`` is
empty so that ABC maps adders instead of the platform's full-adder chains. The
design is flattened.

The timing report gives the worst setup slack and the total negative slack,
the worst register-to-register slack (flops and macro pins), the count of standard
cells and of macros with their area from the Liberty files, the 20 worst
endpoints grouped by unit, and the named paths of ``syn/paths.tcl``. The
unit is read from the instance path (``u_dep``, ``u_stride``, ``u_link``,
``u_chase``, ``u_xlat``, ``u_req``, ``u_acc``, ``u_regs``). In a unit run the
groups are the unit's submodule instances.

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
has built its buffer tree. Synthesis itself sees only the clock period.

In a unit run the same SDC applies to the unit's ports. Those ports face other
units, not the core, so the unit figures are a guide and only the
``mpf_top`` run times the block as it is integrated.

Memories and macros
-------------------

RAMs are instantiated through ``mpf_ram_1r1w``. With ``MPF_ASAP7`` defined,
an array of more than 4,096 bits is built from fakeregfile 1R1W macros by
``mpf_ram_1r1w_asap7``: 32x46 tiles for up to 32 words, 64x64 tiles for up to
64 words, and rows of 128x64 tiles above that. Smaller arrays stay in
flops. The macros are black boxes in synthesis (the flow takes them from
``ADDITIONAL_LIBS``), and the models in ``rtl/asap7`` are for simulation
only.

.. list-table::
   :header-rows: 1
   :widths: 26 18 20 20 16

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
   * - Stride table (``mpf_stride_fill``, ``u_ram``)
     - 64 x 336
     - ``fakeregfile_64x64``
     - 1 row x 6
     - 6

The six stride macros were counted in the ``mpf_stride`` netlist. The link
count follows from the wrapper's tiling, because no ``mpf_link`` netlist was
finished. Every other array stays below 4,096 bits and is built from flops.
The flow refuses an inferred memory of more than 4,096 bits
(``SYNTH_MEMORY_MAX_BITS``), and `Open items`_ lists the arrays that exceed
it.

Layout
------

``make pnr`` lays out the block unit by unit, because the whole design is well
past 40,000 cells (``mpf_chase`` alone has 107,624). Each of the eight units is run with ``DESIGN_NAME`` set to
the unit module and the same ``syn/config.mk`` and ``syn/constraints.sdc``,
through route and the flow's final report, which times both corners (WC and
BC) with extracted parasitics. Its results go to ``build/syn/pnr/``. The
floorplan uses 40% core utilization, a placement density of 0.55 and a 2 um
halo around each macro.

Results
-------

Each figure below was measured by ``make synth-unit UNIT=<unit>`` at the slow
corner on the netlist before placement, with no wire parasitics. The RTL
column gives the commit of the unit that was synthesized. Slacks are setup
slacks in picoseconds, and the register column is the worst path that
starts and ends at a flop or macro pin, which does not depend on the port
budgets.

.. list-table::
   :header-rows: 1
   :widths: 12 11 9 12 12 8 12 12

   * - Unit
     - Worst slack
     - TNS
     - Register to register
     - Standard cells
     - Macros
     - Area (um2)
     - RTL
   * - ``mpf_dep``
     - Not finished
     -
     -
     -
     -
     -
     - ``4441b3f``
   * - ``mpf_stride``
     - 364
     - 0
     - 770
     - 61,144
     - 6
     - 9,066.0
     - ``be9c2ba``
   * - ``mpf_link``
     - Not finished
     -
     -
     -
     -
     -
     - ``c061314``
   * - ``mpf_chase``
     - 530
     - 0
     - 947
     - 107,624
     - 0
     - 13,937.4
     - ``2f49e6f``
   * - ``mpf_xlat``
     - 542
     - 0
     - 1115
     - 19,821
     - 0
     - 2,798.9
     - ``74cdae5``
   * - ``mpf_req``
     - Not finished
     -
     -
     -
     -
     -
     - ``ed2bda6``
   * - ``mpf_acc``
     - 933
     - 0
     - 1617
     - 26,360
     - 0
     - 3,459.4
     - ``b5d23c2``
   * - ``mpf_regs``
     - 1394
     - 0
     - 1793
     - 12,586
     - 0
     - 1,840.1
     - ``b5d23c2``

The area of ``mpf_stride`` contains 1,375.9 um2 of macros. ``mpf_chase`` was
synthesized with ``SYNTH_MEMORY_MAX_BITS=8192`` given on the command line,
because of the array described in `Open items`_. None of the measured units
has a failing setup path. In each of them the worst path starts at an input
port, so it is set by the 500 ps port budgets, and the register-to-register
slack is the figure that the unit's own logic sets.

Named paths
~~~~~~~~~~~

``syn/paths.tcl`` names two loops that the unit documents single out, and
every timing report gives their worst slack when the unit is in the
netlist.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Start and end
   * - Link compare-and-update loop
     - From the bank's write-back register (``wb_entry_reg``) through the
       forward multiplexer, slot match, slot choice, beta compare and ``Q``
       update, back into ``wb_entry_reg``
   * - Dep lane bypass
     - From the dependence table (``dt_chain0_reg``, ``dt_chain1_reg``) and
       the lane fields of the input register, through the producer search
       across lanes and the selection network, into the table

Neither loop has a measured slack yet, because the ``mpf_link`` and
``mpf_dep`` runs had not finished. The combinational part of the link loop
was measured alone with ``make synth-unit UNIT=link_update`` (RTL
``f48f4f0``). The worst path from ``slots`` to ``slots_next`` of
``mpf_link_update`` has 223 ps of slack between the 500 ps port budgets,
which is 1,277 ps of logic. The loop adds to this the clock-to-q of
``wb_entry_reg``, the forward and write-data multiplexers and the setup
time.

The selection network of the lane bypass was measured the same way with
``make synth-unit UNIT=dep_select`` (RTL ``cce8d9a``, 29,363 cells). Its
worst path, from the items to the second youngest chain (``second``), has
399 ps of slack between the port budgets, which is 1,101 ps of logic. The
full bypass adds the table read multiplexers ahead of it and the table write
after it.

Open items
----------

Two arrays that are not RAMs, in three instances, are inferred as memories
of more than 4,096 bits, so the stock flow stops on ``mpf_link``,
``mpf_chase`` and ``mpf_top`` until the RTL is changed. They are meant as flops (two writes per
cycle, or one word per tracker entry), and with the limit raised they are
mapped to flops.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Array
     - Words x bits
     - Instances
   * - ``mpf_link_queue``, ``data_reg``
     - 32 x 181
     - Two, one per bank queue
   * - ``mpf_chase``, ``slot_beta_reg``
     - 32 x 192
     - One

The fakeregfile macros have a write mask (``wmask_in``), which
``mpf_ram_1r1w_asap7`` leaves unconnected. It must be tied so that every bit
is written before the block is laid out.

Not run
-------

The following were not run or did not finish.

* ``make synth`` on ``mpf_top``. With the stock configuration it stops at
  the memory limit (see `Open items`_). With ``SYNTH_MEMORY_MAX_BITS=8192``
  it reached the ABC mapping step with 508,882 gates and was stopped there,
  because ABC would not have finished in the time available. There are no
  whole-design figures.
* ``make synth-unit`` for ``dep``, ``link`` and ``req``. Each ran for over
  20 minutes of CPU time in the flow's ABC mapping step without finishing
  (``mpf_req`` for over 55 minutes on 29,480 gates).
* ``make pnr`` for any unit. No layout, hold slack at the fast corner or
  routed timing exists.
* Hold analysis of the synthesized netlists and simulation of a netlist.
