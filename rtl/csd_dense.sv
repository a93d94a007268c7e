module csd_dense
  import csd_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  csd_params_t     csr_all_params [2],
  input  logic            in_all_eof_valid,
  input  csd_frame_end_t  in_all_eof,

  // Sparse rows
  input  logic            lmatch_dense_sparse_valid,
  input  csd_sparse_row_t lmatch_dense_sparse,
  output csd_row_mark_t   dense_lmatch_free,

  // Fused rows and next prior
  output logic            dense_path_fused_valid,
  output csd_fused_t      dense_path_fused,
  output logic            dense_tstore_prior_valid,
  output csd_prior_beat_t dense_tstore_prior,
  output csd_evt_t        dense_csr_evt
);
endmodule
