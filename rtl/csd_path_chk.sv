// Checker for csd_path

// The checker takes whole transactions and uses only some of their fields
// verilator lint_off UNUSEDSIGNAL
module csd_path_chk
  import csd_pkg::*;
#(
    parameter int unsigned LANES_I = 4,
    parameter int unsigned STEPS   = 4
) (
    input logic        clk,
    input logic        rst_n,
    input csd_params_t csr_all_params[2],

    // Line paths on the monitor
    input logic           path_mon_word_valid,
    input csd_path_word_t path_mon_word,

    // Base builder writes
    input logic                base_start_valid,
    input logic                base_start_frame,
    input logic                base_done_valid,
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
    input logic                         mon_busy,
    input csd_path_mark_t               path_synth_avail
);

  localparam int unsigned CNT_W_C = XW + 2;
  localparam int unsigned EXACT_W = XW + 5;

  // Line path shape: W - 1 ML and W - 1 MR, nothing past command 2W - 3
  logic [      XW-1:0] mon_width;
  logic [ CNT_W_C-1:0] mon_cmds_total;
  logic [CMD_WORD-1:0] mon_live_mask;
  logic [ CNT_W_C-1:0] mon_ml_q;
  logic [ CNT_W_C-1:0] mon_mr_q;
  logic [ CNT_W_C-1:0] mon_ml_d;
  logic [ CNT_W_C-1:0] mon_mr_d;
  logic [ PWORD_W-1:0] mon_index_q;
  logic [ PWORD_W-1:0] mon_words;

  assign mon_width = csr_all_params[path_mon_word.frame].width;
  assign mon_words = PWORD_W'(mon_width >> 4);

  always_comb begin
    int live;
    live = 2 * int'(mon_width) - 2 - CMD_WORD * int'(path_mon_word.index);
    if (live >= int'(CMD_WORD)) begin
      mon_live_mask = '1;
    end else if (live <= 0) begin
      mon_live_mask = '0;
    end else begin
      mon_live_mask = (CMD_WORD'(1) << live) - 1'b1;
    end
    mon_ml_d = mon_ml_q + CNT_W_C'($countones(~path_mon_word.cmds & mon_live_mask));
    mon_mr_d = mon_mr_q + CNT_W_C'($countones(path_mon_word.cmds & mon_live_mask));
    mon_cmds_total = CNT_W_C'(mon_width) - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_ml_q <= '0;
      mon_mr_q <= '0;
      mon_index_q <= '0;
    end else if (path_mon_word_valid) begin
      mon_ml_q <= path_mon_word.last ? '0 : mon_ml_d;
      mon_mr_q <= path_mon_word.last ? '0 : mon_mr_d;
      mon_index_q <= path_mon_word.last ? '0 : path_mon_word.index + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    path_mon_word_valid |-> (path_mon_word.cmds & ~mon_live_mask) == '0)
  else $error("csd_path: command bits past 2W-3");
  assert property (@(posedge clk) disable iff (!rst_n)
    path_mon_word_valid |-> path_mon_word.index == mon_index_q)
  else $error("csd_path: monitor words out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
    path_mon_word_valid |-> path_mon_word.last == (path_mon_word.index == mon_words - 1'b1))
  else $error("csd_path: last flag not on the final word");
  assert property (@(posedge clk) disable iff (!rst_n)
    path_mon_word_valid |-> mon_ml_d <= mon_cmds_total && mon_mr_d <= mon_cmds_total)
  else $error("csd_path: path leaves the W by W square");
  assert property (@(posedge clk) disable iff (!rst_n)
    path_mon_word_valid && path_mon_word.last
    |-> mon_ml_d == mon_cmds_total && mon_mr_d == mon_cmds_total)
  else $error("csd_path: path does not end at (W-1, W-1)");

  // Base paths hold W - 1 ML; positions past 2W - 3 are never cleared
  logic               base_frame_q;
  logic [CNT_W_C-1:0] base_ml_q;
  logic [CNT_W_C-1:0] base_ml_d;
  logic [     XW-1:0] base_width;

  assign base_width = csr_all_params[base_frame_q].width;
  assign base_ml_d = (base_start_valid ? '0 : base_ml_q) + (base_word_valid ? CNT_W_C'($countones(
      ~base_word
  )) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_frame_q <= 1'b0;
      base_ml_q <= '0;
    end else begin
      if (base_start_valid) begin
        base_frame_q <= base_start_frame;
      end
      base_ml_q <= base_ml_d;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    base_done_valid |-> base_ml_d == CNT_W_C'(base_width) - 1'b1)
  else $error("csd_path: base path without W-1 ML commands");

  // Rounded path within half a pixel of the exact one, E and 4 * lR in quarter pixels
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

  // An interval takes 8 cycles per word, W/2 + 4 in all, which is under 0.6 of
  // the shortest line period W + 64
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

  assert property (@(posedge clk) disable iff (!rst_n) build_done |-> build_cycles_q <= build_limit_q)
  else $error("csd_path: interval build over its cycle budget");

  // The monitor copy is read out before the next interval is complete
  assert property (@(posedge clk) disable iff (!rst_n) build_done |-> !mon_busy)
  else $error("csd_path: monitor readout still busy at the end of a build");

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
    |-> path_synth_avail.line >= avail_q.line)
  else $error("csd_path: available line moved back");

endmodule
// verilator lint_on UNUSEDSIGNAL

bind csd_path csd_path_chk #(
    .LANES_I(LANES_I),
    .STEPS  (STEPS)
) u_csd_path_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_all_params     (csr_all_params),
    .path_mon_word_valid(path_mon_word_valid),
    .path_mon_word      (path_mon_word),
    .base_start_valid   (start_valid),
    .base_start_frame   (start_frame),
    .base_done_valid    (done_valid),
    .base_word_valid    (base_word_valid),
    .base_word          (base_word),
    .step_valid         (step_d),
    .step_first         (step_cnt == '0),
    .step_cmd_a         (step_cmd_a),
    .step_cmd_b         (step_cmd_b),
    .lane_frac          (lane_frac),
    .lane_step_valid    (lane_step_valid),
    .lane_step_cmd      (lane_step_cmd),
    .lane_dev           (lane_dev),
    .build_start        (build_start_d),
    .build_words        (build_words),
    .build_done         (build_done_d),
    .mon_busy           (mon_busy_q),
    .path_synth_avail   (path_synth_avail)
);
