// Unit testbench for csd_depth_out: a disparity drop at the least line period

module tb_csd_depth_out_drop;

  import csd_pkg::*;
  import csd_depth_out_pkg::*;

  localparam int W = W_MAX;
  localparam int P = W + 64;
  localparam int DELAY = 46 * P;
  localparam int LEAD = W / 2 + LEAD_BASE;
  localparam int H = 16;
  localparam int FRAMES = 6;
  localparam int FRAME_LINES = H + DELAY / P + 4;
  localparam int WORDS = W / 8;
  localparam int CMD_WORDS = W / 16;
  localparam int HELD_LINE = 5;
  localparam int CHECKED_LINE = 10;
  localparam int BURST = 16;
  localparam longint T0 = 400;
  localparam longint WATCHDOG = T0 + (FRAMES + 1) * FRAME_LINES * P;
  localparam logic [15:0] PIX_ZERO_D = 16'h0100;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic           [TS_W-1:0] now;
  logic                      meta_valid = 1'b0;
  csd_line_meta_t            meta = '0;
  logic                      meta_pop;
  csd_hold_t                 lbuf_hold;
  logic           [EYES-1:0] path_rd_en;
  csd_path_addr_t [EYES-1:0] path_rd_addr;
  csd_path_data_t [EYES-1:0] path_rd_data;
  csd_path_mark_t            path_avail = '0;
  csd_path_mark_t            path_hold;
  logic                      disp_tvalid;
  logic                      disp_tready = 1'b1;
  logic           [    15:0] disp_tdata;
  logic           [     1:0] disp_tuser;
  logic                      disp_tlast;
  logic                      cmd_tvalid;
  logic                      cmd_tready = 1'b1;
  logic           [    31:0] cmd_tdata;
  logic           [     1:0] cmd_tuser;
  logic                      cmd_tlast;
  logic                      map_valid;
  csd_map_word_t             map_word;
  csd_evt_t                  evt;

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
      .disp_tvalid           (disp_tvalid),
      .disp_tready           (disp_tready),
      .disp_tdata            (disp_tdata),
      .disp_tuser            (disp_tuser),
      .disp_tlast            (disp_tlast),
      .cmd_tvalid            (cmd_tvalid),
      .cmd_tready            (cmd_tready),
      .cmd_tdata             (cmd_tdata),
      .cmd_tuser             (cmd_tuser),
      .cmd_tlast             (cmd_tlast),
      .depth_tstore_map_valid(map_valid),
      .depth_tstore_map      (map_word),
      .depth_csr_evt         (evt)
  );

  always #1 clk = !clk;

  longint         cyc = 0;
  int             errors = 0;
  assign now = TS_W'(cyc);

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR @%0d: %s", cyc, msg);
  endfunction

  // Line times: every line exactly P after the one before, and each path
  // just before its deadline, except the line before the checked one, whose
  // path comes at a different offset from its deadline in every frame. In
  // the last frame the checked line's path comes during the emptying.
  int offset_of[FRAMES] = '{-3, -1, 0, 1, 2, 0};

  function automatic longint ts_of(int g);
    return T0 + longint'(g / H) * FRAME_LINES * P + longint'(g % H) * P;
  endfunction

  function automatic longint release_of(int g);
    return ts_of(g) + DELAY;
  endfunction

  function automatic longint avail_of(int g);
    longint deadline = release_of(g) - LEAD;
    if (g % H == CHECKED_LINE - 1) return deadline + offset_of[g/H];
    if (g % H == CHECKED_LINE && g / H == FRAMES - 1) return deadline - P + 2;
    return deadline - 3;
  endfunction

  // A cut line is padded to the end of its burst or of the line
  function automatic int burst_end(int words);
    int padded = (words + BURST - 1) / BURST * BURST;
    return (padded < WORDS) ? padded : WORDS;
  endfunction

  // Path of d = 0 everywhere: ML and MR in turn, every flag set
  function automatic logic [31:0] cmd_word(int k);
    logic [31:0] word = '0;
    for (int b = 0; b < 32; b++) begin
      if (k * 32 + b < 2 * W - 2) word[b] = b[0];
    end
    return word;
  endfunction

  // ---------------------------------------------------------------- drivers
  csd_line_meta_t meta_q[$];
  int             meta_next = 0;
  int             avail_next = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n && meta_pop) void'(meta_q.pop_front());
    while (meta_next < FRAMES * H && ts_of(meta_next) + W + 4 <= cyc) begin
      csd_line_meta_t m;
      m = '0;
      m.frame = 1'((meta_next / H) % 2);
      m.line = LINE_W'(meta_next % H);
      m.seq = 16'(meta_next);
      m.ts = TS_W'(ts_of(meta_next));
      m.last = (meta_next % H == H - 1);
      m.set.width = XW'(W);
      m.set.height = LINE_W'(H);
      m.set.out_delay = DLY_W'(DELAY);
      m.set.map_en = 1'b1;
      meta_q.push_back(m);
      meta_next++;
    end
    meta_valid <= (meta_q.size() != 0);
    if (meta_q.size() != 0) meta <= meta_q[0];

    while (avail_next < FRAMES * H && avail_of(avail_next) <= cyc) begin
      path_avail <= '{
          valid: 1'b1,
          frame: 1'((avail_next / H) % 2),
          num: MARK_NUM_W'((avail_next / H)),
          line: LINE_W'(avail_next % H + 1)
      };
      avail_next++;
    end

    for (int p = 0; p < EYES; p++) begin
      path_rd_data[p] <= {$urandom, $urandom};
      if (path_rd_en[p]) begin
        path_rd_data[p].cmds  <= cmd_word(int'(path_rd_addr[p].index));
        path_rd_data[p].flags <= '1;
      end
    end
  end

  // The disparity sink stops inside the held line, so that the walker stalls
  // just after the first word of the second burst of the line after it, and
  // takes beats again after the check of the checked line
  int hold_from = 112;

  always @(posedge clk) begin
    int     f;
    longint rel;
    f = int'((cyc - T0) / (FRAME_LINES * P));
    if (f < 0 || f >= FRAMES) f = 0;
    rel = release_of(f * H + HELD_LINE);
    disp_tready <= !(cyc >= rel + hold_from && cyc < rel + 5 * P - LEAD - P + 40);
  end

  // ---------------------------------------------------------------- monitors
  // Stream 0 sends lines 0 to HELD_LINE of every frame, stream 1 every line
  int     out_g      [2] = '{0, 0};
  int     out_beat   [2] = '{0, 0};
  bit     presented  [2] = '{0, 0};
  int     exact      [2] = '{0, 0};
  int     late_cmd = 0;
  int     overruns = 0;
  int     map_g = 0;
  int     map_idx = 0;
  int     walked [FRAMES];
  int     pads   [FRAMES];
  longint check_at [FRAMES];
  longint handed_at [FRAMES];
  longint checked_at;
  int     blocked = 0;
  int     blocked_peak = 0;
  int     handed_in_flush = 0;

  function automatic bit disp_sends(int g);
    return (g % H) <= HELD_LINE;
  endfunction

  task automatic monitor_cycle();
    begin
      for (int s = 0; s < 2; s++) begin
        bit tv = s ? cmd_tvalid : disp_tvalid;
        bit tr = s ? cmd_tready : disp_tready;
        bit tl = s ? cmd_tlast : disp_tlast;
        bit [31:0] td = s ? cmd_tdata : {16'h0, disp_tdata};
        if (tv) begin
          int g = out_g[s];
          int beats = s ? CMD_WORDS : W;
          bit [31:0] exp = s ? cmd_word(out_beat[s]) : {16'h0, PIX_ZERO_D};
          if (s == 1 && out_beat[s] == CMD_WORDS - 1) exp[31:30] = 2'b00;
          if (g >= FRAMES * H) begin
            fail($sformatf("stream %0d sends after the last line", s));
          end else begin
            if (!presented[s]) begin
              presented[s] = 1'b1;
              if (cyc != release_of(g)) begin
                fail($sformatf("stream %0d frame %0d line %0d presented at %0d, release %0d", s,
                               g / H, g % H, cyc, release_of(g)));
              end else begin
                exact[s]++;
              end
            end
            if (tr) begin
              // The line before the checked one is late in the frames whose
              // path comes after its deadline, and its commands are zero
              if (s == 1 && g % H == CHECKED_LINE - 1 && td == '0 && td != exp) begin
                if (out_beat[s] == 0) late_cmd++;
              end else if (td != exp) begin
                fail($sformatf("stream %0d frame %0d line %0d beat %0d: %h, expected %h", s,
                               g / H, g % H, out_beat[s], td, exp));
              end
              if (tl != (out_beat[s] == beats - 1)) begin
                fail($sformatf("stream %0d frame %0d line %0d beat %0d: tlast %0d", s, g / H,
                               g % H, out_beat[s], tl));
              end
              if (out_beat[s] == beats - 1) begin
                out_beat[s] = 0;
                presented[s] = 1'b0;
                out_g[s]++;
                if (s == 0) begin
                  while (out_g[0] < FRAMES * H && !disp_sends(out_g[0])) out_g[0]++;
                end
              end else begin
                out_beat[s]++;
              end
            end
          end
        end
      end

      // Map: the lines sent whole, then the cut line walked and padded to the
      // end of its burst without last
      if (map_valid) begin
        int f = map_g / H;
        bit cut = (map_g % H == HELD_LINE + 1);
        if (map_g >= FRAMES * H || int'(map_word.line) != map_g % H
            || map_word.frame != 1'(f % 2) || int'(map_word.index) != map_idx) begin
          fail($sformatf("map word f%0d l%0d i%0d, expected frame %0d line %0d word %0d",
                         map_word.frame, map_word.line, map_word.index, f, map_g % H, map_idx));
        end else if (!cut) begin
          if (map_word.data != {MAP_PIX{PIX_ZERO_D}} || map_word.last != (map_idx == WORDS - 1)) begin
            fail($sformatf("map frame %0d line %0d word %0d: %h last %0d", f, map_g % H, map_idx,
                           map_word.data, map_word.last));
          end
        end else begin
          if (map_word.last) fail($sformatf("map frame %0d cut line word %0d has last", f, map_idx));
          if (map_word.data == '0) pads[f]++;
          else if (pads[f] == 0 && map_word.data == {MAP_PIX{PIX_ZERO_D}}) walked[f]++;
          else fail($sformatf("map frame %0d cut line word %0d: %h", f, map_idx, map_word.data));
        end
        map_idx++;
        if ((!cut && map_idx == WORDS) || (cut && pads[f] > 0 && map_idx % BURST == 0)) begin
          map_idx = 0;
          map_g = cut ? (f + 1) * H : map_g + 1;
        end
      end

      // The drop, the hand-off of the line before the checked one, every cycle
      // in which the line control waits during the emptying with a line it
      // could hand, and every line handed during the emptying
      if (u_dut.drop_start[0]) check_at[int'((cyc - T0) / (FRAME_LINES * P))] = cyc;
      if (u_dut.drop_start[1]) fail("the command stream drops");
      if (u_dut.issue && int'(u_dut.line_q.line) == CHECKED_LINE - 1) begin
        handed_at[int'((cyc - T0) / (FRAME_LINES * P))] = cyc;
      end
      if (u_dut.issue && int'(u_dut.line_q.line) == CHECKED_LINE) checked_at = cyc;
      if (u_dut.issue && (|u_dut.flush)) handed_in_flush++;
      if (int'(u_dut.state_q) == 4 && (u_dut.avail_q || u_dut.dead_q) && !u_dut.issue
          && (|u_dut.flush)) begin
        blocked++;
        if (blocked > blocked_peak) blocked_peak = blocked;
      end else begin
        blocked = 0;
      end
      if (evt.overrun) overruns++;
      if (evt.line_err || evt.map_done || evt.dram_err) fail("unexpected event bit");

      if (cyc > WATCHDOG) begin
        $display("ERROR: cycle watchdog at %0d", cyc);
        $display("TB FAIL");
        $finish;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) monitor_cycle();
  end

  initial begin
    for (int f = 0; f < FRAMES; f++) begin
      walked[f] = 0;
      pads[f] = 0;
      check_at[f] = -1;
      handed_at[f] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (out_g[1] < FRAMES * H && cyc < WATCHDOG) @(posedge clk);
    repeat (400) @(posedge clk);

    for (int f = 0; f < FRAMES; f++) begin
      $display("frame %0d: path of line %0d %0d cycles after its deadline, handed %0d cycles after the check, map line %0d cut after %0d words, %0d zero words",
               f, CHECKED_LINE - 1, offset_of[f], handed_at[f] - check_at[f], HELD_LINE + 1,
               walked[f], pads[f]);
      if (check_at[f] < 0) fail($sformatf("frame %0d: the disparity stream did not drop", f));
      if (handed_at[f] > check_at[f]) fail($sformatf("frame %0d: line %0d handed after the check", f,
                                                     CHECKED_LINE - 1));
      if (walked[f] <= BURST || walked[f] + pads[f] != burst_end(walked[f])) begin
        fail($sformatf("frame %0d: cut after %0d words with %0d pads", f, walked[f], pads[f]));
      end
    end
    $display("line control held during the emptying: up to %0d cycles in a row, %0d lines handed during it, line %0d of the last frame handed %0d cycles before its deadline",
             blocked_peak, handed_in_flush, CHECKED_LINE,
             release_of((FRAMES - 1) * H + CHECKED_LINE) - LEAD - checked_at);
    if (blocked_peak != 0) fail("the emptying of the disparity stream held a command line back");
    if (handed_in_flush == 0) fail("no line was handed during the emptying");
    if (checked_at > release_of((FRAMES - 1) * H + CHECKED_LINE) - LEAD) fail("checked line handed late");
    $display("exact releases %0d/%0d, late command lines %0d, overruns %0d", exact[0], exact[1],
             late_cmd, overruns);
    if (out_g[1] != FRAMES * H) fail("not every command line left");
    if (out_g[0] != FRAMES * H) fail("disparity lines missing");
    if (exact[1] != FRAMES * H || exact[0] != FRAMES * (HELD_LINE + 1)) fail("a line left late");
    if (overruns != FRAMES * (H - HELD_LINE - 1)) fail("overrun count");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
