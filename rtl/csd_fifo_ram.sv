// Show-ahead FIFO in a register file, with the ports and timing of csd_fifo
//
// The register file answers a read one cycle late, so the two oldest words
// wait in flops in front of it and the head always comes from a flop. A push
// goes straight to the flops while the RAM is empty and fewer than two words
// are in front after the pop, counting the one landing from last cycle's read,
// and to the RAM otherwise. A read starts as soon as a place in front frees up
// by the same count, and it only reads words written in an earlier cycle, so
// the RAM never reads the word it is writing.

module csd_fifo_ram #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 32,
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

  localparam int unsigned RAM_AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned FRONT = 2;

  logic             push_ok;
  logic             pop_ok;
  logic [CNT_W-1:0] count_q;

  assign push_ok = fifo_push && (!fifo_full || fifo_pop);
  assign pop_ok  = fifo_pop && !fifo_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_ok != pop_ok) begin
      count_q <= push_ok ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Words in front of the RAM
  logic [      1:0] front_count_q;
  logic             ram_read_q;
  logic [      1:0] front_kept;
  logic [      1:0] front_taken;
  logic [CNT_W-1:0] ram_count_q;
  logic             front_bypass;
  logic             ram_write;
  logic             ram_read;

  assign front_kept = front_count_q - 2'(pop_ok);
  assign front_taken = front_kept + 2'(ram_read_q);
  assign front_bypass = push_ok && (ram_count_q == '0) && (front_taken < 2'(FRONT));
  assign ram_write = push_ok && !front_bypass;
  assign ram_read = (ram_count_q != '0) && (front_taken < 2'(FRONT));

  // RAM pointers
  logic [RAM_AW-1:0] ram_waddr_q;
  logic [RAM_AW-1:0] ram_raddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_waddr_q <= '0;
      ram_raddr_q <= '0;
      ram_count_q <= '0;
      ram_read_q <= 1'b0;
      front_count_q <= '0;
    end else begin
      if (ram_write) begin
        ram_waddr_q <= (ram_waddr_q == RAM_AW'(DEPTH - 1)) ? '0 : ram_waddr_q + 1'b1;
      end
      if (ram_read) begin
        ram_raddr_q <= (ram_raddr_q == RAM_AW'(DEPTH - 1)) ? '0 : ram_raddr_q + 1'b1;
      end
      if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      ram_read_q <= ram_read;
      front_count_q <= front_taken + 2'(front_bypass);
    end
  end

  logic [WIDTH-1:0] ram_rdata;

  csd_ram_rf #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_wen  (ram_write),
      .ram_waddr(ram_waddr_q),
      .ram_wdata(fifo_wdata),
      .ram_ren  (ram_read),
      .ram_raddr(ram_raddr_q),
      .ram_rdata(ram_rdata)
  );

  // Front flops, oldest first
  // A word read last cycle lands behind the words kept, and a bypassed push behind
  // that.
  logic [FRONT-1:0][WIDTH-1:0] front_q;

  for (genvar slot = 0; slot < FRONT; slot++) begin : g_front
    logic load_read;
    logic load_push;
    logic load_shift;

    assign load_read  = ram_read_q && (front_kept == 2'(slot));
    assign load_push  = front_bypass && (front_taken == 2'(slot));
    assign load_shift = pop_ok && (slot + 1 < FRONT);

    always_ff @(posedge clk) begin
      if (load_read) begin
        front_q[slot] <= ram_rdata;
      end else if (load_push) begin
        front_q[slot] <= fifo_wdata;
      end else if (load_shift) begin
        front_q[slot] <= front_q[(slot+1)%FRONT];
      end
    end
  end

  assign fifo_rdata = front_q[0];
  assign fifo_empty = (count_q == '0);
  assign fifo_full  = (count_q == CNT_W'(DEPTH));
  assign fifo_count = count_q;

endmodule
