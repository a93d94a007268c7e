// Sixteen cells of a local-matcher lane, hardened once and placed twice
//
// The search chain enters the lower half from stream a and the upper half from
// the lower one, or from stream b in two windows. Each half accumulates its own
// costs and SADs, reduces its cells to one candidate over two stages of the
// minimum tree, and later tests its cells against the lane's winner for the
// uniqueness flag. The upper half is told apart by cells_half_upper alone, so
// both halves are the same block, and every port meets a register on at least
// one side.

module csd_lmatch_half
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cells_half_upper,

    // Pass setup
    input logic [HALF_CELLS-1:0]            cells_half_legal,
    input logic [HALF_CELLS-1:0]            cells_half_range,
    input logic [HALF_CELLS-1:0][PEN_W-1:0] cells_half_pen,
    input logic                             cells_half_rl,
    input logic                             cells_half_split,
    input logic [       D_W-1:0]            cells_half_base_a,
    input logic [       D_W-1:0]            cells_half_base_b,
    input logic [  MARGIN_W-1:0]            cells_half_margin,

    // Stream columns, registered in the lane
    input logic            stream_valid_s1,
    input logic            stream_split_s1,
    input csd_lmatch_col_t stream_col_a_s1,
    input csd_lmatch_col_t stream_col_b_s1,
    input csd_lmatch_col_t stream_ref_s1,
    input logic            stream_ref_on_s1,
    input logic            stream_first_s1,
    input logic            stream_last_s1,

    // Search chain across the halves
    input  csd_lmatch_col_t below_half_col_s2,
    output csd_lmatch_col_t half_above_col_s2,

    // Candidate of the half
    output logic                half_cells_valid_s8,
    output logic                half_cells_ok_s8,
    output logic [  COST_W-1:0] half_cells_cost_s8,
    output logic [   SAD_W-1:0] half_cells_sad_s8,
    output logic [  CELL_W-1:0] half_cells_index_s8,
    output logic                half_cells_rl_s8,
    output logic                half_cells_split_s8,
    output logic [     D_W-1:0] half_cells_base_a_s8,
    output logic [     D_W-1:0] half_cells_base_b_s8,
    output logic [MARGIN_W-1:0] half_cells_margin_s8,

    // Uniqueness test against the lane's winner
    input  logic                                               cells_half_test_s9,
    input  logic [                                 CELL_W-1:0] cells_half_win_s9,
    input  logic [((SAD_W > MARGIN_W) ? SAD_W : MARGIN_W) : 0] cells_half_thr_s9,
    input  logic                                               cells_half_split_s9,
    output logic                                               half_cells_close_s10
);

  typedef struct packed {
    logic              ok;
    logic [COST_W-1:0] cost;
    logic [SAD_W-1:0]  sad;
    logic [CELL_W-1:0] index;
  } cand_t;

  typedef struct packed {
    logic                rl;
    logic                split;
    logic [D_W-1:0]      base_a;
    logic [D_W-1:0]      base_b;
    logic [MARGIN_W-1:0] margin;
  } info_t;


  function automatic logic upper_wins(input logic lower_ok, input logic [COST_W-1:0] lower_cost,
                                      input logic upper_ok, input logic [COST_W-1:0] upper_cost);
    return upper_ok && (!lower_ok || (upper_cost < lower_cost));
  endfunction

  function automatic cand_t pick(input cand_t lower, input cand_t upper);
    return upper_wins(lower.ok, lower.cost, upper.ok, upper.cost) ? upper : lower;
  endfunction

  // Cell k is a neighbour of the winner w when it holds w - 1, w or w + 1. In
  // two windows, cells 15 and 16 hold positions at least two apart.
  function automatic logic near(input logic [CELL_W-1:0] k, input logic [CELL_W-1:0] w,
                                input logic split);
    return (k == w)
        || ((k == w + 1'b1) && (w != CELL_W'(LCELLS - 1))
            && !(split && (w == CELL_W'(HALF_CELLS - 1))))
        || ((k + 1'b1 == w) && (w != '0) && !(split && (w == CELL_W'(HALF_CELLS))));
  endfunction

  // Column pipeline
  csd_lmatch_col_t                              chain_s2  [HALF_CELLS];
  csd_lmatch_col_t                              ref_s2;
  logic                                         ref_on_s2;
  logic                                         first_s2;
  logic                                         last_s2;
  logic            [  WIN_ROWS-1:0][DIFF_W-1:0] diff_s3   [HALF_CELLS];
  logic                                         ref_on_s3;
  logic                                         first_s3;
  logic                                         last_s3;
  logic            [      DIFF_W:0]             sum01_s4  [HALF_CELLS];
  logic            [      DIFF_W:0]             sum23_s4  [HALF_CELLS];
  logic            [    DIFF_W-1:0]             sum4_s4   [HALF_CELLS];
  logic                                         ref_on_s4;
  logic                                         first_s4;
  logic                                         last_s4;
  logic            [  COLSAD_W-1:0]             colsad_s5 [HALF_CELLS];
  logic                                         ref_on_s5;
  logic                                         first_s5;
  logic                                         last_s5;
  logic            [    COST_W-1:0]             acc_s6    [HALF_CELLS];
  logic            [     SAD_W-1:0]             sad_s6    [HALF_CELLS];
  logic            [HALF_CELLS-1:0]             ok_s6;
  logic            [HALF_CELLS-1:0]             pick_s6;
  info_t                                        info_s6;
  logic                                         done_s6;

  // Minimum tree
  cand_t                                        level2_s7 [         4];
  info_t                                        info_s7;
  logic                                         valid_s7;
  logic                                         valid_s8;
  cand_t                                        best_s8;
  info_t                                        info_s8;

  // Uniqueness test
  logic            [    CELL_W-1:0]             cell_k    [HALF_CELLS];
  logic            [HALF_CELLS-1:0]             rival;

  for (genvar position = 0; position < HALF_CELLS; position++) begin : g_index
    assign cell_k[position] = {cells_half_upper, (CELL_W - 1)'(position)};
  end

  function automatic cand_t leaf(input logic [CELL_W-2:0] k);
    return '{ok: pick_s6[k], cost: acc_s6[k], sad: sad_s6[k], index: cell_k[k]};
  endfunction

  // Flag pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_on_s2 <= 1'b0;
      first_s2  <= 1'b0;
      last_s2   <= 1'b0;
      ref_on_s3 <= 1'b0;
      first_s3  <= 1'b0;
      last_s3   <= 1'b0;
      ref_on_s4 <= 1'b0;
      first_s4  <= 1'b0;
      last_s4   <= 1'b0;
      ref_on_s5 <= 1'b0;
      first_s5  <= 1'b0;
      last_s5   <= 1'b0;
      done_s6   <= 1'b0;
    end else begin
      ref_on_s2 <= stream_valid_s1 && stream_ref_on_s1;
      first_s2  <= stream_valid_s1 && stream_first_s1;
      last_s2   <= stream_valid_s1 && stream_last_s1;
      ref_on_s3 <= ref_on_s2;
      first_s3  <= first_s2;
      last_s3   <= last_s2;
      ref_on_s4 <= ref_on_s3;
      first_s4  <= first_s3;
      last_s4   <= last_s3;
      ref_on_s5 <= ref_on_s4;
      first_s5  <= first_s4;
      last_s5   <= last_s4;
      done_s6   <= last_s5;
    end
  end

  // Search chain
  always_ff @(posedge clk) begin
    if (stream_valid_s1) begin
      if (!cells_half_upper) begin
        chain_s2[0] <= stream_col_a_s1;
      end else begin
        chain_s2[0] <= stream_split_s1 ? stream_col_b_s1 : below_half_col_s2;
      end
      for (int k = 1; k < HALF_CELLS; k++) begin
        chain_s2[k] <= chain_s2[k-1];
      end
      ref_s2 <= stream_ref_s1;
    end
  end

  assign half_above_col_s2 = chain_s2[HALF_CELLS-1];

  // Absolute differences
  always_ff @(posedge clk) begin
    if (ref_on_s2) begin
      for (int k = 0; k < HALF_CELLS; k++) begin
        for (int r = 0; r < WIN_ROWS; r++) begin
          diff_s3[k][r] <= (chain_s2[k][r] >= ref_s2[r]) ? chain_s2[k][r] - ref_s2[r]
                                                         : ref_s2[r] - chain_s2[k][r];
        end
      end
    end
  end

  // Column sum over two stages
  always_ff @(posedge clk) begin
    if (ref_on_s3) begin
      for (int k = 0; k < HALF_CELLS; k++) begin
        sum01_s4[k] <= {1'b0, diff_s3[k][0]} + {1'b0, diff_s3[k][1]};
        sum23_s4[k] <= {1'b0, diff_s3[k][2]} + {1'b0, diff_s3[k][3]};
        sum4_s4[k]  <= diff_s3[k][4];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ref_on_s4) begin
      for (int k = 0; k < HALF_CELLS; k++) begin
        colsad_s5[k] <= COLSAD_W'(sum01_s4[k]) + COLSAD_W'(sum23_s4[k]) + COLSAD_W'(sum4_s4[k]);
      end
    end
  end

  // Cost and SAD accumulation
  always_ff @(posedge clk) begin
    if (ref_on_s5) begin
      for (int k = 0; k < HALF_CELLS; k++) begin
        acc_s6[k] <= (first_s5 ? COST_W'(cells_half_pen[k]) : acc_s6[k]) + COST_W'(colsad_s5[k]);
        sad_s6[k] <= (first_s5 ? '0 : sad_s6[k]) + SAD_W'(colsad_s5[k]);
      end
    end
    if (first_s5) begin
      ok_s6 <= cells_half_legal;
      pick_s6 <= cells_half_legal & cells_half_range;
      info_s6.rl <= cells_half_rl;
      info_s6.split <= cells_half_split;
      info_s6.base_a <= cells_half_base_a;
      info_s6.base_b <= cells_half_base_b;
      info_s6.margin <= cells_half_margin;
    end
  end

  // Minimum over the half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s7 <= done_s6;
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (done_s6) begin
      for (int n = 0; n < 4; n++) begin
        level2_s7[n] <= pick(
            pick(
                leaf((CELL_W - 1)'(4 * n)), leaf((CELL_W - 1)'(4 * n + 1))
            ),
            pick(
                leaf((CELL_W - 1)'(4 * n + 2)), leaf((CELL_W - 1)'(4 * n + 3)))
        );
      end
      info_s7 <= info_s6;
    end
    if (valid_s7) begin
      best_s8 <= pick(pick(level2_s7[0], level2_s7[1]), pick(level2_s7[2], level2_s7[3]));
      info_s8 <= info_s7;
    end
  end

  assign half_cells_valid_s8 = valid_s8;
  assign half_cells_ok_s8 = best_s8.ok;
  assign half_cells_cost_s8 = best_s8.cost;
  assign half_cells_sad_s8 = best_s8.sad;
  assign half_cells_index_s8 = best_s8.index;
  assign half_cells_rl_s8 = info_s8.rl;
  assign half_cells_split_s8 = info_s8.split;
  assign half_cells_base_a_s8 = info_s8.base_a;
  assign half_cells_base_b_s8 = info_s8.base_b;
  assign half_cells_margin_s8 = info_s8.margin;

  // Uniqueness test
  // It runs on the SAD alone, around the cost winner. The next pass reaches the
  // accumulators four cycles after done_s6 at the earliest, because a pass streams
  // at least five positions, so they still hold this pass here.
  always_comb begin
    for (int k = 0; k < HALF_CELLS; k++) begin
      rival[k] = ok_s6[k] && !near(cell_k[k], cells_half_win_s9, cells_half_split_s9) &&
          (THR_W'(sad_s6[k]) <= cells_half_thr_s9);
    end
  end

  always_ff @(posedge clk) begin
    if (cells_half_test_s9) begin
      half_cells_close_s10 <= |rival;
    end
  end

endmodule
