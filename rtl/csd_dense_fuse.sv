// Fusion of the two median-filtered fields into one monotone row
//
// The first pass takes a median row in x order, stores it, and projects the
// right-to-left field into the left image (first hit wins, kept in a bitmap of
// flops). The second pass scans the stored row with the hold rule and the
// running maximum, and sends the fused row and the prior samples. Two buffers
// let the projection of row j+1 overlap the scan of row j.

module csd_dense_fuse
  import csd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Median rows, x order
    input  logic                       median_fuse_start,
    input  logic                       median_fuse_frame,
    input  logic        [  PSET_W-1:0] median_fuse_pset,
    input  logic        [  FROW_W-1:0] median_fuse_row,
    input  logic        [      XW-1:0] median_fuse_width,
    input  logic signed [OFFSET_W-1:0] median_fuse_offset,
    input  logic                       median_fuse_valid,
    input  logic        [      XW-1:0] median_fuse_x,
    input  logic                       median_fuse_last,
    input  logic        [     D_W-1:0] median_fuse_ml,
    input  logic                       median_fuse_fl,
    input  logic        [     D_W-1:0] median_fuse_mr,
    input  logic                       median_fuse_fr,
    output logic                       fuse_median_ready,

    // Fused row and prior samples
    output logic            dense_path_fused_valid,
    output csd_fused_t      dense_path_fused,
    output logic            dense_tstore_prior_valid,
    output csd_prior_beat_t dense_tstore_prior
);

  localparam int unsigned BUFS = 2;
  localparam int unsigned SAMPLE_W = D_W + 1;
  localparam int unsigned ROW_W = 2 * SAMPLE_W;
  localparam int unsigned HIT_W = XW + 1;
  localparam int unsigned RAM_AW = $clog2(W_MAX);
  localparam int unsigned SUM_W = XW + 2;

  typedef struct packed {
    logic                       frame;
    logic [PSET_W-1:0]          pset;
    logic [FROW_W-1:0]          row;
    logic [XW-1:0]              width;
    logic signed [OFFSET_W-1:0] offset;
  } row_info_t;

  typedef struct packed {
    logic           fl;
    logic [D_W-1:0] ml;
    logic           fr;
    logic [D_W-1:0] mr;
  } row_word_t;

  typedef struct packed {
    logic          fa;
    logic [XW-1:0] xr;
  } hit_word_t;

  // Buffer ownership
  logic                 proj_buf_q;
  logic      [BUFS-1:0] full_q;
  row_info_t [BUFS-1:0] info_q;
  logic                 scan_busy_q;
  logic                 scan_buf_q;
  logic                 proj_done_d;
  logic                 scan_start_d;
  logic                 scan_done_d;

  logic                 proj_active_q;

  assign fuse_median_ready = !full_q[proj_buf_q] && !proj_active_q;

  // Projection, stage 1 clamps the target column
  logic                       proj_valid_s1;
  logic                       proj_last_s1;
  logic        [      XW-1:0] proj_x_s1;
  logic        [  RAM_AW-1:0] proj_target_s1;
  row_word_t                  proj_word_s1;
  logic signed [   SUM_W-1:0] proj_sum_d;
  logic        [      XW-1:0] proj_target_d;
  logic        [      XW-1:0] proj_width_q;
  logic signed [OFFSET_W-1:0] proj_offset_q;

  always_ff @(posedge clk) begin
    if (median_fuse_start) begin
      proj_width_q  <= median_fuse_width;
      proj_offset_q <= median_fuse_offset;
    end
  end

  assign proj_sum_d = $signed(
      {2'b00, median_fuse_x}
  ) + $signed(
      {{(SUM_W - D_W) {1'b0}}, median_fuse_mr}
  ) + $signed(
      {{(SUM_W - OFFSET_W) {proj_offset_q[OFFSET_W-1]}}, proj_offset_q}
  );

  always_comb begin
    if (proj_sum_d < 0) begin
      proj_target_d = '0;
    end else if (proj_sum_d >= $signed({2'b00, proj_width_q})) begin
      proj_target_d = proj_width_q - 1'b1;
    end else begin
      proj_target_d = XW'(proj_sum_d);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proj_valid_s1 <= 1'b0;
    end else begin
      proj_valid_s1 <= median_fuse_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (median_fuse_valid) begin
      proj_last_s1 <= median_fuse_last;
      proj_x_s1 <= median_fuse_x;
      proj_target_s1 <= proj_target_d[RAM_AW-1:0];
      proj_word_s1 <= '{
          fl: median_fuse_fl,
          ml: median_fuse_ml,
          fr: median_fuse_fr,
          mr: median_fuse_mr
      };
    end
  end

  // Projection, stage 2 marks the first hit
  logic [BUFS-1:0][W_MAX-1:0] hit_map_q;
  logic                       proj_first_hit;

  assign proj_first_hit = !hit_map_q[proj_buf_q][proj_target_s1];

  for (genvar b = 0; b < BUFS; b++) begin : g_hit_map
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_map_q[b] <= '0;
      end else if (median_fuse_start && proj_buf_q == 1'(b)) begin
        hit_map_q[b] <= '0;
      end else if (proj_valid_s1 && proj_buf_q == 1'(b)) begin
        hit_map_q[b] <= hit_map_q[b] | (W_MAX'(1) << proj_target_s1);
      end
    end
  end

  assign proj_done_d = proj_valid_s1 && proj_last_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proj_buf_q <= 1'b0;
      proj_active_q <= 1'b0;
      full_q <= '0;
    end else begin
      if (median_fuse_start) begin
        proj_active_q <= 1'b1;
      end else if (proj_done_d) begin
        proj_active_q <= 1'b0;
      end
      if (proj_done_d) begin
        proj_buf_q <= !proj_buf_q;
      end
      for (int b = 0; b < BUFS; b++) begin
        if (proj_done_d && proj_buf_q == 1'(b)) begin
          full_q[b] <= 1'b1;
        end else if (scan_done_d && scan_buf_q == 1'(b)) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFS; b++) begin
      if (median_fuse_start && proj_buf_q == 1'(b)) begin
        info_q[b] <= '{
            frame: median_fuse_frame,
            pset: median_fuse_pset,
            row: median_fuse_row,
            width: median_fuse_width,
            offset: median_fuse_offset
        };
      end
    end
  end

  // Scan counters
  logic      [XW-1:0] scan_x_q;
  logic               scan_last_d;
  row_info_t          scan_info;

  assign scan_info = info_q[scan_buf_q];
  assign scan_last_d = (scan_x_q == scan_info.width - 1'b1);
  assign scan_start_d = !scan_busy_q && full_q[scan_buf_q];
  assign scan_done_d = scan_busy_q && scan_last_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_busy_q <= 1'b0;
      scan_buf_q <= 1'b0;
      scan_x_q <= '0;
    end else begin
      if (scan_start_d) begin
        scan_busy_q <= 1'b1;
        scan_x_q <= '0;
      end else if (scan_busy_q) begin
        scan_x_q <= scan_x_q + 1'b1;
      end
      if (scan_done_d) begin
        scan_busy_q <= 1'b0;
        scan_buf_q  <= !scan_buf_q;
      end
    end
  end

  // Row and hit RAMs, written by the projection and read by the scan
  row_word_t [BUFS-1:0] row_rdata;
  hit_word_t [BUFS-1:0] hit_rdata;

  for (genvar b = 0; b < BUFS; b++) begin : g_buf
    logic              proj_here;
    logic              scan_here;
    logic [RAM_AW-1:0] row_addr;
    logic [RAM_AW-1:0] hit_addr;

    assign proj_here = proj_valid_s1 && (proj_buf_q == 1'(b));
    assign scan_here = scan_busy_q && (scan_buf_q == 1'(b));
    assign row_addr  = proj_here ? proj_x_s1[RAM_AW-1:0] : scan_x_q[RAM_AW-1:0];
    assign hit_addr  = proj_here ? proj_target_s1 : scan_x_q[RAM_AW-1:0];

    csd_ram_sp #(
        .WIDTH(ROW_W),
        .DEPTH(W_MAX)
    ) u_row_ram (
        .clk      (clk),
        .ram_en   (proj_here || scan_here),
        .ram_we   (proj_here),
        .ram_addr (row_addr),
        .ram_wdata(proj_word_s1),
        .ram_rdata(row_rdata[b])
    );

    csd_ram_sp #(
        .WIDTH(HIT_W),
        .DEPTH(W_MAX)
    ) u_hit_ram (
        .clk      (clk),
        .ram_en   ((proj_here && proj_first_hit) || scan_here),
        .ram_we   (proj_here),
        .ram_addr (hit_addr),
        .ram_wdata({proj_word_s1.fr, proj_x_s1}),
        .ram_rdata(hit_rdata[b])
    );
  end

  // Scan stage 1, RAM data and the hit bit
  logic               scan_valid_s1;
  logic               scan_last_s1;
  logic               scan_buf_s1;
  logic      [XW-1:0] scan_x_s1;
  logic               scan_hit_s1;
  row_info_t          scan_info_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s1 <= 1'b0;
    end else begin
      scan_valid_s1 <= scan_busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_busy_q) begin
      scan_last_s1 <= scan_last_d;
      scan_buf_s1 <= scan_buf_q;
      scan_x_s1 <= scan_x_q;
      scan_hit_s1 <= hit_map_q[scan_buf_q][scan_x_q[RAM_AW-1:0]];
      scan_info_s1 <= scan_info;
    end
  end

  row_word_t               scan_word_s1;
  hit_word_t               scan_hitw_s1;
  logic signed [SUM_W-1:0] scan_left_sum_d;
  logic        [   XW-1:0] scan_left_d;

  assign scan_word_s1 = row_rdata[scan_buf_s1];
  assign scan_hitw_s1 = hit_rdata[scan_buf_s1];
  assign scan_left_sum_d = $signed(
      {2'b00, scan_x_s1}
  ) - $signed(
      {{(SUM_W - D_W) {1'b0}}, scan_word_s1.ml}
  ) - $signed(
      {{(SUM_W - OFFSET_W) {scan_info_s1.offset[OFFSET_W-1]}}, scan_info_s1.offset}
  );

  always_comb begin
    if (scan_left_sum_d < 0) begin
      scan_left_d = '0;
    end else if (scan_left_sum_d >= $signed({2'b00, scan_info_s1.width})) begin
      scan_left_d = scan_info_s1.width - 1'b1;
    end else begin
      scan_left_d = XW'(scan_left_sum_d);
    end
  end

  // Scan stage 2, candidate with the hold rule
  logic               scan_valid_s2;
  logic               scan_last_s2;
  logic      [XW-1:0] scan_x_s2;
  row_info_t          scan_info_s2;
  logic               scan_hit_s2;
  logic      [XW-1:0] scan_left_s2;
  logic               scan_fl_s2;
  hit_word_t          scan_hitw_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s2 <= 1'b0;
    end else begin
      scan_valid_s2 <= scan_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid_s1) begin
      scan_last_s2 <= scan_last_s1;
      scan_x_s2 <= scan_x_s1;
      scan_info_s2 <= scan_info_s1;
      scan_hit_s2 <= scan_hit_s1;
      scan_left_s2 <= scan_left_d;
      scan_fl_s2 <= scan_word_s1.fl;
      scan_hitw_s2 <= scan_hitw_s1;
    end
  end

  logic               hold_known_q;
  logic               hold_next_q;
  hit_word_t          hold_q;
  logic      [XW-1:0] cand_d;
  logic               cand_flag_d;

  always_comb begin
    if (scan_hit_s2 || !hold_known_q || scan_x_s2 == '0) begin
      cand_d = scan_left_s2;
      cand_flag_d = scan_fl_s2;
    end else begin
      // Only the pixel right after the hit keeps its flag, because a longer run
      // is a left occlusion where the held path ramps away from the surface.
      cand_d = hold_q.xr;
      cand_flag_d = hold_q.fa && hold_next_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_known_q <= 1'b0;
      hold_next_q <= 1'b0;
      hold_q <= '0;
    end else if (scan_valid_s2) begin
      hold_next_q <= scan_hit_s2;
      if (scan_hit_s2) begin
        hold_known_q <= 1'b1;
        hold_q <= scan_hitw_s2;
      end else if (scan_x_s2 == '0) begin
        hold_known_q <= 1'b0;
      end
    end
  end

  // Scan stage 3, running maximum
  logic               scan_valid_s3;
  logic               scan_last_s3;
  logic      [XW-1:0] scan_x_s3;
  row_info_t          scan_info_s3;
  logic      [XW-1:0] cand_s3;
  logic               cand_flag_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_s3 <= 1'b0;
    end else begin
      scan_valid_s3 <= scan_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid_s2) begin
      scan_last_s3 <= scan_last_s2;
      scan_x_s3 <= scan_x_s2;
      scan_info_s3 <= scan_info_s2;
      cand_s3 <= cand_d;
      cand_flag_s3 <= cand_flag_d;
    end
  end

  logic [XW-1:0] right_max_d;

  logic unused_bits;

  assign unused_bits = ^{scan_info_s3.width, scan_info_s3.offset, proj_target_d};
  assign right_max_d = (scan_x_s3 == '0 || cand_s3 > dense_path_fused.r)
                       ? cand_s3 : dense_path_fused.r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dense_path_fused_valid <= 1'b0;
      dense_path_fused <= '0;
    end else begin
      dense_path_fused_valid <= scan_valid_s3;
      if (scan_valid_s3) begin
        dense_path_fused <= '{
            frame: scan_info_s3.frame,
            pset: scan_info_s3.pset,
            row: scan_info_s3.row,
            x: scan_x_s3,
            last: scan_last_s3,
            r: right_max_d,
            flag: cand_flag_s3
        };
      end
    end
  end

  // Prior samples at 4b + 2
  logic prior_take_d;

  assign prior_take_d = scan_valid_s1 && (scan_x_s1[1:0] == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dense_tstore_prior_valid <= 1'b0;
      dense_tstore_prior <= '0;
    end else begin
      dense_tstore_prior_valid <= prior_take_d;
      if (prior_take_d) begin
        dense_tstore_prior <= '{
            frame: scan_info_s1.frame,
            pset: scan_info_s1.pset,
            row: scan_info_s1.row,
            col: FB_W'(scan_x_s1 >> 2),
            last: (scan_x_s1 + XW'(2) == scan_info_s1.width),
            none: 1'b0,
            lr: '{valid: scan_word_s1.fl, d: scan_word_s1.ml},
            rl: '{valid: scan_word_s1.fr, d: scan_word_s1.mr}
        };
      end
    end
  end

endmodule
