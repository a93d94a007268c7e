Clarkston-SDE interface
=======================

The passthrough top, ``csd_top``, takes two camera streams and sends one rendered view per eye. The depth top, ``csd_depth_top``, shares every unit up to the paths and replaces the eye outputs by a disparity stream, a path command stream and a DRAM copy of the disparity map (see `Depth build`_). The ports, streams and registers below are also the reference for verification, and the arithmetic behind the outputs is in ``design.rst``.

Ports
-----

.. list-table:: csd_top ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 425 MHz
   * - ``rst_n``
     - in
     - 1
     - pipeline and parameter-set reset, active low, asynchronous
   * - ``aresetn``
     - in
     - 1
     - AXI master channel reset, active low, asynchronous
   * - ``presetn``
     - in
     - 1
     - register reset, active low, asynchronous
   * - ``caml_tvalid``, ``caml_tready``, ``caml_tdata``, ``caml_tuser``, ``caml_tlast``
     - in, out, in, in, in
     - 1, 1, 24, 1, 1
     - left camera, AXI4-Stream slave
   * - ``camr_*``
     - as above
     -
     - right camera
   * - ``eye0_tvalid``, ``eye0_tready``, ``eye0_tdata``, ``eye0_tuser``, ``eye0_tlast``
     - out, in, out, out, out
     - 1, 1, 24, 2, 1
     - left eye (S1), AXI4-Stream master
   * - ``eye1_*``
     - as above
     -
     - right eye (S2)
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 request, synchronous to ``clk``
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*``, ``axi_r*``
     - 
     - 
     - AXI4 master, 128-bit data, 40-bit address, ID width 1
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

The master may send a write burst's W beats before, with or after the burst's AW handshake, as AXI4 allows (AMBA AXI Protocol Specification, section A3.3.1, write transaction dependencies). It raises ``AWVALID`` and ``WVALID`` without waiting for ``AWREADY`` or ``WREADY``, so any compliant slave works, including one that waits for ``WVALID`` before it asserts ``AWREADY``. Bursts leave in the same order on AW and W, and either channel runs at most 8 bursts ahead of the other.

The DRAM slave on the AXI4 master port, and any interconnect in between, must be reset by ``aresetn`` as well, so that nothing requested before ``aresetn`` falls is answered after it. The master keeps no record of its requests across its own reset, so it would take a late answer for the answer to a new request. For example, read data of a prior row requested before the reset and returned 4 us later would land in the row requested after it.

Video streams
-------------

Camera and eye pixels carry Y in ``tdata[9:0]`` and C in ``tdata[19:10]``, Cb on even pixels and Cr on odd pixels, with ``tdata[23:20]`` zero. ``tuser[0]`` marks the first pixel of a frame and ``tlast`` the last pixel of each line. A frame is *H* lines of *W* pixels, with *W* a multiple of 32 and *H* a multiple of 16, set in ``FRAME_W`` and ``FRAME_H``. Black is Y 64, C 512.

Camera ``tready`` rises 6 cycles after ``rst_n`` is released and stays high until the next ``rst_n``, so the cameras are never stalled. A frame whose ``tuser[0]`` comes earlier is dropped without a count. When ``tready`` rises between the two cameras' ``tuser[0]`` beats of a frame, only the later camera takes that frame, its skid overflows and the frame is dropped with one overrun (see `Input errors`_). The two cameras may be skewed by up to 64 pixels. Each line is timestamped in the cycle its first left pixel is accepted.

The eye streams add ``tuser[1]``, which is set on every line of a frame from the first line affected by an error. Eye line *y* is released so that its first pixel is presented (``tvalid`` high) exactly ``OUT_DELAY`` cycles after the timestamp of camera line *y*, when the previous line has left by then. Every line has exactly *W* pixels and ends with ``tlast``, and its beats can have idle cycles between them while the sink is ready. Both eye streams run independently under their own ``tready`` (see `Output backpressure`_). A line whose path is not available by the renderer's lead before its release time (287 cycles at full size, 191 in the test build) leaves on time as black pixels with ``tuser[1]`` set and counts one late line. The lead lets the walker run ahead of the output, so that a long run of one command kind never starves it.

Line period and output delay
----------------------------

The line period *P* is the number of cycles between the starts of consecutive left lines. It must be at least ``max(W + 64, ceil(90 W / (7 LANES)))`` cycles, and the frame period of a whole frame must be at least ``H + OUT_DELAY / P + 4`` line periods, so that at most two whole frames are in flight. The rule binds whole frames only. A frame closed early (see `Input errors`_) is followed at once by the next frame, and any number of frames closed early may follow each other (see `Frames closed early in a row`_). ``OUT_DELAY`` must lie between ``46 P`` and ``OUT_DELAY_MAX = 50 P - W - 64`` cycles. csd_csr measures *P* (``LINE_PERIOD``) and raises ``STATUS.DELAY_OVER`` and the ``DELAY_OVER`` interrupt when ``OUT_DELAY`` exceeds the maximum for the measured period. The engine then keeps running, and camera lines that are overwritten before they are read count as overruns, with the eye pixels that `Output backpressure`_ gives for them. The depth build behaves differently above the maximum (see `Delay above the maximum in the depth build`_). Far above the maximum csd_path can also find its ring of base paths full in either build, and then sends the lines of one interval as late lines (the last row of the table in that section).

*P* is measured between any two consecutive left line starts, across the vertical blanking and extra lines too, so ``LINE_PERIOD``, ``OUT_DELAY_MAX`` and ``DELAY_OVER`` follow the blanking during each frame's line 0. For example, after 50 lines of blanking ``LINE_PERIOD`` reads 51 *P* during line 0. A set ``DELAY_OVER`` then falls, unless ``OUT_DELAY`` is above the maximum for 51 *P* too, and rises again with a new interrupt once line 1 has started. ``DELAY_OVER`` also follows writes of ``OUT_DELAY`` and ``FRAME_W``.

Registers
---------

Registers are 32 bits wide at word addresses. Reads of unmapped addresses return 0 with ``pslverr``, writes to them are ignored with ``pslverr``, and writes to read-only registers are ignored without error. ``pready`` is high in the access phase, so every access takes two cycles, except in the first cycles after ``presetn`` (see `Resets`_). Configuration registers are copied into the parameter set of a frame at its input start of frame.

An address that is not word aligned is unmapped, and ``pprot`` is ignored, so accesses of every protection type are served alike. A write changes only the bytes whose ``pstrb`` bit is set. For example, a write of 0xFFFFFFFF to ``MARGIN`` with ``pstrb`` 0x4 sets bits 23:16 and leaves the rest of the register as it was. In ``IRQ_STATUS`` only ones in strobed bytes clear their bits. The error counters are the exception, and any write clears them, whatever its data and ``pstrb``. Bits outside the fields of the table read 0 and ignore writes. In ``csd_top``, which has no map, ``CTRL`` bit 1 is one of these bits.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x43530100
     - bits 31:16 block code 0x4353, bits 15:8 major version (1), bits 7:0 minor version (0)
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 prior enable, bit 1 map enable (depth build)
   * - 0x008
     - STATUS
     - RO
     - 0
     - bit 0 DELAY_OVER, bit 1 mask on in the current input frame
   * - 0x010
     - FRAME_W
     - RW
     - W_MAX
     - frame width in pixels, multiple of 32
   * - 0x014
     - FRAME_H
     - RW
     - H_MAX
     - frame height in lines, multiple of 16
   * - 0x018
     - OFFSET
     - RW
     - 0
     - signed disparity offset, 9 bits
   * - 0x01C
     - EYE_X
     - RW
     - 0
     - signed eye position *X*, 16 bits, 1/256 of the baseline
   * - 0x020
     - EYE_DIST
     - RW
     - 64
     - eye distance *DIST*, 16 bits, 1/256 of the baseline
   * - 0x024
     - DMAX
     - RW
     - D_MAX
     - largest expected disparity for shift and borders, 8 bits
   * - 0x028
     - ALPHA
     - RW
     - 0x0810
     - bits 7:0 ALPHA_G, bits 15:8 ALPHA_L
   * - 0x02C
     - TEX_THRESH
     - RW
     - 32
     - texture threshold, 10 bits
   * - 0x030
     - MASK_MIN
     - RW
     - 1
     - lowest textured-block count for the mask, 16 bits
   * - 0x034
     - MASK_MAX
     - RW
     - 0
     - highest textured-block count for the mask, 16 bits
   * - 0x038
     - OUT_DELAY
     - RW
     - 151104
     - output delay in cycles, 24 bits
   * - 0x03C
     - MARGIN
     - RW
     - 0x002D0080
     - bits 11:0 MARGIN_G, bits 27:16 MARGIN_L, uniqueness margins of the global and local matchers
   * - 0x040 to 0x04C
     - PRIOR_BASE0_LO/HI, PRIOR_BASE1_LO/HI
     - RW
     - 0
     - prior buffer bases, 40 bits, 4 KB aligned (low 12 bits read 0)
   * - 0x050 to 0x05C
     - MAP_BASE0_LO/HI, MAP_BASE1_LO/HI
     - RW
     - 0
     - depth map bases (depth build), 40 bits, 4 KB aligned. In ``csd_top`` they read and write like the other registers and are not used
   * - 0x060
     - LINE_PERIOD
     - RO
     - 0
     - measured line period in cycles
   * - 0x064
     - OUT_DELAY_MAX
     - RO
     - 0
     - largest ``OUT_DELAY`` for the measured period (see `Line period and output delay`_)
   * - 0x068
     - FRAME_COUNT
     - RO
     - 0
     - input frames started since the last ``rst_n`` or ``presetn``. A start of frame while the register side is in reset is not counted
   * - 0x080
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 FRAME_DONE, bit 1 ERROR, bit 2 MAP_DONE, bit 3 DELAY_OVER
   * - 0x084
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per status bit
   * - 0x0A0 to 0x0B0
     - CNT_OVERRUN, CNT_LINE_ERR, CNT_LATE_PRIOR, CNT_LATE_LINE, CNT_DRAM_ERR
     - RC
     - 0
     - saturating 16-bit error counters, cleared by any write
   * - 0x0C0 to 0x0D8
     - STAT_G_SEARCH, STAT_G_KEEP, STAT_G_REJECT, STAT_L_SEARCH, STAT_L_KEEP, STAT_L_REJECT, STAT_TEXTURED
     - RO
     - 0
     - per-frame statistics, 20 bits, saturating at 0xFFFFF. ``STAT_TEXTURED`` counts the blocks whose cleaned class is textured, the count that the mask uses

Line errors count once per camera line affected, so a line short on both cameras counts two, and once per frame closed by missing lines. A skid overflow counts one overrun, and neither the line it completes nor the lines it drops count a line error. Every error is counted however closely errors follow each other. Both cameras may err in the same cycle and in every cycle, for example on back-to-back one-pixel extra lines, and no count is lost short of the counter's saturation. ``CNT_DRAM_ERR`` counts one for every prior read burst and every write burst, of the prior or of the map, that is answered with SLVERR or DECERR, so a read error and a write error in the same cycle count two. Events reach the counters three cycles after they happen. A read therefore shows events up to three cycles old, and events up to two cycles before a clearing write survive it. For example, with the cameras in step, a clearing write whose access phase comes up to 5 cycles after the ``tlast`` beat of a short line leaves that line error counted, and a later one clears it. ``FRAME_W`` and ``FRAME_H`` are not clamped, and software must keep them within the build's maxima.

FRAME_DONE is set when the last line of a frame has left or been dropped on both output streams (both eyes, or the disparity and command streams of the depth build). A line that a stream is finishing when it leaves its window (see `Output backpressure`_) counts as left at that check on both tops, so FRAME_DONE of its frame can rise before the sink has taken the line's last beat. That tail belongs to a frame the stream is dropping. ERROR is set when any error counter counts, and DELAY_OVER when the flag in STATUS rises. Statistics count events by the frame that caused them. At the input start of frame *n* + 2 the totals of frame *n* are latched into the STAT registers. A whole frame *n* is finished by then. When frame *n* was closed early and frame *n* + 1 is short, the latched totals can miss the events of frame *n*'s last block-rows, which never count toward another frame. The valid fraction is ``STAT_L_KEEP`` over the frame's local blocks, (W/4) x (H/4), divided by software, because a block that is not searched (no candidate, too few legal positions, or an ambiguous global block) is invalid too. ``STAT_G_REJECT`` and ``STAT_L_REJECT`` count consistency rejects only, so ``STAT_L_SEARCH - STAT_L_KEEP - STAT_L_REJECT`` is the number of ambiguous local results plus the number of consistent pairs dropped because they differ by more than 4 from a kept result of the fine row above (``design.rst``, local matching).

``LINE_PERIOD``, ``OUT_DELAY_MAX``, ``FRAME_COUNT`` and ``STATUS`` hold what the block measures. ``OUT_DELAY_MAX`` follows a new ``LINE_PERIOD`` 3 cycles later and ``STATUS.DELAY_OVER`` 4 cycles later. ``presetn`` returns all four to 0, and they stay 0 until the next measured line period and the next input start of frame set them again. ``rst_n`` alone keeps ``LINE_PERIOD``, ``OUT_DELAY_MAX`` and ``STATUS.DELAY_OVER`` until camera lines give a new measurement, because the cameras keep their timing through a pipeline reset. It restarts ``FRAME_COUNT`` from 0 and clears ``STATUS`` bit 1, because no input frame is in flight after it and the first frame has its mask off. For example, after ``rst_n`` alone at *P* = 512 and *W* = 128, ``LINE_PERIOD`` still reads 512 and ``OUT_DELAY_MAX`` 25,408. After ``presetn`` the first new period is checked against ``OUT_DELAY`` and ``FRAME_W`` as they stand then, so ``DELAY_OVER`` and its interrupt rise again when the reset ``OUT_DELAY`` is above the new maximum and software has not written a smaller one before the next camera line.

Depth build
-----------

``csd_depth_top`` has the ports of ``csd_top`` without ``eye0_*`` and ``eye1_*``, and adds two AXI4-Stream masters. Both carry ``tuser[0]`` on the first beat of a frame, ``tuser[1]`` from the first line affected by an error, and ``tlast`` on the last beat of each line, and both release line *y* at the time eye line *y* would leave, ``OUT_DELAY`` cycles after camera line *y* entered. Each stream runs under its own ``tready`` as `Output backpressure`_ describes.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - beat
   * - ``disp_tvalid``, ``disp_tready``, ``disp_tdata``, ``disp_tuser``, ``disp_tlast``
     - 1, 1, 16, 2, 1
     - one left pixel: ``tdata[7:0]`` disparity, ``tdata[8]`` valid, the rest zero. *W* beats a line
   * - ``cmd_tvalid``, ``cmd_tready``, ``cmd_tdata``, ``cmd_tuser``, ``cmd_tlast``
     - 1, 1, 32, 2, 1
     - 32 path commands, bit *i* of word *k* is command 32k + i, set for MR. (2W - 2 + 31) / 32 beats a line, bits past the last command zero

The disparity of left pixel *x* is read off the line's rounded path. With ``r(x)`` the right coordinate of the last path point whose left coordinate is *x*, it is ``x - r(x) - OFFSET``, and it is valid when the line's path flag of *x* is set and the value lies in [0, D_MAX]. Otherwise the beat carries 0 with valid clear.

A line whose path is not available W/2 + 64 cycles before its release time, which is the lead of the disparity and command streams, leaves on time with every beat zero and ``tuser[1]`` set, and counts one late line.

A frame closed early, by missing lines or a skid overflow, leaves with the lines that entered and nothing more. Each of them leaves at its own release time, as in a whole frame, and the next frame's lines follow at theirs, none shifted or dropped. The cut itself sets ``tuser[1]`` on none of the lines that entered complete. As in any frame, ``tuser[1]`` starts at the first line with an error (a last line cut short by ``tuser[0]`` or completed after a skid overflow) or a late path. A frame of fewer than 16 lines has no complete block-row and so no path, and all its lines leave as late lines. For FRAME_DONE (see `Registers`_) the last line of a frame closed early is the last line that entered, and the flag is set no earlier than the next frame's first line has been written into the line buffer, which is when the cut becomes known.

When ``CTRL`` map enable is set in the frame's parameter set, every disparity beat is also written to DRAM as 16 bits ``{7'b0, valid, d}``, late lines included. Frame parity *p* writes buffer ``MAP_BASEp``, line *y* at ``MAP_BASEp + y * MAP_STRIDE`` with ``MAP_STRIDE`` the smallest power of two that holds ``2 * W_MAX`` bytes (4,096 at full size). MAP_DONE is raised when all *H* lines of a frame (``FRAME_H`` of its parameter set) have been written whole and without error. The map goes to DRAM in bursts of 16 words (128 pixels) through a queue of 32 words, two bursts. A map line is *W*/8 words, for example 16 at *W* = 128 and 240 at *W* = 1920, so the queue can hold two short lines or a small part of a long one, and room is decided for each burst when its first word arrives. A burst that finds no room is dropped with the rest of its line, the line counts one overrun, and that frame raises no MAP_DONE. The bursts of that line queued before it are still written, so the line keeps its first bursts in DRAM and its old contents after them. For example, at *W* = 256 a line whose second burst finds no room has pixels 0 to 127 written and pixels 128 to 255 left as they were. A frame closed early writes only the lines that entered, fewer than *H*, and raises no MAP_DONE either.

A late line is written to the map like any other, as zero words. Every pixel of it is ``{7'b0, valid = 0, d = 0}``, so the map marks the whole line invalid. The line counts as written for MAP_DONE when its words reach DRAM whole and every burst of it is answered OKAY, so a frame with late lines can still raise MAP_DONE. Lateness is reported by ``CNT_LATE_LINE`` and ``tuser[1]`` and never by MAP_DONE.

The map shares the write channel with the prior, and a hold of ``AWREADY`` alone is not the same as a hold of ``WREADY`` alone. Take a hold that starts with the write channel idle and no prior traffic. While ``WREADY`` is held low, AW announces the first two map bursts of the hold and the queue keeps their 32 words, so the third burst and every later one until the release find no room. While ``AWREADY`` is held low, W sends the first 8 bursts ahead of their addresses, which is as far as the master runs ahead, the 9th and 10th wait in the queue, and the 11th and every later one find no room. Prior bursts sent during the hold count towards the 8. When both are held, nothing leaves, as with ``WREADY`` alone. ``make test-csd_tstore`` checks both single holds with lines of one burst at *W* = 128.

Output backpressure
-------------------

Every output stream runs under its own ``tready``. These are the two eyes of ``csd_top`` and the disparity and command streams of ``csd_depth_top``. When a sink holds its stream off, that stream's lines leave late, and the stream catches up by sending them back to back. A line that waits for the line before it presents its first beat in the cycle after the last beat of that line is transferred, and on the command stream in that cycle or the next. A stream whose sink is ready never waits for the other stream. Its lines leave exactly ``OUT_DELAY`` after their camera lines, with the beats they would carry if both sinks were ready.

The cameras are never stalled, so a stream can fall behind only as far as the path buffer allows. csd_path keeps the line paths of two intervals, and the path of lines 0 to 2 of the newest frame apart. Interval *i* of a frame holds lines 4i - 2 to 4i + 1 that exist in the frame, so interval 0 holds lines 0 and 1 and the last interval of a full frame holds lines *H* - 2 and *H* - 1. Interval *i* is built into the slot of interval *i* - 2 once both streams have finished reading that one, and the build fetches the words of its two base paths in about *W*/2 cycles. Interval 0 is kept apart and built once both streams have passed line 2 of the frame before, so intervals 1 and 2 take the slots of intervals -2 and -1.

The *deadline* of line *y* is its release time less the stream's lead, which `Video streams`_ gives for an eye and `Depth build`_ for the disparity and command streams. The window is checked once per interval, at the first line of the interval, which is line 0 or line 4i - 2. At that check the stream must have finished every line up to the end of interval *i* - 2. A line is finished once its last beat has been transferred or the line has been dropped, and a transfer in the cycle of the check itself counts. Intervals are counted across frame boundaries, so intervals -1 and -2 of a frame are the last two intervals of the frame before.

The check comes *W* + 64 cycles before the deadline of the interval's first line, or later when the last line that must be finished is still due then. That line is due until its release time plus *W* - 1, with the *W* of its own frame, which is the cycle in which a ready sink takes the last beat of an eye or disparity line, and the check comes no earlier than that cycle. In ``csd_top`` and ``csd_depth_top`` alike, a line that has to wait for the line before it, such as a line 0 that enters less than *W* cycles after a line cut by ``tuser[0]``, is due *W* cycles after that line is due, when that is later. The command stream is held to the same due times. Within a frame and after a whole frame the first rule always gives the later time. After a frame closed early the next frame can start at once, and at short line periods the last lines of the closed frame may not even be released *W* + 64 cycles before the new frame's first deadlines. For example, in the test build at *W* = 64, *P* = 206 and ``OUT_DELAY`` = 47 *P*, a frame cut by a ``tuser[0]`` that follows pixel 53 of its line 18 keeps 19 lines, and the next frame's line 0 enters 55 cycles after line 18. The check of that line 0 needs line 17 finished, which is released only 58 cycles after the first rule's time (319 cycles before the release time of line 0), so the check comes 63 cycles after that release.

The other stream needs interval *i* at the deadline of its first line, and interval 1 at the deadline of line 3, because line 2 is read with lines 0 and 1. The build fits after every check, whether the stream is found within its window or not, so a stream whose sink is ready is never made late by the other one.

The table gives the last line that must be finished at each check in frames of 64 lines.

.. list-table::
   :header-rows: 1

   * - line checked
     - finished up to
   * - 0
     - line 61 of the frame before
   * - 2
     - line 63 of the frame before
   * - 6, 10, ..., 62
     - line 1, 5, ..., 57

In a frame closed early after *L* lines, the last interval starts at line ``max(0, 4 floor((L + 1) / 4) - 2)``, and the check of line 0 of the next frame looks back to the line before that one.

A stream that is outside its window at the check of line *y* drops the rest of the frame of line *y*, and the user sees the following:

- the stream finishes the line it is sending, that is, the line whose first beat has been presented and whose last beat has not been transferred. Beats of that line that had not reached the stream's output buffer when the stream left its window are sent black on an eye and zero on the disparity and command streams, and the line keeps the ``tuser[1]`` it started with.
- no later line of that frame is sent, so on this stream the frame ends early, as a frame closed by missing lines does. When line *y* belongs to the frame after the one being sent, the rest of both frames is dropped.
- each line that is dropped or loses any beat counts one overrun in ``CNT_OVERRUN``, on each stream on its own, so a line lost on both streams counts two. These lines are not late lines. The overruns of the lines in flight are counted when the stream leaves its window, the overrun of a line that loses beats when its first black or zero beat is loaded, and the overrun of every later line of the frame no later than that line's deadline.
- the stream takes up again with line 0 of the next frame, under the same rule. It is whole from there on if its sink takes beats again in time, and otherwise it leaves its window again and drops that frame too, whole if the line it was finishing has not been sent by *W* + 64 cycles before the deadline of line 0. This holds also when the check of line 0 comes later, after a frame closed early, so a stream that sends the last beat of that line between the two times drops the frame all the same. A line 0 with which the stream takes up again therefore never waits for the line finished with a black or zero tail, and it leaves at its release time.

A stream that drops lines lets go of the paths and camera lines of every line it gives up, and its path hold steps through every line it drops, so csd_path still sees every frame that has lines when both streams drop a frame whole. The stream that stays ready is not affected, and a dropped line counts for ``FRAME_DONE`` as a line that has left.

For example, in the test build with *W* = 128, *H* = 64, *P* = 512 and ``OUT_DELAY`` = 48 *P*, a disparity sink that stops at the first beat of line 12 and takes beats again six line periods later has not received line 12 by the check of line 18, 320 cycles before its release time, which needs every line up to 13. The stream then finishes line 12, drops lines 13 to 63 (51 overruns, one more if line 12 lost beats) and is whole again from line 0 of the next frame. In the same configuration, a sink that stops once for at most three line periods keeps its stream within its window and loses nothing. At the end of a frame the next check is that of line 0 of the next frame, so a sink that stops at the first beat of line 61 for three line periods only delays lines 61 to 63. If it takes beats again only after the check of line 0 of the next frame, line 61 has not been sent by then, and the stream drops lines 62 and 63 and the whole next frame.

In the depth build, the DRAM map is written by the disparity walker, which works ahead of the disparity stream by up to the stream's word FIFO of ``W_MAX / 8 + 6`` words of eight pixels (38 words in the test build). When the stream leaves its window, every line that the walker has finished, that is, whose last map word it has sent, goes to the map whole, whether the stream then sends it or drops it. The exceptions are a line with a burst that found no room in the map queue (see `Depth build`_) and a line with a burst lost to an AXI reset (see `Resets`_). The line the walker is working on is cut, so the pixels it has reached are written and the rest of that line is undefined in DRAM. A cut line does not count as written, and the lines the walker has not started are not written at all. ``MAP_DONE`` keeps its rule, so a frame whose disparity stream drops lines raises it only when the walker had finished the frame's last line before the stream left its window, and then the frame's map is whole.

For example, at *W* = 128 a line is 16 words. The disparity sink that stops at the first beat of line 61 above leaves all of line 61 waiting in the FIFO, so the walker finishes line 62 and stops early in line 63. At the check of line 0 of the next frame the stream drops lines 62 and 63, the map holds lines 0 to 62 whole and line 63 cut, and the frame raises no ``MAP_DONE``.

An eye renders from the Y/C ring too. Within its window an eye can still be rendering camera line *z* at the check of line *z* + 8, about ``8 P + OUT_DELAY`` after the line entered, less the lead and *W* + 64, while the ring of 52 lines keeps it for 52 *P*. At the reset value of 48 *P* and above, an eye held off for more than about three line periods can therefore find the camera line it renders overwritten. Camera line *z* leaves the ring once line *z* + 51 has been written whole, and a read of it after that returns no camera data. The ring counts one overrun at every camera line start at which an eye has still not finished reading a line that has left, once even when both eyes are behind. Only the eye that lost camera data is affected. Every pixel that it renders from a camera word read after the word's line has left the ring is black, and the eye sets ``tuser[1]`` from that pixel to the end of the frame. The first beats of that line can have been sent before, so on this line alone ``tuser[1]`` can rise inside the line, and it never falls inside a line. The eye drops nothing for this, and its lines keep their timing. The other eye is not affected.

For example, in the test build with *W* = 128, *H* = 128, *P* = 512 and ``OUT_DELAY`` = 49 *P*, an eye whose sink stops at the first beat of line 12 for 4.25 line periods is still within its window, but camera line 12 leaves the ring before the eye has read it. That eye sends black pixels with ``tuser[1]`` set from the first pixel of line 12 that it renders after that, and sets ``tuser[1]`` on every later line of the frame. The other eye sends the whole frame as if both sinks were ready, with ``tuser[1]`` clear.

The disparity and command streams read no camera line, so the window is their only limit, and a depth stream within its window loses nothing. For example, a command sink that stops at the first beat of line 10 for 4.5 line periods at ``OUT_DELAY`` 48 *P* still holds line 10 when camera line 62 starts, and every line of both streams leaves whole and without ``tuser[1]``.

Input errors
------------

.. list-table::
   :header-rows: 1

   * - case
     - what csd_in does
     - counted as
   * - short line (``tlast`` before *W* pixels)
     - completes the short camera line with black and keeps the other camera's pixels
     - line error
   * - long line (no ``tlast`` at *W* pixels)
     - cuts the line at *W* and drops the rest up to ``tlast``, a pause or ``tuser[0]``
     - line error
   * - line without ``tlast`` followed by a pause (neither camera sends a pixel for 32 cycles)
     - ends the line at its last pixel, then treats it as a short or long line
     - line error
   * - ``tuser[0]`` in the middle of a line
     - completes the line with black, then takes the ``tuser[0]`` as at a line start (missing lines when the frame has fewer than *H* lines)
     - line error
   * - missing lines (``tuser[0]`` before *H* lines, or no left line started for ``OUT_DELAY`` / 16 cycles)
     - closes the frame at its last complete line, which every unit treats as the bottom edge, then starts the new frame at its ``tuser[0]``
     - line error
   * - extra lines (more than *H* lines, and any other line a camera sends after its frame ended with *H* lines or was closed by missing lines and before its next ``tuser[0]``)
     - drops them
     - line error
   * - skid overflow (a pixel that finds 65 pixels of its camera waiting in csd_in, for example when one camera is more than 64 pixels ahead)
     - completes the line in progress with black, closes the frame after it, drops every pixel waiting in csd_in and drops both cameras until the skids are empty and then until each has sent ``tuser[0]``
     - overrun
   * - late frame (line 0 would wait more than 896 cycles for the lines before it, or the frame's lines could overwrite camera lines that a ready eye has not yet read, see `Frames closed early in a row`_)
     - drops the frame whole, up to the next ``tuser[0]`` of each camera
     - overrun

Every error marks the frame bad (``tuser[1]`` from the affected line on). Every line that csd_in starts is sent whole, with *W* pixels, and leaves at its release time like any other line.

A camera line normally ends at ``tlast``. When neither camera sends a pixel for 32 cycles, a line that has had no ``tlast`` ends at its last pixel, and the next pixel starts a new line. The pause is shorter than the least horizontal blanking, so at a legal line period such a line is ended and completed before the next line's pixels arrive, and no skid overflows. Pixels of a line may come with gaps, but a gap of 32 cycles or more on both cameras ends the line there. A line whose last pixel, on the later camera, comes less than 32 cycles before the next line's first pixel is not ended by a pause and runs on into the next line as a long line.

For example, at *W* = 128 and *P* = 512, both cameras end the last line of a frame after 40 pixels without ``tlast``. 32 cycles later the line is ended, completed with black from x = 40 and counted as two line errors, one per camera. The frame closes with all its lines, and the next frame is not affected.

A frame that stops before *H* lines is taken as ended when the left camera starts no line for ``OUT_DELAY`` / 16 cycles, rounded down. The time runs from the cycle in which the first pixel of the last left line was transferred, so a left line whose first pixel comes exactly ``OUT_DELAY`` / 16 cycles after the one before still belongs to the frame, and one that comes a cycle later does not. csd_in closes the frame at its last complete line, as for a ``tuser[0]`` before *H* lines, and counts the one line error of missing lines. Every line that comes after that point and before the next ``tuser[0]`` is an extra line, dropped with one line error per camera line, and the next frame starts at its ``tuser[0]``. For example, at *W* = 64, *H* = 32, *P* = 300 and ``OUT_DELAY`` = 47 *P* = 14,100, csd_in waits 881 cycles. A frame whose cameras stop after line 23 closes with 24 lines about 881 cycles after the first pixel of line 23, and lines 0 to 23 leave at their release times with their paths (``top-cut_stop``).

Within the ``OUT_DELAY`` limits the wait lies between 2.875 *P* and 3.125 *P*. The wait follows ``OUT_DELAY``, so a setting below 32 *P*, outside the limits, would let a line that runs on into the next one end the frame, and one below 16 *P* would end every frame after its first line. A normal frame ends at its *H*-th line, so its blanking is never taken for a stop. The wait is longer than two line periods, so a line whose last pixel runs on into the next line, and so takes away that line's start, does not end the frame. It is short enough for the lines of the frame to get their paths in time, because the end is known before the sparse rows of the last complete block-row are due (see ``design.rst``, Errors and overruns).

A skid overflow in the middle of a line keeps the pairs formed before it, and every later pair of that line is black. When one camera stalls, the pairs formed are all those of the pixels that the stalled camera sent in that line. For example, at *W* = 128, a right camera that stops for 100 cycles after pixel 40 of line 20 lets the left camera get more than 64 pixels ahead. Line 20 then keeps its first 40 pairs, is black from x = 40 on, carries ``tuser[1]`` and is the last of the frame, which closes with 21 lines. The rest of that frame is dropped, and the next frame starts at its ``tuser[0]``.

Completing a line with black takes one cycle per missing pixel, while the cameras go on at one pixel per cycle. The skids hold 65 pixels of each camera, which for a ``tuser[0]`` in mid-line are the ``tuser[0]`` pixel and the 64 after it. A ``tuser[0]`` that comes more than 64 pixels before the end of a line without ``tlast``, before a pause has ended it, therefore overflows the skids with the new frame's pixels. With 64 or fewer missing, the new frame starts at that ``tuser[0]`` and is whole. The skids hold the skew between the cameras as well, so a ``tuser[0]`` in mid-line overflows them when the missing pixels and the skew together exceed 64. For example, at *W* = 128 and a right camera 31 cycles behind the left, a ``tuser[0]`` after pixel 94 of a line (33 missing) leaves the new frame whole, and one after pixel 93 overflows the skids.

On such an overflow the cut line still counts its two line errors, one per camera, is completed with black and is the last line of its frame. The overflow closes the frame, which therefore counts no line error for missing lines, and the new frame is dropped whole as above. The rest of a line ended by a pause waits in the skids in the same way while the cut line is completed, and more than 65 of its pixels arriving before the completion is over overflow them.

A line that lacks ``tlast`` on one camera only overflows the skids when the other camera sends more than 65 further pixels of its line, because the pairs wait for the camera that has stopped. At 65 or fewer, the pause after the other camera's line ends the open line, which is completed with black and counts one line error, and the frame keeps its lines. On the overflow the line keeps the pairs formed before it and closes the frame, and a line completed because of the overflow counts no line error.

After a skid overflow csd_in empties the skids one pixel a cycle, at most 69 cycles, and both cameras stay dropped until the fuller skid is empty. A frame whose ``tuser[0]`` comes in that time is lost in the same overrun, and the cameras start again at the next ``tuser[0]`` after it.

A skid overflow before both cameras have started a frame drops that frame whole. The frame then has no start of frame and no lines, and the frame parity does not advance. After ``rst_n`` both cameras are dropped until each sends ``tuser[0]``.

Runs of frames shorter than a line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

csd_in sends every line with *W* pairs, so a run of frames that are cut after a few pixels each comes in much faster than csd_in can send it. Such a run is limited by the skids and by the two bounds of `Frames closed early in a row`_ only. csd_in keeps a timestamp for every pixel that a skid can hold, so the number of waiting line starts sets no limit of its own. A verifier can plan a run of one-line frames, each cut after *g* pixels (1 to *W*) by the next ``tuser[0]`` less than 32 cycles after its last pixel, so that no pause ends it, with the schedule below, in which a pixel accepted in cycle *a* can be taken from its skid in cycle *a* + 2 at the earliest.

.. list-table::
   :header-rows: 1

   * - frame
     - first pair taken
     - next frame's first pair
   * - sent
     - in cycle *s*, its pixels in cycles *s* to *s* + *g* - 1 as they arrive
     - *s* + *W* + 4, or later if a pixel of the frame came late
   * - dropped by the wait bound
     - none, its pixels leave the skids in cycles *s* to *s* + *g* - 1
     - *s* + *g* + 1

A frame's line 0 with timestamp *T* is dropped when *E* - *T* exceeds 896 cycles. *E* is the output end of the lines sent before it, where each sent line of width *W* and timestamp *t* moves *E* to max(*E*, *t*) + *W*. The examples below start after a reset, so csd_in learns *P* only at line 1 of the frame of 20 lines, and the ring bound can drop only the whole frame after it. The skids must never hold more than 65 pixels of one camera, counting every pixel accepted and not yet taken, so a pixel that is accepted while 65 of its camera wait, with no pair taken as it is pushed, overflows them. The skew between the cameras adds to the earlier camera's count.

For example, in the test build at *W* = 64, take 24 one-line frames cut after 1, 2, 3, 1, 2, 3 and so on pixels, back to back, then a frame of 20 lines of 4 pixels with ``tlast`` at *P* = 206 closed early by a ``tuser[0]``, then a whole frame. The first frame starts 2 cycles after its ``tuser[0]`` and each sent frame 68 cycles after the one before. Frames 0 to 14 are sent, 15 to 23 would wait more than 896 cycles and are dropped, each with one overrun, and the frame of 20 lines is dropped the same way, because its line 0 comes 48 cycles after the run's first ``tuser[0]`` and would wait 912 cycles. The skids hold at most 51 pixels of each camera, and the whole frame is sent. With 20 idle cycles after each one-line frame, cut after 2, 3, 1 and so on pixels, frames 0 to 21 are sent, 22 and 23 are dropped, and the frame of 20 lines waits 880 cycles and is sent, with at most 35 pixels in a skid. Its lines leave 880 cycles late at first, so the whole frame right after it finds *R* - *T* = 738 and is dropped by the ring bound at any ``OUT_DELAY`` above 50 *P* - 738 = 9,562 cycles. Both runs are phases of ``make test-csd_in``.

Frames closed early in a row
----------------------------

A frame closed early is not followed by the vertical blanking of a whole frame, so further frames closed early can follow it at any spacing while the lines of the first are still waiting for their release times. Three or more frames are then in flight, and every frame leaves as it would alone, with its own parameter set. Each line that entered leaves at its own release time with the pixels of the reference model, a frame of fewer than 16 lines leaves all its lines as late lines (black on the eyes, zero on the depth streams, ``tuser[1]`` set, one ``CNT_LATE_LINE`` each), and the first frame without an error after them is whole and equal to the model. Software may change the configuration registers between any two frames, within two rules that keep the lines in order. A frame that starts while earlier frames are in flight must not have a smaller ``OUT_DELAY`` than theirs, or its first lines can be due before their last lines have left, and *P* must meet the line period rule of `Line period and output delay`_ for the widest frame in flight. For example, at *W* = 64, *H* = 32 and *P* = 300, a frame of which 30 lines are sent, followed at once by one of 4 lines and then by a whole frame, leaves its 30 lines equal to the model (lines 14 to 29 copy base 3), the 4 lines late, and the whole frame equal to the model. A 64 x 48 frame closed after 46 lines, a 64 x 32 frame cut in its line 17 and a 32 x 16 frame, each started at once after the one before, leave every line at its own frame's width.

Every line takes *W* cycles of output, so a line that enters less than *W* cycles after the line before it waits for that line, even on a ready sink, and a run of frames cut after a few pixels each adds to the wait. A line whose frame is cut after *g* pixels is followed by the next frame's line 0 about *g* cycles later, which then waits *W* - *g* cycles more than the line before. csd_in therefore keeps the output time of the lines it has sent, counted from the camera timestamps. Each line ends *W* cycles, with the *W* of its own frame, after its timestamp or after the end of the line before, whichever is later. The wait of a new frame's line 0 is the time from its timestamp to the end of the lines before it, and a frame whose line 0 would wait more than 896 cycles is dropped whole. None of its lines is sent, it has no start of frame, the frame parity does not advance, and it counts one overrun in ``CNT_OVERRUN`` (see `Input errors`_), as a frame dropped by a skid overflow before it starts. A dropped frame adds no output time, so the next frame is judged against the same lines. Within a frame the lines come at least *P* apart, and each makes up *P* - *W* cycles of the wait, so a frame sent with a wait of up to 896 cycles has none left by line 14 (``design.rst``, Path storage). The count uses the timestamps, so a frame with a larger ``OUT_DELAY`` than the lines before it is judged as if it had theirs.

The Y/C ring keeps a camera line until the line 51 after it has been written whole, and ``OUT_DELAY_MAX`` keeps that overwrite after the eyes' reads only while line starts come *P* apart. Every cut within those 51 lines brings the overwrite forward by about *P* - *g*. csd_in therefore keeps a second account, the ring bound *R*, and drops a new frame whole, in the same way and with the same one overrun, when one of its lines, coming *P* after the one before, could start less than 51 lines after a line that has not yet left a ready sink. Each line that csd_in sends moves *R* to max(*R* + *P*, *E*), where *E* is the output end above after that line. A new frame whose line 0 has timestamp *T* is dropped when

   *R* + min(``OUT_DELAY``, 50 *P* - *W* - 64) > *T* + 50 *P*

with ``OUT_DELAY`` and *W* of the last frame that csd_in started. Here *P* is the line period within a frame, the difference between the timestamps of the last two lines of one frame that csd_in has sent. It is not ``LINE_PERIOD``, which takes the short spacing after a cut too. Until csd_in has sent two lines of one frame after a reset, *P* is not known and the ring bound drops nothing. A dropped frame moves neither *E* nor *R*. While ``OUT_DELAY`` is within its maximum, the bound never drops a frame when the lines sent before it started *P* apart, all of them or all but the last, so it acts only on runs of two or more cuts within about 51 lines. Above the maximum ``OUT_DELAY`` counts as 50 *P* - *W* - 64, so the frames after a cut are judged as at the maximum. A ready eye has read a camera line by the time its eye line has left, and the line 51 after it is written whole only *W* cycles after it starts, so an eye whose sink is ready keeps the camera data of every line that is sent. Within the ``OUT_DELAY`` limits, the bound also keeps at most 51 sent lines waiting for a ready sink, fewer than an output queue of 16 lines and csd_lbuf's metadata FIFO of 64 entries hold together.

For example, at *W* = 128, *P* = 293 and ``OUT_DELAY`` = 49 *P* = 14,357, a frame is dropped when *R* - *T* exceeds 50 *P* - ``OUT_DELAY`` = 293 cycles. Take whole frames, then frame A, whose line 19 is cut after 121 pixels, frame B of lines 0 to 3 and 117 pixels of line 4, frames C and D of lines 0 to 5 and 126 pixels of line 6 each, frame E of lines 0 to 7 and 127 pixels of line 8, and a whole frame F. The lines of a frame start *P* apart, and each ``tuser[0]`` comes on the beat after the last pixel. Counted from the timestamp of line 19 of A, *R* is 128 after that line, B's line 0 has *T* = 121 and is sent, and after B *R* is 1,593. C's line 0 has *T* = 1,410 and is sent, and after C *R* is 3,644. D's line 0 has *T* = 3,294, so *R* - *T* = 350 and D is dropped with one overrun. E has *T* = 5,178 and is sent, and F's line 0 finds *R* - *T* = 1 and is sent whole (``make test-csd_in``, phase ring bound).

For example, in the test build at *W* = 64, *P* = 206 and ``OUT_DELAY`` = 47 *P*, take a frame whose line 19 is cut after 2 pixels by a ``tuser[0]``, followed by 15 frames of one line, each cut after 2 pixels by the next ``tuser[0]``, and by a whole frame 2,000 cycles after the last of them. The *n*-th frame of one line would wait 62 *n* cycles and finds *R* - *T* = 62 + 204 (*n* - 1) against 3 *P* = 618, so frames 1 to 3 are sent as late lines, frames 4 to 15 are dropped by the ring bound with one overrun each, and the whole frame waits for nothing and is equal to the model. The wait bound alone would send frames 1 to 14 (the 14th waits 868 cycles) and drop frame 15, which would wait 930 cycles.

Simultaneous requests
---------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - APB write at a start-of-frame copy
     - a write whose access phase ends at most 2 cycles after the later camera's ``tuser[0]`` beat goes into that frame's set, and a later one into the next frame's. When the ``tuser[0]`` closes a frame early, the copy waits until csd_in has completed the cut line and closed the frame. The limit is then 6 cycles after the beat, plus one for every pixel still waiting in the later camera's skid and one for every black pixel that completes a line cut by the ``tuser[0]``. The skid holds at most 65 pixels with the black ones, so a write whose access phase ends 72 or more cycles after the beat always goes into the next frame's set. For example, with the cameras in step and nothing waiting, a ``tuser[0]`` after 50 pixels of a line at *W* = 96 takes writes up to 52 cycles after its beat
   * - error-counter event in the cycle of a write that clears it
     - the counter reads 1 afterwards (the event wins over the clear)
   * - interrupt event in the cycle of a write of one to its status bit
     - the bit stays set (the event wins)
   * - two units with an event for one counter in one cycle
     - both are counted
   * - line errors of both cameras in one cycle
     - both are counted
   * - prior overrun and map overrun in one cycle (depth build)
     - both are counted, the map's one cycle later
   * - csd_in writer and a reader on one Y/C RAM
     - the writer wins and the reader waits. In the test and layout builds the Y/C ring has five banks a camera and a luma tile reads all five, so every word written delays a tile. At full size every line has a RAM of its own, and no reader addresses the line being written
   * - csd_synth and csd_lmatch on one Y/C RAM
     - csd_synth wins and csd_lmatch waits. In the test and layout builds this happens in every cycle in which a renderer port asks for a word. At full size the two never read the same line with ``OUT_DELAY`` inside its limits
   * - the two eyes on one Y/C RAM of a camera
     - the eyes take turns
   * - csd_in writer and csd_gmatch on one decimated RAM
     - the tile wins and the word waits in a one-word buffer, at most 15 cycles after it came, after which a tile that needs its bank waits. A tile also waits while a word of one of its eight lines is still to be written
   * - two right-to-left results on one sample
     - the larger disparity stays

Resets
------

The three resets are asynchronous inputs, each synchronized on both edges inside the block. Each must be held for at least 8 cycles of a running clock. Because assertion is synchronized too, a domain's logic is reset 6 cycles after its reset input falls, and after power-up its outputs are undefined until then, so the surrounding system must still be in reset during those cycles. On assertion, the signals that cross from the domain into the others are blocked first, 3 cycles after the reset input falls, and the domain's logic is reset 3 cycles later. No port accepts a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1

   * - reset alone
     - effect
     - first access after release
   * - ``rst_n``
     - Camera ``tready`` and eye ``tvalid`` are low, and every unit and both parameter sets are reset. An eye line cut in mid-line is not completed. The AXI port starts no new request and drops every queued prior and map word. A write burst already shown on AW or W is finished on both channels, its remaining beats with ``WSTRB`` zero, and every outstanding response is taken without being used (see below). Registers and counters keep their values, apart from ``FRAME_COUNT`` and ``STATUS`` bit 1 (see `Registers`_).
     - Lines before both cameras' first ``tuser[0]`` are dropped without a count (see `Video streams`_ for a release between the two). The first frame has parity 0, its first eye line carries ``tuser[0]``, and it uses no prior and has its mask off.
   * - ``aresetn``
     - The AXI master's channel logic is reset and issues nothing. Every outstanding transfer is lost and counts neither in ``CNT_DRAM_ERR`` nor in ``CNT_LATE_PRIOR``, and the prior rows it belonged to have no prior. A prior row that falls due between the cut and the AXI side leaving reset, both described below, is not read and has no prior either, without a count. A frame's prior is open from 4 cycles after the cycle in which its ``tuser[0]`` has been accepted on both cameras until the answer to its last prior row. A frame whose prior is open at any time between the cut and the AXI side leaving reset is not used as a prior, and a prior row cut by the reset is dropped to its end. When the cut comes after the next frame has started, that frame keeps the rows it has fetched before the cut and has no prior, without a count, in the rows it fetches later. A frame whose last prior row was answered before the cut is used normally, also by a frame that starts while ``aresetn`` is low. In the depth build the map lines around the reset are lost (see below).
     - Prior rows that fall due from then on are read normally, a prior row whose column 0 comes later is written normally, and map writes start again at the first burst that begins after the release.
   * - ``presetn``
     - ``pready`` is low, and the interrupt and every register return to their reset values, counters, statistics and measured values included. The frame in flight keeps its parameter set, and a start of frame during the reset repeats the previous set.
     - ``pready`` stays low in the first 7 cycles after the release, the 6 cycles until the register block leaves reset and one more, and is high in the access phase from then on. An access whose setup phase is in cycle *n* after the release (the first cycle is 1) therefore gets 7 - *n* wait states, so one that starts in the first cycle gets 6 and one that starts in cycle 7 or later gets none. Each completes normally with its data. A release that is not aligned to ``clk`` can add one cycle. The next start of frame takes the reset values unless software has written new ones.

The AXI port stays out of reset under ``rst_n`` alone, and its write queues may still hold words of a prior row or map line whose burst had not yet been shown on AW or W. These words are dropped, and every burst already shown on either channel is finished on both, its remaining beats with ``WSTRB`` zero, so the first burst of either writer after the release is written in full at its own address, whatever the length of the reset. The port works off what is left at one word a cycle, also after the release, and responses to requests made before the reset are taken and never used. A row or line being written at the reset keeps in DRAM the beats sent before it, and the rest of it is left unchanged.

For the prior, ``aresetn`` alone costs the frames whose prior is open between the cut and the AXI side leaving reset, and the prior rows that fall due in that time. Row 0 of a frame falls due 5 cycles after its ``tuser[0]``, and row *j* from 1 on when line 4j - 4 has entered (``design.rst``, prior storage). For example, with ``aresetn`` low in cycles 100 to 115, the cut is in cycle 103 and the AXI side is out of reset from cycle 122. A frame whose ``tuser[0]`` comes in cycle 110 opens its prior in cycle 114, so it is no prior for the next frame, and its row 0, due in cycle 115, has no prior. Its later rows are read normally from the frame before, when that frame's last prior row was answered by cycle 102. A frame whose ``tuser[0]`` comes in cycle 118 opens its prior in cycle 122 and reads its row 0 in cycle 123, so it loses nothing.

In the depth build, ``aresetn`` alone costs the DRAM map a few lines and the frame its MAP_DONE, and nothing more. The reset takes effect at the cut, 3 cycles after ``aresetn`` falls, and the AXI side is out of reset again 6 cycles after ``aresetn`` rises. The map bursts of `Depth build`_ sit at fixed places in the line. A burst answered before the cut is written. A burst still unanswered at the cut is lost, and so is a burst with any word that reaches csd_tstore between the cut and the AXI side leaving reset. Map words are timed here where csd_tstore takes them, which is one cycle after the disparity walker sends them, because they pass csd_depth_out's output register. For example, a word that the walker sends in the last cycle of the quiesce reaches csd_tstore in the first cycle out of reset and is written. Every burst whose first word comes later is written normally. Because the DRAM slave is reset with ``aresetn``, in practice every burst unanswered when ``aresetn`` falls is lost. A line with a lost burst is a lost line, and its bytes in DRAM are undefined, so they may still hold the previous frame of that parity, the new data, or a mix of both. The other lines of the frame are written whole. For example, at *W* = 256 a line is two bursts, and a release in the middle of its first burst loses the first 128 pixels and writes the second 128.

Lost lines count no overrun (``CNT_OVERRUN``) and no DRAM error. A frame raises MAP_DONE only when its whole map, from its first map word to the response to its last line, lies between the AXI side leaving reset and the next cut. A frame whose map is being written at the cut therefore raises none, even when none of its lines turns out to be lost. Neither does a frame whose first map word reaches csd_tstore after ``aresetn`` falls and before the AXI side leaves reset again. Up to the cut its line 0 is still unanswered at the cut, and from the cut on its line 0 is not taken. From the first frame whose first map word reaches csd_tstore once the AXI side has left reset, the map is whole again and MAP_DONE follows the usual rules.

Delay above the maximum in the depth build
------------------------------------------

``csd_depth_top`` reads no camera line for its streams, so above the maximum its limit is the line metadata. csd_depth_out queues 16 lines, csd_lbuf keeps up to 64 more in its metadata FIFO (``META_DEPTH``), and csd_depth_out's hold on csd_lbuf names the oldest line still in that FIFO. With the frame period above, every frame starts with both empty, so the first 16 lines of a frame go to csd_depth_out's queue at once and only later lines wait in the FIFO. Every line leaves whole at its release time, as within the limits, unless ``OUT_DELAY`` and the frame height pass one of the three limits below. Every overrun counts in ``CNT_OVERRUN`` and raises ``ERROR``.

.. list-table::
   :header-rows: 1

   * - ``OUT_DELAY`` above about
     - frame height
     - what the disparity and command streams send
     - counted
   * - ``68 P - W``
     - more than 68 lines
     - every line whole at its release time. A camera line that starts while the hold is 52 or more lines behind it, line 68 of the frame at the earliest, sets ``tuser[1]`` on both streams from that line to the end of its frame.
     - one overrun for every such line start
   * - ``80 P``
     - more than 80 lines
     - a line written while the metadata FIFO is full, line 80 of the frame at the earliest, is not sent on either stream and not written to the map, and the other lines leave at their release times. Its frame has fewer lines on both streams, sets ``tuser[1]`` from the line after the lost one, and raises no ``MAP_DONE``.
     - one overrun for every lost line, once on csd_lbuf and not per stream
   * - ``66 P + L`` (*L* below)
     - 64 lines or more
     - csd_path keeps 16 base paths, one per fine row, in a ring where each new base takes the slot of the base 16 rows before it. It builds interval *i* (lines 4i - 2 to 4i + 1) from bases *i* - 1 and *i* only while fewer than 16 bases from base *i* - 1 on have started, and otherwise skips it, because the next base could overwrite base *i* - 1 while the build reads it. The first interval to find the ring full is H/4 - 15 (lines H - 62 to H - 59), once the frame's last base has started, and interval H/4 - 16 (lines H - 66 to H - 63) follows once the base of fine row H/4 - 2 starts before it is due. The lines of a skipped interval leave at their release times as late lines on both streams, every beat zero and ``tuser[1]`` set, and ``tuser[1]`` stays set to the end of the frame. They go to the map as zero words like any late line, so the frame can still raise ``MAP_DONE``. Every other line leaves whole.
     - one overrun for every skipped interval, and one late line for each of its lines

*L* is the time from the start of a frame's last camera line to the start of its last base path, which the matching sets. Interval H/4 - 15 is due to be built just after the release time of line H - 67, when both streams have let go of the interval two before it (``design.rst``, path storage), and it is skipped when the last base has started by then. The rule counts the last base of a frame as filling the ring although the next base, row 0 of the next frame, comes much later, so it skips one interval more than an overwrite alone would. *L* was measured as 8.2 *P* at W = 128, P = 512 and frames of 128 lines, in earlier runs of ``make top-depth_over_max`` with prints added to csd_path for those runs only, which puts the limit near 74.1 *P*. ``make top-depth_over_max`` runs that case at 79 *P*, where intervals 16 and 17 were skipped in both frames, and ``make top-depth_over_max_band`` at 78.2 *P*, where interval 17 was skipped and interval 16 was built before the last base started. Both tests require interval 17 to be skipped, every late line to lie in a skipped interval and every other line to equal the model. No line leaves with a path interpolated from a base that a newer one has overwritten or is writing.

csd_top shares csd_path, so its eyes send the lines of a skipped interval as late lines too, black and with ``tuser[1]``. At such delays the Y/C ring has lost these camera lines long before, and the eyes would send them black with ``tuser[1]`` anyway.

Observation points
------------------

The testbench compares these transactions inside ``csd_top`` with the reference model. Each is a valid-qualified packed struct from ``csd_pkg``.

.. list-table::
   :header-rows: 1

   * - stage
     - net in csd_top
     - type
   * - block peaks and mask
     - ``interest_gmatch_peak_valid``, ``interest_gmatch_peak``, with the block's mask bit from ``interest_csr_mask_on`` one cycle before the beat and its class from the ``textured`` bit of ``unit_csr_evt[EVT_INTEREST]`` in the cycle of the beat
     - ``csd_peak_t``
   * - global fields
     - ``gmatch_lmatch_gres_valid``, ``gmatch_lmatch_gres``, with the right-to-left field from ``u_gmatch.u_result.gres_rl_q`` in the cycle of the beat
     - ``csd_gres_row_t``, ``csd_gres_t``
   * - sparse fields
     - ``lmatch_dense_sparse_valid``, ``lmatch_dense_sparse``
     - ``csd_sparse_row_t``
   * - dense fields on the grid
     - ``dense_tstore_prior_valid``, ``dense_tstore_prior``
     - ``csd_prior_beat_t``
   * - fused rows
     - ``dense_path_fused_valid``, ``dense_path_fused``
     - ``csd_fused_t``
   * - line paths
     - ``u_path.line_obs_valid``, ``u_path.line_obs_word``, one per interpolator lane, at the interval buffer's write port
     - ``csd_path_word_t [4]``
   * - eye pixels
     - ``eye0_*``, ``eye1_*`` ports
     -

Each stream sends a row in column order, one beat per cycle at most, with ``last`` on the final beat of the row. The global rows carry *W*/32 beats, the sparse and prior rows *W*/4, the fused rows *W*, and the line paths (2W - 2 + 31) / 32 words per line. The four lines of an interval are written side by side, lane *a* holding line 4i - 2 + *a* and only lines inside the frame valid, and the testbench hands them to the comparison in line order once the interval's last word is written.
