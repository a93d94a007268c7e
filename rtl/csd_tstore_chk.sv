// Checker for csd_tstore: AXI master rules and prior stream framing

module csd_tstore_chk
  import csd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               aresetn,
    input logic                               pipe_quiesce,
    input logic                               axi_awvalid,
    input logic                               axi_awready,
    input logic            [      ADDR_W-1:0] axi_awaddr,
    input logic            [             7:0] axi_awlen,
    input logic                               axi_wvalid,
    input logic                               axi_wready,
    input logic            [  AXI_DATA_W-1:0] axi_wdata,
    input logic            [AXI_DATA_W/8-1:0] axi_wstrb,
    input logic                               axi_wlast,
    input logic                               axi_arvalid,
    input logic                               axi_arready,
    input logic            [      ADDR_W-1:0] axi_araddr,
    input logic            [             7:0] axi_arlen,
    input logic                               gmatch_tstore_prior_req,
    input logic                               lmatch_tstore_prior_req,
    input logic                               tstore_gmatch_prior_valid,
    input csd_prior_beat_t                    tstore_gmatch_prior,
    input logic                               tstore_lmatch_prior_valid,
    input csd_prior_beat_t                    tstore_lmatch_prior
);

  // Requests stay until taken, with stable payload
  assert property (@(posedge clk) disable iff (!aresetn)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ))
  else $error("csd_tstore: AW dropped or changed while waiting");
  assert property (@(posedge clk) disable iff (!aresetn)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ))
  else $error("csd_tstore: AR dropped or changed while waiting");
  assert property (@(posedge clk) disable iff (!aresetn)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else $error("csd_tstore: W dropped or changed while waiting");

  // Bursts of at most 16 beats that never cross 4 KB
  assert property (@(posedge clk) disable iff (!aresetn)
    axi_awvalid |-> (axi_awlen < 8'd16) &&
                    ({1'b0, axi_awaddr[11:0]} + {1'b0, axi_awlen, 4'h0} < 13'h1000))
  else $error("csd_tstore: AW burst too long or crosses 4 KB");
  assert property (@(posedge clk) disable iff (!aresetn)
    axi_arvalid |-> (axi_arlen < 8'd16) &&
                    ({1'b0, axi_araddr[11:0]} + {1'b0, axi_arlen, 4'h0} < 13'h1000))
  else $error("csd_tstore: AR burst too long or crosses 4 KB");
  assert property (@(posedge clk) disable iff (!aresetn) axi_awvalid |-> (axi_awaddr[3:0] == '0))
  else $error("csd_tstore: unaligned write burst address");
  assert property (@(posedge clk) disable iff (!aresetn) axi_arvalid |-> (axi_araddr[3:0] == '0))
  else $error("csd_tstore: unaligned read burst address");

  // Nothing new starts while the pipeline is in reset
  assert property (@(posedge clk) disable iff (!aresetn) $rose(axi_arvalid) |-> !pipe_quiesce)
  else $error("csd_tstore: read issued during pipeline reset");
  assert property (@(posedge clk) disable iff (!aresetn) $rose(axi_awvalid) |-> !pipe_quiesce)
  else $error("csd_tstore: write issued during pipeline reset");

  // Prior answers go only to the matcher that asked, and end with last
  logic g_open_q;
  logic l_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_open_q <= 1'b0;
      l_open_q <= 1'b0;
    end else begin
      if (gmatch_tstore_prior_req) begin
        g_open_q <= 1'b1;
      end else if (tstore_gmatch_prior_valid && tstore_gmatch_prior.last) begin
        g_open_q <= 1'b0;
      end
      if (lmatch_tstore_prior_req) begin
        l_open_q <= 1'b1;
      end else if (tstore_lmatch_prior_valid && tstore_lmatch_prior.last) begin
        l_open_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) tstore_gmatch_prior_valid |-> g_open_q)
  else $error("csd_tstore: prior beat to csd_gmatch without a request");
  assert property (@(posedge clk) disable iff (!rst_n) tstore_lmatch_prior_valid |-> l_open_q)
  else $error("csd_tstore: prior beat to csd_lmatch without a request");
  assert property (@(posedge clk) disable iff (!rst_n) gmatch_tstore_prior_req |-> !g_open_q)
  else $error("csd_tstore: second outstanding request from csd_gmatch");
  assert property (@(posedge clk) disable iff (!rst_n) lmatch_tstore_prior_req |-> !l_open_q)
  else $error("csd_tstore: second outstanding request from csd_lmatch");
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tstore_gmatch_prior_valid && tstore_lmatch_prior_valid))
  else $error("csd_tstore: two prior streams at once");

endmodule

bind csd_tstore csd_tstore_chk u_csd_tstore_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .aresetn                  (aresetn),
    .pipe_quiesce             (pipe_quiesce),
    .axi_awvalid              (axi_awvalid),
    .axi_awready              (axi_awready),
    .axi_awaddr               (axi_awaddr),
    .axi_awlen                (axi_awlen),
    .axi_wvalid               (axi_wvalid),
    .axi_wready               (axi_wready),
    .axi_wdata                (axi_wdata),
    .axi_wstrb                (axi_wstrb),
    .axi_wlast                (axi_wlast),
    .axi_arvalid              (axi_arvalid),
    .axi_arready              (axi_arready),
    .axi_araddr               (axi_araddr),
    .axi_arlen                (axi_arlen),
    .gmatch_tstore_prior_req  (gmatch_tstore_prior_req),
    .lmatch_tstore_prior_req  (lmatch_tstore_prior_req),
    .tstore_gmatch_prior_valid(tstore_gmatch_prior_valid),
    .tstore_gmatch_prior      (tstore_gmatch_prior),
    .tstore_lmatch_prior_valid(tstore_lmatch_prior_valid),
    .tstore_lmatch_prior      (tstore_lmatch_prior)
);
