// Y/C line ring of both cameras, with the luma tile port and the renderer word ports.
// Every line of every camera has its own single-port RAM. A request maps its sequence
// number to a slot by counting back from the line being written, the writer always gets
// its RAM, the renderer ports come next (alternating when both eyes want one RAM), and a
// luma tile is granted only when all ten RAMs it needs are free.

module csd_lbuf_ycring
  import csd_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(YC_LINES),
    localparam int unsigned RAM_AW = $clog2(YC_WORDS_MAX),
    localparam int unsigned TILE_ROWS = 5,
    localparam int unsigned USERS = 4
) (
    input logic clk,
    input logic rst_n,

    // Line being written
    input logic [SLOT_W-1:0] head_seq,
    input logic [SLOT_W-1:0] head_slot,

    // Word write
    input logic                     wr_en,
    input logic        [SLOT_W-1:0] wr_slot,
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
    output logic [CAMS-1:0][YC_LINES-1:0][USERS-1:0] ram_use,

    // RAMs that a renderer port asks for
    output logic [CAMS-1:0][YC_LINES-1:0] ram_want
);

  localparam int unsigned WORD_W = WORD_PIX * YC_W;
  localparam logic [SLOT_W:0] LINES_EXT = (SLOT_W + 1)'(YC_LINES);

  // Slot of a line, counted back from the line being written. Only the low bits of
  // the sequence numbers take part, which is exact for every line inside the ring.
  // A line a ring length or more back has been overwritten and reads no RAM.
  function automatic logic [SLOT_W:0] slot_of(input logic [SLOT_W-1:0] seq,
                                              input logic [SLOT_W-1:0] top_seq,
                                              input logic [SLOT_W-1:0] top_slot);
    logic [SLOT_W-1:0] back;
    logic [  SLOT_W:0] direct;
    logic [SLOT_W-1:0] wrapped;
    back = top_seq - seq;
    direct = {1'b0, top_slot} - {1'b0, back};
    wrapped = direct[SLOT_W-1:0] + SLOT_W'(YC_LINES);
    return {back < SLOT_W'(YC_LINES), direct[SLOT_W] ? wrapped : direct[SLOT_W-1:0]};
  endfunction

  // Request decode
  logic [TILE_ROWS-1:0]                         tile_ok;
  logic [TILE_ROWS-1:0][SLOT_W-1:0]             tile_slot;
  logic [     SLOT_W:0]                         tile_base;
  logic [     EYES-1:0][  CAMS-1:0]             word_ok;
  logic [     EYES-1:0][  CAMS-1:0][SLOT_W-1:0] word_slot;

  always_comb begin
    logic [SLOT_W:0] row_sum;
    tile_base = slot_of(lmatch_lbuf_tile_addr.seq0[SLOT_W-1:0], head_seq, head_slot);
    for (int row = 0; row < TILE_ROWS; row++) begin
      row_sum = {1'b0, tile_base[SLOT_W-1:0]} + (SLOT_W + 1)'(row);
      if (row_sum >= LINES_EXT) begin
        row_sum = row_sum - LINES_EXT;
      end
      tile_ok[row]   = tile_base[SLOT_W];
      tile_slot[row] = row_sum[SLOT_W-1:0];
    end
  end

  always_comb begin
    logic [SLOT_W:0] mapped;
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        mapped = slot_of(synth_lbuf_rd_addr[eye][cam].seq[SLOT_W-1:0], head_seq, head_slot);
        word_ok[eye][cam] = mapped[SLOT_W];
        word_slot[eye][cam] = mapped[SLOT_W-1:0];
      end
    end
  end

  // Renderer arbitration
  logic [CAMS-1:0]           turn_q;
  logic [CAMS-1:0]           eyes_meet;
  logic [EYES-1:0][CAMS-1:0] word_blocked;
  logic [EYES-1:0][CAMS-1:0] word_gnt;

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int eye = 0; eye < EYES; eye++) begin
        word_blocked[eye][cam] = wr_en && word_ok[eye][cam] && (word_slot[eye][cam] == wr_slot);
      end
      eyes_meet[cam] = synth_lbuf_rd_req[0][cam] && synth_lbuf_rd_req[1][cam]
          && word_ok[0][cam] && word_ok[1][cam] && (word_slot[0][cam] == word_slot[1][cam]);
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

  assign lbuf_synth_rd_gnt = word_gnt;

  // Luma tile arbitration
  logic tile_blocked;
  logic tile_gnt;

  always_comb begin
    tile_blocked = 1'b0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      if (tile_ok[row]) begin
        if (wr_en && (tile_slot[row] == wr_slot)) begin
          tile_blocked = 1'b1;
        end
        for (int eye = 0; eye < EYES; eye++) begin
          for (int cam = 0; cam < CAMS; cam++) begin
            if (synth_lbuf_rd_req[eye][cam] && word_ok[eye][cam]
                && (word_slot[eye][cam] == tile_slot[row])) begin
              tile_blocked = 1'b1;
            end
          end
        end
      end
    end
  end

  assign tile_gnt = lmatch_lbuf_tile_req && !tile_blocked;
  assign lbuf_lmatch_tile_gnt = tile_gnt;

  // RAM ports
  logic [  CAMS-1:0][YC_LINES-1:0]             ram_en;
  logic [  CAMS-1:0][YC_LINES-1:0]             ram_we;
  logic [  CAMS-1:0][YC_LINES-1:0][RAM_AW-1:0] ram_addr;
  logic [WORD_W-1:0]                           ram_rdata [CAMS][YC_LINES];
  logic [  CAMS-1:0][  RAM_AW-1:0]             tile_word;

  assign tile_word[0] = lmatch_lbuf_tile_addr.word_l[RAM_AW-1:0];
  assign tile_word[1] = lmatch_lbuf_tile_addr.word_r[RAM_AW-1:0];

  always_comb begin
    logic use_wr;
    logic use_tile;
    logic [EYES-1:0] use_eye;
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int slot = 0; slot < YC_LINES; slot++) begin
        use_wr   = wr_en && (wr_slot == SLOT_W'(slot));
        use_tile = 1'b0;
        for (int row = 0; row < TILE_ROWS; row++) begin
          if (tile_gnt && tile_ok[row] && (tile_slot[row] == SLOT_W'(slot))) begin
            use_tile = 1'b1;
          end
        end
        ram_want[cam][slot] = 1'b0;
        for (int eye = 0; eye < EYES; eye++) begin
          use_eye[eye] = word_gnt[eye][cam] && word_ok[eye][cam]
              && (word_slot[eye][cam] == SLOT_W'(slot));
          if (synth_lbuf_rd_req[eye][cam] && word_ok[eye][cam]
              && (word_slot[eye][cam] == SLOT_W'(slot))) begin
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
    for (genvar slot = 0; slot < YC_LINES; slot++) begin : g_line
      csd_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(YC_WORDS_MAX)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ram_en[cam][slot]),
          .ram_we   (ram_we[cam][slot]),
          .ram_addr (ram_addr[cam][slot]),
          .ram_wdata(wr_data[cam]),
          .ram_rdata(ram_rdata[cam][slot])
      );
    end
  end

  // Read routing, one cycle behind the grant
  logic                                         tile_gnt_s1;
  logic [TILE_ROWS-1:0]                         tile_ok_s1;
  logic [TILE_ROWS-1:0][SLOT_W-1:0]             tile_slot_s1;
  logic [     EYES-1:0][  CAMS-1:0]             word_gnt_s1;
  logic [     EYES-1:0][  CAMS-1:0]             word_ok_s1;
  logic [     EYES-1:0][  CAMS-1:0][SLOT_W-1:0] word_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_gnt_s1 <= 1'b0;
      word_gnt_s1 <= '0;
    end else begin
      tile_gnt_s1 <= tile_gnt;
      word_gnt_s1 <= word_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_gnt) begin
      tile_ok_s1   <= tile_ok;
      tile_slot_s1 <= tile_slot;
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (word_gnt[eye][cam]) begin
          word_ok_s1[eye][cam]   <= word_ok[eye][cam];
          word_slot_s1[eye][cam] <= word_slot[eye][cam];
        end
      end
    end
  end

  // Read data select
  csd_ycword_t [CAMS-1:0][TILE_ROWS-1:0] tile_word_s1;
  csd_ltile_t                            tile_luma_s1;
  csd_ycword_t [EYES-1:0][     CAMS-1:0] word_data_s1;

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int row = 0; row < TILE_ROWS; row++) begin
        tile_word_s1[cam][row] = '0;
        for (int slot = 0; slot < YC_LINES; slot++) begin
          if (tile_ok_s1[row] && (tile_slot_s1[row] == SLOT_W'(slot))) begin
            tile_word_s1[cam][row] = tile_word_s1[cam][row] | ram_rdata[cam][slot];
          end
        end
        for (int pix = 0; pix < WORD_PIX; pix++) begin
          tile_luma_s1[cam][row][pix] = tile_word_s1[cam][row][pix].y[PIX_W-1-:LUMA_W];
        end
      end
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        word_data_s1[eye][cam] = '0;
        for (int slot = 0; slot < YC_LINES; slot++) begin
          if (word_ok_s1[eye][cam] && (word_slot_s1[eye][cam] == SLOT_W'(slot))) begin
            word_data_s1[eye][cam] = word_data_s1[eye][cam] | ram_rdata[cam][slot];
          end
        end
      end
    end
  end

  // Output registers
  logic                             tile_rvalid_s2;
  csd_ltile_t                       tile_s2;
  logic        [EYES-1:0][CAMS-1:0] word_rvalid_s2;
  csd_ycword_t [EYES-1:0][CAMS-1:0] word_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_rvalid_s2 <= 1'b0;
      word_rvalid_s2 <= '0;
    end else begin
      tile_rvalid_s2 <= tile_gnt_s1;
      word_rvalid_s2 <= word_gnt_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_gnt_s1) begin
      tile_s2 <= tile_luma_s1;
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (word_gnt_s1[eye][cam]) begin
          word_s2[eye][cam] <= word_data_s1[eye][cam];
        end
      end
    end
  end

  assign lbuf_lmatch_tile_rvalid = tile_rvalid_s2;
  assign lbuf_lmatch_tile = tile_s2;
  assign lbuf_synth_rd_rvalid = word_rvalid_s2;
  assign lbuf_synth_rd_data = word_s2;

endmodule
