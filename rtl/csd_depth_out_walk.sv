// Disparity walker: path commands in, packed disparity words out.
// Each line's path is read one word ahead and walked two commands per cycle,
// keeping q = l - r - OFFSET, so an ML emits the disparity of left pixel l
// and the last pixel W - 1 is emitted after the final command. Pixels are
// range-checked, packed eight to a word, masked with the line's path flags and
// sent both to the output FIFO and, when the map is enabled, to csd_tstore.
// A drop stops the line at once, but a map burst already begun is completed
// with zero words, because csd_tstore queues a burst's words ahead of its job.
// The padded words never carry last, so a cut line is not counted as written.

module csd_depth_out_walk
  import csd_pkg::*;
  import csd_depth_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Drop of the disparity stream
    input logic top_walk_abort,

    // Line descriptors
    input  logic            desc_walk_valid,
    input  csd_depth_walk_t desc_walk,
    output logic            walk_desc_pop,

    // Path read port
    output logic           walk_path_rd_en,
    output csd_path_addr_t walk_path_rd_addr,
    input  csd_path_data_t path_walk_rd_data,

    // Disparity words
    input  logic            [WQ_C_W-1:0] disp_walk_held,
    output logic                         walk_disp_push,
    output csd_depth_word_t              walk_disp_word,

    // Map copy
    output logic          depth_tstore_map_valid,
    output csd_map_word_t depth_tstore_map,

    // Line finished with its path
    output logic            walk_top_done,
    output csd_depth_walk_t walk_top_done_desc
);

  localparam int unsigned POS_W = $clog2(CMD_WORD / 2);
  localparam int unsigned PQ_C_W = $clog2(PATHQ_DEPTH + 1);
  localparam int unsigned FLAG_SHIFT = $clog2(CMD_WORD);
  localparam int unsigned SUB_W = $clog2(MAP_PIX);
  localparam logic signed [Q_W-1:0] D_TOP = Q_W'(D_MAX);

  // Line state
  logic                              active_q;
  csd_depth_walk_t                   desc_q;
  logic             [   PWORD_W-1:0] words_q;
  logic             [   PWORD_W-1:0] fwords_q;
  logic             [     YCW_W-1:0] last_word_q;
  logic             [        XW-1:0] late_end_q;
  logic                              start;

  // Walk state
  logic             [     POS_W-1:0] pos_q;
  logic             [   PWORD_W-1:0] cword_q;
  logic                              final_q;
  logic signed      [       Q_W-1:0] q_q;
  logic             [        XW-1:0] l_q;

  // Path reads
  logic                              rd_cmd_ok;
  logic                              rd_flag_ok;
  logic                              rd_flag;
  logic                              rd_issue;
  logic                              last_flag_q;
  logic                              rd_q;
  logic                              rd_flag_q;
  csd_path_addr_t                    rd_addr_q;
  logic                              pend_q;
  logic                              pend_flag_q;
  logic             [   PWORD_W-1:0] cmd_rd_idx_q;
  logic             [   PWORD_W-1:0] flag_rd_idx_q;
  logic             [   PWORD_W-1:0] flag_recv_q;

  // Command and flag words
  logic             [  CMD_WORD-1:0] cmdq_rdata;
  logic                              cmdq_empty;
  logic                              cmdq_full;
  logic             [    PQ_C_W-1:0] cmdq_count;
  logic                              cmdq_pop;
  logic             [  CMD_WORD-1:0] flagq_rdata;
  logic                              flagq_empty;
  logic                              flagq_full;
  logic             [    PQ_C_W-1:0] flagq_count;
  logic                              flagq_pop;

  // One step
  logic                              room;
  logic             [        XW-1:0] l_hi_d;
  logic             [   PWORD_W-1:0] flag_need_q;
  logic                              flag_ok;
  logic                              pair_step;
  logic                              final_step;
  logic                              late_step;
  logic                              step;
  logic                              line_end;
  logic                              pair_last;
  logic             [           1:0] pair_cmd;
  logic             [           1:0] step_n;
  logic signed      [       Q_W-1:0] step_v0;
  logic signed      [       Q_W-1:0] q_d;
  csd_depth_wline_t                  wline;

  // Stage 1, emitted pixels
  logic                              s1_valid;
  logic             [           1:0] s1_n;
  logic             [        XW-1:0] s1_x;
  logic signed      [       Q_W-1:0] s1_v0;
  logic signed      [       Q_W-1:0] s1_v1;
  csd_depth_wline_t                  s1_line;

  // Stage 2, range checked
  logic                              s2_valid;
  logic             [           1:0] s2_n;
  logic             [        XW-1:0] s2_x;
  csd_depth_pix_t                    s2_p0;
  csd_depth_pix_t                    s2_p1;
  csd_depth_wline_t                  s2_line;
  csd_depth_pix_t                    p0_d;
  csd_depth_pix_t                    p1_d;

  // Stage 3, packed words
  csd_depth_word_t                   asm_q;
  csd_depth_word_t                   slot_d;
  csd_depth_word_t                   word_d;
  logic             [     SUB_W-1:0] sub0;
  logic             [     SUB_W-1:0] sub1;
  logic                              word_done;
  logic                              spill;
  logic                              s3_valid;
  csd_depth_word_t                   s3_word;
  logic             [     YCW_W-1:0] s3_index;
  csd_depth_wline_t                  s3_line;

  // Stage 4, flags applied
  logic             [   MAP_PIX-1:0] flag_byte;
  csd_depth_word_t                   flagged;
  logic             [AXI_DATA_W-1:0] map_data;
  logic                              s4_valid;
  csd_depth_word_t                   s4_word;
  logic                              s4_map_valid;
  csd_map_word_t                     s4_map;

  // Map burst completed after a drop
  logic             [     YCW_W-1:0] s4_last_word;
  logic                              map_open_q;
  logic                              map_frame_q;
  csd_line_set_t                     map_set_q;
  logic             [    LINE_W-1:0] map_line_q;
  logic             [     YCW_W-1:0] map_index_q;
  logic             [     YCW_W-1:0] map_last_word_q;
  logic                              pad_q;
  logic                              pad_fire;
  logic                              pad_line_end;
  logic                              pad_end;
  csd_map_word_t                     pad_word;

  // Checker taps
  logic                              unused_ok;

  // Line start and end
  assign start = !active_q && desc_walk_valid && !top_walk_abort && !pad_q;
  assign walk_desc_pop = start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (top_walk_abort) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (line_end) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      desc_q <= desc_walk;
      words_q <= PWORD_W'(desc_walk.set.width >> 4);
      fwords_q <= PWORD_W'(desc_walk.set.width >> 5);
      last_word_q <= YCW_W'((desc_walk.set.width >> SUB_W) - 1'b1);
      late_end_q <= desc_walk.set.width - XW'(2);
    end
  end

  assign walk_top_done = line_end && !top_walk_abort;
  assign walk_top_done_desc = desc_q;

  // Path reads, commands and flags in turn
  // Reads leave from registers, so the words of two reads can be on their way at
  // once.
  assign rd_cmd_ok = active_q && !desc_q.late && (cmd_rd_idx_q < words_q) && !top_walk_abort
                  && ((32'(cmdq_count) + 32'(rd_q && !rd_flag_q) + 32'(pend_q && !pend_flag_q))
                      < PATHQ_DEPTH);
  assign rd_flag_ok = active_q && !desc_q.late && (flag_rd_idx_q < fwords_q) && !top_walk_abort
                   && ((32'(flagq_count) + 32'(rd_q && rd_flag_q) + 32'(pend_q && pend_flag_q))
                       < PATHQ_DEPTH);
  assign rd_flag = rd_flag_ok && (!rd_cmd_ok || !last_flag_q);
  assign rd_issue = rd_cmd_ok || rd_flag_ok;

  assign walk_path_rd_en = rd_q;
  assign walk_path_rd_addr = rd_addr_q;

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      rd_addr_q <= '{line: desc_q.line, index: rd_flag ? flag_rd_idx_q : cmd_rd_idx_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= 1'b0;
      rd_flag_q <= 1'b0;
      pend_q <= 1'b0;
      pend_flag_q <= 1'b0;
      last_flag_q <= 1'b0;
      cmd_rd_idx_q <= '0;
      flag_rd_idx_q <= '0;
      flag_recv_q <= '0;
    end else begin
      rd_q <= rd_issue;
      pend_q <= rd_q;
      pend_flag_q <= rd_flag_q;
      if (rd_issue) begin
        rd_flag_q   <= rd_flag;
        last_flag_q <= rd_flag;
      end
      if (start) begin
        cmd_rd_idx_q  <= '0;
        flag_rd_idx_q <= '0;
        flag_recv_q   <= '0;
      end else begin
        if (rd_issue && !rd_flag) begin
          cmd_rd_idx_q <= cmd_rd_idx_q + 1'b1;
        end
        if (rd_issue && rd_flag) begin
          flag_rd_idx_q <= flag_rd_idx_q + 1'b1;
        end
        if (pend_q && pend_flag_q) begin
          flag_recv_q <= flag_recv_q + 1'b1;
        end
      end
    end
  end

  csd_fifo #(
      .WIDTH(CMD_WORD),
      .DEPTH(PATHQ_DEPTH)
  ) u_cmdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pend_q && !pend_flag_q && !top_walk_abort),
      .fifo_wdata(path_walk_rd_data.cmds),
      .fifo_pop  (cmdq_pop || (top_walk_abort && !cmdq_empty)),
      .fifo_rdata(cmdq_rdata),
      .fifo_empty(cmdq_empty),
      .fifo_full (cmdq_full),
      .fifo_count(cmdq_count)
  );

  csd_fifo #(
      .WIDTH(CMD_WORD),
      .DEPTH(PATHQ_DEPTH)
  ) u_flagq (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pend_q && pend_flag_q && !top_walk_abort),
      .fifo_wdata(path_walk_rd_data.flags),
      .fifo_pop  (flagq_pop || (top_walk_abort && !flagq_empty)),
      .fifo_rdata(flagq_rdata),
      .fifo_empty(flagq_empty),
      .fifo_full (flagq_full),
      .fifo_count(flagq_count)
  );

  // Step conditions
  // A step may leave up to WALK_SLACK words in flight, and the flag word of the
  // highest pixel it can emit must already be here.
  assign room = 32'(disp_walk_held) <= (WORDQ_WORDS - WALK_SLACK);
  assign flag_ok = (flag_recv_q > flag_need_q) || (flag_recv_q == fwords_q);
  assign pair_step = active_q && !desc_q.late && !final_q && !cmdq_empty && flag_ok && room
                  && !top_walk_abort;
  assign final_step = active_q && !desc_q.late && final_q && flag_ok && room && !top_walk_abort;
  assign late_step = active_q && desc_q.late && room && !top_walk_abort;
  assign step = pair_step || final_step || late_step;
  assign line_end = final_step || (late_step && (l_q == late_end_q));

  // A line has W - 1 command pairs, so its last word holds 15 of them
  assign pair_last = (cword_q == words_q - 1'b1) && (pos_q == POS_W'(CMD_WORD / 2 - 2));
  assign pair_cmd = cmdq_rdata[{pos_q, 1'b0}+:2];
  assign cmdq_pop = pair_step && ((pos_q == '1) || pair_last);

  // Command step
  // An ML (0) at q emits q and then steps q up, and an MR steps q down.
  always_comb begin
    step_n = 2'd1;
    step_v0 = q_q;
    q_d = q_q;
    if (late_step) begin
      step_n = 2'd2;
    end else if (pair_step) begin
      step_n  = 2'(!pair_cmd[0]) + 2'(!pair_cmd[1]);
      step_v0 = pair_cmd[0] ? q_q - 1'b1 : q_q;
      unique case (pair_cmd)
        2'b00:   q_d = q_q + Q_W'(2);
        2'b11:   q_d = q_q - Q_W'(2);
        default: q_d = q_q;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
      cword_q <= '0;
      final_q <= 1'b0;
      q_q <= '0;
      l_q <= '0;
    end else if (start) begin
      pos_q <= '0;
      cword_q <= '0;
      final_q <= 1'b0;
      q_q <= -Q_W'(desc_walk.set.offset);
      l_q <= '0;
    end else if (step) begin
      q_q <= q_d;
      l_q <= l_q + XW'(step_n);
      if (pair_step) begin
        pos_q <= pos_q + 1'b1;
        if (pos_q == '1) begin
          cword_q <= cword_q + 1'b1;
        end
        if (pair_last) begin
          final_q <= 1'b1;
        end
      end
    end
  end

  assign wline = '{
          late: desc_q.late,
          frame: desc_q.frame,
          line: desc_q.line,
          set: desc_q.set,
          last_word: last_word_q
      };

  // Flag word of pixel l + 1, kept ahead so that the step enable has no adder
  assign l_hi_d = l_q + XW'(step_n) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_need_q <= '0;
    end else if (start) begin
      flag_need_q <= '0;
    end else if (step) begin
      flag_need_q <= PWORD_W'(l_hi_d >> FLAG_SHIFT);
    end
  end

  // Stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= step && (step_n != 2'd0) && !top_walk_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s1_n <= step_n;
      s1_x <= l_q;
      s1_v0 <= step_v0;
      s1_v1 <= q_q + 1'b1;
      s1_line <= wline;
    end
  end

  // Stage 2, range check
  always_comb begin
    p0_d.valid = !s1_line.late && (s1_v0 >= 0) && (s1_v0 <= D_TOP);
    p0_d.d = D_W'(s1_v0);
    p1_d.valid = !s1_line.late && (s1_v1 >= 0) && (s1_v1 <= D_TOP);
    p1_d.d = D_W'(s1_v1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !top_walk_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_n <= s1_n;
      s2_x <= s1_x;
      s2_p0 <= p0_d;
      s2_p1 <= p1_d;
      s2_line <= s1_line;
    end
  end

  // Stage 3, pack by column
  // A second pixel past slot 7 opens the next word.
  assign sub0 = s2_x[SUB_W-1:0];
  assign sub1 = sub0 + 1'b1;
  assign word_done = s2_valid && ((sub0 == '1) || ((s2_n == 2'd2) && (sub1 == '1)));
  assign spill = s2_valid && (s2_n == 2'd2) && (sub0 == '1);

  always_comb begin
    for (int i = 0; i < MAP_PIX; i++) begin
      if (sub0 == SUB_W'(i)) begin
        slot_d[i] = s2_p0;
      end else if ((s2_n == 2'd2) && (sub1 == SUB_W'(i))) begin
        slot_d[i] = s2_p1;
      end else begin
        slot_d[i] = asm_q[i];
      end
    end
    word_d = slot_d;
    if (spill) begin
      word_d[0] = asm_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      asm_q <= slot_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= word_done && !top_walk_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (word_done) begin
      s3_word  <= word_d;
      s3_index <= YCW_W'(s2_x >> SUB_W);
      s3_line  <= s2_line;
    end
  end

  // Stage 4, path flags
  assign flag_byte = flagq_rdata[{s3_index[1:0], 3'b000}+:MAP_PIX];
  assign flagq_pop = s3_valid && !s3_line.late && (s3_index[1:0] == 2'b11) && !top_walk_abort;

  always_comb begin
    for (int i = 0; i < MAP_PIX; i++) begin
      if (s3_word[i].valid && flag_byte[i]) begin
        flagged[i] = s3_word[i];
      end else begin
        flagged[i] = '0;
      end
      map_data[16*i+:16] = {7'b0, flagged[i]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_map_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid && !top_walk_abort;
      s4_map_valid <= s3_valid && s3_line.set.map_en && !top_walk_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_word <= flagged;
      s4_last_word <= s3_line.last_word;
      s4_map <= '{
          frame: s3_line.frame,
          set: s3_line.set,
          line: s3_line.line,
          index: s3_index,
          last: s3_index == s3_line.last_word,
          data: map_data
      };
    end
  end

  // Open map burst
  localparam int unsigned BURST_W = 4;

  // csd_tstore counts a line as written at a last word, and it ends the burst
  // at the line's last word by itself, so a pad leaves last clear
  assign pad_word = '{
          frame: map_frame_q,
          set: map_set_q,
          line: map_line_q,
          index: map_index_q + 1'b1,
          last: 1'b0,
          data: '0
      };
  // Pads go out one a cycle. csd_tstore reserved room for the whole burst at its
  // first word, and the walker's next line waits for the last pad.
  assign pad_fire = pad_q;
  assign pad_line_end = (map_index_q + 1'b1) == map_last_word_q;
  assign pad_end = pad_line_end || (pad_word.index[BURST_W-1:0] == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_open_q <= 1'b0;
      pad_q <= 1'b0;
    end else begin
      if (s4_map_valid) begin
        map_open_q <= !s4_map.last && (s4_map.index[BURST_W-1:0] != '1);
      end else if (pad_fire && pad_end) begin
        map_open_q <= 1'b0;
      end
      if (top_walk_abort && map_open_q && !pad_q && !s4_map_valid) begin
        pad_q <= 1'b1;
      end else if (pad_fire) begin
        pad_q <= !pad_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s4_map_valid) begin
      map_frame_q <= s4_map.frame;
      map_set_q <= s4_map.set;
      map_line_q <= s4_map.line;
      map_index_q <= s4_map.index;
      map_last_word_q <= s4_last_word;
    end else if (pad_fire) begin
      map_index_q <= pad_word.index;
    end
  end

  assign walk_disp_push = s4_valid;
  assign walk_disp_word = s4_word;
  assign depth_tstore_map_valid = s4_map_valid || pad_fire;
  assign depth_tstore_map = pad_fire ? pad_word : s4_map;

  assign unused_ok = ^{cmdq_full, flagq_empty, flagq_full};

endmodule
