module csd_lmatch
  import csd_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  input  csd_params_t       csr_all_params [2],
  input  logic              in_all_sof_valid,
  input  logic              in_all_sof_frame,
  input  logic              in_all_eof_valid,
  input  csd_frame_end_t    in_all_eof,
  input  logic              lbuf_all_line_valid,
  input  csd_line_meta_t    lbuf_all_line,

  // Global rows
  input  logic              gmatch_lmatch_gres_valid,
  input  csd_gres_row_t     gmatch_lmatch_gres,

  // Luma tiles
  output logic              lmatch_lbuf_tile_req,
  output csd_ltile_addr_t   lmatch_lbuf_tile_addr,
  input  logic              lbuf_lmatch_tile_gnt,
  input  logic              lbuf_lmatch_tile_rvalid,
  input  csd_ltile_t        lbuf_lmatch_tile,
  output csd_hold_t         lmatch_lbuf_hold,

  // Prior rows
  output logic              lmatch_tstore_prior_req,
  output logic              lmatch_tstore_prior_frame,
  output logic [FROW_W-1:0] lmatch_tstore_prior_row,
  input  logic              tstore_lmatch_prior_valid,
  input  csd_prior_beat_t   tstore_lmatch_prior,

  // Sparse rows
  input  csd_row_mark_t     dense_lmatch_free,
  output logic              lmatch_dense_sparse_valid,
  output csd_sparse_row_t   lmatch_dense_sparse,
  output csd_evt_t          lmatch_csr_evt
);
endmodule
