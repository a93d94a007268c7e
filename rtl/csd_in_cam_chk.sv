// Checker for csd_in_cam

// Resets are sampled by disable iff, which is not a synchronous use in the design
/* verilator lint_off SYNCASYNCNET */

module csd_in_cam_chk
  import csd_pkg::*;
#(
    parameter  int unsigned SKID_LIMIT = SKID_DEPTH + 1,
    parameter  int unsigned FIFO_DEPTH = SKID_DEPTH + 1,
    localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cam_tready,
    input logic                  beat_valid_s1,
    input logic                  beat_user_s1,
    input logic                  locked_q,
    input logic                  line_open_q,
    input logic                  align_cam_pause,
    input logic                  align_cam_drop,
    input logic                  align_cam_spare,
    input logic                  skid_push,
    input logic                  skid_full,
    input logic                  align_cam_pop,
    input logic [FIFO_CNT_W-1:0] skid_count,
    input logic                  cam_align_overflow
);

  // Port never stalls
  assert property (@(posedge clk) rst_n |-> cam_tready)
  else $error("csd_in_cam: tready low outside reset");

  // Locked beats pushed or reported
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid_s1 && (beat_user_s1 || locked_q) && !align_cam_drop
    |-> skid_push || cam_align_overflow)
  else $error("csd_in_cam: beat lost without an overflow");

  // Pause ends an open line
  assert property (@(posedge clk) disable iff (!rst_n)
    align_cam_pause && !beat_valid_s1 && locked_q && line_open_q && !align_cam_drop
    |-> skid_push || cam_align_overflow)
  else $error("csd_in_cam: open line not ended at a pause");

  assert property (@(posedge clk) disable iff (!rst_n) skid_push && skid_full |-> align_cam_pop)
  else $error("csd_in_cam: push into a full skid");

  assert property (@(posedge clk) disable iff (!rst_n)
    skid_push && (skid_count >= FIFO_CNT_W'(SKID_LIMIT)) |-> align_cam_pop || align_cam_spare)
  else $error("csd_in_cam: push past the skid limit outside a frame close");

  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= FIFO_CNT_W'(FIFO_DEPTH))
  else $error("csd_in_cam: skid count past depth");

  // Nothing queued while dropped
  assert property (@(posedge clk) disable iff (!rst_n) align_cam_drop |-> !skid_push)
  else $error("csd_in_cam: push while dropping");

endmodule

bind csd_in_cam csd_in_cam_chk #(
    .SKID_LIMIT(SKID_LIMIT),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_csd_in_cam_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cam_tready        (cam_tready),
    .beat_valid_s1     (beat_valid_s1),
    .beat_user_s1      (beat_user_s1),
    .locked_q          (locked_q),
    .line_open_q       (line_open_q),
    .align_cam_pause   (align_cam_pause),
    .align_cam_drop    (align_cam_drop),
    .align_cam_spare   (align_cam_spare),
    .skid_push         (skid_push),
    .skid_full         (skid_full),
    .align_cam_pop     (align_cam_pop),
    .skid_count        (skid_count),
    .cam_align_overflow(cam_align_overflow)
);
