// RAMs of the decimated ring of both cameras, with the write buffer and the tile rows
//
// Lines are banked on the low bits of their slot, so the eight rows of a tile come from
// eight different single-port RAMs, and each RAM holds DEC_RAM_LINES lines one after the
// other. The grant is made outside, in csd_lbuf_decring, from the buffer registers here
// and the writer's registers, so the tile request never passes through this block. A
// word that finds its bank taken by the granted tile waits in the one-word buffer and
// goes in at the next free cycle of that bank.

module csd_lbuf_decbank
  import csd_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(DEC_LINES),
    localparam int unsigned WORD_AW = $clog2(DEC_LINE_WORDS),
    localparam int unsigned BANK_W = $clog2(DEC_BANKS),
    localparam int unsigned GROUP_W = SLOT_W - BANK_W,
    localparam int unsigned RAM_AW = GROUP_W + WORD_AW,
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

    // Tile granted in this cycle
    input logic                           tile_gnt,
    input logic [SLOT_W-1:0]              tile_base,
    input logic [  CAMS-1:0][WORD_AW-1:0] tile_word,

    // Write buffer
    output logic              pend_valid,
    output logic [SLOT_W-1:0] pend_slot,
    output logic [WAIT_W-1:0] pend_wait,

    // Tile rows
    output logic       tile_rvalid,
    output csd_dtile_t tile,

    // Bank clients (writer, tile)
    output logic [CAMS-1:0][DEC_BANKS-1:0][USERS-1:0] ram_use
);

  // Word to store
  logic                           pend_valid_q;
  logic [ WAIT_W-1:0]             pend_wait_q;
  logic [ SLOT_W-1:0]             pend_slot_q;
  logic [WORD_AW-1:0]             pend_word_q;
  logic [   CAMS-1:0][WORD_W-1:0] pend_data_q;
  logic                           store_valid;
  logic [ SLOT_W-1:0]             store_slot;
  logic [WORD_AW-1:0]             store_word;
  logic [   CAMS-1:0][WORD_W-1:0] store_data;
  logic [ BANK_W-1:0]             store_bank;
  logic [ RAM_AW-1:0]             store_addr;
  logic                           store_go;

  assign store_valid = pend_valid_q || wr_en;
  assign store_slot  = pend_valid_q ? pend_slot_q : wr_slot;
  assign store_word  = pend_valid_q ? pend_word_q : wr_word;
  assign store_data  = pend_valid_q ? pend_data_q : wr_data;
  assign store_bank  = store_slot[BANK_W-1:0];
  assign store_addr  = {store_slot[SLOT_W-1:BANK_W], store_word};

  // Tile banks
  // A bank below the tile's first bank holds a row of the next group of lines.
  logic [DEC_BANKS-1:0]             tile_on_bank;
  logic [DEC_BANKS-1:0][RAM_AW-1:0] tile_addr    [CAMS];

  always_comb begin
    logic [ BANK_W-1:0] row;
    logic [GROUP_W-1:0] group;
    for (int bank = 0; bank < DEC_BANKS; bank++) begin
      row = BANK_W'(bank) - tile_base[BANK_W-1:0];
      group = tile_base[SLOT_W-1:BANK_W] + GROUP_W'(BANK_W'(bank) < tile_base[BANK_W-1:0]);
      tile_on_bank[bank] = (DEC_BANKS == TILE_ROWS) || (SLOT_W'(row) < SLOT_W'(TILE_ROWS));
      for (int cam = 0; cam < CAMS; cam++) begin
        tile_addr[cam][bank] = {group, tile_word[cam]};
      end
    end
  end

  assign store_go = store_valid && !(tile_gnt && tile_on_bank[store_bank]);

  // Write buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_wait_q  <= '0;
    end else begin
      pend_valid_q <= store_valid && !store_go;
      pend_wait_q  <= (pend_valid_q && !store_go) ? pend_wait_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en && !pend_valid_q && !store_go) begin
      pend_slot_q <= wr_slot;
      pend_word_q <= wr_word;
      pend_data_q <= wr_data;
    end
  end

  assign pend_valid = pend_valid_q;
  assign pend_slot  = pend_slot_q;
  assign pend_wait  = pend_wait_q;

  // RAM ports
  logic [  CAMS-1:0][DEC_BANKS-1:0]             ram_en;
  logic [  CAMS-1:0][DEC_BANKS-1:0]             ram_we;
  logic [  CAMS-1:0][DEC_BANKS-1:0][RAM_AW-1:0] ram_addr;
  logic [WORD_W-1:0]                            ram_rdata[CAMS][DEC_BANKS];

  always_comb begin
    logic use_store;
    logic use_tile;
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int bank = 0; bank < DEC_BANKS; bank++) begin
        use_store = store_go && (store_bank == BANK_W'(bank));
        use_tile = tile_gnt && tile_on_bank[bank];
        ram_use[cam][bank] = {use_tile, use_store};
        ram_en[cam][bank] = use_store || use_tile;
        ram_we[cam][bank] = use_store;
        ram_addr[cam][bank] = use_store ? store_addr : tile_addr[cam][bank];
      end
    end
  end

  for (genvar cam = 0; cam < CAMS; cam++) begin : g_cam
    for (genvar bank = 0; bank < DEC_BANKS; bank++) begin : g_bank
      csd_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEC_RAM_LINES * DEC_LINE_WORDS)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ram_en[cam][bank]),
          .ram_we   (ram_we[cam][bank]),
          .ram_addr (ram_addr[cam][bank]),
          .ram_wdata(store_data[cam]),
          .ram_rdata(ram_rdata[cam][bank])
      );
    end
  end

  // Read routing
  logic                    tile_gnt_s1;
  logic       [BANK_W-1:0] tile_base_s1;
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
      tile_base_s1 <= tile_base[BANK_W-1:0];
    end
  end

  always_comb begin
    for (int cam = 0; cam < CAMS; cam++) begin
      for (int row = 0; row < TILE_ROWS; row++) begin
        tile_s1[cam][row] = ram_rdata[cam][tile_base_s1+BANK_W'(row)];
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

  assign tile_rvalid = tile_rvalid_s2;
  assign tile = tile_s2;

endmodule
