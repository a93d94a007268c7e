// Line release of one output stream.
// A line starts when its release time has come and the previous line has left.
// The compare is registered one cycle ahead, so the first beat is presented
// exactly at the release time. When the stream drops lines, the line being sent
// is finished with the beats its source already holds and then zeros, and the
// source is emptied before the next line may start.

module csd_depth_out_rel
  import csd_pkg::*;
  import csd_depth_out_pkg::*;
#(
    parameter int unsigned DATA_W = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] in_all_now,

    // Drop of the stream
    input  logic              top_rel_abort,
    input  logic              top_rel_hold,
    input  logic              top_rel_chk_now,
    input  logic              top_rel_chk_next,
    input  logic [LSEQ_W-1:0] top_rel_chk_seq,
    input  logic [    XW-1:0] src_rel_count,
    output logic              rel_src_flush,
    output logic              rel_top_busy,
    output logic              rel_top_tail,
    output logic              rel_top_tail_end,
    output logic              rel_top_lost,

    // Release descriptors
    input  logic           desc_rel_valid,
    input  csd_depth_rel_t desc_rel,
    output logic           rel_desc_pop,

    // Beats
    input  logic              src_rel_valid,
    input  logic [DATA_W-1:0] src_rel_data,
    output logic              rel_src_pop,

    // Stream
    output logic              rel_tvalid,
    input  logic              rel_tready,
    output logic [DATA_W-1:0] rel_tdata,
    output logic [       1:0] rel_tuser,
    output logic              rel_tlast,

    // Line has left
    output logic          rel_top_line_done,
    output logic [XW-1:0] rel_chk_beats
);

  logic              rel_ready_q;
  logic [  TS_W-1:0] rel_diff;
  logic              active_q;
  logic [    XW-1:0] beats_q;
  logic              bad_q;
  logic [    XW-1:0] count_q;
  logic              take;
  logic              can_start;
  logic              start;
  logic              load;
  logic              load_last;
  logic              tvalid_q;
  logic [DATA_W-1:0] tdata_q;
  logic [       1:0] tuser_q;
  logic              tlast_q;

  // Starts held back at a window check
  logic [LSEQ_W-1:0] head_diff;
  logic              head_upto_q;
  logic              head_after_q;
  logic              chk_hold;
  // Checker only
  // verilator lint_off UNUSEDSIGNAL
  logic              start_held;
  // verilator lint_on UNUSEDSIGNAL

  // Line finished after a drop
  logic              tail_q;
  logic              arm_q;
  logic              empty_q;
  logic              lost_q;
  logic [    XW-1:0] keep_q;
  logic [    XW-1:0] left_now;
  logic              in_line;
  logic              tail_load;
  logic              tail_zero;
  logic              line_end;

  // Release time compare
  assign rel_diff = in_all_now - desc_rel.release_m2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_ready_q <= 1'b0;
    end else begin
      rel_ready_q <= desc_rel_valid && !start && !rel_diff[TS_W-1];
    end
  end

  // Starts held back at a window check
  // The drop comes two cycles after the check cycle, and a line whose first beat
  // is presented after the check must be dropped whole. In the check cycle no
  // line starts while the head is at or before the last line that must be
  // finished, and in the next cycle neither does one that follows that line
  // while its last beat is taken. The head is compared a cycle early, which is
  // safe because a start needs the head to have been there a cycle.
  assign head_diff = top_rel_chk_seq - desc_rel.seq;

  always_ff @(posedge clk) begin
    head_upto_q  <= !head_diff[LSEQ_W-1];
    head_after_q <= (head_diff == '1);
  end

  assign chk_hold = (top_rel_chk_now && head_upto_q)
                 || (top_rel_chk_next && (head_upto_q || (head_after_q && line_end)));

  // Line start and beat loads
  // In a line finished after a drop, keep_q beats still come from the source and
  // the rest are zero.
  assign take = !tvalid_q || rel_tready;
  assign can_start = !active_q && rel_ready_q && src_rel_valid && take && !rel_top_busy;
  assign start = can_start && !chk_hold;
  assign start_held = can_start && chk_hold;
  assign load = active_q && src_rel_valid && take && !tail_q && !top_rel_hold;
  assign tail_load = active_q && tail_q && !arm_q && take && !top_rel_hold
                  && ((keep_q == '0) || src_rel_valid);
  assign tail_zero = tail_load && (keep_q == '0);
  assign load_last = (count_q == beats_q - 1'b1);
  assign rel_src_pop = start || load || (tail_load && !tail_zero);
  assign rel_desc_pop = start;
  assign line_end = tvalid_q && rel_tready && tlast_q;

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
      end else if (rel_tready) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beats_q <= desc_rel.beats;
      bad_q   <= desc_rel.bad;
      count_q <= XW'(1);
      tdata_q <= src_rel_data;
      tuser_q <= {desc_rel.bad, desc_rel.sof};
      tlast_q <= 1'b0;
    end else if (load || tail_load) begin
      count_q <= count_q + 1'b1;
      tdata_q <= tail_zero ? '0 : src_rel_data;
      tuser_q <= {bad_q, 1'b0};
      tlast_q <= load_last;
    end
  end

  // Drops
  // A line is being sent while its first beat has been presented and its last one
  // not taken. Its beats in the source are counted once the source's pipeline has
  // drained, and the source is emptied afterwards. A second drop during the tail
  // keeps lost_q, because that line has counted its overrun already.
  assign in_line  = active_q || (tvalid_q && !line_end);
  assign left_now = beats_q - count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q  <= 1'b0;
      arm_q   <= 1'b0;
      empty_q <= 1'b0;
      lost_q  <= 1'b0;
      keep_q  <= '0;
    end else if (top_rel_abort) begin
      tail_q  <= in_line;
      arm_q   <= in_line;
      empty_q <= 1'b0;
      lost_q  <= lost_q && tail_q && in_line;
    end else begin
      if (arm_q && !top_rel_hold) begin
        arm_q  <= 1'b0;
        keep_q <= (src_rel_count < left_now) ? src_rel_count : left_now;
      end else if (tail_load && !tail_zero) begin
        keep_q <= keep_q - 1'b1;
      end
      if (tail_zero) begin
        lost_q <= 1'b1;
      end
      if (tail_q && line_end && !active_q) begin
        tail_q  <= 1'b0;
        arm_q   <= 1'b0;
        empty_q <= 1'b1;
      end else if (!tail_q && top_rel_hold) begin
        empty_q <= 1'b1;
      end else if (empty_q && !top_rel_hold && !src_rel_valid) begin
        empty_q <= 1'b0;
      end
    end
  end

  assign rel_src_flush = empty_q;
  assign rel_top_busy = tail_q || empty_q || top_rel_hold || top_rel_abort;
  assign rel_top_tail = tail_q;
  assign rel_top_tail_end = tail_q && line_end && !active_q;
  assign rel_top_lost = tail_zero && !lost_q;

  assign rel_tvalid = tvalid_q;
  assign rel_tdata = tdata_q;
  assign rel_tuser = tuser_q;
  assign rel_tlast = tlast_q;
  assign rel_top_line_done = line_end && !tail_q;
  assign rel_chk_beats = beats_q;

endmodule
