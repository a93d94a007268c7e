Known issues
============

These are the failing tests, the missed or unmeasured targets, the parts that are not built or not proved, and the weaknesses of the block that tests, reviews or reading the design have shown. Every figure names the make target that measured it.

Failing tests
-------------

``dv/known_failures.txt`` lists the tests of ``make test`` that are known to fail. They run in every ``make test`` and are reported as failed, but they do not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - failure
   * - ``top-scene_repeated_texture``
     - The test fails on the valid share alone, with 10.6% of textured unoccluded pixels valid at 128x64 and 100.0% of valid disparities within one pixel. The stripes fill the frame and are ambiguous, so they stay invalid. The RTL equals the model on every stage (see the accuracy entries below).
   * - ``top-scene_tiled_wall``
     - The test fails on the valid target alone, with 95.3% of valid disparities within one pixel and 74.6% of textured unoccluded pixels valid at 128x64. The RTL equals the model on every stage, and the algorithm misses (see the accuracy entries below).
   * - ``top-scene_slanted_box``
     - The test fails on both targets, with 92.0% of valid disparities within one pixel and 61.2% of textured unoccluded pixels valid at 128x64. The RTL equals the model on every stage, and the algorithm misses (see the accuracy entries below).
   * - ``top-scene_stripes_box``
     - The test fails on both targets, with 85.2% of valid disparities within one pixel and 2.1% of textured unoccluded pixels valid at 128x64. The RTL equals the model on every stage, and the algorithm misses (see the accuracy entries below).

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - one CI run within half an hour
     - Not met in the last run, at 2bad8a8: ``bash .ci/run`` took 36.2 minutes on 8 cores, ``make test`` 27.6 of them and ``make formal`` 29.2 beside the other steps. ``top-cut_hold_sweep`` alone ran 9.6 minutes on the coverage harness (``doc/implementation.rst``).
   * - accuracy on every generated scene
     - Not met. The figures count every disparity beat of the depth build with its valid bit set, on every line and occluded pixels included, against the disparity of the surface that the left pixel shows, and take the valid share over the textured, unoccluded pixels of every line (``make accuracy``, table in the README). ``repeated_texture`` has 100.0% within one pixel at every size and 9.5% to 10.8% valid. The stripes have the same luma at d = 2, 10 and 18, so their blocks are ambiguous and stay invalid, and no search on luma alone can do better. Local blocks on the stripes under a global block that peaks on the noise box search 18 to 22, where only the alias at 18 matches, and their guard window of 5 to 36 brings in 10, 26 and 34, so these blocks are ambiguous too. The fine rows just above and below the box still keep a few alias samples at 18, whose windows hold box rows, and the median's rules for rows beside empty rows clear them (``design.rst``, dense fields). ``tiled_wall`` misses the valid target at 128x64 (74.6%) and 256x64 (68.6%), with 95.3% or more within one pixel. Much of the wall keeps no sample, so at 256x64 only about 8% of its textured pixels are invalid with a path value that would be right, and no flag rule can reach 80% there. ``slanted_planes`` misses the first target at 128x64 (93.6%, with 80.3% valid). Every other scene meets both targets at every size. These are the best figures of the flag rules tried so far (the candidates and their figures are in the commit messages of the dense-field and line-flag changes), and the misses on ``tiled_wall`` and ``slanted_planes`` at 64 lines high stand as limits of the matching, which keeps no sample on much of the wall and dense values 1 to 2 pixels off on the steeper plane.

       ``slanted_box`` and ``stripes_box`` repeat ``slanted_planes`` and ``repeated_texture`` in value noise, with camera noise of 2 levels and no prior. ``slanted_box`` misses both targets at 128x64, with 92.0% within one pixel and 61.2% valid. Only 63% of its textured unoccluded grid points keep a sparse sample, the box is 53.7% valid and the background 62.9%, and 657 of the 681 wrong disparities are 1 to 2 pixels off, most of them too large and on the background. At 256x64 it meets both (97.0% and 86.2%), although its box is only 57.9% valid there. ``stripes_box`` misses the valid target at every size (2.1% to 10.2%) and the first target at 128x64 (85.2%) and 1920x128 (94.3%). The stripes stay invalid as in ``repeated_texture``, but here the box is invalid as well on most of its pixels at 64 lines high (13.3% valid at 128x64 and 22.9% at 256x64, against 79.7% and 76.5% for the noise box of ``repeated_texture``), and 61.2% valid at 256x128. The median's rules for rows beside empty rows lowered these box shares, from 30.7%, 26.4% and 83.2% (and 94.7% and 90.8% for ``repeated_texture``'s box), while they raised the share within one pixel. Its wrong disparities are the box's d = 20 carried onto the stripes next to the box (the two lines under it at 128x64, the ten lines above it over a third of its width at 256x64, the line above and the line under it at 256x128) and kept alias samples at d = 18 and d = 2, which spread down the stripes under the box and along the right edge of the frame. These box and background shares were counted by a local program that runs the measure of ``make accuracy`` with the texture mask cut to the box or to the rest of the frame.
   * - accuracy across horizontal depth edges
     - The three lines between fine rows *j* and *j* + 1 keep their flags only where the fused rows differ by at most 2 at the block sample (``design.rst``, paths). Where the rows lie on two surfaces the lines are therefore invalid, although each of their pixels shows one of the two surfaces, because the interpolated path ramps between them and no line path follows the edge. The wrong disparities left on interpolated lines lie between two rows that agree with each other but not with the surface, for example 894 of the 1,400 wrong disparities of ``slanted_planes`` at 256x64 with the line rule alone, counted on the model's disparity beats with a local program, where the dense values on the slope are 1.1 to 2 pixels off. No flag rule of the paths can clear them without clearing the rows themselves.
   * - accuracy on other seeds
     - The scenes were also run on eight other seeds each at 128x64, 256x64 and 256x128, by the program of ``make accuracy`` on scenes that ``scenes.py`` wrote from local copies of the configuration with the seed of ``scenes.json`` times 100 plus 1 to 8. Of the 192 runs of ``box``, ``box_aligned``, ``tiles``, ``tiled_wall``, ``slanted_planes``, ``occluding_box``, ``depth_edge_wide`` and ``offset_pos``, 169 meet both targets with the dense and line rules of this RTL, run on the model before the two rule sets were built in one tree (133 with neither). How these misses spread over scenes and sizes was not recorded.
   * - valid share on small frames
     - The fill flags clear the flag across depth edges and over gaps of more than 16 blocks, and the fusion clears it in left occlusions (``design.rst``, dense fields, fusion). The median gives some of it back: an empty row between two rows with samples takes the flags of the row below, a long gap is valid unless the row above shows the same surface, and a pixel without a valid value of its own takes the consensus of three or more valid taps of rows with samples. What remains invalid on frames 64 lines high lies mostly where the sparse field keeps nothing for several rows, as on the left part of ``tiled_wall``, and a long gap under an invalid row above is made valid on the strength of its two samples alone.
   * - 425 MHz on ASAP7 in synthesis
     - Every unit at both sizes and both tops whole at the layout size meet it at the slow corner (``make synth``, ``make synth SYN_SIZE=layout``, ``make synth-tops SYN_SIZE=layout``), but without wire parasitics. The tops were not synthesized whole at full size. Whole-top timing cuts the paths from the reset synchronizers, as the unit runs cut the reset ports (``syn/synth/tops.sdc``).
   * - 425 MHz on ASAP7 in layout (``make pnr``)
     - Not met, because ``csd_top`` has not been laid out. ``make pnr`` runs 17 flows, and on the 8-core machine with other jobs a detailed route of 27,000 to 30,000 cells took 45 to 65 minutes, with one route at a time, so the whole build takes longer than one working session, and the build folder of one session has not been kept for the next. In the last run of all blocks ``csd_gmatch_cell``, ``csd_lmatch_half``, ``csd_lbuf_decbank`` and ``csd_interest`` were hardened with no violation, seven more blocks passed global routing and were waiting for their detailed routes when the runs were stopped, and ``csd_lbuf_ycbank`` missed (layout table of the README). ``csd_csr`` has since been hardened alone on the current RTL with no violation, in 2 hours 15 minutes beside other work. A run of ``make harden-csd_in`` on the current RTL that followed it was stopped 30% into the first pass of detailed routing, to leave the machine to the CI run. ``csd_synth_eye`` (40,827 cells), ``csd_dense`` (47,475 cells) and ``csd_gmatch`` (61,031 cells after global routing) are above the 40,000 cells we aim at for a block.

Layout
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - ``csd_path`` in layout
     - With the image buffer RAMs on opposite edges and the 914 pins on every free edge (``implementation.rst``), ``make harden-csd_path`` passed global routing with +2.1 ps of setup at WC and hold repaired to the margin. Detailed routing has not run. With the flow's macro placer global routing was left with 384 overflows where the read buses of the four RAMs met, and with all pins on the bottom edge global placement diverged (GPL-0305). Since that run csd_path has gained its near plane, row samples and first-lines buffer, and ``make synth-csd_path SYN_SIZE=layout`` now gives 43,350 cells, above the 40,000 cells we aim at for a block. Most of the growth is the first-lines buffer (two copies of 2,560 bits) and the row samples (1,600 bits), which stay in flops below the 4,096 bits from which ``csd_ram_sp`` uses a macro. Putting them into macros has not been tried, and the layout flow has not run on this RTL.
   * - ``csd_gmatch`` in layout
     - With a clock tree of its own for the cells, ``make harden-csd_gmatch`` passed global routing with +422.0 ps of setup (WC) and +33.2 ps of hold (BC), but its top has 60,903 cells and its detailed routing has not run. Fed like RAMs from far nets of the register tree by ``cts_setup.tcl``, the cells' clock pins came at 602 to 1,032 ps against a flop mean of 616 ps, and clock tree synthesis ended at -97.6 ps of hold on their token inputs. A run without pin access to the cell abstracts stopped in global routing. A fourth run on the current RTL ended clock tree synthesis with 48,242 cells after 12,459 hold buffers and -178.4 ps of hold, and then passed global routing with 61,031 cells, +390.0 ps of setup and +25.4 ps of hold after repair. It has not been routed.
   * - ``csd_dense`` in layout
     - On a die fitted to its RAMs ``make harden-csd_dense`` passed global routing with +243.1 ps of setup (WC) and +35.8 ps of hold (BC), and its detailed routing stopped 20% into the first pass at 10.5 GB with no violation and no error in its log, for a cause we have not found. On the default die, which is mostly empty rows whose rail vias the router holds as shapes (``implementation.rst``), detailed routing was killed at 19.5 GB, and the flat run at 14 GB. The last run on the same RTL reached the same global routing figures and was waiting for its detailed route when the runs were stopped.
   * - ``csd_synth`` in layout
     - The flow's macro placer found no balanced partition for the two eyes of ``csd_synth`` (MPL-0045), so ``syn/pnr/csd_top/csd_synth/macro_place.tcl`` places them side by side on the 293 um die. With it global placement of ``csd_synth`` diverged (GPL-0305), on the eye's abstract from global routing, so both attempts stopped before global routing. The cause has not been looked into.
   * - layout blocks of ``csd_lbuf``
     - ``csd_lbuf`` is laid out from ``csd_lbuf_ycbank``, placed once per camera, ``csd_lbuf_decbank`` and the logic around them (``design.rst``, line memory layout), and ``csd_lbuf_decbank`` is hardened with no violation. ``csd_lbuf_ycbank`` missed in two attempts (``implementation.rst``, clock trees). Clocked with the flop mean, its 25 macros needed 5,338 hold buffers and ended clock tree synthesis at -109.6 ps of hold. With each macro clocked 50 ps ahead of its own write registers it needed 3,655 and ended at -106.4 ps on the reset input of a bank's synchronizer, with -81.2 ps on the macro write data, and both times global routing was still removing overflow when it was stopped (iteration 24 and 13 of 30). The cause is the register tree itself, whose flops are 236 ps apart for setup and 350 ps for hold on the 261.5 by 529.9 um die, so neither the port delays, which are taken from one flop, nor the macro clocks can match every register.
   * - layout blocks of ``csd_lmatch``
     - ``csd_lmatch`` is laid out from two copies of ``csd_lmatch_lane`` beside its four halves (``design.rst``, layout partition). The lane passed global routing with +537.9 ps of setup (WC) and hold repaired to the margin, but with 46,693 cells after hold repair it is above the 40,000 we aim at, and its detailed routing has not run. ``csd_lmatch`` has not been floorplanned, because its floorplan needs the abstracts of both blocks. The macro placer puts six of the lane's strip RAMs along the bottom edge and six along the top, although all twelve share one address. In the last run the lane had 37,703 cells after clock tree synthesis and was in global routing when the runs were stopped.
   * - flat unit layout (``make pnr-units``)
     - ``make pnr-units`` lays each unit out flat, and five units pass (``implementation.rst``, on older RTL). The larger ones did not route in the machine's memory, which needs 8 to 10 GB at 25,000 cells and about 22 GB at 85,000. ``make pnr`` replaces these runs.
   * - ``csd_lbuf`` in layout
     - The flat run of ``csd_lbuf`` stopped after clock tree synthesis with hold missed by 38.1 ps (WC) and 120.5 ps (BC) on the pixel port's input register ``pix_s1``, because the constraints take the port delays from a flop whose clock arrives earlier than that of ``pix_s1``. The hierarchical blocks of csd_lbuf use the same constraints, and ``csd_lbuf`` itself has not run.
   * - hold on the ``csd_gmatch`` bank RAMs
     - The flat layout of ``csd_gmatch`` ended hold repair at -6.7 ps on a macro address input, because a path of one gate from an input port to a macro pin has only the 20 ps minimum input delay against the macro's 50 ps hold time (``make hold-csd_gmatch SYN_SIZE=layout``). The bank RAMs are written from registers of csd_gmatch (``design.rst``, global matcher storage), and the hierarchical run repaired hold to +33.2 ps (BC) after global routing but has not been routed.
   * - RAM macro clocks in layout
     - ``syn/pnr/cts_setup.tcl`` replaces the flow's tree for the RAM macro clock pins, which clocked the macros of ``csd_tstore`` up to 125 ps after its latest flop (``implementation.rst``). With it the macros of ``csd_tstore`` and ``csd_synth`` come within 15 ps of the flop mean, but in ``csd_lbuf``'s flat run they spread from 62 ps before to 188 ps after it, with placement parasitics, which overstate long clock wires.
   * - fast models of hardened blocks
     - ``write_timing_model`` builds each clock-to-output arc from the latest arrival over every corner that the run knows, so a fast model written with both corners loaded carries the slow corner's delays (335 ps to ``token_q[111]`` in ``csd_gmatch_cell`` against 157 ps at BC on the routed cell). Every block hardens with a second, fast-only run for its fast model, which has now run for ``csd_gmatch_cell``, ``csd_lmatch_half`` and ``csd_lbuf_decbank``. No parent has yet used these models.
   * - parameters of blackboxed blocks
     - The flow's netlist reader stops on the localparams and genvars that Yosys leaves on the instances of a blackboxed block (STA-0171), so ``syn/pnr/block_params.tcl`` removes them in the flow's canonicalize step. In the flow's synthesis of ``csd_lmatch`` with both of its blocks blackboxed no parameter was left on the six instances, and the run stopped at the missing LEF masters of the blocks (ORD-2013), as it must before they are hardened. ``csd_top`` depends on the step too.
   * - block sources in a parent
     - ``syn/pnr/common.mk`` leaves the sources of a parent's blocks out of its file list, so that every parent reads its blocks from their abstracts only. This was checked by expanding the make variables and by the flow's synthesis of ``csd_lbuf`` on stand-in abstracts, not by a run of ``make pnr``.
   * - power grid of the leaf floorplans
     - The floorplan of ``csd_lmatch_lane`` reports 24 missing M4-M5 vias on one VDD stripe at x = 18.56 um, beside macros at x = 4 um (PDN-0110), and those of ``csd_lbuf_ycbank`` and ``csd_lbuf_decbank`` remove M4-M5 vias of VSS 434 and 440 times (PDN-0195, ``make pnr-floorplan-<block>``). The cause of either warning was not looked into.
   * - ``_typ.lib`` of a block
     - The flow's block rule expects ``<block>_typ.lib``, while a block with two corners writes ``<block>_WC.lib`` and ``<block>_BC.lib``, so ``make harden-<block>`` copies the slow model to ``_typ.lib`` for the parent's synthesis. Running the flow on a parent config directly, without ``make pnr``, stops at the missing file.

Proofs and netlist runs
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - sizes of the ``csd_tstore`` proof
     - ``make formal`` proves the AXI channel logic without a bound at reduced sizes: words of two bits, data queues of 4 words rather than 32, bursts of up to 4 beats rather than 16, 4 jobs and 4 bursts a queue rather than 8, and read jobs of one beat. With 8 jobs and bursts a queue (``AW_MAX`` 8 in the harness) PDR had proved 14 of the 18 assertions when it was stopped after 40 minutes. ``pipe_quiesce`` is held low, so the dropping of old jobs, words, bursts and responses after a pipeline reset is checked only by ``csd_tstore_axi_chk`` in simulation. ``csd_fifo_ram`` is proved at its real depth of 32 words by k-induction with invariants in its harness, because PDR at that depth had not finished after 20 minutes.
   * - frame-end proof of ``csd_path``
     - ``make formal`` proves three of the seven property groups of ``formal/csd_path/csd_path_frame.sby`` without a bound (``order`` by k-induction of depth 8 in 13 s, ``lines`` and ``intervals`` by PDR in 8 s each, 14 s of wall time for ``make formal-csd_path_frame``). ``bases``, ``finish`` and ``render`` were still open when PDR stopped at its limit of 11 minutes each on the current harness, with the invariants of ``order`` assumed, and ``bases`` is not k-inductive at depth 8. ``no_bases`` passed in 11 s but assumes the ``bases`` lemmas, so it does not count as proved, so ``make formal`` leaves them out (``PATH_FRAME_TASKS``) and only ``csd_path_chk`` asserts them, in every simulation. The ``render`` group still asserts that every line marked with the hold's parity past the hold's line was built for the hold's own frame. While the hold rests past the end of a frame of one line, csd_path can mark the frame two on, which ``design.rst`` allows and ``csd_path_chk`` accepts (``make test-csd_path``), so that group cannot be proved as written. The proof covers *W* = 32 and *H* of 16 or 32 with one parameter set for both parities, leaves out frames without lines, and is a safety proof only, so an interval that waits forever for a base is not found. Of three faults planted on copies of the tree, one that read a base past the last at the bottom edge hung the unit test, which its cycle watchdog caught while the checker saw no build start, and the ``order`` group (in 12 s) and the checker's slot assertion in ``make test-csd_path`` found the other two.
   * - the whole top on the netlist
     - ``make gls-top`` has run the layout-size top-level test with six units as netlists (``csd_in``, ``csd_interest``, ``csd_dense``, ``csd_path``, ``csd_tstore`` and ``csd_csr``) for two frames, and with ``csd_lbuf`` added for one frame, and both pass. ``csd_gmatch``, ``csd_lmatch`` and ``csd_synth`` have not run as netlists in any top-level test, so neither has ``fakeram7_64x28``. Verilator's conversion of several netlists together spends its time in module inlining, whose work grows with the square of the instance count of each cell type, so a build with all ten was stopped after 35 minutes at 5.0 GB (``implementation.rst``, netlist top-level test). ``csd_top`` synthesized whole was not simulated.
   * - ``make gls-reset``
     - It checks nearly idle units with the parameter sets at 0 and one reset of all three domains together, with the unit's reset ports driven directly, so the reset synchronizers, the glue of the tops, a reset in mid-operation and a reset of one domain alone are not in it. Only csd_csr, csd_in and csd_tstore get a transfer, so 72 of the 79 payload parts in the 11 units never have their qualifier asserted and are not checked, among them every eye, disparity, command and AXI payload. Only csd_csr sees X on payload inputs beside a low qualifier. The camera line of csd_in sets the frame size through fixed positions of ``width`` and ``height`` in ``csd_params_t``.
   * - RAM macro models
     - The platform's macro models OR a write into the addressed word and return X read data after every cycle without ``ce_in``, where ``csd_ram_sp`` replaces the word and holds its read data. ``make gls-top`` uses the models of ``dv/gls``, which replace the word and keep the unknown read data, and its runs found no unit that needs the held data in their scene. ``make gls-reset`` still compiles the platform's ``fakeram7_256x32`` and ``fakeram7_2048x39`` models, and no control output in the reset check depends on the write. No unit uses ``fakeram7_2048x39`` at the layout size in ``make gls-reset``, so that model is compiled there but not exercised.
   * - ``make gls-top``
     - Verilator has no X, so an unknown flop or read word is a random value drawn once per seed, and a netlist can pass on a value that Icarus would show as X. The run uses one scene and seed 1, with no backpressure, input faults, resets in traffic or DRAM faults, and its cells are zero-delay, so it says nothing about timing. Inside a netlist unit the checkers are left out, and so are the gres ``rl_kept`` and ``rl_k`` fields of ``csd_gmatch`` and the path stage of ``csd_path``, whose lines are checked only through the eyes. The flop models are written for this run (``dv/gls/asap7_seq.v``), because Verilator mis-schedules the platform's flop primitives.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - unit
     - weakness
   * - csd_synth take-up after one-line frames
     - An eye that a drop finds holding the first line 0 after the checked line takes it again once its stages are empty, about 30 cycles after the check by our count from the RTL. In a run of one-line frames that check can come after the deadline of that line 0, for example 46 cycles after it in phase 11 of ``make test-synth`` (test build, *W* = 64, frames 40 cycles apart) and 142 cycles after it in the same phase of ``make test-synth-full``, so the line is walked with less than its lead. It left at its release time in both with the path shapes of that phase. A path that needs the whole lead, such as one that opens with a run of MR commands as long as the line, has not been run in this case and could leave late. With the eye's lead at full size (287 cycles), *W* = 64 and *P* = *W* + 64, the check comes lead - 65 - *g* cycles after that deadline, where *g* is the time from the cut line's start to that line 0, so nearly 222 cycles when the frames follow each other closely. An eye that goes back more than one frame behind the path hold in this way is reached only in ``top-cut_chain``, where both eyes are dropped in the runs of one-line frames, and not in ``make test-synth`` or in a top-level test that passes.
   * - register access
     - ``pstrb``, ``pprot``, addresses that are not word-aligned and strobed writes to ``IRQ_STATUS`` and the counters are checked by ``top-reg_access`` and ``top-depth_reg_access``, on one seed. An event in the same cycle as the write that clears its counter or status bit is not placed by any test, because the ports do not show the cycle in which an event happens.
   * - resets
     - Assertion is synchronized too, so after power-up a domain holds its random state until its reset has been seen for 6 cycles of a running clock. The testbench enables assertions only after that.
   * - APB wait states after ``presetn``
     - The harness's APB master takes any number of wait states for 16 cycles after ``presetn`` and fails an access with wait states only after that. The exact count in the first cycles after the release (``interface.rst``, Resets) is checked only by ``top-apb_after_reset`` and ``top-depth_apb_after_reset``, for setups in cycles 1 to 8 after a release aligned to ``clk``.
   * - start-of-frame copy after a frame closed early
     - The copy waits for pixels still in the skid (``interface.rst``, Simultaneous requests), which software cannot see. In ``top-cut_burst`` the one-line frame cut after 40 of its 64 pixels starts after a frame closed at a line end, so its own copy may take 6 cycles. At the next ``tuser[0]`` the RTL took into the closed frame's set a write whose access phase ended 34 cycles after that beat, and into the next set one that ended 35 cycles after it, where 6 cycles and 24 black pixels alone give 30. The 4 cycles more match the pixels that the copy at the frame's own start held in the skid, which the line never drains because it has no blanking. This was seen once with the write start moved in a copy of the test that was not committed. The run tests place their writes after the limit with the waiting pixels counted and at least a quarter of the way to the next start of frame.
   * - random configurations
     - ``top-random_regs_1`` to ``top-random_regs_4`` run six frames each, with a random set every frame and a new size in most of them, written in two parts at random cycles but at least 200 cycles away from every start of frame, because the cycle of the copy cannot be seen at the ports. ``OUT_DELAY`` stays within the limit of the wider of each pair of neighbouring frames, no frame is faulty, and the sinks are ready 55% to 100% of the cycles with bursts of up to 64 cycles held off, which in these runs delayed no eye line past its release time, so catching up is not exercised. On seed 1 the four runs have the mask on in one frame of 24 and a prior in 9, and the scenes were made for the reset registers, so many blocks are ambiguous under the random margins. ``TEX_THRESH`` written 8 higher in the harness's copy of the set than in the engine went unnoticed on ``top-random_regs_1``, so a small change of the threshold need not show in these scenes.
   * - random configurations, depth build
     - ``top-depth_random_a``, ``top-depth_random_b`` and ``top-depth_random_small`` run 8, 8 and 10 frames on one seed each at P = 832, in frames of 64 x 32 and up (32 x 16 in the last), with no input error, reset or dropped line. A stream is stopped for at most two line periods, so every stream stays within its window. Register writes keep at least a line period away from each start of frame, because the cycle of the start-of-frame copy is not seen at the ports.
   * - unit boundaries
     - Besides ``eye_tready``, only the path read data into the command stream of ``csd_depth_out`` meets logic on both sides of a unit boundary (one mask gate after the select of csd_path). The grants, line metadata, luma tile words and quiesce flags are registered on one side (``make ports``, 120 ports with logic). No timing run of the hardened units has measured these paths.
   * - ``csd_synth_eye`` boundary
     - ``eye_tready`` is the only port of the eye generator with logic on both sides, because the sink's ``tready`` passes through ``csd_top`` and ``csd_synth`` to the eye's output stage. A register slice would count a line finished when its last beat enters the slice rather than when it is transferred, and could hold the first beat of the next line at a drop, which breaks the output backpressure rules at the edge of a window check (``design.rst``, registered boundaries). The eye's boundary has not been through placement or timing.
   * - late reports of an eye
     - An eye reports a take and a finished line one cycle late, and ``csd_synth`` corrects for this at a window check and at the start of a drop. Phase 7 of ``make test-synth`` releases a held eye a few cycles either side of a check and reaches all three corrections (``cov_synth_take_abort``, ``cov_synth_done_at_check``, ``cov_synth_done_at_drop``). In the CI run at 972ddc2 the top-level tests reached ``cov_synth_done_at_check`` but not the other two, so ``dv/known_failures.txt`` lists those two as misses of ``make coverage``. A take of the checked line itself, possible at the checks of lines 0 and 2, has not been run.
   * - output backpressure
     - The drop tests (``top-eye_stall_frame``, ``top-depth_stall_frame``, ``top-eye_stall_line0``, ``top-depth_stall_line0``) run one seed each at *W* = 128 and ``OUT_DELAY`` 48 *P*, with the sinks taking beats again at least 64 cycles after a check. The unit test of ``csd_depth_out`` drops the disparity walker alone, the whole disparity stream at the least line period and after a frame closed early, and the command stream only after a frame closed early, and its ``heavy`` phase keeps both streams within their windows. A line that waited starts in the cycle after the line before it has left, and on the command stream up to a cycle later (``interface.rst``). The stall checker and the release check of the eye tests hold every stream to that cycle. In the runs the command stream took the second cycle (``top-depth_stall_hold``), and no run had a line wait for a line finished with a black or zero tail.
   * - output backpressure at a frame start
     - A stream that leaves its window after it has already taken line 0 of the next frame gives that line up too and drops the next frame as well (found by reading the RTL). ``top-eye_stall_short`` and ``top-depth_stall_short`` aim at it with a frame cut after 20 lines, but the ports do not show whether a stream had taken that line by the check, so the case may not have been reached. While a stream's stages are emptied, ``csd_depth_out`` hands every line that the stream does not take to the other stream at once (drop bench of ``make test-depth_out``).
   * - camera lock after a skid overflow
     - After an overflow each camera locks again at its own next ``tuser[0]`` once the skids are flushed (found by reading the RTL, not placed by a test). When the flush ends between the two cameras' ``tuser[0]`` beats of one frame, only the later camera takes that frame. A frame of more than 65 pixels then overflows that camera's skid, and the frame is dropped with one more overrun, as after a ``tready`` rise between the two beats (``interface.rst``, Video streams). A frame of 65 pixels or fewer, such as a frame of one line cut after a few pixels, is paired with the other camera's next frame instead, and the two cameras stay one frame apart until the next overflow or reset. The same holds for the first frame after ``rst_n``. The flush lasts as many cycles as the fuller skid holds entries, up to 69, so with skewed cameras this can only happen in a run of such short frames that comes within 69 cycles of an overflow.
   * - lines in flight and the Y/C ring after frames closed early
     - csd_in's ring bound (``interface.rst``, Frames closed early in a row) keeps every sent line in the Y/C ring until a ready eye has sent it, and at most 51 lines in flight, only within its assumptions. Until csd_in has sent two lines of one frame after a reset it knows no *P* and drops nothing for the ring, so a run of one-line frames right after a reset is bounded by the wait bound alone. It then keeps ``OUT_DELAY`` / (*W* + 4) lines between csd_in and the outputs, about 142 at *W* = 64, *P* = 206 and ``OUT_DELAY`` = 47 *P*, while the output queues hold 16 lines and csd_lbuf's metadata FIFO 64 more, and csd_lbuf drops the metadata of a line pushed into a full FIFO (``design.rst``, Registered boundaries). These lines read no camera word, but a frame of 16 lines or more started in such a run is not protected either. This was found by reasoning and has not been run. The bound takes the lines of a frame to come *P* apart, with *P* from the last two lines of one frame, so a camera whose line period falls between frames is judged by the old period. Above ``OUT_DELAY_MAX`` it counts ``OUT_DELAY`` as the maximum, so eyes can lose camera data there after cuts as well as without them. The bound is also stricter than the ring needs. It treats a line as read until its eye line has left, *W* cycles and the renderer's lead earlier than the line 51 after it overwrites it, it drops frames whose lines would all be late lines and read no camera word, and it never takes a line out of *R* once the line has left the ring, so after a long frame closed early that follows a run of cuts it can drop a frame that would have been safe. ``make test-csd_in`` checks the bound at its boundary, and ``top-cut_hold_random`` seed 7 runs it on a ready eye. No top-level test places a line 0 one cycle either side of the bound.
   * - runs of one-line frames
     - ``top-cut_chain`` (test build, *W* = 64, *P* = 206) and ``top-full-cut_chain`` (full size, *W* = 64, *P* = 128, outside ``make test``) send runs of one-line frames cut by ``tuser[0]`` after 1 to 3 pixels, then a frame of 16 to 20 short lines closed early and the next frame, with one eye held across the check of the next frame's line 0. csd_in's ring bound now drops most frames of each run, so in every case the closed frame or the next one is dropped and no eye is held, and the hold across a late check after a long run is no longer reached by any test. Before the ring bound, long runs of late lines showed a fault on ready eyes that has not been traced: after 14 or 24 one-line frames back to back at full size, and after 48 frames with 29 idle cycles each in the test build, both eyes presented a late line 1 to 4 cycles after the last beat of the line before instead of one, took 86 cycles for the 64 beats of one line on a ready sink, and were found outside at the next check, which dropped the rest of the frame. No test with the ring bound in csd_in reaches such a run at 46 *P* or 47 *P*, and whether it can still be reached within the ``OUT_DELAY`` limits has not been worked out.
   * - line 0 after a late check of the line 0 before
     - The line control of ``csd_depth_out`` holds a line 0 until every check before it has been made (``design.rst``, Output backpressure). After a frame closed early and two one-line frames that check can come after the deadline of the next frame's line 0, and a disparity stream that takes up again with that line 0 after a drop starts walking it about 18 cycles after the check, once its emptying and the padding of its cut burst are over. In scratch runs of the late-check bench of ``make test-depth_out`` (*W* = 256, *P* = *W* + 64, every line 0 path opening with W - 1 MR commands, the disparity sink held) with the check 13, 33 and 53 cycles after that deadline (``+gap3=60``, ``40`` and ``20``, each with ``+tail_at`` at half of it), the disparity stream, which the rule keeps, presented frame 3's line 0 at its release time, 3 cycles late and 23 cycles late. By the due times, a stream that sent the lines before that line 0 starts it no earlier than *W* cycles after the last of them is due, so only a stream taking up after a drop should be affected. These runs are not part of the test.
   * - ``csd_depth_out`` path hold after a frame's marked last line
     - Found by reading the RTL, not run. After a line marked last, a stream's need names line 0 with the other parity until the next line 0 is queued, and csd_depth_out publishes it with the next frame number. When a frame without lines comes between, the next line 0 has the old parity, so the published hold changes parity twice for one frame with lines, where csd_synth rests just past the last line. csd_path counts the hold by its number, so its count stays right, but no test drives this case. The published hold also steps one frame a cycle, so after a drop over *k* frames it reaches the stream's need *k* - 1 cycles later than before, and its frame numbers (5 bits) assume that it is fewer than 16 numbers behind the newest queued frame.
   * - command reader of a held stream
     - Found by counting cycles in the RTL, not measured. When a held command stream catches up, the first word of a line released in the cycle after the line before has left is written to the command word FIFO in the cycle before that line must start, so it has no cycle to spare. One more cycle of path read latency, or a reader that again idles between lines, would present that line a cycle after its release time. The ``cmd-close`` phases of ``make test-depth_out`` check this case at *W* = 128 and 64.
   * - ``csd_synth`` drop case
     - The unit test of ``csd_synth`` (``make test-synth``, one seed at *W* = 256) holds eye 0 from the first beat of line 12 of a 24-line frame until two line periods after the check of line 18, and eye 1 until 2W + 128 cycles before that check. Eye 0 must finish line 12 with a black tail, drop lines 13 to 23 with 12 overruns and send the next frame whole, and eye 1 must lose nothing, as the window rule gives for the planned release times. An overrun of a line whose deadline had passed at the check is accepted up to 16 cycles after the check, because ``interface.rst`` gives no cycle for it, and the RTL counted these 4 to 9 cycles after. Phase 7 releases eye 0 from 3 cycles before to 2 cycles after the check of line 18, and at P = W + 65 with line 17 late, and judges each check from the eye's own beats. ``csd_depth_out`` holds its starts at a check in the same way, and ``top-depth_window_start`` ends its held command line from 2 cycles before to 17 cycles after the check of line 18, at *W* = 64 and the least line period.
   * - ``csd_synth``, ``csd_lbuf`` ring overrun within the window
     - Within its window an eye can still be fetching camera line *z* at the check of line *z* + 8, which at an ``OUT_DELAY`` of 48 *P* or more comes after line *z* + 52 has overwritten it in the Y/C ring, so csd_lbuf counts an overrun and the eye sends the pixels of the missed words black with ``tuser[1]`` from the first of them to the end of the frame (``interface.rst``, output backpressure). Only ``top-eye_ring_overrun`` reaches it, at 49 *P* with a hold of 4.25 *P* from the release time of line 12, on one scene and one seed. It accepts lost pixels in lines 12 to 14 only and 1 to 3 ring overruns, and in its run eye 0 has ``tuser[1]`` from pixel 35 of line 12 and 194 black pixels in lines 12 to 14, the ring counts 2, and eye 1 equals the model. The harness accepts a rise of ``tuser[1]`` inside a line only on eye 0 of this test, and ``make test-synth`` ties the miss flag low, so the eye's handling of a miss is run only here (``make test-csd_lbuf`` checks the flag on every word it reads).
   * - ``csd_synth`` overrun count
     - A camera line leaves the Y/C ring when the line 51 after it has been written whole, but csd_lbuf counts the overrun at the next line start, from the hold of the eye further behind. An eye that finishes reading a line in between sends black pixels that no overrun counts, and an overrun is counted once however many eyes lost the line (in ``top-eye_ring_overrun`` eye 0 loses pixels in three lines and the ring counts 2). Only the banked ring of the test build has been run into an overrun, and the full-size ring, which finds its lines by the same tags, has not been read after one. The two eyes can drift at most 16 lines apart.
   * - ``csd_lbuf`` Y/C read path
     - A granted Y/C read goes in one cycle from the tile or word port through the tag lookup and the grant to the bank's RAM, because a flop at the bank would add a cycle at the ports. Its worst path at the layout size, from a renderer address to a Y/C macro address, has +582.2 ps (``make synth-csd_lbuf SYN_SIZE=layout`` at 0c6acb6), and in the flat layout of ``csd_lbuf`` it was the worst path after placement (-57.3 ps before repair). The bank registers' local resets release two cycles after ``rst_n``, which is safe only because no Y/C word is formed and no line is announced in the first eight cycles after the release. ``top-rst_pipe`` passes with camera pixels from the first cycle, but no assertion checks the eight-cycle rule itself.
   * - ``csd_lbuf`` reads outside the ring
     - A reader whose hold has fallen out of the ring (an ``OUT_DELAY`` over its maximum) is still granted and reads zeros for a line outside the ring, and the overrun is counted. Only the eyes are told, by the miss flag.
   * - ``csd_lbuf`` request registers
     - A request refused by the arbiter of csd_lbuf waits in the port's request register, so its data comes back later than ``LBUF_RD_LAT``, and the checkers assert the order, the minimum latency and the number of reads out, but not how long a request may wait. A full metadata FIFO sees a pop one cycle after the take, so a line pushed in that cycle is dropped although an entry is freed in it. No test fills the 64 entries.
   * - ``csd_lbuf`` ring sizes
     - The full-size Y/C ring keeps one RAM per line and camera, 520 macros of 256x32 (``make synth-csd_lbuf``), because five shared banks would leave csd_lmatch too few tile cycles (``design.rst``, line memory), and the depth build's luma ring keeps one RAM per line too, 112 macros of 256x32 at the layout size. The bank condition of the test and layout builds sums cycles over a whole fine row and assumes one line of renderer words a line period, which an eye catching up exceeds for a while, and no bound for one pass is derived, so the 180-cycle worst block is not shown for the banked ring. ``make top-stress_catchup`` measures the fine rows instead, at most 2.44 *P* a row and 7.41 *P* a group of four against 3.5 *P* a row at ba80e73, with two windows on 67.6% of the local blocks. ``make test-lmatch`` refuses tiles at random at full size only, and no test runs csd_lmatch's worst row at the layout size.
   * - layout build at the top level
     - ``make top-layout`` and ``make top-depth-layout`` run W = 640 but only 80 lines, on one seed, with every sink ready and no input error or reset. Every sparse row is done at least 10.0 line periods ahead of the schedule, so the local matcher's budget at two lanes is not approached. The specification gives the minimum line period only by its formula (4,115 cycles for this build) and names no renderer lead for this build.
   * - depth build above ``OUT_DELAY_MAX``
     - The behaviour that ``interface.rst`` gives above about 68 *P* - *W* and 80 *P* comes from reading csd_lbuf and csd_depth_out. At W = 128, P = 512 and 128 lines, ``top-depth_over_max`` (79 *P*) counts 60 csd_lbuf overruns a frame plus one per skipped interval. At 82 *P* the watchdog stopped an earlier run, so the full metadata FIFO and a lost line 0 (a frame without ``tuser[0]``, and possibly MAP_DONE for a map that is not whole) have not been run.
   * - ``top-depth_over_max``
     - ``top-depth_over_max`` (79 *P*) and ``top-depth_over_max_band`` (78.2 *P*) each run two frames of 128 lines on one scene and one seed. The ring rule of csd_path also skips interval H/4 - 15 once the frame's last base has started, one interval more than an overwrite needs, and the 74.1 *P* limit rests on L = 8.2 *P* from older runs. ``csd_top`` is not run above the ring limit, and ``test-csd_path`` never fills the ring.
   * - ``csd_depth_out`` late paths
     - ``top-depth_late_path`` reaches the walker's deadline only with ``OUT_DELAY`` below the minimum of 46 *P*, on one scene and one seed. Why the path time follows ``OUT_DELAY`` is explained in ``design.rst`` (path storage). The latest line needed 16,976 cycles (33.16 *P*) at line 18. Frames 5 and 6, with 2 and 6 late lines, were written whole and raised MAP_DONE, and the test fails if no frame with late lines is written whole.
   * - ``csd_tstore`` under ``rst_n``
     - ``top-depth_rst_pipe_sweep`` runs one seed, with eight pulses of 8 cycles at W = 128. That no AXI job is left at the release rests on the 8-cycle minimum pulse, which gives a quiesce of 11 cycles for at most 8 jobs, and a shorter pulse trips an assertion of ``csd_tstore_axi_chk`` and is not handled. The map writer's refusal of a response taken in the first quiesce cycle of an ``aresetn`` is not exercised, because a DRAM slave reset with ``aresetn`` answers nothing after the fall.
   * - prior across ``aresetn``
     - ``top-rst_axi_prior_sweep`` answers a frame's last prior row from 2 cycles after to 4 cycles before the fall of ``aresetn``, and ``top-rst_axi_prior_sof`` starts frames 4 and 14 cycles after the fall, inside the reset, and one frame 8 cycles after the AXI side leaves reset, each on one seed. A DRAM slave reset by ``aresetn`` cannot answer between the fall and the cut, so those 3 cycles are not tested. The sof test accepts a frame started inside the reset with no prior in no row, in row 0 or in rows 0 and 1 (the RTL gives row 0), and it does not read ``CNT_LATE_PRIOR``. The start of the open-prior window, 4 cycles after ``tuser[0]``, was read off a run of ``top-rst_axi_prior_sof`` with prints added to csd_tstore for that run only, with the cameras not skewed, and no test checks it. No test makes the frame before's prior write fail, or cuts it with ``aresetn``, after the next frame has started, where that frame keeps the rows it has already fetched (``design.rst``, Prior).
   * - ``csd_tstore`` reads across ``rst_n``
     - ``top-rst_pipe_late_read`` answers a read across ``rst_n`` just before the new pipeline's first read, on one seed, and the late answer is dropped as ``interface.rst`` gives. A late answer that arrives while the new pipeline has a read of the same slot outstanding is not tested.
   * - map words at the AXI release
     - ``top-depth_rst_axi_sweep`` releases ``aresetn`` 5, 6 and 7 cycles before the first map word of a line reaches csd_tstore. The line is written at 6 and 7 and lost at 5, as ``interface.rst`` says, but the test checks only the lines clear of the pulse and prints the others. ``top-depth_rst_axi_frame`` releases ``aresetn`` 7 to -17 cycles around the first map word of a frame's line 0 on one seed, and MAP_DONE is raised at 7 and 6 and not from 5 down, as ``interface.rst`` gives.
   * - map under ``aresetn``
     - ``top-depth_rst_axi_sweep`` runs one seed with a DRAM model that is always ready and answers a write within 17 cycles. A line with a word inside a pulse's window, or a write that may still be open at the fall, is reported but not checked, because either outcome is allowed.
   * - depth build map overruns
     - A dropped map line keeps in DRAM the bursts it had queued before the burst that found no room, because the writer's queue holds two bursts and takes or drops each burst at its first word (``interface.rst``). ``top-depth_map_overrun`` holds WREADY, AWREADY or both low for 6 to 7 line periods at W = 256 only, on one seed and with the prior off, and checks the map line by line and burst by burst. With AWREADY low it expects W to send up to 8 bursts ahead of their addresses before the queue fills, as ``interface.rst`` gives. The test also counts the AW and W handshakes of each hold.
   * - ``csd_tstore`` read order
     - Reads use one AXI ID and return in order, so one late prior row delays every row behind it. ``interface.rst`` gives no bound on the DRAM latency.
   * - ``csd_tstore`` at the smallest frame
     - At *W* = 32, *H* = 16 and the least line period of 103 cycles, prior rows count ``late_prior`` once DRAM answers after about 500 cycles. ``top-min_frame`` with ``+dram_max=N`` counted no late row at 450 cycles, 1 at 500, 2 at 600 and 7 at 1,700 (4 us at 425 MHz) on seed 1, with every stage equal to the model, because the late rows fell in frames whose prior changed nothing. ``interface.rst`` gives no bound on the DRAM latency, so these are not faults, but the harness cannot tell the model which rows were late, and the test runs with reads of up to 400 cycles. At *W* = 256 and *P* = 823 ``top-frame_sizes`` answers every read after exactly 1,700 cycles and counts no late row.
   * - ``csd_tstore`` row slots
     - A request for row *j* that comes after row *j* + 8 has taken the slot, 32 lines after the fetch of row *j*, finds another row there and is answered with no prior and no ``late_prior`` count. The schedule has csd_lmatch ask well before that, but a matcher held back longer, for example by csd_dense, is caught by no assertion (found by reading ``csd_tstore``).
   * - ``csd_tstore`` prior answer fields
     - The ``frame`` and ``row`` fields of the prior answers are read only by ``csd_gmatch_chk`` and the unit testbench. They are kept because the same fields carry the rows from csd_dense into csd_tstore and cost no logic in synthesis.
   * - ``csd_path`` frame marks
     - The marks carry the output unit's frame number, and csd_path gives them in the unit's numbering by the difference between the number the hold carries and its own count of the hold, which follows the changes of that number. A unit whose number skips a frame with lines or counts one twice would leave csd_path's build and hold numbers one apart until reset. A run of frames without paths is finished ahead of the hold (``design.rst``, errors and overruns), and the checker takes a mark's frame to be the build's whenever the low five bits agree, so a mark of a frame exactly 32 frames from the build is not checked against its own lines. A frame with no complete line between a frame cut at one line and the next frame is not seen by the hold, and inside a run of short frames the builder would then wait one frame longer and its frame number could stay one off until reset (found by reading ``csd_path``, not run). The same follows from any hold that jumps over a frame with lines, which csd_depth_out's hold does when a held stream is dropped (see ``top-depth_cut_hold_random`` above), and csd_path cannot tell such a jump from a step to the next frame. csd_path's eight frame-end entries and four base entries are enough only while ``OUT_DELAY`` is within its limit, and the bound checker asserts on an overflow above it. A frame with complete block-rows whose bases never come is taken as having none only once the next frame's bases have started, and if that next frame has none either, the frame two on, which has its parity, would be taken for it. ``top-cut_short`` and ``top-depth_cut_short`` run frames cut after 5, 15, 16, 17 and 31 lines, ``top-cut_burst`` and ``top-depth_cut_burst`` a frame closed after 30 lines followed by seven frames of one to three lines, and ``make test-csd_path`` runs of up to 17 frames in flight.
   * - parameter set slots
     - The four slots rest on the schedule: a frame with a complete block-row keeps its slot until two more such frames have ended, at least 32 *P* later, and the matching units finish it within about 21 *P*. csd_gmatch's bound checker asserts that no start of frame takes a slot with a block-row in flight, and csd_lmatch and csd_dense drop a frame whose slot is taken back. csd_tstore can still see a frame later through DRAM, because a prior write answer that comes after the frame's slot has been reused by a frame of the same parity would count as a row of the new frame (found by reading ``csd_tstore``, not run). The frame drop of csd_lmatch and csd_dense when a slot is taken back, and the cross-frame placement of csd_lmatch's global-row banks, are reached only by their unit tests.
   * - statistics after frames closed early
     - When frame *n* was closed early and frame *n* + 1 is short, the ``STAT`` registers latched at the start of frame *n* + 2 can miss the events of frame *n*'s last block-rows (``interface.rst``, Registers). No test checks the statistics of such a run.
   * - line settings in the metadata
     - Every line carries its frame's output settings through csd_lbuf's metadata FIFO, 124 bits a line at full size before synthesis drops the fields a build does not read. No synthesis run has measured the cost on the merged RTL.
   * - depth streams held after frames closed early
     - ``top-depth_cut_hold_cmd``, ``top-depth_cut_hold_disp``, ``top-depth_cut_one_line_run`` and ``top-depth_cut_hold_sweep`` run on the test build, because ``make test`` has no full-size depth harness, at *P* = 128 for *W* = 64 and *P* = 206 for *W* = 128. These are the full-size least line periods and lie below the test build's own at four lanes (206 and 412), and in these runs every stage still equalled the model. The tests work out every window check from the camera lines as they entered, with the chained due times of ``interface.rst`` on both streams. A ready stream must send every line at its release time or right after the line before, equal to the model. A held stream is judged at the cycle of each check, and the line it finishes after a drop counts as unfinished at the check of a later line 0 when it ends after *W* + 64 cycles before that line's deadline. A line with ``tuser[0]`` is matched to a line 0 released by its first beat, so a frame that a stream sends or drops against the rule is reported on its own and the frames after it are still judged. The sweep prints every check of a held stream that lies within 8 cycles of the line end or start deciding it. The tests leave out the beats of lines sent against the rule, which are counted but not compared, and the map of lines a held stream dropped, which is printed but not checked, because the map is checked only for disparity lines sent equal to the model. Every hold is a single stop and start of one sink. The hold tests and the sweep at *W* = 128 run ``const_plane`` and the sweep at *W* = 64 ``slanted_planes``, each on one seed.
   * - random runs of frames closed early with held sinks
     - ``top-cut_hold_random`` and ``top-depth_cut_hold_random`` run seeds 1 to 8 each, and ``make fuzz-cut`` runs any list of seeds on both tops, one process per seed. A seed draws *W* (64 or 128), *P* between the test build's least line period and 1.5 times it, ``OUT_DELAY`` between 46 *P* and 49 *P*, and 6 to 12 frames that are whole or cut in a random line by the next ``tuser[0]`` 1 to 24 pixels before its end, with at most four one-line frames in a row. The cut lines of a run of one-line frames miss fewer than 60 pixels in all, so that the skids never overflow. Each frame has zero to two holds of one stream, at a random line and up to four line periods long. A hold of one stream is left out when it would start less than 10 line periods after a hold of the other stream has ended, so only one stream is held at a time, and the other stream is judged as ready. A stream counts as held from the start of its hold until the first line after the release that it presents at its release time. Every window check is worked out as in ``top-depth_cut_hold_sweep``, on the eyes with their own lead, and a check found outside is accepted only while that stream is held. Every line is judged at its cycle, with the model's beats and ``tuser[1]``, and a line finished after a drop may end in black or zero beats. On a held eye a line whose differing beats are all black, with ``tuser[1]`` from the first of them, is taken as lost camera words (``interface.rst``, Output backpressure), and ``CNT_OVERRUN`` is then checked against its lower bound alone, because the ring's count does not show at the ports. The depth runs keep the map on and do not check it. Checks within 8 cycles of the beat that decides them are printed as open while the stream is held.
   * - ``CNT_OVERRUN`` after frames closed early
     - In ``make fuzz-cut`` on seeds 1 to 40 of ``top-cut_hold_random``, seeds 10, 13, 20 and 29 read more overruns than the lines dropped and cut by the window rule (13 against 7 to 8 in seed 10). Seed 10 (*W* = 128, *P* = 452, ``OUT_DELAY`` 48.28 *P* or 21,824 cycles, two whole frames, then frames cut after 1, 9, 1, 3, 4 and 7 lines) reads 5 with every hold left out, where no line is dropped and every eye line equals the model. A print in a copy of the tree showed that all five come from csd_lbuf's check of the renderer's hold. Six frames closed early lie within the 52 lines from frame 2's line 0 to frame 8's line 27, so line 27 started 21,487 cycles after that line 0, 337 cycles before its release time. At the starts of frame 8's lines 27 to 31 the hold lay exactly 52 lines behind, on frame 2's line 0 and frame 3's lines 0 to 3, which had left the ring before they were sent. They are late lines of frames of fewer than 16 lines and read no camera word, so the eyes lost nothing. This is the Y/C ring weakness of lines in flight and the Y/C ring after frames closed early (below), met by lines that need no camera data, and frames of 16 lines or more at the same spacing lose camera words as in seed 7 of ``top-cut_hold_random``. With csd_in's ring bound, seed 10 with every hold left out reads ``CNT_OVERRUN`` 1 and fails because csd_in drops a frame that the test plans as sent (see ``top-cut_hold_random``), so where the count of 5 went has not been traced frame by frame. Seeds 13, 20 and 29 have not been looked at.
   * - frames closed early with the prior on
     - The run tests of frames closed early (``top-cut_tiny_sizes`` and the others) keep the prior off, except ``top-cut_short``. The prior across such frames, served by the slot of each request, is checked by ``make test-csd_tstore`` and by ``top-frame_sizes`` for frames of changing size.
   * - ``test-synth-full``
     - The csd_synth testbench at full size, outside ``make test``, fails in phase 7, whose last two runs are planned for the test build and fail their own plan check at full size. Before the testbench's watchdog followed the build size, the run stopped inside phase 7 and never reached that check.
   * - ``csd_synth`` holds across frames in flight
     - The top-level tests of the CI run at 2bad8a8 held csd_synth's path hold two or more frames behind the eyes' need in 4 cycles (``cov_synth_hold_skip``) and made an eye wait on a line while a mark of its parity named another frame in about 28,000 cycles per eye (``cov_synth_eye0_far_mark``, ``cov_synth_eye1_far_mark``). The coverage data do not show which tests gave the hold skips. Phase 8 of ``make test-synth`` drives both with csd_path's marks modelled by its testbench.
   * - ``csd_in`` early ``tuser[0]``
     - A ``tuser[0]`` that comes more than 64 pixels before the end of a line without ``tlast``, before a pause has ended it, overflows both skids, so the line still leaves whole and closes its frame but the new frame is dropped whole (``interface.rst``). The skew between the cameras counts against the same 64 pixels. ``make test-csd_in`` drives 64 and 65 missing pixels, and their sum with skews of 31, -40 and -64, ``top-in_sof_early`` drives the case on the last line of a frame with the next frame 88 pixels early, and ``top-in_sof_early_mid`` on line 40 of 64, where the frame closes with 41 lines and 2 line errors are counted, one per camera for the cut line. The overflow closes that frame, so no line error is counted for the missing lines, and the test still accepts 2 or 3. The same follows for a line without ``tlast`` on one camera only when the other camera sends more than 65 further pixels, which ``top-in_open_left`` drives with a left line cut after 40 pixels, and ``make test-csd_in`` at 65 and 66.
   * - ``csd_in`` pause in a line
     - A gap of 32 cycles or more on both cameras inside a line ends the line there, and the rest arrives as a line of its own, so the frame's later lines are numbered one line down and its last line is dropped as an extra line. When the rest comes before the ended line has been completed with black (a pause shorter than about 32 + *W* - pixel cycles), the two lines leave csd_in back to back, and csd_interest parks the first two columns of the second line while it flushes the right edge of the first (``design.rst``, errors and overruns), which ``csd_interest_chk`` checks. ``top-in_pause`` (40 cycles after pixel 99 of line 20) and ``top-in_pause_long`` (120 cycles) see the six line errors of ``interface.rst`` and every stage equal to the model, and so do 17 runs of ``top-in_pause`` on seed 1 outside ``make test``, over ``+pause_pixel`` 80, 100 and 120 with ``+pause_cycles`` 32, 40, 48, 64 and 96 and with the pause on lines 22 and 28 (``+pause_line``). Lines also leave csd_in back to back when short lines come faster than the line period, or when the skew between the cameras falls from 64 pixels to none between two lines at the least line period, and no top-level test drives either case, while ``make test-csd_interest`` sends lines with no idle cycle between them.
   * - ``csd_in``, ``csd_csr`` line period
     - ``LINE_PERIOD`` is measured between any two left line starts, extra lines included, so a run of short extra lines sets it to their spacing and raises ``DELAY_OVER`` while the frames keep their timing. ``top-cnt_saturate`` prints ``LINE_PERIOD`` 1 with ``DELAY_OVER`` set and does not check them, because ``interface.rst`` does not say which lines the measurement takes. ``top-in_sof_early`` and ``top-in_pause`` also end with ``IRQ_STATUS.DELAY_OVER`` set, after a frame start 41 cycles after a line start and a line split by a pause, and do not check it either.
   * - matching, steep planes
     - A plane whose disparity changes by about 0.25 pixel per pixel has a broad cost minimum, so most of its global blocks are ambiguous under the reset ``MARGIN_G`` and the veto drops local blocks that would match well. The generated scenes slope by at most 0.08 pixel per pixel, so no test shows it.
   * - matching, cleaned blocks
     - With the mask on, an isolated periodic block cleaned to untextured is not searched, so it does not veto its local blocks, which can then keep an alias. No test covers this case.
   * - matching, no true candidate
     - A local block whose candidates are all wrong (an object narrower than a global block) keeps its best wrong match when it is unique and consistent, because the matching has no limit on the SAD itself. No test covers this case.
   * - matching, edge drop
     - A kept local pair that differs by more than 4 from a kept result of the row above is dropped (``design.rst``, local matching), so sparse samples thin out along horizontal depth edges. At 128x64 the drop removes 89 of the 1,299 pairs that ``occluding_box`` keeps without it and 55 of 801 on ``slanted_planes`` (``make accuracy``), while the valid fraction moves by at most 0.1 points.
   * - ``csd_lmatch`` uniqueness read
     - The uniqueness test reads the SAD accumulators one cycle after the minimum tree has picked the winner, which is safe only because every search covers at least five positions. A bound checker asserts it in ``make test-lmatch``, but it is not proved.
   * - ``csd_gmatch``, ``csd_lmatch`` prior waits
     - A block-row of csd_gmatch waits for its prior answer, and a fine row of csd_lmatch for the last beat of its own, without a time-out. The first beat is bounded by ``W_MAX/4 + 9`` and ``W_MAX/4 + 10`` cycles, which ``csd_gmatch_chk`` and ``csd_lmatch_chk`` assert in every test, but nothing recovers if ``csd_tstore`` breaks the bound, and an answer that never came would stop the matcher. The row budgets of csd_lmatch also count one beat a cycle after the first, which no checker asserts, because the unit test sends slower answers on purpose.
   * - ``csd_gmatch``, ``csd_lmatch``, ``csd_dense``
     - None of them restarts at a start of frame. Rows already in work finish.
   * - storage in flops
     - At the layout size the arrays of 1 kbit or more that stay in flops are those that need more accesses in a cycle than a one-port macro gives, or that hold no more than the 4,096 bits from which ``csd_ram_sp`` uses a macro: the line metadata FIFO of ``csd_lbuf`` (3,840 bits), the fetch word queues of ``csd_gmatch`` (two of 2,048 bits, read and written in one cycle), the dispatcher's global row banks of ``csd_lmatch`` (2,304 bits at full size, two banks read while csd_gmatch writes another), the lanes' window registers of ``csd_lmatch``, the written-word bitmap of ``csd_path`` (1,920 bits at full size, one write and two reads a cycle), its row samples (1,600 bits at the layout size, a macro at full size) and its first-lines buffer of ``csd_path`` (two copies of 2,560 bits at the layout size, macros at full size). The metadata FIFO could go into a register file macro to save cells, which has not been tried.
   * - ``csd_lmatch`` window storage
     - Each lane keeps 3,840 bits of its windows in flops (two word registers per strip stream and slot, and the reference words), 7,680 bits at the layout size and 30,720 at full size. Each strip RAM uses 5,120 of the 21,504 bits of its twelve 64x28 macros, because the platform's shallowest macros have 64 words and the RAM has 16. At full size the eight lanes take 96 of these macros, which ``make synth-csd_lmatch`` has not been run with.
   * - ``make coverage``
     - A cover point counts as hit when any of its instances is hit, because the counts of one label are summed over every instance, both tops and every test. A cover point in ``csd_fifo_chk``, for example, is hit by any FIFO of any unit.
   * - cover points
     - There is no cover point for an AXI request in the first cycle after ``aresetn``, because the queues of ``csd_tstore_axi`` are registered and ``AWVALID`` and ``ARVALID`` rise in the second cycle at the earliest. ``RREADY`` and ``BREADY`` are tied high, so only the slave's ready signals have points. The points for a reset in traffic take traffic to mean a camera beat (for ``aresetn``, any AXI valid) within the last 1,024 cycles, and the ``EYE_X`` point takes a write during a left camera line as a write in mid-frame. Each point was counted on seed 1 only.
   * - ``make test``
     - Each top-level test runs through its ``cov-top-*`` target in ``dv/tests/coverage.mk``, not the recipe of its ``top-*`` target in ``dv/tests/top.mk``. Both pass the same plusargs, but a test given plusargs of its own in ``top.mk`` would run without them in ``make test``. The plain harnesses of ``make top-<name>`` and ``make tb`` are not built in CI.
   * - mutation testing
     - M01 of ``dv/mutants/mutants.tsv`` (the reset value of a dispatcher valid in ``csd_lmatch``) is waived with its reason in the table. The waiver rests on reading the design and on the fault surviving a reset test, not on an equivalence proof.
