module csd_in
  import csd_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,

  // Left camera
  input  logic            caml_tvalid,
  output logic            caml_tready,
  input  logic [23:0]     caml_tdata,
  input  logic            caml_tuser,
  input  logic            caml_tlast,

  // Right camera
  input  logic            camr_tvalid,
  output logic            camr_tready,
  input  logic [23:0]     camr_tdata,
  input  logic            camr_tuser,
  input  logic            camr_tlast,

  input  csd_params_t     csr_all_params [2],

  // Aligned pixel pairs and line close
  output logic            in_lbuf_pix_valid,
  output csd_pix_pair_t   in_lbuf_pix,
  output logic            in_lbuf_line_valid,
  output csd_line_meta_t  in_lbuf_line,

  // Frame events and time
  output logic            in_all_sof_valid,
  output logic            in_all_sof_frame,
  output logic            in_all_eof_valid,
  output csd_frame_end_t  in_all_eof,
  output logic [TS_W-1:0] in_all_now,
  output logic [TS_W-1:0] in_csr_period,
  output csd_evt_t        in_csr_evt
);
endmodule
