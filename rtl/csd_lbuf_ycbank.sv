// Y/C ring RAMs of one camera, with the selects of the tile rows and renderer words
//
// With LOCAL each bank keeps its own copy of the next write and its own read data
// register, so the long wires to the grant logic and the read ports start or end at
// flops placed with the banks. Without LOCAL, for rings with a RAM per line, one write
// register serves every bank and the selects feed output registers. The defaults are
// the banked ring of the test and layout builds, because the block hardened alone must
// be the one placed per camera.

module csd_lbuf_ycbank
  import csd_pkg::*;
#(
    parameter  bit          LOCAL     = 1'b1,
    parameter  int unsigned BANKS     = 5,
    parameter  int unsigned RAM_DEPTH = (YC_LINES + BANKS - 1) / BANKS * 2 ** $clog2(YC_WORDS_MAX),
    parameter  int unsigned WORD_W    = WORD_PIX * YC_W,
    localparam int unsigned RAM_AW    = $clog2(RAM_DEPTH),
    localparam int unsigned TILE_ROWS = 5
) (
    input logic clk,
    input logic rst_n,

    // Write of the next cycle
    input logic              wr_next_en,
    input logic [ BANKS-1:0] wr_next_bank,
    input logic [RAM_AW-1:0] wr_next_addr,
    input logic [WORD_W-1:0] wr_next_data,

    // Granted reads
    input logic [BANKS-1:0]             rd_en,
    input logic [BANKS-1:0][RAM_AW-1:0] rd_addr,

    // Read bank selects
    input logic                            tile_take,
    input logic [TILE_ROWS-1:0][BANKS-1:0] tile_sel,
    input logic [     EYES-1:0]            word_take,
    input logic [     EYES-1:0][BANKS-1:0] word_sel,

    // Tile rows and renderer words
    output logic [TILE_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] tile_rows,
    output logic [     EYES-1:0][  WORD_W-1:0]             words,

    // Bank writes, for the checker
    output logic [BANKS-1:0]             bank_wr,
    output logic [BANKS-1:0][RAM_AW-1:0] bank_addr
);

  // Pixel format
  localparam int unsigned PIX_BITS = WORD_W / WORD_PIX;
  localparam int unsigned LUMA_LSB = (PIX_BITS == LUMA_W) ? 0 : PIX_W - LUMA_W;

  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;

  // Row and word selects
  function automatic logic [WORD_W-1:0] bank_pick(input logic [BANKS-1:0] sel,
                                                  input logic [BANKS-1:0][WORD_W-1:0] data);
    logic [WORD_W-1:0] word;
    word = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (sel[bank]) begin
        word = word | data[bank];
      end
    end
    return word;
  endfunction

  function automatic logic [TILE_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] tile_pick(
      input logic [TILE_ROWS-1:0][BANKS-1:0] sel, input logic [BANKS-1:0][WORD_W-1:0] data);
    logic [WORD_W-1:0] word;
    logic [TILE_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] rows;
    for (int trow = 0; trow < TILE_ROWS; trow++) begin
      word = bank_pick(sel[trow], data);
      for (int pix = 0; pix < WORD_PIX; pix++) begin
        rows[trow][pix] = word[pix*PIX_BITS+LUMA_LSB+:LUMA_W];
      end
    end
    return rows;
  endfunction

  if (LOCAL) begin : g_local
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic              local_rst_n;
      logic              wr_q;
      logic [RAM_AW-1:0] wr_addr_q;
      logic [WORD_W-1:0] wr_data_q;
      logic              ram_en;
      logic [WORD_W-1:0] ram_rdata;
      logic              rd_q;
      logic [WORD_W-1:0] rd_data_q;

      csd_lbuf_rst u_rst (
          .clk        (clk),
          .rst_n      (rst_n),
          .local_rst_n(local_rst_n)
      );

      // Write copy
      always_ff @(posedge clk or negedge local_rst_n) begin
        if (!local_rst_n) begin
          wr_q <= 1'b0;
        end else begin
          wr_q <= wr_next_en && wr_next_bank[bank];
        end
      end

      always_ff @(posedge clk) begin
        if (wr_next_en && wr_next_bank[bank]) begin
          wr_addr_q <= wr_next_addr;
          wr_data_q <= wr_next_data;
        end
      end

      // RAM
      assign ram_en = wr_q || rd_en[bank];
      assign bank_wr[bank] = wr_q;
      assign bank_addr[bank] = wr_q ? wr_addr_q : rd_addr[bank];

      csd_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk      (clk),
          .ram_en   (ram_en),
          .ram_we   (wr_q),
          .ram_addr (bank_addr[bank]),
          .ram_wdata(wr_data_q),
          .ram_rdata(ram_rdata)
      );

      // Read data register
      always_ff @(posedge clk or negedge local_rst_n) begin
        if (!local_rst_n) begin
          rd_q <= 1'b0;
        end else begin
          rd_q <= rd_en[bank] && !wr_q;
        end
      end

      always_ff @(posedge clk) begin
        if (rd_q) begin
          rd_data_q <= ram_rdata;
        end
      end

      assign bank_rdata[bank] = rd_data_q;
    end

    // Selects
    logic [TILE_ROWS-1:0][BANKS-1:0] tile_sel_q;
    logic [     EYES-1:0][BANKS-1:0] word_sel_q;

    always_ff @(posedge clk) begin
      if (tile_take) begin
        tile_sel_q <= tile_sel;
      end
      for (int eye = 0; eye < EYES; eye++) begin
        if (word_take[eye]) begin
          word_sel_q[eye] <= word_sel[eye];
        end
      end
    end

    always_comb begin
      tile_rows = tile_pick(tile_sel_q, bank_rdata);
      for (int eye = 0; eye < EYES; eye++) begin
        words[eye] = bank_pick(word_sel_q[eye], bank_rdata);
      end
    end
  end else begin : g_shared
    // Shared write register
    logic [ BANKS-1:0] wr_q;
    logic [RAM_AW-1:0] wr_addr_q;
    logic [WORD_W-1:0] wr_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_q <= '0;
      end else begin
        wr_q <= wr_next_en ? wr_next_bank : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (wr_next_en) begin
        wr_addr_q <= wr_next_addr;
        wr_data_q <= wr_next_data;
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_wr[bank]   = wr_q[bank];
      assign bank_addr[bank] = wr_q[bank] ? wr_addr_q : rd_addr[bank];

      csd_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk      (clk),
          .ram_en   (wr_q[bank] || rd_en[bank]),
          .ram_we   (wr_q[bank]),
          .ram_addr (bank_addr[bank]),
          .ram_wdata(wr_data_q),
          .ram_rdata(bank_rdata[bank])
      );
    end

    // Output registers after the selects
    logic [TILE_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] tile_rows_q;
    logic [     EYES-1:0][  WORD_W-1:0]             words_q;

    always_ff @(posedge clk) begin
      if (tile_take) begin
        tile_rows_q <= tile_pick(tile_sel, bank_rdata);
      end
      for (int eye = 0; eye < EYES; eye++) begin
        if (word_take[eye]) begin
          words_q[eye] <= bank_pick(word_sel[eye], bank_rdata);
        end
      end
    end

    assign tile_rows = tile_rows_q;
    assign words = words_q;
  end

endmodule
