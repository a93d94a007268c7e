// Testbench wrapper for csd_lmatch: flat ports for the C++ driver

module tb_lmatch
  import csd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Parameter sets per parity
    input logic [PSETS-1:0][      XW-1:0] prm_width,
    input logic [PSETS-1:0][  LINE_W-1:0] prm_height,
    input logic [PSETS-1:0][OFFSET_W-1:0] prm_offset,
    input logic [PSETS-1:0][ ALPHA_W-1:0] prm_alpha,
    input logic [PSETS-1:0][MARGIN_W-1:0] prm_margin,

    // Frame and line events
    input logic              sof_valid,
    input logic              sof_frame,
    input logic [PSET_W-1:0] sof_pset,
    input logic              eof_valid,
    input logic              eof_frame,
    input logic [PSET_W-1:0] eof_pset,
    input logic [LINE_W-1:0] eof_lines,
    input logic              line_valid,
    input logic              line_frame,
    input logic [PSET_W-1:0] line_pset,
    input logic [LINE_W-1:0] line_line,
    input logic [LSEQ_W-1:0] line_seq,

    // Global rows
    input logic              gres_valid,
    input logic              gres_frame,
    input logic [PSET_W-1:0] gres_pset,
    input logic [BROW_W-1:0] gres_brow,
    input logic [  GB_W-1:0] gres_block,
    input logic              gres_last,
    input logic              gres_amb,
    input logic              gres_kept,
    input logic [  GK_W-1:0] gres_k,

    // Tile port
    output logic                          tile_req,
    output logic [            LSEQ_W-1:0] tile_seq0,
    output logic [             YCW_W-1:0] tile_word_l,
    output logic [             YCW_W-1:0] tile_word_r,
    input  logic                          tile_gnt,
    input  logic                          tile_rvalid,
    input  logic [$bits(csd_ltile_t)-1:0] tile_data,
    output logic                          hold_valid,
    output logic [            LSEQ_W-1:0] hold_seq,

    // Prior
    output logic              prior_req,
    output logic              prior_req_frame,
    output logic [PSET_W-1:0] prior_req_pset,
    output logic [FROW_W-1:0] prior_req_row,
    input  logic              prior_valid,
    input  logic              prior_frame,
    input  logic [FROW_W-1:0] prior_row,
    input  logic [  FB_W-1:0] prior_col,
    input  logic              prior_last,
    input  logic              prior_none,
    input  logic              prior_lr_valid,
    input  logic [   D_W-1:0] prior_lr_d,
    input  logic              prior_rl_valid,
    input  logic [   D_W-1:0] prior_rl_d,

    // Free mark and sparse rows
    input  logic              free_valid,
    input  logic              free_frame,
    input  logic [FROW_W-1:0] free_row,
    output logic              sp_valid,
    output logic              sp_frame,
    output logic [PSET_W-1:0] sp_pset,
    output logic [FROW_W-1:0] sp_row,
    output logic [  FB_W-1:0] sp_col,
    output logic              sp_last,
    output logic              sp_lr_kept,
    output logic [   D_W-1:0] sp_lr_d,
    output logic              sp_rl_kept,
    output logic [   D_W-1:0] sp_rl_d,
    output logic              evt_frame,
    output logic              evt_search,
    output logic              evt_keep,
    output logic              evt_reject,
    output logic              evt_other,

    // Result writes inside the unit, for the out-of-order count
    output logic            mon_write_valid,
    output logic [FB_W-1:0] mon_write_block,

    // Row starts and finished rows inside the unit, for the row start rule
    output logic              mon_row_start,
    output logic [FROW_W-1:0] mon_row,
    output logic [FROW_W-1:0] mon_done_rows
);

  csd_params_t     params    [PSETS];
  csd_frame_end_t  eof;
  csd_line_seq_t   line;
  csd_gres_row_t   gres;
  csd_ltile_addr_t tile_addr;
  csd_hold_t       hold;
  csd_prior_beat_t prior;
  csd_row_mark_t   free_mark;
  csd_sparse_row_t sparse;
  csd_evt_t        evt;

  always_comb begin
    for (int p = 0; p < PSETS; p++) begin
      params[p] = '0;
      params[p].width = prm_width[p];
      params[p].height = prm_height[p];
      params[p].offset = prm_offset[p];
      params[p].alpha_l = prm_alpha[p];
      params[p].alpha_g = 8'd99;
      params[p].margin_l = prm_margin[p];
      params[p].margin_g = 12'd999;
      params[p].dmax = D_W'(D_MAX);
    end
    eof = '0;
    eof.frame = eof_frame;
    eof.pset = eof_pset;
    eof.lines = eof_lines;
    line = '0;
    line.frame = line_frame;
    line.pset = line_pset;
    line.line = line_line;
    line.seq = line_seq;
    gres = '0;
    gres.frame = gres_frame;
    gres.pset = gres_pset;
    gres.brow = gres_brow;
    gres.block = gres_block;
    gres.last = gres_last;
    gres.amb = gres_amb;
    gres.lr.kept = gres_kept;
    gres.lr.k = gres_k;
    prior.frame = prior_frame;
    prior.pset = '0;
    prior.row = prior_row;
    prior.col = prior_col;
    prior.last = prior_last;
    prior.none = prior_none;
    prior.lr.valid = prior_lr_valid;
    prior.lr.d = prior_lr_d;
    prior.rl.valid = prior_rl_valid;
    prior.rl.d = prior_rl_d;
    free_mark.valid = free_valid;
    free_mark.frame = free_frame;
    free_mark.row = free_row;
  end

  csd_lmatch u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_all_params           (params),
      .in_all_sof_valid         (sof_valid),
      .in_all_sof_frame         (sof_frame),
      .in_all_sof_pset          (sof_pset),
      .in_all_eof_valid         (eof_valid),
      .in_all_eof               (eof),
      .lbuf_all_line_valid      (line_valid),
      .lbuf_all_line            (line),
      .gmatch_lmatch_gres_valid (gres_valid),
      .gmatch_lmatch_gres       (gres),
      .lmatch_lbuf_tile_req     (tile_req),
      .lmatch_lbuf_tile_addr    (tile_addr),
      .lbuf_lmatch_tile_gnt     (tile_gnt),
      .lbuf_lmatch_tile_rvalid  (tile_rvalid),
      .lbuf_lmatch_tile         (tile_data),
      .lmatch_lbuf_hold         (hold),
      .lmatch_tstore_prior_req  (prior_req),
      .lmatch_tstore_prior_frame(prior_req_frame),
      .lmatch_tstore_prior_pset (prior_req_pset),
      .lmatch_tstore_prior_row  (prior_req_row),
      .tstore_lmatch_prior_valid(prior_valid),
      .tstore_lmatch_prior      (prior),
      .dense_lmatch_free        (free_mark),
      .lmatch_dense_sparse_valid(sp_valid),
      .lmatch_dense_sparse      (sparse),
      .lmatch_csr_evt           (evt)
  );

  assign tile_seq0 = tile_addr.seq0;
  assign tile_word_l = tile_addr.word_l;
  assign tile_word_r = tile_addr.word_r;
  assign hold_valid = hold.valid;
  assign hold_seq = hold.seq;
  assign sp_frame = sparse.frame;
  assign sp_pset = sparse.pset;
  assign sp_row = sparse.row;
  assign sp_col = sparse.col;
  assign sp_last = sparse.last;
  assign sp_lr_kept = sparse.lr.kept;
  assign sp_lr_d = sparse.lr.d;
  assign sp_rl_kept = sparse.rl.kept;
  assign sp_rl_d = sparse.rl.d;
  assign evt_frame = evt.frame;
  assign evt_search = evt.l_search;
  assign evt_keep = evt.l_keep;
  assign evt_reject = evt.l_reject;
  assign evt_other = evt.overrun | evt.line_err | evt.late_prior | evt.late_line | evt.dram_err
                   | evt.g_search | evt.g_keep | evt.g_reject | evt.textured | evt.frame_done
                   | evt.map_done;
  assign mon_write_valid = u_dut.u_rowbuf.w0_valid_q;
  assign mon_write_block = u_dut.u_rowbuf.w0_res_q.block;
  assign mon_row_start = u_dut.row_go;
  assign mon_row = u_dut.next_row_q;
  assign mon_done_rows = u_dut.done_row_q;

endmodule
