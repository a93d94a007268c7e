// Base path builder and the ring of base paths
//
// A fused row is turned into its 2W-2 commands as it arrives. Every command
// is MR except the ML of pixel x + 1, which sits at position x + r(x), so the
// builder only clears bits and writes a word when the next ML leaves it.
// Words that no ML touches are never written, and a per-slot bitmap of
// written words makes them read as all MR.

module csd_path_base
  import csd_pkg::*;
#(
    parameter int unsigned SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    // Fused rows
    input logic       dense_path_fused_valid,
    input csd_fused_t dense_path_fused,

    // Row events
    output logic                     base_ctrl_start_valid,
    output logic                     base_ctrl_start_frame,
    output logic [       FROW_W-1:0] base_ctrl_start_row,
    output logic [$clog2(SLOTS)-1:0] base_ctrl_start_slot,
    output logic                     base_ctrl_done_valid,
    output logic                     base_ctrl_done_frame,
    output logic [       FROW_W-1:0] base_ctrl_done_row,

    // Reads for the interpolators
    input  logic                     ctrl_base_rd_en,
    input  logic [$clog2(SLOTS)-1:0] ctrl_base_rd_slot_a,
    input  logic [$clog2(SLOTS)-1:0] ctrl_base_rd_slot_b,
    input  logic [      PWORD_W-1:0] ctrl_base_rd_index,
    output logic [     CMD_WORD-1:0] base_ctrl_cmds_a,
    output logic [     CMD_WORD-1:0] base_ctrl_cmds_b,
    output logic [     CMD_WORD-1:0] base_ctrl_flags_a,
    output logic [     CMD_WORD-1:0] base_ctrl_flags_b,

    // Built base commands, for the checker
    output logic                base_chk_word_valid,
    output logic [ PWORD_W-1:0] base_chk_word_index,
    output logic [CMD_WORD-1:0] base_chk_word
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CMD_AW = $clog2(PATH_WORDS_MAX);
  localparam int unsigned FLAG_WORDS = W_MAX / CMD_WORD;
  localparam int unsigned FLAG_AW = $clog2(FLAG_WORDS);
  localparam int unsigned POS_W = XW + 1;
  localparam int unsigned BIT_W = $clog2(CMD_WORD);

  // Stage 1, ML position
  logic              valid_s1;
  logic              first_s1;
  logic              last_s1;
  logic              frame_s1;
  logic [FROW_W-1:0] row_s1;
  logic [    XW-1:0] x_s1;
  logic              flag_s1;
  logic [ POS_W-1:0] pos_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= dense_path_fused_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dense_path_fused_valid) begin
      first_s1 <= dense_path_fused.x == '0;
      last_s1 <= dense_path_fused.last;
      frame_s1 <= dense_path_fused.frame;
      row_s1 <= dense_path_fused.row;
      x_s1 <= dense_path_fused.x;
      flag_s1 <= dense_path_fused.flag;
      pos_s1 <= POS_W'(dense_path_fused.x) + POS_W'(dense_path_fused.r);
    end
  end

  // Stage 2, word assembly
  logic [  SLOT_W-1:0] wr_slot_q;
  logic [  SLOT_W-1:0] row_slot_q;
  logic [ PWORD_W-1:0] word_index_q;
  logic [CMD_WORD-1:0] word_q;
  logic [CMD_WORD-1:0] flags_q;
  logic [  SLOT_W-1:0] row_slot_d;
  logic [ PWORD_W-1:0] cur_index_d;
  logic [CMD_WORD-1:0] cur_word_d;
  logic [ PWORD_W-1:0] pos_index;
  logic [CMD_WORD-1:0] pos_clear;
  logic                cmd_flush_d;
  logic [ PWORD_W-1:0] flush_index_d;
  logic [CMD_WORD-1:0] flush_word_d;
  logic [ PWORD_W-1:0] next_index_d;
  logic [CMD_WORD-1:0] next_word_d;
  logic [CMD_WORD-1:0] flags_d;
  logic                flag_flush_d;

  logic                unused_bits;

  assign unused_bits = ^{flags_q[0], ctrl_base_rd_index};
  assign pos_index   = PWORD_W'(pos_s1 >> BIT_W);
  assign pos_clear   = ~(CMD_WORD'(1) << pos_s1[BIT_W-1:0]);
  assign row_slot_d  = first_s1 ? wr_slot_q : row_slot_q;
  assign cur_index_d = first_s1 ? '0 : word_index_q;
  assign cur_word_d  = first_s1 ? '1 : word_q;

  always_comb begin
    cmd_flush_d   = 1'b0;
    flush_index_d = cur_index_d;
    flush_word_d  = cur_word_d;
    next_index_d  = cur_index_d;
    next_word_d   = cur_word_d;
    if (last_s1) begin
      cmd_flush_d = 1'b1;
    end else if (pos_index == cur_index_d) begin
      next_word_d = cur_word_d & pos_clear;
    end else begin
      cmd_flush_d  = 1'b1;
      next_index_d = pos_index;
      next_word_d  = pos_clear;
    end
    flags_d = {flag_s1, flags_q[CMD_WORD-1:1]};
    flag_flush_d = x_s1[BIT_W-1:0] == '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= '0;
      row_slot_q <= '0;
      word_index_q <= '0;
      word_q <= '1;
      flags_q <= '0;
    end else if (valid_s1) begin
      row_slot_q <= row_slot_d;
      word_index_q <= next_index_d;
      word_q <= next_word_d;
      flags_q <= flags_d;
      if (last_s1) begin
        wr_slot_q <= row_slot_d + 1'b1;
      end
    end
  end

  // Stage 3, RAM writes
  logic                cmd_we_s3;
  logic                flag_we_s3;
  logic                done_s3;
  logic                start_s3;
  logic                frame_s3;
  logic [  FROW_W-1:0] row_s3;
  logic [  SLOT_W-1:0] slot_s3;
  logic [ PWORD_W-1:0] cmd_index_s3;
  logic [CMD_WORD-1:0] cmd_word_s3;
  logic [ FLAG_AW-1:0] flag_index_s3;
  logic [CMD_WORD-1:0] flag_word_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_we_s3 <= 1'b0;
      flag_we_s3 <= 1'b0;
      done_s3 <= 1'b0;
      start_s3 <= 1'b0;
    end else begin
      cmd_we_s3 <= valid_s1 && cmd_flush_d;
      flag_we_s3 <= valid_s1 && flag_flush_d;
      done_s3 <= valid_s1 && last_s1;
      start_s3 <= valid_s1 && first_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      frame_s3 <= frame_s1;
      row_s3 <= row_s1;
      slot_s3 <= row_slot_d;
      cmd_index_s3 <= flush_index_d;
      cmd_word_s3 <= flush_word_d;
      flag_index_s3 <= FLAG_AW'(x_s1 >> BIT_W);
      flag_word_s3 <= flags_d;
    end
  end

  assign base_ctrl_start_valid = start_s3;
  assign base_ctrl_start_frame = frame_s3;
  assign base_ctrl_start_row = row_s3;
  assign base_ctrl_start_slot = slot_s3;
  assign base_ctrl_done_valid = done_s3;
  assign base_ctrl_done_frame = frame_s3;
  assign base_ctrl_done_row = row_s3;

  // Written words of every slot
  logic [SLOTS-1:0][PATH_WORDS_MAX-1:0] written_q;
  logic [PATH_WORDS_MAX-1:0] written_bit;

  assign written_bit = cmd_we_s3 ? (PATH_WORDS_MAX'(1) << cmd_index_s3[CMD_AW-1:0]) : '0;

  for (genvar s = 0; s < SLOTS; s++) begin : g_written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q[s] <= '0;
      end else if (slot_s3 == SLOT_W'(s) && (start_s3 || cmd_we_s3)) begin
        written_q[s] <= (start_s3 ? '0 : written_q[s]) | written_bit;
      end
    end
  end

  // Ring RAMs, one command and one flag bank per slot
  logic [SLOTS-1:0][CMD_WORD-1:0] cmd_rdata;
  logic [SLOTS-1:0][CMD_WORD-1:0] flag_rdata;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic cmd_write;
    logic flag_write;
    logic slot_read;

    assign cmd_write = cmd_we_s3 && slot_s3 == SLOT_W'(s);
    assign flag_write = flag_we_s3 && slot_s3 == SLOT_W'(s);
    assign slot_read = ctrl_base_rd_en
                       && (ctrl_base_rd_slot_a == SLOT_W'(s) || ctrl_base_rd_slot_b == SLOT_W'(s));

    csd_ram_sp #(
        .WIDTH(CMD_WORD),
        .DEPTH(PATH_WORDS_MAX)
    ) u_cmd_ram (
        .clk      (clk),
        .ram_en   (cmd_write || slot_read),
        .ram_we   (cmd_write),
        .ram_addr (cmd_write ? cmd_index_s3[CMD_AW-1:0] : ctrl_base_rd_index[CMD_AW-1:0]),
        .ram_wdata(cmd_word_s3),
        .ram_rdata(cmd_rdata[s])
    );

    csd_ram_sp #(
        .WIDTH(CMD_WORD),
        .DEPTH(FLAG_WORDS)
    ) u_flag_ram (
        .clk      (clk),
        .ram_en   (flag_write || slot_read),
        .ram_we   (flag_write),
        .ram_addr (flag_write ? flag_index_s3 : ctrl_base_rd_index[FLAG_AW-1:0]),
        .ram_wdata(flag_word_s3),
        .ram_rdata(flag_rdata[s])
    );
  end

  // Read data, unwritten words read as all MR
  logic [SLOT_W-1:0] rd_slot_a_q;
  logic [SLOT_W-1:0] rd_slot_b_q;
  logic              rd_written_a_q;
  logic              rd_written_b_q;

  always_ff @(posedge clk) begin
    if (ctrl_base_rd_en) begin
      rd_slot_a_q <= ctrl_base_rd_slot_a;
      rd_slot_b_q <= ctrl_base_rd_slot_b;
      rd_written_a_q <= written_q[ctrl_base_rd_slot_a][ctrl_base_rd_index[CMD_AW-1:0]];
      rd_written_b_q <= written_q[ctrl_base_rd_slot_b][ctrl_base_rd_index[CMD_AW-1:0]];
    end
  end

  assign base_ctrl_cmds_a = rd_written_a_q ? cmd_rdata[rd_slot_a_q] : '1;
  assign base_ctrl_cmds_b = rd_written_b_q ? cmd_rdata[rd_slot_b_q] : '1;
  assign base_ctrl_flags_a = flag_rdata[rd_slot_a_q];
  assign base_ctrl_flags_b = flag_rdata[rd_slot_b_q];

  assign base_chk_word_valid = cmd_we_s3;
  assign base_chk_word_index = cmd_index_s3;
  assign base_chk_word = cmd_word_s3;

endmodule
