// Local matcher
//
// Fine rows are matched one at a time, each block on the 4x4 grid searched left
// to right and then right to left by one of LANES lanes. A row starts when the
// global rows of its block-row and of the one above, its camera lines, its whole
// prior row and a free sparse slot are there and the row two back has left its
// result bank. A row leaves in column order once every block is done, while the
// next row's prior is fetched and its blocks are dispatched.

module csd_lmatch
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input csd_params_t                 csr_all_params     [PSETS],
    input logic                        in_all_sof_valid,
    input logic                        in_all_sof_frame,
    input logic           [PSET_W-1:0] in_all_sof_pset,
    input logic                        in_all_eof_valid,
    input csd_frame_end_t              in_all_eof,
    input logic                        lbuf_all_line_valid,
    input csd_line_seq_t               lbuf_all_line,

    // Global rows
    input logic          gmatch_lmatch_gres_valid,
    input csd_gres_row_t gmatch_lmatch_gres,

    // Luma tiles
    output logic            lmatch_lbuf_tile_req,
    output csd_ltile_addr_t lmatch_lbuf_tile_addr,
    input  logic            lbuf_lmatch_tile_gnt,
    input  logic            lbuf_lmatch_tile_rvalid,
    input  csd_ltile_t      lbuf_lmatch_tile,
    output csd_hold_t       lmatch_lbuf_hold,

    // Prior rows
    output logic                         lmatch_tstore_prior_req,
    output logic                         lmatch_tstore_prior_frame,
    output logic            [PSET_W-1:0] lmatch_tstore_prior_pset,
    output logic            [FROW_W-1:0] lmatch_tstore_prior_row,
    input  logic                         tstore_lmatch_prior_valid,
    input  csd_prior_beat_t              tstore_lmatch_prior,

    // Sparse rows
    input  csd_row_mark_t   dense_lmatch_free,
    output logic            lmatch_dense_sparse_valid,
    output csd_sparse_row_t lmatch_dense_sparse,
    output csd_evt_t        lmatch_csr_evt
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_CLEAR,
    C_RUN,
    C_DRAIN
  } ctrl_state_t;

  localparam int unsigned ROWLINE_W = FROW_W + 2;
  localparam int unsigned QCOUNT_W = $clog2(PSETS + 1);

  // Lines and ends of the frames in flight, per parameter set slot
  logic              [    PSETS-1:0][LSEQ_W-1:0] seq0_q;
  logic              [    PSETS-1:0]             seq0_ok_q;
  logic              [    PSETS-1:0][LINE_W-1:0] lines_q;
  logic              [    PSETS-1:0]             eof_q;
  logic              [    PSETS-1:0][LINE_W-1:0] eof_lines_q;
  logic              [   LSEQ_W-1:0]             next_seq_q;

  // Frames waiting, oldest first
  logic              [    PSETS-1:0]             wait_frame_q;
  logic              [    PSETS-1:0][PSET_W-1:0] wait_pset_q;
  logic              [ QCOUNT_W-1:0]             wait_count_q;
  logic              [    PSETS-1:0]             wait_frame_d;
  logic              [    PSETS-1:0][PSET_W-1:0] wait_pset_d;
  logic              [ QCOUNT_W-1:0]             wait_count_d;
  logic                                          head_short;
  logic                                          head_pop;

  // Frame and row control
  ctrl_state_t                                   state_q;
  logic                                          frame_q;
  logic              [   PSET_W-1:0]             pset_q;
  logic              [       XW-1:0]             width_q;
  logic signed       [ OFFSET_W-1:0]             offset_q;
  logic              [  ALPHA_W-1:0]             alpha_q;
  logic              [ MARGIN_W-1:0]             margin_q;
  logic              [   LINE_W-1:0]             height_q;
  logic              [     FB_W-1:0]             blocks_q;
  logic              [   FROW_W-1:0]             rows_q;
  logic              [   FROW_W-1:0]             rows_end;
  logic                                          dense_on_q;
  logic                                          dense_free;
  logic              [   FROW_W-1:0]             next_row_q;
  logic              [   FROW_W-1:0]             done_row_q;
  logic              [   FROW_W-1:0]             sent_row_q;
  logic                                          row_run_q;
  logic                                          sending_q;
  logic                                          row_bank_q;
  csd_lmatch_ctx_t                               ctx_q;
  csd_hold_t                                     hold_q;

  logic              [   LINE_W-1:0]             total_lines;
  logic              [   LINE_W-1:0]             last_line;
  logic                                          abort;
  logic                                          frame_go;
  logic                                          row_go;
  logic                                          row_free;
  logic                                          row_lines_ok;
  logic                                          row_gres_ok;
  logic                                          row_prior_ok;
  logic                                          send_go;
  logic                                          send_permit;
  logic                                          prior_go;
  logic                                          prior_lines_ok;
  logic                                          all_idle;
  logic              [ROWLINE_W-1:0]             row_first_line;
  logic              [ROWLINE_W-1:0]             tile_line_d;
  logic              [ROWLINE_W-1:0]             window_line_d        [WIN_ROWS];
  logic                                          row_started_q;

  // Unit wiring
  logic              [          3:0]             gres_done;
  logic              [          3:0]             gres_frame;
  logic              [          3:0][PSET_W-1:0] gres_pset;
  logic              [    PSETS-1:0][       1:0] gres_base;
  logic              [          3:0][BROW_W-1:0] gres_brow;
  logic              [          1:0]             gres_bank;
  logic              [          1:0]             gres_above_bank;
  logic                                          row_gres_above_ok;
  logic                                          disp_busy;
  logic                                          disp_cand_en;
  logic              [     FB_W-1:0]             disp_cand_col;
  csd_sparse_t                                   rowbuf_disp_cand;
  logic                                          rowbuf_disp_busy;
  logic                                          disp_prior_en;
  logic              [     FB_W-1:0]             disp_prior_col;
  csd_prior_t                                    prior_disp_sample;
  logic                                          prior_disp_busy;
  logic              [    LANES-1:0]             lane_free;
  logic              [    LANES-1:0]             lane_open;
  logic              [    LANES-1:0]             job_given_q;
  logic              [    LANES-1:0]             lane_idle;
  logic              [    LANES-1:0]             job_valid;
  csd_lmatch_job_t                               job;
  csd_lmatch_above_t                             job_above;
  logic              [    LANES-1:0]             lane_tile_req;
  csd_lmatch_fetch_t [    LANES-1:0]             lane_tile_fetch;
  logic              [    LANES-1:0]             tile_lane_ack;
  logic              [    LANES-1:0]             tile_lane_fill_valid;
  csd_lmatch_fill_t                              tile_lane_fill;
  logic                                          tile_idle;
  logic              [   LANE_W-1:0]             tile_owner;
  logic                                          tile_burst_end;
  logic              [    LANES-1:0]             lane_prior_req;
  logic              [     FB_W-1:0]             lane_prior_col       [   LANES];
  logic              [    LANES-1:0]             prior_lane_valid;
  csd_prior_t                                    prior_lane_sample;
  logic              [   FROW_W-1:0]             prior_next_row;
  logic              [          1:0]             prior_done;
  logic              [          1:0][FROW_W-1:0] prior_row;
  logic              [      LANES:0]             src_valid;
  csd_lmatch_res_t                               src_res              [ LANES+1];
  logic              [      LANES:0]             src_ack;
  logic                                          rowbuf_clear_busy;
  logic                                          rowbuf_row_done;
  logic                                          rowbuf_idle;
  logic                                          rowbuf_send_busy;

  function automatic logic [LINE_W-1:0] lines_needed(input logic [FROW_W-1:0] row,
                                                     input logic [LINE_W-1:0] total);
    logic [ROWLINE_W:0] need;
    need = (ROWLINE_W + 1)'({row, 2'b00}) + (ROWLINE_W + 1)'(WIN_ROWS);
    return (need > (ROWLINE_W + 1)'(total)) ? total : LINE_W'(need);
  endfunction

  // A frame of fewer than 16 lines has no complete block-row and gives us no row
  function automatic logic short_frame(input logic [PSET_W-1:0] pset);
    return eof_q[pset] && (eof_lines_q[pset] < LINE_W'(16));
  endfunction

  // Lines readable per frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq0_q <= '0;
      seq0_ok_q <= '0;
      lines_q <= '0;
      eof_q <= '0;
      eof_lines_q <= '0;
      next_seq_q <= '0;
    end else begin
      if (in_all_sof_valid) begin
        seq0_ok_q[in_all_sof_pset] <= 1'b0;
        lines_q[in_all_sof_pset] <= '0;
        eof_q[in_all_sof_pset] <= 1'b0;
      end
      if (lbuf_all_line_valid) begin
        seq0_q[lbuf_all_line.pset] <= lbuf_all_line.seq - LSEQ_W'(lbuf_all_line.line);
        seq0_ok_q[lbuf_all_line.pset] <= 1'b1;
        lines_q[lbuf_all_line.pset] <= lbuf_all_line.line + 1'b1;
        next_seq_q <= lbuf_all_line.seq + 1'b1;
      end
      if (in_all_eof_valid) begin
        eof_q[in_all_eof.pset] <= 1'b1;
        eof_lines_q[in_all_eof.pset] <= in_all_eof.lines;
      end
    end
  end

  // Frame queue
  // Every frame is matched, in input order. A frame that ended short is dropped
  // from the queue, and the next start of frame takes its place when it was the
  // last one queued, so a run of short frames holds one entry. A start of frame
  // also drops a waiting frame of its own slot, whose parameters are gone by then.
  // The slots of the entries therefore differ, and PSETS entries never overflow.
  assign head_short = short_frame(wait_pset_q[0]);
  assign head_pop   = (state_q == C_IDLE) && (wait_count_q != '0) && !in_all_sof_valid;
  assign frame_go   = head_pop && !head_short;

  // The new frame's slot differs from every other waiting one, so at most
  // PSETS - 1 entries are kept beside it and the entry index needs PSET_W bits.
  always_comb begin
    logic [QCOUNT_W-1:0] kept;
    logic [  PSET_W-1:0] tail;
    wait_frame_d = wait_frame_q;
    wait_pset_d = wait_pset_q;
    wait_count_d = wait_count_q;
    kept = '0;
    tail = '0;

    // Pop
    if (head_pop) begin
      for (int i = 0; i < PSETS - 1; i++) begin
        wait_frame_d[i] = wait_frame_q[i+1];
        wait_pset_d[i]  = wait_pset_q[i+1];
      end
      wait_count_d = wait_count_q - 1'b1;
    end

    // Push, after dropping the entry of the new frame's slot
    if (in_all_sof_valid) begin
      for (int i = 0; i < PSETS; i++) begin
        if ((QCOUNT_W'(i) < wait_count_d) && (wait_pset_d[i] != in_all_sof_pset)) begin
          wait_frame_d[PSET_W'(kept)] = wait_frame_d[i];
          wait_pset_d[PSET_W'(kept)] = wait_pset_d[i];
          kept = kept + 1'b1;
        end
      end
      tail = PSET_W'(kept - 1'b1);
      if ((kept != '0) && short_frame(wait_pset_d[tail])) begin
        kept = kept - 1'b1;
      end
      wait_frame_d[PSET_W'(kept)] = in_all_sof_frame;
      wait_pset_d[PSET_W'(kept)] = in_all_sof_pset;
      wait_count_d = kept + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_frame_q <= '0;
      wait_pset_q  <= '0;
      wait_count_q <= '0;
    end else begin
      wait_frame_q <= wait_frame_d;
      wait_pset_q  <= wait_pset_d;
      wait_count_q <= wait_count_d;
    end
  end

  // A start of frame in the slot still being matched means we are so far behind
  // that its parameters are gone
  assign abort = in_all_sof_valid && (in_all_sof_pset == pset_q)
              && ((state_q == C_CLEAR) || (state_q == C_RUN));
  // A lane's result counts until the row buffer acknowledges it
  assign all_idle = ((lane_idle & ~job_given_q) == '1)
                 && ((src_valid[LANES-1:0] & ~src_ack[LANES-1:0]) == '0) && tile_idle && rowbuf_idle
                 && !disp_busy && !rowbuf_send_busy;

  assign total_lines = eof_q[pset_q] ? eof_lines_q[pset_q] : height_q;
  assign last_line = total_lines - 1'b1;

  // A frame cut short ends after its last complete block-row. Later rows never
  // get a global row, so waiting for them would hold the unit in this frame.
  assign rows_end = eof_q[pset_q] ? FROW_W'({eof_lines_q[pset_q] >> 4, 2'b00}) : rows_q;

  // Free sparse slots
  // Until the first beat of this frame has left, a valid mark belongs to the frame
  // csd_dense is still finishing, which can have our parity. Our rows 0 and 1 go
  // only to the mark between frames, and from then on only to a valid mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dense_on_q <= 1'b0;
    end else if (frame_go) begin
      dense_on_q <= 1'b0;
    end else if (lmatch_dense_sparse_valid) begin
      dense_on_q <= 1'b1;
    end
  end

  assign dense_free = dense_on_q ? (dense_lmatch_free.valid && (dense_lmatch_free.frame == frame_q))
                                 : !dense_lmatch_free.valid;

  // Row start conditions
  assign row_free = dense_free && (next_row_q < dense_lmatch_free.row);
  assign row_lines_ok = seq0_ok_q[pset_q] && (lines_q[pset_q] >= lines_needed(
      next_row_q, total_lines
  ));
  // Global row banks
  assign gres_bank = gres_base[pset_q] + next_row_q[3:2];
  assign gres_above_bank = gres_bank - 2'd1;
  assign row_gres_above_ok = ((next_row_q >> 2) == '0)
      || (gres_done[gres_above_bank] && (gres_frame[gres_above_bank] == frame_q)
          && (gres_pset[gres_above_bank] == pset_q)
          && (gres_brow[gres_above_bank] == BROW_W'((next_row_q >> 2) - 1'b1)));
  assign row_gres_ok = gres_done[gres_bank] && (gres_frame[gres_bank] == frame_q)
                    && (gres_pset[gres_bank] == pset_q)
                    && (gres_brow[gres_bank] == BROW_W'(next_row_q >> 2)) && row_gres_above_ok;
  assign row_prior_ok = prior_done[next_row_q[0]] && (prior_row[next_row_q[0]] == next_row_q);
  assign row_go = (state_q == C_RUN) && !abort && !row_run_q && (next_row_q < rows_end)
               && (FROW_W'(next_row_q - sent_row_q) <= FROW_W'(1)) && !disp_busy
               && row_free && row_lines_ok && row_gres_ok && row_prior_ok;

  assign send_permit = dense_free && (sent_row_q < dense_lmatch_free.row) && !abort;
  assign send_go = (state_q == C_RUN) && !abort && !sending_q && (sent_row_q < done_row_q)
                && send_permit;

  assign prior_lines_ok = seq0_ok_q[pset_q] && (lines_q[pset_q] >= lines_needed(
      prior_next_row, total_lines
  ));
  assign prior_go = (state_q == C_RUN) && !abort && (prior_next_row < rows_end)
                 && (prior_next_row <= next_row_q) && prior_lines_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= C_IDLE;
      frame_q <= 1'b0;
      pset_q <= '0;
      width_q <= '0;
      offset_q <= '0;
      alpha_q <= '0;
      margin_q <= '0;
      height_q <= '0;
      blocks_q <= '0;
      rows_q <= '0;
      next_row_q <= '0;
      done_row_q <= '0;
      sent_row_q <= '0;
      row_run_q <= 1'b0;
      sending_q <= 1'b0;
      row_bank_q <= 1'b0;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (frame_go) begin
            state_q <= C_CLEAR;
            frame_q <= wait_frame_q[0];
            pset_q <= wait_pset_q[0];
            width_q <= csr_all_params[wait_pset_q[0]].width;
            offset_q <= csr_all_params[wait_pset_q[0]].offset;
            alpha_q <= csr_all_params[wait_pset_q[0]].alpha_l;
            margin_q <= csr_all_params[wait_pset_q[0]].margin_l;
            height_q <= csr_all_params[wait_pset_q[0]].height;
            blocks_q <= FB_W'(csr_all_params[wait_pset_q[0]].width >> 2);
            rows_q <= FROW_W'(csr_all_params[wait_pset_q[0]].height >> 2);
            next_row_q <= '0;
            done_row_q <= '0;
            sent_row_q <= '0;
            row_run_q <= 1'b0;
            sending_q <= 1'b0;
          end
        end
        C_CLEAR: begin
          if (abort) begin
            state_q <= C_DRAIN;
          end else if (!rowbuf_clear_busy) begin
            state_q <= C_RUN;
          end
        end
        C_RUN: begin
          if (abort) begin
            state_q <= C_DRAIN;
          end else if (sent_row_q >= rows_end) begin
            state_q <= C_IDLE;
          end
        end
        C_DRAIN: begin
          if (all_idle) begin
            state_q <= C_IDLE;
          end
        end
        default: state_q <= C_IDLE;
      endcase

      if (row_go) begin
        next_row_q <= next_row_q + 1'b1;
        row_run_q  <= 1'b1;
        row_bank_q <= next_row_q[0];
      end else if (row_run_q && rowbuf_row_done && !disp_busy) begin
        row_run_q  <= 1'b0;
        done_row_q <= done_row_q + 1'b1;
      end

      if (send_go) begin
        sending_q <= 1'b1;
      end else if (sending_q && !rowbuf_send_busy) begin
        sending_q  <= 1'b0;
        sent_row_q <= sent_row_q + 1'b1;
      end
    end
  end

  // Row context
  assign row_first_line = ROWLINE_W'({next_row_q, 2'b00});

  always_comb begin
    tile_line_d = (row_first_line > ROWLINE_W'(last_line)) ? ROWLINE_W'(last_line) : row_first_line;
    for (int r = 0; r < WIN_ROWS; r++) begin
      window_line_d[r] = row_first_line + ROWLINE_W'(r);
      if (window_line_d[r] > ROWLINE_W'(last_line)) begin
        window_line_d[r] = ROWLINE_W'(last_line);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else begin
      ctx_q.width  <= width_q;
      ctx_q.offset <= offset_q;
      ctx_q.alpha  <= alpha_q;
      ctx_q.margin <= margin_q;
      if (row_go) begin
        ctx_q.tile_seq0 <= seq0_q[pset_q] + LSEQ_W'(tile_line_d);
        for (int r = 0; r < WIN_ROWS; r++) begin
          ctx_q.row_map[r] <= RROW_W'(window_line_d[r] - tile_line_d);
        end
      end
    end
  end

  // Hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      row_started_q <= 1'b0;
    end else begin
      hold_q.valid <= 1'b1;
      if (frame_go) begin
        row_started_q <= 1'b0;
      end else if (row_go) begin
        row_started_q <= 1'b1;
      end
      if ((state_q != C_IDLE) && row_started_q) begin
        hold_q.seq <= ctx_q.tile_seq0;
      end else if ((state_q != C_IDLE) && seq0_ok_q[pset_q]) begin
        hold_q.seq <= seq0_q[pset_q];
      end else if ((state_q == C_IDLE) && (wait_count_q != '0) && seq0_ok_q[wait_pset_q[0]]) begin
        hold_q.seq <= seq0_q[wait_pset_q[0]];
      end else begin
        hold_q.seq <= next_seq_q;
      end
    end
  end

  assign lmatch_lbuf_hold = hold_q;

  csd_lmatch_prior u_prior (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_prior_start         (frame_go),
      .ctrl_prior_frame         (frame_q),
      .ctrl_prior_pset          (pset_q),
      .ctrl_prior_go            (prior_go),
      .ctrl_prior_bank          (row_bank_q),
      .prior_ctrl_next_row      (prior_next_row),
      .prior_ctrl_done          (prior_done),
      .prior_ctrl_row           (prior_row),
      .lmatch_tstore_prior_req  (lmatch_tstore_prior_req),
      .lmatch_tstore_prior_frame(lmatch_tstore_prior_frame),
      .lmatch_tstore_prior_pset (lmatch_tstore_prior_pset),
      .lmatch_tstore_prior_row  (lmatch_tstore_prior_row),
      .tstore_lmatch_prior_valid(tstore_lmatch_prior_valid),
      .tstore_lmatch_prior      (tstore_lmatch_prior),
      .disp_prior_en            (disp_prior_en),
      .disp_prior_col           (disp_prior_col),
      .prior_disp_sample        (prior_disp_sample),
      .prior_disp_busy          (prior_disp_busy),
      .lane_prior_req           (lane_prior_req),
      .lane_prior_col           (lane_prior_col),
      .prior_lane_valid         (prior_lane_valid),
      .prior_lane_sample        (prior_lane_sample)
  );

  // A lane takes a job valid into a register, so its free flag and its idle
  // flag still show the slot empty in the cycle after the hand-off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_given_q <= '0;
    end else begin
      job_given_q <= job_valid;
    end
  end

  assign lane_open = lane_free & ~job_given_q;

  csd_lmatch_disp u_disp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .in_all_sof_valid        (in_all_sof_valid),
      .in_all_sof_frame        (in_all_sof_frame),
      .in_all_sof_pset         (in_all_sof_pset),
      .gmatch_lmatch_gres_valid(gmatch_lmatch_gres_valid),
      .gmatch_lmatch_gres      (gmatch_lmatch_gres),
      .disp_ctrl_gres_done     (gres_done),
      .disp_ctrl_gres_frame    (gres_frame),
      .disp_ctrl_gres_pset     (gres_pset),
      .disp_ctrl_gres_base     (gres_base),
      .disp_ctrl_gres_brow     (gres_brow),
      .ctrl_row_start          (row_go),
      .ctrl_row                (next_row_q),
      .ctrl_bank               (gres_bank),
      .ctrl_blocks             (blocks_q),
      .ctx                     (ctx_q),
      .ctrl_abort              (abort || (state_q == C_DRAIN)),
      .disp_ctrl_busy          (disp_busy),
      .disp_cand_en            (disp_cand_en),
      .disp_cand_col           (disp_cand_col),
      .rowbuf_disp_cand        (rowbuf_disp_cand),
      .rowbuf_disp_busy        (rowbuf_disp_busy),
      .disp_prior_en           (disp_prior_en),
      .disp_prior_col          (disp_prior_col),
      .prior_disp_sample       (prior_disp_sample),
      .prior_disp_busy         (prior_disp_busy),
      .lane_disp_free          (lane_open),
      .disp_lane_job_valid     (job_valid),
      .disp_lane_job           (job),
      .disp_rowbuf_above       (job_above),
      .disp_rowbuf_valid       (src_valid[LANES]),
      .disp_rowbuf_res         (src_res[LANES]),
      .rowbuf_disp_ack         (src_ack[LANES])
  );

  csd_lmatch_tile u_tile (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctx                    (ctx_q),
      .lane_tile_req          (lane_tile_req),
      .lane_tile_fetch        (lane_tile_fetch),
      .tile_lane_ack          (tile_lane_ack),
      .tile_lane_fill_valid   (tile_lane_fill_valid),
      .tile_lane_fill         (tile_lane_fill),
      .lmatch_lbuf_tile_req   (lmatch_lbuf_tile_req),
      .lmatch_lbuf_tile_addr  (lmatch_lbuf_tile_addr),
      .lbuf_lmatch_tile_gnt   (lbuf_lmatch_tile_gnt),
      .lbuf_lmatch_tile_rvalid(lbuf_lmatch_tile_rvalid),
      .lbuf_lmatch_tile       (lbuf_lmatch_tile),
      .tile_ctrl_idle         (tile_idle),
      .tile_burst_owner       (tile_owner),
      .tile_burst_end         (tile_burst_end)
  );

  // Lanes and cell halves
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    csd_lmatch_setup_t        half_setup;
    csd_lmatch_stream_t       half_stream_s1;
    csd_lmatch_cand_t   [1:0] half_cand_s8;
    csd_lmatch_test_t         half_test_s9;
    logic               [1:0] half_close_s10;
    csd_lmatch_col_t          half_col_s2    [3];

    csd_lmatch_lane u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctx                 (ctx_q),
        .disp_lane_job_valid (job_valid[lane]),
        .disp_lane_job       (job),
        .lane_disp_free      (lane_free[lane]),
        .lane_ctrl_idle      (lane_idle[lane]),
        .lane_tile_req       (lane_tile_req[lane]),
        .lane_tile_fetch     (lane_tile_fetch[lane]),
        .tile_lane_ack       (tile_lane_ack[lane]),
        .tile_lane_fill_valid(tile_lane_fill_valid[lane]),
        .tile_lane_fill      (tile_lane_fill),
        .lane_prior_req      (lane_prior_req[lane]),
        .lane_prior_col      (lane_prior_col[lane]),
        .prior_lane_valid    (prior_lane_valid[lane]),
        .prior_lane_sample   (prior_lane_sample),
        .lane_rowbuf_valid   (src_valid[lane]),
        .lane_rowbuf_res     (src_res[lane]),
        .rowbuf_lane_ack     (src_ack[lane]),
        .cells_half_setup    (half_setup),
        .lane_half_stream_s1 (half_stream_s1),
        .half_cells_cand_s8  (half_cand_s8),
        .cells_half_test_s9  (half_test_s9),
        .half_cells_close_s10(half_close_s10)
    );

    // The search chain enters the lower half from stream a
    assign half_col_s2[0] = '0;

    for (genvar half = 0; half < 2; half++) begin : g_half
      localparam int unsigned LO = half * HALF_CELLS;

      csd_lmatch_half u_half (
          .clk                 (clk),
          .rst_n               (rst_n),
          .cells_half_upper    (1'(half)),
          .cells_half_legal    (half_setup.legal[LO+:HALF_CELLS]),
          .cells_half_range    (half_setup.range[LO+:HALF_CELLS]),
          .cells_half_pen      (half_setup.pen[LO+:HALF_CELLS]),
          .cells_half_rl       (half_setup.rl),
          .cells_half_split    (half_setup.split),
          .cells_half_base_a   (half_setup.base_a),
          .cells_half_base_b   (half_setup.base_b),
          .cells_half_margin   (half_setup.margin),
          .stream_valid_s1     (half_stream_s1.valid),
          .stream_split_s1     (half_stream_s1.split),
          .stream_col_a_s1     (half_stream_s1.col_a),
          .stream_col_b_s1     (half_stream_s1.col_b),
          .stream_ref_s1       (half_stream_s1.refc),
          .stream_ref_on_s1    (half_stream_s1.ref_on),
          .stream_first_s1     (half_stream_s1.first),
          .stream_last_s1      (half_stream_s1.last),
          .below_half_col_s2   (half_col_s2[half]),
          .half_above_col_s2   (half_col_s2[half+1]),
          .half_cells_valid_s8 (half_cand_s8[half].valid),
          .half_cells_ok_s8    (half_cand_s8[half].ok),
          .half_cells_cost_s8  (half_cand_s8[half].cost),
          .half_cells_sad_s8   (half_cand_s8[half].sad),
          .half_cells_index_s8 (half_cand_s8[half].index),
          .half_cells_rl_s8    (half_cand_s8[half].rl),
          .half_cells_split_s8 (half_cand_s8[half].split),
          .half_cells_base_a_s8(half_cand_s8[half].base_a),
          .half_cells_base_b_s8(half_cand_s8[half].base_b),
          .half_cells_margin_s8(half_cand_s8[half].margin),
          .cells_half_test_s9  (half_test_s9.test),
          .cells_half_win_s9   (half_test_s9.win),
          .cells_half_thr_s9   (half_test_s9.thr),
          .cells_half_split_s9 (half_test_s9.split),
          .half_cells_close_s10(half_close_s10[half])
      );
    end

    // The upper half's chain output has no reader
    logic unused_chain;
    assign unused_chain = ^half_col_s2[2];
  end

  csd_lmatch_rowbuf u_rowbuf (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_frame               (frame_q),
      .ctrl_pset                (pset_q),
      .ctrl_blocks              (blocks_q),
      .ctrl_clear_start         (frame_go),
      .ctrl_row_start           (row_go),
      .ctrl_row_bank            (next_row_q[0]),
      .ctrl_abort               (abort || (state_q == C_DRAIN)),
      .rowbuf_ctrl_clear_busy   (rowbuf_clear_busy),
      .rowbuf_ctrl_row_done     (rowbuf_row_done),
      .rowbuf_ctrl_idle         (rowbuf_idle),
      .disp_lane_job_valid      (job_valid),
      .disp_rowbuf_above        (job_above),
      .src_rowbuf_valid         (src_valid),
      .src_rowbuf_res           (src_res),
      .rowbuf_src_ack           (src_ack),
      .disp_cand_en             (disp_cand_en),
      .disp_cand_col            (disp_cand_col),
      .rowbuf_disp_cand         (rowbuf_disp_cand),
      .rowbuf_disp_busy         (rowbuf_disp_busy),
      .ctrl_send_start          (send_go),
      .ctrl_send_row            (sent_row_q),
      .ctrl_send_permit         (send_permit),
      .rowbuf_ctrl_send_busy    (rowbuf_send_busy),
      .lmatch_dense_sparse_valid(lmatch_dense_sparse_valid),
      .lmatch_dense_sparse      (lmatch_dense_sparse),
      .lmatch_csr_evt           (lmatch_csr_evt)
  );

  // Frame quality, line timestamps and metadata flags are for other units
  logic unused_top;
  assign unused_top = ^{in_all_eof.frame, in_all_eof.bad, lbuf_all_line.frame};

endmodule
