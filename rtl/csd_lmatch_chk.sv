// Checker for csd_lmatch

// The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use
// verilator lint_off SYNCASYNCNET

module csd_lmatch_chk
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [    XW-1:0] width_q,
    input logic [  FB_W-1:0] blocks_q,
    input logic              frame_q,
    input logic [PSET_W-1:0] pset_q,
    input logic              dense_on,
    input logic              row_go,
    input logic [FROW_W-1:0] next_row_q,
    input logic [FROW_W-1:0] sent_row_q,

    // Row start rule
    input logic                   rowbuf_send_busy,
    input logic                   sweep_bank,
    input logic                   prior_outstanding,
    input logic                   prior_stale,
    input logic                   prior_fetch_bank,
    input logic [1:0]             prior_done,
    input logic [1:0][FROW_W-1:0] prior_row,
    input logic [3:0]             gres_done,
    input logic [3:0]             gres_frame,
    input logic [3:0][PSET_W-1:0] gres_pset,
    input logic [1:0]             gres_bank,
    input logic                   gres_write,
    input logic [1:0]             gres_write_bank,
    input logic                   disp_sweep,
    input logic [1:0]             disp_bank,
    input logic                   disp_uses_above,
    input logic [3:0][BROW_W-1:0] gres_brow,

    // Frame queue
    input logic [          PSETS-1:0][PSET_W-1:0] wait_pset,
    input logic [$clog2(PSETS+1)-1:0]             wait_count,
    input logic                                   frame_active,

    // Tile arbiter
    input logic            [ LANES-1:0] tile_lane_ack,
    input logic                         lmatch_lbuf_tile_req,
    input csd_ltile_addr_t              lmatch_lbuf_tile_addr,
    input logic                         lbuf_lmatch_tile_gnt,
    input logic                         lbuf_lmatch_tile_rvalid,
    input logic            [LANE_W-1:0] tile_owner,
    input logic                         tile_burst_end,
    input logic                         tile_rl,
    input logic signed     [WORD_W-1:0] tile_strip_word,
    input logic signed     [WORD_W-1:0] tile_ref_word,
    input logic            [ LANES-1:0] tile_lane_fill_valid,
    input csd_hold_t                    lmatch_lbuf_hold,

    // Jobs and prior port
    input logic [LANES-1:0] job_valid,
    input logic [LANES-1:0] lane_free,
    input logic [LANES-1:0] prior_lane_valid,

    // Prior rows
    input logic            lmatch_tstore_prior_req,
    input logic            tstore_lmatch_prior_valid,
    input csd_prior_beat_t tstore_lmatch_prior,

    // Sparse rows
    input csd_row_mark_t   dense_lmatch_free,
    input logic            lmatch_dense_sparse_valid,
    input csd_sparse_row_t lmatch_dense_sparse,
    input csd_evt_t        lmatch_csr_evt,

    // Blocks leaving the dispatcher
    input logic                       disp_out,
    input logic                       disp_any,
    input logic                       disp_above,
    input logic                       disp_veto,
    input logic                       disp_search,
    input logic                       disp_split,
    input logic signed [     POS_W:0] disp_diff,
    input logic signed [   COL_W-1:0] disp_len_a,
    input logic signed [   COL_W-1:0] disp_len_b,
    input logic signed [OFFSET_W-1:0] disp_offset
);

  // Longest wait for csd_tstore's first answer beat
  // A csd_gmatch answer of W/4 beats requested in the same cycle goes first, then
  // the lookup and RAM read of this one.
  localparam int unsigned PRIOR_WAIT_MAX = W_MAX / 4 + 10;

  logic              prior_open_q;
  logic [  FB_W-1:0] next_col_q;
  logic [FROW_W-1:0] last_row_q;

  // Reference state for the framing checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_open_q <= 1'b0;
      next_col_q   <= '0;
      last_row_q   <= '0;
    end else begin
      if (lmatch_tstore_prior_req) begin
        prior_open_q <= 1'b1;
      end else if (tstore_lmatch_prior_valid && tstore_lmatch_prior.last) begin
        prior_open_q <= 1'b0;
      end
      if (lmatch_dense_sparse_valid) begin
        next_col_q <= lmatch_dense_sparse.last ? '0 : lmatch_dense_sparse.col + 1'b1;
        if (lmatch_dense_sparse.last) begin
          last_row_q <= lmatch_dense_sparse.row;
        end
      end
    end
  end

  // Tile arbiter
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tile_lane_ack))
  else $error("csd_lmatch: two lanes given the tile port");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_lbuf_tile_req && !tile_burst_end |=> lmatch_lbuf_tile_req && $stable(
      tile_owner
  ))
  else $error("csd_lmatch: tile burst interrupted");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_lbuf_tile_req |-> (lmatch_lbuf_tile_addr.word_l < YCW_W'(width_q >> 3))
                          && (lmatch_lbuf_tile_addr.word_r < YCW_W'(width_q >> 3)))
  else $error("csd_lmatch: tile word outside the line");

  // Registered word addresses
  logic [YCW_W-1:0] strip_clamped;
  logic [YCW_W-1:0] ref_clamped;
  logic [YCW_W-1:0] word_l_expected;
  logic [YCW_W-1:0] word_r_expected;

  assign strip_clamped = (tile_strip_word < 0) ? '0
      : (tile_strip_word >= WORD_W'(width_q >> 3)) ? YCW_W'((width_q >> 3) - 1'b1)
      : YCW_W'(tile_strip_word);
  assign ref_clamped = (tile_ref_word < 0) ? '0
      : (tile_ref_word >= WORD_W'(width_q >> 3)) ? YCW_W'((width_q >> 3) - 1'b1)
      : YCW_W'(tile_ref_word);

  assign word_l_expected = tile_rl ? strip_clamped : ref_clamped;
  assign word_r_expected = tile_rl ? ref_clamped : strip_clamped;

  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_lbuf_tile_req |-> lmatch_lbuf_tile_addr.word_l == word_l_expected
                          && lmatch_lbuf_tile_addr.word_r == word_r_expected)
  else $error("csd_lmatch: registered tile address differs from the burst words");

  // Read order and latency
  logic tile_take;
  logic [2:0] tile_out_q;
  logic [LBUF_RD_LAT-2:0] tile_young_q;
  logic [2:0] tile_young;

  assign tile_take = lmatch_lbuf_tile_req && lbuf_lmatch_tile_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_out_q   <= '0;
      tile_young_q <= '0;
    end else begin
      tile_out_q   <= tile_out_q + 3'(tile_take) - 3'(lbuf_lmatch_tile_rvalid);
      tile_young_q <= (LBUF_RD_LAT - 1)'({tile_young_q, tile_take});
    end
  end

  always_comb begin
    tile_young = '0;
    for (int n = 0; n < LBUF_RD_LAT - 1; n++) begin
      tile_young = tile_young + 3'(tile_young_q[n]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_lmatch_tile_rvalid |-> tile_out_q > tile_young)
  else $error("csd_lmatch: tile data without a taken read");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tile_out_q) <= LBUF_RD_LAT + 1)
  else $error("csd_lmatch: more tile reads out than csd_lbuf can hold");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tile_lane_fill_valid))
  else $error("csd_lmatch: tile word written into two lanes");
  assert property (@(posedge clk) disable iff (!rst_n) lmatch_lbuf_hold.valid && $past(
      lmatch_lbuf_hold.valid
  ) |-> ((lmatch_lbuf_hold.seq - $past(
      lmatch_lbuf_hold.seq
  )) < LSEQ_W'(1 << (LSEQ_W - 1))))
  else $error("csd_lmatch: hold moved backwards");

  // Jobs and prior samples
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_valid))
  else $error("csd_lmatch: job sent to two lanes");
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid & ~lane_free) == '0)
  else $error("csd_lmatch: job sent to a busy lane");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(prior_lane_valid))
  else $error("csd_lmatch: two prior reads in one cycle");

  // One prior request outstanding
  assert property (@(posedge clk) disable iff (!rst_n) lmatch_tstore_prior_req |-> !prior_open_q)
  else $error("csd_lmatch: second prior request outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) tstore_lmatch_prior_valid |-> prior_open_q)
  else $error("csd_lmatch: prior beat without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_tstore_prior_req |-> ##[1:PRIOR_WAIT_MAX] tstore_lmatch_prior_valid)
  else $error("csd_lmatch: no prior answer within %0d cycles of the request", PRIOR_WAIT_MAX);

  // Sparse row framing
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid |-> (lmatch_dense_sparse.col == next_col_q))
  else $error("csd_lmatch: sparse column out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid |-> (lmatch_dense_sparse.last
                                   == (lmatch_dense_sparse.col == blocks_q - 1'b1)))
  else $error("csd_lmatch: sparse last misplaced");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid && (lmatch_dense_sparse.col == '0) && (lmatch_dense_sparse.row != '0)
      |-> (lmatch_dense_sparse.row == last_row_q + 1'b1))
  else $error("csd_lmatch: sparse rows out of order");
  // A beat goes to a valid mark of its frame once the frame's first beat has left,
  // and before that only to the mark between frames
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid |-> (lmatch_dense_sparse.row < dense_lmatch_free.row)
        && (!dense_lmatch_free.valid || (dense_on
            && (dense_lmatch_free.frame == lmatch_dense_sparse.frame))))
  else $error("csd_lmatch: sparse row sent above the free mark");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid |-> (lmatch_dense_sparse.frame == frame_q)
                                  && (lmatch_dense_sparse.pset == pset_q))
  else $error("csd_lmatch: sparse beat without the frame and slot in work");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid && !lmatch_dense_sparse.lr.kept |-> (lmatch_dense_sparse.lr.d == '0))
  else $error("csd_lmatch: rejected block carries a disparity");

  // A row starts only when it could be sent
  assert property (@(posedge clk) disable iff (!rst_n)
    row_go |-> (next_row_q < dense_lmatch_free.row)
               && (dense_on ? (dense_lmatch_free.valid && (dense_lmatch_free.frame == frame_q))
                            : !dense_lmatch_free.valid))
  else $error("csd_lmatch: row started above the free mark");

  // Row start rule
  assert property (@(posedge clk) disable iff (!rst_n)
    row_go |-> (FROW_W'(next_row_q - sent_row_q) <= FROW_W'(1))
               && !(rowbuf_send_busy && (sweep_bank == next_row_q[0])))
  else $error("csd_lmatch: row started before the sweep of its result bank finished");
  assert property (@(posedge clk) disable iff (!rst_n)
    row_go |-> prior_done[next_row_q[0]] && (prior_row[next_row_q[0]] == next_row_q)
               && !(prior_outstanding && !prior_stale && (prior_fetch_bank == next_row_q[0])))
  else $error("csd_lmatch: row started before its prior row was complete");

  // Global rows held
  assert property (@(posedge clk) disable iff (!rst_n)
    row_go && ((next_row_q >> 2) != '0) |->
        gres_done[gres_bank - 2'd1] && (gres_frame[gres_bank - 2'd1] == frame_q)
        && (gres_pset[gres_bank - 2'd1] == pset_q)
        && (gres_brow[gres_bank - 2'd1] == BROW_W'((next_row_q >> 2) - 1'b1))
        && gres_done[gres_bank] && (gres_brow[gres_bank] == BROW_W'(next_row_q >> 2)))
  else $error("csd_lmatch: row started without the global rows of its block-row and the one above");
  assert property (@(posedge clk) disable iff (!rst_n)
    row_go |-> gres_done[gres_bank] && (gres_frame[gres_bank] == frame_q)
               && (gres_pset[gres_bank] == pset_q))
  else $error("csd_lmatch: row started on a global row of another frame");

  // No global row lands in a bank that the dispatcher is reading
  assert property (@(posedge clk) disable iff (!rst_n)
    gres_write && disp_sweep |-> (gres_write_bank != disp_bank)
                                 && !(disp_uses_above && (gres_write_bank == disp_bank - 2'd1)))
  else $error("csd_lmatch: global row written into a bank the dispatcher reads");

  // Frame queue: one entry per slot, never the slot of the frame in work
  logic queue_clash;

  always_comb begin
    queue_clash = 1'b0;
    for (int i = 0; i < PSETS; i++) begin
      for (int k = 0; k < PSETS; k++) begin
        if ((i < k) && (k < int'(wait_count)) && (wait_pset[i] == wait_pset[k])) begin
          queue_clash = 1'b1;
        end
      end
      if ((i < int'(wait_count)) && frame_active && (wait_pset[i] == pset_q)) begin
        queue_clash = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) int'(wait_count) <= PSETS && !queue_clash)
  else $error("csd_lmatch: frame queue holds a slot twice");


  // Events
  assert property (@(posedge clk) disable iff (!rst_n)
    (lmatch_csr_evt.l_keep || lmatch_csr_evt.l_reject) |-> lmatch_csr_evt.l_search)
  else $error("csd_lmatch: keep or reject without a search");
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lmatch_csr_evt.l_keep && lmatch_csr_evt.l_reject))
  else $error("csd_lmatch: block both kept and rejected");

  // Cover points
  // A block's range is cut at an image edge when fewer of its positions are
  // legal than it holds, 32 in two windows.
  int   disp_legal;
  int   disp_positions;
  logic disp_open;
  logic disp_cut;

  assign disp_legal = int'(disp_len_a) + int'(disp_len_b);
  assign disp_positions = disp_split ? 2 * HALF_CELLS : int'(disp_diff) + 1;
  assign disp_open = disp_out && disp_any && !disp_veto;
  assign disp_cut = disp_legal < disp_positions;

  cov_lmatch_span_split :
  cover property (@(posedge clk) disable iff (!rst_n) disp_out && disp_search && disp_split);
  cov_lmatch_edge_offset_pos :
  cover property (@(posedge clk) disable iff (!rst_n) disp_open && disp_cut && (disp_offset > 0));
  cov_lmatch_edge_offset_neg :
  cover property (@(posedge clk) disable iff (!rst_n) disp_open && disp_cut && (disp_offset < 0));
  cov_lmatch_range_under_four :
  cover property (@(posedge clk) disable iff (!rst_n) disp_open && (disp_legal < 4));
  cov_lmatch_above_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) disp_out && disp_search && disp_above);
  cov_lmatch_veto :
  cover property (@(posedge clk) disable iff (!rst_n) disp_out && disp_any && disp_veto);

  logic unused_chk;
  assign unused_chk = ^{lmatch_lbuf_tile_addr.seq0, tstore_lmatch_prior, lmatch_dense_sparse,
                        lmatch_csr_evt};

endmodule

bind csd_lmatch csd_lmatch_chk u_csd_lmatch_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .width_q                  (width_q),
    .blocks_q                 (blocks_q),
    .frame_q                  (frame_q),
    .pset_q                   (pset_q),
    .dense_on                 (dense_on_q),
    .row_go                   (row_go),
    .next_row_q               (next_row_q),
    .sent_row_q               (sent_row_q),
    .rowbuf_send_busy         (rowbuf_send_busy),
    .sweep_bank               (u_rowbuf.send_bank_q),
    .prior_outstanding        (u_prior.outstanding_q),
    .prior_stale              (u_prior.stale_q),
    .prior_fetch_bank         (u_prior.wr_bank_q),
    .prior_done               (prior_done),
    .prior_row                (prior_row),
    .gres_done                (gres_done),
    .gres_frame               (gres_frame),
    .gres_pset                (gres_pset),
    .gres_bank                (gres_bank),
    .gres_write               (gmatch_lmatch_gres_valid),
    .gres_write_bank          (u_disp.wr_bank),
    .disp_sweep               (disp_busy),
    .disp_bank                (u_disp.gres_bank_q),
    .disp_uses_above          (u_disp.use_above_q),
    .wait_pset                (wait_pset_q),
    .wait_count               (wait_count_q),
    .frame_active             ((state_q == C_CLEAR) || (state_q == C_RUN)),
    .gres_brow                (gres_brow),
    .tile_lane_ack            (tile_lane_ack),
    .lmatch_lbuf_tile_req     (lmatch_lbuf_tile_req),
    .lmatch_lbuf_tile_addr    (lmatch_lbuf_tile_addr),
    .lbuf_lmatch_tile_gnt     (lbuf_lmatch_tile_gnt),
    .lbuf_lmatch_tile_rvalid  (lbuf_lmatch_tile_rvalid),
    .tile_owner               (tile_owner),
    .tile_burst_end           (tile_burst_end),
    .tile_rl                  (u_tile.rl_q),
    .tile_strip_word          (u_tile.strip_word_q),
    .tile_ref_word            (u_tile.ref_word_q),
    .tile_lane_fill_valid     (tile_lane_fill_valid),
    .lmatch_lbuf_hold         (lmatch_lbuf_hold),
    .job_valid                (job_valid),
    .lane_free                (lane_open),
    .prior_lane_valid         (prior_lane_valid),
    .lmatch_tstore_prior_req  (lmatch_tstore_prior_req),
    .tstore_lmatch_prior_valid(tstore_lmatch_prior_valid),
    .tstore_lmatch_prior      (tstore_lmatch_prior),
    .dense_lmatch_free        (dense_lmatch_free),
    .lmatch_dense_sparse_valid(lmatch_dense_sparse_valid),
    .lmatch_dense_sparse      (lmatch_dense_sparse),
    .lmatch_csr_evt           (lmatch_csr_evt),
    .disp_out                 (u_disp.out_taken),
    .disp_any                 (u_disp.last_flow.any),
    .disp_above               (|u_disp.last_flow.cand_ok[9:7]),
    .disp_veto                (u_disp.last_flow.veto),
    .disp_search              (u_disp.out_search),
    .disp_split               (u_disp.last_flow.split),
    .disp_diff                (u_disp.last_flow.diff),
    .disp_len_a               (u_disp.last_flow.len_a),
    .disp_len_b               (u_disp.last_flow.len_b),
    .disp_offset              (u_disp.ctx.offset)
);
