// Prior rows of the local matcher.
// Fine rows are requested one at a time from the temporal store and written
// into one of two banks, so the next row arrives while the current one is
// read. The dispatcher reads left-to-right samples in column order, and the
// lanes read right-to-left samples through a round-robin port.

module csd_lmatch_prior
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Row control
    input  logic                          ctrl_prior_start,
    input  logic                          ctrl_prior_frame,
    input  logic                          ctrl_prior_go,
    input  logic                          ctrl_prior_bank,
    output logic [FROW_W-1:0]             prior_ctrl_next_row,
    output logic [       1:0]             prior_ctrl_done,
    output logic [       1:0][FROW_W-1:0] prior_ctrl_row,

    // Temporal store
    output logic                         lmatch_tstore_prior_req,
    output logic                         lmatch_tstore_prior_frame,
    output logic            [FROW_W-1:0] lmatch_tstore_prior_row,
    input  logic                         tstore_lmatch_prior_valid,
    input  csd_prior_beat_t              tstore_lmatch_prior,

    // Left-to-right samples for the dispatcher
    input  logic                  disp_prior_en,
    input  logic       [FB_W-1:0] disp_prior_col,
    output csd_prior_t            prior_disp_sample,

    // Right-to-left samples for the lanes
    input  logic       [LANES-1:0] lane_prior_req,
    input  logic       [ FB_W-1:0] lane_prior_col   [LANES],
    output logic       [LANES-1:0] prior_lane_ack,
    output logic       [LANES-1:0] prior_lane_valid,
    output csd_prior_t             prior_lane_sample
);

  localparam int unsigned SAMPLE_W = $bits(csd_prior_t);
  localparam int unsigned RAM_AW = $clog2(FBLOCKS_MAX);

  logic              outstanding_q;
  logic              stale_q;
  logic              wr_bank_q;
  logic [FROW_W-1:0] next_row_q;
  logic [       1:0] none_q;
  logic              beat_write;

  // Request one row at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      stale_q <= 1'b0;
      wr_bank_q <= 1'b0;
      next_row_q <= '0;
      none_q <= '0;
      prior_ctrl_done <= '0;
      prior_ctrl_row <= '0;
      lmatch_tstore_prior_req <= 1'b0;
      lmatch_tstore_prior_frame <= 1'b0;
      lmatch_tstore_prior_row <= '0;
    end else begin
      lmatch_tstore_prior_req <= 1'b0;
      if (ctrl_prior_start) begin
        next_row_q <= '0;
        prior_ctrl_done <= '0;
        stale_q <= outstanding_q;
      end else if (ctrl_prior_go && !outstanding_q) begin
        outstanding_q <= 1'b1;
        stale_q <= 1'b0;
        wr_bank_q <= next_row_q[0];
        none_q[next_row_q[0]] <= 1'b0;
        prior_ctrl_done[next_row_q[0]] <= 1'b0;
        prior_ctrl_row[next_row_q[0]] <= next_row_q;
        lmatch_tstore_prior_req <= 1'b1;
        lmatch_tstore_prior_frame <= ctrl_prior_frame;
        lmatch_tstore_prior_row <= next_row_q;
      end
      if (tstore_lmatch_prior_valid && outstanding_q) begin
        if (tstore_lmatch_prior.none) begin
          none_q[wr_bank_q] <= 1'b1;
        end
        if (tstore_lmatch_prior.last) begin
          outstanding_q <= 1'b0;
          if (!stale_q && !ctrl_prior_start) begin
            prior_ctrl_done[wr_bank_q] <= 1'b1;
            next_row_q <= next_row_q + 1'b1;
          end
        end
      end
    end
  end

  assign prior_ctrl_next_row = next_row_q;
  assign beat_write = tstore_lmatch_prior_valid && outstanding_q && !tstore_lmatch_prior.none;

  // Right-to-left read port
  logic [LANE_W-1:0] rr_q;
  logic              pick_valid;
  logic [LANE_W-1:0] pick_lane;
  logic              rl_read_q;
  logic [LANE_W-1:0] rl_lane_q;

  // Round-robin pick, the first request at or after the pointer
  always_comb begin
    logic [2**LANE_W-1:0] req_pad;
    logic [LANE_W:0] index;
    req_pad = '0;
    req_pad[LANES-1:0] = lane_prior_req;
    pick_valid = 1'b0;
    pick_lane = '0;
    for (int n = LANES - 1; n >= 0; n--) begin
      index = {1'b0, rr_q} + (LANE_W + 1)'(n);
      if (index >= (LANE_W + 1)'(LANES)) begin
        index = index - (LANE_W + 1)'(LANES);
      end
      if (req_pad[index[LANE_W-1:0]]) begin
        pick_valid = 1'b1;
        pick_lane  = index[LANE_W-1:0];
      end
    end
  end

  always_comb begin
    prior_lane_ack = '0;
    if (pick_valid) begin
      prior_lane_ack[pick_lane] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      rl_read_q <= 1'b0;
      rl_lane_q <= '0;
    end else begin
      rl_read_q <= pick_valid;
      if (pick_valid) begin
        rl_lane_q <= pick_lane;
        rr_q <= (pick_lane == LANE_W'(LANES - 1)) ? '0 : pick_lane + 1'b1;
      end
    end
  end

  always_comb begin
    prior_lane_valid = '0;
    if (rl_read_q) begin
      prior_lane_valid[rl_lane_q] = 1'b1;
    end
  end

  // Two banks per field; the row being read never shares a bank with the row being written
  logic [SAMPLE_W-1:0] lr_rdata[2];
  logic [SAMPLE_W-1:0] rl_rdata[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic              wr_here;
    logic              lr_rd_here;
    logic              rl_rd_here;
    logic [RAM_AW-1:0] lr_addr;
    logic [RAM_AW-1:0] rl_addr;

    assign wr_here = beat_write && (wr_bank_q == 1'(bank));
    assign lr_rd_here = disp_prior_en && (ctrl_prior_bank == 1'(bank));
    assign rl_rd_here = pick_valid && (ctrl_prior_bank == 1'(bank));
    assign lr_addr = wr_here ? RAM_AW'(tstore_lmatch_prior.col) : RAM_AW'(disp_prior_col);
    assign rl_addr = wr_here ? RAM_AW'(tstore_lmatch_prior.col)
                             : RAM_AW'(lane_prior_col[pick_lane]);

    csd_ram_sp #(
        .WIDTH(SAMPLE_W),
        .DEPTH(FBLOCKS_MAX)
    ) u_lr_ram (
        .clk      (clk),
        .ram_en   (wr_here || lr_rd_here),
        .ram_we   (wr_here),
        .ram_addr (lr_addr),
        .ram_wdata(tstore_lmatch_prior.lr),
        .ram_rdata(lr_rdata[bank])
    );

    csd_ram_sp #(
        .WIDTH(SAMPLE_W),
        .DEPTH(FBLOCKS_MAX)
    ) u_rl_ram (
        .clk      (clk),
        .ram_en   (wr_here || rl_rd_here),
        .ram_we   (wr_here),
        .ram_addr (rl_addr),
        .ram_wdata(tstore_lmatch_prior.rl),
        .ram_rdata(rl_rdata[bank])
    );
  end

  // A row answered with none has no valid sample
  always_comb begin
    prior_disp_sample = lr_rdata[ctrl_prior_bank];
    if (none_q[ctrl_prior_bank]) begin
      prior_disp_sample = '0;
    end
    prior_lane_sample = rl_rdata[ctrl_prior_bank];
    if (none_q[ctrl_prior_bank]) begin
      prior_lane_sample = '0;
    end
  end

  // Beats arrive for the one outstanding request, so their frame and row are not compared
  logic unused_prior;
  assign unused_prior = ^{tstore_lmatch_prior.frame, tstore_lmatch_prior.row,
                          tstore_lmatch_prior.col, disp_prior_col};

endmodule
