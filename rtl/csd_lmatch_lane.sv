// One local-matcher lane
//
// A lane holds two blocks at once, one in its left-to-right slot and one in its
// right-to-left slot, so the next block's left-to-right fetch overlaps the current
// block's right-to-left search. Both slots share one cell array, and a pass streams
// its strip one column per cycle. The strip words live in a one-port RAM, and each
// stream reads from two word registers per slot that the fill loads first and the
// pass refills from the RAM as it crosses words.

module csd_lmatch_lane
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input csd_lmatch_ctx_t ctx,

    // Jobs
    input  logic            disp_lane_job_valid,
    input  csd_lmatch_job_t disp_lane_job,
    output logic            lane_disp_free,
    output logic            lane_ctrl_idle,

    // Window fetches
    output logic              lane_tile_req,
    output csd_lmatch_fetch_t lane_tile_fetch,
    input  logic              tile_lane_ack,
    input  logic              tile_lane_fill_valid,
    input  csd_lmatch_fill_t  tile_lane_fill,

    // Right-to-left prior samples
    output logic                  lane_prior_req,
    output logic       [FB_W-1:0] lane_prior_col,
    input  logic                  prior_lane_valid,
    input  csd_prior_t            prior_lane_sample,

    // Results
    output logic            lane_rowbuf_valid,
    output csd_lmatch_res_t lane_rowbuf_res,
    input  logic            rowbuf_lane_ack,

    // Cell halves
    output csd_lmatch_setup_t        cells_half_setup,
    output csd_lmatch_stream_t       lane_half_stream_s1,
    input  csd_lmatch_cand_t   [1:0] half_cells_cand_s8,
    output csd_lmatch_test_t         cells_half_test_s9,
    input  logic               [1:0] half_cells_close_s10
);

  typedef enum logic [2:0] {
    L_EMPTY,
    L_SETUP2,
    L_FETCH,
    L_FILL,
    L_READY,
    L_RUN,
    L_DONE
  } lr_state_t;

  typedef enum logic [2:0] {
    R_EMPTY,
    R_SETUP1,
    R_SETUP2,
    R_FETCH,
    R_FILL,
    R_READY,
    R_RUN,
    R_OUT
  } rl_state_t;

  // Stream geometry of a pass
  typedef struct packed {
    logic              rl;
    logic              split;
    logic [SPAN_W-1:0] span;
    logic [2:0]        off_a;
    logic [2:0]        off_b;
    logic [2:0]        off_ref;
  } stream_cfg_t;

  localparam int unsigned T_W = $clog2(LCELLS + PASS_EXTRA);

  function automatic logic signed [COL_W-1:0] to_col(input logic [XW-1:0] value);
    return COL_W'($signed({1'b0, value}));
  endfunction

  function automatic logic signed [COL_W-1:0] pos_col(input logic [D_W-1:0] value);
    return COL_W'($signed({1'b0, value}));
  endfunction

  // First strip columns
  function automatic logic [SCOL_W-1:0] first_a(input logic rl, input logic [2:0] off,
                                                input logic [SPAN_W-1:0] span);
    return rl ? SCOL_W'(off) + SCOL_W'(span) + SCOL_W'(PASS_EXTRA - 1) : SCOL_W'(off);
  endfunction

  function automatic logic [SCOL_W-1:0] first_b(input logic rl, input logic [2:0] off);
    return rl ? SCOL_W'(off) + SCOL_W'(4 * WORD_PIX + HALF_CELLS + PASS_EXTRA - 1) :
        SCOL_W'(off) + SCOL_W'(4 * WORD_PIX);
  endfunction

  // Strip word two after this one in stream order, top bit set past either end
  function automatic logic [SLOT_W:0] two_after(input logic rl, input logic [SLOT_W-1:0] word);
    return rl ? {1'b0, word} - (SLOT_W + 1)'(2) : {1'b0, word} + (SLOT_W + 1)'(2);
  endfunction

  // Last column of a word
  function automatic logic word_end(input logic rl, input logic [2:0] col);
    return rl ? (col == 3'd0) : (col == 3'd7);
  endfunction

  // One of the first two words of a stream that starts in word first
  function automatic logic head_word(input logic rl, input logic [SLOT_W-1:0] word,
                                     input logic [SLOT_W-1:0] first);
    return ({1'b0, word} == {1'b0, first})
        || (rl ? ({1'b0, word} + 1'b1 == {1'b0, first}) : ({1'b0, word} == {1'b0, first} + 1'b1));
  endfunction

  function automatic logic [BURST_W-1:0] words_of(input logic [2:0] first,
                                                  input logic [SPAN_W-1:0] span);
    logic [SPAN_W+1:0] last_col;
    last_col = (SPAN_W + 2)'(first) + (SPAN_W + 2)'(span) + (SPAN_W + 2)'(PASS_EXTRA);
    return BURST_W'(last_col >> 3) + 1'b1;
  endfunction

  // Left-to-right slot
  lr_state_t                        lr_state_q;
  lr_state_t                        lr_state_d;
  csd_lmatch_job_t                  lr_job_q;
  logic             [       XW-1:0] lr_x_q;
  logic             [   SPAN_W-1:0] lr_span_q;
  logic signed      [    COL_W-1:0] lr_xo_q;
  logic             [          2:0] lr_off_a_q;
  logic             [          2:0] lr_off_b_q;
  logic signed      [    COL_W-1:0] lr_ref_q;
  logic signed      [    COL_W-1:0] lr_legal_lo_q;
  logic             [      D_W-1:0] lr_d1_q;
  logic                             lr_unique_q;

  // Right-to-left slot
  rl_state_t                        rl_state_q;
  rl_state_t                        rl_state_d;
  csd_lmatch_job_t                  rl_job_q;
  logic             [       XW-1:0] rl_x_q;
  logic             [   SPAN_W-1:0] rl_span_q;
  logic signed      [    COL_W-1:0] rl_xo_q;
  logic             [      D_W-1:0] rl_d1_q;
  logic                             rl_lr_unique_q;
  logic signed      [    COL_W-1:0] rl_xr_q;
  logic signed      [    COL_W-1:0] rl_xd_q;
  logic             [          2:0] rl_off_a_q;
  logic             [          2:0] rl_off_b_q;
  logic             [          2:0] rl_off_ref_q;
  logic signed      [    COL_W-1:0] rl_legal_lo_q;
  logic signed      [    COL_W-1:0] rl_legal_hi_q;
  logic                             rl_prior_req_q;
  logic signed      [    COL_W-1:0] rl_strip_a_d;
  logic signed      [    COL_W-1:0] rl_strip_b_d;
  logic signed      [    COL_W-1:0] rl_ref_d;
  logic signed      [    COL_W-1:0] lr_strip_a_d;
  logic signed      [    COL_W-1:0] lr_strip_b_d;
  logic                             rl_prior_done_q;
  csd_prior_t                       rl_prior_q;
  csd_lmatch_res_t                  rl_res_q;

  // Buffers, 0 left to right and 1 right to left
  // The stream word registers are indexed by the parity of the word they hold.
  csd_lmatch_word_t [REF_WORDS-1:0] refbuf_q        [2];
  csd_lmatch_word_t [          1:0] win_a_q         [2];
  csd_lmatch_word_t [          1:0] win_b_q         [2];

  // Strip RAM and stream refills
  localparam int unsigned STRIP_ADDR_W = SLOT_W + 1;

  logic                                 ram_en;
  logic                                 ram_we;
  logic              [STRIP_ADDR_W-1:0] ram_addr;
  csd_lmatch_word_t                     ram_rdata;
  logic              [      SCOL_W-1:0] fill_first_a;
  logic              [      SCOL_W-1:0] fill_first_b;
  logic              [      SLOT_W-1:0] fill_start_a;
  logic              [      SLOT_W-1:0] fill_start_b;
  logic                                 fill_split;
  logic                                 fill_to_a;
  logic                                 fill_to_b;
  logic                                 fill_write;
  logic                                 end_a;
  logic                                 end_b;
  logic              [        SLOT_W:0] target_a;
  logic              [        SLOT_W:0] target_b;
  logic                                 cross_a;
  logic                                 cross_b;
  logic                                 refill_a_q;
  logic                                 refill_b_q;
  logic              [      SLOT_W-1:0] refill_a_word_q;
  logic              [      SLOT_W-1:0] refill_b_word_q;
  logic                                 serve_a;
  logic                                 serve_b;
  logic                                 load_valid_q;
  logic                                 load_b_q;
  logic                                 load_slot_q;
  logic                                 load_parity_q;

  // Pass issue
  logic                                 lr_pass_req;
  logic                                 rl_pass_req;
  logic                                 pass_go;
  logic                                 pass_rl;
  csd_lmatch_pass_t                     pass_cfg;
  stream_cfg_t                          pass_stream;
  logic              [      SPAN_W-1:0] lr_s;

  // Stream generator
  logic                                 st_on_q;
  logic                                 st_rl_q;
  logic                                 st_split_q;
  logic              [         T_W-1:0] st_t_q;
  logic              [         T_W-1:0] st_first_t_q;
  logic              [         T_W-1:0] st_last_t_q;
  logic              [      SCOL_W-1:0] st_index_a_q;
  logic              [      SCOL_W-1:0] st_index_b_q;
  logic              [      RCOL_W-1:0] st_index_ref_q;
  logic                                 st_ref_on;
  logic                                 st_last;
  logic                                 st_free;

  // Column read stage
  logic                                 col_valid_s1;
  logic                                 col_split_s1;
  csd_lmatch_col_t                      col_a_s1;
  csd_lmatch_col_t                      col_b_s1;
  csd_lmatch_col_t                      col_ref_s1;
  logic                                 col_ref_on_s1;
  logic                                 col_first_s1;
  logic                                 col_last_s1;

  // Cell results
  logic                                 cells_res_valid;
  logic                                 cells_res_rl;
  logic                                 cells_res_found;
  logic              [         D_W-1:0] cells_res_d;
  logic                                 cells_res_unique;

  // Registered outputs
  logic                                 lr_start_q;
  logic                                 free_q;
  logic                                 idle_q;
  logic                                 out_q;
  logic                                 fetch_req_q;
  csd_lmatch_fetch_t                    fetch_q;
  logic                                 fetch_rl_sent_q;
  csd_lmatch_fetch_t                    lr_fetch;
  csd_lmatch_fetch_t                    rl_fetch;
  logic                                 lr_acked;
  logic                                 rl_acked;

  logic                                 fill_lr_last;
  logic                                 fill_rl_last;
  logic                                 lr_to_rl;
  logic                                 rl_empty;
  logic                                 close_enough;
  logic                                 both_unique;
  logic                                 pair_kept;

  assign fill_lr_last = tile_lane_fill_valid && tile_lane_fill.last && !tile_lane_fill.rl;
  assign fill_rl_last = tile_lane_fill_valid && tile_lane_fill.last && tile_lane_fill.rl;
  assign rl_empty = (rl_state_q == R_EMPTY) || ((rl_state_q == R_OUT) && rowbuf_lane_ack);
  assign lr_to_rl = (lr_state_q == L_DONE) && rl_empty;
  assign lr_s = lr_job_q.split ? SPAN_W'(HALF_CELLS) : lr_job_q.span;

  // Left-to-right slot control
  always_comb begin
    lr_state_d = lr_state_q;
    unique case (lr_state_q)
      L_EMPTY: begin
        if (lr_start_q) begin
          lr_state_d = L_SETUP2;
        end
      end
      L_SETUP2: lr_state_d = L_FETCH;
      L_FETCH: begin
        if (lr_acked) begin
          lr_state_d = L_FILL;
        end
      end
      L_FILL: begin
        if (fill_lr_last) begin
          lr_state_d = L_READY;
        end
      end
      L_READY: begin
        if (pass_go && !pass_rl) begin
          lr_state_d = L_RUN;
        end
      end
      L_RUN: begin
        if (cells_res_valid && !cells_res_rl) begin
          lr_state_d = L_DONE;
        end
      end
      L_DONE: begin
        if (lr_to_rl) begin
          lr_state_d = L_EMPTY;
        end
      end
      default:  lr_state_d = L_EMPTY;
    endcase
  end

  // The first setup cycle of a job is lr_start_q, which takes the job valid
  // straight from the dispatcher.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lr_state_q <= L_EMPTY;
      lr_start_q <= 1'b0;
    end else begin
      lr_state_q <= lr_state_d;
      lr_start_q <= disp_lane_job_valid;
    end
  end

  // Left-to-right geometry, strips in the right image
  // Jobs come only to an empty slot.
  always_ff @(posedge clk) begin
    if (disp_lane_job_valid) begin
      lr_job_q <= disp_lane_job;
      lr_x_q   <= XW'({disp_lane_job.block, 2'b10});
    end
    if (lr_start_q) begin
      lr_xo_q   <= to_col(lr_x_q) - COL_W'(ctx.offset);
      lr_span_q <= lr_s;
      lr_ref_q  <= to_col(lr_x_q) - COL_W'(4);
    end
    unique case (lr_state_q)
      L_SETUP2: begin
        lr_off_a_q <= lr_strip_a_d[2:0];
        lr_off_b_q <= lr_strip_b_d[2:0];
        lr_legal_lo_q <= lr_xo_q - to_col(ctx.width) + COL_W'(1);
      end
      L_RUN: begin
        if (cells_res_valid && !cells_res_rl) begin
          lr_d1_q <= cells_res_d;
          lr_unique_q <= cells_res_unique;
        end
      end
      default: begin
      end
    endcase
  end

  // Right-to-left slot control
  always_comb begin
    rl_state_d = rl_state_q;
    unique case (rl_state_q)
      R_EMPTY: begin
        if (lr_to_rl) begin
          rl_state_d = R_SETUP1;
        end
      end
      R_SETUP1: rl_state_d = R_SETUP2;
      R_SETUP2: rl_state_d = R_FETCH;
      R_FETCH: begin
        if (rl_acked) begin
          rl_state_d = R_FILL;
        end
      end
      R_FILL: begin
        if (fill_rl_last) begin
          rl_state_d = R_READY;
        end
      end
      R_READY: begin
        if (pass_go && pass_rl) begin
          rl_state_d = R_RUN;
        end
      end
      R_RUN: begin
        if (cells_res_valid && cells_res_rl) begin
          rl_state_d = R_OUT;
        end
      end
      R_OUT: begin
        if (rowbuf_lane_ack) begin
          rl_state_d = lr_to_rl ? R_SETUP1 : R_EMPTY;
        end
      end
      default:  rl_state_d = R_EMPTY;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_state_q <= R_EMPTY;
      rl_prior_req_q <= 1'b0;
      rl_prior_done_q <= 1'b0;
    end else begin
      rl_state_q <= rl_state_d;

      // Prior sample at the right-to-left column
      // The prior store masks our request while its sample is on the way, so
      // the request drops when the sample comes, not on a same-cycle grant.
      if (rl_state_q == R_SETUP2) begin
        rl_prior_req_q  <= 1'b1;
        rl_prior_done_q <= 1'b0;
      end else if (prior_lane_valid) begin
        rl_prior_req_q <= 1'b0;
      end
      if (prior_lane_valid) begin
        rl_prior_done_q <= 1'b1;
      end
    end
  end

  // Right-to-left geometry
  always_ff @(posedge clk) begin
    if (prior_lane_valid) begin
      rl_prior_q <= prior_lane_sample;
    end
    if (lr_to_rl) begin
      rl_job_q <= lr_job_q;
      rl_x_q <= lr_x_q;
      rl_span_q <= lr_span_q;
      rl_xo_q <= lr_xo_q;
      rl_d1_q <= lr_d1_q;
      rl_lr_unique_q <= lr_unique_q;
    end
    unique case (rl_state_q)
      R_SETUP1: begin
        rl_xr_q <= rl_xo_q - pos_col(rl_d1_q);
        rl_xd_q <= to_col(rl_x_q) - pos_col(rl_d1_q);
      end
      R_SETUP2: begin
        rl_off_a_q <= rl_strip_a_d[2:0];
        rl_off_b_q <= rl_strip_b_d[2:0];
        rl_off_ref_q <= rl_ref_d[2:0];
        rl_legal_lo_q <= -rl_xd_q;
        rl_legal_hi_q <= to_col(ctx.width) - COL_W'(1) - rl_xd_q;
      end
      default: begin
      end
    endcase
  end

  // Pair check and result
  assign close_enough = (cells_res_d == rl_d1_q)
                     || ({1'b0, cells_res_d} == {1'b0, rl_d1_q} + 1'b1)
                     || ({1'b0, rl_d1_q} == {1'b0, cells_res_d} + 1'b1);
  assign both_unique = cells_res_found && rl_lr_unique_q && cells_res_unique;
  assign pair_kept = both_unique && close_enough;

  always_ff @(posedge clk) begin
    if ((rl_state_q == R_RUN) && cells_res_valid && cells_res_rl) begin
      rl_res_q.block <= rl_job_q.block;
      rl_res_q.searched <= 1'b1;
      rl_res_q.reject <= both_unique && !close_enough;
      rl_res_q.lr.kept <= pair_kept;
      rl_res_q.lr.d <= pair_kept ? rl_d1_q : '0;
      rl_res_q.rl_col <= FB_W'(rl_xr_q[COL_W-1:2]);
      rl_res_q.rl_d <= cells_res_d;
    end
  end

  // Strip and reference columns
  assign lr_strip_a_d = lr_xo_q - pos_col(lr_job_q.base_a) - COL_W'(lr_span_q) - COL_W'(3);
  assign lr_strip_b_d = lr_xo_q - pos_col(lr_job_q.base_b) - COL_W'(HALF_CELLS + 3);
  assign rl_strip_a_d = rl_xd_q + pos_col(rl_job_q.base_a) - COL_W'(4);
  assign rl_strip_b_d = rl_xd_q + pos_col(rl_job_q.base_b) - COL_W'(4);
  assign rl_ref_d = rl_xr_q - COL_W'(4);

  // Fetch of each slot
  // Its inputs are set before the second setup cycle and hold until the slot is
  // empty, so the fetch is ready one cycle early.
  always_comb begin
    lr_fetch = '0;
    lr_fetch.rl = 1'b0;
    lr_fetch.split = lr_job_q.split;
    lr_fetch.words = lr_job_q.split ? BURST_W'(STRIP_WORDS) :
        words_of(lr_strip_a_d[2:0], lr_span_q);
    lr_fetch.strip_a = WORD_W'(lr_strip_a_d >>> 3);
    lr_fetch.strip_b = WORD_W'(lr_strip_b_d >>> 3);
    lr_fetch.ref_word = WORD_W'(lr_ref_q >>> 3);
    rl_fetch = '0;
    rl_fetch.rl = 1'b1;
    rl_fetch.split = rl_job_q.split;
    rl_fetch.words = rl_job_q.split ? BURST_W'(STRIP_WORDS) :
        words_of(rl_strip_a_d[2:0], rl_span_q);
    rl_fetch.strip_a = WORD_W'(rl_strip_a_d >>> 3);
    rl_fetch.strip_b = WORD_W'(rl_strip_b_d >>> 3);
    rl_fetch.ref_word = WORD_W'(rl_ref_d >>> 3);
  end

  // The tile port acknowledges a fetch in the cycle after it takes it, so the
  // acknowledge belongs to the fetch that was on the port the cycle before.
  assign lr_acked = tile_lane_ack && !fetch_rl_sent_q;
  assign rl_acked = tile_lane_ack && fetch_rl_sent_q;

  // Registered outputs
  // They are loaded from the next state of the slots. A job or a result acknowledge
  // reaches the state one cycle after its port, so free_q and out_q are still set in
  // the cycle after a hand-off, and csd_lmatch and its row buffer mask them then.
  // idle_q leaves out a result waiting at the row buffer, which csd_lmatch sees on
  // the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= 1'b1;
      idle_q <= 1'b1;
      out_q <= 1'b0;
      fetch_req_q <= 1'b0;
      fetch_rl_sent_q <= 1'b0;
    end else begin
      free_q <= (lr_state_d == L_EMPTY);
      idle_q <= (lr_state_d == L_EMPTY) && ((rl_state_d == R_EMPTY) || (rl_state_d == R_OUT));
      out_q <= (rl_state_d == R_OUT);
      fetch_req_q <= (rl_state_d == R_FETCH) || (lr_state_d == L_FETCH);
      fetch_rl_sent_q <= fetch_q.rl;
    end
  end

  // Right-to-left fetch first, because it holds up the result
  always_ff @(posedge clk) begin
    fetch_q <= (rl_state_d == R_FETCH) ? rl_fetch : lr_fetch;
  end

  assign lane_rowbuf_valid = out_q;
  assign lane_rowbuf_res = rl_res_q;
  assign lane_disp_free = free_q;
  assign lane_ctrl_idle = idle_q;
  assign lane_tile_req = fetch_req_q;
  assign lane_tile_fetch = fetch_q;

  assign lane_prior_req = rl_prior_req_q;
  assign lane_prior_col = FB_W'(rl_xr_q[COL_W-1:2]);

  // Buffer fill
  // The first two words of each stream go to its registers, and the other strip
  // words to the RAM.
  always_comb begin
    if (tile_lane_fill.rl) begin
      fill_split   = rl_job_q.split;
      fill_first_a = first_a(1'b1, rl_off_a_q, rl_span_q);
      fill_first_b = first_b(1'b1, rl_off_b_q);
    end else begin
      fill_split   = lr_job_q.split;
      fill_first_a = first_a(1'b0, lr_off_a_q, lr_span_q);
      fill_first_b = first_b(1'b0, lr_off_b_q);
    end
  end

  assign fill_start_a = fill_first_a[SCOL_W-1:3];
  assign fill_start_b = fill_first_b[SCOL_W-1:3];
  assign fill_to_a = head_word(tile_lane_fill.rl, tile_lane_fill.slot, fill_start_a);
  assign fill_to_b = fill_split && head_word(tile_lane_fill.rl, tile_lane_fill.slot, fill_start_b);
  assign fill_write = tile_lane_fill_valid && !fill_to_a && !fill_to_b;

  always_ff @(posedge clk) begin
    if (tile_lane_fill_valid) begin
      if (tile_lane_fill.ref_en) begin
        refbuf_q[tile_lane_fill.rl][tile_lane_fill.slot[0]] <= tile_lane_fill.refw;
      end
      if (fill_to_a) begin
        win_a_q[tile_lane_fill.rl][tile_lane_fill.slot[0]] <= tile_lane_fill.strip;
      end
      if (fill_to_b) begin
        win_b_q[tile_lane_fill.rl][tile_lane_fill.slot[0]] <= tile_lane_fill.strip;
      end
    end
    if (load_valid_q && !load_b_q) begin
      win_a_q[load_slot_q][load_parity_q] <= ram_rdata;
    end
    if (load_valid_q && load_b_q) begin
      win_b_q[load_slot_q][load_parity_q] <= ram_rdata;
    end
  end

  // Refills
  // When a stream enters a word, the register it has left takes the word after the
  // new one. The fill never waits, and stream a reads before stream b.
  assign end_a = word_end(st_rl_q, st_index_a_q[2:0]);
  assign end_b = word_end(st_rl_q, st_index_b_q[2:0]);
  assign target_a = two_after(st_rl_q, st_index_a_q[SCOL_W-1:3]);
  assign target_b = two_after(st_rl_q, st_index_b_q[SCOL_W-1:3]);
  assign cross_a = st_on_q && !st_last && end_a && !target_a[SLOT_W];
  assign cross_b = st_on_q && !st_last && st_split_q && end_b && !target_b[SLOT_W];
  assign serve_a = refill_a_q && !fill_write;
  assign serve_b = refill_b_q && !fill_write && !refill_a_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_a_q   <= 1'b0;
      refill_b_q   <= 1'b0;
      load_valid_q <= 1'b0;
    end else begin
      if (cross_a) begin
        refill_a_q <= 1'b1;
      end else if (serve_a || st_last) begin
        refill_a_q <= 1'b0;
      end
      if (cross_b) begin
        refill_b_q <= 1'b1;
      end else if (serve_b || st_last) begin
        refill_b_q <= 1'b0;
      end
      load_valid_q <= serve_a || serve_b;
    end
  end

  always_ff @(posedge clk) begin
    if (cross_a) begin
      refill_a_word_q <= target_a[SLOT_W-1:0];
    end
    if (cross_b) begin
      refill_b_word_q <= target_b[SLOT_W-1:0];
    end
    if (serve_a || serve_b) begin
      load_b_q      <= !serve_a;
      load_slot_q   <= st_rl_q;
      load_parity_q <= serve_a ? refill_a_word_q[0] : refill_b_word_q[0];
    end
  end

  assign ram_en = fill_write || serve_a || serve_b;
  assign ram_we = fill_write;
  assign ram_addr = fill_write ? {tile_lane_fill.rl, tile_lane_fill.slot} :
      {st_rl_q, serve_a ? refill_a_word_q : refill_b_word_q};

  // Sixteen words fill a quarter of any 64-word macro, so we take the narrow
  // one to keep the unused bits and the area down.
  csd_ram_sp #(
      .WIDTH        ($bits(csd_lmatch_word_t)),
      .DEPTH        (2 * STRIP_WORDS),
      .SHALLOW_WIDTH(28)
  ) u_strip_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(tile_lane_fill.strip),
      .ram_rdata(ram_rdata)
  );

  // Pass issue, right-to-left first
  assign lr_pass_req = (lr_state_q == L_READY);
  assign rl_pass_req = (rl_state_q == R_READY) && rl_prior_done_q;
  assign pass_go = st_free && (lr_pass_req || rl_pass_req);
  assign pass_rl = rl_pass_req;

  always_comb begin
    pass_cfg = '0;
    pass_stream = '0;
    if (rl_pass_req) begin
      pass_cfg.rl = 1'b1;
      pass_cfg.split = rl_job_q.split;
      pass_cfg.span = rl_span_q;
      pass_cfg.base_a = rl_job_q.base_a;
      pass_cfg.base_b = rl_job_q.base_b;
      pass_cfg.range_first = rl_job_q.range_first;
      pass_cfg.range_last = rl_job_q.range_last;
      pass_cfg.legal_lo = rl_legal_lo_q;
      pass_cfg.legal_hi = rl_legal_hi_q;
      pass_cfg.prior = rl_prior_q;
      pass_stream.rl = 1'b1;
      pass_stream.split = rl_job_q.split;
      pass_stream.span = rl_span_q;
      pass_stream.off_a = rl_off_a_q;
      pass_stream.off_b = rl_off_b_q;
      pass_stream.off_ref = rl_off_ref_q;
    end else begin
      pass_cfg.rl = 1'b0;
      pass_cfg.split = lr_job_q.split;
      pass_cfg.span = lr_span_q;
      pass_cfg.base_a = lr_job_q.base_a;
      pass_cfg.base_b = lr_job_q.base_b;
      pass_cfg.range_first = lr_job_q.range_first;
      pass_cfg.range_last = lr_job_q.range_last;
      pass_cfg.legal_lo = lr_legal_lo_q;
      pass_cfg.legal_hi = lr_xo_q;
      pass_cfg.prior = lr_job_q.prior;
      pass_stream.rl = 1'b0;
      pass_stream.split = lr_job_q.split;
      pass_stream.span = lr_span_q;
      pass_stream.off_a = lr_off_a_q;
      pass_stream.off_b = lr_off_b_q;
      pass_stream.off_ref = lr_ref_q[2:0];
    end
  end

  // Stream generator
  assign st_ref_on = (st_t_q >= st_first_t_q);
  assign st_last   = st_on_q && (st_t_q == st_last_t_q);
  assign st_free   = !st_on_q || st_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_on_q <= 1'b0;
    end else if (pass_go) begin
      st_on_q <= 1'b1;
    end else if (st_last) begin
      st_on_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_go) begin
      st_rl_q <= pass_stream.rl;
      st_split_q <= pass_stream.split;
      st_t_q <= '0;
      st_first_t_q <= T_W'(pass_stream.span) - 1'b1;
      st_last_t_q <= T_W'(pass_stream.span) + T_W'(PASS_EXTRA - 1);
      st_index_a_q <= first_a(pass_stream.rl, pass_stream.off_a, pass_stream.span);
      st_index_b_q <= first_b(pass_stream.rl, pass_stream.off_b);
      if (pass_stream.rl) begin
        st_index_ref_q <= RCOL_W'(pass_stream.off_ref) + RCOL_W'(PASS_EXTRA);
      end else begin
        st_index_ref_q <= RCOL_W'(pass_stream.off_ref);
      end
    end else if (st_on_q) begin
      st_t_q <= st_t_q + 1'b1;
      st_index_a_q <= st_rl_q ? st_index_a_q - 1'b1 : st_index_a_q + 1'b1;
      st_index_b_q <= st_rl_q ? st_index_b_q - 1'b1 : st_index_b_q + 1'b1;
      if (st_ref_on) begin
        st_index_ref_q <= st_rl_q ? st_index_ref_q - 1'b1 : st_index_ref_q + 1'b1;
      end
    end
  end

  // Column read from the active buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_s1  <= 1'b0;
      col_ref_on_s1 <= 1'b0;
      col_first_s1  <= 1'b0;
      col_last_s1   <= 1'b0;
    end else begin
      col_valid_s1  <= st_on_q;
      col_ref_on_s1 <= st_on_q && st_ref_on;
      col_first_s1  <= st_on_q && (st_t_q == st_first_t_q);
      col_last_s1   <= st_last;
    end
  end

  always_ff @(posedge clk) begin
    if (st_on_q) begin
      col_split_s1 <= st_split_q;
      for (int r = 0; r < WIN_ROWS; r++) begin
        col_a_s1[r]   <= win_a_q[st_rl_q][st_index_a_q[3]][r][st_index_a_q[2:0]];
        col_b_s1[r]   <= win_b_q[st_rl_q][st_index_b_q[3]][r][st_index_b_q[2:0]];
        col_ref_s1[r] <= refbuf_q[st_rl_q][st_index_ref_q[RCOL_W-1:3]][r][st_index_ref_q[2:0]];
      end
    end
  end

  csd_lmatch_cells u_cells (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pass_start          (pass_go),
      .pass_cfg            (pass_cfg),
      .pass_alpha          (ctx.alpha),
      .pass_margin         (ctx.margin),
      .cells_half_setup    (cells_half_setup),
      .half_cells_cand_s8  (half_cells_cand_s8),
      .cells_half_test_s9  (cells_half_test_s9),
      .half_cells_close_s10(half_cells_close_s10),
      .cells_res_valid     (cells_res_valid),
      .cells_res_rl        (cells_res_rl),
      .cells_res_found     (cells_res_found),
      .cells_res_d         (cells_res_d),
      .cells_res_unique    (cells_res_unique)
  );

  assign lane_half_stream_s1 = '{
          valid: col_valid_s1,
          split: col_split_s1,
          col_a: col_a_s1,
          col_b: col_b_s1,
          refc: col_ref_s1,
          ref_on: col_ref_on_s1,
          first: col_first_s1,
          last: col_last_s1
      };

  // Prior and tile fields, read elsewhere
  logic unused_lane;
  assign unused_lane = ^{rl_job_q.prior, rl_job_q.span, ctx.tile_seq0, ctx.row_map,
                         tile_lane_fill.lane, fill_first_a[2:0], fill_first_b[2:0]};

endmodule
