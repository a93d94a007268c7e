Known issues
============

Each line below is a failing test, a missed or unmeasured target, a feature not yet built, or a weakness found by a test or by reading the design. Figures name the make target that measured them.

Failing tests
-------------

``dv/known_failures.txt`` lists the tests of ``make test`` that are known to fail.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - failure
   * - ``top-scene_repeated_texture``, ``top-scene_offset_pos``
     - these enforce the accuracy targets on scenes where the algorithm itself misses them (see the accuracy row below).
   * - ``top-depth_stream_stall``
     - one depth stream's sink is held off for six line periods while the other's stays ready. The ready stream must keep presenting every line exactly ``OUT_DELAY`` after its camera line, but command line 17 of the first frame leaves 645 cycles late and disparity line 17 of the second frame 536 cycles late. Line 18 of the second frame leaves as a late line on both streams, because its path words appear at the ``csd_path`` observation point 83 cycles after its release time, and every later line of that frame carries ``tuser[1]``. A stall of four line periods passes and one of five delays the ready stream, so the stalled stream's backlog appears to hold the path buffer for both streams.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - state
   * - throughput at full size
     - not measured at the top level. The matcher budgets are measured by their unit tests at full size (``make test-gmatch-full``: 18,097 cycles per block-row against 22,036; ``make test-lmatch``: 143.3 cycles per block per lane against 180), but no 1920-wide frame has been run through ``csd_top``, because one full-size frame takes several minutes of simulation.
   * - latency at the minimum ``OUT_DELAY``
     - the top-level tests run at 48 line periods; a run at the specification's minimum of 46 line periods has not been made.
   * - accuracy on hard scenes
     - the algorithm itself misses both targets on ``repeated_texture`` at every size (47.6% of kept disparities within one pixel and 43.4% of textured pixels valid at 128x64, 46.1% and 33.9% at 256x128, 74.8% and 20.7% at 1920x128). The stripes are ambiguous and stay invalid, and the local blocks of global blocks that peak on the box search 18 to 22 and keep the alias at d 18. At 128 pixels wide ``offset_pos`` keeps 94.6% within one pixel, because the occlusion band and the top edge of the box weigh more on a short line. Every other scene meets both targets at every size (``make test-model``, ``make accuracy``). The ``top-scene_*`` tests hold the RTL to the same targets.
   * - 425 MHz on ASAP7
     - ``make synth`` (unit by unit at full size, slow corner, no wires) meets timing on every unit but ``csd_lbuf``, which misses by 113 ps on the same-cycle tile grant path from ``lmatch_lbuf_tile_addr`` to ``lbuf_lmatch_tile_gnt``, counted with 30% of the period outside the unit at each end. The fix is to compare sequence numbers directly or to register the slot decode; it has not been made. The top level with its glue has not been synthesized as a whole, because the units alone take about an hour of Yosys time.
   * - layout (``make pnr``)
     - no unit has finished. ``csd_dense`` ran out of the machine's memory in detailed routing (15.7 GB, 44,309 cells and 32 macros, setup slack +23 ps and hold slack +0.04 ps at global route), and ``csd_path`` (337,107 instances, because every array of the layout build is under 4,096 bits and stays in flops) was stopped in placement to free the machine. The fast-corner library has timing arcs that the slow one lacks, so hold through those cells is unchecked.

Not built
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason
   * - ``make coverage``
     - line, branch and cover-point coverage is not collected yet.
   * - unbounded proof for ``csd_tstore``
     - ``make formal`` proves that the AXI channel logic loses, duplicates and reorders no write beat and passes on every read beat and response, with four-word data queues, bursts of up to four beats and no pipeline reset, bounded at 14 cycles only, because the 128-bit data queues make each further step slower. The interpolator lane of ``csd_path`` is proved without a bound.
   * - luma-only Y/C ring in the depth build
     - the depth build keeps the full Y/C ring, so it saves no line memory.
   * - gate-level simulation
     - the synthesized netlist has not been simulated.

Mutation testing
----------------

``make mutants`` runs the 30 faults of ``dv/mutants/mutants.tsv``. The last run killed 29; M01 (reset value of a dispatcher valid in ``csd_lmatch``) is waived in the table with its reason, which rests on reading the design and on the fault surviving a reset test, not on an equivalence proof.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - unit
     - weakness
   * - resets
     - assertion is synchronized too, so after power-up a domain's logic holds its random state until its reset has been seen for 6 cycles of a running clock; the testbench enables assertions only after that.
   * - ``csd_tstore``
     - reads use one AXI ID and return in order, so one late prior row delays the rows behind it.
   * - ``csd_gmatch``
     - the array stall enable comes from one flop per group of 8 cells, and each copy still drives every pipeline enable of its group, so it needs a buffer tree in layout; a block-row waits for its prior answer without a time-out, relying on ``csd_tstore`` always answering.
   * - ``csd_gmatch``, ``csd_lmatch``, ``csd_dense``
     - none of them restarts at a start of frame; rows already in work finish.
   * - ``csd_lmatch``
     - the uniqueness test reads the SAD accumulators of the cell array one cycle after the minimum tree has picked the winner. This is safe only because every search covers at least five positions, so the next pass reaches the accumulators late enough. A bound checker asserts this in simulation (``test-lmatch``), but it is not proved.
   * - ``csd_synth``, ``csd_path``
     - after a frame closed by missing lines, the renderer's path hold stays on the old frame until the next frame's first line is queued or walked, and ``csd_path`` releases the new frame once that hold has passed the old frame's line count; this is covered by ``top-input_errors`` and the path unit test only.
   * - ``csd_path``
     - the marks still name frames by parity, and csd_path learns where the renderer is only from its hold. A renderer's line control can run up to its descriptor queue ahead of the hold, so after a frame with *G'* = 0 whose lines all go late it could reach the next frame's line 0 while the hold is still below the end of the frame before, and see that frame's held-over mark; this needs the output stalled for longer than the short frame lasts and is not run in any test. csd_path tells frames apart by the hold's parity changing or its line going back, so a frame with no complete line between a frame cut at one line and the next frame is not seen. At most four frame ends can wait (an assertion on the queue), and the bases of one parity are kept for one frame at a time, so a run of frames shorter than 16 lines is not supported. The unit test runs single frames cut at 1, 5, 15, 16, 17, 31, 37 and 50 lines, each between whole frames. It also runs frames cut at 5, 15, 16, 17 and 31 lines whose end and bases come only once the renderer has left all their lines late and waits on line 0 of the next frame or has left that frame's first two lines late too, as at the top level.
   * - ``csd_depth_out``
     - it has no equivalent of the cut-frame handling of ``csd_synth`` and ``csd_path`` above. ``top-depth_cut_frame`` closes two frames at 40 of 64 lines, one with the next frame straight after and one at the usual cadence, and sees every line of both streams leave exactly ``OUT_DELAY`` after its camera line and equal the model, with 22 late lines in the second case, and ``top-depth_cut_short`` runs cuts after 16, 17, 31, 5 and 15 lines at the usual cadence and passes.
   * - depth build ``MAP_DONE``
     - the specification does not say whether a frame closed by missing lines, a frame with an input error or a frame with late lines raises ``MAP_DONE``. The depth tests print ``MAP_DONE`` for such frames without checking it (seen: raised after a short line, not raised after a cut).
   * - depth build map under ``aresetn``
     - in ``top-depth_rst_axi`` the map write of line 16 would have started within a cycle or two of the release of ``aresetn``. That line is never written and ``CNT_OVERRUN`` stays 0, while the other 63 lines of the frame match the model. The specification counts an overrun for a line that cannot be buffered for DRAM but does not say whether a line lost to ``aresetn`` is one.
   * - ``csd_synth``
     - a camera line overwritten by an overrun is rendered from whatever the ring holds, because nothing tells the renderer which line was lost; the two eyes can drift at most 8 lines apart.
   * - ``csd_in``
     - line errors are queued to the counter one per cycle through a saturating 4-bit count, so a storm of errors can lose counts.
   * - ``csd_lbuf``
     - a request for a line a ring length or more back is granted and returns zeros from the Y/C ring, and returns whichever line holds the slot from the decimated ring; ``csd_interest`` needs two idle cycles after each line, which the minimum line period gives.
