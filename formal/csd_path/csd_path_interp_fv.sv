// Formal harness for the path interpolator lane at W = 4 (six commands per line)

module csd_path_interp_fv
  import csd_pkg::*;
(
    input logic       clk,
    input logic [3:0] any_cmd_a,
    input logic [3:0] any_cmd_b,
    input logic [1:0] any_frac
);

  localparam int unsigned STEPS = 4;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned CMDS = 2 * WIDTH - 2;
  localparam int unsigned LINE_STEPS = (CMDS + STEPS - 1) / STEPS;

  // Reset for the first cycle only
  logic rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // One step per cycle, lines back to back
  logic [1:0] step_q = '0;
  logic [1:0] frac_q = '0;
  logic       first;
  logic       line_end;
  logic [1:0] frac;

  assign first = step_q == '0;
  assign line_end = step_q == 2'(LINE_STEPS - 1);
  assign frac = first ? any_frac : frac_q;

  always @(posedge clk) begin
    if (rst_n) begin
      step_q <= line_end ? '0 : step_q + 1'b1;
      frac_q <= frac;
    end
  end

  logic        [   STEPS-1:0] out_cmd;
  logic                       out_valid;
  logic signed [         2:0] dev;
  logic                       word_valid;
  logic        [CMD_WORD-1:0] word;

  csd_path_interp #(
      .STEPS(STEPS)
  ) u_lane (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_interp_valid     (rst_n),
      .ctrl_interp_first     (first),
      .ctrl_interp_word_end  (line_end),
      .ctrl_interp_frac      (frac),
      .ctrl_interp_cmd_a     (any_cmd_a),
      .ctrl_interp_cmd_b     (any_cmd_b),
      .interp_ctrl_step_valid(out_valid),
      .interp_ctrl_step_cmd  (out_cmd),
      .interp_ctrl_dev       (dev),
      .interp_ctrl_word_valid(word_valid),
      .interp_ctrl_word      (word)
  );

  // ML counts of both bases and of the rounded path, commands past 2W-3 ignored
  logic [      3:0] count_a_q = '0;
  logic [      3:0] count_b_q = '0;
  logic [      3:0] count_a_d;
  logic [      3:0] count_b_d;
  logic [      3:0] in_count_a_q = '0;
  logic [      3:0] in_count_b_q = '0;
  logic [STEPS-1:0] in_cmd_a_q = '0;
  logic [STEPS-1:0] in_cmd_b_q = '0;
  logic [      1:0] in_frac_q = '0;
  logic [      1:0] in_step_q = '0;
  logic [      3:0] count_r_q = '0;
  logic [      3:0] count_r_d;
  logic             far_d;

  always_comb begin
    count_a_d = first ? '0 : count_a_q;
    count_b_d = first ? '0 : count_b_q;
    for (int k = 0; k < STEPS; k++) begin
      if (int'(step_q) * STEPS + k < CMDS) begin
        count_a_d = count_a_d + {3'b000, !any_cmd_a[k]};
        count_b_d = count_b_d + {3'b000, !any_cmd_b[k]};
      end
    end
  end

  always_comb begin
    logic signed [7:0] exact;
    logic signed [7:0] rounded;
    logic [3:0] la;
    logic [3:0] lb;
    la = in_count_a_q;
    lb = in_count_b_q;
    count_r_d = (in_step_q == '0) ? '0 : count_r_q;
    far_d = 1'b0;
    for (int k = 0; k < STEPS; k++) begin
      if (int'(in_step_q) * STEPS + k < CMDS) begin
        la = la + {3'b000, !in_cmd_a_q[k]};
        lb = lb + {3'b000, !in_cmd_b_q[k]};
        count_r_d = count_r_d + {3'b000, !out_cmd[k]};
        exact = 8'(4 - int'(in_frac_q)) * $signed({4'b0000, la}) +
            $signed({6'b000000, in_frac_q}) * $signed({4'b0000, lb});
        rounded = 8'sd4 * $signed({4'b0000, count_r_d});
        if (exact - rounded > 8'sd2 || exact - rounded < -8'sd2) begin
          far_d = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_a_q <= count_a_d;
      count_b_q <= count_b_d;
      in_count_a_q <= first ? '0 : count_a_q;
      in_count_b_q <= first ? '0 : count_b_q;
      in_cmd_a_q <= any_cmd_a;
      in_cmd_b_q <= any_cmd_b;
      in_frac_q <= frac;
      in_step_q <= step_q;
    end
    if (out_valid) begin
      count_r_q <= count_r_d;
    end
  end

  // Both bases are paths of this width
  always @(posedge clk) begin
    if (rst_n && line_end) begin
      assume (count_a_d == 4'(WIDTH - 1));
      assume (count_b_d == 4'(WIDTH - 1));
    end
  end

  // The rounded path stays within half a pixel and ends at (W-1, W-1)
  always @(posedge clk) begin
    if (rst_n) begin
      assert (dev >= -3'sd2 && dev <= 3'sd1);
    end
    if (rst_n && out_valid) begin
      assert (!far_d);
    end
    if (rst_n && out_valid && in_step_q == 2'(LINE_STEPS - 1)) begin
      assert (count_r_d == 4'(WIDTH - 1));
    end
  end

endmodule
