// Checker for csd_lbuf

// The checker reads a few fields of each transaction
/* verilator lint_off UNUSEDSIGNAL */
module csd_lbuf_chk
  import csd_pkg::*;
#(
    parameter  bit          LUMA_ONLY = 1'b0,
    parameter  int unsigned YC_SLOTS  = YC_LINES,
    parameter  int unsigned YC_BANKS  = YC_LINES,
    parameter  int unsigned YC_RAM_AW = $clog2(YC_WORDS_MAX),
    localparam int unsigned YC_RING   = LUMA_ONLY ? LUMA_LINES : YC_LINES
) (
    input logic        clk,
    input logic        rst_n,
    input csd_params_t csr_all_params[PSETS],

    // Writer side
    input logic          in_lbuf_pix_valid,
    input csd_pix_pair_t in_lbuf_pix,
    input logic          lbuf_all_line_valid,
    input csd_line_seq_t lbuf_all_line,
    input logic          lbuf_interest_col_valid,
    input csd_dcol_t     lbuf_interest_col,

    // Read ports
    input logic                                 gmatch_lbuf_tile_req,
    input csd_dtile_addr_t                      gmatch_lbuf_tile_addr,
    input csd_hold_t                            gmatch_lbuf_hold,
    input logic                                 lbuf_gmatch_tile_gnt,
    input logic                                 lbuf_gmatch_tile_rvalid,
    input logic                                 lmatch_lbuf_tile_req,
    input csd_ltile_addr_t                      lmatch_lbuf_tile_addr,
    input csd_hold_t                            lmatch_lbuf_hold,
    input logic                                 lbuf_lmatch_tile_gnt,
    input logic                                 lbuf_lmatch_tile_rvalid,
    input logic            [EYES-1:0][CAMS-1:0] synth_lbuf_rd_req,
    input csd_ycrd_addr_t  [EYES-1:0][CAMS-1:0] synth_lbuf_rd_addr,
    input csd_hold_t                            synth_lbuf_hold,
    input logic            [EYES-1:0][CAMS-1:0] lbuf_synth_rd_gnt,
    input logic            [EYES-1:0][CAMS-1:0] lbuf_synth_rd_rvalid,

    // Metadata and events
    input logic     lbuf_synth_meta_valid,
    input logic     synth_lbuf_meta_pop,
    input csd_evt_t lbuf_csr_evt,

    // Internals
    input logic [              LSEQ_W-1:0]                               wr_seq_q,
    input logic [    $clog2(YC_SLOTS)-1:0]                               wr_slot_q,
    input logic [                CAMS-1:0][ YC_BANKS-1:0][          3:0] yc_ram_use,
    input logic [                CAMS-1:0][ YC_BANKS-1:0][YC_RAM_AW-1:0] yc_ram_addr,
    input logic [                CAMS-1:0][ YC_BANKS-1:0]                yc_ram_want,
    input logic [                CAMS-1:0][DEC_BANKS-1:0][          1:0] dec_ram_use,
    input logic                                                          dec_store_valid,
    input logic [   $clog2(DEC_LINES)-1:0]                               dec_store_slot,
    input logic                                                          dec_pend_valid,
    input logic                                                          dec_pend_force,
    input logic                                                          yc_wr_en_q,
    input logic [    $clog2(YC_SLOTS)-1:0]                               yc_wr_slot_q,
    input logic [$clog2(YC_WORDS_MAX)-1:0]                               yc_wr_word_q,
    input logic                                                          dec_wr_en_q,
    input logic [   $clog2(DEC_LINES)-1:0]                               dec_wr_slot_q,
    input logic [                     1:0]                               win_rd,
    input logic [                     1:0]                               win_wr,
    input logic                                                          meta_valid_s1,
    input logic                                                          meta_full,
    input logic                                                          meta_pop,
    input logic                                                          meta_drop,

    // Requests as the arbiters see them
    input logic                                 gm_arb_req,
    input csd_dtile_addr_t                      gm_arb_addr,
    input logic                                 gm_arb_gnt,
    input logic                                 lm_arb_req,
    input csd_ltile_addr_t                      lm_arb_addr,
    input logic                                 lm_arb_gnt,
    input logic            [EYES-1:0][CAMS-1:0] sy_arb_req,
    input csd_ycrd_addr_t  [EYES-1:0][CAMS-1:0] sy_arb_addr,
    input logic            [EYES-1:0][CAMS-1:0] sy_arb_gnt
);

  // Registered port grants
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lbuf_gmatch_tile_gnt
  ) |-> $past(
      gmatch_lbuf_tile_req && !gm_arb_gnt
  ))
  else $error("csd_lbuf: decimated tile grant fell without a refused request");
  assert property (@(posedge clk) disable iff (!rst_n) !lbuf_gmatch_tile_gnt |-> gm_arb_req)
  else $error("csd_lbuf: decimated tile grant low with no request waiting");
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lbuf_lmatch_tile_gnt
  ) |-> $past(
      lmatch_lbuf_tile_req && !lm_arb_gnt
  ))
  else $error("csd_lbuf: luma tile grant fell without a refused request");
  assert property (@(posedge clk) disable iff (!rst_n) !lbuf_lmatch_tile_gnt |-> lm_arb_req)
  else $error("csd_lbuf: luma tile grant low with no request waiting");

  // Arbiter grants and read latency
  assert property (@(posedge clk) disable iff (!rst_n) gm_arb_gnt |-> gm_arb_req)
  else $error("csd_lbuf: decimated tile granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_arb_gnt |-> ##LBUF_RD_LAT lbuf_gmatch_tile_rvalid)
  else $error("csd_lbuf: decimated tile data late");
  assert property (@(posedge clk) disable iff (!rst_n) lbuf_gmatch_tile_rvalid |-> $past(
      gm_arb_gnt, LBUF_RD_LAT
  ))
  else $error("csd_lbuf: decimated tile data without a grant");

  assert property (@(posedge clk) disable iff (!rst_n) lm_arb_gnt |-> lm_arb_req)
  else $error("csd_lbuf: luma tile granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
      lm_arb_gnt |-> ##LBUF_RD_LAT lbuf_lmatch_tile_rvalid)
  else $error("csd_lbuf: luma tile data late");
  assert property (@(posedge clk) disable iff (!rst_n) lbuf_lmatch_tile_rvalid |-> $past(
      lm_arb_gnt, LBUF_RD_LAT
  ))
  else $error("csd_lbuf: luma tile data without a grant");

  for (genvar eye = 0; eye < EYES; eye++) begin : g_eye
    for (genvar cam = 0; cam < CAMS; cam++) begin : g_cam
      if (!LUMA_ONLY) begin : g_port
        assert property (@(posedge clk) disable iff (!rst_n) $fell(
            lbuf_synth_rd_gnt[eye][cam]
        ) |-> $past(
            synth_lbuf_rd_req[eye][cam] && !sy_arb_gnt[eye][cam]
        ))
        else $error("csd_lbuf: word grant fell without a refused request");
        assert property (@(posedge clk) disable iff (!rst_n)
            !lbuf_synth_rd_gnt[eye][cam] |-> sy_arb_req[eye][cam])
        else $error("csd_lbuf: word grant low with no request waiting");
      end
      assert property (@(posedge clk) disable iff (!rst_n)
          sy_arb_gnt[eye][cam] |-> sy_arb_req[eye][cam])
      else $error("csd_lbuf: word granted without a request");
      assert property (@(posedge clk) disable iff (!rst_n)
          sy_arb_gnt[eye][cam] |-> ##LBUF_RD_LAT lbuf_synth_rd_rvalid[eye][cam])
      else $error("csd_lbuf: word data late");
      assert property (@(posedge clk) disable iff (!rst_n) lbuf_synth_rd_rvalid[eye][cam] |-> $past(
          sy_arb_gnt[eye][cam], LBUF_RD_LAT
      ))
      else $error("csd_lbuf: word data without a grant");
    end
  end

  // Refused requests waiting
  cov_lbuf_luma_tile_wait :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(lbuf_lmatch_tile_gnt));
  cov_lbuf_word_wait :
  cover property (@(posedge clk) disable iff (!rst_n) !LUMA_ONLY && $fell(&lbuf_synth_rd_gnt));

  // Metadata pops from a register
  assert property (@(posedge clk) disable iff (!rst_n) synth_lbuf_meta_pop |=> !synth_lbuf_meta_pop)
  else $error("csd_lbuf: metadata popped in two cycles running");

  // Reads inside the ring
  // A granted read is of the line being written (wr_seq_q) or one of the ring
  // length - 1 lines before it. A line further back has been overwritten, and a
  // line not yet begun would read the slot of an old one. The one exception is a
  // reader whose own hold has fallen out of the ring. That is an overrun, and the
  // reader then reads what the ring holds (top-delay_over does this on purpose).
  function automatic logic in_ring(input logic [LSEQ_W-1:0] seq, input logic [LSEQ_W-1:0] head,
                                   input int unsigned lines);
    logic [LSEQ_W-1:0] back;
    back = head - seq;
    return back < LSEQ_W'(lines);
  endfunction

  function automatic logic hold_lost(input csd_hold_t hold, input logic [LSEQ_W-1:0] head,
                                     input int unsigned lines);
    logic [LSEQ_W-1:0] back;
    back = head - hold.seq;
    return hold.valid && !back[LSEQ_W-1] && (back >= LSEQ_W'(lines));
  endfunction

  for (genvar row = 0; row < 8; row++) begin : g_dec_ring
    assert property (@(posedge clk) disable iff (!rst_n) gm_arb_gnt && !hold_lost(
        gmatch_lbuf_hold, wr_seq_q, DEC_LINES
    ) |-> in_ring(
        gm_arb_addr.seq0 + LSEQ_W'(row), wr_seq_q, DEC_LINES
    ))
    else
      $error(
          "csd_lbuf: decimated row %0d granted on line %0d, outside the ring (line %0d written)",
          row,
          gm_arb_addr.seq0 + LSEQ_W'(row),
          wr_seq_q
      );
  end

  for (genvar row = 0; row < 5; row++) begin : g_yc_ring
    assert property (@(posedge clk) disable iff (!rst_n) lm_arb_gnt && !hold_lost(
        lmatch_lbuf_hold, wr_seq_q, YC_RING
    ) |-> in_ring(
        lm_arb_addr.seq0 + LSEQ_W'(row), wr_seq_q, YC_RING
    ))
    else
      $error(
          "csd_lbuf: luma tile row %0d granted on line %0d, outside the ring (line %0d written)",
          row,
          lm_arb_addr.seq0 + LSEQ_W'(row),
          wr_seq_q
      );
  end

  for (genvar eye = 0; eye < EYES; eye++) begin : g_word_eye
    for (genvar cam = 0; cam < CAMS; cam++) begin : g_word_cam
      assert property (@(posedge clk) disable iff (!rst_n) sy_arb_gnt[eye][cam] && !hold_lost(
          synth_lbuf_hold, wr_seq_q, YC_LINES
      ) |-> in_ring(
          sy_arb_addr[eye][cam].seq, wr_seq_q, YC_RING
      ))
      else
        $error(
            "csd_lbuf: eye %0d camera %0d word on line %0d, outside the ring (line %0d written)",
            eye,
            cam,
            sy_arb_addr[eye][cam].seq,
            wr_seq_q
        );
    end
  end

  // The luma-only ring of the depth build has no renderer word ports
  if (LUMA_ONLY) begin : g_luma_only
    assert property (@(posedge clk) disable iff (!rst_n) sy_arb_req == '0)
    else $error("csd_lbuf: renderer word read in the luma-only build");
  end

  // One client per RAM
  for (genvar cam = 0; cam < CAMS; cam++) begin : g_ram_cam
    for (genvar bank = 0; bank < YC_BANKS; bank++) begin : g_yc
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(yc_ram_use[cam][bank]))
      else $error("csd_lbuf: two clients on Y/C bank %0d of camera %0d", bank, cam);
    end
    for (genvar bank = 0; bank < DEC_BANKS; bank++) begin : g_dec
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dec_ram_use[cam][bank]))
      else $error("csd_lbuf: two clients on decimated bank %0d of camera %0d", bank, cam);
    end
  end

  // Y/C bank rule
  // Lines take consecutive slots, so the slot of a line inside the ring follows
  // from the slot of the line being written (wr_slot_q).
  localparam int unsigned YC_GROUPS = YC_SLOTS / YC_BANKS;
  localparam int unsigned YC_LINE_WORDS = (YC_GROUPS > 1) ? 2 ** $clog2(
      YC_WORDS_MAX
  ) : YC_WORDS_MAX;

  function automatic int yc_slot_of(input logic [LSEQ_W-1:0] seq, input logic [LSEQ_W-1:0] head,
                                    input int head_slot);
    logic [LSEQ_W-1:0] back;
    back = head - seq;
    if (back >= LSEQ_W'(YC_RING)) return -1;
    return (head_slot + int'(YC_SLOTS) - int'(back)) % int'(YC_SLOTS);
  endfunction

  function automatic logic [YC_RAM_AW-1:0] yc_addr_of(input int slot, input int word);
    return YC_RAM_AW'((slot / int'(YC_BANKS)) * int'(YC_LINE_WORDS) + word);
  endfunction

  int yc_wr_bank;
  int yc_word_slot[EYES][CAMS];
  int yc_tile_slot[5];

  always_comb begin
    yc_wr_bank = int'(yc_wr_slot_q) % int'(YC_BANKS);
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        yc_word_slot[eye][cam] = yc_slot_of(sy_arb_addr[eye][cam].seq, wr_seq_q, int'(wr_slot_q));
      end
    end
    for (int row = 0; row < 5; row++) begin
      yc_tile_slot[row] = yc_slot_of(lm_arb_addr.seq0 + LSEQ_W'(row), wr_seq_q, int'(wr_slot_q));
    end
  end

  // A renderer port that asks for a bank gets it, or its twin does, unless the
  // writer has it. The twin can win with a line behind the ring, which reads no RAM.
  for (genvar cam = 0; cam < CAMS; cam++) begin : g_want_cam
    for (genvar bank = 0; bank < YC_BANKS; bank++) begin : g_want
      assert property (@(posedge clk) disable iff (!rst_n)
          yc_ram_want[cam][bank] && !yc_ram_use[cam][bank][0]
          |-> yc_ram_use[cam][bank][1] || yc_ram_use[cam][bank][2]
          || (sy_arb_gnt[0][cam] && (yc_word_slot[0][cam] < 0))
          || (sy_arb_gnt[1][cam] && (yc_word_slot[1][cam] < 0)))
      else $error("csd_lbuf: renderer lost Y/C bank %0d of camera %0d", bank, cam);
    end
  end

  // Bank copies follow the writer
  for (genvar cam = 0; cam < CAMS; cam++) begin : g_yc_copy
    for (genvar bank = 0; bank < YC_BANKS; bank++) begin : g_bank
      assert property (@(posedge clk) disable iff (!rst_n)
          yc_ram_use[cam][bank][0] |-> yc_wr_en_q && (yc_wr_bank == bank))
      else $error("csd_lbuf: Y/C bank %0d of camera %0d written without the writer", bank, cam);
    end
  end

  for (genvar cam = 0; cam < CAMS; cam++) begin : g_yc_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        yc_wr_en_q |-> yc_ram_use[cam][yc_wr_bank][0]
        && (yc_ram_addr[cam][yc_wr_bank] == yc_addr_of(
        int'(yc_wr_slot_q), int'(yc_wr_word_q)
    )))
    else
      $error(
          "csd_lbuf: Y/C word of slot %0d missed bank %0d of camera %0d",
          yc_wr_slot_q,
          yc_wr_bank,
          cam
      );
    for (genvar eye = 0; eye < EYES; eye++) begin : g_word
      assert property (@(posedge clk) disable iff (!rst_n)
          sy_arb_gnt[eye][cam] && (yc_word_slot[eye][cam] >= 0)
          |-> yc_ram_use[cam][yc_word_slot[eye][cam]%YC_BANKS][eye+1]
          && (yc_ram_addr[cam][yc_word_slot[eye][cam]%YC_BANKS]
              == yc_addr_of(
          yc_word_slot[eye][cam], int'(sy_arb_addr[eye][cam].word)
      )))
      else
        $error(
            "csd_lbuf: word of eye %0d camera %0d missed the bank of slot %0d",
            eye,
            cam,
            yc_word_slot[eye][cam]
        );
    end
    for (genvar row = 0; row < 5; row++) begin : g_tile
      assert property (@(posedge clk) disable iff (!rst_n)
          lm_arb_gnt && (yc_tile_slot[row] >= 0)
          |-> yc_ram_use[cam][yc_tile_slot[row]%YC_BANKS][3]
          && (yc_ram_addr[cam][yc_tile_slot[row]%YC_BANKS] == yc_addr_of(
          yc_tile_slot[row], (cam == 0) ? int'(lm_arb_addr.word_l) : int'(lm_arb_addr.word_r)
      )))
      else
        $error(
            "csd_lbuf: luma tile row %0d of camera %0d missed the bank of slot %0d",
            row,
            cam,
            yc_tile_slot[row]
        );
    end
  end

  // Decimated write buffer
  // The model counts the words owed to the RAMs apart from the buffer.
  localparam int unsigned DEC_WORD_CYCLES = 2 * WORD_PIX;
  localparam int unsigned DEC_WAIT_MAX = DEC_WORD_CYCLES - 2;

  logic [CAMS-1:0][DEC_BANKS-1:0] dec_writes;
  logic [1:0] dec_owed_q;
  logic [4:0] dec_owed_age_q;
  logic [1:0] dec_owed_next;
  logic [$clog2(DEC_LINES)-1:0] dec_owed_slot_q;
  logic [$clog2(DEC_LINES)-1:0] dec_write_slot;

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int bank = 0; bank < DEC_BANKS; bank++) begin
        dec_writes[cam][bank] = dec_ram_use[cam][bank][0];
      end
    end
  end

  assign dec_owed_next = dec_owed_q + 2'(dec_wr_en_q) - 2'(|dec_writes[0]);

  always_ff @(posedge clk) begin
    if (dec_wr_en_q) begin
      dec_owed_slot_q <= dec_wr_slot_q;
    end
  end

  assign dec_write_slot = (dec_owed_q != '0) ? dec_owed_slot_q : dec_wr_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_owed_q <= '0;
      dec_owed_age_q <= '0;
    end else begin
      dec_owed_q <= dec_owed_next;
      dec_owed_age_q <= (dec_owed_next == '0) ? '0 : dec_owed_age_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_wr_en_q |=> !dec_wr_en_q [* DEC_WORD_CYCLES - 1])
  else $error("csd_lbuf: decimated words closer than %0d cycles", DEC_WORD_CYCLES);
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_wr_en_q && dec_pend_valid))
  else $error("csd_lbuf: decimated word arrived with the write buffer full");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      dec_writes[0]
  ) && $onehot0(
      dec_writes[1]
  ) && (dec_writes[0] == dec_writes[1]))
  else $error("csd_lbuf: decimated words not written once, to one bank of each camera");
  assert property (@(posedge clk) disable iff (!rst_n)
      (|dec_writes[0]) |-> dec_store_valid && dec_writes[0][int'(dec_write_slot)%DEC_BANKS])
  else $error("csd_lbuf: decimated word of slot %0d written to the wrong bank", dec_write_slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_owed_q <= 2'd1) && (dec_owed_q == 2'(dec_pend_valid)))
  else $error("csd_lbuf: decimated write lost or doubled (%0d words owed)", dec_owed_q);
  assert property (@(posedge clk) disable iff (!rst_n) dec_owed_age_q <= 5'(DEC_WAIT_MAX + 1))
  else $error("csd_lbuf: decimated word buffered for %0d cycles", dec_owed_age_q);
  assert property (@(posedge clk) disable iff (!rst_n) dec_pend_force |-> (|dec_writes[0]))
  else $error("csd_lbuf: due decimated word not written");

  // Decimated tile refusals
  function automatic logic dec_on_tile(input logic [$clog2(DEC_LINES)-1:0] slot,
                                       input logic [LSEQ_W-1:0] seq0);
    logic [$clog2(DEC_LINES)-1:0] row;
    row = slot - seq0[$clog2(DEC_LINES)-1:0];
    return row < 8;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      gm_arb_gnt && dec_store_valid
      |-> !dec_on_tile(
      dec_store_slot, gm_arb_addr.seq0
  ))
  else $error("csd_lbuf: decimated tile granted on a line with a word still to be written");
  assert property (@(posedge clk) disable iff (!rst_n)
      gm_arb_req && !gm_arb_gnt
      |-> dec_store_valid && (dec_pend_force || dec_on_tile(
      dec_store_slot, gm_arb_addr.seq0
  )))
  else $error("csd_lbuf: decimated tile refused without a reason");

  for (genvar bank = 0; bank < 2; bank++) begin : g_win
    assert property (@(posedge clk) disable iff (!rst_n) !(win_rd[bank] && win_wr[bank]))
    else $error("csd_lbuf: window bank %0d read and written in one cycle", bank);
  end

  // Metadata FIFO losses counted
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid_s1 && meta_full && !meta_pop |-> meta_drop)
  else $error("csd_lbuf: metadata push into a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) meta_drop |-> ##[1:3] lbuf_csr_evt.overrun)
  else $error("csd_lbuf: dropped metadata not counted");
  assert property (@(posedge clk) disable iff (!rst_n)
      synth_lbuf_meta_pop |-> lbuf_synth_meta_valid)
  else $error("csd_lbuf: metadata popped while empty");

  // Pixel pair order
  logic [    XW-1:0] next_x_q;
  logic [LSEQ_W-1:0] next_seq_q;
  logic [   DXW-1:0] next_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_x_q   <= '0;
      next_seq_q <= '0;
      next_col_q <= '0;
    end else begin
      if (in_lbuf_pix_valid) begin
        next_x_q <= in_lbuf_pix.eol ? '0 : in_lbuf_pix.x + 1'b1;
      end
      if (lbuf_all_line_valid) begin
        next_seq_q <= lbuf_all_line.seq + 1'b1;
      end
      if (lbuf_interest_col_valid) begin
        next_col_q <= lbuf_interest_col.eol ? '0 : lbuf_interest_col.x + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      in_lbuf_pix_valid |-> in_lbuf_pix.x == next_x_q)
  else $error("csd_lbuf: pixel pair out of order");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_lbuf_pix_valid && in_lbuf_pix.eol
      |-> in_lbuf_pix.x == csr_all_params[in_lbuf_pix.pset].width - 1'b1)
  else $error("csd_lbuf: line does not end at W - 1");
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_all_line_valid |-> lbuf_all_line.seq == next_seq_q)
  else $error("csd_lbuf: line sequence number skipped");
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_interest_col_valid |-> lbuf_interest_col.x == next_col_q)
  else $error("csd_lbuf: interest column out of order");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind csd_lbuf csd_lbuf_chk #(
    .LUMA_ONLY(LUMA_ONLY),
    .YC_SLOTS (YC_SLOTS),
    .YC_BANKS (YC_BANKS),
    .YC_RAM_AW(YC_RAM_AW)
) u_csd_lbuf_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_all_params         (csr_all_params),
    .in_lbuf_pix_valid      (in_lbuf_pix_valid),
    .in_lbuf_pix            (in_lbuf_pix),
    .lbuf_all_line_valid    (lbuf_all_line_valid),
    .lbuf_all_line          (lbuf_all_line),
    .lbuf_interest_col_valid(lbuf_interest_col_valid),
    .lbuf_interest_col      (lbuf_interest_col),
    .gmatch_lbuf_tile_req   (gmatch_lbuf_tile_req),
    .gmatch_lbuf_tile_addr  (gmatch_lbuf_tile_addr),
    .gmatch_lbuf_hold       (gmatch_lbuf_hold),
    .lbuf_gmatch_tile_gnt   (lbuf_gmatch_tile_gnt),
    .lbuf_gmatch_tile_rvalid(lbuf_gmatch_tile_rvalid),
    .lmatch_lbuf_tile_req   (lmatch_lbuf_tile_req),
    .lmatch_lbuf_tile_addr  (lmatch_lbuf_tile_addr),
    .lmatch_lbuf_hold       (lmatch_lbuf_hold),
    .lbuf_lmatch_tile_gnt   (lbuf_lmatch_tile_gnt),
    .lbuf_lmatch_tile_rvalid(lbuf_lmatch_tile_rvalid),
    .synth_lbuf_rd_req      (synth_lbuf_rd_req),
    .synth_lbuf_rd_addr     (synth_lbuf_rd_addr),
    .synth_lbuf_hold        (synth_lbuf_hold),
    .lbuf_synth_rd_gnt      (lbuf_synth_rd_gnt),
    .lbuf_synth_rd_rvalid   (lbuf_synth_rd_rvalid),
    .lbuf_synth_meta_valid  (lbuf_synth_meta_valid),
    .synth_lbuf_meta_pop    (synth_lbuf_meta_pop),
    .lbuf_csr_evt           (lbuf_csr_evt),
    .wr_seq_q               (wr_seq_q),
    .wr_slot_q              (wr_slot_q),
    .yc_ram_use             (yc_ram_use),
    .yc_ram_addr            (yc_ram_addr),
    .yc_ram_want            (yc_ram_want),
    .dec_ram_use            (dec_ram_use),
    .dec_store_valid        (dec_store_valid),
    .dec_store_slot         (dec_store_slot),
    .dec_pend_valid         (dec_pend_valid),
    .dec_pend_force         (dec_pend_force),
    .yc_wr_en_q             (yc_wr_en_q),
    .yc_wr_slot_q           (yc_wr_slot_q),
    .yc_wr_word_q           (yc_wr_word_q),
    .dec_wr_en_q            (dec_wr_en_q),
    .dec_wr_slot_q          (dec_wr_slot_q),
    .win_rd                 (win_rd),
    .win_wr                 (win_wr),
    .meta_valid_s1          (meta_valid_s1),
    .meta_full              (meta_full),
    .meta_pop               (meta_pop),
    .meta_drop              (meta_drop),
    .gm_arb_req             (u_dec.tile_req),
    .gm_arb_addr            (u_dec.tile_at),
    .gm_arb_gnt             (u_dec.tile_gnt),
    .lm_arb_req             (u_yc.tile_req),
    .lm_arb_addr            (u_yc.tile_addr),
    .lm_arb_gnt             (u_yc.tile_gnt),
    .sy_arb_req             (u_yc.word_req),
    .sy_arb_addr            (u_yc.word_addr),
    .sy_arb_gnt             (u_yc.word_gnt)
);
