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
   * - ``top-stress_dram``, ``top-depth_stress_dram``
     - prior reads of 1 to 1,700 cycles with the AXI channels ready half the time, at the minimum line period. In the second and third frames the prior rows from row 8 and from row 2 on are answered 40 line periods late, so each of them is late under the schedule and up to ten are outstanding at once, more than the eight row slots of ``csd_tstore``. From then on every row is read only when the late data of the row eight before it has arrived and freed its slot. The model expects 54 late rows, but ``CNT_LATE_PRIOR`` reads 37, and some of the 17 rows not counted are used: in frame 1 sparse row 17 is the first to differ (column 29 keeps ``rl_d`` 3 where the model has 2), followed by the dense, fused, path and output stages and the prior written back. With only rows 24 to 31 of frame 1 late (``+late_from=24``) the test passes, and with rows 23 to 31 late (``+late_from=23``) it counts 8 of the 9, so the fault needs more late rows outstanding than there are slots. Which data such a row is served with has not been found. Until it is, a DRAM stall of more than about eight prior rows can make a frame use prior data that should have been dropped, without a count. ``+stress_trace`` prints every prior read and response and the count as it rises.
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
     - at the layout size, the arrays of 1 kbit or more that stay in flops are those that need more accesses in a cycle than a one-port macro gives, or that hold no more than the 4,096 bits above which ``csd_ram_sp`` maps to a macro: the line metadata FIFO of ``csd_lbuf`` (3,840 bits), the fetch word queues of ``csd_gmatch`` (two of 2,048 bits, each read and written in one cycle), the write-data queues of ``csd_tstore_axi`` (two of 4,096 bits, each pushed and popped in one cycle), and the ``csd_lmatch`` and ``csd_path`` arrays of the rows below (``make synth SYN_SIZE=layout``).
   * - ``csd_lbuf``
     - the Y/C ring keeps one RAM per line and camera, so at the layout size its 520 macros of 256x32 hold lines of 80 words: 4,259,840 macro bits for 1,331,200 bits of lines (``make synth-csd_lbuf SYN_SIZE=layout``). Banking it like the decimated ring would cut the macro count, but the renderer's reads and the luma tiles meet on it in more patterns, and it was not done.
   * - ``csd_lmatch``
     - the lanes' window buffers (6,400 bits a lane, 12,800 flop bits at the layout size and 51,200 at full size) and the dispatcher's global result store (1,024 bits at full size) stay in flops, because each is read at three places in one cycle (a lane's pass while its other slot is filled, the dispatcher's three neighbouring global blocks). Reading whole words into a few registers ahead of each stream would let the window buffers move to a one-port RAM per lane, but that is not built. The prior and result rows are in macros at both sizes (see "Local matcher storage" in ``doc/design.rst``).
   * - ``csd_path``
     - the written-word bitmap (1,920 bits at full size) stays in flops, because it needs a one-bit write and two reads in a cycle, which a one-port macro without a write mask cannot give.
   * - ``csd_tstore``
     - the two write-data queues in ``csd_tstore_axi``, one for the prior and one for the depth map, are 32 words of 128 bits each (4,096 bits each, 8,192 together) and are still built from flops at both sizes. Each is exactly at the 4,096-bit threshold of ``csd_ram_sp`` and takes a push and a pop in the same cycle, so moving them to a macro needs a banked or shared RAM. After the row slots moved to banked RAMs, csd_tstore has 11,436 flop bits at full size and 10,831 at the layout size (``make synth-csd_tstore``, ``make synth-csd_tstore SYN_SIZE=layout``), most of them these queues.
   * - ``csd_tstore``
     - the ``frame`` and ``row`` fields of the prior answers are read only by ``csd_gmatch_chk`` and the unit testbench, since both matchers take the answer to their one outstanding request. They are kept because the same fields carry the rows from csd_dense into csd_tstore, the answer drives them from the request register that the slot lookup reads anyway, and no synthesized module reads them.
   * - ``csd_synth``
     - a camera line overwritten by an overrun is rendered from whatever the ring holds, because nothing tells the renderer which line was lost. The two eyes can drift at most 16 lines apart.
   * - ``csd_synth``, ``csd_lbuf``
     - within its window an eye can still be rendering camera line *z* at the check of line *z* + 8, which at an ``OUT_DELAY`` of 48 *P* or more is after the Y/C ring has overwritten that line (``interface.rst``). In ``top-eye_stall`` the drop at the check of line 18 comes before the held sink takes beats again, so line 12 keeps the pixels blended before the stall, is finished black and counts one overrun. A sink that takes beats again between the overwrite and that check would get pixels rendered from the new camera line. ``csd_lbuf`` counted no overrun when camera line 64 overwrote line 12 while the held eye's hold was still on it (``CNT_OVERRUN`` reads exactly the overruns of the two eye streams in ``top-eye_stall``). Why the ring does not count it has not been looked into.
   * - output backpressure
     - no test stops both sinks for a frame or more, so the hold stepping through a frame dropped on both streams (review finding 2 of the fourth table in ``design_review.rst``) is not covered, and neither is a frame dropped whole because a stream still finishes a line at the deadline of line 0, since the stall checker does not follow a frame with no line sent. The unit tests of ``csd_synth`` and ``csd_depth_out`` have no drop case. The ``heavy`` phase of ``make test-depth_out`` keeps both streams within their windows by a longer line period, because every line it checks must leave.
   * - output backpressure
     - a stream that leaves its window after it has already taken line 0 of the next frame gives that line up too, and then skips up to the following line 0, so it drops the next frame as well. This needs a frame of very few lines after the stream's oldest unfinished line (found by reading the RTL, not tested). While a stream's stages are emptied, the line control of ``csd_depth_out`` hands no line to either stream, for at most 13 cycles.
   * - ``csd_depth_out``
     - no test delivers a path in the last cycles before its deadline, so the on-time boundary of the disparity walker is not exercised.
   * - depth build map overruns
     - a prior overflow and a map overflow in the same cycle count one overrun, because csd_tstore raises a single overrun event. No test provokes a map overrun, so the rule that a line without room for one of its bursts is dropped whole and counted once rests on reading ``csd_tstore_map``.
   * - map under ``aresetn``
     - ``top-depth_rst_axi_sweep`` runs one seed with a DRAM model that is always ready and answers a write within 17 cycles. A line with a word inside a pulse's window, or a write that may still be open at the fall, is reported as written or lost but not checked, because either is allowed.
   * - ``csd_lbuf``
     - a reader whose own hold has fallen out of the ring (an ``OUT_DELAY`` over its maximum) is still granted and reads whatever the ring holds. The overrun is counted. ``csd_interest`` needs two idle cycles after each line, which the minimum line period gives.
   * - layout build at the top level
     - ``make top-layout`` and ``make top-depth-layout`` run the layout build at W = 640 but only 80 lines high, on one seed, with every sink ready and no input error or reset. Even on ``layout_bars``, where about three quarters of the local searches take two windows, every sparse row is done at least 9 line periods ahead of the schedule, so the local matcher's budget of 3.5 P per fine row at two lanes is not approached there. The specification gives the minimum line period only by its formula, which is 4,115 cycles for this build, and names no renderer lead for it.
   * - ``make coverage``
     - the counts of the tests listed in ``dv/known_failures.txt`` are merged like those of passing tests, so a figure can rest on behaviour that a test rejected.
