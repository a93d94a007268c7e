module csd_csr
  import csd_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  logic            pipe_quiesce,
  input  logic            presetn,
  input  logic            reg_quiesce,

  // APB4
  input  logic [11:0]     paddr,
  input  logic            psel,
  input  logic            penable,
  input  logic            pwrite,
  input  logic [31:0]     pwdata,
  input  logic [3:0]      pstrb,
  input  logic [2:0]      pprot,
  output logic [31:0]     prdata,
  output logic            pready,
  output logic            pslverr,

  // Frame events and status
  input  logic            in_all_sof_valid,
  input  logic            in_all_sof_frame,
  input  logic [TS_W-1:0] in_csr_period,
  input  logic            interest_csr_mask_on,
  input  csd_evt_t        unit_csr_evt [EVT_SRC],

  output csd_params_t     csr_all_params [2],
  output logic            irq
);
endmodule
