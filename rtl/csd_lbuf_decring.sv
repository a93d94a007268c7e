// Decimated line ring of both cameras, with the 8-row tile port of the global matcher.
// The ring is a power of two deep, so a line lives in the slot given by the low bits
// of its sequence number. A tile is granted when the writer is not on one of its rows.

module csd_lbuf_decring
  import csd_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(DEC_LINES),
    localparam int unsigned RAM_AW = $clog2(DEC_WORDS_MAX),
    localparam int unsigned TILE_ROWS = 8,
    localparam int unsigned WORD_W = WORD_PIX * LUMA_W,
    localparam int unsigned USERS = 2
) (
    input logic clk,
    input logic rst_n,

    // Word write
    input logic                          wr_en,
    input logic [SLOT_W-1:0]             wr_slot,
    input logic [RAM_AW-1:0]             wr_word,
    input logic [  CAMS-1:0][WORD_W-1:0] wr_data,

    // Decimated tiles
    input  logic            gmatch_lbuf_tile_req,
    input  csd_dtile_addr_t gmatch_lbuf_tile_addr,
    output logic            lbuf_gmatch_tile_gnt,
    output logic            lbuf_gmatch_tile_rvalid,
    output csd_dtile_t      lbuf_gmatch_tile,

    // Clients on each RAM: writer, tile
    output logic [CAMS-1:0][DEC_LINES-1:0][USERS-1:0] ram_use
);

  // Grant
  logic [SLOT_W-1:0] tile_base;
  logic [SLOT_W-1:0] writer_row;
  logic              tile_gnt;

  assign tile_base = gmatch_lbuf_tile_addr.seq0[SLOT_W-1:0];
  assign writer_row = wr_slot - tile_base;
  assign tile_gnt = gmatch_lbuf_tile_req && !(wr_en && (writer_row < SLOT_W'(TILE_ROWS)));
  assign lbuf_gmatch_tile_gnt = tile_gnt;

  // RAM ports
  logic [  CAMS-1:0][DEC_LINES-1:0]             ram_en;
  logic [  CAMS-1:0][DEC_LINES-1:0]             ram_we;
  logic [  CAMS-1:0][DEC_LINES-1:0][RAM_AW-1:0] ram_addr;
  logic [WORD_W-1:0]                            ram_rdata [CAMS][DEC_LINES];
  logic [  CAMS-1:0][   RAM_AW-1:0]             tile_word;

  assign tile_word[0] = gmatch_lbuf_tile_addr.word_l[RAM_AW-1:0];
  assign tile_word[1] = gmatch_lbuf_tile_addr.word_r[RAM_AW-1:0];

  always_comb begin
    logic use_wr;
    logic use_tile;
    logic [SLOT_W-1:0] row;
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int slot = 0; slot < DEC_LINES; slot++) begin
        row = SLOT_W'(slot) - tile_base;
        use_wr = wr_en && (wr_slot == SLOT_W'(slot));
        use_tile = tile_gnt && (row < SLOT_W'(TILE_ROWS));
        ram_use[cam][slot] = {use_tile, use_wr};
        ram_en[cam][slot] = use_wr || use_tile;
        ram_we[cam][slot] = use_wr;
        ram_addr[cam][slot] = use_wr ? wr_word : tile_word[cam];
      end
    end
  end

  for (genvar cam = 0; cam < CAMS; cam++) begin : g_cam
    for (genvar slot = 0; slot < DEC_LINES; slot++) begin : g_line
      csd_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEC_WORDS_MAX)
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

  // Read routing
  logic                    tile_gnt_s1;
  logic       [SLOT_W-1:0] tile_base_s1;
  csd_dtile_t              tile_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_gnt_s1 <= 1'b0;
    end else begin
      tile_gnt_s1 <= tile_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_gnt) begin
      tile_base_s1 <= tile_base;
    end
  end

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int row = 0; row < TILE_ROWS; row++) begin
        tile_s1[cam][row] = '0;
        for (int slot = 0; slot < DEC_LINES; slot++) begin
          if (SLOT_W'(slot) == tile_base_s1 + SLOT_W'(row)) begin
            tile_s1[cam][row] = tile_s1[cam][row] | ram_rdata[cam][slot];
          end
        end
      end
    end
  end

  // Output registers
  logic       tile_rvalid_s2;
  csd_dtile_t tile_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_rvalid_s2 <= 1'b0;
    end else begin
      tile_rvalid_s2 <= tile_gnt_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_gnt_s1) begin
      tile_s2 <= tile_s1;
    end
  end

  assign lbuf_gmatch_tile_rvalid = tile_rvalid_s2;
  assign lbuf_gmatch_tile = tile_s2;

endmodule
