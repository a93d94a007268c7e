module csd_synth
  import csd_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  csd_params_t     csr_all_params [2],
  input  logic [TS_W-1:0] in_all_now,

  // Line metadata
  input  logic            lbuf_synth_meta_valid,
  input  csd_line_meta_t  lbuf_synth_meta,
  output logic            synth_lbuf_meta_pop,

  // Camera words
  output logic           [EYES-1:0][CAMS-1:0] synth_lbuf_rd_req,
  output csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] synth_lbuf_rd_addr,
  input  logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_gnt,
  input  logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_rvalid,
  input  csd_ycword_t    [EYES-1:0][CAMS-1:0] lbuf_synth_rd_data,
  output csd_hold_t       synth_lbuf_hold,

  // Line paths
  output logic           [EYES-1:0] synth_path_rd_en,
  output csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
  input  csd_path_data_t [EYES-1:0] path_synth_rd_data,
  input  csd_path_mark_t  path_synth_avail,
  output csd_path_mark_t  synth_path_hold,

  // Left eye
  output logic            eye0_tvalid,
  input  logic            eye0_tready,
  output logic [23:0]     eye0_tdata,
  output logic [1:0]      eye0_tuser,
  output logic            eye0_tlast,

  // Right eye
  output logic            eye1_tvalid,
  input  logic            eye1_tready,
  output logic [23:0]     eye1_tdata,
  output logic [1:0]      eye1_tuser,
  output logic            eye1_tlast,

  output csd_evt_t        synth_csr_evt
);
endmodule
