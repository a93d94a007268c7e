Clarkston-SDE design
====================

Clarkston-SDE estimates disparity between two rectified camera streams with hierarchical block matching, turns every estimated row into a disparity path, and renders one view per eye from that path while the camera lines are still held on chip. The algorithms follow *A realtime hardware system for stereoscopic videoconferencing with viewpoint adaptation* (Ohm et al.), sections III (estimation), IV.1 (command map) and V (interpolation). This document gives the arithmetic exactly, because the reference model in ``dv/model`` is written from it and compares bit for bit. What is seen at the ports and registers is in ``interface.rst``.

The engine is line-locked. Every camera line is timestamped when its first left pixel is accepted, every unit works on whole rows as soon as its inputs are complete, and eye line *y* leaves exactly ``OUT_DELAY`` cycles after camera line *y* entered. The units have fixed worst-case budgets, so the release time is met whatever the scene.

.. code-block:: text

    cam L ─┐             ┌──────────── csd_lbuf ────────────┐
    cam R ─┴─ csd_in ───►│ Y/C ring   decimated ring  window │
                         └──┬──────────────┬──────────┬──────┘
                            │ luma tiles   │ tiles    │ columns
                            │         csd_gmatch ◄── csd_interest
                            │              │ global rows
                            └──────── csd_lmatch ◄── prior ── csd_tstore ◄─► AXI4
                                           │ sparse rows         ▲
                                      csd_dense ── prior rows ───┘
                                           │ fused rows
                                       csd_path
                                           │ line paths
             Y/C words ──────────────► csd_synth ──► eye 0, eye 1
    APB4 ── csd_csr (parameter sets, counters, interrupt) ── every unit

Conventions
-----------

Widths and names come from ``rtl/csd_pkg.sv``. *W* and *H* are the run-time frame size, *Wd* = *W*/2 is the decimated width, *J* = *H*/4 is the number of fine rows and *G* = *H*/16 the number of block-rows. ``>>>`` is an arithmetic shift (floor), ``clamp(v, a, b)`` limits *v* to [a, b], and ``|v|`` is the absolute value. Every unit takes its parameters from the set of the frame it is working on (see `Frame parameter sets`_).

Disparity *d* inside the engine is an 8-bit value in [0, D_MAX] relative to the signed ``OFFSET``, so left pixel *x* corresponds to right pixel *x* - *d* - OFFSET. Reads outside the image return the edge pixel (the column or row index is clamped). A search position is legal only when the centre of its window lies inside the image, and an illegal position never wins.

Every RAM is a one-port ``csd_ram_sp`` with one cycle of read latency, except the two register files of csd_tstore_axi (see `Prior storage`_). Above 4,096 bits it maps to the platform's macros, and below that to flops. Its read data is defined only in the cycle after a read, because the macros give none after a cycle without one. The simulation model returns X there, so a reader that needs the word later keeps it in a register of its own, as the interest window of csd_lbuf does when the odd pixel of a pair comes late.

Luma and decimation
-------------------

Matching works on 8-bit luma ``L = Y >> 2``. The decimated image, used by the interest operator and the global matcher, is ``Dec(x) = (L(2x) + L(2x+1) + 1) >> 1`` for *x* in [0, *Wd* - 1].

Interest operator and mask
--------------------------

The interest operator (section III.1) runs on the left decimated image only. The right image needs none, because the right-to-left searches put their reference window on the point that the left-to-right search found. At (x, y) it adds the four absolute differences of adjacent pixels along each of four lines of five pixels through the centre, and takes the largest sum:

.. code-block:: text

    Hs  = sum_{i=-2..1} |P(x+i, y)     - P(x+i+1, y)|
    Vs  = sum_{i=-2..1} |P(x, y+i)     - P(x, y+i+1)|
    D1s = sum_{i=-2..1} |P(x+i, y+i)   - P(x+i+1, y+i+1)|
    D2s = sum_{i=-2..1} |P(x+i, y-i)   - P(x+i+1, y-i-1)|
    I(x, y) = max(Hs, Vs, D1s, D2s)          (10 bits)

Columns are clamped to [0, *Wd* - 1]. Rows never leave the image, because only rows 4 to 12 of each block are used.

A block is 16 by 16 decimated pixels (32 by 16 camera pixels), so a block-row *g* has *W*/32 blocks. The peak of block *b* is the largest ``I`` over block rows 4 to 12 and block columns 0 to 15. A tie goes to the first in raster order (lowest row, then lowest column). The block is textured when its peak value is at least ``TEX_THRESH``.

Isolated blocks are then cleaned up against the raw classes of the left and right neighbours in the same block-row and the three blocks above. Only neighbours inside the frame count. With *n* neighbours of which *t* are textured, a textured block with *t* = 0 becomes untextured, an untextured block with *t* = *n* becomes textured, and a block with *n* = 0 keeps its class.

The cleaned classes are counted over the frame. The mask is on for a frame when the previous frame's count lies in [``MASK_MIN``, ``MASK_MAX``] of the new frame's set. The first frame after ``rst_n`` has no previous count, so its mask is off. A block is searched when it is textured or the mask is off.

The previous frame is the one before in input order, whatever its length. A frame closed early counts the blocks of its complete block-rows, and one of fewer than 16 lines counts 0, so after it the mask depends on whether 0 lies in the new frame's range. csd_interest keeps one open count and one pending decision. A frame's count is final once its end has come and its last complete block-row has been walked, and only then is the next frame's mask decided, from the limits in the new frame's slot. The walk of a block-row ends about *W*/32 + 4 cycles after the last column of its line 16g + 15, so the count is final well within the next frame's first line. That frame has at least one line, so its end never finds the count of the frame before still open, and the next start of frame never finds a decision pending. ``csd_interest_chk`` asserts both, and that no new frame takes the slot of a block-row being walked.

Global matching
---------------

The global matcher (section III.2) works on decimated luma. For block *b* of block-row *g* with peak (``row``, ``col``), the reference point is ``xp = 16b + col``, ``yp = 16g + row``. The window is 16 columns by 8 rows, columns ``xp-8 .. xp+7`` and rows ``yp-4 .. yp+3``, so it never leaves its block-row. The decimated offset is ``offd = OFFSET >>> 1``.

Left to right, position *k* in [0, GCELLS - 1] compares the left window with the right window displaced by ``k + offd``:

.. code-block:: text

    SAD(k)  = sum_{i=-8..7, j=-4..3} |Ld(xp+i, yp+j) - Rd(xp+i-k-offd, yp+j)|
    legal   : 0 <= xp - k - offd <= Wd - 1
    cost(k) = SAD(k) + ALPHA_G * |2k - pL|   when the prior pL is valid, else SAD(k)

The winner *k*\ :sub:`1` has the lowest cost among legal positions, and a tie goes to the lower *k*. The prior ``pL`` is the left-to-right prior sample of fine row 4g+2 at fine column ``xp >> 1``.

Right to left, the reference window is centred on ``xr = xp - k1 - offd`` in the right image, and position *k* compares it with the left window at ``xr + k + offd``, legal when that centre lies in [0, *Wd* - 1]. The prior ``pR`` is the right-to-left prior sample of fine row 4g+2 at fine column ``xr >> 1``. The winner is *k*\ :sub:`2`, with the same tie rule.

Uniform or periodic texture matches equally well at several positions, and the consistency check cannot see it, because both directions then take the same wrong tie. Each direction is therefore tested for uniqueness. The winner is still chosen by cost, but uniqueness is judged on the SAD alone. With *s*\ :sub:`1` the SAD of the winning position, the direction is unique when every legal position *k* with ``|k - k1| >= 2`` has ``SAD(k) > s1 + MARGIN_G``. A direction with no such position is unique. The prior term is left out on purpose. A stale prior would otherwise add its own distance penalty to every rival, so a flat block or a periodic one would pass as unique at the prior's value once ``4 ALPHA_G`` exceeds the margin. For example, stripes of period 8 camera pixels repeat every 4 decimated positions, so *k* = 1 and *k* = 5 cost the same and the block is rejected. The reset value of ``MARGIN_G`` is 128, one 8-bit luma level for each of the 128 window pixels, which is more than the rounding of the two images to 8 bits can add to a true match.

The pair is kept when both directions are unique and ``|k1 - k2| <= 1``. The block is *ambiguous* when it was searched, had a legal position, and either direction was not unique. The right-to-left search always has a legal position, because its position *k*\ :sub:`1` brings the window back to ``xp``. The left-to-right field holds ``{kept, k1}`` at block *b*, and ``{0, 0}`` when the block was not searched, had no legal position or was rejected. The right-to-left field holds ``{1, k2}`` at right block ``xr >> 4`` for a kept pair. When two kept pairs land on one right block, the larger *k*\ :sub:`2` stays, so the result does not depend on the order of the blocks. A right block that no kept pair reaches holds ``{0, 0}``. Global disparity in camera pixels is ``2k``. The global row also carries the ambiguity of each left block *b*, which csd_lmatch uses below.

Each searched block counts one ``g_search``, each kept pair one ``g_keep``, and each searched block whose two directions are unique but differ by more than one one ``g_reject`` (a consistency reject). An ambiguous block counts neither, so software finds ambiguous blocks as ``g_search - g_keep - g_reject`` less the blocks with no legal position.

csd_lmatch reads only the left-to-right field and the ambiguity bits, so the global row carries no right-to-left field. csd_gmatch still builds that field, and the testbench compares it with the model in the register that holds it while its block's beat leaves. Nothing else reads it, so synthesis removes it.

Global matcher storage
----------------------

csd_gmatch keeps each block-row it has taken in one of two banks. A bank is one single-port RAM through ``csd_ram_sp`` and holds the block-row's peaks and its prior row. The prior pair of fine column *c* (``lr`` and ``rl``, 18 bits) sits at word *c*, and the peak of block *b* (search flag, row and column, 9 bits) at word ``W_MAX / 4 + b``. The RAM is declared over its whole address space, so that at the layout size its 256 words of 18 bits map to a macro, where the 180 words in use would stay below the 4,096 bits from which ``csd_ram_sp`` uses one.

.. list-table::
   :header-rows: 1

   * - array
     - full size (W_MAX 1920)
     - layout (W_MAX 640)
   * - two bank RAMs
     - 1,024 words of 18 bits each, one macro 2048x39 each
     - 256 words of 18 bits each, one macro 256x32 each

Every bank RAM follows one rule, which the bound checker asserts. In any cycle its port serves at most one of a peak write, a prior write and a search read. The block peaks of a block-row arrive first and are written into the bank taken at block 0. The bank asks csd_tstore for its prior row only after its last peak is in, so the answer, which cannot be stalled, never meets a peak write. A block-row starts only when both are complete, and from then on its bank is only read, while the peaks and prior of the next block-row go to the other bank.

A bank also keeps the frame parity, the parameter slot and the first line (``seq``) of its block-row, and the row queue keeps parity and slot for every block-row it holds, lost ones included. The row parameters are read from the slot when the block-row starts, and the result row carries the slot. The prior request carries the bank's parity, slot and row, and ``csd_gmatch_chk`` asserts that the answer comes with the slot of the requesting bank. The first line of each frame is kept per parity only, from the latest line of that parity, and a block-row takes it with its first peak. That is safe because the peaks of a frame's last complete block-row come a few cycles after its line 16g + 15, and the next frame of the same parity starts at least two lines later, after a frame of at least one line in between. ``csd_gmatch_chk`` asserts that every first peak finds the lines of its own slot there. Block-rows arrive at least 16 line periods apart, also across frames closed early, so at most one waits while another is searched. The checker counts the block-rows of each slot from their first peak to the last beat of their result row, the time for which `Frame parameter sets`_ keeps the slot, and asserts that no start of frame takes a slot that still has one.

Each bank takes its writes from registers of csd_gmatch, a cycle after the peak or the prior beat comes in, so that no input port drives a macro pin. A write straight from a port times its hold against an input delay that the constraints hang on one flop of the parent's clock tree. With the registers, both ends of every path into the macro hang on the unit's own clock tree, and the registers can be placed beside the macros. The registered path is no longer than the port path. Both are a flop's clock-to-output and the address multiplexer, measured against the macro's 50 ps hold time, 20 ps of uncertainty and the 40 ps margin, so the layout still adds hold buffers on every address and data bit of both banks (``known_issues.rst``). The delay does not meet a read, because a bank's last write lands in the first cycle in which its prior is marked done, and the block-row can start in that cycle at the earliest and reads the bank from the next one.

For every block the sequencer reads the peak, then the left-to-right prior sample at ``xp >> 1`` and, after the left-to-right search, the right-to-left sample at ``xr >> 1``. The peak read costs one cycle per block, but it falls into the right-to-left search of the block before, so the array's rate does not change. At full size a block-row of 60 searched blocks takes 18,139 cycles against the 22,036 cycles of 7 P (``make test-gmatch-full``).

The other arrays of the unit stay in flops:

- The word queues of the tile fetch hold four 8 x 8 decimated words per camera (2,048 bits each). The column feed takes one column of the head word every cycle while tile reads land at up to one word a cycle, so a queue needs a read and a write in the same cycle, which a single-port macro cannot give. In a single-port RAM the queue would still need the head word and the next one in registers, half of its bits.
- The result fields hold ``{kept, k}`` and the ambiguity bit of each block, 9 bits a block (540 bits at full size), below 1 kbit. They are written once per searched block, read and cleared while the row leaves, and the right-to-left fields that go with them are removed by synthesis.
- The systolic array's token, search column, accumulator and running-minimum registers are pipeline registers that every cell reads in every cycle.

Local matching
--------------

The local matcher (section III.3) works on full-resolution luma on the 4x4 grid. Block *b* of fine row *j* is centred on ``x = 4b + 2``, ``y = 4j + 2``, and its window is 9 by 5, columns ``x-4 .. x+4`` and rows ``y-2 .. y+2``. Rows are clamped to the frame's last line.

The candidates of block *b* in fine row *j* are, all in camera pixels:

- ``2k`` of each kept left-to-right global result of blocks ``(b >> 3) - 1``, ``b >> 3`` and ``(b >> 3) + 1`` in block-row ``j >> 2``
- ``2k`` of each kept left-to-right global result of the same three blocks in block-row ``(j >> 2) - 1``, when ``j >> 2`` is at least 1
- ``d`` of each kept left-to-right local result of blocks *b* - 1, *b* and *b* + 1 in fine row *j* - 1 of the same frame
- the left-to-right prior sample at (*b*, *j*) when it is valid.

Only blocks inside the frame count. Taking the spatial candidates from the row above means that no block depends on another block of its own row, so the lanes are independent. A block with no candidate is invalid, and so is a block whose own global block ``b >> 3`` in block-row ``j >> 2`` is ambiguous. The second rule keeps a candidate from a textured neighbour from being matched at an alias of a periodic texture, which the short local range cannot detect. The global results of the block-row above matter at the bottom edge of an object, whose last fine rows often lie in a block-row whose peaks have already left it, so that without them the range never reaches the object. The first fine rows of an object can lie in a block-row whose peaks are all above it. The block-row below would serve them, but it is matched only after the fine rows of the block-row above it are due (see `Schedule and budgets`_), so there only the guard window below can keep an alias from being kept.

With MIN and MAX the smallest and largest candidate, the range starts as ``lo = MIN - 2``, ``hi = MAX + 2``. When ``lo < 0`` the range is moved up by ``-lo``, and when ``hi > D_MAX`` it is moved down by ``hi - D_MAX`` and ``lo`` is then clamped at 0. A range is moved, never shortened, so ``MIN = MAX = 0`` searches 0 to 4. A range of up to 32 positions is searched as one window. A wider one is searched as two 16-position windows, ``lo .. lo+15`` and ``hi-15 .. hi``. Positions whose window centre ``x - d - OFFSET`` lies outside [0, *W* - 1] are then removed, and a block with fewer than four legal positions is invalid.

.. code-block:: text

    SAD(d)  = sum_{i=-4..4, j=-2..2} |L(x+i, y+j) - R(x+i-d-OFFSET, y+j)|
    cost(d) = SAD(d) + ALPHA_L * |d - pL|   when the prior pL is valid, else SAD(d)

The winner *d*\ :sub:`1` has the lowest cost, ties to the lower *d*. Right to left, the reference window is centred on ``xr = x - d1 - OFFSET`` in the right image. The same window positions (before the left-to-right legality filter) are searched against the left window at ``xr + d + OFFSET``, legal when inside [0, *W* - 1]. The prior is the right-to-left sample at (``xr >> 2``, *j*), and the winner is *d*\ :sub:`2`. A right-to-left search with no legal position gives no pair.

Each direction is tested for uniqueness as in the global matcher, on the SAD alone and with ``MARGIN_L``. A direction is unique when every legal position *d* of that direction with ``|d - d_win| >= 2`` has ``SAD(d) > s1 + MARGIN_L``, with *s*\ :sub:`1` the SAD of the winner. The positions are all those searched in that direction, in one window or in both windows of a split range, so a rival in the other window counts too. The two windows are at least two positions apart, so no position of the other window is a neighbour of the winner. The right-to-left search always has a legal position (``d1`` brings its window back to *x*). The reset value is 45, one luma level for each of the 45 window pixels. An untextured window matches every position at the same SAD and is rejected here. The pair is kept when both directions are unique and ``|d1 - d2| <= 1``. The left-to-right sparse field holds ``{kept, d1}`` at *b*, or ``{0, 0}``. The right-to-left field holds ``{1, d2}`` at column ``xr >> 2`` for a kept pair, the larger *d*\ :sub:`2` staying when two pairs meet, and ``{0, 0}`` elsewhere. Each searched block (with candidates, four legal positions and an unambiguous global block) counts one ``l_search``, each kept pair one ``l_keep``, and each searched block whose two directions are unique but differ by more than one one ``l_reject``. An ambiguous block counts neither.

A range searched as one window also has guard positions, which take part in the uniqueness test only. The range is widened to a window of exactly 32 positions ``wlo .. wlo + 31``. With *n* = ``hi - lo + 1`` positions in the range, ``wlo = max(0, lo - ((32 - n) >> 1))``, and when ``wlo + 31 > D_MAX`` the window is ``D_MAX - 31 .. D_MAX`` instead (every build has D_MAX of at least 31). The guard positions are the window's positions outside the range, ``wlo .. lo - 1`` and ``hi + 1 .. wlo + 31``. A range split into two windows has no guard. Each direction searches the guard positions like those of the range and drops the ones whose window centre lies outside [0, *W* - 1] in that direction. A legal guard position is a rival in the uniqueness test above, with the same rule ``|d - d_win| >= 2``, but it never wins, so the winner, its cost and its SAD come from the range alone. Guard positions do not count toward the four legal positions either. For example, stripes of period 8 at *d* = 10 under a global result of *k* = 9 give the range 16 to 20, in which only the alias at 18 matches. The window is 3 to 34, and 10, 26 and 34 match as well as 18, so the block is ambiguous instead of keeping 18. The window is as wide as the cell array so that an alias one period of up to about 16 pixels away from the true disparity is seen from either side. A wall of tiles 16 pixels wide at *d* = 26 whose candidates come only from a background at *d* = 8 gives the range 6 to 10 and the window 0 to 31, so the tiles match at 26 as well as at their alias 10 and the block is ambiguous. In csd_lmatch the dispatcher hands the lane the window as its one window, and only the legal cells of the range enter the minimum tree. Every one-window pass therefore takes the cycles of a range of 32 positions.

A kept pair is dropped again when a kept local result of blocks *b* - 1, *b* or *b* + 1 in fine row *j* - 1 (one of the spatial candidates) differs from *d*\ :sub:`1` by more than 4. The block is then left invalid in both fields, like a block that was not kept. Such a block lies where the surface changes between two fine rows, so its window may hold rows of both surfaces. A window that holds rows of a weakly textured or periodic surface and rows of a strongly textured one is often matched at the disparity of the strongly textured rows, and neither the uniqueness test nor the consistency check can tell. The block counts one ``l_search`` but neither ``l_keep`` nor ``l_reject``. For example, fine row *j* - 1 keeps 26 on the bottom row of a tiled wall at block *b*, and block *b* + 1 of row *j*, whose window holds three wall rows and two rows of the background at *d* = 10, finds the pair 10 and 10, which is dropped.

Local matcher storage
---------------------

csd_lmatch keeps its prior rows and its result rows in two one-port RAMs through ``csd_ram_sp``, so that both map to the platform's macros at the full and the layout size. Fine row *j* uses bank *j* mod 2 in each RAM, and the bank is an address bit, not a separate RAM.

.. list-table::
   :header-rows: 1

   * - RAM
     - word and address
     - full size (W_MAX 1920)
     - layout (W_MAX 640)
   * - prior rows
     - both prior samples of columns 2m and 2m + 1 (36 bits) at ``{m, bank}``, ``W_MAX / 4`` words
     - 480 words, 1 macro 2048x39
     - 160 words, 2 macros 256x32
   * - result rows
     - one left-to-right or right-to-left sample (9 bits) at ``{col, field, bank}``, ``W_MAX`` words
     - 1,920 words, 1 macro 2048x39
     - 640 words, 1 macro 2048x39

While row *j* is matched, the prior of row *j* + 1 arrives in the other prior bank, and row *j* - 1 is read as candidates and swept out of the other result bank. A read and a write of different rows therefore meet in a cycle, and each RAM serves them in a fixed order, one access a cycle.

The prior store pairs the beats of csd_tstore, which come in column order at most one a cycle, and writes a pair in the cycle after its odd column (or after a last even column). A write thus takes at most every other cycle and never waits. A lane's right-to-left read comes next, so a lane waits at most one cycle for the write plus its turn among the lanes. The dispatcher reads last. It reads the candidate and the prior sample of a column together, so its column sweep holds in any cycle in which either RAM is taken.

The result store serves, in this order, the frame clear (alone, two cycles a column for the two banks), the writer, the dispatcher's candidate read and the sweep. The writer takes one cycle for a result that was not kept and three for a kept one (left-to-right write, right-to-left read, right-to-left write with the larger *d*), so the next result waits until its slot is free. The sweep takes three cycles a column (read both samples, then clear the right-to-left one as the beat is handed out) and uses the cycles the others leave. At full size a fine row of 480 blocks needs at most 3 x 480 cycles of the writer, 480 candidate reads and 3 x 480 sweep cycles, 3,360 cycles in all against the 11,018 cycles (3.5 P) the row has. At the layout size a row of 160 blocks needs 1,120 cycles, against more than 14,000 (3.5 P at the minimum line period of 4,115 cycles). Both stores hold read data in a register from the cycle after the read, because the next access can change the RAM output before the reader takes it. The bound checkers assert one access a cycle in each RAM and that a waiting access keeps its request until it is served.

Row *j* + 1 uses bank (*j* + 1) mod 2 of both RAMs, which held row *j* - 1. Besides the global rows of its block-row and the one above, its camera lines and a free sparse slot (see `Schedule and budgets`_), it therefore starts only when three things are done:

- every result of row *j* is written, because one row is matched at a time
- the sweep of row *j* - 1 has handed out its last beat, because the writer of row *j* + 1 would otherwise overwrite results that the sweep has not read yet
- the last beat of the prior of row *j* + 1 has arrived, because the dispatcher and the lanes of row *j* + 1 read that bank from the cycle the row starts, while the answer is still writing it.

We call this the row start rule. ``csd_lmatch_chk`` asserts it at every row start. ``csd_lmatch_rowbuf_chk`` asserts that the writer never uses the bank being swept, and ``csd_lmatch_prior_chk`` that no prior read uses the bank being fetched.

The rule costs time only in rows that finish early. Take a frame without texture, where every local block is invalid. The dispatcher writes each block in one cycle and reads its candidate in another, so row *j* is done after about 2 NB cycles (NB = W/4 blocks). The sweep of row *j* - 1, last in the port order, has had almost no cycle by then and still needs 3 NB, so row *j* + 1 starts about 5 NB cycles after row *j*, and at most 7 NB when row *j* keeps every block. The prior of row *j* + 1 is requested when row *j* starts, or later when the lines of row *j* + 1 come later. csd_tstore serves csd_gmatch first, so the request can wait behind a csd_gmatch answer. We count ``W_MAX/4 + 10`` cycles to the first beat, the bound stated for csd_lmatch's wait under `Unit interfaces`_ and asserted by ``csd_lmatch_chk``, and W/4 cycles for the beats, which csd_tstore sends one a cycle from a complete row. In a row whose every block is searched in two windows, the lanes take up to 180 cycles a block, the writer and the dispatcher take at most 4 NB cycles of the port, and the sweep of row *j* - 1 finishes on the cycles they leave, so the rule adds nothing to the worst row. At the least line period of each build, every one of these times fits the 3.5 P that a fine row has:

.. list-table::
   :header-rows: 1

   * - build
     - W, LANES, P
     - 3.5 P
     - worst row, 180 NB / LANES
     - row after a row without texture, at most 7 NB
     - prior row, ``W_MAX/4 + 10 + W/4``
   * - test
     - 128, 4, 412
     - 1,442
     - 1,440
     - 224
     - 106
   * - test
     - 256, 4, 823
     - 2,880.5
     - 2,880
     - 448
     - 138
   * - layout
     - 640, 2, 4,115
     - 14,402.5
     - 14,400
     - 1,120
     - 330
   * - full
     - 1,920, 8, 3,086
     - 10,801
     - 10,800
     - 3,360
     - 970

The ``row_start`` frame of ``make test-lmatch`` drives this case. Its block-row 1 is ambiguous, so rows 4 to 7 have no valid block, the first beat of the prior of row 5 comes ``W_MAX/4 + 10`` cycles after its request, and the prior of row 8 comes at one beat every 64 cycles, slower than csd_tstore ever sends, so that it is the last thing row 8 waits for. Row 5 is held by the sweep of row 3. At W = 256, row 4 is done 165 cycles after it started and row 5 starts 323 cycles after row 4 (5 NB is 320). At W = 1920 the figures are 1,203 and 2,403 cycles (5 NB is 2,400). A row that waits for its lines also waits for the prior answer that follows them, and the sparse row times that ``make top-full`` measures include that wait.

The dispatcher keeps the global rows in four banks of flops, block-row *g* of a frame in bank ``(b + g) mod 4``, where the base *b* is the bank after the last block-row written before the frame's block-row 0. A bank holds 64 blocks of a result and an ambiguity bit at full size (9 bits a block, 2,304 bits in all, and 896 at the layout size). Each advancing cycle reads three neighbouring global blocks of each of two block-rows and an ambiguity bit, while csd_gmatch may write a later block-row, which a one-port RAM cannot give. Fine rows of block-row *g* read the banks of *g* and *g* - 1, and csd_gmatch writes block-row *g* + 1 or *g* + 2 into the other two, so a block-row that runs ahead never overwrites one still read. The base carries this across frames. After a frame closed early, block-row 0 of the next frame with rows can come as early as 16 P after the cut frame's last complete block-row, while that block-row's last fine rows may run until 21 P after it, and with banks by ``g mod 4`` alone it could land in one of the two banks they read. Each bank also keeps the block-row's number, the frame's parity and its slot. The row start waits for both block-rows under these tags, and ``csd_lmatch_chk`` asserts it at every row start and that no global row is written into a bank that the dispatcher is reading.

Lane window buffers
-------------------

A lane holds the windows of two blocks, one in its left-to-right slot and one in its right-to-left slot. A slot has eight strip words and two reference words, each 320 bits (five rows of eight pixels). The strip words of both slots are kept in one ``csd_ram_sp`` per lane of 16 words of 320 bits. Its 5,120 bits are above the 4,096-bit threshold at every build size, because the lane's windows do not depend on ``W_MAX``, so the RAM maps to macros without banking or sharing. The platform's shallowest macros have 64 words, so 16 words fill a quarter of any of them, and we choose the width that wastes least. The lane asks ``csd_ram_sp`` for 64x28 macros (parameter ``SHALLOW_WIDTH``), twelve side by side for 336 bits. They hold 21,504 bits, of which 24% are used, in 1,053 um² of LEF outline (14.63 by 6.0 um a macro), against 32,768 bits (16% used) and 3,112 um² for the two 64x256 macros that the default shape gives (33.25 by 46.8 um a macro). Synthesis uses the Liberty areas instead, 75.2 and 1,517.4 um² a macro, which give 903 against 3,035 um² a lane. Two lanes cannot share one set of macros, because each lane refills its stream registers in cycles of its own and the fill of one lane can meet the refill of another, and even two lanes would use only half of the 64 words. The reference words stay in flops, because the tile port delivers them in the same beats as strip words 0 and 1, and the pass reads them only in its last nine cycles.

In every cycle a pass reads one column of stream a and, when the range is split into two windows, one column of stream b, while the tile port may be filling the other slot at one word a cycle. A one-port RAM cannot serve these reads directly. Each stream therefore reads from two word registers per slot, indexed by the parity of the word they hold. The fill writes the first two words of each stream, in stream order, into these registers and every other strip word into the RAM. When a stream takes the first column of a new word, the register it has just left is loaded from the RAM with the word that follows the new one. The first words are fixed by the slot's geometry:

.. list-table::
   :header-rows: 1

   * - slot
     - stream a
     - stream b (two windows only)
   * - left to right, columns ascending
     - words 0 and 1
     - words 4 and 5
   * - right to left, columns descending
     - words ``(off_a + span + 7) >> 3`` and the one below
     - words ``(off_b + 55) >> 3`` and the one below

Here ``off_a`` and ``off_b`` are the column offsets of the two strips in their first word, and ``span`` is the number of positions of the window (16 in two windows).

The strip RAM follows one rule, which ``csd_lmatch_lane_chk`` asserts: a refill is read before its stream reaches the word it loads. The fill writes in the cycle its word arrives and never waits, stream a reads before stream b, and a read takes any cycle without a fill write. The rule holds for these reasons:

- A fill writes at most four words into the RAM. A single window fetches at most six words, two of which go to registers, and two windows fetch eight, four of which go to registers.
- Only the other slot is filled while a pass runs, and only once.
- A stream enters a new word at most once every eight cycles, and its refill may be read in any of the seven cycles from the first column of that word. At least three of those cycles have no fill write. The refills of stream a are at least two cycles apart, so stream a takes at most two of them and stream b finds one.

The checker follows every stream register and RAM word back to the fill that wrote it, and asserts in every streaming cycle that the column comes from the right word of the slot's latest fill. Because the first words of a pass are already in registers when its fill ends, a pass starts in the same cycle as it would with the whole buffer in flops, and the strip RAM adds no cycle at the unit's ports.

.. list-table::
   :header-rows: 1

   * - array
     - a lane
     - full size (8 lanes)
     - layout (2 lanes)
   * - strip RAM
     - 16 words of 320 bits, 12 macros 64x28
     - 96 macros
     - 24 macros
   * - stream registers
     - 8 words, 2,560 bits
     - 20,480 bits
     - 5,120 bits
   * - reference words
     - 4 words, 1,280 bits
     - 10,240 bits
     - 2,560 bits

Prior
-----

Last frame's two median-filtered fields, sampled on the 4x4 grid, are the temporal prior. A prior sample is valid when the dense flag at its grid point is set (see `Dense fields`_). In DRAM a sample is one byte, 255 meaning no sample and real values clamped to 254. A prior row that is not complete when its first matcher asks for it is used by nobody in this frame, so that row has no prior in either matcher and counts one ``late_prior``. This includes a row whose write in the frame before has not been answered when the row is fetched. Such a row is not read at all, and it counts one ``late_prior`` when a matcher asks for it. A frame has no prior at all when the prior enable bit is clear, after ``rst_n``, when the previous frame's prior write was incomplete or failed, or when *W*, *H* or ``OFFSET`` changed between the two frames. The write is judged at the start of frame and again at each row fetch. When the failure or the cut of an ``aresetn`` comes after the next frame has started, that frame keeps the rows it has fetched and has no prior, without a count, in the rows it fetches later.

Prior storage
-------------

csd_tstore keeps the prior in two DRAM buffers at ``PRIOR_BASE0`` and ``PRIOR_BASE1``. The frame of parity *p* writes buffer *p* and reads buffer 1 - *p*. A frame writes at the base in its own parameter set and reads at the base that the newest frame of the other parity took from its set, so the prior is read where it was written, also when software moves a buffer between the two frames. Fine row *j* starts at ``base + j * PRIOR_STRIDE``, with ``PRIOR_STRIDE`` the smallest power of two that holds ``W_MAX / 2`` bytes (1,024 bytes at full size, 128 in the test build), so no burst crosses a 4 KB boundary. Byte ``2c`` of a row is the left-to-right sample of column *c* and byte ``2c + 1`` the right-to-left one, so a 128-bit beat carries eight columns and a row is *W*/32 beats, sent in bursts of at most 16 beats.

Row *j* of the next frame is read when the input reaches line ``4j - 4`` (row 0 at the start of frame) into on-chip row slot ``j mod 8``. The first matcher to ask for a row decides its fate, at the cycle csd_tstore looks up that request. When the row is complete it is served to both matchers. When it is not, it is late as `Prior`_ describes, and its data is dropped when it arrives. A row counts as being read from its fetch time, even while its bursts still wait for room in the read queue, so a request in that time finds it late. When DRAM answers so slowly that the queue is still full at the next row's fetch, the row's remaining bursts are never queued, so the row is read no further and counts one ``late_prior`` when a matcher asks for it. A read burst answered with an error counts one ``dram_err``, and its row counts one ``late_prior`` as well when a matcher asks for it. Writes and reads are issued only while ``CTRL`` prior enable is set in the frame's parameter set. The first frame after ``rst_n`` has no prior, so it issues no prior read and counts no ``late_prior``.

At its fetch time each row takes one of three states in its slot. A row that can be read starts filling. A row that cannot be read only because its write in the frame before has not been answered yet is marked skipped, and the first request for it counts one ``late_prior``. Every other row is left empty and counts nothing. These are the rows whose frame before has a failed prior write and the rows that fall due while the AXI side is in reset (``interface.rst``, Resets). A frame without a prior takes no slot at all (see below). The prior decision at the start of frame does not look at the AXI reset, so a frame that starts inside the reset uses the frame before, when that frame's prior was answered before the cut, from the first row that falls due after the reset.

A row of a frame with a prior takes its slot at its fetch time, whatever the slot still holds, and nothing waits for a slot. This matters when DRAM answers more than eight rows late. The read of row *j* is then still out when row *j* + 8 takes the slot at line ``4j + 28``, and its answer must not complete the new row. Because reads return in order, csd_tstore counts the read bursts in flight for each slot, and when a new row takes a slot it drops exactly that many bursts for the slot before it accepts beats again. Row *j* + 8 is read behind row *j* and is served only when its own answer is complete at its first request, so it usually counts late as well. For example, with every row from row 8 on answered 40 line periods late (frame 1 of ``top-stress_dram``), rows 8 to 31 each count one ``late_prior`` and none of them is used. The counters need not be wider than the 16 bursts that csd_tstore_axi holds, 8 queued and 8 issued.

Frames closed early can follow each other at any spacing, so the matchers may still ask for the rows of one frame while the next two have started. Each slot therefore keeps the parameter set slot (pset) of the frame that fetched it beside the parity, and a request is answered from a slot only when both match the asking frame and that frame has a prior. Both matchers send the pset of the asking frame with every request, csd_gmatch the pset of the block-row's bank and csd_lmatch that of the frame it works on. A frame without a prior takes no slot, so a frame closed early keeps its rows while short frames follow it. The next frame never has a prior, because the closed frame did not reach its last line, and neither does a frame after one of fewer than 16 lines. A frame with a prior starts at least 16 *P* after the end of the frame two before it, since the frame between them is whole.

For example, take a frame of parity 0 closed after 16 lines, then a frame of one line and a frame of parity 0 again. The matchers ask for rows 0 to 3 of the first frame after both short frames have started. Neither short frame has a prior, so rows 0 to 3 are still in slots 0 to 3, and the requests, which carry the first frame's pset, are served from them (``make test-csd_tstore``). A request of the third frame finds rows of another pset and gets no prior, whatever the parity says.

``csd_tstore_chk`` numbers every row fetch and follows the number through a copy of csd_tstore_axi's read queues, so it knows which fetch wrote every slot word. It asserts that a row answered as present holds only words of the latest fetch of that pset and row, complete and without an error at the first lookup of the row.

The eight row slots share two one-port RAMs through ``csd_ram_sp``, so that they map to the platform's macros at the full and the layout size. A slot holds up to ``W_MAX / 32`` words of 128 bits (one AXI beat, eight columns). Word *k* of slot *s* is kept in bank ``k[0] ^ b(s)`` at address ``{s, k >> 1}``, where ``b(s)`` is a bit that the slot takes when the first beat of its row arrives. A bank therefore holds half of every slot.

.. list-table::
   :header-rows: 1

   * - size
     - words a slot
     - one bank
     - macros
   * - full (W_MAX 1920)
     - 60
     - 8 slots of 32 words, 256 x 128 bits
     - 2 x 4 macros 256x32
   * - layout (W_MAX 640)
     - 20
     - 8 slots of 16 words, 128 x 128 bits
     - 2 x 4 macros 256x32

The banks must take an AXI read beat in every cycle, because ``rready`` is never low, and at the same time feed the one answer in progress, which reads one word every eighth cycle. The bank rule makes this work with one port a bank:

- Reads never come in consecutive cycles. An answer reads a word when it starts and then when it reaches column 6 of a word, so reads are at least eight cycles apart.
- Writes of consecutive cycles go to different banks. Within a row the word index goes up by one from beat to beat, and the first beat of a row takes ``b(s)`` so that it lands in the other bank than the write of the cycle before. A row of a single beat (W = 32) therefore alternates too.
- A read takes its bank. A write to the bank being read waits for one cycle in a hold register and is written in the next cycle, when there is no read and the next write, if any, goes to the other bank.

A word in the hold belongs to a row that is still being filled, and a row is read at the earliest two cycles after its last beat, so no read ever finds its word still in the hold. ``csd_tstore_chk`` asserts each part of the rule, that every slot access is made or held and that no bank takes two accesses in a cycle, and compares every word read from the banks with a plain model of the slots.

The two write data queues of csd_tstore_axi, one for the prior writer and one for the map writer, hold 32 words of 128 bits each. Each queue takes a push and a pop in the same cycle, so a one-port RAM would have to be banked. Two banks of 16 words would each hold 2,048 bits, which ``csd_ram_sp`` keeps in flops, and a push and a pop of the same word parity would meet in one bank and need a hold register, as the row slots do. We therefore put each queue in ``csd_fifo_ram``, whose storage is a one-read, one-write register file behind ``csd_ram_rf``. With ``CSD_ASAP7_MACROS`` a queue maps to three ``fakeregfile_32x46`` macros side by side (138 bits, 10 of them unused), which have exactly the queue's 32 words and take 82.4 um2 each.

The register file returns a word in the cycle after its read, and its read data is unknown in every other cycle. ``csd_fifo_ram`` therefore keeps the two oldest words in flops in front of the RAM, and the head of the queue always comes from a flop, as in ``csd_fifo``. We count the words in front after the pop of the cycle, together with the word of the previous cycle's read, which lands in the front flops at the end of this cycle. A word pushed while the RAM is empty and fewer than two words are counted goes straight to the front flops. Every other word is written to the RAM, and a read starts in each cycle in which the RAM holds a word and fewer than two words are counted. For example, with one word in front, popped, and a word in flight, the count is one, so a read starts. In the next cycle, without a pop, the word in front and the one in flight count two, so a push goes to the RAM even when the RAM is empty. With a pop in every cycle the front holds one word and the RAM read of the next is in flight, so the queue still delivers one word a cycle. The RAM only reads words written in an earlier cycle, so it never reads the address it is writing. Count, full and empty are those of ``csd_fifo`` of the same depth, and the head is always the oldest word, which ``make formal`` proves without a bound at one data bit, by PDR for 4 words and by k-induction for the real 32. ``csd_fifo_ram_chk`` asserts in every simulation that each word is in front, in flight or in the RAM, that the head is in front whenever the queue is not empty, and that the RAM holds words only while two words are in front or in flight.

.. list-table::
   :header-rows: 1

   * - csd_tstore at the layout size
     - cells
     - flop bits
     - macros
     - macro bits
     - slack (ps)
   * - queues in flops
     - 61,085
     - 10,939
     - 8
     - 65,536
     - +461.9
   * - queues in register files
     - 20,153
     - 3,277
     - 14
     - 74,368
     - +410.3

The figures come from ``make synth-csd_tstore SYN_SIZE=layout`` with each kind of queue (setup at the slow corner, 425 MHz). With the register files the worst path runs from the ``axi_bvalid`` input to the event output and does not touch the queues, whose RAM paths keep at least 850 ps of slack, and the cell and macro area in synthesis is 6,001 um2 against 11,137 um2 with the queues in flops.

Dense fields
------------

For every fine row, each of the two sparse fields is filled to full resolution. Left-to-right samples sit at ``x = 4b + 2`` in the left image, and right-to-left samples at ``x' = 4c + 2`` in the right image. The fill is linear between consecutive kept samples and constant beyond the first and the last:

.. code-block:: text

    between kept samples at pa < pb (pb - pa = 4m) with values va, vb:
      F(x) = clamp(va + (((vb - va) * R(m) * (x - pa) + 2^19) >>> 20), 0, D_MAX)
      R(m) = floor((2^20 + 2m) / (4m))          (constant table)
    F(pa) = va
    flag 1 from pa to pb inclusive when |vb - va| <= 4 and m <= 16,
    else flag 1 at pa and pb only
    long gap at pa < x < pb when |vb - va| <= 4 and m > 16
    before the first kept sample F = its value, after the last F = its value, flag 0
    every kept sample has flag 1 at its own pixel, also when it is the only one of its row

Two consecutive kept samples that differ by more than 4 lie on two surfaces, and the ramp between them belongs to neither. The pixels strictly between them keep the ramp as their value, so the path and the eyes do not change, but they get flag 0. This happens beside the side of an object whose global block straddles the side and vetoes the local blocks under it. For example, kept samples of 6 at x = 30 and 28 at x = 66 leave x = 31 to 65 with flag 0, where a ramp from 6 to 28 would otherwise be marked valid. The limit of 4 is the step that the drop rule of the local matcher allows between fine rows. Samples more than 16 blocks (64 pixels) apart get the same flags whatever their values, and when they differ by 4 or less the pixels between them are marked as a long gap, which the median resolves.

A row with no kept sample is empty. The vertical median (section III.4) at fine row *j* takes the seven rows *j* - 3 to *j* + 3, clamped to [0, *J* - 1]. A tap whose row is empty takes the nearest non-empty row of that window, searched in the order *j*, *j* + 1, *j* - 1, *j* + 2, *j* - 2, *j* + 3, *j* - 3 (clamped). When the whole window is empty, every tap is 0 with flag 0. The median ``M`` is the fourth smallest of the seven values. The median never looks more than three fine rows ahead.

The row below comes first in that search because of the drop rule of the local matcher. The first fine row of an object keeps nothing on the object, since its pairs leave the background of the row above, so the row below shows the surface that was dropped. The same holds for the first background row under an object.

The flag of the median at pixel *x* is decided from the centre tap, whose row *c* is *j* itself or, for an empty row *j*, the row that replaced it:

.. code-block:: text

    own(x)  = flag of row c at x
              0 when row j is empty, unless rows j - 1 and j + 1 are both inside
              the frame and not empty (c is then j + 1)
    long gap at x of row j > 0, left-to-right field only:
      own(x) = 0 when row j - 1 has flag 1 at x and |F_(j-1)(x) - F_j(x)| <= 4, else 1
    f(x)    = own(x) and |F_c(x) - M(x)| <= 1
    row j not empty, one of rows j - 1 and j + 1 inside the frame and empty, the
    other one (n) not empty:
      f(x)  = f(x) and |F_n(x) - F_j(x)| <= 1
    f(x) = 0 and row j has flag 0 at x (or is empty), with V the values of the taps
    whose row (clamped) is not empty and has flag 1 at x:
      when V has 3 or more values, max(V) - min(V) <= 2, and
      V has taps above and below j, or
      V has taps above j only and row j + 1 is outside the frame or not empty, or
      V has taps below j only and row j - 1 is outside the frame or not empty:
        M(x) = the lower median of V (element (|V| - 1) / 2 of V sorted),  f(x) = 1

An empty row takes the flags of the row below only when the row above is not empty either, so that it lies inside a run of rows that found a surface. At the end of a run of empty rows, such as the rows of periodic stripes above or below an object, the nearest row with samples is the object's first or last, and its flags would carry the object one row further out. The check against the median clears a row whose own value the median does not follow, as at the bottom of a slanted object, where the median lags behind the rows below.

A row beside an empty row must also agree within 1 with its neighbour on the other side. On periodic stripes, the first fine row of an object often keeps a few samples at an alias of the stripes close to the object's disparity, because its window holds rows of both. For example, stripes of period 8 at d = 10 above a box at d = 20 give samples of 18 in the row whose centre line lies just above the box. The row above is empty and replaced by the row itself, so the median follows it, and only the row below (20) shows that it is off.

A long gap is where both neighbouring samples lie on one surface and the row kept nothing in between, which the drop rule explains in two ways. At the top of an object the gap is the object, dropped against the background of the row above, and the row above is valid there at the gap's value, so the gap stays invalid. At the bottom of an object the row above shows the object, so the gap is the background and is valid. For example, background samples of 6 at x = 26 and x = 102 under box rows of 28 make x = 27 to 101 valid at 6, while the same samples under background rows of 6 leave them invalid. The rule is kept for the left-to-right field alone, because the right-to-left flags reach the fused row only at the first pixel after a hit (see `Fusion`_), and this saves its bit a pixel in the ring.

The last rule is a vertical consensus for pixels that their own row does not make valid. Beside an object whose rows keep nothing on the background, the fill carries the object's value past the last sample, but the rows above and below are valid at the background. For example, taps of 6, 6, 28, 28, 28, 28 and 6 with flags 1, 1, 0, 0, 0, 0, 1 give the value 6 with flag 1 instead of 28 with flag 0. An invalid tap never takes part, and neither does a tap whose row is empty, so the consensus needs three taps of rows with samples of their own to agree. A row that replaces empty neighbours thus never votes for them. When the valid taps all lie on one side of row *j*, the row next to *j* on the other side must have samples or lie outside the frame. Under the last row of a box on stripes, the box rows above agree by themselves, while the rows below keep nothing and cannot contradict them, and the consensus would move the box's lower edge down by a row.

This gives the left-referenced field ``ML(x)`` with flags ``fL(x)`` and the right-referenced field ``MR(x')`` with ``fR(x')``. Sampled at ``4b + 2`` they are the prior of the next frame.

Fusion
------

The two fields are fused into one monotone correspondence per left pixel, the right pixel ``r(x)``. Following section IV.1, the right-to-left field is trusted at left occlusions and the left-to-right field elsewhere, and the ordering check is a running maximum. We first project the right-to-left field into the left image:

.. code-block:: text

    for x' = 0 .. W-1:   xl = clamp(x' + MR(x') + OFFSET, 0, W-1)
                         if A[xl] is empty: A[xl] = x', FA[xl] = fR(x')

A left pixel that no right pixel reaches is in a left occlusion. Then, from left to right, with *h* the most recent hit at or before *x*:

.. code-block:: text

    rL(x) = clamp(x - ML(x) - OFFSET, 0, W-1)
    A[x] set            : cand = rL(x),  flag = fL(x)
    A[x] empty, h known : cand = A[h],   flag = FA[h] when h = x - 1, else 0
    A[x] empty, no hit  : cand = rL(x),  flag = fL(x)
    r(0) = cand,  r(x) = max(r(x-1), cand)

A run of two or more pixels without a hit is a left occlusion. The path holds the right pixel there, so the disparity read off it grows by one a pixel from the background's value and soon leaves the surface that the pixels show. Only the first pixel after the hit keeps the flag of the hit. A single missing hit, as on a plane that slants away, keeps its flag.

The fused row carries ``OFFSET`` in its coordinates, so the path and the renderer never apply it again, and a negative ``OFFSET`` needs no special case.

Paths
-----

A base path (section IV.1) is a string of 2W - 2 commands from (0, 0) to (W - 1, W - 1). ML steps the left coordinate and MR the right. From the fused row the commands are ``MR`` repeated ``r(0)`` times, then for x = 1 .. W - 1 one ``ML`` followed by ``r(x) - r(x-1)`` times ``MR``, and finally ``MR`` repeated ``W - 1 - r(W-1)`` times. Command *t* is bit *t* mod 32 of word *t* / 32, set for MR. Bits past command 2W - 3 are zero.

The path of line *y* is interpolated (section V.1) between the base paths of fine rows *j* and *j* + 1 (lines 4j + 2 and 4j + 6) with ``a = (y - 2) & 3`` quarters, where ``j = (y - 2) >> 2``. Lines 0 to 2 copy base 0, and lines from 4(J - 1) + 2 down copy base J - 1. Walking both bases one command per step, with ``lA(t)`` and ``lB(t)`` the ML counts after *t* commands:

.. code-block:: text

    E(t)   = (4 - a) * lA(t) + a * lB(t)          exact path, quarter pixels
    lR(0)  = 0
    step t : e = E(t+1) - 4 * lR(t);  ML when e >= 2, else MR

A tie (e = 2) goes to ML. The rounded path then never leaves the exact one by more than half a pixel, has exactly W - 1 ML and W - 1 MR, and ends at (W - 1, W - 1). For a = 0 it equals base *j*.

The flags of line *y* are ``fA(x)`` for a = 0. For a = 1 to 3 a pixel is flagged only when both rows flag it and the two fused rows are near at the block sample of the pixel's block:

.. code-block:: text

    s       = 4 * (x >> 2) + 2
    flag(x) = fA(x) & fB(x) & (|rA(s) - rB(s)| <= 2)

The flags are packed 32 to a word for words 0 to W/32 - 1. When rows *j* and *j* + 1 lie on two surfaces, as across the top or bottom of an object, the interpolated path ramps from one disparity to the other over the three lines between them, and wherever the edge lies, most of those pixels belong to neither surface. For example, a row at d = 6 above a row at d = 28 gives the three lines 11.5, 17 and 22.5 before rounding. The limit of 2 keeps the lines on a slanted plane flagged, because in the generated scenes its flagged rows differ there by 0 or 1 at a block sample and rarely by 2. On the scenes of ``make accuracy`` at 128x64, 256x64 and 256x128 the block sample came within 0.1 points of a test on every pixel, and it needs a quarter of the store. The eyes do not read the flags, so only the depth build's valid bits depend on this rule.

Path storage
------------

csd_path keeps base paths in a ring of 16 slots, line paths in an interval buffer of two intervals, and the path of lines 0 to 2 of the newest frame in a first-lines buffer, all in one-port RAMs through ``csd_ram_sp``. Every array maps to the platform's macros at the full size, and every array but the first-lines buffer at the layout size. A copy of that buffer has 2,560 bits there, below the 4,096 bits from which ``csd_ram_sp`` uses a macro, so it stays in flops.

.. list-table::
   :header-rows: 1

   * - array
     - organization
     - full size (W_MAX 1920)
     - layout (W_MAX 640)
   * - ring, commands
     - slot *s* in bank *s* mod *B* at rows *s* / *B*, a power of two words a slot, 256 words a bank
     - 8 banks of 2 slots, 8 macros 256x32
     - 4 banks of 4 slots, 4 macros 256x32
   * - ring, flags
     - the same with *W*/32 words a slot
     - 4 banks of 4 slots, 4 macros 256x32
     - 2 banks of 8 slots, 2 macros 256x32
   * - ring, near bits
     - the same as the flags
     - 4 banks of 4 slots, 4 macros 256x32
     - 2 banks of 8 slots, 2 macros 256x32
   * - row samples
     - ``r(4b + 2)`` of the last fused row, blocks 2p and 2p + 1 in word *p*
     - 240 words of 22 bits, 1 macro 256x32
     - 80 words of 20 bits (1,600 bits) in flops
   * - interval buffer
     - per eye read port and per interval slot, one word of 192 bits: word *k* of the four lines of the interval and its flag words, ``fA`` for the first line and one word for the other three
     - 4 RAMs of 120 words, 24 macros 256x32
     - 4 RAMs of 40 words, 4 macros 64x256
   * - first-lines buffer
     - per eye read port, one word of 64 bits: word *k* of base 0 as a line path and its flag word ``fA``
     - 2 RAMs of 120 words, 4 macros 256x32
     - 2 arrays of 40 words in flops, 5,120 bits

An interval build fetches word *k* of both its bases every eighth cycle, and the near word of base B. The two bases are consecutive slots and so sit in two banks, each read in one access. The base builder writes at most one command word a cycle and a flag word with its near word, to the slot it is building, which is never one being read. Reads come first, and a write whose bank is being read waits in a short queue per array (``W_MAX / 128 + 1`` command words, at least four, and two flag or near words). There is at most one read in eight cycles, and a window of *n* cycles crosses at most (n + 2W) / 32 + 4 command words of two rows. A base is first read two cycles after its last word is written, and its word *k* 8k cycles later still, by which time its queued words are in. The bound checker compares every command and flag word read from the ring with a plain model of it. It has no model of the near plane, which the unit test checks through the line flags.

The near bits of a base compare its fused row with the fused row before it, which is row *j* - 1 of the same frame for every row that an interval reads as base B. The builder keeps that row's block samples in the row sample RAM. It reads the word of blocks 2p and 2p + 1 at x = 8p and writes it back with the new row's samples at x = 8p + 6, so the one-port RAM never sees a read and a write in one cycle. At x = 4b + 2 it compares the new sample with the old one and sets the four near bits of block *b*. Row 0 of a frame gets near bits of 0, which no line reads. At the layout size the row samples hold 1,600 bits and stay in flops, below the 4,096 bits from which ``csd_ram_sp`` uses a macro.

The interpolators write the four lanes of a word in one access to the interval buffer, once every eight cycles. Interval 0 is written from lane 0 into the first-lines buffer instead, because lines 0 to 2 all copy base 0 (see `Paths`_). Each eye's renderer (in the depth build, each port of csd_depth_out) reads up to one word a cycle from its own copy. The slot being built is never the slot being read, because a slot is rebuilt only after every reader has released its lines, and its new lines become readable only when the build is done, so writes and reads never meet in one RAM.

The ring's written-word bitmap, one bit per slot and command word (1,920 bits at full size, 640 at the layout size), stays in flops. It sets one bit per written word, clears a slot's row at the start of a base and is read for two slots per fetch, which needs a masked write and two read ports, and it is below the 4,096 bits from which ``csd_ram_sp`` uses a macro.

An interval is built as soon as both its bases are in and its buffer slot is free. Interval 0 goes into the first-lines buffer, which is free once every reader has passed line 2 of the frame before that had paths. That frame has at least 16 lines, so a reader still in its last intervals never delays interval 0. Intervals 1 and up take the two interval slots in turn, also from one frame to the next, so interval 1 of a frame takes the slot of the second-to-last interval of the frame before and interval 2 that of the last. Within a frame, interval *i* (lines 4i - 2 to 4i + 1) waits until every reader has let go of interval *i* - 2, whose last line is 4i - 7. When the matching is well ahead, this wait sets the path time and not the matching, so the paths follow ``OUT_DELAY``. In the depth build the command reader is the last to let go. It reads only ``CMDQ_DEPTH`` = 4 words ahead of the command stream, so it reads the last path word of line *y* just after the release of line *y*, while the walker is about two lines ahead. At *W* = 128 the chain runs as follows, counted from the release of line 4i - 7.

.. list-table::
   :header-rows: 1

   * - step
     - cycles after the release
   * - command reader reads the last path word of line 4i - 7
     - 3
   * - csd_path's registered copy of the hold names line 4i - 6
     - 5
   * - interval build starts
     - 6
   * - build done, eight words at eight cycles each and three more
     - 73
   * - ``path_synth_avail`` names line 4i + 2
     - 75

Line 4i - 2, the first of the interval, is released five line periods after line 4i - 7, and its path is due at the walker's lead of W/2 + 64 = 128 cycles before that. Its path therefore comes 5P - 128 - 75 cycles before its deadline, 2,357 cycles at P = 512, whatever ``OUT_DELAY`` is, and the other lines of the interval have one to three line periods more. In ``make top-depth_late_path`` the frames at ``OUT_DELAY`` = 46 *P* and 41.4 *P* had exactly 2,357 cycles to spare, both at line 10, the first line of interval 3, which is the first interval to wait for a slot of its own frame. The chain above was printed from csd_path and csd_depth_out, with prints added for that run only. The frame at 36.8 *P* had 1,862 cycles to spare at line 18, because there the matching comes later than the slot and decides the path time. The margin depends on *P* and *W* only. Counted the same way at P = W + 64, which no allowed line period is below, it is still about 3.9 *P*, so the slot wait never makes a line late within the limits.

The read port carries only the line, so the buffer finds the slot itself. Lines 0 to 2 are read from the first-lines buffer. Any later line *y* belongs to interval (y + 2) >> 2, and it is read from interval slot 1 when that is the interval number in slot 1's tag, and from slot 0 otherwise. The two readers can be in different frames, one in the last intervals of a frame and the other at the start of the next, so no single flip bit per frame could tell the slot. The numbers never clash. The last two intervals of a frame with paths are numbered 3 or more, because such a frame has 16 lines or more, and beside them only intervals 1 and 2 of the next frame can be in flight, because its interval 3 takes the slot of interval 1 only after every reader has let go of it. For example, after a frame of 19 lines whose intervals 4 (lines 14 to 17) and 5 (line 18) are in slots 0 and 1, interval 1 of the next frame goes into slot 0 once every reader has passed line 17. A reader still at line 18 then reads slot 1 while the other one reads lines 3 to 5 of the new frame from slot 0. The bound checker asserts that every read of a line from 3 on matches exactly one interval slot.

After a frame closed early the next frame starts at once, and the window check of its line 0 can come as late as the due time of the last line of interval -2 (``interface.rst``, Output backpressure). A stream found outside there lets go of that interval only when it drops it, and interval 1 of the new frame waits for the slot. Until then the other stream takes lines 0 to 2 of the new frame from ``path_synth_next``, and interval 0 is built long before, because it waits only for line 2 of the closed frame. Interval 1 is first read for line 3. In a frame of *L* lines (16 or more) interval -2 ends at line *L* - 2 or earlier, but not before line 13. Line *L* - 2 enters at least 4 *P* before line 3 of the next frame, with line *L* - 1 between, and an earlier last line one *P* more for each line. The last line is due at its release time plus *W* - 1, or later when it still waits for the lines before it. csd_in drops a frame whose line 0 would wait more than 896 cycles (``interface.rst``, Frames closed early in a row), and every later line of the frame makes up at least *P* - *W* = 64 cycles of the wait. No wait is therefore left from line 14 on, and the at most 64 cycles left at line 13 are less than the line period that it gains. Line 3 is therefore due at least 4P - lead - W + 1 cycles after such a check, and 3P + W + 64 cycles after a check at the first rule's time. At P = W + 64 the later check leaves 3W + 257 - lead cycles, that is 162 for an eye at full size and W = 64 (lead 287), 2.5W + 193 for the disparity and command streams (353 at W = 64), and more in the test and layout builds, whose least line periods are far above W + 64. By our count from the RTL, the drop, the held stream's hold stepping over its dropped lines, csd_path's registered copy of the hold, the build of W/2 + 3 cycles and the registered marks take about W/2 + 15 cycles of these on either top. We read line 2 from the first-lines buffer for this reason, because from interval 1 it would have had 3P - lead - W + 1 cycles, only 34 for the eyes at full size and W = 64. Interval 2 needs the last interval of the frame before, which the check of line 2 settles, and it is first read for line 6, four line periods later.

The ring's 16 slots hold the 13 or so fine rows that the Y/C ring keeps in flight, and three more. A new base takes the slot of the base 16 before it, so base *i* + 15 shares a slot with base *i* - 1, the first base of interval *i*. Base *i* + 15 needs camera line 4i + 63, while interval *i* is built by the deadline of its first line. With ``OUT_DELAY`` within its maximum that deadline comes before camera line 4i + 48 starts, so the new base cannot start until at least 15 line periods after the interval is built. Above the maximum the build follows ``OUT_DELAY`` and the gap closes, first at the end of a frame, because the matching delivers the last bases of a frame soonest after their lines (about 8 *P* after the frame's last line at W = 128 and P = 512). The last base also fills the ring for the interval after the one whose base it overwrites, although the next base only comes with the next frame, so that interval is skipped first.

We therefore number the bases in start order, over ``FROW_W`` + 2 bits, which covers the frames whose bases can be in the ring, and keep the number of each frame's first base. An interval whose bases are in and whose buffer slot is free is built only while fewer than 16 bases from its first base on have started. Otherwise the ring is full, and the next base would take the slot of the interval's first base, possibly in the middle of the build. The interval is then skipped. csd_path counts one overrun, writes the interval's tag into its buffer slot as if it had been built, and goes on to the next interval. Bases start at least W cycles apart, one fused row each, and a build takes W/2 + 3 cycles, so a base that starts during a build always lands on a slot older than both of its bases. The fill compare is registered, and the decision waits for a cycle after one in which neither the base count, the interval, the frame being built nor the frame-end queue changed.

A skipped interval's lines are never reported available, except line 2 of a skipped interval 1, which is read from the first-lines buffer. The interval after it is built as usual, but ``path_synth_avail`` keeps the mark from before the skip until the renderer's hold has passed the skipped lines, which the renderer sends as late lines at their deadlines. The frame is not finished before that either. The hold passes a late line soon after its release time, which is at least ``P - W/2 - 64`` cycles before the deadline of the next line, so the mark comes back in time and only the skipped lines are late. The bound checker asserts that a build reads only slots that still hold its two bases, that no base starts in either slot while the build runs, and that no mark reports a skipped line before the hold has passed it. ``interface.rst`` gives what the streams send.

Eye rendering
-------------

Each eye generator (sections V.2 and V.3) has a virtual camera position *S* in units of 1/256, with -128 the left camera and 128 the right:

.. code-block:: text

    S1 = clamp(EYE_X - (EYE_DIST >> 1), -128, 128)      eye 0
    S2 = clamp(EYE_X + (EYE_DIST >> 1), -128, 128)      eye 1
    SHIFT = (DMAX * S + 128) >>> 8
    wl = 128 - S,  wr = 128 + S

A path point (l, r) projects to ``v = l * wl + r * wr`` (1/256 pixel). Virtual pixel *p* covers [256p - 128, 256p + 128), and it takes the first point of the path, in command order, with ``v >= 256p - 128``. This is the leftmost correspondence crossing the pixel, and one always exists, because no command moves *v* by more than a pixel. With ``cin`` the command that reached that point and ``cout`` the next one, the left weight is 256 when both are ML, 0 when both are MR, and ``wl`` otherwise (including the first and the last point). So inside ML and MR runs, which are occlusions or strong contractions, one camera only is used.

.. code-block:: text

    Y(p) = (WL * YL[l] + (256 - WL) * YR[r] + 128) >> 8

Output pixel *o* shows virtual pixel ``p = o - SHIFT``. Pixels with ``o < DMAX >> 1``, ``o >= W - (DMAX >> 1)``, or *p* outside [0, W - 1] are black (Y 64, C 512). Chroma follows the 4:2:2 grid of the output, Cb on even *o* and Cr on odd *o*. It uses the point and weight chosen for ``pe = max(0, p - (o & 1))`` and reads sample ``2 * (l >> 1) + (o & 1)`` of the left line and ``2 * (r >> 1) + (o & 1)`` of the right line, blended like Y.

Depth output
------------

csd_depth_out hands each line to its disparity walker as soon as the line's path is available, and at the latest ``W / 2 + 64`` cycles before the release time, the lead in ``interface.rst``. The walker takes two path commands per cycle, so a line of 2W - 2 commands needs W - 1 steps and a final step, and with the path reads at the line start the walker is busy for W + 5 cycles, which is less than the minimum line period of W + 64. It packs eight disparities to a word into a word FIFO of ``WORDQ_WORDS`` = W_MAX / 8 + 6 words, which the disparity stream reads one pixel per cycle from the release time. The walker stops when the FIFO has fewer than ``WALK_SLACK`` = 4 free words, so that the words still in its pipeline fit.

csd_depth_out reads no parameter set. Its line control and window check take each line's width, offset, map enable and ``OUT_DELAY`` from the settings that csd_in put into the line's metadata, so frames of different sizes can be in flight together in any number. The walker sends the line's settings with every map word, pads included, and csd_tstore's map writer takes the map enable, map page and frame size from there.

The lead is set by a path that opens with W - 1 MR commands. The walker then emits nothing for W/2 - 1 steps, and pixel 7 comes out of step W/2 + 3. When the path arrives at the deadline, the first word is written about W/2 + 13 cycles after it, or 51 cycles before the release time.

The FIFO depth is set by the seam between two lines at the minimum line period. When line *n* ends with W - 1 MR commands and line *n* + 1 starts with W - 1 MR commands, the walker crosses up to W - 1 steps without emitting a pixel, so it must have emitted the last ML pixels of line *n* about W + 13 cycles before the release of line *n* + 1. At P = W + 64 that is about 50 cycles after the release of line *n*, when fewer than 64 of its pixels have been sent, so the FIFO must hold nearly a whole line. A FIFO of half a line stalls the walker in the ML part of line *n*, and line *n* + 1 leaves late.

We size the FIFO so that it never stops a walker that starts every line at its deadline. In that schedule the FIFO peaks when a line starts with an ML run, emitted at two pixels a cycle, while the line before, which ends with an ML run, is still draining. At P = W + 64 the line before sends its last pixel just as the walker has emitted W - 1 pixels of the new line, so the peak is W/8 words and a partly sent word. A walker that stalls on a full FIFO is therefore ahead of that schedule, and no line leaves late because of the stall.

.. list-table::
   :header-rows: 1

   * - size
     - lead
     - minimum line period
     - word FIFO
     - walker per line
     - first word before release
     - FIFO peak
   * - test build, W = 256
     - 192
     - 320
     - 38 words
     - 261
     - 51
     - 31 words
   * - full size, W = 1920
     - 1,024
     - 1,984
     - 246 words of 72 bits
     - 1,925
     - 51
     - 239 words

The last three columns are measured by the ``seams`` phase of ``make test-depth_out``, the full size with ``DEPTH_OUT_DEFINE=`` and its own ``DEPTH_OUT_BUILD``. The phase alternates lines of ML then MR runs with lines of MR then ML runs at W = W_MAX and P = W + 64, each path arriving two cycles before its deadline, and checks that every line leaves exactly at its release time. The lead stays below one line period, because a longer lead would fill the descriptor FIFOs with lines waiting for release.

Frame parameter sets
--------------------

At each input start of frame, csd_csr copies the software registers into a parameter set, so a register written mid-frame takes effect at the next frame, exactly. The sets are reset by ``rst_n`` to the register reset values. While the register side is in reset, a start-of-frame copy repeats the previous frame's set instead of taking half-reset values.

Frames closed early can follow each other at any spacing, so the frame two on may start while the units still work on a frame, and one set per parity is not enough. csd_csr therefore keeps ``PSETS`` = 4 sets in slots, and csd_in chooses the slot of each frame at its start of frame. A new frame takes the first slot after the previous frame's that is held neither by the previous frame nor by one of the last two frames with 16 or more lines. At most three slots are held, so one of the three candidates is always free. Every transaction of the matching units carries the slot (``pset``) beside the frame parity, and a unit reads the set of the slot it works on. The parity keeps its other uses, frame boundaries and the prior and map buffers.

Two kinds of frame need their set for different times. A frame of fewer than 16 lines has no complete block-row, so the matching units never work on it, and csd_in, csd_lbuf and csd_interest are done with it before the next frame's start of frame. Its slot may be reused once the frame after it has ended. A frame with a complete block-row is worked on for some line periods after its end (about 7 *P* in csd_gmatch and up to 21 *P* in csd_lmatch, see `Schedule and budgets`_). Its slot is held until two more such frames have ended, and these are at least 16 line periods long each, so the slot is free 32 *P* after the frame's end at the earliest. csd_gmatch's bound checker asserts that no start of frame takes a slot that one of its block-rows still needs, and csd_lmatch and csd_dense drop a frame whose slot is taken back, which the schedule never lets happen.

The output units are not bounded this way. Many frames of one line each can follow a frame closed early, and all their lines wait for their release times, which lie up to 50 *P* after they entered. Each line therefore carries its own output settings (``csd_line_set_t``: width, height, ``OUT_DELAY``, ``DMAX``, ``OFFSET``, ``EYE_X``, ``EYE_DIST``, map enable and the page of the frame's map buffer). csd_in fills them from the frame's set when the line enters, they travel in csd_lbuf's metadata FIFO, and csd_synth and csd_depth_out read no parameter set. This costs 124 bits a line at full size before synthesis drops the fields that a build does not read (the eye fields in the depth build, the map fields in the eye build). csd_path takes a frame's width at its frame end for the same reason (see `Errors and overruns`_).

Statistics are counted per slot. csd_csr clears a slot's accumulator when a new frame takes the slot, and at the start of frame *n* + 2 it latches the accumulator of frame *n*'s slot into the ``STAT`` registers. Frame *n*'s events that come later still go to its own slot but are not latched again, and they never count toward another frame.

The measured registers live on the register side too. csd_csr copies csd_in's line period when csd_in flags a new measurement and the pipeline is not quiescing, and it computes ``OUT_DELAY_MAX`` and ``DELAY_OVER`` from that copy, so they survive ``rst_n`` alone and return to 0 with ``presetn``. ``FRAME_COUNT`` is kept there as well and restarts while the pipeline quiesces. ``CTRL`` map enable exists only where the top sets csd_csr's ``HAS_MAP`` parameter, which ``csd_depth_top`` does and ``csd_top`` does not.

Schedule and budgets
--------------------

Times are in line periods *P* after line 0 of the frame entered, at W = 1920 and P = 3,148 cycles.

.. list-table::
   :header-rows: 1

   * - step
     - worst case
   * - block-row *g* complete in csd_lbuf
     - 16g + 16
   * - global block-row *g* done
     - 16g + 23
   * - sparse rows 16g + 2, + 6, + 10, + 14 done
     - 16g + 26.5, 30, 33.5, 37
   * - dense row *r* (needs sparse row *r* + 12), then its base path
     - r + 37, r + 38
   * - eye line *y*, first line of its interval, needs base row *y* + 4
     - y + 42
   * - interval build (at least 0.6 P) and renderer pipeline
     - y + 43

The matchers' budgets are 7 P per block-row for csd_gmatch and 3.5 P per fine row for csd_lmatch, whose worst block (two windows in both directions, with tile contention) takes at most 180 cycles. For the banked Y/C ring of the test and layout builds that figure is not derived, and the fine rows are measured instead (see `Line memory`_). The limits of ``interface.rst`` rest on these budgets. The least ``OUT_DELAY`` of 46 P follows from the table, and the greatest from the Y/C ring of 52 lines, which keeps the reset value of 48 P (151,104 cycles) inside it. The term ``ceil(90 W / (7 LANES))`` of the least line period is the period at which a fine row of *W*/4 worst blocks of 180 cycles on ``LANES`` lanes fits into 3.5 P.

csd_lmatch starts fine row *j* only when csd_dense has released the sparse slot that row *j* overwrites, and only under the row start rule of `Local matcher storage`_. The wait is bounded, because csd_dense needs one line period per row against 3.5 for csd_lmatch, so an easy scene never overwrites rows that are still read.

csd_lmatch and csd_dense work on one frame at a time, in input order, and find a frame's parameters and state by its parameter set slot (``pset``), never by its parity. After frames closed early in a row, the frame two on has the parity of a frame whose last rows may still be matched, so anything kept per parity would be overwritten. csd_lmatch keeps the line count, first ``seq`` and frame end of each slot, cleared at the slot's next start of frame, and a queue of the frames that have started but are not yet matched. A frame that has ended with fewer than 16 lines gives no row and is dropped when it reaches the head of the queue. The next start of frame also takes its entry when it was the last one queued, so a run of one-line frames holds a single entry. A start of frame drops a waiting frame of its own slot as well, so the entries have different slots and four entries never overflow.

A frame keeps its slot until two more frames with a complete block-row have ended, which is at least 32 P after its own end. A frame closed after 16 *G'* + *k* lines has its last sparse row sent by 16 *G'* + 21 P after its line 0 in the worst case of the table above (see `Errors and overruns`_), and csd_dense finishes the frame within a few line periods of that, so both units are done with a frame long before its slot is handed out again. If csd_lmatch still matches a frame when its slot is taken, it gives up the rest of that frame, and csd_dense drops the frame too once its fill and median are idle.

The two units hand frames over through the free mark. Between frames csd_dense shows a mark that is not valid, with row 2, and the first beat of row 0 of any frame starts its next frame. csd_lmatch sends rows 0 and 1 of a new frame only to that mark, and from the first beat of the frame on only to a valid mark of the frame's parity. Before that first beat, a valid mark still belongs to the frame that csd_dense is finishing, which can have the new frame's parity. For example, after a frame closed at 30 lines (parity 0), one of 4 lines and a whole frame (parity 0), the whole frame's row 0 can be ready in csd_lmatch while csd_dense still runs the median of the first frame's last rows under a mark of parity 0 and row 6. The whole frame's row 0 waits until csd_dense shows the mark between frames. csd_dense keeps each slot's frame end and takes the bottom row of the frame in work from it, or from ``FRAME_H`` of the frame's set until the end has come. ``csd_dense_chk`` asserts the mark against csd_dense's frame state and that no beat of another slot arrives while a frame is in work, and ``csd_lmatch_chk`` asserts the hand-over rule and that the queue never holds a slot twice or the slot being matched. ``make test-lmatch`` and ``make test-csd_dense`` send the short frames, the next start of frame and, in ``make test-lmatch``, its block-row 0 before a cut frame's last rows, and ``make test-csd_dense`` also drops a frame whose slot is taken.

Line memory
-----------

csd_lbuf writes every camera pair into two rings, and a line is announced on ``lbuf_all_line`` once its last word has gone to both. The Y/C ring keeps ``YC_LINES`` = 52 lines of 8-pixel Y/C words for csd_lmatch's five-row luma tiles and the renderer's words, in ``YC_BANKS`` single-port RAMs per camera as described below. The decimated ring keeps ``DEC_LINES`` = 32 lines of 8-pixel decimated words for csd_gmatch's eight-row tiles, each line in the slot given by the low bits of its ``seq``, in banked RAMs as described below. A four-line window of decimated left luma feeds csd_interest. A ring of *n* lines holds the line being written and the *n* - 1 lines before it, and a line start that leaves a reader's hold *n* or more lines behind is an overrun. The announcement carries only the frame, line and ``seq`` of the line (``csd_line_seq_t``), which is all its readers use.

The writer always gets its Y/C bank, a renderer word comes next (the two eyes alternate when they ask for one bank), and a luma tile is granted only when none of its five banks is being written or asked for by a renderer port. The arbiters of both rings see each port through its request register (``csd_lbuf_skid``), which keeps a refused request and asks again with it in every following cycle, so a refused request is retried in the same cycles as one that its reader holds at the port. Consecutive lines take consecutive slots, so two lines of the ring share a bank exactly when their ``seq`` values lie a multiple of ``YC_BANKS`` apart. The grants compare the requested ``seq`` values with each other and with the line of the word being written in this way, on their low bits, which is exact for lines inside the ring. Each Y/C slot keeps the low ``seq`` bits of its line as a tag, and the granted reads find their slots, and so their banks, by tag alongside the grant, so a line outside the ring reads no RAM and returns zeros.

Y/C slot *s* of a camera is kept in bank *s* mod ``YC_BANKS``, at word address (*s* / ``YC_BANKS``) *L* + *w* for its word *w*. The line stride *L* is ``YC_WORDS_MAX``, rounded up to a power of two when a bank holds more than one line. In the test and layout builds ``YC_BANKS`` is 5 and the ring has 55 slots, 11 lines to a bank. The five rows of a tile are five consecutive slots, so they lie in the five banks and a tile is still read in one cycle. The holds and the overrun check still count the ring as 52 lines. The three slots more make the slot count a multiple of five, and they still hold the lines 52 to 54 behind the line being written. Each slot therefore also keeps a flag that is cleared once the line 51 after its line has been written whole, which is when a slot's tag moves on at full size, and a read that finds its line only in a slot without the flag reads no RAM and returns zeros. A renderer that reads such a line after an overrun thus gets the same zeros at every build size, where at full size the slot has already been written again. Such a word comes with ``lbuf_synth_rd_miss`` set alongside its ``rvalid``. The eye carries the flag through its word FIFO, blend and pixel queue, sends the pixels of such words black and sets ``tuser[1]`` from the first of them, so an overrun marks only the eye that read too late. The renderer's hold is that of the eye further behind, so its overrun is counted but does not mark the line metadata, which both eyes share. Overruns of the tile and decimated holds still mark it, as does the renderer's hold in the depth build, where it guards the metadata. ``make test-csd_lbuf`` reads lines 52 to 54 back while the renderer's hold is lost and expects zeros. At full size every line keeps a RAM of its own (``YC_BANKS`` = 52, one line to a bank), because five banks would not leave csd_lmatch enough tile cycles, as follows.

With five banks a tile needs every bank, so it waits in every cycle in which the writer writes a Y/C word or a renderer port asks for one. Both cameras count, because every tile beat carries a strip word of one camera and a reference word of the other. The writer takes *W*/8 cycles a line period. A renderer port asks for *W*/8 words a line (csd_synth's fetch), one in eight cycles on average while the line is sent. During a run of ML or MR commands it can ask more often, and an eye that catches up after its sink held it off sends its lines back to back, one every *W* cycles. A port refused a bank loses it to the writer or to the other eye, which then reads. While both eyes run on time, the tile port therefore loses at most 5 *W*/8 cycles a line period. csd_lmatch takes at most 16 tile words a block (two windows in both directions), 4 *W* cycles in a fine row, which has 3.5 *P*. The ring is banked only where both fit into a fine row at the least line period, 4 *W* + 3.5 (5 *W*/8) <= 3.5 *P*, which ``csd_lbuf`` works out from ``W_MAX`` and ``LANES``:

.. list-table::
   :header-rows: 1

   * - build
     - W, LANES, least P
     - tile words a fine row, at most
     - tile cycles lost, at most
     - 3.5 P
     - Y/C banks
   * - test
     - 256, 4, 823
     - 1,024
     - 560
     - 2,880.5
     - 5 (55 slots)
   * - layout
     - 640, 2, 4,115
     - 2,560
     - 1,400
     - 14,402.5
     - 5 (55 slots)
   * - full
     - 1920, 8, 3,086
     - 7,680
     - 4,200
     - 10,801
     - 52, one per line

This sum is necessary, but it does not bound a single block. A lane fetches the right-to-left window of a block only after the block's left-to-right pass, so every cycle in which that fill is refused lengthens the block. Nor does the sum hold while an eye catches up. After a hold of 4 *P* at the test build's least line period, an eye's lines leave up to 2,725 cycles late (``make top-stress_catchup``). The eye then needs about 2,725 *W* / (*P* - *W*) = 1,230 cycles to catch up, and its two ports ask for a word about every fourth cycle meanwhile. We have no bound for one pass under these conditions, so for the banked ring we do not derive the 180-cycle worst block of `Schedule and budgets`_ and measure the fine rows instead. ``make top-stress_catchup`` runs W = 256 at the least line period of 823 cycles, with two windows on 67.6% of the local blocks, while both eyes are held off for 4 *P* in every 7.25 *P* and catch up after each hold. A row 4g starts after its global block-row and its last line, and it took at most 2.44 *P* from the later of the two to its last sparse beat. Every group of rows 4g to 4g + 3 took at most 7.41 *P* from its global block-row, and no sparse row came closer than 7.54 *P* to the schedule table. The test fails when a row 4g takes more than 3.5 *P* (2,880.5 cycles) or a group more than 14 *P*. At the layout size the two lanes need only 17.8% of the tile port's cycles, so the margin there is large.

The renderer loses a bank to the writer at most one cycle in eight, and to the other eye when both ask for one bank. An eye that reads a line behind the ring after an overrun still takes part in the grants, so it can win such a meeting without reading any RAM. ``csd_lbuf_chk`` derives the slot of every line inside the ring from the slot being written and asserts that every Y/C write, granted word and granted tile row of such a line uses bank *s* mod ``YC_BANKS`` at the address above, and that no bank has two clients in a cycle. ``make test-csd_lbuf`` predicts every Y/C grant with the bank rule, the writer included, and models the request registers to predict every port's ``gnt``.

In the banked ring of the test and layout builds, each Y/C bank of a camera (one ``csd_ram_sp``, five 2048x39 macros at the layout size) has registers of its own in ``csd_lbuf_ycbank``, which are placed beside the bank's macros. The writer's word, its address in the bank and the write enable are copied into the registers of their bank in the cycle the word is formed, and the RAM writes them in the next cycle. That is the cycle in which the grants see the write through the writer's central registers, so the RAM sees the same accesses in the same cycles as with one central write register. A read register takes the RAM's read data in the cycle after each read of its bank, and the tile rows and renderer words are selected from the read registers, in ``csd_lbuf_ycbank`` as well, by one-hot selects that follow the grant by two cycles. With the read registers in front of the select, the banked ring has no output registers after it, and the data comes ``LBUF_RD_LAT`` = 2 cycles after the grant, as from the other rings. A read register is loaded by whichever client reads its bank, so the data at a port is defined only in the cycle of its ``rvalid``, which is when every reader takes it. The decimated ring keeps its output registers after the select, because its small macros sit next to the central logic. The Y/C ring at full size and the luma ring of the depth build keep them too, and one write register serves all banks of a camera. Every line has a RAM of its own there, so a copy per bank would cost 52 or 28 word registers per camera.

The enables of the bank registers run on a reset of their own, made for each bank by two flops (``csd_lbuf_rst``) that are cleared by ``rst_n`` and released two cycles after it. We keep the assertion asynchronous, so that a bank stops writing with the rest of the unit, and retime only the release, so that the reset port's net reaches these few flops and a flop drives the reset of each bank. The late release is harmless because no Y/C word can be formed in the first eight cycles after ``rst_n`` rises and no line has been announced, so no bank is written or read in those two cycles. The other control flops of the unit keep ``rst_n``, and the data registers have no reset, as elsewhere in the design.

Decimated slot *s* of a camera is kept in bank *s* mod ``DEC_BANKS``, at word address (*s* / ``DEC_BANKS``) ``DEC_LINE_WORDS`` + *w* for its word *w*, where ``DEC_LINE_WORDS`` is ``DEC_WORDS_MAX`` rounded up to a power of two. The eight rows of a tile are eight consecutive slots, so they lie in eight different banks and a tile is read in one cycle. A bank holds ``DEC_RAM_LINES`` lines, four, or two when four would not fit in the 256 words of a 256x32 macro.

.. list-table::
   :header-rows: 1

   * - array
     - full size (W_MAX 1920)
     - layout (W_MAX 640)
   * - decimated ring, per camera
     - 16 banks of 2 lines of 128 words (120 used), 256 x 64 bits, 32 macros 256x32
     - 8 banks of 4 lines of 64 words (40 used), 256 x 64 bits, 16 macros 256x32
   * - Y/C ring, per camera
     - 52 RAMs of 240 x 160 bits, 260 macros 256x32
     - 5 banks of 11 lines of 128 words (80 used), 1,408 x 160 bits, 25 macros 2048x39
   * - luma ring of the depth build, per camera
     - 28 RAMs of 240 x 64 bits, 56 macros 256x32
     - 28 RAMs of 80 x 64 bits, 56 macros 256x32
   * - interest window
     - 2 RAMs of 480 x 32 bits, 2 macros 2048x39
     - 2 RAMs of 160 x 32 bits, 2 macros 256x32

The writer and a tile can meet on one bank. A decimated word is formed once every 16 pixel pairs, so words come at least 16 cycles apart, also across a line end because W is a multiple of 32. A word whose bank is used by a tile granted in the same cycle waits in a one-word buffer and is written in the next cycle in which no granted tile uses that bank. Once it has waited ``2 WORD_PIX - 2`` = 14 cycles it is due, and a tile that needs its bank is refused for that cycle. A word is therefore written at most 15 cycles after it came, before the next word can come, so one word of buffer is enough at every line period, the minimum one included. Because the buffered word can belong to a line that has just been announced, a tile is refused as well while the buffered or arriving word belongs to one of its eight lines, so a tile never reads a word before it is written.

A word becomes due only after csd_gmatch has been granted its bank in 15 consecutive cycles, and csd_gmatch needs one tile word per eight columns that it feeds, with at most four words ahead. A due word costs the tile port one cycle in 16 at most. Even if csd_gmatch were limited by tile reads alone, that would turn the 18,139 cycles per block-row measured at full size (``make test-gmatch-full``) into at most 19,349, against the budget of 22,036. In ``top-smoke``, ``top-backpressure``, ``top-min_delay`` and ``top-cut_short``, counted with a print added to the checker for that run only, csd_gmatch was granted at most four cycles in a row, 93 decimated words waited in the buffer, none became due and no tile was refused, so the grants were those of a ring with one RAM per line. The bound checker counts the words owed to the decimated RAMs apart from the buffer. It asserts that a word arrives at most once per 16 cycles and never while the buffer is full, and that it goes to the bank of its slot and is written within 15 cycles. It also asserts that no bank has two clients in a cycle and that a tile is refused only for the two reasons above. ``make test-csd_lbuf`` predicts every decimated grant with the same rule, and asks for a tile in every cycle of eight lines, where every one of the 128 decimated words takes one cycle from the tile port.

The line metadata FIFO (``META_DEPTH`` = 64 entries of ``csd_line_meta_t``, 3,840 bits at the layout size and 3,968 at full size) stays in flops. It is below the 4,096 bits from which ``csd_ram_sp`` uses a macro at both sizes. The 64x256 macro that a 64-entry RAM would take is 1,556 um² (33.25 by 46.8 um in its LEF), against 1,120 um² for 3,840 flops of 0.2916 um², and the FIFO's head register, loaded in the cycle of a push or pop, would need a prefetch stage in front of a one-port RAM.

The depth build renders nothing from the Y/C ring, and csd_lmatch reads only ``L = Y >> 2`` from it. Its csd_lbuf (parameter ``LUMA_ONLY``) therefore keeps 8-bit luma without chroma, has no renderer word ports, and keeps only ``LUMA_LINES`` = 28 lines. The hold of csd_lmatch is line 4j of the last fine row *j* it started and moves only when the next row starts, so under the schedule above it lags most while row 4g + 3 (held at line 16g + 12) waits for global block-row g + 1, done at 16g + 39, when line 16g + 39 starts 27 lines after the held line. The line metadata for release stays in its own ``META_DEPTH`` = 64 entry FIFO, more than the largest ``OUT_DELAY`` in lines plus 2 (``50 P - W - 64`` cycles is under 50 lines). csd_lbuf checks the renderer's hold against 52 lines in both builds. In the depth build that hold is csd_depth_out's, and it names the oldest line whose metadata is still in the FIFO, because csd_depth_out reads nothing else from csd_lbuf. Holding the lines not yet sent instead would count a stream held within its window as an overrun once 52 camera lines had passed. A stream within its window is at most 57 lines behind the newest camera line, because at the check of line *c* + 4 it must have finished line *c* - 1, and that check comes less than 50 *P* after camera line *c* + 4 started. csd_depth_out's queue keeps the 16 oldest of these lines, so at most 41 wait in the FIFO, and neither the 52-line check nor the 64 entries are reached. The luma ring holds 860,160 bits at full size and 286,720 at ``W_MAX`` = 640, against 3,993,600 and 1,331,200 for the Y/C ring.

Line memory layout
------------------

At the layout size csd_lbuf has 84 macros: the Y/C ring's 50 2048x39 macros (five banks of five macros per camera), the decimated ring's 32 256x32 macros and two 256x32 macros for the interest window. It synthesizes to 60,500 cells (``make synth-csd_lbuf SYN_SIZE=layout``), more than the 40,000 cells of one hardened block, so the hierarchical layout builds it from blocks along its modules:

.. list-table::
   :header-rows: 1

   * - block
     - contents
     - cells in synthesis
     - macros
   * - ``csd_lbuf_ycbank``, hardened once and placed for each camera
     - one camera's five Y/C banks with their write copies, read registers and local resets, and the selects of its tile rows and renderer words
     - 7,362
     - 25 of 2048x39
   * - ``csd_lbuf_decbank``
     - the decimated ring's RAMs of both cameras, its write buffer, row select and tile registers
     - 10,951
     - 32 of 256x32
   * - ``csd_lbuf`` around them
     - writer, interest window, Y/C grants and tags, decimated tile grant, metadata FIFO and overrun checks
     - 34,484
     - 2 of 256x32

The first two counts come from the flow's synthesis of each block alone (``make pnr-synth-<block>``). The flow cannot synthesize csd_lbuf itself before its blocks are hardened, so the last count comes from ``make synth-lbuf-blocks``, which synthesizes the unit with the blocks as black boxes. That leaves 5,516 cells to the limit, but the flow's synthesis counts more cells than this one (10,951 against 8,952 for the decimated block), so the margin will be smaller in the flow.

``csd_lbuf_ycbank`` takes the sizes of the banked ring as its parameter defaults, and ``csd_lbuf_ycring`` instantiates it without overrides when the ring is banked. The block hardened alone is therefore the netlist placed for both cameras, and nothing in it depends on the camera. An elaboration check in ``csd_lbuf_ycring`` stops a build whose banked ring would need other sizes. The full-size ring and the luma ring of the depth build pass their own sizes, because they are not hardened.

The decimated tile grant is made in ``csd_lbuf_decring``, outside the block with the RAMs, from the request, the buffer registers of ``csd_lbuf_decbank`` and the writer's registers. The tile request thus never enters a block and comes back out as its grant, and the port's ``gnt`` leaves from the port's request register (see `Registered boundaries`_). Every path across a block boundary starts or ends at a register or RAM input next to it, as follows (``make ports-csd_lbuf_ycbank`` and ``make ports-csd_lbuf_decbank`` list the logic on the blocks' side):

.. list-table::
   :header-rows: 1

   * - crossing
     - starts at
     - ends at
   * - Y/C word writes
     - the writer's word and slot registers, through the bank decode
     - the write copies in ``csd_lbuf_ycbank``
   * - granted Y/C reads
     - the tile and word request ports of csd_lbuf or their request registers, through the grants and tag lookup
     - the RAM inputs behind the bank's 2:1 address select, and the bank's read flag
   * - Y/C read selects
     - the select registers of the grants in ``csd_lbuf_ycring``
     - the select registers in ``csd_lbuf_ycbank``
   * - Y/C read data
     - the read and select registers in ``csd_lbuf_ycbank``, through the one-hot selects
     - the tile and word ports of csd_lbuf, without logic
   * - decimated word writes
     - the writer's registers
     - the write buffer and, through its select, the RAM inputs in ``csd_lbuf_decbank``
   * - decimated tile grant and address
     - the tile request port of csd_lbuf or its request register, through the grant
     - the RAM inputs behind the bank's address select, and the write buffer
   * - write buffer state
     - the buffer registers in ``csd_lbuf_decbank``
     - the request register of the tile port, through the grant
   * - decimated tiles
     - the tile registers in ``csd_lbuf_decbank``
     - the tile port of csd_lbuf, without logic

Three block outputs are read only by ``csd_lbuf_chk``: each Y/C bank's write flag and address (``bank_wr``, ``bank_addr``) and the decimated bank clients (``ram_use``). They are left open in synthesis. ``bank_addr`` and ``ram_use`` are not registered, so ``make ports-<block>`` lists them with logic, and the blocks' constraints make them false paths.

Both blocks have constraint files of their own (``constraint.sdc`` in the block's folder), which take the unit constraints and then move the arrival of the granted reads. In ``make synth-csd_lbuf SYN_SIZE=layout`` the Y/C read enables and addresses leave the grants and tag lookup about 60% into the cycle, and the decimated grant about 47%, against the 30% that a port facing a register is given. The blocks therefore see these inputs at 60% and 50% of the period, and the long wires from their top edges down to the outer RAMs are sized for that. The Y/C rows and words and the decimated tiles cross csd_lbuf to its ports without a register, so they leave the blocks with 40% of the period outside, 10% for the wiring in csd_lbuf and the usual 30% beyond its ports.

``syn/pnr/csd_top/csd_lbuf/macro_place.tcl`` places the blocks on a die of 639.36 by 594.432 um. The Y/C block (261.504 by 529.92 um) keeps the bank arrangement of the flat floorplan below, with three rows of nine macro columns. The columns are paired with their pins facing a 12.5 um channel that holds the bank's registers. Bank *b* < 4 takes pair *b*, and bank 4 the last column and the free top places of pairs 3 and 2. A leaf block routes up to M5, which crosses the macros only vertically, so every pin of the Y/C block is on its top edge. Camera 0's block stands at the left and camera 1's, mirrored, at the right, so bank 4 of each lies next to the centre. A band of about 56 um above both holds the Y/C grants and tags and the wiring from the blocks' rows and words to the unit's ports. The decimated block (86.4 by 368.64 um) has two columns of eight macros per camera, one per bank and word half, facing a 20.4 um channel with that camera's buffer, row select and tile registers, and its pins are on its top and bottom edges. It sits in the 107 um strip between the Y/C blocks, below the two window macros, with the writer, tags and metadata FIFO around it. Every block and macro origin is a multiple of 0.576 um. ``make pnr-floorplan-csd_lbuf_ycbank`` and ``make pnr-floorplan-csd_lbuf_decbank`` place the macros and the power grid of both blocks. ``csd_lbuf_decbank`` is hardened, and ``csd_lbuf_ycbank`` has not finished its layout (``known_issues.rst``). The floorplan of csd_lbuf itself needs the blocks' abstracts, and it has run only once, outside the make targets, on stand-in abstracts written from the two leaf floorplans with their pins placed, where the flow's synthesis of csd_lbuf, the five macros and the power grid went through without warnings.

Like every parent, csd_lbuf leaves the sources of its blocks out of the flow's file list (``syn/pnr/common.mk``), so that the flow reads them from their abstracts alone. From the sources the Verilog frontend gives every block instance the block's localparams and genvars as parameters (``bank`` and ``cam`` among them), and the flow's hierarchy check stops on the first of them before ``syn/pnr/block_params.tcl`` can remove them.

The flat layout of the whole unit (``make pnr-csd_lbuf``) keeps its own floorplan. ``syn/pnr/csd_lbuf_macros.tcl`` places the 84 macros by bank, and ``syn/pnr/csd_lbuf.mk`` sets a die of 594 by 524 um around them. The flow's own floorplan, sized from a utilization, is 688 um square.

Camera 0's Y/C banks fill the left half of the core and camera 1's the mirror image on the right, each in three rows of nine columns. Every pin of a 2048x39 macro lies on one long edge, so the columns are paired with their pins facing a 12 um channel, where the bank's registers sit, and the backs of neighbouring pairs touch. Bank *b* < 4 takes column pair *b*, three macros in its left column and two in its right one. Bank 4 takes the column next to the centre and the free top places of the two pairs nearest to it, so that the bank with the odd shape is the one closest to the central logic. A strip of about 98 um in the middle holds the decimated ring (one column of eight macros for each camera and word half, facing each other across an 8 um channel), the two window macros above camera 0's decimated ring, and the writer, grants, tags and metadata FIFO.

Output backpressure
-------------------

Both output units hold their line metadata in a queue of ``LINEQ_DEPTH`` = 16 lines that the two streams read with their own pointers, and a line retires once it has been sent or dropped on both. The window of ``interface.rst`` is checked by a separate pointer that walks this queue in line order. For the first line of each interval it adds the frame's ``OUT_DELAY`` to the timestamp and subtracts the stream's lead and *W* + 64. It then reads the due time of the last line that must be finished from the queue, and when that comes later, it takes it as the check time instead. A line that has already retired is finished on both streams and sets no limit. The pointer waits for the check time and then compares every stream's finished pointer with the line. Other lines take the same steps without the wait, so the walk takes at most six cycles a line, while line starts are at least *W* + 64 cycles apart. The compare is registered and the finished pointer moves in the cycle after the last beat is taken, so a line whose last beat goes in the cycle of the check counts as finished. An eye of csd_synth reports a finished line from a register, one cycle later, and the check adds that report to the eye's finished pointer to keep the same rule. The drop reaches the eye two cycles after the check cycle, too late to stop a line whose first beat the eye presents in the cycle after the check or the one after that, and such a line is not the line being sent at the check. The same holds for the release stage of a csd_depth_out stream. Both units therefore tell their streams of the check cycle a cycle ahead, with the last line that must be finished, and the release descriptors of csd_depth_out carry the line's ``seq`` for this. In the check cycle and the next a stream starts no line at or before that line, and in the next cycle it also starts none while that line's last beat is being taken. A stream within its window never meets either condition, so its lines keep their times.

A held stream that catches up sends its lines back to back, and the first line that does not wait can be released in the cycle after the line before has left. Its first beat must then be in the stream's output buffer in that cycle. The command reader of csd_depth_out keeps at most ``CMDQ_DEPTH`` = 4 words ahead of the stream, so it starts the reads of the next line in the cycle of the last read of the line before, with no idle cycle between lines. The ``cmd-close`` and ``disp-close`` phases of ``make test-depth_out`` hold one sink for one line at *W* = 128 and for two lines at *W* = 64, so that the held lines end from three cycles before to one cycle after the next release, and every line that does not wait must be presented at its release time.

Both units keep a due time for each queued line. It is worked out in three steps after the line is queued, as the later of the release time plus *W* - 1 and the due time of the line before plus *W*. A line 0 that enters less than *W* cycles after a line cut by ``tuser[0]`` waits for that line on a ready sink, and frames of one line cut this way build the wait up from frame to frame. Pushes into the queue are at least two cycles apart, so the due time of the line before is ready in time. csd_depth_out checks its command stream against the same due times, although a command line has only *W*/16 beats and never waits on a ready sink, because the window of ``interface.rst`` is defined with *W* for every stream. With the release time plus *W* - 1 alone, checks in ``make test-synth`` (phase 8, second run) found both eyes of ready sinks outside their windows, and the ``cut-chain`` phase of ``make test-depth_out`` found the ready disparity stream outside at the check of line 0 two frames after a frame of one line. In that phase (*W* = 64, *P* = *W* + 64) a frame is cut by ``tuser[0]`` after 58 pixels of its line 27 and two frames of one line follow, each cut the same way, so three disparity lines 0 in a row wait for the line before, and every line must leave.

Each line carries its window as the number of lines back to the last line that must be finished, worked out when the line is queued:

.. list-table::
   :header-rows: 1

   * - line *y*
     - lines back
   * - 0
     - 1 plus the lines of the last interval of the frame before, ``min(n, ((n + 1) & 3) + 1)`` for a frame of *n* lines
   * - 2
     - 3
   * - 6, 10, 14, ...
     - 5
   * - any other
     - none, not checked

A stream is outside its window when at least that many lines before the checked one are unfinished, or when it is still finishing a line from an earlier drop that lies at or before the last line that must be finished. The finished pointer cannot show that line, because the lines dropped after it count as finished at once, so its ``seq`` is kept aside. A stream found outside again while it still sends that line keeps the ``seq`` it has, and it keeps the flag that says the line has counted its overrun, so a line whose black or zero beats began before the second drop counts one overrun in all. On an eye this happens at the check of the last interval of a frame closed early, because the next frame's line 0 is queued by then and has already ended the eye's skip. The second test looks for the line from *W* + 64 cycles before the deadline of the checked line on, which is when the check comes unless it waits for a line still due. A stream that ends its tail during that wait would take up line 0 of the next frame with less than its lead left, so it is outside at the check and drops that frame too. In a run of one-line frames the early time of the next line 0 can pass while the check of the line 0 before still waits, and the tail can end in that wait. Each stream and each eye therefore keeps the ``seq`` and end cycle of its last tail until it sends a line whole, and every check counts the tail as unfinished when it ended after that check's own early time. In csd_depth_out the line control also holds a line 0 until every check before it has been made. A check that finds a stream outside gives up every line handed to it, and a line 0 handed ahead of that check would go with it although its own check keeps it. An eye cannot hold its line 0 in this way, because in a run of one-line frames the check of a line 0 can wait for a line of the frame before until after the deadline of the next line 0. Instead, when a drop finds that the eye has already taken the first line 0 after the checked line, the eye gives it up with the rest, its control pointer goes back to it, and it takes it again once its stages are empty. That line and the lines after it count no overrun. The eye's path hold does not go back with it, because the walker may have passed that line 0 and csd_path would count a hold that moves back as a new frame. When both eyes had taken the line 0 of more than one short frame after the checked line, the hold is then several frames ahead of the eye that goes back. Those frames lie in the queue behind the checked line, so each has fewer than 16 lines and no path. No mark carries the number of a frame before the hold's, so the eye sends those lines black as late lines and reads no path that csd_path may have given up. ``csd_synth_chk`` allows the eye to lag the hold by more than a frame only after it has taken a line 0 again, and asserts that it takes no path of a frame behind the hold. A line whose last beat goes in one of the two cycles after the check was being sent at the check, but it ends before the drop reaches the eye or the release stage of a csd_depth_out stream. The eye or stream keeps it as a tail that has ended, with the cycle of its last beat, so the later checks judge it as the rule does. In the take-up run bench of ``make test-depth_out`` (*W* = 64, *P* = *W* + 64) the disparity sink holds line 17 of a frame closed after 19 lines until it ends one or two cycles after the check of the next frame's line 0, which waits for line 17 to be due. The check of the second one-line frame's line 0 must then find the stream outside, because its early time lies before that end. After a frame whose last interval is one line, cut *g* cycles into that line, the check comes *P* + *g* - *W* + 1 cycles before the release time of line 0, for example 67 cycles at *P* = *W* + 64 and *g* = 2. Phase 9 of ``make test-synth`` (line 0 150 cycles after the cut line) and the take-up bench of ``make test-depth_out`` (20 cycles) end the tail during that wait in one run and after the check in another, at *W* = 256. In a third run the tail starts its black beats before the check and ends after it, on eye 0 and on the command stream, whose four-word queue leaves most of a held line to zeros. Phase 10 of ``make test-synth`` repeats the first run with the line 0 20 cycles after the cut line and csd_path's marks modelled as csd_path gives them. The ready eye sends that line 0 at its release time there, and with the mark of the next frame (``path_synth_next``) tied off it sent it black as a late line. Phase 11 (*W* = 64, *P* = *W* + 64) follows a frame closed after 19 lines with a frame of one line 40 cycles after line 18 and a whole frame 40 or 150 cycles after that line. Eye 0 is held in line 16 and let go so that it ends that line from two cycles before to two cycles after the check of the one-line frame's line 0, which waits for line 17. When the last beat goes in the cycle of the check, the eye is outside with no line in flight and within at the next check, and it sends the whole frame after the one-line frame. With the 40-cycle gap that check comes 46 cycles after the deadline of the line 0 that the eye takes again. Between two checks a stream within its window can leave up to eight lines unfinished, and the line checked next must be queued too, so the queue holds 16 lines.

When the check finds a stream outside, the stream gives up every line it has taken from the queue, and its stages are emptied for ``ABORT_CYCLES`` (20 cycles in csd_synth, which covers the 16 pending columns of the fetch, and 12 in csd_depth_out, which covers a descriptor FIFO of eight). Path reads and camera word reads already taken by csd_lbuf are received and thrown away in that time. The line being sent is finished from the stream's output buffer (the pixel queue of an eye, the disparity word FIFO, or the command word FIFO), which is counted after the blend or walker pipeline has drained into it. Its remaining beats come from that buffer and then black or zero, and the buffer is emptied before the stream starts another line. The stream counts one overrun for every line it gave up that had not started, one for the line being sent if a black or zero beat was loaded, and one for every line it skips later, all paid to csd_csr at one event a cycle.

A drop of the disparity stream stops the walker in the middle of its line. csd_tstore has queued the words of the map burst being written ahead of the burst's job, so the walker completes that burst with zero words, one a cycle, up to its sixteenth word or the line's last word. These words never carry ``last``, and the map writer ends a burst at the line's last word, which it finds from the line's width, so a line counts as written only when the walker finished it. A line cut this way keeps its frame from raising MAP_DONE. The lines whose last word the walker sent before the drop stay in the map whole, whether the stream sends them or not, unless one of their bursts found no room in the queue or was lost to an AXI reset (see `AXI reset`_). ``make test-depth_out`` checks these words at W = 128, 224 and 256, with a line cut in its only burst, in the first of two, in a full last burst and in a short one.

The padding takes longest when the cut comes just after the first word of a burst. The walker then sends 15 zero words, one a cycle, the first of them in the cycle after the emptying starts (a cycle later when a walked word leaves in that cycle), so the walker closes the burst at most 16 cycles after the emptying starts. csd_tstore has reserved room for the whole burst at its first word, so it takes the zero words at that rate, the last of them from csd_depth_out's output register at most 17 cycles after the emptying starts. The walker takes no new line until the last zero word has been sent, so the words of its next line never follow an open burst. Its next line is the first line 0 after the checked line (see below), which reaches it at the end of the emptying, so the walker starts it at most 4 cycles later. After a late check that line 0 can be due a few cycles after the check, and the walker then starts it up to 17 cycles after its deadline. That is well inside the margin of the slowest path, whose first word is written 51 cycles before the release time when the walker starts at the deadline (see `Depth output`_), so the line still leaves at its release time. The walker bench of ``make test-depth_out`` cuts a line after the first word of its only burst (W = 128) and of its second burst (W = 256), offers the next line as soon as the emptying ends, and checks the 15 zero words, their spacing, and that the next line is taken only after the last of them. In both cases the last zero word leaves 15 cycles after the emptying starts and the next line is taken in the cycle after it.

From then on the stream skips queued lines up to the first line 0 after the checked line. An eye skips with its own control pointer, one line a cycle, as soon as a line is queued. In csd_depth_out the two streams share one line control, which hands each line only to the streams that are not dropping and does not wait for a dropping stream's descriptor FIFOs. A line is dropped there when the line control reaches it, once its path is available or at its deadline. A stream's drop therefore ends only when the line control hands on the next line 0, and after a frame of late lines that comes at the frame's last deadline, which can be after the check of the next frame's line 0. When that check finds the dropping stream outside again, for example because it is still finishing its line from the drop, the skip is extended to the first line 0 after the newly checked line, with no new emptying because the stream holds no line. If the line control hands the first line 0 to that stream in the cycle of the check, the stream starts a new drop instead, which gives that line up. Every descriptor FIFO of csd_depth_out holds 8 lines, because a stream held off within its window can still have seven lines queued behind the one it is sending when the other stream is handed the next one. While a stream's stages are emptied (13 cycles, one more than ``ABORT_CYCLES``), the only line it can be handed is the first line 0 after the checked line, which ends its drop. The line control hands that line on to the other stream at once and parks it for the emptied stream in a register of that stream, which pushes it into the stream's descriptor FIFOs in the first cycle after the emptying. The stream's next line waits for that push, but it never comes that early. It is either line 1, which enters a line period after line 0, or the next frame's line 0, which the line control holds until the check of the parked line 0. That check needs a line after the one the dropping check needed, and due times grow by at least *W* from line to line, so it comes at least *W* cycles after the drop. A check that comes late after a frame closed early (``interface.rst``) can come a few cycles before that line 0 is due, and the other stream still gets the line at its deadline, as a late line exactly when its path is not available then. A stream found outside again while a line is parked for it gives that line up with the lines in its FIFOs and counts its overrun.

A third bench of ``make test-depth_out`` runs this case at W = W_MAX (256 in the test build) with lines exactly *W* + 64 cycles apart and ``OUT_DELAY`` 46 *P*. In each of six frames the disparity sink stops inside line 5 until after the check of line 10, so the walker stalls just after the first word of line 6's second burst and pads 15 zero words, and the path of line 9 comes between 3 cycles before and 2 cycles after its deadline. Line 9 is handed in the cycle of the check at the latest, and in the last frame line 10's path comes during the emptying and line 10 is handed to the command stream at once, with no cycle of waiting. At full size line 6 has 240 words and is padded to the end of its second burst all the same. Every command line and every disparity line up to line 5 leaves at its release time, the disparity stream counts 10 overruns a frame, and the walker sends lines 0 to 5 to the map whole and line 6 cut.

The late-check bench of ``make test-depth_out`` runs a check that comes 3 cycles before the next line 0 is due, at W = W_MAX, *P* = *W* + 64 and ``OUT_DELAY`` 46 *P*, beside a twin unit whose sinks are both ready. A frame closed after 19 lines is followed by two frames of one line, and the check of the second one's line 0 waits for the last line of the first frame. With the command sink held across that check, the next line 0's path comes 4 cycles after its deadline, and the disparity stream must match its twin in every cycle. With the disparity sink held, the stream is found outside there only by the tail it ended after an earlier drop, its walker is cut just after the first word of a map burst, and it must send the next two frames at their release times while the command stream matches its twin, once with that line 0's path on time and once 4 cycles after its deadline. Every line 0 path in the bench opens with W - 1 MR commands.

While a stream drops lines, empties its stages or finishes a line, its path hold is the line after the last one it took or skipped, and so is an eye's camera hold. The path hold thus steps through every line the stream drops, and csd_path sees every frame that has lines even when both streams drop a frame whole. The hold rests on the next line 0 when the skip ends, which is also where the stream's walker starts, so it never moves back within a frame. In csd_depth_out a stream that is dropped takes the line control's need at once, and with lines of the stream still queued in its descriptor FIFO that need can lie frames ahead of the line the stream had reached. csd_depth_out therefore numbers its frames like csd_synth (see below) and keeps the parity and first ``seq`` of each numbered frame. Its published hold enters one frame a cycle, at line 0, while the need lies at or past the start of the frame after the next, and it never moves back within a frame. For example, when the command stream is dropped on line 18 of a frame closed after 19 lines with its need already at line 0 of the frame after a run of two one-line frames, the hold shows line 0 of each one-line frame for a cycle before it reaches the need. csd_depth_out reads no camera line, and its hold on csd_lbuf is a metadata hold, which names the oldest line whose metadata is still in csd_lbuf's FIFO (see `Line memory`_).

csd_path counts the renderer's frames by the frame number that the hold carries, so csd_synth's path hold must enter every frame that has lines, one number at a time. The eye further behind can jump over frames, when it drops lines that it has taken, or when it walks a frame of one line that was marked last after the eye had taken the line before it. The hold then goes from just past the end of one frame to line 0 of the frame two on. csd_synth therefore numbers the frames of its queued lines, each line 0 starting a new one, and every eye's need carries the number of its frame. The published hold steps one frame a cycle through line 0 of each frame it passes, and only into a frame whose line 0 is queued. Until then a hold past the newest frame's last line rests just past that line, as after a frame whose last line was not marked. The parity of every numbered frame is kept, and the hold takes it from there, because a frame without lines (closed at a line start) takes no number and leaves the frames on either side of it with one parity. When the two eyes differ only in that mark, the eye behind needs nothing more of its frame, and the hold stays a frame ahead of it.

Each mark carries a frame number (``num``, five bits) in the output unit's own numbering, which counts the frames with lines, each line 0 starting a new one. The path hold carries the number of its own frame, and csd_path gives both marks in that numbering (see below). An eye takes a line as available only from a mark with the line's number and parity, so a mark of an older frame with the same parity never covers it, and a line two or more frames past the hold is taken as soon as a mark names its frame. In phase 8 of ``make test-synth`` a frame of 24 lines is followed by frames of one line 30 and 60 cycles apart, and eye 0 reaches line 0 of the frame two on while both walkers are still on line 23. The mark then still names the 24-line frame, which has the parity of that line 0, and the number keeps the eye from taking it, so the line 0, which has no path, leaves black as a late line. The testbench counted 52 cycles in which an eye waited on a line while a mark of its parity named another frame.

The window check, the drops and the 16-line queues cost area, which the synthesis figures of ``implementation.rst`` include.

Errors and overruns
-------------------

A frame cut short by missing lines is estimated over its complete block-rows only, *G'* = floor(lines / 16) and *J'* = 4 *G'*. Lines from 4(J' - 1) + 2 down copy base J' - 1, only the lines that entered leave, and with *G'* = 0 they leave black. Such a frame is marked bad anyway.

csd_path finishes frames strictly in input order. It queues the frame ends from csd_in and takes the line count and width of the frame being built from the oldest of them, or from the parameter set of its slot until the end has come. The width is kept with the frame end, because the slot can be given to a later frame while the frame is still being built. A frame of 16 lines or more takes a queue entry of its own. Frames of fewer lines have no base, and a run of them between two longer frames shares one entry, which keeps the parity flip over the run, the number of its frames with lines, and the parity and line count of the last of them. For example, a frame of 30 lines, ten frames of one line and a whole frame take three entries. Every frame with bases waits for the renderer's hold to reach it before the builder moves on. A run has no path, so it is finished as soon as the hold is in the frame before it or inside it, and without a hold after reset. Such an early finish keeps the mark and the interval slot tags of the frame before, which the hold may still be in, so that frame stays marked and its slots stay held while the frame after the run is built beside it. For example, after a frame closed at 19 lines and two frames of one line, the next whole frame's first interval is built while a held stream still reads line 17 of the closed frame, and the stream that is ready takes that frame's line 0 from ``path_synth_next`` (``make top-depth_cut_late_line0``). A hold that rests past the end of the frame before counts as having caught up with the build only when no early run lies between them. The lines of a frame with *G'* = 0 are never available, so they leave as late lines, black and with ``tuser[1]``.

The queue has eight entries. A frame with a complete block-row is finished once the renderer is in its last interval, which within the ``OUT_DELAY`` limit is less than 44 *P* after its end, and such frames end at least 16 line periods apart. At most three of them wait at once, and the runs between and after them take four entries more. Far above the ``OUT_DELAY`` limit more frames with a complete block-row can wait, and the bound checker asserts that no frame end comes while the queue is full.

The bases of a frame are kept in a queue of four entries, one per frame with bases, pushed when its row 0 starts and popped when the frame is finished. An entry holds the frame's parity and slot, its first ring slot, the number of its first base and its count of finished bases. The frame being built has bases when the oldest entry has its parity and the frame is not a run, and it has none when the oldest entry has the other parity or its line count gives no complete block-row. Matching by parity is enough, because frames without a complete block-row never take the oldest entry, and the bases of a frame with one come before those of every later frame. A frame's row 0 starts at least 16 line periods after its line 0, and the frame is finished by the release of its last lines, so with ``OUT_DELAY`` within its limit at most three frames keep their bases at once, whatever the short frames between them. The bound checker asserts that no row 0 starts while four entries are kept.

While the renderer holds a finished frame, ``path_synth_next`` names the frame being built beside the held mark, once that frame has a build of its own. That is the next frame, or after an early run the frame after the run. Each eye of csd_synth and each port of csd_depth_out takes a line as available when either mark covers it, so a stream can go on into the next frame while the other one still holds the finished frame. After a ``tuser[0]`` in mid-line, the next frame's line 0 starts less than a line after the cut line, so its path is due (W/2 + 64 cycles before its release) before the command reader has read the cut line's last path word. For example, at *W* = 96 a frame cut in line 17 after 43 pixels has its line 17 released 43 cycles before the next frame's line 0, whose path is therefore due 69 cycles before the release of line 17.

Once the renderer has let go of a finished frame, ``path_synth_avail`` names the next frame with line 0 (an empty mark). Without this step the frame after next, which has the parity of the finished frame, would find the finished frame's mark and read its paths. This matters after every cut frame, because a cut frame's end, and with *G'* > 0 its last bases, come only when csd_in closes the frame, at the next start of frame or after the wait for a left line (see below). By then the renderer may have left the cut frame's lines late and wait on line 0 of the next frame. For example, after a frame of 64 lines (parity 0) and one cut at 5 lines (parity 1), the mark goes from (0, 64) to (1, 0) once the hold leaves the first frame, to (0, 0) when the short frame is finished, and to (0, 3) once the first interval of the next frame is built.

csd_path numbers the frames that have lines, over 8 bits, both in the builder and by following the hold, whose count moves on by the change of the number the hold carries. A run moves the builder's number on by the run's count. The release of an interval buffer slot, the end of a frame or run and the hold-over of a finished frame's mark compare these numbers, not parities. An interval slot's tag keeps its frame's number, and the hold is compared with that number. The tags of frames before the one being finished are dropped at a finish behind the hold, but not at an early run's finish. The hold can be from the frame before an early run, one more frame than the run's count behind the build, to many frames ahead, inside a run or after the renderer has left a cut frame's lines late and entered the next frame before the cut frame's bases came. Fewer than 128 frames with lines lie between the hold and the input, because each has a line, and the hold never lags the newest line by more than csd_lbuf's metadata FIFO (``META_DEPTH`` = 64 lines) and the renderer's line queue of 16, so 8 bits are enough. While the hold is past the frame being built, ``path_synth_avail`` names the hold's frame with line 0. The marks leave in the output unit's numbering. csd_path registers the difference between the number that the hold carries and its own count of the hold, and adds it to the number of each mark on the way out. The count follows the hold's number, so the difference stays as it was at the first hold after reset. A frame with no complete line at all is never held, so it does not wait and takes no number, but it still flips the parity of the marks.

The bound checker asserts these frame-end rules in every simulation:

- Frames are finished in input order, the builder runs at most two frames ahead of the hold, or one more than the count of an early run while the hold is before it, and the hold runs more than one frame ahead of the builder only inside a run. No frame end comes while the queue is full.
- Interval 0 copies base 0, an interval at or below the last base copies the last base (also in a frame cut after its first block-row, such as one of 20 lines with *J'* = 4), and every other interval *i* lies between bases *i* - 1 and *i*.
- An interval never makes lines past the frame's end available, and the last interval makes all of them available.
- A frame with bases is finished after its last interval, with every line available, and a frame finished without bases has built nothing.
- An interval slot is rebuilt only after the renderer has left its lines, and every line that a mark reports has been built for the frame that its number names. Within one numbered frame the available lines never move back.
- ``path_synth_next`` names only built lines of the frame being built. An empty mark may still name the frame before for one cycle after an early run.
- No row 0 starts while four frames keep their bases, and every base ends in the newest of them.

``make formal`` proves part of them without a bound on csd_path at *W* = 32 and *H* of 16 or 32 lines. The proof keeps csd_path whole but reduces the base builder to its row events and the interval buffer to nothing, since the path words do not steer the frame-end logic, and it sets the frame numbers to 4 bits. Its harness follows every frame by a true number modulo 8 at the input, in the base rows, in the builder and in the renderer's hold, keeps a copy of the first frame and the frame count of every frame-end entry, and splits the rules into groups, each in a task of its own. ``order`` is proved by k-induction of depth 8 (smtbmc with Yices) and the other groups by PDR. ``make formal`` runs ``order``, ``lines`` and ``intervals``, each with a limit of 40 minutes, and ``make formal-csd_path_frame`` proves all three in 14 s of wall time. The open groups are in ``known_issues.rst``. Each group assumes the groups listed before it in the table below, which is sound because no group assumes one after it, and a group counts as proved only when the groups before it are proved too. The harness lets the inputs do most of what the rest of the chip can do. Frame ends alternate in parity and carry the lines that entered, at any spacing, and a frame with a complete block-row never ends while three such frames wait. A frame's rows come in order from row 0, row *j* only once block-row *j*/4 has entered, and row 0 only while at most two earlier frames with a complete block-row wait, as the schedule above keeps it. The hold is valid from reset, moves forward within a frame, enters a frame only once the frame has started, carries a number that moves on by one with each frame it enters, and runs more than one frame ahead of the builder only into the run at the head of the queue. The input stays at most three frames ahead of the builder and of the hold, so that the numbers modulo 8 give every distance, and runs of up to three frames are covered. Every frame has at least one line, because a frame without lines right after a frame of one line is not seen by the hold (see ``known_issues.rst``).

PDR alone did not decide ``order``, so the group also asserts helper invariants that make it inductive, and the groups after it assume them like its other rules. The distances that the inputs keep at a frame end hold in every cycle, and every frame waiting to be built has between 1 and *H* lines. No entry reaches past the input, every frame of a run entry has fewer than 16 lines, and no two run entries are next to each other, because a short frame joins the run at the tail unless that run is finished in the same cycle. The harness's copy of the hold equals the registered hold. The registered number of the last frame of the head run equals the builder's number plus the run's count minus one whenever it is trusted, and after the first finish the number of the last finished frame is the builder's number minus one.

.. list-table::
   :header-rows: 1

   * - group
     - rules
     - state
   * - ``order``
     - frames finished in input order, every frame-end entry holding the frames after those of the entry before (a run only frames of fewer than 16 lines, with their count, parity flip and last line count), the numbers of the builder and of the hold equal to the true ones, and the builder at most two frames ahead of the hold and more than one behind it only inside a run
     - proved by k-induction of depth 8 in 13 s
   * - ``lines``
     - the line count of the frame being built taken from that frame's own end, or from the last frame of a run
     - proved with ``order`` assumed, in 8 s
   * - ``intervals``
     - the bases of every interval and the lines each interval makes available
     - proved with ``order`` assumed, in 8 s
   * - ``bases``
     - the rows of the frame being built against its bases flag, lemmas for the groups below
     - open
   * - ``finish``, ``no_bases``
     - the end of a frame with and without bases
     - open
   * - ``render``
     - the interval slots and the available lines against the renderer's hold
     - open

csd_in never sends part of a line. Each camera front pushes its beats into a skid FIFO, and the aligner pops both skids together, one pair a cycle. A camera line that is cut short is completed with black up to x = W - 1, one pair a cycle, while the other camera's pixels are kept, in three cases: a ``tlast`` before *W* pixels, a ``tuser[0]`` in mid-line, and a pause. The first black pixel goes into the pair formed in the cycle in which the aligner finds the ``tuser[0]`` or the stop entry at the head of the skid. csd_in counts the cycles in which neither camera front has taken a beat, and at 32 it pulses a pause to both fronts. A front whose line has had no ``tlast`` then pushes a stop entry, which carries no pixel, and its next beat starts a new line with its own timestamp. The aligner takes a stop entry in mid-line as the end of that camera's line, and while it discards the rest of a long line it takes the entry as that line's ``tlast``. The pause is 32 cycles so that the completion is over before the next line's pixels are needed. For a line cut after *k* pixels, the pause ends 32 cycles after the later camera's last pixel, the stop entry reaches the aligner within four more, and the black pairs take *W* - *k* cycles. That is less than the *W* - *k* + 64 cycles from the later camera's last pixel to its next line at the least line period, so the skids hold no more than the skew between the cameras, at any skew up to 64.

A push that finds 65 entries in a skid, and no pop in that cycle, overflows it. A skid has four more entries, which only a frame close uses. The start of a frame must reach the other units after the end of the frame before, and the end leaves csd_in four cycles after the last pair while a start leaves one cycle after the first pair. A line cut by a ``tuser[0]`` is completed first, the aligner closes the frame at the next line start, and it then waits three cycles (``drain_busy``) before it takes the next frame's first pair. The skids may go past 65 entries only in these four cycles. So the ``tuser[0]`` pixel waits in its skid for the *W* - *k* black pairs and four more cycles. When no more than 65 pixels of the new frame (the ``tuser[0]`` pixel and 64 more) have come by the end of the black pairs, they fill at most 69 entries by the time the new frame starts, and a 66th overflows the skid during the black pairs. The skew adds to this, because the earlier camera's skid also holds the pixels by which it leads. A frame whose new frame overflows the skids during the black pairs is closed by the overflow at that line start, with no error for missing lines.

csd_in also closes a frame that stops before *H* lines. It counts the cycles since the last left line start, and when they reach ``OUT_DELAY`` / 16 of the frame's parameter set (a shift, no divide) while the frame is open, the aligner closes the frame between lines with the error of missing lines, as at a ``tuser[0]``. A left line that started before that point has been taken whole by then, because the wait is far longer than a line. We chose the wait of ``interface.rst`` against the schedule above. A frame that stops after 16 *G'* + *k* lines, with *k* from 0 to 15, has its last line start at most 16 *G'* + 14 line periods after its line 0, so it is closed by 16 *G'* + 17.2. The sparse rows of its last complete block-row, *G'* - 1, are done by 16 *G'* + 21 in the worst case of the schedule, so the dense rows that wait for the end (those whose sparse row 12 lines below lies past the complete block-rows) can start once their own sparse rows are there, no later than in a whole frame. The first line that needs one of these bases, line 16 *G'* - 14, is due at 16 *G'* + 28. In ``top-cut_stop`` (*W* = 64, *H* = 32, *P* = 300, ``OUT_DELAY`` = 47 *P*) the frames that stop after 17, 24 and 31 lines leave every line equal to the model and none late, and so does ``top-depth_cut_stop`` on both streams.

A pause in mid-line is different, because the rest of the line may come as soon as the pause has ended it. Its pixels then wait in the skids while the cut line is completed, and the two lines leave csd_in with no idle cycle between them. In the top-level runs of such a pause, csd_interest was the only unit that needed idle cycles after a line. Its operator clamps the right edge by shifting in two more copies of the last column in the two cycles after it, and the next line's columns 0 and 1 can arrive in those cycles. They are parked in a start window of two columns and loaded into the operator's window once the flush is done. Neither column fires a centre, so every centre of both lines is computed, in order, and ``csd_interest_chk`` asserts this on the operator's output.

A skid overflow flushes both skids and drops both cameras until each sends ``tuser[0]``. Every entry carries a one-bit epoch, the overflow flips the epoch, and the aligner pops entries of the old epoch one a cycle. The cameras stay dropped until no entry of the old epoch is left in either skid, because a second overflow during the flush would flip the epoch back and make the first overflow's entries live again. The flush takes at most 69 cycles. The timestamp queue has 69 entries too, one for every entry of the left skid, so a left line start never finds it full and its entries leave with the flushed lines. When the overflow comes in mid-line, the aligner pads both cameras for the rest of that line, sends the line with its line close and its error flag, and closes the frame after it, so the frame counts the line in ``in_all_eof``. At a line start it closes the frame at once. Either way ``csd_in_chk`` asserts that a frame starts and ends only between whole lines, and that the pairs after a mid-line overflow are black.

csd_in drops a frame whole at its line 0 by two accounts, both kept in input time from the camera timestamps (``interface.rst``, Frames closed early in a row). ``busy_q`` is the output end *E* of the lines sent, and it gives the wait bound of 896 cycles. ``ring_q`` is the ring bound *R*, the earliest timestamp the next line may have so that no line starts less than 51 lines after a line that a ready eye has not yet sent. Each sent line adds one in-frame period to *R* and lifts it to *E*, so a term ages by *P* a line, as the next frame's lines will come. The step comes one cycle after ``line_done``, from a registered ``ring_q`` + *P*, so that ``busy_q`` already holds the new end and the compare follows one adder. The other terms of the limit, 50 *P* (three shifts and two adds), the clamp of ``OUT_DELAY`` to 50 *P* - *W* - 64 and the sum, take a register stage each, because *P* and the parameter set change at least a line before the next check. Only ``ring_q`` has to be current, and the next frame cannot be taken until three cycles after a close (``drain_busy``), by which time ``ring_limit_q`` holds the last step. The in-frame period comes from the timestamps of consecutive lines that csd_in sends in one frame, because ``LINE_PERIOD`` takes the spacing after a cut as well. Terms of lines that have already been overwritten are never taken out of *R*, so after a long frame closed early that followed a run of cuts, the bound can drop a frame that would have been safe. It never drops one in a run of lines *P* apart while ``OUT_DELAY`` is within its maximum. The depth build keeps the same bound, because its streams read no camera line but its output queue and csd_lbuf's metadata FIFO still hold the lines in flight.

csd_in learns that lines are missing only from the next ``tuser[0]`` or from the wait for a left line, both after the last line has left, so no line of a frame closed early carries the ``last`` flag, and the output units learn of the cut from the next frame's line 0 reaching their line queue. Both output units then take the line queued just before it as the frame's last. A unit counts the frame end when that line retires, or at once if the line has already retired, which happens when it left both streams before the next frame's line 0 reached the queue. While the line is still queued (in csd_depth_out also while it waits in the line control) and the new frame has the other parity, it is also marked last, so the path holds of both streams move on to the new frame. In csd_depth_out a line already handed to the walker and the command reader keeps its descriptors, and the hold then rests just past the cut frame's last line, which csd_path treats as letting go of a finished frame. No line is added, dropped or moved, so every line leaves at its own release time, and the map holds only the lines that entered. csd_depth_out relies on ``path_synth_avail`` not to report, while its hold is in a frame, the frame before as if it were the frame after. The two have the same parity, and after a short cut frame whose lines all leave late the line control reaches the next frame at once. csd_path's empty mark covers this once the hold has left the frame before.

The opposite case needs the mark numbers in csd_depth_out too. csd_path keeps reporting a finished frame while the hold is in it, and after a frame closed early the line control can reach the frame two on, which has the same parity, while a reader is still on the older frame's last line. For example, at *W* = 256 and *P* = *W* + 64 in the test build, a frame closed after 17 lines is followed by a frame of one line and then by another frame. The second frame's line 0 is handed at its deadline, *W* / 2 cycles after the release of the cut frame's last line, and a command sink that stops for 200 cycles from that release keeps the command reader on the cut frame for longer. Without the number the third frame's line 0 would be taken as available and its path read from the cut frame's buffer. csd_depth_out therefore keeps a mark number with every queued line, each line 0 starting a new frame as in csd_synth, and takes a line as available only from a mark with that number. Its published hold carries the number of the frame it names. The hold shows the need's parity and line while its frame number can already have stepped to the next frame, so a need with the other parity carries the next number at line 0, where it guesses the frame after a line marked last, and the number before at a later line, where it rests past the end of a frame closed early. The queue also numbers its frames for the published hold and the short-frame flags (five bits, enough for the 16 lines it holds). There a line 0 with the parity of the line queued before it follows a frame without lines, and its number goes up by two. A frame closed early with fewer than 16 lines has no path, so its lines are never taken as available, whatever the marks say. The queue learns that a frame is short when the next frame's line 0 arrives, and whole frames always have a multiple of 16 lines. The flag is registered and ready one cycle before the line control starts to wait on a line. Under ``make test-depth_out``, the phases ``burst-held``, ``burst-held-whole`` and ``burst-held-empty`` (a frame without lines between the cut frame and a whole frame) hold the command sink in this way, and the line control waits 925 to 1,061 cycles in all with a line two or more frames past the hold on seeds 1, 12 and 29. In its phase ``burst-next`` the bench shows the frame three on, by its own number, beside a held cut frame for 7,053 cycles while the line control waits at a frame of one line, and it counts the lines of that frame as available from that mark.

Cameras are never stalled, and backpressure enters only at the eye outputs. When a unit would overwrite data that its reader has not finished, the write goes ahead, the reader abandons that row (invalid blocks, black pixels), one ``overrun`` is counted and the frame is marked bad. Every unit restarts at the next start of frame.

AXI reset
---------

csd_tstore runs on the pipeline reset, except for its AXI channel logic, csd_tstore_axi, which runs on the synchronized ``aresetn``. From 3 cycles after ``aresetn`` falls until 6 cycles after it rises, the pipeline side sees ``axi_quiesce``. We call its first cycle the cut, and the AXI side is out of reset exactly when ``axi_quiesce`` is low. The AXI side's own reset comes 3 cycles after the cut and empties its job and data queues.

csd_tstore_axi sends the write bursts of both sources in one order on AW and W. The next burst is the oldest job of the source whose turn it is. A job is pushed only with its last word, so AW and W may both show the next burst at once, and it is committed to both channels at its first handshake on either. A burst committed by AW waits in a queue of 8 for its W beats, and one committed by a W beat waits in another queue of 8 for its AW, so either channel can run up to 8 bursts ahead of the other and neither waits for the other's ready. We keep the choice of source while the next burst is shown and not yet committed, because AXI4 does not let a master withdraw a shown ``AWVALID`` or ``WVALID``. A third queue of 8 holds the bursts whose W beats are done until their B responses, which come back in order on the single write ID.

Both writers, the prior writer and the map writer, push a burst's words into their source's data queue and the burst's job together with its last word. The W channel takes each job's beats from the head of that queue, so a job must follow exactly its own words. If it does not, every later burst of the source is written with the words of another burst, and the error persists until the next reset. A writer therefore decides at the first word of a burst whether the whole burst fits, and then takes or drops all of it. A burst dropped there cannot take back the bursts of its line already queued or written, so the map writer drops only from that burst to the end of the line. This holds for a line of any length, from the 4 words of *W* = 32, of which the 32-word queue holds several, to the 240 words of *W* = 1920. During the quiesce the writers take nothing and drop the burst they were in, because its first words went with the queues. The map writer finds a burst from the word index alone, as its bursts sit at multiples of 16 words in the line, so after the release it starts again at the first burst that begins. For example, a line of 32 words whose words 3 to 5 fall in the quiesce loses words 0 to 15 and writes words 16 to 31.

The prior writer keeps a failed flag, an open flag and the rows written per buffer, for the newest frame of the buffer's parity. Behind frames closed early, the frame two before may still be writing its last rows when that frame starts, so every write job carries the pset of its frame, and an answer or an overrun of another pset than the owner's changes nothing. A buffer is open from its frame's start of frame until the response to its last prior row, which comes after every other response of the frame because responses return in order. In each cycle of the quiesce, every open buffer is marked failed, and a buffer that is not open keeps its state. A frame whose prior was answered whole before the cut is therefore still the next frame's prior. For example, ``aresetn`` 4 line periods before the next start of frame, with the last row answered, costs the next frame nothing (``top-rst_axi_idle``).

The prior writer counts the words of a row and forms the row address at column 0. After a quiesce it drops every beat until the next column 0. Without that, a row whose column 0 fell in the quiesce would be written at the previous row's address, and for row 0 that is the other buffer, which the current frame is reading.

The map writer decides at the push whether a frame's map is whole, because the answers of one frame can come after the next frames of either parity have started. A frame starts with the word of line 0, index 0, taken while the AXI side is out of reset. Its map stays whole while its lines go out whole and in order, and none of its bursts finds no room or meets the quiesce. The job that ends line *H* - 1 of a map that is still whole is marked done, and the first job of every frame is marked first. The answers return in job order, so one failed flag is enough. A first answer sets it to its own error, every later answer adds its error, and a done answer without an error raises MAP_DONE when the flag is clear. The quiesce sets the flag and ends the whole map of the frame being written, and the writer ignores a response taken at the cut, so the cut is one cycle for lost bursts and for MAP_DONE alike. A frame in flight at the cut therefore raises no MAP_DONE, and the next frame starts clean. For example, a frame closed after 5 lines, a frame of 2 lines and a whole frame raise MAP_DONE once, for the whole frame and after its last answer, even when the answers of the first frame come after the whole frame's line 0 and one of them is an error (``make test-csd_tstore``).

Under ``rst_n`` alone csd_tstore_axi stays out of reset, while both writers are reset behind it. When ``pipe_quiesce`` rises, every job, word, burst and response in csd_tstore_axi belongs to the old pipeline. The AXI side drops the queued jobs, one a cycle. A legal ``rst_n`` of 8 cycles gives a quiesce of at least 11 cycles, which is more than the 8 jobs a queue can hold, so no old job is left at the release. The data queues hold up to 32 words each, and up to 8 committed bursts may still be waiting for their W beats, for example while the DRAM holds ``WREADY`` low. A burst shown on either channel must be finished on both, since the slave may already hold part of it. So the AXI side counts, for each queue, the entries that were there during the quiesce and works them off after the release too:

.. list-table::
   :header-rows: 1

   * - queue
     - old entries
   * - write data, per source
     - dropped one a cycle from the head, before any new word is sent. A word already shown on W keeps its place and goes out.
   * - bursts committed and still due on W, and a next burst shown on AW or W during the quiesce
     - every beat still to go is sent with zero strobes, and an AW still due is sent as queued
   * - write responses and read bursts
     - taken and not handed on

New words queue behind the old ones, so the writers see the old words in the queue count and find less room for a few cycles after the release. The dense rows and map lines of the new pipeline come many line periods later. Responses are dropped because the pipeline side that asked for them has been reset. A stale write response of the map writer would otherwise count a line of the new frame of that parity, and stale read beats would fill a row slot.

The checker of csd_tstore_axi counts, for each source, the words taken since the source's last job, and asserts that every job comes with its last word and claims exactly that many. The quiesce drops the open burst, so the count starts again there. The checker also follows the words claimed by the jobs since the last quiesce and asserts that the data queue holds exactly those, the words of the open burst and the old words still to drop, that no beat with strobes takes an old word unless it was shown before the quiesce, and that no job is left at the release.

The checker also keeps its own copies of the data queues, of the write bursts in the order of their first handshake and of the read jobs. The channel that reaches a burst first enters it there and the other is checked against it. It asserts the following:

- every beat with strobes carries the oldest word of its queue
- AW and W carry the same bursts in the same order, each with one source and one length, and ``WLAST`` ends each burst at its AW length
- W runs ahead of AW by exactly the bursts committed by a W beat and still due on AW, and neither channel runs more than 8 bursts ahead
- a burst of the new pipeline goes out with full strobes and with its own source's words
- every read beat and write response of the new pipeline is handed on exactly once, a read beat with the slot and index of its own job.

``make formal`` proves the same properties without a bound, at two-bit words and with four entries in each queue, without a pipeline reset and with a slave that takes AW and W in any order. Its cover task shows W finishing a burst before its AW and AW running two bursts ahead of W. There every word carries a mark that the solver may set on any one word of each source, and the harness checks that the marked word leaves after exactly the words pushed before it.

Unit interfaces
---------------

Units pass rows as valid-qualified packed structs from ``csd_pkg``, at most one beat per cycle, with no backpressure except where noted. Rows go in order, beats in column order, and ``last`` marks the final beat of a row. Event outputs (``csd_evt_t``) are one-cycle pulses, one count each, tagged with the parity and the parameter set slot of the frame they belong to. csd_in has two event sources, ``EVT_IN`` for overruns, frames closed by missing lines and left camera line errors, and ``EVT_IN_R`` for right camera line errors. Each camera errs at most once a cycle, and a frame closed by missing lines never shares a cycle with a left camera error, so every line error leaves as its own pulse in the cycle after it is found, with no queue that a burst could overflow. csd_tstore has one source for two kinds of overrun, the prior writer's and the map writer's. Each comes only at the first word of a burst, so two of a kind are at least four cycles apart, and a map overrun that meets a prior overrun is sent one cycle later. DRAM errors cannot be spread out like this, because read bursts of one beat can err in consecutive cycles, and so can write responses. csd_tstore therefore sends read errors on ``EVT_TSTORE`` and write response errors, of the prior and of the map, on a second source, ``EVT_TSTORE_W``.

.. list-table::
   :header-rows: 1

   * - interface
     - rule
   * - ``in_all_sof_valid``
     - pulses in the cycle before the first pixel pair of a frame, with the new frame's parity in ``in_all_sof_frame`` (0 for the first frame after ``rst_n``) and its slot in ``in_all_sof_pset``. csd_csr copies the registers into that slot in that cycle, and the new set is visible from the next cycle.
   * - ``in_lbuf_pix``
     - pixel pairs of each line, *x* from 0 to W - 1, ``eol`` at W - 1, also for a line cut by an input error or a skid overflow. ``in_lbuf_line`` follows the last pair of the line, not earlier, and a frame starts and ends only between lines.
   * - ``in_all_eof``
     - pulses once per frame after its last ``in_lbuf_line``, with the number of complete lines (*H*, or fewer for a truncated frame).
   * - ``in_all_now``
     - free-running cycle count, 0 after ``rst_n``. Line timestamps use it.
   * - ``lbuf_all_line``
     - pulses when a line is readable in every ring. ``seq`` counts lines across frames, wrapping at 2^16, and readers address lines by ``seq``. A frame's line *y* has ``seq = seq0 + y``.
   * - tile and word ports
     - ``gnt`` comes from a register in csd_lbuf, and a request is taken in every cycle in which ``req`` and ``gnt`` are both high. The reader keeps ``req`` and the address until its request is taken. The arbiter sees a taken request at once. If it refuses it, the request waits in the port's request register, ``gnt`` is low from the next cycle until the arbiter has granted it, and the arbiter sees the waiting request instead of the port. The data comes in order with ``rvalid``, exactly ``LBUF_RD_LAT`` cycles after the arbiter's grant, so ``LBUF_RD_LAT`` cycles or more after the take, and at most ``LBUF_RD_LAT`` + 1 reads of a port are out at once. The data is defined only in the cycle of ``rvalid``. Tile row *i* is line ``seq0 + i``, word *w* holds pixels 8w to 8w + 7 with pixel *i* in element *i*, and camera 0 is the left one. The reader clamps words to the line and replaces rows below the frame's last line.
   * - holds (``csd_hold_t``)
     - the reader may still address lines with ``seq`` at or after ``hold.seq``. Writing a line that would overwrite one of them is an overrun.
   * - ``lbuf_synth_meta``
     - FIFO of line metadata, one entry per line written, whose head waits in an output register with ``lbuf_synth_meta_valid``. The reader takes the head and pops it one cycle later with ``synth_lbuf_meta_pop`` from a register. The head still shows the taken entry in the cycle of the pop, so the reader takes nothing then, and the next entry shows from the cycle after the pop. The register and the FIFO hold ``META_DEPTH`` entries together.
   * - prior requests
     - a matcher pulses ``req`` with frame and fine row, at most one request outstanding. csd_tstore answers with *W*/4 beats (columns 0 to W/4 - 1), or with one beat that has ``none`` and ``last`` set when the row has no prior. csd_tstore registers each request and answers one at a time. It chooses the next answer in the cycle in which the last beat of the one before is at the port, which is the cycle after that beat has left the answer logic for the output register, or in any later cycle while it is idle. It chooses among the requests registered by then, csd_gmatch's first. The chosen answer's first beat is at the port 5 cycles after the choice (3 for the one beat of a row without prior), and its last beat W/4 + 4 cycles after it. A request pulsed in the cycle of a choice waits for the next one. csd_gmatch's first beat therefore comes at most ``W_MAX/4 + 9`` cycles after its ``req``. The longest wait is behind a csd_lmatch answer chosen in the cycle of the request, whose last beat and the next choice come W/4 + 4 cycles later, followed by 5 cycles for csd_gmatch's own answer. csd_lmatch's first beat comes at most ``W_MAX/4 + 10`` cycles after its ``req``. The longest wait is behind a csd_gmatch answer requested in the same cycle, because both requests are registered a cycle later and csd_gmatch's is chosen first (1 cycle, then W/4 + 4 for the csd_gmatch answer and 5 for csd_lmatch's own). For example, at W = 256 with both requests in cycle 0, csd_gmatch's answer is chosen in cycle 1 and its beats are at the port in cycles 6 to 69, so csd_lmatch's answer is chosen in cycle 69 and its first beat is at the port in cycle 74. No second csd_gmatch answer can go ahead of a waiting csd_lmatch request, because csd_gmatch pulses its next ``req`` 2 cycles after the last beat of its answer at the earliest, and csd_tstore chooses the csd_lmatch request in the cycle of that beat.
   * - ``gmatch_lmatch_gres``
     - one beat per global block of the block-row, in block order. ``lr`` and ``amb`` belong to left block ``block``. csd_lmatch keeps the four latest block-rows, with their frame's parity and slot (see `Local matcher storage`_).
   * - ``dense_lmatch_free``
     - csd_lmatch hands out a beat of sparse row *j* of frame *f* only in a cycle in which *j* is below ``row`` and either ``valid`` is clear and no beat of *f* has left yet, or ``valid`` is set, ``frame`` is *f* and a beat of *f* has left. The beat reaches csd_dense from a register in the next cycle. ``valid`` is clear, with ``row`` 2, only between frames, and the first beat of row 0 starts the next frame in csd_dense. Within a frame ``row`` never goes back, so the rule still holds when the beat arrives.
   * - path read port
     - ``rd_en`` with an address returns the word ``PATH_RD_LAT`` cycles later. ``path_synth_avail`` says that lines of ``frame`` below ``line`` are readable, and a frame without paths is reported with line 0. ``path_synth_next`` says the same of the frame after a finished frame that the renderer still holds. ``synth_path_hold`` says that the renderer still needs lines of ``frame`` from ``line`` on. Within a frame the hold's line never goes back, and the hold takes a value in every frame that has lines, because csd_path tells frames apart by these two rules.
   * - ``csr_all_params[p]``
     - the parameter set of the latest frame of parity *p*.

Registered boundaries
~~~~~~~~~~~~~~~~~~~~~

The layout build hardens each unit on its own and wires the tops from the hardened blocks. Every block is closed with ``syn/pnr/constraint.sdc``, which leaves 30% of the 2,353 ps period outside each port, and the top-level timing closes against the blocks' timing models. A path that crosses a top-level wire with logic on both sides must fit its two halves into the two blocks' port budgets. When one side is registered, the wire gets the 30% budget (706 ps) less the driving flop's clock-to-output, and the receiving block may use the remaining 1,647 ps inside. For example, csd_tstore's prior beats leave from flops and meet logic in csd_gmatch, so their top-level wire has at most 706 ps less the clock-to-output. We call a port registered when it is driven straight from a flop or from a RAM macro's read data, or when it goes straight into a flop's D input, through at most that flop's enable or clear gate. The table gives, per interface of ``csd_top`` and ``csd_depth_top``, which side is registered. It was worked out from the RTL and checked with ``make ports``, which builds a word-level Yosys netlist of each unit at the layout size, with the RAM macros as blackboxes, and traces the cells between every port and the nearest flops. "Logic" means that gates lie between the port and the flop.

.. list-table::
   :header-rows: 1

   * - interface
     - from, to
     - output side
     - input side
   * - ``in_lbuf_pix``, ``in_lbuf_line`` and their valids
     - csd_in, csd_lbuf
     - flops
     - flops
   * - ``in_all_sof_*``, ``in_all_eof*``
     - csd_in, every unit that counts frames
     - flops
     - logic
   * - ``in_all_now``, ``in_csr_period`` and its valid
     - csd_in, csd_synth, csd_depth_out and csd_csr
     - flops
     - logic
   * - ``csr_all_params``
     - csd_csr, every unit
     - flops
     - logic
   * - event ports (``*_csr_evt``), ``interest_csr_mask_on``
     - every unit, csd_csr
     - flops, except csd_dense, csd_path and csd_tstore
     - flops behind the quiesce clear (``evt_s1``), logic for the mask flag
   * - ``lbuf_all_line``, ``lbuf_interest_col``
     - csd_lbuf, readers
     - flops
     - logic
   * - tile and word requests (``*_lbuf_tile_req``, ``*_lbuf_tile_addr``)
     - csd_gmatch and csd_lmatch, csd_lbuf
     - flops
     - logic
   * - word requests (``synth_lbuf_rd_req``, ``synth_lbuf_rd_addr``)
     - csd_synth, csd_lbuf
     - flops
     - logic
   * - grants (``lbuf_*_gnt``)
     - csd_lbuf, its readers
     - flops (request registers)
     - logic
   * - tile and word data with ``rvalid``
     - csd_lbuf, its readers
     - flops, except a row select after the bank registers for the Y/C words and luma tiles of the banked ring
     - flops for the Y/C words, the luma tiles and their ``rvalid``, logic for the decimated tiles and the luma tiles' ``rvalid``
   * - holds (``*_lbuf_hold``)
     - readers, csd_lbuf
     - flops
     - one subtractor before a flop
   * - line metadata (``lbuf_synth_meta*``, ``synth_lbuf_meta_pop``)
     - csd_lbuf, csd_synth or csd_depth_out, both ways
     - flops (head register in csd_lbuf, pop register in the reader)
     - logic
   * - ``interest_gmatch_peak``, ``gmatch_lmatch_gres``, ``dense_path_fused``, ``dense_tstore_prior``
     - producer, consumer
     - flops
     - logic
   * - prior requests
     - csd_gmatch and csd_lmatch, csd_tstore
     - flops
     - logic for ``req``, flops for frame and row
   * - prior beats
     - csd_tstore, csd_gmatch and csd_lmatch
     - flops
     - logic
   * - sparse rows and ``dense_lmatch_free``
     - csd_lmatch and csd_dense, both ways
     - flops
     - logic
   * - path reads (``synth_path_rd_en``, ``synth_path_rd_addr``)
     - csd_synth or csd_depth_out, csd_path
     - flops
     - logic to the macro pins
   * - path read data
     - csd_path, csd_synth or csd_depth_out
     - logic (slot and lane select after the macros)
     - flops, and one mask gate in csd_depth_out's command stream
   * - ``path_synth_avail``, ``path_synth_next``, ``synth_path_hold``
     - csd_path and the renderer, both ways
     - flops
     - flops in csd_synth for both marks, logic otherwise
   * - DRAM map words (``depth_tstore_map*``)
     - csd_depth_out, csd_tstore
     - flops
     - logic
   * - resets and quiesce flags
     - the tops' ``csd_rst_sync``, every unit
     - flops
     - logic

``csr_all_params`` and ``in_all_now`` are broadcast registers. They fan out to every unit that reads them, and we count them as registered at the source, although the fan-out itself is a long wire that the top-level layout must buffer. The frame pulses of csd_in, the synchronized resets and csd_csr's mask flag are treated the same way. The tops contain no logic of their own between the units, only the synchronizers and constants: the map inputs of csd_tstore in ``csd_top`` and the word requests of the closed renderer ports in ``csd_depth_top``.

Four interfaces that would have logic on both sides are registered at their source. csd_dense drives ``dense_lmatch_free`` from a register that follows the next values of its frame state and fill counter, so the mark changes in the same cycle as they do. csd_lmatch registers its sparse beats on the way out, and they reach csd_dense a cycle after they leave the row buffer. csd_tstore registers its prior beats, which the prior latency under `Unit interfaces`_ includes. csd_depth_out registers the DRAM map words of its walker, one cycle after the walker sends them. csd_lmatch also registers its clamped tile word addresses along with the burst words they come from, so its tile request leaves from flops without a cycle more.

The camera word requests of csd_synth and the path reads of both renderers are registered too. Each eye issues its word requests from a register at the head of its request queue. The register is loaded when the queue holds a request and the word FIFO has room for the answer, and it keeps the request until csd_lbuf takes it, by the port rule of the tile and word ports above. The room is taken when the register is loaded. Every path reader (the walker of each eye, and the disparity walker and command reader of csd_depth_out) sends its enable and address from registers. csd_path returns the word ``PATH_RD_LAT`` = 1 cycle after the enable at its port, so a reader gets its word two cycles after it decides to read. An eye's walker reads one word ahead, which is enough because it takes 16 cycles to walk a word. The readers of csd_depth_out count a read in either cycle against the room in their word FIFOs.

The grants, the line metadata and the quiesce flags are registered as follows.

Every read port of csd_lbuf has a request register (``csd_lbuf_skid``) in front of its arbiter, in ``csd_lbuf_ycring`` for the luma tile and word ports and in ``csd_lbuf_decring`` for the decimated tiles, and the port's ``gnt`` is the register's ready flop. A request is taken in a cycle in which ``req`` and ``gnt`` are both high, and it reaches the arbiter in that cycle, so a request that wins at once is granted in the cycle of its request. A request that loses waits in the register and asks again in every following cycle, and ``gnt`` stays low until it wins. The readers step their bursts on the take, which they see from the flop, so a request is granted and retried in the same cycles as by an arbiter without the register. The one exception is an eye's drop, which lets a request taken in the drop's first cycle be read. Its word returns within the 20 cycles in which the drop empties the eye's word FIFOs, which take it. The data of a request that waited comes more than ``LBUF_RD_LAT`` cycles after its take. csd_gmatch and csd_lmatch therefore keep the tag of each taken read (direction and reference flag, or lane and word) in a FIFO of ``LBUF_RD_LAT`` + 2 entries until its data arrives. The eyes need no such FIFO, because each answer goes into the eye's word FIFO, whose room was taken with the request.

The line metadata leaves csd_lbuf from the output register in front of its FIFO (see the ``lbuf_synth_meta`` rule under `Unit interfaces`_). The register is loaded with the next entry, or with a new one directly when the FIFO is empty, so a line is still visible in the cycle after its push. Because the reader pops from a register a cycle after it takes the head, it takes at most one line in two cycles, while lines come at least *W* + 64 cycles apart. The register and a FIFO of ``META_DEPTH`` - 1 entries drop an entry only when both are full in the cycle of a push. The pop of the entry that makes room comes one cycle after the take, so at a full FIFO a line pushed in that cycle is dropped.

The banked Y/C ring selects the rows of a luma tile after its bank registers and drives the port from that select. csd_lmatch therefore registers each tile word with its tag as it arrives and shapes it in the next cycle, so each tile word reaches its lane one cycle after it arrives at csd_lmatch's port.

Each ``csd_rst_sync`` has three synchronizer stages and three lead stages, and the quiesce flag leaves from a flop that takes the OR of the second synchronizer stage and the second lead stage. That flop equals the OR of the last stages in every cycle, and it never samples the first, possibly metastable, stage. The reset comes 6 cycles after its input falls and leaves 6 cycles after it rises, and the quiesce starts 3 cycles after the fall and leads the reset by 3 cycles. Like the chains, the flop has no reset and holds an undefined value for 3 cycles of a running clock after power-up, which lies within the first 6 cycles, during which ``interface.rst`` asks the surrounding system to be in reset.

``eye_tready`` is registered on neither side of the eye's block boundary. The sink's ``tready`` reaches ``csd_synth_eye`` through ``csd_top`` and ``csd_synth`` without a register, and the eye's output stage uses it in the same cycle. A register slice with a registered ready in csd_synth would register the eye's side, and the eye could release every line one cycle earlier, so that the first beat still reaches the port exactly at its release time. The eye would then see the sink one cycle late, though, and could have handed up to two beats to the slice that the sink has not taken. The window check would then count a line as finished when its last beat enters the slice instead of when it is transferred, and a drop could find the first beat of the next line in the slice, which the eye would finish as the line being sent, where ``interface.rst`` drops that line. Both change the output backpressure rules at the edge of a check by one or two cycles, so such a slice needs the eye's line control and the window check to follow the beats through the slice, and the port is left as it is.

The ports that leave the tops are outside this rule, but we note their state. The camera data, the eye and stream outputs and the APB read data leave or enter through flops. The camera ``tvalid`` passes one gate, and ``tready`` is the synchronized pipeline reset. The sinks' ``tready``, the APB request and every AXI channel of csd_tstore_axi reach deeper logic.

Layout partition
----------------

The layout build is laid out hierarchically, because detailed routing on our machine needs about 22 GB at 85,000 cells and a block of more than about 60,000 cells does not route. We keep every hardened block under about 40,000 standard cells, route it alone, and place it as a macro in its parent. Each block has its own ``config.mk`` in a folder named after it inside its parent's folder, under ``syn/pnr/csd_top`` (for example ``syn/pnr/csd_top/csd_lmatch/csd_lmatch_half``), and the flow's ``BLOCKS`` list in the parent's config names them. ``make pnr`` hardens the leaf blocks first, then the units, and lays out ``csd_top`` last from the hardened units and its glue (the reset synchronizers).

.. list-table::
   :header-rows: 1

   * - block
     - placed in
     - copies
     - cells in synthesis
   * - ``csd_gmatch_cell``
     - ``csd_gmatch``
     - 32 (``GCELLS``)
     - 2,883
   * - ``csd_lmatch_half``
     - ``csd_lmatch``, two beside each lane
     - 4
     - 24,533
   * - ``csd_lmatch_lane``
     - ``csd_lmatch``
     - 2 (``LANES``)
     - 35,547 and twelve 64x28 RAMs
   * - ``csd_synth_eye``
     - ``csd_synth``
     - 2
     - 30,889 and one 64x256 RAM
   * - ``csd_lbuf_ycbank``
     - ``csd_lbuf``, one per camera
     - 2
     - 7,362 and 25 2048x39 RAMs
   * - ``csd_lbuf_decbank``
     - ``csd_lbuf``
     - 1
     - 10,951 and 32 256x32 RAMs
   * - every unit of ``csd_top``
     - ``csd_top``
     - 1 each
     - see the synthesis table of ``implementation.rst``

The cell counts come from the flow's own synthesis of each block alone (``make pnr-synth-<block>``). ``csd_lbuf`` is assembled from its Y/C and decimated RAM blocks, and the logic around them is 34,484 cells (``make synth-lbuf-blocks``, see `Line memory layout`_). A block that is placed more than once must be one netlist, so the constants of its position are inputs tied at the parent instead of parameters. The global matcher cell takes its position on ``array_cell_k``, the lane half takes ``cells_half_upper`` and the eye generator takes ``synth_eye_index``. The lane has no constant of its position, and the Y/C bank block holds nothing that depends on its camera, so it keeps its parameter defaults wherever it is hardened. Synthesis of a whole unit propagates the tied values as constants.

With only its halves hardened, ``csd_lmatch`` would be 91,686 cells in the flow's synthesis, and its two lanes are about three quarters of that. Each lane is therefore hardened once as ``csd_lmatch_lane`` (35,547 cells in ``make pnr-synth-csd_lmatch_lane``) and placed ``LANES`` times, with its two halves beside it in ``csd_lmatch`` rather than inside it, so that lane and halves are both leaf blocks and the levels and power grids of the other units apply. What is left at the top of ``csd_lmatch`` (tile port, dispatcher, prior store, row buffer and row control) is 20,972 cells including the six block instances and three RAMs, from the Yosys statistics of ``make pnr-synth-csd_lmatch BLOCKS= SYNTH_BLACKBOXES="csd_lmatch_half csd_lmatch_lane"``. That run needs no hardened blocks, but the flow cannot read its netlist, because without ``BLOCKS`` the parameters of the blackboxed instances stay (see ``syn/pnr/block_params.tcl``). ``make pnr-synth-csd_lmatch`` itself needs the abstracts of both blocks.

The lane's 32 cells are split into two halves of 16 (``csd_lmatch_half``). ``csd_lmatch_cells`` keeps the pass setup, the legal and range masks and the penalty ramps, and hands the halves these as registers. The halves sit beside their lane, so the lane has ports for them: the pass setup (``csd_lmatch_setup_t``), the lane's stream registers (``csd_lmatch_stream_t``) and the stage-9 winner and threshold (``csd_lmatch_test_t``) go out, and each half's candidate (``csd_lmatch_cand_t``) and close-rival flag come back. Each half reduces its cells to one candidate over the first two stages of the minimum tree (stages 7 and 8), ``csd_lmatch_cells`` takes the root and the threshold in stage 9, and each half then tests its own cells against that winner and returns one "close rival" flag in stage 10. It is one minimum tree split at its root, so the winner, the ties to the lower position and the latency are those of the whole tree. The search chain passes from the last register of the lower half into the upper half, or stream b enters there in two windows.

Every port of ``csd_gmatch_cell`` and ``csd_lmatch_half`` has a register directly behind it on at least one side, so each path across their boundaries starts or ends at a flop next to it. The cell's outputs are its token and running minimum registers, and its inputs come from the neighbouring cells' registers or the array's search and advance registers. The halves see only the lane's stream registers and the registers of ``csd_lmatch_cells``, and return registers.

Every output of ``csd_lmatch_lane`` leaves from a register, and every input is registered on one side or the other. ``make ports-csd_lmatch_lane`` traces the lane's side and ``make ports-blocks-csd_lmatch`` traces the side of ``csd_lmatch``, with the lanes and halves as blackboxes, for every pin of every block instance.

.. list-table::
   :header-rows: 1

   * - lane inputs
     - registered
   * - ``disp_lane_job_valid``, ``disp_lane_job``, ``prior_lane_sample``
     - in the lane (``lr_start_q``, ``lr_job_q``, ``rl_prior_q``)
   * - ``ctx``, ``tile_lane_ack``, ``tile_lane_fill_valid``, ``tile_lane_fill``, ``prior_lane_valid``, ``rowbuf_lane_ack``
     - in ``csd_lmatch`` (``ctx_q``, the tile port, the prior store and the row buffer)
   * - ``half_cells_cand_s8``, ``half_cells_close_s10``
     - in the halves

Four hand-offs between a lane and the rest of ``csd_lmatch`` are registered on one side, and none of the registers moves a cycle at the ports of ``csd_lmatch``. A run of ``make test-lmatch`` with the hand-offs unregistered took the same number of cycles in every frame and gave the same rows.

- A lane takes a job valid straight into ``lr_start_q``, which is the first setup cycle of its left-to-right slot, and the job into ``lr_job_q`` with the valid as enable. Its free and idle flags are registers set from the next state of its slots. In the cycle after a hand-off they still show the slot empty, so ``csd_lmatch`` masks both with a register of the job valids (``job_given_q``).
- The tile port acknowledges a fetch from a register, one cycle after it takes it, and ignores that lane's request in that cycle. The lane sends its request and fetch fields from registers loaded from the next state of its slots, and tells whose fetch was taken by the slot of the fetch that was on the port in the cycle before. The first fill word comes at least ``LBUF_RD_LAT`` + 2 cycles after the fetch is taken, so the late acknowledge costs nothing.
- The prior store does not acknowledge a lane. The lane keeps its request until the store's registered sample valid comes, and the store masks the request in that cycle.
- The row buffer acknowledges a lane's result from a register, one cycle after it takes it, and masks the lane's valid in that cycle. The lane treats its right-to-left slot as empty in the cycle of the acknowledge, which is the cycle in which an unregistered acknowledge would have emptied it. The lane's idle flag leaves out a result that waits at the row buffer, and ``csd_lmatch`` counts such a result from the lane's valid and the acknowledge.

Every output of ``csd_synth_eye`` leaves from a register. Its inputs are registered on one side or the other, as the table shows. ``make ports-csd_synth_eye`` lists the ports with logic on the eye's side, and the parent's side of each was read in ``csd_synth``.

.. list-table::
   :header-rows: 1

   * - eye inputs
     - registered
   * - ``in_all_now``, ``path_synth_avail``, ``synth_eye_index``
     - in the eye
   * - ``queue_eye_valid``, ``queue_eye_meta``, ``queue_eye_num``
     - in the eye
   * - ``lbuf_eye_rd_rvalid``, ``lbuf_eye_rd_data``, ``path_eye_rd_data``
     - in the eye
   * - ``queue_eye_drop``, ``queue_eye_abort``, ``queue_eye_need``, ``queue_eye_hold_init``, ``queue_eye_init_need``
     - in ``csd_synth`` (``drop_q``, ``abort_q``, ``take_need_q``, ``hold_init_q``, ``init_need_q``)
   * - ``lbuf_eye_rd_gnt``
     - in csd_lbuf (the port's request register), see "Registered boundaries"
   * - ``eye_tready``
     - on neither side, a chip port

Registering the eye's ports adds cycles in a few places. The eye sees the time one cycle late, so it releases a line when its own copy of ``in_all_now`` reaches the release time less 3. The path mark and the deadline compare are both one cycle later, so a path that comes in the cycle of the deadline is still in time and only the start of the walk moves by a cycle. The walk, the word requests and the returned words each take one more cycle as well, all within the renderer's lead, and every eye line still leaves exactly at its release time in ``top-min_delay``. The line control reads the output settings that a line carries one state after it takes the line's metadata, and it waits two cycles after each take, because ``csd_synth`` moves its queue pointer on the registered ``eye_queue_take`` and the new head reaches the eye's register a cycle after that. The line control then takes at most one line in 9 cycles, while lines come at least *W* + 64 cycles apart. A drop can start in the cycle in which the eye takes a line, before ``csd_synth`` has seen the take. That line then comes with ``abort_q`` and is counted as given up. The eye steps its request queue at once on the grant of csd_lbuf, which comes from the port's request register in csd_lbuf. ``eye_tready`` reaches the output stage, as a sink's ``tready`` reaches every stream of the tops (see above).

``csd_dense`` is hardened whole, as a unit of 31,524 cells in the flow's synthesis (``make pnr-synth-csd_dense``) with 32 RAM macros: two 256x32 macros for each of the two staging RAMs, three for each of the eight ring rows, and one 2048x39 macro for each row and hit RAM of the two buffers of ``csd_dense_fuse``. The macros take 23,379 of its 28,202 um2 of cells after global routing in ``make harden-csd_dense``, so its size is set by the macros and the channels to their pins rather than by its logic.

Every pin of these macros lies on one long edge. ``syn/pnr/csd_top/csd_dense/macro_place.tcl`` stands them in eleven columns, each one 2048x39 macro or four 256x32 macros high, on a die of 237.312 by 191.232 um. Columns stand in pairs whose pins face a channel of about 14 um, in which the logic that reads and writes them is placed, and back to back otherwise. From left to right come the staging RAMs, six columns of ring RAMs and the four fuse RAMs. Each of the two middle ring channels holds one 32-bit macro column of all eight ring rows, rows 0 to 3 on its left and 4 to 7 on its right, so the median finds every row of a bit in one channel. The third macro column holds only bits 64 to 75 of the 76-bit ring word and is split over the two outer ring channels. The row and hit RAMs of buffer 0 face the same channel, and those of buffer 1 face the channels on either side of it. Every origin is a multiple of 0.576 um. The flow's own macro placer would pack the RAMs side by side with their pins in the 4 um gaps between halos, on a die of 265.6 um square from the default 40% utilization, which detailed routing does not finish in the machine's memory (``implementation.rst``).

The ports of ``csd_dense`` are those of the unit, and each crossing has a register next to it on one side (`Registered boundaries`_). ``make ports-csd_dense`` lists the ports with logic on the side of ``csd_dense``.

.. list-table::
   :header-rows: 1

   * - ports of ``csd_dense``
     - registered
   * - ``dense_lmatch_free``, ``dense_path_fused_valid``, ``dense_path_fused``, ``dense_tstore_prior_valid``, ``dense_tstore_prior``
     - in ``csd_dense``
   * - ``dense_csr_evt``
     - in csd_csr (``evt_s1``), with logic from the frame bit, the fill counter and the sparse row inputs in ``csd_dense``
   * - ``lmatch_dense_sparse_valid``, ``lmatch_dense_sparse``
     - in csd_lmatch, which registers its sparse beats on the way out
   * - ``csr_all_params``
     - in csd_csr
   * - ``in_all_eof_valid``, ``in_all_eof``
     - in csd_in
   * - ``rst_n``
     - in ``csd_dense``

A leaf block routes on M2 to M5 with its power pins on M5, a unit routes up to M6 with its pins on M6, and ``csd_top`` routes up to M7. The flow's abstract of a block covers every layer that the block uses, so a parent reaches across its blocks one layer higher and keeps the lower layers for the channels between them. The power grids are ``syn/pnr/pdn_leaf.tcl``, ``pdn_unit.tcl`` and ``pdn_top.tcl``. Every block uses the unit constraints of ``syn/pnr/constraint.sdc``, which allow 30% of the period outside each port, and ``csd_top`` has its own ``syn/pnr/csd_top/constraint.sdc`` for the chip ports. A hardened block leaves one timing model per corner, and the parent reads each at its own corner.
