// Checker for csd_tstore_axi: write jobs paired with their data

module csd_tstore_axi_chk #(
    parameter  int unsigned WDATA_DEPTH = 32,
    localparam int unsigned WSRC        = 2
) (
    input logic                 clk,
    input logic                 aresetn,
    input logic                 pipe_quiesce,
    input logic [WSRC-1:0]      tstore_axi_wjob_push,
    input logic [WSRC-1:0][4:0] tstore_axi_wjob_len,
    input logic [WSRC-1:0]      tstore_axi_wdata_push,
    input logic [WSRC-1:0]      wdata_full,
    input logic [WSRC-1:0][5:0] axi_tstore_wdata_count
);

  // Words taken since each source's last job. The W channel sends a job's
  // beats from the head of the data queue, so a job must claim exactly the
  // words pushed since the job before it. A reset of either side empties the
  // queues, and the count starts again from zero.
  logic [WSRC-1:0]      wdata_take;
  logic [WSRC-1:0]      wjob_take;
  logic [WSRC-1:0][5:0] words_open_q;

  for (genvar src = 0; src < WSRC; src++) begin : g_src
    assign wdata_take[src] = tstore_axi_wdata_push[src] && !pipe_quiesce && !wdata_full[src];
    assign wjob_take[src]  = tstore_axi_wjob_push[src] && !pipe_quiesce;

    always_ff @(posedge clk or negedge aresetn) begin
      if (!aresetn) begin
        words_open_q[src] <= '0;
      end else if (pipe_quiesce || wjob_take[src]) begin
        words_open_q[src] <= '0;
      end else if (wdata_take[src]) begin
        words_open_q[src] <= words_open_q[src] + 1'b1;
      end
    end

    // Jobs close a burst with its last word, of exactly the words behind it
    assert property (@(posedge clk) disable iff (!aresetn) wjob_take[src] |-> wdata_take[src])
    else $error("csd_tstore_axi: write job %0d pushed without its last word", src);
    assert property (@(posedge clk) disable iff (!aresetn)
      wjob_take[src] |-> (words_open_q[src] + 6'd1 == {1'b0, tstore_axi_wjob_len[src]}))
    else
      $error(
          "csd_tstore_axi: write job %0d of %0d beats has %0d words queued",
          src,
          tstore_axi_wjob_len[src],
          words_open_q[src] + 6'd1
      );

    // No word dropped at a full queue
    assert property (@(posedge clk) disable iff (!aresetn)
      tstore_axi_wdata_push[src] && !pipe_quiesce |-> !wdata_full[src])
    else $error("csd_tstore_axi: write word %0d pushed into a full queue", src);
    assert property (@(posedge clk) disable iff (!aresetn)
      axi_tstore_wdata_count[src] <= 6'(WDATA_DEPTH))
    else $error("csd_tstore_axi: write queue %0d past its depth", src);
  end

endmodule

bind csd_tstore_axi csd_tstore_axi_chk #(
    .WDATA_DEPTH(WDATA_DEPTH)
) u_csd_tstore_axi_chk (
    .clk                   (clk),
    .aresetn               (aresetn),
    .pipe_quiesce          (pipe_quiesce),
    .tstore_axi_wjob_push  (tstore_axi_wjob_push),
    .tstore_axi_wjob_len   (tstore_axi_wjob_len),
    .tstore_axi_wdata_push (tstore_axi_wdata_push),
    .wdata_full            (wdata_full),
    .axi_tstore_wdata_count(axi_tstore_wdata_count)
);
