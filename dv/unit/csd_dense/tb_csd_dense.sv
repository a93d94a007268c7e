// Unit testbench for csd_dense: scripted sparse rows sent under the free mark, fused
// rows and prior samples compared with the expected streams

module tb_csd_dense;
  import csd_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  csd_params_t     params              [PSETS];
  logic            sof_valid = 1'b0;
  logic [PSET_W-1:0] sof_pset = '0;
  logic            eof_valid = 1'b0;
  csd_frame_end_t  eof = '0;
  logic            sparse_valid = 1'b0;
  csd_sparse_row_t sparse = '0;
  csd_row_mark_t   free_mark;
  logic            fused_valid;
  csd_fused_t      fused;
  logic            prior_valid;
  csd_prior_beat_t prior;
  csd_evt_t        evt;

  always #1 clk = !clk;

  csd_dense u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_all_params           (params),
      .in_all_sof_valid         (sof_valid),
      .in_all_sof_pset          (sof_pset),
      .in_all_eof_valid         (eof_valid),
      .in_all_eof               (eof),
      .lmatch_dense_sparse_valid(sparse_valid),
      .lmatch_dense_sparse      (sparse),
      .dense_lmatch_free        (free_mark),
      .dense_path_fused_valid   (fused_valid),
      .dense_path_fused         (fused),
      .dense_tstore_prior_valid (prior_valid),
      .dense_tstore_prior       (prior),
      .dense_csr_evt            (evt)
  );

  int errors = 0;
  int fused_seen = 0;
  int prior_seen = 0;
  int rows_fused = 0;
  int frames_done = 0;
  int overruns = 0;
  int resets = 0;

  // Latency from the last beat of sparse row min(j + 3, J - 1) to the last fused beat of row j
  longint cycle = 0;
  longint row_done_at[int];
  int frames_sent = 0;
  longint latency_max = 0;
  int latency_width = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end
  int fused_fd;
  logic discard = 1'b0;
  int prior_fd;
  string dir;

  // Rows per frame, for counting finished frames
  int fq_rows[$];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, msg);
    end
  endtask

  // No output between a reset and the first sparse beat after it
  logic quiet = 1'b0;

  // Outputs of a dropped frame are skipped up to the first beat of another frame
  int drop_tag = -1;
  logic drop_fused = 1'b0;
  logic drop_prior = 1'b0;
  int dropped_beats = 0;
  int drops = 0;

  always @(posedge clk) begin
    if (rst_n && quiet && (fused_valid || prior_valid)) begin
      fail("output after reset before any sparse beat");
    end
    if (drop_fused && fused_valid && int'({fused.pset, fused.frame}) != drop_tag) begin
      drop_fused = 1'b0;
    end
    if (drop_prior && prior_valid && int'({prior.pset, prior.frame}) != drop_tag) begin
      drop_prior = 1'b0;
    end
    if (rst_n && fused_valid && drop_fused) begin
      dropped_beats++;
    end else if (rst_n && fused_valid && !discard) begin
      int p, j, x, l, r, f;
      if ($fscanf(fused_fd, "%d %h %h %d %h %d\n", p, j, x, l, r, f) != 6) begin
        fail("fused beat past the expected stream");
      end else if (fused.frame != 1'(p) || fused.pset != PSET_W'(p >> 1) || fused.row != FROW_W'(j) || fused.x != XW'(x) || fused.last != 1'(l)
                   || fused.r != XW'(r) || fused.flag != 1'(f)) begin
        fail($sformatf(
             "fused frame %0d row %0d x %0d last %0d r %0d flag %0d, expected %0d %0d %0d %0d %0d %0d",
             fused.frame,
             fused.row,
             fused.x,
             fused.last,
             fused.r,
             fused.flag,
             p,
             j,
             x,
             l,
             r,
             f
             ));
      end
      fused_seen++;
      if (fused.last && fq_rows.size() > 0) begin
        int need;
        need = (int'(fused.row) + 3 < fq_rows[0]) ? int'(fused.row) + 3 : fq_rows[0] - 1;
        if (row_done_at.exists(
                frames_done * 1000 + need
            ) && cycle - row_done_at[frames_done*1000+need] > latency_max) begin
          latency_max   = cycle - row_done_at[frames_done*1000+need];
          latency_width = int'(fused.x) + 1;
        end
      end
      if (fused.last) begin
        rows_fused++;
        if (fq_rows.size() > 0 && rows_fused == fq_rows[0]) begin
          void'(fq_rows.pop_front());
          rows_fused = 0;
          frames_done++;
        end
      end
    end
    if (rst_n && prior_valid && drop_prior) begin
      dropped_beats++;
    end else if (rst_n && prior_valid && !discard) begin
      int p, j, b, l, lv, ld, rv, rd;
      if ($fscanf(prior_fd, "%d %h %h %d %d %h %d %h\n", p, j, b, l, lv, ld, rv, rd) != 8) begin
        fail("prior beat past the expected stream");
      end else if (prior.frame != 1'(p) || prior.pset != PSET_W'(p >> 1) || prior.row != FROW_W'(j) || prior.col != FB_W'(b) || prior.last != 1'(l)
                   || prior.none || prior.lr.valid != 1'(lv) || prior.lr.d != D_W'(ld)
                   || prior.rl.valid != 1'(rv) || prior.rl.d != D_W'(rd)) begin
        fail($sformatf(
             "prior frame %0d row %0d col %0d: %0d/%0d %0d/%0d, expected %0d/%0d %0d/%0d",
             prior.frame,
             prior.row,
             prior.col,
             prior.lr.valid,
             prior.lr.d,
             prior.rl.valid,
             prior.rl.d,
             lv,
             ld,
             rv,
             rd
             ));
      end
      prior_seen++;
    end
    if (rst_n && evt.overrun) begin
      overruns++;
    end
  end

  // Free mark: not valid between frames, and never moves back within a frame
  csd_row_mark_t mark_q = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      if (!free_mark.valid && free_mark.row != FROW_W'(2)) begin
        fail($sformatf("free mark between frames at row %0d", free_mark.row));
      end
      if (mark_q.valid && free_mark.valid && free_mark.frame == mark_q.frame
          && free_mark.row < mark_q.row) begin
        fail($sformatf("free mark moved back from %0d to %0d", mark_q.row, free_mark.row));
      end
      if (mark_q.valid && free_mark.valid && free_mark.frame != mark_q.frame) begin
        fail("free mark went to another frame without leaving the one before");
      end
      mark_q <= free_mark;
    end
  end

  // Driver
  initial begin : driver
    int fd, code, frame_rows_sent;
    string op;
    if (!$value$plusargs("dir=%s", dir)) begin
      dir = ".";
    end
    fd = $fopen({dir, "/dense_script.txt"}, "r");
    fused_fd = $fopen({dir, "/dense_fused.txt"}, "r");
    prior_fd = $fopen({dir, "/dense_prior.txt"}, "r");
    if (fd == 0 || fused_fd == 0 || prior_fd == 0) begin
      $display("FAIL test-csd_dense: missing input files in %s", dir);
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
        int s, w, h, o;
        void'($fscanf(fd, "%d %d %d %d\n", s, w, h, o));
        params[s].width  = XW'(w);
        params[s].height = LINE_W'(h);
        params[s].offset = OFFSET_W'(o);
      end else if (op == "F") begin
        int p, s, r;
        void'($fscanf(fd, "%d %d %d\n", p, s, r));
        @(posedge clk);
        sof_valid <= 1'b1;
        sof_pset  <= PSET_W'(s);
        @(posedge clk);
        sof_valid <= 1'b0;
        if (r > 0) begin
          fq_rows.push_back(r);
          frames_sent++;
        end
      end else if (op == "E") begin
        int p, s, l;
        void'($fscanf(fd, "%d %d %d\n", p, s, l));
        @(posedge clk);
        eof_valid <= 1'b1;
        eof <= '{frame: 1'(p), pset: PSET_W'(s), lines: LINE_W'(l), bad: 1'b0};
        @(posedge clk);
        eof_valid <= 1'b0;
      end else if (op == "K") begin
        // The next start of frame takes this frame's slot
        void'($fscanf(fd, "%d\n", drop_tag));
        drop_fused = 1'b1;
        drop_prior = 1'b1;
        drops++;
      end else if (op == "W") begin
        int n;
        void'($fscanf(fd, "%d\n", n));
        repeat (n) @(posedge clk);
      end else if (op == "I") begin
        discard = 1'b1;
      end else if (op == "Z") begin
        int n;
        void'($fscanf(fd, "%d\n", n));
        repeat (n) @(posedge clk);
        rst_n <= 1'b0;
        sparse_valid <= 1'b0;
        repeat (8) @(posedge clk);
        rows_fused = 0;
        rst_n <= 1'b1;
        quiet = 1'b1;
        @(posedge clk);
        discard = 1'b0;
        resets++;
      end else if (op == "D") begin
        int n;
        void'($fscanf(fd, "%d\n", n));
        while (frames_done < n) begin
          @(posedge clk);
        end
      end else if (op == "S") begin
        int p, s, j, cols, gap, done_before;
        void'($fscanf(fd, "%d %d %d %d %d\n", p, s, j, cols, gap));
        // Row 0 of a frame waits for the mark between frames, as in csd_lmatch.
        // Row j + 4 is held back until fused row j is out, so a look-ahead past
        // three rows would stall the test.
        done_before = frames_done;
        while (!(j == 0 ? !free_mark.valid
                 : (free_mark.valid && free_mark.frame == 1'(p) && FROW_W'(j) < free_mark.row))
               || (j >= 4 && frames_done == done_before && rows_fused < j - 3 && fq_rows.size() > 0
                   && fq_rows[0] != 0)) begin
          @(posedge clk);
        end
        repeat (gap) @(posedge clk);
        for (int c = 0; c < cols; c++) begin
          int lk, ld, rk, rd;
          void'($fscanf(fd, "%d %h %d %h\n", lk, ld, rk, rd));
          @(posedge clk);
          quiet = 1'b0;
          sparse_valid <= 1'b1;
          sparse <= '{
              frame: 1'(p),
              pset: PSET_W'(s),
              row: FROW_W'(j),
              col: FB_W'(c),
              last: c == cols - 1,
              lr: '{kept: 1'(lk), d: D_W'(ld)},
              rl: '{kept: 1'(rk), d: D_W'(rd)}
          };
          if ($urandom % 8 == 0) begin
            @(posedge clk);
            sparse_valid <= 1'b0;
          end
        end
        @(posedge clk);
        sparse_valid <= 1'b0;
        if (!discard) begin
          row_done_at[(frames_sent-1)*1000+j] = cycle;
        end
      end else begin
        fail({"unknown script op ", op});
        break;
      end
    end
    repeat (500) @(posedge clk);
    begin
      int p;
      if ($fscanf(fused_fd, "%d", p) == 1) begin
        fail("fused stream ended early");
      end
      if ($fscanf(prior_fd, "%d", p) == 1) begin
        fail("prior stream ended early");
      end
    end
    if (overruns != 0) begin
      fail($sformatf("%0d overruns counted", overruns));
    end
    $display("csd_dense: %0d fused beats, %0d prior beats, %0d frames, %0d resets",
             fused_seen, prior_seen, frames_done, resets);
    $display("csd_dense: %0d frames dropped for their slot, %0d of their beats skipped", drops,
             dropped_beats);
    $display(
        "csd_dense: longest latency from the last needed sparse beat to the last fused beat %0d cycles (W = %0d)",
        latency_max, latency_width);
    if (errors == 0 && fused_seen > 0 && resets > 0 && drops > 0) begin
      $display("PASS test-csd_dense");
    end else begin
      $display("FAIL test-csd_dense");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR: watchdog after %0d cycles, %0d frames done, %0d fused beats, mark %p",
             WATCHDOG, frames_done, fused_seen, free_mark);
    $display("FAIL test-csd_dense");
    $finish;
  end

endmodule
