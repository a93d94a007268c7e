// Interest operator, block peaks and texture mask
//
// Operator values of rows 4 to 12 of each block-row are reduced to one peak per
// 16x16 block, first per line segment and then against the stored peak of the block,
// with peaks and raw classes kept in two banks by block-row parity. After line
// 16g + 15 the block-row is cleaned against its neighbours and sent as W/32 beats,
// and the count of textured blocks of each frame decides the mask of the next one.

module csd_interest
  import csd_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  csd_params_t                 csr_all_params            [PSETS],
    input  logic                        in_all_sof_valid,
    input  logic           [PSET_W-1:0] in_all_sof_pset,
    input  logic                        in_all_eof_valid,
    input  csd_frame_end_t              in_all_eof,
    input  logic                        lbuf_interest_col_valid,
    input  csd_dcol_t                   lbuf_interest_col,
    output logic                        interest_gmatch_peak_valid,
    output csd_peak_t                   interest_gmatch_peak,
    output logic                        interest_csr_mask_on,
    output csd_evt_t                    interest_csr_evt
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned POS_W = 4;
  localparam int unsigned BLK_W = $clog2(GBLOCKS_MAX);
  localparam logic [POS_W-1:0] ROW_FIRST = POS_W'(4);
  localparam logic [POS_W-1:0] ROW_LAST = POS_W'(12);
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(15);
  localparam logic [POS_W-1:0] LINE_OFFSET = POS_W'(2);

  typedef struct packed {
    logic [POS_W-1:0] row;
    logic [POS_W-1:0] col;
  } pos_t;

  // Operator
  logic              op_valid;
  logic [PSET_W-1:0] op_pset;
  logic [LINE_W-1:0] op_line;
  logic [   DXW-1:0] op_x;
  logic [ INT_W-1:0] op_value;
  // The flush and park flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              op_flush;
  logic              op_park;
  /* verilator lint_on UNUSEDSIGNAL */

  csd_interest_op u_op (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lbuf_interest_col_valid(lbuf_interest_col_valid),
      .lbuf_interest_col      (lbuf_interest_col),
      .op_valid               (op_valid),
      .op_pset                (op_pset),
      .op_line                (op_line),
      .op_x                   (op_x),
      .op_value               (op_value),
      .op_flush               (op_flush),
      .op_park                (op_park)
  );

  // Line segment peaks
  // The centre row is two lines above the column's line, so rows 4 to 12 of a block
  // come from lines 6 to 14 of the same block-row.
  logic [POS_W-1:0] op_row;
  logic [POS_W-1:0] op_col;
  logic             op_in_rows;
  logic             seg_better;
  logic             seg_end;
  logic [INT_W-1:0] seg_value_q;
  logic [POS_W-1:0] seg_col_q;

  assign op_row = op_line[POS_W-1:0] - LINE_OFFSET;
  assign op_col = op_x[POS_W-1:0];
  assign op_in_rows = op_valid && (op_row >= ROW_FIRST) && (op_row <= ROW_LAST)
      && (op_line[POS_W-1:0] >= LINE_OFFSET);
  assign seg_better = (op_col == '0) || (op_value > seg_value_q);
  assign seg_end = op_in_rows && (op_col == POS_LAST);

  always_ff @(posedge clk) begin
    if (op_in_rows && seg_better) begin
      seg_value_q <= op_value;
      seg_col_q   <= op_col;
    end
  end

  // Merge with stored peak
  logic              merge_valid_s1;
  logic              merge_bank_s1;
  logic [PSET_W-1:0] merge_pset_s1;
  logic [ BLK_W-1:0] merge_block_s1;
  logic [ POS_W-1:0] merge_row_s1;
  logic [ POS_W-1:0] merge_col_s1;
  logic [ INT_W-1:0] merge_value_s1;
  logic [ INT_W-1:0] peak_value_q   [BANKS][GBLOCKS_MAX];
  pos_t              peak_pos_q     [BANKS][GBLOCKS_MAX];
  logic [ INT_W-1:0] stored_value;
  logic              merge_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_s1 <= 1'b0;
    end else begin
      merge_valid_s1 <= seg_end;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_end) begin
      merge_bank_s1  <= op_line[POS_W];
      merge_pset_s1  <= op_pset;
      merge_block_s1 <= BLK_W'(op_x >> POS_W);
      merge_row_s1   <= op_row;
      merge_col_s1   <= seg_better ? op_col : seg_col_q;
      merge_value_s1 <= seg_better ? op_value : seg_value_q;
    end
  end

  // An equal value from a later row loses, so ties go to the first in raster order
  assign stored_value = peak_value_q[merge_bank_s1][merge_block_s1];
  assign merge_take   = (merge_row_s1 == ROW_FIRST) || (merge_value_s1 > stored_value);

  // Peak write and raw class
  logic              class_valid_s2;
  logic              class_bank_s2;
  logic [PSET_W-1:0] class_pset_s2;
  logic [ BLK_W-1:0] class_block_s2;
  logic [ INT_W-1:0] class_value_s2;

  always_ff @(posedge clk) begin
    if (merge_valid_s1 && merge_take) begin
      peak_value_q[merge_bank_s1][merge_block_s1] <= merge_value_s1;
      peak_pos_q[merge_bank_s1][merge_block_s1]   <= '{row: merge_row_s1, col: merge_col_s1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_valid_s2 <= 1'b0;
    end else begin
      class_valid_s2 <= merge_valid_s1 && (merge_row_s1 == ROW_LAST);
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid_s1 && (merge_row_s1 == ROW_LAST)) begin
      class_bank_s2  <= merge_bank_s1;
      class_pset_s2  <= merge_pset_s1;
      class_block_s2 <= merge_block_s1;
      class_value_s2 <= merge_take ? merge_value_s1 : stored_value;
    end
  end

  logic [BANKS-1:0][GBLOCKS_MAX-1:0] raw_q;
  logic [INT_W-1:0]                  class_thresh;

  assign class_thresh = csr_all_params[class_pset_s2].tex_thresh;

  always_ff @(posedge clk) begin
    if (class_valid_s2) begin
      raw_q[class_bank_s2][class_block_s2] <= class_value_s2 >= class_thresh;
    end
  end

  // Block-row walk
  logic                   walk_start;
  logic [     BROW_W-1:0] walk_start_brow;
  logic                   walk_start_bank;
  logic [       GB_W-1:0] walk_start_last;
  logic                   walk_busy_q;
  logic                   walk_frame_q;
  logic [     PSET_W-1:0] walk_pset_q;
  logic                   walk_bank_q;
  logic [     BROW_W-1:0] walk_brow_q;
  logic [       GB_W-1:0] walk_block_q;
  logic [       GB_W-1:0] walk_last_q;
  logic                   walk_up_q;
  logic [GBLOCKS_MAX-1:0] cur_shift_q;
  logic [GBLOCKS_MAX-1:0] up_shift_q;
  logic                   cur_left_q;
  logic                   up_left_q;

  assign walk_start = lbuf_interest_col_valid && lbuf_interest_col.eol
      && (lbuf_interest_col.line[POS_W-1:0] == POS_LAST);
  assign walk_start_brow = BROW_W'(lbuf_interest_col.line >> POS_W);
  assign walk_start_bank = lbuf_interest_col.line[POS_W];
  assign walk_start_last = GB_W'(csr_all_params[lbuf_interest_col.pset].width >> 5) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q  <= 1'b0;
      walk_block_q <= '0;
    end else if (walk_start) begin
      walk_busy_q  <= 1'b1;
      walk_block_q <= '0;
    end else if (walk_busy_q) begin
      walk_busy_q  <= walk_block_q != walk_last_q;
      walk_block_q <= walk_block_q + 1'b1;
    end
  end

  // Raw class shift
  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_frame_q <= lbuf_interest_col.frame;
      walk_pset_q <= lbuf_interest_col.pset;
      walk_bank_q <= walk_start_bank;
      walk_brow_q <= walk_start_brow;
      walk_last_q <= walk_start_last;
      walk_up_q <= walk_start_brow != '0;
      cur_shift_q <= raw_q[walk_start_bank];
      up_shift_q <= raw_q[!walk_start_bank];
      cur_left_q <= 1'b0;
      up_left_q <= 1'b0;
    end else if (walk_busy_q) begin
      cur_shift_q <= cur_shift_q >> 1;
      up_shift_q  <= up_shift_q >> 1;
      cur_left_q  <= cur_shift_q[0];
      up_left_q   <= up_shift_q[0];
    end
  end

  // Clean, neighbourhood
  logic              clean_valid_s1;
  logic              clean_frame_s1;
  logic [PSET_W-1:0] clean_pset_s1;
  logic [BROW_W-1:0] clean_brow_s1;
  logic [  GB_W-1:0] clean_block_s1;
  logic              clean_last_s1;
  pos_t              clean_pos_s1;
  logic              clean_raw_s1;
  logic              left_in_s1;
  logic              right_in_s1;
  logic              up_in_s1;
  logic [       1:0] side_raw_s1;
  logic [       2:0] up_raw_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_valid_s1 <= 1'b0;
    end else begin
      clean_valid_s1 <= walk_busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_busy_q) begin
      clean_frame_s1 <= walk_frame_q;
      clean_pset_s1 <= walk_pset_q;
      clean_brow_s1 <= walk_brow_q;
      clean_block_s1 <= walk_block_q;
      clean_last_s1 <= walk_block_q == walk_last_q;
      clean_pos_s1 <= peak_pos_q[walk_bank_q][walk_block_q[BLK_W-1:0]];
      clean_raw_s1 <= cur_shift_q[0];
      left_in_s1 <= walk_block_q != '0;
      right_in_s1 <= walk_block_q != walk_last_q;
      up_in_s1 <= walk_up_q;
      side_raw_s1 <= {cur_shift_q[1], cur_left_q};
      up_raw_s1 <= {up_shift_q[1], up_shift_q[0], up_left_q};
    end
  end

  // Clean, isolated blocks flip
  logic [4:0] near_in;
  logic [4:0] near_raw;
  logic       any_near;
  logic       all_textured;
  logic       none_textured;
  logic       clean_class;

  assign near_in = {
    up_in_s1 && right_in_s1, up_in_s1, up_in_s1 && left_in_s1, right_in_s1, left_in_s1
  };
  assign near_raw = {up_raw_s1, side_raw_s1};
  assign any_near = |near_in;
  assign all_textured = &(near_raw | ~near_in);
  assign none_textured = ~|(near_raw & near_in);
  assign clean_class = clean_raw_s1 ? !(any_near && none_textured) : (any_near && all_textured);

  // Mask decision
  logic      mask_on_q;

  logic      peak_valid_s2;
  csd_peak_t peak_s2;
  csd_evt_t  evt_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_valid_s2 <= 1'b0;
      evt_s2 <= '0;
    end else begin
      peak_valid_s2 <= clean_valid_s1;
      evt_s2 <= '0;
      if (clean_valid_s1) begin
        evt_s2.frame <= clean_frame_s1;
        evt_s2.pset <= clean_pset_s1;
        evt_s2.textured <= clean_class;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clean_valid_s1) begin
      peak_s2.frame <= clean_frame_s1;
      peak_s2.pset <= clean_pset_s1;
      peak_s2.brow <= clean_brow_s1;
      peak_s2.block <= clean_block_s1;
      peak_s2.last <= clean_last_s1;
      peak_s2.search <= clean_class || !mask_on_q;
      peak_s2.row <= clean_pos_s1.row;
      peak_s2.col <= clean_pos_s1.col;
    end
  end

  assign interest_gmatch_peak_valid = peak_valid_s2;
  assign interest_gmatch_peak = peak_s2;
  assign interest_csr_evt = evt_s2;

  // Frame totals
  // A frame's count is final once its eof has come and every complete block-row
  // has left. Only then is the next frame's mask decided.
  logic [ CNT_W-1:0] count_q;
  logic [BROW_W-1:0] brows_done_q;
  logic              eof_pend_q;
  logic [BROW_W-1:0] eof_brows_q;
  logic              frame_final;
  logic [ CNT_W-1:0] prev_count_q;
  logic              prev_valid_q;
  logic              decide_pend_q;
  logic [PSET_W-1:0] decide_pset_q;
  logic              decide;
  logic [ CNT_W-1:0] decide_min;
  logic [ CNT_W-1:0] decide_max;
  logic              unused_eof;

  assign frame_final = eof_pend_q && (brows_done_q == eof_brows_q);
  assign decide = decide_pend_q && !eof_pend_q;
  assign decide_min = csr_all_params[decide_pset_q].mask_min;
  assign decide_max = csr_all_params[decide_pset_q].mask_max;

  // The frame end is counted in whole block-rows, whatever its frame or flag
  assign unused_eof = ^{in_all_eof.frame, in_all_eof.pset, in_all_eof.bad,
      in_all_eof.lines[POS_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      brows_done_q <= '0;
      eof_pend_q <= 1'b0;
      eof_brows_q <= '0;
      prev_count_q <= '0;
      prev_valid_q <= 1'b0;
      decide_pend_q <= 1'b0;
      decide_pset_q <= '0;
      mask_on_q <= 1'b0;
    end else begin
      if (frame_final) begin
        count_q <= '0;
        brows_done_q <= '0;
        eof_pend_q <= 1'b0;
        prev_count_q <= count_q;
        prev_valid_q <= 1'b1;
      end else if (peak_valid_s2) begin
        count_q <= count_q + CNT_W'(evt_s2.textured);
        brows_done_q <= brows_done_q + BROW_W'(peak_s2.last);
      end
      if (in_all_eof_valid) begin
        eof_pend_q  <= 1'b1;
        eof_brows_q <= BROW_W'(in_all_eof.lines >> POS_W);
      end
      if (in_all_sof_valid) begin
        decide_pend_q <= 1'b1;
        decide_pset_q <= in_all_sof_pset;
      end else if (decide) begin
        decide_pend_q <= 1'b0;
        mask_on_q <= prev_valid_q && (prev_count_q >= decide_min) && (prev_count_q <= decide_max);
      end
    end
  end

  assign interest_csr_mask_on = mask_on_q;

endmodule
