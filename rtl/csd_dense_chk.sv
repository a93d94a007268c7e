// Checker for csd_dense

// The checker takes whole transactions and uses only some of their fields
// verilator lint_off UNUSEDSIGNAL
module csd_dense_chk
  import csd_pkg::*;
#(
    parameter int unsigned RING_ROWS = 8,
    parameter int unsigned TAPS = 7
) (
    input logic        clk,
    input logic        rst_n,
    input csd_params_t csr_all_params[PSETS],

    // Sparse rows under the free mark
    input logic                         lmatch_dense_sparse_valid,
    input csd_sparse_row_t              lmatch_dense_sparse,
    input csd_row_mark_t                dense_lmatch_free,
    input logic                         work,
    input logic                         drop,
    input logic                         free_frame,
    input logic            [PSET_W-1:0] work_pset,
    input logic            [FROW_W-1:0] free_next_row,
    input logic                         frame_start,

    // Outputs
    input logic            dense_path_fused_valid,
    input csd_fused_t      dense_path_fused,
    input logic            dense_tstore_prior_valid,
    input csd_prior_beat_t dense_tstore_prior,

    // Ring use
    input logic                         ring_write,
    input logic [$clog2(RING_ROWS)-1:0] ring_write_slot,
    input logic                         ring_read,
    input logic [$clog2(RING_ROWS)-1:0] tap_pick       [2][TAPS],
    input logic                         fill_start,
    input logic                         fill_busy,
    input logic                         median_start,
    input logic                         fuse_ready,

    // Fusion scan
    input logic          scan_from_hold_s2,
    input logic          scan_valid_s2,
    input logic          scan_valid_s3,
    input logic [XW-1:0] scan_x_s3,
    input logic [XW-1:0] cand_s3
);

  // Sparse beats only where the mark allows, in column order
  logic [FB_W-1:0] sparse_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sparse_col_q <= '0;
    end else if (lmatch_dense_sparse_valid) begin
      sparse_col_q <= lmatch_dense_sparse.last ? '0 : lmatch_dense_sparse.col + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid |-> (lmatch_dense_sparse.row < dense_lmatch_free.row)
                                  && (!dense_lmatch_free.valid
                                      || (lmatch_dense_sparse.frame == dense_lmatch_free.frame)))
  else $error("csd_dense: sparse row sent past the free mark");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid && work && !drop |-> lmatch_dense_sparse.pset == work_pset)
  else $error("csd_dense: sparse row of another frame while a frame is in work");
  assert property (@(posedge clk) disable iff (!rst_n) dense_lmatch_free == (work ? csd_row_mark_t
'{valid: 1'b1, frame: free_frame, row: free_next_row + FROW_W'(2)}
  : csd_row_mark_t
'{valid: 1'b0, frame: free_frame, row: FROW_W'(2)}
  ))
  else $error("csd_dense: registered free mark differs from the fill counter");
  assert property (@(posedge clk) disable iff (!rst_n)
    lmatch_dense_sparse_valid |-> lmatch_dense_sparse.col == sparse_col_q)
  else $error("csd_dense: sparse beats out of column order");

  // Widths of the frame in work and of the one before, taken when each started,
  // because a dropped frame's slot can get a new set while its last rows leave
  logic [PSET_W:0] tag_now_q;
  logic [PSET_W:0] tag_before_q;
  logic [  XW-1:0] width_now_q;
  logic [  XW-1:0] width_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_now_q <= '0;
      tag_before_q <= '0;
      width_now_q <= '0;
      width_before_q <= '0;
    end else if (frame_start) begin
      tag_now_q <= {lmatch_dense_sparse.pset, lmatch_dense_sparse.frame};
      tag_before_q <= tag_now_q;
      width_now_q <= csr_all_params[lmatch_dense_sparse.pset].width;
      width_before_q <= width_now_q;
    end
  end

  function automatic logic [XW-1:0] width_of(input logic [PSET_W-1:0] pset, input logic frame);
    return ({pset, frame} == tag_now_q) ? width_now_q : width_before_q;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
    dense_path_fused_valid |-> {dense_path_fused.pset, dense_path_fused.frame} == tag_now_q
                               || {dense_path_fused.pset, dense_path_fused.frame} == tag_before_q)
  else $error("csd_dense: fused beat of a frame that is neither in work nor the one before");

  // Fused rows: x in order, last at W - 1, r monotone inside [0, W - 1]
  logic [XW-1:0] fused_x_q;
  logic [XW-1:0] fused_r_q;
  logic [XW-1:0] fused_width;

  assign fused_width = width_of(dense_path_fused.pset, dense_path_fused.frame);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fused_x_q <= '0;
      fused_r_q <= '0;
    end else if (dense_path_fused_valid) begin
      fused_x_q <= dense_path_fused.last ? '0 : dense_path_fused.x + 1'b1;
      fused_r_q <= dense_path_fused.r;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    dense_path_fused_valid |-> dense_path_fused.x == fused_x_q
                               && dense_path_fused.last
                                  == (dense_path_fused.x == fused_width - 1'b1))
  else $error("csd_dense: fused beats out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
    dense_path_fused_valid |-> dense_path_fused.r < fused_width
                               && (dense_path_fused.x == '0 || dense_path_fused.r >= fused_r_q))
  else $error("csd_dense: fused row not monotone");

  // Prior beats: columns in order, last at W/4 - 1
  logic [FB_W-1:0] prior_col_q;
  logic [  XW-1:0] prior_width;

  assign prior_width = width_of(dense_tstore_prior.pset, dense_tstore_prior.frame);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_col_q <= '0;
    end else if (dense_tstore_prior_valid) begin
      prior_col_q <= dense_tstore_prior.last ? '0 : dense_tstore_prior.col + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    dense_tstore_prior_valid |-> dense_tstore_prior.col == prior_col_q && !dense_tstore_prior.none
                                 && dense_tstore_prior.last
                                    == (dense_tstore_prior.col == FB_W'(prior_width >> 2) - 1'b1))
  else $error("csd_dense: prior beats out of order");

  // The fill never writes a row that the running median reads
  logic ring_clash;

  always_comb begin
    ring_clash = 1'b0;
    for (int f = 0; f < 2; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        if (tap_pick[f][t] == ring_write_slot) begin
          ring_clash = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ring_write && ring_read |-> !ring_clash)
  else $error("csd_dense: fill writes a ring row that the median reads");
  assert property (@(posedge clk) disable iff (!rst_n) fill_start |-> !fill_busy)
  else $error("csd_dense: fill started while busy");
  assert property (@(posedge clk) disable iff (!rst_n) median_start |-> fuse_ready)
  else $error("csd_dense: median started without a free fusion buffer");

  // Fusion crossovers
  // A candidate comes from the left field or, inside a left occlusion, from
  // the projected right field. We call a change of source between two pixels
  // a crossover, and a candidate below the running maximum an ordering
  // violation.
  logic from_hold_s3;
  logic from_hold_prev_q;
  logic order_violation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_hold_s3 <= 1'b0;
      from_hold_prev_q <= 1'b0;
    end else begin
      if (scan_valid_s2) begin
        from_hold_s3 <= scan_from_hold_s2;
      end
      if (scan_valid_s3) begin
        from_hold_prev_q <= from_hold_s3;
      end
    end
  end

  assign order_violation = scan_valid_s3 && scan_x_s3 != '0 && cand_s3 < dense_path_fused.r;

  cov_dense_order_violation :
  cover property (@(posedge clk) disable iff (!rst_n) order_violation);
  cov_dense_order_crossover_to_left :
  cover property (@(posedge clk) disable iff (!rst_n)
    order_violation && !from_hold_s3 && from_hold_prev_q);
  cov_dense_order_crossover_to_right :
  cover property (@(posedge clk) disable iff (!rst_n)
    order_violation && from_hold_s3 && !from_hold_prev_q);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind csd_dense csd_dense_chk #(
    .RING_ROWS(RING_ROWS),
    .TAPS     (TAPS)
) u_csd_dense_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_all_params(csr_all_params),
    .lmatch_dense_sparse_valid(lmatch_dense_sparse_valid),
    .lmatch_dense_sparse(lmatch_dense_sparse),
    .dense_lmatch_free(dense_lmatch_free),
    .work(work_q),
    .drop(drop_q),
    .free_frame(cur_frame_q),
    .work_pset(cur_pset_q),
    .free_next_row(fill_next_q),
    .frame_start(frame_start_d),
    .dense_path_fused_valid(dense_path_fused_valid),
    .dense_path_fused(dense_path_fused),
    .dense_tstore_prior_valid(dense_tstore_prior_valid),
    .dense_tstore_prior(dense_tstore_prior),
    .ring_write(ring_fill_we),
    .ring_write_slot(fill_ring_slot_q),
    .ring_read(med_state_q == MED_RUN),
    .tap_pick(tap_pick_q),
    .fill_start(fill_start_d),
    .fill_busy(fill_busy_q),
    .median_start(med_start_d),
    .fuse_ready(med_fuse_ready),
    .scan_from_hold_s2(!(u_fuse.scan_hit_s2 || !u_fuse.hold_known_q || u_fuse.scan_x_s2 == '0)),
    .scan_valid_s2(u_fuse.scan_valid_s2),
    .scan_valid_s3(u_fuse.scan_valid_s3),
    .scan_x_s3(u_fuse.scan_x_s3),
    .cand_s3(u_fuse.cand_s3)
);
