// Request register of one csd_lbuf read port, which keeps a refused request

module csd_lbuf_skid #(
    parameter int unsigned ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Reader side
    input  logic              port_req,
    input  logic [ADDR_W-1:0] port_addr,
    output logic              port_gnt,

    // Arbiter side
    output logic              arb_req,
    output logic [ADDR_W-1:0] arb_addr,
    input  logic              arb_gnt
);

  logic              ready_q;
  logic [ADDR_W-1:0] held_addr_q;

  // A waiting request stands in for the port until it wins
  assign arb_req  = port_req || !ready_q;
  assign arb_addr = ready_q ? port_addr : held_addr_q;
  assign port_gnt = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= !arb_req || arb_gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_q) begin
      held_addr_q <= port_addr;
    end
  end

endmodule
