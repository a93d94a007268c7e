// Unit testbench for csd_synth

module tb_csd_synth;

  import csd_pkg::*;

  localparam int unsigned WORDS_MAX = PATH_WORDS_MAX;
  localparam int unsigned LEAD = csd_synth_pkg::LEAD_CYCLES;
  localparam bit [19:0] BLACK = {10'd512, 10'd64};
  localparam int DROP_SETTLE = 16;

  typedef bit [19:0] camline_t[W_MAX];
  typedef bit [31:0] pathline_t[WORDS_MAX];
  typedef bit [19:0] eyeline_t[W_MAX];

  // Software register copy per frame
  typedef struct {
    int width;
    int eye_x;
    int eye_dist;
    int dmax;
    int out_delay;
  } regs_t;

  // One camera line and what each eye must show for it
  typedef struct {
    longint    g;
    int        fnum;
    int        line;
    bit [15:0] seq;
    longint    ts;
    bit        err;
    bit        last;
    bit        late;
    longint    avail_at;
    int        width;
    longint    release_at;
    regs_t     rg;
    eyeline_t  exp_pix[2];
    bit [1:0]  exp_user[2];
    pathline_t cmds;
    bit        dropped[2];
    bit        in_flight[2];
  } line_t;

  // One frame of a run of frames closed early. A frame without paths leaves
  // all its lines late, and gap, when not 0, is the time from its last line to
  // the next frame's line 0.
  typedef struct {
    int    lines;
    bit    whole;
    bit    paths;
    int    gap;
    regs_t rg;
  } cut_frame_t;

  // Scenario knobs
  typedef struct {
    int frames;
    int lines;
    int first_line;
    int period;
    int blank;
    int ready_pct;
    int gnt_pct;
    int path_mode;
    int late_line;
    int err_line;
    int xmid_value;
    bit reset_mid;
    bit gapless;
    int hold_eye;
    int hold_frame;
    int hold_line;
    int hold_after;
    bit edge_case;
    bit late_in_hold;
  } phase_t;

  // DUT
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  logic           [TS_W-1:0]           now;
  logic                                meta_valid;
  csd_line_meta_t                      meta;
  logic                                meta_pop;
  logic           [EYES-1:0][CAMS-1:0] rd_req;
  csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] rd_addr;
  logic           [EYES-1:0][CAMS-1:0] rd_gnt;
  logic           [EYES-1:0][CAMS-1:0] rd_rvalid;
  csd_ycword_t    [EYES-1:0][CAMS-1:0] rd_data;
  csd_hold_t                           lbuf_hold;
  logic           [EYES-1:0]           path_rd_en;
  csd_path_addr_t [EYES-1:0]           path_rd_addr;
  csd_path_data_t [EYES-1:0]           path_rd_data;
  csd_path_mark_t                      path_avail;
  csd_path_mark_t                      path_next;
  csd_path_mark_t                      path_hold;
  logic           [EYES-1:0]           tvalid;
  logic           [EYES-1:0]           tready;
  logic           [EYES-1:0][    23:0] tdata;
  logic           [EYES-1:0][     1:0] tuser;
  logic           [EYES-1:0]           tlast;
  csd_evt_t                            evt;

  csd_synth u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .in_all_now           (now),
      .lbuf_synth_meta_valid(meta_valid),
      .lbuf_synth_meta      (meta),
      .synth_lbuf_meta_pop  (meta_pop),
      .synth_lbuf_rd_req    (rd_req),
      .synth_lbuf_rd_addr   (rd_addr),
      .lbuf_synth_rd_gnt    (rd_gnt),
      .lbuf_synth_rd_rvalid (rd_rvalid),
      .lbuf_synth_rd_data   (rd_data),
      .lbuf_synth_rd_miss   ('0),
      .synth_lbuf_hold      (lbuf_hold),
      .synth_path_rd_en     (path_rd_en),
      .synth_path_rd_addr   (path_rd_addr),
      .path_synth_rd_data   (path_rd_data),
      .path_synth_avail     (path_avail),
      .path_synth_next      (path_next),
      .synth_path_hold      (path_hold),
      .eye0_tvalid          (tvalid[0]),
      .eye0_tready          (tready[0]),
      .eye0_tdata           (tdata[0]),
      .eye0_tuser           (tuser[0]),
      .eye0_tlast           (tlast[0]),
      .eye1_tvalid          (tvalid[1]),
      .eye1_tready          (tready[1]),
      .eye1_tdata           (tdata[1]),
      .eye1_tuser           (tuser[1]),
      .eye1_tlast           (tlast[1]),
      .synth_csr_evt        (evt)
  );

  always #1 clk = ~clk;

  // State
  longint                           tcyc = 0;
  longint                           now_base = 0;
  int                               errors = 0;
  int                               checked_pix = 0;
  int                               checked_lines = 0;
  int                               timed_lines = 0;
  int                               late_seen = 0;
  int                               late_expected = 0;
  int                               fdone_seen = 0;
  int                               fdone_expected = 0;
  int                               clipped_lines = 0;
  int                               gap_cycles = 0;
  int                               resets_mid = 0;
  int                               overrun_seen = 0;

  // Sink hold and what the window rule makes of it
  int                               hold_eye = -1;
  longint                           hold_from;
  longint                           hold_to;
  int                               drop_fnum;
  int                               drop_from;
  int                               drop_in_flight;
  longint                           drop_check_at;
  longint                           hold_t0;
  longint                           drop_deadline          [    $];
  longint                           overrun_at             [    $];
  int                               skipped                [    2];
  int                               lost_beats             [    2];
  bit                               mon_black              [    2];

  // Window checks of a held eye judged from its own beats at the check
  bit                               edge_case = 1'b0;
  longint                           edge_check_at          [    $];
  longint                           edge_need_g            [    $];
  int                               edge_check_line        [    $];
  longint                           edge_rel               [H_MAX];
  int                               edge_lines;
  longint                           first_at               [    2] [longint];
  longint                           last_at                [    2] [longint];
  int                               hits_take_abort = 0;
  int                               hits_done_at_check = 0;
  int                               hits_done_at_drop = 0;
  int                               hits_hold_skip = 0;
  int                               hits_far_mark = 0;

  // Checks of the line 0 after a frame closed early and of the line 0 after it,
  // judged from eye 0's own beats
  longint                           run_chk_at             [    2] = '{-1, -1};
  longint                           run_need_g             [    2];
  longint                           run_first_g            [    2];
  longint                           run_last_g             [    2];
  bit                               run_out                [    2];
  bit                               run_flight;
  longint                           run_drop_lo = -1;
  longint                           run_drop_hi = -1;
  longint                           run_flight_g;
  int                               run_drops;

  // First frame start eye 0 presents from a given cycle on
  longint                           sof_watch_from = -1;
  longint                           sof_seen_at = -1;

  // Drops of eye 0, and the first black beat and the end of the first line
  // ending in black on each eye since the last clear
  longint                           drop0_at               [    $];
  longint                           black_at               [    2] = '{-1, -1};
  longint                           black_end_at           [    2] = '{-1, -1};

  line_t                            lines                  [    $];
  longint                           next_g = 0;
  int                               next_fnum = 0;
  bit          [    15:0]           next_seq = 16'hfff0;
  camline_t                         cam_mem                [int];
  pathline_t                        path_slot              [H_MAX];
  longint                           path_owner             [H_MAX];
  bit          [     1:0]           bad_frame              [    2];
  bit                               first_after_reset;
  regs_t                            sw;
  regs_t                            frame_regs             [    2];
  phase_t                           ph;
  int                               ready_pct;
  int                               gnt_pct;

  line_t                            meta_q                 [    $];
  longint                           avail_q                [    $];
  int                               avail_frame;
  logic [MARK_NUM_W-1:0]            avail_num = '0;
  logic [MARK_NUM_W-1:0]            hold_mnum = '0;
  int                               avail_line;
  bit                               avail_valid;
  int                               next_line;
  bit                               next_valid;

  // csd_path's marks, from the frame the renderer's hold is in
  int                               frame_avail            [int];
  int                               frame_len              [int];
  bit                               frame_paths            [int];
  bit                               frame_no_path = 1'b0;
  int                               hold_fnum = -1;
  bit                               hold_prev_valid = 1'b0;
  bit                               hold_prev_frame;
  int                               hold_prev_line;
  int                               hold_frames = 0;

  // per eye monitor
  longint                           mon_idx                [    2];
  int                               mon_pix                [    2];
  longint                           mon_prev_end           [    2];
  bit                               mon_prev_valid         [    2];
  bit                               mon_in_line            [    2];
  longint                           done_g                 [    2];

  // lbuf read pipeline
  csd_ycword_t [EYES-1:0][CAMS-1:0] rd_pipe0;
  csd_ycword_t [EYES-1:0][CAMS-1:0] rd_pipe1;
  logic        [EYES-1:0][CAMS-1:0] rv_pipe0;
  logic        [EYES-1:0][CAMS-1:0] rv_pipe1;
  logic        [EYES-1:0][CAMS-1:0] held = '0;
  csd_ycword_t [EYES-1:0][CAMS-1:0] held_word;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20 || $test$plusargs("allerr")) $display("ERROR t=%0d: %s", tcyc, msg);
  endfunction

  function automatic longint rel_of(longint g);
    foreach (lines[i]) if (lines[i].g == g) return lines[i].release_at;
    return -1;
  endfunction

  // Model
  // Straight from the rendering rules: every path point, a scan for the
  // first point at or past each pixel's left edge, then the output columns.
  function automatic void model_line(input regs_t rg, input int eye, input pathline_t cmds,
                                     input camline_t yl, input camline_t yr, output eyeline_t pix,
                                     output bit clipped);
    int w;
    int s_raw;
    int s;
    int shift;
    int wl;
    int wr;
    int npts;
    int pl[];
    int pr[];
    int pv[];
    int cin[];
    int ptl[];
    int ptr_[];
    int pwl[];
    int k;
    int half;
    w = rg.width;
    half = rg.eye_dist >> 1;
    s_raw = (eye == 0) ? rg.eye_x - half : rg.eye_x + half;
    s = (s_raw < -128) ? -128 : ((s_raw > 128) ? 128 : s_raw);
    clipped = (s != s_raw);
    shift = (rg.dmax * s + 128) >>> 8;
    wl = 128 - s;
    wr = 128 + s;
    npts = 2 * w - 1;
    pl = new[npts];
    pr = new[npts];
    pv = new[npts];
    cin = new[npts];
    pl[0] = 0;
    pr[0] = 0;
    cin[0] = -1;
    for (int t = 0; t < npts - 1; t++) begin
      bit mr;
      mr = cmds[t/32][t%32];
      pl[t+1] = pl[t] + (mr ? 0 : 1);
      pr[t+1] = pr[t] + (mr ? 1 : 0);
      cin[t+1] = mr;
    end
    for (int t = 0; t < npts; t++) pv[t] = pl[t] * wl + pr[t] * wr;
    ptl = new[w];
    ptr_ = new[w];
    pwl = new[w];
    k = 0;
    for (int p = 0; p < w; p++) begin
      int cout;
      while (pv[k] < 256 * p - 128) k++;
      ptl[p] = pl[k];
      ptr_[p] = pr[k];
      cout = (k == npts - 1) ? -1 : int'(cmds[k/32][k%32]);
      if (cin[k] == 0 && cout == 0) pwl[p] = 256;
      else if (cin[k] == 1 && cout == 1) pwl[p] = 0;
      else pwl[p] = wl;
    end
    for (int o = 0; o < w; o++) begin
      int p;
      int pe;
      int y;
      int c;
      int cl;
      int cr;
      p = o - shift;
      if (o < (rg.dmax >> 1) || o >= w - (rg.dmax >> 1) || p < 0 || p > w - 1) begin
        pix[o] = {10'd512, 10'd64};
      end else begin
        y  = (pwl[p] * int'(yl[ptl[p]][9:0]) + (256 - pwl[p]) * int'(yr[ptr_[p]][9:0]) + 128) >> 8;
        pe = p - (o & 1);
        if (pe < 0) pe = 0;
        cl = int'(yl[2*(ptl[pe]>>1)+(o&1)][19:10]);
        cr = int'(yr[2*(ptr_[pe]>>1)+(o&1)][19:10]);
        c = (pwl[pe] * cl + (256 - pwl[pe]) * cr + 128) >> 8;
        pix[o] = {10'(c), 10'(y)};
      end
    end
  endfunction

  // Paths
  // Fused row r(x) in one of several shapes, then its command string
  function automatic void make_path(input int w, input int mode, output pathline_t cmds);
    int r[];
    int d;
    int t;
    int run;
    r   = new[w];
    d   = $urandom_range(0, 40);
    run = (D_MAX + 255 < w / 2 - 28) ? D_MAX + 255 : w / 2 - 28;
    for (int x = 0; x < w; x++) begin
      int cand;
      case (mode)
        1: begin  // long left runs: right coordinate parks
          if ($urandom_range(0, 99) < 6) d = $urandom_range(0, 127);
          cand = x - d;
        end
        2: begin  // long right runs: big jumps of r
          if ($urandom_range(0, 99) < 4) d = -$urandom_range(0, 90);
          else if (d < 0 && $urandom_range(0, 9) == 0) d = $urandom_range(0, 20);
          cand = x - d;
        end
        3: begin  // longest runs, D_MAX + 255 commands or half the line
          if (x <= run) cand = 0;
          else if (x > w / 2 && x <= w / 2 + run) cand = w / 2 - 27;
          else cand = x - 27;
        end
        default: begin
          d = d + $urandom_range(0, 2) - 1;
          if (d < 0) d = 0;
          if (d > 63) d = 63;
          cand = x - d - $urandom_range(0, 1);
        end
      endcase
      if (cand < 0) cand = 0;
      if (cand > w - 1) cand = w - 1;
      r[x] = (x == 0) ? cand : ((cand > r[x-1]) ? cand : r[x-1]);
    end
    foreach (cmds[i]) cmds[i] = '0;
    t = 0;
    for (int i = 0; i < r[0]; i++) begin
      cmds[t/32][t%32] = 1'b1;
      t++;
    end
    for (int x = 1; x < w; x++) begin
      t++;
      for (int i = 0; i < r[x] - r[x-1]; i++) begin
        cmds[t/32][t%32] = 1'b1;
        t++;
      end
    end
    for (int i = 0; i < w - 1 - r[w-1]; i++) begin
      cmds[t/32][t%32] = 1'b1;
      t++;
    end
    if (t != 2 * w - 2) $fatal(1, "path length %0d", t);
  endfunction

  // Lines
  function automatic void new_line(input int fnum, input int line, input bit last_line);
    line_t    ln;
    camline_t cl;
    camline_t cr;
    regs_t    rg;
    bit       clip;
    rg = frame_regs[fnum&1];
    ln.g = next_g++;
    ln.fnum = fnum;
    ln.line = line;
    ln.seq = next_seq++;
    ln.ts = tcyc;
    ln.err = (ph.err_line == line) && (fnum % 2 == 1);
    ln.last = last_line;
    ln.late = frame_no_path
           || ((ph.late_line == line) && (ph.late_in_hold ? (fnum == drop_fnum) : (fnum % 2 == 0)));
    ln.width = rg.width;
    ln.rg = rg;
    ln.release_at = tcyc + rg.out_delay;
    if (ln.late) ln.avail_at = ln.release_at + 40;
    else ln.avail_at = tcyc + rg.width + $urandom_range(1, 120);
    foreach (cl[i]) begin
      cl[i] = 20'($urandom());
      cr[i] = 20'($urandom());
    end
    cam_mem[{16'd0, ln.seq, 1'b0}] = cl;
    cam_mem[{16'd0, ln.seq, 1'b1}] = cr;
    make_path(rg.width, (ph.path_mode == 4) ? int'($urandom_range(0, 3)) : ph.path_mode, ln.cmds);
    for (int e = 0; e < 2; e++) begin
      bit new_frame;
      ln.dropped[e] = (e == hold_eye) && (fnum == drop_fnum) && (drop_from >= 0) && (line >= drop_from);
      ln.in_flight[e] = (e == hold_eye) && (fnum == drop_fnum) && (line == drop_in_flight);
      if (e == 0 && ln.g >= run_drop_lo && ln.g <= run_drop_hi) ln.dropped[e] = 1'b1;
      if (ln.late) begin
        foreach (ln.exp_pix[e][i]) ln.exp_pix[e][i] = {10'd512, 10'd64};
      end else begin
        model_line(rg, e, ln.cmds, cl, cr, ln.exp_pix[e], clip);
        if (clip) clipped_lines++;
      end
      new_frame = first_after_reset || (line == 0);
      if (new_frame) bad_frame[e] = 0;
      if (ln.err || ln.late) bad_frame[e] = 1;
      ln.exp_user[e] = {bad_frame[e][0], new_frame};
    end
    first_after_reset = 1'b0;
    if (ln.late) late_expected++;
    if (last_line) fdone_expected++;
    lines.push_back(ln);
    meta_q.push_back(ln);
    if (!frame_no_path) avail_q.push_back(ln.g);
  endfunction

  // Drivers
  assign now = TS_W'(tcyc - now_base);

  // Meta FIFO, filled when a line is complete in the line buffer
  int meta_ready_n;
  always_comb begin
    meta_valid = 1'b0;
    meta = '0;
    if (meta_ready_n > 0) begin
      meta_valid = 1'b1;
      meta.frame = meta_q[0].fnum[0];
      meta.line = LINE_W'(meta_q[0].line);
      meta.seq = meta_q[0].seq;
      meta.ts = TS_W'(meta_q[0].ts - now_base);
      meta.err = meta_q[0].err;
      meta.last = meta_q[0].last;
      meta.set.width = XW'(meta_q[0].rg.width);
      meta.set.eye_x = EYEPOS_W'(meta_q[0].rg.eye_x);
      meta.set.eye_dist = EYEPOS_W'(meta_q[0].rg.eye_dist);
      meta.set.dmax = D_W'(meta_q[0].rg.dmax);
      meta.set.out_delay = DLY_W'(meta_q[0].rg.out_delay);
    end
  end

  // Camera word ports
  always_comb begin
    for (int e = 0; e < EYES; e++) begin
      for (int c = 0; c < CAMS; c++) begin
        rd_gnt[e][c] = rd_req[e][c] && gnt_bit[e][c];
        rd_rvalid[e][c] = rv_pipe1[e][c];
        rd_data[e][c] = rd_pipe1[e][c];
      end
    end
  end

  function automatic bit sink_held(input int eye);
    return eye == hold_eye && tcyc >= hold_from && tcyc < hold_to;
  endfunction

  logic [EYES-1:0][CAMS-1:0] gnt_bit;
  logic [EYES-1:0]           ready_bit;
  assign tready = ready_bit;

  always_ff @(posedge clk) begin
    for (int e = 0; e < EYES; e++) begin
      ready_bit[e] <= ($urandom_range(0, 99) < ready_pct) && !sink_held(e);
      for (int c = 0; c < CAMS; c++) begin
        gnt_bit[e][c] <= ($urandom_range(0, 99) < gnt_pct);
      end
    end
  end

  // csd_lbuf's word ports. The grant is a registered ready: a request is taken
  // when it meets the grant, and a taken request that the arbiter refuses (at
  // random, gnt_pct) waits and drops the grant until it wins. The word is looked
  // up at the take, while the eye still holds its line.

  always_ff @(posedge clk) begin
    rv_pipe1 <= rv_pipe0;
    rd_pipe1 <= rd_pipe0;
    for (int e = 0; e < EYES; e++) begin
      for (int c = 0; c < CAMS; c++) begin
        csd_ycword_t word;
        bit arb_req, arb_gnt;
        word = 'x;
        if (rst_n && rd_req[e][c] && rd_gnt[e][c]) begin
          int key;
          key = {16'd0, rd_addr[e][c].seq, 1'(c)};
          if (!cam_mem.exists(key)) begin
            fail($sformatf(
                 "eye %0d cam %0d reads line seq %0d that is not held", e, c, rd_addr[e][c].seq));
          end else begin
            for (int i = 0; i < WORD_PIX; i++) begin
              word[i] = cam_mem[key][8*rd_addr[e][c].word+i];
            end
          end
          if (lbuf_hold.valid && $signed(16'(rd_addr[e][c].seq - lbuf_hold.seq)) < 0)
            fail("camera read below the hold");
        end
        if (held[e][c]) word = held_word[e][c];
        arb_req = held[e][c] || (rd_req[e][c] && rd_gnt[e][c]);
        arb_gnt = rst_n && arb_req && gnt_bit[e][c];
        held[e][c] <= rst_n && arb_req && !arb_gnt;
        held_word[e][c] <= word;
        rv_pipe0[e][c] <= arb_gnt;
        rd_pipe0[e][c] <= arb_gnt ? word : 'x;
      end
    end
  end

  // Path read port, one cycle
  always_ff @(posedge clk) begin
    for (int e = 0; e < EYES; e++) begin
      if (path_rd_en[e]) begin
        path_rd_data[e].cmds  <= path_slot[path_rd_addr[e].line][path_rd_addr[e].index];
        path_rd_data[e].flags <= 32'($urandom());
      end else begin
        path_rd_data[e] <= 'x;
      end
    end
  end

  assign path_avail = '{
          valid: avail_valid,
          frame: avail_frame[0],
          num: avail_num,
          line: LINE_W'(avail_line)
      };
  assign path_next = '{
          valid: next_valid,
          frame: !avail_frame[0],
          num: avail_num + 1'b1,
          line: LINE_W'(next_line)
      };

  // Monitors
  always @(posedge clk) begin
    if (!rst_n && tvalid != '0) fail("tvalid high in reset");
    if (rst_n) begin
      for (int e = 0; e < EYES; e++) begin
        // Lines the window rule drops on this eye are never sent
        while (!mon_in_line[e] && mon_idx[e] < next_g) begin
          int li;
          li = -1;
          foreach (lines[i]) if (lines[i].g == mon_idx[e]) li = i;
          if (li < 0 || !lines[li].dropped[e] || tcyc < drop_check_at + DROP_SETTLE) break;
          mon_idx[e]++;
          skipped[e]++;
        end
        if (!mon_in_line[e] && tvalid[e]) begin
          longint want;
          int     li;
          li = -1;
          foreach (lines[i]) if (lines[i].g == mon_idx[e]) li = i;
          if (li < 0) begin
            fail($sformatf("eye %0d sends a line that was never queued", e));
          end else if (lines[li].dropped[e]) begin
            fail($sformatf("eye %0d sends line %0d, which it must drop", e, lines[li].line));
          end else begin
            want = lines[li].release_at;
            if (mon_prev_valid[e] && mon_prev_end[e] + 1 > want) want = mon_prev_end[e] + 1;
            if (tcyc != want)
              fail($sformatf(
                   "eye %0d line g=%0d first pixel at %0d, expected %0d (release %0d)",
                   e,
                   mon_idx[e],
                   tcyc,
                   want,
                   lines[li].release_at
                   ));
            else timed_lines++;
          end
          mon_in_line[e] = 1'b1;
          first_at[e][mon_idx[e]] = tcyc;
          mon_pix[e] = 0;
          mon_black[e] = 1'b0;
        end
        if (mon_in_line[e] && !tvalid[e] && ph.gapless) gap_cycles++;
        if (tvalid[e] && tready[e]) begin
          int li;
          li = -1;
          foreach (lines[i]) if (lines[i].g == mon_idx[e]) li = i;
          if (li >= 0) begin
            bit [19:0] want_pix;
            bit [ 1:0] want_user;
            want_pix  = lines[li].exp_pix[e][mon_pix[e]];
            want_user = {lines[li].exp_user[e][1], lines[li].exp_user[e][0] && (mon_pix[e] == 0)};
            // The line in flight when the eye leaves its window ends in black
            // from the first beat that had not reached the output buffer
            if (lines[li].in_flight[e] && tdata[e] == {4'b0, BLACK} &&
                (mon_black[e] || want_pix != BLACK)) begin
              mon_black[e] = 1'b1;
              want_pix = BLACK;
            end
            if (mon_black[e]) lost_beats[e]++;
            if (mon_black[e] && black_at[e] < 0) black_at[e] = tcyc;
            if (mon_black[e] && tdata[e] != {4'b0, BLACK})
              fail($sformatf(
                   "eye %0d g=%0d line %0d o=%0d: Y %0d C %0d after a black beat of the dropped tail",
                   e,
                   mon_idx[e],
                   lines[li].line,
                   mon_pix[e],
                   tdata[e][9:0],
                   tdata[e][19:10]
                   ));
            else if (tdata[e] != {4'b0, want_pix})
              fail($sformatf(
                   "eye %0d g=%0d line %0d o=%0d: got Y %0d C %0d, expected Y %0d C %0d",
                   e,
                   mon_idx[e],
                   lines[li].line,
                   mon_pix[e],
                   tdata[e][9:0],
                   tdata[e][19:10],
                   want_pix[9:0],
                   want_pix[19:10]
                   ));
            if (tuser[e] != want_user)
              fail($sformatf(
                   "eye %0d g=%0d o=%0d: tuser %b, expected %b",
                   e,
                   mon_idx[e],
                   mon_pix[e],
                   tuser[e],
                   want_user
                   ));
            if (tlast[e] != (mon_pix[e] == lines[li].width - 1))
              fail($sformatf("eye %0d g=%0d o=%0d: tlast %b", e, mon_idx[e], mon_pix[e], tlast[e]));
            checked_pix++;
            mon_pix[e]++;
            if (mon_pix[e] == lines[li].width) begin
              mon_in_line[e] = 1'b0;
              mon_prev_end[e] = tcyc;
              mon_prev_valid[e] = 1'b1;
              if (mon_black[e] && black_end_at[e] < 0) black_end_at[e] = tcyc;
              done_g[e] = mon_idx[e];
              last_at[e][mon_idx[e]] = tcyc;
              mon_idx[e]++;
              checked_lines++;
            end
          end
        end
      end
      if (evt.late_line) late_seen++;
      if (evt.overrun) begin
        overrun_seen++;
        overrun_at.push_back(tcyc);
      end
      if (evt.frame_done) fdone_seen++;
      if (sof_watch_from >= 0 && sof_seen_at < 0 && tcyc >= sof_watch_from && tvalid[0]
          && tuser[0][0])
        sof_seen_at = tcyc;
      if (edge_case && edge_check_at.size() > 0 && tcyc == edge_check_at[0]) edge_check();
      for (int k = 0; k < 2; k++) if (run_chk_at[k] >= 0 && tcyc == run_chk_at[k]) run_check(k);
      if (u_dut.drop_start[0]) drop0_at.push_back(tcyc);
      if (|u_dut.u_csd_synth_chk.take_abort) hits_take_abort++;
      if (|u_dut.u_csd_synth_chk.done_at_check) hits_done_at_check++;
      if (|u_dut.u_csd_synth_chk.done_at_drop) hits_done_at_drop++;
      if (u_dut.hold_eyes_q && !u_dut.hold_step[csd_synth_pkg::NUM_W-1] && u_dut.hold_step > 1)
        hits_hold_skip++;
      if (u_dut.g_eye[0].u_eye.u_csd_synth_eye_chk.far_mark
          || u_dut.g_eye[1].u_eye.u_csd_synth_eye_chk.far_mark)
        hits_far_mark++;
    end
  end

  // Holds
  // Lines behind the hold are dropped at once, so a read of one is caught;
  // a line that has left both eyes must be behind both holds.
  always @(negedge clk) begin
    if (rst_n) begin
      if (lbuf_hold.valid) begin
        foreach (lines[i]) begin
          if ($signed(16'(lines[i].seq - lbuf_hold.seq)) < 0) begin
            cam_mem.delete({16'd0, lines[i].seq, 1'b0});
            cam_mem.delete({16'd0, lines[i].seq, 1'b1});
          end
        end
      end
      while (lines.size() > 0 && mon_idx[0] > lines[0].g && mon_idx[1] > lines[0].g) begin
        if (!lbuf_hold.valid || $signed(16'(lines[0].seq - lbuf_hold.seq)) >= 0)
          fail($sformatf(
               "line seq %0d has left both eyes but the line buffer hold is %0d",
               lines[0].seq,
               lbuf_hold.seq
               ));
        if (!path_hold.valid || hold_fnum < lines[0].fnum
            || (hold_fnum == lines[0].fnum && int'(path_hold.line) <= lines[0].line))
          fail($sformatf(
               "line %0d has left both eyes but the path hold is %0d/%0d",
               lines[0].line,
               path_hold.frame,
               path_hold.line
               ));
        // A slot is cleared only for the line that wrote it, because a later
        // frame's line can have taken it while lines without a path leave
        if (path_owner[lines[0].line] == lines[0].g)
          for (int i = 0; i < WORDS_MAX; i++) path_slot[lines[0].line][i] = 32'($urandom());
        cam_mem.delete({16'd0, lines[0].seq, 1'b0});
        cam_mem.delete({16'd0, lines[0].seq, 1'b1});
        lines.pop_front();
      end
    end
  end

  // Scheduler
  // Makes metas and paths visible at their times
  logic pop_seen;

  always_ff @(posedge clk) begin
    tcyc <= tcyc + 1;
    pop_seen <= rst_n && meta_valid && meta_pop;
  end

  always @(negedge clk) begin
    if (pop_seen) void'(meta_q.pop_front());
    meta_ready_n = 0;
    foreach (meta_q[i]) begin
      if (meta_q[i].ts + meta_q[i].width > tcyc) break;
      meta_ready_n++;
    end
    while (avail_q.size() > 0) begin
      int li;
      li = -1;
      foreach (lines[i]) if (lines[i].g == avail_q[0]) li = i;
      if (li < 0) begin
        void'(avail_q.pop_front());
      end else if (lines[li].avail_at <= tcyc) begin
        path_slot[lines[li].line]   = lines[li].cmds;
        path_owner[lines[li].line]  = lines[li].g;
        frame_avail[lines[li].fnum] = lines[li].line + 1;
        void'(avail_q.pop_front());
      end else begin
        break;
      end
    end
    follow_hold();
  end

  // The hold enters a new frame when its parity changes or its line goes back,
  // as csd_path counts it. The mark is the hold's frame while that frame is
  // being built or still held, and otherwise the next frame's progress, so it
  // never names a frame more than one past the hold's. While a finished frame
  // with paths is held, the second mark names lines 0 to 2 of the next frame
  // as they come, from the first-lines buffer.
  function automatic int avail_of(input int f);
    return frame_avail.exists(f) ? frame_avail[f] : 0;
  endfunction

  function automatic void follow_hold();
    int h;
    bit built;
    if (!rst_n || !path_hold.valid) return;
    if (!hold_prev_valid) begin
      hold_fnum = (meta_q.size() > 0) ? meta_q[0].fnum : next_fnum;
    end else if (path_hold.frame != hold_prev_frame || int'(path_hold.line) < hold_prev_line) begin
      hold_fnum++;
      hold_frames++;
    end
    hold_prev_valid = 1'b1;
    hold_prev_frame = path_hold.frame;
    hold_prev_line  = int'(path_hold.line);
    if (hold_fnum[0] != path_hold.frame)
      fail($sformatf(
           "path hold %0d/%0d does not have the parity of frame %0d",
           path_hold.frame,
           path_hold.line,
           hold_fnum
           ));
    h = hold_fnum;
    hold_mnum = path_hold.num;
    built = frame_len.exists(h) && avail_of(h) >= frame_len[h];
    avail_valid = 1'b1;
    next_valid = 1'b0;
    next_line = 0;
    if (frame_paths.exists(h) && frame_paths[h] && (!built || hold_prev_line < frame_len[h])) begin
      avail_frame = h;
      avail_num   = hold_mnum;
      avail_line  = avail_of(h);
      if (built && frame_paths.exists(h + 1) && frame_paths[h+1] && avail_of(h + 1) > 0) begin
        next_valid = 1'b1;
        next_line  = (avail_of(h + 1) < 3) ? avail_of(h + 1) : 3;
      end
    end else begin
      avail_frame = h + 1;
      avail_num   = hold_mnum + 1'b1;
      avail_line  = (frame_paths.exists(h + 1) && frame_paths[h+1]) ? avail_of(h + 1) : 0;
    end
  endfunction

  // Window rule
  // From the release times and the sink's hold, the finish time of every line
  // of the frame, the first window check the held eye fails, the line it is
  // then sending and the first line it drops. A check at the deadline of line
  // 4i - 2 less W + 64 needs every line up to 4i - 7 finished.
  function automatic void plan_hold(input phase_t p, input int fnum);
    longint rel[H_MAX];
    longint start[H_MAX];
    longint fin[H_MAX];
    longint prev_fin;
    longint t0;
    longint next_check;
    int last_sent;
    int w;
    w = sw.width;
    t0 = tcyc;
    hold_t0 = t0;
    edge_case = p.edge_case;
    edge_check_at.delete();
    edge_need_g.delete();
    edge_check_line.delete();
    edge_lines = p.lines;
    for (int y = p.first_line; y < p.lines; y++) begin
      rel[y] = t0 + longint'(y - p.first_line) * p.period + sw.out_delay;
      edge_rel[y] = rel[y];
    end
    hold_eye = p.hold_eye;
    hold_from = rel[p.hold_line] - 16;
    hold_to = rel[p.hold_line+6] - longint'(LEAD) - (w + 64) + p.hold_after;
    drop_fnum = fnum;
    drop_from = -1;
    drop_in_flight = -1;
    drop_check_at = -1;
    drop_deadline.delete();

    // Finish times with the sink ready outside the hold
    prev_fin = -1;
    for (int y = p.first_line; y < p.lines; y++) begin
      start[y] = (rel[y] > prev_fin + 1) ? rel[y] : prev_fin + 1;
      if (start[y] < hold_to && start[y] + w > hold_from)
        fin[y] = ((start[y] > hold_to) ? start[y] : hold_to) + w - 1;
      else fin[y] = start[y] + w - 1;
      prev_fin = fin[y];
    end

    // Checks inside the frame, from the first that looks back into it
    for (int i = 2; 4 * i - 2 < p.lines; i++) begin
      longint t;
      int need;
      need = 4 * i - 7;
      if (need < p.first_line) continue;
      t = rel[4*i-2] - longint'(LEAD) - (w + 64);
      if (t < rel[4*i-2] - sw.out_delay + w)
        fail($sformatf("check of line %0d before the line", 4 * i - 2));
      if (p.edge_case) begin
        edge_check_at.push_back(t);
        edge_need_g.push_back(next_g + longint'(need - p.first_line));
        edge_check_line.push_back(4 * i - 2);
        continue;
      end
      if (fin[need] > t - 32 && fin[need] < t + 32)
        fail($sformatf("hold ends within 32 cycles of the check of line %0d", 4 * i - 2));
      if (fin[need] > t) begin
        drop_check_at = t;
        for (int y = p.first_line; y < p.lines; y++) begin
          if (start[y] <= t && fin[y] > t) drop_in_flight = y;
          if (drop_from < 0 && start[y] > t) drop_from = y;
        end
        if (drop_in_flight >= 0) drop_from = drop_in_flight + 1;
        break;
      end
    end

    // The eye takes up again with the next frame only if it has finished by
    // that frame's check of line 0
    next_check = t0 + longint'(p.lines - p.first_line + p.blank) * p.period + sw.out_delay -
        longint'(LEAD) - (w + 64);
    last_sent = (drop_from > p.first_line) ? drop_from - 1 : p.lines - 1;
    if (fin[last_sent] > next_check - 32)
      fail("the held eye would still be sending at the next frame's check of line 0");
    if (drop_from >= 0)
      for (int y = drop_from; y < p.lines; y++) drop_deadline.push_back(rel[y] - longint'(LEAD));
    if (p.edge_case)
      $display(
          "hold of eye %0d from cycle %0d to %0d of the frame, %0d cycles from the check of line %0d",
          hold_eye,
          hold_from - t0,
          hold_to - t0,
          p.hold_after,
          p.hold_line + 6
      );
    else if (drop_from < 0)
      $display(
          "hold of eye %0d from cycle %0d to %0d of the frame: within every check",
          hold_eye,
          hold_from - t0,
          hold_to - t0
      );
    else
      $display(
          "hold of eye %0d from cycle %0d to %0d of the frame: outside at the check at %0d, line %0d in flight, lines %0d to %0d dropped",
          hold_eye,
          hold_from - t0,
          hold_to - t0,
          drop_check_at - t0,
          drop_in_flight,
          drop_from,
          p.lines - 1
      );
  endfunction

  // Window check at the edge
  // Called in the cycle of a check after that cycle's beats. The eye is
  // outside when the last line that must be finished has not had its last
  // beat taken by now. It then finishes the line whose first beat it has
  // presented and drops every later line of the frame.
  function automatic void edge_check();
    int     e;
    int     li;
    int     line;
    longint need_g;
    longint t;
    e = hold_eye;
    t = edge_check_at.pop_front();
    need_g = edge_need_g.pop_front();
    line = edge_check_line.pop_front();
    if (last_at[e].exists(need_g)) begin
      $display("check of line %0d: eye %0d finished line %0d %0d cycles before it, within", line,
               e, line - 5, t - last_at[e][need_g]);
      return;
    end
    li = -1;
    foreach (lines[i]) if (lines[i].g == mon_idx[e]) li = i;
    if (li < 0 || lines[li].fnum != drop_fnum) begin
      fail($sformatf("check of line %0d: eye %0d is outside with no line of the frame left", line, e
           ));
      return;
    end
    drop_check_at = t;
    if (mon_in_line[e]) begin
      drop_in_flight = lines[li].line;
      drop_from = drop_in_flight + 1;
    end else begin
      drop_from = lines[li].line;
    end
    foreach (lines[i]) begin
      if (lines[i].fnum == drop_fnum && lines[i].line == drop_in_flight) lines[i].in_flight[e] = 1;
      if (lines[i].fnum == drop_fnum && lines[i].line >= drop_from) lines[i].dropped[e] = 1;
    end
    for (int y = drop_from; y < edge_lines; y++)
    drop_deadline.push_back(edge_rel[y] - longint'(LEAD));
    edge_check_at.delete();
    edge_need_g.delete();
    edge_check_line.delete();
    $display(
        "check of line %0d: eye %0d has not finished line %0d, outside, %s, lines %0d to %0d dropped",
        line, e, line - 5, (drop_in_flight >= 0) ? $sformatf("line %0d in flight", drop_in_flight)
        : "no line in flight", drop_from, edge_lines - 1);
  endfunction

  // Check k of eye 0 in the run bench, called in its cycle after that cycle's
  // beats. Check 0 is that of line 0 of the one-line frame, which needs line 17
  // of the frame closed early, and check 1 that of the next line 0, which needs
  // line 18. An eye outside at check 0 finishes the line it is sending and drops
  // lines 17 or 18 to the one-line frame's line. At check 1 it is outside when
  // it has not finished line 18, or when the line it finished after check 0 was
  // still being sent then, since that is after the early time of check 1. It
  // then drops the next frame whole.
  function automatic void run_check(input int k);
    bit out;
    run_chk_at[k] = -1;
    begin
      string ends;
      ends = "";
      for (longint g = run_need_g[0] - 2; g <= run_need_g[0] + 1; g++)
        ends = {ends, last_at[0].exists(g) ? $sformatf(" %0d", last_at[0][g] - tcyc) : " -"};
      $display("run check %0d: eye 0 at line g0+%0d, %s, last beats of lines 15 to 18 at%s", k,
               mon_idx[0] - (run_need_g[0] - 17), mon_in_line[0] ? "in a line" : "between lines",
               ends);
    end
    out = (!last_at[0].exists(run_need_g[k]) && !(k == 1 && run_out[0])) || (k == 1 && run_flight);
    run_out[k] = out;
    if (!out) begin
      $display("run check %0d: eye 0 within", k);
      return;
    end
    if (k == 1 && !run_out[0]) begin
      fail("run bench: eye 0 is outside at the check of the second line 0 only");
      return;
    end
    if (k == 0) begin
      run_flight = mon_in_line[0];
      run_flight_g = mon_idx[0];
      run_first_g[0] = run_flight ? mon_idx[0] + 1 : mon_idx[0];
    end
    foreach (lines[i]) begin
      if (k == 0 && run_flight && lines[i].g == run_flight_g) lines[i].in_flight[0] = 1'b1;
      if (lines[i].g >= run_first_g[k] && lines[i].g <= run_last_g[k]) lines[i].dropped[0] = 1'b1;
    end
    run_drop_lo = run_first_g[k];
    run_drop_hi = run_last_g[k];
    run_drops += int'(run_last_g[k] - run_first_g[k] + 1);
    drop_check_at = tcyc;
    $display("run check %0d: eye 0 outside, %s", k,
             run_flight ? "a line in flight at check 0" : "no line in flight at check 0");
  endfunction

  // Overruns of one held phase against the rule: one for every dropped line
  // and one for a line in flight that lost beats, none before the check, and
  // every dropped line counted by its deadline. A line whose deadline has
  // passed at the check is counted as the eye leaves its window, which we take
  // as within DROP_SETTLE cycles of the check.
  function automatic void check_hold(input int overruns_before, input int skipped_before,
                                     input int lost_before);
    int want;
    int got;
    int lost;
    int drops;
    got   = overrun_seen - overruns_before;
    lost  = lost_beats[hold_eye] - lost_before;
    drops = drop_deadline.size();
    want  = drops + ((lost > 0) ? 1 : 0);
    if (skipped[hold_eye] - skipped_before != drops)
      fail($sformatf(
           "eye %0d passed %0d dropped lines, expected %0d",
           hold_eye,
           skipped[hold_eye] - skipped_before,
           drops
           ));
    if (got != want)
      fail($sformatf(
           "%0d overruns, expected %0d (%0d dropped lines, %0d beats lost in flight)",
           got,
           want,
           drops,
           lost
           ));
    if (drops > 0 && overrun_at.size() > 0 && overrun_at[0] < drop_check_at)
      fail($sformatf("overrun at %0d, before the check at %0d", overrun_at[0], drop_check_at));
    foreach (drop_deadline[j]) begin
      int counted;
      longint by;
      counted = 0;
      by = (drop_deadline[j] > drop_check_at) ? drop_deadline[j] : drop_check_at + DROP_SETTLE;
      foreach (overrun_at[k]) if (overrun_at[k] <= by) counted++;
      if (counted < j + 1)
        fail($sformatf(
             "%0d overruns by the deadline of the dropped line %0d, expected %0d",
             counted,
             drop_from + j,
             j + 1
             ));
    end
    begin
      string times;
      times = "";
      foreach (overrun_at[k]) times = {times, $sformatf(" %0d", overrun_at[k] - hold_t0)};
      $display(
          "eye %0d held: %0d lines dropped, %0d beats of the line in flight sent black, %0d overruns at%s",
          hold_eye, drops, lost, got, (got > 0) ? times : " none");
    end
  endfunction

  // Phases
  task automatic run_phase(input phase_t p);
    ph = p;
    ready_pct = p.ready_pct;
    gnt_pct = p.gnt_pct;
    hold_eye = -1;
    edge_case = 1'b0;
    drop_fnum = -1;
    overrun_at.delete();
    for (int f = 0; f < p.frames; f++) begin
      int fnum;
      fnum = next_fnum++;
      frame_regs[fnum&1] = sw;
      frame_paths[fnum] = 1'b1;
      frame_len[fnum] = p.lines;
      if (p.hold_eye >= 0 && f == p.hold_frame) plan_hold(p, fnum);
      for (int y = p.first_line; y < p.lines; y++) begin
        new_line(fnum, y, y == p.lines - 1);
        for (int c = 0; c < p.period; c++) begin
          @(negedge clk);
          if (p.reset_mid && f == 1 && y == 2 && c == 400) begin
            do_reset();
            return;
          end
          if (c == p.period / 2 && y == p.lines / 2 && p.xmid_value != 0) sw.eye_x = p.xmid_value;
        end
      end
      repeat (p.blank * p.period) @(negedge clk);
    end
    wait_drain();
  endtask

  // Frames closed early in a row, each with its own settings. A frame that is
  // not whole has no line marked last, and its end is found from the next
  // frame's line 0.
  task automatic run_cuts(input cut_frame_t fr[], input int period);
    ph = base_phase();
    ph.period = period;
    ready_pct = 100;
    gnt_pct = 100;
    hold_eye = -1;
    edge_case = 1'b0;
    drop_fnum = -1;
    foreach (fr[i]) begin
      int fnum;
      fnum = next_fnum++;
      frame_regs[fnum&1] = fr[i].rg;
      frame_paths[fnum] = fr[i].paths;
      frame_no_path = !fr[i].paths;
      for (int y = 0; y < fr[i].lines; y++) begin
        new_line(fnum, y, fr[i].whole && (y == fr[i].lines - 1));
        repeat ((y == fr[i].lines - 1 && fr[i].gap > 0) ? fr[i].gap : period) @(negedge clk);
      end
      frame_no_path   = 1'b0;
      frame_len[fnum] = fr[i].lines;
      if (!fr[i].whole) fdone_expected++;
      else repeat (3 * period) @(negedge clk);
    end
    wait_drain();
  endtask

  // Eye 0 drops the rest of a frame closed after 19 lines, whose line 18 the
  // next frame follows after gap cycles, and its sink takes beats again so that
  // the line finished with a black tail ends tail_end cycles before the next
  // frame's line 0 is released. The check of that line 0 waits for line 17,
  // which is due later than W + 64 cycles before the deadline.
  task automatic run_takeup(input int gap, input int tail_end, output longint rel_next);
    int     fnum;
    int     w;
    longint t0;
    longint rel9;
    longint rel14;
    ph = base_phase();
    ph.period = int'(W_MAX) + 64;
    ph.gapless = 1'b0;
    ready_pct = 100;
    gnt_pct = 100;
    edge_case = 1'b0;
    overrun_at.delete();
    drop_deadline.delete();
    w = sw.width;
    t0 = tcyc;
    rel9 = t0 + 9 * ph.period + sw.out_delay;
    rel14 = t0 + 14 * ph.period + sw.out_delay;
    rel_next = t0 + 18 * ph.period + gap + sw.out_delay;
    hold_eye = 0;
    hold_t0 = t0;
    hold_from = rel9 - 16;
    hold_to = rel_next - tail_end - w;
    drop_check_at = rel14 - longint'(LEAD) - (w + 64);
    drop_in_flight = 9;
    drop_from = 10;

    fnum = next_fnum++;
    drop_fnum = fnum;
    frame_regs[fnum&1] = sw;
    frame_paths[fnum] = 1'b1;
    for (int y = 0; y < 19; y++) begin
      new_line(fnum, y, 1'b0);
      repeat ((y == 18) ? gap : ph.period) @(negedge clk);
    end
    frame_len[fnum] = 19;
    fdone_expected++;

    // Eye 0 must drop the next frame whole
    fnum = next_fnum++;
    frame_regs[fnum&1] = sw;
    frame_paths[fnum] = 1'b1;
    frame_len[fnum] = 8;
    for (int y = 0; y < 8; y++) begin
      new_line(fnum, y, y == 7);
      lines[$].dropped[0] = 1'b1;
      repeat (ph.period) @(negedge clk);
    end
    repeat (3 * ph.period) @(negedge clk);

    fnum = next_fnum++;
    frame_regs[fnum&1] = sw;
    frame_paths[fnum] = 1'b1;
    frame_len[fnum] = 8;
    for (int y = 0; y < 8; y++) begin
      new_line(fnum, y, y == 7);
      repeat (ph.period) @(negedge clk);
    end
    wait_drain();
  endtask

  // A frame closed after 19 lines, whose line 18 a frame of one line follows
  // gap0 cycles later, and that line's next frame gap1 cycles after it, then
  // two whole frames. Eye 0 is held from beat 8 of line 16 to hold_end cycles
  // after the release of line 16.
  task automatic run_cut_run(input int gap0, input int gap1, input int hold_end);
    int     fnum;
    int     w;
    int     period;
    longint t0;
    longint rel16;
    longint rel17;
    longint rel_x;
    longint rel_z;
    longint g0;
    int     overruns_before;
    int     skipped_before;
    int     lost_before;
    int     want;
    w = sw.width;
    period = w + 64;
    ph = base_phase();
    ph.period = period;
    ph.gapless = 1'b0;
    ready_pct = 100;
    gnt_pct = 100;
    edge_case = 1'b0;
    drop_fnum = -1;
    overrun_at.delete();
    drop_deadline.delete();
    overruns_before = overrun_seen;
    skipped_before = skipped[0];
    lost_before = lost_beats[0];
    run_drops = 0;
    run_flight = 1'b0;
    run_out = '{0, 0};
    t0 = tcyc;
    g0 = next_g;
    rel16 = t0 + 16 * period + sw.out_delay;
    rel17 = rel16 + period;
    rel_x = rel17 + period + gap0;
    rel_z = rel_x + gap1;
    if (rel_x - longint'(LEAD) - period >= rel17 + w - 1 || rel_z - longint'(LEAD) - period >= rel17 + period + w - 1)
      fail("run bench: the checks do not wait for lines 17 and 18");
    run_chk_at[0] = rel17 + w - 1;
    run_chk_at[1] = rel17 + period + w - 1;
    run_need_g[0] = g0 + 17;
    run_need_g[1] = g0 + 18;
    run_first_g[0] = g0 + 16;
    run_last_g[0] = g0 + 19;
    run_first_g[1] = g0 + 20;
    run_last_g[1] = g0 + 27;
    hold_eye = 0;
    hold_t0 = t0;
    hold_from = rel16 + 8;
    hold_to = rel16 + hold_end;

    fnum = next_fnum++;
    frame_regs[fnum&1] = sw;
    frame_paths[fnum] = 1'b1;
    for (int y = 0; y < 19; y++) begin
      new_line(fnum, y, 1'b0);
      repeat ((y == 18) ? gap0 : period) @(negedge clk);
    end
    frame_len[fnum] = 19;
    fdone_expected++;

    fnum = next_fnum++;
    frame_regs[fnum&1] = sw;
    frame_paths[fnum] = 1'b0;
    frame_no_path = 1'b1;
    new_line(fnum, 0, 1'b0);
    frame_no_path = 1'b0;
    repeat (gap1) @(negedge clk);
    frame_len[fnum] = 1;
    fdone_expected++;

    for (int f = 0; f < 2; f++) begin
      fnum = next_fnum++;
      frame_regs[fnum&1] = sw;
      frame_paths[fnum] = 1'b1;
      frame_len[fnum] = 8;
      for (int y = 0; y < 8; y++) begin
        new_line(fnum, y, y == 7);
        repeat (period) @(negedge clk);
      end
      repeat (3 * period) @(negedge clk);
    end
    wait_drain();
    run_chk_at = '{-1, -1};
    run_drop_lo = -1;
    run_drop_hi = -1;

    want = run_drops + ((lost_beats[0] != lost_before) ? 1 : 0);
    $display("run of hold end %0d, gaps %0d %0d: eye 0 passed %0d dropped lines, %0d black beats, %0d overruns, expected %0d",
             hold_end, gap0, gap1, skipped[0] - skipped_before, lost_beats[0] - lost_before,
             overrun_seen - overruns_before, want);
    if (skipped[0] - skipped_before != run_drops)
      fail($sformatf("eye 0 passed %0d dropped lines, expected %0d", skipped[0] - skipped_before,
                     run_drops));
    if (overrun_seen - overruns_before != want)
      fail($sformatf("%0d overruns, expected %0d", overrun_seen - overruns_before, want));
  endtask

  // One run of the take-up bench, judged as phase 9 describes
  task automatic takeup_run(input int run, input int gap, input int tail_end);
    int     overruns_before;
    int     skipped_before[2];
    int     lost_before[2];
    int     want;
    longint rel_next;
    overruns_before = overrun_seen;
    skipped_before  = skipped;
    lost_before     = lost_beats;
    sof_seen_at     = -1;
    sof_watch_from  = tcyc + (int'(W_MAX) + 64) + 2 * W_MAX + 64 + LEAD + 400;
    drop0_at.delete();
    black_at = '{-1, -1};
    black_end_at = '{-1, -1};
    run_takeup(gap, tail_end, rel_next);
    sof_watch_from = -1;
    foreach (drop0_at[i])
      $display("take-up run %0d: drop of eye 0 at %0d from the release of the next line 0", run,
               drop0_at[i] - rel_next);
    $display("take-up run %0d: line 9 black from %0d to %0d", run, black_at[0] - rel_next,
             black_end_at[0] - rel_next);
    if (drop0_at.size() != 3)
      fail($sformatf("take-up run %0d: %0d drops of eye 0, expected 3", run, drop0_at.size()));
    else if (run == 2 && (black_at[0] < 0 || black_at[0] >= drop0_at[2]
                          || black_end_at[0] <= drop0_at[2]))
      fail("take-up run 2: the black beats of line 9 do not span the drop at the next line 0");
    want = 17 + ((lost_beats[0] != lost_before[0]) ? 1 : 0);
    $display("take-up run %0d: eye 0 passed %0d dropped lines, %0d beats of line 9 black, %0d overruns",
             run, skipped[0] - skipped_before[0], lost_beats[0] - lost_before[0],
             overrun_seen - overruns_before);
    if (sof_seen_at >= 0 && sof_seen_at < rel_next + 10 * (int'(W_MAX) + 64)) begin
      $display("take-up run %0d: eye 0 sent the next frame's line 0, %0d cycles after its release time",
               run, sof_seen_at - rel_next);
      fail("eye 0 took up again with the frame it must drop");
    end
    if (skipped[0] - skipped_before[0] != 17)
      fail($sformatf("eye 0 passed %0d dropped lines, expected 17",
                     skipped[0] - skipped_before[0]));
    if (overrun_seen - overruns_before != want)
      fail($sformatf("%0d overruns, expected %0d", overrun_seen - overruns_before, want));
    if (skipped[1] != skipped_before[1] || lost_beats[1] != lost_before[1])
      fail("eye 1 lost lines or beats in the take-up phase");
  endtask

  task automatic wait_drain();
    int guard;
    guard = 0;
    while ((lines.size() > 0 && (mon_idx[0] < next_g || mon_idx[1] < next_g)) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 200000) fail("watchdog: lines did not leave both eyes");
    repeat (20) @(negedge clk);
  endtask

  task automatic do_reset();
    if (!mon_in_line[0] && !mon_in_line[1]) fail("reset did not land in mid-line");
    resets_mid++;
    rst_n = 1'b0;
    repeat (10) @(negedge clk);
    lines.delete();
    meta_q.delete();
    avail_q.delete();
    meta_ready_n = 0;
    cam_mem.delete();
    avail_valid = 1'b0;
    avail_frame = 0;
    avail_line  = 0;
    next_valid = 1'b0;
    next_line = 0;
    frame_avail.delete();
    frame_len.delete();
    frame_paths.delete();
    hold_prev_valid = 1'b0;
    hold_fnum = -1;
    mon_idx[0] = next_g;
    mon_idx[1] = next_g;
    mon_in_line = '{0, 0};
    mon_prev_valid = '{0, 0};
    first_after_reset = 1'b1;
    next_fnum = 0;
    late_expected = late_seen;
    fdone_expected = fdone_seen;
    now_base = tcyc + 1;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic phase_t base_phase();
    phase_t p;
    p.frames = 3;
    p.lines = 8;
    p.first_line = 0;
    p.period = W_MAX + 64;
    p.blank = 3;
    p.ready_pct = 100;
    p.gnt_pct = 100;
    p.path_mode = 0;
    p.late_line = -1;
    p.err_line = -1;
    p.xmid_value = 0;
    p.reset_mid = 1'b0;
    p.gapless = 1'b1;
    p.hold_eye = -1;
    p.hold_frame = 0;
    p.hold_line = 0;
    p.hold_after = 0;
    p.edge_case = 1'b0;
    p.late_in_hold = 1'b0;
    return p;
  endfunction

  int cut_run_gap1[2] = '{40, 150};

  initial begin
    phase_t p;
    foreach (path_owner[i]) path_owner[i] = -1;
    mon_idx = '{0, 0};
    mon_pix = '{0, 0};
    mon_in_line = '{0, 0};
    mon_prev_valid = '{0, 0};
    done_g = '{-1, -1};
    meta_ready_n = 0;
    avail_valid = 1'b0;
    avail_frame = 0;
    avail_line = 0;
    next_valid = 1'b0;
    next_line = 0;
    first_after_reset = 1'b1;
    bad_frame = '{0, 0};
    ready_pct = 100;
    gnt_pct = 100;
    // The cycle count starts close to its wrap so that every time compare crosses it
    now_base = -64'(32'hffff_f000);
    sw = '{width: W_MAX, eye_x: 0, eye_dist: 64, dmax: D_MAX, out_delay: W_MAX + LEAD + 400};
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Phase 11 alone runs with +cut_run_only
    if (!$test$plusargs("cut_run_only")) begin
    // Phase 1: shortest line period, sink always ready, error lines
    p = base_phase();
    p.err_line = 3;
    run_phase(p);
    $display("phase 1 done: %0d lines, %0d errors", checked_lines, errors);

    // Phase 2: random backpressure and grants, every path shape, eye past the cameras,
    // EYE_X written mid-frame, narrower frame
    p = base_phase();
    p.frames = 4;
    p.period = 2 * W_MAX;
    p.ready_pct = 75;
    p.gnt_pct = 60;
    p.path_mode = 4;
    p.gapless = 1'b0;
    p.xmid_value = 150;
    sw.eye_dist = 200;
    sw.dmax = 40;
    run_phase(p);
    sw.eye_x = -300;
    sw.width = 128;
    sw.dmax = 17;
    p.xmid_value = -77;
    p.frames = 2;
    run_phase(p);
    $display("phase 2 done: %0d lines, %0d errors", checked_lines, errors);

    // Phase 3: worst path shapes at S = +-1/2, shortest period, always ready, half the
    // grants as when both eyes read one camera line
    sw = '{width: W_MAX, eye_x: 0, eye_dist: 256, dmax: D_MAX, out_delay: W_MAX + LEAD + 400};
    p = base_phase();
    p.path_mode = 3;
    p.gnt_pct = 50;
    run_phase(p);
    p.path_mode = 1;
    run_phase(p);
    p.path_mode = 2;
    p.gnt_pct   = 100;
    run_phase(p);
    $display("phase 3 done: %0d lines, %0d errors, %0d gap cycles", checked_lines, errors,
             gap_cycles);

    // Phase 4: a late path
    sw = '{width: W_MAX, eye_x: 30, eye_dist: 90, dmax: 50, out_delay: W_MAX + LEAD + 400};
    p = base_phase();
    p.period = 2 * W_MAX;
    p.late_line = 4;
    p.path_mode = 4;
    run_phase(p);
    $display("phase 4 done: %0d lines, %0d errors, late %0d/%0d", checked_lines, errors, late_seen,
             late_expected);
    if (overrun_seen != 0) fail($sformatf("%0d overruns in phases 1 to 4", overrun_seen));

    // Phase 5: reset in mid-line, then frames that start at line 2
    p = base_phase();
    p.period = 2 * W_MAX;
    p.reset_mid = 1'b1;
    p.ready_pct = 90;
    p.gapless = 1'b0;
    run_phase(p);
    p = base_phase();
    p.first_line = 2;
    p.frames = 1;
    run_phase(p);
    $display("phase 5 done: %0d lines, %0d errors", checked_lines, errors);

    // Phase 6: eye 0 held from the first beat of line 12 until two line periods
    // after the check of line 18, which needs line 13, so it finishes line 12,
    // drops lines 13 to 23 and sends the next frame whole. Then eye 1 held
    // from line 12 until 2 W + 128 cycles before that check, time enough to
    // finish lines 12 and 13 back to back, so it loses nothing. The other eye
    // stays exact in both. Black beats of the cut line can only be told from
    // rendered ones without a black border, so dmax is 1. OUT_DELAY puts each
    // check 400 cycles after its line has entered, as every OUT_DELAY of the
    // specification's range does, where the shorter one above would put the
    // checks of the full-size build before their lines.
    sw = '{
        width: W_MAX,
        eye_x: 0,
        eye_dist: 64,
        dmax: 1,
        out_delay: 2 * W_MAX + 64 + LEAD + 400
    };
    p = base_phase();
    p.frames = 2;
    p.lines = 24;
    p.period = 2 * W_MAX;
    p.gapless = 1'b0;
    p.hold_line = 12;
    begin
      int overruns_before;
      int skipped_before;
      int lost_before;
      for (int e = 0; e < 2; e++) begin
        overruns_before = overrun_seen;
        skipped_before = skipped[e];
        lost_before = lost_beats[e];
        p.hold_eye = e;
        p.hold_after = (e == 0) ? 2 * p.period : -(2 * int'(W_MAX) + 128);
        run_phase(p);
        check_hold(overruns_before, skipped_before, lost_before);
      end
    end
    if (skipped[0] == 0 || lost_beats[1] != 0 || skipped[1] != 0)
      fail($sformatf(
           "dropped lines: eye 0 %0d, eye 1 %0d, black beats of eye 1 %0d",
           skipped[0],
           skipped[1],
           lost_beats[1]
           ));
    $display("phase 6 done: %0d lines, %0d errors", checked_lines, errors);

    // Phase 7: eye 0 released so that line 13, which the check of line 18
    // needs, ends a few cycles before or after that check, then so that line
    // 12 ends there and line 13 starts. In the last two runs the line period
    // is W + 65 and the path of line 17 comes late, so the eye takes line 17
    // at its deadline in the cycle after the check, while it is still sending
    // line 13. The eye's late reports of a take and of a finished line meet
    // the check and the drop in these runs.
    p.edge_case = 1'b1;
    p.hold_eye  = 0;
    for (int k = 0; k < 13; k++) begin
      int overruns_before;
      int skipped_before;
      int lost_before;
      overruns_before = overrun_seen;
      skipped_before = skipped[0];
      lost_before = lost_beats[0];
      if (k < 6) begin
        p.hold_after = -2 * int'(W_MAX) - 3 + k;
      end else if (k < 11) begin
        p.hold_after = -int'(W_MAX) - 8 + k;
      end else begin
        p.period = int'(W_MAX) + 65;
        p.late_line = 17;
        p.late_in_hold = 1'b1;
        p.hold_after = (k == 11) ? -450 : -350;
      end
      run_phase(p);
      check_hold(overruns_before, skipped_before, lost_before);
    end
    if (hits_take_abort == 0 || hits_done_at_check == 0 || hits_done_at_drop == 0)
      fail($sformatf(
           "late reports met: take with abort %0d, finished at the check %0d, finished at the drop %0d",
           hits_take_abort,
           hits_done_at_check,
           hits_done_at_drop
           ));
    $display("phase 7 done: %0d lines, %0d errors, late reports met %0d %0d %0d", checked_lines,
             errors, hits_take_abort, hits_done_at_check, hits_done_at_drop);

    // Phase 8: frames closed early in a row at any spacing, each with its own
    // width, eye position and DMAX. After a frame of 24 lines come frames of one
    // to three lines, which have no path and leave late, then a frame of 18
    // lines with paths, and whole frames. In the second run some frames follow
    // their last line after fewer than W cycles, as after a tuser[0] in
    // mid-line, so their line 0 waits for that line on both eyes.
    begin
      cut_frame_t fr[];
      int overruns_before;
      int late_before;
      int lines_before;
      int frames_before;
      regs_t rg[4];
      rg[0] = '{
          width: W_MAX,
          eye_x: 0,
          eye_dist: 64,
          dmax: D_MAX,
          out_delay: W_MAX + LEAD + 400
      };
      rg[1] = '{
          width: W_MAX / 2,
          eye_x: 40,
          eye_dist: 100,
          dmax: 20,
          out_delay: W_MAX + LEAD + 400
      };
      rg[2] = '{
          width: 3 * W_MAX / 4,
          eye_x: -50,
          eye_dist: 30,
          dmax: 9,
          out_delay: W_MAX + LEAD + 420
      };
      rg[3] = '{
          width: W_MAX,
          eye_x: 90,
          eye_dist: 300,
          dmax: 33,
          out_delay: W_MAX + LEAD + 440
      };
      fr = new[12];
      fr[0] = '{lines: 24, whole: 0, paths: 1, gap: 0, rg: rg[0]};
      fr[1] = '{lines: 1, whole: 0, paths: 0, gap: 0, rg: rg[1]};
      fr[2] = '{lines: 1, whole: 0, paths: 0, gap: 0, rg: rg[2]};
      fr[3] = '{lines: 1, whole: 0, paths: 0, gap: 0, rg: rg[3]};
      fr[4] = '{lines: 3, whole: 0, paths: 0, gap: 0, rg: rg[1]};
      fr[5] = '{lines: 1, whole: 0, paths: 0, gap: 0, rg: rg[0]};
      fr[6] = '{lines: 18, whole: 0, paths: 1, gap: 0, rg: rg[2]};
      fr[7] = '{lines: 1, whole: 0, paths: 0, gap: 0, rg: rg[3]};
      fr[8] = '{lines: 2, whole: 0, paths: 0, gap: 0, rg: rg[1]};
      fr[9] = '{lines: 8, whole: 1, paths: 1, gap: 0, rg: rg[3]};
      fr[10] = '{lines: 8, whole: 1, paths: 1, gap: 0, rg: rg[0]};
      fr[11] = '{lines: 8, whole: 1, paths: 1, gap: 0, rg: rg[2]};
      for (int run = 0; run < 2; run++) begin
        overruns_before = overrun_seen;
        late_before = late_seen;
        lines_before = checked_lines;
        frames_before = hold_frames;
        if (run == 1) begin
          fr[0].gap = 30;
          fr[1].gap = 60;
          fr[2].gap = 150;
          fr[5].gap = 40;
          fr[6].gap = 100;
          fr[7].gap = 70;
        end
        run_cuts(fr, W_MAX + 64);
        if (overrun_seen != overruns_before)
          fail($sformatf(
               "run %0d of frames closed early: %0d overruns with ready sinks",
               run,
               overrun_seen - overruns_before
               ));
        $display(
            "frames closed early, run %0d: %0d eye lines, %0d late lines, %0d frames seen by the path hold",
            run, checked_lines - lines_before, late_seen - late_before,
            hold_frames - frames_before);
      end
    end
    // The path hold must have stepped over a frame of one line, and an eye must
    // have held back a line whose mark belonged to an older frame
    if (hits_hold_skip == 0 || hits_far_mark == 0)
      fail($sformatf(
           "path hold skips %0d, lines held back from an older mark %0d",
           hits_hold_skip,
           hits_far_mark
           ));
    $display("phase 8 done: %0d lines, %0d errors, hold skips %0d, older marks %0d cycles",
             checked_lines, errors, hits_hold_skip, hits_far_mark);

    // Phase 9: eye 0 takes up again after a frame closed early, whose line 18
    // the next frame's line 0 follows 150 cycles later. Eye 0 drops the rest of
    // that frame at the check of line 14 and finishes line 9 with a black tail.
    // The check of the next frame's line 0 waits for line 17 until 215 cycles
    // before its release, 296 cycles later than W + 64 cycles before its
    // deadline. In the first run eye 0 ends the tail 86 cycles before that
    // check, and in the second 50 cycles after the release, so it is still
    // sending the tail at the check. In the third it ends the tail 100 cycles
    // after the check, and its black beats have begun before the check, so
    // that drop finds a line that has already counted its overrun. The tail
    // was still being sent W + 64 cycles before the deadline, so in every run
    // eye 0 is outside, drops the next frame whole and takes up again with the
    // frame after it. The check of line 18 comes after the next line 0 has
    // been queued and finds the tail too, which drops nothing more, so eye 0
    // starts three drops in each run. Eye 1 loses nothing.
    sw = '{
        width: W_MAX,
        eye_x: 0,
        eye_dist: 64,
        dmax: 1,
        out_delay: 2 * W_MAX + 64 + LEAD + 400
    };
    for (int run = 0; run < 3; run++) takeup_run(run, 150, (run == 0) ? 300 : (run == 1) ? -50 : 115);
    $display("phase 9 done: %0d lines, %0d errors", checked_lines, errors);

    // Phase 10: the take-up bench with the next frame's line 0 20 cycles after
    // the cut line starts. Eye 1 walks line 18 until after the deadline of that
    // line 0, so while its hold is still in the closed frame it must take the
    // line 0 from the next frame's mark, and it must send it at its release
    // time, right after line 18. Eye 0 drops as in the first run of phase 9.
    takeup_run(3, 20, 300);
    $display("phase 10 done: %0d lines, %0d errors", checked_lines, errors);
    end

    // Phase 11: a frame closed after 19 lines, a frame of one line 40 cycles
    // after its line 18, and a whole frame 40 or 150 cycles after that line.
    // Eye 0 is held in line 16 and let go so that it ends that line from two
    // cycles before to two cycles after the check of the one-line frame's line
    // 0, which waits for line 17. Outside there with no line in flight, it is
    // within at the check of the next line 0, which it has taken by then, and
    // it must send that frame whole. Each run is judged from eye 0's own beats,
    // and eye 1 must send every line at its time.
    begin
      sw = '{width: 64, eye_x: 0, eye_dist: 64, dmax: 1, out_delay: 2 * 64 + 64 + LEAD + 400};
      foreach (cut_run_gap1[j])
        for (int h = 0; h < 5; h++) run_cut_run(40, cut_run_gap1[j], 134 + h);
      $display("phase 11 done: %0d lines, %0d errors", checked_lines, errors);
    end

    if (late_seen != late_expected)
      fail($sformatf("late_line events %0d, expected %0d", late_seen, late_expected));
    if (fdone_seen != fdone_expected)
      fail($sformatf("frame_done events %0d, expected %0d", fdone_seen, fdone_expected));
    if (!$test$plusargs("cut_run_only")) begin
      if (clipped_lines == 0) fail("no line had S clipped");
      if (resets_mid != 1) fail("the mid-line reset did not run");
      if (late_expected == 0) fail("no late line was scheduled");
    end
    if (gap_cycles != 0)
      fail($sformatf("%0d cycles without a pixel inside lines at full rate", gap_cycles));
    $display(
        "checked %0d pixels in %0d lines, %0d release times, %0d clipped-S eye lines, %0d cycles",
        checked_pix, checked_lines, timed_lines, clipped_lines, tcyc);
    if (errors == 0 && checked_lines > 100) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  // The phases take about 2,000 line periods of W_MAX + 64 cycles, so the limit
  // follows the build size.
  always @(posedge clk) begin
    if (tcyc > 64'(4_000 * (W_MAX + 64))) begin
      $display("TB FAIL watchdog");
      $finish;
    end
  end

endmodule
