// Eye generators: two renderers sharing the line queue, holds and events.
// Line metadata is popped from csd_lbuf into a small queue that both eyes read
// with their own pointers, and an entry retires once its line has left or been
// dropped on both eyes. A check pointer walks the queue by deadline and drops the
// rest of a frame on an eye that has fallen outside its window. The holds given to
// csd_lbuf and csd_path are those of whichever eye is further behind.

module csd_synth
  import csd_pkg::*;
  import csd_synth_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] in_all_now,

    // Line metadata
    input  logic           lbuf_synth_meta_valid,
    input  csd_line_meta_t lbuf_synth_meta,
    output logic           synth_lbuf_meta_pop,

    // Camera words
    output logic           [EYES-1:0][CAMS-1:0] synth_lbuf_rd_req,
    output csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] synth_lbuf_rd_addr,
    input  logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_gnt,
    input  logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_rvalid,
    input  csd_ycword_t    [EYES-1:0][CAMS-1:0] lbuf_synth_rd_data,
    input  logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_miss,
    output csd_hold_t                           synth_lbuf_hold,

    // Line paths
    output logic           [EYES-1:0] synth_path_rd_en,
    output csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    input  csd_path_data_t [EYES-1:0] path_synth_rd_data,
    input  csd_path_mark_t            path_synth_avail,
    input  csd_path_mark_t            path_synth_next,
    output csd_path_mark_t            synth_path_hold,

    // Left eye
    output logic        eye0_tvalid,
    input  logic        eye0_tready,
    output logic [23:0] eye0_tdata,
    output logic [ 1:0] eye0_tuser,
    output logic        eye0_tlast,

    // Right eye
    output logic        eye1_tvalid,
    input  logic        eye1_tready,
    output logic [23:0] eye1_tdata,
    output logic [ 1:0] eye1_tuser,
    output logic        eye1_tlast,

    output csd_evt_t synth_csr_evt
);

  localparam int unsigned QA_W = $clog2(LINEQ_DEPTH);
  localparam int unsigned QP_W = QA_W + 1;

  // Line queue
  csd_line_meta_t                                queue_meta_q    [LINEQ_DEPTH];
  logic            [LINEQ_DEPTH-1:0]             queue_late_q;
  logic            [       QP_W-1:0]             wr_ptr_q;
  logic            [       QP_W-1:0]             rt_ptr_q;
  logic            [       QP_W-1:0]             ctl_ptr_q       [       EYES];
  logic            [       QP_W-1:0]             done_ptr_q      [       EYES];
  logic                                          push;
  logic                                          meta_pop_q;
  logic                                          retire;
  logic                                          seen_q;
  logic                                          rt_frame;
  logic                                          rt_last;
  csd_synth_need_t                               init_need;
  logic            [     BACK_W-1:0]             queue_back_q    [LINEQ_DEPTH];
  logic            [     BACK_W-1:0]             push_back;
  logic            [     LINE_W-1:0]             push_line_q;
  logic            [      NUM_W-1:0]             queue_num_q     [LINEQ_DEPTH];
  logic            [      NUM_W-1:0]             push_num;
  logic            [      NUM_W-1:0]             last_num_q;
  logic            [     LINE_W-1:0]             line_count;
  logic            [     BACK_W-1:0]             line_count_tail;

  // Eye links
  logic            [       EYES-1:0]             eye_valid;
  csd_line_meta_t  [       EYES-1:0]             eye_meta;
  logic            [       EYES-1:0][ NUM_W-1:0] ctl_num;
  logic            [       EYES-1:0]             eye_take;
  logic            [       EYES-1:0]             eye_late;
  logic            [       EYES-1:0]             eye_line_done;
  logic            [       EYES-1:0]             eye_tvalid;
  logic            [       EYES-1:0]             eye_tready;
  logic            [       EYES-1:0][      23:0] eye_tdata;
  logic            [       EYES-1:0][       1:0] eye_tuser;
  logic            [       EYES-1:0]             eye_tlast;
  // Line width, checker only
  // verilator lint_off UNUSEDSIGNAL
  logic            [       EYES-1:0][    XW-1:0] eye_width;
  // verilator lint_on UNUSEDSIGNAL
  csd_synth_need_t [       EYES-1:0]             path_need;
  logic            [       EYES-1:0][LSEQ_W-1:0] lbuf_seq;
  logic            [       EYES-1:0][       2:0] eye_lost;
  logic            [       EYES-1:0]             eye_tail;

  // Window check
  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_RELEASE,
    CHK_DEADLINE,
    CHK_PICK,
    CHK_SETTLE,
    CHK_WAIT
  } chk_state_e;

  chk_state_e                   chk_state_q;
  chk_state_e                   chk_state_d;
  logic            [  QP_W-1:0] chk_ptr_q;
  logic            [LSEQ_W-1:0] chk_seq_q;
  logic            [  TS_W-1:0] chk_ts_q;
  logic            [BACK_W-1:0] chk_back_q;
  logic            [ DLY_W-1:0] chk_delay_q;
  logic            [  TS_W-1:0] chk_ahead_q;
  logic            [  TS_W-1:0] chk_release_q;
  logic            [  TS_W-1:0] chk_deadline_q;
  logic            [  QP_W-1:0] chk_need_ptr_q;
  logic            [  QP_W-1:0] chk_need_age;
  logic                         chk_need_live_q;
  logic            [  TS_W-1:0] chk_need_due_q;
  logic            [  TS_W-1:0] chk_due_diff;
  logic            [  TS_W-1:0] chk_time_q;
  logic            [  TS_W-1:0] chk_diff;
  logic                         chk_dead_q;
  logic                         chk_fire;
  logic                         chk_skip;
  logic            [LSEQ_W-1:0] chk_need_seq;
  logic            [  EYES-1:0] chk_out;
  logic            [  TS_W-1:0] chk_early_diff;
  logic                         chk_early_q;
  logic            [  EYES-1:0] chk_tail_q;
  logic                         chk_now_q;
  logic                         chk_next_q;

  // Drops
  logic            [  EYES-1:0] drop_q;
  logic            [  EYES-1:0] drop_start;
  logic            [  EYES-1:0] abort_q;
  logic            [  EYES-1:0] abort_late_q;
  logic            [  EYES-1:0] passed_q;
  logic            [  QP_W-1:0] drop_ptr_q      [    EYES];
  logic            [  EYES-1:0] skip;
  logic            [  EYES-1:0] skip_end;
  logic            [  QP_W-1:0] ctl_next        [    EYES];
  logic            [  QP_W-1:0] done_now        [    EYES];
  csd_line_meta_t  [  EYES-1:0] ctl_meta;
  csd_synth_need_t [  EYES-1:0] take_need_q;
  logic            [LSEQ_W-1:0] tail_seq_q      [    EYES];
  logic            [  EYES-1:0] tail_was_q;
  logic            [  EYES-1:0] tail_gone_q;
  logic            [LSEQ_W-1:0] tail_gone_seq_q [    EYES];
  logic            [  TS_W-1:0] tail_end_q      [    EYES];
  logic            [OWED_W-1:0] owed_q          [    EYES];
  logic            [  EYES-1:0] owed_pay;
  logic                         zero_found;
  logic            [  QP_W-1:0] zero_ptr;
  logic                         zero_found_q;
  logic            [  QP_W-1:0] zero_ptr_q;
  logic            [  EYES-1:0] rewind;
  logic            [  EYES-1:0] rewind_q;
  logic            [  EYES-1:0] take_count;
  logic            [       2:0] rewind_cnt_q    [    EYES];
  logic            [       2:0] refund_q        [    EYES];

  // Holds
  logic            [LSEQ_W-1:0] path_diff;
  logic            [LSEQ_W-1:0] lbuf_diff;
  logic                         hold_init_q;
  logic                         hold_eyes_q;
  csd_synth_need_t              init_need_q;
  logic            [LINE_W-1:0] path_old_line;
  logic            [ NUM_W-1:0] path_old_num;
  logic            [LSEQ_W-1:0] path_old_seq;
  logic            [ NUM_W-1:0] hold_step;
  logic            [LSEQ_W-1:0] hold_back;
  logic            [ NUM_W-1:0] hold_num_q;
  logic            [LSEQ_W-1:0] hold_seq_q;
  logic                         hold_exact_q;
  logic                         frame_par_q     [2**NUM_W];
  logic            [ NUM_W-1:0] step_num;
  logic            [ NUM_W-1:0] step_left;
  logic            [LSEQ_W-1:0] lbuf_old_seq;
  csd_path_mark_t               path_hold_q;
  csd_hold_t                    lbuf_hold_q;
  csd_evt_t                     evt_q;

  // Queue fill and retire
  // Metadata pops leave from a register. The head still shows the entry taken
  // in the cycle of the pop, so no line is taken then.
  assign push = lbuf_synth_meta_valid && !meta_pop_q
             && ((wr_ptr_q - rt_ptr_q) != QP_W'(LINEQ_DEPTH));
  assign synth_lbuf_meta_pop = meta_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_pop_q <= 1'b0;
    end else begin
      meta_pop_q <= push;
    end
  end

  assign retire   = (rt_ptr_q != done_ptr_q[0]) && (rt_ptr_q != done_ptr_q[1]);
  assign rt_frame = queue_meta_q[rt_ptr_q[QA_W-1:0]].frame;
  assign rt_last  = queue_meta_q[rt_ptr_q[QA_W-1:0]].last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rt_ptr_q <= '0;
      seen_q <= 1'b0;
      queue_late_q <= '0;
      for (int e = 0; e < EYES; e++) begin
        ctl_ptr_q[e]  <= '0;
        done_ptr_q[e] <= '0;
      end
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        seen_q   <= 1'b1;
      end
      if (retire) begin
        rt_ptr_q <= rt_ptr_q + 1'b1;
      end
      for (int e = 0; e < EYES; e++) begin
        ctl_ptr_q[e]  <= rewind[e] ? zero_ptr_q : ctl_next[e];
        done_ptr_q[e] <= done_now[e];
      end
      for (int i = 0; i < LINEQ_DEPTH; i++) begin
        if (push && (wr_ptr_q[QA_W-1:0] == QA_W'(i))) begin
          queue_late_q[i] <= 1'b0;
        end else if ((eye_late[0] && !rewind_q[0] && (ctl_ptr_q[0][QA_W-1:0] == QA_W'(i)))
                  || (eye_late[1] && !rewind_q[1] && (ctl_ptr_q[1][QA_W-1:0] == QA_W'(i)))) begin
          queue_late_q[i] <= 1'b1;
        end
      end
    end
  end

  // A frame closed early has no line marked last, because csd_in learns of the
  // cut only from the next start of frame. The line queued before the next
  // frame's line 0 then ends the frame, and frame_done comes when it retires, or
  // at once when it has retired already. While it is still queued and the next
  // frame has the other parity, we also mark it last, so both eyes move their
  // path hold on to the new frame.
  logic [LINEQ_DEPTH-1:0] queue_cut_q;
  logic [       QA_W-1:0] prev_slot;
  logic                   prev_live;
  logic                   cut;
  logic                   cut_mark;
  logic                   cut_done_now;
  logic                   rt_cut;

  assign prev_slot = wr_ptr_q[QA_W-1:0] - 1'b1;
  assign prev_live = (wr_ptr_q != rt_ptr_q) && !(retire && (rt_ptr_q + 1'b1 == wr_ptr_q));
  assign cut = push && seen_q && (lbuf_synth_meta.line == '0) && !queue_meta_q[prev_slot].last;
  assign cut_mark = cut && prev_live && (queue_meta_q[prev_slot].frame != lbuf_synth_meta.frame);
  assign cut_done_now = cut && !prev_live;
  assign rt_cut = queue_cut_q[rt_ptr_q[QA_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_cut_q <= '0;
    end else begin
      if (push) begin
        queue_cut_q[wr_ptr_q[QA_W-1:0]] <= 1'b0;
      end
      if (cut && prev_live) begin
        queue_cut_q[prev_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_meta_q[wr_ptr_q[QA_W-1:0]] <= lbuf_synth_meta;
      queue_back_q[wr_ptr_q[QA_W-1:0]] <= push_back;
      queue_num_q[wr_ptr_q[QA_W-1:0]]  <= push_num;
    end
    if (push && (!seen_q || (lbuf_synth_meta.line == '0))) begin
      frame_par_q[push_num] <= lbuf_synth_meta.frame;
    end
    if (cut_mark) begin
      queue_meta_q[prev_slot].last <= 1'b1;
    end
  end

  // Window of each line
  // It is the number of lines back to the last one that must be finished when the
  // line is checked, and 0 means no check. Before the first frame there are fewer
  // lines than the count, so no eye is found outside.
  assign line_count = push_line_q + 1'b1;
  assign line_count_tail = (line_count < LINE_W'(3)) ? BACK_W'(line_count)
                                                     : BACK_W'(2'(line_count[1:0] + 2'd1)) + 1'b1;

  always_comb begin
    if (lbuf_synth_meta.line == '0) begin
      push_back = line_count_tail + 1'b1;
    end else if (lbuf_synth_meta.line == LINE_W'(2)) begin
      push_back = BACK_W'(3);
    end else if (lbuf_synth_meta.line[1:0] == 2'b10) begin
      push_back = BACK_W'(5);
    end else begin
      push_back = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_line_q <= '0;
      last_num_q  <= '0;
    end else if (push) begin
      push_line_q <= lbuf_synth_meta.line;
      last_num_q  <= push_num;
    end
  end

  // Frame numbers
  // Each line 0 starts a new frame, so these numbers count the frames that have
  // lines, as csd_path counts those of the hold. A frame without lines (closed
  // at a line start) takes no number, and the frames on either side of it then
  // have the same parity, so the parity of every numbered frame is kept.
  assign push_num = seen_q ? last_num_q + NUM_W'(lbuf_synth_meta.line == '0) : '0;

  // Due time of each line
  // A line is due until a ready sink takes its last beat. That is its release
  // time plus W - 1, or W cycles after the line before is due when it starts
  // later, as a line 0 does that enters less than W cycles after a line cut by
  // tuser[0]. A frame of one line cut this way can follow another, so the wait
  // builds up from line to line. The three steps fit between two pushes, and
  // due_live_q keeps a due time that has passed from being mistaken for a later
  // one once the time wraps.
  logic            due_s1_q;
  logic            due_s2_q;
  logic [QA_W-1:0] due_slot_s1_q;
  logic [QA_W-1:0] due_slot_s2_q;
  logic [TS_W-1:0] due_rel_s1_q;
  logic [  XW-1:0] due_width_s1_q;
  logic [TS_W-1:0] due_own_s2_q;
  logic [TS_W-1:0] due_chain_s2_q;
  logic [TS_W-1:0] due_diff;
  logic [TS_W-1:0] due_pick;
  logic [TS_W-1:0] due_left;
  logic [TS_W-1:0] last_due_q;
  logic            due_live_q;
  logic [TS_W-1:0] queue_due_q    [LINEQ_DEPTH];

  assign due_diff = due_own_s2_q - due_chain_s2_q;
  assign due_pick = (due_live_q && due_diff[TS_W-1]) ? due_chain_s2_q : due_own_s2_q;
  assign due_left = last_due_q - in_all_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_s1_q   <= 1'b0;
      due_s2_q   <= 1'b0;
      due_live_q <= 1'b0;
      last_due_q <= '0;
    end else begin
      due_s1_q   <= push;
      due_s2_q   <= due_s1_q;
      due_live_q <= !due_left[TS_W-1];
      if (due_s2_q) begin
        last_due_q <= due_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      due_slot_s1_q  <= wr_ptr_q[QA_W-1:0];
      due_rel_s1_q   <= lbuf_synth_meta.ts + TS_W'(lbuf_synth_meta.set.out_delay);
      due_width_s1_q <= lbuf_synth_meta.set.width;
    end
    if (due_s1_q) begin
      due_slot_s2_q  <= due_slot_s1_q;
      due_own_s2_q   <= due_rel_s1_q + TS_W'(due_width_s1_q) - 1'b1;
      due_chain_s2_q <= last_due_q + TS_W'(due_width_s1_q);
    end
    if (due_s2_q) begin
      queue_due_q[due_slot_s2_q] <= due_pick;
    end
  end

  // First line after reset
  assign init_need = '{
          valid: 1'b1,
          seq: lbuf_synth_meta.seq,
          frame: lbuf_synth_meta.frame,
          num: push_num,
          line: lbuf_synth_meta.line
      };

  // Eyes
  for (genvar e = 0; e < EYES; e++) begin : g_eye
    assign ctl_meta[e]  = queue_meta_q[ctl_ptr_q[e][QA_W-1:0]];
    assign ctl_num[e]   = queue_num_q[ctl_ptr_q[e][QA_W-1:0]];
    assign eye_valid[e] = (ctl_ptr_q[e] != wr_ptr_q) && !drop_q[e];
    assign eye_meta[e]  = ctl_meta[e];

    csd_synth_eye u_eye (
        .clk                (clk),
        .rst_n              (rst_n),
        .synth_eye_index    (1'(e)),
        .in_all_now         (in_all_now),
        .queue_eye_valid    (eye_valid[e]),
        .queue_eye_meta     (eye_meta[e]),
        .queue_eye_num      (ctl_num[e]),
        .eye_queue_take     (eye_take[e]),
        .eye_queue_late     (eye_late[e]),
        .queue_eye_drop     (drop_q[e]),
        .queue_eye_abort    (abort_q[e]),
        .queue_eye_need     (take_need_q[e]),
        .queue_eye_chk_now  (chk_now_q),
        .queue_eye_chk_next (chk_next_q),
        .queue_eye_chk_seq  (chk_need_seq),
        .eye_queue_lost     (eye_lost[e]),
        .eye_queue_tail     (eye_tail[e]),
        .eye_lbuf_rd_req    (synth_lbuf_rd_req[e]),
        .eye_lbuf_rd_addr   (synth_lbuf_rd_addr[e]),
        .lbuf_eye_rd_gnt    (lbuf_synth_rd_gnt[e]),
        .lbuf_eye_rd_rvalid (lbuf_synth_rd_rvalid[e]),
        .lbuf_eye_rd_data   (lbuf_synth_rd_data[e]),
        .lbuf_eye_rd_miss   (lbuf_synth_rd_miss[e]),
        .eye_path_rd_en     (synth_path_rd_en[e]),
        .eye_path_rd_addr   (synth_path_rd_addr[e]),
        .path_eye_rd_data   (path_synth_rd_data[e]),
        .path_synth_avail   (path_synth_avail),
        .path_synth_next    (path_synth_next),
        .queue_eye_hold_init(hold_init_q),
        .queue_eye_init_need(init_need_q),
        .eye_queue_path_need(path_need[e]),
        .eye_queue_lbuf_seq (lbuf_seq[e]),
        .eye_tvalid         (eye_tvalid[e]),
        .eye_tready         (eye_tready[e]),
        .eye_tdata          (eye_tdata[e]),
        .eye_tuser          (eye_tuser[e]),
        .eye_tlast          (eye_tlast[e]),
        .eye_queue_line_done(eye_line_done[e]),
        .eye_chk_width      (eye_width[e])
    );
  end

  // Window check, one queued line at a time
  // The check comes W + 64 cycles before the line's deadline. A line that retires
  // before then has been dropped on both eyes and is passed.
  assign chk_skip = retire && (rt_ptr_q == chk_ptr_q);
  assign chk_fire = (chk_state_q == CHK_WAIT) && (chk_dead_q || (chk_back_q == '0)) && !chk_skip;
  assign chk_diff = in_all_now - chk_time_q;

  always_comb begin
    chk_state_d = chk_state_q;
    unique case (chk_state_q)
      CHK_IDLE: begin
        if (chk_ptr_q != wr_ptr_q) begin
          chk_state_d = CHK_RELEASE;
        end
      end
      CHK_RELEASE: chk_state_d = CHK_DEADLINE;
      CHK_DEADLINE: chk_state_d = CHK_PICK;
      CHK_PICK: chk_state_d = CHK_SETTLE;
      CHK_SETTLE: chk_state_d = CHK_WAIT;
      CHK_WAIT: begin
        if (chk_fire) begin
          chk_state_d = CHK_IDLE;
        end
      end
      default: chk_state_d = CHK_IDLE;
    endcase
    if (chk_skip) begin
      chk_state_d = CHK_IDLE;
    end
  end

  // The eyes learn of a drop in the cycle after the check fires, so they
  // are told of the check cycle itself ahead of time and start no line there
  // that the check could drop (csd_synth_out).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_state_q <= CHK_IDLE;
      chk_ptr_q   <= '0;
      chk_dead_q  <= 1'b0;
      chk_now_q   <= 1'b0;
      chk_next_q  <= 1'b0;
    end else begin
      chk_state_q <= chk_state_d;
      chk_dead_q <= !chk_diff[TS_W-1];
      chk_now_q   <= ((chk_state_q == CHK_SETTLE) || ((chk_state_q == CHK_WAIT) && !chk_fire))
                   && (chk_back_q != '0) && (in_all_now + 1'b1 == chk_time_q);
      chk_next_q <= chk_now_q;
      if (chk_fire || chk_skip) begin
        chk_ptr_q <= chk_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    unique case (chk_state_q)
      CHK_IDLE: begin
        chk_seq_q <= queue_meta_q[chk_ptr_q[QA_W-1:0]].seq;
        chk_ts_q <= queue_meta_q[chk_ptr_q[QA_W-1:0]].ts;
        chk_back_q <= queue_back_q[chk_ptr_q[QA_W-1:0]];
        chk_delay_q <= queue_meta_q[chk_ptr_q[QA_W-1:0]].set.out_delay;
        chk_ahead_q <= TS_W'(LEAD_CYCLES + 64) + TS_W'(queue_meta_q[chk_ptr_q[QA_W-1:0]].set.width);
      end
      CHK_RELEASE: begin
        chk_release_q  <= chk_ts_q + TS_W'(chk_delay_q);
        chk_need_seq   <= chk_seq_q - LSEQ_W'(chk_back_q);
        chk_need_ptr_q <= chk_ptr_q - QP_W'(chk_back_q);
      end
      CHK_DEADLINE: begin
        chk_deadline_q  <= chk_release_q - chk_ahead_q;
        chk_need_live_q <= !chk_need_age[QP_W-1];
        chk_need_due_q  <= queue_due_q[chk_need_ptr_q[QA_W-1:0]];
      end
      CHK_PICK: begin
        chk_time_q <= (chk_need_live_q && !chk_due_diff[TS_W-1]) ? chk_need_due_q : chk_deadline_q;
      end
      default: begin
      end
    endcase
  end

  // Check time
  // The check comes W + 64 cycles before the deadline, but never before the last
  // line that must be finished can have left on a ready sink. After a frame closed
  // early the next frame follows at once, and that line can still be due then.
  // A line that has retired is finished on both eyes and sets no limit.
  assign chk_need_age   = chk_need_ptr_q - rt_ptr_q;
  assign chk_due_diff   = chk_need_due_q - chk_deadline_q;

  // Tail test from the usual check time
  // A check that waits for a line still due can come after the deadline of the
  // checked line. An eye that ends a tail from an earlier
  // drop in that wait takes up line 0 too late to render it, so the tail is
  // looked for from W + 64 cycles before the deadline on, as at an ordinary check.
  assign chk_early_diff = in_all_now - chk_deadline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_early_q <= 1'b0;
    end else begin
      chk_early_q <= ((chk_state_q == CHK_SETTLE) || (chk_state_q == CHK_WAIT))
                   && !chk_early_diff[TS_W-1];
    end
  end

  // An eye is outside its window when chk_back_q or more lines before the
  // checked one are unfinished, or when the line it is still finishing after
  // a drop lies at or before the last line that must be finished. The eye's
  // line-done flag comes from a register, one cycle after the last beat, so
  // it is added here to count a beat in the cycle of the check as before.
  // In a run of one-line frames the early time of a line 0 can pass while we
  // still wait for the check of the line 0 before, and a tail can end in that
  // wait. The eye keeps the line and end time of its last tail, so every check
  // compares that end with its own early time.
  for (genvar e = 0; e < EYES; e++) begin : g_window
    logic [  QP_W-1:0] unfinished;
    logic [LSEQ_W-1:0] tail_diff;
    logic              tail_now;
    logic [LSEQ_W-1:0] gone_diff;
    logic [  TS_W-1:0] end_diff;
    logic              ended_late_q;
    logic              waiting;

    assign unfinished = chk_ptr_q - done_ptr_q[e] - QP_W'(eye_line_done[e] && !drop_q[e]);
    assign tail_diff = chk_need_seq - tail_seq_q[e];
    assign tail_now = eye_tail[e] && !tail_diff[LSEQ_W-1];
    assign gone_diff = chk_need_seq - tail_gone_seq_q[e];
    assign end_diff = chk_deadline_q - tail_end_q[e];
    assign chk_out[e] = (chk_back_q != '0) && ((!unfinished[QP_W-1]
                     && (unfinished >= QP_W'(chk_back_q))) || tail_now || chk_tail_q[e]
                     || ended_late_q);
    assign drop_start[e] = chk_fire && chk_out[e] && !drop_q[e];
    assign waiting = (chk_state_q == CHK_SETTLE) || ((chk_state_q == CHK_WAIT) && !chk_fire);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_tail_q[e] <= 1'b0;
        ended_late_q  <= 1'b0;
      end else begin
        chk_tail_q[e] <= waiting && (chk_tail_q[e] || (chk_early_q && tail_now));
        ended_late_q  <= waiting && tail_gone_q[e] && !gone_diff[LSEQ_W-1] && end_diff[TS_W-1];
      end
    end
  end

  // First line 0 queued after the checked line
  // The check pointer rests on its line for several cycles before a drop, so
  // a registered search is current when the drop starts. A line queued in the
  // last cycle cannot have been taken yet.
  always_comb begin
    zero_found = 1'b0;
    zero_ptr   = '0;
    for (int d = LINEQ_DEPTH - 1; d > 0; d--) begin
      if ((QP_W'(d) < wr_ptr_q - chk_ptr_q)
          && (queue_meta_q[QA_W'(chk_ptr_q[QA_W-1:0] + QA_W'(d))].line == '0)) begin
        zero_found = 1'b1;
        zero_ptr   = chk_ptr_q + QP_W'(d);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_found_q <= 1'b0;
      zero_ptr_q   <= '0;
    end else begin
      zero_found_q <= zero_found;
      zero_ptr_q   <= zero_ptr;
    end
  end

  // Drops
  // A dropping eye gives up every line it has taken, finishing only the one it is
  // sending, then skips queued lines up to the first line 0 after the checked one.
  // When it has already taken that line 0, it takes it again once its stages
  // are empty, because that line's own check may keep the eye. In a run of
  // one-line frames the check of a line 0 can wait for a line of the frame
  // before until after the next line 0 has been taken.
  for (genvar e = 0; e < EYES; e++) begin : g_drop
    logic [QP_W-1:0] ahead;
    logic [QP_W-1:0] zero_diff;

    assign ahead = ctl_next[e] - chk_ptr_q;
    assign zero_diff = ctl_next[e] - zero_ptr_q;
    assign rewind[e] = drop_start[e] && zero_found_q && !zero_diff[QP_W-1];
    assign take_count[e] = eye_take[e] && !rewind_q[e];
    assign skip_end[e] = passed_q[e] && (ctl_meta[e].line == '0);
    assign skip[e] = drop_q[e] && (ctl_ptr_q[e] != wr_ptr_q) && !skip_end[e] && !eye_take[e];
    assign ctl_next[e] = ctl_ptr_q[e] + QP_W'(take_count[e] || skip[e]);

    // The eye reports a take one cycle after it issues the line, so a line
    // issued in the cycle of drop_start arrives with abort_q and is given up
    // like a skipped one. The eye counts it among its lost lines, so it is not
    // also a skip, and when it is the checked line it marks that line passed
    // as a skip would. After a rewind that line lies at or past the line 0
    // taken again, so it is neither given up nor counted.
    always_comb begin
      done_now[e] = done_ptr_q[e];
      if (rewind[e]) begin
        done_now[e] = zero_ptr_q;
      end else if (drop_start[e]) begin
        done_now[e] = ctl_next[e];
      end else if (skip[e] || (take_count[e] && abort_q[e])
                || (eye_line_done[e] && !drop_q[e] && !abort_late_q[e])) begin
        done_now[e] = done_ptr_q[e] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_q[e] <= 1'b0;
        abort_q[e] <= 1'b0;
        abort_late_q[e] <= 1'b0;
        passed_q[e] <= 1'b0;
        drop_ptr_q[e] <= '0;
        tail_seq_q[e] <= '0;
        take_need_q[e] <= '0;
        tail_was_q[e] <= 1'b0;
        tail_gone_q[e] <= 1'b0;
        tail_gone_seq_q[e] <= '0;
        tail_end_q[e] <= '0;
        rewind_q[e] <= 1'b0;
        rewind_cnt_q[e] <= '0;
        refund_q[e] <= '0;
      end else begin
        // The eye counts every line it gave up that had not started, so the
        // lines from the line 0 it takes again are paid back
        rewind_q[e] <= rewind[e];
        rewind_cnt_q[e] <= 3'(zero_diff);
        refund_q[e] <= rewind_q[e] ? rewind_cnt_q[e] + 3'(eye_take[e]) : '0;
        tail_was_q[e] <= eye_tail[e];
        // The tail flag falls the cycle after its last beat
        // A line whose last beat goes in one of the two cycles after the check
        // was being sent at the check, and it ends before the drop reaches the
        // eye, so it is kept as a tail that has ended for the later checks. It
        // was given up at the drop and no longer counts as finished.
        if (tail_was_q[e] && !eye_tail[e]) begin
          tail_gone_q[e] <= 1'b1;
          tail_gone_seq_q[e] <= tail_seq_q[e];
          tail_end_q[e] <= in_all_now - 1'b1;
        end else if ((abort_q[e] || abort_late_q[e]) && eye_line_done[e] && !eye_tail[e]) begin
          tail_gone_q[e] <= 1'b1;
          tail_gone_seq_q[e] <= tail_seq_q[e];
          tail_end_q[e] <= in_all_now - 1'b1;
        end else if (eye_line_done[e]) begin
          tail_gone_q[e] <= 1'b0;
        end
        abort_q[e] <= drop_start[e];
        abort_late_q[e] <= abort_q[e];
        if (drop_start[e]) begin
          drop_q[e] <= 1'b1;
          drop_ptr_q[e] <= chk_ptr_q;
          passed_q[e] <= (ahead != '0) && !ahead[QP_W-1];
          // Found outside again while it still sends a tail, the eye keeps
          // that tail's line for the tail test
          if (!eye_tail[e]) begin
            tail_seq_q[e] <= queue_meta_q[done_ptr_q[e][QA_W-1:0]+QA_W'(eye_line_done[e])].seq;
          end
        end else if (drop_q[e] && (ctl_ptr_q[e] != wr_ptr_q) && skip_end[e]) begin
          drop_q[e] <= 1'b0;
        end else if ((skip[e] || eye_take[e]) && (ctl_ptr_q[e] == drop_ptr_q[e])) begin
          passed_q[e] <= 1'b1;
        end
        if (abort_q[e] && eye_line_done[e]) begin
          tail_seq_q[e] <= tail_seq_q[e] + 1'b1;
        end
        if (push && !seen_q) begin
          take_need_q[e] <= init_need;
        end else if (rewind[e]) begin
          take_need_q[e] <= '{
              valid: 1'b1,
              seq: queue_meta_q[zero_ptr_q[QA_W-1:0]].seq,
              frame: queue_meta_q[zero_ptr_q[QA_W-1:0]].frame,
              num: queue_num_q[zero_ptr_q[QA_W-1:0]],
              line: '0
          };
        end else if (take_count[e] || skip[e]) begin
          take_need_q[e] <= '{
              valid: 1'b1,
              seq: ctl_meta[e].seq + 1'b1,
              frame: ctl_meta[e].frame ^ ctl_meta[e].last,
              num: ctl_num[e] + NUM_W'(ctl_meta[e].last),
              line: ctl_meta[e].last ? '0 : ctl_meta[e].line + 1'b1
          };
        end
      end
    end
  end

  assign eye_tready = {eye1_tready, eye0_tready};
  assign eye0_tvalid = eye_tvalid[0];
  assign eye0_tdata = eye_tdata[0];
  assign eye0_tuser = eye_tuser[0];
  assign eye0_tlast = eye_tlast[0];
  assign eye1_tvalid = eye_tvalid[1];
  assign eye1_tdata = eye_tdata[1];
  assign eye1_tuser = eye_tuser[1];
  assign eye1_tlast = eye_tlast[1];

  // Holds of the eye further behind
  // While an eye drops lines or finishes a line, it gives the line after the last
  // one it took or dropped.
  assign path_diff = path_need[0].seq - path_need[1].seq;
  assign lbuf_diff = lbuf_seq[0] - lbuf_seq[1];
  assign path_old_line = path_diff[LSEQ_W-1] ? path_need[0].line : path_need[1].line;
  assign path_old_num = path_diff[LSEQ_W-1] ? path_need[0].num : path_need[1].num;
  assign path_old_seq = path_diff[LSEQ_W-1] ? path_need[0].seq : path_need[1].seq;
  assign lbuf_old_seq = lbuf_diff[LSEQ_W-1] ? lbuf_seq[0] : lbuf_seq[1];

  // The first line reaches the eyes from a register, so for one cycle the
  // holds come from that register instead of the eyes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_init_q <= 1'b0;
      hold_eyes_q <= 1'b0;
      init_need_q <= '0;
    end else begin
      hold_init_q <= push && !seen_q;
      if (hold_init_q) begin
        hold_eyes_q <= 1'b1;
      end
      if (push && !seen_q) begin
        init_need_q <= init_need;
      end
    end
  end

  // The path hold enters one frame a cycle, at its line 0, and only a frame
  // whose line 0 is queued. csd_path counts frames by the hold's parity changes,
  // and the eye further behind can jump over whole frames, when it drops the
  // lines it has taken or walks a frame of one line that was marked last after
  // the line before. A hold that falls a frame behind, when the two eyes differ
  // only in that mark, stays where it is, because the eye behind needs nothing
  // of its own frame then. The parity is taken from the frame itself, because
  // the need after a frame's last line guesses the other parity. Until the next
  // frame's line 0 is queued, a hold past the newest frame's last line rests
  // just past that line, as after a frame whose last line was not marked.
  assign hold_step = path_old_num - hold_num_q;
  assign hold_back = path_old_seq - hold_seq_q;
  assign step_num  = hold_num_q + 1'b1;
  assign step_left = last_num_q - step_num;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_hold_q  <= '0;
      lbuf_hold_q  <= '0;
      hold_num_q   <= '0;
      hold_seq_q   <= '0;
      hold_exact_q <= 1'b0;
    end else if (hold_eyes_q) begin
      if (hold_step == '0) begin
        // An eye that takes a line 0 again after a drop may have walked past
        // it, and csd_path would count a hold that moves back as a new frame
        if (!(hold_exact_q && hold_back[LSEQ_W-1])) begin
          path_hold_q <= '{
              valid: 1'b1,
              frame: frame_par_q[hold_num_q],
              num: MARK_NUM_W'(hold_num_q),
              line: path_old_line
          };
          hold_seq_q <= path_old_seq;
          hold_exact_q <= 1'b1;
        end
      end else if (!hold_step[NUM_W-1] && !step_left[NUM_W-1]) begin
        path_hold_q <= '{
            valid: 1'b1,
            frame: frame_par_q[step_num],
            num: MARK_NUM_W'(step_num),
            line: '0
        };
        hold_num_q <= step_num;
        hold_exact_q <= 1'b0;
      end else if (!hold_step[NUM_W-1]) begin
        path_hold_q <= '{
            valid: 1'b1,
            frame: frame_par_q[hold_num_q],
            num: MARK_NUM_W'(hold_num_q),
            line: push_line_q + 1'b1
        };
        hold_seq_q <= path_old_seq;
        hold_exact_q <= 1'b1;
      end
      lbuf_hold_q <= '{valid: 1'b1, seq: lbuf_old_seq};
    end else if (seen_q) begin
      path_hold_q <= '{
          valid: 1'b1,
          frame: init_need_q.frame,
          num: MARK_NUM_W'(init_need_q.num),
          line: init_need_q.line
      };
      lbuf_hold_q <= '{valid: 1'b1, seq: init_need_q.seq};
      hold_num_q <= init_need_q.num;
      hold_seq_q <= init_need_q.seq;
      hold_exact_q <= 1'b1;
    end else begin
      path_hold_q <= '{
          valid: lbuf_synth_meta_valid,
          frame: lbuf_synth_meta.frame,
          num: '0,
          line: lbuf_synth_meta.line
      };
      lbuf_hold_q <= '{valid: lbuf_synth_meta_valid, seq: lbuf_synth_meta.seq};
      hold_num_q <= '0;
      hold_exact_q <= 1'b0;
    end
  end

  assign synth_path_hold = path_hold_q;
  assign synth_lbuf_hold = lbuf_hold_q;

  // Overruns owed per eye
  assign owed_pay[0] = (owed_q[0] != '0);
  assign owed_pay[1] = (owed_q[1] != '0) && !owed_pay[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < EYES; e++) begin
        owed_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < EYES; e++) begin
        owed_q[e] <= owed_q[e] + OWED_W'(eye_lost[e]) + OWED_W'(skip[e]) - OWED_W'(owed_pay[e])
                   - OWED_W'(refund_q[e]);
      end
    end
  end

  // Events
  // Late lines and frame ends are counted once a line has left or been dropped on
  // both eyes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      evt_q.overrun <= |owed_pay;
      if (cut_done_now) begin
        evt_q.frame <= queue_meta_q[prev_slot].frame;
        evt_q.frame_done <= 1'b1;
      end
      if (retire) begin
        evt_q.frame <= rt_frame;
        evt_q.late_line <= queue_late_q[rt_ptr_q[QA_W-1:0]];
        evt_q.frame_done <= rt_last || rt_cut || cut_done_now;
      end
    end
  end

  assign synth_csr_evt = evt_q;

endmodule
