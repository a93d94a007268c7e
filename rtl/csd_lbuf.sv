module csd_lbuf
  import csd_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  csd_params_t     csr_all_params [2],

  // Writer
  input  logic            in_lbuf_pix_valid,
  input  csd_pix_pair_t   in_lbuf_pix,
  input  logic            in_lbuf_line_valid,
  input  csd_line_meta_t  in_lbuf_line,
  input  logic            in_all_sof_valid,
  input  logic            in_all_sof_frame,
  output logic            lbuf_all_line_valid,
  output csd_line_meta_t  lbuf_all_line,

  // Interest window
  output logic            lbuf_interest_col_valid,
  output csd_dcol_t       lbuf_interest_col,

  // Decimated tiles
  input  logic            gmatch_lbuf_tile_req,
  input  csd_dtile_addr_t gmatch_lbuf_tile_addr,
  output logic            lbuf_gmatch_tile_gnt,
  output logic            lbuf_gmatch_tile_rvalid,
  output csd_dtile_t      lbuf_gmatch_tile,
  input  csd_hold_t       gmatch_lbuf_hold,

  // Luma tiles
  input  logic            lmatch_lbuf_tile_req,
  input  csd_ltile_addr_t lmatch_lbuf_tile_addr,
  output logic            lbuf_lmatch_tile_gnt,
  output logic            lbuf_lmatch_tile_rvalid,
  output csd_ltile_t      lbuf_lmatch_tile,
  input  csd_hold_t       lmatch_lbuf_hold,

  // Renderer words
  input  logic           [EYES-1:0][CAMS-1:0] synth_lbuf_rd_req,
  input  csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] synth_lbuf_rd_addr,
  output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_gnt,
  output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_rvalid,
  output csd_ycword_t    [EYES-1:0][CAMS-1:0] lbuf_synth_rd_data,
  input  csd_hold_t       synth_lbuf_hold,

  // Line metadata
  output logic            lbuf_synth_meta_valid,
  output csd_line_meta_t  lbuf_synth_meta,
  input  logic            synth_lbuf_meta_pop,

  output csd_evt_t        lbuf_csr_evt
);
endmodule
