// Unit testbench for csd_lbuf
//
// Random camera lines are written while random readers hit every read port. A
// reference array of every line written gives the expected tiles, words and
// interest columns, and the expected grants follow the port rules of the design
// specification. Phases with frozen holds and a stalled renderer check overrun
// counting and the metadata FIFO. Each fixed stretch of lines has a reader ask,
// against the rule, for the line being written, which must lose every meeting
// with the writer, and one stretch has the decimated tile port asked every cycle,
// so that every decimated word waits in the write buffer until it is due.
// LUMA_ONLY runs the luma-only ring of the depth build, with no renderer word reads.

module tb_csd_lbuf #(
    parameter bit LUMA_ONLY = 1'b0
);
  import csd_pkg::*;

  localparam int REF_LINES = 1024;
  localparam int LINES_TOTAL = 270;
  localparam int WATCHDOG = 2_000_000;
  localparam int W = W_MAX;
  localparam int META_CAP = META_DEPTH;
  localparam int RING = LUMA_ONLY ? LUMA_LINES : YC_LINES;
  // Oldest line that a luma tile or a word may read, behind the newest announced
  localparam int LM_SPAN = RING - 8;
  localparam int SY_SPAN = YC_LINES - 8;
  // Cycles a decimated word may wait in the write buffer before it takes its bank
  localparam int DEC_WAIT_MAX = 2 * WORD_PIX - 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT ports
  csd_params_t                          csr_all_params            [PSETS];
  logic                                 in_lbuf_pix_valid = 1'b0;
  csd_pix_pair_t                        in_lbuf_pix = '0;
  logic                                 in_lbuf_line_valid = 1'b0;
  csd_line_meta_t                       in_lbuf_line = '0;
  logic                                 in_all_sof_valid = 1'b0;
  logic                                 in_all_sof_frame = 1'b0;
  logic                                 lbuf_all_line_valid;
  csd_line_seq_t                        lbuf_all_line;
  logic                                 col_valid;
  csd_dcol_t                            col;
  logic                                 gm_req = 1'b0;
  csd_dtile_addr_t                      gm_addr = '0;
  logic                                 gm_gnt;
  logic                                 gm_rvalid;
  csd_dtile_t                           gm_tile;
  csd_hold_t                            gm_hold = '0;
  logic                                 lm_req = 1'b0;
  csd_ltile_addr_t                      lm_addr = '0;
  logic                                 lm_gnt;
  logic                                 lm_rvalid;
  csd_ltile_t                           lm_tile;
  csd_hold_t                            lm_hold = '0;
  logic            [EYES-1:0][CAMS-1:0] sy_req = '0;
  csd_ycrd_addr_t  [EYES-1:0][CAMS-1:0] sy_addr = '0;
  logic            [EYES-1:0][CAMS-1:0] sy_gnt;
  logic            [EYES-1:0][CAMS-1:0] sy_rvalid;
  csd_ycword_t     [EYES-1:0][CAMS-1:0] sy_data;
  logic            [EYES-1:0][CAMS-1:0] sy_miss;
  csd_hold_t                            sy_hold = '0;
  logic                                 meta_valid;
  csd_line_meta_t                       meta_head;
  logic                                 meta_pop = 1'b0;
  csd_evt_t                             evt;

  csd_lbuf #(
      .LUMA_ONLY(LUMA_ONLY)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_all_params         (csr_all_params),
      .in_lbuf_pix_valid      (in_lbuf_pix_valid),
      .in_lbuf_pix            (in_lbuf_pix),
      .in_lbuf_line_valid     (in_lbuf_line_valid),
      .in_lbuf_line           (in_lbuf_line),
      .in_all_sof_valid       (in_all_sof_valid),
      .in_all_sof_frame       (in_all_sof_frame),
      .lbuf_all_line_valid    (lbuf_all_line_valid),
      .lbuf_all_line          (lbuf_all_line),
      .lbuf_interest_col_valid(col_valid),
      .lbuf_interest_col      (col),
      .gmatch_lbuf_tile_req   (gm_req),
      .gmatch_lbuf_tile_addr  (gm_addr),
      .lbuf_gmatch_tile_gnt   (gm_gnt),
      .lbuf_gmatch_tile_rvalid(gm_rvalid),
      .lbuf_gmatch_tile       (gm_tile),
      .gmatch_lbuf_hold       (gm_hold),
      .lmatch_lbuf_tile_req   (lm_req),
      .lmatch_lbuf_tile_addr  (lm_addr),
      .lbuf_lmatch_tile_gnt   (lm_gnt),
      .lbuf_lmatch_tile_rvalid(lm_rvalid),
      .lbuf_lmatch_tile       (lm_tile),
      .lmatch_lbuf_hold       (lm_hold),
      .synth_lbuf_rd_req      (sy_req),
      .synth_lbuf_rd_addr     (sy_addr),
      .lbuf_synth_rd_gnt      (sy_gnt),
      .lbuf_synth_rd_rvalid   (sy_rvalid),
      .lbuf_synth_rd_data     (sy_data),
      .lbuf_synth_rd_miss     (sy_miss),
      .synth_lbuf_hold        (sy_hold),
      .lbuf_synth_meta_valid  (meta_valid),
      .lbuf_synth_meta        (meta_head),
      .synth_lbuf_meta_pop    (meta_pop),
      .lbuf_csr_evt           (evt)
  );

  // Banks of the Y/C ring: one per line, or a few shared by the lines of the ring
  int yc_banks = $bits(dut.yc_ram_want) / CAMS;

  // Reference of every line written, by sequence number
  int yc_ref[CAMS][REF_LINES][W_MAX];
  int dec_ref[CAMS][REF_LINES][W_MAX/2];
  int frame_line0_seq;

  int errors = 0;
  int cycle = 0;
  int lines_written = 0;  // lines whose pixels have started
  int newest = -1;  // newest line announced by lbuf_all_line

  // Overrun model
  bit bad_frame[2];
  int overruns_expected = 0;
  int overruns_seen = 0;
  bit over_frame_q[$];

  // Expected announcements, columns and metadata FIFO
  csd_line_meta_t sent_meta_q[$];
  csd_dcol_t col_exp_q[$];
  csd_line_meta_t fifo_model[$];
  int drops = 0;
  bit pop_stall = 1'b0;

  // Coverage of the port rules
  int gm_grants = 0, lm_grants = 0, sy_grants = 0;
  int lm_waits = 0, eye_meetings = 0, wild_denials = 0, wild_cycles = 0, gm_wild_denials = 0;
  int lm_wild_denials = 0;
  int stale_reads = 0;
  int gm_busy_denials = 0, gm_forced = 0, gm_stale_denials = 0;
  int sy_write_waits = 0;

  // Decimated write buffer: the word waiting for its bank, by slot
  bit dec_pend = 1'b0;
  int dec_pend_slot = 0;
  int dec_pend_wait = 0;
  int cols_seen = 0, metas_popped = 0;

  function automatic int ref_slot(int seq);
    return seq % REF_LINES;
  endfunction

  // Overrun of one held line at the start of line l
  function automatic bit held_over(csd_hold_t hold, int l, int lines);
    int distance;
    if (!hold.valid) return 1'b0;
    distance = (l - int'(hold.seq)) & 16'hFFFF;
    return distance < 32768 && distance >= lines;
  endfunction

  // Holds for each phase; a frozen hold makes the writer overrun its reader
  function automatic int clamp0(int v);
    return (v < 0) ? 0 : v;
  endfunction

  task automatic set_holds(int l);
    lm_hold = '{valid: 1'b1, seq: LSEQ_W'(clamp0(newest - LM_SPAN))};
    sy_hold = '{valid: 1'b1, seq: LSEQ_W'(clamp0(newest - SY_SPAN))};
    gm_hold = '{valid: 1'b1, seq: LSEQ_W'(clamp0(newest - 28))};
    // Each frozen hold crosses its ring length one line after it is set, so the
    // first line starting at distance ring - 1 must not count and the next must
    if (l >= 100 && l < 109) lm_hold.seq = LSEQ_W'(101 - RING + 1);
    if (l >= 120 && l < 129) gm_hold.seq = LSEQ_W'(121 - DEC_LINES + 1);
    if (l >= 140 && l < 149) sy_hold.seq = LSEQ_W'(141 - YC_LINES + 1);
    if (l >= 150 && l < 159) begin
      lm_hold.seq   = LSEQ_W'(newest + 5);
      gm_hold.seq   = LSEQ_W'(newest + 9);
      sy_hold.valid = 1'b0;
      sy_hold.seq   = 16'd0;
    end
  endtask

  // Writer
  task automatic drive_line(int frame, int line, bit first, bit last);
    int seq = lines_written;
    csd_line_meta_t meta;
    if (first) begin
      in_all_sof_valid = 1'b1;
      in_all_sof_frame = 1'(frame);
      bad_frame[frame] = 1'b0;
      frame_line0_seq  = seq;
      @(negedge clk);
      in_all_sof_valid = 1'b0;
    end
    lines_written++;
    for (int x = 0; x < W; x++) begin
      int yl = $urandom_range(0, 1023), cl = $urandom_range(0, 1023);
      int yr = $urandom_range(0, 1023), cr = $urandom_range(0, 1023);
      if (x == 0) begin
        // The DUT samples the holds one cycle after the first pixel. The renderer's
        // overrun marks the metadata only in the depth build, because each eye marks
        // its own stream.
        bit lm_over = held_over(lm_hold, seq, RING);
        bit sy_over = held_over(sy_hold, seq, YC_LINES);
        bit gm_over = held_over(gm_hold, seq, DEC_LINES);
        if (lm_over || sy_over || gm_over) begin
          overruns_expected++;
          over_frame_q.push_back(1'(frame));
          if (lm_over || gm_over || (LUMA_ONLY && sy_over)) bad_frame[frame] = 1'b1;
        end
      end
      if (x == W / 2) set_holds(seq);
      yc_ref[0][ref_slot(seq)][x] = (cl << 10) | yl;
      yc_ref[1][ref_slot(seq)][x] = (cr << 10) | yr;
      in_lbuf_pix_valid = 1'b1;
      in_lbuf_pix.frame = 1'(frame);
      in_lbuf_pix.line = LINE_W'(line);
      in_lbuf_pix.x = XW'(x);
      in_lbuf_pix.eol = (x == W - 1);
      in_lbuf_pix.left = '{c: PIX_W'(cl), y: PIX_W'(yl)};
      in_lbuf_pix.right = '{c: PIX_W'(cr), y: PIX_W'(yr)};
      if (x % 2 == 1) begin
        csd_dcol_t c;
        for (int cam = 0; cam < CAMS; cam++) begin
          int a = (yc_ref[cam][ref_slot(seq)][x-1] & 1023) >> 2;
          int b = (yc_ref[cam][ref_slot(seq)][x] & 1023) >> 2;
          dec_ref[cam][ref_slot(seq)][x/2] = (a + b + 1) >> 1;
        end
        c.frame = 1'(frame);
        c.line = LINE_W'(line);
        c.x = DXW'(x / 2);
        c.eol = (x == W - 1);
        for (int r = 0; r < 5; r++) begin
          int row_seq = seq - 4 + r;
          if (row_seq < frame_line0_seq) row_seq = frame_line0_seq;
          c.luma[r] = LUMA_W'(dec_ref[0][ref_slot(row_seq)][x/2]);
        end
        col_exp_q.push_back(c);
      end
      @(negedge clk);
      if ($urandom_range(0, 40) == 0) begin
        in_lbuf_pix_valid = 1'b0;
        @(negedge clk);
      end
    end
    in_lbuf_pix_valid = 1'b0;
    repeat ($urandom_range(0, 2)) @(negedge clk);
    meta = '0;
    meta.frame = 1'(frame);
    meta.line = LINE_W'(line);
    meta.seq = LSEQ_W'($urandom);
    meta.ts = $urandom;
    meta.err = ($urandom_range(0, 19) == 0);
    meta.last = last;
    in_lbuf_line_valid = 1'b1;
    in_lbuf_line = meta;
    meta.seq = LSEQ_W'(seq);
    sent_meta_q.push_back(meta);
    @(negedge clk);
    in_lbuf_line_valid = 1'b0;
    repeat ($urandom_range(64, 90)) @(negedge clk);
  endtask

  // Expected read data
  typedef struct {
    int         due;
    bit         check;
    csd_dtile_t data;
  } gm_exp_t;
  typedef struct {
    int         due;
    bit         check;
    csd_ltile_t data;
  } lm_exp_t;
  typedef struct {
    int          due;
    bit          check;
    bit          miss;
    csd_ycword_t data;
  } sy_exp_t;

  gm_exp_t                      gm_exp_q [   $];
  lm_exp_t                      lm_exp_q [   $];
  sy_exp_t                      sy_exp_q [EYES] [CAMS][$];
  bit                           turn     [CAMS];
  bit                           sy_wild;
  bit                           gm_wild;
  bit                           gm_busy;
  bit                           lm_wild;
  bit                           gm_done;
  bit                           lm_done;
  bit      [EYES-1:0][CAMS-1:0] sy_done;
  bit      [EYES-1:0][CAMS-1:0] sy_stale;

  function automatic csd_dtile_t gm_expect(int seq0, int wl, int wr);
    csd_dtile_t t;
    for (int row = 0; row < 8; row++) begin
      for (int p = 0; p < WORD_PIX; p++) begin
        t[0][row][p] = LUMA_W'(dec_ref[0][ref_slot(seq0+row)][8*wl+p]);
        t[1][row][p] = LUMA_W'(dec_ref[1][ref_slot(seq0+row)][8*wr+p]);
      end
    end
    return t;
  endfunction

  function automatic csd_ltile_t lm_expect(int seq0, int wl, int wr);
    csd_ltile_t t;
    for (int row = 0; row < 5; row++) begin
      for (int p = 0; p < WORD_PIX; p++) begin
        t[0][row][p] = LUMA_W'((yc_ref[0][ref_slot(seq0+row)][8*wl+p] & 1023) >> 2);
        t[1][row][p] = LUMA_W'((yc_ref[1][ref_slot(seq0+row)][8*wr+p] & 1023) >> 2);
      end
    end
    return t;
  endfunction

  function automatic csd_ycword_t sy_expect(int cam, int seq, int word);
    csd_ycword_t d;
    for (int p = 0; p < WORD_PIX; p++) begin
      d[p] = YC_W'(yc_ref[cam][ref_slot(seq)][8*word+p]);
    end
    return d;
  endfunction

  // Read data and registered outputs
  task automatic check_outputs();
    if (gm_rvalid) begin
      if (gm_exp_q.size() == 0 || gm_exp_q[0].due != cycle) begin
        $display("ERROR %0d: decimated tile data at the wrong cycle", cycle);
        errors++;
      end else begin
        gm_exp_t e = gm_exp_q.pop_front();
        if (e.check && gm_tile !== e.data) begin
          $display("ERROR %0d: decimated tile data mismatch", cycle);
          errors++;
        end
      end
    end else if (gm_exp_q.size() != 0 && gm_exp_q[0].due <= cycle) begin
      $display("ERROR %0d: decimated tile data missing", cycle);
      errors++;
      void'(gm_exp_q.pop_front());
    end
    if (lm_rvalid) begin
      if (lm_exp_q.size() == 0 || lm_exp_q[0].due != cycle) begin
        $display("ERROR %0d: luma tile data at the wrong cycle", cycle);
        errors++;
      end else begin
        lm_exp_t e = lm_exp_q.pop_front();
        if (e.check && lm_tile !== e.data) begin
          $display("ERROR %0d: luma tile data mismatch", cycle);
          errors++;
        end
      end
    end else if (lm_exp_q.size() != 0 && lm_exp_q[0].due <= cycle) begin
      $display("ERROR %0d: luma tile data missing", cycle);
      errors++;
      void'(lm_exp_q.pop_front());
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (sy_rvalid[eye][cam]) begin
          if (sy_exp_q[eye][cam].size() == 0 || sy_exp_q[eye][cam][0].due != cycle) begin
            $display("ERROR %0d: word data at the wrong cycle, eye %0d cam %0d", cycle, eye, cam);
            errors++;
          end else begin
            sy_exp_t e = sy_exp_q[eye][cam].pop_front();
            if (e.check && sy_data[eye][cam] !== e.data) begin
              $display("ERROR %0d: word data mismatch, eye %0d cam %0d: %h, expected %h", cycle,
                       eye, cam, sy_data[eye][cam], e.data);
              errors++;
            end
            if (e.check && sy_miss[eye][cam] !== e.miss) begin
              $display("ERROR %0d: word miss %b, expected %b, eye %0d cam %0d", cycle,
                       sy_miss[eye][cam], e.miss, eye, cam);
              errors++;
            end
          end
        end else if (sy_exp_q[eye][cam].size() != 0 && sy_exp_q[eye][cam][0].due <= cycle) begin
          $display("ERROR %0d: word data missing, eye %0d cam %0d", cycle, eye, cam);
          errors++;
          void'(sy_exp_q[eye][cam].pop_front());
        end
      end
    end

    // Interest columns
    if (col_valid) begin
      cols_seen++;
      if (col_exp_q.size() == 0) begin
        $display("ERROR %0d: unexpected interest column", cycle);
        errors++;
      end else begin
        csd_dcol_t e = col_exp_q.pop_front();
        if (col !== e) begin
          $display("ERROR %0d: interest column line %0d x %0d, expected line %0d x %0d", cycle,
                   col.line, col.x, e.line, e.x);
          errors++;
        end
      end
    end

    // Overrun events
    if (evt.overrun) begin
      overruns_seen++;
      if (over_frame_q.size() == 0) begin
        $display("ERROR %0d: unexpected overrun", cycle);
        errors++;
      end else begin
        bit f = over_frame_q.pop_front();
        if (evt.frame !== f) begin
          $display("ERROR %0d: overrun of frame %0d, expected %0d", cycle, evt.frame, f);
          errors++;
        end
      end
    end
  endtask

  // Metadata FIFO: the push seen now met the pop driven one cycle earlier
  task automatic check_meta(bit popped);
    bit full_before = fifo_model.size() == META_CAP;
    if (popped) void'(fifo_model.pop_front());
    if (lbuf_all_line_valid) begin
      csd_line_meta_t e;
      bit dropped = full_before && !popped;
      if (sent_meta_q.size() == 0) begin
        $display("ERROR %0d: line announced that was never sent", cycle);
        errors++;
      end else begin
        e = sent_meta_q.pop_front();
        if (dropped) begin
          drops++;
          overruns_expected++;
          over_frame_q.push_back(e.frame);
          bad_frame[e.frame] = 1'b1;
        end
        e.err = e.err || bad_frame[e.frame];
        if (lbuf_all_line.frame !== e.frame || lbuf_all_line.line !== e.line
            || lbuf_all_line.seq !== e.seq) begin
          $display(
              "ERROR %0d: line seq %0d line %0d frame %0d, expected seq %0d line %0d frame %0d",
              cycle, lbuf_all_line.seq, lbuf_all_line.line, lbuf_all_line.frame, e.seq, e.line,
              e.frame);
          errors++;
        end
        if (!dropped) fifo_model.push_back(e);
        newest = int'(e.seq);
      end
    end
    if (fifo_model.size() == 0) begin
      if (meta_valid) begin
        $display("ERROR %0d: metadata FIFO not empty", cycle);
        errors++;
      end
    end else if (!meta_valid || meta_head !== fifo_model[0]) begin
      $display("ERROR %0d: metadata FIFO head seq %0d, expected %0d", cycle, meta_head.seq,
               fifo_model[0].seq);
      errors++;
    end
  endtask

  // Readers: random requests held until taken, aimed at few lines so they meet
  task automatic drive_readers();
    int hot = newest - $urandom_range(0, LM_SPAN - 4);
    // Requests taken in the previous cycle are withdrawn now
    if (gm_done) gm_req = 1'b0;
    if (lm_done) lm_req = 1'b0;
    sy_req  = sy_req & ~sy_done;
    sy_wild = 1'b0;
    gm_wild = 1'b0;
    gm_busy = lines_written > 60 && lines_written <= 68;
    lm_wild = 1'b0;
    if (newest < 12) begin
      gm_req = 1'b0;
      lm_req = 1'b0;
      sy_req = '0;
      return;
    end
    // Every line read has been written since reset and is still inside its ring
    if (!gm_req && (gm_busy || $urandom_range(0, 3) == 0)) begin
      gm_req = 1'b1;
      gm_addr.seq0 = LSEQ_W'(clamp0(newest - 7 - $urandom_range(0, 20)));
      gm_addr.word_l = DECW_W'($urandom_range(0, W / 16 - 1));
      gm_addr.word_r = DECW_W'($urandom_range(0, W / 16 - 1));
    end
    if (!lm_req && $urandom_range(0, 2) == 0) begin
      int s;
      if ($urandom_range(0, 1) == 0) s = hot - $urandom_range(0, 4);
      else s = newest - 4 - $urandom_range(0, LM_SPAN - 4);
      if (s > newest - 4) s = newest - 4;
      if (s < clamp0(newest - LM_SPAN)) s = clamp0(newest - LM_SPAN);
      lm_req = 1'b1;
      lm_addr.seq0 = LSEQ_W'(s);
      lm_addr.word_l = YCW_W'($urandom_range(0, W / 8 - 1));
      lm_addr.word_r = YCW_W'($urandom_range(0, W / 8 - 1));
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (!LUMA_ONLY && !sy_req[eye][cam] && $urandom_range(0, 2) == 0) begin
          int s = ($urandom_range(0, 1) == 0) ? hot : newest - $urandom_range(0, SY_SPAN);
          if (s > newest) s = newest;
          if (s < clamp0(newest - SY_SPAN)) s = clamp0(newest - SY_SPAN);
          sy_req[eye][cam] = 1'b1;
          sy_addr[eye][cam].seq = LSEQ_W'(s);
          sy_addr[eye][cam].word = YCW_W'($urandom_range(0, W / 8 - 1));
        end
      end
    end
    // While the renderer's hold is lost, eye 0 reads lines 52 to 54 behind the line
    // being written. The slots of lines 52 to 54 have not been written again in a ring
    // of 55 slots, and every one of these reads must return zeros.
    if (!LUMA_ONLY && lines_written >= 144 && lines_written <= 148) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (!sy_req[0][cam]) begin
          sy_req[0][cam] = 1'b1;
          sy_stale[0][cam] = 1'b1;
          sy_addr[0][cam].seq = LSEQ_W'(lines_written - 54 - $urandom_range(0, 1));
          sy_addr[0][cam].word = YCW_W'($urandom_range(0, W / 8 - 1));
        end
      end
    end
    // Writer priority: for a few lines one word port and the decimated tile port
    // ask for the line being written, against the rule, and must lose to the writer.
    // The tile's last row is that line, so no row lies outside the ring.
    if (lines_written > 101 && lines_written <= 109) begin
      if (!LUMA_ONLY) begin
        sy_wild = 1'b1;
        sy_req[1][1] = 1'b1;
        sy_addr[1][1].seq = LSEQ_W'(lines_written - 1);
        sy_addr[1][1].word = YCW_W'($urandom_range(0, W / 8 - 1));
      end
      gm_wild = 1'b1;
      gm_req = 1'b1;
      gm_addr.seq0 = LSEQ_W'(lines_written - 8);
    end
    // Then the luma tile port, alone, with the line being written as its last row
    if (lines_written > 111 && lines_written <= 119) begin
      lm_wild = 1'b1;
      lm_req = 1'b1;
      lm_addr.seq0 = LSEQ_W'(lines_written - 5);
      sy_req = '0;
    end
  endtask

  // Two lines of the Y/C ring share a bank when they lie a multiple of its bank count
  // apart, because consecutive lines take consecutive slots
  function automatic bit same_bank(int a, int b);
    return ((a - b) % yc_banks) == 0;
  endfunction

  // Line of the Y/C word being written, from the low sequence bits the DUT keeps
  function automatic int yc_write_seq();
    int base = lines_written - 1;
    int mask = (1 << $bits(dut.yc_wr_seq_q)) - 1;
    return base - ((base - int'(dut.yc_wr_seq_q)) & mask);
  endfunction

  // Expected arbiter grants, from the requests the arbiters see
  task automatic arbitrate();
    bit [EYES-1:0][CAMS-1:0] sy_expect_gnt;
    bit                      lm_expect_gnt;
    bit                      gm_expect_gnt;
    int                      lm_seq0 = int'(lm_addr.seq0);
    bit                      store_valid;
    int                      store_slot;
    bit                      store_due;
    bit                      store_on_rows;
    bit                      store_on_bank;
    bit                      yc_write;
    int                      wr_seq = 0;
    bit [EYES-1:0][CAMS-1:0] sy_written;
    bit                      lm_written = 1'b0;

    // A decimated tile waits while a word of one of its lines is still to be written,
    // or while the buffered word is due and needs one of its banks. The new word is
    // taken from the DUT's writer stage.
    store_valid = dec_pend || dut.dec_wr_en_q;
    store_slot = dec_pend ? dec_pend_slot : int'(dut.dec_wr_slot_q);
    store_due = dec_pend && (dec_pend_wait == DEC_WAIT_MAX);
    store_on_rows = ((store_slot - int'(gm_addr.seq0)) & (DEC_LINES - 1)) < 8;
    store_on_bank = ((store_slot - int'(gm_addr.seq0)) & (DEC_BANKS - 1)) < 8;
    gm_expect_gnt = gm_req && !(store_valid && (store_on_rows || (store_due && store_on_bank)));
    if (gm_req && !gm_expect_gnt && !gm_wild) begin
      if (gm_busy) gm_busy_denials++;
      if (store_on_rows) gm_stale_denials++;
      else gm_forced++;
    end
    if (store_valid && gm_expect_gnt && store_on_bank) begin
      if (!dec_pend) dec_pend_wait = -1;
      dec_pend = 1'b1;
      dec_pend_slot = store_slot;
      dec_pend_wait++;
    end else begin
      dec_pend = 1'b0;
    end
    // The Y/C writer always gets its bank, a renderer port comes next, and the two
    // eyes take turns on one bank
    yc_write = dut.yc_wr_en_q;
    if (yc_write) wr_seq = yc_write_seq();
    for (int cam = 0; cam < CAMS; cam++) begin
      bit meet = sy_req[0][cam] && sy_req[1][cam] && same_bank(
          int'(sy_addr[0][cam].seq), int'(sy_addr[1][cam].seq)
      );
      for (int eye = 0; eye < EYES; eye++) begin
        sy_written[eye][cam] = yc_write && same_bank(int'(sy_addr[eye][cam].seq), wr_seq);
        sy_expect_gnt[eye][cam] = sy_req[eye][cam] && !sy_written[eye][cam]
            && !(meet && turn[cam] != 1'(eye));
        if (sy_req[eye][cam] && sy_written[eye][cam] && !(sy_wild && eye == 1 && cam == 1)) begin
          sy_write_waits++;
        end
      end
      if (meet) eye_meetings++;
      if (meet && !sy_written[0][cam]) turn[cam] = !turn[cam];
    end

    // A luma tile needs all five banks of its lines
    lm_expect_gnt = lm_req;
    for (int row = 0; row < 5; row++) begin
      if (yc_write && same_bank(wr_seq, lm_seq0 + row)) lm_written = 1'b1;
      for (int eye = 0; eye < EYES; eye++) begin
        for (int cam = 0; cam < CAMS; cam++) begin
          if (sy_req[eye][cam] && same_bank(int'(sy_addr[eye][cam].seq), lm_seq0 + row)) begin
            lm_expect_gnt = 1'b0;
          end
        end
      end
    end
    if (lm_written) lm_expect_gnt = 1'b0;
    if (lm_req && !lm_expect_gnt) lm_waits++;
    if (lm_wild && lm_req && lm_written) lm_wild_denials++;

    // A wild request loses to the writer, in one cycle per word written
    if (sy_wild) begin
      wild_cycles++;
      if (sy_req[1][1] && sy_written[1][1]) wild_denials++;
    end
    if (gm_wild && !gm_expect_gnt) gm_wild_denials++;
    gm_arb = gm_expect_gnt;
    lm_arb = lm_expect_gnt;
    sy_arb = sy_expect_gnt;

    if (gm_expect_gnt) begin
      gm_grants++;
      gm_exp_q.push_back(
          '{due: cycle + LBUF_RD_LAT, check: !gm_wild,
          data: gm_expect(int'(gm_addr.seq0), int'(gm_addr.word_l), int'(gm_addr.word_r))});
    end
    if (lm_expect_gnt) begin
      lm_grants++;
      lm_exp_q.push_back('{due: cycle + LBUF_RD_LAT, check: !lm_wild,
                         data: lm_expect(lm_seq0, int'(lm_addr.word_l), int'(lm_addr.word_r))});
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (sy_expect_gnt[eye][cam]) begin
          sy_grants++;
          if (sy_stale[eye][cam]) begin
            stale_reads++;
            sy_stale[eye][cam] = 1'b0;
            sy_exp_q[eye][cam].push_back('{due: cycle + LBUF_RD_LAT, check: 1'b1, miss: 1'b1,
                                         data: '0});
          end else begin
            sy_exp_q[eye][cam].push_back(
                '{due: cycle + LBUF_RD_LAT, check: !(sy_wild && eye == 1 && cam == 1),
                miss: 1'b0,
                data: sy_expect(cam, int'(sy_addr[eye][cam].seq), int'(sy_addr[eye][cam].word))});
          end
        end
      end
    end
  endtask

  // Request registers of the ports. A port's grant is high unless a request it
  // took waits for the arbiter, and the arbiter then sees the waiting request in
  // place of the port's.
  typedef struct {
    bit              valid;
    csd_dtile_addr_t gm_addr;
    csd_ltile_addr_t lm_addr;
    csd_ycrd_addr_t  sy_addr;
    bit              wild;
    bit              stale;
  } held_t;

  held_t gm_held;
  held_t lm_held;
  held_t sy_held[EYES][CAMS];
  bit gm_arb;
  bit lm_arb;
  bit [EYES-1:0][CAMS-1:0] sy_arb;

  task automatic check_grants();
    bit port_gm_req = gm_req, port_lm_req = lm_req;
    csd_dtile_addr_t port_gm_addr = gm_addr;
    csd_ltile_addr_t port_lm_addr = lm_addr;
    bit port_gm_wild = gm_wild, port_lm_wild = lm_wild, port_sy_wild = sy_wild;
    bit [EYES-1:0][CAMS-1:0] port_sy_req = sy_req;
    csd_ycrd_addr_t [EYES-1:0][CAMS-1:0] port_sy_addr = sy_addr;
    bit [EYES-1:0][CAMS-1:0] port_sy_stale = sy_stale;
    bit [EYES-1:0][CAMS-1:0] sy_held_now;

    if (gm_gnt !== !gm_held.valid) begin
      $display("ERROR %0d: decimated tile port grant %0d, expected %0d", cycle, gm_gnt,
               !gm_held.valid);
      errors++;
    end
    if (lm_gnt !== !lm_held.valid) begin
      $display("ERROR %0d: luma tile port grant %0d, expected %0d", cycle, lm_gnt, !lm_held.valid);
      errors++;
    end
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        sy_held_now[eye][cam] = sy_held[eye][cam].valid;
        if (!LUMA_ONLY && sy_gnt[eye][cam] !== !sy_held[eye][cam].valid) begin
          $display("ERROR %0d: word port grant eye %0d cam %0d is %0d, expected %0d", cycle, eye,
                   cam, sy_gnt[eye][cam], !sy_held[eye][cam].valid);
          errors++;
        end
      end
    end

    // The arbiters' view
    if (gm_held.valid) begin
      gm_req  = 1'b1;
      gm_addr = gm_held.gm_addr;
      gm_wild = gm_held.wild;
    end
    if (lm_held.valid) begin
      lm_req  = 1'b1;
      lm_addr = lm_held.lm_addr;
      lm_wild = lm_held.wild;
    end
    sy_wild = 1'b0;
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (sy_held[eye][cam].valid) begin
          sy_req[eye][cam]   = 1'b1;
          sy_addr[eye][cam]  = sy_held[eye][cam].sy_addr;
          sy_stale[eye][cam] = sy_held[eye][cam].stale;
          if (eye == 1 && cam == 1) sy_wild = sy_held[eye][cam].wild;
        end else if (eye == 1 && cam == 1) begin
          sy_wild = port_sy_wild;
        end
      end
    end

    arbitrate();

    // Refused requests wait in the registers
    gm_held = '{valid: gm_req && !gm_arb, gm_addr: gm_addr, wild: gm_wild, default: '0};
    lm_held = '{valid: lm_req && !lm_arb, lm_addr: lm_addr, wild: lm_wild, default: '0};
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        sy_held[eye][cam] = '{
            valid: !LUMA_ONLY && sy_req[eye][cam] && !sy_arb[eye][cam],
            sy_addr: sy_addr[eye][cam],
            wild: sy_wild && eye == 1 && cam == 1,
            stale: sy_stale[eye][cam],
            default: '0
        };
      end
    end

    // Back to the ports. A stale request that the port has not taken yet keeps
    // its flag, and one that went to the arbiter has it cleared there.
    gm_req  = port_gm_req;
    gm_addr = port_gm_addr;
    gm_wild = port_gm_wild;
    lm_req  = port_lm_req;
    lm_addr = port_lm_addr;
    lm_wild = port_lm_wild;
    sy_wild = port_sy_wild;
    for (int eye = 0; eye < EYES; eye++) begin
      for (int cam = 0; cam < CAMS; cam++) begin
        if (sy_held_now[eye][cam]) begin
          sy_stale[eye][cam] = port_sy_stale[eye][cam];
        end else if (port_sy_req[eye][cam]) begin
          sy_stale[eye][cam] = 1'b0;
        end
      end
    end
    sy_req  = port_sy_req;
    sy_addr = port_sy_addr;
  endtask

  // One process samples, checks and drives every reader at each negedge
  initial begin
    bit popped = 1'b0;
    gm_done = 1'b0;
    lm_done = 1'b0;
    sy_done = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      cycle++;
      check_outputs();
      check_meta(popped);
      drive_readers();
      #1;
      check_grants();
      gm_done  = gm_req && gm_gnt;
      lm_done  = lm_req && lm_gnt;
      sy_done  = sy_req & sy_gnt;
      // Like the renderer, never pop in two cycles running
      popped   = meta_valid && !popped && !pop_stall && ($urandom_range(0, 1) == 0);
      meta_pop = popped;
      if (popped) metas_popped++;
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("ERROR cycle watchdog expired");
      $display("FAIL csd_lbuf");
      $finish;
    end
  end

  initial begin
    int seed;
    int frame = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < PSETS; p++) begin
      csr_all_params[p] = '0;
      csr_all_params[p].width = XW'(W);
      csr_all_params[p].height = LINE_W'(H_MAX);
    end
    set_holds(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    while (lines_written < LINES_TOTAL) begin
      int lines = $urandom_range(20, 50);
      for (int line = 0; line < lines && lines_written < LINES_TOTAL; line++) begin
        pop_stall = lines_written >= 170 && lines_written < 245;
        drive_line(frame, line, line == 0, line == lines - 1);
      end
      frame ^= 1;
    end
    repeat (300) @(negedge clk);
    pop_stall = 1'b0;
    repeat (400) @(negedge clk);

    if (overruns_seen != overruns_expected) begin
      $display("ERROR %0d overruns counted, expected %0d", overruns_seen, overruns_expected);
      errors++;
    end
    if (sent_meta_q.size() != 0 || col_exp_q.size() != 0) begin
      $display("ERROR %0d lines and %0d columns never announced", sent_meta_q.size(),
               col_exp_q.size());
      errors++;
    end
    // The wild requests cover eight whole lines, and every word written in them
    // must have beaten the reader exactly once
    if (wild_denials != (LUMA_ONLY ? 0 : 8 * W / 8) || gm_wild_denials != 8 * W / 16
        || lm_wild_denials != 8 * W / 8) begin
      $display(
          "ERROR writer won %0d word, %0d decimated and %0d luma tile meetings, expected %0d, %0d and %0d",
          wild_denials, gm_wild_denials, lm_wild_denials, LUMA_ONLY ? 0 : W, W / 2, W);
      errors++;
    end
    // Every decimated word of the busy stretch waits until it is due, or until a tile
    // asks for its line, and then takes one cycle from the tile port
    if (gm_busy_denials != 8 * W / 16) begin
      $display("ERROR %0d decimated tiles refused in the busy stretch, expected %0d",
               gm_busy_denials, 8 * W / 16);
      errors++;
    end
    if ((!LUMA_ONLY && (lm_waits == 0 || eye_meetings == 0)) || (LUMA_ONLY && sy_grants != 0)
        || drops == 0 || overruns_expected <= drops || gm_forced == 0
        || (!LUMA_ONLY && yc_banks < RING && sy_write_waits == 0)
        || (!LUMA_ONLY && stale_reads == 0)) begin
      $display(
          "ERROR stimulus too narrow: wild denials %0d, luma waits %0d, meetings %0d, drops %0d",
          wild_denials, lm_waits, eye_meetings, drops);
      errors++;
    end
    $display("csd_lbuf: %0d lines, %0d columns, grants gm %0d lm %0d words %0d, %0d metadata pops",
             lines_written, cols_seen, gm_grants, lm_grants, sy_grants, metas_popped);
    $display("csd_lbuf: luma waits %0d, eye meetings %0d, words refused for a write %0d", lm_waits,
             eye_meetings, sy_write_waits);
    $display("csd_lbuf: writer won %0d word, %0d decimated and %0d luma tile meetings",
             wild_denials, gm_wild_denials, lm_wild_denials);
    $display("csd_lbuf: decimated tiles refused for a due buffered word %0d, for a line %s %0d",
             gm_forced, "still being written", gm_stale_denials);
    if (LUMA_ONLY) $display("csd_lbuf: luma-only ring of %0d lines in %0d banks", RING, yc_banks);
    else $display("csd_lbuf: Y/C ring of %0d lines in %0d banks", RING, yc_banks);
    $display("csd_lbuf: overruns %0d (%0d metadata drops), %0d words read 52 or more lines back",
             overruns_seen, drops, stale_reads);
    if (errors == 0) $display("PASS csd_lbuf");
    else $display("FAIL csd_lbuf");
    $finish;
  end

endmodule
