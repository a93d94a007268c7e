// Disparity paths: base paths per fused row, line paths per interval
//
// Fused rows become base paths in a ring of BASE_SLOTS slots. An interval is the
// four lines 4i-2 .. 4i+1 between bases i-1 and i, and four interpolator lanes
// (a = 0, 1/4, 1/2, 3/4) build them together into a two-interval buffer as soon
// as both bases exist and the renderer has let go of the buffer slot. Lines 0 to
// 2 copy base 0 and have a slot of their own. An interval whose bases the ring
// may overwrite during the build is not built, and its lines are made available
// only once the renderer has passed them. Frames are finished in input order,
// and a frame cut before its first block-row was complete is finished with an
// empty mark. Frames closed early can put more than two frames in flight, so the
// bases are kept per frame, not per parity.

module csd_path
  import csd_pkg::*;
#(
    // Frame number width, reduced only by the frame-end proof
    parameter int unsigned NUM_W = 8
) (
    input logic           clk,
    input logic           rst_n,
    input csd_params_t    csr_all_params  [PSETS],
    input logic           in_all_eof_valid,
    input csd_frame_end_t in_all_eof,

    // Fused rows
    input logic       dense_path_fused_valid,
    input csd_fused_t dense_path_fused,

    // Renderer read port
    input  logic           [EYES-1:0] synth_path_rd_en,
    input  csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    output csd_path_data_t [EYES-1:0] path_synth_rd_data,
    output csd_path_mark_t            path_synth_avail,
    output csd_path_mark_t            path_synth_next,
    input  csd_path_mark_t            synth_path_hold,
    output csd_evt_t                  path_csr_evt
);

  // The Y/C ring keeps at most 50 lines in flight, which is about 13 fine
  // rows. Three more slots of margin give a power of two.
  localparam int unsigned BASE_SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(BASE_SLOTS);
  localparam int unsigned LANES_I = 4;
  localparam int unsigned STEPS = 4;
  localparam int unsigned STEPS_PER_WORD = CMD_WORD / STEPS;
  localparam int unsigned STEP_W = $clog2(STEPS_PER_WORD);
  localparam int unsigned ROWC_W = FROW_W + 1;
  localparam int unsigned INT_ID_W = FROW_W + 1;
  localparam int unsigned CNT_W_I = PWORD_W + STEP_W + 1;
  // W is a multiple of 32, so the last of the W/16 words holds 30 commands
  localparam logic [CMD_WORD-1:0] LAST_WORD_MASK = 32'h3FFF_FFFF;

  // Frame numbers
  // We number the frames that have lines, in the builder and by following the
  // frame number that the hold carries. Many short frames can lie between the
  // hold and the builder, so the numbers are wide enough for every frame whose
  // lines can be in flight.

  // Frame ends in input order
  // A frame of 16 lines or more takes an entry of its own. Frames of fewer lines
  // have no base and are merged into a run entry, so that any number of them fits
  // between two longer frames. The head always belongs to the frame (or run) being
  // built, because every frame is finished in turn.
  localparam int unsigned FRAME_ENDS = 8;
  localparam int unsigned FE_W = $clog2(FRAME_ENDS);

  // The width is taken at the frame end, because a frame closed early can be built
  // after its parameter set has been given to a later frame. In a run, lines and
  // last_frame belong to the run's last frame with lines, and flip is set when the
  // run holds an odd number of frames.
  typedef struct packed {
    logic              frame;
    logic              run;
    logic              flip;
    logic              last_frame;
    logic [NUM_W-1:0]  count;
    logic [LINE_W-1:0] lines;
    logic [XW-1:0]     width;
  } frame_end_t;

  frame_end_t [FRAME_ENDS-1:0] frame_end_q;
  logic       [        FE_W:0] frame_end_wr_q;
  logic       [        FE_W:0] frame_end_rd_q;
  logic       [      FE_W-1:0] frame_end_tail;
  frame_end_t                  frame_end_head;
  logic                        tail_run;
  logic                        tail_flip;
  logic       [     NUM_W-1:0] tail_count;
  logic                        frame_end_empty;
  logic                        frame_end_short;
  logic                        frame_end_merge;
  logic                        frame_end_push;
  // Read by the bound checker and the testbench only
  // verilator lint_off UNUSEDSIGNAL
  logic                        frame_end_full;
  logic       [        FE_W:0] frame_end_count;
  logic                        frame_end_frame;
  // verilator lint_on UNUSEDSIGNAL
  logic                        frame_end_known;
  logic                        frame_finish_d;
  logic                        build_frame_q;

  assign frame_end_count = frame_end_wr_q - frame_end_rd_q;
  assign frame_end_empty = frame_end_count == '0;
  assign frame_end_full = frame_end_count == (FE_W + 1)'(FRAME_ENDS);
  assign frame_end_tail = FE_W'(frame_end_wr_q) - 1'b1;
  assign frame_end_head = frame_end_q[FE_W'(frame_end_rd_q)];
  assign tail_run = frame_end_q[frame_end_tail].run;
  assign tail_flip = frame_end_q[frame_end_tail].flip;
  assign tail_count = frame_end_q[frame_end_tail].count;
  assign frame_end_known = !frame_end_empty;
  assign frame_end_frame = frame_end_head.frame;

  // A short frame joins the run at the tail, unless that run is finished in the
  // same cycle
  assign frame_end_short = in_all_eof.lines < LINE_W'(16);
  assign frame_end_merge = in_all_eof_valid && frame_end_short && !frame_end_empty
                           && tail_run
                           && !(frame_end_count == (FE_W + 1)'(1) && frame_finish_d);
  assign frame_end_push = in_all_eof_valid && !frame_end_merge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_end_q <= '0;
      frame_end_wr_q <= '0;
      frame_end_rd_q <= '0;
    end else begin
      if (frame_end_merge) begin
        frame_end_q[frame_end_tail].flip <= !tail_flip;
        if (in_all_eof.lines != '0) begin
          frame_end_q[frame_end_tail].count <= tail_count + 1'b1;
          frame_end_q[frame_end_tail].last_frame <= in_all_eof.frame;
          frame_end_q[frame_end_tail].lines <= in_all_eof.lines;
        end
      end
      if (frame_end_push) begin
        frame_end_q[FE_W'(frame_end_wr_q)] <= '{
            frame: in_all_eof.frame,
            run: frame_end_short,
            flip: 1'b1,
            last_frame: in_all_eof.frame,
            count: NUM_W'(in_all_eof.lines != '0),
            lines: in_all_eof.lines,
            width: csr_all_params[in_all_eof.pset].width
        };
        frame_end_wr_q <= frame_end_wr_q + 1'b1;
      end
      if (frame_finish_d) begin
        frame_end_rd_q <= frame_end_rd_q + 1'b1;
      end
    end
  end

  // Base builder and ring
  logic                start_valid;
  logic                start_frame;
  logic [  PSET_W-1:0] start_pset;
  logic [  FROW_W-1:0] start_row;
  logic [  SLOT_W-1:0] start_slot;
  logic                done_valid;
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                done_frame;
  // verilator lint_on UNUSEDSIGNAL
  logic [  FROW_W-1:0] done_row;
  logic                ring_rd_en;
  logic [  SLOT_W-1:0] ring_slot_a;
  logic [  SLOT_W-1:0] ring_slot_b;
  logic [ PWORD_W-1:0] ring_index;
  logic [CMD_WORD-1:0] ring_cmds_a;
  logic [CMD_WORD-1:0] ring_cmds_b;
  logic [CMD_WORD-1:0] ring_flags_a;
  logic [CMD_WORD-1:0] ring_flags_b;
  logic [CMD_WORD-1:0] ring_near_b;
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                base_word_valid;
  logic [ PWORD_W-1:0] base_word_index;
  logic [CMD_WORD-1:0] base_word;
  // verilator lint_on UNUSEDSIGNAL

  csd_path_base #(
      .SLOTS(BASE_SLOTS)
  ) u_base (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dense_path_fused_valid(dense_path_fused_valid),
      .dense_path_fused      (dense_path_fused),
      .base_ctrl_start_valid (start_valid),
      .base_ctrl_start_frame (start_frame),
      .base_ctrl_start_pset  (start_pset),
      .base_ctrl_start_row   (start_row),
      .base_ctrl_start_slot  (start_slot),
      .base_ctrl_done_valid  (done_valid),
      .base_ctrl_done_frame  (done_frame),
      .base_ctrl_done_row    (done_row),
      .ctrl_base_rd_en       (ring_rd_en),
      .ctrl_base_rd_slot_a   (ring_slot_a),
      .ctrl_base_rd_slot_b   (ring_slot_b),
      .ctrl_base_rd_index    (ring_index),
      .base_ctrl_cmds_a      (ring_cmds_a),
      .base_ctrl_cmds_b      (ring_cmds_b),
      .base_ctrl_flags_a     (ring_flags_a),
      .base_ctrl_flags_b     (ring_flags_b),
      .base_ctrl_near_b      (ring_near_b),
      .base_chk_word_valid   (base_word_valid),
      .base_chk_word_index   (base_word_index),
      .base_chk_word         (base_word)
  );

  // Bases per frame
  // A frame's entry is pushed with its row 0 and popped when the frame is
  // finished. Two frames closed early in a row can bring the bases of the frame
  // two on while the oldest one is still being built, so the entries are queued
  // rather than kept per parity. Bases are also numbered in start order, so that
  // the ring's fill can be counted from any base of the frame being built.
  localparam int unsigned SEQ_W = FROW_W + 2;
  localparam int unsigned BASE_FRAMES = 4;
  localparam int unsigned BF_W = $clog2(BASE_FRAMES);

  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [SLOT_W-1:0] first_slot;
    logic [SEQ_W-1:0]  first_seq;
    logic [ROWC_W-1:0] bases_done;
  } base_frame_t;

  base_frame_t [BASE_FRAMES-1:0] base_frame_q;
  logic        [         BF_W:0] base_wr_q;
  logic        [         BF_W:0] base_rd_q;
  logic        [         BF_W:0] base_count;
  logic        [       BF_W-1:0] base_newest;
  base_frame_t                   base_head;
  logic                          base_push;
  logic                          base_pop;
  logic                          frame_bases;
  logic                          later_bases;
  logic        [      SEQ_W-1:0] base_seq_q;

  assign base_count = base_wr_q - base_rd_q;
  assign base_newest = BF_W'(base_wr_q) - 1'b1;
  assign base_head = base_frame_q[BF_W'(base_rd_q)];
  assign base_push = start_valid && start_row == '0;
  assign frame_bases = base_count != '0 && base_head.frame == build_frame_q
                       && !(frame_end_known && frame_end_head.run);
  assign later_bases = base_count > (BF_W + 1)'(frame_bases);
  assign base_pop = frame_finish_d && frame_bases;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_frame_q <= '0;
      base_wr_q <= '0;
      base_rd_q <= '0;
      base_seq_q <= '0;
    end else begin
      if (start_valid) begin
        base_seq_q <= base_seq_q + 1'b1;
      end
      if (done_valid) begin
        base_frame_q[base_newest].bases_done <= ROWC_W'(done_row) + 1'b1;
      end
      if (base_push) begin
        base_frame_q[BF_W'(base_wr_q)] <= '{
            frame: start_frame,
            pset: start_pset,
            first_slot: start_slot,
            first_seq: base_seq_q,
            bases_done: '0
        };
        base_wr_q <= base_wr_q + 1'b1;
      end
      if (base_pop) begin
        base_rd_q <= base_rd_q + 1'b1;
      end
    end
  end

  // Interval selection
  csd_params_t                build_params;
  logic        [      XW-1:0] build_width;
  logic        [  LINE_W-1:0] build_lines;
  logic        [  FROW_W-1:0] build_rows;
  logic        [INT_ID_W-1:0] int_id_q;
  logic        [INT_ID_W-1:0] int_last;
  logic        [ PWORD_W-1:0] build_words;
  logic                       int_interp;
  logic        [  FROW_W-1:0] row_a;
  logic        [  FROW_W-1:0] row_b;
  logic                       build_busy_q;
  logic                       slot_free;
  logic                       build_ready;
  logic                       build_start_d;
  logic                       build_done_d;
  logic                       skip_d;
  logic                       skip_q;
  logic                       int_step_d;

  logic                       unused_inputs;

  assign build_params  = csr_all_params[base_head.pset];
  assign unused_inputs = ^{in_all_eof.bad, build_params};
  assign build_words   = PWORD_W'(build_width >> 4);

  always_comb begin
    if (frame_end_known) begin
      build_width = frame_end_head.width;
      build_lines = frame_end_head.lines;
      build_rows  = FROW_W'({frame_end_head.lines >> 4, 2'b00});
    end else begin
      build_width = build_params.width;
      build_lines = build_params.height;
      build_rows  = FROW_W'(build_params.height >> 2);
    end
  end

  assign int_last   = INT_ID_W'((build_lines + 1'b1) >> 2);
  assign int_interp = int_id_q != '0 && int_id_q < INT_ID_W'(build_rows);

  always_comb begin
    if (int_id_q == '0) begin
      row_a = '0;
    end else if (int_id_q > INT_ID_W'(build_rows)) begin
      row_a = build_rows - 1'b1;
    end else begin
      row_a = FROW_W'(int_id_q - 1'b1);
    end
    row_b = int_interp ? FROW_W'(int_id_q) : row_a;
  end

  // Ring fill
  // A new base takes the slot of the base 16 before it. Once the 16 bases from the
  // interval's first base on have started, the next start would overwrite that
  // base, possibly while the build reads it, so we skip the interval instead.
  // Bases start at least W cycles apart, which is longer than a build, so a base
  // that starts during a build lands on an older slot. The compare is registered
  // and trusted only when none of its inputs moved in the cycle before.
  logic [SEQ_W-1:0] ring_span;
  logic             ring_full_q;
  logic             ring_stable_q;

  assign ring_span = base_seq_q - base_head.first_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_full_q   <= 1'b0;
      ring_stable_q <= 1'b0;
    end else begin
      ring_full_q   <= ring_span >= SEQ_W'(row_a) + SEQ_W'(BASE_SLOTS);
      ring_stable_q <= !(start_valid || int_step_d || frame_finish_d || in_all_eof_valid);
    end
  end

  // Renderer's frame number
  logic           [     NUM_W-1:0] build_num_q;
  logic           [     NUM_W-1:0] num_q;
  csd_path_mark_t                  hold_q;
  logic           [     NUM_W-1:0] hold_num_q;
  logic                            hold_new_frame;
  logic           [MARK_NUM_W-1:0] hold_step_num;

  // The hold's count moves on with the frame number the hold carries, one for
  // each frame with lines that it enters
  assign hold_step_num  = synth_path_hold.num - hold_q.num;
  assign hold_new_frame = synth_path_hold.valid && hold_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      hold_num_q <= '0;
    end else begin
      hold_q <= synth_path_hold;
      if (hold_new_frame) begin
        hold_num_q <= hold_num_q + NUM_W'(hold_step_num);
      end
    end
  end

  // Interval buffer slots
  // Interval 0 goes into the first-lines slot, which every reader left at line 3
  // of the frame before, so a reader held in the last intervals of that frame
  // never delays it. Intervals 1 and up take the two interval slots in turn
  // across frames, and slot_next_q is the one that interval 1 takes. Read
  // addresses carry the line only, so the buffer finds an interval by the number
  // in slot 1's tag. Beside the last two intervals of a frame with paths (3 and
  // up) only intervals 1 and 2 of the next frame can be in flight.
  localparam logic [1:0] FIRST_SLOT = 2'd2;

  logic       slot_next_q;
  logic       pair_slot;
  logic [1:0] build_slot;

  assign pair_slot  = slot_next_q ^ !int_id_q[0];
  assign build_slot = (int_id_q == '0) ? FIRST_SLOT : {1'b0, pair_slot};

  // Renderer hold on the buffer slots
  typedef struct packed {
    logic                valid;
    logic [NUM_W-1:0]    num;
    logic [LINE_W-1:0]   last_line;
    logic [INT_ID_W-1:0] interval;
  } ibuf_tag_t;

  ibuf_tag_t      [       2:0] ibuf_tag_q;
  ibuf_tag_t                   target_tag;

  // The hold is compared with the tag's own frame number. A tag of the frame
  // finished before a run without paths stays while the run is finished ahead
  // of the hold, and the tags of older frames are dropped when a frame is
  // finished behind the hold. Without a hold (after reset) the renderer is
  // taken to wait for line 0 of the frame being built.
  logic                        tag_older;
  logic           [ NUM_W-1:0] hold_ahead;
  logic           [ NUM_W-1:0] hold_past_tag;
  logic                        slot_released;
  logic                        renderer_caught_up;
  logic           [ NUM_W-1:0] run_last_q;
  logic                        run_stable_q;
  logic           [ NUM_W-1:0] run_ahead;
  logic                        run_caught_up;
  logic                        run_early;
  logic                        finish_early;
  logic                        finished_next_q;
  logic                        renderer_ahead;
  logic                        renderer_past_finished;
  logic                        frame_without_bases;
  logic                        frame_without_lines;
  csd_path_mark_t              finished_q;
  logic           [ NUM_W-1:0] finished_num_q;
  logic           [LINE_W-1:0] finished_end_q;

  assign target_tag    = ibuf_tag_q[build_slot];
  assign tag_older     = target_tag.num != build_num_q;
  assign hold_ahead    = hold_num_q - build_num_q;
  assign hold_past_tag = hold_num_q - target_tag.num;

  always_comb begin
    if (!target_tag.valid) begin
      slot_released = 1'b1;
    end else if (!hold_q.valid) begin
      slot_released = tag_older;
    end else if (hold_past_tag == '0) begin
      slot_released = hold_q.line > target_tag.last_line;
    end else begin
      slot_released = !hold_past_tag[NUM_W-1];
    end
  end

  assign slot_free = slot_released;

  // Skipped interval
  // Its lines stay unavailable until the renderer has passed them, so the marks of
  // later intervals are held back meanwhile and the renderer sends them late.
  logic                  skip_pending_q;
  logic      [      1:0] skip_slot_q;
  ibuf_tag_t             skip_tag;
  logic                  skip_tag_older;
  logic      [NUM_W-1:0] skip_past_tag;
  logic                  skip_released;
  logic                  skip_release_d;
  logic                  unused_tag_bits;

  assign skip_tag       = ibuf_tag_q[skip_slot_q];
  assign skip_tag_older = skip_tag.num != build_num_q;
  assign skip_past_tag  = hold_num_q - skip_tag.num;

  always_comb begin
    if (!skip_tag.valid) begin
      skip_released = 1'b1;
    end else if (!hold_q.valid) begin
      skip_released = skip_tag_older;
    end else if (skip_past_tag == '0) begin
      skip_released = hold_q.line > skip_tag.last_line;
    end else begin
      skip_released = !skip_past_tag[NUM_W-1];
    end
  end

  assign skip_release_d = skip_pending_q && !skip_q && skip_released;
  assign unused_tag_bits = ^{target_tag.interval, skip_tag.interval};

  // A hold resting at or past the end of the last finished frame has let go of
  // it, as after a cut frame whose last line was never marked last. This holds
  // only while that frame is the one before the build.
  assign renderer_past_finished = finished_q.valid && finished_next_q
                                  && hold_num_q == finished_num_q
                                  && hold_q.line >= finished_end_q;
  assign renderer_caught_up = !hold_q.valid || !hold_ahead[NUM_W-1] || renderer_past_finished;

  // A run is finished once the hold has reached its last frame with lines. A run
  // of one frame is also finished when the hold rests past the end of the frame
  // before, as a single frame is. The number of the run's last frame is
  // registered and trusted only when neither the head nor the build moved in the
  // cycle before, which keeps one adder before the finish.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last_q   <= '0;
      run_stable_q <= 1'b0;
    end else begin
      run_last_q   <= build_num_q + frame_end_head.count - 1'b1;
      run_stable_q <= !(frame_finish_d || in_all_eof_valid);
    end
  end

  // A run is finished ahead of the hold while the hold is in the frame before
  // it or inside it. Its lines have no path, and the marks carry frame numbers,
  // so the frame before keeps its mark while held and the frame after the run
  // can be built and marked beside it. That frame's line 0 can be due while a
  // held stream still holds the frame before the run.
  assign run_early = frame_end_head.run && run_stable_q && hold_q.valid
                     && (hold_ahead == '1 || !hold_ahead[NUM_W-1]);

  assign run_ahead = hold_num_q - run_last_q;
  assign run_caught_up = !frame_end_head.run ? renderer_caught_up
                         : run_stable_q && (!hold_q.valid || !run_ahead[NUM_W-1]
                                            || (frame_end_head.count == NUM_W'(1)
                                                && renderer_past_finished));

  // A hold past the frame being built gets an empty mark of its own frame. The
  // build's mark could otherwise name a frame of the same parity as the hold's.
  assign renderer_ahead = hold_q.valid && !hold_ahead[NUM_W-1] && hold_ahead != '0;

  // A run of frames with no complete block-row (or a frame whose bases never came
  // while the next frame's did) is finished once its end is known, with no line
  // built. It waits for the renderer like any frame. A frame without lines is
  // never held, so a run of such frames does not wait and takes no number.
  assign frame_without_bases = !frame_bases && (build_rows == '0 || later_bases);
  assign frame_without_lines = frame_without_bases && frame_end_head.run
                               && frame_end_head.count == '0;
  assign finish_early = frame_without_bases && !frame_without_lines && !run_caught_up;

  assign build_ready = !build_busy_q && !skip_q && ring_stable_q && frame_bases
                       && int_id_q <= int_last && build_rows != '0
                       && base_head.bases_done > ROWC_W'(row_b) && slot_free;
  assign build_start_d = build_ready && !ring_full_q;
  assign skip_d = build_ready && ring_full_q;
  assign int_step_d = build_done_d || skip_q;
  assign frame_finish_d = !build_busy_q && !skip_q && !skip_pending_q && frame_end_known
                          && ((frame_bases && (int_id_q > int_last || build_rows == '0)
                               && renderer_caught_up)
                              || (frame_without_bases && (run_caught_up || run_early))
                              || frame_without_lines);

  // Word k is fetched at cycle 8k, captured at 8k + 1 and stepped from 8k + 2
  logic [CNT_W_I-1:0] cnt_q;
  logic [PWORD_W-1:0] fetch_word;
  logic [ STEP_W-1:0] fetch_phase;
  logic [CNT_W_I-1:0] step_cnt;
  logic [PWORD_W-1:0] step_word;
  logic [ STEP_W-1:0] step_phase;
  logic               fetch_d;
  logic               capture_d;
  logic               step_d;
  logic [ SLOT_W-1:0] slot_a_q;
  logic [ SLOT_W-1:0] slot_b_q;
  logic               interp_q;
  logic [PWORD_W-1:0] words_q;
  logic               frame_q;
  logic [ LINE_W-1:0] lines_q;

  assign fetch_word = PWORD_W'(cnt_q >> STEP_W);
  assign fetch_phase = cnt_q[STEP_W-1:0];
  assign step_cnt = cnt_q - CNT_W_I'(2);
  assign step_word = PWORD_W'(step_cnt >> STEP_W);
  assign step_phase = step_cnt[STEP_W-1:0];
  assign fetch_d = build_busy_q && fetch_phase == '0 && fetch_word < words_q;
  assign capture_d = build_busy_q && fetch_phase == STEP_W'(1) && fetch_word < words_q;
  assign step_d = build_busy_q && cnt_q >= CNT_W_I'(2) && step_word < words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_busy_q <= 1'b0;
      build_frame_q <= 1'b0;
      build_num_q <= '0;
      int_id_q <= '0;
      cnt_q <= '0;
      slot_a_q <= '0;
      slot_b_q <= '0;
      interp_q <= 1'b0;
      words_q <= '0;
      frame_q <= 1'b0;
      num_q <= '0;
      lines_q <= '0;
      skip_q <= 1'b0;
      slot_next_q <= 1'b0;
    end else begin
      skip_q <= skip_d;
      if (build_start_d || skip_d) begin
        frame_q <= build_frame_q;
        num_q   <= build_num_q;
        lines_q <= build_lines;
      end
      if (build_start_d) begin
        build_busy_q <= 1'b1;
        cnt_q <= '0;
        slot_a_q <= base_head.first_slot + SLOT_W'(row_a);
        slot_b_q <= base_head.first_slot + SLOT_W'(row_b);
        interp_q <= int_interp;
        words_q <= build_words;
      end else if (build_busy_q) begin
        cnt_q <= cnt_q + 1'b1;
      end
      if (build_done_d) begin
        build_busy_q <= 1'b0;
      end
      if (int_step_d) begin
        int_id_q <= int_id_q + 1'b1;
      end
      if (frame_finish_d) begin
        build_frame_q <= build_frame_q ^ frame_end_head.flip;
        build_num_q <= build_num_q + frame_end_head.count;
        int_id_q <= '0;
        if (int_id_q != '0) begin
          slot_next_q <= pair_slot;
        end
      end
    end
  end

  assign ring_rd_en  = fetch_d;
  assign ring_slot_a = slot_a_q;
  assign ring_slot_b = slot_b_q;
  assign ring_index  = fetch_word;

  // Captured base words
  logic [CMD_WORD-1:0] cmds_a_q;
  logic [CMD_WORD-1:0] cmds_b_q;
  logic [CMD_WORD-1:0] flags_a_q;
  logic [CMD_WORD-1:0] flags_b_q;
  logic [CMD_WORD-1:0] near_b_q;
  logic                flags_live_q;

  always_ff @(posedge clk) begin
    if (capture_d) begin
      cmds_a_q <= ring_cmds_a;
      cmds_b_q <= ring_cmds_b;
      flags_a_q <= ring_flags_a;
      flags_b_q <= ring_flags_b;
      near_b_q <= ring_near_b;
      flags_live_q <= fetch_word < PWORD_W'(words_q >> 1);
    end
  end

  // Interpolator lanes
  // Step outputs and lanes 1 to 3 word strobes are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic        [LANES_I-1:0]               lane_step_valid;
  logic        [  STEPS-1:0]               lane_step_cmd   [LANES_I];
  logic signed [        2:0]               lane_dev        [LANES_I];
  logic        [LANES_I-1:0]               lane_word_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic        [LANES_I-1:0][CMD_WORD-1:0] lane_word;
  logic        [  STEPS-1:0]               step_cmd_a;
  logic        [  STEPS-1:0]               step_cmd_b;
  logic        [        1:0]               lane_frac       [LANES_I];

  assign step_cmd_a = cmds_a_q[step_phase*STEPS+:STEPS];
  assign step_cmd_b = cmds_b_q[step_phase*STEPS+:STEPS];

  for (genvar a = 0; a < LANES_I; a++) begin : g_lane
    assign lane_frac[a] = interp_q ? 2'(a) : 2'd0;

    csd_path_interp #(
        .STEPS(STEPS)
    ) u_interp (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .ctrl_interp_valid     (step_d),
        .ctrl_interp_first     (step_cnt == '0),
        .ctrl_interp_word_end  (step_phase == '1),
        .ctrl_interp_frac      (lane_frac[a]),
        .ctrl_interp_cmd_a     (step_cmd_a),
        .ctrl_interp_cmd_b     (step_cmd_b),
        .interp_ctrl_step_valid(lane_step_valid[a]),
        .interp_ctrl_step_cmd  (lane_step_cmd[a]),
        .interp_ctrl_dev       (lane_dev[a]),
        .interp_ctrl_word_valid(lane_word_valid[a]),
        .interp_ctrl_word      (lane_word[a])
    );
  end

  // Line flags and buffer write
  logic [CMD_WORD-1:0]               flags_a_out_q;
  logic [CMD_WORD-1:0]               flags_ab_out_q;
  logic [ PWORD_W-1:0]               out_word_q;
  logic [ LANES_I-1:0][CMD_WORD-1:0] ibuf_cmds;
  logic [CMD_WORD-1:0]               out_mask;

  always_ff @(posedge clk) begin
    if (step_d && step_phase == '1) begin
      out_word_q <= step_word;
      flags_a_out_q <= flags_live_q ? flags_a_q : '0;
      flags_ab_out_q <= !flags_live_q ? '0 : interp_q ? flags_a_q & flags_b_q & near_b_q
                                                     : flags_a_q;
    end
  end

  assign out_mask = (out_word_q == words_q - 1'b1) ? LAST_WORD_MASK : '1;

  for (genvar a = 0; a < LANES_I; a++) begin : g_out
    assign ibuf_cmds[a] = lane_word[a] & out_mask;
  end

  assign build_done_d = lane_word_valid[0] && out_word_q == words_q - 1'b1;

  // Buffer tags and availability
  // Interval 0 makes lines 0 to 2 available, because line 2 is read from the
  // first-lines slot too.
  logic [LINE_W+1:0] int_end_line;
  logic [LINE_W-1:0] avail_line_d;

  assign int_end_line = (LINE_W + 2)'({int_id_q, 2'b10}) + (LINE_W + 2)'(int_id_q == '0);
  assign avail_line_d = (int_end_line >= (LINE_W + 2)'(lines_q)) ? lines_q : LINE_W'(int_end_line);

  // A finished frame stays reported while the renderer still holds it, so the
  // renderer never mistakes the next frame's progress for its own. A hold at or
  // past the frame's line count needs none of it, which happens after a cut frame
  // whose last line left before the next frame came in.
  //
  // Otherwise a finished frame is reported as the next frame with no line
  // available (an empty mark). Its own mark must not stay up, because the frame
  // after next has its parity and can reach the renderer before the next frame is
  // built, for example when a cut frame's end and bases come with the following
  // frame's start.
  csd_path_mark_t                  built_q;
  csd_path_mark_t                  held_mark_q;
  csd_path_mark_t                  next_mark;
  logic                            finished_held;
  logic           [     NUM_W-1:0] finished_num;
  logic           [MARK_NUM_W-1:0] num_offset_q;
  logic           [    LINE_W-1:0] finished_avail;

  assign finished_held = finished_q.valid && hold_q.valid && hold_num_q == finished_num_q
                         && hold_q.line < finished_q.line;
  assign finished_avail = frame_without_bases ? '0 : build_lines;

  // While a finished frame is held, the frame being built is reported beside it.
  // Its line 0 can be due before the renderer has read the last line of a frame
  // closed by a mid-line tuser[0].
  assign next_mark = skip_pending_q ? held_mark_q : built_q;
  assign finished_num = frame_end_head.run ? run_last_q : build_num_q;

  // Marks leave in the renderer's numbering, which differs from ours by the
  // offset between the hold's number and our count of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      num_offset_q <= '0;
    end else begin
      num_offset_q <= hold_q.num - MARK_NUM_W'(hold_num_q);
    end
  end

  function automatic csd_path_mark_t unit_mark(csd_path_mark_t mark);
    unit_mark = mark;
    unit_mark.num = mark.num + num_offset_q;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_tag_q <= '0;
      built_q <= '0;
      held_mark_q <= '0;
      skip_pending_q <= 1'b0;
      skip_slot_q <= '0;
      finished_q <= '0;
      finished_num_q <= '0;
      finished_end_q <= '0;
      finished_next_q <= 1'b0;
      path_synth_avail <= '0;
      path_synth_next <= '0;
    end else begin
      if (int_step_d) begin
        ibuf_tag_q[build_slot] <= '{
            valid: 1'b1,
            num: num_q,
            last_line: avail_line_d - 1'b1,
            interval: int_id_q
        };
        built_q <= '{valid: 1'b1, frame: frame_q, num: MARK_NUM_W'(num_q), line: avail_line_d};
      end

      // Skip
      if (skip_q) begin
        skip_pending_q <= 1'b1;
        skip_slot_q <= build_slot;
        if (!skip_pending_q) begin
          held_mark_q <= built_q;
        end
      end else if (skip_release_d) begin
        skip_pending_q <= 1'b0;
      end

      // Frame finish
      if (frame_finish_d) begin
        built_q <= '{
            valid: 1'b1,
            frame: build_frame_q ^ frame_end_head.flip,
            num: MARK_NUM_W'(build_num_q + frame_end_head.count),
            line: '0
        };
      end
      if (frame_finish_d && finish_early) begin
        finished_next_q <= 1'b0;
      end
      if (frame_finish_d && !frame_without_lines && !finish_early) begin
        finished_next_q <= 1'b1;
        for (int slot = 0; slot < 3; slot++) begin
          if (ibuf_tag_q[slot].num != build_num_q) begin
            ibuf_tag_q[slot].valid <= 1'b0;
          end
        end
        finished_q <= '{
            valid: 1'b1,
            frame: frame_end_head.last_frame,
            num: MARK_NUM_W'(finished_num),
            line: finished_avail
        };
        finished_num_q <= finished_num;
        finished_end_q <= build_lines;
      end

      if (finished_held) begin
        path_synth_avail <= unit_mark(finished_q);
      end else if (renderer_ahead) begin
        path_synth_avail <= '{valid: 1'b1, frame: hold_q.frame, num: hold_q.num, line: '0};
      end else if (skip_pending_q) begin
        path_synth_avail <= unit_mark(held_mark_q);
      end else begin
        path_synth_avail <= unit_mark(built_q);
      end
      if (finished_held && next_mark.valid) begin
        path_synth_next <= unit_mark(next_mark);
      end else begin
        path_synth_next <= '0;
      end
    end
  end

  csd_path_ibuf #(
      .LANES_I (LANES_I),
      .INT_ID_W(INT_ID_W)
  ) u_ibuf (
      .clk               (clk),
      .ctrl_ibuf_we      (lane_word_valid[0]),
      .ctrl_ibuf_first   (build_slot == FIRST_SLOT),
      .ctrl_ibuf_slot    (pair_slot),
      .ctrl_ibuf_interval(ibuf_tag_q[1].interval),
      .ctrl_ibuf_index   (out_word_q),
      .ctrl_ibuf_cmds    (ibuf_cmds),
      .ctrl_ibuf_flags_a (flags_a_out_q),
      .ctrl_ibuf_flags_ab(flags_ab_out_q),
      .synth_path_rd_en  (synth_path_rd_en),
      .synth_path_rd_addr(synth_path_rd_addr),
      .path_synth_rd_data(path_synth_rd_data)
  );

  // Observation point
  // Lane a holds line 4i - 2 + a of interval i, and only lines inside the frame
  // are valid. Only the bound checker and the testbench read these words.
  // verilator lint_off UNUSEDSIGNAL
  logic           [LANES_I-1:0] line_obs_valid;
  csd_path_word_t [LANES_I-1:0] line_obs_word;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar a = 0; a < LANES_I; a++) begin : g_obs
    logic [LINE_W+1:0] obs_line;

    assign obs_line = (LINE_W + 2)'({int_id_q, 2'b00}) + (LINE_W + 2)'(a);
    assign line_obs_valid[a] = lane_word_valid[0] && obs_line >= (LINE_W + 2)'(2)
                               && obs_line < (LINE_W + 2)'(lines_q) + (LINE_W + 2)'(2);
    assign line_obs_word[a] = '{
            frame: frame_q,
            line: LINE_W'(obs_line - (LINE_W + 2)'(2)),
            index: out_word_q,
            last: out_word_q == words_q - 1'b1,
            cmds: ibuf_cmds[a]
        };
  end

  // Ring overrun, one per skipped interval
  always_comb begin
    path_csr_evt = '0;
    path_csr_evt.frame = frame_q;
    path_csr_evt.overrun = skip_q;
  end

endmodule
