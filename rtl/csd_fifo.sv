// Synchronous show-ahead FIFO in flops, for small depths

module csd_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             fifo_push,
    input  logic [WIDTH-1:0] fifo_wdata,
    input  logic             fifo_pop,
    output logic [WIDTH-1:0] fifo_rdata,
    output logic             fifo_empty,
    output logic             fifo_full,
    output logic [CNT_W-1:0] fifo_count
);

  logic [WIDTH-1:0] slot_q   [DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic             push_ok;
  logic             pop_ok;

  assign push_ok = fifo_push && (!fifo_full || fifo_pop);
  assign pop_ok  = fifo_pop && !fifo_empty;

  // Storage, data only
  always_ff @(posedge clk) begin
    if (push_ok) begin
      slot_q[wr_ptr_q] <= fifo_wdata;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_ok) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_ok) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_ok != pop_ok) begin
        count_q <= push_ok ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign fifo_rdata = slot_q[rd_ptr_q];
  assign fifo_empty = (count_q == '0);
  assign fifo_full  = (count_q == CNT_W'(DEPTH));
  assign fifo_count = count_q;

endmodule
