// Unit testbench for csd_depth_out: a held stream that takes up again after a frame closed early

module tb_csd_depth_out_takeup;

  import csd_pkg::*;
  import csd_depth_out_pkg::*;

  localparam int W = W_MAX;
  localparam int P = W + 64;
  localparam int DELAY = 46 * P;
  localparam int LEAD = W / 2 + LEAD_BASE;
  localparam int H = 32;
  localparam int CUT_LINES = 19;
  localparam int GAP = 20;
  localparam int HELD_LINE = 9;
  localparam int FRAME_LINES = H + DELAY / P + 4;
  localparam int LINES = CUT_LINES + 2 * H;
  localparam int CMD_WORDS = W / 16;
  localparam longint T0 = 400;
  localparam longint WATCHDOG = T0 + longint'(CUT_LINES + 2 * FRAME_LINES) * P;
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
  // Frame 0 is closed after 19 lines, and frame 1's line 0 enters GAP cycles
  // after its line 18, as after a tuser[0] in mid-line. Frames 1 and 2 are whole.
  function automatic int fnum_of(int g);
    return (g < CUT_LINES) ? 0 : 1 + (g - CUT_LINES) / H;
  endfunction

  function automatic int line_of(int g);
    return (g < CUT_LINES) ? g : (g - CUT_LINES) % H;
  endfunction

  function automatic longint ts_of(int g);
    longint t1 = T0 + longint'(CUT_LINES - 1) * P + GAP;
    if (g < CUT_LINES) return T0 + longint'(g) * P;
    return t1 + longint'(fnum_of(g) - 1) * FRAME_LINES * P + longint'(line_of(g)) * P;
  endfunction

  function automatic longint release_of(int g);
    return ts_of(g) + DELAY;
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
    while (meta_next < LINES && ts_of(meta_next) + W + 4 <= cyc) begin
      csd_line_meta_t m;
      m = '0;
      m.frame = 1'(fnum_of(meta_next) % 2);
      m.line = LINE_W'(line_of(meta_next));
      m.seq = 16'(meta_next);
      m.ts = TS_W'(ts_of(meta_next));
      m.err = (meta_next == CUT_LINES - 1);
      m.last = (meta_next >= CUT_LINES) && (line_of(meta_next) == H - 1);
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

  // The sink of the held stream (+held=0 disparity, 1 command) stops before
  // the first beat of frame 0's line 9 and takes beats again so that the line
  // ends tail_end cycles before frame 1's line 0 is released (+tail_end=,
  // negative for after). The check of line 14 drops the rest of frame 0, and
  // the line is finished from the stream's source and then with zeros. The
  // disparity sink then takes a beat in every cycle. The command sink takes
  // one in eight cycles until the line has ended, so that its tail of zeros
  // can span the check of frame 1's line 0.
  localparam longint REL_NEXT = T0 + longint'(CUT_LINES - 1) * P + GAP + DELAY;
  localparam longint HOLD_FROM = T0 + longint'(HELD_LINE) * P + DELAY - 16;
  localparam int CMD_STEP = 8;
  int     held = 0;
  int     tail_end = 120;
  longint hold_to = REL_NEXT - 120 - W;
  longint slow_to = REL_NEXT - 120;
  bit     held_ready;

  always @(posedge clk) begin
    held_ready = !(cyc >= HOLD_FROM && cyc < hold_to)
        && (held == 0 || cyc >= slow_to || cyc % CMD_STEP == 0);
    disp_tready <= (held == 0) ? held_ready : 1'b1;
    cmd_tready  <= (held == 1) ? held_ready : 1'b1;
  end

  // ---------------------------------------------------------------- monitors
  // The held stream sends frame 0 up to line 9 and frame 2, and the other
  // stream every line
  int     out_g      [2] = '{0, 0};
  int     out_beat   [2] = '{0, 0};
  bit     presented  [2] = '{0, 0};
  int     exact      [2] = '{0, 0};
  int     waited     [2] = '{0, 0};
  longint prev_end   [2] = '{-1, -1};
  int     zero_beats = 0;
  int     overruns = 0;
  int     drops = 0;
  longint drop_at    [$];
  longint tail_end_at = -1;
  longint zero_at = -1;
  longint next_sof_at = -1;

  function automatic bit held_sends(int g);
    return (g <= HELD_LINE) || (fnum_of(g) == 2);
  endfunction

  task automatic monitor_cycle();
    begin
      // A frame start on the held stream between the two is the line 0 that
      // the stream must not take up
      if ((held ? (cmd_tvalid && cmd_tuser[0]) : (disp_tvalid && disp_tuser[0])) && cyc > hold_to
          && cyc < release_of(CUT_LINES + H) && next_sof_at < 0) begin
        next_sof_at = cyc;
      end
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
          if (g >= LINES) begin
            fail($sformatf("stream %0d sends after the last line", s));
          end else begin
            // A line presents its first beat at its release time, or in the
            // cycle after the line before has left when that is later, as the
            // disparity line 0 after the cut line 18 does
            if (!presented[s]) begin
              longint want_at;
              presented[s] = 1'b1;
              want_at = (prev_end[s] + 1 > release_of(g)) ? prev_end[s] + 1 : release_of(g);
              if (cyc != want_at) begin
                fail($sformatf("stream %0d frame %0d line %0d presented at %0d, expected %0d (release %0d)",
                               s, fnum_of(g), line_of(g), cyc, want_at, release_of(g)));
              end else if (cyc == release_of(g)) begin
                exact[s]++;
              end else begin
                waited[s]++;
              end
            end
            if (tr) begin
              // The held line may end in zeros, and only in zeros once one has come
              if (s == held && g == HELD_LINE && (td == '0 || zero_beats > 0)) begin
                if (td != '0) fail($sformatf("stream %0d beat %0d of line 9 after a zero", s, out_beat[s]));
                if (zero_beats == 0) zero_at = cyc;
                zero_beats++;
              end else if (td != exp) begin
                fail($sformatf("stream %0d frame %0d line %0d beat %0d: %h, expected %h", s,
                               fnum_of(g), line_of(g), out_beat[s], td, exp));
              end
              if (tl != (out_beat[s] == beats - 1)) begin
                fail($sformatf("stream %0d frame %0d line %0d beat %0d: tlast %0d", s, fnum_of(g),
                               line_of(g), out_beat[s], tl));
              end
              if (out_beat[s] == beats - 1) begin
                if (s == held && g == HELD_LINE) tail_end_at = cyc;
                prev_end[s] = cyc;
                out_beat[s] = 0;
                presented[s] = 1'b0;
                out_g[s]++;
                if (s == held) begin
                  while (out_g[s] < LINES && !held_sends(out_g[s])) out_g[s]++;
                end
              end else begin
                out_beat[s]++;
              end
            end
          end
        end
      end

      if (u_dut.drop_start[held]) drop_at.push_back(cyc);
      if (u_dut.drop_start[1-held] || u_dut.drop_more[1-held]) fail("the stream with a ready sink drops");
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
    int want;
    void'($value$plusargs("held=%d", held));
    void'($value$plusargs("tail_end=%d", tail_end));
    hold_to = REL_NEXT - tail_end - ((held == 0) ? W : CMD_STEP * CMD_WORDS);
    slow_to = REL_NEXT - tail_end + CMD_STEP;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while ((out_g[0] < LINES || out_g[1] < LINES) && cyc < WATCHDOG) @(posedge clk);
    repeat (400) @(posedge clk);

    foreach (drop_at[i]) begin
      $display("stream %0d drop at release of frame 1 line 0 %0d", held, drop_at[i] - REL_NEXT);
    end
    $display("line 9 ended at release of frame 1 line 0 %0d, deadline at %0d, usual check at %0d",
             tail_end_at - REL_NEXT, -LEAD, -LEAD - W - 64);
    if (zero_at >= 0) $display("first zero beat of line 9 at %0d", zero_at - REL_NEXT);
    if (next_sof_at >= 0) begin
      $display("stream %0d sent frame 1's line 0, %0d cycles after its release time", held,
               next_sof_at - REL_NEXT);
      fail("the held stream took up again with the frame it must drop");
    end
    if (drop_at.size() != 2) fail($sformatf("%0d drops of stream %0d, expected 2", drop_at.size(),
                                            held));
    if (tail_end_at <= REL_NEXT - LEAD - W - 64) fail("line 9 ended before the usual check time");
    // The held command line must send zeros across the second drop, which
    // counts no second overrun for it
    if (held == 1 && drop_at.size() == 2
        && (zero_at < 0 || zero_at >= drop_at[1] || tail_end_at <= drop_at[1]))
      fail("the zero beats of line 9 do not span the second drop");
    want = (CUT_LINES - HELD_LINE - 1) + H + ((zero_beats > 0) ? 1 : 0);
    $display("exact releases %0d/%0d, after the line before %0d/%0d, zero beats of line 9 %0d, overruns %0d",
             exact[0], exact[1], waited[0], waited[1], zero_beats, overruns);
    if (out_g[1-held] != LINES) fail("not every line of the stream with a ready sink left");
    if (out_g[held] != LINES) fail("lines of the held stream missing");
    if (exact[1-held] + waited[1-held] != LINES || exact[held] != HELD_LINE + 1 + H
        || waited[held] != 0)
      fail("a line left late");
    if (overruns != want) fail($sformatf("overrun count, expected %0d", want));
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
