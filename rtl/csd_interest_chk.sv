// Checker for csd_interest

// The checker reads a few fields of each transaction
/* verilator lint_off UNUSEDSIGNAL */
module csd_interest_chk
  import csd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input csd_params_t              csr_all_params            [PSETS],
    input logic                     in_all_sof_valid,
    input logic        [PSET_W-1:0] in_all_sof_pset,
    input logic                     in_all_eof_valid,
    input logic                     lbuf_interest_col_valid,
    input csd_dcol_t                lbuf_interest_col,
    input logic                     interest_gmatch_peak_valid,
    input csd_peak_t                interest_gmatch_peak,
    input logic                     interest_csr_mask_on,
    input csd_evt_t                 interest_csr_evt,
    input logic                     op_flush,
    input logic                     op_park,
    input logic                     op_valid,
    input logic        [PSET_W-1:0] op_pset,
    input logic        [LINE_W-1:0] op_line,
    input logic        [   DXW-1:0] op_x,
    input logic                     walk_start,
    input logic                     walk_busy_q,
    input logic        [PSET_W-1:0] walk_pset_q,
    input logic                     eof_pend_q,
    input logic                     decide_pend_q,
    input logic                     frame_final,
    input logic        [ CNT_W-1:0] count_q,
    input logic        [BROW_W-1:0] brows_done_q
);

  // Column order and edge flush
  logic [DXW-1:0] next_x_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_x_q <= '0;
    end else if (lbuf_interest_col_valid) begin
      next_x_q <= lbuf_interest_col.eol ? '0 : lbuf_interest_col.x + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_interest_col_valid |-> lbuf_interest_col.x == next_x_q)
  else $error("csd_interest: column %0d out of order, expected %0d", lbuf_interest_col.x, next_x_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_interest_col_valid && lbuf_interest_col.eol
      |-> lbuf_interest_col.x == DXW'(csr_all_params[lbuf_interest_col.pset].width >> 1) - 1'b1)
  else $error("csd_interest: line does not end at Wd - 1");
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !walk_busy_q)
  else $error("csd_interest: block-row started while the previous one is still out");
  assert property (@(posedge clk) disable iff (!rst_n)
      op_park |-> op_flush && lbuf_interest_col.x < DXW'(2))
  else $error("csd_interest: column %0d parked during the right-edge flush", lbuf_interest_col.x);

  // Every centre of a line, in order
  logic [DXW-1:0] op_next_x_q;
  logic           op_end;

  assign op_end = op_x == DXW'(csr_all_params[op_pset].width >> 1) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_next_x_q <= '0;
    end else if (op_valid) begin
      op_next_x_q <= op_end ? '0 : op_x + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_x == op_next_x_q)
  else $error("csd_interest: centre %0d of line %0d, expected %0d", op_x, op_line, op_next_x_q);

  // Peak row framing
  logic            in_row_q;
  logic [GB_W-1:0] next_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_row_q <= 1'b0;
      next_block_q <= '0;
    end else if (interest_gmatch_peak_valid) begin
      in_row_q <= !interest_gmatch_peak.last;
      next_block_q <= interest_gmatch_peak.last ? '0 : interest_gmatch_peak.block + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      interest_gmatch_peak_valid |-> interest_gmatch_peak.block == next_block_q)
  else $error("csd_interest: peak beat out of block order");
  assert property (@(posedge clk) disable iff (!rst_n) in_row_q |-> interest_gmatch_peak_valid)
  else $error("csd_interest: gap inside a peak row");
  assert property (@(posedge clk) disable iff (!rst_n)
      interest_gmatch_peak_valid
      |-> interest_gmatch_peak.last == (interest_gmatch_peak.block
          == GB_W'(csr_all_params[interest_gmatch_peak.pset].width >> 5) - 1'b1))
  else $error("csd_interest: last not on the final block");
  assert property (@(posedge clk) disable iff (!rst_n)
      interest_gmatch_peak_valid
      |-> interest_gmatch_peak.search == (interest_csr_evt.textured || !$past(
      interest_csr_mask_on
  )))
  else $error("csd_interest: search flag inconsistent with the mask");
  assert property (@(posedge clk) disable iff (!rst_n)
      interest_gmatch_peak_valid |-> interest_gmatch_peak.row >= 4'd4
          && interest_gmatch_peak.row <= 4'd12)
  else $error("csd_interest: peak outside rows 4 to 12");

  // Textured events
  assert property (@(posedge clk) disable iff (!rst_n)
      interest_csr_evt.textured |-> interest_gmatch_peak_valid)
  else $error("csd_interest: textured event without its block");
  assert property (@(posedge clk) disable iff (!rst_n)
      interest_csr_evt.textured |-> interest_csr_evt.frame == interest_gmatch_peak.frame
          && interest_csr_evt.pset == interest_gmatch_peak.pset)
  else $error("csd_interest: textured event with the wrong frame");

  // Frames in flight
  // One count and one mask decision are open at a time. A frame's count must be final
  // before the next frame ends, and the next mask decided before the frame after starts.
  // A block-row's slot must not be taken by a new frame while the row is walked.
  assert property (@(posedge clk) disable iff (!rst_n)
      in_all_eof_valid |-> !eof_pend_q || frame_final)
  else $error("csd_interest: frame ended while the count of the one before is open");
  assert property (@(posedge clk) disable iff (!rst_n) in_all_sof_valid |-> !decide_pend_q)
  else $error("csd_interest: frame started before the mask of the one before was decided");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_all_sof_valid |-> !(walk_busy_q && (walk_pset_q == in_all_sof_pset)))
  else
    $error(
        "csd_interest: new frame takes slot %0d while a block-row of it is walked", in_all_sof_pset
    );
  assert property (@(posedge clk) disable iff (!rst_n)
      !(interest_csr_evt.overrun || interest_csr_evt.g_search || interest_csr_evt.l_search))
  else $error("csd_interest: event outside its own set");

  // Cover points
  // A frame's search flags are collected as its count is, and cleared with it.
  logic searched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searched_q <= 1'b0;
    end else if (frame_final) begin
      searched_q <= 1'b0;
    end else if (interest_gmatch_peak_valid && interest_gmatch_peak.search) begin
      searched_q <= 1'b1;
    end
  end

  cov_interest_flat_searched :
  cover property (@(posedge clk) disable iff (!rst_n)
    frame_final && (brows_done_q != '0) && (count_q == '0) && searched_q);
  cov_interest_flat_unsearched :
  cover property (@(posedge clk) disable iff (!rst_n)
    frame_final && (brows_done_q != '0) && (count_q == '0) && !searched_q);
  cov_interest_flush_park :
  cover property (@(posedge clk) disable iff (!rst_n) op_park);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind csd_interest csd_interest_chk u_csd_interest_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .csr_all_params            (csr_all_params),
    .in_all_sof_valid          (in_all_sof_valid),
    .in_all_sof_pset           (in_all_sof_pset),
    .in_all_eof_valid          (in_all_eof_valid),
    .lbuf_interest_col_valid   (lbuf_interest_col_valid),
    .lbuf_interest_col         (lbuf_interest_col),
    .interest_gmatch_peak_valid(interest_gmatch_peak_valid),
    .interest_gmatch_peak      (interest_gmatch_peak),
    .interest_csr_mask_on      (interest_csr_mask_on),
    .interest_csr_evt          (interest_csr_evt),
    .op_flush                  (op_flush),
    .op_park                   (op_park),
    .op_valid                  (op_valid),
    .op_pset                   (op_pset),
    .op_line                   (op_line),
    .op_x                      (op_x),
    .walk_start                (walk_start),
    .walk_busy_q               (walk_busy_q),
    .walk_pset_q               (walk_pset_q),
    .eof_pend_q                (eof_pend_q),
    .decide_pend_q             (decide_pend_q),
    .frame_final               (frame_final),
    .count_q                   (count_q),
    .brows_done_q              (brows_done_q)
);
