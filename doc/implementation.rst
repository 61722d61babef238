=========================================
Opunake-TMR Synthesis and Timing Results
=========================================

1. Flow
=======

Both builds of ``opk_tmr_top`` are synthesized to the ASAP7 standard cells at
the slow corner and timed with OpenSTA at the reference clock of 400 MHz
(2,500 ps). The flow is run by ``make synth`` from ``syn/synth.mk``, which
writes its output under ``build/synth/<build>``. The target is not part of
``make ci``. Placement and routing were not run, so every figure here is a
pre-layout figure with ideal clocks and no wire load.

1.1 Steps
---------

The steps below are carried out once per build.

.. list-table::
   :header-rows: 1
   :widths: 6 24 70

   * - Step
     - Tool and file
     - Action
   * - 1
     - Yosys ``read_slang``, ``syn/synth.tcl``
     - Reads the file list of the build with ``-D OPK_ASAP7 -D SYNTHESIS``.
       The Liberty cells and the register file macro are read first as black
       boxes.
   * - 2
     - Yosys ``synth -run :fine``
     - Coarse synthesis. The eight units and every ``opk_ram_1r1w`` keep their
       own module, and everything below them is flattened into the unit. The
       word-level design is written to ``coarse.json`` for the array check.
   * - 3
     - Yosys ``synth -run fine:check``, ``clockgate``
     - Fine synthesis with the Kogge-Stone carry map of the flow. Every group
       of four or more flops that share a clock and an enable is moved behind
       one ``ICGx1_ASAP7_75t_R`` (``SE`` tied low).
   * - 4
     - Yosys ``dfflibmap``, ``abc``
     - Flops are mapped to the SEQ library and logic to the AO, OA, SIMPLE and
       INVBUF libraries with the speed script of the flow, a delay target of
       2,500 ps and the platform's don't-use list.
   * - 5
     - OpenSTA, ``syn/sta.tcl``, ``syn/opk_tmr.sdc``
     - Setup and hold on the hierarchical netlist. Recovery and removal are
       not checked before placement (section 2).
   * - 6
     - ``syn/flop_table.py``
     - Cell, flop and clock gate counts per unit, the array check and the
       result lines.

Groups of fewer than four enabled flops keep their hold multiplexer, because an
``ICGx1`` (0.262 um2) has nearly the area of a ``DFFHQNx1`` (0.292 um2). Keeping
the unit boundaries costs some optimization across them, so the cell counts are
slightly above those of a flat run.

1.2 Libraries
-------------

The following libraries of the ASAP7 platform are used. All are read from
``$FLOW_HOME/platforms/asap7/lib/NLDM`` and none is copied into the
repository.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Library
     - Use
   * - ``asap7sc7p5t_{AO,OA,SIMPLE}_RVT_SS_nldm_211120``
     - Logic, slow corner (0.63 V, 100 C)
   * - ``asap7sc7p5t_INVBUF_RVT_SS_nldm_220122``
     - Inverters and buffers, slow corner
   * - ``asap7sc7p5t_SEQ_RVT_SS_nldm_220123``
     - Flops and ``ICGx1_ASAP7_75t_R``, slow corner
   * - ``fakeregfile_128x64``
     - Register file macro, one read and one write port

1.3 Wrappers
------------

The pins of both wrappers were checked against the LEF and Liberty views of the
platform. ``opk_clock_gate`` matches ``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA``,
``SE``, ``GCLK``) and was left unchanged. It is not instantiated in the
current RTL.

``opk_ram_1r1w`` instantiated ``fakeregfile_128x72``, which the platform does
not contain, so the large build failed to elaborate with ``OPK_ASAP7``. The
wrapper now splits the word over 64-bit slices of ``fakeregfile_128x64``, with
the pin names of the Liberty view. A 128 x 72 shadow bank takes two macros, and
56 of the 128 columns of the second macro are written as zero. Depths above 128
stop elaboration. The Liberty view does not state the polarity of ``wen_in`` and
``wmask_in``. Both are driven active high, which has not been checked against a
model of the macro, because the platform's Verilog model has a different,
single-port pin list.

2. Constraints
==============

The constraints in ``syn/opk_tmr.sdc`` are listed below. Times are in
picoseconds, the unit of the ASAP7 libraries.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk_i``
     - 2,500 ps
     - Reference clock of 400 MHz. No uncertainty is set.
   * - Input and output delay, ``-max``
     - 750 ps
     - The cores, the interconnect and the APB master are taken to spend 30%
       of the period in their own logic and wiring, which leaves 70% inside the
       block.
   * - Input delay, ``-min``
     - 68 ps
     - Clock-to-QN of the launching ``DFFHQNx1_ASAP7_75t_R``, the smallest
       entry of its slow-corner table (68.9 ps at 5 ps clock slew and
       0.72 fF), rounded down, plus a wire of 0 ps before layout.
   * - Output delay, ``-min``
     - -17 ps
     - Hold time on D of a capturing ``DFFHQNx1_ASAP7_75t_R``, 16.6 ps at 5 ps
       slews in its slow-corner table, rounded up.
   * - Driving cell
     - ``BUFx2_ASAP7_75t_R``
     - Same as the platform's setting for ``abc``. Its delay is added to the
       input delays.
   * - Output load
     - 3.898 fF
     - Four ``BUFx2`` inputs, the platform's setting for ``abc``.

The delays apply to every port except ``clk_i``. The timing exceptions are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Exception
     - Reason
   * - False path from ``core_qacceptn_i``, ``core_qdeny_i`` and
       ``core_qactive_i``
     - The Q-Channel inputs are asynchronous to ``clk_i`` and enter through
       the two-flop synchronizer ``opk_sync``, so their first flop has no clock
       relation to time.
   * - Recovery and removal not checked (``syn/sta.tcl``)
     - Before placement, data pins only are timed. ``rst_ni`` reaches every
       asynchronous reset pin as one unbuffered net until layout builds its
       tree, so its recovery and removal figures describe the missing tree and
       not the design. The setting belongs to the pre-layout analysis and is
       not part of the SDC.

No multicycle path is set.

3. Results per build
====================

The following table gives the results measured by ``make synth``. A cell count
includes flops, clock gates and macros. Area is the Liberty cell area reported
by Yosys. Recovery and removal are not checked before placement (section 2).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Large
     - Small
   * - Cells
     - 254,265
     - 140,413
   * - Flops
     - 44,740
     - 24,465
   * - Clock gates (``ICGx1``)
     - 618
     - 572
   * - Flops behind a clock gate
     - 43,539 (97.3%)
     - 23,304 (95.3%)
   * - ``fakeregfile_128x64`` macros
     - 4
     - 0
   * - Cell area
     - 34,345 um2
     - 18,450 um2
   * - Worst setup slack, register and port paths
     - +173.3 ps
     - +478.6 ps
   * - Worst hold slack, register and port paths
     - +51.3 ps
     - +61.1 ps
   * - Failing setup or hold endpoints
     - 0
     - 0

The worst hold path of both builds runs between two flops of
``u_shadow_state``. With the minimum input delay of section 2, no input path
is the worst hold path. The two builds were synthesized at once on a machine
shared with other jobs, and Yosys took more than an hour for the large build.

4. Flops per unit
=================

The flops of each unit instance are given below for the large build. A flop is
counted as gated when its clock comes from an ``ICGx1``, so it is loaded only in
a cycle in which its enable (a valid beat or a register write) is asserted. The
top-level flops are the Q-Channel synchronizer and three mode registers.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 12 14 12

   * - Instance
     - Cells
     - Flops
     - ICGs
     - Gated
     - Macros
   * - ``u_input_dist``
     - 13,359
     - 1,951
     - 58
     - 99.0%
     - 0
   * - ``u_retire_align``
     - 90,365
     - 21,604
     - 113
     - 98.8%
     - 0
   * - ``u_wb_voter``
     - 24,073
     - 475
     - 4
     - 99.6%
     - 0
   * - ``u_bus_voter``
     - 93,663
     - 16,261
     - 253
     - 94.9%
     - 0
   * - ``u_shadow_state``
     - 21,325
     - 3,083
     - 110
     - 99.4%
     - 4
   * - ``u_shadow_state.g_bank[0].u_ram``
     - 4
     - 0
     - 0
     - n/a
     - 2
   * - ``u_shadow_state.g_bank[1].u_ram``
     - 4
     - 0
     - 0
     - n/a
     - 2
   * - ``u_fault_class``
     - 6,624
     - 693
     - 36
     - 97.3%
     - 0
   * - ``u_cfg_regs``
     - 1,595
     - 190
     - 11
     - 93.7%
     - 0
   * - ``u_err_sig``
     - 3,206
     - 467
     - 33
     - 94.6%
     - 0
   * - Top level
     - 55
     - 16
     - 0
     - 0%
     - 0

The same counts for the small build follow. Its shadow bank (64 x 39, 2,496
bits) is below the macro threshold and is built from flops.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 12 14 12

   * - Instance
     - Cells
     - Flops
     - ICGs
     - Gated
     - Macros
   * - ``u_input_dist``
     - 8,518
     - 1,183
     - 58
     - 98.4%
     - 0
   * - ``u_retire_align``
     - 29,758
     - 6,388
     - 65
     - 96.6%
     - 0
   * - ``u_wb_voter``
     - 7,726
     - 142
     - 2
     - 99.3%
     - 0
   * - ``u_bus_voter``
     - 66,944
     - 11,564
     - 237
     - 92.8%
     - 0
   * - ``u_shadow_state``
     - 16,863
     - 3,928
     - 136
     - 99.4%
     - 0
   * - ``u_shadow_state.g_bank[0].u_ram``
     - 7,942
     - 2,535
     - 65
     - 100%
     - 0
   * - ``u_fault_class``
     - 6,200
     - 606
     - 32
     - 97.0%
     - 0
   * - ``u_cfg_regs``
     - 1,430
     - 190
     - 11
     - 93.7%
     - 0
   * - ``u_err_sig``
     - 2,919
     - 448
     - 31
     - 95.1%
     - 0
   * - Top level
     - 55
     - 16
     - 0
     - 0%
     - 0

The rows of a RAM wrapper are part of the ``u_shadow_state`` row above them.

5. Arrays above 4,096 bits
==========================

Every register array of more than 4,096 bits must be a macro. The check counts
the flop bits of each register in ``coarse.json``, with the generate copies of
one register taken as one array. The arrays above the limit are listed below.

.. list-table::
   :header-rows: 1
   :widths: 46 14 14 26

   * - Array
     - Large
     - Small
     - Built as
   * - ``u_retire_align`` copy storage (``g_core[].g_slot[].g_lane[].entry_q``)
     - 21,120
     - 5,952
     - Flops, limit not met
   * - ``u_bus_voter.u_w_lane.slot_q``
     - 9,280
     - 4,672
     - Flops, limit not met
   * - ``u_bus_voter.u_ar_lane.slot_q``
     - 4,416
     - below limit
     - Flops, limit not met in the large build
   * - ``u_bus_voter.u_aw_lane.slot_q``
     - 4,416
     - below limit
     - Flops, limit not met in the large build
   * - ``u_shadow_state.g_bank[].u_ram`` (128 x 72 each)
     - 9,216 each
     - 2,496 each
     - Two ``fakeregfile_128x64`` per bank in the large build, flops in the
       small build

The store-hold buffer is not in the current RTL, so its size could not be
checked.

6. Worst setup paths
====================

The ten worst register paths of the large build, one per endpoint, all start at
``u_cfg_regs/ctrl_q[39]`` and end at ``u_retire_align/forward_q[*]`` or
``u_retire_align/decided_q[*]``. They pass from ``u_cfg_regs`` into
``u_retire_align``, through ``u_wb_voter`` and back into ``u_retire_align``.
The table below gives the worst of each endpoint group. Depth is the number of
cells after the launching flop.

.. list-table::
   :header-rows: 1
   :widths: 12 10 34 44

   * - Slack
     - Depth
     - Start
     - End
   * - +173.3 ps
     - 50
     - ``u_cfg_regs/ctrl_q[39]``
     - ``u_retire_align/forward_q[5]`` (also ``[7]``, ``[0:3]``)
   * - +210.6 ps
     - 48
     - ``u_cfg_regs/ctrl_q[39]``
     - ``u_retire_align/decided_q[5]`` (also ``[7]``, ``[1:2]``)

The ten worst register paths of the small build start at the Q-Channel
synchronizer output ``u_qch_sync.sync_q[0]`` at the top level and take the same
route through ``u_retire_align`` and ``u_wb_voter``.

.. list-table::
   :header-rows: 1
   :widths: 12 10 34 44

   * - Slack
     - Depth
     - Start
     - End
   * - +478.6 ps
     - 44
     - ``u_qch_sync.sync_q[0]``
     - ``u_retire_align/forward_q[6]`` (also ``[0:5]``, ``[7:9]``)

The full paths are in ``setup_paths.rpt`` of each build. No register or port
path fails at 2,500 ps, but the margin of the large build (7% of the period) is
before any wire delay, clock skew or uncertainty.

7. Unmet items and limits
=========================

The following items are open. The array limit is printed as a
``RESULT ... FAIL`` line by ``make synth``, which therefore exits with an
error.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Finding
   * - Array limit
     - The retire aligner copy storage and the W, AR and AW slot arrays of the
       bus voter are flops above 4,096 bits (section 5). Mapping them to a
       macro needs a change of the RTL.
   * - Recovery on ``rst_ni``
     - Not checked before placement. ``rst_ni`` drives every asynchronous
       reset pin as one unbuffered net until layout builds its tree, so
       recovery and removal are left to the timing after layout, which has
       not been run.
   * - Hold at inputs
     - Met at the slow corner against a minimum input delay of 68 ps, the
       clock-to-QN of the launching flop (section 2). With a minimum input
       delay of 0 ps, 31 inputs failed hold by up to 14.7 ps.
   * - Macro pin polarity
     - The active-high use of ``wen_in`` and ``wmask_in`` is an assumption
       (section 1.3).
   * - Corners
     - Only the slow corner was analysed. Hold at the fast corner was not run.
   * - Place and route
     - Not run. No figure here includes wire delay, clock tree skew or
       placement.
