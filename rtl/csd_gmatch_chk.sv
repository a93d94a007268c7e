// Checker for csd_gmatch

module csd_gmatch_chk
  import csd_pkg::*;
  import csd_gmatch_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input csd_params_t                         csr_all_params            [PSETS],
    input logic                                in_all_sof_valid,
    input logic            [       PSET_W-1:0] in_all_sof_pset,
    input logic                                lbuf_all_line_valid,
    input csd_line_seq_t                       lbuf_all_line,
    input logic                                interest_gmatch_peak_valid,
    input csd_peak_t                           interest_gmatch_peak,
    input logic                                gmatch_lbuf_tile_req,
    input csd_dtile_addr_t                     gmatch_lbuf_tile_addr,
    input logic                                lbuf_gmatch_tile_gnt,
    input logic                                lbuf_gmatch_tile_rvalid,
    input csd_hold_t                           gmatch_lbuf_hold,
    input logic                                gmatch_tstore_prior_req,
    input logic                                gmatch_tstore_prior_frame,
    input logic            [       PSET_W-1:0] prior_req_pset,
    input logic            [       FROW_W-1:0] gmatch_tstore_prior_row,
    input logic                                tstore_gmatch_prior_valid,
    input csd_prior_beat_t                     tstore_gmatch_prior,
    input logic                                gmatch_lmatch_gres_valid,
    input csd_gres_row_t                       gmatch_lmatch_gres,
    input csd_gres_t                           gres_rl_q,
    input csd_evt_t                            gmatch_csr_evt,
    input logic                                lr_result,
    input logic                                rl_result,
    input logic                                lr_waiting,
    input logic                                rl_ctx_valid_q,
    input logic                                row_start,
    input logic                                start_bank_full,
    input logic                                peak_keep,
    input logic                                peak_first,
    input logic                                fill_bank_full,
    input logic                                prior_issue,
    input logic                                prior_pick_complete,
    input logic                                prior_write,
    input logic                                prior_bank,
    input logic            [              1:0] bank_peak_write,
    input logic            [              1:0] bank_write,
    input logic            [              1:0] bank_read,
    input logic                                fin_valid_s1,
    input logic                                out_busy_q,
    input logic            [GM_ADV_COPIES-1:0] array_advance,
    input logic                                desc_push,
    input gm_desc_t                            desc,
    input logic signed     [     OFFSET_W-1:0] row_offset,
    input logic                                fin_found,
    input logic                                fin_lr_unique,
    input logic                                fin_rl_unique,
    input logic                                fin_reject,
    input logic                                rowq_push
);

  // Longest wait for csd_tstore's first answer beat, in cycles after the request: a
  // csd_lmatch answer of W/4 beats chosen in the cycle of the request, then the
  // lookup and RAM read of this one (see the prior requests rule in doc/design.rst)
  localparam int unsigned PRIOR_WAIT_MAX = W_MAX / 4 + 9;

  logic                     prior_open_q;
  logic                     prior_frame_q;
  logic        [PSET_W-1:0] prior_pset_q;
  logic        [FROW_W-1:0] prior_row_q;
  logic        [  GB_W-1:0] beat_index_q;
  csd_params_t              gres_params;
  int                       gres_blocks;
  int                       gres_wd;
  int                       gres_offd;
  int                       lr_first;
  int                       rl_first;

  // Reference model state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_open_q  <= 1'b0;
      prior_frame_q <= 1'b0;
      prior_pset_q  <= '0;
      prior_row_q   <= '0;
      beat_index_q  <= '0;
    end else begin
      if (gmatch_tstore_prior_req) begin
        prior_open_q  <= 1'b1;
        prior_frame_q <= gmatch_tstore_prior_frame;
        prior_pset_q  <= prior_req_pset;
        prior_row_q   <= gmatch_tstore_prior_row;
      end else if (tstore_gmatch_prior_valid && tstore_gmatch_prior.last) begin
        prior_open_q <= 1'b0;
      end
      if (gmatch_lmatch_gres_valid) begin
        beat_index_q <= gmatch_lmatch_gres.last ? '0 : beat_index_q + 1'b1;
      end
    end
  end

  assign gres_params = csr_all_params[gmatch_lmatch_gres.pset];
  assign gres_blocks = int'(gres_params.width) / 32;
  assign gres_wd = int'(gres_params.width) / 2;
  assign gres_offd = int'($signed(gres_params.offset)) >>> 1;
  assign lr_first = 16 * int'(gmatch_lmatch_gres.block) - int'(gmatch_lmatch_gres.lr.k) - gres_offd;
  assign rl_first = 16 * int'(gmatch_lmatch_gres.block) + int'(gres_rl_q.k) + gres_offd;

  // Peak input
  assert property (@(posedge clk) disable iff (!rst_n)
      interest_gmatch_peak_valid |-> (interest_gmatch_peak.row >= 4'd4)
                                  && (interest_gmatch_peak.row <= 4'd12))
  else $error("csd_gmatch: peak row outside 4 to 12");
  assert property (@(posedge clk) disable iff (!rst_n)
      interest_gmatch_peak_valid |-> int'(interest_gmatch_peak.block) < GBLOCKS_MAX)
  else $error("csd_gmatch: peak block past the row");

  // Tile port
  // Taken reads come back in order, each LBUF_RD_LAT cycles or more after
  // its take, and at most LBUF_RD_LAT + 1 are out at once
  logic tile_take;
  logic [2:0] tile_out_q;
  logic [LBUF_RD_LAT-2:0] tile_young_q;
  logic [2:0] tile_young;

  assign tile_take = gmatch_lbuf_tile_req && lbuf_gmatch_tile_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_out_q   <= '0;
      tile_young_q <= '0;
    end else begin
      tile_out_q   <= tile_out_q + 3'(tile_take) - 3'(lbuf_gmatch_tile_rvalid);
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
      lbuf_gmatch_tile_rvalid |-> tile_out_q > tile_young)
  else $error("csd_gmatch: tile data without a taken read");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tile_out_q) <= LBUF_RD_LAT + 1)
  else $error("csd_gmatch: more tile reads out than csd_lbuf can hold");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lbuf_tile_req && !lbuf_gmatch_tile_gnt |=> gmatch_lbuf_tile_req
                                                        && $stable(
      gmatch_lbuf_tile_addr
  ))
  else $error("csd_gmatch: tile request dropped or changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lbuf_tile_req |-> gmatch_lbuf_hold.valid)
  else $error("csd_gmatch: tile read without a line hold");

  // Prior requests
  assert property (@(posedge clk) disable iff (!rst_n) gmatch_tstore_prior_req |-> !prior_open_q)
  else $error("csd_gmatch: second prior request outstanding");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_tstore_prior_req |-> gmatch_tstore_prior_row[1:0] == 2'b10)
  else $error("csd_gmatch: prior request for a row other than 4g + 2");
  assert property (@(posedge clk) disable iff (!rst_n)
      tstore_gmatch_prior_valid |-> prior_open_q
                                    && (tstore_gmatch_prior.frame == prior_frame_q)
                                    && (tstore_gmatch_prior.pset == prior_pset_q)
                                    && (tstore_gmatch_prior.row == prior_row_q))
  else $error("csd_gmatch: prior beat without a matching request");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_tstore_prior_req |-> ##[1:PRIOR_WAIT_MAX] tstore_gmatch_prior_valid)
  else $error("csd_gmatch: no prior answer within %0d cycles of the request", PRIOR_WAIT_MAX);

  // Result rows, W/32 beats in block order with last on the final one
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid |-> gmatch_lmatch_gres.block == beat_index_q)
  else $error("csd_gmatch: result beat out of block order");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid |-> gmatch_lmatch_gres.last
                                   == (int'(beat_index_q) == gres_blocks - 1))
  else $error("csd_gmatch: result row not W/32 beats with last on the final");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid && !gmatch_lmatch_gres.last |=> gmatch_lmatch_gres_valid
          && $stable(
      gmatch_lmatch_gres.frame
  ) && $stable(
      gmatch_lmatch_gres.pset
  ) && $stable(
      gmatch_lmatch_gres.brow
  ))
  else $error("csd_gmatch: result row broken up");

  // Kept results within range, dropped ones zero
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid && !gmatch_lmatch_gres.lr.kept |-> gmatch_lmatch_gres.lr.k == '0)
  else $error("csd_gmatch: left-to-right field not {0, 0}");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid && !gres_rl_q.kept |-> gres_rl_q.k == '0)
  else $error("csd_gmatch: right-to-left field not {0, 0}");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid && gmatch_lmatch_gres.amb |-> !gmatch_lmatch_gres.lr.kept)
  else $error("csd_gmatch: ambiguous block kept");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid && gmatch_lmatch_gres.lr.kept |-> (lr_first + 15 >= 0)
                                                                 && (lr_first <= gres_wd - 1))
  else $error("csd_gmatch: kept left-to-right result at an illegal position");
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_lmatch_gres_valid && gres_rl_q.kept |-> (rl_first + 15 >= 0)
                                                     && (rl_first <= gres_wd - 1))
  else $error("csd_gmatch: kept right-to-left result at an illegal position");

  // Events
  assert property (@(posedge clk) disable iff (!rst_n)
      gmatch_csr_evt.g_keep || gmatch_csr_evt.g_reject |-> gmatch_csr_evt.g_search
                                                           && !(gmatch_csr_evt.g_keep
                                                                && gmatch_csr_evt.g_reject))
  else $error("csd_gmatch: keep or reject without exactly one search");

  // Search sequencing
  assert property (@(posedge clk) disable iff (!rst_n) lr_result |-> lr_waiting)
  else $error("csd_gmatch: left-to-right result while no block waits");
  assert property (@(posedge clk) disable iff (!rst_n) rl_result |-> rl_ctx_valid_q)
  else $error("csd_gmatch: right-to-left result without its context");
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid_s1 |-> !out_busy_q)
  else $error("csd_gmatch: result written while its row is sent");

  // Array enable copies, equal in every cycle so that the groups stop together
  assert property (@(posedge clk) disable iff (!rst_n)
      (array_advance == '0) || (array_advance == '1))
  else $error("csd_gmatch: array enable copies differ");

  // Banks
  assert property (@(posedge clk) disable iff (!rst_n) row_start |-> start_bank_full)
  else $error("csd_gmatch: block-row started from a free bank");
  assert property (@(posedge clk) disable iff (!rst_n) peak_keep && !peak_first |-> fill_bank_full)
  else $error("csd_gmatch: peak written into a free bank");

  // One bank RAM access a cycle, peaks before the prior answer and reads after both
  assert property (@(posedge clk) disable iff (!rst_n) prior_issue |-> prior_pick_complete)
  else $error("csd_gmatch: prior requested before the bank's last peak");
  assert property (@(posedge clk) disable iff (!rst_n) prior_write |-> !bank_peak_write[prior_bank])
  else $error("csd_gmatch: bank RAM write port wanted by a peak and a prior beat");
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read) == '0)
  else $error("csd_gmatch: bank RAM read and written in one cycle");

  // Frames in flight
  // The line numbers of a block-row come from the first line of the latest frame of its
  // parity, so that frame must still be the block-row's own when its first peak comes.
  // A block-row holds its slot from its first peak until its result row has left, and a
  // new frame must not take a slot that is still held.
  logic [PSET_W-1:0] line_pset_q  [    2];
  logic [       2:0] pset_rows_q  [PSETS];
  logic [ PSETS-1:0] pset_held;
  logic              row_out_last;

  assign row_out_last = gmatch_lmatch_gres_valid && gmatch_lmatch_gres.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pset_q <= '{default: '0};
      pset_rows_q <= '{default: '0};
    end else begin
      if (lbuf_all_line_valid) begin
        line_pset_q[lbuf_all_line.frame] <= lbuf_all_line.pset;
      end
      for (int p = 0; p < PSETS; p++) begin
        pset_rows_q[p] <= pset_rows_q[p]
            + 3'(rowq_push && (interest_gmatch_peak.pset == PSET_W'(p)))
            - 3'(row_out_last && (gmatch_lmatch_gres.pset == PSET_W'(p)));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PSETS; p++) begin
      pset_held[p] = pset_rows_q[p] != '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      peak_first |-> line_pset_q[interest_gmatch_peak.frame] == interest_gmatch_peak.pset)
  else
    $error(
        "csd_gmatch: block-row of slot %0d found the lines of slot %0d of its parity",
        interest_gmatch_peak.pset,
        line_pset_q[interest_gmatch_peak.frame]
    );
  assert property (@(posedge clk) disable iff (!rst_n)
      in_all_sof_valid |-> !pset_held[in_all_sof_pset])
  else
    $error(
        "csd_gmatch: new frame takes slot %0d while a block-row still needs it", in_all_sof_pset
    );

  // Cover points
  // A search is cut at an image edge when some of its GCELLS positions are illegal.
  logic desc_cut;

  assign desc_cut = !desc.legal.any || (desc.legal.lo != '0)
      || (desc.legal.hi != GK_W'(GCELLS - 1));

  cov_gmatch_edge_offset_pos :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_push && !desc.dir && desc_cut && (row_offset > 0));
  cov_gmatch_edge_offset_neg :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_push && !desc.dir && desc_cut && (row_offset < 0));
  cov_gmatch_edge_rl :
  cover property (@(posedge clk) disable iff (!rst_n) desc_push && desc.dir && desc_cut);
  cov_gmatch_unique_reject_lr :
  cover property (@(posedge clk) disable iff (!rst_n) fin_valid_s1 && !fin_lr_unique);
  cov_gmatch_unique_reject_rl :
  cover property (@(posedge clk) disable iff (!rst_n) fin_valid_s1 && fin_found && !fin_rl_unique);
  cov_gmatch_consistency_reject :
  cover property (@(posedge clk) disable iff (!rst_n) fin_valid_s1 && fin_reject);

  logic unused_fields;
  assign unused_fields = ^{interest_gmatch_peak, lbuf_all_line, gmatch_lbuf_hold,
      tstore_gmatch_prior, gmatch_csr_evt, gres_params, desc};

endmodule

bind csd_gmatch csd_gmatch_chk u_csd_gmatch_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .csr_all_params            (csr_all_params),
    .in_all_sof_valid          (in_all_sof_valid),
    .in_all_sof_pset           (in_all_sof_pset),
    .lbuf_all_line_valid       (lbuf_all_line_valid),
    .lbuf_all_line             (lbuf_all_line),
    .interest_gmatch_peak_valid(interest_gmatch_peak_valid),
    .interest_gmatch_peak      (interest_gmatch_peak),
    .gmatch_lbuf_tile_req      (gmatch_lbuf_tile_req),
    .gmatch_lbuf_tile_addr     (gmatch_lbuf_tile_addr),
    .lbuf_gmatch_tile_gnt      (lbuf_gmatch_tile_gnt),
    .lbuf_gmatch_tile_rvalid   (lbuf_gmatch_tile_rvalid),
    .gmatch_lbuf_hold          (gmatch_lbuf_hold),
    .gmatch_tstore_prior_req   (gmatch_tstore_prior_req),
    .gmatch_tstore_prior_frame (gmatch_tstore_prior_frame),
    .prior_req_pset            (bank_pset_q[prior_bank_q]),
    .gmatch_tstore_prior_row   (gmatch_tstore_prior_row),
    .tstore_gmatch_prior_valid (tstore_gmatch_prior_valid),
    .tstore_gmatch_prior       (tstore_gmatch_prior),
    .gmatch_lmatch_gres_valid  (gmatch_lmatch_gres_valid),
    .gmatch_lmatch_gres        (gmatch_lmatch_gres),
    .gres_rl_q                 (u_result.gres_rl_q),
    .gmatch_csr_evt            (gmatch_csr_evt),
    .lr_result                 (lr_result),
    .rl_result                 (rl_result),
    .lr_waiting                (seq_state_q == SEQ_LR_WAIT),
    .rl_ctx_valid_q            (rl_ctx_valid_q),
    .row_start                 (row_start),
    .start_bank_full           (bank_full_q[rowq_head.bank]),
    .peak_keep                 (peak_keep),
    .peak_first                (peak_first),
    .fill_bank_full            (bank_full_q[fill_bank_q]),
    .prior_issue               (prior_issue),
    .prior_pick_complete       (bank_complete_q[prior_pick]),
    .prior_write               (prior_write),
    .prior_bank                (prior_bank_q),
    .bank_peak_write           ({g_bank[1].peak_write, g_bank[0].peak_write}),
    .bank_write                ({g_bank[1].bank_write, g_bank[0].bank_write}),
    .bank_read                 ({g_bank[1].bank_read, g_bank[0].bank_read}),
    .fin_valid_s1              (u_result.fin_valid_s1),
    .out_busy_q                (u_result.out_busy_q),
    .array_advance             (array_advance),
    .desc_push                 (desc_valid && desc_ready),
    .desc                      (desc_q),
    .row_offset                (csr_all_params[row_pset_q].offset),
    .fin_found                 (u_result.fin_found_s1),
    .fin_lr_unique             (u_result.fin_lr_unique_s1),
    .fin_rl_unique             (u_result.fin_rl_unique),
    .fin_reject                (u_result.fin_reject),
    .rowq_push                 (rowq_push)
);
