=========================================
Opunake-TMR Synthesis and Timing Results
=========================================

1. Flow
=======

Both builds of ``opk_tmr_top`` are synthesized to the ASAP7 standard cells at
the slow corner and timed with OpenSTA at the reference clock of 400 MHz
(2,500 ps). The flow is run by ``make synth`` from ``syn/synth.mk``, which
writes its output under ``build/synth/<build>``. The target is not part of
``make ci``. The figures of sections 1 to 10 are pre-layout figures with
ideal clocks and no wire load, and section 11 gives the layout of the units of
the small build.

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
     - Coarse synthesis. The eleven units, every ``opk_ram_1r1w`` and the
       parts of the three sequence units listed in section 4 keep their own
       module, and everything else below a unit is flattened into it. The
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
     - Cell, flop, clock gate and area figures per unit, the array check
       and the result lines.
   * - 7
     - OpenSTA, ``syn/rollback_paths.tcl``
     - Worst path of each path group of the rollback unit, run separately by
       ``make synth_paths`` (section 9.5).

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
``SE``, ``GCLK``) and was left unchanged. Every clock gate of the RTL is an
instance of it.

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

The following table gives the results measured by ``make synth`` on RTL
revision ff391b4, the shipped RTL, with the load enables and group gates of
section 10.2. A cell count includes flops, clock gates and macros. Area is the
Liberty cell area reported by Yosys ``stat``, macros included. Recovery and
removal are not checked before placement (section 2). Sections 4 to 6, 9.5,
10 and 11.5 describe netlists of earlier revisions, before the mends of the
rollback unit, the read merge, the classifier, the mode and power manager and
the sequence engine, and before the last two changes of the bus lanes, except
where a row names ff391b4.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Large
     - Small
   * - Cells
     - 352,692
     - 202,194
   * - Flops
     - 61,045
     - 31,718
   * - Clock gates (``ICGx1``)
     - 1,003
     - 928
   * - Flops behind a clock gate
     - 60,988 (99.9%)
     - 31,662 (99.8%)
   * - ``fakeregfile_128x64`` macros
     - 4
     - 0
   * - Cell area
     - 47,471 um2
     - 26,139 um2
   * - Worst setup slack, register and port paths
     - +101.8 ps
     - +283.5 ps
   * - Total negative setup slack
     - 0
     - 0
   * - Worst hold slack, register and port paths
     - +51.3 ps
     - +56.8 ps
   * - Failing setup endpoints
     - 0
     - 0
   * - Failing hold endpoints
     - 0
     - 0

Both builds meet setup and hold, and the array check passes with the
exceptions of section 5. The worst setup path of the large build runs from
the mode flag of the mode and power manager through the vote mask into the
delay offset of the aligner (50 cells). In the small build it runs from the
head pointer of the store-hold buffer to a clock-gate enable of the sequence
engine. The worst hold path of the large build runs from ``rd_code_q`` of
``u_shadow_state`` to the write data of a shadow-bank macro. In the small
build it runs from the input ``m_b_resp_i[1]`` straight into ``b_err_q`` of
the store-hold buffer, with no cell between, so its slack rests on the minimum
input delay of section 2.

Synthesis took 14 minutes for the small build and 26 minutes for the large
build on a machine shared with simulation and layout jobs.

4. Flops per unit
=================

The counts below are taken by ``syn/flop_table.py`` from ``netlist.json``, the
mapped netlist that Yosys writes with the hierarchy of step 2. Every cell whose
Liberty name begins with ``DFF`` is one flop and is counted in the module
instance that holds it, and logic flattened into a unit counts toward that
unit. A flop is counted as gated when its clock pin is driven by the ``GCLK``
of an ``ICGx1`` in the same module, so it is loaded only in a cycle in which
its enable (a valid beat or a register write) is asserted. Area is the Yosys
``stat`` area of each module. All figures were measured by ``make synth``.

Below a unit, the following parts keep their own module and are listed in rows
of their own:

- the store-hold buffer (``u_store_hold``), the read merge (``u_read_merge``)
  and the epoch unit (``u_epoch``) of the rollback unit,
- the state-copy walk (``u_copy``), the resume PC compare (``u_pc_cmp``), the
  core commands (``u_cores``) and the mcycle count enable (``u_cycle``) of the
  sequence engine,
- the command stage (``u_mode_cmd``), the Q-Channel phase (``u_mode_qch``) and
  the three Q-Channel controllers (``g_qch[c].u_qch_ctrl``) of the mode and
  power manager,
- the RAM wrappers (``u_ram``) of the shadow state.

The TMR faults, jobs, safe-state request and sequence fault codes of the mode
and power manager (``u_mode_fault``, ``opk_mode_fault``) have a module of their
own in the RTL. Synthesis flattens it into ``u_mode_pwr``, so its cells and
flops are counted in the unit row. The split was checked equivalent on both
builds with Yosys. The manager of the previous revision and the split one were
each read with ``read_slang``, flattened and passed through ``async2sync``, and
``equiv_make``, ``equiv_simple -seq 5`` and ``equiv_induct -seq 5`` proved all
834 ``$equiv`` cells, with the moved registers renamed to their former names
and four nets whose terms moved between the modules (``flag_change``,
``flag_may``, ``safe_may`` and ``safe_set``) left out of the match.

A part row counts the cells of its own module only. A unit row counts its own
module together with every part row that follows it. The units sit in the two
halves of the top, the vote path (``u_vote_path``) and the control part
(``u_control``), which keep their own modules. Their glue logic is counted in
the top-level row. The top-level flops are the Q-Channel synchronizer
(``u_control.u_qch_sync``), nine inputs at two stages. The following table
gives the large build.

.. list-table::
   :header-rows: 1
   :widths: 40 12 10 8 10 8 12

   * - Instance
     - Cells
     - Flops
     - ICGs
     - Gated
     - Macros
     - Area (um2)
   * - ``u_vote_path.u_input_dist``
     - 13,526
     - 1,987
     - 65
     - 100%
     - 0
     - 1,667.7
   * - ``u_vote_path.u_retire_align``
     - 90,462
     - 21,604
     - 140
     - 100%
     - 0
     - 12,893.2
   * - ``u_vote_path.u_wb_voter``
     - 24,098
     - 476
     - 4
     - 99.6%
     - 0
     - 2,395.1
   * - ``u_vote_path.u_bus_voter``
     - 94,759
     - 16,261
     - 340
     - 100%
     - 0
     - 12,086.9
   * - ``u_vote_path.u_rollback``
     - 43,769
     - 6,948
     - 81
     - 100%
     - 0
     - 5,612.9
   * - ``u_vote_path.u_rollback.u_epoch``
     - 335
     - 41
     - 4
     - 100%
     - 0
     - 44.5
   * - ``u_vote_path.u_rollback.u_read_merge``
     - 21,699
     - 2,621
     - 28
     - 100%
     - 0
     - 2,753.7
   * - ``u_vote_path.u_rollback.u_store_hold``
     - 20,976
     - 4,243
     - 42
     - 100%
     - 0
     - 2,734.3
   * - ``u_control.u_shadow_state``
     - 21,333
     - 3,083
     - 119
     - 100%
     - 4
     - 4,074.3
   * - ``u_control.u_shadow_state.g_bank[0].u_ram``
     - 4
     - 0
     - 0
     - 0.0%
     - 2
     - 550.5
   * - ``u_control.u_shadow_state.g_bank[1].u_ram``
     - 4
     - 0
     - 0
     - 0.0%
     - 2
     - 550.5
   * - ``u_control.u_resync``
     - 1,919
     - 289
     - 13
     - 99.0%
     - 0
     - 254.7
   * - ``u_control.u_resync.u_copy``
     - 322
     - 112
     - 5
     - 100%
     - 0
     - 50.2
   * - ``u_control.u_resync.u_cores``
     - 243
     - 23
     - 1
     - 100%
     - 0
     - 29.0
   * - ``u_control.u_resync.u_cycle``
     - 102
     - 11
     - 1
     - 100%
     - 0
     - 13.5
   * - ``u_control.u_resync.u_pc_cmp``
     - 691
     - 66
     - 1
     - 100%
     - 0
     - 86.3
   * - ``u_control.u_mode_pwr``
     - 1,109
     - 170
     - 6
     - 81.2%
     - 0
     - 152.2
   * - ``u_control.u_mode_pwr.u_mode_cmd``
     - 97
     - 0
     - 0
     - 0.0%
     - 0
     - 9.1
   * - ``u_control.u_mode_pwr.u_mode_qch``
     - 174
     - 26
     - 1
     - 100%
     - 0
     - 23.6
   * - ``u_control.u_mode_pwr.u_mode_qch.g_qch[0].u_qch_ctrl``
     - 26
     - 4
     - 0
     - 0.0%
     - 0
     - 3.8
   * - ``u_control.u_mode_pwr.u_mode_qch.g_qch[1].u_qch_ctrl``
     - 26
     - 4
     - 0
     - 0.0%
     - 0
     - 3.8
   * - ``u_control.u_mode_pwr.u_mode_qch.g_qch[2].u_qch_ctrl``
     - 26
     - 4
     - 0
     - 0.0%
     - 0
     - 3.8
   * - ``u_control.u_mode_pwr.u_vote_run``
     - 13
     - 0
     - 0
     - 0.0%
     - 0
     - 1.0
   * - ``u_control.u_fault_class``
     - 8,315
     - 901
     - 51
     - 100%
     - 0
     - 1,076.5
   * - ``u_control.u_cfg_regs``
     - 1,968
     - 199
     - 13
     - 100%
     - 0
     - 241.6
   * - ``u_control.u_err_sig``
     - 3,607
     - 567
     - 38
     - 99.6%
     - 0
     - 470.6
   * - Top level
     - 57
     - 18
     - 0
     - 0.0%
     - 0
     - 9.4

The mode and power manager keeps 32 of its 170 flops outside a clock gate
(section 10.2 gives each with its reason). Each Q-Channel controller holds
four ungated flops, ``qreqn_q`` and the first answer (``answer_q``), which
Yosys encodes one-hot in three flops. The command stage holds no flop. The
same counts for the small build follow. Its shadow bank (64 x 39, 2,496 bits) is below the macro
threshold and is built from flops.

.. list-table::
   :header-rows: 1
   :widths: 40 12 10 8 10 8 12

   * - Instance
     - Cells
     - Flops
     - ICGs
     - Gated
     - Macros
     - Area (um2)
   * - ``u_vote_path.u_input_dist``
     - 8,647
     - 1,219
     - 65
     - 100%
     - 0
     - 1,081.4
   * - ``u_vote_path.u_retire_align``
     - 33,250
     - 6,388
     - 92
     - 100%
     - 0
     - 4,447.8
   * - ``u_vote_path.u_wb_voter``
     - 7,238
     - 142
     - 2
     - 99.3%
     - 0
     - 732.5
   * - ``u_vote_path.u_bus_voter``
     - 68,405
     - 11,564
     - 328
     - 100%
     - 0
     - 8,779.7
   * - ``u_vote_path.u_rollback``
     - 34,537
     - 5,505
     - 97
     - 100%
     - 0
     - 4,487.2
   * - ``u_vote_path.u_rollback.u_epoch``
     - 333
     - 41
     - 4
     - 100%
     - 0
     - 44.2
   * - ``u_vote_path.u_rollback.u_read_merge``
     - 18,367
     - 2,586
     - 44
     - 100%
     - 0
     - 2,402.5
   * - ``u_vote_path.u_rollback.u_store_hold``
     - 15,265
     - 2,835
     - 42
     - 100%
     - 0
     - 1,976.4
   * - ``u_control.u_shadow_state``
     - 16,808
     - 3,928
     - 144
     - 100%
     - 0
     - 2,477.8
   * - ``u_control.u_shadow_state.g_bank[0].u_ram``
     - 7,903
     - 2,535
     - 65
     - 100%
     - 0
     - 1,208.8
   * - ``u_control.u_resync``
     - 1,570
     - 225
     - 13
     - 98.7%
     - 0
     - 205.6
   * - ``u_control.u_resync.u_copy``
     - 279
     - 80
     - 5
     - 100%
     - 0
     - 41.3
   * - ``u_control.u_resync.u_cores``
     - 243
     - 23
     - 1
     - 100%
     - 0
     - 29.0
   * - ``u_control.u_resync.u_cycle``
     - 102
     - 11
     - 1
     - 100%
     - 0
     - 13.5
   * - ``u_control.u_resync.u_pc_cmp``
     - 385
     - 34
     - 1
     - 100%
     - 0
     - 46.1
   * - ``u_control.u_mode_pwr``
     - 1,109
     - 170
     - 6
     - 81.2%
     - 0
     - 152.2
   * - ``u_control.u_mode_pwr.u_mode_cmd``
     - 97
     - 0
     - 0
     - 0.0%
     - 0
     - 9.1
   * - ``u_control.u_mode_pwr.u_mode_qch``
     - 174
     - 26
     - 1
     - 100%
     - 0
     - 23.6
   * - ``u_control.u_mode_pwr.u_mode_qch.g_qch[0].u_qch_ctrl``
     - 26
     - 4
     - 0
     - 0.0%
     - 0
     - 3.8
   * - ``u_control.u_mode_pwr.u_mode_qch.g_qch[1].u_qch_ctrl``
     - 26
     - 4
     - 0
     - 0.0%
     - 0
     - 3.8
   * - ``u_control.u_mode_pwr.u_mode_qch.g_qch[2].u_qch_ctrl``
     - 26
     - 4
     - 0
     - 0.0%
     - 0
     - 3.8
   * - ``u_control.u_mode_pwr.u_vote_run``
     - 13
     - 0
     - 0
     - 0.0%
     - 0
     - 1.0
   * - ``u_control.u_fault_class``
     - 7,478
     - 795
     - 46
     - 100%
     - 0
     - 959.3
   * - ``u_control.u_cfg_regs``
     - 1,943
     - 199
     - 13
     - 100%
     - 0
     - 240.4
   * - ``u_control.u_err_sig``
     - 3,424
     - 532
     - 36
     - 99.6%
     - 0
     - 444.2
   * - Top level
     - 54
     - 18
     - 0
     - 0.0%
     - 0
     - 9.0

5. Arrays above 4,096 bits
==========================

Every register array of more than 4,096 bits must be a macro unless it is
listed as an exception. The check counts the flop bits of each register in
``coarse.json``, with the generate copies of one register taken as one array.
The arrays above the limit measured by ``make synth`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Array
     - Large
     - Small
     - Built as
   * - ``u_vote_path.u_retire_align`` copy storage
       (``g_core[].g_slot[].g_lane[].entry_q``)
     - 21,120
     - 5,952
     - Flops, exception
   * - ``u_vote_path.u_bus_voter.u_w_lane.slot_q``
     - 9,280
     - 4,672
     - Flops, exception
   * - ``u_vote_path.u_bus_voter.u_ar_lane.slot_q``
     - 4,416
     - 3,904 (below)
     - Flops, exception
   * - ``u_vote_path.u_bus_voter.u_aw_lane.slot_q``
     - 4,416
     - 3,904 (below)
     - Flops, exception
   * - ``u_vote_path.u_rollback.u_read_merge.slot_overlay_q``
     - 9,216
     - 2,304 (below)
     - Flops, exception
   * - ``u_control.u_shadow_state.g_bank[].u_ram`` (128 x 72 large, 64 x 39 small)
     - 9,216 each
     - 2,496 each
     - Two ``fakeregfile_128x64`` per bank in the large build, flops in the
       small build

The four slot rings kept in flops share one reason. Each core owns a ring of 16
slots, which it writes on its own handshake, and two slots of every ring are
read in the same cycle, the slot under decision and the slot at the close
pointer. Both reads feed the compare of the three copies in the cycle in which
their pointer selects them. ``fakeregfile_128x64`` has one read port with a
registered output, so a macro would need either a second copy of each ring or
a read stage ahead of the decision. A 16-slot ring would also fill only 16 of
the 128 rows of a macro.

The merge overlays hold a word of 144 bits per slot and beat in the large
build, 16 slots of four beats (measured on ff391b4). A beat's overlay is read in the cycle the beat
arrives, at the slot that its ID selects, and goes to the cores in that cycle.
A macro would give the word a cycle after its address and so add a cycle to
every read beat of dual mode.

These five arrays are accepted exceptions. ``syn/flop_table.py`` lists them by
unit instance and register name together with that reason, prints them with the
note ``accepted`` and does not count them. Any other array above 4,096 bits
gives ``RESULT synth_<build>_flop_arrays FAIL``, so ``make synth`` exits with an
error.

Every other array of the rollback unit and the sequence engine is below the
limit. The largest are the merge overlays of the small build (2,304 bits) and
the entry words of ``u_store_hold`` (``word_q``, 2,304 bits in the large build
and 1,152 in the small build). A
register whose fields also drive output ports is counted under its own name,
so a packed entry array is not split over the ports that read it.

6. Worst setup paths
====================

The worst register paths of both builds start at the ``dual_q`` flop of
``u_control.u_mode_pwr`` and end in the retire aligner. The mode flag selects
the base of the vote mask, which the vote gate ``u_vote_run`` combines with
the run state of each Q-Channel and the safe state. The path then takes the
aligner's slot decision through ``u_vote_path.u_wb_voter`` and back into
``u_vote_path.u_retire_align``, to the enable of a slot-flag clock gate and
to the forward flags. In the small build the next path starts at the head
pointer of the store-hold buffer and ends in a clock-gate enable of the
sequence engine's core registers. The table below gives the worst paths
measured by ``make synth``. Depth is the number of cells after the launching
flop.

.. list-table::
   :header-rows: 1
   :widths: 10 12 10 34 34

   * - Build
     - Slack
     - Depth
     - Start
     - End
   * - Large
     - +112.3 ps
     - 50
     - ``u_control/u_mode_pwr/dual_q``
     - Enable of a clock gate of ``u_vote_path.u_retire_align``
   * - Large
     - +115.1 ps
     - 51
     - ``u_control/u_mode_pwr/dual_q``
     - ``u_vote_path/u_retire_align/forward_q[5]``
   * - Small
     - +416.0 ps
     - 46
     - ``u_control/u_mode_pwr/dual_q``
     - ``u_vote_path/u_retire_align/forward_q[15]``
   * - Small
     - +418.4 ps
     - 48
     - ``u_vote_path/u_rollback/u_store_hold/head_q[1]``
     - Enable of the clock gate of ``u_control/u_resync/u_cores``

The worst path of the large build arrives at 2,326.1 ps against a required
time of 2,438.4 ps (the clock gate needs 61.6 ps of setup). Its time is spent
as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Segment
     - Time (ps)
     - Cells
   * - ``u_mode_pwr``, ``dual_q`` to the vote mask
     - 323.2
     - Flop (83.7), two buffers (86.6), the base select, and the
       ``AND4x2`` of ``u_vote_run`` driving 17 loads (89.5)
   * - ``u_retire_align``, slot decision
     - 806.5
     - 20 cells
   * - ``u_wb_voter``
     - 1,011.9
     - 20 cells
   * - ``u_retire_align``, gate enable
     - 184.5
     - 5 cells

Five changes have touched this path. Decoding the run state from
``qreqn_q``, ``QACCEPTn`` and ``QDENY`` alone, without the answer flops of
the controller, moved the large build from -88.6 ps on 19 endpoints to
-82.7 ps on 11. Taking the run state as the last term of the vote mask gave
-71.1 ps, because abc maps each kept module on its own against the full
period and still placed four cells of the mask after the ``AND3x1`` of the
run decode, which also drove the sequence logic. After the load enables of
section 10.2 the path was at -134.3 ps on 53 endpoints. The vote mask is now
formed in ``opk_vote_run``, a 13-cell module that synthesis keeps, from a
decode of its own of QREQn, QACCEPTn and QDENY, so that the run state enters
the last gate of the mask and the controllers' decode no longer drives the
voters (-57.7 ps on 44 endpoints). The safe state of that gate then came
from ``safe_out_q`` of the error signaling through an inverter with 27 loads.
It now comes from ``safe_vote_q``, a flop that drives nothing else and that
an assertion holds equal to ``safe_q``, and the large build meets setup
(section 3). The two run decodes must stay the same. An assertion of the mode
and power manager checks that the vote mask never holds a core out of its
run state, and the top-level tests compare the vote mask in STATUS with the
reference model.

The full paths are in ``setup_paths.rpt`` of each build.

7. Unmet items and limits
=========================

The following items are open.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Finding
   * - Array limit
     - The retire aligner copy storage and the W, AR and AW slot arrays of the
       bus voter are flops above 4,096 bits. They are accepted exceptions,
       because each ring is read at two slots in one cycle (section 5).
   * - Recovery on ``rst_ni``
     - Not checked before placement. ``rst_ni`` drives every asynchronous
       reset pin as one unbuffered net until layout builds its tree, so
       recovery and removal are checked only in the units laid out by
       ``make pnr`` (section 11).
   * - Hold at inputs
     - Met at the slow corner against a minimum input delay of 68 ps, the
       clock-to-QN of the launching flop (section 2). The worst hold path of
       the small build enters at ``m_b_resp_i[1]`` with no cell before its
       flop. By its report it would fail by 11.2 ps with a minimum input delay
       of 0 ps.
   * - Macro pin polarity
     - The active-high use of ``wen_in`` and ``wmask_in`` is an assumption
       (section 1.3).
   * - Corners
     - Only the slow corner was analysed. Hold at the fast corner was not run.
   * - Place and route
     - Run for part of the units of the small build (section 11). No figure
       of this section includes wire delay, clock tree skew or placement.

8. Flops for upset tests
========================

A testbench can raise CFG_PARITY, ECC_CORR, ECC_UNCORR and SELF_TEST at the
top level by changing a flop of the block, as described below. Every path is
relative to the instance of ``opk_tmr_top``.

8.1 Configuration registers
---------------------------

The configuration registers of the interface specification (section 12) are
held in ``u_control.u_cfg_regs`` of ``opk_tmr_top`` as one packed
``opk_ctrl_t`` flop vector, ``ctrl_q`` (118 bits), and one odd-parity flop per
register, ``parity_q`` (12 bits). Both are loaded only by a register write and
by reset, so a value deposited on one of their bits by a testbench stays until
the register is next written. The parity of every register is compared with its
field in every cycle. A single upset bit in either vector sets
``u_control.u_cfg_regs.parity_error_q`` at the next clock edge, and
``safe_state_o`` rises one edge later. With the fault-code FIFO empty, the
CFG_PARITY code is shown on ``fcu_valid_o`` two edges after ``parity_error_q``
rises. The following table gives the bits of both vectors.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Register
     - Field flops
     - Parity flop
   * - MODE
     - ``ctrl_q[117:116]`` (``ctrl_q.mode_req``)
     - ``parity_q[0]``
   * - STAGGER
     - ``ctrl_q[115:114]`` (``ctrl_q.stagger``)
     - ``parity_q[1]``
   * - BUCKET_INC
     - ``ctrl_q[113:98]`` (``ctrl_q.bucket_inc``)
     - ``parity_q[2]``
   * - LEAK_PERIOD
     - ``ctrl_q[97:82]`` (``ctrl_q.leak_period``)
     - ``parity_q[3]``
   * - BUCKET_THRESHOLD
     - ``ctrl_q[81:66]`` (``ctrl_q.bucket_threshold``)
     - ``parity_q[4]``
   * - PAIR_THRESHOLD
     - ``ctrl_q[65:50]`` (``ctrl_q.pair_threshold``)
     - ``parity_q[5]``
   * - HANG_TIME
     - ``ctrl_q[49:38]`` (``ctrl_q.hang_time``)
     - ``parity_q[6]``
   * - EPOCH_LEN
     - ``ctrl_q[37:29]`` (``ctrl_q.epoch_len``)
     - ``parity_q[7]``
   * - SELF_TEST_RATE
     - ``ctrl_q[28:21]`` (``ctrl_q.self_test_rate``)
     - ``parity_q[8]``
   * - SIGNAL_MASK
     - ``ctrl_q[20:2]`` (``ctrl_q.signal_mask``)
     - ``parity_q[9]``
   * - CONTROL
     - ``ctrl_q[1]`` (``ctrl_q.rejoin_on_qactive``)
     - ``parity_q[10]``
   * - LOCK
     - ``ctrl_q[0]`` (``ctrl_q.lock``)
     - ``parity_q[11]``

A parity flop holds the XNOR of its field bits, so the field and its parity bit
together hold an odd number of ones. A testbench upsets a field bit by
depositing the inverse of ``u_control.u_cfg_regs.ctrl_q[i]`` and a parity bit
by depositing the inverse of ``u_control.u_cfg_regs.parity_q[j]``, between two
clock edges in which the register is not written. The paths are relative to the
instance of ``opk_tmr_top``. After synthesis both vectors keep their names in
the hierarchical netlist (``u_control/u_cfg_regs/ctrl_q[39]`` is bit 1 of
HANG_TIME).

8.2 Shadow state
----------------

Every shadow word is checked when it is used, so an upset is reported only at
the next write, close, rollback or restore read of that word. The mcycle word
is used in every cycle in which the leading voting core runs, which makes it
the word of choice for a test. Its two code slots are the flops
``u_control.u_shadow_state.u_csr.g_word[8].g_on.u_word.slot_q[0]`` and
``slot_q[1]`` (index 8 is ``OPK_CSR_MCYCLE``). Each slot holds one SEC-DED
codeword, data in the low bits and check bits above, with the widths in the
following table.

==========  ======  =====  ======
Build       Code    Data   Check
==========  ======  =====  ======
Large       72      63:0   71:64
Small       39      31:0   38:32
==========  ======  =====  ======

The live slot is ``slot_q[flags.verified ^ flags.written]`` of the same
instance, which is slot 0 in TMR mode until the first dual-mode epoch. In TMR
mode the other slot is not read before it is next written, so a testbench that
does not track the live slot can invert the same bit in both slots. The word
must have been written once since reset, which it is after the first cycle in
which the released cores run.

Inverting one bit of the live slot between two clock edges raises
``u_control.u_shadow_state.ecc_corr_q`` at the next edge at which mcycle steps.
The corrected value is stepped and written back, so one ECC_CORR code follows
and the pair falls, because ECC_CORR is set in SIGNAL_MASK after reset.
Inverting two bits of the live slot raises
``u_control.u_shadow_state.ecc_uncorr_q`` instead, which queues one ECC_UNCORR
code and requests the safe state. The code flag word of the same instance
(``flag_q``) is checked at the same steps, and an upset in it is reported in
the same way.

The register banks (``u_control.u_shadow_state.g_bank[b].u_ram``) and their
flags (``u_control.u_shadow_state.u_reg_flags.flag_q[r]``) are checked only
when a register is written or restored, so they suit a test that upsets a
register and then starts a resynchronization.

8.3 Self-test compare
---------------------

A self test passes only if the compare of its voter lane flags exactly the
tested core and bit. The compare result is held in the flop
``capture_test_ok_q`` of each bus lane (``u_vote_path.u_bus_voter.u_aw_lane``,
``u_w_lane``, ``u_ar_lane`` and ``u_iack_lane``) and is the combinational
``u_vote_path.u_wb_voter.st_ok[l]`` for retire lane l. Neither is read outside
a self-test report, so forcing either low leaves normal voting unchanged.

A test forces ``u_vote_path.u_bus_voter.u_iack_lane.capture_test_ok_q`` to 0
before it writes a non-zero SELF_TEST_RATE. The first IACK test after reset
then misses at walk position (0, 0), which gives one SELF_TEST code with core
0, lane IACK (5) and first_bit 0, requests the safe state and drives the pair
low. Forcing ``u_vote_path.u_wb_voter.st_ok`` to 0 makes the first retire-lane
test miss instead, which in the large build is RET0 or RET1, whichever is
tested first. Forcing one bit ``st_ok[l]`` makes only retire lane l miss. A
testbench that prefers a deposit to a force can clear ``capture_test_ok_q`` in
the cycle after the capture of a test, when ``capture_valid_q`` is set and
``capture_source_q`` is ``ReportSelfTest``.

9. Store-hold buffer
====================

The rollback unit (``opk_rollback``) is instantiated in the vote path
(``opk_vote_path``) between the bus voter and the voted master. This section gives the
organisation of the unit, which follows from the RTL, the figures of its unit
test and the timing of its paths in both builds.

9.1 Organisation
----------------

The buffer (``opk_store_hold``) is a circular queue of 32 entries, each holding
one XLEN/8-byte word with its byte strobes. Five pointers with a lap bit
divide it in program order: head, issue, release, tail and answer. Entries
between head and issue are on the voted master or done, entries up to the
release pointer are released, and the rest up to the tail are held. A close
moves the release pointer to the tail, and a rollback moves the tail back to
the release pointer, because held entries are always the youngest. The answer
pointer walks the entries in order and gives each write its OKAY response
toward the cores. An entry is freed from the head once its drain response has
arrived, its OKAY has been given and no read slot refers to it.

The drain loads the entry at the issue pointer into a one-entry output stage,
which drives AW and W of a single-beat write with the entry's own ID. A
normal write is loaded only when no older write to its word is still waiting
for its response, and a device write only when no older write is. Responses
are registered and then matched to the oldest open entry of their ID.

The read merge (``opk_read_merge``) has one slot for every read that the
outstanding limit admits, 16 in the large build and 4 in the small build. A
normal read whose words meet a held or released entry takes a slot when it is
accepted on the voted master. The slot keeps the snapshot as an entry mask
and the overlay of every beat: a byte mask and the bytes of the newest
snapshot entry that covers each byte. Beat 0 is computed from the snapshot
being taken, in the cycle of the acceptance, and beat j is written j cycles
after the acceptance, always before it can return. In the small build each of
the four slots has its own fill engine, which computes one further beat per
cycle from the slot's entry mask. The large build has fewer beats per line
(four) than slots, so it has one engine per beat position instead. Engine j-1
computes beat j of the read accepted j cycles earlier from a copy of its entry
mask and hands the read on to engine j, so three engines serve the 16 slots.
Either way every read in flight has its beats computed in time, and a read
with a snapshot is accepted in the cycle after another one. On return the
beat's ID selects the slot, and a byte multiplexer replaces the covered
bytes, so read data reaches the input distributor in the cycle it arrives. A
read with a snapshot may be at most 64 bytes long. Reads in flight never
exceed the slots, so a read with a snapshot is never held for a slot, which
the assertion ``a_slot_per_read`` checks in every simulation.

A snapshot holds only entries inside its read's words, which are at most one
line of consecutive words, so the beat computations compare only the word
offset within the line. In the flow's synthesis of the small build (``make
pnr_synth``) the unit has 37,951 cells against the limit of 40,000 and a
longest path of 28 cells. Reads in flight are counted per ID in both modes. A
beat whose ID has no read in flight can only be the response of a read
abandoned by a block reset, so it passes unmerged and the counts stay at zero.

Interrupt acknowledges are held in a separate queue of 32 entries with the
same release and discard points. Its occupancy drives the interrupt hold
toward the input distributor directly from the pointer flops. The epoch unit (``opk_epoch``) counts
retires, idle retire cycles and held entries, and runs the device-read
bracket.

9.2 Flops and clock gating
--------------------------

The table below gives the storage of each array. Payload flops have no reset
and load only on their own write enable, which the ``clockgate`` step of the
flow turns into one ICG per enable group. The two entry arrays share the
enable of their entry, so each entry has one ICG.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Array
     - Large
     - Small
     - Write enable
   * - Entry address, ID and attributes (``meta_q``)
     - 1,856
     - 1,600
     - Entry allocation
   * - Entry word and strobes (``word_q``)
     - 2,304
     - 1,152
     - Entry allocation
   * - Merge overlays (``slot_overlay_q``)
     - 2,304
     - 2,304
     - One beat of one slot
   * - Snapshot masks, slot tails and IDs
     - 164
     - 164
     - Slot allocation
   * - Acknowledge queue
     - 20
     - 20
     - Queue write

Each array stays below the limit of 4,096 bits of section 5. Control state
(pointers, done bits, slot state, counters and the bracket state) is reset.

9.3 Close triggers
------------------

A close is requested in the cycle after one of the rules below holds, and the
request stays high until the close or a rollback.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Trigger
     - Rule
   * - Epoch length
     - The retires of the leading core in this epoch, including this cycle,
       plus a margin reach EPOCH_LEN. The margin is 16 retires (what a halt
       lets complete) plus 8 cycles at every retire lane plus the lanes less
       one, 33 in the large build and 24 in the small build.
   * - High-water mark
     - 4 or more held writes. Up to 28 further stores can arrive before the
       halt is acknowledged (interface specification, section 9.1), which
       fills the 32 entries at most. A static check in ``opk_epoch`` stops
       elaboration when the mark leaves less room.
   * - Device write, acknowledge
     - A device write or an acknowledge enters the buffer.
   * - Idle
     - 64 cycles in a row without a retire while a write is held.
   * - Device read
     - A device read enters the bracket, and every cycle it stays there.

The device read is released when ``settled_i`` has been high and
``mismatch_i`` low in this and the previous cycle, so that a slot decided in
the cycle of the check counts as undecided. The classifier pulses
``mismatch_i`` once per rollback, so the epoch unit keeps the epoch marked as
lost from the pulse to the discard. A lost epoch holds the close request low
and drops a device read that waits for its release.

The epoch unit takes the halt and resume pulses of the sequence engine
(``halt_i``, ``resume_i``, any core) and keeps a halt-open flag from a halt to
the next resume, checkpoint release or discard. A released device read is
presented on the voted master only while the flag is set and the safe state is
low. The engine may be
busy with the release of the previous close when the read arrives, and then
takes the new close some cycles later, so a read issued at once could return
to the leading core before its halt. With the engine free, the halt is sent
three cycles after the close request and the flag is set one cycle later, so
the wait delays a read whose bracket releases at once by at most two cycles.

The same flag runs the close watchdog, a counter that is cleared whenever the
flag is low, in a lost epoch and in the safe state. It pulses ``safe_req_o``
3,000 cycles after the halt, once per halt, and the unit then queues a
WATCHDOG code. A mismatch in the bracket queues a COMMON_CAUSE code. Both
share the code port of the unit with BUS_ERROR, which goes first when they
meet in one cycle.

9.4 Unit test
-------------

``make unit_rollback`` runs both builds against a sequential reference memory
with checkpoint and discard, a device register model, random closes and
rollbacks, slave backpressure, out-of-order responses across IDs and error
responses. A directed case (``close_fill``) starts from an empty buffer and
offers one store per cycle across a close started by the high-water mark. It
requires that all 28 stores after the mark are taken in the cycle they are
offered and that the close then releases them. A second directed case
(``device_read_drop``) holds a device read with slots undecided and pulses
``mismatch_i`` once. It requires the read to be dropped in the cycle after the
pulse, and neither a device read on the master nor a close request until the
discard.

Three further cases cover the halt, the bracket mismatch and the close
watchdog. In the random closes, every device read that reaches the master is
checked against the halt-open flag of the reference (``device_read_after_halt``).
``bracket_safe_code`` holds a device read with its close requested, requires it
to stay off the master for 30 cycles without a halt, sends the halt, lets the
read return and then pulses ``mismatch_i`` before the close passes, as a resume
PC difference at that close would. It requires one ``safe_req_o`` pulse and one
COMMON_CAUSE code with core 3 and lane 0. ``close_watchdog`` sends a halt over
an idle close and passes the close 12 cycles before the limit, which must raise
nothing, and then sends a halt that is never passed, which must give one
``safe_req_o`` pulse exactly 3,000 cycles after the halt and one WATCHDOG code.
The earlier case of a mismatch after the bracket release (``safe_request``)
also requires the COMMON_CAUSE code, and that a halt sent once ``safe_i`` is
high does not send the held read. In the random closes the reference sends
the halt in the cycle after the close request, before any bracket releases,
so a copy of the unit without the halt condition on the read failed only the
directed ``bracket_safe_code`` case and its ``device_read_after_halt`` check. Every check listed in the
RESULT lines passed with seed 1 in both builds. With the earlier mark of 24
the same case took 8 of the 28 stores, stalled and never closed. The MEASURE
lines give an added R latency of 0 cycles in dual and in TMR mode, so the bound
of t + 2 of the interface specification (section 3.2) is kept when the input
distributor writes the beat in the cycle of the voted handshake.

The unit test does not apply a block reset with reads in flight. That case is
run by the top-level test ``reset_stale``.

9.5 Timing
----------

The paths of the unit were timed by ``make synth_paths``, which runs OpenSTA
with ``syn/rollback_paths.tcl`` on the netlists of ``make synth`` and the
constraints of section 2. ``make synth`` prints only the worst paths of the
whole block, so each group below is restricted by its start and end points.
The two groups through ``s_ar_ready_o`` end at the data pin of any flop of the
AR lane. The AR request comes from the output flops of the bus voter's AR
lane, so the snapshot compare starts at a flop and no pipeline stage is
needed. The table below gives the worst path of each group.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - Path
     - Large
     - Small
     - End
   * - AR lane output flop to ``m_ar_valid_o``, through the snapshot compare
     - +483.2 ps
     - +568.0 ps
     - Output port
   * - AR lane output flop through ``s_ar_ready_o`` back into the AR lane
     - +910.6 ps
     - +1,009.9 ps
     - ``u_ar_lane.decide_q``
   * - ``m_ar_ready_i`` through ``s_ar_ready_o`` into the AR lane
     - +1,374.0 ps
     - +1,388.6 ps
     - ``u_ar_lane.decide_q``
   * - ``m_r_id_i`` through the slot select and byte multiplexer
     - +1,087.7 ps
     - +1,034.4 ps
     - Response buffer entry
   * - Store-hold head pointer to ``m_aw_addr_o``
     - +944.0 ps
     - +1,116.9 ps
     - Output port
   * - ``m_b_valid_i`` into the store-hold buffer
     - +1,067.9 ps
     - +1,164.1 ps
     - ``owed_q``
   * - Any flop of the epoch unit
     - +1,225.3 ps
     - +1,272.1 ps
     - Enable of the clock gate of ``u_control.u_resync.u_cores``
   * - Any path into the epoch unit
     - +1,220.7 ps
     - +1,179.2 ps
     - ``close_req_o``
   * - Any flop of the rollback unit
     - +319.8 ps
     - +418.4 ps
     - Enable of the clock gate of ``u_control.u_resync.u_cores``
   * - Any path into the rollback unit
     - +764.5 ps
     - +712.8 ps
     - ``u_read_merge.id_count_q`` (large), ``u_read_merge.slot_overlay_q``
       (small)

The worst paths that leave the unit start at the head pointer of the
store-hold buffer. Every path from or to a flop of the epoch unit, the close
watchdog and the halt-open flag included, has more than 1,150 ps of slack. The
worst setup slack of each build as a whole is given
in section 3, on a path outside the unit.

10. Power
=========

Power is taken from OpenSTA ``report_power`` on the netlists of ``make synth``,
with the switching activity of a gate-level replay of the top-level test on
each netlist. Figures below name the target that measured them and the RTL
they were measured on. ``make power`` (``syn/power.mk``) writes its output
under ``build/power/<build>``. The target is not part of ``make ci``. It fails
while the idle figure misses its limit, and it fails when a build or a window
has no figure.

The requirement is an idle dynamic power below 10% of the dynamic power at the
full TMR retire rate, on both builds, measured by OpenSTA ``report_power`` on
activity dumped by a top-level test.

10.1 Method
-----------

Each window is first recorded by an RTL run of the top-level testbench of
``make test``, which writes the port record of ``make gate_test`` (section
11.5) with ``+port_dump`` and stops at the end of the window. The window is
therefore the last 1,000 cycles of the record.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Window
     - Test and start
     - Activity in the window
   * - Traffic
     - ``full_rate``, seed 1, cycle 1,000 after reset
     - Every retire lane of every core valid in every cycle, with stores, CSR
       writes and line fills
   * - Idle
     - ``full_rate``, seed 1, after the end-of-test checks
     - TMR mode, every core running, no retire record and no AXI or APB
       transfer
   * - Dual
     - ``dual_entry``, seed 1, after the end-of-test checks
     - Dual mode with core 2 powered off, no retire record and no transfer.
       The figure is given for information.

The ``full_rate`` test retires one ALU, store, CSR or line-use operation per
lane and cycle. In each block of 8 cycles it holds one store and one CSR
write, and a line fill every block (large build) or every second block (small
build), issued beside a retire. A line is used four fills after its own fill.
The plant latency of the test is 16 cycles, so that the stores and fills in
flight stay below the outstanding limit of each build and no retire waits on
the bus. The summary of ``make power`` checks that every lane was valid in
every cycle of the traffic window at the core ports, that AXI reads and writes
ran in it, and that the idle and dual windows hold no record and no transfer.
The idle and dual runs go through their whole test, and every check of the
testbench must pass (``RESULT power_run_*`` lines of the summary).

``dv/gate/replay_tb.py`` writes the replay testbench of ``make gate_test`` for
each record, with the clock period of the SDC (2,500 ps), and Icarus runs it
on the netlist with the cell models of section 11.5. Every flop and macro word
starts at a random value. The replay compares the outputs as ``make
gate_test`` does, and a window whose replay reports a mismatch has no figure.
In the window the replay dumps every signal below the netlist top to a VCD
file. The dump opens 1 ps after the falling edge ahead of the first rising
edge of the window and closes 1 ps after its last falling edge, so it holds
1,000 rising and 1,000 falling clock edges.

OpenSTA ``read_vcd`` takes the activity of each cell pin from the dump bit of
that pin in its instance scope, as transitions per second and duty over the
length of the dump. Clock pins driven by ``clk_i`` without a clock gate keep
the activity of the SDC clock. Every other pin, the clock-gate outputs and the
gated clock pins included, takes its own dump activity, so no activity is
propagated by OpenSTA. ``syn/power.tcl`` fails when a cell output pin has any
other origin, and ``make power`` fails on an OpenSTA warning about the dump
(a dump clock period more than 10% off the SDC period, a bus name it cannot
parse, or a dump without time). The ``origin`` lines of each window count the
cell output pins by origin.

Dynamic power is the sum of internal and switching power, on the netlist, the
SDC and the slow-corner libraries of ``make synth``. Besides the groups and
units of ``report_power``, ``syn/power.tcl`` writes one ``flops`` line per
unit and window. It gives the flops of the unit, the flops whose clock pin
toggles in the window, and the clocked flop cycles per cycle, which is the
clock activity of each flop divided by that of the clock pin of a clock gate,
summed over the flops of the unit. The store-hold buffer, the read merge, the
two delay lines of the input distributor and the shadow CSR words are split
from their units. ``make power_table`` turns these lines into one table per
build with ``syn/power_table.py``, and ``<window>_clocked.rpt`` lists the
clocked registers by dynamic power.

The cell models have no delay, so glitches are not counted. A net that
changes and returns within one time step of the zero-delay simulation is
written to the dump with its final value only, which OpenSTA does not count
as a transition. This was seen on a small Icarus example, in which a net that
pulsed in zero time was dumped as unchanged.

10.2 Clock enables
------------------

A flop counts as gated when its clock pin is driven by a clock gate. The
``clockgate`` step of the flow gates a group of at least four flops that share
one load enable. A flop written in every cycle, or in a group of fewer than
four, keeps a hold mux and sees every clock edge, also while idle.

Three kinds of change reduce the clock activity of an idle block: load
enables that are low whenever no slot, beat or entry is written, shared change
enables for the small flags of a unit, and group gates ahead of the leaf gates
of each storage array. Each change loads the same values in the same cycles as
before, so the behaviour at the ports is unchanged. The one intended change is
the idle condition of the bus lanes, which now also waits for a report in the
capture stage (interface specification, sections 5.5 and 16.6) and so can hold
the settled condition of a sequence one cycle longer.

The load enables of the following registers are low in a cycle in which their
value does not change.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - Unit
     - Registers
     - Load enable
   * - Bus lanes (``u_bus_voter``)
     - Per-slot copy, late and window flags and window age
     - Open window, copy arriving, mask change, lone drop or close of the slot
   * - Bus lanes
     - Oldest and decision pointers, per-core counts
     - Close, decision, accepted beat, or a count away from the oldest slot
       for a core outside the mask
   * - Bus lanes
     - Forward flags of the slots
     - Decision
   * - Bus lanes
     - Pending charges, lead history, capture and report valids, voted output
       valid and forward flag
     - Any of them changing, one enable for the group
   * - ``u_bus_voter``
     - AW burst queue pointers and count, outstanding counts
     - Queue push or pop, transfer or completion
   * - ``u_retire_align``
     - Per-slot presence, exclusion, decided and forward flags
     - Copy arriving, decision, lone drop, core entering or close of the slot
   * - ``u_retire_align``
     - Lane valids of the stored copies
     - Any copy written
   * - ``u_retire_align``
     - Core positions, close pointer, decision offset, mask copy and charges
     - A change of the value
   * - ``u_read_merge``
     - Outstanding reads per ID, slot flags and counters
     - Read taken or read beat
   * - ``u_store_hold``
     - Done flags of the entries
     - Write response or entry allocation
   * - ``u_shadow_state``
     - Stage flags and sequence strobes, read valids and ECC pulses
     - A change of the value
   * - Shadow words (``opk_shadow_word``)
     - Flag word
     - A change of the flags or a correction
   * - ``u_err_sig``
     - Self-test miss, pending overflow, parity and self-test codes, safe
       state and signaled flag
     - Any of them changing, one enable for the group
   * - ``u_cfg_regs``
     - MODE, STAGGER, CONTROL and LOCK fields with their parity bits, MODE
       write strobe, counter clear and parity error
     - Write of one of these registers or any of the flags changing
   * - ``u_rollback``
     - Read-shown, owed-drop, acknowledge output and safe-code flags, safe
       kind
     - Any of them changing, one enable for the group
   * - ``u_rollback``
     - Acknowledge queue head, release and tail pointers
     - Acknowledge entering or leaving, release or discard
   * - Epoch unit (``u_rollback``)
     - Halt, settled, mismatch, lost, safe and watchdog flags, close request,
       device-read bracket state
     - Any of them changing, one enable for the group
   * - ``u_store_hold``
     - Response valid, output valid, AW and W flags, bus error valid
     - Any of them changing, one enable for the group
   * - ``u_read_merge``
     - Device-read flag and skip count
     - Device read taken or its last beat
   * - ``u_mode_pwr``
     - Started, dual-mode, dropped-core, mask, command valid and running
       flags, mode request and value, rollback and close requests, safe-state
       request, pending sequence codes with their cores, fault valid,
       readmission and rollback-done pulses
     - A change of the value where the next value does not depend on the run
       state. For the others, a wider term that does not read it: a take, a
       presented rollback, a command able to issue, a mode write or pending
       mode, a pending or incoming close, a possible safe-state cause, a
       pending code or a Q-Channel deny
   * - Q-Channel phases (``u_mode_qch``)
     - Channel states, dropped-core phase, settle count, clock-gate,
       quiescence and deny flags, rejoin phase
     - A change of any of them, or a rejoin retry, done or start, or the
       rejoin channel or wait phase
   * - ``u_resync``
     - Step state, shadow, hold, release and done pulses, copy flags, bus
       stop, watchdog flag, acknowledge count
     - A change of any of them
   * - ``u_resync``
     - Quiet count
     - A line event or a count below its limit
   * - Sequence cores, cycle and copy walk (``u_resync``)
     - Run, halt-sent, halt, resume, safe-seen, out-of-vote and invalidate
       registers, live offsets, lead and count flags, walk flag, item, stage
       valids and done
     - A change of any of them, one enable per part
   * - ``u_fault_class``
     - Exclusion, permanent, safe, rollback pending and request, fault-code
       valid and pair-rule flags
     - A stage entry, a readmission, a pending request or code, or a mode
       change, one enable for the group
   * - Shadow words (mcycle)
     - Data bits 4 and up of both slots
     - Any write other than a step of the live slot, or a carry out of bits
       3 to 0

Next values of a register group are written without a hold mux (an AND-OR or
an increment by a flag), because ``opt_dff`` in Yosys would otherwise turn the
mux into an enable of its own per flag and split the group below four flops.

A clock gate that is closed still sees every clock edge on its clock pin. Each
storage array below therefore has one more gate through ``opk_clock_gate``
ahead of its per-slot or per-entry gates, so that the leaf gates of an idle
array see no clock edge. The enable of a group gate is true in every cycle in
which one of its leaf gates can open, and it is taken from flops, input valids
or the handshake, never from the vote mask and decision path. Most enables
cover their leaf enables by construction. The slot-state gates of the bus
lanes and of the retire aligner rely on an idle slot holding no copy, mark or
decision, so an assertion in each of these units checks that no slot register
is written while its gate is closed. The bounded proofs of the bus voter, the
retire aligner and voter and the store-hold buffer read the wrapper with
``FORMAL`` defined, in which it passes the clock on, because their engines
take no derived clock. The group enables are therefore checked in simulation
only. The following table lists the group gates of one instance.

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Unit
     - Group behind the gate
     - Group gate enable
   * - Bus lane (4 in ``u_bus_voter``)
     - Payload of the slots, 48 leaf gates
     - Handshake of any voting core
   * - Bus lane
     - Copy, late and window flags and window age of the slots, 16 leaf gates
     - A slot holding a copy, a mark or an open window, an undecided slot,
       or a handshake
   * - ``u_retire_align``
     - Stored copies of one core (one gate per core), 16 leaf gates each
     - Valid record on the first lane of that core
   * - ``u_retire_align``
     - Slot flags and stamps, 32 leaf gates
     - A slot holding a copy or a decision, a record arriving, or a change of
       the vote mask
   * - ``u_store_hold``
     - Address, attributes and data of the entries, 64 leaf gates
     - Allocation
   * - Response buffers (R and B in ``u_input_dist``)
     - Beats of the entries, 12 leaf gates each
     - Valid beat while ready
   * - Delay lines (2 in ``u_input_dist``)
     - Stages, 6 leaf gates each
     - Any stage about to change
   * - ``u_err_sig``
     - Fault-code FIFO entries, 16 leaf gates
     - Classifier event or internal code pending
   * - ``u_shadow_state``
     - Register RAM of one bank, 65 leaf gates on the small build
     - Write or read of that bank
   * - Bus lane
     - Pointers, counts, forward flags, hang timer, capture and report
       stages, voted output and control flags, 13 leaf gates
     - Slot-gate enable, a count off the oldest slot, a running hang timer, a
       pending charge or run-ahead flag, a capture, report or voted beat in
       flight, or a self-test request
   * - ``u_bus_voter``
     - Burst queue, W beat count and outstanding counts, 7 leaf gates
     - Slot-gate enable of the AW lane, an open burst, a voted AW or AR beat
       waiting, or a B or R completion
   * - Response buffers
     - Pointers, lateness counters and flags, ready and arrival strobe, 11
       leaf gates each
     - Beat written, arrival, or a pointer, count or flag about to change
   * - ``u_input_dist``
     - Core resets (3 flops)
     - A core reset about to change
   * - ``u_read_merge``
     - Every register, its leaf gates and the fill flags
     - Read taken, read beat or a fill engine busy
   * - ``u_shadow_state``
     - Stage, read and pulse registers, 11 leaf gates on the small build
     - A stage flag or strobe change, a record writing a register, CSR or
       trap, a halt capture, a restore read or an ECC pulse change
   * - Shadow CSR words
     - Every word except mcycle, and the privilege word, 30 leaf gates
     - Write, trap, capture, close, rollback or read
   * - Shadow register flags
     - Flags of every register, 32 leaf gates
     - Register write, close, rollback or read
   * - ``u_fault_class``
     - Every register, 45 leaf gates
     - A report, late pulse, ECC, PC mismatch, sequence or bus code, counter
       clear, readmission or mode change arriving, or a stage, bucket, timer,
       request or queue holding state
   * - ``u_err_sig``
     - Status registers, 6 leaf gates and the FIFO group gate
     - Classifier event, internal code pending, code waiting, flag change,
       self-test miss, classifier loss or a fault kind set
   * - ``u_err_sig``
     - Self-test walk (5 leaf gates and 15 flops) and self-test timers (5
       leaf gates), one gate each
     - Self test enabled, or a request held or a timer running
   * - ``u_cfg_regs``
     - Every register, 12 leaf gates
     - APB select, access pending, MODE write or clear strobe, a parity
       mismatch not yet flagged, or a fault kind set

The reset of every register behind a group gate is asynchronous and needs no
clock edge, so no group enable reads ``rst_ni``. A simulator applies an
asynchronous reset that is low from time zero only at a clock edge, so every
testbench lets ``rst_ni`` fall at 1 ps instead of starting low.

Clock gates and flops per unit follow, as counted by ``make gate_count`` on
the RTL of section 3. The target runs the synthesis steps of ``make synth`` up to
the ``clockgate`` pass without flattening, so its flop counts are taken before
``abc`` and can differ slightly from those of ``make synth`` (section 4). An
ungated flop is clocked in every cycle. A gate on the clock takes the
free-running clock on its clock pin, which toggles in every cycle whether the
gate is open or not. The column "ungated before" gives the count of the
previous revision, before the load enables of the mode and power manager,
sequence engine and classifier and the group gates of the other units.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Instance
     - Flops small
     - Ungated before
     - Ungated small
     - Gates small
     - On the clock small
     - Ungated / on the clock large
   * - ``u_bus_voter``
     - 11,568
     - 12
     - 0
     - 328
     - 13
     - 0 / 13
   * - ``u_retire_align``
     - 6,388
     - 0
     - 0
     - 92
     - 12
     - 0 / 12
   * - ``u_rollback`` with hold buffer, read merge and epoch unit
     - 5,506
     - 1
     - 0
     - 97
     - 22
     - 0 / 22
   * - ``u_shadow_state`` with its RAM wrapper
     - 3,935
     - 0
     - 0
     - 147
     - 9
     - 0 / 10
   * - ``u_input_dist``
     - 1,219
     - 21
     - 0
     - 65
     - 7
     - 0 / 7
   * - ``u_wb_voter``
     - 143
     - 1
     - 1
     - 2
     - 2
     - 2 / 4
   * - ``u_err_sig``
     - 532
     - 17
     - 2
     - 36
     - 3
     - 2 / 3
   * - ``u_cfg_regs``
     - 199
     - 0
     - 0
     - 13
     - 1
     - 0 / 1
   * - ``u_fault_class``
     - 795
     - 21
     - 0
     - 46
     - 1
     - 0 / 1
   * - ``u_mode_pwr`` with its parts
     - 170
     - 93
     - 32
     - 7
     - 7
     - 32 / 7
   * - ``u_resync`` with its parts
     - 225
     - 58
     - 3
     - 13
     - 13
     - 3 / 13
   * - Q-Channel synchronizer (``u_qch_sync``)
     - 18
     - 18
     - 18
     - 0
     - 0
     - 18 / 0
   * - Total
     - 30,698
     - 242
     - 56
     - 846
     - 90
     - 57 / 93

The error signaling holds two copies of its safe-state flop, one for the
block's loads and one for the vote mask (section 6), both behind its status
gate. Every flop still clocked in an idle cycle, and every gate on the free-running clock,
is listed with its reason in the following table (small build).

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Unit
     - Still clocked while idle
     - Reason
   * - ``u_qch_sync``
     - 18 synchronizer flops
     - A synchronizer flop must sample in every cycle
   * - ``u_mode_pwr``
     - QREQn (3 flops) and the answer registers (9) of the Q-Channel
       controllers
     - QREQn and the answer register of a controller load under different
       conditions, so neither forms the group of four flops with one enable
       that the clock-gating step needs. An enable on QREQn would also add a
       gate before the run decode of the vote mask (section 6).
   * - ``u_mode_pwr``
     - Held and stale masks (6), vote base (3), safe mask (3), job, job core,
       job-issued, fault and fault core (8)
     - Their next value follows a run-state loss in the same cycle, so an
       enable would add loads to the run decode, which is close to the path
       of section 6
   * - ``u_resync``
     - Quiet count (3 flops)
     - Its line event comes late from the bus. As part of the step group its
       enable failed the setup time of the clock gate (small build, -68.0 ps),
       so it keeps a hold mux on three flops.
   * - ``u_err_sig``
     - Error pair (2 flops)
     - Toggles in every healthy cycle (interface specification, section 2)
   * - ``u_wb_voter``
     - Voted valid (1 flop, 2 on the large build)
     - Loaded from the decision in every cycle, on the path of section 6
   * - ``u_shadow_state``
     - mcycle word: bits 3 to 0 and the check bits (11 of 39 flops small, 12
       of 72 large), with bits 4 and up loaded once every 16 steps
     - mcycle steps in every cycle while the cores run, and the word must
       stay SEC-DED coded (interface specification, section 7). Its decode,
       step and encode also run in every cycle.
   * - Every unit
     - 90 gates on the clock (93 large): the group gates themselves (3 per
       bus lane, the burst queue, the delay lines and response buffers, the
       read merge, the shadow pipeline, words and flags, the classifier, the
       status, walk and timer gates of the error signaling and the
       configuration registers), the mcycle gates (5), the 7 gates of
       ``u_mode_pwr`` and the 13 of ``u_resync``, and the gates of the
       retire aligner (12), rollback unit (22) and writeback voter (2) that
       were left as they were
     - A group gate must see the clock to open. No group gate is placed ahead
       of the leaf gates of the mode and power manager and the sequence
       engine, and those of the aligner, rollback unit and writeback voter
       have enables from the decision path or were not broken down further.

10.3 Results
------------

The figures were measured by ``make power`` on the netlists of ``make synth``
of section 3, with section 10.2 in place. The netlists were
synthesized beforehand by ``make synth`` in the same build folder, so ``make
power`` did not run synthesis itself. The idle figures of both builds meet
the limit of 10%. The large build gives 0.0740 mW in the idle window against
16.7004 mW in the traffic window (0.44%) and 0.0944 mW in the dual window
(0.57%), with leakage of 1.046 to 1.131 mW. About 8.07 mW of its traffic
figure is internal power of the four register-file macros of the shadow
state, whose read data do not toggle in the idle and dual windows. Its
replays compared 2,000, 4,020 and 7,873 cycles with no mismatch, and 57
ungated and 72 gated flops were clocked in its idle window. The following
table gives the dynamic power of the small build by the groups of
``report_power``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Small, traffic
     - Small, idle
   * - Sequential
     - 1.015 mW
     - 0.032 mW
   * - Combinational
     - 2.726 mW
     - 0.017 mW
   * - Clock
     - 0.321 mW
     - 0.012 mW
   * - Macro
     - 0
     - 0
   * - Dynamic power
     - 4.061 mW
     - 0.061 mW
   * - Leakage
     - 0.326 mW
     - 0.373 mW

The results of the small build follow. The run times are wall-clock times
on a shared machine of 8 cores at a load average of 12 to 20, with the
three replays side by side.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result
     - Small
   * - Idle against traffic (``power_idle``)
     - 1.50%, pass
   * - Dual idle window
     - 0.081 mW (1.98%)
   * - Traffic window
     - 1.00 records per cycle, every lane valid in 1,000 of 1,000 cycles,
       125 AW, 125 W, 62 AR and 498 R transfers
   * - Idle and dual windows
     - No record and no transfer
   * - Testbench checks of the idle and dual runs
     - 12 results, all pass
   * - Replay cycles compared, traffic, idle and dual, no mismatch
     - 2,000, 4,007 and 8,865
   * - Cell output pins with activity from the dump
     - 184,463 of 184,463
   * - Clock gates open per cycle, traffic and idle
     - 70.8 and 1.06 of 842
   * - Flops clocked in the idle window, ungated and gated
     - 56 and 39
   * - Replay run time, traffic, idle and dual
     - 16, 14 and 13 minutes

The replay of each window starts from reset, so its run time follows the
length of the record (2,007, 4,014 and 8,872 cycles on the small build) and
the activity in it. The Icarus build of each replay takes about 20 s, and
OpenSTA took 12 to 15 minutes per window on the small build.

The gated flops clocked in idle cycles are those of the mcycle slot of the
shadow state (39 on the small build). Its bits 3 to 0 and
the check bits load in every cycle and the upper bits once in 16 steps, so
the slot gives 12.7 clocked flop cycles per idle cycle on the small build
(section 10.2). The ungated flops are those listed in section 10.2.

The combinational group takes most of the traffic figure, with the retire
aligner the largest unit in it (2.118 mW of 4.061 mW on the small build). An
earlier mapping of RTL activity onto the netlist, with the activity of the
unnamed nets propagated by OpenSTA, gave 3.75% (0.213 mW against 5.686 mW) on
the small build and 1.13% on the large one. The propagation under the
independence assumption overestimated both windows, most of all the idle
decode of the shadow state.

The flops of each unit and how many of them are clocked in each window
follow, as written by ``make power_table``. A clocked flop is one whose clock
pin toggles in the window, and flop cycles per cycle is the sum of the clock
activity of the unit's flops over that of a free-running clock pin.

Flops clocked per unit, small build (written by syn/power_table.py)

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 12 10 12

   * - Unit
     - Flops
     - Clocked, traffic
     - Flop cycles per cycle, traffic
     - Clocked, idle
     - Flop cycles per cycle, idle
   * - ``u_input_dist``
     - 1,087
     - 1,084
     - 123.5
     - 0
     - 0.0
   * - ``u_input_dist`` delay line ``u_deliver_line``
     - 96
     - 96
     - 36.0
     - 0
     - 0.0
   * - ``u_input_dist`` delay line ``u_align_line``
     - 36
     - 36
     - 31.5
     - 0
     - 0.0
   * - ``u_retire_align``
     - 6,388
     - 6,374
     - 524.0
     - 0
     - 0.0
   * - ``u_wb_voter``
     - 142
     - 142
     - 142.0
     - 1
     - 1.0
   * - ``u_bus_voter``
     - 11,564
     - 10,982
     - 226.1
     - 0
     - 0.0
   * - ``u_rollback``
     - 84
     - 0
     - 0.0
     - 0
     - 0.0
   * - ``u_rollback`` store-hold buffer ``u_store_hold``
     - 2,835
     - 0
     - 0.0
     - 0
     - 0.0
   * - ``u_rollback`` read merge ``u_read_merge``
     - 2,586
     - 77
     - 20.4
     - 0
     - 0.0
   * - ``u_shadow_state``
     - 3,058
     - 1,559
     - 99.0
     - 0
     - 0.0
   * - ``u_shadow_state`` shadow CSR words ``u_csr``
     - 870
     - 119
     - 58.6
     - 39
     - 12.7
   * - ``u_resync``
     - 225
     - 3
     - 3.0
     - 3
     - 3.0
   * - ``u_mode_pwr``
     - 170
     - 32
     - 32.0
     - 32
     - 32.0
   * - ``u_fault_class``
     - 795
     - 19
     - 19.0
     - 0
     - 0.0
   * - ``u_cfg_regs``
     - 199
     - 0
     - 0.0
     - 0
     - 0.0
   * - ``u_err_sig``
     - 532
     - 2
     - 2.0
     - 2
     - 2.0
   * - Top level
     - 18
     - 18
     - 18.0
     - 18
     - 18.0
   * - Total
     - 30,685
     - 20,543
     - 1,335.2
     - 95
     - 68.7

10.4 Idle power by unit
-----------------------

The following table gives the idle dynamic power of each unit, from the
``unit`` lines of ``make power``, and the clocked registers by power are in
``build/power/<build>/idle_clocked.rpt``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Unit
     - Small
   * - ``u_shadow_state``
     - 25.9 uW
   * - ``u_mode_pwr``
     - 13.7 uW
   * - ``u_err_sig``
     - 3.4 uW
   * - ``u_rollback``
     - 2.8 uW
   * - ``u_resync``
     - 2.8 uW
   * - ``u_bus_voter``
     - 1.6 uW
   * - ``u_retire_align``
     - 1.5 uW
   * - ``u_input_dist``
     - 0.9 uW
   * - ``u_wb_voter``
     - 0.7 uW
   * - ``u_fault_class``
     - 0.1 uW
   * - ``u_cfg_regs``
     - 0.1 uW

The shadow state takes 43% of the idle figure of the small build. Its mcycle word steps in every cycle while the cores run,
and its SEC-DED decode, step and encode run in every cycle with it. The next
contributors are the ungated flops of the mode and power manager and the
sequence engine, and the clock pins of the gates that take the free-running
clock. The 56 ungated flops of the small build take 0.024 mW in every window.

10.5 Remaining idle power
-------------------------

The RTL changes below would reduce the idle figure further. None is needed to
meet the limit.

- The mcycle word of the shadow state. Keeping the running count outside the
  coded word would remove its decode and encode from every cycle, but would
  leave the count without SEC-DED protection between reads, which section 7
  of the specification does not allow.
- The gates on the free-running clock that have no group gate ahead of them:
  the 7 gates of the mode and power manager and the 13 of the sequence
  engine, and the leaf gates of the retire aligner, rollback unit and
  writeback voter listed in section 10.2.

10.6 Limits
-----------

The netlists are those of section 3, of the RTL before the hang-count compare
change and the hang stamps of the bus lanes. The figures are pre-layout, so they include no wire
capacitance and no clock tree. Both would raise the traffic and the idle figures. Only the slow corner
is analysed. The idle window keeps the block in TMR mode with every core
running, and no power state of the mode and power manager is requested.

The activity is that of a zero-delay simulation. Glitches, which come from
unequal path delays, are not counted, so the combinational power of both
windows is low by the glitch share, which is largest in the traffic window.
The replay drives the netlist from the port record of the RTL run, and its
outputs match the RTL in every compared cycle. The checks of the testbench
itself run on the RTL only. Flops without reset start at random values in
the replay, as in the RTL run, but not at the same values. A flop that is not
loaded before a window keeps its start value, which can change the activity
of the logic it feeds.

The large netlist has 304,922 cells against 184,463, and its replays took
27, 24 and 16 minutes (traffic, idle and dual) on the shared machine. The register-file macro view of
the platform (``fakeregfile_128x64``) has no flop model, and OpenSTA starts
its activity again only at the outputs of cells with one, so the dumped
activity of the macro read data was never used. ``syn/power.tcl`` therefore
reads a copy of the view with a flop on the read clock added and every output
following it. The timing arcs and power tables are those of the platform view.
The macro power comes from those tables, which were not checked against
another source, and the switching power of the macro outputs reads 0. The
mapping of RTL activity is no longer part of ``make power`` for either
build. The VCD of a traffic window is about 380 MB on the small
build and 1.1 GB on the large one, and every dump is kept under
``build/power/<build>``.

11. Layout
==========

The units of ``opk_tmr_top`` are placed and routed one at a time by the
OpenROAD flow scripts on the small build. Both builds are above 40,000 cells,
the largest block that the flow is run on whole, so each unit is a block of
its own. Every unit is built from one flow configuration and one SDC, and the
unit name selects its settings. The figures below were measured by ``make pnr`` (``syn/pnr.mk``),
which writes its output under ``build/pnr/<build>/<unit>``. The target is not
part of ``make ci``. It fails on an unrouted net, a router DRC violation or a
negative setup or hold slack at either corner.

11.1 Flow
---------

Each unit runs through the stock flow from synthesis to the final report,
without the GDS merge. The flow elaborates the whole top from the file list of
the build, so that the unit gets the parameters and types of that build. The
synthesis hook ``syn/pnr/unit.tcl`` then keeps the unit's module only and gives
it the flow's design name, ``opk_tmr_top``. A unit below another unit is named
by its instance path (``u_bus_voter.u_w_lane``). A unit whose sub-instances
are laid out on their own has them cut out by the hook, and their ports
become ports of the unit, except those that only pass on a unit input or a
constant. A unit at reduced size is elaborated inside a layout harness of
``syn/pnr`` instead of the top, and the harness module is then the design
name. The harness takes the configuration of the build from the file list and
changes only the reduced parameter (``syn/pnr/opk_pnr_pkg.sv``). These units
are listed by ``PNR_HARNESS_<unit>`` in ``syn/pnr.mk``. The settings of
``syn/pnr/config.mk`` that differ from the platform defaults are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Setting
     - Value
     - Note
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
     - The flow maps with its own ``abc`` step
   * - ``VERILOG_DEFINES``
     - ``OPK_ASAP7`` and the define of the file list
     - Same as ``make synth``
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Optimization at the slow corner, timing at both
   * - ``ADDITIONAL_LIBS``, ``ADDITIONAL_LEFS``
     - ``fakeregfile_128x64``
     - Used by the shadow banks of the large build only
   * - ``MACRO_PLACE_HALO``
     - 2 um, 2 um
     -
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096 (4,672 for ``u_bus_voter.u_w_lane``)
     - The W slot array is an exception of section 5
   * - ``CORE_UTILIZATION``
     - 50% (45% for ``u_retire_align`` and the AW, W and AR lanes of
       ``u_bus_voter``)
     - Per-unit value in ``syn/pnr/config.mk``
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.20
     -
   * - ``NUM_CORES``
     - 2
     - ``PNR_CORES`` of ``make pnr``
   * - ``HOLD_SLACK_MARGIN``
     - 15 ps (6 ps for ``u_resync``)
     - The flow repairs hold on estimated parasitics only, before detailed
       routing, and extraction took up to 11 ps off a hold slack in the
       routed units

The flow's synthesis has no clock-gating step, so every enabled flop keeps its
hold multiplexer. A unit therefore has more cells than its row in section 4,
where ``make synth`` places the flops behind ``ICGx1`` cells.

11.2 Unit sizes
---------------

A unit is laid out at the size of its build when it has at most 40,000 cells
after the flow's synthesis step. A larger unit must run at reduced sizes set
by its parameters (fewer slots, entries or outstanding transactions, never a
narrower compare), with the logic depth of the shipped build. Where no such
configuration exists, the unit is laid out as its sub-instances at full size,
each below the limit. The cell counts
in this section are those of the flow's synthesis report. The longest path is
the longest chain of cells between flops and ports in the synthesized netlist,
as found by Yosys ``ltp`` with the flops and clock gates left out
(``syn/pnr/depth.tcl``).

``make pnr_synth`` runs the synthesis step alone for every unit of
``PNR_UNITS``, reports its cells and longest path, and fails on a unit above
``PNR_CELL_LIMIT`` (40,000). The full flow of ``make pnr`` reuses its
netlist. The flow's own make does not track the hook, the configuration or the
SDC, so the output of an earlier run of the unit is removed before the
synthesis step starts. The following table lists the sizes at which the
units run on the small build.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Unit
     - Size
     - Reason
   * - ``u_retire_align``
     - 8 slots (``slot_depth``), against 16 in the build
     - No sub-instances, 44,339 cells at 16 slots (section 11.2.3)
   * - ``u_rollback``
     - Build size, read merge and store-hold buffer cut out
     - 46,760 cells whole (section 11.2.2)
   * - ``u_rollback.u_read_merge``, ``u_rollback.u_store_hold``
     - Build size
     -
   * - ``u_bus_voter``
     - Build size, four lanes cut out
     - No configuration by parameters below 40,000 cells (section 11.2.1)
   * - ``u_bus_voter.u_aw_lane``, ``u_w_lane``, ``u_ar_lane``,
       ``u_iack_lane``
     - Build size
     -
   * - Every other unit
     - Build size
     - Below 40,000 cells

The units of the bus voter measured by ``make pnr_synth`` on the small build
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 12 18

   * - Unit
     - Size
     - Cells
     - Longest path (cells)
   * - ``u_bus_voter``
     - Voted master, burst queue and outstanding counts, lanes cut out
     - 651
     - 11
   * - ``u_bus_voter.u_aw_lane``
     - 16 slots per core, 61-bit records
     - 26,962
     - 21
   * - ``u_bus_voter.u_w_lane``
     - 16 slots per core, 73-bit records
     - 32,365
     - 21
   * - ``u_bus_voter.u_ar_lane``
     - 16 slots per core, 61-bit records
     - 26,962
     - 21
   * - ``u_bus_voter.u_iack_lane``
     - 16 slots per core, 5-bit records
     - 5,110
     - 17

These lane sizes were measured before the bus lanes took their group gates
and before the later bus-lane changes named in section 11.4 (a forwarded slot
compared with the stored copies of every core, slot windows closed while no
core votes, the lone-wait compare and the hang stamps). With the hang stamps,
``make pnr_synth`` gives 34,926 cells and a longest path of 21 cells for the W
lane and 29,831 cells and 22 for the AW lane, against 32,303 and 20 and 27,012
and 21 on the RTL just before them. The depth moved by up to two cells between
runs of the same RTL. The AR and interrupt-acknowledge lanes were not measured
again.

Every lane unit has the parameters of the small build. The voter's tie-offs
and unused lane outputs (the constant readies of the IACK lane, the decision
outputs of the W, AR and IACK lanes) are ports of a lane unit, so each lane
unit has slightly more cells than the same lane inside the whole voter (W lane
32,365 against 31,891).

The rollback unit and the retire aligner are above the limit after the
flow's synthesis, although they are below it in ``make synth`` (34,537 and
33,250 cells in section 4). The other units run whole at the size of the
build.

11.2.1 Bus voter
~~~~~~~~~~~~~~~~

The whole bus voter has 93,698 cells after the flow's synthesis step, run by
hand with the lanes left in place, against 68,405 in ``make synth`` (section
4), where the enabled flops are placed behind ``ICGx1`` cells. Its size is set by two parameters. The
slot depth (``bus_slot_depth``, 16 in the small build) sizes each lane, and
the outstanding count (``outstanding``, 4) sizes only the burst queue and the
two counters of the voted master. The slot depth must be a power of two,
because the slot index is the low part of each pointer, and above
2 x ``MaxStagger`` + 1 = 7, as an initial assertion of ``opk_bus_lane``
requires. The smallest legal depth is therefore 8.

The following table gives the cells per sub-instance from one run of the
flow's synthesis step with the four lane modules kept as modules, at 16 and at
8 slots. These runs and the flattened runs below were made by hand through
the hook of ``make pnr``, with the longest paths taken by the ``ltp`` call of
``syn/pnr/depth.tcl``, and are not a make target. The 8-slot voter was elaborated inside a wrapper module
that sets ``bus_slot_depth`` to 8, which is not part of the repository. The
slot share doubles the difference between the two depths,
which takes the ring flops, their write and read multiplexers and the slot
flags as linear in the depth. It is an estimate. The fixed part is the rest:
the decision compare and majority, the report compare with its first-bit tree,
the capture and output registers, the pointers and the hang timer.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 18 18

   * - Sub-instance
     - 16 slots
     - 8 slots
     - Slot flops at 16
     - Slot share at 16
     - Fixed part
   * - ``u_aw_lane``
     - 26,738
     - 16,250
     - 2,928
     - 20,976
     - 5,762
   * - ``u_w_lane``
     - 31,891
     - 19,729
     - 3,504
     - 24,324
     - 7,567
   * - ``u_ar_lane``
     - 26,590
     - 16,166
     - 2,928
     - 20,848
     - 5,742
   * - ``u_iack_lane``
     - 5,048
     - 3,156
     - 240
     - 3,784
     - 1,264
   * - Voted master, burst queue, counts
     - 375
     - 373
     -
     -
     - 375
   * - Total
     - 90,642
     - 55,674
     - 9,600
     - 69,932
     - 20,710

About three quarters of the voter scale with the slot depth. At 8 slots the
flattened voter still has 55,227 cells, and the outstanding count cannot
remove more than the 375 cells of the voted master, so no configuration by
parameters reaches 40,000 cells. The 8-slot voter also changes the logic
depth, as the longest paths below show.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Netlist
     - AW lane
     - W lane
     - AR lane
     - IACK lane
     - Whole
   * - 16 slots, flattened
     -
     -
     -
     -
     - 22
   * - 16 slots, lanes kept
     - 21
     - 22
     - 21
     - 18
     -
   * - 8 slots, flattened
     -
     -
     -
     -
     - 20
   * - 8 slots, lanes kept
     - 21
     - 22
     - 20
     - 15
     -
   * - Lane units of ``make pnr_synth``
     - 21
     - 21
     - 21
     - 17
     -

The bus voter is therefore laid out as its four lanes at the full size of the
build, each a unit of its own, and ``u_bus_voter`` keeps the logic between
them. The longest path of the whole voter (22 cells) runs inside the W lane,
from the decision pointer to the copy flags of a slot. The longest path of the
W lane unit (21 cells) runs from the decision pointer back to itself. The lane
units hold the RTL and the parameters of the shipped build, and each longest
path is equal to that of the same lane with the lanes kept, or one cell
shorter.

11.2.2 Rollback unit
~~~~~~~~~~~~~~~~~~~~

The rollback unit has 46,760 cells after the flow's synthesis step. Its read
merge and its store-hold buffer are cut out by the hook (``PNR_CUT_u_rollback``
in ``syn/pnr/config.mk``) and laid out on their own, each at the size of the
build. A reduced configuration (fewer store-hold entries) was not tried.
``u_rollback`` keeps the channel routing, the epoch control with the
device-read bracket, the interrupt-acknowledge queue and the safe requests.
The three units measured by ``make pnr_synth`` on the small build are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 12 18

   * - Unit
     - Size
     - Cells
     - Longest path (cells)
   * - ``u_rollback``
     - Read merge and store-hold buffer cut out
     - 3,248
     - 10
   * - ``u_rollback.u_read_merge``
     - Build size (4 slots, one fill engine per slot)
     - 37,951
     - 28
   * - ``u_rollback.u_store_hold``
     - 32 entries, build size
     - 21,898
     - 24

Every unit holds the RTL and the parameters of the shipped build. The read
merge was measured on ff391b4, the others before the read merge took its group
gate. The synthesized logic of the store-hold buffer and of the rest of the
unit has not changed since, because later changes added only assertions. The
read merge of the large build, with 16 slots and one engine per beat position,
has no layout (64,747 cells in ``make synth``). The
longest path of the whole rollback unit was not measured, because the whole
unit is above the limit of ``make pnr_synth``.

11.2.3 Retire aligner
~~~~~~~~~~~~~~~~~~~~~

The retire aligner has no sub-instances, so it is laid out at a reduced slot
depth. The slot depth (``slot_depth``, 16 in the small build) is its only size
parameter. The lane count (one in the small build) and the record width set
the compare and stay those of the build. The depth must be a power of two,
because the slot index is the low part of each pointer, and above 2 x
``MaxStagger`` + 1 = 7. The only legal depth below 16 is therefore 8. The
harness ``syn/pnr/opk_pnr_retire_align.sv`` elaborates the aligner with
``PnrAlignCfg``, which is the configuration of the build with ``slot_depth``
set to 8, and fails elaboration on an illegal depth. Both sizes were measured
on the small build by ``make build/pnr/small/u_retire_align/cells.txt``, the
step of ``make pnr_synth`` for this unit, and are listed below. The 16-slot
run was made with the harness turned off (``PNR_HARNESS_u_retire_align=`` on
the command line). The target does not track the harness mapping, so the
``cells.txt`` of one size must be removed before the other size is run. The
synthesized logic of the aligner has not changed since these runs, because
later changes added only assertions, which synthesis does not read. Earlier
runs of the same step, before the last change of the aligner logic, gave
43,861 cells and a longest path of 28 cells at 16 slots and 21,928 cells and
25 at 8 slots.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Netlist
     - Cells
     - Longest path (cells)
     - Path
   * - 16 slots, shipped build
     - 44,339
     - 27
     - Time base ``now_q`` to a slot stamp ``stamp_q``
   * - 8 slots, layout unit
     - 21,692
     - 25
     - Time base ``now_q`` to a slot stamp ``stamp_q``

The 16-slot aligner is above the limit, so the unit stays in its harness at
8 slots and does not keep the logic depth of the shipped build. Its longest
path is 2 cells shorter. At 8 slots every selection among the slots (the
closing slot of ``close_ptr_q``, the decision slot and the write slot of each
core) has one multiplexer level less. The following table gives the longest
path into each register group of the aligner, measured by hand with the
``ltp`` call of ``syn/pnr/depth.tcl`` on the input cone of the group in the
two netlists above. The cone stops at flop outputs and leaves out clock and
reset pins. These figures are not a make target.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Path end
     - 16 slots
     - 8 slots
     - Difference
   * - Slot stamps ``stamp_q``
     - 27
     - 25
     - 2
   * - Core positions ``rel_q``
     - 25
     - 24
     - 1
   * - Slot flags ``present_q``, ``excl_q``, ``decided_q``, ``forward_q``
     - 23 to 25
     - 22 to 24
     - 1
   * - Copies ``entry_q``
     - 25
     - 23
     - 2
   * - Decision offset ``dec_offset_q``, lane valids ``lane_valid_q``
     - 24
     - 23
     - 1
   * - Time base ``now_q``
     - 23
     - 23
     - 0
   * - Close pointer ``close_ptr_q``
     - 23
     - 21
     - 2
   * - Charges ``charge_ahead_o``, ``charge_lone_o``, mask copy ``mask_q``
     - 6 to 19
     - 4 to 19
     - 0 to 2

Every group loses at most 2 cells at 8 slots. The longest path runs from the
time base to a slot stamp at both depths. No configuration by parameters
keeps both the limit and the depth, so the timing of the 16-slot paths is
covered only by ``make synth`` (section 11.6).

11.3 Constraints
----------------

``syn/pnr/opk_unit.sdc`` serves every unit. Each unit port faces either a
port of the block or another unit, and the values below apply to every port
except ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk_i``
     - 2,500 ps
     - Reference clock of 400 MHz, as in section 2. No uncertainty is set.
   * - Input delay, ``-max``
     - 750 ps
     - The driving unit or the block's neighbour is given 30% of the period,
       the share of section 2.
   * - Output delay, ``-max``
     - 750 ps
     - The same share for the receiving unit or neighbour. A path that enters
       and leaves the unit without a flop has 40% of the period.
   * - Input delay, ``-min``
     - 32 ps
     - Clock-to-QN of ``DFFHQNx1_ASAP7_75t_R`` at the fast corner, the
       smallest entry of its table (32.2 ps), rounded down. The value serves
       both corners.
   * - Output delay, ``-min``
     - -17 ps
     - Hold time on D of ``DFFHQNx1_ASAP7_75t_R``, 16.6 ps at 5 ps slews at
       the slow corner (10.0 ps at the fast corner), rounded up.
   * - Driving cell, output load
     - ``BUFx2_ASAP7_75t_R``, 3.898 fF
     - As in section 2.

The SDC holds no timing exception. The Q-Channel synchronizer stays at the top
level, so no unit has an asynchronous input. ``rst_ni`` is deasserted
synchronously to ``clk_i`` (interface specification, section 2.1) and is timed
as a data input, with recovery and removal checked on every flop after the
flow has buffered it.

11.4 Results
------------

The following table gives the units that ``make pnr`` ran to the end on the
small build. The cell count and area are those of the routed unit without
fill, tap and decap cells, and utilization is that area over the core area.
The slack is the worst over every path group, recovery and removal on
``rst_ni`` included, with the parasitics that the flow extracts from the
routed unit. Run time is the wall-clock time from synthesis to the final
report, with the flow threads given, on a machine shared with simulation,
synthesis and formal jobs (load average 4 to 19 on 8 cores). The column
"Run" gives the RTL revision of the layout. The RTL of every unit so marked is
unchanged from that revision to the shipped one. "current" marks a layout of
an earlier revision whose unit has changed since only in comments, formatting
and assertions, and a named change is one that the layout predates.

.. list-table::
   :header-rows: 1
   :widths: 16 8 9 9 8 14 14 5 7 6 4

   * - Unit
     - Run
     - Cells
     - Area (um2)
     - Utilization
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - DRC
     - Nets routed
     - Run time
     - Threads
   * - ``u_mode_pwr``
     - b867eee, RTL unchanged since
     - 1,430
     - 169.5
     - 58.2%
     - +600.5 / +17.2
     - +817.8 / +22.2
     - 0
     - all
     - 19 min
     - not recorded
   * - ``u_resync``
     - c4badd0
     - 2,328
     - 275.5
     - 61.2%
     - +662.9 / +10.4
     - +846.1 / +14.0
     - 0
     - all
     - 16 min
     - 2
   * - ``u_cfg_regs``
     - current
     - 3,310
     - 340.8
     - 65.3%
     - +914.9 / +12.3
     - +1,399.2 / +21.4
     - 0
     - all
     - 6 min
     - 4
   * - ``u_err_sig``
     - before its own safe-state flop for the vote mask
     - 4,667
     - 571.1
     - 61.0%
     - +670.2 / +30.1
     - +1,229.7 / +21.2
     - 0
     - all
     - 10 min
     - 4
   * - ``u_input_dist``
     - c4badd0
     - 12,307
     - 1,456.3
     - 54.4%
     - +180.7 / +30.8
     - +622.6 / +20.6
     - 0
     - all
     - 31 min
     - 6
   * - ``u_shadow_state``
     - current
     - 26,697
     - 3,664.3
     - 53.2%
     - +452.6 / +72.0
     - +1,201.8 / +38.1
     - 0
     - all
     - 51 min
     - 4
   * - ``u_rollback.u_read_merge``
     - ff391b4, setup margin 30 ps
     - 42,525
     - 4,983.3
     - 54.8%
     - +21.1 / +27.3
     - +500.0 / +20.9
     - 0
     - all
     - 190 min
     - 2
   * - ``u_rollback.u_store_hold``
     - c4badd0
     - 23,434
     - 2,953.7
     - 54.1%
     - +296.2 / +40.1
     - +841.8 / +19.5
     - 0
     - all
     - 62 min
     - 5
   * - ``u_bus_voter`` (lanes cut out)
     - current
     - 488
     - 59.6
     - 3.8%
     - +747.7 / +23.1
     - +883.5 / +20.9
     - 0
     - all
     - 17 min
     - 2
   * - ``u_rollback`` (read merge and store-hold buffer cut out)
     - c4badd0
     - 2,648
     - 324.0
     - 1.8%
     - +358.5 / +27.3
     - +678.6 / +20.9
     - 0
     - all
     - 23 min (route resumed)
     - 3
   * - ``u_bus_voter.u_aw_lane``
     - before the hang-count compare and the hang stamps
     - 29,047
     - 3,672.2
     - 48.2%
     - +13.1 / +48.4
     - +545.9 / +21.4
     - 0
     - all
     - 85 min
     - 5
   * - ``u_bus_voter.u_ar_lane``
     - before the hang-count compare and the hang stamps
     - 29,047
     - 3,672.2
     - 48.2%
     - +13.1 / +48.4
     - +545.9 / +21.4
     - 0
     - all
     - 33 min
     - 5
   * - ``u_bus_voter.u_iack_lane``
     - before the hang-count compare and the hang stamps
     - 5,387
     - 655.1
     - 53.6%
     - +257.5 / +21.8
     - +666.6 / +14.8
     - 0
     - all
     - 14 min
     - 4
   * - ``u_retire_align`` (8 slots)
     - current
     - 26,212
     - 3,335.9
     - 51.7%
     - +17.8 / +47.5
     - +546.8 / +20.1
     - 0
     - all
     - 45 min
     - 4
   * - ``u_fault_class``
     - b867eee, RTL unchanged since
     - 9,531
     - 1,136.8
     - 56.2%
     - +171.0 / +31.0
     - +819.1 / +21.6
     - 0
     - all
     - 57 min
     - not recorded
   * - ``u_wb_voter``
     - current
     - 8,591
     - 850.9
     - 56.1%
     - +11.3 / +29.2
     - +524.3 / +18.4
     - 0
     - all
     - 31 min
     - 2
   * - ``u_bus_voter.u_w_lane``
     - before the hang stamps
     - 34,774
     - 4,377.1
     - 48.6%
     - +0.8 / +50.4
     - +541.7 / +22.6
     - 0
     - all
     - 45 min
     - 4

Every unit in the table has every net routed, no violation in the router's
DRC report and no negative slack at either corner, recovery and removal on
``rst_ni`` included. Every unit was laid out with the hold margin of section
11.1 (6 ps for ``u_resync``, 15 ps for the others). The read merge was laid out on revision ff391b4, the shipped RTL. The
store-hold buffer, the rest of the rollback unit, the sequence engine and the
input distributor were laid out on revision c4badd0, and the mode and power
manager and the classifier on b867eee, and the RTL of each of these units is
the shipped one. The error signaling had failed hold
at the slow corner by 2.5 ps without the margin, on a path from the input
``st_rpt_i[7]`` straight into a ``passed_q`` flop of the self test, because
the flow repaired hold on estimated parasitics and extraction took 3.4 ps
off the slack after routing. With a 15 ps margin the sequence engine stopped
in clock-tree synthesis at the buffer limit of the repair (416 hold buffers),
so its margin is 6 ps. The worst setup paths are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 18 12 35 35

   * - Unit
     - WC slack
     - Start
     - End
   * - ``u_mode_pwr``
     - +600.5 ps
     - ``qacceptn_i[1]``
     - ``seq_hold_o[1]`` (no flop between)
   * - ``u_resync``
     - +662.9 ps
     - ``seq_cmd_i[34]``
     - ``seq_ready_o`` (no flop between)
   * - ``u_cfg_regs``
     - +914.9 ps
     - ``apb_paddr_i[3]``
     - ``apb_prdata_o[14]`` flop
   * - ``u_err_sig``
     - +670.2 ps
     - ``read_ptr_q[1]`` flop
     - ``fcu_code_o[16]`` (output)
   * - ``u_input_dist``
     - +180.7 ps
     - ``run_mask_i[0]``
     - ``resp_idle_o`` (no flop between)
   * - ``u_shadow_state``
     - +452.6 ps
     - ``rs_index_i[3]``
     - Enable of the clock gate of the shadow RAM
   * - ``u_bus_voter.u_iack_lane``
     - +257.5 ps
     - ``vote_mask_i[1]``
     - ``dec_valid_o`` (no flop between)
   * - ``u_retire_align`` (8 slots)
     - +17.8 ps
     - ``vote_mask_i[1]``
     - ``dec_complete_o`` (no flop between)
   * - ``u_fault_class``
     - +171.0 ps
     - ``leak_period_i[5]``
     - ``stage_q[155]`` flop
   * - ``u_wb_voter``
     - +11.3 ps
     - ``charge_ahead_i[0]``
     - ``dec_forward_o`` (no flop between)
   * - ``u_bus_voter.u_w_lane``
     - +0.8 ps
     - ``st_req_i[4]``
     - ``dec_forward_o`` (no flop between)

The aligner, the writeback voter and the W lane meet setup by 0.8 ps to
17.8 ps on paths from an input to an output with no flop between, whose
budget is set by the port delays of section 11.3. These are the pieces of
the worst path of the large build (section 6), which only ``make synth``
times whole.

The logic left between cut sub-instances has few cells but every port of the
cut becomes a pin, 5,333 bits for ``u_rollback`` and 1,506 for
``u_bus_voter``. At 50% utilization the die of ``u_rollback`` left 1,084 pin
positions, and pin placement failed. Both units are therefore placed on a die
sized by their pin count (``PNR_DIE`` in ``syn/pnr/config.mk``): 44 um square
for ``u_bus_voter`` and 140 um square for ``u_rollback``. Both routed. The
utilization of ``u_rollback`` is 1.8% because its die is set by the pins.
Its detailed route needs more memory than its cells suggest. On revision
c4badd0 it was stopped by the out-of-memory killer at 11.3 GB beside two other
layouts and the CI run, and the flow resumed it alone from the global route of
the same run, so its run time counts only the resumed part and the synthesis
step.

The read merge meets setup at the slow corner by 21.1 ps, on the path from
the AR input to the hit output with no flop between, whose budget is set by
the port delays of section 11.3. Extraction after detailed routing takes up to
13 ps off the slack that the flow's repair leaves on the parasitics of global
routing, so setup of this unit is repaired with a margin of 30 ps
(``PNR_SETUP_MARGIN`` in ``syn/pnr/config.mk``), the target itself being
unchanged. The layout is of the small build, whose read merge has four slots
with one fill engine each. An eqy run outside the make targets proved that
configuration equal to the merge before its slot count followed the
outstanding limit. The per-beat engines of the large build have no layout. The AW and AR lanes are the same module
with the same parameters on the small build, so the flow produced the same
netlist and the same figures for both, in two separate runs. Their worst
setup path runs from ``st_req_i[6]`` to ``dec_valid_o`` with no flop between.

The AW, AR and interrupt-acknowledge lanes were laid out from the RTL before
the bus lane compared its hang count with HANG_TIME by "reaches or passes"
instead of "equals" (design-review record, section 5), and the W lane after
that change. All four predate the hang stamp per slot, which replaced the
single hang count of each lane with a 13-bit stamp per slot and a compare of
each slot's age against HANG_TIME. In the flow's synthesis the stamps take the
W lane from 32,303 to 34,926 cells and the AW lane from 27,012 to 29,831, with
longest paths of 21 and 22 cells (section 11.2). The lanes were not laid out
again after it, and the W lane, which met setup by 0.8 ps before it, has the
least margin to lose.

11.5 Netlist checks
-------------------

Two checks run on the netlists of ``make synth``, for the builds named by
``GATE_BUILDS`` (both by default), with the cell functions of the Liberty
views and ``syn/power_cells.v`` for the clock gate and ``fakeregfile_128x64``.
Both are outside ``make ci``. Their results on the netlists of section 3,
which predate the hang-count compare change and the hang stamps of the bus
lanes, are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Target
     - Check
     - Result
   * - ``make gate_xcheck``
     - Icarus run of the synthesized ``opk_tmr_top``. ``rst_ni`` starts
       unknown, is asserted for 8 cycles and released, with every other input
       idle. Every handshake and status output must be known in the last
       reset cycle and in each of the 64 cycles after release.
     - Both builds pass, 27 outputs checked, none unknown
   * - ``make gate_test``
     - Replay on the netlist of the port record of an RTL run of the
       top-level test ``fault_free`` (seed 1), compared in every cycle after
       reset
     - Both builds pass, 3,461 cycles (small) and 3,247 cycles (large)
       compared, 71 outputs, no mismatch. Both builds also pass under
       ``resync_flip_wb_c0`` (20,316 cycles small, 16,563 large), which
       reads the shadow-state RAM

The testbench of ``make gate_xcheck`` is written by ``dv/gate/xcheck_tb.py``
from the port list of the netlist. The checked outputs are the valid and
ready signals of every channel, ``core_rst_no``, ``core_clk_en_o``,
``core_halt_o``, ``core_resume_o``, ``core_inv_o``, ``core_qreqn_o``,
``core_irq_o``, ``apb_pready_o``, ``apb_pslverr_o``, the error pair,
``safe_state_o`` and ``mode_o``. The other 44 outputs are payloads that count
only while their valid is asserted, and the run lists those that are unknown.
An earlier run with five payload flags in the checked list failed on them in
every cycle, so the check does detect an unknown output.

For ``make gate_test`` the top-level testbench records, with
``+port_dump=FILE``, every input and output of the block in every cycle of an
RTL run, 1 ps before the rising edge. The RTL run must pass every check of
the testbench and the reference model and exit with status 0.
``dv/gate/replay_tb.py`` then writes an Icarus testbench that drives the
recorded inputs, ``rst_ni`` included, 1 ps after each edge onto the netlist
and compares its outputs 1 ps before the next edge. Cycles in reset are
driven and not compared. After reset every control output is compared bit
for bit in every cycle, and every payload output while its recorded valid is
asserted, because payload flops have no reset and hold unknown values
outside their valid cycles. An unknown bit is a mismatch. Every flop and
every word of the register-file model starts at a random value at time zero,
as in the RTL run, which starts the flops without reset at random values. The generator fails
on a missing, extra or malformed line of the record and on a port list that
differs from the netlist. The compare was shown to fail on a flipped control
bit, a flipped payload bit while valid, and, on the large build under
``resync_flip_wb_c0``, inverted read data of the register-file model. The
cell models have no delay, so the test checks no timing, and the checks of
the testbench do not run on the netlist itself. ``fault_free`` does not read
the shadow state, which is read only by a resynchronization, so
``resync_flip_wb_c0`` is also run on both builds with
``GATE_TEST="+test=resync_flip_wb_c0 +seed=1"`` and its own ``GATE_DIR``.

The random start values replace unknown ones because of the pessimism of
unknown values in the cell models. From unknown values the replay of the
small netlist failed from cycle 28 on. The trace of that run led from the
never-written words of the shadow-state RAM through the SEC-DED decoder of
its read port and the error-pulse enable of the shadow pipeline into the
enable of the pipeline's group clock gate, whose clock then went unknown. In
those cycles the read valid of the pipeline was low, and in the RTL the error
pulses depend on the decoder only while it is high. The synthesized logic of
the pulse enable reaches the decoder outputs over terms that the read valid
does not block in the cell models, although the function is the same. From
unknown values the large netlist passed. A start from unknown values after
reset is the check of ``make gate_xcheck``, on the handshake and status
outputs.

11.6 Limits
-----------

The following items are open.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Item
     - Finding
   * - Retire aligner at 8 slots
     - ``u_retire_align`` is laid out at 8 slots instead of 16 (section
       11.2.3). Its longest path is 25 cells against 27 at 16 slots, so the
       layout does not show the logic depth, area or timing of the shipped
       aligner. The 16-slot aligner is timed only by ``make synth``.
   * - Cell count of the flow
     - ``u_rollback`` (46,760 cells) and ``u_retire_align`` (44,339 cells at
       16 slots) have 34,537 and 33,250 cells in ``make synth``. The hold
       multiplexers that the flow keeps (section 11.1) are the likely cause,
       which was not measured per unit.
   * - Units not laid out
     - Every layout unit of the small build has a routed result (section
       11.4). The four bus lanes are of the RTL before the hang stamps, and
       the AW, AR and interrupt-acknowledge lanes also before the hang-count
       compare change.
       ``make pnr`` with its default unit list runs all seventeen layout
       units in turn, which takes many hours on a shared machine.
   * - Paths between units
     - Each unit is timed against the port budget of section 11.3. A path
       that crosses more than one unit boundary without a flop, such as the
       worst path of section 6 from ``u_mode_pwr`` through ``u_wb_voter``
       into ``u_retire_align``, is covered only by the timing of ``make
       synth`` before layout. The same holds for the paths between the read
       merge, the store-hold buffer and the rest of the rollback unit, and
       for the paths between the lanes of the bus voter and the logic around
       them, such as ``m_w_ready_i`` through the W ready of the voter into
       the decision of the W lane.
   * - Top level
     - The Q-Channel synchronizer and the glue logic of ``opk_vote_path``
       and ``opk_control`` are not part of any unit and were not laid out. No unit was assembled into
       a layout of the whole block.
   * - Large build
     - Not run. Its shadow banks use ``fakeregfile_128x64``, which the
       configuration reads, but macro placement was not tried.
   * - Clock gating
     - The flow's synthesis keeps the clock gates written in the RTL
       (``opk_clock_gate``), but it has no clock-gating step, so every
       enabled flop keeps a hold multiplexer where ``make synth`` places an
       ``ICGx1`` cell. The layouts are therefore not of the netlist of
       ``make synth``. Handing that netlist to the flow instead of its own
       synthesis was not tried.
