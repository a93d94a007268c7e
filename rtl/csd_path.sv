module csd_path
  import csd_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
  input  csd_params_t    csr_all_params [2],
  input  logic           in_all_eof_valid,
  input  csd_frame_end_t in_all_eof,

  // Fused rows
  input  logic           dense_path_fused_valid,
  input  csd_fused_t     dense_path_fused,

  // Built line paths, observation point
  output logic           path_mon_word_valid,
  output csd_path_word_t path_mon_word,

  // Renderer read port
  input  logic           [EYES-1:0] synth_path_rd_en,
  input  csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
  output csd_path_data_t [EYES-1:0] path_synth_rd_data,
  output csd_path_mark_t path_synth_avail,
  input  csd_path_mark_t synth_path_hold,
  output csd_evt_t       path_csr_evt
);
endmodule
