// Camera front end of csd_in, with input register, frame lock and pixel skid
//
// Beats are registered once and pushed into the skid FIFO while the camera is
// locked, which it becomes at a beat with tuser[0]. A beat that finds no room
// is lost and reported as an overflow, and csd_in drops both cameras until
// the skids are flushed and then until each camera's next tuser[0]. Each
// entry carries the epoch in which it was pushed, so the aligner can flush
// everything that was queued before an overflow. When both cameras pause
// while this camera's line has had no tlast, a stop entry without a pixel is
// pushed to end the line, and the next beat starts a new one.

module csd_in_cam
  import csd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Stream slave
    input  logic        cam_tvalid,
    output logic        cam_tready,
    // Bits 23:20 carry no pixel data
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [23:0] cam_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        cam_tuser,
    input  logic        cam_tlast,

    // Control from the aligner
    input logic align_cam_epoch,
    input logic align_cam_drop,
    input logic align_cam_line_room,
    input logic align_cam_pop,
    input logic align_cam_pause,
    input logic align_cam_spare,

    // Skid head, show-ahead
    output logic    cam_align_valid,
    output logic    cam_align_tag,
    output logic    cam_align_sof,
    output logic    cam_align_first,
    output logic    cam_align_last,
    output logic    cam_align_stop,
    output csd_yc_t cam_align_yc,

    // Line start, lost beat, beat taken
    output logic cam_align_start,
    output logic cam_align_overflow,
    output logic cam_align_beat
);

  // The lagging camera's pixel spends one cycle in its FIFO before the
  // aligner can pop the pair, so one entry is added to hold SKID_DEPTH pixels
  // of skew at full rate. A push past that limit overflows, except in the
  // cycle in which the aligner closes a frame and the three in which the
  // close leaves its pipeline, which the spare entries cover.
  localparam int unsigned SKID_LIMIT = SKID_DEPTH + 1;
  localparam int unsigned SPARE_ENTRIES = 4;
  localparam int unsigned FIFO_DEPTH = SKID_LIMIT + SPARE_ENTRIES;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic    tag;
    logic    sof;
    logic    first;
    logic    last;
    logic    stop;
    csd_yc_t yc;
  } skid_entry_t;

  localparam int unsigned ENTRY_W = $bits(skid_entry_t);

  logic                         beat_valid_s1;
  csd_yc_t                      beat_yc_s1;
  logic                         beat_user_s1;
  logic                         beat_last_s1;
  logic                         locked_q;
  logic                         line_open_q;
  logic                         beat_first;
  logic                         beat_attempt;
  logic                         stop_attempt;
  logic                         push_attempt;
  logic                         push_room;
  logic                         skid_push;
  skid_entry_t                  skid_wdata;
  skid_entry_t                  skid_rdata;
  logic                         skid_empty;
  logic                         skid_full;
  logic        [FIFO_CNT_W-1:0] skid_count;
  logic                         skid_over;

  assign cam_tready = rst_n;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= cam_tvalid && cam_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (cam_tvalid) begin
      beat_yc_s1   <= cam_tdata[YC_W-1:0];
      beat_user_s1 <= cam_tuser;
      beat_last_s1 <= cam_tlast;
    end
  end

  // Push decision
  assign beat_first = beat_user_s1 || !line_open_q;
  assign beat_attempt = beat_valid_s1 && (beat_user_s1 || locked_q) && !align_cam_drop;
  assign stop_attempt = align_cam_pause && !beat_valid_s1 && locked_q && line_open_q
      && !align_cam_drop;
  assign push_attempt = beat_attempt || stop_attempt;
  assign skid_over = (skid_count >= FIFO_CNT_W'(SKID_LIMIT)) && !align_cam_spare;
  assign push_room = (!(skid_full || skid_over) || align_cam_pop)
      && (!(beat_attempt && beat_first) || align_cam_line_room);
  assign skid_push = push_attempt && push_room;

  assign cam_align_start = skid_push && beat_attempt && beat_first;
  assign cam_align_overflow = push_attempt && !push_room;
  assign cam_align_beat = beat_valid_s1;

  // Frame lock and line tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      line_open_q <= 1'b0;
    end else begin
      if (align_cam_drop) begin
        locked_q <= 1'b0;
        line_open_q <= 1'b0;
      end else begin
        if (beat_valid_s1 && beat_user_s1) begin
          locked_q <= 1'b1;
        end
        if (skid_push) begin
          line_open_q <= beat_attempt && !beat_last_s1;
        end
      end
    end
  end

  // Skid
  assign skid_wdata = '{
          tag: align_cam_epoch,
          sof: beat_attempt && beat_user_s1,
          first: beat_attempt && beat_first,
          last: beat_attempt && beat_last_s1,
          stop: stop_attempt,
          yc: beat_yc_s1
      };

  csd_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (skid_push),
      .fifo_wdata(skid_wdata),
      .fifo_pop  (align_cam_pop),
      .fifo_rdata(skid_rdata),
      .fifo_empty(skid_empty),
      .fifo_full (skid_full),
      .fifo_count(skid_count)
  );

  assign cam_align_valid = !skid_empty;
  assign cam_align_tag = skid_rdata.tag;
  assign cam_align_sof = skid_rdata.sof;
  assign cam_align_first = skid_rdata.first;
  assign cam_align_last = skid_rdata.last;
  assign cam_align_stop = skid_rdata.stop;
  assign cam_align_yc = skid_rdata.yc;

endmodule
