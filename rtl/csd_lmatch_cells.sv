// Cell array of one local-matcher lane
//
// Thirty-two cells each hold one search position, and a strip of search columns is
// shifted through them while the reference columns are broadcast, so every cell adds
// one five-row column difference per cycle and all cells finish together. A pipelined
// minimum tree picks the lowest cost with ties to the lower position, and the
// uniqueness test compares every cell's SAD with the winner's SAD plus the margin in
// the stage after the tree. The cells sit in two csd_lmatch_half blocks, and this
// module keeps the pass setup and the penalty ramps and takes the root of the tree.

module csd_lmatch_cells
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass parameters
    input logic                            pass_start,
    input csd_lmatch_pass_t                pass_cfg,
    input logic             [ ALPHA_W-1:0] pass_alpha,
    input logic             [MARGIN_W-1:0] pass_margin,

    // Halves, placed beside the lane
    output csd_lmatch_setup_t       cells_half_setup,
    input  csd_lmatch_cand_t  [1:0] half_cells_cand_s8,
    output csd_lmatch_test_t        cells_half_test_s9,
    input  logic              [1:0] half_cells_close_s10,

    // Winner
    output logic           cells_res_valid,
    output logic           cells_res_rl,
    output logic           cells_res_found,
    output logic [D_W-1:0] cells_res_d,
    output logic           cells_res_unique
);

  typedef struct packed {
    logic                rl;
    logic                split;
    logic [D_W-1:0]      base_a;
    logic [D_W-1:0]      base_b;
    logic [MARGIN_W-1:0] margin;
  } info_t;

  localparam int unsigned REL_W = COL_W + 1;
  localparam int unsigned PROD_W = ALPHA_W + 4;

  function automatic logic upper_wins(input logic lower_ok, input logic [COST_W-1:0] lower_cost,
                                      input logic upper_ok, input logic [COST_W-1:0] upper_cost);
    return upper_ok && (!lower_ok || (upper_cost < lower_cost));
  endfunction

  // Pass setup
  csd_lmatch_pass_t                            cfg_q;
  logic             [ ALPHA_W-1:0]             alpha_q;
  logic             [MARGIN_W-1:0]             margin_q;
  logic             [     D_W-1:0]             dist_a_q;
  logic             [     D_W-1:0]             dist_b_q;
  logic signed      [   REL_W-1:0]             rel_lo_a_q;
  logic signed      [   REL_W-1:0]             rel_hi_a_q;
  logic signed      [   REL_W-1:0]             rel_lo_b_q;
  logic signed      [   REL_W-1:0]             rel_hi_b_q;
  logic                                        setup_s1;
  logic                                        setup_s2;
  logic             [  PROD_W-1:0]             prod_lo_a_q;
  logic             [  PROD_W-1:0]             prod_hi_a_q;
  logic             [  PROD_W-1:0]             prod_lo_b_q;
  logic             [  PROD_W-1:0]             prod_hi_b_q;
  logic             [  LCELLS-1:0]             legal_q;
  logic             [  LCELLS-1:0]             range_q;

  // Penalty ramps
  logic                                        ramp_a_on_q;
  logic                                        ramp_b_on_q;
  logic             [   PEN_W-1:0]             ramp_a_pen_q;
  logic             [   PEN_W-1:0]             ramp_b_pen_q;
  logic             [   POS_W-1:0]             ramp_a_pos_q;
  logic             [   POS_W-1:0]             ramp_b_pos_q;
  logic             [  CELL_W-1:0]             ramp_a_index_q;
  logic             [  CELL_W-1:0]             ramp_b_index_q;
  logic             [  CELL_W-1:0]             ramp_a_end_q;
  logic             [  LCELLS-1:0][ PEN_W-1:0] pen_q;

  // Halves
  logic             [         1:0]             half_valid_s8;
  logic             [         1:0]             half_ok_s8;
  logic             [         1:0][COST_W-1:0] half_cost_s8;
  logic             [         1:0][ SAD_W-1:0] half_sad_s8;
  logic             [         1:0][CELL_W-1:0] half_index_s8;

  // Root of the tree
  info_t                                       info_s8;
  logic                                        root_upper_s8;
  logic             [   THR_W-1:0]             thr_lower_s8;
  logic             [   THR_W-1:0]             thr_upper_s8;
  logic                                        win_ok_s9;
  logic             [  CELL_W-1:0]             win_index_s9;
  logic             [   THR_W-1:0]             thr_s9;
  info_t                                       info_s9;
  logic                                        valid_s9;
  logic                                        unused_cells;

  // Pass setup, first cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_s1 <= 1'b0;
      setup_s2 <= 1'b0;
    end else begin
      setup_s1 <= pass_start;
      setup_s2 <= setup_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      cfg_q <= pass_cfg;
      alpha_q <= pass_alpha;
      margin_q <= pass_margin;
      dist_a_q <= (pass_cfg.base_a >= pass_cfg.prior.d) ? pass_cfg.base_a - pass_cfg.prior.d
                                                         : pass_cfg.prior.d - pass_cfg.base_a;
      dist_b_q <= (pass_cfg.base_b >= pass_cfg.prior.d) ? pass_cfg.base_b - pass_cfg.prior.d
                                                         : pass_cfg.prior.d - pass_cfg.base_b;
      rel_lo_a_q <= REL_W'(pass_cfg.legal_lo) - REL_W'($signed({1'b0, pass_cfg.base_a}));
      rel_hi_a_q <= REL_W'(pass_cfg.legal_hi) - REL_W'($signed({1'b0, pass_cfg.base_a}));
      rel_lo_b_q <= REL_W'(pass_cfg.legal_lo) - REL_W'($signed({1'b0, pass_cfg.base_b}));
      rel_hi_b_q <= REL_W'(pass_cfg.legal_hi) - REL_W'($signed({1'b0, pass_cfg.base_b}));
    end
  end

  // Pass setup, second cycle
  always_ff @(posedge clk) begin
    if (setup_s1) begin
      prod_lo_a_q <= alpha_q * dist_a_q[3:0];
      prod_hi_a_q <= alpha_q * dist_a_q[7:4];
      prod_lo_b_q <= alpha_q * dist_b_q[3:0];
      prod_hi_b_q <= alpha_q * dist_b_q[7:4];
      for (int k = 0; k < LCELLS; k++) begin
        if (cfg_q.split && (k >= HALF_CELLS)) begin
          legal_q[k] <= (REL_W'(k - int'(HALF_CELLS)) >= rel_lo_b_q)
                      && (REL_W'(k - int'(HALF_CELLS)) <= rel_hi_b_q);
        end else begin
          legal_q[k] <= (REL_W'(k) >= rel_lo_a_q) && (REL_W'(k) <= rel_hi_a_q)
                      && (cfg_q.split || (SPAN_W'(k) < cfg_q.span));
        end
        range_q[k] <= cfg_q.split
                    || ((CELL_W'(k) >= cfg_q.range_first) && (CELL_W'(k) <= cfg_q.range_last));
      end
    end
  end

  // Penalty ramps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_a_on_q <= 1'b0;
      ramp_b_on_q <= 1'b0;
    end else if (setup_s2) begin
      ramp_a_on_q <= 1'b1;
      ramp_b_on_q <= cfg_q.split;
    end else begin
      if (ramp_a_on_q && (ramp_a_index_q == ramp_a_end_q)) begin
        ramp_a_on_q <= 1'b0;
      end
      if (ramp_b_on_q && (ramp_b_index_q == CELL_W'(LCELLS - 1))) begin
        ramp_b_on_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_s2) begin
      ramp_a_pen_q   <= PEN_W'(prod_lo_a_q) + (PEN_W'(prod_hi_a_q) << 4);
      ramp_b_pen_q   <= PEN_W'(prod_lo_b_q) + (PEN_W'(prod_hi_b_q) << 4);
      ramp_a_pos_q   <= POS_W'(cfg_q.base_a);
      ramp_b_pos_q   <= POS_W'(cfg_q.base_b);
      ramp_a_index_q <= '0;
      ramp_b_index_q <= CELL_W'(HALF_CELLS);
      ramp_a_end_q   <= cfg_q.split ? CELL_W'(HALF_CELLS - 1) : CELL_W'(LCELLS - 1);
    end else begin
      if (ramp_a_on_q) begin
        ramp_a_pen_q <= (ramp_a_pos_q >= POS_W'(cfg_q.prior.d)) ? ramp_a_pen_q + PEN_W'(alpha_q)
                                                                 : ramp_a_pen_q - PEN_W'(alpha_q);
        ramp_a_pos_q <= ramp_a_pos_q + 1'b1;
        ramp_a_index_q <= ramp_a_index_q + 1'b1;
      end
      if (ramp_b_on_q) begin
        ramp_b_pen_q <= (ramp_b_pos_q >= POS_W'(cfg_q.prior.d)) ? ramp_b_pen_q + PEN_W'(alpha_q)
                                                                 : ramp_b_pen_q - PEN_W'(alpha_q);
        ramp_b_pos_q <= ramp_b_pos_q + 1'b1;
        ramp_b_index_q <= ramp_b_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LCELLS; k++) begin
      if (ramp_a_on_q && (ramp_a_index_q == CELL_W'(k))) begin
        pen_q[k] <= cfg_q.prior.valid ? ramp_a_pen_q : '0;
      end else if (ramp_b_on_q && (ramp_b_index_q == CELL_W'(k))) begin
        pen_q[k] <= cfg_q.prior.valid ? ramp_b_pen_q : '0;
      end
    end
  end

  // Halves
  assign cells_half_setup = '{
          legal: legal_q,
          range: range_q,
          pen: pen_q,
          rl: cfg_q.rl,
          split: cfg_q.split,
          base_a: cfg_q.base_a,
          base_b: cfg_q.base_b,
          margin: margin_q
      };
  assign cells_half_test_s9 = '{
          test: valid_s9,
          win: win_index_s9,
          thr: thr_s9,
          split: info_s9.split
      };

  for (genvar half = 0; half < 2; half++) begin : g_cand
    assign half_valid_s8[half] = half_cells_cand_s8[half].valid;
    assign half_ok_s8[half]    = half_cells_cand_s8[half].ok;
    assign half_cost_s8[half]  = half_cells_cand_s8[half].cost;
    assign half_sad_s8[half]   = half_cells_cand_s8[half].sad;
    assign half_index_s8[half] = half_cells_cand_s8[half].index;
  end

  // Both thresholds are summed beside the root comparison, which only selects one
  assign info_s8 = '{
          rl: half_cells_cand_s8[0].rl,
          split: half_cells_cand_s8[0].split,
          base_a: half_cells_cand_s8[0].base_a,
          base_b: half_cells_cand_s8[0].base_b,
          margin: half_cells_cand_s8[0].margin
      };
  assign root_upper_s8 = upper_wins(half_ok_s8[0], half_cost_s8[0], half_ok_s8[1], half_cost_s8[1]);
  assign thr_lower_s8 = THR_W'(half_sad_s8[0]) + THR_W'(info_s8.margin);
  assign thr_upper_s8 = THR_W'(half_sad_s8[1]) + THR_W'(info_s8.margin);

  // Tree root and result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
      cells_res_valid <= 1'b0;
    end else begin
      valid_s9 <= half_valid_s8[0];
      cells_res_valid <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid_s8[0]) begin
      win_ok_s9 <= root_upper_s8 ? half_ok_s8[1] : half_ok_s8[0];
      win_index_s9 <= root_upper_s8 ? half_index_s8[1] : half_index_s8[0];
      thr_s9 <= root_upper_s8 ? thr_upper_s8 : thr_lower_s8;
      info_s9 <= info_s8;
    end
    if (valid_s9) begin
      cells_res_rl <= info_s9.rl;
      cells_res_found <= win_ok_s9;
      if (info_s9.split && win_index_s9[CELL_W-1]) begin
        cells_res_d <= info_s9.base_b + D_W'(win_index_s9[CELL_W-2:0]);
      end else begin
        cells_res_d <= info_s9.base_a + D_W'(win_index_s9);
      end
    end
  end

  // Valid with the winner
  assign cells_res_unique = (half_cells_close_s10 == '0);

  // The upper half's copy of the pass fields matches the lower one's, the span
  // is used by the mask alone, and the margin is spent on the threshold.
  assign unused_cells = ^{half_valid_s8[1], half_cells_cand_s8[1].rl, half_cells_cand_s8[1].split,
                          half_cells_cand_s8[1].base_a, half_cells_cand_s8[1].base_b,
                          half_cells_cand_s8[1].margin, cfg_q.span,
                          cfg_q.legal_lo, cfg_q.legal_hi, info_s9.margin};

endmodule
