// Unit netlist from X through reset, checking that every output is known

`timescale 1ns / 10ps

module gls_reset_tb;

  // Cycles are counted from the first rising edge after the release (cycle 1).
  // The check starts at the second edge: the first leaves the reset state, and
  // the output registers behind it take one more.
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_FROM = 2;
  localparam int CHECK_CYCLES = 128;
  localparam int LAST_CYCLE = CHECK_FROM + CHECK_CYCLES - 1;
  localparam int NEVER = -1000000;

  logic clk = 1'b0;
  logic reset_n = 1'b0;
  int cycle = 1 - RESET_CYCLES;

  // Unit ports, instance and output count, written per unit by gls_reset.py
  `include "gls_unit.vh"

  int last_x[OUTPUTS];
  int window_x[OUTPUTS];
  int unknown_outputs = 0;

  // Zero-delay netlist, so the period is arbitrary
  always #1 clk = ~clk;

  task automatic sample(input int index, input string name, input logic reduced,
                        input string value);
    if (reduced === 1'bx) begin
      last_x[index] = cycle;
      if (cycle >= CHECK_FROM) begin
        if (window_x[index] == 0) begin
          $display("GLS x %s cycle %0d value %s", name, cycle, value);
        end
        window_x[index]++;
      end
    end
  endtask

  task automatic summary(input int index, input string name);
    $display("GLS output %s last_x %0d window_x %0d", name, last_x[index], window_x[index]);
    if (window_x[index] != 0) begin
      unknown_outputs++;
    end
  endtask

  // Sample in mid-cycle, after the rising edge has settled
  initial begin
    for (int index = 0; index < OUTPUTS; index++) begin
      last_x[index] = NEVER;
      window_x[index] = 0;
    end

    @(posedge clk);
    while (cycle <= LAST_CYCLE) begin
      #0.5;
      sample_outputs();
      @(negedge clk);
      if (cycle == 0) begin
        reset_n = 1'b1;
      end
      @(posedge clk);
      cycle++;
    end

    summary_outputs();
    $display("GLS done reset %0d check %0d %0d outputs %0d unknown %0d", RESET_CYCLES,
             CHECK_FROM, LAST_CYCLE, OUTPUTS, unknown_outputs);
    $finish;
  end

endmodule
