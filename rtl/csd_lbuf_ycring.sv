// Y/C line ring of both cameras, with the luma tile port and the renderer word ports
//
// Slot s of a camera lives in bank s mod BANKS at word (s / BANKS) LINE_WORDS + w, and a
// read finds its slot by the low sequence bits that every slot keeps as a tag. The writer
// always gets its bank, the renderer ports come next and a luma tile is granted only when
// none of its five banks is taken. The RAMs and the registers placed with them are in
// csd_lbuf_ycbank, one per camera.

module csd_lbuf_ycring
  import csd_pkg::*;
#(
    parameter  bit          LUMA_ONLY  = 1'b0,
    parameter  int unsigned LINES      = YC_LINES,
    parameter  int unsigned BANKS      = LINES,
    parameter  int unsigned HELD       = LINES,
    localparam int unsigned SLOT_W     = $clog2(LINES),
    localparam int unsigned TAG_W      = SLOT_W + 1,
    localparam int unsigned GROUPS     = LINES / BANKS,
    localparam int unsigned BANK_W     = $clog2(BANKS),
    localparam int unsigned WORD_AW    = $clog2(YC_WORDS_MAX),
    localparam int unsigned LINE_WORDS = (GROUPS > 1) ? 2 ** WORD_AW : YC_WORDS_MAX,
    localparam int unsigned RAM_DEPTH  = GROUPS * LINE_WORDS,
    localparam int unsigned RAM_AW     = $clog2(RAM_DEPTH),
    localparam int unsigned TILE_ROWS  = 5,
    localparam int unsigned USERS      = 4
) (
    input logic clk,
    input logic rst_n,

    // Line being written
    input logic [ TAG_W-1:0] head_seq,
    input logic [SLOT_W-1:0] head_slot,
    input logic              head_adv,

    // Word write of this cycle
    input logic             wr_en,
    input logic [TAG_W-1:0] wr_seq,

    // Word write of the next cycle
    input logic                      wr_next_en,
    input logic        [ SLOT_W-1:0] wr_next_slot,
    input logic        [WORD_AW-1:0] wr_next_word,
    input csd_ycword_t [   CAMS-1:0] wr_next_data,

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
    output logic           [EYES-1:0][CAMS-1:0] lbuf_synth_rd_miss,

    // Bank clients (writer, eye 0, eye 1, tile)
    output logic [CAMS-1:0][BANKS-1:0][ USERS-1:0] ram_use,
    output logic [CAMS-1:0][BANKS-1:0][RAM_AW-1:0] ram_addr,

    // Renderer bank requests
    output logic [CAMS-1:0][BANKS-1:0] ram_want
);

  localparam int unsigned PIX_BITS = LUMA_ONLY ? LUMA_W : YC_W;
  localparam int unsigned WORD_W = WORD_PIX * PIX_BITS;

  // Banks shared by several lines keep registers of their own (csd_lbuf_ycbank). A ring
  // with a RAM per line has too many banks for that, and keeps its output registers.
  localparam bit LOCAL = BANKS < LINES;
  localparam logic [TAG_W-1:0] ROWS_T = TAG_W'(TILE_ROWS);
  localparam logic [TAG_W-1:0] HELD_T = TAG_W'(HELD);

  // Bank and first word of each slot
  function automatic logic [BANK_W-1:0] bank_of(input int slot);
    return BANK_W'(slot % int'(BANKS));
  endfunction

  function automatic logic [RAM_AW-1:0] base_of(input int slot);
    return RAM_AW'((slot / int'(BANKS)) * int'(LINE_WORDS));
  endfunction

  // Line tags
  // After reset line 0 is the head in slot 0 and slot s holds line s - LINES, so the
  // ring starts full of lines before 0, as the holds assume.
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

  // Slots inside the ring
  // With more slots than the ring's HELD lines, the lines just behind the ring are
  // still in their slots. We drop them here, so that a read after an overrun returns
  // zeros at every build size.
  logic [LINES-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < LINES; slot++) begin
        live_q[slot] <= (slot == 0) || (LINES - slot < HELD);
      end
    end else if (head_adv) begin
      for (int slot = 0; slot < LINES; slot++) begin
        if (SLOT_W'(slot) == next_slot) begin
          live_q[slot] <= 1'b1;
        end else begin
          live_q[slot] <= TAG_W'(head_seq + 1'b1 - tag_q[slot]) < HELD_T;
        end
      end
    end
  end

  // Request registers
  // Every port takes a request into a register of its own when the arbiter below
  // refuses it, so the grants at the ports are registered.
  logic tile_req;
  csd_ltile_addr_t tile_addr;
  logic tile_gnt;
  logic [EYES-1:0][CAMS-1:0] word_req;
  csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] word_addr;
  logic [EYES-1:0][CAMS-1:0] word_gnt;

  csd_lbuf_skid #(
      .ADDR_W($bits(csd_ltile_addr_t))
  ) u_tile_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_req (lmatch_lbuf_tile_req),
      .port_addr(lmatch_lbuf_tile_addr),
      .port_gnt (lbuf_lmatch_tile_gnt),
      .arb_req  (tile_req),
      .arb_addr (tile_addr),
      .arb_gnt  (tile_gnt)
  );

  if (LUMA_ONLY) begin : g_no_word_skid
    logic unused_word_ports;
    assign unused_word_ports = ^{synth_lbuf_rd_req, synth_lbuf_rd_addr};
    assign word_req = '0;
    assign word_addr = '0;
    assign lbuf_synth_rd_gnt = '0;
  end else begin : g_word_skid
    for (genvar eye = 0; eye < EYES; eye++) begin : g_eye
      for (genvar cam = 0; cam < CAMS; cam++) begin : g_cam
        csd_lbuf_skid #(
            .ADDR_W($bits(csd_ycrd_addr_t))
        ) u_word_skid (
            .clk      (clk),
            .rst_n    (rst_n),
            .port_req (synth_lbuf_rd_req[eye][cam]),
            .port_addr(synth_lbuf_rd_addr[eye][cam]),
            .port_gnt (lbuf_synth_rd_gnt[eye][cam]),
            .arb_req  (word_req[eye][cam]),
            .arb_addr (word_addr[eye][cam]),
            .arb_gnt  (word_gnt[eye][cam])
        );
      end
    end
  end

  // Grants
  // Consecutive lines take consecutive slots, so two lines of the ring share a
  // bank exactly when they lie a multiple of BANKS apart. The low TAG_W bits of
  // the sequence numbers tell, because the ring is at most half of 2^TAG_W lines
  // long. A line outside the ring reads no RAM, so a wrong answer for it only
  // costs a grant.
  logic [TAG_W-1:0] tile_seq0;
  logic [EYES-1:0][CAMS-1:0][TAG_W-1:0] word_seq;
  logic tile_blocked;

  assign tile_seq0 = tile_addr.seq0[TAG_W-1:0];

  always_comb begin
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        word_seq[eye][cam] = word_addr[eye][cam].seq[TAG_W-1:0];
      end
    end
  end

  function automatic logic same_bank(input logic [TAG_W-1:0] seq_a, input logic [TAG_W-1:0] seq_b);
    logic [TAG_W-1:0] apart;
    logic             hit;
    apart = seq_a - seq_b;
    hit   = (seq_a == seq_b);
    for (int group = 1; group < int'(GROUPS); group++) begin
      if ((apart == TAG_W'(group * int'(BANKS))) || (apart == TAG_W'(-group * int'(BANKS)))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // A line meets a tile when it shares a bank with one of the tile's five lines.
  // With no more banks than tile rows every line of the ring does, so the compare is
  // left out to keep it off the grant path.
  function automatic logic on_tile(input logic [TAG_W-1:0] seq, input logic [TAG_W-1:0] seq0);
    logic [TAG_W-1:0] apart;
    logic             hit;
    apart = seq - seq0;
    hit   = (BANKS <= TILE_ROWS) || (apart < ROWS_T);
    for (int group = 1; group < int'(GROUPS); group++) begin
      for (int row = 0; row < TILE_ROWS; row++) begin
        if ((apart == TAG_W'(group * int'(BANKS) + row))
            || (apart == TAG_W'(row - group * int'(BANKS)))) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  if (LUMA_ONLY) begin : g_no_words
    assign word_gnt = '0;
    assign tile_blocked = wr_en && on_tile(wr_seq, tile_seq0);
  end else begin : g_words
    logic [CAMS-1:0] turn_q;
    logic [CAMS-1:0] eyes_meet;
    logic [EYES-1:0][CAMS-1:0] word_blocked;

    always_comb begin
      for (int cam = 0; cam < CAMS; cam++) begin
        for (int eye = 0; eye < EYES; eye++) begin
          word_blocked[eye][cam] = wr_en && same_bank(word_seq[eye][cam], wr_seq);
        end
        eyes_meet[cam] = word_req[0][cam] && word_req[1][cam] &&
            same_bank(word_seq[0][cam], word_seq[1][cam]);
        for (int eye = 0; eye < EYES; eye++) begin
          word_gnt[eye][cam] = word_req[eye][cam] && !word_blocked[eye][cam]
              && !(eyes_meet[cam] && (turn_q[cam] != 1'(eye)));
        end
      end
    end

    // Eye round robin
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
      tile_blocked = wr_en && on_tile(wr_seq, tile_seq0);
      for (int eye = 0; eye < EYES; eye++) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          if (word_req[eye][cam] && on_tile(word_seq[eye][cam], tile_seq0)) begin
            tile_blocked = 1'b1;
          end
        end
      end
    end
  end

  assign tile_gnt = tile_req && !tile_blocked;

  // Slot lookup by tag
  // A line outside the ring matches no live slot, so its select is empty and it
  // reads no RAM.
  logic [LINES-1:0] tile_hit;
  logic [TILE_ROWS-1:0][BANKS-1:0] tile_sel;
  logic [EYES-1:0][CAMS-1:0][LINES-1:0] word_hit;
  logic [EYES-1:0][CAMS-1:0][BANKS-1:0] word_sel;

  always_comb begin
    logic [TAG_W-1:0] row;
    tile_sel = '0;
    for (int slot = 0; slot < LINES; slot++) begin
      row = tag_q[slot] - tile_seq0;
      tile_hit[slot] = live_q[slot] && (row < ROWS_T);
      for (int trow = 0; trow < TILE_ROWS; trow++) begin
        if (tile_hit[slot] && (row[2:0] == 3'(trow))) begin
          tile_sel[trow][bank_of(slot)] = 1'b1;
        end
      end
    end
    word_sel = '0;
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        for (int slot = 0; slot < LINES; slot++) begin
          word_hit[eye][cam][slot] = !LUMA_ONLY && live_q[slot]
              && (tag_q[slot] == word_seq[eye][cam]);
          if (word_hit[eye][cam][slot]) begin
            word_sel[eye][cam][bank_of(slot)] = 1'b1;
          end
        end
      end
    end
  end

  // Next write
  logic [BANKS-1:0] wr_next_bank;
  logic [RAM_AW-1:0] wr_next_base;
  logic [CAMS-1:0][WORD_W-1:0] wr_next_word_data;

  always_comb begin
    wr_next_bank = '0;
    wr_next_base = '0;
    for (int slot = 0; slot < LINES; slot++) begin
      if (wr_next_slot == SLOT_W'(slot)) begin
        wr_next_bank[bank_of(slot)] = 1'b1;
        wr_next_base = wr_next_base | base_of(slot);
      end
    end
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int pix = 0; pix < WORD_PIX; pix++) begin
        if (LUMA_ONLY) begin
          wr_next_word_data[cam][pix*PIX_BITS+:PIX_BITS] =
              PIX_BITS'(wr_next_data[cam][pix].y[PIX_W-1-:LUMA_W]);
        end else begin
          wr_next_word_data[cam][pix*PIX_BITS+:PIX_BITS] = PIX_BITS'(wr_next_data[cam][pix]);
        end
      end
    end
  end

  // Reads per bank
  logic [CAMS-1:0][BANKS-1:0][2:0] rd_use;
  logic [CAMS-1:0][BANKS-1:0] rd_en;
  logic [CAMS-1:0][BANKS-1:0][RAM_AW-1:0] rd_addr;
  logic [CAMS-1:0][BANKS-1:0] bank_wr;
  logic [CAMS-1:0][BANKS-1:0][RAM_AW-1:0] bank_addr;
  logic [CAMS-1:0][WORD_AW-1:0] tile_word;

  assign tile_word[0] = tile_addr.word_l[WORD_AW-1:0];
  assign tile_word[1] = tile_addr.word_r[WORD_AW-1:0];

  always_comb begin
    logic use_tile;
    logic [EYES-1:0] use_eye;
    logic [RAM_AW-1:0] tile_base;
    logic [EYES-1:0][RAM_AW-1:0] eye_base;
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        use_tile = 1'b0;
        use_eye = '0;
        tile_base = '0;
        eye_base = '0;
        ram_want[cam][bank] = 1'b0;
        for (int slot = bank; slot < LINES; slot += BANKS) begin
          if (tile_hit[slot]) begin
            use_tile  = tile_gnt;
            tile_base = tile_base | base_of(slot);
          end
          for (int eye = 0; eye < EYES; eye++) begin
            if (word_hit[eye][cam][slot]) begin
              use_eye[eye]  = word_gnt[eye][cam];
              eye_base[eye] = base_of(slot);
              if (word_req[eye][cam]) begin
                ram_want[cam][bank] = 1'b1;
              end
            end
          end
        end
        rd_use[cam][bank] = {use_tile, use_eye};
        rd_en[cam][bank]  = use_tile || (|use_eye);
        if (use_eye[0]) begin
          rd_addr[cam][bank] = eye_base[0] | RAM_AW'(word_addr[0][cam].word[WORD_AW-1:0]);
        end else if (use_eye[1]) begin
          rd_addr[cam][bank] = eye_base[1] | RAM_AW'(word_addr[1][cam].word[WORD_AW-1:0]);
        end else begin
          rd_addr[cam][bank] = tile_base | RAM_AW'(tile_word[cam]);
        end
      end
    end
  end

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        ram_use[cam][bank] = {rd_use[cam][bank], bank_wr[cam][bank]};
      end
    end
  end

  assign ram_addr = bank_addr;

  // Grants delayed one cycle
  logic tile_gnt_s1;
  logic [TILE_ROWS-1:0][BANKS-1:0] tile_sel_s1;
  logic tile_rvalid_s2;
  logic [EYES-1:0][CAMS-1:0] word_gnt_s1;
  logic [EYES-1:0][CAMS-1:0][BANKS-1:0] word_sel_s1;
  logic [EYES-1:0][CAMS-1:0] word_rvalid_s2;
  logic [EYES-1:0][CAMS-1:0] word_miss_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_gnt_s1 <= 1'b0;
      tile_rvalid_s2 <= 1'b0;
      word_gnt_s1 <= '0;
      word_rvalid_s2 <= '0;
    end else begin
      tile_gnt_s1 <= tile_gnt;
      tile_rvalid_s2 <= tile_gnt_s1;
      word_gnt_s1 <= word_gnt;
      word_rvalid_s2 <= word_gnt_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_gnt) begin
      tile_sel_s1 <= tile_sel;
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (word_gnt[eye][cam]) begin
          word_sel_s1[eye][cam] <= word_sel[eye][cam];
        end
        if (word_gnt_s1[eye][cam]) begin
          word_miss_s2[eye][cam] <= !(|word_sel_s1[eye][cam]);
        end
      end
    end
  end

  // Bank groups
  // A banked ring takes csd_lbuf_ycbank with its default parameters, because that
  // module is hardened alone and placed once per camera.
  if (LOCAL && ((BANKS != 5) || (WORD_W != WORD_PIX * YC_W)
      || (RAM_DEPTH != (YC_LINES + 4) / 5 * 2 ** WORD_AW))) begin : g_bank_check
    $error("csd_lbuf_ycring: banked ring differs from the defaults of csd_lbuf_ycbank");
  end

  logic [CAMS-1:0][TILE_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] cam_tile;
  logic [CAMS-1:0][EYES-1:0][WORD_W-1:0] cam_words;
  logic [CAMS-1:0][EYES-1:0] cam_word_take;
  logic [CAMS-1:0][EYES-1:0][BANKS-1:0] cam_word_sel;

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int eye = 0; eye < EYES; eye++) begin
        cam_word_take[cam][eye] = word_gnt_s1[eye][cam];
        cam_word_sel[cam][eye]  = word_sel_s1[eye][cam];
      end
    end
  end

  for (genvar cam = 0; cam < CAMS; cam++) begin : g_cam
    if (LOCAL) begin : g_fixed
      csd_lbuf_ycbank u_banks (
          .clk         (clk),
          .rst_n       (rst_n),
          .wr_next_en  (wr_next_en),
          .wr_next_bank(wr_next_bank),
          .wr_next_addr(wr_next_base | RAM_AW'(wr_next_word)),
          .wr_next_data(wr_next_word_data[cam]),
          .rd_en       (rd_en[cam]),
          .rd_addr     (rd_addr[cam]),
          .tile_take   (tile_gnt_s1),
          .tile_sel    (tile_sel_s1),
          .word_take   (cam_word_take[cam]),
          .word_sel    (cam_word_sel[cam]),
          .tile_rows   (cam_tile[cam]),
          .words       (cam_words[cam]),
          .bank_wr     (bank_wr[cam]),
          .bank_addr   (bank_addr[cam])
      );
    end else begin : g_sized
      csd_lbuf_ycbank #(
          .LOCAL    (1'b0),
          .BANKS    (BANKS),
          .RAM_DEPTH(RAM_DEPTH),
          .WORD_W   (WORD_W)
      ) u_banks (
          .clk         (clk),
          .rst_n       (rst_n),
          .wr_next_en  (wr_next_en),
          .wr_next_bank(wr_next_bank),
          .wr_next_addr(wr_next_base | RAM_AW'(wr_next_word)),
          .wr_next_data(wr_next_word_data[cam]),
          .rd_en       (rd_en[cam]),
          .rd_addr     (rd_addr[cam]),
          .tile_take   (tile_gnt_s1),
          .tile_sel    (tile_sel_s1),
          .word_take   (cam_word_take[cam]),
          .word_sel    (cam_word_sel[cam]),
          .tile_rows   (cam_tile[cam]),
          .words       (cam_words[cam]),
          .bank_wr     (bank_wr[cam]),
          .bank_addr   (bank_addr[cam])
      );
    end
  end

  // Read ports
  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      lbuf_lmatch_tile[cam] = cam_tile[cam];
    end
  end

  assign lbuf_lmatch_tile_rvalid = tile_rvalid_s2;

  if (LUMA_ONLY) begin : g_no_word_data
    // Closed ports
    logic unused_words;
    assign unused_words = ^{word_addr, word_sel, word_sel_s1, word_rvalid_s2, word_miss_s2,
                            cam_words};
    assign lbuf_synth_rd_rvalid = '0;
    assign lbuf_synth_rd_data = '0;
    assign lbuf_synth_rd_miss = '0;
  end else begin : g_word_data
    always_comb begin
      for (int eye = 0; eye < EYES; eye++) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          lbuf_synth_rd_data[eye][cam] = csd_ycword_t'(cam_words[cam][eye]);
        end
      end
    end

    // A granted word whose line has left the ring reads no RAM, and the miss
    // tells the renderer that its zeros are not camera data.
    assign lbuf_synth_rd_rvalid = word_rvalid_s2;
    assign lbuf_synth_rd_miss   = word_miss_s2;
  end

endmodule
