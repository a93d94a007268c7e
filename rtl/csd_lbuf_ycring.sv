// Y/C line ring of both cameras, with the luma tile port and the renderer word ports.
// Every line of every camera has its own single-port RAM, and every RAM keeps the low
// sequence bits of the line it holds as a tag, so a read finds its RAM by comparing
// tags. The grants never wait for that lookup: they compare the requested sequence
// numbers with each other and with the line of the word being written. The writer
// always gets its RAM, the renderer ports come next (alternating when both eyes want
// one line), and a luma tile is granted only when none of its five lines is taken.
// With LUMA_ONLY the RAMs hold 8-bit luma only and the renderer ports are closed.

module csd_lbuf_ycring
  import csd_pkg::*;
#(
    parameter  bit          LUMA_ONLY = 1'b0,
    parameter  int unsigned LINES     = YC_LINES,
    localparam int unsigned SLOT_W    = $clog2(LINES),
    localparam int unsigned TAG_W     = SLOT_W + 1,
    localparam int unsigned RAM_AW    = $clog2(YC_WORDS_MAX),
    localparam int unsigned TILE_ROWS = 5,
    localparam int unsigned USERS     = 4
) (
    input logic clk,
    input logic rst_n,

    // Line being written, and its end, after which the next line takes the next slot
    input logic [ TAG_W-1:0] head_seq,
    input logic [SLOT_W-1:0] head_slot,
    input logic              head_adv,

    // Word write, with the line it belongs to
    input logic                     wr_en,
    input logic        [SLOT_W-1:0] wr_slot,
    input logic        [ TAG_W-1:0] wr_seq,
    input logic        [RAM_AW-1:0] wr_word,
    input csd_ycword_t [  CAMS-1:0] wr_data,

    // Luma tiles
    input  logic            lmatch_lbuf_tile_req,
    input  csd_ltile_addr_t lmatch_lbuf_tile_addr,
    output logic            lbuf_lmatch_tile_gnt,
    output logic            lbuf_lmatch_tile_rvalid,
    output csd_ltile_t      lbuf_lmatch_tile,

    // Renderer words
    input  logic           [EYES-1:0][CAMS-1:0] synth_lbuf_rd_req,
    input  csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] synth_lbuf_rd_addr,
    output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_gnt,
    output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_rvalid,
    output csd_ycword_t    [EYES-1:0][CAMS-1:0] lbuf_synth_rd_data,

    // Clients on each RAM: writer, eye 0, eye 1, luma tile
    output logic [CAMS-1:0][LINES-1:0][USERS-1:0] ram_use,

    // RAMs that a renderer port asks for
    output logic [CAMS-1:0][LINES-1:0] ram_want
);

  localparam int unsigned PIX_BITS = LUMA_ONLY ? LUMA_W : YC_W;
  localparam int unsigned WORD_W = WORD_PIX * PIX_BITS;
  localparam logic [TAG_W-1:0] ROWS_T = TAG_W'(TILE_ROWS);

  // Line tags. After reset line 0 is the head in slot 0 and slot s holds line
  // s - LINES, so the ring starts full of lines before 0, as the holds assume.
  logic [TAG_W-1:0] tag_q[LINES];
  logic [SLOT_W-1:0] next_slot;

  assign next_slot = (head_slot == SLOT_W'(LINES - 1)) ? '0 : head_slot + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < LINES; slot++) begin
        tag_q[slot] <= (slot == 0) ? '0 : TAG_W'(slot - int'(LINES));
      end
    end else if (head_adv) begin
      tag_q[next_slot] <= head_seq + 1'b1;
    end
  end

  // Grants. Two reads of one line, or a read of the line being written, meet on
  // one RAM; for lines inside the ring the low TAG_W bits of the sequence numbers
  // tell, because the ring is at most half of 2^TAG_W lines long.
  logic [TAG_W-1:0] tile_seq0;
  logic [EYES-1:0][CAMS-1:0][TAG_W-1:0] word_seq;
  logic [EYES-1:0][CAMS-1:0] word_gnt;
  logic tile_blocked;
  logic tile_gnt;

  assign tile_seq0 = lmatch_lbuf_tile_addr.seq0[TAG_W-1:0];

  always_comb begin
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        word_seq[eye][cam] = synth_lbuf_rd_addr[eye][cam].seq[TAG_W-1:0];
      end
    end
  end

  // A line lies in the tile when it is 0 to 4 lines after the tile's first line
  function automatic logic in_tile(input logic [TAG_W-1:0] seq, input logic [TAG_W-1:0] seq0);
    logic [TAG_W-1:0] row;
    row = seq - seq0;
    return row < ROWS_T;
  endfunction

  if (LUMA_ONLY) begin : g_no_words
    assign word_gnt = '0;
    assign tile_blocked = wr_en && in_tile(wr_seq, tile_seq0);
  end else begin : g_words
    logic [CAMS-1:0] turn_q;
    logic [CAMS-1:0] eyes_meet;
    logic [EYES-1:0][CAMS-1:0] word_blocked;

    always_comb begin
      for (int cam = 0; cam < CAMS; cam++) begin
        for (int eye = 0; eye < EYES; eye++) begin
          word_blocked[eye][cam] = wr_en && (word_seq[eye][cam] == wr_seq);
        end
        eyes_meet[cam] = synth_lbuf_rd_req[0][cam] && synth_lbuf_rd_req[1][cam]
            && (word_seq[0][cam] == word_seq[1][cam]);
        for (int eye = 0; eye < EYES; eye++) begin
          word_gnt[eye][cam] = synth_lbuf_rd_req[eye][cam] && !word_blocked[eye][cam]
              && !(eyes_meet[cam] && (turn_q[cam] != 1'(eye)));
        end
      end
    end

    // The eye that won a meeting waits for the other one next time
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_q <= '0;
      end else begin
        for (int cam = 0; cam < CAMS; cam++) begin
          if (eyes_meet[cam] && !word_blocked[0][cam]) begin
            turn_q[cam] <= !turn_q[cam];
          end
        end
      end
    end

    always_comb begin
      tile_blocked = wr_en && in_tile(wr_seq, tile_seq0);
      for (int eye = 0; eye < EYES; eye++) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          if (synth_lbuf_rd_req[eye][cam] && in_tile(word_seq[eye][cam], tile_seq0)) begin
            tile_blocked = 1'b1;
          end
        end
      end
    end
  end

  assign lbuf_synth_rd_gnt = word_gnt;
  assign tile_gnt = lmatch_lbuf_tile_req && !tile_blocked;
  assign lbuf_lmatch_tile_gnt = tile_gnt;

  // RAM lookup by tag. A line outside the ring matches no tag and reads no RAM.
  logic [LINES-1:0] tile_hit;
  logic [LINES-1:0][2:0] tile_row_of;
  logic [TILE_ROWS-1:0] tile_ok;
  logic [TILE_ROWS-1:0][SLOT_W-1:0] tile_slot;
  logic [EYES-1:0][CAMS-1:0][LINES-1:0] word_hit;
  logic [EYES-1:0][CAMS-1:0] word_ok;
  logic [EYES-1:0][CAMS-1:0][SLOT_W-1:0] word_slot;

  always_comb begin
    logic [TAG_W-1:0] row;
    for (int slot = 0; slot < LINES; slot++) begin
      row = tag_q[slot] - tile_seq0;
      tile_hit[slot] = row < ROWS_T;
      tile_row_of[slot] = row[2:0];
    end
    for (int trow = 0; trow < TILE_ROWS; trow++) begin
      tile_ok[trow]   = 1'b0;
      tile_slot[trow] = '0;
      for (int slot = 0; slot < LINES; slot++) begin
        if (tile_hit[slot] && (tile_row_of[slot] == 3'(trow))) begin
          tile_ok[trow]   = 1'b1;
          tile_slot[trow] = tile_slot[trow] | SLOT_W'(slot);
        end
      end
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        word_ok[eye][cam]   = 1'b0;
        word_slot[eye][cam] = '0;
        for (int slot = 0; slot < LINES; slot++) begin
          word_hit[eye][cam][slot] = !LUMA_ONLY && (tag_q[slot] == word_seq[eye][cam]);
          if (word_hit[eye][cam][slot]) begin
            word_ok[eye][cam]   = 1'b1;
            word_slot[eye][cam] = word_slot[eye][cam] | SLOT_W'(slot);
          end
        end
      end
    end
  end

  // RAM ports
  logic [CAMS-1:0][LINES-1:0] ram_en;
  logic [CAMS-1:0][LINES-1:0] ram_we;
  logic [CAMS-1:0][LINES-1:0][RAM_AW-1:0] ram_addr;
  logic [CAMS-1:0][WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata[CAMS][LINES];
  logic [CAMS-1:0][RAM_AW-1:0] tile_word;

  assign tile_word[0] = lmatch_lbuf_tile_addr.word_l[RAM_AW-1:0];
  assign tile_word[1] = lmatch_lbuf_tile_addr.word_r[RAM_AW-1:0];

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int pix = 0; pix < WORD_PIX; pix++) begin
        if (LUMA_ONLY) begin
          ram_wdata[cam][pix*PIX_BITS+:PIX_BITS] = PIX_BITS'(wr_data[cam][pix].y[PIX_W-1-:LUMA_W]);
        end else begin
          ram_wdata[cam][pix*PIX_BITS+:PIX_BITS] = PIX_BITS'(wr_data[cam][pix]);
        end
      end
    end
  end

  always_comb begin
    logic use_wr;
    logic use_tile;
    logic [EYES-1:0] use_eye;
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int slot = 0; slot < LINES; slot++) begin
        use_wr   = wr_en && (wr_slot == SLOT_W'(slot));
        use_tile = tile_gnt && tile_hit[slot];
        ram_want[cam][slot] = 1'b0;
        for (int eye = 0; eye < EYES; eye++) begin
          use_eye[eye] = word_gnt[eye][cam] && word_hit[eye][cam][slot];
          if (synth_lbuf_rd_req[eye][cam] && word_hit[eye][cam][slot]) begin
            ram_want[cam][slot] = 1'b1;
          end
        end
        ram_use[cam][slot] = {use_tile, use_eye[1], use_eye[0], use_wr};
        ram_en[cam][slot]  = use_wr || use_tile || (|use_eye);
        ram_we[cam][slot]  = use_wr;
        if (use_wr) begin
          ram_addr[cam][slot] = wr_word;
        end else if (use_eye[0]) begin
          ram_addr[cam][slot] = synth_lbuf_rd_addr[0][cam].word[RAM_AW-1:0];
        end else if (use_eye[1]) begin
          ram_addr[cam][slot] = synth_lbuf_rd_addr[1][cam].word[RAM_AW-1:0];
        end else begin
          ram_addr[cam][slot] = tile_word[cam];
        end
      end
    end
  end

  for (genvar cam = 0; cam < CAMS; cam++) begin : g_cam
    for (genvar slot = 0; slot < LINES; slot++) begin : g_line
      csd_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(YC_WORDS_MAX)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ram_en[cam][slot]),
          .ram_we   (ram_we[cam][slot]),
          .ram_addr (ram_addr[cam][slot]),
          .ram_wdata(ram_wdata[cam]),
          .ram_rdata(ram_rdata[cam][slot])
      );
    end
  end

  // Read routing, one cycle behind the grant
  logic tile_gnt_s1;
  logic [TILE_ROWS-1:0] tile_ok_s1;
  logic [TILE_ROWS-1:0][SLOT_W-1:0] tile_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_gnt_s1 <= 1'b0;
    end else begin
      tile_gnt_s1 <= tile_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_gnt) begin
      tile_ok_s1   <= tile_ok;
      tile_slot_s1 <= tile_slot;
    end
  end

  // Tile data select
  logic [CAMS-1:0][TILE_ROWS-1:0][WORD_W-1:0] tile_word_s1;
  csd_ltile_t tile_luma_s1;

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int trow = 0; trow < TILE_ROWS; trow++) begin
        tile_word_s1[cam][trow] = '0;
        for (int slot = 0; slot < LINES; slot++) begin
          if (tile_ok_s1[trow] && (tile_slot_s1[trow] == SLOT_W'(slot))) begin
            tile_word_s1[cam][trow] = tile_word_s1[cam][trow] | ram_rdata[cam][slot];
          end
        end
        for (int pix = 0; pix < WORD_PIX; pix++) begin
          if (LUMA_ONLY) begin
            tile_luma_s1[cam][trow][pix] = tile_word_s1[cam][trow][pix*PIX_BITS+:LUMA_W];
          end else begin
            tile_luma_s1[cam][trow][pix] = tile_word_s1[cam][trow][pix*PIX_BITS+PIX_W-LUMA_W+:LUMA_W];
          end
        end
      end
    end
  end

  // Tile output register
  logic       tile_rvalid_s2;
  csd_ltile_t tile_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_rvalid_s2 <= 1'b0;
    end else begin
      tile_rvalid_s2 <= tile_gnt_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_gnt_s1) begin
      tile_s2 <= tile_luma_s1;
    end
  end

  assign lbuf_lmatch_tile_rvalid = tile_rvalid_s2;
  assign lbuf_lmatch_tile = tile_s2;

  // Renderer words
  if (LUMA_ONLY) begin : g_no_word_data
    // Closed ports: no grant, so no data either
    logic unused_words;
    assign unused_words = ^{synth_lbuf_rd_addr, word_ok, word_slot};
    assign lbuf_synth_rd_rvalid = '0;
    assign lbuf_synth_rd_data = '0;
  end else begin : g_word_data
    logic [EYES-1:0][CAMS-1:0] word_gnt_s1;
    logic [EYES-1:0][CAMS-1:0] word_ok_s1;
    logic [EYES-1:0][CAMS-1:0][SLOT_W-1:0] word_slot_s1;
    csd_ycword_t [EYES-1:0][CAMS-1:0] word_data_s1;
    logic [EYES-1:0][CAMS-1:0] word_rvalid_s2;
    csd_ycword_t [EYES-1:0][CAMS-1:0] word_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_gnt_s1 <= '0;
        word_rvalid_s2 <= '0;
      end else begin
        word_gnt_s1 <= word_gnt;
        word_rvalid_s2 <= word_gnt_s1;
      end
    end

    always_ff @(posedge clk) begin
      for (int eye = 0; eye < EYES; eye++) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          if (word_gnt[eye][cam]) begin
            word_ok_s1[eye][cam]   <= word_ok[eye][cam];
            word_slot_s1[eye][cam] <= word_slot[eye][cam];
          end
          if (word_gnt_s1[eye][cam]) begin
            word_s2[eye][cam] <= word_data_s1[eye][cam];
          end
        end
      end
    end

    always_comb begin
      for (int eye = 0; eye < EYES; eye++) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          word_data_s1[eye][cam] = '0;
          for (int slot = 0; slot < LINES; slot++) begin
            if (word_ok_s1[eye][cam] && (word_slot_s1[eye][cam] == SLOT_W'(slot))) begin
              word_data_s1[eye][cam] = word_data_s1[eye][cam] | csd_ycword_t'(ram_rdata[cam][slot]);
            end
          end
        end
      end
    end

    assign lbuf_synth_rd_rvalid = word_rvalid_s2;
    assign lbuf_synth_rd_data = word_s2;
  end

endmodule
