// Checker for csd_synth

module csd_synth_chk
  import csd_pkg::*;
  import csd_synth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [EYES-1:0] eye_tvalid,
    input logic [EYES-1:0] eye_tready,
    input logic [EYES-1:0][23:0] eye_tdata,
    input logic [EYES-1:0][1:0] eye_tuser,
    input logic [EYES-1:0] eye_tlast,
    input logic [EYES-1:0][XW-1:0] eye_width,
    input logic [EYES-1:0][CAMS-1:0] rd_req,
    input csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] rd_addr,
    input logic [EYES-1:0][CAMS-1:0] rd_gnt,
    input logic [EYES-1:0][CAMS-1:0] rd_rvalid,
    input csd_hold_t lbuf_hold,
    input logic [EYES-1:0] path_rd_en,
    input csd_path_addr_t [EYES-1:0] path_rd_addr,
    input logic [EYES-1:0][CAMS-1:0] wordq_full,
    input logic [EYES-1:0][CAMS-1:0][$clog2(WORDQ_DEPTH+1)-1:0] wordq_room,
    input logic [EYES-1:0][$clog2(REC_WORDS+1)-1:0] recq_words,
    input logic [EYES-1:0] pixq_full,
    input logic [EYES-1:0] pixq_push,
    input logic [$clog2(LINEQ_DEPTH):0] lineq_used,
    input logic [EYES-1:0][$clog2(LINEQ_DEPTH):0] eye_taken,
    input logic [EYES-1:0][$clog2(LINEQ_DEPTH):0] eye_ahead,
    input logic [EYES-1:0] eye_drop,
    input logic [EYES-1:0] eye_take,
    input logic [EYES-1:0] eye_abort_busy,
    input logic [EYES-1:0] eye_flush_end,
    input logic [EYES-1:0][CAMS-1:0] wordq_empty,
    input logic [EYES-1:0][OWED_W-1:0] owed,
    input logic [EYES-1:0][2:0] lost,
    input logic [EYES-1:0] drop_start,
    input logic [EYES-1:0] abort,
    input logic [EYES-1:0] line_done,
    input logic chk_fire,
    input logic [BACK_W-1:0] chk_back,
    input logic [EYES-1:0][$clog2(LINEQ_DEPTH):0] unfinished,
    input logic late_line,
    input logic hold_eyes,
    input logic [NUM_W-1:0] hold_step,
    input logic [NUM_W-1:0] hold_num,
    input logic [EYES-1:0][NUM_W-1:0] need_num,
    input logic [EYES-1:0][NUM_W-1:0] take_num,
    input logic [EYES-1:0] eye_late,
    input logic [EYES-1:0] rewind
);

  logic [EYES-1:0][XW-1:0] count_q;
  logic [EYES-1:0]         hs;

  // Pixels per line
  for (genvar e = 0; e < EYES; e++) begin : g_eye
    assign hs[e] = eye_tvalid[e] && eye_tready[e];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[e] <= '0;
      end else if (hs[e]) begin
        count_q[e] <= eye_tlast[e] ? '0 : count_q[e] + 1'b1;
      end
    end

    // AXI4-Stream hold
    assert property (@(posedge clk) disable iff (!rst_n)
      eye_tvalid[e] && !eye_tready[e] |=> eye_tvalid[e])
    else $error("csd_synth: eye %0d dropped tvalid before tready", e);
    assert property (@(posedge clk) disable iff (!rst_n)
      eye_tvalid[e] && !eye_tready[e]
      |=> $stable(
        eye_tdata[e]
    ) && $stable(
        eye_tuser[e]
    ) && $stable(
        eye_tlast[e]
    ))
    else $error("csd_synth: eye %0d changed data while waiting", e);
    assert property (@(posedge clk) disable iff (!rst_n)
      eye_tvalid[e] |-> (eye_tdata[e][23:20] == 4'h0))
    else $error("csd_synth: eye %0d tdata[23:20] not zero", e);

    // Line framing
    assert property (@(posedge clk) disable iff (!rst_n)
      eye_tvalid[e] |-> (eye_tlast[e] == (count_q[e] == eye_width[e] - 1'b1)))
    else $error("csd_synth: eye %0d tlast at pixel %0d of %0d", e, count_q[e], eye_width[e]);
    assert property (@(posedge clk) disable iff (!rst_n)
      eye_tvalid[e] && eye_tuser[e][0] |-> (count_q[e] == '0))
    else $error("csd_synth: eye %0d tuser[0] inside a line", e);

    // Path read range
    assert property (@(posedge clk) disable iff (!rst_n)
      path_rd_en[e] |-> (32'(path_rd_addr[e].index) < PATH_WORDS_MAX))
    else $error("csd_synth: eye %0d path read past the line", e);

    // Queue bounds
    assert property (@(posedge clk) disable iff (!rst_n) 32'(recq_words[e]) <= REC_WORDS)
    else $error("csd_synth: eye %0d record queue overflow", e);
    assert property (@(posedge clk) disable iff (!rst_n) pixq_push[e] |-> !pixq_full[e])
    else $error("csd_synth: eye %0d pixel queue overflow", e);

    for (genvar c = 0; c < CAMS; c++) begin : g_cam
      // Read order and latency
      logic [2:0] word_out_q;
      logic [LBUF_RD_LAT-2:0] word_young_q;
      logic [2:0] word_young;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_out_q   <= '0;
          word_young_q <= '0;
        end else begin
          word_out_q   <= word_out_q + 3'(rd_req[e][c] && rd_gnt[e][c]) - 3'(rd_rvalid[e][c]);
          word_young_q <= (LBUF_RD_LAT - 1)'({word_young_q, rd_req[e][c] && rd_gnt[e][c]});
        end
      end

      always_comb begin
        word_young = '0;
        for (int n = 0; n < LBUF_RD_LAT - 1; n++) begin
          word_young = word_young + 3'(word_young_q[n]);
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n)
        rd_rvalid[e][c] |-> word_out_q > word_young)
      else $error("csd_synth: eye %0d cam %0d word data without a taken read", e, c);
      assert property (@(posedge clk) disable iff (!rst_n) 32'(word_out_q) <= LBUF_RD_LAT + 1)
      else $error("csd_synth: eye %0d cam %0d more reads out than csd_lbuf can hold", e, c);

      // Reads within the hold
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[e][c] && lbuf_hold.valid |-> ($signed(
          rd_addr[e][c].seq - lbuf_hold.seq
      ) >= 0))
      else $error("csd_synth: eye %0d cam %0d reads below its hold", e, c);
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[e][c] |-> (32'(rd_addr[e][c].word) < YC_WORDS_MAX))
      else $error("csd_synth: eye %0d cam %0d word past the line", e, c);

      // Prefetch FIFO room
      assert property (@(posedge clk) disable iff (!rst_n) rd_rvalid[e][c] |-> !wordq_full[e][c])
      else $error("csd_synth: eye %0d cam %0d word FIFO overflow", e, c);
      assert property (@(posedge clk) disable iff (!rst_n) 32'(wordq_room[e][c]) <= WORDQ_DEPTH)
      else $error("csd_synth: eye %0d cam %0d word credit past depth", e, c);
    end
  end

  // Line queue
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lineq_used) <= LINEQ_DEPTH)
  else $error("csd_synth: line queue overflow");

  // Drops
  for (genvar e = 0; e < EYES; e++) begin : g_drop
    assert property (@(posedge clk) disable iff (!rst_n) 32'(eye_taken[e]) <= LINEQ_DEPTH)
    else $error("csd_synth: eye %0d finished a line it had not taken", e);
    assert property (@(posedge clk) disable iff (!rst_n) 32'(eye_ahead[e]) <= LINEQ_DEPTH)
    else $error("csd_synth: eye %0d took a line that was not queued", e);
    assert property (@(posedge clk) disable iff (!rst_n) eye_take[e] |-> $past(
        !eye_drop[e] && !eye_abort_busy[e]
    ))
    else $error("csd_synth: eye %0d took a line while dropping", e);
    assert property (@(posedge clk) disable iff (!rst_n) eye_drop[e] |-> (eye_taken[e] == '0))
    else $error("csd_synth: eye %0d kept a taken line while dropping", e);
    assert property (@(posedge clk) disable iff (!rst_n)
      eye_flush_end[e] |-> (&wordq_empty[e]) && (32'(wordq_room[e][0]) == WORDQ_DEPTH)
                        && (32'(wordq_room[e][1]) == WORDQ_DEPTH) && (recq_words[e] == '0))
    else $error("csd_synth: eye %0d stages not empty after a drop", e);
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(owed[e]) + 32'(lost[e]) + 1 < (1 << OWED_W))
    else $error("csd_synth: eye %0d overrun count overflow", e);
  end

  // Late reports of an eye
  // A take reported with abort_q is of a line issued in the cycle the drop
  // started. A line reported finished in the cycle of the check decides it
  // when the eye would otherwise be one line short. A line reported finished
  // with abort_q ended in the cycle the drop started.
  localparam int unsigned QP_W = $clog2(LINEQ_DEPTH) + 1;

  logic [EYES-1:0] take_abort;
  logic [EYES-1:0] done_at_check;
  logic [EYES-1:0] done_at_drop;

  for (genvar e = 0; e < EYES; e++) begin : g_late
    assign take_abort[e] = eye_take[e] && abort[e];
    assign done_at_check[e] = chk_fire && (chk_back != '0) && line_done[e] && !eye_drop[e]
                           && !unfinished[e][QP_W-1] && (unfinished[e] + 1'b1 == QP_W'(chk_back));
    assign done_at_drop[e] = abort[e] && line_done[e];
  end

  cov_synth_take_abort :
  cover property (@(posedge clk) disable iff (!rst_n) |take_abort);
  cov_synth_done_at_check :
  cover property (@(posedge clk) disable iff (!rst_n) |done_at_check);
  cov_synth_done_at_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |done_at_drop);

  // Frames in flight
  // An eye lags the published hold by at most the one frame of a line marked
  // last after the other eye took it, unless a drop sent it back to a line 0
  // it had taken. The hold does not go back with it, so it can then lag by
  // several frames until it has walked back into the hold's frame. Its need
  // moves back two cycles after the drop.
  logic [EYES-1:0]            rewind_d1_q;
  logic [EYES-1:0]            rewind_d2_q;
  logic [EYES-1:0]            retake_q;
  logic [EYES-1:0][NUM_W-1:0] need_lag;
  logic [EYES-1:0][NUM_W-1:0] take_lag;
  logic [EYES-1:0]            far_back;

  for (genvar e = 0; e < EYES; e++) begin : g_lag
    assign need_lag[e] = need_num[e] - hold_num;
    assign take_lag[e] = take_num[e] - hold_num;
    assign far_back[e] = need_lag[e][NUM_W-1] && (need_lag[e] != '1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rewind_d1_q[e] <= 1'b0;
        rewind_d2_q[e] <= 1'b0;
        retake_q[e]    <= 1'b0;
      end else begin
        rewind_d1_q[e] <= rewind[e];
        rewind_d2_q[e] <= rewind_d1_q[e];
        if (rewind[e] || rewind_d1_q[e] || rewind_d2_q[e]) begin
          retake_q[e] <= 1'b1;
        end else if (!far_back[e]) begin
          retake_q[e] <= 1'b0;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) hold_eyes && far_back[e] |-> retake_q[e])
    else $error("csd_synth: path hold ahead of eye %0d by more than a frame", e);

    // csd_path may rebuild every slot of a frame the hold has left, so a line of
    // such a frame must go black. No mark has its number, so it goes late.
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_eyes && eye_take[e] && !eye_late[e] && !abort[e] |-> !take_lag[e][NUM_W-1])
    else $error("csd_synth: eye %0d took a path of a frame behind the path hold", e);
  end

  cov_synth_hold_step :
  cover property (@(posedge clk) disable iff (!rst_n)
    hold_eyes && (hold_step != '0) && !hold_step[NUM_W-1]);
  cov_synth_hold_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
    hold_eyes && (hold_step > NUM_W'(1)) && !hold_step[NUM_W-1]);

  // Drops and late lines
  cov_synth_eye0_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_start[0]);
  cov_synth_eye1_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_start[1]);
  cov_synth_late_line :
  cover property (@(posedge clk) disable iff (!rst_n) late_line);

endmodule

// Eye position of every line an eye starts, with labels of its own for
// each eye because cover labels must be unique. The eye is one netlist for
// both positions, so each instance holds both pairs and only its own can hit.
module csd_synth_eye_chk (
    input logic clk,
    input logic rst_n,
    input logic eye_index,
    input logic eyepos,
    input logic first_line,
    input logic s_above,
    input logic s_below,
    input logic line_wait,
    input logic [csd_pkg::MARK_NUM_W-1:0] line_num,
    input csd_pkg::csd_path_mark_t mark,
    input logic line_frame,
    input logic [csd_pkg::LINE_W-1:0] line_y
);

  // A line held back because the mark of its parity belongs to another frame
  logic far_mark;

  assign far_mark = line_wait && mark.valid && (mark.frame == line_frame)
                 && (mark.num != line_num) && (line_y < mark.line);

  cov_synth_eye0_far_mark :
  cover property (@(posedge clk) disable iff (!rst_n) far_mark && !eye_index);
  cov_synth_eye1_far_mark :
  cover property (@(posedge clk) disable iff (!rst_n) far_mark && eye_index);

  // A change of S shows at the first line of a frame, after a line on the
  // other side of 1/2
  logic above_prev_q;
  logic below_prev_q;
  logic turn_above;
  logic turn_below;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_prev_q <= 1'b0;
      below_prev_q <= 1'b0;
    end else if (eyepos) begin
      above_prev_q <= s_above;
      below_prev_q <= s_below;
    end
  end

  assign turn_above = eyepos && first_line && s_above && !above_prev_q;
  assign turn_below = eyepos && first_line && s_below && !below_prev_q;

  cov_synth_eye0_s_above_half :
  cover property (@(posedge clk) disable iff (!rst_n) turn_above && !eye_index);
  cov_synth_eye0_s_below_half :
  cover property (@(posedge clk) disable iff (!rst_n) turn_below && !eye_index);
  cov_synth_eye1_s_above_half :
  cover property (@(posedge clk) disable iff (!rst_n) turn_above && eye_index);
  cov_synth_eye1_s_below_half :
  cover property (@(posedge clk) disable iff (!rst_n) turn_below && eye_index);

endmodule

bind csd_synth csd_synth_chk u_csd_synth_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .eye_tvalid    ({eye1_tvalid, eye0_tvalid}),
    .eye_tready    ({eye1_tready, eye0_tready}),
    .eye_tdata     ({eye1_tdata, eye0_tdata}),
    .eye_tuser     ({eye1_tuser, eye0_tuser}),
    .eye_tlast     ({eye1_tlast, eye0_tlast}),
    .eye_width     (eye_width),
    .rd_req        (synth_lbuf_rd_req),
    .rd_addr       (synth_lbuf_rd_addr),
    .rd_gnt        (lbuf_synth_rd_gnt),
    .rd_rvalid     (lbuf_synth_rd_rvalid),
    .lbuf_hold     (synth_lbuf_hold),
    .path_rd_en    (synth_path_rd_en),
    .path_rd_addr  (synth_path_rd_addr),
    .wordq_full    ({g_eye[1].u_eye.u_fetch.wq_full, g_eye[0].u_eye.u_fetch.wq_full}),
    .wordq_room    ({g_eye[1].u_eye.u_fetch.room_q, g_eye[0].u_eye.u_fetch.room_q}),
    .recq_words    ({g_eye[1].u_eye.u_recq.ram_cnt_q, g_eye[0].u_eye.u_recq.ram_cnt_q}),
    .pixq_full     ({g_eye[1].u_eye.u_out.pq_full, g_eye[0].u_eye.u_out.pq_full}),
    .pixq_push     ({g_eye[1].u_eye.u_out.b3_valid_q, g_eye[0].u_eye.u_out.b3_valid_q}),
    .lineq_used    (wr_ptr_q - rt_ptr_q),
    .eye_taken     ({ctl_ptr_q[1] - done_ptr_q[1], ctl_ptr_q[0] - done_ptr_q[0]}),
    .eye_ahead     ({wr_ptr_q - ctl_ptr_q[1], wr_ptr_q - ctl_ptr_q[0]}),
    .eye_drop      (drop_q),
    .eye_take      (eye_take),
    .eye_abort_busy({g_eye[1].u_eye.abort_busy, g_eye[0].u_eye.abort_busy}),
    .eye_flush_end ({g_eye[1].u_eye.abort_cnt_q == 1, g_eye[0].u_eye.abort_cnt_q == 1}),
    .wordq_empty   ({g_eye[1].u_eye.u_fetch.wq_empty, g_eye[0].u_eye.u_fetch.wq_empty}),
    .owed          ({owed_q[1], owed_q[0]}),
    .lost          (eye_lost),
    .drop_start    (drop_start),
    .abort         (abort_q),
    .line_done     (eye_line_done),
    .chk_fire      (chk_fire),
    .chk_back      (chk_back_q),
    .unfinished    ({g_window[1].unfinished, g_window[0].unfinished}),
    .late_line     (evt_q.late_line),
    .hold_eyes     (hold_eyes_q),
    .hold_step     (hold_step),
    .hold_num      (hold_num_q),
    .need_num      ({path_need[1].num, path_need[0].num}),
    .take_num      (ctl_num),
    .eye_late      (eye_late),
    .rewind        (rewind)
);

bind csd_synth_eye csd_synth_eye_chk u_csd_synth_eye_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eye_index(index_q),
    .eyepos(state_q == CTL_EYEPOS),
    .first_line(line_q.line == '0),
    .s_above(s_raw_q > S_MAX),
    .s_below(s_raw_q < S_MIN),
    .line_wait(state_q == CTL_WAIT),
    .line_num(csd_pkg::MARK_NUM_W'(line_num_q)),
    .mark(avail_in_q),
    .line_frame(line_q.frame),
    .line_y(line_q.line)
);
