// Unit testbench for csd_path: scripted fused rows, a renderer model on the read port,
// and the line paths at the observation point compared with the expected ones

module tb_csd_path;
  import csd_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  csd_params_t               params             [PSETS];
  logic                      eof_valid = 1'b0;
  csd_frame_end_t            eof = '0;
  logic                      fused_valid = 1'b0;
  csd_fused_t                fused = '0;
  logic           [EYES-1:0] rd_en = '0;
  csd_path_addr_t [EYES-1:0] rd_addr = '0;
  csd_path_data_t [EYES-1:0] rd_data;
  csd_path_mark_t            avail;
  csd_path_mark_t            next;
  csd_path_mark_t            hold;
  csd_evt_t                  evt;

  always #1 clk = !clk;

  csd_path u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_all_params        (params),
      .in_all_eof_valid      (eof_valid),
      .in_all_eof            (eof),
      .dense_path_fused_valid(fused_valid),
      .dense_path_fused      (fused),
      .synth_path_rd_en      (rd_en),
      .synth_path_rd_addr    (rd_addr),
      .path_synth_rd_data    (rd_data),
      .path_synth_avail      (avail),
      .path_synth_next       (next),
      .synth_path_hold       (hold),
      .path_csr_evt          (evt)
  );

  int errors = 0;
  int mon_seen = 0;
  int words_read = 0;
  int frames_rendered;
  int render_line;
  int rows_sent = 0;
  int frame_first_row[int];
  int frame_rows[int];
  int frame_index = -1;
  int overruns = 0;
  int empty_frames_rendered = 0;
  int late_lines = 0;
  int stale_checks = 0;
  int marks_two_on = 0;
  int mon_lines = 0;
  int cum_lines = 0;
  int frame_line_base[int];
  int rows_frames[$];
  int path_frames[$];
  int most_in_flight = 0;
  string dir;

  // Frame sizes handed from the driver to the renderers, by frame index
  int fq_parity[$];
  int fq_lines[$];
  int fq_words[$];
  int fq_paths[$];
  int fq_late[$];
  int fq_rest[$];

  // Each eye renders on its own. Eye 0 stops now and then for up to a few
  // thousand cycles, so that it is often in the last intervals of a frame
  // while eye 1 reads the next one, as a held eye beside a ready one. Neither
  // eye runs more than one frame ahead of the other. The hold is the one of
  // the eye behind, and so are the frame and line the driver waits for.
  csd_path_mark_t eye_hold      [EYES];
  int             eye_hold_idx  [EYES];
  int             eye_frames    [EYES];
  int             eye_line      [EYES];
  int             behind;
  int             reads_ahead_first = 0;
  int             reads_ahead_later = 0;
  int             reads_before_last = 0;

  initial begin
    for (int e = 0; e < EYES; e++) begin
      eye_hold[e] = '0;
      eye_hold_idx[e] = 0;
      for (int k = 0; k < 4; k++) begin
        eye_hold_idx_q[e][k] = 0;
      end
      eye_frames[e] = 0;
      eye_line[e] = 0;
    end
  end

  int eye_hold_idx_q[EYES][4];
  int eye_hold_idx_late[EYES];

  always @(posedge clk) begin
    for (int e = 0; e < EYES; e++) begin
      eye_hold_idx_q[e][0] <= eye_hold_idx[e];
      for (int k = 1; k < 4; k++) begin
        eye_hold_idx_q[e][k] <= eye_hold_idx_q[e][k-1];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < EYES; e++) begin
      eye_hold_idx_late[e] = eye_hold_idx_q[e][3];
    end
  end

  always_comb begin
    behind = (eye_hold_idx[0] < eye_hold_idx[1]
              || (eye_hold_idx[0] == eye_hold_idx[1] && eye_hold[0].line <= eye_hold[1].line))
             ? 0 : 1;
    hold = (eye_hold[0].valid && eye_hold[1].valid) ? eye_hold[behind] : '0;
    if (eye_frames[0] != eye_frames[1]) begin
      frames_rendered = (eye_frames[0] < eye_frames[1]) ? eye_frames[0] : eye_frames[1];
      render_line = (eye_frames[0] < eye_frames[1]) ? eye_line[0] : eye_line[1];
    end else begin
      frames_rendered = eye_frames[0];
      render_line = (eye_line[0] < eye_line[1]) ? eye_line[0] : eye_line[1];
    end
  end

  function automatic logic line_avail(int parity, int f, int y);
    return (avail.valid && avail.frame == 1'(parity) && avail.num == MARK_NUM_W'(f)
            && int'(avail.line) > y)
           || (next.valid && next.frame == 1'(parity) && next.num == MARK_NUM_W'(f)
               && int'(next.line) > y);
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, msg);
    end
  endtask

  // Line paths at the observation point, put in line order once an interval's
  // last word is written, against the expected file; not checked for a frame
  // cut by a reset
  localparam int unsigned LANES = 4;
  int   mon_fd;
  logic discard = 1'b0;
  int   resets = 0;
  int unsigned obs_cmds[LANES][PATH_WORDS_MAX];

  always @(posedge clk) begin
    if (rst_n && !discard) begin
      for (int a = 0; a < LANES; a++) begin
        if (u_dut.line_obs_valid[a]) begin
          obs_cmds[a][$clog2(PATH_WORDS_MAX)'(u_dut.line_obs_word[a].index)] =
              u_dut.line_obs_word[a].cmds;
        end
      end
      for (int a = 0; a < LANES; a++) begin
        csd_path_word_t w;
        w = u_dut.line_obs_word[a];
        if (u_dut.line_obs_valid[a] && w.last) begin
          for (int i = 0; i <= int'(w.index); i++) begin
            int p, y, wi, l;
            int unsigned c;
            if ($fscanf(mon_fd, "%d %h %h %d %h\n", p, y, wi, l, c) != 5) begin
              fail("line path word past the expected stream");
            end else if (w.frame != 1'(p) || w.line != LINE_W'(y) || i != wi
                         || (i == int'(w.index)) != (l != 0) || obs_cmds[a][i] != c) begin
              fail($sformatf(
                   {"line path frame %0d line %0d word %0d last %0d cmds %08x, ",
                    "expected %0d %0d %0d %0d %08x"},
                   w.frame,
                   w.line,
                   i,
                   i == int'(w.index),
                   obs_cmds[a][i],
                   p,
                   y,
                   wi,
                   l,
                   c
                   ));
            end
            mon_seen++;
          end
          mon_lines++;
        end
      end
    end
    if (rst_n && evt.overrun) begin
      overruns++;
    end
    // Mark of the frame two past the hold, with the hold's parity
    if (rst_n && hold.valid && avail.valid && avail.frame == hold.frame && avail.line > hold.line
        && u_dut.build_num_q - u_dut.hold_num_q == 8'd2) begin
      marks_two_on++;
    end
    if (frame_index - frames_rendered > most_in_flight) begin
      most_in_flight = frame_index - frames_rendered;
    end
  end

  // Renderer model: each eye reads every line once it is available, from the
  // mark of its frame or the mark of the frame after a held one. Lines of a
  // frame without paths, and the lines that the script has the renderer pass
  // before their paths can exist, are never available. We wait a while on each
  // of them, as the renderer does until the line's deadline, and fail if any
  // mark reports it. A line reported before its words were written at the
  // observation point fails too.
  int lines_fd[EYES];

  for (genvar e = 0; e < EYES; e++) begin : g_render
    localparam int Other = 1 - e;
    int parity, lines, words, paths, late, rest, delay, f;

    initial begin
    f = 0;
    wait (rst_n);
    forever begin
      while (fq_parity.size() <= f) begin
        @(posedge clk);
      end
      // The marks follow the hold a few cycles late, so an eye waits for the
      // other one's hold to have been in the frame before for that long, as
      // csd_synth compares a mark only with a hold at least as old
      while (eye_hold_idx_late[Other] + 1 < f) begin
        @(posedge clk);
      end
      parity = fq_parity[f];
      lines  = fq_lines[f];
      words  = fq_words[f];
      paths  = fq_paths[f];
      late   = fq_late[f];
      rest   = fq_rest[f];
      // Rest past the end of the frame before, as a renderer whose next line is
      // not queued yet
      repeat (rest) @(posedge clk);
      for (int y = 0; y < late; y++) begin
        eye_line[e] = y;
        if (!(y == 0 && eye_hold[e].valid && eye_hold[e].frame != 1'(parity) && $urandom % 2 == 0)) begin
          eye_hold[e] <= '{valid: 1'b1, frame: 1'(parity), num: MARK_NUM_W'(f), line: LINE_W'(y)};
          eye_hold_idx[e] <= f;
        end
        delay = $urandom % 400;
        for (int c = 0; c < delay; c++) begin
          @(posedge clk);
          stale_checks++;
          if (line_avail(parity, f, y)) begin
            fail($sformatf("eye %0d frame %0d reported line %0d, which has no path yet", e, f, y));
            break;
          end
        end
        eye_hold[e] <= '{valid: 1'b1, frame: 1'(parity), num: MARK_NUM_W'(f), line: LINE_W'(y + 1)};
        eye_hold_idx[e] <= f;
        if (paths != 0 && e == 0) begin
          late_lines++;
        end
      end
      if (paths == 0 && e == 0) begin
        empty_frames_rendered++;
      end
      for (int y = late; y < lines && paths != 0; y++) begin
        eye_line[e] = y;
        // Now and then keep the hold past the end of the previous frame until line 0
        // is available, as the renderer does after a frame cut by missing lines
        if (!(y == 0 && eye_hold[e].valid && eye_hold[e].frame != 1'(parity) && $urandom % 2 == 0)) begin
          eye_hold[e] <= '{valid: 1'b1, frame: 1'(parity), num: MARK_NUM_W'(f), line: LINE_W'(y)};
          eye_hold_idx[e] <= f;
        end
        while (!line_avail(parity, f, y)) begin
          @(posedge clk);
        end
        // Line 2 is read from the first-lines slot, written with interval 0
        if (mon_lines <= frame_line_base[f] + ((y == 2) ? 1 : y)) begin
          fail($sformatf("eye %0d frame %0d line %0d reported before it was built", e, f, y));
        end
        if (e == 1 && eye_frames[0] < f) begin
          if (y < 3) begin
            reads_ahead_first++;
          end else begin
            reads_ahead_later++;
          end
          // Line 0 read while eye 0 is still before the last interval of the
          // frame before
          if (y == 0 && fq_paths[f-1] != 0
              && eye_line[0] < 4 * ((fq_lines[f-1] + 1) / 4) - 2) begin
            reads_before_last++;
          end
        end
        for (int i = 0; i < words; i++) begin
          int p, ly, li;
          int unsigned c, fl;
          @(posedge clk);
          rd_en[e] <= 1'b1;
          rd_addr[e] <= '{line: LINE_W'(y), index: PWORD_W'(i)};
          @(posedge clk);
          rd_en[e] <= 1'b0;
          @(negedge clk);
          void'($fscanf(lines_fd[e], "%d %h %h %h %h\n", p, ly, li, c, fl));
          if (rd_data[e].cmds != c || rd_data[e].flags != fl || ly != y || li != i) begin
            fail($sformatf(
                 "eye %0d line %0d word %0d read %08x/%08x, expected line %0d word %0d %08x/%08x (frame %0d, other eye's frame %0d, build frame %0d interval %0d busy %0d)",
                 e,
                 y,
                 i,
                 rd_data[e].cmds,
                 rd_data[e].flags,
                 ly,
                 li,
                 c,
                 fl,
                 f,
                 eye_frames[Other],
                 u_dut.build_frame_q,
                 u_dut.int_id_q,
                 u_dut.build_busy_q
                 ));
          end
          if (e == 0) begin
            words_read++;
          end
        end
        delay = ($urandom % 4 == 0) ? $urandom % 600 : 0;
        if (e == 0 && $urandom % 6 == 0) begin
          delay += 200 + $urandom % 2500;
        end
        repeat (delay) @(posedge clk);
      end
      eye_hold[e] <= '{valid: 1'b1, frame: 1'(parity), num: MARK_NUM_W'(f), line: LINE_W'(lines)};
      eye_hold_idx[e] <= f;
      @(posedge clk);
      eye_line[e] = 0;
      f++;
      eye_frames[e] = f;
    end
    end
  end

  // Oldest base the renderer may still need, as a count of rows sent; the driver keeps
  // the ring of sixteen bases from overflowing, as the line-locked schedule does
  function automatic int oldest_needed();
    int ahead;
    if (!frame_first_row.exists(frames_rendered)) begin
      return rows_sent;
    end
    // Lines below the last base of a cut frame copy that base
    ahead = ((render_line + 2) >> 2) - 1;
    if (ahead >= frame_rows[frames_rendered]) begin
      ahead = frame_rows[frames_rendered] - 1;
    end
    return frame_first_row[frames_rendered] + ((ahead > 0) ? ahead : 0);
  endfunction

  // Driver
  initial begin : driver
    int fd, code;
    string op;
    if (!$value$plusargs("dir=%s", dir)) begin
      dir = ".";
    end
    fd = $fopen({dir, "/path_script.txt"}, "r");
    mon_fd = $fopen({dir, "/path_mon.txt"}, "r");
    for (int e = 0; e < EYES; e++) begin
      lines_fd[e] = $fopen({dir, "/path_lines.txt"}, "r");
    end
    if (fd == 0 || mon_fd == 0 || lines_fd[0] == 0 || lines_fd[1] == 0) begin
      $display("FAIL test-csd_path: missing input files in %s", dir);
      $finish;
    end
    for (int f = 0; f < PSETS; f++) begin
      params[f] = '0;
      params[f].width = XW'(W_MAX);
      params[f].height = LINE_W'(H_MAX);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    forever begin
      code = $fscanf(fd, "%s", op);
      if (code != 1 || op == "X") begin
        break;
      end
      if (op == "P") begin
        int p, w, h;
        void'($fscanf(fd, "%d %d %d\n", p, w, h));
        params[p].width  = XW'(w);
        params[p].height = LINE_W'(h);
      end else if (op == "H") begin
        int p, l, w, k, late, rest;
        void'($fscanf(fd, "%d %d %d %d %d %d\n", p, l, w, k, late, rest));
        frame_index++;
        frame_first_row[frame_index] = rows_sent;
        frame_line_base[frame_index] = cum_lines;
        frame_rows[frame_index] = 4 * (l / 16);
        if (k != 0) begin
          cum_lines += l;
          rows_frames.push_back(frame_index);
        end
        fq_parity.push_back(p);
        fq_lines.push_back(l);
        fq_words.push_back(w);
        fq_paths.push_back(k);
        fq_late.push_back(late);
        fq_rest.push_back(rest);
      end else if (op == "E") begin
        int p, s, l;
        void'($fscanf(fd, "%d %d %d\n", p, s, l));
        @(posedge clk);
        eof_valid <= 1'b1;
        eof <= '{frame: 1'(p), pset: PSET_W'(s), lines: LINE_W'(l), bad: 1'b0};
        @(posedge clk);
        eof_valid <= 1'b0;
      end else if (op == "I") begin
        discard = 1'b1;
      end else if (op == "Z") begin
        int n;
        void'($fscanf(fd, "%d\n", n));
        repeat (n) @(posedge clk);
        rst_n <= 1'b0;
        fused_valid <= 1'b0;
        for (int e = 0; e < EYES; e++) begin
          eye_hold[e] <= '0;
        end
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        discard = 1'b0;
        resets++;
      end else if (op == "D") begin
        int n;
        void'($fscanf(fd, "%d\n", n));
        while (frames_rendered < n) begin
          @(posedge clk);
        end
      end else if (op == "W") begin
        // Until the renderer waits on line y of frame n
        int n, y;
        void'($fscanf(fd, "%d %d\n", n, y));
        while (frames_rendered < n || (frames_rendered == n && render_line < y)) begin
          @(posedge clk);
        end
        repeat (50) @(posedge clk);
      end else if (op == "M") begin
        // Until n line paths have been written
        int n;
        void'($fscanf(fd, "%d\n", n));
        while (mon_lines < n) begin
          @(posedge clk);
        end
      end else if (op == "R") begin
        int p, s, j, w, gap, final_row;
        void'($fscanf(fd, "%d %d %d %d %d %d\n", p, s, j, w, gap, final_row));
        // A frame's script may be split around a cut frame held back, so its
        // first base row is only known here
        if (j == 0 && !discard) begin
          path_frames.push_back(rows_frames.pop_front());
          frame_first_row[path_frames[$]] = rows_sent;
          // Frames with bases are 16 lines or more apart, so at most three of
          // them are in flight when a new one starts its bases
          while (path_frames.size() > 3 && frames_rendered <= path_frames[path_frames.size()-4]) begin
            @(posedge clk);
          end
        end
        while (rows_sent >= oldest_needed() + 14) begin
          @(posedge clk);
        end
        // A frame's last row never comes before the renderer has reached the frame
        // with bases before it
        while (final_row != 0 && !discard && path_frames.size() > 1
               && frames_rendered < path_frames[path_frames.size()-2]) begin
          @(posedge clk);
        end
        repeat (gap) @(posedge clk);
        for (int x = 0; x < w; x++) begin
          int unsigned r, f;
          void'($fscanf(fd, "%h %d\n", r, f));
          @(posedge clk);
          fused_valid <= 1'b1;
          fused <= '{
              frame: 1'(p),
              pset: PSET_W'(s),
              row: FROW_W'(j),
              x: XW'(x),
              last: x == w - 1,
              r: XW'(r),
              flag: 1'(f)
          };
        end
        @(posedge clk);
        fused_valid <= 1'b0;
        rows_sent++;
      end else begin
        fail({"unknown script op ", op});
        break;
      end
    end
    repeat (2000) @(posedge clk);
    begin
      int p;
      if ($fscanf(mon_fd, "%d", p) == 1) begin
        fail("line path stream ended early");
      end
    end
    if (overruns != 0) begin
      fail($sformatf("%0d overruns counted", overruns));
    end
    $display(
        "csd_path: %0d line path words, %0d words read per eye, %0d frames, %0d without paths, %0d lines passed late, %0d resets in mid-frame, up to %0d frames in flight",
        mon_seen, words_read, frames_rendered, empty_frames_rendered, late_lines, resets,
        most_in_flight + 1);
    $display(
        "csd_path: eye 1 read %0d lines 0 to 2 and %0d later lines of a frame while eye 0 was in the frame before, %0d line 0 before eye 0 reached the last interval",
        reads_ahead_first, reads_ahead_later, reads_before_last);
    $display("csd_path: %0d cycles with the mark of the frame two past a hold resting past its frame's end",
             marks_two_on);
    // The burst of short frames must have put at least ten frames in flight, and
    // eye 1 must have read from both kinds of slot while eye 0 was a frame behind,
    // and line 0 while eye 0 was still in the interval before the last
    if (errors == 0 && mon_seen > 0 && resets > 0 && empty_frames_rendered > 0 && late_lines > 0
        && stale_checks > 0 && most_in_flight >= 9 && reads_ahead_first > 0
        && reads_ahead_later > 0 && reads_before_last > 0 && marks_two_on > 0) begin
      $display("PASS test-csd_path");
    end else begin
      $display("FAIL test-csd_path");
    end
    $finish;
  end


  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display(
        "ERROR: watchdog after %0d cycles, %0d frames rendered, line %0d, %0d rows sent, %0d line path words",
        WATCHDOG, frames_rendered, render_line, rows_sent, mon_seen);
    $display("dut: build frame %0d interval %0d busy %0d bases %0d head %p avail %p ends %0d",
             u_dut.build_frame_q, u_dut.int_id_q, u_dut.build_busy_q, u_dut.frame_bases,
             u_dut.base_head, avail, u_dut.frame_end_count);
    $display("hold %p built %p finished %p free %0d", hold, u_dut.built_q,
             u_dut.finished_q, u_dut.slot_free);
    $display("build number %0d hold number %0d frame end head %p", u_dut.build_num_q,
             u_dut.hold_num_q, u_dut.frame_end_head);
    $display("FAIL test-csd_path");
    $finish;
  end

endmodule
