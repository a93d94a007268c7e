// Eye generators: two renderers sharing the line queue, holds and events.
// Line metadata is popped from csd_lbuf into a small queue that both eyes read
// with their own pointers; an entry retires once its line has left both eyes,
// which is when late lines and frame ends are counted. The holds given to
// csd_lbuf and csd_path are those of whichever eye is further behind.

module csd_synth
  import csd_pkg::*;
  import csd_synth_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input csd_params_t            csr_all_params[2],
    input logic        [TS_W-1:0] in_all_now,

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
    output csd_hold_t                           synth_lbuf_hold,

    // Line paths
    output logic           [EYES-1:0] synth_path_rd_en,
    output csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    input  csd_path_data_t [EYES-1:0] path_synth_rd_data,
    input  csd_path_mark_t            path_synth_avail,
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
  csd_line_meta_t                            queue_meta_q   [LINEQ_DEPTH];
  logic            [LINEQ_DEPTH-1:0]         queue_late_q;
  logic            [       QP_W-1:0]         wr_ptr_q;
  logic            [       QP_W-1:0]         rt_ptr_q;
  logic            [       QP_W-1:0]         ctl_ptr_q      [       EYES];
  logic            [       QP_W-1:0]         done_ptr_q     [       EYES];
  logic                                      push;
  logic                                      retire;
  logic                                      seen_q;
  logic                                      rt_frame;
  logic                                      rt_last;
  csd_synth_need_t                           init_need;

  // Eye links
  logic            [       EYES-1:0]         eye_valid;
  csd_line_meta_t  [       EYES-1:0]         eye_meta;
  logic            [       EYES-1:0]         eye_take;
  logic            [       EYES-1:0]         eye_late;
  logic            [       EYES-1:0]         eye_line_done;
  logic            [       EYES-1:0]         eye_tvalid;
  logic            [       EYES-1:0]         eye_tready;
  logic            [       EYES-1:0][  23:0] eye_tdata;
  logic            [       EYES-1:0][   1:0] eye_tuser;
  logic            [       EYES-1:0]         eye_tlast;
  // Line width per eye, read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic            [       EYES-1:0][XW-1:0] eye_width;
  // verilator lint_on UNUSEDSIGNAL
  csd_synth_need_t [       EYES-1:0]         path_need;
  csd_synth_need_t [       EYES-1:0]         lbuf_need;

  // Holds
  logic            [     LSEQ_W-1:0]         path_diff;
  logic            [     LSEQ_W-1:0]         lbuf_diff;
  logic                                      path_old_frame;
  logic            [     LINE_W-1:0]         path_old_line;
  logic            [     LSEQ_W-1:0]         lbuf_old_seq;
  csd_path_mark_t                            path_hold_q;
  csd_hold_t                                 lbuf_hold_q;
  csd_evt_t                                  evt_q;

  // Queue fill and retire
  assign push = lbuf_synth_meta_valid && ((wr_ptr_q - rt_ptr_q) != QP_W'(LINEQ_DEPTH));
  assign synth_lbuf_meta_pop = push;
  assign retire = (rt_ptr_q != done_ptr_q[0]) && (rt_ptr_q != done_ptr_q[1]);
  assign rt_frame = queue_meta_q[rt_ptr_q[QA_W-1:0]].frame;
  assign rt_last = queue_meta_q[rt_ptr_q[QA_W-1:0]].last;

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
        if (eye_take[e]) begin
          ctl_ptr_q[e] <= ctl_ptr_q[e] + 1'b1;
        end
        if (eye_line_done[e]) begin
          done_ptr_q[e] <= done_ptr_q[e] + 1'b1;
        end
      end
      for (int i = 0; i < LINEQ_DEPTH; i++) begin
        if (push && (wr_ptr_q[QA_W-1:0] == QA_W'(i))) begin
          queue_late_q[i] <= 1'b0;
        end else if ((eye_late[0] && (ctl_ptr_q[0][QA_W-1:0] == QA_W'(i)))
                  || (eye_late[1] && (ctl_ptr_q[1][QA_W-1:0] == QA_W'(i)))) begin
          queue_late_q[i] <= 1'b1;
        end
      end
    end
  end

  // A frame closed by missing lines has no line marked last, because csd_in
  // learns of the missing lines only from the next start of frame. When the
  // next frame's first line is queued behind it, we mark the line before it
  // as last, so both eyes move their path hold on to the new frame.
  logic [QA_W-1:0] prev_slot;
  logic            prev_queued;

  assign prev_slot   = wr_ptr_q[QA_W-1:0] - 1'b1;
  assign prev_queued = (wr_ptr_q != rt_ptr_q);

  always_ff @(posedge clk) begin
    if (push) begin
      queue_meta_q[wr_ptr_q[QA_W-1:0]] <= lbuf_synth_meta;
      if (prev_queued && (queue_meta_q[prev_slot].frame != lbuf_synth_meta.frame)) begin
        queue_meta_q[prev_slot].last <= 1'b1;
      end
    end
  end

  // First line after reset, where both eyes start
  assign init_need = '{
          valid: 1'b1,
          seq: lbuf_synth_meta.seq,
          frame: lbuf_synth_meta.frame,
          line: lbuf_synth_meta.line
      };

  // Eyes
  for (genvar e = 0; e < EYES; e++) begin : g_eye
    assign eye_valid[e] = (ctl_ptr_q[e] != wr_ptr_q);
    assign eye_meta[e]  = queue_meta_q[ctl_ptr_q[e][QA_W-1:0]];

    csd_synth_eye #(
        .EYE(e)
    ) u_eye (
        .clk                (clk),
        .rst_n              (rst_n),
        .csr_all_params     (csr_all_params),
        .in_all_now         (in_all_now),
        .queue_eye_valid    (eye_valid[e]),
        .queue_eye_meta     (eye_meta[e]),
        .eye_queue_take     (eye_take[e]),
        .eye_queue_late     (eye_late[e]),
        .eye_lbuf_rd_req    (synth_lbuf_rd_req[e]),
        .eye_lbuf_rd_addr   (synth_lbuf_rd_addr[e]),
        .lbuf_eye_rd_gnt    (lbuf_synth_rd_gnt[e]),
        .lbuf_eye_rd_rvalid (lbuf_synth_rd_rvalid[e]),
        .lbuf_eye_rd_data   (lbuf_synth_rd_data[e]),
        .eye_path_rd_en     (synth_path_rd_en[e]),
        .eye_path_rd_addr   (synth_path_rd_addr[e]),
        .path_eye_rd_data   (path_synth_rd_data[e]),
        .path_synth_avail   (path_synth_avail),
        .queue_eye_hold_init(push && !seen_q),
        .queue_eye_init_need(init_need),
        .eye_queue_path_need(path_need[e]),
        .eye_queue_lbuf_need(lbuf_need[e]),
        .eye_tvalid         (eye_tvalid[e]),
        .eye_tready         (eye_tready[e]),
        .eye_tdata          (eye_tdata[e]),
        .eye_tuser          (eye_tuser[e]),
        .eye_tlast          (eye_tlast[e]),
        .eye_queue_line_done(eye_line_done[e]),
        .eye_chk_width      (eye_width[e])
    );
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
  assign path_diff = path_need[0].seq - path_need[1].seq;
  assign lbuf_diff = lbuf_need[0].seq - lbuf_need[1].seq;
  assign path_old_frame = path_diff[LSEQ_W-1] ? path_need[0].frame : path_need[1].frame;
  assign path_old_line = path_diff[LSEQ_W-1] ? path_need[0].line : path_need[1].line;
  assign lbuf_old_seq = lbuf_diff[LSEQ_W-1] ? lbuf_need[0].seq : lbuf_need[1].seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_hold_q <= '0;
      lbuf_hold_q <= '0;
    end else if (seen_q) begin
      path_hold_q <= '{valid: 1'b1, frame: path_old_frame, line: path_old_line};
      lbuf_hold_q <= '{valid: 1'b1, seq: lbuf_old_seq};
    end else begin
      path_hold_q <= '{
          valid: lbuf_synth_meta_valid,
          frame: lbuf_synth_meta.frame,
          line: lbuf_synth_meta.line
      };
      lbuf_hold_q <= '{valid: lbuf_synth_meta_valid, seq: lbuf_synth_meta.seq};
    end
  end

  assign synth_path_hold = path_hold_q;
  assign synth_lbuf_hold = lbuf_hold_q;

  // Events, counted when a line has left both eyes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      if (retire) begin
        evt_q.frame <= rt_frame;
        evt_q.late_line <= queue_late_q[rt_ptr_q[QA_W-1:0]];
        evt_q.frame_done <= rt_last;
      end
    end
  end

  assign synth_csr_evt = evt_q;

endmodule
