// Result fields, row output and events of the global matcher
//
// Each right-to-left result is tested for uniqueness and checked against its
// left-to-right partner, and the pair lands in the left-to-right field and the ambiguity
// bit at its block and, when kept, in the right-to-left field at its right block, where
// the larger k stays. A released block-row is sent as W/32 beats, and each entry is
// cleared as it leaves.

module csd_gmatch_result
  import csd_pkg::*;
  import csd_gmatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Finished searches
    input logic              seq_result_rl_valid,
    input logic              seq_result_rl_found,
    input logic [  GK_W-1:0] seq_result_k1,
    input logic [  GK_W-1:0] seq_result_k2,
    input logic [  GB_W-1:0] seq_result_block,
    input logic [  GB_W-1:0] seq_result_rblock,
    input logic              seq_result_frame,
    input logic [PSET_W-1:0] seq_result_pset,
    input logic              seq_result_search_only,
    input logic              seq_result_overrun,
    input logic              seq_result_overrun_frame,
    input logic [PSET_W-1:0] seq_result_overrun_pset,

    // Uniqueness, the left-to-right verdict, and for the right-to-left result s1 +
    // MARGIN_G and the lowest SAD at least two positions from k2
    input logic                seq_result_lr_unique,
    input logic [GM_THR_W-1:0] seq_result_rl_thr,
    input logic                seq_result_rl_far_found,
    input logic [GM_SAD_W-1:0] seq_result_rl_far_sad,

    // Block-row release
    input  logic              seq_result_release,
    input  logic [  GB_W-1:0] seq_result_blocks,
    input  logic [BROW_W-1:0] seq_result_brow,
    output logic              result_seq_busy,

    output logic          gmatch_lmatch_gres_valid,
    output csd_gres_row_t gmatch_lmatch_gres,
    output csd_evt_t      gmatch_csr_evt
);

  localparam int unsigned BLK_AW = (GBLOCKS_MAX > 1) ? $clog2(GBLOCKS_MAX) : 1;

  logic                            fin_valid_s1;
  logic          [       GB_W-1:0] fin_block_s1;
  logic          [       GB_W-1:0] fin_rblock_s1;
  logic          [       GK_W-1:0] fin_k1_s1;
  logic          [       GK_W-1:0] fin_k2_s1;
  logic                            fin_found_s1;
  logic                            fin_frame_s1;
  logic          [     PSET_W-1:0] fin_pset_s1;
  logic                            fin_lr_unique_s1;
  logic          [   GM_THR_W-1:0] fin_thr_s1;
  logic                            fin_far_found_s1;
  logic          [   GM_SAD_W-1:0] fin_far_sad_s1;
  logic                            fin_rl_unique;
  logic                            fin_unique;
  logic                            fin_near;
  logic                            fin_reject;
  logic                            fin_amb;
  logic          [         GK_W:0] fin_k1_wide;
  logic          [         GK_W:0] fin_k2_wide;
  csd_gres_t                       fin_rl_old;
  logic                            fin_kept;
  logic                            fin_rl_wins;
  csd_gres_t                       lr_res_q         [GBLOCKS_MAX];
  csd_gres_t                       rl_res_q         [GBLOCKS_MAX];
  logic          [GBLOCKS_MAX-1:0] amb_res_q;
  logic                            out_busy_q;
  logic          [       GB_W-1:0] out_block_q;
  logic          [       GB_W-1:0] out_blocks_q;
  logic                            out_frame_q;
  logic          [     PSET_W-1:0] out_pset_q;
  logic          [     BROW_W-1:0] out_brow_q;
  logic                            out_last;
  logic                            gres_valid_q;
  csd_gres_row_t                   gres_q;
  csd_gres_t                       gres_rl_q;
  csd_evt_t                        evt_q;
  logic                            overrun_pend_q;
  logic                            overrun_frame_q;
  logic          [     PSET_W-1:0] overrun_pset_q;

  // Consistency check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_s1 <= 1'b0;
    end else begin
      fin_valid_s1 <= seq_result_rl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_result_rl_valid) begin
      fin_block_s1 <= seq_result_block;
      fin_rblock_s1 <= seq_result_rblock;
      fin_k1_s1 <= seq_result_k1;
      fin_k2_s1 <= seq_result_k2;
      fin_found_s1 <= seq_result_rl_found;
      fin_frame_s1 <= seq_result_frame;
      fin_pset_s1 <= seq_result_pset;
      fin_lr_unique_s1 <= seq_result_lr_unique;
      fin_thr_s1 <= seq_result_rl_thr;
      fin_far_found_s1 <= seq_result_rl_far_found;
      fin_far_sad_s1 <= seq_result_rl_far_sad;
    end
  end

  // One extra bit, so that k + 1 does not wrap at the top position
  assign fin_k1_wide = {1'b0, fin_k1_s1};
  assign fin_k2_wide = {1'b0, fin_k2_s1};
  // A right-to-left search without a legal position has no far SAD, so it is not
  // ambiguous. It is no pair either, so the block is neither kept nor a consistency
  // reject.
  assign fin_rl_unique = !fin_far_found_s1 || (GM_THR_W'(fin_far_sad_s1) > fin_thr_s1);
  assign fin_unique = fin_found_s1 && fin_lr_unique_s1 && fin_rl_unique;
  assign fin_near = (fin_k1_wide == fin_k2_wide) || (fin_k1_wide == fin_k2_wide + 1'b1)
      || (fin_k2_wide == fin_k1_wide + 1'b1);
  assign fin_kept = fin_unique && fin_near;
  assign fin_reject = fin_unique && !fin_near;
  assign fin_amb = !fin_lr_unique_s1 || (fin_found_s1 && !fin_rl_unique);
  assign fin_rl_old = rl_res_q[BLK_AW'(fin_rblock_s1)];
  assign fin_rl_wins = !fin_rl_old.kept || (fin_k2_s1 > fin_rl_old.k);

  // Result fields, cleared as they are sent
  // A new block-row writes its first result at least two searches after its start, so
  // the previous row has left by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int block = 0; block < GBLOCKS_MAX; block++) begin
        lr_res_q[block] <= '0;
        rl_res_q[block] <= '0;
      end
      amb_res_q <= '0;
    end else begin
      if (out_busy_q) begin
        lr_res_q[BLK_AW'(out_block_q)]  <= '0;
        rl_res_q[BLK_AW'(out_block_q)]  <= '0;
        amb_res_q[BLK_AW'(out_block_q)] <= 1'b0;
      end
      if (fin_valid_s1) begin
        lr_res_q[BLK_AW'(fin_block_s1)]  <= fin_kept ? {1'b1, fin_k1_s1} : '0;
        amb_res_q[BLK_AW'(fin_block_s1)] <= fin_amb;
        if (fin_kept && fin_rl_wins) begin
          rl_res_q[BLK_AW'(fin_rblock_s1)] <= {1'b1, fin_k2_s1};
        end
      end
    end
  end

  // Row output
  assign result_seq_busy = fin_valid_s1 || out_busy_q;
  assign out_last = (out_block_q == out_blocks_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy_q   <= 1'b0;
      out_block_q  <= '0;
      gres_valid_q <= 1'b0;
    end else begin
      gres_valid_q <= out_busy_q;
      if (seq_result_release) begin
        out_busy_q  <= (seq_result_blocks != '0);
        out_block_q <= '0;
      end else if (out_busy_q) begin
        out_busy_q  <= !out_last;
        out_block_q <= out_block_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_result_release) begin
      out_blocks_q <= seq_result_blocks;
      out_frame_q  <= seq_result_frame;
      out_pset_q   <= seq_result_pset;
      out_brow_q   <= seq_result_brow;
    end
    if (out_busy_q) begin
      gres_q.frame <= out_frame_q;
      gres_q.pset <= out_pset_q;
      gres_q.brow <= out_brow_q;
      gres_q.block <= out_block_q;
      gres_q.last <= out_last;
      gres_q.lr <= lr_res_q[BLK_AW'(out_block_q)];
      gres_q.amb <= amb_res_q[BLK_AW'(out_block_q)];
      gres_rl_q <= rl_res_q[BLK_AW'(out_block_q)];
    end
  end

  assign gmatch_lmatch_gres_valid = gres_valid_q;
  assign gmatch_lmatch_gres = gres_q;

  // Events
  // A block's events leave together, so one frame and slot serve them. An overrun waits
  // for a cycle without block events.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
      overrun_pend_q <= 1'b0;
      overrun_frame_q <= 1'b0;
      overrun_pset_q <= '0;
    end else begin
      evt_q <= '0;
      if (fin_valid_s1) begin
        evt_q.frame <= fin_frame_s1;
        evt_q.pset <= fin_pset_s1;
        evt_q.g_search <= 1'b1;
        evt_q.g_keep <= fin_kept;
        evt_q.g_reject <= fin_reject;
      end else if (seq_result_search_only) begin
        evt_q.frame <= seq_result_frame;
        evt_q.pset <= seq_result_pset;
        evt_q.g_search <= 1'b1;
      end else if (overrun_pend_q) begin
        evt_q.frame <= overrun_frame_q;
        evt_q.pset <= overrun_pset_q;
        evt_q.overrun <= 1'b1;
        overrun_pend_q <= 1'b0;
      end
      if (seq_result_overrun) begin
        overrun_pend_q  <= 1'b1;
        overrun_frame_q <= seq_result_overrun_frame;
        overrun_pset_q  <= seq_result_overrun_pset;
      end
    end
  end

  assign gmatch_csr_evt = evt_q;

  // The right-to-left field of the beat in gres_rl_q is read by the checker and the
  // testbench only, so synthesis removes it with rl_res_q.
  logic unused_fields;
  assign unused_fields = ^{fin_block_s1, fin_rblock_s1, gres_rl_q};

endmodule
