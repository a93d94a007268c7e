Design review
=============

The specification was reviewed from the documents alone, by working concrete cases through it and recomputing its budgets. Each finding gives the failing case, its severity, the fix and the test or run that covers it. Where the unit's RTL existed, the fix was checked against the RTL as well. A few findings have no fix, and their fix column says so. Faults that tests found in the RTL, where the specification left the case open, are listed at the end. ``known_issues.rst`` says which findings are open and which of the named tests do not pass.

Architecture
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - ``rst_n`` is asserted after AW and 5 of 16 W beats with two reads outstanding. After release the slave takes the next burst's beats as the old tail
     - high
     - the AXI channel logic has its own reset, ``aresetn``. On ``rst_n`` alone it finishes the open burst with ``WSTRB`` zero, takes every R beat and B response, and issues nothing new
     - ``test-csd_tstore`` (``rst_n`` alone in mid-burst, then a frame whose prior is checked), ``top-rst_pipe``
   * - 2
     - both resets are released while the cameras run. Frame 0 writes its prior at the reset-value bases before software sets them
     - high
     - prior and map enable bits reset to zero, and csd_tstore issues nothing while they are clear
     - ``test-csd_tstore`` (no AXI traffic while disabled), ``top-rst_apb``
   * - 3
     - at W = 1280, ``presetn`` at input line 600 reverts the frame size to 1920 in the middle of the frame
     - medium
     - parameter sets are reset by ``rst_n`` only. A start of frame during ``presetn`` repeats the previous set
     - ``test-csd_csr``, ``top-rst_apb``
   * - 4
     - with OFFSET 24 and a plane at total disparity 24, the range -2..2 clips to 0..2, which has three positions, so every block is invalid
     - high
     - the range is moved inside [0, D_MAX], never shortened. Only image-edge legality counts toward the four-position rule
     - ``test-lmatch`` (d = 0 and d = D_MAX), ``test-model`` (``plane_d0``, ``plane_dmax``)
   * - 5
     - OFFSET changes from 0 to 32 between frames and the stored d = 80 becomes the only candidate of flat blocks
     - medium
     - a change of W, H or OFFSET drops the prior for one frame
     - ``test-csd_tstore`` (width change), ``test-model`` (OFFSET change)
   * - 6
     - dense row *j* reads rows *j* - 3 to *j* + 3 while the lanes write row *j* + 4, so a seven-row ring overwrites row *j* - 3
     - high
     - csd_dense keeps eight sparse rows per field and csd_lmatch two candidate rows
     - ``test-csd_dense``, ``test-lmatch``, ``top-full`` (no overrun at W = 1920)
   * - 7
     - eight lanes at W = 640 are about 120k cells before the other units, past what the machine routes
     - high
     - unit-by-unit layout with the line RAMs as macros, two lanes in the layout build
     - ``make pnr-units``
   * - 8
     - at 8 line periods per block-row, blocks 49 to 59 are searched with the next block-row's peaks. Row 4g + 8's prior overwrites row 4g's slot while it is read
     - medium
     - global budget 7 line periods, peaks double-buffered, prior of row *j* read at line 4j - 4 into one of eight slots
     - ``test-gmatch`` (budget), ``test-csd_tstore``, ``top-full`` (every block textured at W = 1920, global rows bit-exact)
   * - 9
     - line 4j + 2 needs base row 4j + 6, one line later than the latency table allowed
     - medium
     - the schedule gives line 4j + 2 the base row 4j + 6. With finding 6 of the second review the minimum ``OUT_DELAY`` is 46 line periods
     - ``top-min_delay`` (every eye line at 46 line periods), latency measurement in every top-level test
   * - 10
     - eight lanes fetching right-to-left tiles in lockstep on one port reach about 175 cycles per block
     - medium
     - the tile port grants a lane its whole burst, so lanes drift apart. Budget 180 cycles per block
     - ``test-lmatch`` (worst-case row timed), ``top-full`` (two windows on about 60% of the blocks at W = 1920, no overrun)
   * - 11
     - the depth build's luma ring is overwritten long before release and no timestamp is left
     - high
     - line metadata has its own FIFO, deep for the largest ``OUT_DELAY``
     - ``test-csd_lbuf`` (metadata FIFO, luma-only ring), ``test-depth_out``, the ``top-depth_*`` tests (every depth line's delay)
   * - 12
     - at ``OUT_DELAY`` 48 line periods four or more base paths are live, and two slots overwrite base *r* before its interval is built
     - medium
     - csd_path keeps a ring of base paths sized from the Y/C ring
     - ``test-csd_path``, ``top-max_delay`` (every eye line at ``OUT_DELAY_MAX``)
   * - 13
     - at W = 640 and P = 1,100 the reset ``OUT_DELAY`` is 137 lines, far past the ring
     - medium
     - minimum and maximum ``OUT_DELAY`` given as formulas. csd_csr flags a value over the maximum for the measured line period
     - ``test-csd_csr``, ``top-delay_over``

Architecture, second review
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - a blank wall lets csd_lmatch finish fine rows in a few hundred cycles and overwrite sparse rows that csd_dense still reads
     - high
     - csd_lmatch starts a fine row only when csd_dense has released its slot (``dense_lmatch_free``). The wait is bounded
     - ``test-lmatch`` (free mark holds a row back), ``test-csd_dense``, ``top-flat``
   * - 2
     - ``presetn`` falls just before the start-of-frame copy and the running set captures a half-cleared DRAM base with the enable still set
     - high
     - the reset wrapper synchronizes assertion too and raises a quiesce three cycles ahead of the reset, which blocks the copy and the crossings into other domains
     - ``test-csd_csr`` (copy during quiesce), ``top-rst_apb``
   * - 3
     - a covered lens gives a prior of zeros that is still used, biasing the next frame toward d = 0
     - medium
     - 255 in the stored prior means no sample, real values are clamped to 254, and an empty sample adds neither a candidate nor a distance term
     - ``test-csd_tstore`` (invalid samples read back as none), ``test-model``
   * - 4
     - two left blocks land on one right position with different right-to-left results, and lane timing picks the winner
     - medium
     - the larger disparity stays, compared on write, in both matchers
     - ``test-lmatch``, ``test-gmatch``
   * - 5
     - with OFFSET 40 the path passes through (500, 490) and the renderer blends the wrong pixels
     - high
     - the fused row is the right pixel per left pixel with OFFSET included, so paths are in true coordinates
     - ``test-csd_dense`` (fusion with OFFSET), ``top-edge_offset``
   * - 6
     - the minimum ``OUT_DELAY`` left out the local matcher's 3.5 line periods, and the reset value exceeded the maximum of a 50-line ring
     - medium
     - minimum 46 line periods, Y/C ring of 52 lines, maximum ``50 P - W - 64``, which holds the reset value at P = 3,148
     - ``test-csd_csr`` (maximum formula), latency measurement in the top-level tests

Uniqueness test
---------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - a flat block, or a periodic object whose global blocks were ambiguous in the previous frame, has a prior from the background. The prior term adds ``4 ALPHA_G`` to every rival, so from the second frame the block passes as unique at the prior's value and is kept 16 pixels wrong
     - high
     - uniqueness is judged on the SAD alone, the winner still on the cost
     - ``test-model``, ``test-gmatch`` and ``test-lmatch`` (a prior that makes a flat and a periodic block unique by cost but not by SAD)
   * - 2
     - a plane whose disparity changes by 0.25 pixel per pixel has a broad cost minimum, so positions two away stay within ``MARGIN_G`` and most global blocks are ambiguous, and the veto then drops local blocks that would match well
     - medium
     - none. No rule that tolerates a broad minimum is known. Listed in ``known_issues.rst``
     - not covered. The generated scenes slope by at most 0.08 pixel per pixel
   * - 3
     - a full-size frame has 172,800 local blocks and the 16-bit statistics wrap. Vetoed blocks are left out of ``l_search``, so kept over searched overstates the valid fraction
     - medium
     - statistics are 20 bits and saturate. The valid fraction is ``STAT_L_KEEP`` over all local blocks of the frame
     - ``test-csd_csr`` (120,000 events and saturation)
   * - 4
     - in a flat frame every block is rejected as ambiguous and ``g_reject`` counts them all, so consistency rejects cannot be read off
     - low
     - ``g_reject`` and ``l_reject`` count consistency rejects only, ambiguous blocks count neither
     - ``test-model`` (count identity on every frame), ``test-gmatch``, ``test-lmatch``
   * - 5
     - with the mask on, an isolated periodic block cleaned to untextured is not searched, so it is not ambiguous and does not veto its local blocks, which then keep an alias
     - low
     - none. Listed in ``known_issues.rst``
     - not covered
   * - 6
     - every candidate of a local block is wrong (an object narrower than a global block). The window has no true match in range, but the best wrong match is unique and consistent and is kept
     - low
     - none. The matching has no limit on the SAD itself. Listed in ``known_issues.rst``
     - not covered

The review also found four places where two readers would have built different things, and the specification settles each of them: statistics saturate, a reject is a consistency reject, a split local range judges uniqueness over both windows, and the right-to-left search always has a legal position.

Storage, resets and output streams
----------------------------------

The storage of csd_gmatch, csd_lbuf, csd_tstore and csd_lmatch, the reset rules of the prior store and the output backpressure window were reviewed from the documents alone, and each case was then run against the RTL. Where the RTL already did what the fix describes, the finding was a gap in the specification, and the rule is written down and asserted.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - in a frame without texture every local block is invalid, and fine row *j* is done after about 2 NB result RAM cycles while the sweep of row *j* - 1, last in the port order, has hardly started, and the prior of row *j* + 1 may still be arriving. Row *j* + 1 uses the banks of row *j* - 1, so a start at that point would overwrite results not yet swept and read prior samples not yet written, and the text gave no rule that made it wait
     - high
     - the row start rule of "Local matcher storage", under which row *j* + 1 starts only after the sweep of row *j* - 1 has handed out its last beat and the last beat of its own prior has arrived. ``csd_lmatch_chk`` asserts it at every row start. It adds at most 7 NB cycles after an early row and nothing to the worst row, within 3.5 P at the least line period of every build
     - ``test-lmatch`` (the ``row_start`` frame at W = 256 and 1920, with rows without a valid block, a first prior beat ``W_MAX/4 + 10`` cycles after its request and a slower prior. The mutants ``no_sweep_wait`` and ``no_prior_wait`` of ``dv/unit/csd_lmatch/mutants.py`` make that frame fail)
   * - 2
     - ``rst_n`` alone after words 0 to 6 of a 16-word map burst. Words whose job was never pushed stay in the write-data queue, the next burst takes them, and from then on every map and prior burst is written one burst out of step while MAP_DONE is still raised. A quiesce that drops one queued word a cycle passes this case. It fails when the DRAM holds W off from just before the burst, so that the queue holds more words than the 12 cycles of a short reset's quiesce, or when a burst already on AW still has beats to send. Four frames after such pulses every map line was out of step
     - high
     - on ``rst_n`` the AXI side drops every queued word and job not yet on AW and finishes every burst already on AW with ``WSTRB`` zero, counting these from the head of each queue, so that it finishes after the release when that takes longer. Responses to earlier requests are not handed on. The checker asserts that a data queue holds exactly the words of the jobs taken since the quiesce, the open burst and the old words still to drop
     - ``top-depth_rst_pipe_sweep``, ``test-csd_tstore`` (short ``rst_n`` with W held off)
   * - 3
     - a last map write is answered within 2 cycles of the fall of ``aresetn``. One sentence loses it and another raises MAP_DONE. No rule covers a frame whose first map word comes between the fall and 6 cycles later, nor whether the quiesce sets the failed flags once or holds them
     - medium
     - one cut, the first cycle of ``axi_quiesce``, for lost bursts and MAP_DONE alike, and "out of reset" means ``axi_quiesce`` low. The flags are held through the quiesce, and the map writer ignores a response taken in the cut cycle
     - ``test-csd_tstore`` (first map word before the cut, in the last quiesce cycle and in the first cycle out of reset), ``top-depth_rst_axi``, ``top-depth_rst_axi_sweep``
   * - 4
     - nothing says that the DRAM slave is reset with ``aresetn``, so a prior read answered 4 us after the reset would land in a new request
     - medium
     - the assumption is stated at the AXI port
     - not covered. The testbench's DRAM model is reset with ``aresetn``
   * - 5
     - a prior overrun and a map overrun in one cycle count one overrun, although every error is to be counted
     - low
     - the map's overrun is counted a cycle later
     - ``test-csd_tstore`` (two overruns in one cycle)
   * - 6
     - one sink stops at the first beat of line *H* - 3 of frame *f* and takes beats again just after the deadline of line 0 of *f* + 1. The stream has finished line *H* - 4, so under a window of four lines it stays inside, but both path slots still hold lines *H* - 6 to *H* - 3 and *H* - 2 to *H* - 1, interval 0 of *f* + 1 cannot be built, and the ready stream's line 0 leaves black and late
     - high
     - the window is counted by interval and checked once per interval, one minimum line period (*W* + 64 cycles) before the deadline of the interval's first line, when every line up to the end of interval *i* - 2 must be finished. The check comes before the other stream needs interval *i* by more than a build, so the build fits whether the held stream is found inside or outside its window, and no path reader has to run ahead of its output. A check of interval *i* - 2 and the first line of interval *i* - 1 at the deadline of a line of interval *i* would not do, because it decides at the deadline of the first line of interval *i*, when the ready stream already needs it, and it would need every path reader to run a line and a build ahead of its output, which the command reader (four words ahead) does not
     - ``top-eye_stall``, ``top-depth_stream_stall`` (a stream held off from line 12 leaves its window at the check of line 18, and one held off for three line periods from line 61 stays within it, because line 61 is next needed at the check of line 0 of the next frame), ``top-eye_stall_line0``, ``top-depth_stall_line0`` (the case of the finding, with the sink taking beats again 64 cycles after the check of line 0 of *f* + 1. The held stream drops *f* + 1 whole and the ready stream's line 0 leaves on time with its model beats)
   * - 7
     - both sinks stop for two frame periods, both streams drop frame *f* + 1 whole and take up again in *f* + 2, which has the parity of *f*. csd_path numbers frames by following the hold, counts one new frame instead of two, and lines leave late until ``rst_n``
     - high
     - a dropping stream lets go of its paths at once and its hold steps through every line it drops, so the hold takes a value in every frame that has lines
     - ``top-eye_stall_frame``, ``top-depth_stall_frame`` (both sinks stopped from line 12 of *f* to the end of *f* + 1)
   * - 8
     - the frame boundary was counted back wrongly for a frame closed early (the fourth line before line 2 is *L* - 2, not *L* - 1). The text did not say whether a line finished in the deadline cycle counts, when the overruns of dropped lines are counted, or that its example assumes *H* = 64
     - low
     - the last interval of a frame closed early is given, a transfer in the deadline cycle counts, the time of each overrun is given, and the example names *H*
     - ``top-eye_stall``, ``top-depth_stream_stall``

Banked rings, local matcher storage and guards, depth map
---------------------------------------------------------

The banked Y/C ring of csd_lbuf, the strip word RAMs, guard positions and prior wait of csd_lmatch, and the DRAM map and hold rules of csd_depth_out were reviewed from the documents alone, and each finding was then settled against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - at the test build's least line period the lanes' worst fine row needs 2,880 tile cycles of 3.5 *P* = 2,880.5, and with five Y/C banks a luma tile also waits for every camera write and renderer request on its bank. The specification summed tile words and lost cycles over a whole row only, which does not show that each slot fill ends within its pass, and an eye catching up after a hold asks far more often than one line of words a line period
     - high
     - the specification says that the bank condition is a sum over a whole fine row and not a bound for one pass, and gives the renderer's real request rate. A top-level test holds both eyes at the least line period and bounds every fine row. The bound for one pass and the 180-cycle worst block under the bank rule are not derived (``known_issues.rst``)
     - ``top-stress_catchup``, whose row and group figures are in ``design.rst`` (Line memory)
   * - 2
     - the table of simultaneous requests in ``interface.rst`` said the writer and a reader never meet on one line RAM, which the banked rings contradict
     - medium
     - the table lists the bank meetings of every build
     - ``test-csd_lbuf`` (grant checks), ``csd_lbuf_chk``
   * - 3
     - a read of a line 52 to 54 behind the writer in the 55-slot ring returned the old line, where the specification returns zeros, so eye pixels after a ring overrun differed between builds
     - low
     - a per-slot flag makes such reads return zeros at every build size
     - ``test-csd_lbuf`` (reads of lines 52 to 54 back while the renderer hold is lost)
   * - 4
     - after a disparity drop the walker pads the open map burst with up to 15 zero words, and the specification did not say whether the line control waits for them, which at *P* = *W* + 64 could make a line of the stream that stayed ready leave late
     - medium
     - the line control waits only for the 13-cycle emptying and the walker takes no new line until the pad ends, at most 16 cycles after the emptying starts with one zero word a cycle, as the specification says
     - the drop bench of ``test-depth_out`` (lines *W* + 64 apart, every command line at its release time)
   * - 5
     - "a queue of two bursts, which is far less than a line" is false in the test build, and "finished lines reach the map whole" had exceptions the text did not give
     - low
     - the map text gives the queue against every line length and names the exceptions
     - ``top-depth_map_overrun``
   * - 6
     - the depth build gave no rule for ``OUT_DELAY`` above its maximum
     - low
     - ``interface.rst`` gives the lines from which the hold check and the metadata FIFO limit can act, by frame height
     - probe runs at 66, 70 and 79 *P* only. The full-FIFO case is not run (``known_issues.rst``)
   * - 7
     - the reason given for csd_lmatch's first prior beat within ``W_MAX/4 + 9`` cycles did not rule out a second csd_gmatch answer going first
     - low
     - ``design.rst`` gives the cycle in which csd_tstore chooses its next answer and the count behind both bounds
     - the prior wait assertions of ``csd_gmatch_chk`` and ``csd_lmatch_chk`` in every test
   * - 8
     - 3.5 *P* was rounded differently in two tables
     - low
     - both tables give 2,880.5 and 14,402.5
     - none needed

Registered boundaries, register file queues and the layout partition
--------------------------------------------------------------------

The registered boundaries between units, the register file queues of csd_tstore_axi, csd_gmatch's registered bank writes and the layout partition were reviewed from ``design.rst`` and ``interface.rst`` alone. Each finding was then settled against the RTL, the synthesis figures and the flow's folders.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - the prior request rule said that csd_tstore chooses its next answer in the cycle after the last beat, which gives first beats at ``W_MAX/4 + 10`` and ``+ 11`` (74 and 75 at W = 256) against the stated ``+ 9`` and ``+ 10``
     - medium
     - csd_tstore chooses in the cycle in which the last beat is in its output register, so the stated bounds and both checkers are exact. ``design.rst`` gives that cycle and works the W = 256 case
     - ``test-csd_tstore`` (both matchers ask in one cycle at W_MAX, and csd_lmatch's first beat comes exactly ``W_MAX/4 + 10`` cycles later), the prior wait assertions of ``csd_gmatch_chk`` and ``csd_lmatch_chk``
   * - 2
     - csd_lmatch without its halves and csd_lbuf are above the 40,000 cells of a block, and csd_lmatch's top above the 60,000 that route (91,686 cells in the flow's synthesis, and at least 176,099 - 4 x 24,533 = 77,967 from the flat netlist)
     - high
     - csd_lmatch is split. Each lane is hardened once as ``csd_lmatch_lane`` (35,547 cells) and placed twice beside its halves, which leaves 20,972 cells at the top of csd_lmatch. csd_lbuf is not split, and ``known_issues.rst`` gives its figures and what a split needs
     - ``make pnr-synth-csd_lmatch_lane``, and the Yosys statistics of ``make pnr-synth-csd_lmatch`` with both blocks as blackboxes (``design.rst``, "Layout partition"). Neither block is hardened in these runs
   * - 3
     - the bypass and read rules of ``csd_fifo_ram`` left out the word in flight, so that, read literally, three words would meet the two front flops
     - low
     - the RTL counts the word landing from the previous read, and the text states the rule that way with an example
     - ``make formal`` (``csd_fifo_ram`` against ``csd_fifo``), ``csd_fifo_ram_chk`` in every simulation
   * - 4
     - a map word that the walker sends in the last cycle of the quiesce reaches csd_tstore in the first cycle out of reset and is written, where ``interface.rst`` called it lost. The padding bound was given at the walker
     - low
     - ``interface.rst`` times map words where csd_tstore takes them, and ``design.rst`` gives the padding bound at csd_tstore (17 cycles)
     - ``top-depth_rst_axi_sweep`` (releases 5, 6 and 7 cycles before a line's first word at csd_tstore, which lose the line at 5 only, printed and not asserted), ``top-depth_rst_axi``, ``top-depth_map``. The MAP_DONE case at a frame's line 0 is not run (``known_issues.rst``)
   * - 5
     - the reason given for csd_gmatch's bank write registers implied that they remove the hold buffers, while about 12,263 are still expected
     - low
     - ``design.rst`` gives the real gain (both ends on the unit's clock tree, registers beside the macros) and says that every bit still needs hold buffers
     - ``make pnr-csd_gmatch``, not run
   * - 6
     - a crossing with one side registered was said to get a whole cycle, but each block may use 70% of the 2,353 ps period inside
     - low
     - ``design.rst`` gives the 30% port budget (706 ps) less the driver's clock-to-output
     - none needed
   * - 7
     - the quiesce flags leave ``csd_rst_sync`` through an OR gate and meet logic in every unit, but were not listed as open
     - low
     - a third synchronizer stage, one lead stage less, and a flop that takes the OR one stage early, so the flag leaves from a flop with the same value in every cycle. The quiesce starts 3 cycles after the fall and leads the reset by 3 cycles
     - ``top-rst_pipe``, ``top-depth_rst_pipe_sweep``, ``top-depth_rst_axi_sweep``
   * - 8
     - a block's folder was said to sit beside its parent's, where it sits inside it
     - low
     - ``design.rst`` says inside, with an example
     - none needed
   * - 9
     - the macro areas of the lane window buffers mixed LEF and Liberty figures without naming them (87.75 against 75 um² for a 64x28 macro)
     - low
     - ``design.rst`` gives both, 14.63 by 6.0 um and 75.2 um² for the 64x28 macro, 33.25 by 46.8 um and 1,517.4 um² for the 64x256 macro
     - none needed

Found by tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - prior rows are answered 40 line periods late from row 8 on, so row *j* + 8 takes the slot of row *j* while row *j*'s read is still out. Row *j*'s late answer completes the slot as row *j* + 8, which is then served with the wrong row's data and not counted late (``CNT_LATE_PRIOR`` 37 against 54)
     - high
     - the specification says that a row takes its slot at its fetch time and that an older answer still in flight is dropped. csd_tstore counts the read bursts in flight per slot and drops that many before the slot takes beats again, and a row counts as being read from its fetch time
     - ``top-stress_dram``, ``top-depth_stress_dram``, ``test-csd_tstore`` (rows 3 to 15 answered 36 line periods late), the row identity assertions of ``csd_tstore_chk``
   * - 2
     - with the DRAM map held off for several line periods at W = 256, a line whose first burst still found room in the map writer's queue and whose second did not was counted as dropped, but its first burst reached DRAM, where the specification said that such a line is dropped
     - low
     - the writer's queue holds two bursts and a line up to 15, so room can only be decided per burst. The specification says that the bursts queued before the one without room are still written and the rest of the line is dropped, and the test checks exactly that
     - ``top-depth_map_overrun``
   * - 3
     - a disparity sink is held from line 61 past the check of line 0 of the next frame. The walker stopped inside line 63 and padded the open map burst with words that carried ``last``, so csd_tstore counted the line as written and raised MAP_DONE with zeros in place of disparities
     - medium
     - pad words carry no ``last``, and the map writer ends a burst at the line's last word from the frame's width. The specification says which lines reach the map when a stream drops
     - ``top-depth_stall_line0``, the walker bench of ``test-depth_out``, an assertion of ``csd_depth_out_chk``
   * - 4
     - a command sink is held for 4.5 line periods at an ``OUT_DELAY`` of 48 *P*, within its window. csd_depth_out's hold sat on the oldest unsent line, csd_lbuf checked it against the eyes' 52-line ring and counted an overrun, and lines 62 and 63 of both streams carried ``tuser[1]``
     - medium
     - the hold covers only the line metadata not yet taken into csd_depth_out's queue, which a stream within its window keeps below the 52-line check. The window is the depth streams' only limit
     - ``top-depth_stall_hold``, the held-sink phase of ``test-depth_out``
   * - 5
     - the right camera stops for 100 cycles after pixel 40 of line 20 at W = 128, so the left skid overflows in mid-line. csd_in had already sent pairs 0 to 39 of line 20 and closed the frame without an ``eol``, so csd_lbuf and csd_interest saw the next frame start in mid-line
     - high
     - the specification says that a skid overflow in mid-line completes the line in progress with black, sends it with its line close and ``tuser[1]``, and closes the frame after it. ``csd_in_chk`` asserts that a frame starts and ends only between whole lines
     - ``top-in_overrun``, the overflow scenarios of ``test-csd_in``
   * - 6
     - the last line of a frame ends after 40 of 128 pixels without ``tlast``. csd_in completed it only at the next frame's ``tuser[0]``, 56 line periods later, one pair a cycle while the new frame filled both skids, which overflowed. The line never left, and the new frame was dropped whole
     - high
     - the specification ends a line without ``tlast`` when neither camera sends a pixel for 32 cycles, which is shorter than the least horizontal blanking, so the line is completed before the next line's pixels arrive. A ``tuser[0]`` far before the end of such a line, before the pause, still overflows the skids, which ``known_issues.rst`` lists
     - ``top-in_cut_line``, ``top-in_cut_line_early``, ``top-in_sof_mid_line``, the pause and ``tuser[0]`` scenarios of ``test-csd_in``
   * - 7
     - a DRAM slave that asserts ``AWREADY`` only after it has seen ``WVALID``, as AXI4 allows. csd_tstore_axi sent a burst's W beats only after its AW handshake, so the write channel would never move
     - high
     - the master raises ``AWVALID`` and ``WVALID`` without waiting for either ready, commits a burst to both channels at its first handshake on either, and lets either channel run up to 8 bursts ahead of the other
     - ``top-axi_order``, ``top-depth_axi_order``, the write orders of ``test-csd_tstore``, the AXI proof of ``make formal``
   * - 8
     - both cameras pause for 40 cycles after pixel 99 of line 20, which ends the line. The tail of 28 pixels follows as a line of its own, whose first column reaches csd_interest while the operator still flushes the right edge of the ended line. The column took the window, so the last centre of the ended line was never computed, and at line 28 a block peak came out wrong
     - medium
     - a column that comes during the flush waits in a start window of two columns and is loaded once the flush is done. ``csd_interest_chk`` asserts that every centre of every line comes out in order
     - ``top-in_pause`` (with ``+pause_line`` 20, 22 and 28), the back-to-back lines of ``test-csd_interest``
   * - 9
     - eye 0 is held at ``OUT_DELAY`` 49 *P* until the Y/C ring overwrites camera lines it has not read, while eye 1 is always ready. csd_lbuf's overrun of the renderer hold marked the shared line metadata, so eye 1 also set ``tuser[1]`` for the rest of the frame
     - medium
     - the renderer-hold overrun is counted but marks no metadata in ``csd_top``. The ring flags every eye read of a line that has left it, and only that eye sends the pixels black and sets ``tuser[1]`` from the first of them (``interface.rst``, output backpressure)
     - ``top-eye_ring_overrun``, the miss flag checks of ``test-csd_lbuf``
   * - 10
     - ``aresetn`` alone between frames, with no AXI transfer outstanding. csd_tstore marked both prior buffers failed, so the next frame read no prior although the last frame's prior had been written whole
     - medium
     - the AXI reset fails only a buffer whose frame has not had the answer to its last prior row, and a prior row cut by the reset is dropped to its end
     - ``top-rst_axi_idle``, ``top-depth_rst_axi_idle``
   * - 11
     - an APB access that starts in the first cycle after ``presetn`` alone got ``pready`` after 6 wait states, where ``interface.rst`` gave every access two cycles
     - low
     - the register block is held in reset by its synchronizer for 6 cycles after the release, and no port takes a transfer while its logic is in reset. ``interface.rst`` gives the exact number of wait states for an access started in each of the first cycles after the release
     - ``top-apb_after_reset``, ``top-depth_apb_after_reset``
   * - 12
     - in the test build at W = 256, eye 0 is held from the first beat of line 12 and released so that line 13, the last line the check of line 18 needs, takes its last beat one cycle after that check. The eye learned of the drop two cycles after the check and had started line 14 by then, so it sent line 14 with a black tail where ``interface.rst`` drops it whole. A release one line earlier, with line 12 ending in the check cycle, did the same with line 13
     - medium
     - csd_synth tells both eyes of the check cycle a cycle ahead, with the last line that must be finished. In that cycle and the next an eye starts no line at or before it, and in the next cycle none while its last beat is being taken (``design.rst``, output backpressure)
     - phase 7 of ``test-synth``, which judges every check of the held eye from its own beats, ``cov_synth_done_at_check`` and ``cov_synth_done_at_drop``
   * - 13
     - the same hold at a line period of W + 65 with the path of line 17 late, so that eye 0 takes line 17 at its deadline in the cycle after the check that drops it. The take reached csd_synth with ``abort_q``, and line 17 counted two overruns, one among the eye's lost lines and one as a skip in that cycle, 12 for the frame where ``interface.rst`` gives 11
     - low
     - a take in that cycle is not also a skip, and it marks the checked line as passed when it is that line, as the skip in that cycle did before. A take of the checked line itself can happen only at the checks of lines 0 and 2 and has not been run
     - the last two runs of phase 7 of ``test-synth``, ``cov_synth_take_abort``
   * - 14
     - ``csd_depth_top`` at ``OUT_DELAY`` 79 *P* with frames of 128 lines, above ``OUT_DELAY_MAX``. The frame's last base path took the ring slot of base 15 before interval 16 was built, so lines 62 to 65 left with paths from the wrong base and no ``tuser[1]`` of their own. At 78.2 *P* the base started in the first cycle of the build, the interval was built from a half-written slot, and the disparity stream dropped the rest of every frame
     - high
     - csd_path builds an interval only while fewer than 16 bases from its first base on have started, and otherwise skips it and counts one overrun. The skipped lines are never reported available, so they leave as late lines with ``tuser[1]``, and the marks of later intervals wait until the renderer has passed them
     - ``top-depth_over_max`` (79 *P*), ``top-depth_over_max_band`` (78.2 *P*), the ring slot and skipped line assertions of ``csd_path_chk``
   * - 15
     - on ``csd_top`` a write of 0x3 to ``CTRL`` read back 0x3 where bit 1 holds no field and must read 0. ``rst_n`` alone cleared ``LINE_PERIOD``, ``OUT_DELAY_MAX`` and ``STATUS.DELAY_OVER``, which must keep their values, and ``presetn`` alone left ``LINE_PERIOD`` at 512, ``FRAME_COUNT`` at 1 and ``STATUS`` at 0x1 where every register returns to 0
     - low
     - csd_csr has a ``HAS_MAP`` parameter, set by each top, and keeps map enable at 0 without the map. The line period is copied into a presetn-domain register when csd_in reports a new measurement outside a pipeline reset, and the delay limit and ``DELAY_OVER`` are computed from that copy. ``FRAME_COUNT`` and the gate of ``STATUS`` bit 1 sit in the presetn domain and restart on the pipeline's quiesce
     - ``top-reg_access``, ``top-reg_measured``, ``top-depth_reg_measured``, ``test-csd_csr`` (both values of ``HAS_MAP``)

Frames closed early, output windows and counters
------------------------------------------------

The rules for frames closed early, the output window, the prior store and the error counters were reviewed from the documents alone against concrete port-level cases, and each case was then written as a top-level test before the RTL was changed. The failing case is the one the test drives.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - a frame cut by ``tuser[0]`` in its line 18 at *W* = 64 and the least line period, followed at once by the next frame, every sink ready. The check of the next frame's line 0 needed line 17, which had not been released yet, so both eyes dropped lines 17 and 18 and the whole next frame (68 overruns)
     - high
     - the window check of both output units waits, if that is later, until the last line it needs could have left on a ready sink, and a line that has already retired sets no limit (``interface.rst``, output backpressure)
     - ``top-cut_min_period``, ``top-cut_mid_line``, ``top-depth_cut_min_period``
   * - 2
     - a frame closed after 30 lines, one of 4 lines and a whole frame, each at once after the one before. The third frame took the base state of the first, which had the same parity, so lines of the first frame left late or with paths from the third frame's slots
     - high
     - every frame has a parameter set slot of its own, which the matching units find by the slot that every transaction carries, and every line carries its output settings (``design.rst``, frame parameter sets). csd_path keeps its frames in a queue in frame order, in which a run of frames of fewer than 16 lines takes one entry, and stores each frame's width with its frame end
     - ``top-cut_twice``, ``top-depth_cut_twice``, ``top-cut_twice_sizes``, ``top-depth_cut_twice_sizes``, ``top-cut_tiny_sizes``, ``top-cut_long_sizes``, ``top-cut_burst``, ``top-cut_random`` and their ``top-depth_`` twins
   * - 3
     - ``csd_depth_top`` with a frame cut by ``tuser[0]`` after 43 pixels of its line 17 at *W* = 96. The next frame's line 0 reached its deadline before csd_path had let go of the cut frame, so it left as a late line and ``tuser[1]`` stayed set on the whole frame
     - medium
     - the interval buffer slots are used in turn across frames, and csd_path reports the next frame's first interval beside the held frame (``path_synth_next``)
     - ``top-depth_cut_mid_line``
   * - 4
     - the cameras stop after line 20 of a 32-line frame and the next ``tuser[0]`` comes a frame period later. The matchers waited for block-row 1 until then, and every line from line 2 on left late
     - high
     - csd_in ends a frame when no left line has started for ``OUT_DELAY`` / 16 cycles after the last left line start, and lines that come later are extra lines (``interface.rst``, input errors)
     - ``top-cut_stop``, ``top-depth_cut_stop``, ``test-csd_in``
   * - 5
     - a ``tuser[0]`` 60 to 64 pixels before the end of a line. The new frame's first pixel waited in the skid for the black completion and five more cycles, so the skids overflowed and the new frame was dropped
     - medium
     - the aligner forms the first black pair in the cycle in which it finds the ``tuser[0]``, and each skid has spare entries that only the cycles of the frame close may use
     - ``test-csd_in`` (64 and 65 missing pixels at four skews). ``top-in_sof_skid_limit`` and ``top-depth_in_sof_skid_limit`` still fail (``known_issues.rst``)
   * - 6
     - a depth stream held so that its line 13 ends one cycle after the check of line 18. The drop reached the release stage two cycles after the check, so line 14 was sent
     - medium
     - the window tells both release stages of the check cycle one cycle ahead, as csd_synth does for its eyes
     - ``top-depth_window_start``
   * - 7
     - a command stream still finishing line 1 of a frame of late lines at the check of the next frame's line 0. A drop already running hid the new finding, and the next frame was sent whole
     - medium
     - a check that finds the stream outside while it drops extends the drop to the next line 0 after the checked line
     - ``top-depth_window_second``
   * - 8
     - a frame closed by a skid overflow whose last line had left both eyes before the next frame's line 0 reached the line queue. csd_synth never marked that line as last, so FRAME_DONE did not come
     - low
     - csd_synth counts the frame end at once when the cut frame's last line has already retired, as csd_depth_out does
     - ``top-frame_done_cut``, ``top-depth_frame_done_cut``
   * - 9
     - a frame that starts while ``aresetn`` is low, after the frame before had its last prior row answered long before the cut. csd_tstore decided prior use at the start of frame from the AXI quiesce, so the frame used no prior at all
     - medium
     - the prior decision no longer looks at the AXI reset. Rows that fall due during the reset are not read and count nothing
     - ``top-rst_axi_prior_sof``, ``top-rst_axi_prior_sweep``, ``top-rst_axi_prior_row``
   * - 10
     - DRAM answers each prior write 46 to 58 line periods after its burst. The rows whose write was still open at their fetch had no prior and counted no ``late_prior``
     - low
     - such a row is stored as skipped and counts one ``late_prior`` when a matcher asks for it
     - ``top-prior_late_write``, ``test-csd_tstore``
   * - 11
     - a prior read error and a write error response in the same cycle counted one ``CNT_DRAM_ERR``
     - low
     - write response errors, of the prior and of the map, reach csd_csr as an event source of their own
     - ``top-dram_err_same_cycle``, ``top-depth_dram_err_same_cycle``, ``test-csd_tstore``
   * - 12
     - a textured box over a textured background, and a tiled wall. The fill drew a ramp marked valid across the depth edge, and the first fine rows of the box took the background's disparity
     - medium
     - the fill, the median and the fusion clear the valid flag across depth edges, long gaps, empty rows and left occlusions (``design.rst``, dense fields). The local matching of an object's first fine rows is unchanged
     - ``make accuracy``, ``top-scene_box``, ``top-scene_tiles``, ``top-scene_box_aligned``. ``top-scene_tiled_wall`` still misses the valid target (``known_issues.rst``)
   * - 13
     - the full-size throughput and latency figures came from frames of 128 lines, so rows 128 to 1,439 of the product build had never run
     - medium
     - a full-size run of four 1,440-line frames at the least blanking
     - ``make top-full-height``
