// Decimated line ring of both cameras, with the 8-row tile port of the global matcher
//
// The RAMs, the one-word write buffer and the tile rows are in csd_lbuf_decbank, and
// only the grant is made here, from the buffer's registers and the writer's. A tile is
// refused while a word of one of its lines is still to be stored, so it never reads a
// stale word. A word that finds its bank taken by a granted tile waits in the buffer,
// and after WAIT_MAX cycles it takes the bank from the tile, which still leaves it in
// the RAM before the next word can come, 16 cycles after it.

module csd_lbuf_decring
  import csd_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(DEC_LINES),
    localparam int unsigned WORD_AW = $clog2(DEC_LINE_WORDS),
    localparam int unsigned BANK_W = $clog2(DEC_BANKS),
    localparam int unsigned TILE_ROWS = 8,
    localparam int unsigned WORD_W = WORD_PIX * LUMA_W,
    localparam int unsigned WAIT_MAX = 2 * WORD_PIX - 2,
    localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1),
    localparam int unsigned USERS = 2
) (
    input logic clk,
    input logic rst_n,

    // Word write
    input logic                           wr_en,
    input logic [ SLOT_W-1:0]             wr_slot,
    input logic [WORD_AW-1:0]             wr_word,
    input logic [   CAMS-1:0][WORD_W-1:0] wr_data,

    // Decimated tiles
    input  logic            gmatch_lbuf_tile_req,
    input  csd_dtile_addr_t gmatch_lbuf_tile_addr,
    output logic            lbuf_gmatch_tile_gnt,
    output logic            lbuf_gmatch_tile_rvalid,
    output csd_dtile_t      lbuf_gmatch_tile,

    // Bank clients (writer, tile), write buffer
    output logic [  CAMS-1:0][DEC_BANKS-1:0][USERS-1:0] ram_use,
    output logic                                        store_valid,
    output logic [SLOT_W-1:0]                           store_slot,
    output logic                                        pend_valid,
    output logic                                        pend_force
);

  logic                           pend_valid_q;
  logic [SLOT_W-1:0]              pend_slot_q;
  logic [WAIT_W-1:0]              pend_wait_q;
  logic [SLOT_W-1:0]              tile_base;
  logic [SLOT_W-1:0]              store_row;
  logic [BANK_W-1:0]              store_bank_row;
  logic                           tile_on_store;
  logic                           tile_on_store_bank;
  logic                           tile_gnt;
  logic [  CAMS-1:0][WORD_AW-1:0] tile_word;

  // Word to store
  assign store_valid = pend_valid_q || wr_en;
  assign store_slot  = pend_valid_q ? pend_slot_q : wr_slot;
  assign pend_force  = pend_valid_q && (pend_wait_q == WAIT_W'(WAIT_MAX));

  // Request register for a registered grant
  logic            tile_req;
  csd_dtile_addr_t tile_at;

  csd_lbuf_skid #(
      .ADDR_W($bits(csd_dtile_addr_t))
  ) u_tile_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_req (gmatch_lbuf_tile_req),
      .port_addr(gmatch_lbuf_tile_addr),
      .port_gnt (lbuf_gmatch_tile_gnt),
      .arb_req  (tile_req),
      .arb_addr (tile_at),
      .arb_gnt  (tile_gnt)
  );
  assign pend_valid = pend_valid_q;

  // Grant
  // The buffered word is due when it has waited WAIT_MAX cycles, and then a tile that
  // needs its bank is refused too.
  assign tile_base = tile_at.seq0[SLOT_W-1:0];
  assign store_row = store_slot - tile_base;
  assign store_bank_row = store_slot[BANK_W-1:0] - tile_base[BANK_W-1:0];
  assign tile_on_store = store_row < SLOT_W'(TILE_ROWS);
  assign tile_on_store_bank = (DEC_BANKS == TILE_ROWS)
      || (SLOT_W'(store_bank_row) < SLOT_W'(TILE_ROWS));
  assign tile_gnt = tile_req
      && !(store_valid && (tile_on_store || (pend_force && tile_on_store_bank)));
  assign tile_word[0] = tile_at.word_l[WORD_AW-1:0];
  assign tile_word[1] = tile_at.word_r[WORD_AW-1:0];

  csd_lbuf_decbank u_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_en),
      .wr_slot    (wr_slot),
      .wr_word    (wr_word),
      .wr_data    (wr_data),
      .tile_gnt   (tile_gnt),
      .tile_base  (tile_base),
      .tile_word  (tile_word),
      .pend_valid (pend_valid_q),
      .pend_slot  (pend_slot_q),
      .pend_wait  (pend_wait_q),
      .tile_rvalid(lbuf_gmatch_tile_rvalid),
      .tile       (lbuf_gmatch_tile),
      .ram_use    (ram_use)
  );

endmodule
