// Single-port RAM wrapper, one-cycle read latency

module csd_ram_sp #(
    parameter  int unsigned WIDTH         = 32,
    parameter  int unsigned DEPTH         = 256,
    // Width of the 64-word macro for arrays of up to 64 words (256 or 28)
    parameter  int unsigned SHALLOW_WIDTH = 256,
    localparam int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ram_en,
    input  logic              ram_we,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

  if (SHALLOW_WIDTH != 256 && SHALLOW_WIDTH != 28) begin : g_bad_shallow
    $error("csd_ram_sp: SHALLOW_WIDTH must be 256 or 28");
  end

`ifdef CSD_ASAP7_MACROS
  // Arrays over 4,096 bits are tiled from the platform's one-port macros, and
  // the read data of the row addressed in the previous cycle is selected.
  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam bit USE_MACRO = (BITS > 4096);
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : 2048;
  localparam int unsigned MACRO_WIDTH = (DEPTH <= 64) ? SHALLOW_WIDTH : (DEPTH <= 256) ? 32 : 39;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0]                       row_wdata;
    logic [           ROW_W-1:0]                       row_sel;
    logic [           ROW_W-1:0]                       row_sel_q;
    logic [        MACRO_AW-1:0]                       macro_addr;

    assign row_wdata = (COLS * MACRO_WIDTH)'(ram_wdata);
    assign macro_addr = MACRO_AW'(ram_addr);
    assign row_sel = (ROWS > 1) ? ROW_W'(ram_addr >> MACRO_AW) : '0;

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = ram_en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign ram_rdata = WIDTH'(row_rdata[row_sel_q]);
  end else begin : g_flops
    // Behavioural array
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en) begin
        if (ram_we) begin
          mem_q[ram_addr] <= ram_wdata;
        end else begin
          ram_rdata <= mem_q[ram_addr];
        end
      end
    end
  end
`else
  // Behavioural array
  // Read data is undefined after any cycle without a read, as on the macros,
  // so that no reader can come to rely on it being held.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ram_en && !ram_we) begin
      ram_rdata <= mem_q[ram_addr];
    end else begin
      ram_rdata <= 'x;
    end
    if (ram_en && ram_we) begin
      mem_q[ram_addr] <= ram_wdata;
    end
  end
`endif

endmodule
