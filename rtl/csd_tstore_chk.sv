// Checker for csd_tstore

module csd_tstore_chk
  import csd_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned SLOT_W = 3,
    parameter int unsigned BEAT_W = 7,
    parameter int unsigned ROW_BEATS_MAX = 8,
    parameter int unsigned JOBS_MAX = 16,
    parameter int unsigned JOBS_W = 5
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           aresetn,
    input logic                                           pipe_quiesce,
    input logic                                           axi_awvalid,
    input logic                                           axi_awready,
    input logic            [      ADDR_W-1:0]             axi_awaddr,
    input logic            [             7:0]             axi_awlen,
    input logic                                           axi_wvalid,
    input logic                                           axi_wready,
    input logic            [  AXI_DATA_W-1:0]             axi_wdata,
    input logic            [AXI_DATA_W/8-1:0]             axi_wstrb,
    input logic                                           axi_wlast,
    input logic                                           axi_arvalid,
    input logic                                           axi_arready,
    input logic            [      ADDR_W-1:0]             axi_araddr,
    input logic            [             7:0]             axi_arlen,
    input logic                                           gmatch_tstore_prior_req,
    input logic                                           lmatch_tstore_prior_req,
    input logic                                           tstore_gmatch_prior_valid,
    input csd_prior_beat_t                                tstore_gmatch_prior,
    input logic                                           tstore_lmatch_prior_valid,
    input csd_prior_beat_t                                tstore_lmatch_prior,
    input logic                                           slot_write,
    input logic                                           slot_write_bank,
    input logic            [      SLOT_W-1:0]             rbeat_slot,
    input logic            [      BEAT_W-1:0]             rbeat_index,
    input logic            [  AXI_DATA_W-1:0]             rbeat_data,
    input logic                                           serve_rd_en,
    input logic                                           serve_rd_pending_q,
    input logic                                           slot_read_bank,
    input logic                                           slot_read_ready,
    input logic            [      SLOT_W-1:0]             serve_slot_q,
    input logic            [      BEAT_W-1:0]             serve_word_q,
    input logic            [             1:0]             bank_read,
    input logic            [             1:0]             bank_drain,
    input logic            [             1:0]             bank_write,
    input logic            [             1:0]             bank_en,
    input logic            [             1:0]             bank_we,
    input logic            [  AXI_DATA_W-1:0]             bank_read_data,
    input logic                                           hold_valid_q,
    input logic                                           hold_bank_q,
    input logic                                           hold_fill,
    input logic                                           fetch_take,
    input logic            [      PSET_W-1:0]             fetch_pset_q,
    input logic            [      FROW_W-1:0]             fetch_row_q,
    input logic                                           rjob_push,
    input logic                                           axi_job_pop,
    input logic                                           axi_job_issue,
    input logic                                           axi_burst_done,
    input logic                                           rbeat_valid,
    input logic                                           rbeat_last,
    input logic                                           rbeat_err,
    input logic            [       SLOTS-1:0][JOBS_W-1:0] slot_jobs_q,
    input logic                                           serve_lookup,
    input logic                                           serve_stream,
    input logic            [      PSET_W-1:0]             serve_req_pset,
    input logic            [      FROW_W-1:0]             serve_req_row,
    input logic            [      BEAT_W-1:0]             serve_row_words,
    input logic                                           late_event,
    input logic                                           late_skipped,
    input logic                                           bdone_valid,
    input logic                                           bdone_err,
    input logic                                           map_overrun
);

  // Stable requests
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

  // Burst length and 4 KB boundary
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

  // Quiet during pipeline reset
  assert property (@(posedge clk) disable iff (!aresetn) $rose(axi_arvalid) |-> !pipe_quiesce)
  else $error("csd_tstore: read issued during pipeline reset");
  assert property (@(posedge clk) disable iff (!aresetn) $rose(axi_awvalid) |-> !pipe_quiesce)
  else $error("csd_tstore: write issued during pipeline reset");

  // Prior answer framing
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

  // Slot bank rule
  logic       write_before_q;
  logic       write_bank_before_q;
  logic [1:0] bank_single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_before_q <= 1'b0;
      write_bank_before_q <= 1'b0;
    end else begin
      write_before_q <= slot_write;
      write_bank_before_q <= slot_write_bank;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_single[bank] = $onehot0({bank_read[bank], bank_drain[bank], bank_write[bank]});
  end

  assert property (@(posedge clk) disable iff (!rst_n) serve_rd_en |=> !serve_rd_en)
  else $error("csd_tstore: slot reads in consecutive cycles");
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_write && write_before_q |-> (slot_write_bank != write_bank_before_q))
  else $error("csd_tstore: slot writes of consecutive cycles in one bank");
  assert property (@(posedge clk) disable iff (!rst_n) &bank_single)
  else $error("csd_tstore: slot bank used twice in a cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
    (bank_en == (bank_read | bank_drain | bank_write)) &&
    ((bank_we & bank_en) == (bank_drain | bank_write)))
  else $error("csd_tstore: slot bank enable does not match its access");
  assert property (@(posedge clk) disable iff (!rst_n) serve_rd_en |-> bank_read[slot_read_bank])
  else $error("csd_tstore: slot read not made");
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_write |-> bank_write[slot_write_bank] || hold_fill)
  else $error("csd_tstore: slot write neither made nor held");
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_q |-> bank_drain[hold_bank_q])
  else $error("csd_tstore: held slot write not drained in the next cycle");
  assert property (@(posedge clk) disable iff (!rst_n) serve_rd_en |-> slot_read_ready)
  else $error("csd_tstore: slot read while the slot is not ready");

  // Slot word model
  localparam int unsigned MODEL_WORDS = 1 << BEAT_W;

  logic [AXI_DATA_W-1:0] model_word     [SLOTS][MODEL_WORDS];
  logic                  model_valid    [SLOTS][MODEL_WORDS];
  logic [AXI_DATA_W-1:0] expect_word_q;
  logic                  expect_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int word = 0; word < MODEL_WORDS; word++) begin
          model_valid[slot][word] <= 1'b0;
        end
      end
      expect_valid_q <= 1'b0;
    end else begin
      if (slot_write) begin
        model_word[rbeat_slot][rbeat_index]  <= rbeat_data;
        model_valid[rbeat_slot][rbeat_index] <= 1'b1;
      end
      if (serve_rd_en) begin
        expect_word_q  <= model_word[serve_slot_q][serve_word_q];
        expect_valid_q <= model_valid[serve_slot_q][serve_word_q];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    slot_write |-> (int'(rbeat_index) < ROW_BEATS_MAX))
  else $error("csd_tstore: slot write beyond the row");
  assert property (@(posedge clk) disable iff (!rst_n)
    serve_rd_en |-> (int'(serve_word_q) < ROW_BEATS_MAX) &&
                    model_valid[serve_slot_q][serve_word_q])
  else $error("csd_tstore: slot word read before it was written");
  assert property (@(posedge clk) disable iff (!rst_n)
    serve_rd_pending_q && expect_valid_q |-> (bank_read_data == expect_word_q))
  else $error("csd_tstore: slot word read back differs from the word written");

  // Prior row identity
  // Every row fetch that takes a slot gets a number, which its read bursts
  // carry through a copy of csd_tstore_axi's queues, so each slot word is
  // known by its fetch. Rows are told apart by the parameter set slot of
  // their frame, because the frame two on has the same parity.
  typedef struct {
    int unsigned fetch;
    int unsigned pset;
    int unsigned row;
  } read_t;

  read_t       job_queue          [    $];
  read_t       issue_queue        [    $];
  read_t       beat_read;
  int unsigned fetch_count = 0;
  int unsigned row_fetch          [PSETS] [  FROWS_MAX];
  logic        row_err            [PSETS] [  FROWS_MAX];
  logic        row_decided        [PSETS] [  FROWS_MAX];
  logic        row_verdict        [PSETS] [  FROWS_MAX];
  int unsigned word_fetch         [SLOTS] [MODEL_WORDS];
  logic        lookup_q = 1'b0;
  logic        lookup_ok_q = 1'b0;
  int unsigned queue_over = 0;

  always @(posedge clk) begin
    if (!aresetn) begin
      job_queue.delete();
      issue_queue.delete();
    end
    if (!rst_n) begin
      for (int set = 0; set < PSETS; set++) begin
        for (int row = 0; row < FROWS_MAX; row++) begin
          row_fetch[set][row] = 0;
          row_err[set][row] = 1'b0;
          row_decided[set][row] = 1'b0;
          row_verdict[set][row] = 1'b0;
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int word = 0; word < MODEL_WORDS; word++) begin
          word_fetch[slot][word] = 0;
        end
      end
      lookup_q = 1'b0;
    end

    // Read queues
    if (aresetn) begin
      if (rbeat_valid && issue_queue.size() > 0) begin
        beat_read = issue_queue[0];
        if (slot_write) begin
          word_fetch[rbeat_slot][rbeat_index] = beat_read.fetch;
        end
        if (rbeat_err && row_fetch[beat_read.pset][beat_read.row] == beat_read.fetch) begin
          row_err[beat_read.pset][beat_read.row] = 1'b1;
        end
      end
      // Old bursts hand on no beats
      if (axi_burst_done && issue_queue.size() > 0) begin
        void'(issue_queue.pop_front());
      end
      if (axi_job_pop && job_queue.size() > 0) begin
        if (axi_job_issue) begin
          issue_queue.push_back(job_queue[0]);
        end
        void'(job_queue.pop_front());
      end
      if (rjob_push && !pipe_quiesce) begin
        job_queue.push_back('{fetch: fetch_count, pset: int'(fetch_pset_q),
                            row: int'(fetch_row_q)});
      end
      if (job_queue.size() + issue_queue.size() > JOBS_MAX) begin
        queue_over++;
      end
    end

    // Fetches and first lookups
    if (rst_n) begin
      if (fetch_take) begin
        fetch_count = fetch_count + 1;
        row_fetch[fetch_pset_q][fetch_row_q] = fetch_count;
        row_err[fetch_pset_q][fetch_row_q] = 1'b0;
        row_decided[fetch_pset_q][fetch_row_q] = 1'b0;
      end
      lookup_q = serve_lookup;
      if (serve_lookup) begin
        logic complete;
        complete = !row_err[serve_req_pset][serve_req_row] &&
                   (row_fetch[serve_req_pset][serve_req_row] != 0);
        for (int word = 0; word < int'(serve_row_words); word++) begin
          if (word_fetch[serve_req_row[SLOT_W-1:0]][word] !=
              row_fetch[serve_req_pset][serve_req_row]) begin
            complete = 1'b0;
          end
        end
        if (!row_decided[serve_req_pset][serve_req_row]) begin
          row_decided[serve_req_pset][serve_req_row] = 1'b1;
          row_verdict[serve_req_pset][serve_req_row] = complete;
        end
        lookup_ok_q = complete && row_verdict[serve_req_pset][serve_req_row];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) lookup_q && serve_stream |-> lookup_ok_q)
  else
    $error(
        "csd_tstore: prior row answered as present that was not read whole for its frame and row before its first request"
    );
  assert property (@(posedge clk) disable iff (!rst_n)
    serve_rd_en |-> (word_fetch[serve_slot_q][serve_word_q] ==
                     row_fetch[serve_req_pset][serve_req_row]))
  else $error("csd_tstore: prior word served from another read than its row's");
  assert property (@(posedge clk) disable iff (!aresetn) queue_over == 0)
  else $error("csd_tstore: more read bursts in flight than csd_tstore_axi holds");
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_jobs
    assert property (@(posedge clk) disable iff (!rst_n) slot_jobs_q[slot] <= JOBS_W'(JOBS_MAX))
    else $error("csd_tstore: read bursts in flight counted past the queue depth");
  end

  // Cover points
  // RREADY and BREADY are tied high in csd_tstore_axi, so only the slave's
  // ready signals can be low under a valid.
  cov_tstore_late_prior :
  cover property (@(posedge clk) disable iff (!rst_n) late_event);
  cov_tstore_read_err :
  cover property (@(posedge clk) disable iff (!rst_n) rbeat_valid && rbeat_last && rbeat_err);
  cov_tstore_write_err :
  cover property (@(posedge clk) disable iff (!rst_n) bdone_valid && bdone_err);
  cov_tstore_read_write_err :
  cover property (@(posedge clk) disable iff (!rst_n)
    rbeat_valid && rbeat_last && rbeat_err && bdone_valid && bdone_err);
  cov_tstore_late_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) late_event && late_skipped);
  cov_tstore_map_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) map_overrun);
  cov_tstore_awready_low :
  cover property (@(posedge clk) disable iff (!aresetn) axi_awvalid && !axi_awready);
  cov_tstore_wready_low :
  cover property (@(posedge clk) disable iff (!aresetn) axi_wvalid && !axi_wready);
  cov_tstore_arready_low :
  cover property (@(posedge clk) disable iff (!aresetn) axi_arvalid && !axi_arready);

endmodule

bind csd_tstore csd_tstore_chk #(
    .SLOTS        (SLOTS),
    .SLOT_W       (SLOT_W),
    .BEAT_W       (BEAT_W),
    .ROW_BEATS_MAX(ROW_BEATS_MAX),
    .JOBS_MAX     (JOBS_MAX),
    .JOBS_W       (JOBS_W)
) u_csd_tstore_chk (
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
    .tstore_lmatch_prior      (tstore_lmatch_prior),
    .slot_write               (slot_write),
    .slot_write_bank          (slot_write_bank),
    .rbeat_slot               (rbeat_slot),
    .rbeat_index              (rbeat_index),
    .rbeat_data               (rbeat_data),
    .serve_rd_en              (serve_rd_en),
    .serve_rd_pending_q       (serve_rd_pending_q),
    .slot_read_bank           (slot_read_bank),
    .slot_read_ready          (slot_q[serve_slot_q].state == SLOT_READY),
    .serve_slot_q             (serve_slot_q),
    .serve_word_q             (serve_word_q),
    .bank_read                (bank_read),
    .bank_drain               (bank_drain),
    .bank_write               (bank_write),
    .bank_en                  (bank_en),
    .bank_we                  (bank_we),
    .bank_read_data           (bank_rdata[serve_bank_q]),
    .hold_valid_q             (hold_valid_q),
    .hold_bank_q              (hold_bank_q),
    .hold_fill                (hold_fill),
    .fetch_take               (fetch_take),
    .fetch_pset_q             (fetch_pset_q),
    .fetch_row_q              (fetch_row_q),
    .rjob_push                (rjob_push),
    .axi_job_pop              (u_axi.rjob_pop),
    .axi_job_issue            (u_axi.rpend_push),
    .axi_burst_done           (u_axi.rpend_pop),
    .rbeat_valid              (rbeat_valid),
    .rbeat_last               (rbeat_last),
    .rbeat_err                (rbeat_err),
    .slot_jobs_q              (slot_jobs_q),
    .serve_lookup             (serve_state_q == SERVE_LOOKUP),
    .serve_stream             (serve_state_q == SERVE_STREAM),
    .serve_req_pset           (serve_req.pset),
    .serve_req_row            (serve_req.row),
    .serve_row_words          (BEAT_W'(csr_all_params[serve_req.pset].width >> 5)),
    .late_event               (late_event),
    .late_skipped             (serve_slot.state == SLOT_SKIPPED),
    .bdone_valid              (bdone_valid),
    .bdone_err                (bdone_err),
    .map_overrun              (moverflow)
);
