// Unit testbench for csd_depth_out

module tb_csd_depth_out;

  import csd_pkg::*;

  localparam int unsigned LEAD_BASE = csd_depth_out_pkg::LEAD_BASE;
  localparam int unsigned WORDS_MAX = PATH_WORDS_MAX;
  localparam int unsigned FWORDS_MAX = W_MAX / 32;
  localparam int unsigned MAX_LINES = 1024;
  localparam longint NOW_BASE = 64'h0000_0000_FFFF_E000;
  localparam longint WATCHDOG = 2_000_000;

  // One camera line with its path and what each output must carry
  typedef struct {
    int        fnum;
    int        mnum;
    bit        frame;
    int        line;
    bit [15:0] seq;
    longint    ts;
    longint    meta_at;
    longint    release_at;
    longint    avail_plan;
    longint    avail_at;
    longint    first_word_at;
    bit        err;
    bit        last;
    bit        ends;
    bit        no_path;
    int        width;
    int        height;
    int        offset;
    bit        map_en;
    csd_line_set_t set;
    bit        late;
    bit        sof;
    bit        bad;
    bit [31:0] cmds[WORDS_MAX];
    bit [31:0] flags[FWORDS_MAX];
    bit [15:0] disp[W_MAX];
  } line_t;

  // Scenario knobs
  typedef struct {
    string name;
    int    frames;
    int    lines;
    int    short_lines;
    int    width;
    int    offset;
    bit    map_en;
    int    ready_pct [2];
    int    path_mode;
    int    late_pct;
    int    err_line;
    bit    serial;
    bit    gapless;
    // Frames closed early, by frame of the phase: lines that entered (0 for a
    // whole frame, -1 for a frame without lines), an error on the last of them (tuser[0] in mid-line), no
    // path at all (no complete block-row), paths that all come after their
    // lines' deadlines, and the line periods between the last line and the
    // next frame's first (-1 for the usual frame gap)
    int    cut_lines[16];
    bit    cut_err[16];
    bit    cut_nopath[16];
    bit    cut_late[16];
    int    cut_gap[16];
    // Cycles from the last line's start to the next frame's first line, in
    // place of cut_gap, for a last line cut by tuser[0] after that many pixels
    int    cut_pix[16];
    // Each frame with its own width (a multiple of 32 up to the phase's),
    // offset, map enable and OUT_DELAY (up to 40 cycles above the phase's)
    bit    vary_sets;
    bit    fixed_timing;
    // Line period at the minimum W + 64, and each line's path shown just
    // before its own deadline
    bit    min_period;
    bit    tight_paths;
    // Paths built as the frame comes in, 20 line periods after each interval's
    // last line started, and the next-frame mark shown as csd_path shows it
    // while the hold is in a finished frame followed by frames without paths
    bit    early_paths;
    bit    model_next;
    // Cycles added to every line period
    int    period_extra;
    // OUT_DELAY in line periods (0 for a short delay), and one sink held off
    // from the release time of one line of the phase's first frame
    int    delay_periods;
    int    hold_stream;
    int    hold_line;
    int    hold_cycles;
  } phase_t;

  // ---------------------------------------------------------------- DUT
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic           [TS_W-1:0] now;
  logic                      meta_valid;
  csd_line_meta_t            meta;
  logic                      meta_pop;
  csd_hold_t                 lbuf_hold;
  logic           [EYES-1:0] path_rd_en;
  csd_path_addr_t [EYES-1:0] path_rd_addr;
  csd_path_data_t [EYES-1:0] path_rd_data;
  csd_path_mark_t            path_avail;
  csd_path_mark_t            path_next;
  csd_path_mark_t            path_hold;
  logic                      disp_tvalid;
  logic                      disp_tready;
  logic           [    15:0] disp_tdata;
  logic           [     1:0] disp_tuser;
  logic                      disp_tlast;
  logic                      cmd_tvalid;
  logic                      cmd_tready;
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
      .path_synth_next       (path_next),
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

  // ---------------------------------------------------------------- state
  line_t          lines                  [MAX_LINES];
  int             n_lines = 0;
  longint         cyc = 0;
  int             errors = 0;
  int             frames_done = 0;
  int             late_total = 0;
  int             lines_checked          [        2] = '{0, 0};
  int             map_checked = 0;
  int             exact_releases         [        2] = '{0, 0};
  int             delayed_releases       [        2] = '{0, 0};
  int             close_releases         [        2] = '{0, 0};
  phase_t         ph;
  bit             ph_gapless = 1'b0;
  bit             ready_mode_full = 1'b1;

  // Meta FIFO towards the DUT and the next line to push
  csd_line_meta_t meta_q                 [        $];
  int             meta_next = 0;

  // Path availability: lines below avail_g are readable
  int             avail_g = 0;
  int             avail_next = 0;
  int             shown_fnum = -1;
  int             hold_g = 0;

  // Output progress per stream: line, beat, last handshake, presentation
  int             out_g                  [        2] = '{0, 0};
  int             out_beat               [        2] = '{0, 0};
  longint         last_hs                [        2] = '{-1000000, -1000000};
  bit             presented              [        2] = '{0, 0};
  longint         prev_valid_cyc         [        2] = '{0, 0};

  // Map progress, late and frame-end events
  int             map_g = 0;
  int             map_idx = 0;
  int             late_ev_g = 0;
  int             oldest_out = 0;
  int             oldest_out_hist        [        4] = '{0, 0, 0, 0};
  int             fdone_ev_g = 0;
  int             settled = 0;
  int             map_lines_of           [int];
  int             cov_cut                [4] = '{0, 0, 0, 0};
  int             held_peak = 0;
  int             far_wait = 0;
  int             empty_frames = 0;
  int             next_shown = 0;
  longint         walk_from = 0;
  longint         walk_peak = 0;
  int             meta_taken = 0;
  int             meta_taken_hist        [4] = '{0, 0, 0, 0};
  int             start_next = 0;
  int             lbuf_lag_peak = 0;
  int             unsent_lag_peak = 0;
  longint         hold_from              [2] = '{-1, -1};
  longint         hold_to                [2] = '{-1, -1};

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR @%0d: %s", cyc, msg);
  endfunction

  // A line is decided on time or late this many cycles before its release
  function automatic int lead_of(int w);
    return w / 2 + LEAD_BASE;
  endfunction

  function automatic int words_of(int w);
    return w / 16;
  endfunction

  // ---------------------------------------------------------------- model
  // Commands from a monotone row r(x), as a base path is built
  function automatic void make_cmds(int g, int r_row[]);
    int w = lines[g].width;
    int t = 0;
    for (int k = 0; k < WORDS_MAX; k++) lines[g].cmds[k] = '0;
    for (int k = 0; k < r_row[0]; k++) begin
      lines[g].cmds[t/32][t%32] = 1'b1;
      t++;
    end
    for (int x = 1; x < w; x++) begin
      t++;
      for (int k = 0; k < r_row[x] - r_row[x-1]; k++) begin
        lines[g].cmds[t/32][t%32] = 1'b1;
        t++;
      end
    end
    for (int k = 0; k < w - 1 - r_row[w-1]; k++) begin
      lines[g].cmds[t/32][t%32] = 1'b1;
      t++;
    end
    if (t != 2 * w - 2) $fatal(1, "TB: %0d commands for width %0d", t, w);
    // Bits past the last command carry junk, which the command stream clears
    lines[g].cmds[words_of(w)-1][31:30] = 2'($urandom);
  endfunction

  function automatic void make_path(int g, int mode);
    int w = lines[g].width;
    int r_row[] = new[w];
    int d = $urandom_range(0, D_MAX);
    int run = 0;
    for (int x = 0; x < w; x++) begin
      int cand;
      case (mode)
        0: begin
          // Smooth disparities with steps, clamped and made monotone
          if ($urandom_range(0, 15) == 0) d = $urandom_range(0, D_MAX + 8);
          else if ($urandom_range(0, 3) == 0) d = d + $urandom_range(0, 2) - 1;
          cand = x - d - lines[g].offset;
        end
        1: cand = $urandom_range(0, w - 1);
        2: cand = w - 1;
        3: cand = 0;
        default: begin
          if (run == 0) begin
            run = $urandom_range(1, 40);
            d   = $urandom_range(0, 1) ? w - 1 : 0;
          end
          run--;
          cand = (d == 0) ? x / 2 : x + $urandom_range(0, 60);
        end
      endcase
      if (cand < 0) cand = 0;
      if (cand > w - 1) cand = w - 1;
      if (x > 0 && cand < r_row[x-1]) cand = r_row[x-1];
      r_row[x] = cand;
    end
    make_cmds(g, r_row);
    for (int k = 0; k < FWORDS_MAX; k++) begin
      lines[g].flags[k] = '0;
      if (k < w / 32) begin
        for (int b = 0; b < 32; b++) lines[g].flags[k][b] = ($urandom_range(0, 9) < 8);
      end
    end
  endfunction

  // Disparities read off the path as interface.rst gives them
  function automatic void model_disp(int g);
    int w = lines[g].width;
    int rr[] = new[w];
    int l = 0;
    int r = 0;
    rr[0] = 0;
    for (int t = 0; t < 2 * w - 2; t++) begin
      if (lines[g].cmds[t/32][t%32]) r++;
      else l++;
      rr[l] = r;
    end
    for (int x = 0; x < W_MAX; x++) lines[g].disp[x] = '0;
    for (int x = 0; x < w; x++) begin
      int dv = x - rr[x] - lines[g].offset;
      bit fl = lines[g].flags[x/32][x%32];
      if (!lines[g].late && fl && dv >= 0 && dv <= D_MAX) begin
        lines[g].disp[x] = {7'b0, 1'b1, 8'(dv)};
      end
    end
  endfunction

  function automatic bit [31:0] model_cmd(int g, int k);
    bit [31:0] word = lines[g].cmds[k];
    if (lines[g].late) return '0;
    if (k == words_of(lines[g].width) - 1) word[31:30] = 2'b00;
    return word;
  endfunction

  // ---------------------------------------------------------------- stimulus
  int fnum_next = 0;
  bit [15:0] seq_next = 16'hFFF0;
  longint last_release = 0;
  int last_width = 0;
  int prev_frame_last_g = -1;

  task automatic run_phase(phase_t p);
    int period;
    int delay;
    int gap_after;
    int pix_after;
    longint prev_last_ts;
    ph = p;
    gap_after = -1;
    pix_after = 0;
    prev_last_ts = 0;
    $display("phase %s: W %0d, offset %0d, map %0d, tready %0d%%/%0d%%", p.name, p.width, p.offset,
             p.map_en, p.ready_pct[0], p.ready_pct[1]);
    // One period and delay for the whole phase, so that lines on either side
    // of a cut keep their spacing. The delay exceeds two periods by more than
    // the line buffer's write lag, so a line that leaves late is decided
    // after the next line has been queued.
    if (p.fixed_timing) begin
      period = p.width + 64 + p.period_extra + (p.min_period ? 0 : $urandom_range(0, 40));
      delay  = p.width + lead_of(p.width) + 2 * period + $urandom_range(60, 200);
      if (p.delay_periods != 0) delay = p.delay_periods * period;
    end
    for (int f = 0; f < p.frames; f++) begin
      int fnum = fnum_next++;
      int nl = (f == p.frames - 1 && p.short_lines != 0) ? p.short_lines : p.lines;
      bit cut = (f < 16) && (p.cut_lines[f] != 0);
      longint t0;
      csd_line_set_t fset;
      int fw;
      int foff;
      bit fmap;
      int fdelay;
      if (cut) nl = p.cut_lines[f];
      // A frame without lines takes its parity and leaves nothing
      if (nl < 0) begin
        empty_frames++;
        $display("  frame %0d has no lines", fnum);
        continue;
      end
      if (!p.fixed_timing) begin
        period = p.width + 64 + p.period_extra + (p.min_period ? 0 : $urandom_range(0, 40));
        delay  = p.width + lead_of(p.width) + 2 * period + $urandom_range(0, 200);
      end
      // Every line carries its frame's settings, so frames need not wait for
      // one another, and the fields the unit only passes on are random
      while (p.serial && frames_done + empty_frames < fnum) @(posedge clk);
      fw = p.width;
      foff = p.offset;
      fmap = p.map_en;
      fdelay = delay;
      if (p.vary_sets) begin
        fw = 32 * $urandom_range(2, p.width / 32);
        foff = $urandom_range(0, 40) - 20;
        fmap = ($urandom_range(0, 3) != 0);
        fdelay = delay + $urandom_range(0, 40);
      end
      fset = '{
          width: XW'(fw),
          height: LINE_W'(p.lines),
          out_delay: DLY_W'(fdelay),
          dmax: D_W'($urandom),
          offset: OFFSET_W'(foff),
          eye_x: EYEPOS_W'($urandom),
          eye_dist: EYEPOS_W'($urandom),
          map_en: fmap,
          map_page: (ADDR_W - 12)'($urandom)
      };
      t0 = cyc + 4;
      if (pix_after > 0) begin
        if (prev_last_ts + pix_after > t0) t0 = prev_last_ts + pix_after;
      end else if (gap_after >= 0) begin
        // After a frame closed early the next one starts where its missing
        // lines would have been
        if (prev_last_ts + (gap_after + 1) * period > t0) t0 = prev_last_ts + (gap_after + 1) * period;
      end else begin
        // At most two frames in flight: a frame starts four line periods after
        // the previous frame's last line is due out, whatever that frame's delay
        if (last_release + 4 * period > t0) t0 = last_release + 4 * period;
        // After a phase of wider lines, the last of them takes more than four
        // of these periods to leave. The check of line 2 needs it gone, so
        // the frame starts one period after its last beat is due.
        if (last_release + last_width + period > t0) t0 = last_release + last_width + period;
      end
      gap_after = cut ? p.cut_gap[f] : -1;
      pix_after = cut ? p.cut_pix[f] : 0;
      for (int y = 0; y < nl; y++) begin
        int g = n_lines++;
        if (g >= MAX_LINES) $fatal(1, "TB: too many lines");
        lines[g].fnum = fnum;
        lines[g].mnum = fnum - empty_frames;
        lines[g].frame = fnum[0];
        lines[g].line = y;
        lines[g].seq = seq_next++;
        lines[g].ts = t0 + y * period;
        lines[g].meta_at = lines[g].ts + fw + $urandom_range(0, 20);
        lines[g].release_at = lines[g].ts + fdelay;
        lines[g].err = (y == p.err_line) || (cut && p.cut_err[f] && y == nl - 1);
        // csd_in marks no line of a frame closed early as last
        lines[g].last = (y == nl - 1) && !cut;
        lines[g].ends = (y == nl - 1);
        // A frame closed before its first block-row was complete has no path
        lines[g].no_path = cut && (p.cut_nopath[f] || nl < 16);
        lines[g].width = fw;
        lines[g].height = p.lines;
        lines[g].offset = foff;
        lines[g].map_en = fmap;
        lines[g].set = fset;
        lines[g].avail_at = -1;
        // Mode -2 alternates a line of ML then MR runs with one of MR then ML
        // runs, so every seam between lines has W - 1 MR on both sides or an
        // ML run that fills the word FIFO while the line before drains
        if (p.path_mode == -2) make_path(g, (y % 2 == 0) ? 3 : 2);
        else make_path(g, (p.path_mode >= 0) ? p.path_mode : $urandom_range(0, 4));
        if (f == 0 && y == p.hold_line && p.hold_stream >= 0) begin
          hold_from[p.hold_stream] = lines[g].release_at;
          hold_to[p.hold_stream] = lines[g].release_at + p.hold_cycles;
        end
        last_release = lines[g].release_at;
        last_width = fw;
        prev_last_ts = lines[g].ts;
      end
      if (cut) begin
        string how;
        how = $sformatf("  frame %0d closed after %0d lines", fnum, nl);
        if (p.cut_err[f]) how = {how, ", last line short"};
        if (p.cut_nopath[f]) how = {how, ", no path"};
        if (p.cut_late[f]) how = {how, ", paths late"};
        if (p.cut_pix[f] > 0) how = {how, $sformatf(", next frame %0d cycles later", p.cut_pix[f])};
        else if (p.cut_gap[f] < 0) how = {how, ", next frame after the usual gap"};
        else how = {how, $sformatf(", next frame %0d line periods later", p.cut_gap[f])};
        $display("%s", how);
      end
      // Availability by intervals, lines 0-1, 2-5, 6-9 and so on
      for (int y0 = 0; y0 < nl;) begin
        int y1 = p.tight_paths ? y0 + 1 : ((y0 == 0) ? 2 : y0 + 4);
        int g0 = n_lines - nl + y0;
        longint plan;
        if (y1 > nl) y1 = nl;
        if ($urandom_range(0, 99) < p.late_pct || (cut && p.cut_late[f])) begin
          plan = lines[g0].release_at - lead_of(fw) + 1 + $urandom_range(0, 40);
        end else if (p.early_paths) begin
          plan = t0 + (y1 + 20) * period;
        end else if (p.tight_paths) begin
          plan = lines[g0].release_at - lead_of(fw) - 3;
        end else begin
          plan = lines[g0].release_at - lead_of(fw) - 10 - $urandom_range(0, period);
        end
        for (int y = y0; y < y1; y++) lines[n_lines-nl+y].avail_plan = plan;
        y0 = y1;
      end
      prev_frame_last_g = n_lines - 1;
      // Let the frame get going before the next one is scheduled
      while (cyc < lines[n_lines-nl].ts) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------- drivers
  assign now = TS_W'(cyc + NOW_BASE);

  // A hold just past the last line of a frame closed early needs nothing more
  // of that frame, and stands for the next frame's first line
  function automatic bit just_past(int g, bit frame, int line);
    return lines[g].frame == frame && lines[g].ends && !lines[g].last
        && lines[g].line + 1 == line;
  endfunction

  function automatic int find_g(bit frame, int line, int from);
    if (from > 0 && just_past(from - 1, frame, line)) return from;
    for (int g = from; g < n_lines; g++) begin
      if (lines[g].frame == frame && lines[g].line == line) return g;
      if (just_past(g, frame, line)) return g + 1;
    end
    return n_lines;
  endfunction

  // Each port reads its lines in order, and a read names the line only, so a
  // read is taken to be of the first line at or after the port's last one, at
  // or after the hold and available, that is not known to be late. Around a
  // short frame two frames' lines of one number can both be in that window.
  int rd_g[EYES] = '{0, 0};

  function automatic int find_read_g(int p, int line);
    int from = (rd_g[p] > hold_g) ? rd_g[p] : hold_g;
    for (int g = from; g < avail_g; g++) begin
      if (lines[g].line == line && !lines[g].no_path && !(g < settled && lines[g].late)) begin
        rd_g[p] = g;
        return g;
      end
    end
    for (int g = from; g < avail_g; g++) begin
      if (lines[g].line == line) return g;
    end
    return -1;
  endfunction

  task automatic drive_cycle();
    // Meta FIFO: pop what the DUT took, then push lines that have been written
    if (rst_n && meta_pop) begin
      if (meta_q.size() == 0) fail("meta popped while empty");
      else void'(meta_q.pop_front());
      meta_taken++;
    end
    while (meta_next < n_lines && lines[meta_next].meta_at <= cyc) begin
      csd_line_meta_t m;
      m.frame = lines[meta_next].frame;
      m.pset = PSET_W'(lines[meta_next].fnum);
      m.set = lines[meta_next].set;
      m.line = LINE_W'(lines[meta_next].line);
      m.seq = lines[meta_next].seq;
      m.ts = TS_W'(lines[meta_next].ts + NOW_BASE);
      m.err = lines[meta_next].err;
      m.last = lines[meta_next].last;
      meta_q.push_back(m);
      meta_next++;
    end
    meta_valid <= (meta_q.size() != 0);
    if (meta_q.size() != 0) meta <= meta_q[0];

    // Path hold, as a line index, never moving back
    if (path_hold.valid) begin
      hold_g = find_g(path_hold.frame, int'(path_hold.line), hold_g);
    end

    // Once the hold is in a frame that has not been reported, that frame is
    // reported with no line readable. The report names a frame by its parity,
    // so the frame before, left standing, would speak for the frame after,
    // which the DUT may reach at once when the frame in between is short and
    // leaves late (design.rst, path read port).
    if (hold_g < n_lines && lines[hold_g].fnum > shown_fnum) begin
      shown_fnum = lines[hold_g].fnum;
      path_avail <= '{
          valid: 1'b1,
          frame: lines[hold_g].frame,
          num: MARK_NUM_W'(lines[hold_g].mnum),
          line: '0
      };
    end

    // Availability: a later frame only once the DUT has let go of the earlier
    // one. A frame with no path at all is passed over, so its lines leave late.
    while (avail_next < n_lines
           && (lines[avail_next].no_path || lines[avail_next].avail_plan <= cyc)
           && (lines[avail_next].line != 0 || avail_next == 0 || hold_g >= avail_next)) begin
      if (!lines[avail_next].no_path) begin
        if (lines[avail_next].avail_at < 0) lines[avail_next].avail_at = cyc + 1;
        shown_fnum = lines[avail_next].fnum;
        path_avail <= '{
            valid: 1'b1,
            frame: lines[avail_next].frame,
            num: MARK_NUM_W'(lines[avail_next].mnum),
            line: LINE_W'(lines[avail_next].line + 1)
        };
      end
      avail_next++;
    end
    avail_g = avail_next;

    // csd_path reports the frame it builds beside a finished frame that the
    // hold is in. After frames without paths that frame is two or more frames
    // on, and its lines are available from that mark.
    path_next <= '0;
    if (ph.model_next && hold_g < n_lines) begin
      int yg = -1;
      for (int g = hold_g; g < n_lines; g++) begin
        if (lines[g].fnum > lines[hold_g].fnum && !lines[g].no_path) begin
          yg = g;
          break;
        end
      end
      if (yg >= 0 && lines[yg].fnum >= lines[hold_g].fnum + 2) begin
        int k = 0;
        for (int g = yg; g < n_lines && lines[g].fnum == lines[yg].fnum; g++) begin
          if (lines[g].avail_plan <= cyc) begin
            k = lines[g].line + 1;
            if (lines[g].avail_at < 0) lines[g].avail_at = cyc + 1;
          end
        end
        if (k > 0) begin
          path_next <= '{
              valid: 1'b1,
              frame: lines[yg].frame,
              num: MARK_NUM_W'(lines[yg].mnum),
              line: LINE_W'(k)
          };
          next_shown++;
        end
      end
    end

    // Read ports, one cycle of latency, junk when idle
    for (int p = 0; p < EYES; p++) begin
      path_rd_data[p] <= {$urandom, $urandom};
      if (rst_n && path_rd_en[p]) begin
        int g = find_read_g(p, int'(path_rd_addr[p].line));
        int k = int'(path_rd_addr[p].index);
        if (g < 0) begin
          fail($sformatf(
               "port %0d reads line %0d, not available or below the hold", p, path_rd_addr[p].line
               ));
        end else if (k >= words_of(lines[g].width)) begin
          fail($sformatf(
               "port %0d reads word %0d of a %0d-word line", p, k, words_of(lines[g].width)));
        end else if (lines[g].late) begin
          fail($sformatf("port %0d reads the path of late line %0d", p, g));
        end else begin
          path_rd_data[p].cmds  <= lines[g].cmds[k];
          path_rd_data[p].flags <= (k < lines[g].width / 32) ? lines[g].flags[k] : '0;
        end
      end
    end

    // Random tready, and a sink held off for a while
    disp_tready <= ($urandom_range(0, 99) < ph.ready_pct[0])
                && !(cyc >= hold_from[0] && cyc < hold_to[0]);
    cmd_tready  <= ($urandom_range(0, 99) < ph.ready_pct[1])
                && !(cyc >= hold_from[1] && cyc < hold_to[1]);
  endtask

  // Late lines follow from when each path arrived
  function automatic void settle_line(int g);
    longint deadline = lines[g].release_at - lead_of(lines[g].width);
    bit prev_bad;
    lines[g].late = (lines[g].avail_at < 0) || (lines[g].avail_at > deadline);
    prev_bad = (g > 0 && lines[g-1].fnum == lines[g].fnum && lines[g].line != 0) ? lines[g-1].bad
                                                                                    : 1'b0;
    lines[g].sof = (g == 0) || (lines[g].line == 0);
    lines[g].bad = prev_bad || lines[g].err || lines[g].late;
    if (lines[g].late) late_total++;
    model_disp(g);
  endfunction

  // ---------------------------------------------------------------- monitors

  task automatic monitor_cycle();
    begin
      // A line's outcome is fixed once its path is here or its deadline has passed
      while (settled < n_lines
             && ((lines[settled].avail_at >= 0
                  && lines[settled].avail_at <= lines[settled].release_at - lead_of(
          lines[settled].width
      )) || (cyc > lines[settled].release_at - lead_of(
          lines[settled].width
      ) + 2))) begin
        settle_line(settled);
        settled++;
      end
      for (int s = 0; s < 2; s++) begin
        bit tv = s ? cmd_tvalid : disp_tvalid;
        bit tr = s ? cmd_tready : disp_tready;
        bit tl = s ? cmd_tlast : disp_tlast;
        bit [1:0] tu = s ? cmd_tuser : disp_tuser;
        bit [31:0] td = s ? cmd_tdata : {16'h0, disp_tdata};
        if (tv) begin
          int g = out_g[s];
          if (g >= settled) begin
            fail($sformatf("stream %0d beat for line %0d before its outcome is known", s, g));
          end else begin
            int beats = s ? words_of(lines[g].width) : lines[g].width;
            bit [31:0] exp = s ? model_cmd(g, out_beat[s]) : {16'h0, lines[g].disp[out_beat[s]]};
            if (out_beat[s] == 0 && !presented[s]) begin
              longint r = lines[g].release_at;
              presented[s] = 1'b1;
              if (last_hs[s] < r) begin
                if (cyc != r) begin
                  fail($sformatf(
                       "stream %0d line %0d (frame %0d line %0d) presented at %0d, release %0d",
                       s,
                       g,
                       lines[g].fnum,
                       lines[g].line,
                       cyc,
                       r
                       ));
                end
                exact_releases[s]++;
                if (last_hs[s] == r - 1) close_releases[s]++;
              end else begin
                if (cyc <= last_hs[s]) fail($sformatf("stream %0d line %0d overlaps", s, g));
                delayed_releases[s]++;
              end
            end else if (ph_gapless && out_beat[s] != 0 && prev_valid_cyc[s] != cyc - 1) begin
              fail($sformatf("stream %0d line %0d has a gap before beat %0d", s, g, out_beat[s]));
            end
            prev_valid_cyc[s] = cyc;
            if (tr) begin
              if (td != exp) begin
                fail($sformatf(
                     "stream %0d line %0d (frame %0d line %0d) beat %0d: got %h expected %h",
                     s,
                     g,
                     lines[g].fnum,
                     lines[g].line,
                     out_beat[s],
                     td,
                     exp
                     ));
              end
              if (tu != {lines[g].bad, lines[g].sof && out_beat[s] == 0}) begin
                fail($sformatf(
                     "stream %0d line %0d beat %0d: tuser %b expected %b",
                     s,
                     g,
                     out_beat[s],
                     tu,
                     {
                       lines[g].bad, lines[g].sof && out_beat[s] == 0
                     }
                     ));
              end
              if (tl != (out_beat[s] == beats - 1)) begin
                fail($sformatf("stream %0d line %0d beat %0d: tlast %0d", s, g, out_beat[s], tl));
              end
              if (out_beat[s] == beats - 1) begin
                out_beat[s] = 0;
                out_g[s]++;
                presented[s] = 1'b0;
                last_hs[s]   = cyc;
                lines_checked[s]++;
              end else begin
                out_beat[s]++;
              end
            end
          end
        end
      end

      // Map words, in line order, only for lines of map-enabled frames
      if (map_valid) begin
        while (map_g < n_lines && !lines[map_g].map_en) map_g++;
        if (map_g >= settled) begin
          fail($sformatf("map word for line %0d before its outcome is known", map_g));
        end else begin
          bit [127:0] exp;
          int nw = lines[map_g].width / 8;
          for (int i = 0; i < 8; i++) exp[16*i+:16] = lines[map_g].disp[8*map_idx+i];
          if (map_word.frame != lines[map_g].frame || int'(map_word.line) != lines[map_g].line
              || int'(map_word.index) != map_idx || map_word.last != (map_idx == nw - 1)
              || map_word.data != exp || map_word.set != lines[map_g].set) begin
            fail($sformatf(
                 "map word: got f%0d l%0d i%0d last %0d %h set %h, expected f%0d l%0d i%0d %h set %h",
                 map_word.frame,
                 map_word.line,
                 map_word.index,
                 map_word.last,
                 map_word.data,
                 map_word.set,
                 lines[map_g].frame,
                 lines[map_g].line,
                 map_idx,
                 exp,
                 lines[map_g].set
                 ));
          end
          map_checked++;
          if (map_idx == 0) lines[map_g].first_word_at = cyc;
          if (map_idx == nw - 1) begin
            if (map_lines_of.exists(lines[map_g].fnum)) map_lines_of[lines[map_g].fnum]++;
            else map_lines_of[lines[map_g].fnum] = 1;
            map_idx = 0;
            map_g++;
          end else begin
            map_idx++;
          end
        end
      end

      // Events: late lines and frame ends once the line has left both streams
      if (evt.late_line) begin
        while (late_ev_g < settled && !lines[late_ev_g].late) late_ev_g++;
        if (late_ev_g >= settled) begin
          fail("late_line event without a late line");
        end else begin
          if (evt.frame != lines[late_ev_g].frame) fail("late_line event frame");
          if (out_g[0] <= late_ev_g || out_g[1] <= late_ev_g) begin
            fail($sformatf("late_line for line %0d before it left", late_ev_g));
          end
          late_ev_g++;
        end
      end
      if (evt.frame_done) begin
        // A frame closed early ends at its last line that entered
        while (fdone_ev_g < n_lines && !lines[fdone_ev_g].ends) fdone_ev_g++;
        if (fdone_ev_g >= n_lines) begin
          fail("frame_done event without a frame");
        end else begin
          if (evt.frame != lines[fdone_ev_g].frame) fail("frame_done event frame");
          if (out_g[0] <= fdone_ev_g || out_g[1] <= fdone_ev_g) begin
            fail($sformatf("frame_done for line %0d before it left", fdone_ev_g));
          end
          fdone_ev_g++;
          frames_done++;
        end
      end
      if (evt.overrun || evt.line_err || evt.dram_err || evt.map_done) begin
        fail("unexpected event bit");
      end

      // Where the last line of a frame closed early is when the cut is learned:
      // waiting in the queue, in the line control, handed on, or gone
      if (u_dut.cut) begin
        if (!u_dut.prev_live) cov_cut[3]++;
        else if (u_dut.ctl_ptr_q == u_dut.wr_ptr_q) cov_cut[2]++;
        else if (u_dut.ctl_ptr_q[$clog2(csd_depth_out_pkg::LINEQ_DEPTH)-1:0] == u_dut.prev_slot) cov_cut[1]++;
        else cov_cut[0]++;
      end

      // The DUT reads no camera line, so its lbuf hold covers only the line
      // metadata it has not taken. It never passes a line still in the meta
      // FIFO and lets go of a line a few cycles after taking it.
      oldest_out = (out_g[0] < out_g[1]) ? out_g[0] : out_g[1];
      if (meta_taken < n_lines && lbuf_hold.valid) begin
        bit [15:0] diff = lines[meta_taken].seq - lbuf_hold.seq;
        if (diff[15]) fail($sformatf("lbuf hold %0d past line %0d", lbuf_hold.seq, meta_taken));
      end
      if (meta_taken_hist[3] > 0 && meta_taken_hist[3] < n_lines) begin
        bit [15:0] diff = lbuf_hold.seq - lines[meta_taken_hist[3]].seq;
        if (!lbuf_hold.valid || diff[15]) begin
          fail($sformatf("lbuf hold %0d still behind line %0d", lbuf_hold.seq, meta_taken_hist[3]));
        end
      end

      // csd_lbuf counts an overrun when a camera line starts YC_LINES or more
      // after the hold. A stream within its window must never cause one, even
      // when its oldest unsent line is that far back.
      while (start_next < n_lines && lines[start_next].ts <= cyc) begin
        if (lines[start_next].ts == cyc && lbuf_hold.valid) begin
          bit [15:0] back = lines[start_next].seq - lbuf_hold.seq;
          if (!back[15] && int'(back) > lbuf_lag_peak) lbuf_lag_peak = int'(back);
          if (!back[15] && back >= 16'(YC_LINES)) begin
            fail($sformatf("camera line %0d starts %0d lines after the lbuf hold", start_next,
                           back));
          end
          if (start_next - oldest_out > unsent_lag_peak) unsent_lag_peak = start_next - oldest_out;
        end
        start_next++;
      end

      // The path hold lets go of a line a few cycles after it has left
      if (oldest_out_hist[3] > 0 && oldest_out_hist[3] < n_lines) begin
        if (!path_hold.valid || hold_g < oldest_out_hist[3]) begin
          fail($sformatf(
               "path hold still on line %0d after line %0d left", hold_g, oldest_out_hist[3] - 1));
        end
      end
      // Cycles in which the line control waits with a line two or more frames
      // past the line the hold names, whose parity the hold's frame can share
      if (u_dut.state_q == 3'd4 && hold_g < n_lines) begin
        for (int g = hold_g; g < n_lines; g++) begin
          if (lines[g].seq == u_dut.line_q.seq) begin
            if (lines[g].fnum - lines[hold_g].fnum >= 2) far_wait++;
            break;
          end
        end
      end
      if (int'(u_dut.disp_walk_held) > held_peak) held_peak = int'(u_dut.disp_walk_held);
      if (u_dut.u_walk.start) walk_from = cyc;
      if (u_dut.u_walk.line_end && cyc - walk_from + 1 > walk_peak) begin
        walk_peak = cyc - walk_from + 1;
      end

      for (int i = 3; i > 0; i--) begin
        oldest_out_hist[i] = oldest_out_hist[i-1];
        meta_taken_hist[i] = meta_taken_hist[i-1];
      end
      oldest_out_hist[0] = oldest_out;
      meta_taken_hist[0] = meta_taken;

      if (cyc > WATCHDOG) begin
        $display("ERROR: cycle watchdog at %0d", cyc);
        $display("TB FAIL");
        $finish;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      monitor_cycle();
    end
    drive_cycle();
    if (rst_n) begin
      cyc <= cyc + 1;
    end
  end

  // ---------------------------------------------------------------- phases
  function automatic phase_t mk(string name, int frames, int lines_n, int width, int offset,
                                bit map_en, int r0, int r1, int mode);
    phase_t p;
    p.name = name;
    p.frames = frames;
    p.lines = lines_n;
    p.short_lines = 0;
    p.width = width;
    p.offset = offset;
    p.map_en = map_en;
    p.ready_pct[0] = r0;
    p.ready_pct[1] = r1;
    p.path_mode = mode;
    p.late_pct = 0;
    p.err_line = -1;
    p.serial = 1'b0;
    p.gapless = (r0 == 100) && (r1 == 100);
    p.vary_sets = 1'b0;
    for (int f = 0; f < 16; f++) begin
      p.cut_lines[f] = 0;
      p.cut_err[f] = 1'b0;
      p.cut_nopath[f] = 1'b0;
      p.cut_late[f] = 1'b0;
      p.cut_gap[f] = -1;
      p.cut_pix[f] = 0;
    end
    p.fixed_timing = 1'b0;
    p.min_period = 1'b0;
    p.tight_paths = 1'b0;
    p.early_paths = 1'b0;
    p.model_next = 1'b0;
    p.period_extra = 0;
    p.delay_periods = 0;
    p.hold_stream = -1;
    p.hold_line = 0;
    p.hold_cycles = 0;
    return p;
  endfunction

  task automatic drain();
    while ((out_g[0] < n_lines || out_g[1] < n_lines) && cyc < WATCHDOG) @(posedge clk);
  endtask

  initial begin
    phase_t p;
    int     delayed_before[2];
    int     seams_from;
    longint margin;
    path_avail = '0;
    path_next = '0;
    meta_valid = 1'b0;
    meta = '0;
    disp_tready = 1'b1;
    cmd_tready = 1'b1;
    ph = mk("reset", 0, 0, 32, 0, 0, 100, 100, 0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Full rate, realistic paths, map on
    p = mk("basic", 3, 8, 256, 0, 1'b1, 100, 100, 0);
    ph_gapless = p.gapless;
    run_phase(p);

    // Worst-case command runs at full rate: no gaps and exact releases
    p = mk("runs", 2, 6, 256, -5, 1'b1, 100, 100, -1);
    ph_gapless = p.gapless;
    run_phase(p);
    p = mk("mr-first", 1, 4, W_MAX, 3, 1'b1, 100, 100, 2);
    run_phase(p);
    p = mk("ml-first", 1, 4, W_MAX, -3, 1'b1, 100, 100, 3);
    run_phase(p);

    // Late paths, an error line and a truncated frame
    p = mk("late", 4, 12, 96, 11, 1'b1, 100, 100, 0);
    p.late_pct = 50;
    p.err_line = 5;
    p.short_lines = 7;
    ph_gapless = p.gapless;
    run_phase(p);
    drain();

    // Frames closed early by missing lines: only the lines that entered leave,
    // each exactly at its release time with tuser[1] from the first affected
    // line on, the frame ends at its last line that entered, and the next
    // frame follows, unshifted. Each cut frame has fewer than 16 lines, so it
    // has no path and all its lines leave late. One is followed at once, its
    // last line short; one is followed after one line period; one is followed
    // after the usual gap, when its last line has long left; one is followed
    // at once, so the cut is learned while its last line still waits in the
    // queue behind the line before.
    p = mk("cut", 8, 8, 128, 5, 1'b1, 100, 100, 0);
    p.fixed_timing = 1'b1;
    p.cut_lines[1] = 5;
    p.cut_err[1] = 1'b1;
    p.cut_gap[1] = 0;
    p.cut_lines[3] = 3;
    p.cut_nopath[3] = 1'b1;
    p.cut_gap[3] = 1;
    p.cut_lines[5] = 6;
    p.cut_gap[5] = -1;
    p.cut_lines[6] = 4;
    p.cut_late[6] = 1'b1;
    p.cut_gap[6] = 0;
    ph_gapless = p.gapless;
    delayed_before = delayed_releases;
    run_phase(p);
    drain();
    if (delayed_releases != delayed_before) begin
      fail($sformatf("%0d lines left after their release time around the cut frames",
                     delayed_releases[0] + delayed_releases[1] - delayed_before[0] - delayed_before[1]));
    end

    // Again under backpressure, with a frame of one line and a cut frame
    // whose last line is still waiting for its deadline when the cut is learned
    p = mk("cut-backpressure", 6, 8, 96, -7, 1'b1, 92, 88, -1);
    p.fixed_timing = 1'b1;
    p.cut_lines[0] = 1;
    p.cut_gap[0] = 0;
    p.cut_lines[2] = 7;
    p.cut_err[2] = 1'b1;
    p.cut_gap[2] = 2;
    p.cut_lines[4] = 2;
    p.cut_nopath[4] = 1'b1;
    p.cut_gap[4] = 0;
    p.late_pct = 30;
    ph_gapless = 1'b0;
    run_phase(p);
    drain();

    // Frames closed early in a row, each with its own settings: one closed
    // after 18 lines, five frames of one line, one closed after 17 lines,
    // frames of one and three lines, then whole frames. Every frame follows
    // the one before at once, so up to nine frames are in flight, and every
    // line must leave at its own release time.
    p = mk("burst", 12, 20, 256, 0, 1'b1, 100, 100, -1);
    p.fixed_timing = 1'b1;
    p.vary_sets = 1'b1;
    p.cut_lines[0] = 18;
    for (int f = 1; f <= 5; f++) p.cut_lines[f] = 1;
    p.cut_lines[6] = 17;
    p.cut_lines[7] = 1;
    p.cut_lines[8] = 3;
    for (int f = 0; f <= 8; f++) begin
      p.cut_gap[f] = 0;
      p.cut_nopath[f] = (p.cut_lines[f] < 16);
    end
    p.cut_err[3] = 1'b1;
    ph_gapless = p.gapless;
    delayed_before = delayed_releases;
    run_phase(p);
    drain();
    if (delayed_releases != delayed_before) begin
      fail($sformatf("%0d lines left after their release time in the burst of cut frames",
                     delayed_releases[0] + delayed_releases[1] - delayed_before[0] - delayed_before[1]));
    end

    // At the widest line and the least line period, with the worst seams
    p = mk("burst-wide", 10, 20, W_MAX, 2, 1'b1, 100, 100, -2);
    p.fixed_timing = 1'b1;
    p.min_period = 1'b1;
    p.tight_paths = 1'b1;
    p.cut_lines[0] = 17;
    for (int f = 1; f <= 4; f++) p.cut_lines[f] = 1;
    p.cut_lines[5] = 18;
    p.cut_lines[6] = 1;
    for (int f = 0; f <= 6; f++) begin
      p.cut_gap[f] = 0;
      p.cut_nopath[f] = (p.cut_lines[f] < 16);
    end
    ph_gapless = p.gapless;
    delayed_before = delayed_releases;
    run_phase(p);
    drain();
    if (delayed_releases != delayed_before) begin
      fail($sformatf("%0d lines left after their release time in the wide burst",
                     delayed_releases[0] + delayed_releases[1] - delayed_before[0] - delayed_before[1]));
    end

    // The command sink stops from the release of the last line of a cut frame
    // until after the next frame's deadline, so both readers are still on that
    // line when the line control takes up the frame after next, which has the
    // cut frame's parity
    p = mk("burst-held", 6, 20, W_MAX, 0, 1'b1, 100, 100, 0);
    p.fixed_timing = 1'b1;
    p.min_period = 1'b1;
    p.cut_lines[0] = 17;
    for (int f = 1; f <= 4; f++) p.cut_lines[f] = 1;
    for (int f = 0; f <= 4; f++) begin
      p.cut_gap[f] = 0;
      p.cut_nopath[f] = (p.cut_lines[f] < 16);
    end
    p.hold_stream = 1;
    p.hold_line = 16;
    p.hold_cycles = 200;
    ph_gapless = 1'b0;
    run_phase(p);
    drain();

    // Again with a whole frame two on, whose path comes only once the hold has
    // left the cut frame
    p = mk("burst-held-whole", 3, 20, W_MAX, 0, 1'b1, 100, 100, 0);
    p.fixed_timing = 1'b1;
    p.min_period = 1'b1;
    p.cut_lines[0] = 17;
    p.cut_lines[1] = 1;
    p.cut_gap[0] = 0;
    p.cut_gap[1] = 0;
    p.hold_stream = 1;
    p.hold_line = 16;
    p.hold_cycles = 200;
    ph_gapless = 1'b0;
    run_phase(p);
    drain();

    // Again with a frame without lines between the cut frame and a whole
    // frame, which then has the cut frame's parity
    p = mk("burst-held-empty", 3, 20, W_MAX, 0, 1'b1, 100, 100, 0);
    p.fixed_timing = 1'b1;
    p.min_period = 1'b1;
    p.cut_lines[0] = 17;
    p.cut_lines[1] = -1;
    p.cut_gap[0] = 0;
    p.hold_stream = 1;
    p.hold_line = 16;
    p.hold_cycles = 200;
    ph_gapless = 1'b0;
    run_phase(p);
    drain();

    // A frame closed after 17 lines, two frames of one line, and a whole frame
    // at OUT_DELAY 46 P, with paths built as the lines come in. The line
    // control waits at the first frame of one line while the hold is still in
    // the cut frame, and the next-frame mark then names the whole frame, which
    // has the parity of the frame of one line but its own number.
    p = mk("burst-next", 4, 20, W_MAX, 0, 1'b1, 100, 100, 0);
    p.fixed_timing = 1'b1;
    p.min_period = 1'b1;
    p.delay_periods = 46;
    p.early_paths = 1'b1;
    p.model_next = 1'b1;
    p.cut_lines[0] = 17;
    p.cut_lines[1] = 1;
    p.cut_lines[2] = 1;
    for (int f = 0; f <= 2; f++) p.cut_gap[f] = 0;
    ph_gapless = p.gapless;
    next_shown = 0;
    run_phase(p);
    drain();
    $display("burst-next: next-frame mark of the frame three on shown for %0d cycles", next_shown);
    if (next_shown == 0) fail("burst-next: the next-frame mark never named the frame three on");

    // The same under backpressure and late paths. Each frame of one line is
    // an interval of its own, so the check of its line 0 needs the line two
    // back finished W - 1 cycles after its release at the least line period.
    // The period is stretched to keep both streams within that window.
    p = mk("burst-backpressure", 12, 20, 128, 0, 1'b1, 93, 90, -1);
    p.fixed_timing = 1'b1;
    p.period_extra = 192;
    p.vary_sets = 1'b1;
    p.late_pct = 25;
    p.cut_lines[0] = 16;
    for (int f = 1; f <= 4; f++) p.cut_lines[f] = 1;
    p.cut_lines[5] = 2;
    p.cut_lines[6] = 19;
    p.cut_lines[7] = 1;
    p.cut_lines[8] = 1;
    for (int f = 0; f <= 8; f++) begin
      p.cut_gap[f] = 0;
      p.cut_nopath[f] = (p.cut_lines[f] < 16);
    end
    ph_gapless = 1'b0;
    run_phase(p);
    drain();

    // Lines cut by tuser[0] after 58 pixels at W = 64: frame 0 in its line 27,
    // then two frames of one line, each followed by the next frame 58 cycles
    // after its line started. Each line 0 waits for the line before on a ready
    // disparity sink and ends 6 cycles later than the one before, and the
    // check of frame 3's line 0 needs frame 1's line 0 finished. Every line
    // must leave, and only those three disparity lines may wait.
    p = mk("cut-chain", 5, 32, 64, 0, 1'b1, 100, 100, 0);
    p.fixed_timing = 1'b1;
    p.min_period = 1'b1;
    p.cut_lines[0] = 28;
    p.cut_lines[1] = 1;
    p.cut_lines[2] = 1;
    for (int f = 0; f <= 2; f++) begin
      p.cut_err[f] = 1'b1;
      p.cut_pix[f] = 58;
      p.cut_nopath[f] = (p.cut_lines[f] < 16);
    end
    ph_gapless = p.gapless;
    delayed_before = delayed_releases;
    run_phase(p);
    drain();
    $display("cut-chain: lines that waited for the line before %0d/%0d",
             delayed_releases[0] - delayed_before[0], delayed_releases[1] - delayed_before[1]);
    if (delayed_releases[0] - delayed_before[0] != 3 || delayed_releases[1] != delayed_before[1]) begin
      fail("cut-chain: expected exactly three waiting disparity lines and no waiting command line");
    end

    // One sink stops at the release of line 3 and lets go so that the held
    // lines end from three cycles before to one after the release of the
    // next line, at W = 128 after one held line and at W = 64 after two. A
    // line whose release comes in the cycle after the line before has left
    // must still be presented at its release time.
    delayed_before = close_releases;
    for (int stream = 1; stream >= 0; stream--) begin
      for (int k = -2; k <= 2; k++) begin
        for (int held_lines = 1; held_lines <= 2; held_lines++) begin
          int width;
          int beats;
          width = (held_lines == 1) ? 128 : 64;
          beats = stream ? words_of(width) : width;
          p = mk($sformatf("%s-close-%0d-%0d", stream ? "cmd" : "disp", held_lines, k), 1, 6,
                 width, 0, 1'b1, 100, 100, 0);
          p.fixed_timing = 1'b1;
          p.min_period = 1'b1;
          p.hold_stream = stream;
          p.hold_line = 3;
          p.hold_cycles = held_lines * (width + 64 - beats) + k;
          ph_gapless = 1'b0;
          run_phase(p);
          drain();
        end
      end
    end
    $display("close releases: lines presented at their release time right after the line before %0d/%0d",
             close_releases[0] - delayed_before[0], close_releases[1] - delayed_before[1]);
    if (close_releases[0] - delayed_before[0] < 2 || close_releases[1] - delayed_before[1] < 2) begin
      fail("close releases: the sweep missed its case");
    end

    // Backpressure, positive offset
    p = mk("backpressure", 3, 8, 128, 7, 1'b1, 60, 45, -1);
    p.serial = 1'b1;
    ph_gapless = 1'b0;
    run_phase(p);
    drain();

    // Negative offset with the map off
    p = mk("negative", 2, 8, 256, -40, 1'b0, 85, 70, 0);
    p.serial = 1'b1;
    run_phase(p);
    drain();

    // Heavy backpressure on narrow lines, map back on, large offset. A
    // disparity sink ready 15% of the time takes about 430 cycles a line, so
    // the line period is stretched to keep both streams within their windows
    // of interface.rst, where every line still leaves, each one late.
    p = mk("heavy", 2, 6, 64, -120, 1'b1, 15, 25, -1);
    p.serial = 1'b1;
    p.period_extra = 480;
    run_phase(p);
    drain();

    // The command sink stops at line 10 for 4.5 line periods at OUT_DELAY
    // 48 P, so camera line 62 starts while line 10 is still unsent. Line 10
    // is needed only at the check of line 18, after the stream has caught
    // up, so nothing is lost and csd_lbuf must see no overrun.
    p = mk("hold", 1, 64, 128, 3, 1'b1, 100, 100, 0);
    p.fixed_timing = 1'b1;
    p.min_period = 1'b1;
    p.period_extra = 320;
    p.delay_periods = 48;
    p.hold_stream = 1;
    p.hold_line = 10;
    p.hold_cycles = 4 * 512 + 256;
    ph_gapless = 1'b0;
    unsent_lag_peak = 0;
    lbuf_lag_peak = 0;
    run_phase(p);
    drain();
    $display("hold: oldest unsent line up to %0d lines before a new camera line, lbuf hold %0d",
             unsent_lag_peak, lbuf_lag_peak);
    if (unsent_lag_peak < YC_LINES) begin
      fail($sformatf("hold: unsent line only %0d lines back", unsent_lag_peak));
    end

    // Worst seams between lines at the widest line and the minimum period,
    // each path just in time: every line leaves exactly at its release time
    p = mk("seams", 2, 8, W_MAX, 2, 1'b1, 100, 100, -2);
    p.min_period = 1'b1;
    p.tight_paths = 1'b1;
    ph_gapless = p.gapless;
    delayed_before = delayed_releases;
    seams_from = n_lines;
    held_peak = 0;
    walk_peak = 0;
    run_phase(p);
    drain();
    margin = 1 << 30;
    for (int g = seams_from; g < n_lines; g++) begin
      if (lines[g].release_at - lines[g].first_word_at < margin) begin
        margin = lines[g].release_at - lines[g].first_word_at;
      end
    end
    $display("seams: first word written %0d cycles before release at least", margin);
    $display("seams: word FIFO peak %0d of %0d words", held_peak, csd_depth_out_pkg::WORDQ_WORDS);
    $display("seams: walker busy up to %0d cycles a line, line period %0d", walk_peak, W_MAX + 64);
    if (delayed_releases != delayed_before) begin
      fail($sformatf("%0d lines left after their release time at the worst seams",
                     delayed_releases[0] + delayed_releases[1] - delayed_before[0] - delayed_before[1]));
    end

    repeat (200) @(posedge clk);

    if (map_g != n_lines) begin
      while (map_g < n_lines && !lines[map_g].map_en) map_g++;
    end
    if (out_g[0] != n_lines || out_g[1] != n_lines) fail("not every line left both streams");
    if (map_g != n_lines || map_idx != 0) fail($sformatf("map words missing from line %0d", map_g));
    while (late_ev_g < n_lines && !lines[late_ev_g].late) late_ev_g++;
    if (late_ev_g != n_lines) fail("late_line events missing");
    if (frames_done + empty_frames != fnum_next)
      fail($sformatf("%0d frame_done events for %0d frames with lines", frames_done,
                     fnum_next - empty_frames));
    if (late_total == 0) fail("no late line was exercised");
    // Map lines per frame: every line of a whole frame, only the lines that
    // entered of a frame closed early, so csd_tstore sees fewer than H and
    // raises no MAP_DONE for it
    for (int g = 0; g < n_lines; g++) begin
      if (lines[g].ends && lines[g].map_en) begin
        int written;
        written = map_lines_of.exists(lines[g].fnum) ? map_lines_of[lines[g].fnum] : 0;
        if (written != lines[g].line + 1) begin
          fail($sformatf("frame %0d: %0d map lines written, %0d entered", lines[g].fnum, written,
                         lines[g].line + 1));
        end
        if (!lines[g].last) begin
          string bad_lines;
          bad_lines = "";
          for (int k = g - lines[g].line; k <= g; k++) begin
            if (lines[k].bad) bad_lines = {bad_lines, $sformatf(" %0d", lines[k].line)};
          end
          $display("frame %0d closed early: %0d of %0d lines in the map, no MAP_DONE, tuser[1] on lines%s",
                   lines[g].fnum, written, lines[g].height, (bad_lines == "") ? " none" : bad_lines);
          if (written >= lines[g].height) fail("cut frame has a complete map");
        end
      end
    end
    $display("cut frames learned with the last line queued %0d, in control %0d, handed on %0d, gone %0d",
             cov_cut[0], cov_cut[1], cov_cut[2], cov_cut[3]);
    foreach (cov_cut[i]) begin
      if (cov_cut[i] == 0) fail($sformatf("cut frame case %0d not exercised", i));
    end
    $display("lines %0d, disparity lines %0d, command lines %0d, map words %0d, late lines %0d",
             n_lines, lines_checked[0], lines_checked[1], map_checked, late_total);
    $display("exact releases %0d/%0d, delayed after a slow previous line %0d/%0d",
             exact_releases[0], exact_releases[1], delayed_releases[0], delayed_releases[1]);
    $display("line control waited %0d cycles two or more frames past the hold", far_wait);
    if (far_wait == 0) fail("line control never two frames past the hold");
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
