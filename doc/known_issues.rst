Known issues
============

Each entry below is a failing test, a missed or unmeasured target, a feature not yet built, or a weakness found by a test, a review or by reading the design. Figures name the make target that measured them.

Failing tests
-------------

``dv/known_failures.txt`` lists the tests of ``make test`` that are known to fail. They still run in every ``make test`` and are reported as failed, but they do not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - failure
   * - ``top-scene_repeated_texture``, ``top-scene_offset_pos``
     - these hold the RTL to the accuracy targets on scenes where the algorithm itself misses them at 128x64 (see the accuracy row below). The RTL equals the model on every stage in both tests.
   * - ``top-depth_stream_stall``
     - one depth stream's sink is held off for six line periods while the other's stays ready. The ready stream must keep presenting every line exactly ``OUT_DELAY`` after its camera line, but command line 17 of the first frame leaves 645 cycles late and disparity line 17 of the second frame 536 cycles late, and one line leaves late on both streams. A stall of four line periods passes and one of five delays the ready stream, because the stalled stream's hold keeps csd_path from building the lines that the ready stream needs. The same holds for the two eye streams of ``csd_top``, which share csd_path in the same way, although no test stalls one eye for that long.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - accuracy on every generated scene
     - ``repeated_texture`` misses both targets at every size (``make accuracy``: 47.6% of kept disparities within one pixel and 43.4% of textured pixels valid at 128x64, 46.1% and 33.9% at 256x128, 69.7% and 22.8% at 640x128, 74.5% and 20.8% at 1920x128). The stripes are correctly found ambiguous and stay invalid, which costs the valid figure, but a global block that peaks on the noise box keeps d = 20, and its local blocks on the stripes search 18 to 22 and keep the alias at d = 18, which the veto cannot see. ``offset_pos`` keeps 94.4% within one pixel at 128x64, from the occlusion band and the top edge of the box, and meets both targets at the larger sizes. Every other scene meets both targets at every size.
   * - 425 MHz on ASAP7
     - met in synthesis at the slow corner by every unit at full size and at the layout size, and by both tops synthesized whole at the layout size (``make synth``, ``make synth SYN_SIZE=layout``, ``make synth-tops SYN_SIZE=layout``). These figures have no wire parasitics, and the tops were not synthesized whole at full size. Whole-top timing cuts the paths from the reset synchronizers before placement, as the unit runs cut the reset ports (``syn/synth/tops.sdc``). Only ``csd_interest`` and ``csd_csr`` have met it in layout so far.
   * - layout (``make pnr``)
     - see the layout table in the README. Units without a finished layout are listed there with the reason.

Not built
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - cover points
     - the RTL and its bound checkers contain no ``cover property``, and no cover points are defined for the tests, so ``make coverage`` reports line and branch points only.
   * - unbounded proof for ``csd_tstore``
     - ``make formal`` proves that the AXI channel logic loses, duplicates and reorders no write beat and passes on every read beat and response, with four-word data queues, bursts of up to four beats and no pipeline reset, bounded at 14 cycles only, because the 128-bit data queues make each further step slower. The interpolator lane of ``csd_path`` is proved without a bound. The frame-end logic of ``csd_path`` has no proof.
   * - gate-level simulation
     - the synthesized netlist has not been simulated.

Mutation testing
----------------

``make mutants`` runs the 30 faults of ``dv/mutants/mutants.tsv`` (deliberate test bugs) against their unit tests. M01 (reset value of a dispatcher valid in ``csd_lmatch``) is waived in the table with its reason, which rests on reading the design and on the fault surviving a reset test, not on an equivalence proof.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - unit
     - weakness
   * - resets
     - assertion is synchronized too, so after power-up a domain's logic holds its random state until its reset has been seen for 6 cycles of a running clock. The testbench enables assertions only after that.
   * - matching
     - a plane whose disparity changes by about 0.25 pixel per pixel has a broad cost minimum, so most of its global blocks are ambiguous under the reset ``MARGIN_G`` and the veto drops local blocks that would match well. The generated scenes slope by at most 0.08 pixel per pixel, so no test shows it.
   * - matching
     - with the mask on, an isolated periodic block cleaned to untextured is not searched, so it does not veto its local blocks, which can then keep an alias.
   * - matching
     - a local block whose candidates are all wrong (an object narrower than a global block) keeps its best wrong match when it is unique and consistent, because the matching has no limit on the SAD itself.
   * - ``csd_lmatch``
     - the uniqueness test reads the SAD accumulators of the cell array one cycle after the minimum tree has picked the winner. This is safe only because every search covers at least five positions. A bound checker asserts it in simulation (``test-lmatch``), but it is not proved.
   * - ``csd_gmatch``
     - a block-row waits for its prior answer without a time-out. The wait is bounded by ``W_MAX/4 + 8`` cycles, which ``csd_gmatch_chk`` asserts in every test, but nothing recovers if ``csd_tstore`` breaks it.
   * - ``csd_gmatch``, ``csd_lmatch``, ``csd_dense``
     - none of them restarts at a start of frame. Rows already in work finish.
   * - ``csd_tstore``
     - reads use one AXI ID and return in order, so one late prior row delays the rows behind it.
   * - ``csd_tstore``
     - a request for row *j* that comes after row *j* + 8 has taken the slot, 32 lines after the fetch of row *j*, finds another row there and is answered with no prior and no ``late_prior`` count, even when the other matcher was served the row. The schedule has csd_lmatch finish row *j* by line ``4j + 26.5``, and it asks for the prior before that, but a matcher held back longer, for example by csd_dense, is not caught by any assertion. Found by reading ``csd_tstore``.
   * - ``csd_tstore``
     - the read bursts in flight for each row slot are counted on the pipeline reset, so after ``rst_n`` alone csd_tstore no longer knows about reads issued before the reset. csd_tstore_axi, which stays out of reset, keeps the beats of those reads from csd_tstore, so a late answer cannot complete a row of the new pipeline. No test answers a read across ``rst_n`` (the first frame after it has no prior, so that needs an answer more than a frame late), and this rests on reading ``csd_tstore_axi``.
   * - ``csd_path``
     - the marks still name frames by parity, and csd_path learns where the renderer is only from its hold. After a frame with *G'* = 0 whose lines all go late, a renderer stalled for longer than that frame lasts could see the frame before's held-over mark. A frame with no complete line between a frame cut at one line and the next frame is not seen. At most four frame ends can wait, so a run of frames shorter than 16 lines is not supported. The hold may run at most one frame ahead of the builder, which holds while a cut frame's bases arrive within about a frame. ``top-cut_short`` and ``top-depth_cut_short`` run frames cut after 5, 15, 16, 17 and 31 lines, and the unit test the same cuts with the top level's timing.
   * - storage
     - at the layout size, arrays below the 4,096-bit macro threshold are still built from flops in ``csd_tstore`` (32,171 flop bits, the prior row slots among them), ``csd_lmatch`` (42,806) and ``csd_gmatch`` (22,136) (``make synth SYN_SIZE=layout``). Only ``csd_path`` and the decimated ring of ``csd_lbuf`` were restructured into banked macros. ``csd_lbuf`` keeps its line metadata FIFO in flops at both sizes (64 entries, 3,840 bits at the layout size and 3,968 at full size), and has 7,925 flop bits in all at the layout size (``make synth-csd_lbuf SYN_SIZE=layout``). Its Y/C ring still has one RAM per line and camera, so at the layout size its 520 macros 256x32 hold lines of 80 words, 4,259,840 macro bits for 1,331,200 bits of lines. The split of the other units' flop bits between arrays and pipeline registers was not measured.
   * - ``csd_path``
     - the written-word bitmap (1,920 bits at full size) stays in flops, because it needs a one-bit write and two reads in a cycle, which a one-port macro without a write mask cannot give.
   * - ``csd_tstore``
     - the two write-data queues in ``csd_tstore_axi``, one for the prior and one for the depth map, are 32 words of 128 bits each (8,192 bits) and are still built from flops at both sizes. Each is exactly at the 4,096-bit threshold of ``csd_ram_sp`` and takes a push and a pop in the same cycle, so moving them to a macro needs a banked or shared RAM. After the row slots moved to banked RAMs, csd_tstore has 11,515 flop bits at full size and 10,911 at the layout size, 80 of them the read counts of the row slots (``make synth-csd_tstore``, ``make synth-csd_tstore SYN_SIZE=layout``), most of them these queues.
   * - ``csd_tstore``
     - the ``frame`` and ``row`` fields of the prior answers are read only by ``csd_gmatch_chk`` and the unit testbench, since both matchers take the answer to their one outstanding request. They are kept because the same fields carry the rows from csd_dense into csd_tstore, the answer drives them from the request register that the slot lookup reads anyway, and no synthesized module reads them.
   * - ``csd_synth``
     - a camera line overwritten by an overrun is rendered from whatever the ring holds, because nothing tells the renderer which line was lost. The two eyes can drift at most 8 lines apart.
   * - ``csd_depth_out``
     - no test delivers a path in the last cycles before its deadline, so the on-time boundary of the disparity walker is not exercised.
   * - depth build map overruns
     - no top-level test provokes a map overrun. ``test-csd_tstore`` provokes one with W held off and checks its count, but not the lines that follow, so the rule that a line without room for one of its bursts is dropped whole and counted once rests on reading ``csd_tstore_map``.
   * - ``csd_tstore`` under ``rst_n``
     - ``top-depth_rst_pipe_sweep`` runs one seed, with eight pulses of 8 cycles at W = 128. The AXI side's rule that no job is left at the release rests on the 8-cycle minimum pulse, which gives a quiesce of 12 cycles for at most 8 jobs; a shorter pulse trips an assertion of ``csd_tstore_axi_chk`` and is not handled. The map writer's refusal of a response taken in the first quiesce cycle of an ``aresetn`` is not exercised, because a DRAM slave reset with ``aresetn`` answers nothing after the fall.
   * - map under ``aresetn``
     - ``top-depth_rst_axi_sweep`` runs one seed with a DRAM model that is always ready and answers a write within 17 cycles. A line with a word inside a pulse's window, or a write that may still be open at the fall, is reported as written or lost but not checked, because either is allowed.
   * - ``csd_lbuf``
     - a reader whose own hold has fallen out of the ring (an ``OUT_DELAY`` over its maximum) is still granted and reads whatever the ring holds. The overrun is counted. ``csd_interest`` needs two idle cycles after each line, which the minimum line period gives.
   * - layout build at the top level
     - ``make top-layout`` and ``make top-depth-layout`` run the layout build at W = 640 but only 80 lines high, on one seed, with every sink ready and no input error or reset. Even on ``layout_bars``, where about three quarters of the local searches take two windows, every sparse row is done at least 9 line periods ahead of the schedule, so the local matcher's budget of 3.5 P per fine row at two lanes is not approached there. The specification gives the minimum line period only by its formula, which is 4,115 cycles for this build, and names no renderer lead for it.
   * - ``make coverage``
     - the counts of the tests listed in ``dv/known_failures.txt`` are merged like those of passing tests, so a figure can rest on behaviour that a test rejected.
