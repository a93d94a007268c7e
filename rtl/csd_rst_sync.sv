// Reset synchronizer, both edges, with an early quiesce

module csd_rst_sync #(
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned LEAD_CYCLES = 4
) (
    input  logic clk,
    input  logic raw_rst_n,
    output logic sync_rst_n,
    output logic sync_quiesce
);

  // Assertion is synchronized as well as release, so that a reset of one
  // domain never lands half way through a copy into another domain. The
  // chain has no reset of its own; the reset must be held for a few cycles
  // of a running clock.
  logic [SYNC_STAGES-1:0] sync_chain_q;
  logic [LEAD_CYCLES-1:0] lead_chain_q;

  // Metastability chain
  always_ff @(posedge clk) begin
    sync_chain_q <= {sync_chain_q[SYNC_STAGES-2:0], raw_rst_n};
  end

  // Quiesce ahead of reset
  always_ff @(posedge clk) begin
    lead_chain_q <= {lead_chain_q[LEAD_CYCLES-2:0], sync_chain_q[SYNC_STAGES-1]};
  end

  assign sync_quiesce = ~sync_chain_q[SYNC_STAGES-1] | ~lead_chain_q[LEAD_CYCLES-1];
  assign sync_rst_n   = lead_chain_q[LEAD_CYCLES-1];

endmodule
