// Base path builder and the ring of base paths
//
// A fused row is turned into its 2W-2 commands as it arrives. Every command
// is MR except the ML of pixel x + 1, which sits at position x + r(x), so the
// builder only clears bits and writes a word when the next ML leaves it.
// Words that no ML touches are never written, and a per-slot bitmap of
// written words makes them read as all MR. Beside each base's own flags we
// keep a near plane, set where the fused row and the row before it differ by
// at most PATH_NEAR at the block sample, which the lines between the two rows
// need for their flags. The ring itself is a few banked one-port RAMs per
// array, commands, flags and near bits, with a short write queue each.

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
    output logic [       PSET_W-1:0] base_ctrl_start_pset,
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
    output logic [     CMD_WORD-1:0] base_ctrl_near_b,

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
  localparam int unsigned PAIR_WORDS = W_MAX / 8;
  localparam int unsigned PAIR_AW = $clog2(PAIR_WORDS);
  // Largest step of r between two fine rows at a block sample that keeps the
  // lines between them flagged
  localparam int unsigned PATH_NEAR = 2;

  // Stage 1, ML position
  logic              valid_s1;
  logic              first_s1;
  logic              last_s1;
  logic              frame_s1;
  logic [PSET_W-1:0] pset_s1;
  logic [FROW_W-1:0] row_s1;
  logic [    XW-1:0] x_s1;
  logic              flag_s1;
  logic [    XW-1:0] r_s1;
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
      pset_s1 <= dense_path_fused.pset;
      row_s1 <= dense_path_fused.row;
      x_s1 <= dense_path_fused.x;
      flag_s1 <= dense_path_fused.flag;
      r_s1 <= dense_path_fused.r;
      pos_s1 <= POS_W'(dense_path_fused.x) + POS_W'(dense_path_fused.r);
    end
  end

  // Block samples of the row before
  // The samples of blocks 2p and 2p + 1 (x = 8p + 2 and 8p + 6) share one word,
  // read at x = 8p and rewritten with the new row's samples at x = 8p + 6, so
  // the one-port RAM never sees a read and a write in the same cycle.
  logic            pair_rd;
  logic            pair_wr;
  logic            pair_rd_q;
  logic [2*XW-1:0] pair_rdata;
  logic [2*XW-1:0] pair_prev_q;
  logic [  XW-1:0] sample_lo_q;
  logic [  XW-1:0] sample_prev;
  logic [    XW:0] sample_step;
  logic            sample_near;
  logic            block_near_q;

  assign pair_rd = valid_s1 && x_s1[2:0] == 3'd0;
  assign pair_wr = valid_s1 && x_s1[2:0] == 3'd6;
  assign sample_prev = x_s1[2] ? pair_prev_q[2*XW-1:XW] : pair_prev_q[XW-1:0];
  assign sample_step = (r_s1 >= sample_prev) ? {1'b0, r_s1} - {1'b0, sample_prev}
                                             : {1'b0, sample_prev} - {1'b0, r_s1};
  assign sample_near = row_s1 != '0 && sample_step <= (XW + 1)'(PATH_NEAR);

  csd_ram_sp #(
      .WIDTH(2 * XW),
      .DEPTH(PAIR_WORDS)
  ) u_samples (
      .clk      (clk),
      .ram_en   (pair_rd || pair_wr),
      .ram_we   (pair_wr),
      .ram_addr (PAIR_AW'(x_s1 >> 3)),
      .ram_wdata({r_s1, sample_lo_q}),
      .ram_rdata(pair_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_rd_q <= 1'b0;
    end else begin
      pair_rd_q <= pair_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_rd_q) begin
      pair_prev_q <= pair_rdata;
    end
    if (valid_s1 && x_s1[1:0] == 2'd2) begin
      block_near_q <= sample_near;
      if (!x_s1[2]) begin
        sample_lo_q <= r_s1;
      end
    end
  end

  // Stage 2, word assembly
  logic [  SLOT_W-1:0] wr_slot_q;
  logic [  SLOT_W-1:0] row_slot_q;
  logic [ PWORD_W-1:0] word_index_q;
  logic [CMD_WORD-1:0] word_q;
  logic [CMD_WORD-1:0] flags_q;
  logic [CMD_WORD-1:0] near_q;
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
  logic [CMD_WORD-1:0] near_d;
  logic                flag_flush_d;

  logic                unused_bits;

  assign unused_bits = ^{flags_q[0], near_q[3:0], ctrl_base_rd_index};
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
    near_d = (x_s1[1:0] == 2'd3) ? {{4{block_near_q}}, near_q[CMD_WORD-1:4]} : near_q;
    flag_flush_d = x_s1[BIT_W-1:0] == '1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q <= '0;
      row_slot_q <= '0;
      word_index_q <= '0;
      word_q <= '1;
      flags_q <= '0;
      near_q <= '0;
    end else if (valid_s1) begin
      row_slot_q <= row_slot_d;
      word_index_q <= next_index_d;
      word_q <= next_word_d;
      flags_q <= flags_d;
      near_q <= near_d;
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
  logic [  PSET_W-1:0] pset_s3;
  logic [  FROW_W-1:0] row_s3;
  logic [  SLOT_W-1:0] slot_s3;
  logic [ PWORD_W-1:0] cmd_index_s3;
  logic [CMD_WORD-1:0] cmd_word_s3;
  logic [ FLAG_AW-1:0] flag_index_s3;
  logic [CMD_WORD-1:0] flag_word_s3;
  logic [CMD_WORD-1:0] near_word_s3;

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
      pset_s3 <= pset_s1;
      row_s3 <= row_s1;
      slot_s3 <= row_slot_d;
      cmd_index_s3 <= flush_index_d;
      cmd_word_s3 <= flush_word_d;
      flag_index_s3 <= FLAG_AW'(x_s1 >> BIT_W);
      flag_word_s3 <= flags_d;
      near_word_s3 <= near_d;
    end
  end

  assign base_ctrl_start_valid = start_s3;
  assign base_ctrl_start_frame = frame_s3;
  assign base_ctrl_start_pset = pset_s3;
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

  // Ring RAMs
  // Commands (k = 0), flags (k = 1) and near bits (k = 2) each sit in BANKS RAMs. Slot s is held by
  // bank s mod BANKS at rows s / BANKS, a power of two words per slot and 256
  // words per bank, so every bank maps to one 256x32 macro. The two bases of an
  // interval are consecutive slots, so they sit in two banks and are read in the
  // same cycle. Reads come first, and the builder's writes queue behind a read of
  // their bank. A queued word is written before any read can reach it, because its
  // slot is still being built or has only just been completed.
  localparam int unsigned RAM_WORDS = 256;
  localparam int unsigned CMD_SLOTS_PER_BANK = ((RAM_WORDS >> CMD_AW) < SLOTS / 2)
                                               ? (RAM_WORDS >> CMD_AW) : SLOTS / 2;
  localparam int unsigned FLAG_SLOTS_PER_BANK = ((RAM_WORDS >> FLAG_AW) < SLOTS / 2)
                                                ? (RAM_WORDS >> FLAG_AW) : SLOTS / 2;
  // A base takes at most one command write a cycle, and a window of n cycles
  // crosses at most (n + 2W) / 32 + 4 words of two rows, against n - n / 8
  // free cycles of the bank, which leaves at most W_MAX / 128 + 1 queued
  // (four at least).
  localparam int unsigned CMD_QUEUE = (W_MAX / 128 + 1 > 4) ? W_MAX / 128 + 1 : 4;
  // One flag word per 32 pixels waits for one read at most
  localparam int unsigned FLAG_QUEUE = 2;

  logic [2:0]               wr_req;
  logic [2:0][  SLOT_W-1:0] wr_slot;
  logic [2:0][  CMD_AW-1:0] wr_index;
  logic [2:0][CMD_WORD-1:0] wr_word;
  logic [2:0][CMD_WORD-1:0] rd_data_a;
  logic [2:0][CMD_WORD-1:0] rd_data_b;
  logic                     unused_near_a;

  assign wr_req   = {flag_we_s3, flag_we_s3, cmd_we_s3};
  assign wr_slot  = {slot_s3, slot_s3, slot_s3};
  assign wr_index = {CMD_AW'(flag_index_s3), CMD_AW'(flag_index_s3), cmd_index_s3[CMD_AW-1:0]};
  assign wr_word  = {near_word_s3, flag_word_s3, cmd_word_s3};

  for (genvar k = 0; k < 3; k++) begin : g_ring
    localparam int unsigned AW = (k == 0) ? CMD_AW : FLAG_AW;
    localparam int unsigned PER_BANK = (k == 0) ? CMD_SLOTS_PER_BANK : FLAG_SLOTS_PER_BANK;
    localparam int unsigned BANKS = SLOTS / PER_BANK;
    localparam int unsigned BANK_W = $clog2(BANKS);
    localparam int unsigned QUEUE = (k == 0) ? CMD_QUEUE : FLAG_QUEUE;
    localparam int unsigned ENTRY_W = SLOT_W + AW + CMD_WORD;

    if (PER_BANK < 2 || BANKS < 2) begin : g_bad_shape
      $error("csd_path_base: ring banks need two to eight slots each");
    end

    // Write queue
    logic [        ENTRY_W-1:0]               in_entry;
    logic [        ENTRY_W-1:0]               queue_head;
    logic [        ENTRY_W-1:0]               head;
    logic                                     queue_empty;
    logic                                     queue_full;
    logic [$clog2(QUEUE+1)-1:0]               queue_count;
    logic                                     head_valid;
    logic [         SLOT_W-1:0]               head_slot;
    logic [             AW-1:0]               head_index;
    logic [       CMD_WORD-1:0]               head_word;
    logic                                     head_write;
    logic                                     queue_push;
    logic                                     queue_pop;
    logic [          BANKS-1:0]               bank_read;
    logic [         BANK_W-1:0]               bank_a;
    logic [         BANK_W-1:0]               bank_b;
    logic [         BANK_W-1:0]               bank_a_q;
    logic [         BANK_W-1:0]               bank_b_q;
    logic [          BANKS-1:0][CMD_WORD-1:0] bank_rdata;
    logic                                     unused_queue;

    assign in_entry = {wr_slot[k], AW'(wr_index[k]), wr_word[k]};
    assign head = queue_empty ? in_entry : queue_head;
    assign head_valid = !queue_empty || wr_req[k];
    assign {head_slot, head_index, head_word} = head;
    assign bank_a = ctrl_base_rd_slot_a[BANK_W-1:0];
    assign bank_b = ctrl_base_rd_slot_b[BANK_W-1:0];
    assign head_write = head_valid && !bank_read[head_slot[BANK_W-1:0]];
    assign queue_pop = !queue_empty && head_write;
    assign queue_push = wr_req[k] && !(queue_empty && head_write);
    assign unused_queue = ^{queue_full, queue_count};

    csd_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(QUEUE)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .fifo_push (queue_push),
        .fifo_wdata(in_entry),
        .fifo_pop  (queue_pop),
        .fifo_rdata(queue_head),
        .fifo_empty(queue_empty),
        .fifo_full (queue_full),
        .fifo_count(queue_count)
    );

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic                              bank_write;
      logic [                BANK_W-1:0] bank_id;
      logic [$clog2(PER_BANK << AW)-1:0] rd_addr;

      assign bank_id = BANK_W'(b);
      assign bank_read[b] = ctrl_base_rd_en && (bank_a == bank_id || bank_b == bank_id);
      assign bank_write = head_write && head_slot[BANK_W-1:0] == bank_id;
      assign rd_addr = (bank_a == bank_id)
                       ? {ctrl_base_rd_slot_a[SLOT_W-1:BANK_W], ctrl_base_rd_index[AW-1:0]}
                       : {ctrl_base_rd_slot_b[SLOT_W-1:BANK_W], ctrl_base_rd_index[AW-1:0]};

      csd_ram_sp #(
          .WIDTH(CMD_WORD),
          .DEPTH(PER_BANK << AW)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_write || bank_read[b]),
          .ram_we   (bank_write),
          .ram_addr (bank_write ? {head_slot[SLOT_W-1:BANK_W], head_index} : rd_addr),
          .ram_wdata(head_word),
          .ram_rdata(bank_rdata[b])
      );
    end

    always_ff @(posedge clk) begin
      if (ctrl_base_rd_en) begin
        bank_a_q <= bank_a;
        bank_b_q <= bank_b;
      end
    end

    assign rd_data_a[k] = bank_rdata[bank_a_q];
    assign rd_data_b[k] = bank_rdata[bank_b_q];
  end

  // Read data, unwritten words all MR
  logic rd_written_a_q;
  logic rd_written_b_q;

  always_ff @(posedge clk) begin
    if (ctrl_base_rd_en) begin
      rd_written_a_q <= written_q[ctrl_base_rd_slot_a][ctrl_base_rd_index[CMD_AW-1:0]];
      rd_written_b_q <= written_q[ctrl_base_rd_slot_b][ctrl_base_rd_index[CMD_AW-1:0]];
    end
  end

  assign base_ctrl_cmds_a = rd_written_a_q ? rd_data_a[0] : '1;
  assign base_ctrl_cmds_b = rd_written_b_q ? rd_data_b[0] : '1;
  assign base_ctrl_flags_a = rd_data_a[1];
  assign base_ctrl_flags_b = rd_data_b[1];
  assign base_ctrl_near_b = rd_data_b[2];
  assign unused_near_a = ^rd_data_a[2];

  assign base_chk_word_valid = cmd_we_s3;
  assign base_chk_word_index = cmd_index_s3;
  assign base_chk_word = cmd_word_s3;

endmodule
