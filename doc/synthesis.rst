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
     - Lays out the runs of `Layout`_ one after another, each at its size,
       through route and the flow's final report, then runs
       ``make pnr-check`` on each. A run whose layout fails does not stop
       the others, and the target fails at the end.
   * - ``make pnr-unit UNIT=<unit>``
     - Lays out one unit at its size in `Layout`_, or at the size given by
       ``PNR_SIZE=full`` or ``PNR_SIZE=reduced``, then runs
       ``make pnr-check`` on it.
   * - ``make pnr-synth UNIT=<unit>``
     - Runs only the synthesis step of that layout and prints the unit's
       cell count, macros and area at its layout size.
   * - ``make pnr-check PNR_TOP=mpf_<unit>``
     - Reads the reports of the last layout of that unit at its size (or
       ``PNR_SIZE``) and prints its figures and verdict (`Layout`_).

Synthesis reads every ``rtl/mpf_*.v`` with the slang front end and
``MPF_ASAP7`` defined. The make variable ``SMALL=1`` adds ``MPF_SMALL`` and
``LAYOUT=1`` adds ``MPF_LAYOUT`` (`Reduced configuration`_).
``SYNTH_ARGS = -noabc`` leaves technology mapping to the flow's own ABC pass,
and ``ADDER_MAP_FILE`` is empty so that ABC maps adders instead of the
platform's full-adder chains.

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

In a unit run the same port delays apply to the unit's ports, but those
ports face flops of other units on the same clock tree. Once the unit's own
clock is propagated, its flops see the tree's insertion delay, while a port
delay measured from an ideal clock edge gives the launching flop none, so
every input-to-flop path would need that delay in hold buffers. The layout
targets therefore set ``MPF_IO_LATENCY`` (``PNR_IO_LATENCY`` in
``syn/syn.mk``, 150 ps), which the SDC adds to every input delay and takes
from every output delay. The latency is applied to the delays as numbers,
because the flow propagates every clock after clock tree synthesis, a virtual
clock included, and a latency set on a clock would be lost. The ``mpf_acc``
layout of this release built a four-level tree with 155 ps of insertion
delay at its flops at the fast corner, where hold is checked, and the tree of
the whole block is deeper, so 150 ps does not credit a port with more
latency than its launching flop has. ``make synth`` and ``make synth-unit``
do not set it, and ``mpf_top`` is always timed with the delays in the table.
The unit figures remain a guide, and only the ``mpf_top`` run times the
block as it is integrated.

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
``SYNTH_HIERARCHICAL=1``, now the setting of ``syn/config.mk``. Figures
marked not read were not taken from that run's report.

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
   * - ``mpf_link_ob``
     - +264
     - 0
     - +1,169
     - 32,674
     - 0
     - 4,034.6
     - ``4a7534a``
   * - ``mpf_chase``
     - +261
     - 0
     - +272
     - 136,353
     - 10
     - 17,880.0
     - ``d5a6e26``
   * - ``mpf_xlat``
     - +448
     - 0
     - not read
     - 20,984
     - 0
     - not read
     - ``686ce22``
   * - ``mpf_req`` (H)
     - +778
     - 0
     - +1,325
     - 46,910
     - 0
     - not read
     - ``5692ba4``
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
     - +183
     - 0
     - +183
     - 800,269
     - 70
     - 117,421.8
     - ``e32e9ca``
   * - ``mpf_top`` (H)
     - +121
     - 0
     - +121
     - 794,414
     - 70
     - 117,267.3
     - ``7d1a6b9``

The last ``mpf_top`` row is the RTL of this release (no RTL or constraint
file changed after ``7d1a6b9``), and the row above it the RTL of the
previous release. Neither has a failing path. The run of this release took
37 minutes, 34 of them in Yosys, with a peak of 2.3 GB, beside two layout
runs. The ``mpf_regs`` figures are for 40 counters, before counters 40 to
44 were added. The unit rows of ``mpf_link_ob``, ``mpf_xlat`` and
``mpf_req`` are of this release's changes to those modules, the other unit
rows of earlier RTL.

The 20 worst endpoints of this release are all in the observation buffer of
``mpf_link``, from the stored producer hashes (``u_ob.prod_hash_reg``)
through the buffer's write decision into its expiry count, age order, lane
and entry registers.

.. list-table:: 20 worst endpoints of ``make synth`` at ``7d1a6b9``, all in ``u_link.u_ob``
   :header-rows: 1
   :widths: 15 85

   * - Slack (ps)
     - Start and end
   * - +121
     - ``prod_hash_reg[0][80]`` to ``expire_reg[1]``
   * - +134 (10 endpoints)
     - ``prod_hash_reg[0][80]`` to ``order_reg`` and ``lane_reg[9]``
   * - +142 (9 endpoints)
     - ``prod_hash_reg[0][80]`` to ``cons_hash_reg[1]`` and
       ``prod_stamp_reg[1]``

Named paths
~~~~~~~~~~~

``syn/paths.tcl`` names two loops that the unit documents single out.

.. list-table::
   :header-rows: 1
   :widths: 26 34 20 20

   * - Path
     - Start and end
     - Unit run
     - ``mpf_top`` run (``e32e9ca``, ``7d1a6b9``)
   * - Link compare-and-update loop
     - From the bank's write-back register (``wb_entry_reg``) through the
       forward multiplexer, slot match, slot choice, beta compare and ``Q``
       update, back into ``wb_entry_reg``
     - +1,166 (``61dec99``)
     - +1,110, +1,070
   * - Dep lane bypass
     - From the dependence table (``dt_chain0_reg``, ``dt_chain1_reg``) and
       the lane fields of the input register, through the producer search
       across lanes and the selection network, into the table
     - +834 (``837e6a9``)
     - +839, +854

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

Two defines in ``rtl/mpf_defs.vh`` shrink the tables listed below and leave
every other define alone, so the ports of each unit keep their full widths
except for the fields that carry a table index. ``MPF_SMALL`` sets the sizes
of the formal proofs and of the netlist tests (``make gls-synth``,
``verification.rst``). ``MPF_LAYOUT`` sets the sizes of the reduced unit
layouts. It defines ``MPF_SMALL`` and differs from it only in the link
table, which keeps 64 entries per bank. At 4 entries of 957 bits a bank is
3,828 bits, under the 4,096-bit limit of the RAM wrapper, and would be built
from flops. At 64 entries it is built from 15 ``fakeregfile_64x64`` macros,
30 in the unit, so that macro placement, the halos, the macro power grid
and the macro pin access are laid out on the unit that carries the macros
at full size. The 64x64 tile has the width and the 64-bit data pins of the
128x64 tile of the full-size table.

The link sizes are kept out of ``MPF_SMALL`` on purpose. ``make gls-synth``
synthesizes ``mpf_top`` with ``MPF_SMALL`` and fails on a netlist that
contains a RAM macro, and the 13 tests of ``make gls-test`` were chosen as
those whose working set fits the ``MPF_SMALL`` tables. The proofs of
``make formal`` do not read the link table sizes, and stay as they were.

The chase payload is 16 words of 208 bits (3,328 bits) at the reduced size,
also under the limit, and the wrapper's smallest tile holds 32 words, so the
reduced ``mpf_chase`` holds its payload in flops and has no macro. The link
and stride tags widen as their indexes narrow, so that index and tag
together cover the same hash bits at every size.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Define
     - Full
     - ``MPF_SMALL``
     - ``MPF_LAYOUT``
   * - ``MPF_LINK_ENTRIES``
     - 512
     - 8
     - 128
   * - ``MPF_LINK_BANK_ENTRIES``
     - 256
     - 4
     - 64
   * - ``MPF_LINK_IDX_W``
     - 9
     - 3
     - 7
   * - ``MPF_LINK_BANK_IDX_W``
     - 8
     - 2
     - 6
   * - ``MPF_LINK_TAG_W``
     - 7
     - 13
     - 9
   * - ``MPF_LINK_QUEUE_DEPTH``
     - 32
     - 8
     - 8
   * - ``MPF_LINK_QUEUE_PTR_W``
     - 5
     - 3
     - 3
   * - ``MPF_CSEL_ENTRIES``
     - 256
     - 32
     - 32
   * - ``MPF_CSEL_IDX_W``
     - 8
     - 5
     - 5
   * - ``MPF_STRIDE_SETS``
     - 64
     - 4
     - 4
   * - ``MPF_STRIDE_SET_W``
     - 6
     - 2
     - 2
   * - ``MPF_STRIDE_TAG_W``
     - 10
     - 14
     - 14
   * - ``MPF_CHASE_ENTRIES``
     - 32
     - 16
     - 16
   * - ``MPF_CHASE_IDX_W``
     - 5
     - 4
     - 4
   * - ``MPF_UTLB_ENTRIES``
     - 16
     - 4
     - 4
   * - ``MPF_FILTER_ENTRIES``
     - 64
     - 16
     - 16
   * - ``MPF_FILTER_IDX_W``
     - 6
     - 4
     - 4
   * - ``MPF_ACC_ENTRIES``
     - 64
     - 16
     - 16

Layout
------

The whole block is far above what the stock flow can route in a session on
the build machine (about 30,000 cells an hour with four threads, and about
18 GB of memory at 60,000 cells), so it is laid out in runs of at most about
50,000 standard cells. Each run is a separate run of the stock flow with the
same ``syn/config.mk`` and ``syn/constraints.sdc`` and four threads
(``PNR_CORES``, passed as ``NUM_CORES``). A unit under that size is laid out
whole, at full size or at the ``MPF_LAYOUT`` sizes (``LAYOUT=1``) as the
table in ``syn/syn.mk`` sets. ``mpf_link`` and ``mpf_chase`` are above it
even at the ``MPF_LAYOUT`` sizes, so they are laid out as their submodules.
Every run goes through floorplan, placement, clock tree synthesis, global
and detailed route and the flow's final report, and writes under
``build/syn/pnr/{logs,reports,results}/asap7/mpf_<run>/<size>/``, so that no
run overwrites another. ``make pnr`` runs the list ``PNR_UNITS`` in the
order of the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 12 40 30

   * - Run
     - Size
     - Modules it contains
     - Macros in the layout
   * - ``mpf_acc``
     - full
     - ``mpf_acc``
     - none
   * - ``mpf_xlat``
     - full
     - ``mpf_xlat``, ``mpf_xlat_arb``, ``mpf_xlat_check``,
       ``mpf_xlat_missq``, ``mpf_xlat_queue``, ``mpf_xlat_utlb``
     - none
   * - ``mpf_req``
     - reduced
     - ``mpf_req``, ``mpf_req_filter``
     - none
   * - ``mpf_stride``
     - reduced
     - ``mpf_stride`` and its five ``mpf_stride_*`` submodules
     - none
   * - ``mpf_dep``
     - reduced
     - ``mpf_dep``, ``mpf_dep_decode``, ``mpf_dep_order``,
       ``mpf_dep_select``, ``mpf_pc_hash``
     - none
   * - ``mpf_regs``
     - full
     - ``mpf_regs``
     - none
   * - ``mpf_link_bank``
     - reduced
     - ``mpf_link_bank``, ``mpf_link_beta``, ``mpf_link_flip``,
       ``mpf_link_out``, ``mpf_link_select``, ``mpf_link_update``,
       ``mpf_link_add``, ``mpf_link_sumeq``, ``mpf_link_direct``,
       ``mpf_ram_1r1w``, ``mpf_ram_1r1w_asap7``
     - 15 ``fakeregfile_64x64``
   * - ``mpf_link_ob``
     - reduced
     - ``mpf_link_ob``
     - none
   * - ``mpf_link_queue``
     - reduced
     - ``mpf_link_queue``
     - none
   * - ``mpf_link_count``
     - full
     - ``mpf_link_count``
     - none
   * - ``mpf_chase_walk``
     - reduced
     - ``mpf_chase_walk``
     - none
   * - ``mpf_chase_alloc``, ``mpf_chase_engine``, ``mpf_chase_pick``,
       ``mpf_chase_report``
     - reduced
     - each its own module, ``mpf_chase_event`` inside ``mpf_chase_report``
     - none

``mpf_link``, ``mpf_chase`` and ``mpf_top`` themselves are in no run. The
top of ``mpf_link`` holds little beyond its submodules, but ``mpf_chase``
holds the entry state and the two payload arrays in flops (the arrays alone
are 35,972 cells at 16 entries), so it needs a layout size of its own or the stock
flow's hierarchical build (``BLOCKS``), with its submodules hardened first.
Neither is set up.

Synthesis keeps the module hierarchy as in ``make synth``, and OpenROAD
links the netlist flat. The floorplan uses 40% core utilization, a square
core with a 2 um margin, a placement density of 0.55 and a 2 um halo around
each macro. The detailed router writes a violation report after every
iteration (``5_route_drc.rpt-<iteration>``), so that a run that stops
converging shows which layers and places hold its violations.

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

The figures of a unit that was laid out are those printed by
``make pnr-check``, with slacks in picoseconds at 2500 ps and parasitics
extracted from the routed layout. For a unit that was not laid out, the
cells, macros and area are those of the flow's synthesis step at the unit's
layout size (``make pnr-synth UNIT=<unit>``), before placement and repair,
or of ``make synth-unit`` where that is said. The commit is the one laid
out. The RTL of ``mpf_acc``, ``mpf_stride`` and ``mpf_xlat`` at those
commits is the RTL of this release, and the ``mpf_regs`` RTL differs from
this release only in the number of counters that its run at ``e9413be``
had (40).

.. list-table::
   :header-rows: 1
   :widths: 9 6 7 7 5 7 6 6 6 6 6 6 6 7 10

   * - Unit
     - Size
     - Commit
     - Standard cells
     - Macros
     - Area (um2)
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Unrouted nets
     - Router DRC
     - Runtime
     - ``make pnr-check``
   * - ``mpf_regs``
     - full
     - ``e9413be``
     - 17,154
     - 0
     - 2,321.0
     - 44.0%
     - +1,100.9
     - +32.8
     - +1,404.6
     - +27.2
     - 0
     - 0
     - 2 h 9 min
     - PASS
   * - ``mpf_acc``
     - full
     - ``2b8a8d3``
     - 27,790
     - 0
     - 3,672.0
     - 40.0%
     - +680.3
     - +55.0
     - +1,102.2
     - +17.5
     - 0
     - 0
     - 1 h 13 min
     - PASS
   * - ``mpf_stride``
     - reduced
     - ``83602bf``
     - 39,928
     - 0
     - 4,958.0
     - 40.0%
     - +376.1
     - +40.7
     - +1,200.5
     - +16.1
     - 0
     - 0
     - 1 h 32 min
     - PASS
   * - ``mpf_xlat``
     - full
     - ``fe694e8``
     - 21,512
     - 0
     - 3,026.0
     - 41.0%
     - +166.2
     - +53.8
     - +895.1
     - +0.3
     - 0
     - 0
     - 42 min
     - PASS
   * - ``mpf_chase_alloc``
     - reduced
     - ``d338c52``
     - 1,121
     - 0
     - 122.0
     - 49.0%
     - +941.3
     - +114.4
     - +1,252.0
     - +69.3
     - 0
     - 0
     - 2 min
     - PASS
   * - ``mpf_chase_pick``
     - reduced
     - ``0766094``
     - 227
     - 0
     - 19.0
     - 52.0%
     - +1,065.9
     - +103.1
     - +1,295.7
     - +18.8
     - 0
     - 0
     - 2 min
     - PASS
   * - ``mpf_chase_report``
     - reduced
     - ``0766094``
     - 7,791
     - 0
     - 910.0
     - 46.0%
     - +1,179.8
     - +104.2
     - +1,396.0
     - +12.8
     - 0
     - 0
     - 16 min
     - PASS
   * - ``mpf_link_count``
     - full
     - ``0766094``
     - 198
     - 0
     - 22.0
     - 50.0%
     - +1,463.3
     - +145.1
     - +1,806.6
     - +17.3
     - 0
     - 0
     - 2 min
     - PASS
   * - ``mpf_link_queue``
     - reduced
     - ``d338c52``
     - 13,453
     - 0
     - 1,937.0
     - 40.0%
     - +824.7
     - +84.5
     - +1,280.4
     - +1.9
     - 0
     - 0
     - 38 min
     - PASS
   * - ``mpf_chase_engine``
     - reduced
     - ``0766094``
     - 9,750
     - 0
     - 1,207.0
     - 43.0%
     - +1,172.5
     - +94.6
     - +1,441.5
     - +4.3
     - 0
     - 0
     - 18 min
     - PASS
   * - ``mpf_req``
     - reduced
     - ``5692ba4``
     - 46,910 (``make synth-unit``, full size)
     - 0
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run, for want of time
   * - ``mpf_dep``
     - reduced
     - ``9704ba5``
     - 48,279 (synthesis)
     - 0
     - 6,206.0 (synthesis)
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run, for want of time
   * - ``mpf_link``
     - reduced
     - ``9704ba5``
     - 139,362 (synthesis)
     - 30
     - 25,374.8 (synthesis)
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run, 3.5 times the cell limit
   * - ``mpf_chase``
     - reduced
     - ``9704ba5``
     - 108,632 (synthesis)
     - 0
     - 14,149.0 (synthesis)
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run, 2.7 times the cell limit

The runs of ``mpf_acc``, ``mpf_stride`` and ``mpf_xlat`` were made by
``make pnr-unit`` with four threads, at most two at a time beside a
whole-design synthesis and simulations on an eight-core machine. Their
detailed routes converged as below.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Iteration
     - ``mpf_acc`` violations after it
     - ``mpf_stride``
     - ``mpf_xlat``
   * - 0
     - 5,354
     - 9,561
     - 4,375
   * - 1
     - 821
     - 2,050
     - 726
   * - 2
     - 409
     - 1,405
     - 431
   * - 3
     - 2
     - 13
     - 20
   * - 4
     - 1
     - 1
     - 0
   * - 5, 6
     - 1, 0
     - 1, 0
     -

``mpf_xlat`` converged in its fifth iteration with 20 violations after the
fourth. An earlier run of it was stopped in its third iteration with 901
violations, so its stall was the stop, not the router.

The first runs of the chase and link submodules (``d338c52``) routed
cleanly but ended short of hold at the fast corner: ``mpf_chase_engine`` by
19.2 ps, ``mpf_chase_report`` by 11.0 ps, ``mpf_chase_pick`` by 4.1 ps and
``mpf_link_count`` by 1.4 ps, all on paths from input ports. The hold repair
runs before detailed route, and the routed parasitics took the last
picoseconds. ``syn/config.mk`` now repairs hold with a margin of 25 ps
(``HOLD_SLACK_MARGIN``), and the second runs above (``0766094``) pass. The
runs of ``mpf_acc``, ``mpf_stride``, ``mpf_xlat``, ``mpf_chase_alloc`` and
``mpf_link_queue`` were made before the margin was set and pass without it.

Three units are above the 40,000-cell limit even at the ``MPF_LAYOUT``
sizes, because their cells are in datapaths that no table size reaches.

* ``mpf_link`` has 139,362 cells and 30 macros. The link table itself is in
  the macros, so the table depth barely changes the count. Each bank has
  23,932 or 24,468 cells of pipeline around the 957-bit entry, 15,633 or
  14,539 in the entry update and 4,563 or 4,447 in the direct candidate
  buffer. The two op queues have 9,967 cells each at a depth of 8, the
  16-entry observation buffer 27,365 and the unit top 4,447.
* ``mpf_chase`` has 108,632 cells. The two payload arrays of 16 words are
  35,972 of them in flops, and the entry state, selection and engine the
  other 72,660. The full-size unit, with 32 entries and its payload in
  macros, has 100,206 (`Results`_).
* ``mpf_dep`` has 48,279 cells with the 32-entry chain-select table, against
  50,036 at full size, because the dependence table of ``x1`` to ``x31``
  does not shrink.

The link layout with its macros therefore needs either a narrower link
entry in a layout-only configuration (fewer slots or alphas, which changes
the entry format) or a unit split in the RTL, and neither was made here.

Not run
-------

* A layout of ``mpf_top`` as a whole, at any size, and of ``mpf_link`` and
  ``mpf_chase`` as units (`Layout`_).
* ``make pnr-unit`` for ``mpf_req``, ``mpf_dep``, ``mpf_link_bank``,
  ``mpf_link_ob`` and ``mpf_chase_walk``, for want of time.
* ``make pnr`` as one target. Its runs were made one at a time with
  ``make pnr-unit``, which runs the same steps.
* Simulation of a routed netlist. The synthesized netlist at the reduced
  sizes is simulated by ``make gls-test`` and ``make gls-reset``
  (``verification.rst``).
* ``make gls-synth``, ``make gls-test`` and ``make gls-reset`` of this
  release. The reset bench drives the new ``rst_por_n`` with ``rst_n`` but
  was not run, and the figures in ``verification.rst`` are of the previous
  release's netlist.
