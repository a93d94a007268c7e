Clarkston-SDE implementation
============================

The block is closed at 425 MHz (a period of 2,353 ps) on the ASAP7 RVT library, in the layout build (``CSD_CFG_LAYOUT``: W_MAX 640, D_MAX 63, two lanes). Synthesis runs unit by unit at the layout and the full size, and the layout is hierarchical, with every hardened block under about 40,000 cells (see "Layout partition" in ``design.rst``). Where a figure below was measured on older RTL, its row names the commit at which it was recorded, and "current" means that the RTL of that unit has not changed since.

Continuous integration
----------------------

``bash .ci/run`` runs ``make lint``, ``make test``, ``make coverage``, ``make elab``, ``make formal`` and ``make mutants`` and gives the time of each step. The top-level tests of ``make test`` run once, on harnesses built with line, branch and cover point coverage, and ``make coverage`` reports on the counts those runs left, so after ``make test`` it takes seconds. Each run keeps its counts and its verdict until its harness or ``TOP_SEED`` changes. The counts of the tests in ``dv/known_failures.txt`` stay out of the merge, and so do those of a test that failed, which also fails ``make coverage``. ``make coverage`` fails below 90% of the line or branch points of any unit or of the total, on a cover point that is never hit, and on a cover point and a row of ``dv/tests/cover_plan.tsv`` that do not match. Checkers, monitors and the testbench are not counted. ``make top-<name>`` runs one test on the plain harness.

We run every test on the coverage builds because a test there takes two to three and a half times as long as on the plain harness, while a plain run followed by a coverage run would need both builds and would save time only for a coverage subset under about two thirds of the plain run.

``make test`` takes its work from one queue served by ``JOBS`` workers, the number of cores unless it is set. The unit tests start at once, each in its own build folder, beside the builds of both coverage harnesses, which share the compile jobs between them. The top-level tests of a harness join the queue as soon as that harness has built. The queue starts the longest test first, by the times of the last run in ``build/tests/times.tsv``, so that the cores do not wait on one long test at the end. A test without a time counts as the longest, which on a fresh clone keeps the order of the makefile. The CI run below used this queue on a fresh clone, so it ran the tests in the order of the makefile.

One run at 2bad8a8 on a fresh clone, with an empty HOME and ``CI`` set, on the 8-core machine, with nothing else running beside it after its first minutes. The whole run took 36.2 minutes, above the half hour of the target. ``make test`` took 27.6 minutes, where ``top-cut_hold_sweep`` alone ran 9.6 minutes on the coverage harness, and ``make formal`` ran beside it and ``make mutants``.

.. list-table::
   :header-rows: 1

   * - step
     - wall time
     - result
   * - ``make lint``
     - 51 s
     - pass
   * - ``make test`` (unit tests, the model's self-test, both coverage harnesses, the top-level tests of both tops)
     - 27.6 min
     - pass: 161 passed, and the four that failed (``top-scene_repeated_texture``, ``top-scene_tiled_wall``, ``top-scene_slanted_box``, ``top-scene_stripes_box``) are listed in ``dv/known_failures.txt``
   * - ``make coverage``
     - 6 s
     - pass: 98.0% of line points (1,263 of 1,289) and 98.3% of branch points (2,156 of 2,194), every unit at 92.9% or more, 81 of 83 cover points hit and the other two listed
   * - ``make elab``
     - 37 s
     - pass
   * - ``make formal`` (beside the other steps)
     - 29.2 min
     - pass
   * - ``make mutants``
     - 7.0 min
     - pass, 29 faults killed and one waived
   * - ``bash .ci/run``
     - 36.2 min
     - pass

Constraints
-----------

Every unit and hardened block is laid out with ``syn/pnr/constraint.sdc``. It has 50 ps of setup and 20 ps of hold uncertainty and leaves 30% of the period (706 ps) outside each port, with a minimum input delay of 20 ps. The port delays are taken from the clock pin of one of the unit's own flops, so a port path is timed against the unit's clock tree. Hold is repaired with a 40 ps margin. Synthesis uses the same port budget with 50 ps of uncertainty (``syn/synth/constraint.sdc``) and cuts the paths from the reset ports, which the layouts time after the flow has buffered the reset nets. The tops synthesized whole cut the fan-out of the reset synchronizers in the same way (``syn/synth/tops.sdc``). ``csd_top`` in layout has its own ``syn/pnr/csd_top/constraint.sdc`` for the chip ports, and the two leaf blocks of ``csd_lbuf`` read the unit constraints and add port delays of their own (see `Layout`_).

Synthesis
---------

Synthesis maps each unit to ASAP7 RVT cells and RAM macros and times setup at the slow corner without wire parasitics (``make synth-<unit>`` at full size, ``make synth-<unit> SYN_SIZE=layout`` at the layout size, ``make synth-tops SYN_SIZE=layout`` for the tops). Flop bits count every flop and macro bits the bits of the RAM macros.

.. list-table::
   :header-rows: 1

   * - unit
     - full: cells
     - flop bits
     - macro bits
     - setup WS (ps)
     - RTL
     - layout: cells
     - flop bits
     - macro bits
     - setup WS (ps)
     - RTL
   * - csd_in
     - 22,288
     - 4,598
     - 0
     - +1136.6
     - 6b14935
     - 35,473
     - 7,124
     - 0
     - +944.4
     - current
   * - csd_lbuf
     - 111,089
     - 8,717
     - 4,943,872
     - +753.2
     - current
     - 61,130
     - 9,826
     - 4,272,128
     - +514.4
     - current
   * - csd_interest
     - 17,875
     - 3,147
     - 0
     - +1045.1
     - current
     - 9,374
     - 1,526
     - 0
     - +1108.5
     - current
   * - csd_gmatch
     - 356,570
     - 48,410
     - 159,744
     - +998.0
     - current
     - 111,332
     - 15,909
     - 16,384
     - +980.0
     - current
   * - csd_lmatch
     - 671,182
     - 89,742
     - 331,776
     - +792.6
     - current
     - 185,259
     - 24,861
     - 139,264
     - +548.9
     - current
   * - csd_dense
     - 56,048
     - 6,348
     - 1,916,928
     - +378.8
     - current
     - 35,201
     - 3,718
     - 548,864
     - +413.7
     - current
   * - csd_tstore
     - 25,287
     - 4,314
     - 74,368
     - +344.4
     - current
     - 22,192
     - 3,703
     - 74,368
     - +410.5
     - current
   * - csd_path
     - 27,110
     - 4,135
     - 368,640
     - +728.2
     - current
     - 43,350
     - 9,193
     - 131,072
     - +739.8
     - current
   * - csd_synth
     - 91,332
     - 15,445
     - 65,536
     - +646.0
     - 1afc320
     - 91,861
     - 15,276
     - 32,768
     - +520.8
     - current
   * - csd_csr
     - 11,822
     - 1,981
     - 0
     - +879.0
     - current
     - 11,762
     - 1,971
     - 0
     - +896.0
     - current
   * - csd_depth_out
     - 52,418
     - 9,323
     - 24,576
     - +878.4
     - 1afc320
     - 52,843
     - 9,418
     - 24,576
     - +868.2
     - 48cad81
   * - ``csd_top`` whole
     - not run
     -
     -
     -
     -
     - 526,355
     - 79,413
     - 5,198,464
     - +501.6
     - 9b7bc83
   * - ``csd_depth_top`` whole
     - not run
     -
     -
     -
     -
     - 470,587
     - 67,242
     - 2,114,176
     - +835.8
     - 9b7bc83

The row of ``csd_lmatch`` at the layout size has the lanes' strip words in 64x28 macros, 24 of them. At the layout size the arrays of ``csd_lbuf``, ``csd_tstore``, ``csd_gmatch`` and ``csd_lmatch`` that would fall below the 4,096-bit macro threshold are banked into RAMs that map to macros. The Y/C ring of ``csd_lbuf`` is in five banks per camera, 84 macros in all, 50 of them 2048x39. The arrays of 1 kbit or more that stay in flops are listed in ``known_issues.rst`` with the reason for each.

``make hold-<unit>`` times a unit's layout-size netlist with OpenSTA at the fast corner with ideal clocks and the layout constraints, and lists the RAM macro pins under the 40 ps hold margin with the start points of their paths. ``make ports`` traces the logic between every port of a unit and its nearest flops in a Yosys netlist at the layout size (``make ports-<block>`` for a leaf block), which gives the table of "Registered boundaries" in ``design.rst``. ``make ports-blocks-<unit>`` traces the parent's side of every pin of the hardened blocks of ``csd_gmatch``, ``csd_lmatch`` or ``csd_synth``, with the blocks as blackboxes.

Layout
------

``make pnr`` lays out ``csd_top`` in the layout build at a slow (WC) and a fast (BC) corner. Each block of ``syn/pnr/csd_top`` goes through the stock OpenROAD flow alone to its abstract (``make harden-<block>``), leaf blocks first, then the units, and ``csd_top`` is laid out last from the hardened units (``make pnr-csd_top``). ``make pnr-synth-<block>`` and ``make pnr-floorplan-<block>`` run only the flow's synthesis or floorplan of one block. The partition, the routing layers and the power grids are in "Layout partition" of ``design.rst``. The figures of every hardened block, and of the blocks that stopped before the end, are in the layout table of the README, and ``python3 syn/pnr_report.py <work> <nickname>`` prints one block's row from the flow's reports.

Every parent reads its blocks from their abstracts only. ``syn/pnr/common.mk`` leaves the sources of the blocks in ``BLOCKS`` out of the parent's file list, because from their sources the flow's Verilog frontend would give each instance the blocks' localparams and genvars as parameters, which the flow's hierarchy check rejects. This rule was checked by expanding the make variables and by the flow's synthesis of ``csd_lbuf`` on stand-in abstracts, not by a run of ``make pnr``.

A whole ``make pnr`` is 17 runs of the flow. On the 8-core machine, beside other jobs, the flow took 30 to 90 minutes per block to global routing and 45 to 65 minutes per detailed route of 27,000 to 30,000 cells, and only one detailed route runs at a time because of its memory. The last run was therefore driven by hand rather than by ``make pnr``. It took the blocks to global routing side by side, each with two threads, wrote an abstract from global routing or placement so that a parent could start, and routed one block at a time with six threads, with the same flow steps as ``make harden-<block>``. A parent that starts from such an abstract has timing models without routed parasitics, and none of those parents finished.

Detailed routing of a block needs a lot of memory. It peaked at 8.4 GB for ``csd_lmatch_half``, 8.3 GB for ``csd_in``, 10.3 GB for ``csd_tstore`` and 12.3 GB for ``csd_synth_eye``, and a route can have 16 GB on the machine. This is why every hardened block is kept under about 40,000 cells.

Blocks of csd_lmatch and csd_lbuf
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``csd_lmatch`` and ``csd_lbuf`` are each laid out from leaf blocks and the logic around them. The cell counts below come from the flow's synthesis of each block alone (``make pnr-synth-<block>``).

- ``csd_lmatch_lane`` (35,547 cells and twelve 64x28 RAMs) is hardened once and placed twice, with the four halves beside the lanes, which leaves 20,972 cells at the top of ``csd_lmatch``. Its floorplan (``make pnr-floorplan-csd_lmatch_lane``) is a die of 122.5 um square at 40% utilization, with six strip RAMs along the bottom edge and six along the top. ``csd_lmatch`` itself has not been floorplanned, because it needs the abstracts of both its blocks.
- ``csd_lbuf_ycbank`` (7,362 cells and 25 2048x39 RAMs) holds one camera's Y/C banks and is placed for each camera, on a die of 261.5 by 529.9 um with its macros in three rows of nine columns (``syn/pnr/csd_top/csd_lbuf/csd_lbuf_ycbank/macro_place.tcl``). ``csd_lbuf_decbank`` (10,951 cells and 32 256x32 RAMs) holds the decimated ring's RAMs on a die of 86.4 by 368.6 um. The logic of ``csd_lbuf`` around them is 34,484 cells with the two window macros (``make synth-lbuf-blocks``). Both block floorplans have run, and that of ``csd_lbuf`` only on stand-in abstracts.

The granted reads of ``csd_lbuf`` go from its request ports to the RAM inputs inside its blocks in one cycle, so each of its blocks has a ``constraint.sdc`` of its own that sources the unit constraints and then lets these inputs arrive at 60% (Y/C) or 50% (decimated) of the period. The tile rows, renderer words and tiles that leave the blocks cross ``csd_lbuf`` to its ports without a register, so they leave at 40% of the period, which keeps 10% for the wiring inside ``csd_lbuf``.

Clock trees
~~~~~~~~~~~

The flow's clock tree synthesis builds a separate tree for the RAM macro clock pins, in which one buffer drives up to four pins over some 300 um of unbuffered wire. On the placed ``csd_tstore`` that tree clocks the macros at 378 to 541 ps, up to 125 ps after the latest flop at the fast corner. ``syn/pnr/cts_setup.tcl`` therefore replaces it as soon as it is built. Every macro clock pin gets a buffer of its own next to the pin, fed from the nearby net of the register tree whose latency comes closest to the mean of the flops. On the placed ``csd_tstore`` the macros then see 446 to 471 ps against a flop mean of 461 ps, and the worst hold before repair is -34.1 ps instead of -156.8 ps (placement parasitics, slow corner). Hold is repaired after clock tree synthesis with room for up to 60% added buffers (``syn/pnr/cts_repair.tcl``), and legalization after global routing reaches further (``syn/pnr/grt_place.tcl``).

A block can also clock its macros ahead of their registers. A fake RAM wants 50 ps of hold on every input pin, more than the clock-to-output delay of the flop that drives it, so a macro clocked together with its write registers needs hold buffers on every data and address pin. With ``CSD_MACRO_CLOCK_LEAD`` set in a block's config, ``cts_setup.tcl`` balances each macro against the mean clock of the flops that drive its inputs, less the lead, rather than against the mean of all flops. ``csd_lbuf_ycbank`` sets 50 ps. In its clock tree stage the hold buffers went from 5,338 to 3,655 and the total negative hold slack from -29,366 to -14,384 ps, but the worst hold stayed at -106.4 ps, now on the reset input of a bank's synchronizer, because the flops of its register tree are up to 350 ps apart (``known_issues.rst``).

The 32 cells of ``csd_gmatch`` need a tree of their own. A hardened block's timing model carries the block's internal clock latency inside every clock-to-output, setup and hold arc, and OpenSTA adds nothing more at the block's clock pin. The cells must therefore see their clock pins at the same time as each other, one internal latency ahead of the parent's flop mean, so that their inner flops meet the parent's flops. The model gives that latency as the ``max_clock_tree_path`` of its clock pin (141 ps at WC for ``csd_gmatch_cell``). The per-pin taps of the RAMs do not give this, because they reach register-tree nets up to 250 um from the pins. In ``make harden-csd_gmatch`` they clocked the cells from 602 to 1032 ps against a flop mean of 616 ps (WC, placement parasitics), with neighbours in the token chain up to 206 ps apart and cells 15 and 13, which share ``best_skip``, 372 ps apart.

``csd_gmatch`` therefore sets ``CSD_ARRAY_CLOCK``, and ``cts_setup.tcl`` then builds an H-tree for the cells. The tree halves the array at every level, with a buffer in the channel at the centre of each group and one buffer beside each cell's clock pin, and its root is tapped from the register tree as close as it gets to the target. The cells are placed at a pitch of 44.352 um, which leaves 9.7 um channels for these buffers and for the hold buffers on the wires between neighbours, on a die of 372 by 240 um. In the clock tree stage of ``make harden-csd_gmatch`` the 32 clock pins arrive between 674.2 and 688.2 ps (WC, placement parasitics), and hold repair reaches the 40 ps margin at both corners with 12,280 buffers (worst +39.4 ps at BC). The pins still come about 100 ps after their target of 570 ps, because even the earliest net of the register tree is too late a tap, so the flops in the cells run that much behind those of the parent. Global routing converged with no overflow after five extra iterations. The worst hold endpoints before repair (-178.4 ps) are in the fetch word queues (``u_fetch.u_ref_words``), not at the cells.

Timing models
~~~~~~~~~~~~~

``write_timing_model`` builds each clock-to-output arc from the latest arrival at the output over every corner that the run knows. With both corners loaded, the fast model of ``csd_gmatch_cell`` gives 335 ps from the clock to ``token_q[111]``, where OpenSTA on the routed cell gives 157 ps at BC (both from ``make harden-csd_gmatch_cell``), so every hold check at BC on a path that leaves a block would be optimistic by about 180 ps in the parent. ``make harden-<block>`` therefore writes the fast model a second time from a run that knows the fast corner only. The hardened ``csd_gmatch_cell``, ``csd_lmatch_half`` and ``csd_lbuf_decbank`` have fast models written this way.

Floorplans of csd_path and csd_dense
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``csd_path`` sets its own floorplan (``syn/pnr/csd_top/csd_path/macro_place.tcl``). Each of its four image buffer RAMs has a 256-bit word with every pin on its left edge. Side by side, as the flow's macro placer puts them, their read buses meet in one channel, where global routing was left with 384 overflows. The script puts eye 0's two RAMs on the left edge of a 184.32 um die, mirrored so that their pins face the core, eye 1's on the right edge, and the eight base ring RAMs in a row along the top. The flow has not yet run with the eight ring RAMs, whose row is two macros longer than in the runs of the README's layout table. The 914 pins of the unit go on the parts of the edges that no macro covers, because with all of them on the bottom edge global placement diverged.

``csd_dense`` is the unit whose size is set by its RAMs, which take 23,379 um2 against about 4,800 um2 of cells after global routing. The flow's default die for it is 265.6 um square (a core of 68,337 um2 at 40% utilization) and mostly empty rows. The rails of the power grid and their vias cover every row, and the detailed router holds each of them as a fixed shape. On the default die the router's pin access held 5.5 million fixed shapes, 3.7 million of them M1-M2 rail vias, and detailed routing with four threads was killed by the machine at 19.5 GB, 50 to 60% into the first pass, with 3,431 violations. Congestion was not the cause, because global routing of that die had no overflow and used at most 12.4% of any layer. ``syn/pnr/csd_top/csd_dense/macro_place.tcl`` fits the die to the RAMs (a core of 43,576 um2, see "Layout partition" in ``design.rst``), where pin access holds 2.7 million shapes and 1.5 million rail vias with about the same cells (5,206 hold buffers).

On this floorplan ``make harden-csd_dense`` passed global routing with +243.1 ps of setup (WC) and +35.8 ps of hold (BC), no overflow and at most 25.7% of any layer used (M3). Its detailed routing with three threads started the first pass at 1.5 GB and reached 10.5 GB at 20% of it with no violation, and then stopped without an error in its log. Its memory still rose by about 3 GB for every 10% of the pass, so the floorplan alone may not bring it within the 16 GB that a route can have (``known_issues.rst``).

Flat unit layout
~~~~~~~~~~~~~~~~

``make pnr-units`` lays out every unit flat from ``syn/pnr/config.mk`` (``make pnr-<unit>`` for one), and ``make pnr`` replaces these runs. Detailed routing of a flat unit needs 8 to 10 GB at 25,000 cells (9.5 GB for csd_path, 7.9 GB for csd_in) and reached 22.8 GB for csd_synth with its first pass not yet clean, so a unit of more than about 60,000 cells is not routed flat on this machine. Five units passed at both corners with no route DRC, on older RTL. ``csd_depth_out``, which only ``csd_depth_top`` contains, has been laid out only in this way.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - area (um2)
     - utilization
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - RTL
   * - csd_interest
     - 9,576
     - 0
     - 1,299
     - 41.8%
     - +817.5 / +1155.4
     - +47.0 / +7.2
     - 0dedbfa
   * - csd_csr
     - 18,437
     - 0
     - 2,141
     - 53.4%
     - +679.2 / +1090.0
     - +70.2 / +15.0
     - 0dedbfa
   * - csd_depth_out
     - 18,528
     - 3
     - 3,366
     - 45.1%
     - +579.5 / +746.8
     - +82.1 / +9.3
     - 8f2ee40
   * - csd_path
     - 22,237
     - 10
     - 10,637
     - 42.8%
     - +93.7 / +523.7
     - +70.3 / +33.2
     - d0cac73
   * - csd_in
     - 26,043
     - 0
     - 3,420
     - 44.1%
     - +549.2 / +814.9
     - +86.3 / +34.1
     - 8f2ee40

The csd_interest, csd_csr and csd_depth_out runs used a port clock with a fixed 150 ps latency in place of the reference flop, and none of the five balanced the macro clocks.

Netlist reset check
-------------------

``make gls-reset`` simulates each unit's layout-size netlist, as ``make synth SYN_SIZE=layout`` writes it, in Icarus with the platform's ASAP7 RVT cell models and RAM macro models. Every flop and every macro word starts at X. ``rst_n``, ``aresetn`` and ``presetn`` are held low for 16 cycles of a running clock and released together, and a quiesce input is high while its reset is low, as the top's reset synchronizer drives it. Inputs change at the falling edge and outputs are sampled just before the next rising edge, in each of the 128 cycles from cycle 2 to cycle 129, the first rising edge after the release being cycle 1. We start at cycle 2 because the first edge moves the unit out of its reset state and a register behind that state needs one edge more. The run synthesizes the netlists it lacks. ``make gls-reset-<unit>`` checks one unit.

Every control output must be known in every checked cycle, and a payload output only in the cycles in which its qualifier is asserted, as AXI4, AXI4-Stream, APB and the unit interfaces of ``design.rst`` allow. Control outputs are the valid, ready, request, grant, enable and hold outputs, the row and path marks, the parameter sets, the status values (``in_all_now``, ``in_csr_period``, ``interest_csr_mask_on``), ``irq`` and the event pulses. A payload is the data sent with a qualifier, for example ``axi_awaddr`` and ``axi_awlen`` with ``axi_awvalid``, an eye's ``tdata``, ``tuser`` and ``tlast`` with its ``tvalid``, or a struct port with its ``_valid``. Both lists are kept in ``dv/gls/gls_reset.py``, and an output that is in neither list fails the unit before the simulation, so a new port has to be classed first. The pairs that the port names do not give are these:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - payload
     - qualifier
   * - ``prdata``
     - ``psel``, ``penable`` and ``pready`` high and ``pwrite`` low
   * - ``pslverr``
     - ``psel``, ``penable`` and ``pready`` high
   * - ``path_synth_rd_data``, each eye's word
     - that eye's ``synth_path_rd_en`` one cycle earlier (``PATH_RD_LAT``)
   * - ``synth_path_rd_addr``, ``synth_lbuf_rd_addr``, ``lbuf_synth_rd_data``, each element
     - the element's ``rd_en``, ``rd_req`` or ``rd_rvalid`` bit
   * - ``gmatch_tstore_prior_frame`` and ``_row``, the same of csd_lmatch
     - the matcher's ``tstore_prior_req``
   * - ``in_all_sof_frame``
     - ``in_all_sof_valid``
   * - ``frame`` of every ``csd_evt_t`` output
     - any pulse bit of the same output

The data and valid inputs and the parameter sets are held at 0 and the sink ready inputs at 1, so most qualifiers stay low. Three units get a short transfer, so that some payloads are checked at all. csd_csr gets an APB read of every word of the register map from cycle 8 to cycle 119 and sees X on the frame tags of its event inputs and on ``in_all_sof_frame``, as their sources leave them while idle. csd_tstore gets a prior request from each matcher, at cycles 10 and 40, and csd_in gets the first line of a 32 by 16 frame on both cameras from cycle 20 to cycle 51.

The platform's ``fakeram7_256x32`` and ``fakeram7_2048x39`` models carry an edge-sensitive path that Icarus rejects, so the run compiles copies of them without their specify block in the build folder. ``fakeram7_64x256`` ships as an empty blackbox and is modelled in ``dv/gls/fakeram7_64x256.v``, and the register file macro in ``dv/gls/fakeregfile_32x46.v``, because the platform's netlist model of it does not compile.

Every unit passes: no control output is X in any checked cycle, and every payload is known in every cycle in which it was checked.

.. list-table::
   :header-rows: 1
   :widths: 13 11 25 28 16 7

   * - unit
     - cells (macros)
     - payload checked (cycles)
     - payload X while its qualifier is low
     - Icarus compile / run, peak memory
     - RTL
   * - ``csd_interest``
     - 8,794
     - none
     - ``interest_gmatch_peak``
     - 1.1 s, 104 MB / 1.2 s, 37 MB
     - current
   * - ``csd_csr``
     - 10,809
     - ``prdata`` and ``pslverr`` (56)
     - none
     - 1.5 s, 173 MB / 2.1 s, 67 MB
     - 0dedbfa
   * - ``csd_path``
     - 11,702 (10)
     - none
     - ``path_synth_rd_data`` of both eyes, the ``path_csr_evt`` frame tag
     - 1.7 s, 161 MB / 2.5 s, 60 MB
     - current
   * - ``csd_depth_out``
     - 25,041 (3)
     - none
     - ``synth_path_rd_addr`` of both eyes, ``disp_tdata``, ``disp_tuser``, ``disp_tlast``, ``cmd_tdata``, ``cmd_tuser``, ``cmd_tlast``, ``depth_tstore_map``
     - 2.5 s, 270 MB / 2.3 s, 99 MB
     - 9c0bc49
   * - ``csd_in``
     - 20,489
     - ``in_lbuf_pix`` (32), ``in_lbuf_line`` (1), ``in_all_sof_frame`` (1)
     - ``in_lbuf_pix``, ``in_lbuf_line``, ``in_all_eof``
     - 2.4 s, 215 MB / 2.3 s, 78 MB
     - 629b596
   * - ``csd_dense``
     - 31,023 (32)
     - none
     - none
     - 3.8 s, 369 MB / 5.6 s, 141 MB
     - 629b596
   * - ``csd_synth``
     - 61,486 (2)
     - none
     - ``synth_lbuf_rd_addr`` of all four readers, ``synth_path_rd_addr`` of both eyes, ``tdata``, ``tuser`` and ``tlast`` of both eyes
     - 5.5 s, 601 MB / 6.4 s, 219 MB
     - 629b596
   * - ``csd_tstore``
     - 61,085 (8)
     - ``tstore_gmatch_prior`` and ``tstore_lmatch_prior`` (1 each)
     - ``tstore_gmatch_prior``, ``tstore_lmatch_prior``, ``axi_awaddr``, ``axi_awlen``, ``axi_wdata``, ``axi_wlast``, ``axi_araddr``, ``axi_arlen``
     - 4.6 s, 608 MB / 6.1 s, 223 MB
     - 9c0bc49
   * - ``csd_gmatch``
     - 113,430 (2)
     - none
     - ``gmatch_lbuf_tile_addr``, ``gmatch_lmatch_gres``
     - 9.9 s, 1,117 MB / 12.2 s, 414 MB
     - 8f2ee40
   * - ``csd_lmatch``
     - 178,595 (7)
     - none
     - ``lmatch_lbuf_tile_addr``, ``lmatch_dense_sparse``
     - 16.9 s, 1,763 MB / 20.0 s, 653 MB
     - 9c0bc49
   * - ``csd_lbuf``
     - 54,749 (84)
     - none
     - ``lbuf_all_line``, ``lbuf_interest_col``, ``lbuf_gmatch_tile``, ``lbuf_lmatch_tile``, ``lbuf_synth_rd_data`` of all four readers, ``lbuf_synth_meta``
     - 5.4 s, 571 MB / 6.1 s, 210 MB
     - 9c0bc49

The ``csd_tstore`` netlist with its write queues in register file macros (``make synth-csd_tstore SYN_SIZE=layout``, 20,153 cells) also leaves reset with no output part unknown (``make gls-reset-csd_tstore``).

The payloads that are X while their qualifier is low are registers without a reset that are loaded only by a transfer, and RAM read data. At the pins of ``csd_top`` that means the eye ``tdata``, ``tuser`` and ``tlast`` until the first eye line, and the AXI ``awaddr``, ``awlen``, ``wdata``, ``wlast``, ``araddr`` and ``arlen`` until the first DRAM access. ``csd_depth_top`` has the same on its disparity and command streams. The frame tag of ``path_csr_evt`` is X while none of its pulses is set. csd_csr indexes its statistics by that tag in every cycle, and its own run, which reads every statistics register with X tags at its inputs, shows them known.

Netlist top-level test
----------------------

``make gls-top`` runs the layout-size top-level test of ``make top-layout`` (``dv/tb/csd_tb_layout.cpp``, W 640, FRAME_H 80, P 4,115) on ``csd_top`` with some of its units replaced by their netlists from ``make synth-<unit> SYN_SIZE=layout``. ``GLS_TOP_UNITS`` names the units and ``GLS_TOP_ARGS`` passes the plusargs of ``make top-layout``, by default two frames of ``slanted_planes``, so that the second frame reads the prior of the first from DRAM. The other units stay RTL. The harness checks what it checks in ``make top-layout``: every stage against the model, every eye pixel, the exact output delay of every line, the counters and the prior written to DRAM. The target is not part of CI.

Each netlist is renamed and placed behind a wrapper with the unit's RTL ports (``dv/gls/gls_wrap.py``), because synthesis flattens the unpacked ports ``csr_all_params`` and ``unit_csr_evt`` into vectors, element 0 in the top bits. The combinational cells are the platform's ASAP7 RVT models. Verilator reads the platform's flop primitives too, but a flop that feeds another flop then passes its new value on at the same clock edge (a chain of three flops moved a bit through all three in one cycle), so the two flops that synthesis uses are modelled in ``dv/gls/asap7_seq.v`` with nonblocking assignments. The RAM macros are the models in ``dv/gls``. A write replaces the addressed word, as the platform's Liberty describes a plain one-port RAM, whereas the platform's own models OR the new word into the old one. As in the platform's models, the read data is unknown after a cycle without ``ce_in``. Verilator has no X, so an unknown value is a random value that is drawn once at start-up (``+verilator+rand+reset+2``), which holds for every flop and for the read data of each macro.

The checkers bound to a replaced unit and to its sub-modules are left out, because their nets are gone. The stages are compared at the unit boundaries, which ``csd_top`` keeps. The monitor reads three things inside units, and each is left out when its unit is a netlist: the right-to-left global field in ``csd_gmatch`` (``rl_kept`` and ``rl_k`` of the gres stage), the line paths in ``csd_path`` (the path stage, reported as not observed, while the eyes that render from them are still compared) and the late prior rows in ``csd_tstore``, which only feed cover points.

``make gls-top`` runs at the current RTL, seed 1, on the 8-core machine beside layout jobs:

.. list-table::
   :header-rows: 1

   * - units as netlists
     - cells (macros)
     - run
     - result
     - Verilator / C++ build, peak memory
     - run time, peak memory
   * - ``csd_lbuf`` and the six below
     - 166,192 (140)
     - one frame of ``slanted_planes``, 526,890 cycles
     - pass: every compared stage and every eye line equal to the model, the prior buffer equal, every line at exactly ``OUT_DELAY``
     - 851 s, 3.14 GB / 2,126 s, 0.61 GB
     - 176 s, 54 MB
   * - ``csd_in``, ``csd_interest``, ``csd_dense``, ``csd_path``, ``csd_tstore``, ``csd_csr``
     - 105,067 (56)
     - two frames of ``slanted_planes``, 1,061,840 cycles
     - pass: every compared stage and every eye line equal to the model, both prior buffers equal, every line at exactly ``OUT_DELAY``, 40 DRAM reads
     - 375 s, 2.06 GB / 730 s, 0.57 GB
     - 351 s, 54 MB
   * - the same
     - 105,067 (56)
     - one frame, 526,890 cycles
     - pass
     - as above
     - 111 s, 54 MB
   * - ``csd_interest``, ``csd_csr``, ``csd_path``
     - 31,305 (10)
     - one frame, 526,890 cycles
     - pass
     - 48 s, 0.72 GB / 329 s, 0.51 GB
     - 62 s, 54 MB

The runs exercise every macro type but ``fakeram7_64x28``, which only ``csd_lmatch`` uses: ``fakeram7_2048x39`` and ``fakeram7_256x32`` in csd_dense and csd_lbuf, ``fakeram7_64x256`` in csd_path and ``fakeregfile_32x46`` in csd_tstore. In these runs no unit among them used read data held over a cycle without ``ce_in`` in a way that reached a compared stage, an eye or the prior, which does not rule it out for other scenes or for the three units that have not run as netlists.

The whole top has not run. Verilator's conversion time grows much faster than the netlist: 48 s for the three small units, 375 s for the six and 851 s for the seven, while a build with all ten units was stopped after 35 minutes at 5.0 GB with the conversion unfinished, and one with eight units (all but ``csd_gmatch`` and ``csd_lmatch``) after 10 minutes. Alone, the netlists of ``csd_lbuf``, ``csd_synth`` and ``csd_gmatch`` convert in 78 s, 84 s and 151 s, at 1.1, 1.3 and 2.0 GB. The time goes into module inlining (``V3Inline``), which we found from the stage times of ``--stats`` and from samples of the call stack of ``verilator_bin`` during the conversion. Every sample in that stage stopped in one loop over each cell instance that walks a list of the instance's module, which we read as a walk over all instances of the module, so the work grows with the square of the instance count of each cell type. Synthesis maps every unit to the same few cell types, so netlists put together add up their instance counts. With four units as netlists (52,894 cells) the conversion took 198.8 s of CPU time, at least 67 s of it in inlining, and ``no_inline``, ``--flatten`` or ``inline`` directives for the cell types all stayed in the same loop. A conversion with every netlist as a Verilator hierarchical block (``--hierarchical``) took 141.1 s for the same four units, but each block run reads every netlist, and with ``csd_lbuf``, ``csd_gmatch`` and ``csd_synth`` added it passed 6 GB, so ``make gls-top`` does not use it. Converting each netlist in a run that reads only that netlist has not been tried.

To show that the run can fail, one flop of a copy of the ``csd_interest`` netlist was given its own output as data input, which holds bit 3 of ``interest_gmatch_peak`` at its start-up value. The three-unit run on that copy (``make gls-top`` with ``GLS_NETLISTS`` pointing at it) failed with 51 of 100 peak beats different and 29 lines of each eye different.
