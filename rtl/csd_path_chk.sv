// Checker for csd_path

// The checker takes whole transactions and uses only some of their fields
// verilator lint_off UNUSEDSIGNAL
module csd_path_chk
  import csd_pkg::*;
#(
    parameter int unsigned LANES_I = 4,
    parameter int unsigned STEPS   = 4,
    parameter int unsigned NUM_W   = 8
) (
    input logic        clk,
    input logic        rst_n,
    input csd_params_t csr_all_params[PSETS],

    // Line path words, at the width the frame had at its end
    input logic           [LANES_I-1:0] line_valid,
    input csd_path_word_t [LANES_I-1:0] line_word,
    input logic           [PWORD_W-1:0] line_words,

    // Base builder writes
    input logic                base_start_valid,
    input logic                base_start_frame,
    input logic [  PSET_W-1:0] base_start_pset,
    input logic [  FROW_W-1:0] base_start_row,
    input logic [         3:0] base_start_slot,
    input logic                base_done_valid,
    input logic                base_done_frame,
    input logic                base_newest_frame,
    input logic                base_word_valid,
    input logic [CMD_WORD-1:0] base_word,

    // Interpolator lanes
    input logic                      step_valid,
    input logic                      step_first,
    input logic        [  STEPS-1:0] step_cmd_a,
    input logic        [  STEPS-1:0] step_cmd_b,
    input logic        [        1:0] lane_frac      [LANES_I],
    input logic        [LANES_I-1:0] lane_step_valid,
    input logic        [  STEPS-1:0] lane_step_cmd  [LANES_I],
    input logic signed [        2:0] lane_dev       [LANES_I],

    // Interval sequencing and availability
    input logic                         build_start,
    input logic           [PWORD_W-1:0] build_words,
    input logic                         build_done,
    input logic                         build_busy,
    input logic           [        1:0] build_slot,
    input logic                         skip,
    input logic           [        3:0] slot_a_d,
    input logic           [        3:0] slot_b_d,
    input logic           [        3:0] slot_a_q,
    input logic           [        3:0] slot_b_q,
    input csd_path_mark_t               path_synth_avail,
    input csd_path_mark_t               path_synth_next,

    // Frame ends
    input logic             frame_end_known,
    input logic             frame_end_frame,
    input logic             frame_end_run,
    input logic [NUM_W-1:0] frame_end_lines_count,
    input logic             frame_end_push,
    input logic             frame_end_full,
    input logic             frame_end_merge,
    input logic [NUM_W-1:0] frame_end_tail_count,
    input logic             build_frame,

    // Interval start
    input logic                          first_interval,
    input logic                          build_interp,
    input logic                          interp,
    // Frame-end logic
    input logic                          in_eof_valid,
    input csd_frame_end_t                in_eof,
    input csd_path_mark_t                hold,
    input csd_path_mark_t                hold_q,
    input csd_path_mark_t                built_q,
    input logic                          frame_finish,
    input logic                          frame_active,
    input logic                          frame_without_lines,
    input logic                          finish_early,
    input logic                          finished_next,
    input logic                          base_push,
    input logic           [         2:0] base_count,
    input logic           [FROW_W+1-1:0] int_id_q,
    input logic           [FROW_W+1-1:0] int_last,
    input logic           [  FROW_W-1:0] build_rows,
    input logic           [  LINE_W-1:0] build_lines,
    input logic                          int_interp,
    input logic           [  FROW_W-1:0] row_a,
    input logic           [  FROW_W-1:0] row_b,
    input logic           [  LINE_W-1:0] lines_q,
    input logic           [  LINE_W-1:0] avail_line_d,

    // Renderer reads
    input logic           [EYES-1:0] rd_en,
    input csd_path_addr_t [EYES-1:0] rd_addr
);

  localparam int unsigned CNT_W_C = XW + 2;
  localparam int unsigned INT_ID_W = FROW_W + 1;
  localparam int unsigned EXACT_W = XW + 5;

  // Line path shape
  for (genvar a = 0; a < LANES_I; a++) begin : g_line
    logic           [      XW-1:0] width;
    logic           [ CNT_W_C-1:0] cmds_total;
    logic           [CMD_WORD-1:0] live_mask;
    logic           [ CNT_W_C-1:0] ml_q;
    logic           [ CNT_W_C-1:0] mr_q;
    logic           [ CNT_W_C-1:0] ml_d;
    logic           [ CNT_W_C-1:0] mr_d;
    logic           [ PWORD_W-1:0] index_q;
    logic           [ PWORD_W-1:0] words;
    csd_path_word_t                word;

    assign word  = line_word[a];
    assign width = XW'({line_words, 4'b0000});
    assign words = line_words;

    always_comb begin
      int live;
      live = 2 * int'(width) - 2 - CMD_WORD * int'(word.index);
      if (live >= int'(CMD_WORD)) begin
        live_mask = '1;
      end else if (live <= 0) begin
        live_mask = '0;
      end else begin
        live_mask = (CMD_WORD'(1) << live) - 1'b1;
      end
      ml_d = ml_q + CNT_W_C'($countones(~word.cmds & live_mask));
      mr_d = mr_q + CNT_W_C'($countones(word.cmds & live_mask));
      cmds_total = CNT_W_C'(width) - 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ml_q <= '0;
        mr_q <= '0;
        index_q <= '0;
      end else if (line_valid[a]) begin
        ml_q <= word.last ? '0 : ml_d;
        mr_q <= word.last ? '0 : mr_d;
        index_q <= word.last ? '0 : word.index + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      line_valid[a] |-> (word.cmds & ~live_mask) == '0)
    else $error("csd_path: lane %0d command bits past 2W-3", a);
    assert property (@(posedge clk) disable iff (!rst_n) line_valid[a] |-> word.index == index_q)
    else $error("csd_path: lane %0d words out of order", a);
    assert property (@(posedge clk) disable iff (!rst_n)
      line_valid[a] |-> word.last == (word.index == words - 1'b1))
    else $error("csd_path: lane %0d last flag not on the final word", a);
    assert property (@(posedge clk) disable iff (!rst_n)
      line_valid[a] |-> ml_d <= cmds_total && mr_d <= cmds_total)
    else $error("csd_path: lane %0d path leaves the W by W square", a);
    assert property (@(posedge clk) disable iff (!rst_n)
      line_valid[a] && word.last |-> ml_d == cmds_total && mr_d == cmds_total)
    else $error("csd_path: lane %0d path does not end at (W-1, W-1)", a);
  end

  // Lanes written together
  for (genvar a = 1; a < LANES_I; a++) begin : g_lane_pair
    assert property (@(posedge clk) disable iff (!rst_n)
      line_valid[a] && line_valid[a-1]
      |-> line_word[a].index == line_word[a-1].index
          && line_word[a].line == line_word[a-1].line + 1'b1)
    else $error("csd_path: lanes %0d and %0d not written side by side", a - 1, a);
  end

  // Base path ML count
  logic [ PSET_W-1:0] base_pset_q;
  logic [CNT_W_C-1:0] base_ml_q;
  logic [CNT_W_C-1:0] base_ml_d;
  logic [     XW-1:0] base_width;

  assign base_width = csr_all_params[base_pset_q].width;
  assign base_ml_d = (base_start_valid ? '0 : base_ml_q) + (base_word_valid ? CNT_W_C'($countones(
      ~base_word
  )) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_pset_q <= '0;
      base_ml_q   <= '0;
    end else begin
      if (base_start_valid) begin
        base_pset_q <= base_start_pset;
      end
      base_ml_q <= base_ml_d;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    base_done_valid |-> base_ml_d == CNT_W_C'(base_width) - 1'b1)
  else $error("csd_path: base path without W-1 ML commands");

  // Rounding error, in quarter pixels
  logic                      step_valid_q;
  logic                      step_first_q;
  logic        [  STEPS-1:0] step_cmd_a_q;
  logic        [  STEPS-1:0] step_cmd_b_q;
  logic        [        1:0] lane_frac_q  [LANES_I];
  logic signed [EXACT_W-1:0] exact_q      [LANES_I];
  logic signed [EXACT_W-1:0] rounded_q    [LANES_I];
  logic signed [EXACT_W-1:0] exact_d      [LANES_I];
  logic signed [EXACT_W-1:0] rounded_d    [LANES_I];
  logic        [LANES_I-1:0] lane_far;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      step_first_q <= 1'b0;
      step_cmd_a_q <= '0;
      step_cmd_b_q <= '0;
      for (int a = 0; a < LANES_I; a++) begin
        lane_frac_q[a] <= '0;
        exact_q[a] <= '0;
        rounded_q[a] <= '0;
      end
    end else begin
      step_valid_q <= step_valid;
      if (step_valid) begin
        step_first_q <= step_first;
        step_cmd_a_q <= step_cmd_a;
        step_cmd_b_q <= step_cmd_b;
        lane_frac_q  <= lane_frac;
      end
      if (step_valid_q) begin
        exact_q   <= exact_d;
        rounded_q <= rounded_d;
      end
    end
  end

  always_comb begin
    for (int a = 0; a < LANES_I; a++) begin
      exact_d[a]   = step_first_q ? '0 : exact_q[a];
      rounded_d[a] = step_first_q ? '0 : rounded_q[a];
      lane_far[a]  = 1'b0;
      for (int k = 0; k < STEPS; k++) begin
        exact_d[a] = exact_d[a] + (step_cmd_a_q[k] ? '0 : EXACT_W'(4 - lane_frac_q[a]))
                                + (step_cmd_b_q[k] ? '0 : EXACT_W'(lane_frac_q[a]));
        rounded_d[a] = rounded_d[a] + (lane_step_cmd[a][k] ? '0 : EXACT_W'(4));
        if (exact_d[a] - rounded_d[a] > 2 || exact_d[a] - rounded_d[a] < -2) begin
          lane_far[a] = 1'b1;
        end
      end
    end
  end

  for (genvar a = 0; a < LANES_I; a++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
      step_valid_q && lane_step_valid[a] |-> !lane_far[a])
    else $error("csd_path: lane %0d leaves its exact path by more than half a pixel", a);
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_dev[a] >= -3'sd2 && lane_dev[a] <= 3'sd1)
    else $error("csd_path: lane %0d deviation out of [-2, 1]", a);
  end

  // Interval build time
  // A build takes 8 cycles a word, W/2 + 4 in all, under 0.6 of the least line
  // period W + 64.
  logic [CNT_W_C+1:0] build_cycles_q;
  logic [CNT_W_C+1:0] build_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_cycles_q <= '0;
      build_limit_q  <= '0;
    end else if (build_start) begin
      build_cycles_q <= '0;
      build_limit_q  <= (CNT_W_C + 2)'(build_words) * (CNT_W_C + 2)'(8) + (CNT_W_C + 2)'(4);
    end else begin
      build_cycles_q <= build_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    build_done |-> build_cycles_q <= build_limit_q)
  else $error("csd_path: interval build over its cycle budget");

  // Availability grows within a frame
  csd_path_mark_t avail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '0;
    end else begin
      avail_q <= path_synth_avail;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    avail_q.valid && path_synth_avail.valid && avail_q.frame == path_synth_avail.frame
    && avail_q.num == path_synth_avail.num
    |-> path_synth_avail.line >= avail_q.line)
  else $error("csd_path: available line moved back");

  // Frame order
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_end_known |-> frame_end_frame == build_frame)
  else $error("csd_path: oldest frame end is not the frame being built");
  assert property (@(posedge clk) disable iff (!rst_n) frame_end_push |-> !frame_end_full)
  else $error("csd_path: frame end pushed while the queue is full");
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_end_merge |-> frame_end_tail_count != '1)
  else $error("csd_path: run of short frames longer than its count");

  // Edges and interpolation phases
  // A phase counts where its lane steps a word in which the two bases differ, and
  // for 1/4 to 3/4 where the lane's own commands differ from base A.
  logic bases_differ;

  assign bases_differ = step_valid_q && interp && step_cmd_a_q != step_cmd_b_q;

  cov_path_extrap_top :
  cover property (@(posedge clk) disable iff (!rst_n) build_start && first_interval);
  cov_path_extrap_bottom :
  cover property (@(posedge clk) disable iff (!rst_n)
    build_start && !first_interval && !build_interp);
  cov_path_alpha_0 :
  cover property (@(posedge clk) disable iff (!rst_n) bases_differ);
  cov_path_alpha_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    bases_differ && lane_step_cmd[1] != step_cmd_a_q);
  cov_path_alpha_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
    bases_differ && lane_step_cmd[2] != step_cmd_a_q);
  cov_path_alpha_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
    bases_differ && lane_step_cmd[3] != step_cmd_a_q);

  // Interval bases

  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> row_b < build_rows)
  else $error("csd_path: interval reads a base past the frame's last");
  assert property (@(posedge clk) disable iff (!rst_n)
    build_start && int_id_q == '0 |-> row_a == '0 && row_b == '0 && !int_interp)
  else $error("csd_path: interval 0 does not copy base 0");
  assert property (@(posedge clk) disable iff (!rst_n)
    build_start && int_id_q != '0 && int_id_q >= INT_ID_W'(build_rows)
    |-> row_a == build_rows - 1'b1 && row_b == row_a && !int_interp)
  else $error("csd_path: interval below the last base does not copy it");
  assert property (@(posedge clk) disable iff (!rst_n)
    build_start && int_id_q != '0 && int_id_q < INT_ID_W'(build_rows)
    |-> INT_ID_W'(row_a) == int_id_q - 1'b1 && INT_ID_W'(row_b) == int_id_q && int_interp)
  else $error("csd_path: interval not between bases i - 1 and i");

  // Interval end
  logic [INT_ID_W-1:0] last_int_id;

  assign last_int_id = INT_ID_W'(((LINE_W + 1)'(lines_q) + 1'b1) >> 2);

  assert property (@(posedge clk) disable iff (!rst_n) build_done |-> avail_line_d <= lines_q)
  else $error("csd_path: interval reports lines past the frame's end");
  assert property (@(posedge clk) disable iff (!rst_n)
    build_done && int_id_q >= last_int_id |-> avail_line_d == lines_q)
  else $error("csd_path: last interval leaves lines of the frame unavailable");

  // Frame finish
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_finish && frame_active
    |-> int_id_q == int_last + 1'b1 && built_q.valid && built_q.frame == build_frame
        && built_q.line == build_lines)
  else $error("csd_path: frame finished before all of its lines were built");
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_finish && !frame_active |-> int_id_q == '0)
  else $error("csd_path: frame without bases finished after a build");

  // Frame numbers
  // The hold's count follows the frame number it carries.
  localparam int unsigned NUM_C_W = NUM_W;

  logic        [ NUM_C_W-1:0] build_count_q;
  logic        [ NUM_C_W-1:0] hold_count_q;
  logic                       hold_next;
  logic signed [ NUM_C_W-1:0] build_ahead;
  logic                       slot_valid_q  [         3];
  logic        [ NUM_C_W-1:0] slot_count_q  [         3];
  logic        [  LINE_W-1:0] slot_last_q   [         3];
  logic        [INT_ID_W-1:0] slot_int_q    [         3];
  logic        [  LINE_W-1:0] built_lines_q [1<<NUM_C_W];
  logic        [         1:0] target_slot;
  logic signed [ NUM_C_W-1:0] target_behind;

  assign hold_next = hold.valid && hold_q.valid && hold.num != hold_q.num;
  assign build_ahead = $signed(build_count_q - hold_count_q);
  assign target_slot = build_slot;
  assign target_behind = $signed(hold_count_q - slot_count_q[target_slot]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_count_q <= '0;
      hold_count_q  <= '0;
      for (int slot = 0; slot < 3; slot++) begin
        slot_valid_q[slot] <= 1'b0;
        slot_count_q[slot] <= '0;
        slot_last_q[slot]  <= '0;
        slot_int_q[slot]   <= '0;
      end
      for (int f = 0; f < (1 << NUM_C_W); f++) begin
        built_lines_q[f] <= '0;
      end
    end else begin
      if (hold_next) begin
        hold_count_q <= hold_count_q + NUM_C_W'(MARK_NUM_W'(hold.num - hold_q.num));
      end
      if (build_done || skip) begin
        slot_valid_q[target_slot] <= 1'b1;
        slot_count_q[target_slot] <= build_count_q;
        slot_last_q[target_slot]  <= avail_line_d - 1'b1;
        slot_int_q[target_slot]   <= int_id_q;
      end
      if (build_done) begin
        built_lines_q[build_count_q] <= avail_line_d;
      end
      // Numbers are reused after 1 << NUM_C_W frames, so the entries just
      // ahead of the build are cleared whenever it moves on
      if (frame_finish && !frame_without_lines) begin
        build_count_q <= build_count_q + frame_end_lines_count;
        for (int k = 1; k < (1 << NUM_C_W) / 2; k++) begin
          if (NUM_C_W'(k) <= frame_end_lines_count + NUM_C_W'(2)) begin
            built_lines_q[build_count_q+NUM_C_W'(k)] <= '0;
          end
        end
      end
    end
  end

  // The hold runs more than one frame ahead of the build only inside a run of
  // short frames, which the builder finishes once the hold reaches its last
  // frame. After a run finished ahead of the hold, the build may be the frame
  // after the run while the hold is still in the frame before it.
  logic [NUM_C_W-1:0] early_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_count_q <= '0;
    end else if (frame_finish && finish_early) begin
      early_count_q <= frame_end_lines_count;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    hold_q.valid
    |-> (build_ahead <= 2
         || (!finished_next && build_ahead <= $signed(
      early_count_q + NUM_C_W'(1)
  ))) && (build_ahead >= -1 ||
          (frame_end_known && frame_end_run && -build_ahead <= frame_end_lines_count)))
  else $error("csd_path: build %0d frames ahead of the renderer's hold", build_ahead);
  assert property (@(posedge clk) disable iff (!rst_n)
    build_start && slot_valid_q[target_slot] && hold_q.valid
    |-> target_behind > 0 || (target_behind == 0 && hold_q.line > slot_last_q[target_slot]))
  else $error("csd_path: interval slot rebuilt while the renderer holds its lines");

  // Slot of every read
  // Lines 0 to 2 come from the first-lines slot. Any later line must be in
  // exactly one interval slot, by the intervals recorded here at each build.
  for (genvar e = 0; e < EYES; e++) begin : g_read
    logic [LINE_W:0] rd_interval;
    logic [     1:0] rd_matches;
    logic            rd_first;

    assign rd_interval = ((LINE_W + 1)'(rd_addr[e].line) + 2'd2) >> 2;
    assign rd_first = rd_addr[e].line < LINE_W'(3);
    for (genvar slot = 0; slot < 2; slot++) begin : g_match
      assign rd_matches[slot] = slot_valid_q[slot]
                                && rd_interval == (LINE_W + 1)'(slot_int_q[slot]);
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      rd_en[e] && !rd_first |-> rd_matches == 2'b01 || rd_matches == 2'b10)
    else $error("csd_path: port %0d line %0d held by slots %b", e, rd_addr[e].line, rd_matches);
    assert property (@(posedge clk) disable iff (!rst_n) rd_en[e] && rd_first |-> slot_valid_q[2])
    else $error("csd_path: port %0d reads line %0d before any interval 0", e, rd_addr[e].line);
  end

  // Mark numbers
  // A mark's number less the hold's is its distance in frames from the hold's
  // frame. The marks are made with the offset of two cycles before.
  logic [MARK_NUM_W-1:0] offset_d1_q;
  logic [MARK_NUM_W-1:0] offset_d2_q;
  logic [MARK_NUM_W-1:0] avail_dist;
  logic [MARK_NUM_W-1:0] next_dist;
  logic [   NUM_C_W-1:0] avail_count;
  logic [   NUM_C_W-1:0] next_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_d1_q <= '0;
      offset_d2_q <= '0;
    end else begin
      offset_d1_q <= MARK_NUM_W'(hold_count_q) - hold_q.num;
      offset_d2_q <= offset_d1_q;
    end
  end

  // The frame a mark names is the build's when the numbers agree, because after
  // a long run finished early the build can be many frames past the hold.
  // Otherwise it is found from the hold's count by the distance in mark
  // numbers, at most 15 frames either way.
  assign avail_dist = path_synth_avail.num + offset_d2_q - MARK_NUM_W'(hold_count_q);
  assign next_dist = path_synth_next.num + offset_d2_q - MARK_NUM_W'(hold_count_q);
  assign avail_count = (path_synth_avail.num + offset_d2_q == MARK_NUM_W'(build_count_q))
                     ? build_count_q : hold_count_q + NUM_C_W'($signed(
      avail_dist
  ));
  assign next_count  = (path_synth_next.num + offset_d2_q == MARK_NUM_W'(build_count_q))
                     ? build_count_q : hold_count_q + NUM_C_W'($signed(
      next_dist
  ));

  // Lines the hold has passed may stay marked in its own frame
  assert property (@(posedge clk) disable iff (!rst_n)
    path_synth_avail.valid && hold_q.valid && path_synth_avail.line != '0
    && (avail_dist != '0 || path_synth_avail.line > hold_q.line)
    |-> path_synth_avail.line <= built_lines_q[avail_count])
  else
    $error(
        "csd_path: line %0d of frame %0d marked before it was built",
        path_synth_avail.line,
        avail_count
    );

  // Mark of the frame being built beside a held one. An empty mark can lag the
  // build by a cycle when a run is finished ahead of the hold.
  assert property (@(posedge clk) disable iff (!rst_n)
    path_synth_next.valid && path_synth_next.line != '0
    |-> path_synth_avail.valid && next_count == build_count_q
        && path_synth_next.line <= built_lines_q[build_count_q])
  else
    $error(
        "csd_path: next mark names line %0d of frame %0d, build at frame %0d with %0d lines",
        path_synth_next.line,
        next_count,
        build_count_q,
        built_lines_q[build_count_q]
    );

  // Bases of at most four frames are kept, and a base ends in the newest frame
  assert property (@(posedge clk) disable iff (!rst_n)
    base_done_valid |-> base_count != '0 && base_done_frame == base_newest_frame)
  else $error("csd_path: base done outside the newest frame with bases");
  assert property (@(posedge clk) disable iff (!rst_n) base_push |-> base_count < 3'd4)
  else $error("csd_path: bases of a fifth frame while four are kept");

  // Ring slots against the rows they hold
  // A build reads its two bases only from slots that still hold them, and no
  // base starts in either slot until the build is done.
  logic [FROW_W:0] ring_row_q[16];

  always_ff @(posedge clk) begin
    if (base_start_valid) begin
      ring_row_q[base_start_slot] <= {base_start_frame, base_start_row};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    build_start |-> ring_row_q[slot_a_d] == {build_frame, row_a}
                    && ring_row_q[slot_b_d] == {build_frame, row_b})
  else $error("csd_path: interval built from a slot that no longer holds its base");
  assert property (@(posedge clk) disable iff (!rst_n)
    build_busy && base_start_valid |-> base_start_slot != slot_a_q && base_start_slot != slot_b_q)
  else $error("csd_path: base started in a slot that an interval build is reading");

  // Skipped intervals
  // Lines of a skipped interval are never reported available before the hold has
  // passed them. A run of skips in one frame keeps the first line of the first.
  logic               skip_rec_valid_q;
  logic [NUM_C_W-1:0] skip_rec_count_q;
  logic [ LINE_W-1:0] skip_rec_first_q;
  logic [ LINE_W-1:0] skip_rec_last_q;
  logic               skip_rec_open;
  logic [ LINE_W-1:0] skip_first_line;

  assign skip_rec_open = skip_rec_valid_q && skip_rec_count_q == build_count_q && !($signed(
      hold_count_q - skip_rec_count_q
  ) > 0 || (hold_count_q == skip_rec_count_q && hold_q.line > skip_rec_last_q));
  assign skip_first_line = (int_id_q == '0) ? '0
                           : (int_id_q == INT_ID_W'(1)) ? LINE_W'(3)
                           : LINE_W'({int_id_q, 2'b00} - 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_rec_valid_q <= 1'b0;
      skip_rec_count_q <= '0;
      skip_rec_first_q <= '0;
      skip_rec_last_q  <= '0;
    end else if (skip) begin
      skip_rec_valid_q <= 1'b1;
      skip_rec_count_q <= build_count_q;
      skip_rec_last_q  <= avail_line_d - 1'b1;
      if (!skip_rec_open) begin
        skip_rec_first_q <= skip_first_line;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    skip_rec_valid_q && path_synth_avail.valid && hold_q.valid
    && hold_count_q == skip_rec_count_q && path_synth_avail.frame == hold_q.frame
    && hold_q.line <= skip_rec_last_q && path_synth_avail.line > hold_q.line
    |-> path_synth_avail.line <= skip_rec_first_q)
  else
    $error(
        "csd_path: line %0d reported available inside the skipped lines %0d to %0d",
        path_synth_avail.line,
        skip_rec_first_q,
        skip_rec_last_q
    );

endmodule
// verilator lint_on UNUSEDSIGNAL

bind csd_path csd_path_chk #(
    .LANES_I(LANES_I),
    .STEPS  (STEPS),
    .NUM_W  (NUM_W)
) u_csd_path_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .csr_all_params       (csr_all_params),
    .line_valid           (line_obs_valid),
    .line_word            (line_obs_word),
    .line_words           (words_q),
    .base_start_valid     (start_valid),
    .base_start_frame     (start_frame),
    .base_start_pset      (start_pset),
    .base_start_row       (start_row),
    .base_start_slot      (start_slot),
    .base_done_valid      (done_valid),
    .base_done_frame      (done_frame),
    .base_newest_frame    (base_frame_q[base_newest].frame),
    .base_word_valid      (base_word_valid),
    .base_word            (base_word),
    .step_valid           (step_d),
    .step_first           (step_cnt == '0),
    .step_cmd_a           (step_cmd_a),
    .step_cmd_b           (step_cmd_b),
    .lane_frac            (lane_frac),
    .lane_step_valid      (lane_step_valid),
    .lane_step_cmd        (lane_step_cmd),
    .lane_dev             (lane_dev),
    .build_start          (build_start_d),
    .build_words          (build_words),
    .build_done           (build_done_d),
    .build_busy           (build_busy_q),
    .build_slot           (build_slot),
    .skip                 (skip_q),
    .slot_a_d             (base_head.first_slot + SLOT_W'(row_a)),
    .slot_b_d             (base_head.first_slot + SLOT_W'(row_b)),
    .slot_a_q             (slot_a_q),
    .slot_b_q             (slot_b_q),
    .path_synth_avail     (path_synth_avail),
    .path_synth_next      (path_synth_next),
    .frame_end_known      (frame_end_known),
    .frame_end_frame      (frame_end_frame),
    .frame_end_run        (frame_end_head.run),
    .frame_end_lines_count(frame_end_head.count),
    .frame_end_push       (frame_end_push),
    .frame_end_full       (frame_end_full),
    .frame_end_merge      (frame_end_merge),
    .frame_end_tail_count (tail_count),
    .build_frame          (build_frame_q),
    .first_interval       (int_id_q == '0),
    .build_interp         (int_interp),
    .interp               (interp_q),
    .in_eof_valid         (in_all_eof_valid),
    .in_eof               (in_all_eof),
    .hold                 (synth_path_hold),
    .hold_q               (hold_q),
    .built_q              (built_q),
    .frame_finish         (frame_finish_d),
    .frame_active         (frame_bases),
    .frame_without_lines  (frame_without_lines),
    .finish_early         (finish_early),
    .finished_next        (finished_next_q),
    .base_push            (base_push),
    .base_count           (base_count),
    .int_id_q             (int_id_q),
    .int_last             (int_last),
    .build_rows           (build_rows),
    .build_lines          (build_lines),
    .int_interp           (int_interp),
    .row_a                (row_a),
    .row_b                (row_b),
    .lines_q              (lines_q),
    .avail_line_d         (avail_line_d),
    .rd_en                (synth_path_rd_en),
    .rd_addr              (synth_path_rd_addr)
);

// Ring of base paths against a plain model of it
// The model takes the builder's writes when they are made, so a write still
// waiting in a bank's queue when its word is read shows up here. Slots that the
// builder is writing are not compared (ring overrun).

// verilator lint_off UNUSEDSIGNAL
module csd_path_base_chk
  import csd_pkg::*;
#(
    parameter int unsigned SLOTS = 16
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          start,
    input logic                          done,
    input logic [     $clog2(SLOTS)-1:0] slot,
    input logic                          cmd_we,
    input logic [           PWORD_W-1:0] cmd_index,
    input logic [          CMD_WORD-1:0] cmd_word,
    input logic                          flag_we,
    input logic [$clog2(W_MAX / 32)-1:0] flag_index,
    input logic [          CMD_WORD-1:0] flag_word,
    input logic                          rd_en,
    input logic [     $clog2(SLOTS)-1:0] rd_slot_a,
    input logic [     $clog2(SLOTS)-1:0] rd_slot_b,
    input logic [           PWORD_W-1:0] rd_index,
    input logic [          CMD_WORD-1:0] cmds_a,
    input logic [          CMD_WORD-1:0] cmds_b,
    input logic [          CMD_WORD-1:0] flags_a,
    input logic [          CMD_WORD-1:0] flags_b
);

  localparam int unsigned FLAG_WORDS = W_MAX / CMD_WORD;
  localparam int unsigned CMD_AW = $clog2(PATH_WORDS_MAX);
  localparam int unsigned FLAG_AW = $clog2(FLAG_WORDS);

  logic [     CMD_WORD-1:0] cmd_mem         [SLOTS][PATH_WORDS_MAX];
  logic                     cmd_known       [SLOTS][PATH_WORDS_MAX];
  logic [     CMD_WORD-1:0] flag_mem        [SLOTS][    FLAG_WORDS];
  logic                     flag_known      [SLOTS][    FLAG_WORDS];
  logic                     building_q;
  logic [$clog2(SLOTS)-1:0] building_slot_q;

  // Expected read data
  logic                     check_q;
  logic                     check_a_q;
  logic                     check_b_q;
  logic                     flag_check_a_q;
  logic                     flag_check_b_q;
  logic [     CMD_WORD-1:0] want_cmds_a_q;
  logic [     CMD_WORD-1:0] want_cmds_b_q;
  logic [     CMD_WORD-1:0] want_flags_a_q;
  logic [     CMD_WORD-1:0] want_flags_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      building_q <= 1'b0;
      check_q <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        for (int i = 0; i < PATH_WORDS_MAX; i++) begin
          cmd_known[s][i] <= 1'b0;
        end
        for (int i = 0; i < FLAG_WORDS; i++) begin
          flag_known[s][i] <= 1'b0;
        end
      end
    end else begin
      check_q <= rd_en;
      if (rd_en) begin
        check_a_q <= !(building_q && rd_slot_a == building_slot_q) && !(start && rd_slot_a == slot);
        check_b_q <= !(building_q && rd_slot_b == building_slot_q) && !(start && rd_slot_b == slot);
        want_cmds_a_q <= cmd_known[rd_slot_a][CMD_AW'(rd_index)]
                         ? cmd_mem[rd_slot_a][CMD_AW'(rd_index)] : '1;
        want_cmds_b_q <= cmd_known[rd_slot_b][CMD_AW'(rd_index)]
                         ? cmd_mem[rd_slot_b][CMD_AW'(rd_index)] : '1;
        flag_check_a_q <= 32'(rd_index) < FLAG_WORDS && flag_known[rd_slot_a][FLAG_AW'(rd_index)];
        flag_check_b_q <= 32'(rd_index) < FLAG_WORDS && flag_known[rd_slot_b][FLAG_AW'(rd_index)];
        if (32'(rd_index) < FLAG_WORDS) begin
          want_flags_a_q <= flag_mem[rd_slot_a][FLAG_AW'(rd_index)];
          want_flags_b_q <= flag_mem[rd_slot_b][FLAG_AW'(rd_index)];
        end
      end
      if (start) begin
        building_q <= 1'b1;
        building_slot_q <= slot;
        for (int i = 0; i < PATH_WORDS_MAX; i++) begin
          cmd_known[slot][i] <= 1'b0;
        end
        for (int i = 0; i < FLAG_WORDS; i++) begin
          flag_known[slot][i] <= 1'b0;
        end
      end
      if (done) begin
        building_q <= 1'b0;
      end
      if (cmd_we) begin
        cmd_mem[slot][CMD_AW'(cmd_index)]   <= cmd_word;
        cmd_known[slot][CMD_AW'(cmd_index)] <= 1'b1;
      end
      if (flag_we) begin
        flag_mem[slot][flag_index]   <= flag_word;
        flag_known[slot][flag_index] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    check_q && check_a_q |-> cmds_a == want_cmds_a_q)
  else $error("csd_path: ring read of base A gave %08x, %08x was written", cmds_a, want_cmds_a_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    check_q && check_b_q |-> cmds_b == want_cmds_b_q)
  else $error("csd_path: ring read of base B gave %08x, %08x was written", cmds_b, want_cmds_b_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    check_q && check_a_q && flag_check_a_q |-> flags_a == want_flags_a_q)
  else $error("csd_path: ring flags of base A %08x, %08x was written", flags_a, want_flags_a_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    check_q && check_b_q && flag_check_b_q |-> flags_b == want_flags_b_q)
  else $error("csd_path: ring flags of base B %08x, %08x was written", flags_b, want_flags_b_q);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind csd_path_base csd_path_base_chk #(
    .SLOTS(SLOTS)
) u_csd_path_base_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start_s3),
    .done      (done_s3),
    .slot      (slot_s3),
    .cmd_we    (cmd_we_s3),
    .cmd_index (cmd_index_s3),
    .cmd_word  (cmd_word_s3),
    .flag_we   (flag_we_s3),
    .flag_index(flag_index_s3),
    .flag_word (flag_word_s3),
    .rd_en     (ctrl_base_rd_en),
    .rd_slot_a (ctrl_base_rd_slot_a),
    .rd_slot_b (ctrl_base_rd_slot_b),
    .rd_index  (ctrl_base_rd_index),
    .cmds_a    (base_ctrl_cmds_a),
    .cmds_b    (base_ctrl_cmds_b),
    .flags_a   (base_ctrl_flags_a),
    .flags_b   (base_ctrl_flags_b)
);
