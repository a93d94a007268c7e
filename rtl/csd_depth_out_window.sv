// Output window check of csd_depth_out.
// A pointer walks the line queue in order. For the first line of each path
// interval it forms the check time from the timestamp and the line's own OUT_DELAY,
// less the lead W / 2 + LEAD_BASE and W + 64 cycles, but no earlier than the due
// time of the last line that must be done, and waits for it. A
// stream is then outside its window when too many lines before the line are
// unfinished, or when a line it is still finishing from an earlier drop lies at
// or before the last line that must be done.

module csd_depth_out_window
  import csd_pkg::*;
  import csd_depth_out_pkg::*;
#(
    parameter int unsigned QP_W = 4,
    parameter int unsigned STREAMS = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] in_all_now,

    // Line queue
    input  logic [  QP_W-1:0] queue_win_wr_ptr,
    input  logic [  QP_W-1:0] queue_win_rt_ptr,
    input  logic              queue_win_retire,
    output logic [  QP_W-1:0] win_queue_ptr,
    input  logic [    XW-1:0] queue_win_width,
    input  logic [ DLY_W-1:0] queue_win_delay,
    input  logic [LSEQ_W-1:0] queue_win_seq,
    input  logic [  TS_W-1:0] queue_win_ts,
    input  logic [BACK_W-1:0] queue_win_back,

    // Last line that must be finished
    output logic [QP_W-1:0] win_queue_need_ptr,
    input  logic [TS_W-1:0] queue_win_need_due,

    // Streams
    input  logic [STREAMS-1:0][  QP_W-1:0] top_win_done_ptr,
    input  logic [STREAMS-1:0]             top_win_tail,
    input  logic [STREAMS-1:0][LSEQ_W-1:0] top_win_tail_seq,
    input  logic [STREAMS-1:0]             top_win_tail_gone,
    input  logic [STREAMS-1:0][LSEQ_W-1:0] top_win_gone_seq,
    input  logic [STREAMS-1:0][  TS_W-1:0] top_win_tail_end,
    input  logic [STREAMS-1:0]             top_win_drop,
    output logic [STREAMS-1:0]             win_top_drop_start,
    output logic [STREAMS-1:0]             win_top_drop_more,

    // Check cycle ahead
    output logic              win_top_chk_now,
    output logic              win_top_chk_next,
    output logic [LSEQ_W-1:0] win_top_chk_seq
);

  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_RELEASE,
    CHK_DEADLINE,
    CHK_PICK,
    CHK_SETTLE,
    CHK_WAIT
  } chk_state_e;

  chk_state_e              state_q;
  chk_state_e              state_d;
  logic       [  QP_W-1:0] ptr_q;
  logic       [LSEQ_W-1:0] seq_q;
  logic       [  TS_W-1:0] ts_q;
  logic       [BACK_W-1:0] back_q;
  logic       [    XW-1:0] width_q;
  logic       [ DLY_W-1:0] delay_q;
  logic       [  TS_W-1:0] lead_q;
  logic       [  TS_W-1:0] release_q;
  logic       [  TS_W-1:0] deadline_q;
  logic       [  QP_W-1:0] need_ptr_q;
  logic       [  QP_W-1:0] need_age;
  logic                    need_live_q;
  logic       [  TS_W-1:0] need_due_q;
  logic       [  TS_W-1:0] due_diff;
  logic       [  TS_W-1:0] time_q;
  logic                    now_q;
  logic                    next_q;
  logic       [  TS_W-1:0] diff;
  logic                    dead_q;
  logic                    fire;
  logic       [  TS_W-1:0] early_diff;
  logic                    early_q;
  logic                    skip;
  logic       [LSEQ_W-1:0] need_seq;

  // A line that retires before its check was dropped on both streams
  assign skip = queue_win_retire && (queue_win_rt_ptr == ptr_q);
  assign fire = (state_q == CHK_WAIT) && (dead_q || (back_q == '0)) && !skip;
  assign diff = in_all_now - time_q;

  always_comb begin
    state_d = state_q;
    case (state_q)
      CHK_IDLE: state_d = (ptr_q != queue_win_wr_ptr) ? CHK_RELEASE : CHK_IDLE;
      CHK_RELEASE: state_d = CHK_DEADLINE;
      CHK_DEADLINE: state_d = CHK_PICK;
      CHK_PICK: state_d = CHK_SETTLE;
      CHK_SETTLE: state_d = CHK_WAIT;
      CHK_WAIT: state_d = fire ? CHK_IDLE : CHK_WAIT;
      default: state_d = CHK_IDLE;
    endcase
    if (skip) begin
      state_d = CHK_IDLE;
    end
  end

  // The drop reaches the release stage of a stream two cycles after the check
  // cycle, so the stream is told of the check cycle a cycle ahead and starts no
  // line there that the check could drop (csd_depth_out_rel).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CHK_IDLE;
      ptr_q   <= '0;
      dead_q  <= 1'b0;
      now_q   <= 1'b0;
      next_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      dead_q <= !diff[TS_W-1];
      now_q   <= ((state_q == CHK_SETTLE) || ((state_q == CHK_WAIT) && !fire))
               && (back_q != '0) && (in_all_now + 1'b1 == time_q);
      next_q <= now_q;
      if (fire || skip) begin
        ptr_q <= ptr_q + 1'b1;
      end
    end
  end

  // Check time
  always_ff @(posedge clk) begin
    case (state_q)
      CHK_IDLE: begin
        seq_q   <= queue_win_seq;
        ts_q    <= queue_win_ts;
        back_q  <= queue_win_back;
        width_q <= queue_win_width;
        delay_q <= queue_win_delay;
      end
      CHK_RELEASE: begin
        release_q  <= ts_q + TS_W'(delay_q);
        lead_q     <= TS_W'(width_q >> 1) + TS_W'(width_q) + TS_W'(LEAD_BASE + 64);
        need_seq   <= seq_q - LSEQ_W'(back_q);
        need_ptr_q <= ptr_q - QP_W'(back_q);
      end
      CHK_DEADLINE: begin
        deadline_q  <= release_q - lead_q;
        need_live_q <= !need_age[QP_W-1];
        need_due_q  <= queue_win_need_due;
      end
      CHK_PICK: begin
        time_q <= (need_live_q && !due_diff[TS_W-1]) ? need_due_q : deadline_q;
      end
      default: begin
      end
    endcase
  end

  // The check never comes before the last line that must be finished is due, that
  // is, before a ready sink can have taken its last beat. A line that has retired
  // is finished on both streams.
  assign need_age   = need_ptr_q - queue_win_rt_ptr;
  assign due_diff   = need_due_q - deadline_q;

  // Tail test from the usual check time
  // A check that waits for a line still due can come after the deadline of the
  // checked line. A stream that ends a tail from an earlier drop in that wait
  // would take up line 0 too late to walk it, so the tail is looked for from
  // W + 64 cycles before the deadline on, as at an ordinary check.
  assign early_diff = in_all_now - deadline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= 1'b0;
    end else begin
      early_q <= ((state_q == CHK_SETTLE) || (state_q == CHK_WAIT)) && !early_diff[TS_W-1];
    end
  end

  assign win_queue_ptr = ptr_q;
  assign win_queue_need_ptr = need_ptr_q;
  assign win_top_chk_now = now_q;
  assign win_top_chk_next = next_q;
  assign win_top_chk_seq = need_seq;

  // Streams outside their window
  // In a run of one-line frames the early time of a line 0 can pass while we
  // still wait for the check of the line 0 before, and a tail can end in that
  // wait. The stream keeps the line and end time of its last tail, so every
  // check compares that end with its own early time.
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    logic [  QP_W-1:0] unfinished;
    logic [LSEQ_W-1:0] tail_diff;
    logic              tail_now;
    logic              tail_q;
    logic [LSEQ_W-1:0] gone_diff;
    logic [  TS_W-1:0] end_diff;
    logic              ended_late_q;
    logic              outside;

    assign unfinished = ptr_q - top_win_done_ptr[s];
    assign tail_diff = need_seq - top_win_tail_seq[s];
    assign tail_now = top_win_tail[s] && !tail_diff[LSEQ_W-1];
    assign gone_diff = need_seq - top_win_gone_seq[s];
    assign end_diff = deadline_q - top_win_tail_end[s];
    assign outside = (back_q != '0) && ((!unfinished[QP_W-1] && (unfinished >= QP_W'(back_q)))
                  || tail_now || tail_q || ended_late_q);
    assign win_top_drop_start[s] = fire && outside && !top_win_drop[s];
    assign win_top_drop_more[s] = fire && outside && top_win_drop[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q <= 1'b0;
        ended_late_q <= 1'b0;
      end else begin
        tail_q <= ((state_q == CHK_SETTLE) || ((state_q == CHK_WAIT) && !fire))
                && (tail_q || (early_q && tail_now));
        ended_late_q <= ((state_q == CHK_SETTLE) || ((state_q == CHK_WAIT) && !fire))
                      && top_win_tail_gone[s] && !gone_diff[LSEQ_W-1] && end_diff[TS_W-1];
      end
    end
  end

endmodule
