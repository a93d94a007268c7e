// Formal harness for the prior store's AXI channel logic: no write beat is
// lost, duplicated or reordered, every burst has exactly its length, and every
// read beat and write response is handed on exactly once.

module csd_tstore_axi_fv
  import csd_pkg::*;
(
    input logic                  clk,
    input logic                  any_go,
    input logic                  any_src,
    input logic [           1:0] any_len,
    input logic                  any_awready,
    input logic                  any_wready,
    input logic                  any_arready,
    input logic                  any_bvalid,
    input logic                  any_rvalid,
    input logic                  any_rpush,
    input logic [           1:0] any_resp
);

  localparam int unsigned TAG_W = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned BEAT_W = 7;

  // Reset for the first cycle only
  logic aresetn = 1'b0;

  always @(posedge clk) begin
    aresetn <= 1'b1;
  end

  // Pipeline side: a burst is pushed as its words, then its job, as csd_tstore does
  logic [ 1:0][15:0] push_count_q = '0;
  logic [ 4:0]       burst_left_q = '0;
  logic [ 4:0]       burst_len_q = '0;
  logic              burst_src_q = 1'b0;
  logic [1:0]        wjob_full;
  logic [1:0][5:0]   wdata_count;
  logic [1:0]        wjob_push;
  logic [1:0]        wdata_push;
  logic [1:0][AXI_DATA_W-1:0] wdata;
  logic              start;

  assign start = aresetn && (burst_left_q == '0) && any_go &&
                 (wdata_count[any_src] == '0) && !wjob_full[any_src];

  always @(posedge clk) begin
    if (start) begin
      burst_left_q <= 5'(any_len) + 5'd1;
      burst_len_q  <= 5'(any_len) + 5'd1;
      burst_src_q  <= any_src;
    end else if (burst_left_q != '0) begin
      burst_left_q <= burst_left_q - 5'd1;
      push_count_q[burst_src_q] <= push_count_q[burst_src_q] + 16'd1;
    end
  end

  for (genvar src = 0; src < 2; src++) begin : g_src
    assign wdata_push[src] = (burst_left_q != '0) && (burst_src_q == 1'(src));
    assign wjob_push[src] = wdata_push[src] && (burst_left_q == 5'd1);
    assign wdata[src] = AXI_DATA_W'({1'(src), push_count_q[src]});
  end

  // Read jobs, one beat each
  logic rjob_full;

  // Slave side: responses only for requests that were made
  logic [4:0] reads_open_q = '0;
  logic [4:0] bursts_done_q = '0;
  logic       rvalid;
  logic       bvalid;
  logic       arvalid;
  logic       awvalid;
  logic       wvalid;
  logic       wlast;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic [7:0] awlen;

  assign rvalid = any_rvalid && (reads_open_q != '0);
  assign bvalid = any_bvalid && (bursts_done_q != '0);

  always @(posedge clk) begin
    if (aresetn) begin
      reads_open_q <= reads_open_q + 5'(arvalid && any_arready) - 5'(rvalid);
      bursts_done_q <= bursts_done_q + 5'(wvalid && any_wready && wlast) - 5'(bvalid);
    end
  end

  logic                  rbeat_valid;
  logic                  bdone_valid;
  logic [SLOT_W-1:0]     rbeat_slot;
  logic [BEAT_W-1:0]     rbeat_index;
  logic [AXI_DATA_W-1:0] rbeat_data;
  logic                  rbeat_err;
  logic                  rbeat_last;
  logic                  rbeat_row_end;
  logic                  bdone_src;
  logic [TAG_W-1:0]      bdone_tag;
  logic                  bdone_err;

  csd_tstore_axi #(
      .SLOT_W(SLOT_W),
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W),
      .WDATA_DEPTH(4)
  ) u_dut (
      .clk                     (clk),
      .aresetn                 (aresetn),
      .pipe_quiesce            (1'b0),
      .tstore_axi_rjob_push    (any_rpush && aresetn && !rjob_full),
      .tstore_axi_rjob_addr    ('0),
      .tstore_axi_rjob_len     (5'd1),
      .tstore_axi_rjob_slot    ('0),
      .tstore_axi_rjob_index   ('0),
      .tstore_axi_rjob_row_end (1'b1),
      .axi_tstore_rjob_full    (rjob_full),
      .axi_tstore_rbeat_valid  (rbeat_valid),
      .axi_tstore_rbeat_slot   (rbeat_slot),
      .axi_tstore_rbeat_index  (rbeat_index),
      .axi_tstore_rbeat_data   (rbeat_data),
      .axi_tstore_rbeat_err    (rbeat_err),
      .axi_tstore_rbeat_last   (rbeat_last),
      .axi_tstore_rbeat_row_end(rbeat_row_end),
      .tstore_axi_wjob_push    (wjob_push),
      .tstore_axi_wjob_addr    ('0),
      .tstore_axi_wjob_len     ({burst_len_q, burst_len_q}),
      .tstore_axi_wjob_tag     ('0),
      .axi_tstore_wjob_full    (wjob_full),
      .tstore_axi_wdata_push   (wdata_push),
      .tstore_axi_wdata        (wdata),
      .axi_tstore_wdata_count  (wdata_count),
      .axi_tstore_bdone_valid  (bdone_valid),
      .axi_tstore_bdone_src    (bdone_src),
      .axi_tstore_bdone_tag    (bdone_tag),
      .axi_tstore_bdone_err    (bdone_err),
      .axi_awvalid             (awvalid),
      .axi_awready             (any_awready),
      .axi_awid                (),
      .axi_awaddr              (),
      .axi_awlen               (awlen),
      .axi_awsize              (),
      .axi_awburst             (),
      .axi_awcache             (),
      .axi_awprot              (),
      .axi_wvalid              (wvalid),
      .axi_wready              (any_wready),
      .axi_wdata               (axi_wdata),
      .axi_wstrb               (wstrb),
      .axi_wlast               (wlast),
      .axi_bvalid              (bvalid),
      .axi_bready              (),
      .axi_bid                 ('0),
      .axi_bresp               (any_resp),
      .axi_arvalid             (arvalid),
      .axi_arready             (any_arready),
      .axi_arid                (),
      .axi_araddr              (),
      .axi_arlen               (),
      .axi_arsize              (),
      .axi_arburst             (),
      .axi_arcache             (),
      .axi_arprot              (),
      .axi_rvalid              (rvalid),
      .axi_rready              (),
      .axi_rid                 ('0),
      .axi_rdata               ('0),
      .axi_rresp               (any_resp),
      .axi_rlast               (1'b1)
  );

  // Expected next word of each source, in W order
  logic [1:0][15:0] expect_q = '0;
  logic [4:0]       beat_q = '0;
  logic [4:0][4:0]  awlen_q = '0;
  logic [2:0]       aw_count_q = '0;
  logic             w_src;
  logic [15:0]      w_tag;
  logic             w_fire;

  assign w_fire = wvalid && any_wready;
  assign w_src = axi_wdata[16];
  assign w_tag = axi_wdata[15:0];

  always @(posedge clk) begin
    if (aresetn) begin
      if (w_fire) begin
        expect_q[w_src] <= expect_q[w_src] + 16'd1;
        beat_q <= wlast ? '0 : beat_q + 5'd1;
      end
    end
  end

  // Bursts announced and not yet finished, oldest first
  always @(posedge clk) begin
    if (aresetn) begin
      if (awvalid && any_awready) begin
        awlen_q[aw_count_q - 3'(w_fire && wlast)] <= awlen[4:0] + 5'd1;
      end
      if (w_fire && wlast) begin
        for (int i = 0; i < 4; i++) begin
          awlen_q[i] <= awlen_q[i+1];
        end
        if (awvalid && any_awready) begin
          awlen_q[aw_count_q - 3'd1] <= awlen[4:0] + 5'd1;
        end
      end
      aw_count_q <= aw_count_q + 3'(awvalid && any_awready) - 3'(w_fire && wlast);
    end
  end

  always @(posedge clk) begin
    if (aresetn) begin
      // no beat lost, duplicated or reordered within its source
      if (w_fire) begin
        assert (wstrb == '1);
        assert (w_tag == expect_q[w_src]);
        // every beat belongs to a burst already announced
        assert (aw_count_q != '0 || (awvalid && any_awready));
      end
      // wlast exactly at the burst's length
      if (w_fire && aw_count_q != '0) begin
        assert (wlast == (beat_q + 5'd1 == awlen_q[0]));
      end
      // every read beat and write response handed on exactly once
      assert (rbeat_valid == rvalid);
      assert (bdone_valid == bvalid);
      assert (aw_count_q <= 3'd5);
    end
  end

endmodule
