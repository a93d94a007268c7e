// Unit testbench for csd_depth_out: a disparity stream that takes up again after a
// frame closed early and a run of one-line frames

module tb_csd_depth_out_takeup_run;

  import csd_pkg::*;
  import csd_depth_out_pkg::*;

  localparam int W = 64;
  localparam int P = W + 64;
  localparam int DELAY = 47 * P;
  localparam int LEAD = W / 2 + LEAD_BASE;
  localparam int H = 32;
  localparam int CUT_LINES = 19;
  localparam int GAP = 52;
  localparam int RUN = 3;
  localparam int RUN_GAP = 56;
  localparam int FRAMES = 1 + RUN + 2;
  localparam int LINES = CUT_LINES + RUN + 2 * H;
  localparam int CMD_WORDS = W / 16;
  localparam longint T0 = 400;
  localparam longint WATCHDOG = T0 + longint'(LINES + 2 * DELAY / P + 8) * P;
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

  // Frames and line times
  // Frame 0 is closed after 19 lines, and frames 1 to RUN are one line each,
  // every line 0 entering GAP or RUN_GAP cycles after the line before, as after
  // a tuser[0] in mid-line. The two frames after the run are whole.
  function automatic int fnum_of(int g);
    if (g < CUT_LINES) return 0;
    if (g < CUT_LINES + RUN) return 1 + g - CUT_LINES;
    return 1 + RUN + (g - CUT_LINES - RUN) / H;
  endfunction

  function automatic int line_of(int g);
    if (g < CUT_LINES + RUN) return (g < CUT_LINES) ? g : 0;
    return (g - CUT_LINES - RUN) % H;
  endfunction

  function automatic longint ts_of(int g);
    longint t1 = T0 + longint'(CUT_LINES - 1) * P + GAP;
    if (g < CUT_LINES) return T0 + longint'(g) * P;
    if (g < CUT_LINES + RUN) return t1 + longint'(g - CUT_LINES) * RUN_GAP;
    return t1 + longint'(RUN) * RUN_GAP + longint'(g - CUT_LINES - RUN) * P;
  endfunction

  function automatic longint release_of(int g);
    return ts_of(g) + DELAY;
  endfunction

  // First line of frame f, and W + 64 cycles before the deadline of that line
  function automatic int first_of(int f);
    if (f == 0) return 0;
    if (f <= RUN) return CUT_LINES + f - 1;
    return CUT_LINES + RUN + (f - 1 - RUN) * H;
  endfunction

  function automatic longint early_of(int f);
    return release_of(first_of(f)) - LEAD - W - 64;
  endfunction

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
    while (meta_next < LINES && ts_of(meta_next) + W + 4 <= cyc) begin
      csd_line_meta_t m;
      m = '0;
      m.frame = 1'(fnum_of(meta_next) % 2);
      m.line = LINE_W'(line_of(meta_next));
      m.seq = 16'(meta_next);
      m.ts = TS_W'(ts_of(meta_next));
      m.err = (meta_next < CUT_LINES + RUN) && (meta_next + 1 == first_of(fnum_of(meta_next) + 1));
      m.last = (fnum_of(meta_next) > RUN) && (line_of(meta_next) == H - 1);
      m.set.width = XW'(W);
      m.set.height = LINE_W'(H);
      m.set.out_delay = DLY_W'(DELAY);
      meta_q.push_back(m);
      meta_next++;
    end
    meta_valid <= (meta_q.size() != 0);
    if (meta_q.size() != 0) meta <= meta_q[0];

    while (avail_next < LINES && release_of(avail_next) - LEAD - 40 <= cyc) begin
      path_avail <= '{
          valid: 1'b1,
          frame: 1'(fnum_of(avail_next) % 2),
          num: MARK_NUM_W'(fnum_of(avail_next)),
          line: LINE_W'(line_of(avail_next) + 1)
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

  // The disparity sink stops before the first beat of frame 0's line 9 and
  // takes beats again so that the line ends about tail_end cycles from the
  // release of frame 1's line 0 (+tail_end=). The check of line 14 drops the
  // rest of frame 0.
  // With +chk_after= the sink stops in line 17 instead, which the check of
  // frame 1's line 0 needs, and the line ends exactly that many cycles after
  // the check cycle. That check waits for line 17 to be due, after the early
  // times of the next line 0s.
  localparam longint REL_RUN = T0 + longint'(CUT_LINES - 1) * P + GAP + DELAY;
  localparam int NEED_LINE = CUT_LINES - 2;
  localparam longint CHK_AT = T0 + longint'(NEED_LINE) * P + DELAY + W - 1;
  int     held_line = 9;
  int     tail_end = -140;
  int     chk_after = 0;
  bit     at_chk = 1'b0;
  longint hold_from = T0 + 9 * P + DELAY - 16;
  longint hold_to = REL_RUN - 140 - W;
  longint drop_at[$];

  always @(posedge clk) begin
    disp_tready <= !(cyc >= hold_from && cyc < hold_to);
  end

  // ---------------------------------------------------------------- monitors
  int     out_g      [2] = '{0, 0};
  int     out_beat   [2] = '{0, 0};
  bit     presented  [2] = '{0, 0};
  longint last_end   [2] = '{-1, -1};
  int     exact      [2] = '{0, 0};
  int     zero_beats = 0;
  int     overruns = 0;
  longint tail_end_at = -1;
  int     first_kept = -1;
  bit     sent_frame [FRAMES];

  // Frames after frame 0 that the disparity stream sends, from the first one
  // whose line 0 has its early time at or after the end of the held line
  function automatic bit disp_sends(int g);
    if (g <= held_line) return 1'b1;
    if (g < CUT_LINES || first_kept < 0) return 1'b0;
    return fnum_of(g) >= first_kept;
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
          bit one_line = (g >= CUT_LINES) && (g < CUT_LINES + RUN);
          if (s == 1 && out_beat[s] == CMD_WORDS - 1) exp[31:30] = 2'b00;
          if (s == 0 && !presented[0] && tail_end_at >= 0 && first_kept < 0) begin
            fail("the disparity stream sends before any frame is due by the rule");
          end
          if (g >= LINES) begin
            fail($sformatf("stream %0d sends after the last line", s));
          end else begin
            if (!presented[s]) begin
              longint due_start = release_of(g);
              presented[s] = 1'b1;
              if (last_end[s] + 1 > due_start) due_start = last_end[s] + 1;
              if (s == 0 && g >= CUT_LINES) sent_frame[fnum_of(g)] = 1'b1;
              if (s == 0 && g >= CUT_LINES && !disp_sends(g)) begin
                fail($sformatf("disparity stream sends frame %0d line %0d, which the rule drops",
                               fnum_of(g), line_of(g)));
              end
              if (cyc != due_start) begin
                fail($sformatf("stream %0d frame %0d line %0d presented at %0d, due at %0d", s,
                               fnum_of(g), line_of(g), cyc, due_start));
              end else begin
                exact[s]++;
              end
            end
            if (tr) begin
              // Lines of the one-line frames have no path and go out as late lines
              if (s == 0 && g == held_line && (td == '0 || zero_beats > 0)) begin
                if (td != '0) fail($sformatf("disparity beat %0d of the held line after a zero", out_beat[s]));
                zero_beats++;
              end else if (!one_line && td != exp) begin
                fail($sformatf("stream %0d frame %0d line %0d beat %0d: %h, expected %h", s,
                               fnum_of(g), line_of(g), out_beat[s], td, exp));
              end
              if (tl != (out_beat[s] == beats - 1)) begin
                fail($sformatf("stream %0d frame %0d line %0d beat %0d: tlast %0d", s, fnum_of(g),
                               line_of(g), out_beat[s], tl));
              end
              if (out_beat[s] == beats - 1) begin
                last_end[s] = cyc;
                if (s == 0 && g == held_line) begin
                  tail_end_at = cyc;
                  // The rule's take-up frame from the cycle the line ended
                  for (int f = 1; f < FRAMES && first_kept < 0; f++) begin
                    if (tail_end_at <= early_of(f)) first_kept = f;
                  end
                end
                out_beat[s] = 0;
                presented[s] = 1'b0;
                out_g[s]++;
                if (s == 0) begin
                  while (out_g[0] < LINES && !disp_sends(out_g[0])) out_g[0]++;
                end
              end else begin
                out_beat[s]++;
              end
            end
          end
        end
      end

      if (u_dut.drop_start[0]) drop_at.push_back(cyc);
      if (u_dut.drop_start[1] || u_dut.drop_more[1]) fail("the command stream drops");
      if (evt.overrun) overruns++;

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

  // Published path hold
  // csd_path counts frames by the parity changes of the hold, so the hold must
  // enter every frame, never move back within one and never pass its end.
  int             hold_f = 0;
  csd_path_mark_t hold_last = '0;

  function automatic int lines_of(int f);
    if (f == 0) return CUT_LINES;
    if (f <= RUN) return 1;
    return H;
  endfunction

  always @(posedge clk) begin
    if (rst_n && path_hold.valid) begin
      if (hold_last.valid && path_hold.frame != hold_last.frame) begin
        hold_f++;
      end else if (hold_last.valid && path_hold.line < hold_last.line) begin
        fail($sformatf("path hold moves back from line %0d to %0d of frame %0d", hold_last.line,
                       path_hold.line, hold_f));
      end
      if (hold_f < FRAMES && int'(path_hold.line) > lines_of(hold_f)) begin
        fail($sformatf("path hold at line %0d of frame %0d, which has %0d lines", path_hold.line,
                       hold_f, lines_of(hold_f)));
      end
      hold_last <= path_hold;
    end
  end

  initial begin
    int want;
    int dropped;
    if ($value$plusargs("tail_end=%d", tail_end)) hold_to = REL_RUN + tail_end - W;
    if ($value$plusargs("chk_after=%d", chk_after)) begin
      at_chk = 1'b1;
      held_line = NEED_LINE;
      hold_from = T0 + longint'(held_line) * P + DELAY - 16;
      hold_to = CHK_AT + chk_after - W;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (out_g[1] < LINES && cyc < WATCHDOG) @(posedge clk);
    repeat (400) @(posedge clk);

    $display("line %0d ended at %0d, early times of frames 1 to 5 at %0d %0d %0d %0d %0d, take-up with frame %0d",
             held_line, tail_end_at - REL_RUN, early_of(1) - REL_RUN, early_of(2) - REL_RUN,
             early_of(3) - REL_RUN, early_of(4) - REL_RUN, early_of(5) - REL_RUN, first_kept);
    if (first_kept < 1) fail("the held line did not end");
    if (at_chk) begin
      if (early_of(1) >= CHK_AT) fail("the check of frame 1's line 0 does not wait for line 17");
      if (drop_at.size() == 0 || drop_at[0] != CHK_AT + 1) begin
        fail($sformatf("the disparity stream is not dropped in the cycle after the check at %0d",
                       CHK_AT - REL_RUN));
      end
      $display("line 17 ended %0d cycles after the check of frame 1's line 0", tail_end_at - CHK_AT);
      if (tail_end_at - CHK_AT != chk_after) fail("the run missed its end cycle");
    end
    dropped = 0;
    for (int f = 1; f < FRAMES; f++) begin
      if (f < first_kept) begin
        dropped += (f <= RUN) ? 1 : H;
        if (sent_frame[f]) fail($sformatf("frame %0d sent, the rule drops it", f));
      end else if (!sent_frame[f]) begin
        fail($sformatf("frame %0d dropped, the rule keeps it", f));
      end
    end
    want = (CUT_LINES - held_line - 1) + dropped + ((zero_beats > 0) ? 1 : 0);
    $display("exact releases %0d/%0d, zero beats of the held line %0d, overruns %0d (expected %0d)",
             exact[0], exact[1], zero_beats, overruns, want);
    $display("path hold entered %0d frames after frame 0", hold_f);
    if (hold_f < FRAMES - 1) fail("the path hold missed a frame");
    if (out_g[1] != LINES) fail("not every command line left");
    if (out_g[0] != LINES) fail("disparity lines missing");
    if (overruns != want) fail("overrun count");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
