// Checker for csd_tstore_axi: write jobs paired with their data

module csd_tstore_axi_chk #(
    parameter  int unsigned WDATA_DEPTH = 32,
    parameter  int unsigned JOB_CNT_W   = 4,
    localparam int unsigned WSRC        = 2
) (
    input logic                                clk,
    input logic                                aresetn,
    input logic                                pipe_quiesce,
    input logic [     WSRC-1:0]                tstore_axi_wjob_push,
    input logic [     WSRC-1:0][          4:0] tstore_axi_wjob_len,
    input logic [     WSRC-1:0]                tstore_axi_wdata_push,
    input logic [     WSRC-1:0]                wdata_full,
    input logic [     WSRC-1:0][          5:0] axi_tstore_wdata_count,
    input logic [     WSRC-1:0][          5:0] words_stale_q,
    input logic [     WSRC-1:0][JOB_CNT_W-1:0] wjob_count,
    input logic [JOB_CNT_W-1:0]                rjob_count,
    input logic                                wbeat_fire,
    input logic                                w_zero,
    input logic                                w_src,
    input logic                                w_hold_q,
    input logic                                aw_hold_q,
    input logic                                aw_src_q,
    input logic                                ar_hold_q
);

  // Words taken since each source's last job. The W channel sends a job's
  // beats from the head of the data queue, so a job must claim exactly the
  // words pushed since the job before it. The quiesce of a pipeline reset
  // drops the words of the open burst, so the count starts again from zero
  // there, as it does after a reset of the AXI side.
  logic [WSRC-1:0]      wdata_take;
  logic [WSRC-1:0]      wjob_take;
  logic [WSRC-1:0][5:0] words_open_q;

  // Words that the jobs taken since the last quiesce still have in the queue
  logic [WSRC-1:0][5:0] words_claimed_q;
  logic [WSRC-1:0]      wbeat_live;
  logic                 quiesce_q;

  always_ff @(posedge clk or negedge aresetn) begin
    if (!aresetn) begin
      quiesce_q <= 1'b0;
    end else begin
      quiesce_q <= pipe_quiesce;
    end
  end

  for (genvar src = 0; src < WSRC; src++) begin : g_src
    assign wdata_take[src] = tstore_axi_wdata_push[src] && !pipe_quiesce && !wdata_full[src];
    assign wjob_take[src] = tstore_axi_wjob_push[src] && !pipe_quiesce;
    assign wbeat_live[src] = wbeat_fire && !w_zero && (w_src == 1'(src)) &&
                             (words_stale_q[src] == '0);

    always_ff @(posedge clk or negedge aresetn) begin
      if (!aresetn) begin
        words_open_q[src] <= '0;
      end else if (pipe_quiesce || wjob_take[src]) begin
        words_open_q[src] <= '0;
      end else if (wdata_take[src]) begin
        words_open_q[src] <= words_open_q[src] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge aresetn) begin
      if (!aresetn) begin
        words_claimed_q[src] <= '0;
      end else if (pipe_quiesce) begin
        words_claimed_q[src] <= '0;
      end else begin
        words_claimed_q[src] <= words_claimed_q[src] +
                                (wjob_take[src] ? 6'(tstore_axi_wjob_len[src]) : 6'd0) -
                                6'(wbeat_live[src]);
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

    // Across a pipeline reset the queue holds the old pipeline's words ahead
    // of the words of the jobs taken since, and of the open burst, and
    // nothing else. A beat with data never takes an old word unless it was
    // already shown.
    assert property (@(posedge clk) disable iff (!aresetn)
      !pipe_quiesce |->
        (axi_tstore_wdata_count[src] - words_stale_q[src] ==
         words_claimed_q[src] + words_open_q[src]))
    else
      $error(
          "csd_tstore_axi: write queue %0d holds %0d new words, its jobs and open burst %0d",
          src,
          axi_tstore_wdata_count[src] - words_stale_q[src],
          words_claimed_q[src] + words_open_q[src]
      );
    assert property (@(posedge clk) disable iff (!aresetn)
      wbeat_fire && !w_zero && (w_src == 1'(src)) && (words_stale_q[src] != '0) |-> w_hold_q)
    else $error("csd_tstore_axi: write beat %0d took a word of the old pipeline", src);
    assert property (@(posedge clk) disable iff (!aresetn)
      wbeat_live[src] |-> (words_claimed_q[src] != '0))
    else $error("csd_tstore_axi: write beat %0d without a job's word", src);

    // The quiesce lasts long enough to drop every queued job but a shown one
    assert property (@(posedge clk) disable iff (!aresetn)
      quiesce_q && !pipe_quiesce |->
        (wjob_count[src] <= JOB_CNT_W'(aw_hold_q && (aw_src_q == 1'(src)))))
    else $error("csd_tstore_axi: write jobs %0d left after the pipeline quiesce", src);

    // No word dropped at a full queue
    assert property (@(posedge clk) disable iff (!aresetn)
      tstore_axi_wdata_push[src] && !pipe_quiesce |-> !wdata_full[src])
    else $error("csd_tstore_axi: write word %0d pushed into a full queue", src);
    assert property (@(posedge clk) disable iff (!aresetn)
      axi_tstore_wdata_count[src] <= 6'(WDATA_DEPTH))
    else $error("csd_tstore_axi: write queue %0d past its depth", src);
  end

  assert property (@(posedge clk) disable iff (!aresetn)
    quiesce_q && !pipe_quiesce |-> (rjob_count <= JOB_CNT_W'(ar_hold_q)))
  else $error("csd_tstore_axi: read jobs left after the pipeline quiesce");

endmodule

bind csd_tstore_axi csd_tstore_axi_chk #(
    .WDATA_DEPTH(WDATA_DEPTH),
    .JOB_CNT_W  ($clog2(JOB_DEPTH + 1))
) u_csd_tstore_axi_chk (
    .clk                   (clk),
    .aresetn               (aresetn),
    .pipe_quiesce          (pipe_quiesce),
    .tstore_axi_wjob_push  (tstore_axi_wjob_push),
    .tstore_axi_wjob_len   (tstore_axi_wjob_len),
    .tstore_axi_wdata_push (tstore_axi_wdata_push),
    .wdata_full            (wdata_full),
    .axi_tstore_wdata_count(axi_tstore_wdata_count),
    .words_stale_q         (words_stale_q),
    .wjob_count            (wjob_count),
    .rjob_count            (rjob_count),
    .wbeat_fire            (wbeat_fire),
    .w_zero                (w_zero),
    .w_src                 (w_src),
    .w_hold_q              (w_hold_q),
    .aw_hold_q             (aw_hold_q),
    .aw_src_q              (aw_src_q),
    .ar_hold_q             (ar_hold_q)
);
