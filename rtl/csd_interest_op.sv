// Four-direction interest operator over a 5x5 window of decimated luma
//
// Columns of five rows shift through a register window. A line starts by filling
// the window with its first column, and two copies of the last column are shifted
// in after eol, so the window is clamped at both image edges. The next line's first
// two columns may come during those two cycles, and they wait in a small start
// window of their own. Each centre goes through absolute differences, two adder
// levels of sums and two levels of maxima.

module csd_interest_op
  import csd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   lbuf_interest_col_valid,
    input  csd_dcol_t              lbuf_interest_col,
    output logic                   op_valid,
    output logic      [PSET_W-1:0] op_pset,
    output logic      [LINE_W-1:0] op_line,
    output logic      [   DXW-1:0] op_x,
    output logic      [ INT_W-1:0] op_value,
    output logic                   op_flush,
    output logic                   op_park
);

  localparam int unsigned SPAN = 5;
  localparam int unsigned DIRS = 4;
  localparam int unsigned TERMS = 4;
  localparam int unsigned ABS_W = LUMA_W;
  localparam int unsigned PAIR_W = LUMA_W + 1;

  typedef logic [SPAN-1:0][LUMA_W-1:0] column_t;

  // Window, column SPAN - 1 newest
  column_t [  SPAN-1:0] win_q;
  logic                 fire_q;
  logic    [PSET_W-1:0] pset_q;
  logic    [LINE_W-1:0] line_q;
  logic    [   DXW-1:0] centre_q;
  logic    [       1:0] flush_q;
  logic                 col_in;
  logic                 flush;
  logic                 park;
  logic                 take;
  logic                 unpark;

  // Start window of a line begun during the flush
  column_t              start_first_q;
  column_t              start_last_q;
  logic                 start_valid_q;
  column_t [  SPAN-1:0] base;

  // The flush keeps the window, so a column that comes during it is parked. Only
  // columns 0 and 1 of the next line can come then, and neither fires a centre.
  assign col_in = lbuf_interest_col_valid;
  assign flush = flush_q != 2'd0;
  assign park = col_in && flush;
  assign take = col_in && !flush;
  assign unpark = !col_in && !flush && start_valid_q;
  assign op_flush = flush;
  assign op_park = park;

  assign base = start_valid_q ? {start_last_q, {(SPAN - 1) {start_first_q}}} : win_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q <= 1'b0;
      flush_q <= 2'd0;
      start_valid_q <= 1'b0;
    end else begin
      if (flush) begin
        fire_q  <= 1'b1;
        flush_q <= flush_q - 1'b1;
      end else if (take) begin
        fire_q  <= lbuf_interest_col.x >= DXW'(2);
        flush_q <= lbuf_interest_col.eol ? 2'd2 : 2'd0;
      end else begin
        fire_q <= 1'b0;
      end
      if (park) begin
        start_valid_q <= 1'b1;
      end else if (take || unpark) begin
        start_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park) begin
      start_last_q <= lbuf_interest_col.luma;
      if (lbuf_interest_col.x == '0) begin
        start_first_q <= lbuf_interest_col.luma;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      centre_q <= centre_q + 1'b1;
      win_q <= {win_q[SPAN-1], win_q[SPAN-1:1]};
    end else if (take) begin
      pset_q   <= lbuf_interest_col.pset;
      line_q   <= lbuf_interest_col.line;
      centre_q <= lbuf_interest_col.x - DXW'(2);
      if (lbuf_interest_col.x == '0) begin
        win_q <= {SPAN{lbuf_interest_col.luma}};
      end else begin
        win_q <= {lbuf_interest_col.luma, base[SPAN-1:1]};
      end
    end else if (unpark) begin
      win_q <= base;
    end
  end

  // Direction pixel pairs
  function automatic logic [ABS_W-1:0] abs_diff(input logic [LUMA_W-1:0] a,
                                                input logic [LUMA_W-1:0] b);
    return (a >= b) ? a - b : b - a;
  endfunction

  logic [DIRS-1:0][TERMS-1:0][ABS_W-1:0] diff_d;

  always_comb begin
    for (int i = 0; i < TERMS; i++) begin
      // Horizontal, vertical, falling and rising diagonal
      diff_d[0][i] = abs_diff(win_q[i][2], win_q[i+1][2]);
      diff_d[1][i] = abs_diff(win_q[2][i], win_q[2][i+1]);
      diff_d[2][i] = abs_diff(win_q[i][i], win_q[i+1][i+1]);
      diff_d[3][i] = abs_diff(win_q[i][SPAN-1-i], win_q[i+1][SPAN-2-i]);
    end
  end

  // Stage 2, absolute differences
  logic                                    valid_s2;
  logic [PSET_W-1:0]                       pset_s2;
  logic [LINE_W-1:0]                       line_s2;
  logic [   DXW-1:0]                       x_s2;
  logic [  DIRS-1:0][TERMS-1:0][ABS_W-1:0] diff_s2;

  // Stage 3, direction sums
  logic                                    valid_s3;
  logic [PSET_W-1:0]                       pset_s3;
  logic [LINE_W-1:0]                       line_s3;
  logic [   DXW-1:0]                       x_s3;
  logic [  DIRS-1:0][INT_W-1:0]            sum_s3;

  // Stage 4, pairwise maxima
  logic                                    valid_s4;
  logic [PSET_W-1:0]                       pset_s4;
  logic [LINE_W-1:0]                       line_s4;
  logic [   DXW-1:0]                       x_s4;
  logic [       1:0][INT_W-1:0]            max_s4;

  // Stage 5, result
  logic                                    valid_s5;
  logic [PSET_W-1:0]                       pset_s5;
  logic [LINE_W-1:0]                       line_s5;
  logic [   DXW-1:0]                       x_s5;
  logic [ INT_W-1:0]                       value_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s2 <= fire_q;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_q) begin
      pset_s2 <= pset_q;
      line_s2 <= line_q;
      x_s2 <= centre_q;
      diff_s2 <= diff_d;
    end
    if (valid_s2) begin
      pset_s3 <= pset_s2;
      line_s3 <= line_s2;
      x_s3 <= x_s2;
      for (int dir = 0; dir < DIRS; dir++) begin
        sum_s3[dir] <= INT_W'(PAIR_W'(diff_s2[dir][0]) + PAIR_W'(diff_s2[dir][1]))
            + INT_W'(PAIR_W'(diff_s2[dir][2]) + PAIR_W'(diff_s2[dir][3]));
      end
    end
    if (valid_s3) begin
      pset_s4 <= pset_s3;
      line_s4 <= line_s3;
      x_s4 <= x_s3;
      max_s4[0] <= (sum_s3[0] >= sum_s3[1]) ? sum_s3[0] : sum_s3[1];
      max_s4[1] <= (sum_s3[2] >= sum_s3[3]) ? sum_s3[2] : sum_s3[3];
    end
    if (valid_s4) begin
      pset_s5 <= pset_s4;
      line_s5 <= line_s4;
      x_s5 <= x_s4;
      value_s5 <= (max_s4[0] >= max_s4[1]) ? max_s4[0] : max_s4[1];
    end
  end

  // Only the slot goes on, for the threshold
  logic unused_frame;
  assign unused_frame = lbuf_interest_col.frame;

  assign op_valid = valid_s5;
  assign op_pset = pset_s5;
  assign op_line = line_s5;
  assign op_x = x_s5;
  assign op_value = value_s5;

endmodule
