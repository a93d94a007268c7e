// Path interpolator lane, four commands per cycle
//
// The lane walks two base paths command by command and keeps only the
// deviation D = E - 4 * lR between the exact path (quarter pixels) and the
// rounded one. A step takes ML when D plus the exact increment reaches 2, so
// D stays in [-2, 1] and the rounded path never leaves the exact one by more
// than half a pixel.

module csd_path_interp
  import csd_pkg::*;
#(
    parameter int unsigned STEPS = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ctrl_interp_valid,
    input  logic                       ctrl_interp_first,
    input  logic                       ctrl_interp_word_end,
    input  logic        [         1:0] ctrl_interp_frac,
    input  logic        [   STEPS-1:0] ctrl_interp_cmd_a,
    input  logic        [   STEPS-1:0] ctrl_interp_cmd_b,
    output logic                       interp_ctrl_step_valid,
    output logic        [   STEPS-1:0] interp_ctrl_step_cmd,
    output logic signed [         2:0] interp_ctrl_dev,
    output logic                       interp_ctrl_word_valid,
    output logic        [CMD_WORD-1:0] interp_ctrl_word
);

  localparam int unsigned DEV_W = 3;
  localparam int unsigned E_W = 4;
  localparam int signed TIE = 2;
  localparam int signed PIXEL = 4;

  logic signed [DEV_W-1:0] dev_q;
  logic signed [DEV_W-1:0] dev_chain[STEPS+1];
  logic        [STEPS-1:0] cmd_d;
  logic        [      2:0] weight_b;
  logic        [      2:0] weight_a;

  assign weight_b = {1'b0, ctrl_interp_frac};
  assign weight_a = 3'd4 - weight_b;

  // Rounding chain, MR encoded as 1
  always_comb begin
    dev_chain[0] = ctrl_interp_first ? '0 : dev_q;
    for (int k = 0; k < STEPS; k++) begin
      logic signed [E_W-1:0] step_e;
      step_e = E_W'(dev_chain[k]);
      if (!ctrl_interp_cmd_a[k]) begin
        step_e = step_e + $signed({1'b0, weight_a});
      end
      if (!ctrl_interp_cmd_b[k]) begin
        step_e = step_e + $signed({1'b0, weight_b});
      end
      if (step_e >= E_W'(TIE)) begin
        cmd_d[k] = 1'b0;
        dev_chain[k+1] = DEV_W'(step_e - E_W'(PIXEL));
      end else begin
        cmd_d[k] = 1'b1;
        dev_chain[k+1] = DEV_W'(step_e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_q <= '0;
      interp_ctrl_step_valid <= 1'b0;
      interp_ctrl_step_cmd <= '0;
      interp_ctrl_word_valid <= 1'b0;
      interp_ctrl_word <= '0;
    end else begin
      interp_ctrl_step_valid <= ctrl_interp_valid;
      interp_ctrl_word_valid <= ctrl_interp_valid && ctrl_interp_word_end;
      if (ctrl_interp_valid) begin
        dev_q <= dev_chain[STEPS];
        interp_ctrl_step_cmd <= cmd_d;
        interp_ctrl_word <= {cmd_d, interp_ctrl_word[CMD_WORD-1:STEPS]};
      end
    end
  end

  assign interp_ctrl_dev = dev_q;

endmodule
