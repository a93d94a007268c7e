// Interval buffer for the frame-end proof: no storage

module csd_path_ibuf
  import csd_pkg::*;
#(
    parameter int unsigned LANES_I  = 4,
    parameter int unsigned INT_ID_W = FROW_W + 1
) (
    input logic clk,

    input logic                              ctrl_ibuf_we,
    input logic                              ctrl_ibuf_first,
    input logic                              ctrl_ibuf_slot,
    input logic [ PWORD_W-1:0]               ctrl_ibuf_index,
    input logic [ LANES_I-1:0][CMD_WORD-1:0] ctrl_ibuf_cmds,
    input logic [CMD_WORD-1:0]               ctrl_ibuf_flags_a,
    input logic [CMD_WORD-1:0]               ctrl_ibuf_flags_ab,
    input logic [INT_ID_W-1:0]               ctrl_ibuf_interval,

    input  logic           [EYES-1:0] synth_path_rd_en,
    input  csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    output csd_path_data_t [EYES-1:0] path_synth_rd_data
);

  assign path_synth_rd_data = '0;

endmodule
