// Checker for csd_csr

// Resets are sampled by disable iff, which is not a synchronous use in the design
/* verilator lint_off SYNCASYNCNET */

module csd_csr_chk
  import csd_pkg::*;
#(
    parameter int unsigned CNT_KINDS = 5,
    parameter int unsigned POP_W = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   presetn,
    input logic        [         11:0]            paddr,
    input logic                                   psel,
    input logic                                   penable,
    input logic                                   pwrite,
    input logic        [         31:0]            pwdata,
    input logic                                   pready,
    input logic                                   in_all_sof_valid,
    input logic        [   PSET_W-1:0]            in_all_sof_pset,
    input logic                                   pipe_quiesce,
    input logic        [CNT_KINDS-1:0][CNT_W-1:0] cnt_q,
    input logic        [CNT_KINDS-1:0]            cnt_clear,
    input logic        [CNT_KINDS-1:0][POP_W-1:0] cnt_pop_s2,
    input logic        [ IRQ_BITS-1:0]            irq_status_q,
    input logic        [ IRQ_BITS-1:0]            irq_enable_q,
    input logic        [ IRQ_BITS-1:0]            irq_set,
    input logic                                   irq,
    input csd_params_t                            params_q        [PSETS]
);

  logic                                   running_q;
  logic                                   irq_expect_q;
  logic        [CNT_KINDS-1:0][CNT_W-1:0] cnt_prev_q;
  logic        [CNT_KINDS-1:0]            clear_prev_q;
  logic        [CNT_KINDS-1:0][POP_W-1:0] pop_prev_q;
  logic                                   copy_prev_q;
  logic                                   params_known_q;
  logic        [   PSET_W-1:0]            copy_pset_q;
  csd_params_t                            params_prev_q  [PSETS];

  // Previous-cycle copies for the properties below
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      running_q <= 1'b0;
      irq_expect_q <= 1'b0;
      cnt_prev_q <= '0;
      clear_prev_q <= '0;
      pop_prev_q <= '0;
    end else begin
      running_q <= 1'b1;
      irq_expect_q <= |(irq_status_q & irq_enable_q);
      cnt_prev_q <= cnt_q;
      clear_prev_q <= cnt_clear;
      pop_prev_q <= cnt_pop_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_prev_q <= 1'b0;
      params_known_q <= 1'b0;
      copy_pset_q <= '0;
      params_prev_q <= '{default: '0};
    end else begin
      copy_prev_q <= in_all_sof_valid && !pipe_quiesce;
      params_known_q <= 1'b1;
      copy_pset_q <= in_all_sof_pset;
      params_prev_q <= params_q;
    end
  end

  // APB protocol
  assert property (@(posedge clk) disable iff (!presetn) psel && !penable |=> psel && penable)
  else $error("csd_csr: setup phase not followed by access");

  assert property (@(posedge clk) disable iff (!presetn) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("csd_csr: request changed in the access phase");

  // Wait states
  assert property (@(posedge clk) disable iff (!presetn) psel && penable && $past(
      pready
  ) |-> pready)
  else $error("csd_csr: access phase without pready");

  assert property (@(posedge clk) !presetn |-> !pready)
  else $error("csd_csr: pready during register reset");

  // Counter saturation and clear
  for (genvar kind = 0; kind < CNT_KINDS; kind++) begin : g_cnt
    assert property (@(posedge clk) disable iff (!presetn)
        running_q && !clear_prev_q[kind] |-> cnt_q[kind] >= cnt_prev_q[kind])
    else $error("csd_csr: counter %0d went down", kind);

    assert property (@(posedge clk) disable iff (!presetn)
        running_q && !clear_prev_q[kind] && cnt_prev_q[kind] == '1 |-> cnt_q[kind] == '1)
    else $error("csd_csr: counter %0d left saturation", kind);

    assert property (@(posedge clk) disable iff (!presetn)
        running_q && clear_prev_q[kind] |-> cnt_q[kind] == CNT_W'(pop_prev_q[kind]))
    else $error("csd_csr: counter %0d clear lost an event", kind);
  end

  // Interrupt status and line
  for (genvar bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin : g_irq
    assert property (@(posedge clk) disable iff (!presetn)
        irq_set[bit_index] |=> irq_status_q[bit_index])
    else $error("csd_csr: interrupt event %0d lost", bit_index);
  end

  assert property (@(posedge clk) disable iff (!presetn) running_q |-> irq == irq_expect_q)
  else $error("csd_csr: irq does not follow the enabled status");

  // Parameter sets at frame start
  for (genvar slot = 0; slot < PSETS; slot++) begin : g_params
    assert property (@(posedge clk) disable iff (!rst_n)
        params_known_q && !(copy_prev_q && copy_pset_q == PSET_W'(slot))
        |-> params_q[slot] == params_prev_q[slot])
    else $error("csd_csr: parameter set %0d changed outside its start of frame", slot);
  end

  // Cover points
  logic cnt_saturated_event;

  always_comb begin
    cnt_saturated_event = 1'b0;
    for (int kind = 0; kind < CNT_KINDS; kind++) begin
      if (cnt_q[kind] == '1 && cnt_pop_s2[kind] != '0 && !cnt_clear[kind]) begin
        cnt_saturated_event = 1'b1;
      end
    end
  end

  cov_csr_irq_frame_done :
  cover property (@(posedge clk) disable iff (!presetn) irq_set[IRQ_FRAME_DONE]);
  cov_csr_irq_error :
  cover property (@(posedge clk) disable iff (!presetn) irq_set[IRQ_ERROR]);
  cov_csr_irq_map_done :
  cover property (@(posedge clk) disable iff (!presetn) irq_set[IRQ_MAP_DONE]);
  cov_csr_irq_delay_over :
  cover property (@(posedge clk) disable iff (!presetn) irq_set[IRQ_DELAY_OVER]);
  cov_csr_cnt_saturated :
  cover property (@(posedge clk) disable iff (!presetn) running_q && cnt_saturated_event);
  cov_csr_apb_first_cycle :
  cover property (@(posedge clk) disable iff (!presetn) psel && !running_q);

endmodule

bind csd_csr csd_csr_chk #(
    .CNT_KINDS(CNT_KINDS),
    .POP_W    (POP_W)
) u_csd_csr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .presetn         (presetn),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .pready          (pready),
    .in_all_sof_valid(in_all_sof_valid),
    .in_all_sof_pset (in_all_sof_pset),
    .pipe_quiesce    (pipe_quiesce),
    .cnt_q           (cnt_q),
    .cnt_clear       (cnt_clear),
    .cnt_pop_s2      (cnt_pop_s2),
    .irq_status_q    (irq_status_q),
    .irq_enable_q    (irq_enable_q),
    .irq_set         (irq_set),
    .irq             (irq),
    .params_q        (params_q)
);
