// Unit testbench for csd_interest
//
// Random decimated frames go in as lbuf columns. The expected peak rows, events
// and mask decisions come from the operator, peak, cleanup and mask rules of the
// design specification, modelled here directly on the image.



module tb_csd_interest;
  import csd_pkg::*;

  localparam int WD_MAX = W_MAX / 2;
  localparam int WATCHDOG = 4_000_000;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  csd_params_t    csr_all_params          [PSETS];
  logic           in_all_sof_valid = 1'b0;
  logic [PSET_W-1:0] in_all_sof_pset = '0;
  logic           in_all_eof_valid = 1'b0;
  csd_frame_end_t in_all_eof = '0;
  logic           col_valid = 1'b0;
  csd_dcol_t      col = '0;
  logic           peak_valid;
  csd_peak_t      peak;
  logic           mask_on;
  csd_evt_t       evt;

  always #5 clk = !clk;

  csd_interest dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .csr_all_params            (csr_all_params),
      .in_all_sof_valid          (in_all_sof_valid),
      .in_all_sof_pset           (in_all_sof_pset),
      .in_all_eof_valid          (in_all_eof_valid),
      .in_all_eof                (in_all_eof),
      .lbuf_interest_col_valid   (col_valid),
      .lbuf_interest_col         (col),
      .interest_gmatch_peak_valid(peak_valid),
      .interest_gmatch_peak      (peak),
      .interest_csr_mask_on      (mask_on),
      .interest_csr_evt          (evt)
  );

  // Image under test, and the model state carried between frames
  int img[H_MAX][WD_MAX];
  int cur_w, cur_wd, cur_lines, cur_thresh, cur_parity, cur_pset;
  int prev_count;     // -1: no previous frame since reset
  int errors = 0;
  int beats_seen = 0;
  int textured_seen = 0;
  int mask_frames_on = 0;
  int mask_frames_off = 0;
  int tie_blocks = 0;
  int flips_up = 0;
  int flips_down = 0;
  int lonely_blocks = 0;
  int tight_lines = 0;
  int parked_columns = 0;
  csd_peak_t expect_q[$];
  bit        expect_textured_q[$];

  function automatic int clampi(int v, int lo, int hi);
    return (v < lo) ? lo : ((v > hi) ? hi : v);
  endfunction

  function automatic int pix(int x, int y);
    return img[y][clampi(x, 0, cur_wd-1)];
  endfunction

  function automatic int absi(int v);
    return (v < 0) ? -v : v;
  endfunction

  // I(x, y) as written in the specification
  function automatic int interest(int x, int y);
    int hs = 0, vs = 0, d1 = 0, d2 = 0, best;
    for (int i = -2; i <= 1; i++) begin
      hs += absi(pix(x + i, y) - pix(x + i + 1, y));
      vs += absi(pix(x, y + i) - pix(x, y + i + 1));
      d1 += absi(pix(x + i, y + i) - pix(x + i + 1, y + i + 1));
      d2 += absi(pix(x + i, y - i) - pix(x + i + 1, y - i - 1));
    end
    best = hs;
    if (vs > best) best = vs;
    if (d1 > best) best = d1;
    if (d2 > best) best = d2;
    return best;
  endfunction

  // Expected beats of one frame; returns the cleaned textured count
  function automatic int model_frame(bit frame_mask_on);
    int nb = cur_w / 32;
    int g_rows = cur_lines / 16;
    int peak_val[BROWS_MAX][GBLOCKS_MAX];
    int peak_row[BROWS_MAX][GBLOCKS_MAX];
    int peak_col[BROWS_MAX][GBLOCKS_MAX];
    bit raw[BROWS_MAX][GBLOCKS_MAX];
    int count = 0;
    for (int g = 0; g < g_rows; g++) begin
      for (int b = 0; b < nb; b++) begin
        int ties = 0;
        peak_val[g][b] = -1;
        for (int r = 4; r <= 12; r++) begin
          for (int c = 0; c < 16; c++) begin
            int v = interest(16 * b + c, 16 * g + r);
            if (v > peak_val[g][b]) begin
              peak_val[g][b] = v;
              peak_row[g][b] = r;
              peak_col[g][b] = c;
              ties = 0;
            end else if (v == peak_val[g][b]) begin
              ties++;
            end
          end
        end
        if (ties > 0) tie_blocks++;
        raw[g][b] = peak_val[g][b] >= cur_thresh;
      end
    end
    for (int g = 0; g < g_rows; g++) begin
      for (int b = 0; b < nb; b++) begin
        int n = 0, t = 0;
        bit cls;
        csd_peak_t e;
        for (int dg = -1; dg <= 0; dg++) begin
          for (int db = -1; db <= 1; db++) begin
            if ((dg == 0 && db == 0) || g + dg < 0 || b + db < 0 || b + db >= nb) continue;
            n++;
            t += raw[g+dg][b+db];
          end
        end
        cls = raw[g][b];
        if (n == 0) lonely_blocks++;
        if (n > 0 && cls && t == 0) begin
          cls = 1'b0;
          flips_down++;
        end else if (n > 0 && !cls && t == n) begin
          cls = 1'b1;
          flips_up++;
        end
        count += cls;
        e = '0;
        e.frame = 1'(cur_parity);
        e.pset = PSET_W'(cur_pset);
        e.brow = BROW_W'(g);
        e.block = GB_W'(b);
        e.last = (b == nb - 1);
        e.search = cls || !frame_mask_on;
        e.row = 4'(peak_row[g][b]);
        e.col = 4'(peak_col[g][b]);
        expect_q.push_back(e);
        expect_textured_q.push_back(cls);
      end
    end
    return count;
  endfunction

  // Image styles: smooth ramps with a random set of textured blocks, two-level
  // images full of ties, flat frames and full noise
  function automatic void make_image(int style);
    bit textured_block[BROWS_MAX][GBLOCKS_MAX];
    int amplitude = $urandom_range(8, 60);
    for (int g = 0; g < BROWS_MAX; g++) begin
      for (int b = 0; b < GBLOCKS_MAX; b++) begin
        textured_block[g][b] = $urandom_range(0, 99) < 35;
      end
    end
    for (int y = 0; y < cur_lines; y++) begin
      for (int x = 0; x < cur_wd; x++) begin
        case (style)
          0: begin
            img[y][x] = (x + y) / 2;
            if (textured_block[y/16][x/16] && x % 16 >= 3 && x % 16 <= 12)
              img[y][x] += $urandom_range(0, amplitude);
          end
          1: img[y][x] = ($urandom_range(0, 7) == 0) ? 200 : 40;
          2: img[y][x] = 77;
          default: img[y][x] = $urandom_range(0, 255);
        endcase
      end
    end
  endfunction

  task automatic send_column(int x, int y);
    col_valid = 1'b1;
    col.frame = 1'(cur_parity);
    col.pset = PSET_W'(cur_pset);
    col.line = LINE_W'(y);
    col.x = DXW'(x);
    col.eol = (x == cur_wd - 1);
    for (int r = 0; r < 5; r++) begin
      col.luma[r] = LUMA_W'(img[(y-4+r<0)?0 : y-4+r][x]);
    end
    @(negedge clk);
    col_valid = 1'b0;
  endtask

  task automatic check_mask(bit frame_mask_on);
    if (mask_on !== frame_mask_on) begin
      $display("ERROR mask_on %0d, expected %0d (frame parity %0d, slot %0d)", mask_on,
               frame_mask_on, cur_parity, cur_pset);
      $display("  previous count %0d, limits %0d to %0d", prev_count,
               csr_all_params[cur_pset].mask_min, csr_all_params[cur_pset].mask_max);
      errors++;
    end
  endtask

  // One frame: sof, lines of columns, eof
  // Each frame takes a slot other than the previous frame's, and one that its parity
  // alone would not give, so a lookup by parity reads another frame's set. A tight
  // frame starts two cycles after the eof of the one before, as after a frame closed
  // early, and its lines follow each other with at most two idle cycles.
  task automatic run_frame(int w, int height, int lines, int thresh, int style, int min_sel,
                           bit tight = 1'b0);
    bit frame_mask_on;
    int count;
    cur_pset = (cur_pset + 1 + 2 * $urandom_range(0, 1)) % PSETS;
    cur_w = w;
    cur_wd = w / 2;
    cur_lines = lines;
    cur_thresh = thresh;
    make_image(style);
    frame_mask_on = 1'b0;
    // Mask limits around the previous count, so both decisions occur
    csr_all_params[cur_pset].width = XW'(w);
    csr_all_params[cur_pset].height = LINE_W'(height);
    csr_all_params[cur_pset].tex_thresh = INT_W'(thresh);
    if (min_sel == 0 && prev_count >= 0) begin
      csr_all_params[cur_pset].mask_min = CNT_W'(prev_count);
      csr_all_params[cur_pset].mask_max = CNT_W'(prev_count + 3);
    end else if (min_sel == 1 && prev_count >= 0) begin
      csr_all_params[cur_pset].mask_min = CNT_W'(prev_count + 1);
      csr_all_params[cur_pset].mask_max = CNT_W'(prev_count + 100);
    end else if (min_sel == 3 && prev_count >= 0) begin
      csr_all_params[cur_pset].mask_min = CNT_W'(clampi(prev_count - 2, 0, 65535));
      csr_all_params[cur_pset].mask_max = CNT_W'(prev_count);
    end else if (min_sel == 4 && prev_count >= 1) begin
      csr_all_params[cur_pset].mask_min = '0;
      csr_all_params[cur_pset].mask_max = CNT_W'(prev_count - 1);
    end else begin
      csr_all_params[cur_pset].mask_min = '0;
      csr_all_params[cur_pset].mask_max = 16'hFFFF;
    end
    frame_mask_on = (prev_count >= 0) && (prev_count >= int'(csr_all_params[cur_pset].mask_min))
        && (prev_count <= int'(csr_all_params[cur_pset].mask_max));
    if (frame_mask_on) mask_frames_on++;
    else mask_frames_off++;
    count = model_frame(frame_mask_on);

    in_all_sof_valid = 1'b1;
    in_all_sof_pset = PSET_W'(cur_pset);
    @(negedge clk);
    in_all_sof_valid = 1'b0;
    for (int y = 0; y < lines; y++) begin
      // One line in four follows the last with at most two idle cycles, as after a
      // line completed with black, so its first columns meet the right-edge flush
      int gap = ($urandom_range(0, 3) == 0 || tight) ? $urandom_range(0, 2) :
          $urandom_range(3, 40);
      if (gap < 3) tight_lines++;
      // The previous frame's last block-row can still be out at the start, so the
      // decision is read after the first line
      if (y == 1) check_mask(frame_mask_on);
      for (int x = 0; x < cur_wd; x++) begin
        send_column(x, y);
        if (x == cur_wd - 1) break;
        // Mostly one column per two cycles as the line buffers send them
        if ($urandom_range(0, 3) != 0) @(negedge clk);
        if ($urandom_range(0, 15) == 0) repeat ($urandom_range(1, 6)) @(negedge clk);
      end
      repeat (gap) @(negedge clk);
    end
    if (lines == 1) check_mask(frame_mask_on);
    in_all_eof_valid = 1'b1;
    in_all_eof.frame = 1'(cur_parity);
    in_all_eof.pset = PSET_W'(cur_pset);
    in_all_eof.lines = LINE_W'(lines);
    in_all_eof.bad   = 1'b0;
    @(negedge clk);
    in_all_eof_valid = 1'b0;
    repeat (tight ? 2 : $urandom_range(2, 60)) @(negedge clk);
    prev_count = count;
    cur_parity = cur_parity ^ 1;
  endtask

  // Monitor
  always @(negedge clk) begin
    if (rst_n) begin
      if (evt.textured && evt.pset !== peak.pset) begin
        $display("ERROR textured event of slot %0d with a peak of slot %0d", evt.pset, peak.pset);
        errors++;
      end
      if (evt.textured && !peak_valid) begin
        $display("ERROR textured event without a peak beat");
        errors++;
      end
      if (peak_valid) begin
        beats_seen++;
        textured_seen += evt.textured;
        if (expect_q.size() == 0) begin
          $display("ERROR unexpected peak beat brow %0d block %0d", peak.brow, peak.block);
          errors++;
        end else begin
          csd_peak_t e;
          bit e_textured;
          e = expect_q.pop_front();
          e_textured = expect_textured_q.pop_front();
          if (peak !== e || evt.textured !== e_textured) begin
            $display("ERROR peak beat, frame %0d brow %0d block %0d", e.frame, e.brow, e.block);
            $display("  got      last %0d tex %0d search %0d row %0d col %0d", peak.last,
                     evt.textured, peak.search, peak.row, peak.col);
            $display("  expected last %0d tex %0d search %0d row %0d col %0d", e.last,
                     e_textured, e.search, e.row, e.col);
            if (peak.frame !== e.frame || peak.brow !== e.brow || peak.block !== e.block)
              $display("  got frame %0d brow %0d block %0d", peak.frame, peak.brow, peak.block);
            errors++;
          end
        end
      end
    end
  end

  int cycles = 0;
  always @(posedge clk) begin
    cycles++;
    if (rst_n && dut.op_park) parked_columns++;
    if (cycles > WATCHDOG) begin
      $display("ERROR cycle watchdog expired");
      $display("FAIL csd_interest");
      $finish;
    end
  end

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    prev_count = -1;
    cur_parity = 0;
    cur_pset = 0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < PSETS; p++) begin
      csr_all_params[p] = '0;
      csr_all_params[p].width = XW'(W_MAX);
      csr_all_params[p].height = LINE_W'(H_MAX);
      csr_all_params[p].tex_thresh = TEX_THRESH_RESET;
    end
    apply_reset();

    // Full frames, all image styles, both mask decisions
    run_frame(W_MAX, H_MAX, H_MAX, 32, 0, 0);
    run_frame(W_MAX, H_MAX, H_MAX, 60, 1, 0);
    run_frame(W_MAX, H_MAX, H_MAX, 32, 0, 1);
    run_frame(W_MAX, H_MAX, H_MAX, 120, 0, 3);
    run_frame(W_MAX, H_MAX, H_MAX, 50, 0, 4);
    run_frame(W_MAX, H_MAX, H_MAX, 200, 3, 0);
    run_frame(W_MAX / 2, 64, 64, 40, 0, 2);
    run_frame(64, 48, 48, 1, 2, 0);
    // One block per block-row: the first block-row has no neighbour at all
    run_frame(32, 64, 64, 20, 3, 0);
    run_frame(32, 64, 64, 20, 2, 0);
    run_frame(W_MAX, H_MAX, H_MAX, 0, 2, 0);
    // Truncated frames: only complete block-rows come out
    run_frame(W_MAX, H_MAX, 40, 30, 0, 0);
    run_frame(W_MAX, H_MAX, 15, 30, 3, 0);
    run_frame(W_MAX, H_MAX, 47, 30, 1, 1);
    // Frames closed early in a row, one-line frames among them, each starting right
    // after the one before, then a whole frame
    run_frame(W_MAX, H_MAX, 32, 30, 0, 0, 1'b1);
    run_frame(W_MAX, H_MAX, 1, 30, 0, 1, 1'b1);
    run_frame(W_MAX / 2, H_MAX, 17, 40, 0, 3, 1'b1);
    run_frame(W_MAX, H_MAX, 1, 30, 3, 0, 1'b1);
    run_frame(W_MAX, H_MAX, 1, 30, 3, 0, 1'b1);
    run_frame(64, H_MAX, 16, 20, 0, 0, 1'b1);
    run_frame(W_MAX, H_MAX, 3, 30, 1, 2, 1'b1);
    run_frame(96, H_MAX, 20, 60, 0, 0, 1'b1);
    run_frame(W_MAX, H_MAX, H_MAX, 32, 0, 0, 1'b1);
    // Reset between frames: the first frame after it has its mask off
    repeat (200) @(negedge clk);
    apply_reset();
    run_frame(W_MAX, H_MAX, 64, 32, 0, 0);
    run_frame(W_MAX, H_MAX, 64, 32, 0, 0);
    for (int i = 0; i < 6; i++) begin
      run_frame(32 * $urandom_range(1, W_MAX / 32), H_MAX, 16 * $urandom_range(1, H_MAX / 16),
                $urandom_range(0, 400), $urandom_range(0, 3), $urandom_range(0, 4));
    end
    repeat (200) @(negedge clk);

    if (expect_q.size() != 0) begin
      $display("ERROR %0d expected peak beats never came", expect_q.size());
      errors++;
    end
    if (mask_frames_on == 0 || mask_frames_off == 0 || tie_blocks == 0 || textured_seen == 0
        || textured_seen == beats_seen || flips_up == 0 || flips_down == 0
        || lonely_blocks == 0 || tight_lines == 0 || parked_columns == 0) begin
      $display("ERROR stimulus too narrow");
      errors++;
    end
    $display("csd_interest: %0d beats, %0d textured, %0d blocks with ties, cleanup %0d up %0d down",
             beats_seen, textured_seen, tie_blocks, flips_up, flips_down);
    $display("csd_interest: %0d blocks without neighbours, %0d lines right after the one before",
             lonely_blocks, tight_lines);
    $display("csd_interest: %0d columns parked during the right-edge flush", parked_columns);
    $display("csd_interest: mask on in %0d frames, off in %0d", mask_frames_on, mask_frames_off);
    if (errors == 0) $display("PASS csd_interest");
    else $display("FAIL csd_interest");
    $finish;
  end

endmodule
