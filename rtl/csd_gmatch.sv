// Global matcher
//
// Block peaks are collected per block-row into one of two bank RAMs, and the prior row
// of each block-row is fetched into the same bank once its peaks are in. Every searched
// block runs a full left-to-right search on the systolic array, then a right-to-left
// search around the point found, and the uniqueness and consistency checks fill the two
// result fields and the ambiguity bits. The left-to-right field and the ambiguity bits
// leave as one row of W/32 beats when the block-row is done.

module csd_gmatch
  import csd_pkg::*;
  import csd_gmatch_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input csd_params_t                csr_all_params     [PSETS],
    input logic                       in_all_sof_valid,
    input logic          [PSET_W-1:0] in_all_sof_pset,
    input logic                       lbuf_all_line_valid,
    input csd_line_seq_t              lbuf_all_line,

    // Block peaks
    input logic      interest_gmatch_peak_valid,
    input csd_peak_t interest_gmatch_peak,

    // Decimated tiles
    output logic            gmatch_lbuf_tile_req,
    output csd_dtile_addr_t gmatch_lbuf_tile_addr,
    input  logic            lbuf_gmatch_tile_gnt,
    input  logic            lbuf_gmatch_tile_rvalid,
    input  csd_dtile_t      lbuf_gmatch_tile,
    output csd_hold_t       gmatch_lbuf_hold,

    // Prior rows
    output logic                         gmatch_tstore_prior_req,
    output logic                         gmatch_tstore_prior_frame,
    output logic            [PSET_W-1:0] gmatch_tstore_prior_pset,
    output logic            [FROW_W-1:0] gmatch_tstore_prior_row,
    input  logic                         tstore_gmatch_prior_valid,
    input  csd_prior_beat_t              tstore_gmatch_prior,

    // Global rows
    output logic          gmatch_lmatch_gres_valid,
    output csd_gres_row_t gmatch_lmatch_gres,
    output csd_evt_t      gmatch_csr_evt
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned PRIOR_W = 2 * $bits(csd_prior_t);
  localparam logic [D_W:0] TWO_K_TOP = (D_W + 1)'(2 * (GCELLS - 1));
  localparam logic [3:0] WINDOW_HALF_ROWS = 4'd4;
  localparam logic signed [GM_XS_W-1:0] K_TOP = GM_XS_W'(GCELLS - 1);
  localparam int unsigned ROWQ_DEPTH = 4;
  localparam int unsigned ROWQ_AW = 2;

  typedef struct packed {
    logic       search;
    logic [3:0] row;
    logic [3:0] col;
  } peak_entry_t;

  typedef struct packed {
    csd_prior_t rl;
    csd_prior_t lr;
  } prior_pair_t;

  // Bank RAM, the prior samples at their fine column and the peaks from PEAK_BASE on
  // The RAM takes its whole address space, so that it maps to a macro at the layout size
  // too, where the 180 words in use would stay under the RAM wrapper's 4,096-bit limit.
  localparam int unsigned PEAK_W = $bits(peak_entry_t);
  localparam int unsigned BANK_W = (PRIOR_W > PEAK_W) ? PRIOR_W : PEAK_W;
  localparam int unsigned BANK_AW = $clog2(FBLOCKS_MAX + GBLOCKS_MAX);
  localparam int unsigned BANK_DEPTH = 1 << BANK_AW;
  localparam logic [BANK_AW-1:0] PEAK_BASE = BANK_AW'(FBLOCKS_MAX);

  typedef struct packed {
    logic              lost;
    logic              bank;
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [BROW_W-1:0] brow;
  } row_entry_t;

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_BLOCK,
    SEQ_PEAK,
    SEQ_LR_READ,
    SEQ_LR_COST,
    SEQ_LR_PUSH,
    SEQ_LR_WAIT,
    SEQ_RL_READ,
    SEQ_RL_COST,
    SEQ_RL_PUSH,
    SEQ_DRAIN
  } seq_state_e;

  // Frame start lines
  logic        [       LSEQ_W-1:0] frame_seq0_q       [         2];

  // Banks
  logic                            work_bank_q;
  logic                            fill_bank_q;
  logic                            fill_lost_q;
  logic                            old_bank;
  logic        [        BANKS-1:0] bank_full_q;
  logic        [        BANKS-1:0] bank_complete_q;
  logic        [        BANKS-1:0] bank_gen_q;
  logic        [        BANKS-1:0] bank_frame_q;
  logic        [       PSET_W-1:0] bank_pset_q        [     BANKS];
  logic        [       BROW_W-1:0] bank_brow_q        [     BANKS];
  logic        [       LSEQ_W-1:0] bank_seq_q         [     BANKS];
  logic        [       LSEQ_W-1:0] bank_seq_diff;
  logic                            peak_first;
  logic                            peak_last;
  logic        [        BANKS-1:0] bank_free;
  logic                            alloc_ok;
  logic                            alloc_bank;
  logic                            peak_bank;
  logic                            peak_keep;
  logic                            peak_overrun;
  peak_entry_t                     peak_entry;

  // Block-rows in arrival order, each in a bank or lost
  row_entry_t                      rowq_q             [ROWQ_DEPTH];
  logic        [      ROWQ_AW-1:0] rowq_wr_q;
  logic        [      ROWQ_AW-1:0] rowq_rd_q;
  logic        [        ROWQ_AW:0] rowq_count_q;
  logic                            rowq_full;
  logic                            rowq_push;
  logic                            rowq_pop;
  row_entry_t                      rowq_new;
  row_entry_t                      rowq_head;
  logic                            lost_release;
  csd_params_t                     lost_params;

  // Prior rows
  logic        [        BANKS-1:0] prior_need_q;
  logic        [        BANKS-1:0] prior_done_q;
  logic        [        BANKS-1:0] prior_none_q;
  logic                            prior_out_q;
  logic                            prior_bank_q;
  logic                            prior_gen_q;
  logic                            prior_req_q;
  logic                            prior_frame_q;
  logic        [       PSET_W-1:0] prior_pset_q;
  logic        [       FROW_W-1:0] prior_row_q;
  logic                            prior_issue;
  logic                            prior_pick;
  logic                            prior_beat;
  logic                            prior_write;
  logic                            seq_read;
  logic        [      BANK_AW-1:0] seq_rd_addr;
  logic        [       BANK_W-1:0] bank_rdata         [     BANKS];
  prior_pair_t                     prior_sample;

  // Sequencer
  seq_state_e                      seq_state_q;
  logic        [         GB_W-1:0] blk_q;
  logic                            row_frame_q;
  logic        [       PSET_W-1:0] row_pset_q;
  logic        [       BROW_W-1:0] row_brow_q;
  logic        [       LSEQ_W-1:0] row_seq_q;
  logic        [         GB_W-1:0] row_blocks_q;
  logic        [          DXW-1:0] row_wd_q;
  logic        [       DECW_W-1:0] row_last_word_q;
  logic signed [      GM_XS_W-1:0] row_offd_q;
  logic        [      ALPHA_W-1:0] row_alpha_q;
  logic        [     MARGIN_W-1:0] row_margin_q;
  logic                            row_prior_none_q;
  logic                            row_release;
  logic                            row_start;
  logic                            result_release;
  logic                            result_frame;
  logic        [       PSET_W-1:0] result_pset;
  logic        [         GB_W-1:0] result_blocks;
  logic        [       BROW_W-1:0] result_brow;
  csd_params_t                     row_params;
  peak_entry_t                     blk_entry;
  logic        [          DXW-1:0] blk_xp;
  logic        [          DXW-1:0] xp_q;
  logic        [       LSEQ_W-1:0] tile_seq_q;
  logic        [         GK_W-1:0] k1_q;
  logic        [          DXW-1:0] xr_q;
  logic        [          DXW-1:0] lr_xr;
  logic signed [      GM_XS_W-1:0] xp_signed;
  logic signed [      GM_XS_W-1:0] xr_signed;
  logic signed [      GM_XS_W-1:0] wd_last_signed;
  logic signed [      GM_XS_W-1:0] lr_centre_q;
  logic signed [      GM_XS_W-1:0] rl_centre_q;
  gm_legal_t                       lr_legal;
  gm_legal_t                       rl_legal;
  logic                            sample_valid;
  logic        [          D_W-1:0] sample_d;
  logic signed [          D_W+1:0] sample_dist;
  logic        [      ALPHA_W-1:0] cost_alpha_q;
  logic        [          D_W-1:0] cost_dist_q;
  gm_desc_t                        desc_q;
  logic                            desc_valid;
  logic                            desc_ready;

  // Array and results
  logic        [GM_ADV_COPIES-1:0] array_advance;
  gm_token_t                       array_token;
  gm_column_t                      array_search;
  logic                            best_valid;
  gm_best_t                        best;
  logic                            lr_result;
  logic                            rl_result;
  logic        [     GM_THR_W-1:0] best_thr;
  logic        [     GM_THR_W-1:0] lr_thr_q;
  logic                            lr_far_found_q;
  logic        [     GM_SAD_W-1:0] lr_far_sad_q;
  logic                            lr_unique;

  logic                            rl_ctx_valid_q;
  logic        [         GB_W-1:0] rl_ctx_block_q;
  logic        [         GK_W-1:0] rl_ctx_k1_q;
  logic        [         GB_W-1:0] rl_ctx_rblock_q;
  logic                            rl_ctx_lr_unique_q;

  // Output and events
  logic                            result_busy;
  logic                            evt_search_only;
  csd_hold_t                       hold_q;

  // Frame start lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_seq0_q[0] <= '0;
      frame_seq0_q[1] <= '0;
    end else if (lbuf_all_line_valid) begin
      frame_seq0_q[lbuf_all_line.frame] <= lbuf_all_line.seq - LSEQ_W'(lbuf_all_line.line);
    end
  end

  // Peak intake
  // A block-row that finds both banks held is lost, as the unit is behind, and it leaves
  // later as a row of empty results. Its peaks are not kept and an overrun is counted.
  assign peak_first = interest_gmatch_peak_valid && (interest_gmatch_peak.block == '0);
  assign peak_last = interest_gmatch_peak_valid && interest_gmatch_peak.last;
  assign bank_free[0] = !bank_full_q[0] || (row_release && (work_bank_q == 1'b0));
  assign bank_free[1] = !bank_full_q[1] || (row_release && (work_bank_q == 1'b1));
  assign alloc_ok = (bank_free != '0) && !rowq_full;
  assign alloc_bank = !bank_free[0];
  assign peak_bank = peak_first ? alloc_bank : fill_bank_q;
  assign peak_keep = interest_gmatch_peak_valid && (peak_first ? alloc_ok : !fill_lost_q);
  assign peak_overrun = peak_first && !alloc_ok;
  assign peak_entry.search = interest_gmatch_peak.search;
  assign peak_entry.row = interest_gmatch_peak.row;
  assign peak_entry.col = interest_gmatch_peak.col;

  always_ff @(posedge clk) begin
    if (peak_first) begin
      fill_bank_q <= alloc_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_lost_q <= 1'b0;
      bank_full_q <= '0;
      bank_complete_q <= '0;
      bank_gen_q <= '0;
      bank_frame_q <= '0;
      bank_pset_q[0] <= '0;
      bank_pset_q[1] <= '0;
      bank_brow_q[0] <= '0;
      bank_brow_q[1] <= '0;
      bank_seq_q[0] <= '0;
      bank_seq_q[1] <= '0;
    end else begin
      if (row_release) begin
        bank_full_q[work_bank_q] <= 1'b0;
        bank_complete_q[work_bank_q] <= 1'b0;
      end
      if (peak_first) begin
        fill_lost_q <= !alloc_ok;
      end
      if (peak_first && alloc_ok) begin
        bank_full_q[alloc_bank] <= 1'b1;
        bank_complete_q[alloc_bank] <= 1'b0;
        bank_gen_q[alloc_bank] <= !bank_gen_q[alloc_bank];
        bank_frame_q[alloc_bank] <= interest_gmatch_peak.frame;
        bank_pset_q[alloc_bank] <= interest_gmatch_peak.pset;
        bank_brow_q[alloc_bank] <= interest_gmatch_peak.brow;
        bank_seq_q[alloc_bank] <= frame_seq0_q[interest_gmatch_peak.frame]
            + LSEQ_W'({interest_gmatch_peak.brow, 4'b0000});
      end
      if (peak_last && peak_keep) begin
        bank_complete_q[peak_bank] <= 1'b1;
      end
    end
  end

  // Older of two held banks, by line number
  assign old_bank = bank_full_q[1] && (!bank_full_q[0] || bank_seq_diff[LSEQ_W-1]);
  assign bank_seq_diff = bank_seq_q[1] - bank_seq_q[0];

  // Row queue
  // A block-row that finds the queue full is dropped with no output row, and only its
  // overrun is counted.
  assign rowq_full = (rowq_count_q == (ROWQ_AW + 1)'(ROWQ_DEPTH));
  assign rowq_push = peak_first && !rowq_full;
  assign rowq_new.lost = !alloc_ok;
  assign rowq_new.bank = alloc_bank;
  assign rowq_new.frame = interest_gmatch_peak.frame;
  assign rowq_new.pset = interest_gmatch_peak.pset;
  assign rowq_new.brow = interest_gmatch_peak.brow;
  assign rowq_head = rowq_q[rowq_rd_q];

  always_ff @(posedge clk) begin
    if (rowq_push) begin
      rowq_q[rowq_wr_q] <= rowq_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowq_wr_q <= '0;
      rowq_rd_q <= '0;
      rowq_count_q <= '0;
    end else begin
      if (rowq_push) begin
        rowq_wr_q <= rowq_wr_q + 1'b1;
      end
      if (rowq_pop) begin
        rowq_rd_q <= rowq_rd_q + 1'b1;
      end
      if (rowq_push != rowq_pop) begin
        rowq_count_q <= rowq_push ? rowq_count_q + 1'b1 : rowq_count_q - 1'b1;
      end
    end
  end

  // Prior requests, one outstanding, the older bank first
  // A bank asks for its prior only once its last peak is written, so that the answer
  // never meets a peak write at the bank RAM's one port.
  assign prior_pick  = prior_need_q[old_bank] ? old_bank : !old_bank;
  assign prior_issue = !prior_out_q && !prior_req_q && (prior_need_q != '0);
  assign prior_beat  = tstore_gmatch_prior_valid && prior_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_need_q  <= '0;
      prior_done_q  <= '0;
      prior_none_q  <= '0;
      prior_out_q   <= 1'b0;
      prior_bank_q  <= 1'b0;
      prior_gen_q   <= 1'b0;
      prior_req_q   <= 1'b0;
      prior_frame_q <= 1'b0;
      prior_pset_q  <= '0;
      prior_row_q   <= '0;
    end else begin
      prior_req_q <= prior_issue;
      if (prior_issue) begin
        prior_need_q[prior_pick] <= 1'b0;
        prior_out_q <= 1'b1;
        prior_bank_q <= prior_pick;
        prior_gen_q <= bank_gen_q[prior_pick];
        prior_frame_q <= bank_frame_q[prior_pick];
        prior_pset_q <= bank_pset_q[prior_pick];
        prior_row_q <= FROW_W'({bank_brow_q[prior_pick], 2'b10});
      end
      if (prior_beat && tstore_gmatch_prior.last) begin
        prior_out_q <= 1'b0;
        if (prior_gen_q == bank_gen_q[prior_bank_q]) begin
          prior_done_q[prior_bank_q] <= 1'b1;
          prior_none_q[prior_bank_q] <= tstore_gmatch_prior.none;
        end
      end
      if (peak_first && alloc_ok) begin
        prior_done_q[alloc_bank] <= 1'b0;
        prior_none_q[alloc_bank] <= 1'b0;
      end
      if (peak_last && peak_keep) begin
        prior_need_q[peak_bank] <= 1'b1;
      end
    end
  end

  assign gmatch_tstore_prior_req = prior_req_q;
  assign gmatch_tstore_prior_frame = prior_frame_q;
  assign gmatch_tstore_prior_pset = prior_pset_q;
  assign gmatch_tstore_prior_row = prior_row_q;

  // Bank RAMs, written by the peaks and then the prior answer of the filling block-row,
  // and read by the searches of the work bank
  // A bank's peaks and prior are complete before its block-row starts, so a bank is never
  // read and written in one cycle.
  assign prior_write = prior_beat && !tstore_gmatch_prior.none;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                      peak_write;
    logic                      write_req;
    logic                      bank_write;
    logic                      bank_read;
    logic        [BANK_AW-1:0] write_addr;
    logic        [ BANK_W-1:0] write_data;
    logic        [BANK_AW-1:0] write_addr_q;
    logic        [ BANK_W-1:0] write_data_q;
    prior_pair_t               prior_wdata;

    assign peak_write = peak_keep && (peak_bank == 1'(bank));
    assign write_req = peak_write || (prior_write && (prior_bank_q == 1'(bank)));
    assign bank_read = seq_read && (work_bank_q == 1'(bank));
    assign prior_wdata.lr = tstore_gmatch_prior.lr;
    assign prior_wdata.rl = tstore_gmatch_prior.rl;

    always_comb begin
      if (peak_write) begin
        write_addr = PEAK_BASE + BANK_AW'(interest_gmatch_peak.block);
        write_data = BANK_W'(peak_entry);
      end else begin
        write_addr = BANK_AW'(tstore_gmatch_prior.col);
        write_data = BANK_W'(prior_wdata);
      end
    end

    // Writes reach the RAM from registers a cycle after they come in, so that no input port
    // drives a macro pin, where hold would see only the port's minimum input delay.
    // A bank's last write lands in the first cycle in which its prior is marked done, and
    // its first read comes a cycle later at the earliest, after the block-row has started.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_write <= 1'b0;
      end else begin
        bank_write <= write_req;
      end
    end

    always_ff @(posedge clk) begin
      if (write_req) begin
        write_addr_q <= write_addr;
        write_data_q <= write_data;
      end
    end

    csd_ram_sp #(
        .WIDTH(BANK_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank_ram (
        .clk      (clk),
        .ram_en   (bank_write || bank_read),
        .ram_we   (bank_write),
        .ram_addr (bank_write ? write_addr_q : seq_rd_addr),
        .ram_wdata(write_data_q),
        .ram_rdata(bank_rdata[bank])
    );
  end

  assign prior_sample = prior_pair_t'(bank_rdata[work_bank_q][PRIOR_W-1:0]);

  // Sequencer arithmetic
  assign row_params = csr_all_params[bank_pset_q[rowq_head.bank]];
  assign blk_entry = peak_entry_t'(bank_rdata[work_bank_q][PEAK_W-1:0]);
  assign blk_xp = DXW'({blk_q, blk_entry.col});
  assign lr_result = best_valid && !best.dir;
  assign rl_result = best_valid && best.dir;
  assign lr_xr = DXW'(lr_centre_q - GM_XS_W'(best.k));
  assign xp_signed = GM_XS_W'(xp_q);
  assign xr_signed = GM_XS_W'(xr_q);
  assign wd_last_signed = GM_XS_W'(row_wd_q) - 1'b1;

  // Work bank reads, the peak of the block, then the prior samples of its two searches
  always_comb begin
    seq_read = 1'b0;
    seq_rd_addr = PEAK_BASE + BANK_AW'(blk_q);
    if (seq_state_q == SEQ_BLOCK) begin
      seq_read = (blk_q != row_blocks_q);
    end else if (seq_state_q == SEQ_PEAK) begin
      seq_read = blk_entry.search;
      seq_rd_addr = BANK_AW'(blk_xp >> 1);
    end else if (seq_state_q == SEQ_LR_WAIT) begin
      seq_read = lr_result && best.found;
      seq_rd_addr = BANK_AW'(lr_xr >> 1);
    end
  end

  // Legal positions, k with window centre xp - k - offd or xr + k + offd inside the line
  always_comb begin
    lr_legal.any = (lr_centre_q >= 0) && (lr_centre_q - wd_last_signed <= K_TOP);
    lr_legal.lo = (lr_centre_q > wd_last_signed) ? GK_W'(lr_centre_q - wd_last_signed) : '0;
    lr_legal.hi = (lr_centre_q < K_TOP) ? GK_W'(lr_centre_q) : GK_W'(GCELLS - 1);
    rl_legal.any = (rl_centre_q <= wd_last_signed) && (-rl_centre_q <= K_TOP);
    rl_legal.lo = (rl_centre_q < 0) ? GK_W'(-rl_centre_q) : '0;
    rl_legal.hi = (wd_last_signed - rl_centre_q < K_TOP) ?
        GK_W'(wd_last_signed - rl_centre_q) : GK_W'(GCELLS - 1);
  end

  // Prior sample of the search, none when the block-row has no prior
  always_comb begin
    if (seq_state_q == SEQ_RL_READ) begin
      sample_valid = prior_sample.rl.valid && !row_prior_none_q;
      sample_d = prior_sample.rl.d;
    end else begin
      sample_valid = prior_sample.lr.valid && !row_prior_none_q;
      sample_d = prior_sample.lr.d;
    end
    sample_dist = $signed({1'b0, TWO_K_TOP}) - $signed({2'b00, sample_d});
    if (sample_dist < 0) begin
      sample_dist = -sample_dist;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
      blk_q <= '0;
      rl_ctx_valid_q <= 1'b0;
    end else begin
      if (rl_result) begin
        rl_ctx_valid_q <= 1'b0;
      end
      unique case (seq_state_q)
        SEQ_IDLE: begin
          if (row_start) begin
            blk_q <= '0;
            seq_state_q <= SEQ_BLOCK;
          end
        end
        SEQ_BLOCK: begin
          if (blk_q == row_blocks_q) begin
            seq_state_q <= SEQ_DRAIN;
          end else begin
            seq_state_q <= SEQ_PEAK;
          end
        end
        SEQ_PEAK: begin
          if (blk_entry.search) begin
            seq_state_q <= SEQ_LR_READ;
          end else begin
            blk_q <= blk_q + 1'b1;
            seq_state_q <= SEQ_BLOCK;
          end
        end
        SEQ_LR_READ: seq_state_q <= SEQ_LR_COST;
        SEQ_LR_COST: seq_state_q <= SEQ_LR_PUSH;
        SEQ_LR_PUSH: begin
          if (desc_ready) begin
            seq_state_q <= SEQ_LR_WAIT;
          end
        end
        SEQ_LR_WAIT: begin
          if (lr_result && best.found) begin
            seq_state_q <= SEQ_RL_READ;
          end else if (lr_result) begin
            blk_q <= blk_q + 1'b1;
            seq_state_q <= SEQ_BLOCK;
          end
        end
        SEQ_RL_READ: seq_state_q <= SEQ_RL_COST;
        SEQ_RL_COST: seq_state_q <= SEQ_RL_PUSH;
        SEQ_RL_PUSH: begin
          if (desc_ready) begin
            rl_ctx_valid_q <= 1'b1;
            blk_q <= blk_q + 1'b1;
            seq_state_q <= SEQ_BLOCK;
          end
        end
        SEQ_DRAIN: begin
          if (row_release) begin
            seq_state_q <= SEQ_IDLE;
          end
        end
        default: seq_state_q <= SEQ_IDLE;
      endcase
    end
  end

  // Row parameters, taken from the set of the block-row's frame
  always_ff @(posedge clk) begin
    if (row_start) begin
      row_frame_q <= bank_frame_q[rowq_head.bank];
      row_pset_q <= bank_pset_q[rowq_head.bank];
      row_brow_q <= bank_brow_q[rowq_head.bank];
      row_seq_q <= bank_seq_q[rowq_head.bank];
      row_blocks_q <= GB_W'(row_params.width >> 5);
      row_wd_q <= DXW'(row_params.width >> 1);
      row_last_word_q <= DECW_W'((row_params.width >> 4) - 1'b1);
      row_offd_q <= GM_XS_W'($signed(row_params.offset) >>> 1);
      row_alpha_q <= row_params.alpha_g;
      row_margin_q <= row_params.margin_g;
      row_prior_none_q <= prior_none_q[rowq_head.bank];
    end
  end

  // Block geometry
  always_ff @(posedge clk) begin
    if ((seq_state_q == SEQ_PEAK) && blk_entry.search) begin
      xp_q <= blk_xp;
      lr_centre_q <= GM_XS_W'(blk_xp) - row_offd_q;
      tile_seq_q <= row_seq_q + LSEQ_W'(blk_entry.row) - LSEQ_W'(WINDOW_HALF_ROWS);
    end
    // xr + offd is xp - k1, one subtraction from the result
    if ((seq_state_q == SEQ_LR_WAIT) && lr_result && best.found) begin
      k1_q <= best.k;
      xr_q <= lr_xr;
      rl_centre_q <= xp_signed - GM_XS_W'(best.k);
      lr_thr_q <= best_thr;
      lr_far_found_q <= best.far_found;
      lr_far_sad_q <= best.far_sad;
    end
  end

  // Uniqueness, every legal position at least two from the cost winner with a SAD above
  // s1 + MARGIN_G
  // The sum is taken from the array's output register and compared a cycle later, for
  // the left-to-right search here and for the right-to-left one in csd_gmatch_result.
  assign best_thr  = GM_THR_W'(best.sad) + GM_THR_W'(row_margin_q);
  assign lr_unique = !lr_far_found_q || (GM_THR_W'(lr_far_sad_q) > lr_thr_q);

  // Search descriptors
  always_ff @(posedge clk) begin
    if ((seq_state_q == SEQ_LR_READ) || (seq_state_q == SEQ_RL_READ)) begin
      cost_alpha_q <= sample_valid ? row_alpha_q : '0;
      cost_dist_q <= D_W'(sample_dist);
      desc_q.prior <= sample_d;
      desc_q.step <= sample_valid ? {row_alpha_q, 1'b0} : '0;
      desc_q.seq0 <= tile_seq_q;
      desc_q.last_word <= row_last_word_q;
    end
    if (seq_state_q == SEQ_LR_READ) begin
      desc_q.dir <= 1'b0;
      desc_q.ref_x0 <= xp_signed - GM_XS_W'(8);
      desc_q.search_x0 <= lr_centre_q - GM_XS_W'(8) - K_TOP;
      desc_q.legal <= lr_legal;
    end
    if (seq_state_q == SEQ_RL_READ) begin
      desc_q.dir <= 1'b1;
      desc_q.ref_x0 <= xr_signed + GM_XS_W'(7);
      desc_q.search_x0 <= rl_centre_q + GM_XS_W'(7) + K_TOP;
      desc_q.legal <= rl_legal;
    end
    if ((seq_state_q == SEQ_LR_COST) || (seq_state_q == SEQ_RL_COST)) begin
      desc_q.pen <= GM_PEN_W'(cost_alpha_q * cost_dist_q);
    end
  end

  assign desc_valid = (seq_state_q == SEQ_LR_PUSH) || (seq_state_q == SEQ_RL_PUSH);

  // Right-to-left context, one search in flight at most
  always_ff @(posedge clk) begin
    if ((seq_state_q == SEQ_RL_PUSH) && desc_ready) begin
      rl_ctx_block_q <= blk_q;
      rl_ctx_k1_q <= k1_q;
      rl_ctx_rblock_q <= GB_W'(xr_q >> 4);
      rl_ctx_lr_unique_q <= lr_unique;
    end
  end

  csd_gmatch_fetch u_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_fetch_desc_valid  (desc_valid),
      .ctrl_fetch_desc        (desc_q),
      .fetch_ctrl_desc_ready  (desc_ready),
      .gmatch_lbuf_tile_req   (gmatch_lbuf_tile_req),
      .gmatch_lbuf_tile_addr  (gmatch_lbuf_tile_addr),
      .lbuf_gmatch_tile_gnt   (lbuf_gmatch_tile_gnt),
      .lbuf_gmatch_tile_rvalid(lbuf_gmatch_tile_rvalid),
      .lbuf_gmatch_tile       (lbuf_gmatch_tile),
      .feed_array_advance     (array_advance),
      .feed_array_token       (array_token),
      .feed_array_search      (array_search)
  );

  csd_gmatch_array u_array (
      .clk                  (clk),
      .rst_n                (rst_n),
      .feed_array_advance   (array_advance),
      .feed_array_token     (array_token),
      .feed_array_search    (array_search),
      .array_ctrl_best_valid(best_valid),
      .array_ctrl_best      (best)
  );

  // Block-row start and release
  // A lost block-row leaves as soon as the output is free, in its place in the queue.
  assign row_start = (seq_state_q == SEQ_IDLE) && (rowq_count_q != '0) && !rowq_head.lost
      && bank_complete_q[rowq_head.bank] && prior_done_q[rowq_head.bank];
  assign lost_release = (seq_state_q == SEQ_IDLE) && (rowq_count_q != '0) && rowq_head.lost
      && !result_busy;
  assign rowq_pop = row_start || lost_release;
  assign lost_params = csr_all_params[rowq_head.pset];
  assign row_release = (seq_state_q == SEQ_DRAIN) && !rl_ctx_valid_q && !result_busy;
  assign evt_search_only = (seq_state_q == SEQ_LR_WAIT) && lr_result && !best.found;
  assign result_release = row_release || lost_release;
  assign result_frame = lost_release ? rowq_head.frame : row_frame_q;
  assign result_pset = lost_release ? rowq_head.pset : row_pset_q;
  assign result_blocks = lost_release ? GB_W'(lost_params.width >> 5) : row_blocks_q;
  assign result_brow = lost_release ? rowq_head.brow : row_brow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_bank_q <= 1'b0;
    end else if (row_start) begin
      work_bank_q <= rowq_head.bank;
    end
  end

  csd_gmatch_result u_result (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_result_rl_valid     (rl_result),
      .seq_result_rl_found     (best.found),
      .seq_result_k1           (rl_ctx_k1_q),
      .seq_result_k2           (best.k),
      .seq_result_lr_unique    (rl_ctx_lr_unique_q),
      .seq_result_rl_thr       (best_thr),
      .seq_result_rl_far_found (best.far_found),
      .seq_result_rl_far_sad   (best.far_sad),
      .seq_result_block        (rl_ctx_block_q),
      .seq_result_rblock       (rl_ctx_rblock_q),
      .seq_result_frame        (result_frame),
      .seq_result_pset         (result_pset),
      .seq_result_search_only  (evt_search_only),
      .seq_result_overrun      (peak_overrun),
      .seq_result_overrun_frame(interest_gmatch_peak.frame),
      .seq_result_overrun_pset (interest_gmatch_peak.pset),
      .seq_result_release      (result_release),
      .seq_result_blocks       (result_blocks),
      .seq_result_brow         (result_brow),
      .result_seq_busy         (result_busy),
      .gmatch_lmatch_gres_valid(gmatch_lmatch_gres_valid),
      .gmatch_lmatch_gres      (gmatch_lmatch_gres),
      .gmatch_csr_evt          (gmatch_csr_evt)
  );

  // Line hold, the block-row in work or else the older held bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (seq_state_q != SEQ_IDLE) begin
      hold_q.valid <= 1'b1;
      hold_q.seq   <= row_seq_q;
    end else begin
      hold_q.valid <= (bank_full_q != '0);
      hold_q.seq   <= bank_seq_q[old_bank];
    end
  end

  assign gmatch_lbuf_hold = hold_q;

  // Inputs and fields the matcher does not use
  logic unused_fields;
  assign unused_fields = ^{in_all_sof_valid, in_all_sof_pset, lbuf_all_line.pset,
      tstore_gmatch_prior.frame, tstore_gmatch_prior.pset, tstore_gmatch_prior.row,
      row_params, lost_params, best.valid, best.cost, best.low_sad, bank_seq_diff};

endmodule
