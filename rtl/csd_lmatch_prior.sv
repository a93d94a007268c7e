// Prior rows of the local matcher
//
// Fine rows are requested one at a time from the temporal store and written
// into one of two row banks of a single RAM, so the next row arrives while the
// current one is read. The dispatcher reads left-to-right samples in column
// order, and the lanes read right-to-left samples through a round-robin port.

module csd_lmatch_prior
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Row control
    input  logic                          ctrl_prior_start,
    input  logic                          ctrl_prior_frame,
    input  logic [PSET_W-1:0]             ctrl_prior_pset,
    input  logic                          ctrl_prior_go,
    input  logic                          ctrl_prior_bank,
    output logic [FROW_W-1:0]             prior_ctrl_next_row,
    output logic [       1:0]             prior_ctrl_done,
    output logic [       1:0][FROW_W-1:0] prior_ctrl_row,

    // Temporal store
    output logic                         lmatch_tstore_prior_req,
    output logic                         lmatch_tstore_prior_frame,
    output logic            [PSET_W-1:0] lmatch_tstore_prior_pset,
    output logic            [FROW_W-1:0] lmatch_tstore_prior_row,
    input  logic                         tstore_lmatch_prior_valid,
    input  csd_prior_beat_t              tstore_lmatch_prior,

    // Left-to-right samples for the dispatcher
    input  logic                  disp_prior_en,
    input  logic       [FB_W-1:0] disp_prior_col,
    output csd_prior_t            prior_disp_sample,
    output logic                  prior_disp_busy,

    // Right-to-left samples for the lanes
    input  logic       [LANES-1:0] lane_prior_req,
    input  logic       [ FB_W-1:0] lane_prior_col   [LANES],
    output logic       [LANES-1:0] prior_lane_valid,
    output csd_prior_t             prior_lane_sample
);

  // A word holds both samples of two columns, at {col / 2, bank}
  localparam int unsigned PAIRS = FBLOCKS_MAX / 2;
  localparam int unsigned PAIR_AW = $clog2(PAIRS);
  localparam int unsigned RAM_AW = PAIR_AW + 1;

  typedef struct packed {
    csd_prior_t lr;
    csd_prior_t rl;
  } sample_pair_t;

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
      lmatch_tstore_prior_pset <= '0;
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
        lmatch_tstore_prior_pset <= ctrl_prior_pset;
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

  // Beat pairs
  // An odd column, or a last even one, completes a word.
  sample_pair_t              beat_pair;
  sample_pair_t              even_q;
  logic                      wr_pend_q;
  logic         [RAM_AW-1:0] wr_addr_q;
  sample_pair_t [       1:0] wr_word_q;

  assign beat_pair = '{lr: tstore_lmatch_prior.lr, rl: tstore_lmatch_prior.rl};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pend_q <= 1'b0;
    end else begin
      wr_pend_q <= beat_write && (tstore_lmatch_prior.col[0] || tstore_lmatch_prior.last);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_write) begin
      if (!tstore_lmatch_prior.col[0]) begin
        even_q <= beat_pair;
      end
      wr_addr_q <= {PAIR_AW'(tstore_lmatch_prior.col >> 1), wr_bank_q};
      wr_word_q[0] <= tstore_lmatch_prior.col[0] ? even_q : beat_pair;
      wr_word_q[1] <= beat_pair;
    end
  end

  // Right-to-left read port
  logic [LANE_W-1:0] rr_q;
  logic              pick_valid;
  logic [LANE_W-1:0] pick_lane;
  logic              lane_read;
  logic              rl_odd_q;

  // Round-robin pick
  always_comb begin
    logic [2**LANE_W-1:0] req_pad;
    logic [LANE_W:0] index;
    req_pad = '0;
    req_pad[LANES-1:0] = lane_prior_req & ~prior_lane_valid;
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

  // Port order: the pair write, then a lane, then the dispatcher
  assign lane_read = pick_valid && !wr_pend_q;
  assign prior_disp_busy = wr_pend_q || pick_valid;

  // No grant to the lanes
  // A lane sees no grant. It keeps its request until its sample comes, and the
  // request is masked above in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      prior_lane_valid <= '0;
    end else begin
      prior_lane_valid <= '0;
      if (lane_read) begin
        prior_lane_valid[pick_lane] <= 1'b1;
        rr_q <= (pick_lane == LANE_W'(LANES - 1)) ? '0 : pick_lane + 1'b1;
      end
    end
  end

  // Both rows in one RAM
  logic                      ram_en;
  logic         [RAM_AW-1:0] ram_addr;
  sample_pair_t [       1:0] ram_rdata;
  logic                      disp_read_q;
  logic                      disp_odd_q;
  csd_prior_t                disp_hold_q;
  csd_prior_t                disp_sample;

  assign ram_en = wr_pend_q || lane_read || disp_prior_en;

  always_comb begin
    if (wr_pend_q) begin
      ram_addr = wr_addr_q;
    end else if (lane_read) begin
      ram_addr = {PAIR_AW'(lane_prior_col[pick_lane] >> 1), ctrl_prior_bank};
    end else begin
      ram_addr = {PAIR_AW'(disp_prior_col >> 1), ctrl_prior_bank};
    end
  end

  csd_ram_sp #(
      .WIDTH($bits(sample_pair_t) * 2),
      .DEPTH(2 * PAIRS)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (wr_pend_q),
      .ram_addr (ram_addr),
      .ram_wdata(wr_word_q),
      .ram_rdata(ram_rdata)
  );

  // A lane takes its sample in the cycle after the read. The dispatcher may
  // take its own later, after other reads have changed the RAM output, so
  // it is held here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_read_q <= 1'b0;
    end else begin
      disp_read_q <= disp_prior_en;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_prior_en) begin
      disp_odd_q <= disp_prior_col[0];
    end
    if (lane_read) begin
      rl_odd_q <= lane_prior_col[pick_lane][0];
    end
    if (disp_read_q) begin
      disp_hold_q <= ram_rdata[disp_odd_q].lr;
    end
  end

  assign disp_sample = disp_read_q ? ram_rdata[disp_odd_q].lr : disp_hold_q;

  // Rows without prior
  always_comb begin
    prior_disp_sample = disp_sample;
    if (none_q[ctrl_prior_bank]) begin
      prior_disp_sample = '0;
    end
    prior_lane_sample = ram_rdata[rl_odd_q].rl;
    if (none_q[ctrl_prior_bank]) begin
      prior_lane_sample = '0;
    end
  end

  // Beats arrive for the one outstanding request, so their frame and row are not compared
  logic unused_prior;
  assign unused_prior = ^{tstore_lmatch_prior.frame, tstore_lmatch_prior.pset,
                          tstore_lmatch_prior.row, tstore_lmatch_prior.col, disp_prior_col};

endmodule
