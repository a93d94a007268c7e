// Depth map writer of csd_tstore. A line of W/8 words goes out in bursts of up to
// 16 words, each taken or dropped whole at its first word so that the AXI side's
// data and jobs stay paired. Bursts sit at fixed 16-word places in the line, so
// a burst is found from the word index alone and the writer can pick up again at
// any burst after the AXI side has been reset.

module csd_tstore_map
  import csd_pkg::*;
#(
    parameter int unsigned TAG_W = 12,
    parameter int unsigned BURST_MAX = 16,
    parameter int unsigned WDATA_DEPTH = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       axi_quiesce,
    input  logic                       depth_tstore_map_valid,
    input  csd_map_word_t              depth_tstore_map,
    input  logic          [       5:0] axi_map_data_count,
    input  logic                       axi_map_job_full,
    input  logic                       axi_map_bdone_valid,
    input  logic          [ TAG_W-1:0] axi_map_bdone_tag,
    input  logic                       axi_map_bdone_err,
    output logic                       map_axi_data_push,
    output logic                       map_axi_job_push,
    output logic          [ADDR_W-1:0] map_axi_job_addr,
    output logic          [       4:0] map_axi_job_len,
    output logic          [ TAG_W-1:0] map_axi_job_tag,
    output logic                       map_evt_overrun,
    output logic                       map_evt_done,
    output logic                       map_evt_frame
);

  localparam int unsigned MAP_STRIDE_LOG2 = $clog2(2 * W_MAX);
  localparam int unsigned BURST_LOG2 = $clog2(BURST_MAX);
  localparam int unsigned PIX_LOG2 = $clog2(MAP_PIX);

  csd_line_set_t                  map_set;
  logic                           mburst_ok_q;
  logic                           mline_drop_q;
  logic                           mline_dropped;
  logic                           mburst_first;
  logic                           mburst_room;
  logic                           mburst_ok;
  logic                           mburst_end;
  logic                           mword_in;
  logic          [BURST_LOG2-1:0] mword_place;
  logic          [     YCW_W-1:0] mburst_start;
  logic          [     YCW_W-1:0] mline_last;
  logic          [    ADDR_W-1:0] mline_addr;

  assign map_set = depth_tstore_map.set;
  assign mword_in = depth_tstore_map_valid && map_set.map_en && !axi_quiesce;

  // Burst of the word
  assign mword_place = depth_tstore_map.index[BURST_LOG2-1:0];
  assign mburst_start = {depth_tstore_map.index[YCW_W-1:BURST_LOG2], BURST_LOG2'(0)};
  assign mburst_first = (mword_place == '0);
  // The line's last word ends its last burst even when it does not carry last,
  // because csd_depth_out pads a line cut by a drop up to the end of its open
  // burst and leaves last clear, so that the cut line is not counted as written.
  assign mline_last = YCW_W'((map_set.width >> PIX_LOG2) - 1'b1);
  assign mburst_end = (depth_tstore_map.index == mline_last)
                   || (mword_place == BURST_LOG2'(BURST_MAX - 1));
  assign mburst_room = (axi_map_data_count <= 6'(WDATA_DEPTH - BURST_MAX)) && !axi_map_job_full;
  // A line that finds no room for one of its bursts is dropped whole and
  // counts one overrun, so its later bursts are dropped without a count.
  assign mline_dropped = mline_drop_q && (depth_tstore_map.index != '0);
  assign mburst_ok = mburst_first ? (mburst_room && !mline_dropped) : mburst_ok_q;
  assign map_evt_overrun = mword_in && mburst_first && !mburst_room && !mline_dropped;
  assign mline_addr = {map_set.map_page, 12'h000} +
                      (ADDR_W'(depth_tstore_map.line) << MAP_STRIDE_LOG2);

  // The AXI side's queues are emptied by its reset, so a burst open at the
  // quiesce loses its first words. We drop the rest of it too and start
  // again at the next burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mburst_ok_q <= 1'b0;
    end else if (axi_quiesce) begin
      mburst_ok_q <= 1'b0;
    end else if (mword_in) begin
      mburst_ok_q <= mburst_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mline_drop_q <= 1'b0;
    end else if (mword_in && mburst_first) begin
      mline_drop_q <= mline_dropped || !mburst_room;
    end
  end

  assign map_axi_data_push = mword_in && mburst_ok;
  assign map_axi_job_push  = map_axi_data_push && mburst_end;
  assign map_axi_job_len   = 5'(mword_place) + 5'd1;
  assign map_axi_job_addr  = mline_addr | (ADDR_W'(mburst_start) << 4);

  // Frame done
  // Frames can follow each other closer than their answers, so the frame of
  // an answer is not known by its parity. We decide at the push whether a job
  // ends a map written whole so far (done), and mark the first job of each
  // frame (first), because the answers come back in job order. The answers
  // between a first and a done are then exactly that frame's.
  logic              mframe_start;
  logic              mframe_ok_q;
  logic              mfirst_q;
  logic [LINE_W-1:0] mlines_q;
  logic              mjob_first;
  logic              mjob_done;
  logic              mline_whole;
  logic              mresp_fail_q;

  assign mframe_start = mword_in && (depth_tstore_map.line == '0) && (depth_tstore_map.index == '0);
  assign mline_whole = map_axi_job_push && depth_tstore_map.last;
  assign mjob_first = mfirst_q || mframe_start;
  assign mjob_done = mline_whole && mframe_ok_q &&
                     (depth_tstore_map.line == mlines_q) &&
                     (depth_tstore_map.line == map_set.height - 1'b1);
  assign map_axi_job_tag = {depth_tstore_map.frame, (TAG_W - 3)'(0), mjob_first, mjob_done};

  // Lines written whole in order from line 0, at the push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mframe_ok_q <= 1'b0;
      mfirst_q <= 1'b0;
      mlines_q <= '0;
    end else if (axi_quiesce) begin
      mframe_ok_q <= 1'b0;
    end else begin
      if (mframe_start) begin
        mframe_ok_q <= 1'b1;
        mlines_q <= '0;
      end
      if (mline_whole && (depth_tstore_map.line == mlines_q)) begin
        mlines_q <= depth_tstore_map.line + 1'b1;
      end
      if (map_evt_overrun) begin
        mframe_ok_q <= 1'b0;
      end
      mfirst_q <= mjob_first && !map_axi_job_push;
    end
  end

  // The quiesce is the cut for an AXI reset, so a response in its first cycle
  // already counts as lost, and the frame answered at the cut fails.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mresp_fail_q <= 1'b0;
    end else if (axi_quiesce) begin
      mresp_fail_q <= 1'b1;
    end else if (axi_map_bdone_valid) begin
      mresp_fail_q <= axi_map_bdone_err || (mresp_fail_q && !axi_map_bdone_tag[1]);
    end
  end

  assign map_evt_frame = axi_map_bdone_tag[TAG_W-1];
  assign map_evt_done = axi_map_bdone_valid && !axi_map_bdone_err && axi_map_bdone_tag[0] &&
                        !axi_quiesce && (axi_map_bdone_tag[1] || !mresp_fail_q);

  // Unused struct fields
  logic unused_ok;
  assign unused_ok = &{1'b0, map_set, depth_tstore_map.data};

endmodule
