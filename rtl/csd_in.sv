// Camera input, aligning the two camera streams into pixel pairs line by line
//
// Each camera feeds a skid FIFO through csd_in_cam, and the aligner pops both
// skids together, one pair a cycle. It pads short lines with black, cuts long
// ones at W, drops lines outside a frame and closes a frame early at a tuser[0]
// before H lines, at a skid overflow or when no left line starts for
// OUT_DELAY/16 cycles, so every line leaves with W pairs. It drops a frame whole
// when its line 0 would wait too long behind the lines before it, or when its
// lines could overwrite Y/C ring lines that a ready eye has still to read. Line
// errors leave as pulses without a queue, one source per camera, because a
// camera errs at most once a cycle and missing lines never share a cycle with a
// camera error.

module csd_in
  import csd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Left camera
    input  logic        caml_tvalid,
    output logic        caml_tready,
    input  logic [23:0] caml_tdata,
    input  logic        caml_tuser,
    input  logic        caml_tlast,

    // Right camera
    input  logic        camr_tvalid,
    output logic        camr_tready,
    input  logic [23:0] camr_tdata,
    input  logic        camr_tuser,
    input  logic        camr_tlast,

    input csd_params_t csr_all_params[PSETS],

    // Aligned pixel pairs and line close
    output logic           in_lbuf_pix_valid,
    output csd_pix_pair_t  in_lbuf_pix,
    output logic           in_lbuf_line_valid,
    output csd_line_meta_t in_lbuf_line,

    // Frame events and time
    output logic                        in_all_sof_valid,
    output logic                        in_all_sof_frame,
    output logic           [PSET_W-1:0] in_all_sof_pset,
    output logic                        in_all_eof_valid,
    output csd_frame_end_t              in_all_eof,
    output logic           [  TS_W-1:0] in_all_now,
    output logic           [  TS_W-1:0] in_csr_period,
    output logic                        in_csr_period_valid,

    // Events: overruns, frames closed by missing lines and left camera line
    // errors on the first source, right camera line errors on the second
    output csd_evt_t in_csr_evt,
    output csd_evt_t in_csr_evt_r
);

  localparam int unsigned CAM_L = 0;
  localparam int unsigned CAM_R = 1;
  // The left skid of csd_in_cam holds SKID_DEPTH + 5 entries, and the queue
  // has a timestamp for each, so it is never full at a left line start
  localparam int unsigned TS_DEPTH = SKID_DEPTH + 5;
  localparam int unsigned TS_CNT_W = $clog2(TS_DEPTH + 1);
  localparam csd_yc_t BLACK_YC = '{c: BLACK_C, y: BLACK_Y};

  // Quiet cycles on both cameras that end a line without tlast. It must stay
  // below the least horizontal blanking of 64 cycles, so that the black
  // completion is over before the next line's pixels fill the skids.
  localparam int unsigned PAUSE_CYCLES = 32;
  localparam int unsigned PAUSE_W = $clog2(PAUSE_CYCLES + 1);

  // Camera fronts
  logic           [    CAMS-1:0]       cam_tvalid;
  logic           [    CAMS-1:0]       cam_tready;
  logic           [    CAMS-1:0][23:0] cam_tdata;
  logic           [    CAMS-1:0]       cam_tuser;
  logic           [    CAMS-1:0]       cam_tlast;
  logic           [    CAMS-1:0]       line_room;
  logic           [    CAMS-1:0]       head_valid;
  logic           [    CAMS-1:0]       head_tag;
  logic           [    CAMS-1:0]       head_sof;
  logic           [    CAMS-1:0]       head_first;
  logic           [    CAMS-1:0]       head_last;
  logic           [    CAMS-1:0]       head_stop;
  csd_yc_t        [    CAMS-1:0]       head_yc;
  logic           [    CAMS-1:0]       cam_start;
  logic           [    CAMS-1:0]       cam_overflow;
  logic           [    CAMS-1:0]       cam_beat;
  logic           [    CAMS-1:0]       head_stale;
  logic           [    CAMS-1:0]       head_live;

  // Time base and line period
  logic           [    TS_W-1:0]       now_q;
  logic           [    TS_W-1:0]       now_s1;
  logic           [    TS_W-1:0]       last_start_q;
  logic                                start_seen_q;
  logic           [    TS_W-1:0]       period_q;
  logic                                period_valid_q;

  // Timestamp queue
  logic                                ts_push;
  logic                                ts_pop;
  logic           [    TS_W-1:0]       ts_head;
  logic                                ts_full;
  // Queue status read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                ts_empty;
  logic           [TS_CNT_W-1:0]       ts_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Overflow and epoch
  logic                                overflow_q;
  logic                                epoch_q;
  logic                                drop;

  // Output time account
  logic           [    TS_W-1:0]       busy_q;
  logic           [    TS_W-1:0]       busy_from;
  logic           [    TS_W-1:0]       busy_lag;
  logic           [    TS_W-1:0]       late_limit_q;
  logic           [    TS_W-1:0]       late_margin;
  logic                                late;
  logic           [    CAMS-1:0]       skip_q;
  logic           [    CAMS-1:0]       skip_d;
  logic                                frame_ready;
  logic                                late_drop;

  // Y/C ring account
  logic           [    TS_W-1:0]       ring_q;
  logic           [    TS_W-1:0]       ring_plus_q;
  logic                                ring_step_q;
  logic           [    TS_W-1:0]       ring_lag;
  logic           [    TS_W-1:0]       ring_next;
  logic           [    TS_W-1:0]       period_in_q;
  logic                                period_in_valid_q;
  logic           [    TS_W-1:0]       fifty_q;
  logic           [    TS_W-1:0]       delay_q;
  logic           [    TS_W-1:0]       width_pad_q;
  logic           [    TS_W-1:0]       delay_cap_q;
  logic           [    TS_W-1:0]       delay_eff_q;
  logic           [    TS_W-1:0]       ring_room_q;
  logic           [    TS_W-1:0]       ring_limit_q;
  logic           [    TS_W-1:0]       ring_margin;
  logic                                ring_late;

  // Camera pause
  logic           [ PAUSE_W-1:0]       quiet_q;
  logic                                pause;

  // Frame end without tuser[0]
  logic           [   DLY_W-5:0]       line_wait_q;
  logic           [   DLY_W-5:0]       wait_limit_q;
  logic                                stop_q;

  // Aligner state
  logic                                in_frame_q;
  logic                                line_start_q;
  logic           [      XW-1:0]       x_q;
  logic                                x_last_q;
  logic           [  LINE_W-1:0]       line_q;
  logic                                line_last_q;
  logic                                frame_q;
  logic                                next_frame_q;

  // Parameter set slots
  logic           [  PSET_W-1:0]       pset_q;
  logic           [  PSET_W-1:0]       next_pset;
  logic                                work_end;
  logic                                work_new_valid_q;
  logic           [  PSET_W-1:0]       work_new_q;
  logic                                work_old_valid_q;
  logic           [  PSET_W-1:0]       work_old_q;
  csd_line_set_t                       line_set_q;
  logic                                bad_q;
  logic                                cut_q;
  logic           [    CAMS-1:0]       pad_q;
  logic           [    CAMS-1:0]       disc_q;
  logic           [    TS_W-1:0]       line_ts_q;
  logic           [      XW-1:0]       width_m2_q;
  logic           [  LINE_W-1:0]       height_m1_q;

  // Aligner decision
  logic           [    CAMS-1:0]       pop;
  logic           [    CAMS-1:0]       pad_d;
  // Padding that includes the lines found cut in this cycle
  logic           [    CAMS-1:0]       pad_now;
  logic           [    CAMS-1:0]       disc_d;
  logic           [    CAMS-1:0]       err_cam;
  logic                                err_missing;
  logic           [    CAMS-1:0]       err_lane;
  // Errors found this cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [         2:0]       err_new;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                start_frame;
  logic                                emit;
  logic                                line_done;
  logic                                frame_done;
  logic                                close_early;
  logic                                missing;
  logic                                drain_busy;
  logic                                skid_spare;
  logic                                bad_d;
  logic                                cut_d;

  // Output pipeline
  logic                                pix_valid_s1;
  csd_pix_pair_t                       pix_s1;
  logic                                pix_valid_s2;
  csd_pix_pair_t                       pix_s2;
  logic                                meta_valid_s1;
  csd_line_meta_t                      meta_s1;
  logic                                meta_valid_s2;
  csd_line_meta_t                      meta_s2;
  logic                                meta_valid_s3;
  csd_line_meta_t                      meta_s3;
  logic                                eof_valid_s1;
  csd_frame_end_t                      eof_s1;
  logic                                eof_valid_s2;
  csd_frame_end_t                      eof_s2;
  logic                                eof_valid_s3;
  csd_frame_end_t                      eof_s3;
  logic                                eof_valid_s4;
  csd_frame_end_t                      eof_s4;
  logic                                sof_valid_s1;
  logic                                sof_frame_s1;
  logic           [  PSET_W-1:0]       sof_pset_s1;
  csd_evt_t                            evt_s1;
  csd_evt_t                            evt_r_s1;

  // Camera fronts
  assign cam_tvalid = {camr_tvalid, caml_tvalid};
  assign cam_tdata = {camr_tdata, caml_tdata};
  assign cam_tuser = {camr_tuser, caml_tuser};
  assign cam_tlast = {camr_tlast, caml_tlast};
  assign caml_tready = cam_tready[CAM_L];
  assign camr_tready = cam_tready[CAM_R];

  // Only the left camera's line starts need a timestamp slot
  assign line_room[CAM_L] = !ts_full;
  assign line_room[CAM_R] = 1'b1;

  for (genvar cam = 0; cam < CAMS; cam++) begin : g_cam
    csd_in_cam u_cam (
        .clk                (clk),
        .rst_n              (rst_n),
        .cam_tvalid         (cam_tvalid[cam]),
        .cam_tready         (cam_tready[cam]),
        .cam_tdata          (cam_tdata[cam]),
        .cam_tuser          (cam_tuser[cam]),
        .cam_tlast          (cam_tlast[cam]),
        .align_cam_epoch    (epoch_q),
        .align_cam_drop     (drop),
        .align_cam_line_room(line_room[cam]),
        .align_cam_pop      (pop[cam]),
        .align_cam_pause    (pause),
        .align_cam_spare    (skid_spare),
        .cam_align_valid    (head_valid[cam]),
        .cam_align_tag      (head_tag[cam]),
        .cam_align_sof      (head_sof[cam]),
        .cam_align_first    (head_first[cam]),
        .cam_align_last     (head_last[cam]),
        .cam_align_stop     (head_stop[cam]),
        .cam_align_yc       (head_yc[cam]),
        .cam_align_start    (cam_start[cam]),
        .cam_align_overflow (cam_overflow[cam]),
        .cam_align_beat     (cam_beat[cam])
    );

    assign head_stale[cam] = head_valid[cam] && (head_tag[cam] != epoch_q);
    assign head_live[cam]  = head_valid[cam] && (head_tag[cam] == epoch_q);
  end

  // Time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q  <= '0;
      now_s1 <= '0;
    end else begin
      now_q  <= now_q + 1'b1;
      now_s1 <= now_q;
    end
  end

  // Line period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_start_q <= '0;
      start_seen_q <= 1'b0;
      period_q <= '0;
    end else if (cam_start[CAM_L]) begin
      last_start_q <= now_s1;
      start_seen_q <= 1'b1;
      if (start_seen_q) begin
        period_q <= now_s1 - last_start_q;
      end
    end
  end

  // Timestamp queue
  assign ts_push = cam_start[CAM_L];
  assign ts_pop  = pop[CAM_L] && head_first[CAM_L];

  csd_fifo #(
      .WIDTH(TS_W),
      .DEPTH(TS_DEPTH)
  ) u_ts_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (ts_push),
      .fifo_wdata(now_s1),
      .fifo_pop  (ts_pop),
      .fifo_rdata(ts_head),
      .fifo_empty(ts_empty),
      .fifo_full (ts_full),
      .fifo_count(ts_count)
  );

  // Overflow, dropping everything queued
  // The cameras stay dropped until no stale entry is left in either skid.
  // A second overflow during the flush would flip the epoch back and bring
  // the entries of the first one to life again.
  assign drop = overflow_q || (head_stale != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
      epoch_q <= 1'b0;
    end else begin
      overflow_q <= |cam_overflow;
      if (overflow_q) begin
        epoch_q <= !epoch_q;
      end
    end
  end

  // Pause detect, one pulse per pause
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (cam_beat != '0) begin
      quiet_q <= '0;
    end else if (quiet_q != PAUSE_W'(PAUSE_CYCLES)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign pause = (cam_beat == '0) && (quiet_q == PAUSE_W'(PAUSE_CYCLES - 1));

  // Frame size of the current frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_m2_q  <= '0;
      height_m1_q <= '0;
      line_last_q <= 1'b0;
    end else begin
      width_m2_q  <= csr_all_params[pset_q].width - XW'(2);
      height_m1_q <= csr_all_params[pset_q].height - LINE_W'(1);
      line_last_q <= (line_q == height_m1_q);
    end
  end

  // The next frame waits until the previous close has left the pipeline
  assign drain_busy = eof_valid_s1 || eof_valid_s2 || eof_valid_s3;

  // Output time account
  // busy_q is the input time at which the output streams of a ready sink are
  // done with every line so far, each line taking W cycles after its own
  // timestamp or after the line before. An idle busy_q is pulled along 2^30
  // cycles behind the time base, so the signed compares below never wrap.
  assign busy_from  = busy_q - line_ts_q;
  assign busy_lag   = now_q - busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      late_limit_q <= '0;
    end else begin
      if (line_done) begin
        busy_q <= (busy_from[TS_W-1] ? line_ts_q : busy_q) + TS_W'(line_set_q.width);
      end else if (!busy_lag[TS_W-1] && busy_lag[TS_W-2]) begin
        busy_q <= now_q - (TS_W'(1) << (TS_W - 2));
      end
      late_limit_q <= busy_q - TS_W'(IN_WAIT_MAX + 1);
    end
  end

  // A line 0 that would wait more than IN_WAIT_MAX cycles drops its frame
  assign late_margin = late_limit_q - ts_head;
  assign late = !late_margin[TS_W-1];

  // Line period within a frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_in_q <= '0;
      period_in_valid_q <= 1'b0;
    end else if (emit && line_start_q) begin
      period_in_q <= ts_head - line_ts_q;
      period_in_valid_q <= 1'b1;
    end
  end

  // Y/C ring account
  // ring_q is the earliest timestamp that the next line may have so that the
  // line 51 after every sent line starts no earlier than that line's output
  // end, with each coming line P after the one before. It steps one cycle
  // after line_done, when busy_q already holds the new line's end, and is
  // pulled along behind the time base like busy_q.
  assign ring_next = ring_plus_q - busy_q;
  assign ring_lag  = now_q - ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
      ring_plus_q <= '0;
      ring_step_q <= 1'b0;
    end else begin
      ring_step_q <= line_done;
      ring_plus_q <= ring_q + period_in_q;
      if (ring_step_q) begin
        ring_q <= ring_next[TS_W-1] ? busy_q : ring_plus_q;
      end else if (!ring_lag[TS_W-1] && ring_lag[TS_W-2]) begin
        ring_q <= now_q - (TS_W'(1) << (TS_W - 2));
      end
    end
  end

  // The limit is R + min(OUT_DELAY, 50 P - W - 64) - 50 P - 1, with the
  // settings of the last frame started. Only R has to be current at a frame
  // start, so the other terms take a stage each.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifty_q <= '0;
      delay_q <= '0;
      width_pad_q <= '0;
      delay_cap_q <= '0;
      delay_eff_q <= '0;
      ring_room_q <= '0;
      ring_limit_q <= '0;
    end else begin
      fifty_q <= (period_in_q << 5) + (period_in_q << 4) + (period_in_q << 1);
      delay_q <= TS_W'(csr_all_params[pset_q].out_delay);
      width_pad_q <= TS_W'(csr_all_params[pset_q].width) + TS_W'(64);
      delay_cap_q <= fifty_q - width_pad_q;
      delay_eff_q <= ($signed(delay_cap_q) < $signed(delay_q)) ? delay_cap_q : delay_q;
      ring_room_q <= delay_eff_q - fifty_q - TS_W'(1);
      ring_limit_q <= ring_q + ring_room_q;
    end
  end

  // A line 0 whose frame could overwrite a line not yet read drops its frame
  assign ring_margin = ring_limit_q - ts_head;
  assign ring_late   = period_in_valid_q && !ring_margin[TS_W-1];

  // Aligner decision
  always_comb begin
    pop = '0;
    pad_d = pad_q;
    disc_d = disc_q;
    skip_d = skip_q;
    cut_d = cut_q;
    err_cam = '0;
    err_missing = 1'b0;
    err_new = '0;
    frame_ready = 1'b0;
    late_drop = 1'b0;
    start_frame = 1'b0;
    emit = 1'b0;
    missing = 1'b0;
    close_early = 1'b0;

    if (overflow_q) begin
      // In mid-line the line is finished with black and closes the frame
      disc_d = '0;
      skip_d = '0;
      if (in_frame_q && !line_start_q) begin
        pad_d = '1;
        cut_d = 1'b1;
      end else begin
        close_early = in_frame_q;
        pad_d = '0;
      end
    end else begin
      // Flush and discard
      for (int cam = 0; cam < CAMS; cam++) begin
        if (head_stale[cam]) begin
          pop[cam] = 1'b1;
        end else if (skip_q[cam] && head_live[cam]) begin
          if (head_sof[cam]) begin
            skip_d[cam] = 1'b0;
          end else begin
            pop[cam] = 1'b1;
          end
        end else if (disc_q[cam] && head_live[cam]) begin
          if (head_sof[cam]) begin
            disc_d[cam] = 1'b0;
          end else begin
            pop[cam] = 1'b1;
            if (head_last[cam] || head_stop[cam]) begin
              disc_d[cam] = 1'b0;
            end
          end
        end
      end

      if (!in_frame_q) begin
        // Lines outside a frame
        for (int cam = 0; cam < CAMS; cam++) begin
          if (!disc_q[cam] && !skip_q[cam] && head_live[cam] && !head_sof[cam]) begin
            pop[cam] = 1'b1;
            disc_d[cam] = !head_last[cam];
            err_cam[cam] = 1'b1;
            err_new = err_new + 3'd1;
          end
        end

        // Frame start with its first pair, or a late frame skipped to the
        // next tuser[0] of each camera
        frame_ready = (&head_live) && (&head_sof) && !(|disc_q) && !(|skip_q) && !drain_busy;
        late_drop = frame_ready && (late || ring_late);
        start_frame = frame_ready && !late && !ring_late;
        emit = start_frame;
        if (late_drop) begin
          pop = '1;
          skip_d = '1;
        end
      end else if (line_start_q) begin
        // Line start or short frame end
        for (int cam = 0; cam < CAMS; cam++) begin
          if (!disc_q[cam] && head_live[cam] && head_sof[cam]) begin
            missing = 1'b1;
          end
        end
        if (missing || stop_q) begin
          close_early = 1'b1;
          err_missing = 1'b1;
          err_new = err_new + 3'd1;
        end else begin
          emit = (&head_live) && !(|disc_q);
        end
      end else begin
        // Mid-line end
        for (int cam = 0; cam < CAMS; cam++) begin
          if (!pad_q[cam] && head_live[cam] && (head_sof[cam] || head_stop[cam])) begin
            pad_d[cam] = 1'b1;
            if (head_stop[cam]) begin
              pop[cam] = 1'b1;
            end
            err_cam[cam] = 1'b1;
            err_new = err_new + 3'd1;
          end
        end
        emit = (&(pad_now | (head_live & ~head_sof & ~head_stop)));
      end
    end

    // Pair
    if (emit) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (!pad_now[cam]) begin
          pop[cam] = 1'b1;
          if (head_last[cam] && !x_last_q) begin
            pad_d[cam] = 1'b1;
            err_cam[cam] = 1'b1;
            err_new = err_new + 3'd1;
          end
          if (!head_last[cam] && x_last_q) begin
            disc_d[cam] = 1'b1;
            err_cam[cam] = 1'b1;
            err_new = err_new + 3'd1;
          end
        end
      end
      if (x_last_q) begin
        pad_d = '0;
      end
    end
  end

  assign line_done = emit && x_last_q;
  assign frame_done = line_done && (line_last_q || cut_q);

  // Line error lanes
  assign err_lane[CAM_L] = err_cam[CAM_L] || err_missing;
  assign err_lane[CAM_R] = err_cam[CAM_R];

  assign bad_d = bad_q || (in_frame_q && ((err_lane != '0) || overflow_q));

  // Parameter set slots
  // A new frame takes the first slot after the previous frame's that neither the
  // previous frame nor the last two frames with a complete block-row hold. The
  // matching units work on a frame for some line periods after its end, and a
  // frame of fewer than 16 lines gives them nothing, so its slot is free once the
  // next frame has ended.
  assign work_end = (frame_done || close_early)
                 && ((frame_done ? line_q + 1'b1 : line_q) >= LINE_W'(16));

  always_comb begin
    next_pset = pset_q + PSET_W'(3);
    for (int step = 2; step >= 1; step--) begin
      if (!(work_new_valid_q && (work_new_q == pset_q + PSET_W'(step)))
          && !(work_old_valid_q && (work_old_q == pset_q + PSET_W'(step)))) begin
        next_pset = pset_q + PSET_W'(step);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pset_q <= '0;
      work_new_valid_q <= 1'b0;
      work_new_q <= '0;
      work_old_valid_q <= 1'b0;
      work_old_q <= '0;
    end else begin
      if (start_frame) begin
        pset_q <= next_pset;
      end
      if (work_end) begin
        work_new_valid_q <= 1'b1;
        work_new_q <= pset_q;
        work_old_valid_q <= work_new_valid_q;
        work_old_q <= work_new_q;
      end
    end
  end

  // Output settings of the current frame
  always_ff @(posedge clk) begin
    line_set_q <= '{
        width: csr_all_params[pset_q].width,
        height: csr_all_params[pset_q].height,
        out_delay: csr_all_params[pset_q].out_delay,
        dmax: csr_all_params[pset_q].dmax,
        offset: csr_all_params[pset_q].offset,
        eye_x: csr_all_params[pset_q].eye_x,
        eye_dist: csr_all_params[pset_q].eye_dist,
        map_en: csr_all_params[pset_q].map_en,
        map_page:
        frame_q
        ?
        csr_all_params[pset_q].map_base1[ADDR_W-1:12]
        :
        csr_all_params[pset_q].map_base0[ADDR_W-1:12]
    };
  end

  // Aligner state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      line_start_q <= 1'b0;
      x_q <= '0;
      x_last_q <= 1'b0;
      line_q <= '0;
      frame_q <= 1'b0;
      next_frame_q <= 1'b0;
      bad_q <= 1'b0;
      cut_q <= 1'b0;
      pad_q <= '0;
      disc_q <= '0;
      skip_q <= '0;
      line_ts_q <= '0;
    end else begin
      pad_q  <= pad_d;
      disc_q <= disc_d;
      skip_q <= skip_d;
      cut_q  <= cut_d;

      if (in_frame_q) begin
        bad_q <= bad_d;
      end

      if (emit) begin
        line_start_q <= x_last_q;
        x_q <= x_last_q ? '0 : x_q + 1'b1;
        x_last_q <= !x_last_q && (x_q == width_m2_q);
        if (x_last_q) begin
          line_q <= line_q + 1'b1;
        end
      end

      // Position is cleared at a close, so the next first pair is at (0, 0)
      if (close_early || frame_done) begin
        in_frame_q <= 1'b0;
        cut_q <= 1'b0;
        line_start_q <= 1'b0;
        x_q <= '0;
        x_last_q <= 1'b0;
        line_q <= '0;
      end

      // The new frame's size is not visible yet, and x = 1 is never the last
      if (start_frame) begin
        in_frame_q <= 1'b1;
        line_start_q <= 1'b0;
        x_q <= XW'(1);
        x_last_q <= 1'b0;
        line_q <= '0;
        frame_q <= next_frame_q;
        next_frame_q <= !next_frame_q;
        bad_q <= (err_lane != '0);
      end

      if (emit && (line_start_q || start_frame)) begin
        line_ts_q <= ts_head;
      end
    end
  end

  // Output pipeline, control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_s1 <= 1'b0;
      pix_valid_s2 <= 1'b0;
      meta_valid_s1 <= 1'b0;
      meta_valid_s2 <= 1'b0;
      meta_valid_s3 <= 1'b0;
      eof_valid_s1 <= 1'b0;
      eof_valid_s2 <= 1'b0;
      eof_valid_s3 <= 1'b0;
      eof_valid_s4 <= 1'b0;
      sof_valid_s1 <= 1'b0;
      sof_frame_s1 <= 1'b0;
      sof_pset_s1 <= '0;
      evt_s1 <= '0;
      evt_r_s1 <= '0;
    end else begin
      pix_valid_s1  <= emit;
      pix_valid_s2  <= pix_valid_s1;
      meta_valid_s1 <= line_done;
      meta_valid_s2 <= meta_valid_s1;
      meta_valid_s3 <= meta_valid_s2;
      eof_valid_s1  <= frame_done || close_early;
      eof_valid_s2  <= eof_valid_s1;
      eof_valid_s3  <= eof_valid_s2;
      eof_valid_s4  <= eof_valid_s3;
      sof_valid_s1  <= start_frame;
      if (start_frame) begin
        sof_frame_s1 <= next_frame_q;
        sof_pset_s1  <= next_pset;
      end
      evt_s1 <= '{
          frame: frame_q,
          overrun: overflow_q || late_drop,
          line_err: err_lane[CAM_L],
          default: '0
      };
      evt_r_s1 <= '{frame: frame_q, line_err: err_lane[CAM_R], default: '0};
    end
  end

  // Frame end without tuser[0]
  // The wait restarts at 1 so that a line whose first pixel comes OUT_DELAY/16
  // cycles after the last one still belongs to the frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wait_q <= '0;
      wait_limit_q <= '0;
      stop_q <= 1'b0;
    end else begin
      wait_limit_q <= csr_all_params[pset_q].out_delay[DLY_W-1:4];
      if (cam_start[CAM_L]) begin
        line_wait_q <= (DLY_W - 4)'(1);
      end else if (!(&line_wait_q)) begin
        line_wait_q <= line_wait_q + 1'b1;
      end
      if (start_frame || close_early || frame_done) begin
        stop_q <= 1'b0;
      end else if (in_frame_q && !cam_start[CAM_L] && (line_wait_q >= wait_limit_q)) begin
        stop_q <= 1'b1;
      end
    end
  end

  // One cycle per new period, with period_q already updated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_valid_q <= 1'b0;
    end else begin
      period_valid_q <= cam_start[CAM_L] && start_seen_q;
    end
  end

  // A camera is padded from the pair of the cycle in which its line is found cut
  assign pad_now = pad_q | ({CAMS{in_frame_q && !line_start_q && !overflow_q}}
      & head_live & (head_sof | head_stop));

  // The skids may hold more than their limit while a close is under way
  assign skid_spare = close_early || drain_busy;

  // Output pipeline, data
  always_ff @(posedge clk) begin
    if (emit) begin
      pix_s1 <= '{
          frame: start_frame ? next_frame_q : frame_q,
          pset: start_frame ? next_pset : pset_q,
          line: line_q,
          x: x_q,
          eol: x_last_q,
          left: pad_now[CAM_L] ? BLACK_YC : head_yc[CAM_L],
          right: pad_now[CAM_R] ? BLACK_YC : head_yc[CAM_R]
      };
    end
    if (pix_valid_s1) begin
      pix_s2 <= pix_s1;
    end
    if (line_done) begin
      meta_s1 <= '{
          frame: frame_q,
          pset: pset_q,
          set: line_set_q,
          line: line_q,
          seq: '0,
          ts: line_ts_q,
          err: bad_d,
          last: line_last_q
      };
    end
    if (meta_valid_s1) begin
      meta_s2 <= meta_s1;
    end
    if (meta_valid_s2) begin
      meta_s3 <= meta_s2;
    end
    if (frame_done || close_early) begin
      eof_s1 <= '{
          frame: frame_q,
          pset: pset_q,
          lines: frame_done ? line_q + 1'b1 : line_q,
          bad: frame_done ? bad_d : 1'b1
      };
    end
    if (eof_valid_s1) begin
      eof_s2 <= eof_s1;
    end
    if (eof_valid_s2) begin
      eof_s3 <= eof_s2;
    end
    if (eof_valid_s3) begin
      eof_s4 <= eof_s3;
    end
  end

  assign in_lbuf_pix_valid = pix_valid_s2;
  assign in_lbuf_pix = pix_s2;
  assign in_lbuf_line_valid = meta_valid_s3;
  assign in_lbuf_line = meta_s3;
  assign in_all_sof_valid = sof_valid_s1;
  assign in_all_sof_frame = sof_frame_s1;
  assign in_all_sof_pset = sof_pset_s1;
  assign in_all_eof_valid = eof_valid_s4;
  assign in_all_eof = eof_s4;
  assign in_all_now = now_q;
  assign in_csr_period = period_q;
  assign in_csr_period_valid = period_valid_q;
  assign in_csr_evt = evt_s1;
  assign in_csr_evt_r = evt_r_s1;

endmodule
