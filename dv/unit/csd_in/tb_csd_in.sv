// csd_in unit testbench: scheduled camera streams against a frame-level model

module tb_csd_in;
  import csd_pkg::*;

  localparam logic [19:0] BLACK = {BLACK_C, BLACK_Y};
  localparam int unsigned DRAIN_CYCLES = 400;

  // Expected line and frame, built from the spec rules
  class ExpLine;
    int            width;
    logic   [19:0] left       [];
    logic   [19:0] right      [];
    longint        ts             = -1;
    bit            err;
    bit            last;
    int            pairs_seen;
  endclass

  class ExpFrame;
    bit     parity;
    int     width;
    int     height;
    ExpLine lines      [$];
    int     eof_lines;
    bit     eof_bad;
    int     metas_seen;
  endclass

  typedef struct {
    longint      t;
    logic [23:0] data;
    bit          user;
    bit          last;
    bit          after_pause;
    int          line_id;
  } beat_t;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;

  logic                      caml_tvalid;
  logic                      caml_tready;
  logic           [    23:0] caml_tdata;
  logic                      caml_tuser;
  logic                      caml_tlast;
  logic                      camr_tvalid;
  logic                      camr_tready;
  logic           [    23:0] camr_tdata;
  logic                      camr_tuser;
  logic                      camr_tlast;
  csd_params_t               csr_all_params     [PSETS];
  logic                      in_lbuf_pix_valid;
  csd_pix_pair_t             in_lbuf_pix;
  logic                      in_lbuf_line_valid;
  csd_line_meta_t            in_lbuf_line;
  logic                      in_all_sof_valid;
  logic                      in_all_sof_frame;
  logic           [PSET_W-1:0] in_all_sof_pset;
  logic                      in_all_eof_valid;
  csd_frame_end_t            in_all_eof;
  logic           [TS_W-1:0] in_all_now;
  logic           [TS_W-1:0] in_csr_period;
  csd_evt_t                  in_csr_evt;
  csd_evt_t                  in_csr_evt_r;

  // Stimulus and model state
  beat_t                     cam_queue          [2]   [$];
  ExpLine                    line_by_id         [int];
  int                        next_line_id;
  ExpFrame                   exp_frames         [$];
  ExpFrame                   cur;
  bit                        exp_parity;
  longint                    gcyc;
  longint                    cyc;
  longint                    tcur;
  int                        cfg_w;
  int                        cfg_h;
  int                        cfg_delay;
  bit                        open_left_only;
  bit                        open_tail_now;
  int                        cfg_queue_t        [$];
  int                        cfg_queue_w        [$];
  int                        cfg_queue_h        [$];
  int                        errors;
  int                        got_line_err;
  int                        got_overrun;
  int                        got_two_err;
  int                        exp_line_err;
  int                        exp_overrun;
  longint                    left_start_last;
  longint                    left_start_prev;
  bit                        left_open;
  int                        frames_checked;
  int                        lines_checked;
  longint                    first_ts;

  always #1 clk = ~clk;

  csd_in dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .caml_tvalid       (caml_tvalid),
      .caml_tready       (caml_tready),
      .caml_tdata        (caml_tdata),
      .caml_tuser        (caml_tuser),
      .caml_tlast        (caml_tlast),
      .camr_tvalid       (camr_tvalid),
      .camr_tready       (camr_tready),
      .camr_tdata        (camr_tdata),
      .camr_tuser        (camr_tuser),
      .camr_tlast        (camr_tlast),
      .csr_all_params    (csr_all_params),
      .in_lbuf_pix_valid (in_lbuf_pix_valid),
      .in_lbuf_pix       (in_lbuf_pix),
      .in_lbuf_line_valid(in_lbuf_line_valid),
      .in_lbuf_line      (in_lbuf_line),
      .in_all_sof_valid  (in_all_sof_valid),
      .in_all_sof_frame  (in_all_sof_frame),
      .in_all_sof_pset   (in_all_sof_pset),
      .in_all_eof_valid  (in_all_eof_valid),
      .in_all_eof        (in_all_eof),
      .in_all_now        (in_all_now),
      .in_csr_period     (in_csr_period),
      .in_csr_evt        (in_csr_evt),
      .in_csr_evt_r      (in_csr_evt_r)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) begin
      $display("ERROR @%0d: %s", gcyc, msg);
    end
  endtask

  // Register side: the set of a frame's parity is copied at its sof
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PSETS; p++) begin
        csr_all_params[p] <= '0;
        csr_all_params[p].width <= XW'(W_MAX);
        csr_all_params[p].height <= LINE_W'(H_MAX);
        csr_all_params[p].out_delay <= OUT_DELAY_RESET;
      end
    end else if (in_all_sof_valid) begin
      csr_all_params[in_all_sof_pset].width <= XW'(cfg_w);
      csr_all_params[in_all_sof_pset].height <= LINE_W'(cfg_h);
      csr_all_params[in_all_sof_pset].out_delay <= DLY_W'(cfg_delay);
    end
  end

  // Cycle counters
  always @(posedge clk) begin
    gcyc <= gcyc + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;
    end
  end

  // Camera drivers, one scheduled beat per cycle at most
  always @(negedge clk) begin
    while (cfg_queue_t.size() > 0 && cfg_queue_t[0] <= gcyc) begin
      cfg_w = cfg_queue_w.pop_front();
      cfg_h = cfg_queue_h.pop_front();
      void'(cfg_queue_t.pop_front());
    end
    caml_tvalid <= 1'b0;
    camr_tvalid <= 1'b0;
    for (int cam = 0; cam < 2; cam++) begin
      while (cam_queue[cam].size() > 0 && cam_queue[cam][0].t < gcyc) begin
        fail($sformatf("camera %0d beat missed its slot", cam));
        void'(cam_queue[cam].pop_front());
      end
      if (cam_queue[cam].size() > 0 && cam_queue[cam][0].t == gcyc) begin
        if (cam == 0) begin
          caml_tvalid <= 1'b1;
          caml_tdata  <= cam_queue[cam][0].data;
          caml_tuser  <= cam_queue[cam][0].user;
          caml_tlast  <= cam_queue[cam][0].last;
        end else begin
          camr_tvalid <= 1'b1;
          camr_tdata  <= cam_queue[cam][0].data;
          camr_tuser  <= cam_queue[cam][0].user;
          camr_tlast  <= cam_queue[cam][0].last;
        end
      end
    end
  end

  // Acceptance: line timestamps and left line starts
  always @(posedge clk) begin
    for (int cam = 0; cam < 2; cam++) begin
      if (cam_queue[cam].size() > 0 && cam_queue[cam][0].t == gcyc) begin
        beat_t beat;
        beat = cam_queue[cam].pop_front();
        if (rst_n) begin
          if (cam == 0) begin
            if (beat.user || !left_open || beat.after_pause) begin
              left_start_prev = left_start_last;
              left_start_last = cyc;
            end
            left_open = !beat.last;
            if (beat.line_id >= 0) begin
              line_by_id[beat.line_id].ts = cyc;
            end
          end
        end
      end
    end
  end

  // Output monitor and scoreboard
  // The first pair of a frame follows in_all_sof_valid by one cycle.
  bit sof_prev = 1'b0;

  // Slot model: the first slot after the previous frame's that neither the
  // previous frame nor the last two frames of 16 or more lines hold
  int pset_cur = 0;
  int pset_work[$];

  function automatic int next_slot();
    for (int step = 1; step < PSETS; step++) begin
      int slot;
      slot = (pset_cur + step) % PSETS;
      if (!(slot inside {pset_work})) begin
        return slot;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    sof_prev <= rst_n && in_all_sof_valid;
    if (!rst_n) begin
      pset_cur = 0;
      pset_work.delete();
    end
    if (rst_n) begin
      if (in_all_now != TS_W'(cyc)) begin
        fail($sformatf("in_all_now %0d, expected %0d", in_all_now, cyc));
      end
      // Line errors arrive on two event sources, one per camera
      if (in_csr_evt.line_err) begin
        got_line_err++;
      end
      if (in_csr_evt_r.line_err) begin
        got_line_err++;
      end
      if (in_csr_evt.line_err && in_csr_evt_r.line_err) begin
        got_two_err++;
      end
      if (in_csr_evt.overrun) begin
        got_overrun++;
      end

      if (in_all_sof_valid) begin
        if (cur != null) begin
          fail("sof while a frame is open");
        end
        if (exp_frames.size() == 0) begin
          fail("unexpected sof");
          cur = null;
        end else begin
          cur = exp_frames.pop_front();
          if (in_all_sof_frame != cur.parity) begin
            fail($sformatf("sof parity %0d, expected %0d", in_all_sof_frame, cur.parity));
          end
          if (int'(in_all_sof_pset) != next_slot()) begin
            fail($sformatf("sof slot %0d, expected %0d", in_all_sof_pset, next_slot()));
          end
          pset_cur = int'(in_all_sof_pset);
        end
      end

      if (in_lbuf_pix_valid) begin
        if (cur == null) begin
          fail("pair outside a frame");
        end else if (int'(in_lbuf_pix.line) >= cur.lines.size()) begin
          fail($sformatf("pair on unexpected line %0d", in_lbuf_pix.line));
        end else begin
          ExpLine line;
          int x;
          line = cur.lines[in_lbuf_pix.line];
          x = int'(in_lbuf_pix.x);
          if (x != line.pairs_seen) begin
            fail($sformatf("line %0d pair x %0d, expected %0d", in_lbuf_pix.line, x, line.pairs_seen
                 ));
          end
          if (x >= cur.width) begin
            fail($sformatf("pair x %0d past W", x));
          end else begin
            if (in_lbuf_pix.left != line.left[x] || in_lbuf_pix.right != line.right[x]) begin
              fail($sformatf(
                   "line %0d x %0d data %h/%h, expected %h/%h",
                   in_lbuf_pix.line,
                   x,
                   in_lbuf_pix.left,
                   in_lbuf_pix.right,
                   line.left[x],
                   line.right[x]
                   ));
            end
          end
          if (in_lbuf_pix.eol != (x == cur.width - 1)) begin
            fail($sformatf("line %0d x %0d eol %0d", in_lbuf_pix.line, x, in_lbuf_pix.eol));
          end
          if ((x == 0 && in_lbuf_pix.line == 0) != sof_prev) begin
            fail($sformatf("line %0d x %0d after sof %0d", in_lbuf_pix.line, x, sof_prev));
          end
          if (in_lbuf_pix.frame != cur.parity || int'(in_lbuf_pix.pset) != pset_cur) begin
            fail("pair parity or slot");
          end
          line.pairs_seen++;
        end
      end

      if (in_lbuf_line_valid) begin
        if (cur == null) begin
          fail("line meta outside a frame");
        end else if (int'(in_lbuf_line.line) != cur.metas_seen || cur.metas_seen >= cur.eof_lines) begin
          fail(
              $sformatf(
              "line meta %0d, expected %0d of %0d", in_lbuf_line.line, cur.metas_seen, cur.eof_lines
              ));
        end else begin
          ExpLine line;
          line = cur.lines[cur.metas_seen];
          if (line.pairs_seen != cur.width) begin
            fail($sformatf("line %0d closed after %0d pairs", cur.metas_seen, line.pairs_seen));
          end
          if (in_lbuf_line.ts != TS_W'(line.ts)) begin
            fail($sformatf("line %0d ts %0d, expected %0d", cur.metas_seen, in_lbuf_line.ts, line.ts
                 ));
          end
          if (in_lbuf_line.err != line.err || in_lbuf_line.last != line.last) begin
            fail($sformatf(
                 "line %0d err/last %0d/%0d, expected %0d/%0d",
                 cur.metas_seen,
                 in_lbuf_line.err,
                 in_lbuf_line.last,
                 line.err,
                 line.last
                 ));
          end
          if (in_lbuf_line.frame != cur.parity || in_lbuf_line.seq != '0
              || int'(in_lbuf_line.pset) != pset_cur) begin
            fail("line meta frame, slot or seq");
          end
          if (in_lbuf_line.set.width != csr_all_params[pset_cur].width
              || in_lbuf_line.set.height != csr_all_params[pset_cur].height
              || in_lbuf_line.set.out_delay != csr_all_params[pset_cur].out_delay) begin
            fail($sformatf("line %0d settings differ from its frame's set", cur.metas_seen));
          end
          if (cur.metas_seen == 0 && first_ts < 0) begin
            first_ts = line.ts;
          end
          cur.metas_seen++;
          lines_checked++;
        end
      end

      if (in_all_eof_valid) begin
        if (cur == null) begin
          fail("eof outside a frame");
        end else begin
          if (int'(in_all_eof.lines) != cur.eof_lines || in_all_eof.bad != cur.eof_bad
              || in_all_eof.frame != cur.parity) begin
            fail($sformatf(
                 "eof lines %0d bad %0d frame %0d, expected %0d %0d %0d",
                 in_all_eof.lines,
                 in_all_eof.bad,
                 in_all_eof.frame,
                 cur.eof_lines,
                 cur.eof_bad,
                 cur.parity
                 ));
          end
          if (cur.metas_seen != cur.eof_lines) begin
            fail($sformatf("eof after %0d line metas, expected %0d", cur.metas_seen, cur.eof_lines
                 ));
          end
          if (int'(in_all_eof.pset) != pset_cur) begin
            fail($sformatf("eof slot %0d, expected %0d", in_all_eof.pset, pset_cur));
          end
          if (cur.eof_lines >= 16) begin
            pset_work.push_front(pset_cur);
            if (pset_work.size() > 2) begin
              void'(pset_work.pop_back());
            end
          end
          frames_checked++;
          cur = null;
        end
      end
    end
  end

  // Random pixel, tdata[23:20] zero
  function automatic logic [23:0] pixel();
    return {4'h0, 20'($urandom)};
  endfunction

  // Schedules one frame on both cameras and adds what csd_in must make of it.
  // len_l and len_r hold the beats of each line; skew > 0 delays the right
  // camera, skew < 0 the left. A stall delays the right camera from pixel
  // stall_pos of line stall_line on, which must overflow the left skid. Line
  // open_line has no tlast on either camera, and a pause must end it unless
  // the blanking after it is too short.
  task automatic add_frame(
      input int w, input int h, input int len_l[$], input int len_r[$], input int skew,
      input int gap_pct, input int blank_min, input int blank_max, input int frame_blank,
      input bit starts = 1'b1, input int stall_line = -1, input int stall_pos = 0,
      input int stall_len = 0, input int extra_blank = -1, input int open_line = -1);
    ExpFrame frame;
    int      n;
    int      shift_l;
    int      shift_r;
    bit      bad;
    n = len_l.size();
    shift_l = (skew < 0) ? -skew : 0;
    shift_r = (skew > 0) ? skew : 0;
    frame = new();
    frame.width = w;
    frame.height = h;

    cfg_queue_t.push_back(int'(tcur));
    cfg_queue_w.push_back(w);
    cfg_queue_h.push_back(h);

    bad = 1'b0;
    for (int i = 0; i < n; i++) begin
      int     max_len;
      longint offs    [];
      ExpLine line;
      int     id;
      int     errs;
      max_len = (len_l[i] > len_r[i]) ? len_l[i] : len_r[i];
      offs = new[max_len];
      for (int j = 0; j < max_len; j++) begin
        offs[j] = (j == 0) ? 0 : offs[j-1] + 1 + ((($urandom % 100) < gap_pct) ? 1 + $urandom % 3 : 0);
      end
      id = -1;
      if (i < h) begin
        line = new();
        line.width = w;
        line.left = new[w];
        line.right = new[w];
        for (int x = 0; x < w; x++) begin
          line.left[x]  = BLACK;
          line.right[x] = BLACK;
        end
        id = next_line_id++;
        line_by_id[id] = line;
        frame.lines.push_back(line);
      end
      for (int j = 0; j < len_l[i]; j++) begin
        beat_t beat;
        beat.t = tcur + offs[j] + shift_l;
        beat.data = pixel();
        beat.user = (i == 0 && j == 0);
        beat.last = (j == len_l[i] - 1) && (i != open_line);
        beat.after_pause = (j == 0) && (i == open_line + 1);
        beat.line_id = (j == 0) ? id : -1;
        cam_queue[0].push_back(beat);
        if (i < h && j < w) begin
          line.left[j] = beat.data[19:0];
        end
      end
      for (int j = 0; j < len_r[i]; j++) begin
        beat_t beat;
        beat.t = tcur + offs[j] + shift_r;
        if (stall_line >= 0 && (i > stall_line || (i == stall_line && j >= stall_pos))) begin
          beat.t += stall_len;
        end
        beat.data = pixel();
        beat.user = (i == 0 && j == 0);
        beat.last = (j == len_r[i] - 1) && (i != open_line || open_left_only);
        beat.after_pause = 1'b0;
        beat.line_id = -1;
        cam_queue[1].push_back(beat);
        if (i < h && j < w) begin
          line.right[j] = beat.data[19:0];
        end
      end
      errs = int'(len_l[i] != w || i == open_line)
          + int'(len_r[i] != w || (i == open_line && !open_left_only));
      if (i < h) begin
        bad = bad || (errs != 0);
        line.err = bad;
        line.last = (i == h - 1);
        if (stall_line < 0 || i < stall_line) begin
          exp_line_err += errs;
        end
      end else if (stall_line < 0) begin
        // Extra lines are dropped, one error per camera line
        exp_line_err += 2;
      end
      if (i >= h && extra_blank >= 0) begin
        tcur += offs[max_len-1] + 1 + extra_blank;
      end else begin
        tcur += offs[max_len-1] + 1 + blank_min + $urandom % (blank_max - blank_min + 1);
        // A line without tlast keeps the line period of a whole line, but
        // after the last line the frame blanking decides
        if (i == open_line && i < n - 1 && max_len < w && !open_tail_now) begin
          tcur += w - max_len;
        end
      end
    end
    if (stall_line >= 0) begin
      tcur += stall_len;
    end
    tcur += frame_blank + ((skew < 0) ? -skew : skew);

    if (!starts) begin
      return;
    end
    frame.parity = exp_parity;
    exp_parity   = !exp_parity;
    if (stall_line >= 0) begin
      // The stalled line keeps its pairs before the stall, is finished with
      // black and closes the frame
      while (frame.lines.size() > stall_line + 1) begin
        void'(frame.lines.pop_back());
      end
      for (int x = stall_pos; x < w; x++) begin
        frame.lines[stall_line].left[x]  = BLACK;
        frame.lines[stall_line].right[x] = BLACK;
      end
      frame.lines[stall_line].err = 1'b1;
      frame.eof_lines = stall_line + 1;
      frame.eof_bad = 1'b1;
      exp_overrun += 1;
    end else begin
      frame.eof_lines = (n < h) ? n : h;
      frame.eof_bad   = bad || (n < h);
      if (n < h) begin
        exp_line_err += 1;
      end
    end
    exp_frames.push_back(frame);
  endtask

  // Lines of a regular frame
  function automatic void full_lines(input int w, input int n, output int len_l[$],
                                     output int len_r[$]);
    len_l = {};
    len_r = {};
    for (int i = 0; i < n; i++) begin
      len_l.push_back(w);
      len_r.push_back(w);
    end
  endfunction

  // Whole lines on both cameras with no tuser[0], after a frame has ended.
  // Each is an extra line, dropped with one line error per camera.
  task automatic add_loose_lines(input int w, input int n, input int blank, input int frame_blank);
    for (int i = 0; i < n; i++) begin
      for (int cam = 0; cam < 2; cam++) begin
        for (int j = 0; j < w; j++) begin
          beat_t beat;
          beat.t = tcur + j;
          beat.data = pixel();
          beat.user = 1'b0;
          beat.last = (j == w - 1);
          beat.after_pause = 1'b0;
          beat.line_id = -1;
          cam_queue[cam].push_back(beat);
        end
      end
      exp_line_err += 2;
      tcur += w + blank;
    end
    tcur += frame_blank;
  endtask

  // Output time and Y/C ring accounts of csd_in, kept line by line. Each kept
  // line ends W cycles after its timestamp or after the line before. A frame
  // whose line 0 would wait more than IN_WAIT_MAX cycles is dropped with one
  // overrun, and so is one whose line 0 has timestamp T with
  // R + min(OUT_DELAY, 50 P - W - 64) > T + 50 P, once P is known.
  longint busy_model;
  longint ring_model;
  longint period_model;
  longint ring_gap;
  int     started_w;
  int     started_delay;
  int     chain_idle  [3] = '{0, 20, 0};
  int     chain_frames[3] = '{24, 24, 32};
  int     chain_cycle [3] = '{3, 3, 2};

  task automatic reset_accounts();
    busy_model = tcur - 100000;
    ring_model = tcur - 100000;
    period_model = -1;
  endtask

  function automatic bit account_keeps(input longint t0);
    bit keep;
    keep = (busy_model - t0) <= longint'(IN_WAIT_MAX);
    ring_gap = 0;
    if (period_model >= 0) begin
      longint delay;
      delay = started_delay;
      if (50 * period_model - started_w - 64 < delay) begin
        delay = 50 * period_model - started_w - 64;
      end
      ring_gap = ring_model - t0;
      keep = keep && (ring_model + delay <= t0 + 50 * period_model);
    end
    return keep;
  endfunction

  task automatic account_frame(input int w, input longint starts[$]);
    foreach (starts[i]) begin
      if (i > 0) begin
        period_model = starts[i] - starts[i-1];
      end
      busy_model = ((starts[i] > busy_model) ? starts[i] : busy_model) + w;
      ring_model = ring_model + ((period_model > 0) ? period_model : 0);
      if (busy_model > ring_model) begin
        ring_model = busy_model;
      end
    end
    started_w = w;
    started_delay = cfg_delay;
  endtask

  // Frame of n lines of len pixels on both cameras, kept or dropped by the
  // two accounts
  task automatic add_timed_frame(input int w, input int h, input int n, input int len,
                                 input bit tlast, input int blank, input int frame_blank);
    int lens[$];
    longint starts[$];
    bit keep;
    int line_err_before;
    lens = {};
    starts = {};
    for (int i = 0; i < n; i++) begin
      lens.push_back(len);
      starts.push_back(tcur + longint'(i) * (len + blank));
    end
    keep = account_keeps(tcur);
    if (keep) begin
      account_frame(w, starts);
    end
    line_err_before = exp_line_err;
    add_frame(w, h, lens, lens, 0, 0, blank, blank, frame_blank, keep, -1, 0, 0, -1,
              tlast ? -1 : 0);
    if (!keep) begin
      exp_line_err = line_err_before;
      exp_overrun += 1;
    end
  endtask

  // Frame of whole lines P apart, or closed early after its line n - 1, which
  // has cut pixels and no tlast and is followed by the next tuser[0] idle
  // cycles after its last pixel
  task automatic add_ring_frame(input int w, input int h, input int n, input int p,
                                input int cut, input int idle, input int frame_blank,
                                output bit keep, output longint gap);
    int lens[$];
    longint starts[$];
    int line_err_before;
    lens = {};
    starts = {};
    for (int i = 0; i < n; i++) begin
      lens.push_back((cut > 0 && i == n - 1) ? cut : w);
      starts.push_back(tcur + longint'(i) * p);
    end
    keep = account_keeps(tcur);
    gap = ring_gap;
    if (keep) begin
      account_frame(w, starts);
    end
    line_err_before = exp_line_err;
    add_frame(w, h, lens, lens, 0, 0, p - w, p - w, frame_blank, keep, -1, 0, 0, -1,
              (cut > 0) ? n - 1 : -1);
    if (cut > 0) begin
      tcur += idle - (p - w);
    end
    if (!keep) begin
      exp_line_err = line_err_before;
      exp_overrun += 1;
    end
  endtask

  task automatic run_until_idle();
    while (cam_queue[0].size() > 0 || cam_queue[1].size() > 0) begin
      @(posedge clk);
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
  endtask

  task automatic check_scenario(input string name, input bit check_period = 1'b1,
                                input int min_two_err = 0);
    run_until_idle();
    if (got_two_err < min_two_err) begin
      fail($sformatf(
           "%s: %0d cycles with two line errors, at least %0d expected",
           name,
           got_two_err,
           min_two_err
           ));
    end
    if (exp_frames.size() != 0) begin
      fail($sformatf("%s: %0d expected frames never started", name, exp_frames.size()));
      exp_frames = {};
    end
    if (cur != null) begin
      fail($sformatf("%s: frame left open", name));
      cur = null;
    end
    if (got_line_err != exp_line_err || got_overrun != exp_overrun) begin
      fail($sformatf(
           "%s: events line_err %0d overrun %0d, expected %0d %0d",
           name,
           got_line_err,
           got_overrun,
           exp_line_err,
           exp_overrun
           ));
    end
    if (check_period && in_csr_period != TS_W'(left_start_last - left_start_prev)) begin
      fail($sformatf(
           "%s: period %0d, expected %0d", name, in_csr_period, left_start_last - left_start_prev));
    end
    $display(
        "scenario %-28s frames %0d lines %0d line_err %0d (%0d cycles with two) overrun %0d errors so far %0d",
        name, frames_checked, lines_checked, got_line_err, got_two_err, got_overrun, errors);
    got_line_err = 0;
    got_two_err = 0;
    got_overrun = 0;
    exp_line_err = 0;
    exp_overrun = 0;
    frames_checked = 0;
    lines_checked = 0;
    tcur = gcyc + 20;
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    exp_parity = 1'b0;
    left_open = 1'b0;
    cur = null;
  endtask

  initial begin
    int len_l[$];
    int len_r[$];
    int skews[$];
    int seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    gcyc = 0;
    first_ts = 0;
    caml_tvalid = 1'b0;
    camr_tvalid = 1'b0;
    caml_tdata = '0;
    camr_tdata = '0;
    caml_tuser = 1'b0;
    camr_tuser = 1'b0;
    caml_tlast = 1'b0;
    camr_tlast = 1'b0;
    cfg_w = W_MAX;
    cfg_h = H_MAX;
    cfg_delay = int'(OUT_DELAY_RESET);
    next_line_id = 0;
    do_reset(5);
    tcur  = gcyc + 10;

    // Normal frames over the skew range, no gaps at the extremes
    skews = {0, 1, 7, 31, 63, 64, -1, -40, -64};
    foreach (skews[k]) begin
      full_lines(64, 16, len_l, len_r);
      add_frame(64, 16, len_l, len_r, skews[k], 0, 4, 20, 30);
      add_frame(64, 16, len_l, len_r, skews[k], 30, 0, 40, 30);
      check_scenario($sformatf("skew %0d", skews[k]));
    end

    // 64 pixels of skew at full rate on long lines, both ways
    foreach (skews[k]) begin
      if (skews[k] == 64 || skews[k] == -64) begin
        full_lines(256, 16, len_l, len_r);
        add_frame(256, 16, len_l, len_r, skews[k], 0, 4, 4, 30);
        add_frame(256, 16, len_l, len_r, skews[k], 0, 4, 4, 30);
        check_scenario($sformatf("skew %0d, W 256, no gaps", skews[k]));
      end
    end

    // One pixel more: the left skid overflows in the cycle the right tuser[0]
    // reaches the right skid, so that tuser[0] is dropped with the rest
    full_lines(128, 16, len_l, len_r);
    add_frame(128, 16, len_l, len_r, 65, 0, 30, 30, 100, 1'b0);
    exp_overrun += 1;
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
    check_scenario("skew 65");

    // Full-size frame with random blanking
    full_lines(W_MAX, H_MAX, len_l, len_r);
    add_frame(W_MAX, H_MAX, len_l, len_r, 20, 10, 0, 30, 50);
    full_lines(32, 16, len_l, len_r);
    add_frame(32, 16, len_l, len_r, 3, 10, 0, 30, 50);
    check_scenario("full size then W 32");

    // Short lines
    full_lines(64, 16, len_l, len_r);
    len_l[3]  = 54;
    len_r[5]  = 63;
    len_l[7]  = 1;
    len_r[7]  = 20;
    len_r[15] = 2;
    add_frame(64, 16, len_l, len_r, 12, 20, 2, 30, 30);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 12, 20, 2, 30, 30);
    check_scenario("short lines");

    // Long lines
    full_lines(64, 16, len_l, len_r);
    len_l[2] = 84;
    len_r[4] = 67;
    len_l[9] = 65;
    len_r[9] = 100;
    add_frame(64, 16, len_l, len_r, -20, 20, 2, 30, 30);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 20, 2, 30, 30);
    check_scenario("long lines");

    // Missing lines: tuser[0] after 13 of 16 lines
    full_lines(64, 13, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 40, 10, 4, 30, 30);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 40, 10, 4, 30, 30);
    check_scenario("missing lines");

    // Extra lines: 18 lines of a 16-line frame
    full_lines(64, 18, len_l, len_r);
    add_frame(64, 16, len_l, len_r, -10, 10, 4, 30, 30);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, -10, 10, 4, 30, 30);
    check_scenario("extra lines");

    // Skid overflow in mid-frame: the right camera stops in line 5
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 0, 30, 30, 200, 1'b1, 5, 20, 200);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
    check_scenario("overflow mid-frame");

    // Lines without tlast ended by a pause of both cameras: short, exactly W
    // and long, skewed both ways, and the last line of a frame
    for (int k = 0; k < 2; k++) begin
      full_lines(64, 16, len_l, len_r);
      len_l[3] = 40;
      len_r[3] = 40;
      add_frame(64, 16, len_l, len_r, (k == 0) ? 20 : -20, 10, 60, 70, 80, 1'b1, -1, 0, 0, -1, 3);
      full_lines(64, 16, len_l, len_r);
      len_r[6] = 20;
      add_frame(64, 16, len_l, len_r, (k == 0) ? -5 : 5, 10, 60, 70, 80, 1'b1, -1, 0, 0, -1, 6);
      full_lines(64, 16, len_l, len_r);
      len_l[15] = 50;
      len_r[15] = 50;
      add_frame(64, 16, len_l, len_r, 0, 10, 60, 70, 80, 1'b1, -1, 0, 0, -1, 15);
      full_lines(64, 16, len_l, len_r);
      len_l[9] = 70;
      len_r[9] = 64;
      add_frame(64, 16, len_l, len_r, 7, 0, 60, 70, 80, 1'b1, -1, 0, 0, -1, 9);
      full_lines(64, 16, len_l, len_r);
      add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
      check_scenario($sformatf("lines ended by a pause, %0d", k));
    end

    // Lines without tlast at the least line period, W + 64 cycles, and the
    // largest skew: the pause must end each line and its completion must be
    // over before the later camera's next line, so no skid overflows
    foreach (skews[k]) begin
      if (skews[k] == 64 || skews[k] == -64) begin
        full_lines(64, 16, len_l, len_r);
        len_l[4] = 10;
        len_r[4] = 10;
        add_frame(64, 16, len_l, len_r, skews[k], 0, 63, 63, 80, 1'b1, -1, 0, 0, -1, 4);
        full_lines(64, 16, len_l, len_r);
        len_l[11] = 28;
        len_r[11] = 28;
        add_frame(64, 16, len_l, len_r, skews[k], 0, 63, 63, 80, 1'b1, -1, 0, 0, -1, 11);
        full_lines(64, 16, len_l, len_r);
        add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
        check_scenario($sformatf("pause at the least line period, skew %0d", skews[k]));
      end
    end

    // A tuser[0] right after a line without tlast, less than 64 pixels before
    // its end: the line is completed with black in time and the new frame is
    // whole. First at the last line of a frame, then at line 9 of 16.
    full_lines(128, 16, len_l, len_r);
    len_l[15] = 100;
    len_r[15] = 100;
    add_frame(128, 16, len_l, len_r, 0, 0, 4, 8, 0, 1'b1, -1, 0, 0, -1, 15);
    full_lines(64, 10, len_l, len_r);
    len_l[9] = 50;
    len_r[9] = 50;
    add_frame(64, 16, len_l, len_r, 0, 0, 4, 8, 0, 1'b1, -1, 0, 0, -1, 9);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
    check_scenario("tuser[0] near a line end");

    // The last line has no tlast and the next frame starts right after its
    // 20th pixel. Finishing it with black overflows the skids, so the line
    // leaves whole, the next frame is dropped and the one after starts.
    full_lines(128, 16, len_l, len_r);
    len_l[15] = 20;
    len_r[15] = 20;
    add_frame(128, 16, len_l, len_r, 0, 0, 0, 0, 0, 1'b1, -1, 0, 0, -1, 15);
    full_lines(128, 16, len_l, len_r);
    add_frame(128, 16, len_l, len_r, 0, 0, 30, 30, 100, 1'b0);
    exp_overrun += 1;
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
    check_scenario("tuser[0] far before a line end");

    // A tuser[0] right after a line without tlast, with the missing pixels
    // and the skew together at 64 and at 65. The skids hold the tuser[0] pixel
    // and 64 more, so at 64 the next frame is whole, and at 65 it overflows
    // them and is dropped. Each case runs after a reset, so that a dropped
    // frame leaves no parity behind.
    foreach (skews[k]) begin
      if (skews[k] == 0 || skews[k] == 31 || skews[k] == -40 || skews[k] == -64) begin
        for (int d = 0; d < 2; d++) begin
          int sk;
          int m;
          sk = skews[k];
          m  = 64 - ((sk < 0) ? -sk : sk) + d;
          do_reset(5);
          tcur = gcyc + 10;
          full_lines(128, 16, len_l, len_r);
          len_l[15] = 128 - m;
          len_r[15] = 128 - m;
          add_frame(128, 16, len_l, len_r, sk, 0, 0, 0, (sk < 0) ? sk : -sk, 1'b1, -1, 0, 0, -1,
                    15);
          full_lines(128, 16, len_l, len_r);
          add_frame(128, 16, len_l, len_r, sk, 0, 30, 30, 100, d == 0);
          if (d == 1) begin
            exp_overrun += 1;
            full_lines(64, 16, len_l, len_r);
            add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
          end
          check_scenario($sformatf("tuser[0] %0d pixels early, skew %0d", m, sk));
        end
      end
    end

    // The same in mid-frame, where the cut line closes a frame of 10 lines
    // with one more error for the missing lines. When the skids overflow, the
    // overflow closes the frame instead, and that error is not counted.
    for (int d = 0; d < 2; d++) begin
      do_reset(5);
      tcur = gcyc + 10;
      full_lines(128, 10, len_l, len_r);
      len_l[9] = 64 - d;
      len_r[9] = 64 - d;
      add_frame(128, 16, len_l, len_r, 0, 0, 0, 0, 0, 1'b1, -1, 0, 0, -1, 9);
      full_lines(128, 16, len_l, len_r);
      add_frame(128, 16, len_l, len_r, 0, 0, 30, 30, 100, d == 0);
      if (d == 1) begin
        exp_overrun += 1;
        exp_line_err -= 1;
        full_lines(64, 16, len_l, len_r);
        add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
      end
      check_scenario($sformatf("tuser[0] %0d pixels early in line 9", 64 + d));
    end

    // A pause after pixel 127 - m of line 5, and the rest of the line right
    // after it. Its first 65 pixels wait in the skids while line 5 is
    // completed. At m = 66 they overflow: line 5 keeps its two errors and
    // closes the frame, which counts no missing lines, and the rest of the
    // frame is dropped.
    for (int m = 65; m <= 66; m++) begin
      do_reset(5);
      tcur = gcyc + 10;
      open_tail_now = 1'b1;
      full_lines(128, 17, len_l, len_r);
      len_l[5] = 128 - m;
      len_r[5] = 128 - m;
      len_l[6] = 100;
      len_r[6] = 100;
      add_frame(128, 16, len_l, len_r, 0, 0, 32, 32, 100, 1'b1, -1, 0, 0, -1, 5);
      open_tail_now = 1'b0;
      if (m == 66) begin
        while (exp_frames[0].lines.size() > 6) begin
          void'(exp_frames[0].lines.pop_back());
        end
        exp_frames[0].eof_lines = 6;
        exp_line_err -= 4;
        exp_overrun += 1;
        full_lines(64, 16, len_l, len_r);
        add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
      end
      check_scenario($sformatf("rest of a paused line, %0d missing", m));
    end

    // Only the left camera lacks tlast on line 5, and the right camera sends
    // f further pixels of that line. At 65 the pause ends the left line, with
    // one line error. At 66 the right skid overflows: line 5 keeps its pairs
    // before the overflow, is black after them on both cameras and closes
    // the frame, with no line error.
    for (int f = 65; f <= 66; f++) begin
      do_reset(5);
      tcur = gcyc + 10;
      open_left_only = 1'b1;
      full_lines(128, 16, len_l, len_r);
      len_l[5] = 128 - f;
      add_frame(128, 16, len_l, len_r, 0, 0, 64, 64, 100, 1'b1, -1, 0, 0, -1, 5);
      open_left_only = 1'b0;
      if (f == 66) begin
        while (exp_frames[0].lines.size() > 6) begin
          void'(exp_frames[0].lines.pop_back());
        end
        for (int x = 128 - f; x < 128; x++) begin
          exp_frames[0].lines[5].right[x] = BLACK;
        end
        exp_frames[0].eof_lines = 6;
        exp_line_err = 0;
        exp_overrun += 1;
        full_lines(64, 16, len_l, len_r);
        add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
      end
      check_scenario($sformatf("open left line, %0d further pixels", f));
    end

    // Frames that stop without tuser[0]. OUT_DELAY is 6400, so csd_in takes a
    // frame as ended once no left line has started for 400 cycles. A frame
    // whose lines come every 400 cycles keeps all 16. A frame that stops after
    // 10 lines closes with 10 and one line error long before the next
    // tuser[0]. In a frame whose line 6 starts 401 cycles after line 5, the
    // frame closes with 6 lines, and lines 6 to 15 are extra lines.
    do_reset(5);
    tcur = gcyc + 10;
    cfg_delay = 6400;
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 0, 336, 336, 400);
    full_lines(64, 10, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 20, 10, 4, 30, 3000);
    while (gcyc < tcur - 2000) begin
      @(posedge clk);
    end
    if (cur != null || exp_frames.size() != 0) begin
      fail("frame of 10 lines still open 1000 cycles after its last line");
    end
    full_lines(64, 6, len_l, len_r);
    add_frame(64, 16, len_l, len_r, -20, 0, 336, 336, 1);
    add_loose_lines(64, 10, 336, 400);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
    check_scenario("frames that stop");
    cfg_delay = int'(OUT_DELAY_RESET);
    do_reset(5);
    tcur = gcyc + 10;

    // Skew past 64 at a frame start. The left skid overflows before the
    // right tuser[0] arrives, and that tuser[0] comes while the left skid is
    // still flushed, so the right camera does not lock on it either and the
    // frame is lost with one overrun.
    full_lines(128, 16, len_l, len_r);
    add_frame(128, 16, len_l, len_r, 70, 0, 30, 30, 100, 1'b0);
    exp_overrun += 1;
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
    check_scenario("skew 70");

    // Reset in mid-line 7 of the second frame; the rest of that frame is dropped
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 5, 10, 4, 30, 30);
    add_frame(64, 16, len_l, len_r, 5, 10, 4, 30, 300);
    while (!(frames_checked == 1 && cur != null && cur.metas_seen == 7)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    do_reset(10);
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 5, 10, 4, 30, 30);
    add_frame(64, 16, len_l, len_r, -5, 10, 4, 30, 30);
    check_scenario("reset in mid-line");

    // Transfer in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    repeat (10) @(negedge clk);
    exp_parity = 1'b0;
    left_open = 1'b0;
    tcur = gcyc + 1;
    first_ts = -1;
    full_lines(64, 16, len_l, len_r);
    add_frame(64, 16, len_l, len_r, 0, 0, 4, 30, 30);
    add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
    @(negedge clk);
    rst_n = 1'b1;
    check_scenario("transfer after reset");
    if (first_ts != 0) begin
      fail($sformatf("first line after reset stamped %0d", first_ts));
    end

    // Error storm. Both cameras err on every line, on the same line and on
    // consecutive ones, from the first pair of the frame on; then 120 extra
    // one-pixel lines on both cameras back to back, two errors in every
    // cycle; then a frame with missing lines that also errs on every line,
    // restarted at once by a frame whose first line is short on both
    // cameras, a frame that errs up to a skid overflow, and a clean frame.
    // Every error must reach the event outputs, none merged or dropped.
    for (int k = 0; k < 2; k++) begin
      int sk;
      sk = (k == 0) ? 0 : 23;
      full_lines(64, 16 + 120, len_l, len_r);
      for (int i = 0; i < 16; i++) begin
        case (i % 6)
          0: begin
            len_l[i] = 1;
            len_r[i] = 1;
          end
          1: begin
            len_l[i] = 65;
            len_r[i] = 65;
          end
          2: begin
            len_l[i] = 20;
            len_r[i] = 67;
          end
          3: begin
            len_l[i] = 63;
            len_r[i] = 63;
          end
          4: begin
            len_l[i] = 90;
            len_r[i] = 2;
          end
          default: begin
            len_l[i] = 64 + 1 + $urandom % 8;
            len_r[i] = 1 + $urandom % 63;
          end
        endcase
      end
      for (int i = 16; i < 16 + 120; i++) begin
        len_l[i] = 1;
        len_r[i] = 1;
      end
      add_frame(64, 16, len_l, len_r, sk, 0, 40, 60, 0, 1'b1, -1, 0, 0, 0);
      full_lines(64, 5, len_l, len_r);
      for (int i = 0; i < 5; i++) begin
        len_l[i] = (i % 2 == 0) ? 64 - 1 - i : 64 + 1 + i;
        len_r[i] = (i % 2 == 0) ? 64 + 2 + i : 1 + i;
      end
      add_frame(64, 16, len_l, len_r, sk, 0, 40, 60, 0);
      full_lines(64, 16, len_l, len_r);
      len_l[0] = 1;
      len_r[0] = 1;
      len_l[1] = 70;
      len_r[1] = 70;
      add_frame(64, 16, len_l, len_r, sk, 0, 40, 60, 30);
      full_lines(64, 16, len_l, len_r);
      for (int i = 0; i < 4; i++) begin
        len_l[i] = 30 + i;
        len_r[i] = 64 + 5 + i;
      end
      // Blanking below the pause, so that the stalled right line overflows the
      // left skid instead of being ended by a pause
      add_frame(64, 16, len_l, len_r, 0, 0, 20, 30, 200, 1'b1, 4, 20, 200);
      full_lines(64, 16, len_l, len_r);
      add_frame(64, 16, len_l, len_r, 0, 10, 4, 30, 30);
      // The extra lines alone give about 100 cycles with an error on each camera
      check_scenario($sformatf("error storm, skew %0d", sk), 1'b1, 90);
    end

    // Random frames with random line errors
    for (int round = 0; round < 6; round++) begin
      for (int f = 0; f < 4; f++) begin
        int w;
        int h;
        int n;
        w = 32 * (1 + $urandom % 4);
        h = 16 * (1 + $urandom % 2);
        n = h;
        full_lines(w, n, len_l, len_r);
        for (int i = 0; i < n; i++) begin
          case ($urandom % 10)
            0: len_l[i] = 1 + $urandom % (w - 1);
            1: len_r[i] = 1 + $urandom % (w - 1);
            2: len_l[i] = w + 1 + $urandom % 30;
            3: len_r[i] = w + 1 + $urandom % 30;
            default: ;
          endcase
        end
        add_frame(w, h, len_l, len_r, int'($urandom % 121) - 60, $urandom % 40, 0, 40,
                  10 + $urandom % 50);
      end
      full_lines(64, 16, len_l, len_r);
      add_frame(64, 16, len_l, len_r, 0, 0, 4, 10, 30);
      check_scenario($sformatf("random round %0d", round));
    end

    // Runs of one-line frames, each cut by the next tuser[0] after one to
    // three pixels, at W 128. Every line takes W cycles of output after its
    // timestamp or after the line before, so each cut adds W - s cycles of
    // wait for a spacing of s. The last frame of the run has its line 0
    // spaced so that it waits IN_WAIT_MAX - 1, IN_WAIT_MAX or IN_WAIT_MAX + 1
    // cycles, and only the last is dropped whole, with one overrun and no
    // line error. A whole frame follows after a long blanking.
    for (int delta = -1; delta <= 1; delta++) begin
      int wait_cycles;
      int pixels;
      int spacing;
      int frames;
      do_reset(5);
      tcur = gcyc + 10;
      // Frame 0 waits 0, and each next frame spaced by the pixels of the one
      // before waits W - pixels more, until the last one fits
      len_l = {1};
      len_r = {1};
      add_frame(128, 16, len_l, len_r, 0, 0, 0, 0, 0, 1'b1, -1, 0, 0, -1, 0);
      wait_cycles = 0;
      pixels = 1;
      frames = 1;
      while (wait_cycles + 128 - (int'(IN_WAIT_MAX) + delta) < pixels) begin
        wait_cycles = wait_cycles + 128 - pixels;
        pixels = 1 + frames % 3;
        len_l = {pixels};
        len_r = {pixels};
        add_frame(128, 16, len_l, len_r, 0, 0, 0, 0, 0, 1'b1, -1, 0, 0, -1, 0);
        frames++;
      end
      spacing = wait_cycles + 128 - (int'(IN_WAIT_MAX) + delta);
      // The frame before idles after its pixels up to that spacing
      tcur += spacing - pixels;
      pixels = 1 + frames % 3;
      len_l = {pixels};
      len_r = {pixels};
      add_frame(128, 16, len_l, len_r, 0, 0, 0, 0, 2000, delta <= 0, -1, 0, 0, -1, 0);
      if (delta > 0) begin
        exp_overrun += 1;
        exp_line_err -= 2;
      end
      full_lines(128, 16, len_l, len_r);
      add_frame(128, 16, len_l, len_r, 0, 0, 64, 64, 100);
      check_scenario($sformatf("%0d one-line frames, line 0 waits %0d", frames + 1,
                               int'(IN_WAIT_MAX) + delta));
    end

    // Runs that stay below the bound: 30 one-line frames at W 64, each cut
    // after one to three pixels and spaced so that each adds 30 cycles of wait
    // while the lines in between make up 40, and five at W 128 cut after one
    // to three pixels back to back. Every frame is kept.
    do_reset(5);
    tcur = gcyc + 10;
    for (int f = 0; f < 30; f++) begin
      int cut_pixels;
      cut_pixels = 1 + f % 3;
      len_l = {cut_pixels};
      len_r = {cut_pixels};
      add_frame(64, 16, len_l, len_r, 0, 0, 0, 0, (f % 2 == 0) ? 34 - cut_pixels : 104 - cut_pixels,
                1'b1, -1, 0, 0, -1, 0);
    end
    for (int f = 0; f < 5; f++) begin
      len_l = {1 + f % 3};
      len_r = {1 + f % 3};
      add_frame(128, 16, len_l, len_r, 0, 0, 0, 0, (f == 4) ? 2000 : 0, 1'b1, -1, 0, 0, -1, 0);
    end
    full_lines(128, 16, len_l, len_r);
    add_frame(128, 16, len_l, len_r, 0, 0, 64, 64, 100);
    check_scenario("one-line runs below the bound");

    // Runs of one-line frames with far more line starts waiting than the
    // frames csd_in can send. Each frame is cut by the next tuser[0] after one
    // to three pixels (one or two in the last run), back to back or with 20
    // idle cycles after it, and is followed by a frame of 20 short lines
    // closed early and a whole frame. The skids do not overflow, so every
    // frame is either sent whole from its tuser[0] or dropped whole by the
    // wait bound, which the model follows line by line.
    foreach (chain_idle[k]) begin
      do_reset(5);
      tcur = gcyc + 10;
      reset_accounts();
      for (int f = 0; f < chain_frames[k]; f++) begin
        add_timed_frame(64, 32, 1, 1 + (f * 7 + k) % chain_cycle[k], 1'b0, 0, chain_idle[k]);
      end
      add_timed_frame(64, 32, 20, 4, 1'b1, 202, 0);
      add_timed_frame(64, 32, 32, 64, 1'b1, 142, 2000);
      check_scenario($sformatf("%0d one-line frames, %0d idle cycles after each", chain_frames[k],
                               chain_idle[k]));
    end

    // Ring bound at W 128, P 293, after two whole frames: frame A cut in its
    // line 19 after 121 pixels, B in line 4 after 117, C and D in line 6
    // after 126, E in line 8 after 127, and a whole frame F, each tuser[0] on
    // the beat after the last pixel. At OUT_DELAY 49 P = 14357 the ring bound
    // drops D, whose line 0 finds R - T = 350 against 293, and F finds 1. With
    // OUT_DELAY 14310 (limit 340) and C's tuser[0] 10 or 9 cycles late, D
    // finds 340 and is sent, or 341 and is dropped.
    for (int k = 0; k < 3; k++) begin
      int idle;
      bit kept[8];
      longint gaps[8];
      bit exp_kept[8];
      do_reset(5);
      tcur = gcyc + 10;
      reset_accounts();
      cfg_delay = (k == 0) ? 14357 : 14310;
      idle = (k == 0) ? 0 : 11 - k;
      add_ring_frame(128, 32, 32, 293, 0, 0, 2000, kept[0], gaps[0]);
      add_ring_frame(128, 32, 32, 293, 0, 0, 2000, kept[1], gaps[1]);
      add_ring_frame(128, 32, 20, 293, 121, 0, 0, kept[2], gaps[2]);
      add_ring_frame(128, 32, 5, 293, 117, 0, 0, kept[3], gaps[3]);
      add_ring_frame(128, 32, 7, 293, 126, idle, 0, kept[4], gaps[4]);
      add_ring_frame(128, 32, 7, 293, 126, 0, 0, kept[5], gaps[5]);
      add_ring_frame(128, 32, 9, 293, 127, 0, 0, kept[6], gaps[6]);
      add_ring_frame(128, 32, 32, 293, 0, 0, 2000, kept[7], gaps[7]);
      // A sent D leaves E's line 0 at R - T = 507, so E is dropped instead
      exp_kept = '{1, 1, 1, 1, 1, k == 1, k != 1, 1};
      for (int f = 0; f < 8; f++) begin
        if (kept[f] != exp_kept[f]) begin
          fail($sformatf("ring bound model: frame %0d kept %0d, expected %0d", f, kept[f],
                         exp_kept[f]));
        end
      end
      if (gaps[5] != ((k == 0) ? 350 : 350 - idle) || (k == 1 && gaps[6] != 507)
          || (k == 0 && (gaps[3] != 7 || gaps[4] != 183 || gaps[7] != 1))) begin
        fail($sformatf("ring bound model: R - T %0d %0d %0d %0d %0d", gaps[3], gaps[4], gaps[5],
                       gaps[6], gaps[7]));
      end
      check_scenario($sformatf("ring bound, OUT_DELAY %0d, C's tuser[0] %0d late", cfg_delay,
                               idle), 1'b0);
    end
    cfg_delay = int'(OUT_DELAY_RESET);

    if (errors == 0) begin
      $display("PASS tb_csd_in");
    end else begin
      $display("FAIL tb_csd_in (%0d errors)", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #4000000;
    $display("FAIL tb_csd_in (watchdog)");
    $finish;
  end

endmodule
