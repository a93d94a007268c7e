module csd_interest
  import csd_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
  input  csd_params_t    csr_all_params [2],
  input  logic           in_all_sof_valid,
  input  logic           in_all_sof_frame,
  input  logic           in_all_eof_valid,
  input  csd_frame_end_t in_all_eof,
  input  logic           lbuf_interest_col_valid,
  input  csd_dcol_t      lbuf_interest_col,
  output logic           interest_gmatch_peak_valid,
  output csd_peak_t      interest_gmatch_peak,
  output logic           interest_csr_mask_on,
  output csd_evt_t       interest_csr_evt
);
endmodule
