module csd_tstore
  import csd_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  input  logic              pipe_quiesce,
  input  logic              aresetn,
  input  logic              axi_quiesce,
  input  csd_params_t       csr_all_params [2],
  input  logic              in_all_sof_valid,
  input  logic              in_all_sof_frame,
  input  logic              lbuf_all_line_valid,
  input  csd_line_meta_t    lbuf_all_line,

  // Next frame's prior
  input  logic              dense_tstore_prior_valid,
  input  csd_prior_beat_t   dense_tstore_prior,

  // Prior rows to the matchers
  input  logic              gmatch_tstore_prior_req,
  input  logic              gmatch_tstore_prior_frame,
  input  logic [FROW_W-1:0] gmatch_tstore_prior_row,
  output logic              tstore_gmatch_prior_valid,
  output csd_prior_beat_t   tstore_gmatch_prior,
  input  logic              lmatch_tstore_prior_req,
  input  logic              lmatch_tstore_prior_frame,
  input  logic [FROW_W-1:0] lmatch_tstore_prior_row,
  output logic              tstore_lmatch_prior_valid,
  output csd_prior_beat_t   tstore_lmatch_prior,

  // AXI4 master
  output logic                    axi_awvalid,
  input  logic                    axi_awready,
  output logic [0:0]              axi_awid,
  output logic [ADDR_W-1:0]       axi_awaddr,
  output logic [7:0]              axi_awlen,
  output logic [2:0]              axi_awsize,
  output logic [1:0]              axi_awburst,
  output logic [3:0]              axi_awcache,
  output logic [2:0]              axi_awprot,
  output logic                    axi_wvalid,
  input  logic                    axi_wready,
  output logic [AXI_DATA_W-1:0]   axi_wdata,
  output logic [AXI_DATA_W/8-1:0] axi_wstrb,
  output logic                    axi_wlast,
  input  logic                    axi_bvalid,
  output logic                    axi_bready,
  input  logic [0:0]              axi_bid,
  input  logic [1:0]              axi_bresp,
  output logic                    axi_arvalid,
  input  logic                    axi_arready,
  output logic [0:0]              axi_arid,
  output logic [ADDR_W-1:0]       axi_araddr,
  output logic [7:0]              axi_arlen,
  output logic [2:0]              axi_arsize,
  output logic [1:0]              axi_arburst,
  output logic [3:0]              axi_arcache,
  output logic [2:0]              axi_arprot,
  input  logic                    axi_rvalid,
  output logic                    axi_rready,
  input  logic [0:0]              axi_rid,
  input  logic [AXI_DATA_W-1:0]   axi_rdata,
  input  logic [1:0]              axi_rresp,
  input  logic                    axi_rlast,

  output csd_evt_t          tstore_csr_evt
);
endmodule
