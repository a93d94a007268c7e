// Single-port RAM wrapper, one-cycle read latency

module csd_ram_sp #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              ram_en,
  input  logic              ram_we,
  input  logic [ADDR_W-1:0] ram_addr,
  input  logic [WIDTH-1:0]  ram_wdata,
  output logic [WIDTH-1:0]  ram_rdata
);

  // Behavioural array; synthesis maps arrays over 4,096 bits to macros
  logic [WIDTH-1:0] mem_q [DEPTH];

  always_ff @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem_q[ram_addr];
      end
    end
  end

endmodule
