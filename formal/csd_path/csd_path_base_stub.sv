// Base builder for the frame-end proof: row events only, no ring

module csd_path_base
  import csd_pkg::*;
#(
    parameter int unsigned SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic       dense_path_fused_valid,
    input csd_fused_t dense_path_fused,

    output logic                     base_ctrl_start_valid,
    output logic                     base_ctrl_start_frame,
    output logic [       PSET_W-1:0] base_ctrl_start_pset,
    output logic [       FROW_W-1:0] base_ctrl_start_row,
    output logic [$clog2(SLOTS)-1:0] base_ctrl_start_slot,
    output logic                     base_ctrl_done_valid,
    output logic                     base_ctrl_done_frame,
    output logic [       FROW_W-1:0] base_ctrl_done_row,

    input  logic                     ctrl_base_rd_en,
    input  logic [$clog2(SLOTS)-1:0] ctrl_base_rd_slot_a,
    input  logic [$clog2(SLOTS)-1:0] ctrl_base_rd_slot_b,
    input  logic [      PWORD_W-1:0] ctrl_base_rd_index,
    output logic [     CMD_WORD-1:0] base_ctrl_cmds_a,
    output logic [     CMD_WORD-1:0] base_ctrl_cmds_b,
    output logic [     CMD_WORD-1:0] base_ctrl_flags_a,
    output logic [     CMD_WORD-1:0] base_ctrl_flags_b,
    output logic [     CMD_WORD-1:0] base_ctrl_near_b,

    output logic                base_chk_word_valid,
    output logic [ PWORD_W-1:0] base_chk_word_index,
    output logic [CMD_WORD-1:0] base_chk_word
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);

  // A row starts with its x = 0 sample and is done with its last one, in
  // the ring slot after the previous row, as in the real builder
  logic              start_q;
  logic              done_q;
  logic              frame_q;
  logic [PSET_W-1:0] pset_q;
  logic [FROW_W-1:0] row_q;
  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      done_q  <= 1'b0;
      frame_q <= 1'b0;
      pset_q  <= '0;
      row_q   <= '0;
      slot_q  <= '0;
    end else begin
      start_q <= dense_path_fused_valid && dense_path_fused.x == '0;
      done_q  <= dense_path_fused_valid && dense_path_fused.last;
      if (dense_path_fused_valid) begin
        frame_q <= dense_path_fused.frame;
        pset_q  <= dense_path_fused.pset;
        row_q   <= dense_path_fused.row;
      end
      if (done_q) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  assign base_ctrl_start_valid = start_q;
  assign base_ctrl_start_frame = frame_q;
  assign base_ctrl_start_pset  = pset_q;
  assign base_ctrl_start_row   = row_q;
  assign base_ctrl_start_slot  = slot_q;
  assign base_ctrl_done_valid  = done_q;
  assign base_ctrl_done_frame  = frame_q;
  assign base_ctrl_done_row    = row_q;

  // Path words do not steer the frame-end logic
  assign base_ctrl_cmds_a      = '0;
  assign base_ctrl_cmds_b      = '0;
  assign base_ctrl_flags_a     = '0;
  assign base_ctrl_flags_b     = '0;
  assign base_ctrl_near_b      = '0;
  assign base_chk_word_valid   = 1'b0;
  assign base_chk_word_index   = '0;
  assign base_chk_word         = '0;

endmodule
