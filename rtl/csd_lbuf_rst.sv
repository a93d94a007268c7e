// Local reset of a RAM bank group, asserted with rst_n and released two cycles later

module csd_lbuf_rst (
    input  logic clk,
    input  logic rst_n,
    output logic local_rst_n
);

  // The unit's rst_n is already synchronous to clk, so the two flops only retime the
  // release. They give the group's flops a reset net of their own, launched from a
  // flop next to them, in place of the port's net across the whole die.
  logic release_q;
  logic local_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
      local_q   <= 1'b0;
    end else begin
      release_q <= 1'b1;
      local_q   <= release_q;
    end
  end

  assign local_rst_n = local_q;

endmodule
