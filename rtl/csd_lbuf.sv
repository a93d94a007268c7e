// Line buffers
//
// The writer packs camera pairs into 8-pixel Y/C and decimated words, writes each word
// into the bank of its line in its ring, and streams 5-row decimated columns of the
// left camera to the interest operator out of a 4-line window. A line is announced
// once its last word has gone to both rings, with the sequence number readers address
// it by, and its metadata is queued for the renderer. Reader holds are checked at every
// line start for overruns.

module csd_lbuf
  import csd_pkg::*;
#(
    parameter bit LUMA_ONLY = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input csd_params_t csr_all_params[PSETS],

    // Writer
    input  logic           in_lbuf_pix_valid,
    input  csd_pix_pair_t  in_lbuf_pix,
    input  logic           in_lbuf_line_valid,
    input  csd_line_meta_t in_lbuf_line,
    input  logic           in_all_sof_valid,
    input  logic           in_all_sof_frame,
    output logic           lbuf_all_line_valid,
    output csd_line_seq_t  lbuf_all_line,

    // Interest window
    output logic      lbuf_interest_col_valid,
    output csd_dcol_t lbuf_interest_col,

    // Decimated tiles
    input  logic            gmatch_lbuf_tile_req,
    input  csd_dtile_addr_t gmatch_lbuf_tile_addr,
    output logic            lbuf_gmatch_tile_gnt,
    output logic            lbuf_gmatch_tile_rvalid,
    output csd_dtile_t      lbuf_gmatch_tile,
    input  csd_hold_t       gmatch_lbuf_hold,

    // Luma tiles
    input  logic            lmatch_lbuf_tile_req,
    input  csd_ltile_addr_t lmatch_lbuf_tile_addr,
    output logic            lbuf_lmatch_tile_gnt,
    output logic            lbuf_lmatch_tile_rvalid,
    output csd_ltile_t      lbuf_lmatch_tile,
    input  csd_hold_t       lmatch_lbuf_hold,

    // Renderer words
    input  logic           [EYES-1:0][CAMS-1:0] synth_lbuf_rd_req,
    input  csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] synth_lbuf_rd_addr,
    output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_gnt,
    output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_rvalid,
    output csd_ycword_t    [EYES-1:0][CAMS-1:0] lbuf_synth_rd_data,
    output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_miss,
    input  csd_hold_t                           synth_lbuf_hold,

    // Line metadata
    output logic           lbuf_synth_meta_valid,
    output csd_line_meta_t lbuf_synth_meta,
    input  logic           synth_lbuf_meta_pop,

    output csd_evt_t lbuf_csr_evt
);

  localparam int unsigned YC_RING = LUMA_ONLY ? LUMA_LINES : YC_LINES;

  // Y/C ring banks
  // Five banks, one per tile row, cost the luma tile port every cycle in which the
  // writer writes or a renderer port asks, up to 5 W / 8 cycles a line period. A fine
  // row needs up to 16 tile words a block, 4 W cycles, within its 3.5 P, so the ring is
  // banked only where 4 W + 3.5 (5 W / 8) <= 3.5 P at the least line period. Elsewhere,
  // and in the luma ring of the depth build, every line keeps a RAM of its own.
  localparam int unsigned PERIOD_MIN = ((90 * W_MAX + 7 * LANES - 1) / (7 * LANES) > W_MAX + 64)
      ? (90 * W_MAX + 7 * LANES - 1) / (7 * LANES) : W_MAX + 64;
  localparam bit YC_BANKED = !LUMA_ONLY && (99 * W_MAX <= 56 * PERIOD_MIN);
  localparam int unsigned YC_BANKS = YC_BANKED ? 5 : YC_RING;
  localparam int unsigned YC_SLOTS = (YC_RING + YC_BANKS - 1) / YC_BANKS * YC_BANKS;
  localparam int unsigned YC_SLOT_W = $clog2(YC_SLOTS);
  localparam int unsigned YC_RAM_AW = $clog2(
      YC_SLOTS / YC_BANKS * ((YC_SLOTS > YC_BANKS) ? 2 ** $clog2(YC_WORDS_MAX) : YC_WORDS_MAX)
  );
  localparam int unsigned YC_TAG_W = YC_SLOT_W + 1;
  localparam int unsigned DEC_SLOT_W = $clog2(DEC_LINES);
  localparam int unsigned YC_AW = $clog2(YC_WORDS_MAX);
  localparam int unsigned DEC_AW = $clog2(DEC_WORDS_MAX);
  localparam int unsigned DEC_WORD_W = WORD_PIX * LUMA_W;
  localparam int unsigned WIN_ROWS = 4;
  localparam int unsigned WIN_BANKS = 2;
  localparam int unsigned WIN_DEPTH = W_MAX / 2 / WIN_BANKS;
  localparam int unsigned WIN_AW = $clog2(WIN_DEPTH);
  localparam int unsigned META_W = $bits(csd_line_meta_t);
  localparam int unsigned META_CNT_W = $clog2(META_DEPTH);
  localparam int unsigned PHASE_W = $clog2(WORD_PIX);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(WORD_PIX - 1);

  // The frame size is not needed here, because every line arrives with its eol and
  // W is a multiple of 32. Neither is the parity of a new frame or its first pixel flag.
  logic          unused_inputs;

  // Input register
  logic          pix_valid_s1;
  csd_pix_pair_t pix_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_s1 <= 1'b0;
    end else begin
      pix_valid_s1 <= in_lbuf_pix_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_lbuf_pix_valid) begin
      pix_s1 <= in_lbuf_pix;
    end
  end

  // Position in the line
  logic    [PHASE_W-1:0]             yc_phase;
  logic    [    DXW-1:0]             dec_x;
  logic    [PHASE_W-1:0]             dec_phase;
  logic                              pix_odd;
  logic                              line_start;
  logic                              line_end;
  csd_yc_t [   CAMS-1:0]             pix_yc;
  logic    [   CAMS-1:0][LUMA_W-1:0] pix_luma;

  assign yc_phase = pix_s1.x[PHASE_W-1:0];
  assign dec_x = DXW'(pix_s1.x >> 1);
  assign dec_phase = dec_x[PHASE_W-1:0];
  assign pix_odd = pix_s1.x[0];
  assign line_start = pix_valid_s1 && (pix_s1.x == '0);
  assign line_end = pix_valid_s1 && pix_s1.eol;
  assign pix_yc[0] = pix_s1.left;
  assign pix_yc[1] = pix_s1.right;

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      pix_luma[cam] = pix_yc[cam].y[PIX_W-1-:LUMA_W];
    end
  end

  // Line being written
  logic [LSEQ_W-1:0]    wr_seq_q;
  logic [YC_SLOT_W-1:0] wr_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_q  <= '0;
      wr_slot_q <= '0;
    end else if (line_end) begin
      wr_seq_q  <= wr_seq_q + 1'b1;
      wr_slot_q <= (wr_slot_q == YC_SLOT_W'(YC_SLOTS - 1)) ? '0 : wr_slot_q + 1'b1;
    end
  end

  // Y/C words
  // A finished word goes to the ring's bank copies in the cycle it is formed and is
  // written in the next. The grants meanwhile see the write through yc_wr_en_q and
  // yc_wr_seq_q.
  csd_yc_t     [     CAMS-1:0][WORD_PIX-2:0] yc_acc_q;
  logic                                      yc_word_done;
  logic        [    YC_AW-1:0]               yc_word;
  csd_ycword_t [     CAMS-1:0]               yc_word_data;
  logic                                      yc_wr_en_q;
  logic        [ YC_TAG_W-1:0]               yc_wr_seq_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [YC_SLOT_W-1:0]               yc_wr_slot_q;
  logic        [    YC_AW-1:0]               yc_wr_word_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign yc_word_done = pix_valid_s1 && (yc_phase == PHASE_LAST);
  assign yc_word = pix_s1.x[PHASE_W+:YC_AW];

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      yc_word_data[cam] = {pix_yc[cam], yc_acc_q[cam]};
    end
  end

  always_ff @(posedge clk) begin
    for (int pix = 0; pix < WORD_PIX - 1; pix++) begin
      if (pix_valid_s1 && (yc_phase == PHASE_W'(pix))) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          yc_acc_q[cam][pix] <= pix_yc[cam];
        end
      end
    end
    if (yc_word_done) begin
      yc_wr_slot_q <= wr_slot_q;
      yc_wr_seq_q  <= wr_seq_q[YC_TAG_W-1:0];
      yc_wr_word_q <= yc_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yc_wr_en_q <= 1'b0;
    end else begin
      yc_wr_en_q <= yc_word_done;
    end
  end

  // Decimation
  logic [CAMS-1:0][LUMA_W-1:0] luma_even_q;
  logic [CAMS-1:0][LUMA_W-1:0] dec_pix;

  always_ff @(posedge clk) begin
    if (pix_valid_s1 && !pix_odd) begin
      luma_even_q <= pix_luma;
    end
  end

  // (a + b + 1) >> 1 without a ninth bit
  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      dec_pix[cam] = {1'b0, luma_even_q[cam][LUMA_W-1:1]} + {1'b0, pix_luma[cam][LUMA_W-1:1]}
          + LUMA_W'(luma_even_q[cam][0] | pix_luma[cam][0]);
    end
  end

  // Decimated words
  logic [      CAMS-1:0][  WORD_PIX-2:0][LUMA_W-1:0] dec_acc_q;
  logic                                              dec_pix_valid;
  logic                                              dec_word_done;
  logic                                              dec_wr_en_q;
  logic [DEC_SLOT_W-1:0]                             dec_wr_slot_q;
  logic [    DEC_AW-1:0]                             dec_wr_word_q;
  logic [      CAMS-1:0][DEC_WORD_W-1:0]             dec_wr_data_q;

  assign dec_pix_valid = pix_valid_s1 && pix_odd;
  assign dec_word_done = dec_pix_valid && (dec_phase == PHASE_LAST);

  always_ff @(posedge clk) begin
    for (int pix = 0; pix < WORD_PIX - 1; pix++) begin
      if (dec_pix_valid && (dec_phase == PHASE_W'(pix))) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          dec_acc_q[cam][pix] <= dec_pix[cam];
        end
      end
    end
    if (dec_word_done) begin
      dec_wr_slot_q <= wr_seq_q[DEC_SLOT_W-1:0];
      dec_wr_word_q <= dec_x[PHASE_W+:DEC_AW];
      for (int cam = 0; cam < CAMS; cam++) begin
        dec_wr_data_q[cam] <= {dec_pix[cam], dec_acc_q[cam]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_wr_en_q <= 1'b0;
    end else begin
      dec_wr_en_q <= dec_word_done;
    end
  end

  // Interest window
  // Decimated columns alternate between two banks, so the write-back of column x,
  // one cycle after it is formed, never meets the read of column x + 1.
  logic      [WIN_BANKS-1:0]             win_rd;
  logic      [WIN_BANKS-1:0]             win_wr;
  logic      [WIN_BANKS-1:0][WIN_AW-1:0] win_addr;
  logic      [ WIN_ROWS-1:0][LUMA_W-1:0] win_rdata   [WIN_BANKS];
  logic      [ WIN_ROWS-1:0][LUMA_W-1:0] win_above;
  logic                                  col_valid_q;
  csd_dcol_t                             col_q;

  always_comb begin
    for (int bank = 0; bank < WIN_BANKS; bank++) begin
      win_rd[bank]   = pix_valid_s1 && !pix_odd && (dec_x[0] == 1'(bank));
      win_wr[bank]   = col_valid_q && (col_q.x[0] == 1'(bank));
      win_addr[bank] = win_wr[bank] ? col_q.x[1+:WIN_AW] : dec_x[1+:WIN_AW];
    end
  end

  for (genvar bank = 0; bank < WIN_BANKS; bank++) begin : g_win
    csd_ram_sp #(
        .WIDTH(WIN_ROWS * LUMA_W),
        .DEPTH(WIN_DEPTH)
    ) u_ram (
        .clk      (clk),
        .ram_en   (win_rd[bank] || win_wr[bank]),
        .ram_we   (win_wr[bank]),
        .ram_addr (win_addr[bank]),
        .ram_wdata(col_q.luma[WIN_ROWS:1]),
        .ram_rdata(win_rdata[bank])
    );
  end

  // Window read hold
  // A macro's read data is defined only in the cycle after the read, and the
  // odd pixel of a pair can come later than that, so the rows are kept.
  logic                            win_rd_q;
  logic                            win_bank_q;
  logic [WIN_ROWS-1:0][LUMA_W-1:0] win_held_q;
  logic [WIN_ROWS-1:0][LUMA_W-1:0] win_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd_q <= 1'b0;
    end else begin
      win_rd_q <= |win_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (|win_rd) begin
      win_bank_q <= dec_x[0];
    end
    if (win_rd_q) begin
      win_held_q <= win_rdata[win_bank_q];
    end
  end

  assign win_read = win_rd_q ? win_rdata[win_bank_q] : win_held_q;

  // Rows above line 0 repeat line 0
  always_comb begin
    if (pix_s1.line == '0) begin
      win_above = {WIN_ROWS{dec_pix[0]}};
    end else begin
      win_above = win_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= dec_pix_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_pix_valid) begin
      col_q.frame <= pix_s1.frame;
      col_q.pset <= pix_s1.pset;
      col_q.line <= pix_s1.line;
      col_q.x <= dec_x;
      col_q.eol <= pix_s1.eol;
      col_q.luma <= {dec_pix[0], win_above};
    end
  end

  assign lbuf_interest_col_valid = col_valid_q;
  assign lbuf_interest_col = col_q;

  // Rings
  // The per-RAM client maps and the write buffer state are read only by the bound
  // checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      CAMS-1:0][ YC_BANKS-1:0][          3:0] yc_ram_use;
  logic [      CAMS-1:0][ YC_BANKS-1:0][YC_RAM_AW-1:0] yc_ram_addr;
  logic [      CAMS-1:0][ YC_BANKS-1:0]                yc_ram_want;
  logic [      CAMS-1:0][DEC_BANKS-1:0][          1:0] dec_ram_use;
  logic                                                dec_store_valid;
  logic [DEC_SLOT_W-1:0]                               dec_store_slot;
  logic                                                dec_pend_valid;
  logic                                                dec_pend_force;
  /* verilator lint_on UNUSEDSIGNAL */

  csd_lbuf_ycring #(
      .LUMA_ONLY(LUMA_ONLY),
      .LINES    (YC_SLOTS),
      .BANKS    (YC_BANKS),
      .HELD     (YC_RING)
  ) u_yc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .head_seq               (wr_seq_q[YC_TAG_W-1:0]),
      .head_slot              (wr_slot_q),
      .head_adv               (line_end),
      .wr_en                  (yc_wr_en_q),
      .wr_seq                 (yc_wr_seq_q),
      .wr_next_en             (yc_word_done),
      .wr_next_slot           (wr_slot_q),
      .wr_next_word           (yc_word),
      .wr_next_data           (yc_word_data),
      .lmatch_lbuf_tile_req   (lmatch_lbuf_tile_req),
      .lmatch_lbuf_tile_addr  (lmatch_lbuf_tile_addr),
      .lbuf_lmatch_tile_gnt   (lbuf_lmatch_tile_gnt),
      .lbuf_lmatch_tile_rvalid(lbuf_lmatch_tile_rvalid),
      .lbuf_lmatch_tile       (lbuf_lmatch_tile),
      .synth_lbuf_rd_req      (synth_lbuf_rd_req),
      .synth_lbuf_rd_addr     (synth_lbuf_rd_addr),
      .lbuf_synth_rd_gnt      (lbuf_synth_rd_gnt),
      .lbuf_synth_rd_rvalid   (lbuf_synth_rd_rvalid),
      .lbuf_synth_rd_data     (lbuf_synth_rd_data),
      .lbuf_synth_rd_miss     (lbuf_synth_rd_miss),
      .ram_use                (yc_ram_use),
      .ram_addr               (yc_ram_addr),
      .ram_want               (yc_ram_want)
  );

  csd_lbuf_decring u_dec (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .wr_en                  (dec_wr_en_q),
      .wr_slot                (dec_wr_slot_q),
      .wr_word                (dec_wr_word_q),
      .wr_data                (dec_wr_data_q),
      .gmatch_lbuf_tile_req   (gmatch_lbuf_tile_req),
      .gmatch_lbuf_tile_addr  (gmatch_lbuf_tile_addr),
      .lbuf_gmatch_tile_gnt   (lbuf_gmatch_tile_gnt),
      .lbuf_gmatch_tile_rvalid(lbuf_gmatch_tile_rvalid),
      .lbuf_gmatch_tile       (lbuf_gmatch_tile),
      .ram_use                (dec_ram_use),
      .store_valid            (dec_store_valid),
      .store_slot             (dec_store_slot),
      .pend_valid             (dec_pend_valid),
      .pend_force             (dec_pend_force)
  );

  // Hold distances at each line start
  logic              hold_check_s2;
  logic              hold_frame_s2;
  logic              lm_hold_on_s2;
  logic              sy_hold_on_s2;
  logic              gm_hold_on_s2;
  logic [LSEQ_W-1:0] lm_hold_dist_s2;
  logic [LSEQ_W-1:0] sy_hold_dist_s2;
  logic [LSEQ_W-1:0] gm_hold_dist_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_check_s2 <= 1'b0;
    end else begin
      hold_check_s2 <= line_start;
    end
  end

  always_ff @(posedge clk) begin
    if (line_start) begin
      hold_frame_s2   <= pix_s1.frame;
      lm_hold_on_s2   <= lmatch_lbuf_hold.valid;
      sy_hold_on_s2   <= synth_lbuf_hold.valid;
      gm_hold_on_s2   <= gmatch_lbuf_hold.valid;
      lm_hold_dist_s2 <= wr_seq_q - lmatch_lbuf_hold.seq;
      sy_hold_dist_s2 <= wr_seq_q - synth_lbuf_hold.seq;
      gm_hold_dist_s2 <= wr_seq_q - gmatch_lbuf_hold.seq;
    end
  end

  // A held line is overwritten when it lies a whole ring or more behind the new
  // line, and a hold ahead of the writer gives a negative distance and is safe.
  // The renderer's hold is checked against the 52-line release window in both
  // builds. In the depth build it guards the line metadata, not the luma ring.
  logic hold_over;
  logic hold_over_mark;
  logic lm_over;
  logic sy_over;
  logic gm_over;

  assign lm_over = lm_hold_on_s2 && !lm_hold_dist_s2[LSEQ_W-1]
                && (lm_hold_dist_s2 >= LSEQ_W'(YC_RING));
  assign sy_over = sy_hold_on_s2 && !sy_hold_dist_s2[LSEQ_W-1]
                && (sy_hold_dist_s2 >= LSEQ_W'(YC_LINES));
  assign gm_over = gm_hold_on_s2 && !gm_hold_dist_s2[LSEQ_W-1]
                && (gm_hold_dist_s2 >= LSEQ_W'(DEC_LINES));
  assign hold_over = hold_check_s2 && (lm_over || sy_over || gm_over);

  // The renderer's hold is that of the eye further behind, so its overrun must
  // not mark the metadata that both eyes share. Each eye marks its own stream from
  // the missed words it reads. The depth streams read no camera line, and their
  // metadata overrun still marks the frame.
  assign hold_over_mark = hold_check_s2 && (lm_over || gm_over || (LUMA_ONLY && sy_over));

  // Line metadata
  // The head entry waits in an output register, so that the valid and the word
  // leave from flops. The register and the FIFO behind it hold META_DEPTH entries
  // together.
  logic                            meta_valid_s1;
  csd_line_meta_t                  meta_s1;
  logic           [    LSEQ_W-1:0] meta_seq_q;
  csd_line_meta_t                  meta_full_s1;
  logic                            meta_push;
  logic                            meta_pop;
  logic                            meta_drop;
  logic                            meta_full;
  logic                            meta_out_valid_q;
  csd_line_meta_t                  meta_out_q;
  logic                            meta_out_load;
  logic                            meta_out_bypass;
  logic                            meta_fifo_push;
  logic                            meta_fifo_pop;
  logic                            meta_fifo_empty;
  logic                            meta_fifo_full;
  logic           [    META_W-1:0] meta_fifo_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [META_CNT_W-1:0] meta_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_s1 <= 1'b0;
      meta_seq_q <= '0;
    end else begin
      meta_valid_s1 <= in_lbuf_line_valid;
      if (meta_valid_s1) begin
        meta_seq_q <= meta_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_lbuf_line_valid) begin
      meta_s1 <= in_lbuf_line;
    end
  end

  // Frame marked bad by an overrun
  logic bad_q;
  logic bad_frame_q;
  logic over_hold_q;
  logic over_hold_frame_q;
  logic over_mark_q;

  assign meta_pop  = synth_lbuf_meta_pop && meta_out_valid_q;
  assign meta_full = meta_out_valid_q && meta_fifo_full;
  assign meta_push = meta_valid_s1 && (!meta_full || meta_pop);
  assign meta_drop = meta_valid_s1 && meta_full && !meta_pop;

  always_comb begin
    meta_full_s1 = meta_s1;
    meta_full_s1.seq = meta_seq_q;
    meta_full_s1.err = meta_s1.err || meta_drop
        || (bad_q && (bad_frame_q == meta_s1.frame))
        || (over_mark_q && (over_hold_frame_q == meta_s1.frame));
  end

  // A new entry goes straight to the output register when nothing is ahead of it
  assign meta_out_load   = !meta_out_valid_q || meta_pop;
  assign meta_fifo_pop   = meta_out_load && !meta_fifo_empty;
  assign meta_out_bypass = meta_out_load && meta_fifo_empty && meta_push;
  assign meta_fifo_push  = meta_push && !meta_out_bypass;

  csd_fifo #(
      .WIDTH(META_W),
      .DEPTH(META_DEPTH - 1)
  ) u_meta_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (meta_fifo_push),
      .fifo_wdata(meta_full_s1),
      .fifo_pop  (meta_fifo_pop),
      .fifo_rdata(meta_fifo_head),
      .fifo_empty(meta_fifo_empty),
      .fifo_full (meta_fifo_full),
      .fifo_count(meta_fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_out_valid_q <= 1'b0;
    end else if (meta_out_load) begin
      meta_out_valid_q <= !meta_fifo_empty || meta_push;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_fifo_pop) begin
      meta_out_q <= csd_line_meta_t'(meta_fifo_head);
    end else if (meta_out_bypass) begin
      meta_out_q <= meta_full_s1;
    end
  end

  assign lbuf_synth_meta_valid = meta_out_valid_q;
  assign lbuf_synth_meta = meta_out_q;
  assign unused_inputs = ^{csr_all_params[0], in_all_sof_frame};

  logic          line_valid_q;
  csd_line_seq_t line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= meta_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_s1) begin
      line_q.frame <= meta_full_s1.frame;
      line_q.pset  <= meta_full_s1.pset;
      line_q.line  <= meta_full_s1.line;
      line_q.seq   <= meta_full_s1.seq;
    end
  end

  assign lbuf_all_line_valid = line_valid_q;
  assign lbuf_all_line = line_q;

  // Overrun events
  // A hold overrun and a dropped meta entry can meet in one cycle, so each waits in
  // its own flag and the hold one goes first.
  logic     drop_pend_q;
  logic     drop_frame_q;
  csd_evt_t evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_hold_q <= 1'b0;
      over_hold_frame_q <= 1'b0;
      over_mark_q <= 1'b0;
      drop_pend_q <= 1'b0;
      drop_frame_q <= 1'b0;
      bad_q <= 1'b0;
      bad_frame_q <= 1'b0;
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      if (hold_over) begin
        over_hold_q <= 1'b1;
        over_mark_q <= hold_over_mark;
        over_hold_frame_q <= hold_frame_s2;
      end else if (over_hold_q) begin
        over_hold_q   <= 1'b0;
        over_mark_q   <= 1'b0;
        evt_q.overrun <= 1'b1;
        evt_q.frame   <= over_hold_frame_q;
      end
      if (meta_drop) begin
        drop_pend_q  <= 1'b1;
        drop_frame_q <= meta_s1.frame;
      end else if (drop_pend_q && !(over_hold_q && !hold_over)) begin
        drop_pend_q   <= 1'b0;
        evt_q.overrun <= 1'b1;
        evt_q.frame   <= drop_frame_q;
      end
      if (over_mark_q && !hold_over) begin
        bad_q <= 1'b1;
        bad_frame_q <= over_hold_frame_q;
      end else if (meta_drop) begin
        bad_q <= 1'b1;
        bad_frame_q <= meta_s1.frame;
      end else if (in_all_sof_valid) begin
        bad_q <= 1'b0;
      end
    end
  end

  assign lbuf_csr_evt = evt_q;

endmodule
