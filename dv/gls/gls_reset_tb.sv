// Unit netlist from X through reset, checking control and qualified payload outputs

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
  int drive_cycle = 1 - RESET_CYCLES;

  // Unit ports, instance, output parts and qualifiers, written per unit by gls_reset.py
  `include "gls_unit.vh"

  int checked[PARTS];
  int unknown[PARTS];
  int last_x[PARTS];
  int unqualified_x[PARTS];
  int unknown_parts = 0;

  // Zero-delay netlist, so the period is arbitrary
  always #1 clk = ~clk;

  task automatic sample(input int index, input logic qualified, input logic reduced,
                        input string value);
    if (cycle >= CHECK_FROM && qualified) begin
      checked[index]++;
      if (reduced === 1'bx) begin
        if (unknown[index] == 0) begin
          $display("GLS x %0d cycle %0d value %s", index, cycle, value);
        end
        unknown[index]++;
        last_x[index] = cycle;
      end
    end else if (cycle >= CHECK_FROM && reduced === 1'bx) begin
      unqualified_x[index]++;
    end
  endtask

  // Inputs change at the falling edge. Outputs are sampled late in the cycle,
  // after the inputs for the next edge have settled, which is what a receiver
  // flop sees at that edge and what a same-cycle answer such as a grant needs.
  initial begin
    for (int index = 0; index < PARTS; index++) begin
      checked[index] = 0;
      unknown[index] = 0;
      last_x[index] = NEVER;
      unqualified_x[index] = 0;
    end

    @(posedge clk);
    while (cycle <= LAST_CYCLE) begin
      @(negedge clk);
      drive_cycle = cycle + 1;
      if (cycle == 0) begin
        reset_n = 1'b1;
      end
      #0.5;
      sample_outputs();
      shift_history();
      @(posedge clk);
      cycle++;
    end

    for (int index = 0; index < PARTS; index++) begin
      $display("GLS part %0d checked %0d unknown %0d last %0d unqualified_x %0d", index,
               checked[index], unknown[index], last_x[index], unqualified_x[index]);
      if (unknown[index] != 0) begin
        unknown_parts++;
      end
    end
    $display("GLS done reset %0d check %0d %0d parts %0d unknown %0d", RESET_CYCLES,
             CHECK_FROM, LAST_CYCLE, PARTS, unknown_parts);
    $finish;
  end

endmodule
