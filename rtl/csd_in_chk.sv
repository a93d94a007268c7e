// Checker for csd_in

// Resets are sampled by disable iff, which is not a synchronous use in the design
/* verilator lint_off SYNCASYNCNET */

// Only the control fields of the streams are checked here, the pixel data
// and the right camera's line starts are left to the testbench
/* verilator lint_off UNUSEDSIGNAL */
module csd_in_chk
  import csd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      caml_tready,
    input logic                      camr_tready,
    input csd_params_t               csr_all_params    [PSETS],
    input logic                      in_lbuf_pix_valid,
    input csd_pix_pair_t             in_lbuf_pix,
    input logic                      in_lbuf_line_valid,
    input csd_line_meta_t            in_lbuf_line,
    input logic                      in_all_sof_valid,
    input logic                      in_all_sof_frame,
    input logic                      in_all_eof_valid,
    input csd_frame_end_t            in_all_eof,
    input logic           [TS_W-1:0] in_all_now,
    input csd_evt_t                  in_csr_evt,
    input csd_evt_t                  in_csr_evt_r,
    input logic           [CAMS-1:0] err_cam,
    input logic                      err_missing,
    input logic           [CAMS-1:0] err_lane,
    input logic           [     2:0] err_new,
    input logic           [CAMS-1:0] cam_overflow,
    input logic                      overflow_q,
    input logic                      in_frame_q,
    input logic                      emit,
    input logic                      start_frame,
    input logic                      line_start_q,
    input logic           [CAMS-1:0] head_first,
    input logic                      ts_push,
    input logic                      ts_pop,
    input logic                      ts_empty,
    input logic                      ts_full,
    input logic           [CAMS-1:0] head_stale,
    input logic           [CAMS-1:0] head_live,
    input logic           [CAMS-1:0] head_sof,
    input logic           [CAMS-1:0] head_last,
    input logic           [CAMS-1:0] head_stop,
    input logic           [CAMS-1:0] pad_q,
    input logic           [CAMS-1:0] disc_q,
    input logic           [CAMS-1:0] skip_q,
    input logic                      late_drop,
    input logic                      x_last_q,
    input logic                      line_done,
    input logic                      cut_q,
    input logic                      stop_q,
    input logic                      close_early
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam csd_yc_t BLACK_YC = '{c: BLACK_C, y: BLACK_Y};

  logic [    XW-1:0] expect_x_q;
  logic [LINE_W-1:0] expect_line_q;
  logic [LINE_W-1:0] lines_q;
  logic              frame_q;
  logic              started_q;
  logic              running_q;
  logic              sof_prev_q;
  logic              eol_prev_q;
  logic [LINE_W-1:0] line_prev_q;
  logic [  TS_W-1:0] now_prev_q;
  logic [       2:0] err_new_q;
  logic              cut_s1;
  logic              cut_s2;
  logic              cut_wait_q;
  logic [    XW+1:0] cut_cycles_q;

  // Reference counters for the pair stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_x_q <= '0;
      expect_line_q <= '0;
      lines_q <= '0;
      frame_q <= 1'b1;
      started_q <= 1'b0;
      running_q <= 1'b0;
      sof_prev_q <= 1'b0;
      eol_prev_q <= 1'b0;
      line_prev_q <= '0;
      now_prev_q <= '0;
      err_new_q <= '0;
      cut_s1 <= 1'b0;
      cut_s2 <= 1'b0;
      cut_wait_q <= 1'b0;
      cut_cycles_q <= '0;
    end else begin
      cut_s1 <= cut_q;
      cut_s2 <= cut_s1;
      if (overflow_q && in_frame_q && !line_start_q) begin
        cut_wait_q   <= 1'b1;
        cut_cycles_q <= '0;
      end else if (in_all_eof_valid) begin
        cut_wait_q <= 1'b0;
      end else if (cut_wait_q) begin
        cut_cycles_q <= cut_cycles_q + 1'b1;
      end
      running_q   <= 1'b1;
      err_new_q   <= err_new;
      sof_prev_q  <= in_all_sof_valid;
      eol_prev_q  <= in_lbuf_pix_valid && in_lbuf_pix.eol;
      line_prev_q <= in_lbuf_pix.line;
      now_prev_q  <= in_all_now;
      if (in_lbuf_pix_valid) begin
        expect_x_q <= in_lbuf_pix.eol ? '0 : in_lbuf_pix.x + 1'b1;
        if (in_lbuf_pix.eol) begin
          expect_line_q <= in_lbuf_pix.line + 1'b1;
        end
      end
      if (in_lbuf_line_valid) begin
        lines_q <= lines_q + 1'b1;
      end
      if (in_all_sof_valid) begin
        expect_x_q <= '0;
        expect_line_q <= '0;
        lines_q <= '0;
        frame_q <= in_all_sof_frame;
        started_q <= 1'b1;
      end
    end
  end

  // Cameras never stall
  assert property (@(posedge clk) disable iff (!rst_n) caml_tready && camr_tready)
  else $error("csd_in: tready low outside reset");

  // Pair stream
  assert property (@(posedge clk) disable iff (!rst_n)
    in_lbuf_pix_valid |-> in_lbuf_pix.x == expect_x_q && in_lbuf_pix.line == expect_line_q)
  else $error("csd_in: pair out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_lbuf_pix_valid |-> in_lbuf_pix.frame == frame_q && started_q)
  else $error("csd_in: pair with the wrong frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_lbuf_pix_valid
      |-> in_lbuf_pix.eol == (in_lbuf_pix.x == csr_all_params[in_lbuf_pix.pset].width - 1'b1))
  else $error("csd_in: eol not at W - 1");

  // Start of frame timing
  assert property (@(posedge clk) disable iff (!rst_n)
    in_all_sof_valid |=> in_lbuf_pix_valid && (in_lbuf_pix.x == '0) && (in_lbuf_pix.line == '0))
  else $error("csd_in: no first pair after sof");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_lbuf_pix_valid && (in_lbuf_pix.x == '0) && (in_lbuf_pix.line == '0) |-> sof_prev_q)
  else $error("csd_in: first pair without sof");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_all_sof_valid && started_q |-> in_all_sof_frame != frame_q)
  else $error("csd_in: frame parity did not toggle");

  // Frames between whole lines
  assert property (@(posedge clk) disable iff (!rst_n) in_all_sof_valid |-> expect_x_q == '0)
  else $error("csd_in: sof after a line without eol, at x %0d", expect_x_q);

  assert property (@(posedge clk) disable iff (!rst_n)
    in_all_eof_valid |-> expect_x_q == '0 && !in_lbuf_pix_valid)
  else $error("csd_in: eof after a line without eol, at x %0d", expect_x_q);

  // Line close timing
  assert property (@(posedge clk) disable iff (!rst_n)
    in_lbuf_pix_valid && in_lbuf_pix.eol |=> in_lbuf_line_valid)
  else $error("csd_in: line meta missing");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_lbuf_line_valid |-> eol_prev_q && in_lbuf_line.line == line_prev_q
      && in_lbuf_line.frame == frame_q)
  else $error("csd_in: line meta without its line");

  // Frame close line count
  assert property (@(posedge clk) disable iff (!rst_n)
      in_all_eof_valid
      |-> in_all_eof.lines == lines_q && in_all_eof.frame == frame_q && !in_lbuf_line_valid)
  else $error("csd_in: eof line count");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_all_eof_valid |-> in_all_eof.lines <= csr_all_params[in_all_eof.pset].height)
  else $error("csd_in: eof past H");

  // Overflow is never silent
  assert property (@(posedge clk) disable iff (!rst_n) |cam_overflow |=> overflow_q)
  else $error("csd_in: overflow not taken");

  assert property (@(posedge clk) disable iff (!rst_n) overflow_q |=> in_csr_evt.overrun)
  else $error("csd_in: overflow not counted");

  assert property (@(posedge clk) disable iff (!rst_n)
    overflow_q && in_frame_q && line_start_q |-> ##4 in_all_eof_valid && in_all_eof.bad)
  else $error("csd_in: overflow did not close the frame");

  // Overflow in mid-line
  assert property (@(posedge clk) disable iff (!rst_n)
    in_lbuf_pix_valid && cut_s2 |-> in_lbuf_pix.left == BLACK_YC && in_lbuf_pix.right == BLACK_YC)
  else $error("csd_in: pair after an overflow in mid-line is not black");

  assert property (@(posedge clk) disable iff (!rst_n)
    cut_q && line_done |-> ##4 in_all_eof_valid && in_all_eof.bad)
  else $error("csd_in: line finished after an overflow did not close the frame");

  assert property (@(posedge clk) disable iff (!rst_n)
    cut_wait_q |-> !in_all_sof_valid && cut_cycles_q <= (XW + 2)'(W_MAX + 8))
  else $error("csd_in: frame cut by an overflow still open after %0d cycles", cut_cycles_q);

  // Frame ended by the wait for a left line
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_q && in_frame_q && line_start_q && !overflow_q |-> close_early && err_missing)
  else $error("csd_in: frame not closed after the wait for a left line");

  // Stop entries
  assert property (@(posedge clk) disable iff (!rst_n)
    !overflow_q && head_live[0] && head_stop[0]
    |-> disc_q[0] || skip_q[0] || (in_frame_q && !line_start_q && !pad_q[0]))
  else $error("csd_in: left stop entry outside a line");

  assert property (@(posedge clk) disable iff (!rst_n)
    !overflow_q && head_live[1] && head_stop[1]
    |-> disc_q[1] || skip_q[1] || (in_frame_q && !line_start_q && !pad_q[1]))
  else $error("csd_in: right stop entry outside a line");

  // Frames dropped for their wait
  // The account is kept again from the lines that leave, each taking its W of
  // output time after its timestamp or after the line before.
  logic [TS_W-1:0] out_busy_q;
  logic            out_busy_valid_q;
  logic [TS_W-1:0] out_wait;

  assign out_wait = out_busy_q - in_lbuf_line.ts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy_q <= '0;
      out_busy_valid_q <= 1'b0;
    end else if (in_lbuf_line_valid) begin
      out_busy_valid_q <= 1'b1;
      out_busy_q <= ((out_busy_valid_q && !out_wait[TS_W-1]) ? out_busy_q : in_lbuf_line.ts)
          + TS_W'(in_lbuf_line.set.width);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    in_lbuf_line_valid && in_lbuf_line.line == '0 && out_busy_valid_q && !out_wait[TS_W-1]
    |-> out_wait <= TS_W'(IN_WAIT_MAX))
  else $error("csd_in: line 0 waits %0d cycles behind the lines before it", out_wait);

  // Frames dropped for the Y/C ring
  // The ring account is kept again from the lines that leave, with the period
  // of consecutive lines of one frame and the settings of the line before.
  logic [TS_W-1:0] out_ring_q;
  logic [TS_W-1:0] out_period_q;
  logic            out_period_valid_q;
  logic [TS_W-1:0] out_prev_ts_q;
  logic [TS_W-1:0] out_prev_delay_q;
  logic [TS_W-1:0] out_prev_width_q;
  logic [TS_W-1:0] out_period;
  logic [TS_W-1:0] out_end;
  logic [TS_W-1:0] out_fifty;
  logic [TS_W-1:0] out_cap;
  logic [TS_W-1:0] out_ring_room;

  assign out_period = (in_lbuf_line.line != '0) ? in_lbuf_line.ts - out_prev_ts_q : out_period_q;
  assign out_end = ((out_busy_valid_q && !out_wait[TS_W-1]) ? out_busy_q : in_lbuf_line.ts)
      + TS_W'(in_lbuf_line.set.width);
  assign out_fifty = out_period_q * TS_W'(50);
  assign out_cap = out_fifty - out_prev_width_q - TS_W'(64);
  assign out_ring_room = in_lbuf_line.ts + out_fifty - out_ring_q - (($signed(
      out_cap
  ) < $signed(
      out_prev_delay_q
  )) ? out_cap : out_prev_delay_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ring_q <= '0;
      out_period_q <= '0;
      out_period_valid_q <= 1'b0;
      out_prev_ts_q <= '0;
      out_prev_delay_q <= '0;
      out_prev_width_q <= '0;
    end else if (in_lbuf_line_valid) begin
      out_ring_q <= ($signed(
          out_ring_q + out_period - out_end
      ) < 0) ? out_end : out_ring_q + out_period;
      out_period_q <= out_period;
      out_period_valid_q <= out_period_valid_q || (in_lbuf_line.line != '0);
      out_prev_ts_q <= in_lbuf_line.ts;
      out_prev_delay_q <= TS_W'(in_lbuf_line.set.out_delay);
      out_prev_width_q <= TS_W'(in_lbuf_line.set.width);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    in_lbuf_line_valid && in_lbuf_line.line == '0 && out_period_valid_q
    |-> !out_ring_room[TS_W-1])
  else $error("csd_in: line 0 sent %0d cycles inside the ring bound", -$signed(out_ring_room));

  assert property (@(posedge clk) disable iff (!rst_n) late_drop |=> in_csr_evt.overrun)
  else $error("csd_in: late frame not counted");

  assert property (@(posedge clk) disable iff (!rst_n) (skip_q != '0) |-> !emit && !in_frame_q)
  else $error("csd_in: pair taken while a late frame is skipped");

  // Timestamp queue in step
  assert property (@(posedge clk) disable iff (!rst_n)
    emit && (line_start_q || start_frame) |-> head_first[0])
  else $error("csd_in: line start pair without a left line start");

  assert property (@(posedge clk) disable iff (!rst_n) ts_pop |-> !ts_empty)
  else $error("csd_in: timestamp queue empty");

  assert property (@(posedge clk) disable iff (!rst_n) ts_push |-> !ts_full)
  else $error("csd_in: left line start with the timestamp queue full");

  // An overflow only while no stale entry is left
  assert property (@(posedge clk) disable iff (!rst_n) overflow_q |-> $past(head_stale == '0))
  else $error("csd_in: overflow while the skids are flushed");

  // Time base
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q |-> in_all_now == now_prev_q + 1'b1)
  else $error("csd_in: time base skipped");

  // Exact line errors
  // Each error the aligner finds in a cycle has a lane bit of its own and is one
  // line_err pulse in the next cycle, so no count is kept in between.
  assert property (@(posedge clk) disable iff (!rst_n) 32'(err_new) == $countones(err_lane))
  else
    $error(
        "csd_in: %0d line errors in one cycle merged into %0d events", err_new, $countones(err_lane)
    );

  assert property (@(posedge clk) disable iff (!rst_n) !(err_missing && err_cam[0]))
  else $error("csd_in: missing lines and a left camera error in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
    running_q |-> 32'(in_csr_evt.line_err) + 32'(in_csr_evt_r.line_err) == 32'(err_new_q))
  else
    $error(
        "csd_in: %0d line errors found, %0d line_err events sent",
        err_new_q,
        32'(in_csr_evt.line_err) + 32'(in_csr_evt_r.line_err)
    );

  assert property (@(posedge clk) disable iff (!rst_n) err_lane[0] |=> in_csr_evt.line_err)
  else $error("csd_in: left lane line error not sent");

  assert property (@(posedge clk) disable iff (!rst_n) err_lane[1] |=> in_csr_evt_r.line_err)
  else $error("csd_in: right lane line error not sent");

  // Event sources
  assert property (@(posedge clk) disable iff (!rst_n)
    !(in_csr_evt.late_prior || in_csr_evt.late_line || in_csr_evt.dram_err || in_csr_evt.g_search
      || in_csr_evt.g_keep || in_csr_evt.g_reject || in_csr_evt.l_search || in_csr_evt.l_keep
      || in_csr_evt.l_reject || in_csr_evt.textured || in_csr_evt.frame_done
      || in_csr_evt.map_done))
  else $error("csd_in: foreign event");

  assert property (@(posedge clk) disable iff (!rst_n)
    !(in_csr_evt_r.overrun || in_csr_evt_r.late_prior || in_csr_evt_r.late_line
      || in_csr_evt_r.dram_err || in_csr_evt_r.g_search || in_csr_evt_r.g_keep
      || in_csr_evt_r.g_reject || in_csr_evt_r.l_search || in_csr_evt_r.l_keep
      || in_csr_evt_r.l_reject || in_csr_evt_r.textured || in_csr_evt_r.frame_done
      || in_csr_evt_r.map_done))
  else $error("csd_in: foreign event on the right camera's source");

  // Cover points
  logic [CAMS-1:0] cam_short;
  logic [CAMS-1:0] cam_long;
  logic [CAMS-1:0] cam_cut;
  logic [CAMS-1:0] cam_extra;
  logic [CAMS-1:0] cam_pause;

  assign cam_short = ~pad_q & head_last;
  assign cam_long  = ~pad_q & ~head_last;
  assign cam_cut   = ~pad_q & head_live & head_sof;
  assign cam_extra = ~disc_q & head_live & ~head_sof & ~head_stop;
  assign cam_pause = ~pad_q & head_live & head_stop;

  cov_in_short_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_frame_q && emit && !x_last_q && (cam_short != '0));
  cov_in_long_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_frame_q && emit && x_last_q && (cam_long != '0));
  cov_in_line_cut_by_sof :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_frame_q && !line_start_q && !overflow_q && (cam_cut != '0));
  cov_in_line_ended_by_pause :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_frame_q && !line_start_q && !overflow_q && (cam_pause != '0));
  cov_in_missing_line :
  cover property (@(posedge clk) disable iff (!rst_n) err_missing);
  cov_in_extra_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    !in_frame_q && !overflow_q && (cam_extra != '0));
  cov_in_skid_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_q && !in_frame_q);
  cov_in_skid_overrun_frame :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_q && in_frame_q);

endmodule

bind csd_in csd_in_chk u_csd_in_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .caml_tready       (caml_tready),
    .camr_tready       (camr_tready),
    .csr_all_params    (csr_all_params),
    .in_lbuf_pix_valid (in_lbuf_pix_valid),
    .in_lbuf_pix       (in_lbuf_pix),
    .in_lbuf_line_valid(in_lbuf_line_valid),
    .in_lbuf_line      (in_lbuf_line),
    .in_all_sof_valid  (in_all_sof_valid),
    .in_all_sof_frame  (in_all_sof_frame),
    .in_all_eof_valid  (in_all_eof_valid),
    .in_all_eof        (in_all_eof),
    .in_all_now        (in_all_now),
    .in_csr_evt        (in_csr_evt),
    .in_csr_evt_r      (in_csr_evt_r),
    .err_cam           (err_cam),
    .err_missing       (err_missing),
    .err_lane          (err_lane),
    .err_new           (err_new),
    .cam_overflow      (cam_overflow),
    .overflow_q        (overflow_q),
    .in_frame_q        (in_frame_q),
    .emit              (emit),
    .start_frame       (start_frame),
    .line_start_q      (line_start_q),
    .head_first        (head_first),
    .ts_push           (ts_push),
    .ts_pop            (ts_pop),
    .ts_empty          (ts_empty),
    .ts_full           (ts_full),
    .head_stale        (head_stale),
    .head_live         (head_live),
    .head_sof          (head_sof),
    .head_last         (head_last),
    .head_stop         (head_stop),
    .pad_q             (pad_q),
    .disc_q            (disc_q),
    .skip_q            (skip_q),
    .late_drop         (late_drop),
    .x_last_q          (x_last_q),
    .line_done         (line_done),
    .cut_q             (cut_q),
    .stop_q            (stop_q),
    .close_early       (close_early)
);
