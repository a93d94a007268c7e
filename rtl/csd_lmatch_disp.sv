// Block dispatcher of the local matcher
//
// For each block of the row, in column order, it gathers the global
// candidates of its own block-row and the one above, the spatial and the
// prior candidates, moves the search range inside [0, D_MAX], splits a wide
// range into two windows and counts the legal positions. A one-window range
// is then widened to a window of 32 positions, whose guard positions the
// lanes search for the uniqueness test only. Searchable blocks go to any free
// lane with the bounds of their spatial candidates, and the others are
// written out as invalid, among them every block whose own global block is
// ambiguous.

module csd_lmatch_disp
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Global rows
    input  logic                                   in_all_sof_valid,
    input  logic                                   in_all_sof_frame,
    input  logic          [PSET_W-1:0]             in_all_sof_pset,
    input  logic                                   gmatch_lmatch_gres_valid,
    input  csd_gres_row_t                          gmatch_lmatch_gres,
    output logic          [       3:0]             disp_ctrl_gres_done,
    output logic          [       3:0]             disp_ctrl_gres_frame,
    output logic          [       3:0][PSET_W-1:0] disp_ctrl_gres_pset,
    output logic          [ PSETS-1:0][       1:0] disp_ctrl_gres_base,
    output logic          [       3:0][BROW_W-1:0] disp_ctrl_gres_brow,

    // Row control
    input  logic                         ctrl_row_start,
    input  logic            [FROW_W-1:0] ctrl_row,
    input  logic            [       1:0] ctrl_bank,
    input  logic            [  FB_W-1:0] ctrl_blocks,
    input  csd_lmatch_ctx_t              ctx,
    input  logic                         ctrl_abort,
    output logic                         disp_ctrl_busy,

    // Candidate and prior reads
    output logic                   disp_cand_en,
    output logic        [FB_W-1:0] disp_cand_col,
    input  csd_sparse_t            rowbuf_disp_cand,
    input  logic                   rowbuf_disp_busy,
    output logic                   disp_prior_en,
    output logic        [FB_W-1:0] disp_prior_col,
    input  csd_prior_t             prior_disp_sample,
    input  logic                   prior_disp_busy,

    // Jobs
    input  logic              [LANES-1:0] lane_disp_free,
    output logic              [LANES-1:0] disp_lane_job_valid,
    output csd_lmatch_job_t               disp_lane_job,
    output csd_lmatch_above_t             disp_rowbuf_above,

    // Blocks without a search
    output logic            disp_rowbuf_valid,
    output csd_lmatch_res_t disp_rowbuf_res,
    input  logic            rowbuf_disp_ack
);

  localparam int unsigned CANDS = 10;
  localparam int unsigned GBANKS = 4;
  localparam int unsigned STAGES = 9;
  localparam int unsigned V_W = POS_W + 1;
  localparam int unsigned GROW_W = $clog2(GBLOCKS_MAX + 1);
  localparam int unsigned GIDX_W = $clog2(GBLOCKS_MAX);

  typedef logic signed [V_W-1:0] val_t;
  typedef logic signed [COL_W-1:0] col_t;

  typedef struct packed {
    logic [FB_W-1:0]           block;
    logic [XW-1:0]             x;
    csd_prior_t                prior;
    logic [CANDS-1:0]          cand_ok;
    logic [CANDS-1:0][D_W-1:0] cand_d;
    logic                      any;
    logic                      veto;
    csd_lmatch_above_t         above;
    val_t [3:0]                low;
    val_t [3:0]                high;
    val_t                      lo;
    val_t                      hi;
    val_t                      lo_down;
    logic                      over;
    col_t                      xo;
    col_t                      legal_lo;
    col_t                      legal_hi;
    logic                      split;
    val_t                      a_hi;
    val_t                      b_lo;
    col_t                      a_first;
    col_t                      a_last;
    col_t                      b_first;
    col_t                      b_last;
    col_t                      len_a;
    col_t                      len_b;
    val_t                      diff;
    val_t                      room;
    val_t                      guard_lo;
    val_t                      guard_hi;
    val_t                      base;
    val_t                      width;
    val_t                      range_last;
  } flow_t;

  function automatic val_t vmin(input val_t a, input val_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic val_t vmax(input val_t a, input val_t b);
    return (b > a) ? b : a;
  endfunction

  // Stage 0 groups
  // Own global row, spatial, prior with one global of the row above, and the rest.
  function automatic int group_of(input int cand);
    return (cand < 3) ? 0 : (cand < 6) ? 1 : (cand < 8) ? 2 : 3;
  endfunction

  function automatic col_t cmax(input col_t a, input col_t b);
    return (b > a) ? b : a;
  endfunction

  function automatic col_t cmin(input col_t a, input col_t b);
    return (b < a) ? b : a;
  endfunction

  // Global results, four block-rows
  csd_gres_t   [2**GIDX_W-1:0]             gres_q       [GBANKS];
  logic        [2**GIDX_W-1:0]             gres_amb_q   [GBANKS];
  logic        [   GBANKS-1:0]             gres_done_q;
  logic        [   GBANKS-1:0]             gres_frame_q;
  logic        [   GBANKS-1:0][PSET_W-1:0] gres_pset_q;
  logic        [   GBANKS-1:0][BROW_W-1:0] gres_brow_q;
  logic        [          1:0]             gres_bank_q;
  logic        [    PSETS-1:0][       1:0] gres_base_q;
  logic        [          1:0]             wr_base_q;
  logic        [          1:0]             wr_next_q;
  logic        [          1:0]             wr_bank_q;
  logic        [          1:0]             wr_bank;
  logic                                    use_above_q;
  logic        [   GROW_W-1:0]             gblocks;

  // Read sweep
  logic                                    issue_q;
  logic        [     FB_W-1:0]             issue_col_q;
  logic                                    use_cand_q;
  logic                                    adv;
  logic                                    issue_go;
  logic                                    r_valid_q;
  logic        [     FB_W-1:0]             r_col_q;
  csd_sparse_t [          2:0]             cand_win_q;
  csd_prior_t  [          1:0]             prior_win_q;
  logic                                    w_valid_q;
  logic        [     FB_W-1:0]             w_block_q;

  // Candidate pipeline
  logic        [   STAGES-1:0]             valid_q;
  flow_t                                   flow_q       [STAGES];
  flow_t                                   flow_in;
  flow_t                                   flow_next    [STAGES];
  flow_t                                   last_flow;
  logic                                    out_search;
  logic                                    out_taken;
  logic                                    free_any;
  logic        [   LANE_W-1:0]             free_lane;

  assign gblocks = GROW_W'(ctx.width >> 5);

  // Global row store
  // Block-row g of a frame goes to bank (base + g) mod 4, where base is the bank
  // after the last block-row written. So the next frame's block-row 0 never lands
  // in the two banks that the last rows of the frame before may still read.
  assign wr_bank = (gmatch_lmatch_gres.block != '0) ? wr_bank_q
                 : (gmatch_lmatch_gres.brow == '0) ? wr_next_q
                 : wr_base_q + gmatch_lmatch_gres.brow[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gres_done_q  <= '0;
      gres_frame_q <= '0;
      gres_pset_q  <= '0;
      gres_brow_q  <= '0;
      gres_base_q  <= '0;
      wr_base_q    <= '0;
      wr_next_q    <= '0;
      wr_bank_q    <= '0;
    end else begin
      // A new frame retires the rows left by the last frame of its slot
      if (in_all_sof_valid) begin
        for (int bank = 0; bank < GBANKS; bank++) begin
          if (gres_pset_q[bank] == in_all_sof_pset) begin
            gres_done_q[bank] <= 1'b0;
          end
        end
      end
      if (gmatch_lmatch_gres_valid && (gmatch_lmatch_gres.block == '0)) begin
        gres_done_q[wr_bank] <= 1'b0;
        gres_frame_q[wr_bank] <= gmatch_lmatch_gres.frame;
        gres_pset_q[wr_bank] <= gmatch_lmatch_gres.pset;
        gres_brow_q[wr_bank] <= gmatch_lmatch_gres.brow;
        wr_bank_q <= wr_bank;
        wr_next_q <= wr_bank + 1'b1;
        if (gmatch_lmatch_gres.brow == '0) begin
          wr_base_q <= wr_next_q;
          gres_base_q[gmatch_lmatch_gres.pset] <= wr_next_q;
        end
      end
      if (gmatch_lmatch_gres_valid && gmatch_lmatch_gres.last) begin
        gres_done_q[wr_bank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gmatch_lmatch_gres_valid) begin
      gres_q[wr_bank][gmatch_lmatch_gres.block[GIDX_W-1:0]] <= gmatch_lmatch_gres.lr;
      gres_amb_q[wr_bank][gmatch_lmatch_gres.block[GIDX_W-1:0]] <= gmatch_lmatch_gres.amb;
    end
  end

  assign disp_ctrl_gres_done  = gres_done_q;
  assign disp_ctrl_gres_frame = gres_frame_q;
  assign disp_ctrl_gres_pset  = gres_pset_q;
  assign disp_ctrl_gres_base  = gres_base_q;
  assign disp_ctrl_gres_brow  = gres_brow_q;

  // Column sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      issue_col_q <= '0;
      use_cand_q <= 1'b0;
      gres_bank_q <= '0;
      use_above_q <= 1'b0;
      r_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else if (ctrl_abort) begin
      issue_q   <= 1'b0;
      r_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else if (ctrl_row_start) begin
      issue_q <= 1'b1;
      issue_col_q <= '0;
      use_cand_q <= (ctrl_row != '0);
      gres_bank_q <= ctrl_bank;
      use_above_q <= ((ctrl_row >> 2) != '0);
      r_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else if (adv) begin
      r_valid_q <= issue_go;
      if (issue_go) begin
        issue_col_q <= issue_col_q + 1'b1;
        issue_q <= (issue_col_q != ctrl_blocks);
      end
      w_valid_q <= r_valid_q && (r_col_q != '0);
    end
  end

  // A column is read only when both RAM ports are free
  assign issue_go       = issue_q && !rowbuf_disp_busy && !prior_disp_busy;
  assign disp_cand_en   = issue_go && adv && (issue_col_q != ctrl_blocks);
  assign disp_cand_col  = issue_col_q;
  assign disp_prior_en  = disp_cand_en;
  assign disp_prior_col = issue_col_q;

  always_ff @(posedge clk) begin
    if (ctrl_row_start) begin
      cand_win_q  <= '0;
      prior_win_q <= '0;
    end else if (adv) begin
      if (issue_go) begin
        r_col_q <= issue_col_q;
      end
      if (r_valid_q) begin
        cand_win_q[0] <= cand_win_q[1];
        cand_win_q[1] <= cand_win_q[2];
        cand_win_q[2] <= (use_cand_q && (r_col_q != ctrl_blocks)) ? rowbuf_disp_cand : '0;
        prior_win_q[0] <= prior_win_q[1];
        prior_win_q[1] <= (r_col_q != ctrl_blocks) ? prior_disp_sample : '0;
        w_block_q <= r_col_q - 1'b1;
      end
    end
  end

  // Candidate gather
  always_comb begin
    logic [GROW_W-1:0] gb;
    logic [       1:0] above_bank;
    flow_in = '0;
    gb = GROW_W'(w_block_q >> 3);
    above_bank = gres_bank_q - 2'd1;
    flow_in.block = w_block_q;
    flow_in.veto = gres_amb_q[gres_bank_q][gb[GIDX_W-1:0]];
    flow_in.x = XW'({w_block_q, 2'b10});
    flow_in.prior = prior_win_q[0];
    for (int n = 0; n < 3; n++) begin
      logic signed [GROW_W+1:0] g;
      g = $signed({2'b00, gb}) + (GROW_W + 2)'(n - 1);
      if ((g >= 0) && (g < $signed({2'b00, gblocks}))) begin
        flow_in.cand_ok[n] = gres_q[gres_bank_q][g[GIDX_W-1:0]].kept;
        flow_in.cand_d[n] = D_W'({gres_q[gres_bank_q][g[GIDX_W-1:0]].k, 1'b0});
        flow_in.cand_ok[7+n] = use_above_q && gres_q[above_bank][g[GIDX_W-1:0]].kept;
        flow_in.cand_d[7+n] = D_W'({gres_q[above_bank][g[GIDX_W-1:0]].k, 1'b0});
      end
      flow_in.cand_ok[3+n] = cand_win_q[n].kept;
      flow_in.cand_d[3+n]  = cand_win_q[n].d;
    end
    flow_in.cand_ok[6] = prior_win_q[0].valid;
    flow_in.cand_d[6]  = prior_win_q[0].d;
  end

  // Stage functions, about two adder levels each
  always_comb begin
    logic [CELL_W-1:0] spare;
    logic [CELL_W-1:0] guard;
    for (int s = 0; s < STAGES; s++) begin
      flow_next[s] = (s == 0) ? flow_in : flow_q[s-1];
    end

    // Stage 0, group bounds
    for (int n = 0; n < 4; n++) begin
      flow_next[0].low[n]  = val_t'(2 ** POS_W - 1);
      flow_next[0].high[n] = val_t'(0);
    end
    for (int c = 0; c < CANDS; c++) begin
      if (flow_in.cand_ok[c]) begin
        flow_next[0].low[group_of(c)] =
            vmin(flow_next[0].low[group_of(c)], val_t'(flow_in.cand_d[c]));
        flow_next[0].high[group_of(c)] =
            vmax(flow_next[0].high[group_of(c)], val_t'(flow_in.cand_d[c]));
      end
    end
    flow_next[0].any = |flow_in.cand_ok;
    flow_next[0].xo = col_t'($signed({1'b0, flow_in.x})) - col_t'(ctx.offset);

    // Stage 0, spatial bounds
    flow_next[0].above.any = |flow_in.cand_ok[5:3];
    flow_next[0].above.lo = D_W'(flow_next[0].low[1]);
    flow_next[0].above.hi = D_W'(flow_next[0].high[1]);

    // Stage 1, legal bounds
    flow_next[1].lo =
        vmin(vmin(flow_q[0].low[0], flow_q[0].low[1]), vmin(flow_q[0].low[2], flow_q[0].low[3]));
    flow_next[1].hi = vmax(vmax(flow_q[0].high[0], flow_q[0].high[1]),
                           vmax(flow_q[0].high[2], flow_q[0].high[3]));
    flow_next[1].legal_lo = flow_q[0].xo - col_t'($signed({1'b0, ctx.width})) + col_t'(1);
    flow_next[1].legal_hi = flow_q[0].xo;

    // Stage 2, range
    flow_next[2].lo = flow_q[1].lo - val_t'(2);
    flow_next[2].hi = flow_q[1].hi + val_t'(2);

    // Stage 3, move up past zero
    if (flow_q[2].lo < 0) begin
      flow_next[3].lo = '0;
      flow_next[3].hi = flow_q[2].hi - flow_q[2].lo;
    end

    // Stage 4, move down below D_MAX
    flow_next[4].over = (flow_q[3].hi > val_t'(D_MAX));
    flow_next[4].lo_down = flow_q[3].lo + val_t'(D_MAX) - flow_q[3].hi;

    // Stage 5, clamp and split
    if (flow_q[4].over) begin
      flow_next[5].lo = vmax(flow_q[4].lo_down, val_t'(0));
      flow_next[5].hi = val_t'(D_MAX);
    end

    // Stage 6, windows
    flow_next[6].split = (flow_q[5].hi - flow_q[5].lo) >= val_t'(LCELLS);
    flow_next[6].a_hi  = flow_q[5].lo + val_t'(HALF_CELLS - 1);
    flow_next[6].b_lo  = flow_q[5].hi - val_t'(HALF_CELLS - 1);
    if (!((flow_q[5].hi - flow_q[5].lo) >= val_t'(LCELLS))) begin
      flow_next[6].a_hi = flow_q[5].hi;
    end
    flow_next[6].diff = flow_q[5].hi - flow_q[5].lo;
    flow_next[6].room = val_t'(D_MAX) - flow_q[5].hi;

    // Stage 7, legal windows
    flow_next[7].a_first = cmax(col_t'(flow_q[6].lo), flow_q[6].legal_lo);
    flow_next[7].a_last = cmin(col_t'(flow_q[6].a_hi), flow_q[6].legal_hi);
    flow_next[7].b_first = cmax(col_t'(flow_q[6].b_lo), flow_q[6].legal_lo);
    flow_next[7].b_last = cmin(col_t'(flow_q[6].hi), flow_q[6].legal_hi);

    // Stage 7, guard of a one-window range
    // The guard starts (32 - n) / 2 below the range and is moved up at 0 and down
    // at D_MAX, so that the window keeps 32 positions. Only a difference below 32
    // gets a guard, and then the subtraction is a bit inversion.
    spare = CELL_W'(LCELLS - 1) - flow_q[6].diff[CELL_W-1:0];
    guard = spare >> 1;
    flow_next[7].guard_lo = vmin(val_t'(guard), flow_q[6].lo);
    if (val_t'(spare) - flow_next[7].guard_lo > flow_q[6].room) begin
      flow_next[7].guard_lo = val_t'(spare) - flow_q[6].room;
    end
    flow_next[7].guard_hi = val_t'(spare) - flow_next[7].guard_lo;
    if (flow_q[6].split) begin
      flow_next[7].guard_lo = '0;
      flow_next[7].guard_hi = '0;
    end

    // Stage 8, legal counts
    flow_next[8].len_a = cmax(flow_q[7].a_last - flow_q[7].a_first + col_t'(1), col_t'(0));
    flow_next[8].len_b = flow_q[7].split ?
        cmax(flow_q[7].b_last - flow_q[7].b_first + col_t'(1), col_t'(0)) : col_t'(0);

    // Stage 8, guarded window
    flow_next[8].base = flow_q[7].lo - flow_q[7].guard_lo;
    flow_next[8].width = flow_q[7].diff + flow_q[7].guard_lo + flow_q[7].guard_hi + val_t'(1);
    flow_next[8].range_last = flow_q[7].guard_lo + flow_q[7].diff;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_abort) begin
      valid_q <= '0;
    end else if (adv) begin
      valid_q <= {valid_q[STAGES-2:0], w_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int s = 0; s < STAGES; s++) begin
        flow_q[s] <= flow_next[s];
      end
    end
  end

  // Hand-off to lanes or row buffer
  assign last_flow = flow_q[STAGES-1];
  assign out_search = last_flow.any && !last_flow.veto
                   && ((last_flow.len_a + last_flow.len_b) >= col_t'(4));

  always_comb begin
    free_any  = 1'b0;
    free_lane = '0;
    for (int n = LANES - 1; n >= 0; n--) begin
      if (lane_disp_free[n]) begin
        free_any  = 1'b1;
        free_lane = LANE_W'(n);
      end
    end
  end

  assign out_taken = valid_q[STAGES-1] && (out_search ? free_any : rowbuf_disp_ack);
  assign adv = !valid_q[STAGES-1] || out_taken;

  always_comb begin
    disp_lane_job_valid = '0;
    if (valid_q[STAGES-1] && out_search && free_any) begin
      disp_lane_job_valid[free_lane] = 1'b1;
    end
  end

  assign disp_lane_job.block = last_flow.block;
  assign disp_lane_job.split = last_flow.split;
  assign disp_lane_job.span = SPAN_W'(last_flow.width);
  assign disp_lane_job.base_a = D_W'(last_flow.base);
  assign disp_lane_job.base_b = D_W'(last_flow.b_lo);
  assign disp_lane_job.range_first = CELL_W'(last_flow.guard_lo);
  assign disp_lane_job.range_last = CELL_W'(last_flow.range_last);
  assign disp_lane_job.prior = last_flow.prior;
  assign disp_rowbuf_above = last_flow.above;

  assign disp_rowbuf_valid = valid_q[STAGES-1] && !out_search;
  always_comb begin
    disp_rowbuf_res = '0;
    disp_rowbuf_res.block = last_flow.block;
  end

  assign disp_ctrl_busy = issue_q || r_valid_q || w_valid_q || (valid_q != '0);

  // Tile fields of the context and the carried flow are not read here
  logic unused_disp;
  assign unused_disp = ^{ctx.alpha, ctx.margin, ctx.tile_seq0, ctx.row_map, last_flow,
                        in_all_sof_frame};

endmodule
