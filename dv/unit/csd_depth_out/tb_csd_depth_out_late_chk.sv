// Unit testbench for csd_depth_out: a stream dropped at a late check just before
// the next frame's line 0 is due, run beside a twin whose sinks are both ready

module tb_csd_depth_out_late_chk;

  import csd_pkg::*;
  import csd_depth_out_pkg::*;

  localparam int W = W_MAX;
  localparam int P = W + 64;
  localparam int DELAY = 46 * P;
  localparam int LEAD = W / 2 + LEAD_BASE;
  localparam int H = 32;
  localparam int CUT_LINES = 19;
  localparam int HELD_LINE = 9;
  localparam int TAKE_UP = CUT_LINES + 2;
  localparam int LINES = TAKE_UP + 2 * H;
  localparam int BURST = 16;
  localparam longint T0 = 400;
  localparam longint WATCHDOG = T0 + longint'(LINES + 2 * DELAY / P + 8) * P;

  // Frame 0 is closed after 19 lines and frames 1 and 2 after one line each,
  // every line 0 entering gap1, gap2 or gap3 cycles after the line before, as
  // after a tuser[0] in mid-line. Frames 3 and 4 are whole. Every line 0 path
  // opens with W - 1 MR commands, the slowest path for the walker.
  // The check of frame 2's line 0 waits until frame 0's last line is due, W - 1
  // cycles after its release. With these gaps that is 73 cycles after frame 2's
  // line 0 is due, when its walker has just sent the first word of its second
  // map burst, and 3 cycles before frame 3's line 0 is due.
  int gap1 = (LEAD + W - 73) / 2 + 1;
  int gap2 = (LEAD + W - 73) / 2;
  int gap3 = 76;
  int held = 0;
  int path_lag = -1;
  int tail_at = 24;
  // 44 cycles past the check of frame 2's line 0, which comes W cycles after
  // the release of frame 0's last line
  int hold_to_rel = W + 44;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TS_W-1:0] now;
  longint cyc = 0;
  int errors = 0;
  assign now = TS_W'(cyc);

  always #1 clk = !clk;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR @%0d: %s", cyc, msg);
  endfunction

  // ---------------------------------------------------------------- frames
  function automatic int fnum_of(int g);
    if (g < CUT_LINES) return 0;
    if (g < TAKE_UP) return 1 + g - CUT_LINES;
    return 3 + (g - TAKE_UP) / H;
  endfunction

  function automatic int line_of(int g);
    if (g < CUT_LINES) return g;
    if (g < TAKE_UP) return 0;
    return (g - TAKE_UP) % H;
  endfunction

  function automatic longint ts_of(int g);
    longint t1 = T0 + longint'(CUT_LINES - 1) * P + gap1;
    if (g < CUT_LINES) return T0 + longint'(g) * P;
    if (g == CUT_LINES) return t1;
    if (g == CUT_LINES + 1) return t1 + gap2;
    return t1 + gap2 + gap3 + longint'(g - TAKE_UP) * P;
  endfunction

  function automatic longint release_of(int g);
    return ts_of(g) + DELAY;
  endfunction

  function automatic longint deadline_of(int g);
    return release_of(g) - LEAD;
  endfunction

  function automatic longint early_of(int g);
    return deadline_of(g) - W - 64;
  endfunction

  // The path of frame 3's line 0 comes path_lag cycles after its deadline
  // when path_lag is set, and every other path 40 cycles before the deadline
  function automatic longint avail_of(int g);
    if (g == TAKE_UP && path_lag >= 0) return deadline_of(g) + path_lag;
    return deadline_of(g) - 40;
  endfunction

  function automatic logic [31:0] cmd_word(int line, int k);
    logic [31:0] word = '0;
    for (int b = 0; b < 32; b++) begin
      if (k * 32 + b < 2 * W - 2) word[b] = (line == 0) ? (k * 32 + b < W - 1) : b[0];
    end
    return word;
  endfunction

  // ---------------------------------------------------------------- twins
  // Twin 0 has both sinks ready. Twin 1 holds the sink of stream held.
  localparam longint REL_CUT = T0 + longint'(CUT_LINES - 1) * P + DELAY;

  logic                      disp_tready[2];
  logic                      cmd_tready [2];
  logic                      disp_tvalid[2];
  logic           [    15:0] disp_tdata [2];
  logic           [     1:0] disp_tuser [2];
  logic                      disp_tlast [2];
  logic                      cmd_tvalid [2];
  logic           [    31:0] cmd_tdata  [2];
  logic           [     1:0] cmd_tuser  [2];
  logic                      cmd_tlast  [2];
  logic                      map_valid  [2];
  longint                    hold_from;
  longint                    hold_to;

  for (genvar d = 0; d < 2; d++) begin : g_twin
    logic                      meta_valid = 1'b0;
    csd_line_meta_t            meta = '0;
    logic                      meta_pop;
    csd_hold_t                 lbuf_hold;
    logic           [EYES-1:0] path_rd_en;
    csd_path_addr_t [EYES-1:0] path_rd_addr;
    csd_path_data_t [EYES-1:0] path_rd_data;
    csd_path_mark_t            path_avail = '0;
    csd_path_mark_t            path_hold;
    csd_map_word_t             map_word;
    csd_evt_t                  evt;
    csd_line_meta_t            meta_q[$];
    int                        meta_next = 0;
    int                        avail_next = 0;

    csd_depth_out u_dut (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .in_all_now            (now),
        .lbuf_synth_meta_valid (meta_valid),
        .lbuf_synth_meta       (meta),
        .synth_lbuf_meta_pop   (meta_pop),
        .synth_lbuf_hold       (lbuf_hold),
        .synth_path_rd_en      (path_rd_en),
        .synth_path_rd_addr    (path_rd_addr),
        .path_synth_rd_data    (path_rd_data),
        .path_synth_avail      (path_avail),
        .path_synth_next       ('0),
        .synth_path_hold       (path_hold),
        .disp_tvalid           (disp_tvalid[d]),
        .disp_tready           (disp_tready[d]),
        .disp_tdata            (disp_tdata[d]),
        .disp_tuser            (disp_tuser[d]),
        .disp_tlast            (disp_tlast[d]),
        .cmd_tvalid            (cmd_tvalid[d]),
        .cmd_tready            (cmd_tready[d]),
        .cmd_tdata             (cmd_tdata[d]),
        .cmd_tuser             (cmd_tuser[d]),
        .cmd_tlast             (cmd_tlast[d]),
        .depth_tstore_map_valid(map_valid[d]),
        .depth_tstore_map      (map_word),
        .depth_csr_evt         (evt)
    );

    always @(posedge clk) begin
      if (rst_n && meta_pop) void'(meta_q.pop_front());
      while (meta_next < LINES && ts_of(meta_next) + W + 4 <= cyc) begin
        csd_line_meta_t m;
        m = '0;
        m.frame = 1'(fnum_of(meta_next) % 2);
        m.line = LINE_W'(line_of(meta_next));
        m.seq = 16'(meta_next);
        m.ts = TS_W'(ts_of(meta_next));
        m.err = (meta_next == CUT_LINES - 1) || (meta_next == CUT_LINES) || (meta_next == CUT_LINES + 1);
        m.last = (meta_next >= TAKE_UP) && (line_of(meta_next) == H - 1);
        m.set.width = XW'(W);
        m.set.height = LINE_W'(H);
        m.set.out_delay = DLY_W'(DELAY);
        m.set.map_en = 1'b1;
        meta_q.push_back(m);
        meta_next++;
      end
      meta_valid <= (meta_q.size() != 0);
      if (meta_q.size() != 0) meta <= meta_q[0];

      while (avail_next < LINES && avail_of(avail_next) <= cyc) begin
        path_avail <= '{
            valid: 1'b1,
            frame: 1'(fnum_of(avail_next) % 2),
            num: MARK_NUM_W'(fnum_of(avail_next)),
            line: LINE_W'(line_of(avail_next) + 1)
        };
        avail_next++;
      end

      for (int p = 0; p < EYES; p++) begin
        path_rd_data[p] <= '0;
        if (path_rd_en[p]) begin
          path_rd_data[p].cmds  <= cmd_word(int'(path_rd_addr[p].line), int'(path_rd_addr[p].index));
          path_rd_data[p].flags <= '1;
        end
      end
    end

    if (d == 0) begin : g_ready
      assign disp_tready[d] = 1'b1;
      assign cmd_tready[d]  = 1'b1;
    end else begin : g_held
      assign disp_tready[d] = !(held == 0 && cyc >= hold_from && cyc < hold_to);
      assign cmd_tready[d]  = !(held == 1 && cyc >= hold_from && cyc < hold_to);
    end
  end

  // ---------------------------------------------------------------- monitors
  // The ready stream of twin 1 must match twin 0 in every cycle. The held
  // stream's lines are kept by twin, so that the line it takes up with can be
  // compared with twin 0's copy of that line.
  longint lines      [2][$];
  longint starts     [2][$];
  longint cur        [2];
  int     cur_beats  [2] = '{0, 0};
  int     mismatches = 0;
  longint check_at = -1;
  int     check_back = 0;
  longint drop_at = -1;
  int     pads = 0;
  longint pad_last = -1;
  longint walk_at = -1;
  bit     dropped = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      // Ready stream, cycle by cycle
      if (held == 1) begin
        if ({disp_tvalid[0], disp_tvalid[0] ? {disp_tdata[0], disp_tuser[0], disp_tlast[0]} : 19'h0}
            != {disp_tvalid[1], disp_tvalid[1] ? {disp_tdata[1], disp_tuser[1], disp_tlast[1]} : 19'h0}) begin
          mismatches++;
          if (mismatches <= 5) begin
            fail($sformatf("ready disparity stream differs from its twin: tvalid %0d %0d tdata %h %h tuser %0d %0d",
                           disp_tvalid[0], disp_tvalid[1], disp_tdata[0], disp_tdata[1],
                           disp_tuser[0], disp_tuser[1]));
          end
        end
      end else begin
        if ({cmd_tvalid[0], cmd_tvalid[0] ? {cmd_tdata[0], cmd_tuser[0], cmd_tlast[0]} : 35'h0}
            != {cmd_tvalid[1], cmd_tvalid[1] ? {cmd_tdata[1], cmd_tuser[1], cmd_tlast[1]} : 35'h0}) begin
          mismatches++;
          if (mismatches <= 5) begin
            fail($sformatf("ready command stream differs from its twin: tvalid %0d %0d tdata %h %h tuser %0d %0d",
                           cmd_tvalid[0], cmd_tvalid[1], cmd_tdata[0], cmd_tdata[1],
                           cmd_tuser[0], cmd_tuser[1]));
          end
        end
      end

      // Held stream's lines, kept by twin
      for (int d = 0; d < 2; d++) begin
        bit tv;
        bit tr;
        bit tl;
        longint b;
        tv = held ? cmd_tvalid[d] : disp_tvalid[d];
        tr = held ? cmd_tready[d] : disp_tready[d];
        tl = held ? cmd_tlast[d] : disp_tlast[d];
        b = held ? {30'h0, cmd_tdata[d], cmd_tuser[d]} : {46'h0, disp_tdata[d], disp_tuser[d]};
        if (tv && cur_beats[d] == 0 && (starts[d].size() == lines[d].size())) starts[d].push_back(cyc);
        if (tv && tr) begin
          cur[d] = (cur_beats[d] == 0) ? b : cur[d] * 64'd1000003 + b;
          cur_beats[d]++;
          if (tl) begin
            lines[d].push_back(cur[d] * 64'd4099 + longint'(cur_beats[d]));
            cur_beats[d] = 0;
          end
        end
      end

      // Check of frame 2's line 0 in twin 1
      if (g_twin[1].u_dut.u_window.fire
          && g_twin[1].u_dut.queue_meta_q[g_twin[1].u_dut.chk_slot].seq == 16'(CUT_LINES + 1)) begin
        check_at = cyc;
        check_back = int'(g_twin[1].u_dut.u_window.back_q);
        if (g_twin[1].u_dut.drop_start[held]) begin
          drop_at = cyc;
          dropped = 1'b1;
        end
      end
      if (g_twin[1].u_dut.u_walk.pad_fire && dropped) begin
        pads++;
        pad_last = cyc;
      end
      if (g_twin[1].u_dut.u_walk.start && g_twin[1].u_dut.u_walk.desc_walk.seq == 16'(TAKE_UP)) begin
        walk_at = cyc;
      end
    end

    if (cyc > WATCHDOG) begin
      $display("ERROR: cycle watchdog at %0d, lines %0d %0d", cyc, lines[0].size(), lines[1].size());
      $display("TB FAIL");
      $finish;
    end
  end

  initial begin
    int k;
    longint d3;
    void'($value$plusargs("held=%d", held));
    void'($value$plusargs("gap1=%d", gap1));
    void'($value$plusargs("gap2=%d", gap2));
    void'($value$plusargs("gap3=%d", gap3));
    void'($value$plusargs("path_lag=%d", path_lag));
    void'($value$plusargs("tail_at=%d", tail_at));
    void'($value$plusargs("hold_to=%d", hold_to_rel));

    // A held command sink stops before the first beat of frame 0's last line
    // and takes beats again hold_to cycles after its release. A held disparity
    // sink stops before the first beat of line 9, and the line then ends
    // tail_at cycles after the early check time of frame 2's line 0, which is
    // before that of frame 3's line 0.
    if (held == 1) begin
      hold_from = REL_CUT - 8;
      hold_to = REL_CUT + hold_to_rel;
    end else begin
      hold_from = T0 + longint'(HELD_LINE) * P + DELAY - 16;
      hold_to = early_of(CUT_LINES + 1) + tail_at - W;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (lines[0].size() < LINES && cyc < WATCHDOG) @(posedge clk);
    repeat (2 * P) @(posedge clk);

    d3 = deadline_of(TAKE_UP);
    $display("check of frame 2 line 0 at %0d, deadline of frame 3 line 0 %0d cycles later, %0d lines back, held stream %0s there",
             check_at - REL_CUT, d3 - check_at, check_back, dropped ? "dropped" : "kept");
    if (!dropped) fail("the held stream was not dropped at the check of frame 2's line 0");
    if (d3 - check_at < 1 || d3 - check_at > ABORT_CYCLES) begin
      fail("frame 3's line 0 is not due within the emptying after that check");
    end
    if (mismatches != 0) fail($sformatf("%0d cycles differ on the ready stream", mismatches));

    if (held == 0) begin
      // The disparity stream takes up with frame 3 at its release times
      $display("pads %0d, last %0d cycles after the check, frame 3 line 0 walked from %0d cycles after its deadline",
               pads, pad_last - drop_at, walk_at - d3);
      if (pads != BURST - 1) fail($sformatf("%0d pads, the cut is not after a burst's first word", pads));
      k = -1;
      foreach (starts[1][i]) if (k < 0 && starts[1][i] > drop_at) k = i;
      if (k < 0 || lines[1].size() - k != 2 * H) begin
        fail($sformatf("twin 1 sent %0d disparity lines after the drop, expected %0d",
                       (k < 0) ? 0 : lines[1].size() - k, 2 * H));
      end else begin
        for (int j = 0; j < 2 * H; j++) begin
          if (starts[1][k + j] != release_of(TAKE_UP + j)) begin
            fail($sformatf("frame %0d line %0d presented at %0d, released at %0d",
                           fnum_of(TAKE_UP + j), line_of(TAKE_UP + j), starts[1][k + j],
                           release_of(TAKE_UP + j)));
          end
          if (lines[1][k + j] != lines[0][TAKE_UP + j]) begin
            fail($sformatf("frame %0d line %0d differs from twin 0's", fnum_of(TAKE_UP + j),
                           line_of(TAKE_UP + j)));
          end
        end
      end
    end
    if (lines[0].size() != LINES) fail("twin 0 did not send every line");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
