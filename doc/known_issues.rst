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
   * - ``top-depth_rst_axi``
     - ``aresetn`` alone in mid-frame with map and prior writes in flight. The prior writes resume 49 cycles after the release, but the DRAM map is never written again: frames 0.2 and 0.3 find the maps of frames 0.0 and 0.1 still in both buffers, and frame 0.2 raises no ``MAP_DONE``. The test passed until the word FIFO of ``csd_depth_out`` was resized to hold a whole line (a fix for lines leaving up to 6 cycles late), which moves the map words against the reset, so the map path of ``csd_tstore`` or ``csd_depth_out`` has a recovery fault after ``aresetn`` that the earlier timing hid. The cause has not been found. Until it is, a map frame after ``aresetn`` must be taken as lost, which is data loss in the depth build.
   * - ``top-depth_stream_stall``, ``top-eye_stall``
     - one output stream's sink is held off for six line periods while the other's stays ready, first on one stream and then on the other (disparity and command streams of ``csd_depth_top``, the two eyes of ``csd_top``). The held stream leaves its window at the deadline of line 16 and, under the output backpressure rules of ``interface.rst``, must finish line 12 and drop the rest of its frame. Neither ``csd_depth_out`` nor ``csd_synth`` implements the window yet, so the held stream sends every line. In the depth build its hold also keeps csd_path from building the lines the ready stream needs, which then leave up to 645 cycles after ``OUT_DELAY`` (command line 17 of frame 0.0, disparity line 17 of frame 0.1), one of them late on both streams. In ``csd_top`` the ready eye keeps its exact delay in this test, because each eye's walker runs about two lines ahead of its output, but the held eye's line 12 differs from the model from beat 33 on while ``CNT_OVERRUN`` stays 0 (see the weaknesses).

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
   * - ``csd_path``
     - the marks still name frames by parity, and csd_path learns where the renderer is only from its hold. After a frame with *G'* = 0 whose lines all go late, a renderer stalled for longer than that frame lasts could see the frame before's held-over mark. A frame with no complete line between a frame cut at one line and the next frame is not seen. At most four frame ends can wait, so a run of frames shorter than 16 lines is not supported. The hold may run at most one frame ahead of the builder, which holds while a cut frame's bases arrive within about a frame. ``top-cut_short`` and ``top-depth_cut_short`` run frames cut after 5, 15, 16, 17 and 31 lines, and the unit test the same cuts with the top level's timing.
   * - storage
     - at the layout size, arrays below the 4,096-bit macro threshold are still built from flops in ``csd_lbuf`` (175,753 flop bits, most of them the decimated ring, whose lines are 2,560 bits at W_MAX 640), ``csd_tstore`` (32,171, the prior row slots among them), ``csd_lmatch`` (42,806) and ``csd_gmatch`` (22,136) (``make synth SYN_SIZE=layout``). Only ``csd_path`` was restructured into banked macros. The split of the other units' flop bits between arrays and pipeline registers was not measured.
   * - ``csd_path``
     - the written-word bitmap (1,920 bits at full size) stays in flops, because it needs a one-bit write and two reads in a cycle, which a one-port macro without a write mask cannot give.
   * - ``csd_synth``
     - a camera line overwritten by an overrun is rendered from whatever the ring holds, because nothing tells the renderer which line was lost. The two eyes can drift at most 8 lines apart.
   * - ``csd_synth``
     - in ``top-eye_stall`` the line that the held eye was sending when its sink stopped (line 12) differs from the model from beat 33 on, and no overrun is counted. The camera line lies a whole ring behind the line being written by the time the sink takes beats again, so the Y/C ring is the likely cause, but the cause has not been found.
   * - output backpressure
     - the window of ``interface.rst`` keeps an eye's camera lines in the Y/C ring only while ``OUT_DELAY`` is below 48 *P* plus the eye's lead. This bound was worked out from the ring size and the window rule and has not been measured.
   * - ``csd_depth_out``
     - one line control hands every line to both streams together and waits while any of the four descriptor FIFOs is full, so a held stream with four lines queued also stops lines for the ready stream. Dropping a held stream's lines, as the window rule asks, must also take its descriptors out of that wait.
   * - ``csd_depth_out``
     - no test delivers a path in the last cycles before its deadline, so the on-time boundary of the disparity walker is not exercised.
   * - depth build map under ``aresetn``
     - in ``top-depth_rst_axi`` the map line whose write would have started at the release of ``aresetn`` is never written, and ``CNT_OVERRUN`` stays 0. The specification does not say whether a line lost to ``aresetn`` is an overrun.
   * - ``csd_lbuf``
     - a reader whose own hold has fallen out of the ring (an ``OUT_DELAY`` over its maximum) is still granted and reads whatever the ring holds. The overrun is counted. ``csd_interest`` needs two idle cycles after each line, which the minimum line period gives.
   * - logic read only by the testbench
     - the right-to-left global field (``rl`` of ``csd_gres_row_t``, 480 flop bits at full size) is observed by the testbench but not used by ``csd_lmatch``. The ``ts``, ``err`` and ``last`` fields of ``lbuf_all_line`` (34 flop bits), ``mask_on`` and ``textured`` of the block peaks (2 bits) and the ``sof`` bit of the pixel pair (1 bit) have no reader in the design either.
   * - ``make coverage``
     - the counts of the tests listed in ``dv/known_failures.txt`` are merged like those of passing tests, so a figure can rest on behaviour that a test rejected.
