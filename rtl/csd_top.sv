// Clarkston-SDE passthrough top, with two cameras in and one rendered view per eye out

module csd_top
  import csd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic aresetn,
    input logic presetn,

    // Left camera
    input  logic        caml_tvalid,
    output logic        caml_tready,
    input  logic [23:0] caml_tdata,
    input  logic        caml_tuser,
    input  logic        caml_tlast,

    // Right camera
    input  logic        camr_tvalid,
    output logic        camr_tready,
    input  logic [23:0] camr_tdata,
    input  logic        camr_tuser,
    input  logic        camr_tlast,

    // Left eye
    output logic        eye0_tvalid,
    input  logic        eye0_tready,
    output logic [23:0] eye0_tdata,
    output logic [ 1:0] eye0_tuser,
    output logic        eye0_tlast,

    // Right eye
    output logic        eye1_tvalid,
    input  logic        eye1_tready,
    output logic [23:0] eye1_tdata,
    output logic [ 1:0] eye1_tuser,
    output logic        eye1_tlast,

    // APB4 registers
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // AXI4 master, write address
    output logic              axi_awvalid,
    input  logic              axi_awready,
    output logic [       0:0] axi_awid,
    output logic [ADDR_W-1:0] axi_awaddr,
    output logic [       7:0] axi_awlen,
    output logic [       2:0] axi_awsize,
    output logic [       1:0] axi_awburst,
    output logic [       3:0] axi_awcache,
    output logic [       2:0] axi_awprot,

    // AXI4 master, write data and response
    output logic                    axi_wvalid,
    input  logic                    axi_wready,
    output logic [  AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_DATA_W/8-1:0] axi_wstrb,
    output logic                    axi_wlast,
    input  logic                    axi_bvalid,
    output logic                    axi_bready,
    input  logic [             0:0] axi_bid,
    input  logic [             1:0] axi_bresp,

    // AXI4 master, read
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [           0:0] axi_arid,
    output logic [    ADDR_W-1:0] axi_araddr,
    output logic [           7:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [           0:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    output logic irq
);

  // Reset domains
  logic                                   pipe_rst_n;
  logic                                   pipe_quiesce;
  logic                                   axi_rst_n;
  logic                                   axi_quiesce;
  logic                                   reg_rst_n;
  logic                                   reg_quiesce;

  // Input side
  csd_params_t                            csr_all_params             [  PSETS];
  logic                                   in_lbuf_pix_valid;
  csd_pix_pair_t                          in_lbuf_pix;
  logic                                   in_lbuf_line_valid;
  csd_line_meta_t                         in_lbuf_line;
  logic                                   in_all_sof_valid;
  logic                                   in_all_sof_frame;
  logic            [PSET_W-1:0]           in_all_sof_pset;
  logic                                   in_all_eof_valid;
  csd_frame_end_t                         in_all_eof;
  logic            [  TS_W-1:0]           in_all_now;
  logic            [  TS_W-1:0]           in_csr_period;
  logic                                   in_csr_period_valid;

  // Line buffers
  logic                                   lbuf_all_line_valid;
  csd_line_seq_t                          lbuf_all_line;
  logic                                   lbuf_interest_col_valid;
  csd_dcol_t                              lbuf_interest_col;
  logic                                   gmatch_lbuf_tile_req;
  csd_dtile_addr_t                        gmatch_lbuf_tile_addr;
  logic                                   lbuf_gmatch_tile_gnt;
  logic                                   lbuf_gmatch_tile_rvalid;
  csd_dtile_t                             lbuf_gmatch_tile;
  csd_hold_t                              gmatch_lbuf_hold;
  logic                                   lmatch_lbuf_tile_req;
  csd_ltile_addr_t                        lmatch_lbuf_tile_addr;
  logic                                   lbuf_lmatch_tile_gnt;
  logic                                   lbuf_lmatch_tile_rvalid;
  csd_ltile_t                             lbuf_lmatch_tile;
  csd_hold_t                              lmatch_lbuf_hold;
  logic            [  EYES-1:0][CAMS-1:0] synth_lbuf_rd_req;
  csd_ycrd_addr_t  [  EYES-1:0][CAMS-1:0] synth_lbuf_rd_addr;
  logic            [  EYES-1:0][CAMS-1:0] lbuf_synth_rd_gnt;
  logic            [  EYES-1:0][CAMS-1:0] lbuf_synth_rd_rvalid;
  csd_ycword_t     [  EYES-1:0][CAMS-1:0] lbuf_synth_rd_data;
  logic            [  EYES-1:0][CAMS-1:0] lbuf_synth_rd_miss;
  csd_hold_t                              synth_lbuf_hold;
  logic                                   lbuf_synth_meta_valid;
  csd_line_meta_t                         lbuf_synth_meta;
  logic                                   synth_lbuf_meta_pop;

  // Matching
  logic                                   interest_gmatch_peak_valid;
  csd_peak_t                              interest_gmatch_peak;
  logic                                   interest_csr_mask_on;
  logic                                   gmatch_tstore_prior_req;
  logic                                   gmatch_tstore_prior_frame;
  logic            [PSET_W-1:0]           gmatch_tstore_prior_pset;
  logic            [FROW_W-1:0]           gmatch_tstore_prior_row;
  logic                                   tstore_gmatch_prior_valid;
  csd_prior_beat_t                        tstore_gmatch_prior;
  logic                                   gmatch_lmatch_gres_valid;
  csd_gres_row_t                          gmatch_lmatch_gres;
  logic                                   lmatch_tstore_prior_req;
  logic                                   lmatch_tstore_prior_frame;
  logic            [PSET_W-1:0]           lmatch_tstore_prior_pset;
  logic            [FROW_W-1:0]           lmatch_tstore_prior_row;
  logic                                   tstore_lmatch_prior_valid;
  csd_prior_beat_t                        tstore_lmatch_prior;
  logic                                   lmatch_dense_sparse_valid;
  csd_sparse_row_t                        lmatch_dense_sparse;
  csd_row_mark_t                          dense_lmatch_free;

  // Dense, paths and rendering
  logic                                   dense_path_fused_valid;
  csd_fused_t                             dense_path_fused;
  logic                                   dense_tstore_prior_valid;
  csd_prior_beat_t                        dense_tstore_prior;
  logic            [  EYES-1:0]           synth_path_rd_en;
  csd_path_addr_t  [  EYES-1:0]           synth_path_rd_addr;
  csd_path_data_t  [  EYES-1:0]           path_synth_rd_data;
  csd_path_mark_t                         path_synth_avail;
  csd_path_mark_t                         path_synth_next;
  csd_path_mark_t                         synth_path_hold;

  // Counter events
  csd_evt_t                               unit_csr_evt               [EVT_SRC];

  csd_rst_sync u_pipe_rst (
      .clk         (clk),
      .raw_rst_n   (rst_n),
      .sync_rst_n  (pipe_rst_n),
      .sync_quiesce(pipe_quiesce)
  );

  csd_rst_sync u_axi_rst (
      .clk         (clk),
      .raw_rst_n   (aresetn),
      .sync_rst_n  (axi_rst_n),
      .sync_quiesce(axi_quiesce)
  );

  csd_rst_sync u_reg_rst (
      .clk         (clk),
      .raw_rst_n   (presetn),
      .sync_rst_n  (reg_rst_n),
      .sync_quiesce(reg_quiesce)
  );

  csd_in u_in (
      .clk                (clk),
      .rst_n              (pipe_rst_n),
      .caml_tvalid        (caml_tvalid),
      .caml_tready        (caml_tready),
      .caml_tdata         (caml_tdata),
      .caml_tuser         (caml_tuser),
      .caml_tlast         (caml_tlast),
      .camr_tvalid        (camr_tvalid),
      .camr_tready        (camr_tready),
      .camr_tdata         (camr_tdata),
      .camr_tuser         (camr_tuser),
      .camr_tlast         (camr_tlast),
      .csr_all_params     (csr_all_params),
      .in_lbuf_pix_valid  (in_lbuf_pix_valid),
      .in_lbuf_pix        (in_lbuf_pix),
      .in_lbuf_line_valid (in_lbuf_line_valid),
      .in_lbuf_line       (in_lbuf_line),
      .in_all_sof_valid   (in_all_sof_valid),
      .in_all_sof_frame   (in_all_sof_frame),
      .in_all_sof_pset    (in_all_sof_pset),
      .in_all_eof_valid   (in_all_eof_valid),
      .in_all_eof         (in_all_eof),
      .in_all_now         (in_all_now),
      .in_csr_period      (in_csr_period),
      .in_csr_period_valid(in_csr_period_valid),
      .in_csr_evt         (unit_csr_evt[EVT_IN]),
      .in_csr_evt_r       (unit_csr_evt[EVT_IN_R])
  );

  csd_lbuf u_lbuf (
      .clk                    (clk),
      .rst_n                  (pipe_rst_n),
      .csr_all_params         (csr_all_params),
      .in_lbuf_pix_valid      (in_lbuf_pix_valid),
      .in_lbuf_pix            (in_lbuf_pix),
      .in_lbuf_line_valid     (in_lbuf_line_valid),
      .in_lbuf_line           (in_lbuf_line),
      .in_all_sof_valid       (in_all_sof_valid),
      .in_all_sof_frame       (in_all_sof_frame),
      .lbuf_all_line_valid    (lbuf_all_line_valid),
      .lbuf_all_line          (lbuf_all_line),
      .lbuf_interest_col_valid(lbuf_interest_col_valid),
      .lbuf_interest_col      (lbuf_interest_col),
      .gmatch_lbuf_tile_req   (gmatch_lbuf_tile_req),
      .gmatch_lbuf_tile_addr  (gmatch_lbuf_tile_addr),
      .lbuf_gmatch_tile_gnt   (lbuf_gmatch_tile_gnt),
      .lbuf_gmatch_tile_rvalid(lbuf_gmatch_tile_rvalid),
      .lbuf_gmatch_tile       (lbuf_gmatch_tile),
      .gmatch_lbuf_hold       (gmatch_lbuf_hold),
      .lmatch_lbuf_tile_req   (lmatch_lbuf_tile_req),
      .lmatch_lbuf_tile_addr  (lmatch_lbuf_tile_addr),
      .lbuf_lmatch_tile_gnt   (lbuf_lmatch_tile_gnt),
      .lbuf_lmatch_tile_rvalid(lbuf_lmatch_tile_rvalid),
      .lbuf_lmatch_tile       (lbuf_lmatch_tile),
      .lmatch_lbuf_hold       (lmatch_lbuf_hold),
      .synth_lbuf_rd_req      (synth_lbuf_rd_req),
      .synth_lbuf_rd_addr     (synth_lbuf_rd_addr),
      .lbuf_synth_rd_gnt      (lbuf_synth_rd_gnt),
      .lbuf_synth_rd_rvalid   (lbuf_synth_rd_rvalid),
      .lbuf_synth_rd_data     (lbuf_synth_rd_data),
      .lbuf_synth_rd_miss     (lbuf_synth_rd_miss),
      .synth_lbuf_hold        (synth_lbuf_hold),
      .lbuf_synth_meta_valid  (lbuf_synth_meta_valid),
      .lbuf_synth_meta        (lbuf_synth_meta),
      .synth_lbuf_meta_pop    (synth_lbuf_meta_pop),
      .lbuf_csr_evt           (unit_csr_evt[EVT_LBUF])
  );

  csd_interest u_interest (
      .clk                       (clk),
      .rst_n                     (pipe_rst_n),
      .csr_all_params            (csr_all_params),
      .in_all_sof_valid          (in_all_sof_valid),
      .in_all_sof_pset           (in_all_sof_pset),
      .in_all_eof_valid          (in_all_eof_valid),
      .in_all_eof                (in_all_eof),
      .lbuf_interest_col_valid   (lbuf_interest_col_valid),
      .lbuf_interest_col         (lbuf_interest_col),
      .interest_gmatch_peak_valid(interest_gmatch_peak_valid),
      .interest_gmatch_peak      (interest_gmatch_peak),
      .interest_csr_mask_on      (interest_csr_mask_on),
      .interest_csr_evt          (unit_csr_evt[EVT_INTEREST])
  );

  csd_gmatch u_gmatch (
      .clk                       (clk),
      .rst_n                     (pipe_rst_n),
      .csr_all_params            (csr_all_params),
      .in_all_sof_valid          (in_all_sof_valid),
      .in_all_sof_pset           (in_all_sof_pset),
      .lbuf_all_line_valid       (lbuf_all_line_valid),
      .lbuf_all_line             (lbuf_all_line),
      .interest_gmatch_peak_valid(interest_gmatch_peak_valid),
      .interest_gmatch_peak      (interest_gmatch_peak),
      .gmatch_lbuf_tile_req      (gmatch_lbuf_tile_req),
      .gmatch_lbuf_tile_addr     (gmatch_lbuf_tile_addr),
      .lbuf_gmatch_tile_gnt      (lbuf_gmatch_tile_gnt),
      .lbuf_gmatch_tile_rvalid   (lbuf_gmatch_tile_rvalid),
      .lbuf_gmatch_tile          (lbuf_gmatch_tile),
      .gmatch_lbuf_hold          (gmatch_lbuf_hold),
      .gmatch_tstore_prior_req   (gmatch_tstore_prior_req),
      .gmatch_tstore_prior_frame (gmatch_tstore_prior_frame),
      .gmatch_tstore_prior_pset  (gmatch_tstore_prior_pset),
      .gmatch_tstore_prior_row   (gmatch_tstore_prior_row),
      .tstore_gmatch_prior_valid (tstore_gmatch_prior_valid),
      .tstore_gmatch_prior       (tstore_gmatch_prior),
      .gmatch_lmatch_gres_valid  (gmatch_lmatch_gres_valid),
      .gmatch_lmatch_gres        (gmatch_lmatch_gres),
      .gmatch_csr_evt            (unit_csr_evt[EVT_GMATCH])
  );

  csd_lmatch u_lmatch (
      .clk                      (clk),
      .rst_n                    (pipe_rst_n),
      .csr_all_params           (csr_all_params),
      .in_all_sof_valid         (in_all_sof_valid),
      .in_all_sof_frame         (in_all_sof_frame),
      .in_all_sof_pset          (in_all_sof_pset),
      .in_all_eof_valid         (in_all_eof_valid),
      .in_all_eof               (in_all_eof),
      .lbuf_all_line_valid      (lbuf_all_line_valid),
      .lbuf_all_line            (lbuf_all_line),
      .gmatch_lmatch_gres_valid (gmatch_lmatch_gres_valid),
      .gmatch_lmatch_gres       (gmatch_lmatch_gres),
      .lmatch_lbuf_tile_req     (lmatch_lbuf_tile_req),
      .lmatch_lbuf_tile_addr    (lmatch_lbuf_tile_addr),
      .lbuf_lmatch_tile_gnt     (lbuf_lmatch_tile_gnt),
      .lbuf_lmatch_tile_rvalid  (lbuf_lmatch_tile_rvalid),
      .lbuf_lmatch_tile         (lbuf_lmatch_tile),
      .lmatch_lbuf_hold         (lmatch_lbuf_hold),
      .lmatch_tstore_prior_req  (lmatch_tstore_prior_req),
      .lmatch_tstore_prior_frame(lmatch_tstore_prior_frame),
      .lmatch_tstore_prior_pset (lmatch_tstore_prior_pset),
      .lmatch_tstore_prior_row  (lmatch_tstore_prior_row),
      .tstore_lmatch_prior_valid(tstore_lmatch_prior_valid),
      .tstore_lmatch_prior      (tstore_lmatch_prior),
      .dense_lmatch_free        (dense_lmatch_free),
      .lmatch_dense_sparse_valid(lmatch_dense_sparse_valid),
      .lmatch_dense_sparse      (lmatch_dense_sparse),
      .lmatch_csr_evt           (unit_csr_evt[EVT_LMATCH])
  );

  csd_dense u_dense (
      .clk                      (clk),
      .rst_n                    (pipe_rst_n),
      .csr_all_params           (csr_all_params),
      .in_all_sof_valid         (in_all_sof_valid),
      .in_all_sof_pset          (in_all_sof_pset),
      .in_all_eof_valid         (in_all_eof_valid),
      .in_all_eof               (in_all_eof),
      .lmatch_dense_sparse_valid(lmatch_dense_sparse_valid),
      .lmatch_dense_sparse      (lmatch_dense_sparse),
      .dense_lmatch_free        (dense_lmatch_free),
      .dense_path_fused_valid   (dense_path_fused_valid),
      .dense_path_fused         (dense_path_fused),
      .dense_tstore_prior_valid (dense_tstore_prior_valid),
      .dense_tstore_prior       (dense_tstore_prior),
      .dense_csr_evt            (unit_csr_evt[EVT_DENSE])
  );

  csd_path u_path (
      .clk                   (clk),
      .rst_n                 (pipe_rst_n),
      .csr_all_params        (csr_all_params),
      .in_all_eof_valid      (in_all_eof_valid),
      .in_all_eof            (in_all_eof),
      .dense_path_fused_valid(dense_path_fused_valid),
      .dense_path_fused      (dense_path_fused),
      .synth_path_rd_en      (synth_path_rd_en),
      .synth_path_rd_addr    (synth_path_rd_addr),
      .path_synth_rd_data    (path_synth_rd_data),
      .path_synth_avail      (path_synth_avail),
      .path_synth_next       (path_synth_next),
      .synth_path_hold       (synth_path_hold),
      .path_csr_evt          (unit_csr_evt[EVT_PATH])
  );

  csd_synth u_synth (
      .clk                  (clk),
      .rst_n                (pipe_rst_n),
      .in_all_now           (in_all_now),
      .lbuf_synth_meta_valid(lbuf_synth_meta_valid),
      .lbuf_synth_meta      (lbuf_synth_meta),
      .synth_lbuf_meta_pop  (synth_lbuf_meta_pop),
      .synth_lbuf_rd_req    (synth_lbuf_rd_req),
      .synth_lbuf_rd_addr   (synth_lbuf_rd_addr),
      .lbuf_synth_rd_gnt    (lbuf_synth_rd_gnt),
      .lbuf_synth_rd_rvalid (lbuf_synth_rd_rvalid),
      .lbuf_synth_rd_data   (lbuf_synth_rd_data),
      .lbuf_synth_rd_miss   (lbuf_synth_rd_miss),
      .synth_lbuf_hold      (synth_lbuf_hold),
      .synth_path_rd_en     (synth_path_rd_en),
      .synth_path_rd_addr   (synth_path_rd_addr),
      .path_synth_rd_data   (path_synth_rd_data),
      .path_synth_avail     (path_synth_avail),
      .path_synth_next      (path_synth_next),
      .synth_path_hold      (synth_path_hold),
      .eye0_tvalid          (eye0_tvalid),
      .eye0_tready          (eye0_tready),
      .eye0_tdata           (eye0_tdata),
      .eye0_tuser           (eye0_tuser),
      .eye0_tlast           (eye0_tlast),
      .eye1_tvalid          (eye1_tvalid),
      .eye1_tready          (eye1_tready),
      .eye1_tdata           (eye1_tdata),
      .eye1_tuser           (eye1_tuser),
      .eye1_tlast           (eye1_tlast),
      .synth_csr_evt        (unit_csr_evt[EVT_OUT])
  );

  csd_tstore u_tstore (
      .clk                      (clk),
      .rst_n                    (pipe_rst_n),
      .pipe_quiesce             (pipe_quiesce),
      .aresetn                  (axi_rst_n),
      .axi_quiesce              (axi_quiesce),
      .csr_all_params           (csr_all_params),
      .in_all_sof_valid         (in_all_sof_valid),
      .in_all_sof_frame         (in_all_sof_frame),
      .in_all_sof_pset          (in_all_sof_pset),
      .lbuf_all_line_valid      (lbuf_all_line_valid),
      .lbuf_all_line            (lbuf_all_line),
      .dense_tstore_prior_valid (dense_tstore_prior_valid),
      .dense_tstore_prior       (dense_tstore_prior),
      .depth_tstore_map_valid   (1'b0),
      .depth_tstore_map         ('0),
      .gmatch_tstore_prior_req  (gmatch_tstore_prior_req),
      .gmatch_tstore_prior_frame(gmatch_tstore_prior_frame),
      .gmatch_tstore_prior_pset (gmatch_tstore_prior_pset),
      .gmatch_tstore_prior_row  (gmatch_tstore_prior_row),
      .tstore_gmatch_prior_valid(tstore_gmatch_prior_valid),
      .tstore_gmatch_prior      (tstore_gmatch_prior),
      .lmatch_tstore_prior_req  (lmatch_tstore_prior_req),
      .lmatch_tstore_prior_frame(lmatch_tstore_prior_frame),
      .lmatch_tstore_prior_pset (lmatch_tstore_prior_pset),
      .lmatch_tstore_prior_row  (lmatch_tstore_prior_row),
      .tstore_lmatch_prior_valid(tstore_lmatch_prior_valid),
      .tstore_lmatch_prior      (tstore_lmatch_prior),
      .axi_awvalid              (axi_awvalid),
      .axi_awready              (axi_awready),
      .axi_awid                 (axi_awid),
      .axi_awaddr               (axi_awaddr),
      .axi_awlen                (axi_awlen),
      .axi_awsize               (axi_awsize),
      .axi_awburst              (axi_awburst),
      .axi_awcache              (axi_awcache),
      .axi_awprot               (axi_awprot),
      .axi_wvalid               (axi_wvalid),
      .axi_wready               (axi_wready),
      .axi_wdata                (axi_wdata),
      .axi_wstrb                (axi_wstrb),
      .axi_wlast                (axi_wlast),
      .axi_bvalid               (axi_bvalid),
      .axi_bready               (axi_bready),
      .axi_bid                  (axi_bid),
      .axi_bresp                (axi_bresp),
      .axi_arvalid              (axi_arvalid),
      .axi_arready              (axi_arready),
      .axi_arid                 (axi_arid),
      .axi_araddr               (axi_araddr),
      .axi_arlen                (axi_arlen),
      .axi_arsize               (axi_arsize),
      .axi_arburst              (axi_arburst),
      .axi_arcache              (axi_arcache),
      .axi_arprot               (axi_arprot),
      .axi_rvalid               (axi_rvalid),
      .axi_rready               (axi_rready),
      .axi_rid                  (axi_rid),
      .axi_rdata                (axi_rdata),
      .axi_rresp                (axi_rresp),
      .axi_rlast                (axi_rlast),
      .tstore_csr_evt           (unit_csr_evt[EVT_TSTORE]),
      .tstore_csr_evt_w         (unit_csr_evt[EVT_TSTORE_W])
  );

  csd_csr #(
      .HAS_MAP(1'b0)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (pipe_rst_n),
      .pipe_quiesce        (pipe_quiesce),
      .presetn             (reg_rst_n),
      .reg_quiesce         (reg_quiesce),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .in_all_sof_valid    (in_all_sof_valid),
      .in_all_sof_pset     (in_all_sof_pset),
      .in_csr_period       (in_csr_period),
      .in_csr_period_valid (in_csr_period_valid),
      .interest_csr_mask_on(interest_csr_mask_on),
      .unit_csr_evt        (unit_csr_evt),
      .csr_all_params      (csr_all_params),
      .irq                 (irq)
  );

endmodule
