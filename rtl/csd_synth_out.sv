// Blend and release stage of one eye generator.
// Each column is blended as (WL * left + (256 - WL) * right + 128) >> 8 for Y,
// Cb and Cr, with the products in their own stage, and queued as a finished
// pixel. A line starts when its release time has come and the previous line has
// left. The release compare is registered one cycle ahead on a time that comes in
// one cycle late, hence release_m3, so the first pixel is presented exactly at
// the release time.

module csd_synth_out
  import csd_pkg::*;
  import csd_synth_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] eye_out_now,

    // Drop of the eye
    input logic eye_out_abort,
    input logic eye_out_hold,
    input logic eye_out_chk_now,
    input logic eye_out_chk_next,
    input logic [LSEQ_W-1:0] eye_out_chk_seq,
    output logic out_eye_busy,
    output logic out_eye_tail,
    output logic out_eye_lost,

    // Samples from the fetch
    input  logic            fetch_out_valid,
    input  csd_synth_samp_t fetch_out_samp,
    output logic            out_fetch_ready,

    // Release descriptors
    input  logic           desc_out_valid,
    input  csd_synth_out_t desc_out,
    output logic           out_desc_pop,

    // Eye stream
    output logic        eye_tvalid,
    input  logic        eye_tready,
    output logic [23:0] eye_tdata,
    output logic [ 1:0] eye_tuser,
    output logic        eye_tlast,

    // Line has left
    output logic          out_eye_line_done,
    output logic [XW-1:0] out_eye_width
);

  localparam int unsigned PQ_C = $clog2(PIXQ_DEPTH + 1);
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam logic [SUM_W-1:0] ROUND = SUM_W'(S_HALF);

  // Product stage
  logic                                 b1_valid_q;
  logic                                 b1_miss_q;
  logic                                 b1_rec_q;
  logic                                 b1_black_q;
  logic                                 b1_odd_q;
  logic                                 b1_own_cr_q;
  logic           [         PROD_W-1:0] b1_yl_q;
  logic           [         PROD_W-1:0] b1_yr_q;
  logic           [         PROD_W-1:0] b1_cbl_q;
  logic           [         PROD_W-1:0] b1_cbr_q;
  logic           [         PROD_W-1:0] b1_crl_q;
  logic           [         PROD_W-1:0] b1_crr_q;

  // Sum stage
  logic                                 b2_valid_q;
  logic                                 b2_miss_q;
  logic                                 b2_rec_q;
  logic                                 b2_black_q;
  logic                                 b2_odd_q;
  logic                                 b2_own_cr_q;
  logic           [          PIX_W-1:0] b2_y_q;
  logic           [          PIX_W-1:0] b2_cb_q;
  logic           [          PIX_W-1:0] b2_cr_q;
  // The top bits of a sum are zero and the low byte is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic           [          SUM_W-1:0] sum_y;
  logic           [          SUM_W-1:0] sum_cb;
  logic           [          SUM_W-1:0] sum_cr;
  // verilator lint_on UNUSEDSIGNAL

  // Select stage
  logic                                 b3_valid_q;
  logic                                 b3_lost_q;
  csd_yc_t                              b3_pix_q;
  logic           [          PIX_W-1:0] cr_prev_q;
  logic                                 cr_prev_miss_q;
  logic           [          PIX_W-1:0] sel_c;
  logic                                 b2_lost;

  // Pixel queue
  logic           [  $bits(csd_yc_t):0] pq_rdata;
  csd_yc_t                              pq_pix;
  logic                                 pq_lost;
  logic                                 pq_empty;
  // verilator lint_off UNUSEDSIGNAL
  logic                                 pq_full;
  // verilator lint_on UNUSEDSIGNAL
  logic           [           PQ_C-1:0] pq_count;
  logic                                 pq_pop;
  logic           [                2:0] inflight;

  // Release
  logic                                 rel_ready_q;
  logic                                 active_q;
  // verilator lint_off UNUSEDSIGNAL
  csd_synth_out_t                       line_q;
  // verilator lint_on UNUSEDSIGNAL
  logic           [             XW-1:0] count_q;
  logic                                 line_bad_q;
  logic                                 frame_lost_q;
  logic                                 beat_lost;
  logic                                 start_bad;
  logic                                 take;
  logic                                 start;
  logic                                 load;
  logic                                 load_last;
  logic                                 tvalid_q;
  logic           [$bits(csd_yc_t)-1:0] tdata_q;
  logic           [                1:0] tuser_q;
  logic                                 tlast_q;
  logic           [           TS_W-1:0] rel_diff;

  // Starts held back at a window check
  logic           [         LSEQ_W-1:0] head_diff;
  logic                                 head_upto_q;
  logic                                 head_after_q;
  logic                                 chk_hold;

  // Line finished after a drop
  logic                                 tail_q;
  logic                                 arm_q;
  logic                                 empty_q;
  logic                                 lost_q;
  logic           [             XW-1:0] keep_q;
  logic           [             XW-1:0] left_now;
  logic                                 in_line;
  logic                                 tail_load;
  logic                                 tail_black;
  logic                                 line_end;

  // Credit for the pixel queue
  assign inflight = 3'(fetch_out_valid) + 3'(b1_valid_q) + 3'(b2_valid_q) + 3'(b3_valid_q);
  assign out_fetch_ready = (32'(pq_count) + 32'(inflight)) < PIXQ_DEPTH;

  // Products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      b3_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= fetch_out_valid;
      b2_valid_q <= b1_valid_q;
      b3_valid_q <= b2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_out_valid) begin
      b1_miss_q <= fetch_out_samp.miss;
      b1_rec_q <= fetch_out_samp.rec;
      b1_black_q <= fetch_out_samp.black;
      b1_odd_q <= fetch_out_samp.odd;
      b1_own_cr_q <= fetch_out_samp.own_cr;
      b1_yl_q <= fetch_out_samp.wgt * fetch_out_samp.y_l;
      b1_yr_q <= fetch_out_samp.wgt_r * fetch_out_samp.y_r;
      b1_cbl_q <= fetch_out_samp.wgt * fetch_out_samp.cb_l;
      b1_cbr_q <= fetch_out_samp.wgt_r * fetch_out_samp.cb_r;
      b1_crl_q <= fetch_out_samp.wgt * fetch_out_samp.cr_l;
      b1_crr_q <= fetch_out_samp.wgt_r * fetch_out_samp.cr_r;
    end
  end

  // Sums and rounding
  assign sum_y  = SUM_W'(b1_yl_q) + SUM_W'(b1_yr_q) + ROUND;
  assign sum_cb = SUM_W'(b1_cbl_q) + SUM_W'(b1_cbr_q) + ROUND;
  assign sum_cr = SUM_W'(b1_crl_q) + SUM_W'(b1_crr_q) + ROUND;

  always_ff @(posedge clk) begin
    if (b1_valid_q) begin
      b2_miss_q <= b1_miss_q;
      b2_rec_q <= b1_rec_q;
      b2_black_q <= b1_black_q;
      b2_odd_q <= b1_odd_q;
      b2_own_cr_q <= b1_own_cr_q;
      b2_y_q <= sum_y[PIX_W+7:8];
      b2_cb_q <= sum_cb[PIX_W+7:8];
      b2_cr_q <= sum_cr[PIX_W+7:8];
    end
  end

  // Chroma partner and black
  // A pixel is lost when a word it blends was missed in the ring, its own or, for
  // a Cr taken from the record before, that record's.
  assign b2_lost = !b2_black_q && (b2_miss_q || (b2_odd_q && !b2_own_cr_q && cr_prev_miss_q));

  always_comb begin
    if (!b2_odd_q) begin
      sel_c = b2_cb_q;
    end else if (b2_own_cr_q) begin
      sel_c = b2_cr_q;
    end else begin
      sel_c = cr_prev_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b2_valid_q) begin
      b3_lost_q <= b2_lost;
      if (b2_black_q || b2_lost) begin
        b3_pix_q <= '{c: BLACK_C, y: BLACK_Y};
      end else begin
        b3_pix_q <= '{c: sel_c, y: b2_y_q};
      end
      if (b2_rec_q) begin
        cr_prev_q <= b2_cr_q;
        cr_prev_miss_q <= b2_miss_q;
      end
    end
  end

  csd_fifo #(
      .WIDTH($bits(csd_yc_t) + 1),
      .DEPTH(PIXQ_DEPTH)
  ) u_pixq (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (b3_valid_q),
      .fifo_wdata({b3_lost_q, b3_pix_q}),
      .fifo_pop  (pq_pop),
      .fifo_rdata(pq_rdata),
      .fifo_empty(pq_empty),
      .fifo_full (pq_full),
      .fifo_count(pq_count)
  );

  // Release time compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_ready_q <= 1'b0;
    end else begin
      rel_ready_q <= desc_out_valid && !start && !rel_diff[TS_W-1];
    end
  end

  assign rel_diff = eye_out_now - desc_out.release_m3;

  assign pq_pix = csd_yc_t'(pq_rdata[$bits(csd_yc_t)-1:0]);
  assign pq_lost = pq_rdata[$bits(csd_yc_t)];

  // Starts held back at a window check
  // The queue finds a drop one cycle after the check and stops the eye one
  // cycle later still, but a line whose first beat is presented after the
  // check is not the one in flight and must be dropped whole. We therefore
  // start no line in the check cycle while the next line is at or before the
  // last one that must be finished, and none in the cycle after it while that
  // line is still being sent then. The head is compared a cycle early, which
  // is safe because a start needs the head to have been there a cycle.
  assign head_diff = eye_out_chk_seq - desc_out.seq;

  always_ff @(posedge clk) begin
    head_upto_q  <= !head_diff[LSEQ_W-1];
    head_after_q <= (head_diff == '1);
  end

  assign chk_hold = (eye_out_chk_now && head_upto_q)
                 || (eye_out_chk_next && (head_upto_q || (head_after_q && line_end)));

  // Line start and pixel loads
  // In a line finished after a drop, keep_q pixels still come from the queue and
  // the rest are black.
  assign take = !tvalid_q || eye_tready;
  assign start = !active_q && rel_ready_q && !pq_empty && take && !out_eye_busy && !chk_hold;
  assign load = active_q && !pq_empty && take && !tail_q && !eye_out_hold;
  assign tail_load = active_q && tail_q && !arm_q && take && !eye_out_hold
                  && ((keep_q == '0) || !pq_empty);
  assign tail_black = tail_load && (keep_q == '0);
  assign load_last = (count_q == line_q.width - 1'b1);
  assign pq_pop = start || load || (tail_load && !tail_black) || (empty_q && !pq_empty);
  assign out_desc_pop = start;
  assign line_end = tvalid_q && eye_tready && tlast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      tvalid_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
      end else if ((load || tail_load) && load_last) begin
        active_q <= 1'b0;
      end
      if (start || load || tail_load) begin
        tvalid_q <= 1'b1;
      end else if (eye_tready) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  // Lost pixels
  // tuser[1] rises at the first lost pixel and stays set to the end of the frame,
  // so it can rise in the middle of a line whose first beats were read in time.
  assign beat_lost = pq_lost && !tail_black;
  assign start_bad = desc_out.bad || (frame_lost_q && !desc_out.sof) || beat_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_lost_q <= 1'b0;
    end else if (start) begin
      frame_lost_q <= (frame_lost_q && !desc_out.sof) || beat_lost;
    end else if ((load || tail_load) && beat_lost) begin
      frame_lost_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      line_q     <= desc_out;
      line_bad_q <= start_bad;
      count_q    <= XW'(1);
      tdata_q    <= pq_pix;
      tuser_q    <= {start_bad, desc_out.sof};
      tlast_q    <= 1'b0;
    end else if (load || tail_load) begin
      line_bad_q <= line_bad_q || beat_lost;
      count_q    <= count_q + 1'b1;
      tdata_q    <= tail_black ? {BLACK_C, BLACK_Y} : pq_pix;
      tuser_q    <= {line_bad_q || beat_lost, 1'b0};
      tlast_q    <= load_last;
    end
  end

  // Drops
  // A line is being sent while its first pixel has been presented and its last one
  // not taken. Its pixels in the queue are counted once the blend pipeline has
  // drained into it, and the queue is emptied afterwards. A second drop during
  // the tail keeps lost_q, because that line has counted its overrun already.
  assign in_line  = active_q || (tvalid_q && !line_end);
  assign left_now = line_q.width - count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q  <= 1'b0;
      arm_q   <= 1'b0;
      empty_q <= 1'b0;
      lost_q  <= 1'b0;
      keep_q  <= '0;
    end else begin
      if (eye_out_abort) begin
        tail_q  <= in_line;
        arm_q   <= in_line;
        empty_q <= 1'b0;
        lost_q  <= lost_q && tail_q && in_line;
      end else begin
        if (arm_q && !eye_out_hold) begin
          arm_q  <= 1'b0;
          keep_q <= (XW'(pq_count) < left_now) ? XW'(pq_count) : left_now;
        end else if (tail_load && !tail_black) begin
          keep_q <= keep_q - 1'b1;
        end
        if (tail_black && !lost_q) begin
          lost_q <= 1'b1;
        end
        if (tail_q && line_end && !active_q) begin
          tail_q <= 1'b0;
          arm_q  <= 1'b0;
        end
        if ((tail_q && line_end && !active_q) || (!tail_q && eye_out_hold)) begin
          empty_q <= 1'b1;
        end else if (empty_q && pq_empty && !eye_out_hold) begin
          empty_q <= 1'b0;
        end
      end
    end
  end

  assign out_eye_busy = tail_q || empty_q || eye_out_hold || eye_out_abort;
  assign out_eye_tail = tail_q;
  assign out_eye_lost = tail_black && !lost_q;

  assign eye_tvalid = tvalid_q;
  assign eye_tdata = {4'b0000, tdata_q};
  assign eye_tuser = tuser_q;
  assign eye_tlast = tlast_q;
  assign out_eye_line_done = line_end && !tail_q;
  assign out_eye_width = line_q.width;

endmodule
