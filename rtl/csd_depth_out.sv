// Depth output: disparity stream, command stream and the DRAM map copy.
// Line metadata is popped from csd_lbuf into a small queue, and each line is handed
// to the walker and the command reader W / 2 + LEAD_BASE cycles before its release
// time, on time or late. An entry retires once its line has left both streams. A
// stream that csd_depth_out_window finds outside its window drops the rest of the
// frame, and the line control stops handing it lines and no longer waits for it.

module csd_depth_out
  import csd_pkg::*;
  import csd_depth_out_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] in_all_now,

    // Line metadata
    input  logic           lbuf_synth_meta_valid,
    input  csd_line_meta_t lbuf_synth_meta,
    output logic           synth_lbuf_meta_pop,
    output csd_hold_t      synth_lbuf_hold,

    // Line paths, port 0 for disparities and port 1 for commands
    output logic           [EYES-1:0] synth_path_rd_en,
    output csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    input  csd_path_data_t [EYES-1:0] path_synth_rd_data,
    input  csd_path_mark_t            path_synth_avail,
    input  csd_path_mark_t            path_synth_next,
    output csd_path_mark_t            synth_path_hold,

    // Disparity stream
    output logic        disp_tvalid,
    input  logic        disp_tready,
    output logic [15:0] disp_tdata,
    output logic [ 1:0] disp_tuser,
    output logic        disp_tlast,

    // Command stream
    output logic        cmd_tvalid,
    input  logic        cmd_tready,
    output logic [31:0] cmd_tdata,
    output logic [ 1:0] cmd_tuser,
    output logic        cmd_tlast,

    // Map copy
    output logic          depth_tstore_map_valid,
    output csd_map_word_t depth_tstore_map,

    output csd_evt_t depth_csr_evt
);

  typedef enum logic [2:0] {
    CTL_IDLE,
    CTL_RELEASE,
    CTL_DEADLINE,
    CTL_SETTLE,
    CTL_WAIT
  } ctl_state_e;

  localparam int unsigned QA_W = $clog2(LINEQ_DEPTH);
  localparam int unsigned QP_W = QA_W + 1;
  localparam int unsigned FNUM_W = QA_W + 1;
  localparam int unsigned STREAMS = 2;
  localparam int unsigned S_DISP = 0;
  localparam int unsigned S_CMD = 1;
  localparam int unsigned PIX_W_OUT = $bits(csd_depth_pix_t);

  // Descriptor fields of a handed line
  typedef struct packed {
    csd_depth_walk_t walk;
    logic [TS_W-1:0] release_m2;
    logic            sof;
    logic            bad;
  } line_desc_t;

  // Line queue
  csd_line_meta_t                                            queue_meta_q       [LINEQ_DEPTH];
  logic            [            LINEQ_DEPTH-1:0]             queue_late_q;
  logic            [                   QP_W-1:0]             wr_ptr_q;
  logic            [                   QP_W-1:0]             rt_ptr_q;
  logic            [                   QP_W-1:0]             ctl_ptr_q;
  logic            [                   QP_W-1:0]             done_ptr_q         [    STREAMS];
  logic                                                      push;
  logic                                                      meta_pop_q;
  logic                                                      retire;
  logic                                                      seen_q;
  logic                                                      rt_frame;
  logic                                                      rt_last;
  logic            [                STREAMS-1:0]             line_done;

  // Frames closed early
  logic            [            LINEQ_DEPTH-1:0]             queue_cut_q;
  logic            [                   QA_W-1:0]             prev_slot;
  logic                                                      prev_live;
  logic                                                      cut;
  logic                                                      cut_mark;
  logic                                                      cut_done_now;
  logic                                                      rt_cut;

  // Frame numbers
  logic            [                 FNUM_W-1:0]             queue_fnum_q       [LINEQ_DEPTH];
  logic            [                 FNUM_W-1:0]             push_fnum_q;
  logic            [                 FNUM_W-1:0]             push_fnum;
  logic                                                      push_skip;
  logic            [            (1<<FNUM_W)-1:0]             short_q;
  logic            [                 FNUM_W-1:0]             ctl_fnum_q;
  logic                                                      short_line_q;

  // Mark numbers, which count the frames with lines only
  logic            [             MARK_NUM_W-1:0]             queue_mnum_q       [LINEQ_DEPTH];
  logic            [             MARK_NUM_W-1:0]             push_mnum_q;
  logic            [             MARK_NUM_W-1:0]             push_mnum;
  logic            [             MARK_NUM_W-1:0]             fnum_mnum_q        [  1<<FNUM_W];
  logic            [             MARK_NUM_W-1:0]             ctl_mnum_q;
  logic            [             MARK_NUM_W-1:0]             step_mnum;
  logic            [             MARK_NUM_W-1:0]             pub_mnum;

  // Line control
  ctl_state_e                                                state_q;
  ctl_state_e                                                state_d;
  csd_line_meta_t                                            line_q;
  logic            [                   TS_W-1:0]             release_q;
  logic            [                   TS_W-1:0]             lead_q;
  logic            [                   TS_W-1:0]             deadline_q;
  logic            [                   TS_W-1:0]             dead_diff;
  logic                                                      avail_q;
  logic                                                      dead_q;
  logic                                                      issue;
  logic                                                      late;
  logic                                                      new_frame;
  logic                                                      bad_line;
  logic                                                      bad_q;
  logic                                                      first_q;
  logic                                                      prev_frame_q;

  // Descriptors
  line_desc_t                                                line_desc;
  line_desc_t                                                park_desc_q        [    STREAMS];
  line_desc_t                                                push_desc          [    STREAMS];
  logic            [                STREAMS-1:0]             park_q;
  logic            [                STREAMS-1:0]             park;
  logic            [                STREAMS-1:0]             unpark;
  logic            [                STREAMS-1:0]             hand;
  csd_depth_walk_t                                           walk_d;
  csd_depth_read_t                                           read_d;
  csd_depth_rel_t                                            disp_rel_d;
  csd_depth_rel_t                                            cmd_rel_d;
  logic            [$bits(csd_depth_walk_t)-1:0]             walk_q_rdata;
  logic            [$bits(csd_depth_read_t)-1:0]             read_q_rdata;
  logic            [ $bits(csd_depth_rel_t)-1:0]             disp_q_rdata;
  logic            [ $bits(csd_depth_rel_t)-1:0]             cmd_q_rdata;
  logic                                                      walk_q_empty;
  logic                                                      read_q_empty;
  logic                                                      disp_q_empty;
  logic                                                      cmd_q_empty;
  logic                                                      walk_q_full;
  logic                                                      read_q_full;
  logic                                                      disp_q_full;
  logic                                                      cmd_q_full;
  logic            [   $clog2(DESC_DEPTH+1)-1:0]             walk_q_count;
  logic            [   $clog2(DESC_DEPTH+1)-1:0]             read_q_count;
  logic            [   $clog2(DESC_DEPTH+1)-1:0]             disp_q_count;
  logic            [   $clog2(DESC_DEPTH+1)-1:0]             cmd_q_count;
  logic                                                      walk_pop;
  logic                                                      read_pop;
  logic                                                      disp_pop;
  logic                                                      cmd_pop;

  // Stage links
  logic            [                 WQ_C_W-1:0]             disp_walk_held;
  logic                                                      walk_disp_push;
  logic                                                      walk_map_valid;
  csd_map_word_t                                             walk_map;
  csd_depth_word_t                                           walk_disp_word;
  logic                                                      disp_rel_valid;
  csd_depth_pix_t                                            disp_rel_pix;
  logic                                                      rel_disp_pop;
  logic                                                      cmd_rel_valid;
  logic            [               CMD_WORD-1:0]             cmd_rel_word;
  logic                                                      rel_cmd_pop;
  logic                                                      walk_top_done;
  csd_depth_walk_t                                           walk_top_done_desc;
  logic                                                      cmd_top_done;
  csd_depth_read_t                                           cmd_top_done_desc;
  logic            [              PIX_W_OUT-1:0]             disp_tdata_pix;
  logic            [                     XW-1:0]             disp_beats;
  logic            [                     XW-1:0]             cmd_beats;

  // Holds
  csd_depth_need_t                                           walk_need_q;
  csd_depth_need_t                                           cmd_need_q;
  logic            [                 LSEQ_W-1:0]             need_diff;
  csd_depth_need_t                                           need_old;
  logic            [                 LSEQ_W-1:0]             lbuf_seq_q;
  csd_path_mark_t                                            path_hold_q;
  logic            [                 FNUM_W-1:0]             pub_fnum_q;
  logic            [                 LSEQ_W-1:0]             pub_seq_q;
  logic            [            (1<<FNUM_W)-1:0]             fnum_has_q;
  logic            [            (1<<FNUM_W)-1:0]             fnum_par_q;
  logic            [                 LSEQ_W-1:0]             fnum_start_q       [  1<<FNUM_W];
  logic            [                 FNUM_W-1:0]             step_fnum;
  logic            [                 FNUM_W-1:0]             step_past;
  logic            [                 FNUM_W-1:0]             over_fnum;
  logic            [                 FNUM_W-1:0]             over_past;
  logic                                                      step_in;
  logic                                                      step_over;
  logic            [                 LSEQ_W-1:0]             pub_ahead;
  logic            [                 LSEQ_W-1:0]             step_ahead;
  logic            [                 LSEQ_W-1:0]             over_ahead;
  csd_hold_t                                                 lbuf_hold_q;
  csd_evt_t                                                  evt_q;

  // Window of each queued line
  logic            [                 BACK_W-1:0]             queue_back_q       [LINEQ_DEPTH];
  logic            [                 BACK_W-1:0]             push_back;
  logic            [                 LINE_W-1:0]             push_line_q;
  logic            [                 LINE_W-1:0]             line_count;
  logic            [                 BACK_W-1:0]             line_count_tail;

  // Window check
  logic            [                   QP_W-1:0]             chk_ptr;
  logic            [                   QA_W-1:0]             chk_slot;
  logic            [                   QP_W-1:0]             chk_need_ptr;
  logic            [                   QA_W-1:0]             chk_need_slot;
  logic                                                      chk_now;
  logic                                                      chk_next;
  logic            [                 LSEQ_W-1:0]             chk_seq;

  // Drops
  logic            [                STREAMS-1:0]             drop_q;
  logic            [                STREAMS-1:0]             drop_start;
  logic            [                STREAMS-1:0]             drop_more;
  logic            [                STREAMS-1:0]             drop_new;
  logic            [                STREAMS-1:0]             drop_extend;
  logic            [                STREAMS-1:0]             abort_q;
  logic            [                STREAMS-1:0]             passed_q;
  logic            [                   QP_W-1:0]             drop_ptr_q         [    STREAMS];
  logic            [                STREAMS-1:0]             skip;
  logic            [                STREAMS-1:0]             take;
  logic            [                STREAMS-1:0]             stream_ready;
  logic            [                STREAMS-1:0]             drop_end;
  logic            [                   QP_W-1:0]             ctl_next;
  logic            [                   QP_W-1:0]             done_now           [    STREAMS];
  logic            [                STREAMS-1:0][LSEQ_W-1:0] tail_seq_q;
  logic            [                 OWED_W-1:0]             owed_q             [    STREAMS];
  logic            [                STREAMS-1:0]             owed_pay;
  logic            [ $clog2(ABORT_CYCLES+1)-1:0]             abort_cnt_q        [    STREAMS];
  logic            [                STREAMS-1:0]             flush;
  logic            [                STREAMS-1:0]             rel_busy;
  logic            [                STREAMS-1:0]             rel_tail;
  logic            [                STREAMS-1:0]             rel_tail_end;
  logic            [                STREAMS-1:0]             tail_gone_q;
  logic            [                STREAMS-1:0][LSEQ_W-1:0] tail_gone_seq_q;
  logic            [                STREAMS-1:0][  TS_W-1:0] tail_end_q;
  logic                                                      chk_behind;
  logic            [                   QP_W-1:0]             ctl_behind_diff;
  logic            [                STREAMS-1:0]             rel_lost;
  logic            [                STREAMS-1:0]             src_flush;
  logic            [                STREAMS-1:0]             held_off;
  logic            [                STREAMS-1:0][       3:0] lost;
  logic            [                     XW-1:0]             disp_count;
  logic            [                     XW-1:0]             cmd_count;
  csd_depth_need_t                                           ctl_need_q;

  // Checker taps and spare descriptor fields
  logic                                                      unused_ok;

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

  assign retire = (rt_ptr_q != done_ptr_q[S_DISP]) && (rt_ptr_q != done_ptr_q[S_CMD]);
  assign rt_frame = queue_meta_q[rt_ptr_q[QA_W-1:0]].frame;
  assign rt_last = queue_meta_q[rt_ptr_q[QA_W-1:0]].last;
  assign rt_cut = queue_cut_q[rt_ptr_q[QA_W-1:0]];

  // A frame closed early by missing lines or a skid overflow has no line marked
  // last, because csd_in learns of the cut only at the next start of frame. The
  // line queued before the next frame's line 0 then ends the frame, and frame_done
  // comes when it retires, or at once when it has retired already. While that line
  // is still queued or in the line control and the next frame has the other parity,
  // it is also marked last, so both readers move their path hold on to the new
  // frame. A line already handed on keeps its descriptors, and the hold then rests
  // just past the cut frame's last line, which csd_path takes as a finished frame.
  assign prev_slot = wr_ptr_q[QA_W-1:0] - 1'b1;
  assign prev_live = (wr_ptr_q != rt_ptr_q) && !(retire && (rt_ptr_q + 1'b1 == wr_ptr_q));
  assign cut = push && seen_q && (lbuf_synth_meta.line == '0) && !queue_meta_q[prev_slot].last;
  assign cut_mark = cut && prev_live && (queue_meta_q[prev_slot].frame != lbuf_synth_meta.frame);
  assign cut_done_now = cut && !prev_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rt_ptr_q <= '0;
      ctl_ptr_q <= '0;
      seen_q <= 1'b0;
      queue_late_q <= '0;
      queue_cut_q <= '0;
      for (int s = 0; s < STREAMS; s++) begin
        done_ptr_q[s] <= '0;
      end
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        seen_q <= 1'b1;
        queue_cut_q[wr_ptr_q[QA_W-1:0]] <= 1'b0;
      end
      if (cut && prev_live) begin
        queue_cut_q[prev_slot] <= 1'b1;
      end
      if (retire) begin
        rt_ptr_q <= rt_ptr_q + 1'b1;
      end
      ctl_ptr_q <= ctl_next;
      if (issue) begin
        queue_late_q[ctl_ptr_q[QA_W-1:0]] <= late && (|hand);
      end
      for (int s = 0; s < STREAMS; s++) begin
        done_ptr_q[s] <= done_now[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_meta_q[wr_ptr_q[QA_W-1:0]] <= lbuf_synth_meta;
      queue_back_q[wr_ptr_q[QA_W-1:0]] <= push_back;
      queue_fnum_q[wr_ptr_q[QA_W-1:0]] <= push_fnum;
      queue_mnum_q[wr_ptr_q[QA_W-1:0]] <= push_mnum;
    end
    if (cut_mark) begin
      queue_meta_q[prev_slot].last <= 1'b1;
    end
  end

  // Due time of each line
  // A line is due until a ready sink takes its last beat, at its release time
  // plus W - 1, or W cycles after the line before is due when it has to wait
  // for that line, as a line 0 does that enters less than W cycles after a line
  // cut by tuser[0]. The command stream is checked against the same times.
  // Pushes are at least two cycles apart, so the three steps keep up, and
  // due_live_q keeps a due time that has passed, or the reset value, from being
  // taken for a later one once the time wraps.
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
  logic            due_seen_q;
  logic [TS_W-1:0] queue_due_q    [LINEQ_DEPTH];

  assign due_diff = due_own_s2_q - due_chain_s2_q;
  assign due_pick = (due_live_q && due_diff[TS_W-1]) ? due_chain_s2_q : due_own_s2_q;
  assign due_left = last_due_q - in_all_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_s1_q   <= 1'b0;
      due_s2_q   <= 1'b0;
      due_live_q <= 1'b0;
      due_seen_q <= 1'b0;
      last_due_q <= '0;
    end else begin
      due_s1_q   <= push;
      due_s2_q   <= due_s1_q;
      due_live_q <= due_seen_q && !due_left[TS_W-1];
      if (due_s2_q) begin
        last_due_q <= due_pick;
        due_seen_q <= 1'b1;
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

  // Window of each line
  // It is the number of lines back to the last one that must be finished when the
  // line is checked, and 0 means no check. Before the first frame there are fewer
  // lines than the count, so no stream is found outside.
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
    end else if (push) begin
      push_line_q <= lbuf_synth_meta.line;
    end
  end

  // Frame numbers and frames of fewer than 16 lines
  // Every frame in the queue has its own number, so a frame is told apart from
  // the frames two on, which have its parity. A whole frame has a multiple of 16
  // lines, so only a frame closed early can be short, which is known once the
  // next frame's line 0 is queued.
  // A line 0 with the parity of the line before follows a frame without lines
  assign push_skip = seen_q && (lbuf_synth_meta.frame == queue_meta_q[prev_slot].frame);

  always_comb begin
    push_fnum = push_fnum_q;
    if (lbuf_synth_meta.line == '0) begin
      push_fnum = push_fnum_q + (push_skip ? FNUM_W'(2) : FNUM_W'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_fnum_q <= '0;
      short_q <= '0;
    end else if (push) begin
      push_fnum_q <= push_fnum;
      if (lbuf_synth_meta.line == '0) begin
        short_q[push_fnum]   <= 1'b0;
        short_q[push_fnum_q] <= cut && (push_line_q < LINE_W'(15));
      end
    end
  end

  // The first line takes mark number 0, and every later line 0 the next one, as
  // csd_synth numbers its frames
  assign push_mnum = !seen_q ? '0 : push_mnum_q + MARK_NUM_W'(lbuf_synth_meta.line == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_mnum_q <= '0;
    end else if (push) begin
      push_mnum_q <= push_mnum;
    end
  end

  always_ff @(posedge clk) begin
    if (push && (!seen_q || (lbuf_synth_meta.line == '0))) begin
      fnum_mnum_q[push_fnum] <= push_mnum;
    end
  end

  // Line control
  always_comb begin
    state_d = state_q;
    case (state_q)
      CTL_IDLE: state_d = (ctl_ptr_q != wr_ptr_q) ? CTL_RELEASE : CTL_IDLE;
      CTL_RELEASE: state_d = CTL_DEADLINE;
      CTL_DEADLINE: state_d = CTL_SETTLE;
      CTL_SETTLE: state_d = CTL_WAIT;
      CTL_WAIT: state_d = issue ? CTL_IDLE : CTL_WAIT;
      default: state_d = CTL_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTL_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      CTL_IDLE: begin
        line_q <= queue_meta_q[ctl_ptr_q[QA_W-1:0]];
        ctl_fnum_q <= queue_fnum_q[ctl_ptr_q[QA_W-1:0]];
        ctl_mnum_q <= queue_mnum_q[ctl_ptr_q[QA_W-1:0]];
      end
      CTL_RELEASE: begin
        release_q <= line_q.ts + TS_W'(line_q.set.out_delay);
        lead_q    <= TS_W'(line_q.set.width >> 1) + TS_W'(LEAD_BASE);
      end
      CTL_DEADLINE: begin
        deadline_q <= release_q - lead_q;
      end
      default: begin
      end
    endcase
    // The line in control, or the one it is loading, ends a frame closed early
    if (cut_mark && (ctl_ptr_q[QA_W-1:0] == prev_slot)) begin
      line_q.last <= 1'b1;
    end
  end

  // Path check and deadline
  // A mark covers a line only with the line's own mark number. A frame of fewer
  // than 16 lines has no path, so its lines are never taken as available,
  // whatever the marks say. The flag is ready one cycle before the line control
  // waits.
  assign dead_diff = in_all_now - deadline_q;

  always_ff @(posedge clk) begin
    short_line_q <= short_q[ctl_fnum_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= 1'b0;
      dead_q  <= 1'b0;
    end else begin
      avail_q <= ((path_synth_avail.valid && (path_synth_avail.frame == line_q.frame)
                   && (path_synth_avail.num == ctl_mnum_q)
                   && (line_q.line < path_synth_avail.line))
               || (path_synth_next.valid && (path_synth_next.frame == line_q.frame)
                   && (path_synth_next.num == ctl_mnum_q)
                   && (line_q.line < path_synth_next.line)))
              && !short_line_q;
      dead_q <= !dead_diff[TS_W-1];
    end
  end

  // A dropping stream is handed no line and not waited for, up to the first
  // line 0 after the line whose deadline found it outside its window. A line
  // handed to a stream whose stages are being emptied is parked in that
  // stream's own register and enters its descriptor FIFOs after the emptying,
  // so the other stream gets the line at once.
  for (genvar s = 0; s < STREAMS; s++) begin : g_take
    logic keep_line;
    logic room;

    assign keep_line = !drop_q[s] || (passed_q[s] && (line_q.line == '0));
    if (s == S_DISP) begin : g_disp
      assign room = !walk_q_full && !disp_q_full;
    end else begin : g_cmd
      assign room = !read_q_full && !cmd_q_full;
    end
    assign hand[s] = issue && keep_line;
    assign skip[s] = issue && !keep_line;
    assign park[s] = hand[s] && flush[s];
    assign unpark[s] = park_q[s] && !flush[s] && room;
    assign take[s] = (hand[s] && !flush[s]) || unpark[s];
    assign stream_ready[s] = !keep_line || (!park_q[s] && (flush[s] || room));
    assign drop_end[s] = drop_q[s] && keep_line;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        park_q[s] <= 1'b0;
      end else if (park[s]) begin
        park_q[s] <= 1'b1;
      end else if (unpark[s] || abort_q[s]) begin
        park_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (park[s]) begin
        park_desc_q[s] <= line_desc;
      end
    end

    assign push_desc[s] = park_q[s] ? park_desc_q[s] : line_desc;
  end

  // Line 0 waits until every check before it has been made. A check that
  // finds a stream outside gives up every line it has been handed, and a line 0
  // handed ahead of that check would go with it although its own check keeps it.
  assign ctl_behind_diff = ctl_ptr_q - chk_ptr;
  assign chk_behind = (line_q.line == '0) && (ctl_ptr_q != chk_ptr) && !ctl_behind_diff[QP_W-1];
  assign issue = (state_q == CTL_WAIT) && (avail_q || dead_q) && (&stream_ready) && !chk_behind;
  assign ctl_next = ctl_ptr_q + QP_W'(issue);
  assign late = !avail_q;

  // Frame error flag
  assign new_frame = first_q || (line_q.line == '0) || (line_q.frame != prev_frame_q);
  assign bad_line = (!new_frame && bad_q) || line_q.err || late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      bad_q <= 1'b0;
      prev_frame_q <= 1'b0;
    end else if (issue) begin
      first_q <= 1'b0;
      bad_q <= bad_line;
      prev_frame_q <= line_q.frame;
    end
  end

  // Descriptors
  assign line_desc = '{
          walk: '{
              late: late,
              seq: line_q.seq,
              frame: line_q.frame,
              line: line_q.line,
              last: line_q.last,
              set: line_q.set
          },
          release_m2: release_q - TS_W'(2),
          sof: first_q || (line_q.line == '0),
          bad: bad_line
      };

  assign walk_d = push_desc[S_DISP].walk;

  assign read_d = '{
          late: push_desc[S_CMD].walk.late,
          seq: push_desc[S_CMD].walk.seq,
          frame: push_desc[S_CMD].walk.frame,
          line: push_desc[S_CMD].walk.line,
          last: push_desc[S_CMD].walk.last,
          words: PWORD_W'(push_desc[S_CMD].walk.set.width >> 4)
      };

  assign disp_rel_d = '{
          release_m2: push_desc[S_DISP].release_m2,
          seq: push_desc[S_DISP].walk.seq,
          beats: push_desc[S_DISP].walk.set.width,
          sof: push_desc[S_DISP].sof,
          bad: push_desc[S_DISP].bad
      };

  assign cmd_rel_d = '{
          release_m2: push_desc[S_CMD].release_m2,
          seq: push_desc[S_CMD].walk.seq,
          beats: push_desc[S_CMD].walk.set.width >> 4,
          sof: push_desc[S_CMD].sof,
          bad: push_desc[S_CMD].bad
      };

  csd_fifo #(
      .WIDTH($bits(csd_depth_walk_t)),
      .DEPTH(DESC_DEPTH)
  ) u_walk_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (take[S_DISP]),
      .fifo_wdata(walk_d),
      .fifo_pop  (walk_pop || (flush[S_DISP] && !walk_q_empty)),
      .fifo_rdata(walk_q_rdata),
      .fifo_empty(walk_q_empty),
      .fifo_full (walk_q_full),
      .fifo_count(walk_q_count)
  );

  csd_fifo #(
      .WIDTH($bits(csd_depth_read_t)),
      .DEPTH(DESC_DEPTH)
  ) u_read_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (take[S_CMD]),
      .fifo_wdata(read_d),
      .fifo_pop  (read_pop || (flush[S_CMD] && !read_q_empty)),
      .fifo_rdata(read_q_rdata),
      .fifo_empty(read_q_empty),
      .fifo_full (read_q_full),
      .fifo_count(read_q_count)
  );

  csd_fifo #(
      .WIDTH($bits(csd_depth_rel_t)),
      .DEPTH(DESC_DEPTH)
  ) u_disp_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (take[S_DISP]),
      .fifo_wdata(disp_rel_d),
      .fifo_pop  (disp_pop || (flush[S_DISP] && !disp_q_empty)),
      .fifo_rdata(disp_q_rdata),
      .fifo_empty(disp_q_empty),
      .fifo_full (disp_q_full),
      .fifo_count(disp_q_count)
  );

  csd_fifo #(
      .WIDTH($bits(csd_depth_rel_t)),
      .DEPTH(DESC_DEPTH)
  ) u_cmd_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (take[S_CMD]),
      .fifo_wdata(cmd_rel_d),
      .fifo_pop  (cmd_pop || (flush[S_CMD] && !cmd_q_empty)),
      .fifo_rdata(cmd_q_rdata),
      .fifo_empty(cmd_q_empty),
      .fifo_full (cmd_q_full),
      .fifo_count(cmd_q_count)
  );

  // Disparities
  csd_depth_out_walk u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_walk_abort        (flush[S_DISP]),
      .desc_walk_valid       (!walk_q_empty && !rel_busy[S_DISP]),
      .desc_walk             (walk_q_rdata),
      .walk_desc_pop         (walk_pop),
      .walk_path_rd_en       (synth_path_rd_en[S_DISP]),
      .walk_path_rd_addr     (synth_path_rd_addr[S_DISP]),
      .path_walk_rd_data     (path_synth_rd_data[S_DISP]),
      .disp_walk_held        (disp_walk_held),
      .walk_disp_push        (walk_disp_push),
      .walk_disp_word        (walk_disp_word),
      .depth_tstore_map_valid(walk_map_valid),
      .depth_tstore_map      (walk_map),
      .walk_top_done         (walk_top_done),
      .walk_top_done_desc    (walk_top_done_desc)
  );

  // Registered map words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_tstore_map_valid <= 1'b0;
    end else begin
      depth_tstore_map_valid <= walk_map_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_map_valid) begin
      depth_tstore_map <= walk_map;
    end
  end

  csd_depth_out_disp u_disp (
      .clk           (clk),
      .rst_n         (rst_n),
      .rel_disp_flush(src_flush[S_DISP]),
      .disp_rel_count(disp_count),
      .walk_disp_push(walk_disp_push),
      .walk_disp_word(walk_disp_word),
      .disp_walk_held(disp_walk_held),
      .disp_rel_valid(disp_rel_valid),
      .disp_rel_pix  (disp_rel_pix),
      .rel_disp_pop  (rel_disp_pop)
  );

  csd_depth_out_rel #(
      .DATA_W(PIX_W_OUT)
  ) u_disp_rel (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_all_now       (in_all_now),
      .top_rel_abort    (abort_q[S_DISP]),
      .top_rel_hold     (flush[S_DISP]),
      .top_rel_chk_now  (chk_now),
      .top_rel_chk_next (chk_next),
      .top_rel_chk_seq  (chk_seq),
      .src_rel_count    (disp_count),
      .rel_src_flush    (src_flush[S_DISP]),
      .rel_top_busy     (rel_busy[S_DISP]),
      .rel_top_tail     (rel_tail[S_DISP]),
      .rel_top_tail_end (rel_tail_end[S_DISP]),
      .rel_top_lost     (rel_lost[S_DISP]),
      .desc_rel_valid   (!disp_q_empty),
      .desc_rel         (disp_q_rdata),
      .rel_desc_pop     (disp_pop),
      .src_rel_valid    (disp_rel_valid),
      .src_rel_data     (disp_rel_pix),
      .rel_src_pop      (rel_disp_pop),
      .rel_tvalid       (disp_tvalid),
      .rel_tready       (disp_tready),
      .rel_tdata        (disp_tdata_pix),
      .rel_tuser        (disp_tuser),
      .rel_tlast        (disp_tlast),
      .rel_top_line_done(line_done[S_DISP]),
      .rel_chk_beats    (disp_beats)
  );

  assign disp_tdata = {(16 - PIX_W_OUT)'(0), disp_tdata_pix};

  // Commands
  csd_depth_out_cmd u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .top_cmd_abort    (flush[S_CMD]),
      .rel_cmd_flush    (src_flush[S_CMD]),
      .cmd_rel_count    (cmd_count),
      .desc_cmd_valid   (!read_q_empty && !rel_busy[S_CMD]),
      .desc_cmd         (read_q_rdata),
      .cmd_desc_pop     (read_pop),
      .cmd_path_rd_en   (synth_path_rd_en[S_CMD]),
      .cmd_path_rd_addr (synth_path_rd_addr[S_CMD]),
      .path_cmd_rd_data (path_synth_rd_data[S_CMD]),
      .cmd_rel_valid    (cmd_rel_valid),
      .cmd_rel_word     (cmd_rel_word),
      .rel_cmd_pop      (rel_cmd_pop),
      .cmd_top_done     (cmd_top_done),
      .cmd_top_done_desc(cmd_top_done_desc)
  );

  csd_depth_out_rel #(
      .DATA_W(CMD_WORD)
  ) u_cmd_rel (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_all_now       (in_all_now),
      .top_rel_abort    (abort_q[S_CMD]),
      .top_rel_hold     (flush[S_CMD]),
      .top_rel_chk_now  (chk_now),
      .top_rel_chk_next (chk_next),
      .top_rel_chk_seq  (chk_seq),
      .src_rel_count    (cmd_count),
      .rel_src_flush    (src_flush[S_CMD]),
      .rel_top_busy     (rel_busy[S_CMD]),
      .rel_top_tail     (rel_tail[S_CMD]),
      .rel_top_tail_end (rel_tail_end[S_CMD]),
      .rel_top_lost     (rel_lost[S_CMD]),
      .desc_rel_valid   (!cmd_q_empty),
      .desc_rel         (cmd_q_rdata),
      .rel_desc_pop     (cmd_pop),
      .src_rel_valid    (cmd_rel_valid),
      .src_rel_data     (cmd_rel_word),
      .rel_src_pop      (rel_cmd_pop),
      .rel_tvalid       (cmd_tvalid),
      .rel_tready       (cmd_tready),
      .rel_tdata        (cmd_tdata),
      .rel_tuser        (cmd_tuser),
      .rel_tlast        (cmd_tlast),
      .rel_top_line_done(line_done[S_CMD]),
      .rel_chk_beats    (cmd_beats)
  );

  // Window check
  assign chk_slot = chk_ptr[QA_W-1:0];
  assign chk_need_slot = chk_need_ptr[QA_W-1:0];

  csd_depth_out_window #(
      .QP_W   (QP_W),
      .STREAMS(STREAMS)
  ) u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_all_now        (in_all_now),
      .queue_win_wr_ptr  (wr_ptr_q),
      .queue_win_rt_ptr  (rt_ptr_q),
      .queue_win_retire  (retire),
      .win_queue_ptr     (chk_ptr),
      .queue_win_width   (queue_meta_q[chk_slot].set.width),
      .queue_win_delay   (queue_meta_q[chk_slot].set.out_delay),
      .queue_win_seq     (queue_meta_q[chk_slot].seq),
      .queue_win_ts      (queue_meta_q[chk_slot].ts),
      .queue_win_back    (queue_back_q[chk_slot]),
      .win_queue_need_ptr(chk_need_ptr),
      .queue_win_need_due(queue_due_q[chk_need_slot]),
      .top_win_done_ptr  ({done_ptr_q[S_CMD], done_ptr_q[S_DISP]}),
      .top_win_tail      (rel_tail),
      .top_win_tail_seq  (tail_seq_q),
      .top_win_tail_gone (tail_gone_q),
      .top_win_gone_seq  (tail_gone_seq_q),
      .top_win_tail_end  (tail_end_q),
      .top_win_drop      (drop_q),
      .win_top_drop_start(drop_start),
      .win_top_drop_more (drop_more),
      .win_top_chk_now   (chk_now),
      .win_top_chk_next  (chk_next),
      .win_top_chk_seq   (chk_seq)
  );

  // Drops
  // A dropping stream gives up every line it has been handed, finishing only the
  // one it is sending, and its stages are emptied for ABORT_CYCLES. A stream
  // found outside again while it still drops the frame before, which the line
  // control ends only at the next line 0, drops on to the line 0 after the newly
  // checked line. If that first line 0 is handed in the same cycle, the stream
  // starts a new drop, which gives it up again. A line still being finished
  // keeps its seq for the tail test.
  for (genvar s = 0; s < STREAMS; s++) begin : g_drop
    logic [QP_W-1:0] ahead;

    assign ahead = ctl_next - chk_ptr;
    assign drop_new[s] = drop_start[s] || (drop_more[s] && issue && drop_end[s]);
    assign drop_extend[s] = drop_more[s] && !(issue && drop_end[s]);
    assign flush[s] = abort_q[s] || (abort_cnt_q[s] != '0);
    assign held_off[s] = drop_q[s] || flush[s] || rel_busy[s];

    always_comb begin
      done_now[s] = done_ptr_q[s];
      if (drop_new[s]) begin
        done_now[s] = ctl_next;
      end else if (skip[s] || (line_done[s] && !drop_q[s])) begin
        done_now[s] = done_ptr_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_q[s] <= 1'b0;
        abort_q[s] <= 1'b0;
        abort_cnt_q[s] <= '0;
        passed_q[s] <= 1'b0;
        drop_ptr_q[s] <= '0;
        tail_seq_q[s] <= '0;
        tail_gone_q[s] <= 1'b0;
        tail_gone_seq_q[s] <= '0;
        tail_end_q[s] <= '0;
      end else begin
        abort_q[s] <= drop_new[s];
        if (abort_q[s]) begin
          abort_cnt_q[s] <= ($clog2(ABORT_CYCLES + 1))'(ABORT_CYCLES);
        end else if (abort_cnt_q[s] != '0) begin
          abort_cnt_q[s] <= abort_cnt_q[s] - 1'b1;
        end
        if (drop_new[s] && !rel_tail[s]) begin
          tail_seq_q[s] <= queue_meta_q[done_ptr_q[s][QA_W-1:0]+QA_W'(line_done[s])].seq;
        end
        // A line whose last beat goes in one of the two cycles after the check
        // was being sent at the check and ends before the drop reaches the
        // release stage, so it is kept as a tail that has ended. It was given
        // up at the drop and does not count as finished.
        if (rel_tail_end[s] || (line_done[s] && abort_q[s])) begin
          tail_gone_q[s] <= 1'b1;
          tail_gone_seq_q[s] <= tail_seq_q[s];
          tail_end_q[s] <= in_all_now;
        end else if (line_done[s] && drop_new[s]) begin
          tail_gone_q[s] <= 1'b1;
          tail_gone_seq_q[s] <= queue_meta_q[done_ptr_q[s][QA_W-1:0]].seq;
          tail_end_q[s] <= in_all_now;
        end else if (line_done[s]) begin
          tail_gone_q[s] <= 1'b0;
        end
        if (drop_new[s] || drop_extend[s]) begin
          drop_q[s] <= 1'b1;
          drop_ptr_q[s] <= chk_ptr;
          passed_q[s] <= (ahead != '0) && !ahead[QP_W-1];
        end else if (issue && drop_end[s]) begin
          drop_q[s] <= 1'b0;
        end else if (skip[s] && (ctl_ptr_q == drop_ptr_q[s])) begin
          passed_q[s] <= 1'b1;
        end
      end
    end
  end

  // A line parked for the stream is given up with its descriptors
  assign lost[S_DISP] = (abort_q[S_DISP] ? 4'(disp_q_count) + 4'(park_q[S_DISP]) : 4'd0)
                      + 4'(rel_lost[S_DISP]);
  assign lost[S_CMD]  = (abort_q[S_CMD] ? 4'(cmd_q_count) + 4'(park_q[S_CMD]) : 4'd0)
                      + 4'(rel_lost[S_CMD]);

  // Next line each reader still needs
  // While a stream is held off, this is the line after the last one that the line
  // control has handed on or dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_need_q <= '0;
      cmd_need_q  <= '0;
      ctl_need_q  <= '0;
    end else if (push && !seen_q) begin
      walk_need_q <= '{
          valid: 1'b1,
          seq: lbuf_synth_meta.seq,
          frame: lbuf_synth_meta.frame,
          line: lbuf_synth_meta.line
      };
      cmd_need_q <= '{
          valid: 1'b1,
          seq: lbuf_synth_meta.seq,
          frame: lbuf_synth_meta.frame,
          line: lbuf_synth_meta.line
      };
      ctl_need_q <= '{
          valid: 1'b1,
          seq: lbuf_synth_meta.seq,
          frame: lbuf_synth_meta.frame,
          line: lbuf_synth_meta.line
      };
    end else begin
      if (issue) begin
        ctl_need_q <= '{
            valid: 1'b1,
            seq: line_q.seq + 1'b1,
            frame: line_q.frame ^ line_q.last,
            line: line_q.last ? '0 : line_q.line + 1'b1
        };
      end
      if (held_off[S_DISP]) begin
        walk_need_q <= ctl_need_q;
      end else if (walk_top_done) begin
        walk_need_q.seq   <= walk_top_done_desc.seq + 1'b1;
        walk_need_q.frame <= walk_top_done_desc.frame ^ walk_top_done_desc.last;
        walk_need_q.line  <= walk_top_done_desc.last ? '0 : walk_top_done_desc.line + 1'b1;
      end
      if (held_off[S_CMD]) begin
        cmd_need_q <= ctl_need_q;
      end else if (cmd_top_done) begin
        cmd_need_q.seq   <= cmd_top_done_desc.seq + 1'b1;
        cmd_need_q.frame <= cmd_top_done_desc.frame ^ cmd_top_done_desc.last;
        cmd_need_q.line  <= cmd_top_done_desc.last ? '0 : cmd_top_done_desc.line + 1'b1;
      end
    end
  end

  // Nothing is read from the line rings, so the hold on csd_lbuf covers only
  // the line metadata still in its FIFO. Holding the lines not yet sent would
  // let csd_lbuf count a stream held within its window as an overrun.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_seq_q <= '0;
    end else if (push) begin
      lbuf_seq_q <= lbuf_synth_meta.seq + 1'b1;
    end
  end

  // Holds of the reader further behind
  assign need_diff = walk_need_q.seq - cmd_need_q.seq;
  assign need_old  = need_diff[LSEQ_W-1] ? walk_need_q : cmd_need_q;

  // Frame starts by number
  // A number skipped for a frame without lines has no start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fnum_has_q <= '0;
      fnum_par_q <= '0;
    end else if (push && (lbuf_synth_meta.line == '0)) begin
      fnum_has_q[push_fnum] <= 1'b1;
      fnum_par_q[push_fnum] <= lbuf_synth_meta.frame;
      if (push_skip) begin
        fnum_has_q[push_fnum_q+1'b1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && (lbuf_synth_meta.line == '0)) begin
      fnum_start_q[push_fnum] <= lbuf_synth_meta.seq;
    end
  end

  // Published path hold
  // csd_path counts our frames by the parity changes of the hold, but a stream
  // that is dropped takes the line control's need at once, which can lie
  // frames ahead. The published hold therefore enters one frame a cycle, at
  // its line 0, while the need lies past the start of the frame after that,
  // and it never moves back within a frame.
  assign step_fnum = pub_fnum_q + (fnum_has_q[pub_fnum_q+1'b1] ? FNUM_W'(1) : FNUM_W'(2));
  assign step_past = push_fnum_q - step_fnum;
  assign pub_ahead = need_old.seq - pub_seq_q;
  assign step_ahead = need_old.seq - fnum_start_q[step_fnum];
  assign step_in = !step_past[FNUM_W-1] && fnum_has_q[step_fnum] && !step_ahead[LSEQ_W-1];

  assign over_fnum = step_fnum + (fnum_has_q[step_fnum+1'b1] ? FNUM_W'(1) : FNUM_W'(2));
  assign over_past = push_fnum_q - over_fnum;
  assign over_ahead = need_old.seq - fnum_start_q[over_fnum];
  assign step_over  = step_in && !over_past[FNUM_W-1] && fnum_has_q[over_fnum]
                   && !over_ahead[LSEQ_W-1];

  // The published hold shows the need's parity and line, while the published
  // frame number can already be the next frame's. A need with the other parity
  // at line 0 guesses the frame after it, and one at a later line rests past
  // the end of the frame before it.
  assign step_mnum = fnum_mnum_q[step_fnum] + mnum_shift(need_old.frame != fnum_par_q[step_fnum]);
  assign pub_mnum = fnum_mnum_q[pub_fnum_q] + mnum_shift(need_old.frame != fnum_par_q[pub_fnum_q]);

  function automatic logic [MARK_NUM_W-1:0] mnum_shift(logic other_parity);
    if (!other_parity) begin
      mnum_shift = '0;
    end else if (need_old.line == '0) begin
      mnum_shift = MARK_NUM_W'(1);
    end else begin
      mnum_shift = '1;
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_hold_q <= '0;
      lbuf_hold_q <= '0;
      pub_fnum_q  <= '0;
      pub_seq_q   <= '0;
    end else if (seen_q) begin
      if (step_over) begin
        path_hold_q <= '{
            valid: 1'b1,
            frame: fnum_par_q[step_fnum],
            num: fnum_mnum_q[step_fnum],
            line: '0
        };
        pub_fnum_q <= step_fnum;
        pub_seq_q <= fnum_start_q[step_fnum];
      end else if (step_in) begin
        path_hold_q <= '{valid: 1'b1, frame: need_old.frame, num: step_mnum, line: need_old.line};
        pub_fnum_q  <= step_fnum;
        pub_seq_q   <= need_old.seq;
      end else if (!pub_ahead[LSEQ_W-1]) begin
        path_hold_q <= '{valid: 1'b1, frame: need_old.frame, num: pub_mnum, line: need_old.line};
        pub_seq_q   <= need_old.seq;
      end
      lbuf_hold_q <= '{valid: 1'b1, seq: lbuf_seq_q};
    end else begin
      path_hold_q <= '{
          valid: lbuf_synth_meta_valid,
          frame: lbuf_synth_meta.frame,
          num: '0,
          line: lbuf_synth_meta.line
      };
      lbuf_hold_q <= '{valid: lbuf_synth_meta_valid, seq: lbuf_synth_meta.seq};
      pub_fnum_q <= push_fnum;
      pub_seq_q <= lbuf_synth_meta.seq;
    end
  end

  assign synth_path_hold  = path_hold_q;
  assign synth_lbuf_hold  = lbuf_hold_q;

  // Overruns owed per stream
  assign owed_pay[S_DISP] = (owed_q[S_DISP] != '0);
  assign owed_pay[S_CMD]  = (owed_q[S_CMD] != '0) && !owed_pay[S_DISP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        owed_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        owed_q[s] <= owed_q[s] + OWED_W'(lost[s]) + OWED_W'(skip[s]) - OWED_W'(owed_pay[s]);
      end
    end
  end

  // Events
  // Late lines and frame ends are counted once a line has left or been dropped on
  // both streams.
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

  assign depth_csr_evt = evt_q;

  assign unused_ok = ^{walk_q_count, read_q_count, disp_beats, cmd_beats, walk_top_done_desc,
                       cmd_top_done_desc, need_old.valid, chk_need_ptr[QA_W], line_q.pset};

endmodule
