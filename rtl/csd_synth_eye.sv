// One eye generator: line control, path walker, record queue, fetch and output.
// The control takes each line from the shared line queue, works out S, SHIFT, the
// weights and the column bounds from the settings the line carries, and starts
// the line once its path is available. A path still missing LEAD_CYCLES
// before the release time makes the line a black late line, because a walk
// started later could not keep up one pixel per cycle. Lines are rendered ahead
// into the record queue and released by csd_synth_out.

module csd_synth_eye
  import csd_pkg::*;
  import csd_synth_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            synth_eye_index,
    input logic [TS_W-1:0] in_all_now,

    // Shared line queue
    input  logic                       queue_eye_valid,
    input  csd_line_meta_t             queue_eye_meta,
    input  logic           [NUM_W-1:0] queue_eye_num,
    output logic                       eye_queue_take,
    output logic                       eye_queue_late,

    // Drops
    input  logic                         queue_eye_drop,
    input  logic                         queue_eye_abort,
    input  csd_synth_need_t              queue_eye_need,
    input  logic                         queue_eye_chk_now,
    input  logic                         queue_eye_chk_next,
    input  logic            [LSEQ_W-1:0] queue_eye_chk_seq,
    output logic            [       2:0] eye_queue_lost,
    output logic                         eye_queue_tail,

    // Camera words
    output logic           [CAMS-1:0] eye_lbuf_rd_req,
    output csd_ycrd_addr_t [CAMS-1:0] eye_lbuf_rd_addr,
    input  logic           [CAMS-1:0] lbuf_eye_rd_gnt,
    input  logic           [CAMS-1:0] lbuf_eye_rd_rvalid,
    input  csd_ycword_t    [CAMS-1:0] lbuf_eye_rd_data,
    input  logic           [CAMS-1:0] lbuf_eye_rd_miss,

    // Line paths
    output logic           eye_path_rd_en,
    output csd_path_addr_t eye_path_rd_addr,
    input  csd_path_data_t path_eye_rd_data,
    input  csd_path_mark_t path_synth_avail,
    input  csd_path_mark_t path_synth_next,

    // Oldest lines still needed
    input  logic                         queue_eye_hold_init,
    input  csd_synth_need_t              queue_eye_init_need,
    output csd_synth_need_t              eye_queue_path_need,
    output logic            [LSEQ_W-1:0] eye_queue_lbuf_seq,

    // Eye stream
    output logic          eye_tvalid,
    input  logic          eye_tready,
    output logic [  23:0] eye_tdata,
    output logic [   1:0] eye_tuser,
    output logic          eye_tlast,
    output logic          eye_queue_line_done,
    output logic [XW-1:0] eye_chk_width
);

  typedef enum logic [3:0] {
    CTL_IDLE,
    CTL_PARAMS,
    CTL_EYEPOS,
    CTL_SCALE,
    CTL_SHIFT,
    CTL_BOUNDS,
    CTL_WAIT,
    CTL_TAKEN,
    CTL_NEXT
  } ctl_state_e;

  localparam int unsigned SRAW_W = EYEPOS_W + 2;
  localparam int unsigned SPROD_W = D_W + S_W + 1;
  localparam logic signed [SRAW_W-1:0] S_MIN = -SRAW_W'(S_HALF);
  localparam logic signed [SRAW_W-1:0] S_MAX = SRAW_W'(S_HALF);

  // Input registers
  logic                                          index_q;
  logic            [                   TS_W-1:0] now_q;
  csd_path_mark_t                                avail_in_q;
  csd_path_mark_t                                next_in_q;
  logic                                          valid_in_q;
  csd_line_meta_t                                meta_in_q;
  logic            [                  NUM_W-1:0] num_in_q;
  logic            [                   CAMS-1:0] rvalid_in_q;
  csd_ycword_t     [                   CAMS-1:0] rdata_in_q;
  logic            [                   CAMS-1:0] miss_in_q;

  // Line control
  ctl_state_e                                    state_q;
  ctl_state_e                                    state_d;
  // Only the rendering fields of the line's settings are read, and not its slot
  // verilator lint_off UNUSEDSIGNAL
  csd_line_meta_t                                line_q;
  // verilator lint_on UNUSEDSIGNAL
  logic            [                  NUM_W-1:0] line_num_q;
  logic            [                     XW-1:0] width_q;
  logic            [                    D_W-1:0] dmax_q;
  logic            [                  DLY_W-1:0] delay_q;
  logic signed     [                 SRAW_W-1:0] s_raw_q;
  logic signed     [                    S_W-1:0] s_q;
  logic            [                   TS_W-1:0] release_q;
  logic            [                   TS_W-1:0] deadline_q;
  logic signed     [                SPROD_W-1:0] prod_q;
  logic signed     [                    S_W-1:0] shift_q;
  logic            [                  WGT_W-1:0] wl_q;
  logic            [                  WGT_W-1:0] wr_q;
  logic signed     [                   SX_W-1:0] o_lo_q;
  logic signed     [                   SX_W-1:0] o_hi_q;
  logic signed     [                   SX_W-1:0] pmin_q;
  logic signed     [                   SX_W-1:0] pmax_q;
  logic signed     [                   SX_W-1:0] border_lo_q;
  logic signed     [                   SX_W-1:0] border_hi_q;
  logic                                          avail_q;
  logic                                          dead_q;
  logic            [                   TS_W-1:0] dead_diff;
  logic                                          issue;
  logic                                          take_q;
  logic                                          late_q;
  logic                                          late;
  logic                                          new_frame;
  logic                                          bad_line;
  logic                                          bad_q;
  logic                                          first_q;
  logic                                          prev_frame_q;
  logic signed     [                 SRAW_W-1:0] half_dist;
  logic signed     [                   SX_W-1:0] width_s;
  logic signed     [                   SX_W-1:0] shift_s;

  // Descriptor queues
  csd_synth_walk_t                               walk_d;
  csd_synth_seq_t                                seq_d;
  csd_synth_out_t                                out_d;
  logic            [$bits(csd_synth_walk_t)-1:0] walk_q_rdata;
  logic            [ $bits(csd_synth_seq_t)-1:0] seq_q_rdata;
  logic            [ $bits(csd_synth_out_t)-1:0] out_q_rdata;
  logic                                          walk_q_empty;
  logic                                          seq_q_empty;
  logic                                          out_q_empty;
  logic                                          walk_q_full;
  logic                                          seq_q_full;
  logic                                          out_q_full;
  // verilator lint_off UNUSEDSIGNAL
  logic            [   $clog2(DESC_DEPTH+1)-1:0] walk_q_count;
  logic            [   $clog2(DESC_DEPTH+1)-1:0] seq_q_count;
  // verilator lint_on UNUSEDSIGNAL
  logic            [   $clog2(DESC_DEPTH+1)-1:0] out_q_count;
  logic                                          walk_pop;
  logic                                          seq_pop;
  logic                                          out_pop;

  // Stage links
  logic            [                        1:0] walk_recq_valid;
  csd_synth_rec_t  [                        1:0] walk_recq_rec;
  logic                                          walk_recq_flush;
  logic                                          recq_walk_ready;
  logic                                          recq_seq_valid;
  csd_synth_rec_t                                recq_seq_rec;
  logic                                          seq_recq_pop;
  logic                                          walk_eye_done;
  // verilator lint_off UNUSEDSIGNAL
  csd_synth_walk_t                               walk_eye_done_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          fetch_eye_done;
  logic            [                 LSEQ_W-1:0] fetch_eye_done_seq;
  logic                                          out_fetch_ready;
  logic                                          fetch_out_valid;
  csd_synth_samp_t                               fetch_out_samp;

  // Drops
  logic            [ $clog2(ABORT_CYCLES+1)-1:0] abort_cnt_q;
  logic                                          abort_busy;
  logic                                          flush;
  logic                                          out_busy;
  logic                                          out_tail;
  logic                                          out_lost;
  logic                                          held_off;
  logic                                          line_done;
  logic                                          line_done_q;
  logic            [                        2:0] lost_q;

  // Holds
  csd_synth_need_t                               path_need_q;
  logic            [                 LSEQ_W-1:0] lbuf_seq_q;

  // Input registers
  // now_q is one cycle behind in_all_now, and the path mark and the deadline are
  // both seen one cycle later, so a line is late under the same race as at the
  // ports.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= 1'b0;
      now_q <= '0;
      avail_in_q <= '0;
      next_in_q <= '0;
      valid_in_q <= 1'b0;
      rvalid_in_q <= '0;
    end else begin
      index_q <= synth_eye_index;
      now_q <= in_all_now;
      avail_in_q <= path_synth_avail;
      next_in_q <= path_synth_next;
      valid_in_q <= queue_eye_valid;
      rvalid_in_q <= lbuf_eye_rd_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    meta_in_q  <= queue_eye_meta;
    num_in_q   <= queue_eye_num;
    rdata_in_q <= lbuf_eye_rd_data;
    miss_in_q  <= lbuf_eye_rd_miss;
  end

  assign half_dist = SRAW_W'(line_q.set.eye_dist >> 1);
  assign width_s   = SX_W'(width_q);
  assign shift_s   = SX_W'(shift_q);

  // Line parameters
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CTL_IDLE: begin
        if (valid_in_q && !held_off) begin
          state_d = CTL_PARAMS;
        end
      end
      CTL_PARAMS: begin
        state_d = CTL_EYEPOS;
      end
      CTL_EYEPOS: begin
        state_d = CTL_SCALE;
      end
      CTL_SCALE: begin
        state_d = CTL_SHIFT;
      end
      CTL_SHIFT: begin
        state_d = CTL_BOUNDS;
      end
      CTL_BOUNDS: begin
        state_d = CTL_WAIT;
      end
      CTL_WAIT: begin
        if (issue) begin
          state_d = CTL_TAKEN;
        end
      end
      CTL_TAKEN: begin
        state_d = CTL_NEXT;
      end
      default: begin
        state_d = CTL_IDLE;
      end
    endcase
    if (held_off && (state_q != CTL_TAKEN) && (state_q != CTL_NEXT)) begin
      state_d = CTL_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CTL_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      CTL_IDLE: begin
        line_q <= meta_in_q;
        line_num_q <= num_in_q;
      end
      CTL_PARAMS: begin
        width_q <= line_q.set.width;
        dmax_q  <= line_q.set.dmax;
        delay_q <= line_q.set.out_delay;
        if (!index_q) begin
          s_raw_q <= SRAW_W'(line_q.set.eye_x) - half_dist;
        end else begin
          s_raw_q <= SRAW_W'(line_q.set.eye_x) + half_dist;
        end
      end
      CTL_EYEPOS: begin
        if (s_raw_q < S_MIN) begin
          s_q <= S_W'(S_MIN);
        end else if (s_raw_q > S_MAX) begin
          s_q <= S_W'(S_MAX);
        end else begin
          s_q <= S_W'(s_raw_q);
        end
        release_q <= line_q.ts + TS_W'(delay_q);
      end
      CTL_SCALE: begin
        prod_q <= $signed({1'b0, dmax_q}) * s_q;
        wl_q <= WGT_W'(S_HALF) - WGT_W'(s_q);
        wr_q <= WGT_W'(S_HALF) + WGT_W'(s_q);
        deadline_q <= release_q - TS_W'(LEAD_CYCLES);
        border_lo_q <= SX_W'(dmax_q >> 1);
      end
      CTL_SHIFT: begin
        shift_q <= S_W'((prod_q + SPROD_W'(S_HALF)) >>> 8);
        border_hi_q <= width_s - border_lo_q;
      end
      CTL_BOUNDS: begin
        o_lo_q <= (shift_s > 0) ? shift_s : '0;
        o_hi_q <= (shift_s < 0) ? width_s - 1'b1 + shift_s : width_s - 1'b1;
        pmin_q <= (shift_s < 0) ? -shift_s : '0;
        pmax_q <= (shift_s > 0) ? width_s - 1'b1 - shift_s : width_s - 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Path check and deadline
  // A mark covers a line only with the line's own frame number. While the other
  // eye holds a finished frame, the frame being built is marked beside it, and
  // an eye that has gone on takes its lines from there.
  assign dead_diff = now_q - deadline_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= 1'b0;
      dead_q  <= 1'b0;
    end else begin
      avail_q <= (avail_in_q.valid && (avail_in_q.frame == line_q.frame)
                  && (avail_in_q.num == MARK_NUM_W'(line_num_q))
                  && (line_q.line < avail_in_q.line))
              || (next_in_q.valid && (next_in_q.frame == line_q.frame)
                  && (next_in_q.num == MARK_NUM_W'(line_num_q))
                  && (line_q.line < next_in_q.line));
      dead_q <= !dead_diff[TS_W-1];
    end
  end

  assign issue = (state_q == CTL_WAIT) && (avail_q || dead_q) && !held_off
              && !walk_q_full && !seq_q_full && !out_q_full;
  assign late = !avail_q;

  // The queue moves its pointer on take_q, and the new head reaches
  // meta_in_q two cycles later, which CTL_TAKEN and CTL_NEXT wait out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      late_q <= 1'b0;
    end else begin
      take_q <= issue;
      late_q <= issue && late;
    end
  end

  assign eye_queue_take = take_q;
  assign eye_queue_late = late_q;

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
  assign walk_d = '{
          black: late,
          seq: line_q.seq,
          frame: line_q.frame,
          num: line_num_q,
          line: line_q.line,
          last: line_q.last,
          width: width_q,
          wl: wl_q,
          wr: wr_q,
          pmin: pmin_q,
          pmax: pmax_q
      };

  assign seq_d = '{
          black: late,
          seq: line_q.seq,
          width: width_q,
          wl: wl_q,
          o_lo: o_lo_q,
          o_hi: o_hi_q,
          border_lo: border_lo_q,
          border_hi: border_hi_q
      };

  assign out_d = '{
          release_m3: release_q - TS_W'(3),
          seq: line_q.seq,
          width: width_q,
          sof: first_q || (line_q.line == '0),
          bad: bad_line
      };

  csd_fifo #(
      .WIDTH($bits(csd_synth_walk_t)),
      .DEPTH(DESC_DEPTH)
  ) u_walk_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (issue),
      .fifo_wdata(walk_d),
      .fifo_pop  (walk_pop || (flush && !walk_q_empty)),
      .fifo_rdata(walk_q_rdata),
      .fifo_empty(walk_q_empty),
      .fifo_full (walk_q_full),
      .fifo_count(walk_q_count)
  );

  csd_fifo #(
      .WIDTH($bits(csd_synth_seq_t)),
      .DEPTH(DESC_DEPTH)
  ) u_seq_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (issue),
      .fifo_wdata(seq_d),
      .fifo_pop  (seq_pop || (flush && !seq_q_empty)),
      .fifo_rdata(seq_q_rdata),
      .fifo_empty(seq_q_empty),
      .fifo_full (seq_q_full),
      .fifo_count(seq_q_count)
  );

  csd_fifo #(
      .WIDTH($bits(csd_synth_out_t)),
      .DEPTH(DESC_DEPTH)
  ) u_out_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (issue),
      .fifo_wdata(out_d),
      .fifo_pop  (out_pop || (flush && !out_q_empty)),
      .fifo_rdata(out_q_rdata),
      .fifo_empty(out_q_empty),
      .fifo_full (out_q_full),
      .fifo_count(out_q_count)
  );

  // Stages
  csd_synth_walk u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .eye_walk_abort    (flush),
      .desc_walk_valid   (!walk_q_empty),
      .desc_walk         (walk_q_rdata),
      .walk_desc_pop     (walk_pop),
      .walk_path_rd_en   (eye_path_rd_en),
      .walk_path_rd_addr (eye_path_rd_addr),
      .path_walk_rd_data (path_eye_rd_data),
      .recq_walk_ready   (recq_walk_ready),
      .walk_recq_valid   (walk_recq_valid),
      .walk_recq_rec     (walk_recq_rec),
      .walk_recq_flush   (walk_recq_flush),
      .walk_eye_done     (walk_eye_done),
      .walk_eye_done_desc(walk_eye_done_desc)
  );

  csd_synth_recq u_recq (
      .clk            (clk),
      .rst_n          (rst_n),
      .eye_recq_flush (flush),
      .walk_recq_valid(walk_recq_valid),
      .walk_recq_rec  (walk_recq_rec),
      .walk_recq_flush(walk_recq_flush),
      .recq_walk_ready(recq_walk_ready),
      .recq_seq_valid (recq_seq_valid),
      .recq_seq_rec   (recq_seq_rec),
      .seq_recq_pop   (seq_recq_pop)
  );

  csd_synth_fetch u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eye_fetch_flush     (flush),
      .desc_seq_valid      (!seq_q_empty),
      .desc_seq            (seq_q_rdata),
      .seq_desc_pop        (seq_pop),
      .recq_seq_valid      (recq_seq_valid),
      .recq_seq_rec        (recq_seq_rec),
      .seq_recq_pop        (seq_recq_pop),
      .fetch_lbuf_rd_req   (eye_lbuf_rd_req),
      .fetch_lbuf_rd_addr  (eye_lbuf_rd_addr),
      .lbuf_fetch_rd_gnt   (lbuf_eye_rd_gnt),
      .lbuf_fetch_rd_rvalid(rvalid_in_q),
      .lbuf_fetch_rd_data  (rdata_in_q),
      .lbuf_fetch_rd_miss  (miss_in_q),
      .fetch_eye_done      (fetch_eye_done),
      .fetch_eye_done_seq  (fetch_eye_done_seq),
      .out_fetch_ready     (out_fetch_ready),
      .fetch_out_valid     (fetch_out_valid),
      .fetch_out_samp      (fetch_out_samp)
  );

  csd_synth_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .eye_out_now      (now_q),
      .eye_out_abort    (queue_eye_abort),
      .eye_out_hold     (flush),
      .eye_out_chk_now  (queue_eye_chk_now),
      .eye_out_chk_next (queue_eye_chk_next),
      .eye_out_chk_seq  (queue_eye_chk_seq),
      .out_eye_busy     (out_busy),
      .out_eye_tail     (out_tail),
      .out_eye_lost     (out_lost),
      .fetch_out_valid  (fetch_out_valid),
      .fetch_out_samp   (fetch_out_samp),
      .out_fetch_ready  (out_fetch_ready),
      .desc_out_valid   (!out_q_empty),
      .desc_out         (out_q_rdata),
      .out_desc_pop     (out_pop),
      .eye_tvalid       (eye_tvalid),
      .eye_tready       (eye_tready),
      .eye_tdata        (eye_tdata),
      .eye_tuser        (eye_tuser),
      .eye_tlast        (eye_tlast),
      .out_eye_line_done(line_done),
      .out_eye_width    (eye_chk_width)
  );

  // Abort of every stage
  // The overruns are those of every line issued but not yet started at the output,
  // and of the line being sent once it loses a pixel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_cnt_q <= '0;
    end else if (queue_eye_abort) begin
      abort_cnt_q <= ($clog2(ABORT_CYCLES + 1))'(ABORT_CYCLES);
    end else if (abort_busy) begin
      abort_cnt_q <= abort_cnt_q - 1'b1;
    end
  end

  assign abort_busy = (abort_cnt_q != '0);
  assign flush = queue_eye_abort || abort_busy;
  assign held_off = queue_eye_drop || flush || out_busy;
  assign eye_queue_tail = out_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
      line_done_q <= 1'b0;
    end else begin
      lost_q <= (queue_eye_abort ? 3'(out_q_count) : 3'd0) + 3'(out_lost);
      line_done_q <= line_done;
    end
  end

  assign eye_queue_lost = lost_q;
  assign eye_queue_line_done = line_done_q;

  // Next line each part still needs
  // While the eye is held off, this is the line after the last one it took or
  // dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_need_q <= '0;
      lbuf_seq_q  <= '0;
    end else begin
      if (queue_eye_hold_init) begin
        path_need_q <= queue_eye_init_need;
        lbuf_seq_q  <= queue_eye_init_need.seq;
      end else if (held_off) begin
        path_need_q <= queue_eye_need;
        lbuf_seq_q  <= queue_eye_need.seq;
      end else begin
        if (walk_eye_done) begin
          path_need_q.seq   <= walk_eye_done_desc.seq + 1'b1;
          path_need_q.frame <= walk_eye_done_desc.frame ^ walk_eye_done_desc.last;
          path_need_q.num   <= walk_eye_done_desc.num + NUM_W'(walk_eye_done_desc.last);
          path_need_q.line  <= walk_eye_done_desc.last ? '0 : walk_eye_done_desc.line + 1'b1;
        end
        if (fetch_eye_done) begin
          lbuf_seq_q <= fetch_eye_done_seq + 1'b1;
        end
      end
    end
  end

  assign eye_queue_path_need = path_need_q;
  assign eye_queue_lbuf_seq  = lbuf_seq_q;

endmodule
