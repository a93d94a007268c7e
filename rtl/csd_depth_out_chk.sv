// Checker for csd_depth_out

// Resets are sampled by disable iff, which is not a synchronous use in the design
/* verilator lint_off SYNCASYNCNET */

module csd_depth_out_chk
  import csd_pkg::*;
  import csd_depth_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Streams, disparity first
    input logic [1:0]         str_tvalid,
    input logic [1:0]         str_tready,
    input logic [1:0][  31:0] str_tdata,
    input logic [1:0][   1:0] str_tuser,
    input logic [1:0]         str_tlast,
    input logic [1:0][XW-1:0] str_beats,

    // Path reads, walker on port 0
    input logic           [EYES-1:0] path_rd_en,
    input csd_path_addr_t [EYES-1:0] path_rd_addr,
    input logic                      walk_pend,
    input logic                      cmd_pend,
    input logic                      cmd_pend_late,

    // Walker and word FIFO
    input logic [WQ_C_W-1:0] words_held,
    input logic              word_push,
    input logic              flag_word_needed,
    input logic              flag_word_here,

    // Map copy
    input logic          map_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input csd_map_word_t map_word,
    /* verilator lint_on UNUSEDSIGNAL */

    // Holds and queue
    input csd_hold_t                         lbuf_hold,
    input logic      [$clog2(LINEQ_DEPTH):0] lineq_used,

    // Drops, disparity first
    input logic [1:0][$clog2(LINEQ_DEPTH):0] str_taken,
    input logic [1:0]                        str_take,
    input logic [1:0]                        str_flush,
    input logic [1:0]                        str_busy,
    input logic [1:0]                        stage_start,
    input logic [1:0][           OWED_W-1:0] owed,
    input logic [1:0][                  3:0] lost,
    input logic [1:0]                        drop_start,
    input logic [1:0]                        drop_more,
    input logic [1:0]                        start_held,
    input logic                              late_line
);

  logic          [       1:0][XW-1:0] count_q;
  logic          [       1:0]         hs;
  logic                               lbuf_seen_q;
  logic          [LSEQ_W-1:0]         lbuf_seq_q;
  logic          [LSEQ_W-1:0]         lbuf_step;
  logic                               map_open_d;
  logic                               map_open_q;
  logic                               map_cut_q;
  csd_line_set_t                      map_set_q;

  // Beats per line
  for (genvar s = 0; s < 2; s++) begin : g_str
    assign hs[s] = str_tvalid[s] && str_tready[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[s] <= '0;
      end else if (hs[s]) begin
        count_q[s] <= str_tlast[s] ? '0 : count_q[s] + 1'b1;
      end
    end

    // AXI4-Stream hold
    assert property (@(posedge clk) disable iff (!rst_n)
      str_tvalid[s] && !str_tready[s] |=> str_tvalid[s])
    else $error("csd_depth_out: stream %0d dropped tvalid before tready", s);
    assert property (@(posedge clk) disable iff (!rst_n)
      str_tvalid[s] && !str_tready[s]
      |=> $stable(
        str_tdata[s]
    ) && $stable(
        str_tuser[s]
    ) && $stable(
        str_tlast[s]
    ))
    else $error("csd_depth_out: stream %0d changed a waiting beat", s);

    // Line framing
    assert property (@(posedge clk) disable iff (!rst_n)
      str_tvalid[s] |-> (str_tlast[s] == (count_q[s] == str_beats[s] - 1'b1)))
    else $error("csd_depth_out: stream %0d tlast at beat %0d of %0d", s, count_q[s], str_beats[s]);
    assert property (@(posedge clk) disable iff (!rst_n)
      str_tvalid[s] && str_tuser[s][0] |-> (count_q[s] == '0))
    else $error("csd_depth_out: stream %0d tuser[0] inside a line", s);
  end

  // Disparity beat format
  assert property (@(posedge clk) disable iff (!rst_n)
    str_tvalid[0] |-> (str_tdata[0][31:9] == '0) && (str_tdata[0][8] || (str_tdata[0][7:0] == '0)))
  else $error("csd_depth_out: disparity beat %h has stray bits", str_tdata[0][15:0]);

  // Path read latency
  assert property (@(posedge clk) disable iff (!rst_n) path_rd_en[0] |-> ##PATH_RD_LAT walk_pend)
  else $error("csd_depth_out: walker read without capture");
  assert property (@(posedge clk) disable iff (!rst_n) walk_pend |-> $past(
      path_rd_en[0], PATH_RD_LAT
  ))
  else $error("csd_depth_out: walker capture without read");
  assert property (@(posedge clk) disable iff (!rst_n)
    path_rd_en[1] |-> ##PATH_RD_LAT (cmd_pend && !cmd_pend_late))
  else $error("csd_depth_out: command read without capture");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pend && !cmd_pend_late |-> $past(
      path_rd_en[1], PATH_RD_LAT
  ))
  else $error("csd_depth_out: command capture without read");

  for (genvar p = 0; p < EYES; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
      path_rd_en[p] |-> (32'(path_rd_addr[p].index) < PATH_WORDS_MAX))
    else $error("csd_depth_out: port %0d reads word %0d", p, path_rd_addr[p].index);
  end

  // Word FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n) 32'(words_held) <= WORDQ_WORDS)
  else $error("csd_depth_out: word FIFO past %0d words", WORDQ_WORDS);
  assert property (@(posedge clk) disable iff (!rst_n) word_push |=> !word_push [* 3])
  else $error("csd_depth_out: word FIFO written in consecutive slots");
  assert property (@(posedge clk) disable iff (!rst_n) flag_word_needed |-> flag_word_here)
  else $error("csd_depth_out: path flags not fetched in time");

  // Map words inside the line
  assert property (@(posedge clk) disable iff (!rst_n)
    map_valid |-> (32'(map_word.index) < YC_WORDS_MAX))
  else $error("csd_depth_out: map word index %0d", map_word.index);

  // A map line that a drop of the disparity stream cut is never ended with
  // last, so csd_tstore does not count it as written. A last word in the
  // drop's first cycle was walked before it and ends a whole line.
  assign map_open_d = map_valid ? !map_word.last : map_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_open_q <= 1'b0;
      map_cut_q  <= 1'b0;
    end else begin
      map_open_q <= map_open_d;
      if (str_flush[0] && map_open_d) begin
        map_cut_q <= 1'b1;
      end else if (map_valid && (map_word.index == '0)) begin
        map_cut_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) map_valid && map_word.last |-> !map_cut_q)
  else $error("csd_depth_out: map line %0d cut by a drop ends with last", map_word.line);

  // One set for every word of a map line, pads included
  always_ff @(posedge clk) begin
    if (map_valid && (map_word.index == '0)) begin
      map_set_q <= map_word.set;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    map_valid && (map_word.index != '0) |-> (map_word.set == map_set_q))
  else
    $error(
        "csd_depth_out: map line %0d changed its set at word %0d", map_word.line, map_word.index
    );

  // Line queue and lbuf hold
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lineq_used) <= LINEQ_DEPTH)
  else $error("csd_depth_out: line queue overflow");

  // Drops
  for (genvar s = 0; s < 2; s++) begin : g_drop
    assert property (@(posedge clk) disable iff (!rst_n) 32'(str_taken[s]) <= LINEQ_DEPTH)
    else $error("csd_depth_out: stream %0d finished a line it was not handed", s);
    assert property (@(posedge clk) disable iff (!rst_n) str_take[s] |-> !str_flush[s])
    else $error("csd_depth_out: stream %0d handed a line while emptied", s);
    assert property (@(posedge clk) disable iff (!rst_n) stage_start[s] |-> !str_busy[s])
    else $error("csd_depth_out: stream %0d started a line while finishing one", s);
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(owed[s]) + 32'(lost[s]) + 1 < (1 << OWED_W))
    else $error("csd_depth_out: stream %0d overrun count overflow", s);
  end

  assign lbuf_step = lbuf_hold.seq - lbuf_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_seen_q <= 1'b0;
      lbuf_seq_q  <= '0;
    end else if (lbuf_hold.valid) begin
      lbuf_seen_q <= 1'b1;
      lbuf_seq_q  <= lbuf_hold.seq;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    lbuf_seen_q |-> lbuf_hold.valid && !lbuf_step[LSEQ_W-1])
  else $error("csd_depth_out: lbuf hold moved back or dropped");

  // Drops and late lines
  cov_depth_out_disp_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_start[0]);
  cov_depth_out_cmd_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_start[1]);
  cov_depth_out_late_line :
  cover property (@(posedge clk) disable iff (!rst_n) late_line);

  // Window check edges
  cov_depth_out_drop_more :
  cover property (@(posedge clk) disable iff (!rst_n) |drop_more);
  cov_depth_out_start_held :
  cover property (@(posedge clk) disable iff (!rst_n) |start_held);

endmodule

bind csd_depth_out csd_depth_out_chk u_csd_depth_out_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .str_tvalid      ({cmd_tvalid, disp_tvalid}),
    .str_tready      ({cmd_tready, disp_tready}),
    .str_tdata       ({cmd_tdata, 16'h0000, disp_tdata}),
    .str_tuser       ({cmd_tuser, disp_tuser}),
    .str_tlast       ({cmd_tlast, disp_tlast}),
    .str_beats       ({cmd_beats, disp_beats}),
    .path_rd_en      (synth_path_rd_en),
    .path_rd_addr    (synth_path_rd_addr),
    .walk_pend       (u_walk.pend_q),
    .cmd_pend        (u_cmd.pend_q),
    .cmd_pend_late   (u_cmd.pend_late_q),
    .words_held      (disp_walk_held),
    .word_push       (walk_disp_push),
    .flag_word_needed(u_walk.s3_valid && !u_walk.s3_line.late),
    .flag_word_here  (!u_walk.flagq_empty),
    .map_valid       (walk_map_valid),
    .map_word        (walk_map),
    .lbuf_hold       (synth_lbuf_hold),
    .lineq_used      (wr_ptr_q - rt_ptr_q),
    .str_taken       ({ctl_ptr_q - done_ptr_q[1], ctl_ptr_q - done_ptr_q[0]}),
    .str_take        (take),
    .str_flush       (flush),
    .str_busy        (rel_busy),
    .stage_start     ({read_pop, walk_pop}),
    .owed            ({owed_q[1], owed_q[0]}),
    .lost            (lost),
    .drop_start      (drop_start),
    .drop_more       (drop_more),
    .start_held      ({u_cmd_rel.start_held, u_disp_rel.start_held}),
    .late_line       (evt_q.late_line)
);
