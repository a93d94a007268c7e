module csd_gmatch
  import csd_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  input  csd_params_t       csr_all_params [2],
  input  logic              in_all_sof_valid,
  input  logic              in_all_sof_frame,
  input  logic              lbuf_all_line_valid,
  input  csd_line_meta_t    lbuf_all_line,

  // Block peaks
  input  logic              interest_gmatch_peak_valid,
  input  csd_peak_t         interest_gmatch_peak,

  // Decimated tiles
  output logic              gmatch_lbuf_tile_req,
  output csd_dtile_addr_t   gmatch_lbuf_tile_addr,
  input  logic              lbuf_gmatch_tile_gnt,
  input  logic              lbuf_gmatch_tile_rvalid,
  input  csd_dtile_t        lbuf_gmatch_tile,
  output csd_hold_t         gmatch_lbuf_hold,

  // Prior rows
  output logic              gmatch_tstore_prior_req,
  output logic              gmatch_tstore_prior_frame,
  output logic [FROW_W-1:0] gmatch_tstore_prior_row,
  input  logic              tstore_gmatch_prior_valid,
  input  csd_prior_beat_t   tstore_gmatch_prior,

  // Global rows
  output logic              gmatch_lmatch_gres_valid,
  output csd_gres_row_t     gmatch_lmatch_gres,
  output csd_evt_t          gmatch_csr_evt
);
endmodule
