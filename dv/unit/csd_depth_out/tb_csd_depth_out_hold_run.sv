// Unit testbench for csd_depth_out: the path hold of a command stream dropped across
// a run of one-line frames

module tb_csd_depth_out_hold_run;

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
  localparam int HELD_LINE = 14;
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

  // The command sink stops before the first beat of frame 0's line HELD_LINE and
  // takes beats again after hold_len cycles (+hold_len=). The line control runs
  // on into the run of one-line frames while the held lines fill the command
  // stream's descriptor FIFO, so the drop moves the stream's need over frames.
  longint held_line = HELD_LINE;
  longint hold_from = T0 + HELD_LINE * P + DELAY - 16;
  longint hold_len = 896;

  always @(posedge clk) begin
    cmd_tready <= !(cyc >= hold_from && cyc < hold_from + hold_len);
  end

  // Lines that leave on each stream
  int out_lines[2] = '{0, 0};
  int overruns = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (disp_tvalid && disp_tready && disp_tlast) out_lines[0]++;
      if (cmd_tvalid && cmd_tready && cmd_tlast) out_lines[1]++;
      if (evt.overrun) overruns++;
      if (cyc > WATCHDOG) begin
        $display("ERROR: cycle watchdog at %0d", cyc);
        $display("TB FAIL");
        $finish;
      end
    end
  end

  // Published path hold
  // csd_path counts frames by the parity changes of the hold, so the hold must
  // enter every frame, never move back within one and never pass its end.
  int             hold_f = 0;
  bit             trace = 1'b0;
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
      if (trace && path_hold != hold_last) begin
        $display("%0d hold %0d:%0d cmd_need %0d:%0d ctl %0d:%0d held_off %b", cyc, path_hold.frame,
                 path_hold.line, u_dut.cmd_need_q.frame, u_dut.cmd_need_q.line,
                 u_dut.ctl_need_q.frame, u_dut.ctl_need_q.line, u_dut.held_off);
      end
      hold_last <= path_hold;
    end
  end

  initial begin
    void'($value$plusargs("hold_len=%d", hold_len));
    trace = $test$plusargs("trace");
    if ($value$plusargs("held_line=%d", held_line)) hold_from = T0 + held_line * P + DELAY - 16;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (cyc < WATCHDOG - 2 * P) @(posedge clk);

    $display("path hold entered %0d frames after frame 0, lines out %0d %0d, overruns %0d",
             hold_f, out_lines[0], out_lines[1], overruns);
    if (hold_f < FRAMES - 1) fail("the path hold missed a frame");
    if (overruns == 0) fail("the command stream was not dropped");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
