// Horizontal fill of one sparse field, four pixels per cycle
//
// The staging row is read from the last column down, so the kept sample to
// the right of a pixel is already known and the one to its left comes with
// the word (written there as the row arrived). Each segment gets its slope
// (vb - va) * R(m) and its start value (vb - va) * 4m * R(m) once, and the
// pixels of a group are then an add, a rounding shift and a clamp away. A
// segment whose ends differ by more than four or lie more than 16 columns
// apart flags only its two kept samples, and one that is only too long marks
// its inner pixels as a long gap for the median.

module csd_dense_fill
  import csd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Staging words, last column first
    input logic            stage_fill_valid,
    input logic            stage_fill_first,
    input logic            stage_fill_last,
    input logic [FB_W-1:0] stage_fill_col,
    input logic            stage_fill_kept,
    input logic [ D_W-1:0] stage_fill_d,
    input logic            stage_fill_has_prev,
    input logic [FB_W-1:0] stage_fill_prev_col,
    input logic [ D_W-1:0] stage_fill_prev_d,
    input logic            stage_fill_row_any,
    input logic [ D_W-1:0] stage_fill_row_last_d,

    // Filled group, pixels 4*col to 4*col+3
    output logic                     fill_ring_valid,
    output logic                     fill_ring_last,
    output logic [FB_W-1:0]          fill_ring_col,
    output logic [     3:0]          fill_ring_flag,
    output logic [     3:0]          fill_ring_gap,
    output logic [     3:0][D_W-1:0] fill_ring_d
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned TAB_LEN = FBLOCKS_MAX;
  localparam int unsigned TAB_AW = $clog2(TAB_LEN);
  localparam int unsigned QTAB_W = RECIP_FRAC + 1;
  localparam int unsigned DIFF_W = D_W + 1;
  localparam int unsigned SLOPE_W = DIFF_W + RECIP_W;
  localparam int unsigned ACC_W = DIFF_W + QTAB_W + 1;
  localparam int unsigned ROUND_HALF = 1 << (RECIP_FRAC - 1);
  localparam int unsigned SUM_W = ACC_W - RECIP_FRAC + 1;
  localparam logic signed [DIFF_W-1:0] EDGE_STEP = DIFF_W'(4);
  localparam logic [TAB_AW-1:0] EDGE_SPAN = TAB_AW'(16);

  typedef logic [RECIP_W-1:0] recip_tab_t[TAB_LEN];
  typedef logic [QTAB_W-1:0] span_tab_t[TAB_LEN];

  // Reciprocal table, R(m) = floor((2^20 + 2m) / 4m)
  function automatic recip_tab_t recip_table();
    recip_tab_t tab;
    tab[0] = '0;
    for (int m = 1; m < TAB_LEN; m++) begin
      tab[m] = RECIP_W'(((1 << RECIP_FRAC) + 2 * m) / (4 * m));
    end
    return tab;
  endfunction

  // Span table, 4m * R(m)
  function automatic span_tab_t span_table();
    span_tab_t tab;
    tab[0] = '0;
    for (int m = 1; m < TAB_LEN; m++) begin
      tab[m] = QTAB_W'(4 * m * (((1 << RECIP_FRAC) + 2 * m) / (4 * m)));
    end
    return tab;
  endfunction

  localparam recip_tab_t RECIP_TAB = recip_table();
  localparam span_tab_t SPAN_TAB = span_table();

  typedef struct packed {
    logic signed [SLOPE_W-1:0] slope;
    logic signed [ACC_W-1:0]   acc;
    logic [D_W-1:0]            va;
    logic                      interior;
    logic                      long_gap;
  } segment_t;

  // Stage 1, span and difference
  logic                     valid_s1;
  logic                     first_s1;
  logic                     last_s1;
  logic        [  FB_W-1:0] col_s1;
  logic                     kept_s1;
  logic        [   D_W-1:0] d_s1;
  logic                     has_prev_s1;
  logic        [   D_W-1:0] prev_d_s1;
  logic        [TAB_AW-1:0] span_s1;
  logic signed [DIFF_W-1:0] diff_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= stage_fill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_fill_valid) begin
      first_s1 <= stage_fill_first;
      last_s1 <= stage_fill_last;
      col_s1 <= stage_fill_col;
      kept_s1 <= stage_fill_kept;
      d_s1 <= stage_fill_d;
      has_prev_s1 <= stage_fill_has_prev;
      prev_d_s1 <= stage_fill_prev_d;
      span_s1 <= TAB_AW'(stage_fill_col - stage_fill_prev_col);
      diff_s1 <= $signed({1'b0, stage_fill_d}) - $signed({1'b0, stage_fill_prev_d});
    end
  end

  // Stage 2, table lookup
  logic                      valid_s2;
  logic                      first_s2;
  logic                      last_s2;
  logic        [   FB_W-1:0] col_s2;
  logic                      kept_s2;
  logic        [    D_W-1:0] d_s2;
  logic                      has_prev_s2;
  logic        [    D_W-1:0] prev_d_s2;
  logic signed [ DIFF_W-1:0] diff_s2;
  logic                      edge_s2;
  logic                      long_s2;
  logic        [RECIP_W-1:0] recip_s2;
  logic        [ QTAB_W-1:0] span_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      first_s2 <= first_s1;
      last_s2 <= last_s1;
      col_s2 <= col_s1;
      kept_s2 <= kept_s1;
      d_s2 <= d_s1;
      has_prev_s2 <= has_prev_s1;
      prev_d_s2 <= prev_d_s1;
      diff_s2 <= diff_s1;
      edge_s2 <= diff_s1 > EDGE_STEP || diff_s1 < -EDGE_STEP || span_s1 > EDGE_SPAN;
      long_s2 <= diff_s1 <= EDGE_STEP && diff_s1 >= -EDGE_STEP && span_s1 > EDGE_SPAN;
      recip_s2 <= RECIP_TAB[span_s1];
      span_s2 <= SPAN_TAB[span_s1];
    end
  end

  // Stage 3, slope and start value
  logic                      valid_s3;
  logic                      first_s3;
  logic                      last_s3;
  logic        [   FB_W-1:0] col_s3;
  logic                      kept_s3;
  logic        [    D_W-1:0] d_s3;
  logic                      has_prev_s3;
  logic        [    D_W-1:0] prev_d_s3;
  logic                      edge_s3;
  logic                      long_s3;
  logic signed [SLOPE_W-1:0] slope_s3;
  logic signed [  ACC_W-1:0] start_s3;
  logic signed [SLOPE_W-1:0] slope_d;
  logic signed [  ACC_W-1:0] start_d;

  assign slope_d = diff_s2 * $signed({1'b0, recip_s2});
  assign start_d = diff_s2 * $signed({1'b0, span_s2});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      first_s3 <= first_s2;
      last_s3 <= last_s2;
      col_s3 <= col_s2;
      kept_s3 <= kept_s2;
      d_s3 <= d_s2;
      has_prev_s3 <= has_prev_s2;
      prev_d_s3 <= prev_d_s2;
      edge_s3 <= edge_s2;
      long_s3 <= long_s2;
      slope_s3 <= slope_d;
      start_s3 <= start_d;
    end
  end

  // Stage 4, segment walk
  segment_t segment_q;
  segment_t right_seg_d;
  segment_t left_seg_d;
  segment_t next_seg_d;
  logic signed [ACC_W-1:0] left_slope_d;

  assign left_slope_d = {{(ACC_W - SLOPE_W) {left_seg_d.slope[SLOPE_W-1]}}, left_seg_d.slope};

  always_comb begin
    if (first_s3) begin
      right_seg_d = '{
          slope: '0,
          acc: '0,
          va: stage_fill_row_last_d,
          interior: 1'b0,
          long_gap: 1'b0
      };
    end else begin
      right_seg_d = segment_q;
    end

    if (!kept_s3) begin
      left_seg_d = right_seg_d;
    end else if (has_prev_s3) begin
      left_seg_d = '{
          slope: slope_s3,
          acc: start_s3,
          va: prev_d_s3,
          interior: !edge_s3,
          long_gap: long_s3
      };
    end else begin
      left_seg_d = '{slope: '0, acc: '0, va: d_s3, interior: 1'b0, long_gap: 1'b0};
    end

    next_seg_d = left_seg_d;
    next_seg_d.acc = left_seg_d.acc - (left_slope_d <<< 2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_q <= '0;
    end else if (valid_s3) begin
      segment_q <= next_seg_d;
    end
  end

  logic                valid_s4;
  logic                last_s4;
  logic     [FB_W-1:0] col_s4;
  logic                kept_s4;
  segment_t            left_seg_s4;
  segment_t            right_seg_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      last_s4 <= last_s3;
      col_s4 <= col_s3;
      kept_s4 <= kept_s3;
      left_seg_s4 <= left_seg_d;
      right_seg_s4 <= right_seg_d;
    end
  end

  // Stage 5, slope times pixel offset
  logic                             valid_s5;
  logic                             last_s5;
  logic        [ FB_W-1:0]          col_s5;
  logic        [GROUP-1:0]          flag_s5;
  logic        [GROUP-1:0]          gap_s5;
  logic        [GROUP-1:0][D_W-1:0] va_s5;
  logic signed [ACC_W-1:0]          acc_s5         [GROUP];
  logic signed [ACC_W-1:0]          acc_d          [GROUP];
  logic signed [ACC_W-1:0]          left_slope_s4;
  logic signed [ACC_W-1:0]          right_slope_s4;

  assign left_slope_s4 = {{(ACC_W - SLOPE_W) {left_seg_s4.slope[SLOPE_W-1]}}, left_seg_s4.slope};
  assign right_slope_s4 = {{(ACC_W - SLOPE_W) {right_seg_s4.slope[SLOPE_W-1]}}, right_seg_s4.slope};

  always_comb begin
    acc_d[0] = left_seg_s4.acc - (left_slope_s4 <<< 1);
    acc_d[1] = left_seg_s4.acc - left_slope_s4;
    acc_d[2] = right_seg_s4.acc;
    acc_d[3] = right_seg_s4.acc + right_slope_s4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      last_s5 <= last_s4;
      col_s5 <= col_s4;
      flag_s5[0] <= left_seg_s4.interior;
      flag_s5[1] <= left_seg_s4.interior;
      flag_s5[2] <= right_seg_s4.interior || kept_s4;
      flag_s5[3] <= right_seg_s4.interior;
      gap_s5[0] <= left_seg_s4.long_gap;
      gap_s5[1] <= left_seg_s4.long_gap;
      gap_s5[2] <= right_seg_s4.long_gap && !kept_s4;
      gap_s5[3] <= right_seg_s4.long_gap;
      va_s5[0] <= left_seg_s4.va;
      va_s5[1] <= left_seg_s4.va;
      va_s5[2] <= right_seg_s4.va;
      va_s5[3] <= right_seg_s4.va;
      for (int k = 0; k < GROUP; k++) begin
        acc_s5[k] <= acc_d[k];
      end
    end
  end

  // Stage 6, round and add the left value
  logic                    valid_s6;
  logic                    last_s6;
  logic        [ FB_W-1:0] col_s6;
  logic        [GROUP-1:0] flag_s6;
  logic        [GROUP-1:0] gap_s6;
  logic signed [  SUM_W:0] sum_s6   [GROUP];
  logic signed [ACC_W-1:0] round_d  [GROUP];
  logic signed [  SUM_W:0] sum_d    [GROUP];

  always_comb begin
    for (int k = 0; k < GROUP; k++) begin
      round_d[k] = (acc_s5[k] + $signed(ACC_W'(ROUND_HALF))) >>> RECIP_FRAC;
      sum_d[k]   = $signed(round_d[k][SUM_W:0]) + $signed({{(SUM_W + 1 - D_W) {1'b0}}, va_s5[k]});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      last_s6 <= last_s5;
      col_s6  <= col_s5;
      flag_s6 <= flag_s5;
      gap_s6  <= gap_s5;
      for (int k = 0; k < GROUP; k++) begin
        sum_s6[k] <= sum_d[k];
      end
    end
  end

  // Stage 7, clamp to the disparity range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ring_valid <= 1'b0;
    end else begin
      fill_ring_valid <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      fill_ring_last <= last_s6;
      fill_ring_col  <= col_s6;
      for (int k = 0; k < GROUP; k++) begin
        fill_ring_flag[k] <= flag_s6[k] && stage_fill_row_any;
        fill_ring_gap[k]  <= gap_s6[k] && stage_fill_row_any;
        if (!stage_fill_row_any || sum_s6[k] < 0) begin
          fill_ring_d[k] <= '0;
        end else if (sum_s6[k] > $signed((SUM_W + 1)'(D_MAX))) begin
          fill_ring_d[k] <= D_W'(D_MAX);
        end else begin
          fill_ring_d[k] <= D_W'(sum_s6[k]);
        end
      end
    end
  end

endmodule
