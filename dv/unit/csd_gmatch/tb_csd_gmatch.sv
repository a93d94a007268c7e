// Unit testbench for csd_gmatch
//
// The testbench drives the unit's ports directly. A behavioural decimated tile port
// serves random images, a prior responder answers row requests, and a cost, minimum and
// uniqueness model written from the design specification predicts every result row and
// event. Directed frames build windows with a known SAD structure (a far tie, ties of
// neighbours, a runner-up at s1 + MARGIN_G and one above it, a prior that moves the
// winner off the lowest SAD, a consistency reject), and the model's own verdict on each
// such block is checked against the intended one before the unit's is.

module tb_csd_gmatch;
  import csd_pkg::*;

  localparam int WD_MAX = W_MAX / 2;
  localparam int SLOTS = 2;
  localparam int SEQ_MOD = 1 << LSEQ_W;
  localparam int LINE_P_FULL = 3148;
  localparam int W_FULL = 1920;
  localparam int GCELLS_FULL = 128;
  localparam int BUDGET_ROWS = (H_MAX / 16 < 8) ? H_MAX / 16 : 8;

  // Image kinds
  localparam int IMG_SHIFT = 0;
  localparam int IMG_RANDOM = 1;
  localparam int IMG_FLAT = 2;
  localparam int IMG_STRIPES = 3;
  localparam int IMG_KINDS = 4;

  // Prior kinds for a block-row
  localparam int PRI_SAMPLES = 0;
  localparam int PRI_NONE = 1;
  localparam int PRI_INVALID = 2;
  localparam int PRI_ALL = 3;

  // Directed frames
  localparam int DIR_NONE = 0;
  localparam int DIR_WINDOWS = 1;
  localparam int DIR_NOLEGAL = 2;
  localparam int DIR_PRIOR = 3;
  localparam int DIR_MEET = 4;
  localparam int DIR_COUNTS = 5;

  // Cases of a directed window, with the verdict they are built for
  localparam int CASE_LR_AT_MARGIN = 0;
  localparam int CASE_LR_ABOVE_MARGIN = 1;
  localparam int CASE_RL_AT_MARGIN = 2;
  localparam int CASE_RL_ABOVE_MARGIN = 3;
  localparam int CASE_FAR_TIE = 4;
  localparam int CASE_NEIGHBOUR_TIE = 5;
  localparam int CASE_ZERO_AT_MARGIN = 6;
  localparam int CASE_UNIQUE = 7;
  localparam int CASE_PRIOR_AWAY = 8;
  localparam int CASE_CONSISTENCY = 9;
  localparam int CASE_NEIGHBOUR_BELOW = 10;
  localparam int CASE_NEIGHBOUR_ABOVE = 11;
  localparam int CASE_RAMP_TIE = 12;
  localparam int CASES = 13;

  // Intended verdicts
  localparam int WANT_ANY = 0;
  localparam int WANT_KEEP = 1;
  localparam int WANT_AMB = 2;
  localparam int WANT_NO_LEGAL = 3;
  localparam int WANT_REJECT = 4;
  localparam int WANT_KEEP_BELOW = 5;
  localparam int WANT_KEEP_ABOVE = 6;
  localparam int WANT_AMB_BY_SAD = 7;
  localparam int WANT_AMB_AWAY = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  csd_params_t                  params             [PSETS];
  logic                         sof_valid = 1'b0;
  logic            [PSET_W-1:0] sof_pset = '0;
  logic                         line_valid = 1'b0;
  csd_line_seq_t                line_meta = '0;
  logic                         peak_valid = 1'b0;
  csd_peak_t                    peak = '0;
  logic                         tile_req;
  csd_dtile_addr_t              tile_addr;
  logic                         tile_gnt = 1'b0;
  logic                         tile_rvalid;
  csd_dtile_t                   tile_data;
  csd_hold_t                    hold;
  logic                         prior_req;
  logic                         prior_frame;
  logic            [FROW_W-1:0] prior_row;
  logic                         prior_valid = 1'b0;
  csd_prior_beat_t              prior_beat = '0;
  logic                         gres_valid;
  csd_gres_row_t                gres;
  csd_evt_t                     evt;

  csd_gmatch u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .csr_all_params            (params),
      .in_all_sof_valid          (sof_valid),
      .in_all_sof_pset           (sof_pset),
      .lbuf_all_line_valid       (line_valid),
      .lbuf_all_line             (line_meta),
      .interest_gmatch_peak_valid(peak_valid),
      .interest_gmatch_peak      (peak),
      .gmatch_lbuf_tile_req      (tile_req),
      .gmatch_lbuf_tile_addr     (tile_addr),
      .lbuf_gmatch_tile_gnt      (tile_gnt),
      .lbuf_gmatch_tile_rvalid   (tile_rvalid),
      .lbuf_gmatch_tile          (tile_data),
      .gmatch_lbuf_hold          (hold),
      .gmatch_tstore_prior_req   (prior_req),
      .gmatch_tstore_prior_frame (prior_frame),
      .gmatch_tstore_prior_row   (prior_row),
      .tstore_gmatch_prior_valid (prior_valid),
      .tstore_gmatch_prior       (prior_beat),
      .gmatch_lmatch_gres_valid  (gres_valid),
      .gmatch_lmatch_gres        (gres),
      .gmatch_csr_evt            (evt)
  );

  // Random numbers, xorshift so that a seed gives the same run on any simulator
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  // Frame scenarios, one slot per frame parity
  byte unsigned  img                   [SLOTS] [     CAMS] [      H_MAX] [WD_MAX];
  int            frm_w                 [SLOTS];
  int            frm_h                 [SLOTS];
  int            frm_offset            [SLOTS];
  int            frm_alpha             [SLOTS];
  int            frm_margin            [SLOTS];
  int            frm_kind              [SLOTS];
  bit            frm_rl_none           [SLOTS];
  int            frm_seq0              [SLOTS];
  int            frm_pset              [SLOTS];
  bit            frm_live              [SLOTS];
  int            pri_kind              [SLOTS] [BROWS_MAX];
  bit            pri_lr_valid          [SLOTS] [BROWS_MAX] [FBLOCKS_MAX];
  int            pri_lr_d              [SLOTS] [BROWS_MAX] [FBLOCKS_MAX];
  bit            pri_rl_valid          [SLOTS] [BROWS_MAX] [FBLOCKS_MAX];
  int            pri_rl_d              [SLOTS] [BROWS_MAX] [FBLOCKS_MAX];
  bit            pk_search             [SLOTS] [BROWS_MAX] [GBLOCKS_MAX];
  int            pk_row                [SLOTS] [BROWS_MAX] [GBLOCKS_MAX];
  int            pk_col                [SLOTS] [BROWS_MAX] [GBLOCKS_MAX];
  int            pk_want               [SLOTS] [BROWS_MAX] [GBLOCKS_MAX];

  // Expected results and counts
  csd_gres_row_t exp_q                 [    $];
  csd_gres_t     exp_rl_q              [    $];
  int            exp_search            [SLOTS];
  int            exp_keep              [SLOTS];
  int            exp_reject            [SLOTS];
  int            got_search            [SLOTS];
  int            got_keep              [SLOTS];
  int            got_reject            [SLOTS];
  int            got_overrun;
  int            phase_search0         [SLOTS];
  int            phase_keep0           [SLOTS];
  int            phase_reject0         [SLOTS];
  int            rows_left             [SLOTS];
  int            rows_sent;
  int            rows_done;
  int            errors;
  longint        cycle;
  longint        last_progress;
  longint        row_done_cycle        [    $];
  int            ties_seen;
  int            keeps_seen;
  int            edge_blocks;
  int            meets_seen;
  int            stall_cycles;
  int            below_seen;
  int            above_seen;
  int            exp_overrun;
  int            amb_seen;
  int            rl_amb_seen;
  int            at_margin_seen;
  int            above_margin_seen;
  int            far_tie_seen;
  int            neighbour_tie_kept;
  int            no_legal_seen;
  int            rl_none_seen;
  int            zero_margin_seen;
  int            flat_seen;
  int            reject_seen;
  int            prior_flat_seen;
  int            prior_stripes_seen;
  int            away_amb_seen;

  // Window limits are variables, so that Verilator keeps the model's loops rolled up
  int            cells = GCELLS;
  int            half_cols = 8;
  int            half_rows = 4;

  // Environment knobs
  bit            verbose;
  bit            budget_only;
  int            gnt_percent = 100;
  int            prior_gap_percent = 0;
  int            peak_gap_percent = 0;
  int            seq_next;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // Decimated pixel with the column clamped to the line
  function automatic int pix(int slot, int cam, int x, int y);
    int wd;
    wd = frm_w[slot] / 2;
    if (x < 0) x = 0;
    if (x > wd - 1) x = wd - 1;
    return int'(img[slot][cam][y][x]);
  endfunction

  // One direction of the global search, from the specification
  // ref_cam holds the reference window centred on xc, and position k reads the other
  // camera at xc + sgn * (k + offd). The winner has the lowest cost, and the direction
  // is unique when every legal position at least two from it has a SAD above s1 +
  // MARGIN_G, s1 being the winner's SAD. far_gap is the lowest such SAD less s1, or -1
  // when there is none. uniq_cost is the same test on costs, which the specification
  // does not use, and away is set when the winner is not at the lowest SAD. no_legal
  // forces a search without any legal position.
  function automatic int search(int slot, int ref_cam, int sgn, int xc, int yc, bit pv, int p,
                                bit no_legal, output int best_cost, output int tie_count,
                                output bit uniq, output int far_gap, output bit flat,
                                output bit neighbour_tie, output bit uniq_cost, output bit away);
    int wd;
    int offd;
    int best;
    int sad;
    int centre;
    int low_sad;
    int cost[GCELLS];
    int sads[GCELLS];
    bit legal[GCELLS];
    int legal_count;
    int equal_count;
    wd = frm_w[slot] / 2;
    offd = frm_offset[slot] >>> 1;
    best = -1;
    best_cost = 0;
    tie_count = 0;
    legal_count = 0;
    for (int k = 0; k < cells; k++) begin
      centre = xc + sgn * (k + offd);
      legal[k] = !no_legal && (centre >= 0) && (centre <= wd - 1);
      cost[k] = 0;
      if (!legal[k]) continue;
      legal_count++;
      sad = 0;
      for (int j = -half_rows; j < half_rows; j++) begin
        for (int i = -half_cols; i < half_cols; i++) begin
          int a;
          int b;
          a = pix(slot, ref_cam, xc + i, yc + j);
          b = pix(slot, 1 - ref_cam, xc + i + sgn * (k + offd), yc + j);
          sad += (a > b) ? a - b : b - a;
        end
      end
      sads[k] = sad;
      cost[k] = sad;
      if (pv) cost[k] += frm_alpha[slot] * ((2 * k > p) ? 2 * k - p : p - 2 * k);
      if (best < 0 || cost[k] < best_cost) begin
        best = k;
        best_cost = cost[k];
      end else if (cost[k] == best_cost) begin
        tie_count++;
      end
    end
    uniq = 1'b1;
    uniq_cost = 1'b1;
    away = 1'b0;
    far_gap = -1;
    flat = 1'b0;
    neighbour_tie = 1'b0;
    if (best < 0) return best;
    equal_count = 0;
    low_sad = sads[best];
    for (int k = 0; k < cells; k++) begin
      if (!legal[k]) continue;
      if (sads[k] == sads[best]) equal_count++;
      if (sads[k] < low_sad) low_sad = sads[k];
      if (k - best >= 2 || best - k >= 2) begin
        if (sads[k] <= sads[best] + frm_margin[slot]) uniq = 1'b0;
        if (cost[k] <= best_cost + frm_margin[slot]) uniq_cost = 1'b0;
        if (far_gap < 0 || sads[k] - sads[best] < far_gap) far_gap = sads[k] - sads[best];
      end
    end
    away = (low_sad < sads[best]);
    flat = (legal_count >= 3) && (equal_count == legal_count);
    neighbour_tie = (best + 1 < cells) && legal[best+1] && (cost[best+1] == best_cost);
    return best;
  endfunction

  // Expected row of block-row g
  task automatic model_row(int slot, int g, bit lost);
    int nb;
    int offd;
    csd_gres_t lr[GBLOCKS_MAX];
    csd_gres_t rl[GBLOCKS_MAX];
    bit amb[GBLOCKS_MAX];
    nb   = frm_w[slot] / 32;
    offd = frm_offset[slot] >>> 1;
    for (int b = 0; b < GBLOCKS_MAX; b++) begin
      lr[b]  = '0;
      rl[b]  = '0;
      amb[b] = 1'b0;
    end
    for (int b = 0; b < nb; b++) begin
      int xp;
      int yp;
      int k1;
      int k2;
      int xr;
      int cost;
      int ties;
      bit pv;
      int p;
      bit u1;
      bit u2;
      int gap1;
      int gap2;
      bit flat1;
      bit flat2;
      bit ntie1;
      bit ntie2;
      bit uc1;
      bit uc2;
      bit away1;
      bit away2;
      bit kept;
      bit reject;
      bit as_built;
      int verdict;
      if (lost || !pk_search[slot][g][b]) continue;
      exp_search[slot]++;
      xp = 16 * b + pk_col[slot][g][b];
      yp = 16 * g + pk_row[slot][g][b];
      if (xp < 16 || xp > frm_w[slot] / 2 - 17) edge_blocks++;
      pv = (pri_kind[slot][g] == PRI_SAMPLES) && pri_lr_valid[slot][g][xp>>1];
      p  = pri_lr_d[slot][g][xp>>1];
      k1 = search(slot, 0, -1, xp, yp, pv, p, 1'b0, cost, ties, u1, gap1, flat1, ntie1, uc1,
                  away1);
      ties_seen += ties;
      k2 = -1;
      u2 = 1'b1;
      gap2 = -1;
      flat2 = 1'b0;
      ntie2 = 1'b0;
      uc2 = 1'b1;
      away2 = 1'b0;
      xr = 0;
      if (k1 >= 0) begin
        xr = xp - k1 - offd;
        pv = (pri_kind[slot][g] == PRI_SAMPLES) && pri_rl_valid[slot][g][xr>>1];
        p  = pri_rl_d[slot][g][xr>>1];
        k2 = search(slot, 1, 1, xr, yp, pv, p, frm_rl_none[slot], cost, ties, u2, gap2, flat2,
                    ntie2, uc2, away2);
        ties_seen += ties;
      end
      if (verbose)
        $display(
            "model f%0d g%0d b%0d xp %0d yp %0d k1 %0d u1 %0d gap1 %0d%s",
            slot,
            g,
            b,
            xp,
            yp,
            k1,
            u1,
            gap1,
            $sformatf(" xr %0d k2 %0d u2 %0d gap2 %0d", xr, k2, u2, gap2)
        );
      // Verdict: a search without a legal position is neither kept nor rejected, and a
      // right-to-left search without one is no pair and not ambiguous. Only a pair of
      // unique directions more than one apart is a consistency reject.
      kept = (k1 >= 0) && (k2 >= 0) && u1 && u2 && (k1 - k2 <= 1) && (k2 - k1 <= 1);
      reject = (k1 >= 0) && (k2 >= 0) && u1 && u2 && !kept;
      amb[b] = (k1 >= 0) && (!u1 || (k2 >= 0 && !u2));
      if (k1 < 0) verdict = WANT_NO_LEGAL;
      else if (kept) verdict = WANT_KEEP;
      else if (amb[b]) verdict = WANT_AMB;
      else verdict = WANT_REJECT;
      case (pk_want[slot][g][b])
        WANT_ANY: as_built = 1'b1;
        WANT_KEEP_BELOW: as_built = kept && (k2 == k1 - 1);
        WANT_KEEP_ABOVE: as_built = kept && (k2 == k1 + 1);
        WANT_AMB_BY_SAD: as_built = amb[b] && uc1 && !u1;
        WANT_AMB_AWAY: as_built = amb[b] && away1 && !u1;
        default: as_built = (pk_want[slot][g][b] == verdict);
      endcase
      if (!as_built)
        fail($sformatf(
             "directed window f%0d g%0d b%0d built for verdict %0d, the specification gives %0d",
             slot,
             g,
             b,
             pk_want[slot][g][b],
             verdict
             ));
      // Coverage of the uniqueness rule
      if (k1 < 0) no_legal_seen++;
      if (k1 >= 0 && k2 < 0) rl_none_seen++;
      if (amb[b]) amb_seen++;
      if (k1 >= 0 && u1 && k2 >= 0 && !u2) rl_amb_seen++;
      if (gap1 == frm_margin[slot] || gap2 == frm_margin[slot]) at_margin_seen++;
      if (gap1 == frm_margin[slot] + 1 || gap2 == frm_margin[slot] + 1) above_margin_seen++;
      if (gap1 == 0 || gap2 == 0) far_tie_seen++;
      if (kept && (ntie1 || ntie2)) neighbour_tie_kept++;
      if (k1 >= 0 && frm_margin[slot] == 0) zero_margin_seen++;
      if (flat1 && amb[b]) flat_seen++;
      if (amb[b] && ((uc1 && !u1) || (k2 >= 0 && uc2 && !u2))) begin
        if (frm_kind[slot] == IMG_FLAT) prior_flat_seen++;
        if (frm_kind[slot] == IMG_STRIPES) prior_stripes_seen++;
      end
      if ((away1 && !u1) || (away2 && !u2)) away_amb_seen++;
      if (kept) begin
        exp_keep[slot]++;
        keeps_seen++;
        if (k2 == k1 - 1) below_seen++;
        if (k2 == k1 + 1) above_seen++;
        lr[b] = {1'b1, GK_W'(k1)};
        if (rl[xr>>4].kept && k2 != int'(rl[xr>>4].k)) meets_seen++;
        if (!rl[xr>>4].kept || k2 > int'(rl[xr>>4].k)) rl[xr>>4] = {1'b1, GK_W'(k2)};
      end else if (reject) begin
        exp_reject[slot]++;
        reject_seen++;
      end
    end
    for (int b = 0; b < nb; b++) begin
      csd_gres_row_t beat;
      beat.frame = 1'(slot);
      beat.pset = PSET_W'(frm_pset[slot]);
      beat.brow = BROW_W'(g);
      beat.block = GB_W'(b);
      beat.last = (b == nb - 1);
      beat.amb = amb[b];
      beat.lr = lr[b];
      exp_q.push_back(beat);
      exp_rl_q.push_back(rl[b]);
    end
  endtask

  // Scenario content
  task automatic make_images(int slot, int kind);
    int wd;
    int h;
    int shift;
    wd = frm_w[slot] / 2;
    h  = frm_h[slot];
    for (int y = 0; y < h; y++) begin
      if (y % 16 == 0) shift = rnd_range(0, GCELLS - 1) + (frm_offset[slot] >>> 1);
      for (int x = 0; x < wd; x++) begin
        case (kind)
          IMG_FLAT: begin
            img[slot][0][y][x] = 8'd100;
            img[slot][1][y][x] = 8'd100;
          end
          IMG_STRIPES: begin
            img[slot][0][y][x] = ((x % 4) < 2) ? 8'd40 : 8'd200;
            img[slot][1][y][x] = ((x % 4) < 2) ? 8'd40 : 8'd200;
          end
          default: begin
            img[slot][0][y][x] = 8'(rnd());
            img[slot][1][y][x] = 8'(rnd());
          end
        endcase
      end
      // Right line as the left line displaced, with a little noise
      if (kind == IMG_SHIFT) begin
        for (int x = 0; x < wd; x++) begin
          int src;
          int v;
          src = x + shift;
          if (src < 0) src = 0;
          if (src > wd - 1) src = wd - 1;
          v = int'(img[slot][0][y][src]) + rnd_range(-2, 2);
          if (v < 0) v = 0;
          if (v > 255) v = 255;
          img[slot][1][y][x] = 8'(v);
        end
      end
    end
  endtask

  task automatic make_priors(int slot, int kind_mode, int alpha_p_max);
    for (int g = 0; g < frm_h[slot] / 16; g++) begin
      pri_kind[slot][g] = (kind_mode >= 0) ? kind_mode : rnd_range(0, 2);
      for (int c = 0; c < frm_w[slot] / 4; c++) begin
        pri_lr_valid[slot][g][c] = (pri_kind[slot][g] == PRI_SAMPLES) && (rnd_range(0, 3) != 0);
        pri_rl_valid[slot][g][c] = (pri_kind[slot][g] == PRI_SAMPLES) && (rnd_range(0, 3) != 0);
        pri_lr_d[slot][g][c] = rnd_range(0, alpha_p_max);
        pri_rl_d[slot][g][c] = rnd_range(0, alpha_p_max);
        // Every sample valid and a multiple of 8, so that on stripes of period 4 the
        // prior never falls halfway between two equal positions
        if (kind_mode == PRI_ALL) begin
          pri_kind[slot][g] = PRI_SAMPLES;
          pri_lr_valid[slot][g][c] = 1'b1;
          pri_rl_valid[slot][g][c] = 1'b1;
          pri_lr_d[slot][g][c] = 8 * rnd_range(0, alpha_p_max / 8);
          pri_rl_d[slot][g][c] = 8 * rnd_range(0, alpha_p_max / 8);
        end
      end
    end
  endtask

  task automatic make_peaks(int slot, int search_percent, bit edges);
    int nb;
    nb = frm_w[slot] / 32;
    for (int g = 0; g < frm_h[slot] / 16; g++) begin
      for (int b = 0; b < nb; b++) begin
        pk_search[slot][g][b] = (rnd_range(0, 99) < search_percent);
        pk_row[slot][g][b] = rnd_range(4, 12);
        pk_col[slot][g][b] = rnd_range(0, 15);
        if (edges && b == 0) pk_col[slot][g][b] = rnd_range(0, 2);
        if (edges && b == nb - 1) pk_col[slot][g][b] = rnd_range(13, 15);
        pk_want[slot][g][b] = WANT_ANY;
      end
    end
  endtask

  // Directed windows
  // Window of camera dst_cam centred on (dx, y) made a copy of the window of src_cam at
  // (sx, y), with absolute deviations adding up to total. A deviation moves a pixel
  // towards the middle of the range, so that none is clipped.
  task automatic copy_window(int slot, int dst_cam, int dx, int src_cam, int sx, int y,
                             int total);
    int left;
    left = total;
    for (int j = -half_rows; j < half_rows; j++) begin
      for (int i = -half_cols; i < half_cols; i++) begin
        int v;
        int d;
        v = int'(img[slot][src_cam][y+j][sx+i]);
        d = (left > 60) ? 60 : left;
        left -= d;
        img[slot][dst_cam][y+j][dx+i] = 8'((v < 128) ? v + d : v - d);
      end
    end
    if (left != 0) fail($sformatf("directed window: %0d of deviation left over", left));
  endtask

  // Window of block b in block-row g built for one case, on random images
  // k1 gets a copy of the left window with deviation c1, and the far position k1 + 16 a
  // second copy in the same direction. The neighbour cases use rows constant over the
  // window, bounded by columns 128 levels away, with one constant column more on the
  // right image, and on the left one as well below or above the window.
  task automatic make_window(int slot, int g, int b, int wcase);
    int xp;
    int yp;
    int offd;
    int xr;
    int k1;
    int kf;
    int k1_max;
    int c1;
    int m;
    int extra;
    xp = 16 * b + pk_col[slot][g][b];
    yp = 16 * g + pk_row[slot][g][b];
    offd = frm_offset[slot] >>> 1;
    m = frm_margin[slot];
    k1_max = xp - offd - cells / 2 - half_cols;
    if (k1_max > cells / 2 - 1) k1_max = cells / 2 - 1;
    k1 = rnd_range((wcase == CASE_NEIGHBOUR_BELOW) ? 1 : 0, k1_max);
    kf = k1 + cells / 2;
    xr = xp - k1 - offd;
    case (wcase)
      CASE_ZERO_AT_MARGIN, CASE_NEIGHBOUR_TIE, CASE_NEIGHBOUR_BELOW, CASE_NEIGHBOUR_ABOVE: c1 = 0;
      CASE_CONSISTENCY: c1 = m + rnd_range(1, 200);
      default: c1 = rnd_range(1, 200);
    endcase
    pk_search[slot][g][b] = 1'b1;
    if (wcase == CASE_NEIGHBOUR_TIE || wcase == CASE_NEIGHBOUR_BELOW
        || wcase == CASE_NEIGHBOUR_ABOVE) begin
      for (int j = -half_rows; j < half_rows; j++) begin
        byte unsigned v;
        int lo;
        int hi;
        v  = 8'(rnd());
        lo = -half_cols - ((wcase == CASE_NEIGHBOUR_BELOW) ? 2 : 1);
        hi = half_cols + ((wcase == CASE_NEIGHBOUR_ABOVE) ? 1 : 0);
        for (int i = lo; i <= hi; i++) begin
          img[slot][0][yp+j][xp+i] = (i == lo || i == hi) ? v ^ 8'h80 : v;
        end
        for (int i = -half_cols - 2; i <= half_cols; i++) begin
          img[slot][1][yp+j][xr+i] = (i == -half_cols - 2 || i == half_cols) ? v ^ 8'h80 : v;
        end
      end
      // Left to right ties k1 and k1 + 1, and the lower one wins. Right to left ties
      // k1 - 1 and k1 below the window, or k1 and k1 + 1 above it, where the prior
      // picks k1 + 1.
      case (wcase)
        CASE_NEIGHBOUR_BELOW: pk_want[slot][g][b] = WANT_KEEP_BELOW;
        CASE_NEIGHBOUR_ABOVE: begin
          pri_kind[slot][g] = PRI_SAMPLES;
          pri_rl_valid[slot][g][xr>>1] = 1'b1;
          pri_rl_d[slot][g][xr>>1] = 2 * (k1 + 1);
          pk_want[slot][g][b] = WANT_KEEP_ABOVE;
        end
        default: pk_want[slot][g][b] = WANT_KEEP;
      endcase
      return;
    end
    copy_window(slot, 1, xr, 0, xp, yp, c1);
    case (wcase)
      CASE_LR_AT_MARGIN, CASE_ZERO_AT_MARGIN: begin
        copy_window(slot, 1, xr - cells / 2, 0, xp, yp, c1 + m);
        pk_want[slot][g][b] = WANT_AMB;
      end
      CASE_LR_ABOVE_MARGIN: begin
        copy_window(slot, 1, xr - cells / 2, 0, xp, yp, c1 + m + 1);
        pk_want[slot][g][b] = WANT_KEEP;
      end
      CASE_RL_AT_MARGIN: begin
        copy_window(slot, 0, xp + cells / 2, 1, xr, yp, c1 + m);
        pk_want[slot][g][b] = WANT_AMB;
      end
      CASE_RL_ABOVE_MARGIN: begin
        copy_window(slot, 0, xp + cells / 2, 1, xr, yp, c1 + m + 1);
        pk_want[slot][g][b] = WANT_KEEP;
      end
      CASE_FAR_TIE: begin
        copy_window(slot, 1, xr - cells / 2, 0, xp, yp, c1);
        pk_want[slot][g][b] = WANT_AMB;
      end
      // The far copy is worse by extra, but a prior at 2 kf + 2 costs k1 34 alpha and kf
      // 2 alpha, so kf wins on cost while k1 keeps the lowest SAD. With MARGIN_G at its
      // reset value a cost test around kf would pass and a SAD test around k1 too, but
      // the SAD test around kf fails.
      CASE_PRIOR_AWAY: begin
        extra = rnd_range(1, 300);
        copy_window(slot, 1, xr - cells / 2, 0, xp, yp, c1 + extra);
        pri_kind[slot][g] = PRI_SAMPLES;
        pri_lr_valid[slot][g][xp>>1] = 1'b1;
        pri_lr_d[slot][g][xp>>1] = 2 * kf + 2;
        pk_want[slot][g][b] = WANT_AMB_AWAY;
      end
      // A ramp of 4 levels per column, copied exactly to k1 and k1 + 16, and a prior at
      // 2 k1. Position k1 + s then has a SAD of 64 s (16 - s) and a cost 2 alpha s
      // higher, so with alpha at 255 the lowest cost from k1 + 2 up is at k1 + 2, with a
      // SAD of 1792, while the lowest SAD there is the far tie at k1 + 16.
      CASE_RAMP_TIE: begin
        for (int j = -half_rows; j < half_rows; j++) begin
          int base;
          base = rnd_range(0, 190);
          for (int i = -half_cols; i < half_cols; i++) begin
            img[slot][0][yp+j][xp+i] = 8'(base + 4 * (i + half_cols));
          end
        end
        copy_window(slot, 1, xr, 0, xp, yp, 0);
        copy_window(slot, 1, xr - cells / 2, 0, xp, yp, 0);
        pri_kind[slot][g] = PRI_SAMPLES;
        pri_lr_valid[slot][g][xp>>1] = 1'b1;
        pri_lr_d[slot][g][xp>>1] = 2 * k1;
        pk_want[slot][g][b] = WANT_AMB;
      end
      // An exact copy of the right window on the left at xp + 16 wins right to left by
      // c1, more than the margin, so both directions are unique and 16 apart.
      CASE_CONSISTENCY: begin
        copy_window(slot, 0, xp + cells / 2, 1, xr, yp, 0);
        pk_want[slot][g][b] = WANT_REJECT;
      end
      default: pk_want[slot][g][b] = WANT_KEEP;
    endcase
    if (verbose)
      $display("directed f%0d g%0d b%0d case %0d k1 %0d far %0d c1 %0d margin %0d", slot, g, b,
               wcase, k1, kf, c1, m);
  endtask

  // Two blocks of one block-row meeting on right block 1
  // The left windows of blocks 2 and 3 are exact copies of right windows at xr_a and
  // xr_b, both in columns 16 to 31 and different. The left windows are at least 16
  // apart, so block 3 always has the larger k and writes the field second.
  task automatic make_meet(int slot, int g);
    int offd;
    int xp_a;
    int xp_b;
    int xp_b_max;
    int xr_a;
    int xr_b;
    int xr_b_min;
    offd = frm_offset[slot] >>> 1;
    xp_a = 32 + rnd_range(0, 5);
    // Both right windows sit in right block 1, each at a legal position
    xp_b_max = (31 + offd + (cells - 1) < 63) ? 31 + offd + (cells - 1) : 63;
    xp_b = xp_a + 16 + rnd_range(0, xp_b_max - 16 - xp_a);
    xr_b_min = (xp_b - offd - (cells - 1) > 16) ? xp_b - offd - (cells - 1) : 16;
    xr_b = rnd_range(xr_b_min, 31);
    do begin
      xr_a = rnd_range(16, 31);
    end while (xr_a == xr_b);
    pk_col[slot][g][2] = xp_a - 32;
    pk_col[slot][g][3] = xp_b - 48;
    pk_row[slot][g][3] = pk_row[slot][g][2];
    pk_search[slot][g][2] = 1'b1;
    pk_search[slot][g][3] = 1'b1;
    pk_want[slot][g][2] = WANT_KEEP;
    pk_want[slot][g][3] = WANT_KEEP;
    copy_window(slot, 0, xp_a, 1, xr_a, 16 * g + pk_row[slot][g][2], 0);
    copy_window(slot, 0, xp_b, 1, xr_b, 16 * g + pk_row[slot][g][2], 0);
  endtask

  // Directed block-rows, the other blocks not searched
  // Windows: blocks 2 and 6, 64 columns apart, so that no search of one reads the
  // copies of the other. Counts: a consistency reject at block 2 and a far tie at block
  // 6. Prior: every block but the end ones, which have legal positions on both sides.
  task automatic make_directed(int slot, int kind);
    int nb;
    nb = frm_w[slot] / 32;
    for (int g = 0; g < frm_h[slot] / 16; g++) begin
      for (int b = 0; b < nb; b++) begin
        pk_search[slot][g][b] = (kind == DIR_NOLEGAL) || (kind == DIR_PRIOR && b > 0 && b < nb - 1);
        case (kind)
          DIR_NOLEGAL: pk_want[slot][g][b] = WANT_NO_LEGAL;
          DIR_PRIOR: pk_want[slot][g][b] = pk_search[slot][g][b] ? WANT_AMB_BY_SAD : WANT_ANY;
          default: pk_want[slot][g][b] = WANT_ANY;
        endcase
      end
      case (kind)
        DIR_WINDOWS: begin
          pk_col[slot][g][2] = rnd_range(6, 10);
          pk_col[slot][g][6] = rnd_range(6, 8);
          make_window(slot, g, 2, (2 * g) % CASES);
          make_window(slot, g, 6, (2 * g + 1) % CASES);
        end
        DIR_COUNTS: begin
          pk_col[slot][g][2] = rnd_range(6, 10);
          pk_col[slot][g][6] = rnd_range(6, 8);
          make_window(slot, g, 2, CASE_CONSISTENCY);
          make_window(slot, g, 6, CASE_FAR_TIE);
        end
        DIR_MEET: make_meet(slot, g);
        default: ;
      endcase
    end
  endtask

  // Decimated tile port
  logic       [1:0] pipe_valid = '0;
  csd_dtile_t       pipe_data       [2];

  function automatic int find_slot(int seq0);
    for (int s = 0; s < SLOTS; s++) begin
      int line;
      line = (seq0 - frm_seq0[s] + SEQ_MOD) % SEQ_MOD;
      if (frm_live[s] && line + 7 < frm_h[s]) return s;
    end
    return -1;
  endfunction

  // csd_lbuf's port: the grant is a registered ready. A taken request that the
  // arbiter refuses (at random, gnt_percent of the cycles grant) waits and drops
  // the grant until it wins, so some reads come back later than LBUF_RD_LAT.
  logic            held = 1'b0;
  csd_dtile_addr_t held_addr;

  always @(posedge clk) begin
    csd_dtile_t data;
    csd_dtile_addr_t arb_addr;
    bit arb_req, arb_gnt;
    arb_req = held || (tile_req && tile_gnt);
    arb_addr = held ? held_addr : tile_addr;
    arb_gnt = arb_req && (rnd_range(0, 99) < gnt_percent);
    held <= arb_req && !arb_gnt;
    if (!held) held_addr <= tile_addr;
    tile_gnt <= !(arb_req && !arb_gnt);
    pipe_valid <= {pipe_valid[0], arb_gnt};
    pipe_data[1] <= pipe_data[0];
    if (arb_gnt) begin
      int slot;
      int line;
      slot = find_slot(int'(arb_addr.seq0));
      data = '0;
      if (slot < 0) begin
        fail($sformatf("tile read of unknown lines at seq %0d", arb_addr.seq0));
      end else begin
        line = (int'(arb_addr.seq0) - frm_seq0[slot] + SEQ_MOD) % SEQ_MOD;
        if (!hold.valid || ((int'(arb_addr.seq0) - int'(hold.seq) + SEQ_MOD) % SEQ_MOD) >= 32768)
          fail($sformatf(
               "tile read at seq %0d outside the hold (valid %0d seq %0d)",
               arb_addr.seq0,
               hold.valid,
               hold.seq
               ));
        if (int'(arb_addr.word_l) >= frm_w[slot] / 16
            || int'(arb_addr.word_r) >= frm_w[slot] / 16)
          fail($sformatf("tile words %0d %0d past the line", arb_addr.word_l, arb_addr.word_r));
        for (int i = 0; i < 8; i++) begin
          for (int e = 0; e < WORD_PIX; e++) begin
            data[0][i][e] = img[slot][0][line+i][(8*int'(arb_addr.word_l)+e)%WD_MAX];
            data[1][i][e] = img[slot][1][line+i][(8*int'(arb_addr.word_r)+e)%WD_MAX];
          end
        end
      end
      pipe_data[0] <= data;
    end
  end

  assign tile_rvalid = pipe_valid[1];
  assign tile_data   = pipe_data[1];

  // Prior responder, one request at a time
  int prior_pending[$];
  bit prior_busy;

  // Before rst_n rises the request flop holds its random start value, not a request
  always @(posedge clk) begin
    if (rst_n && prior_req) begin
      if (prior_busy || prior_pending.size() != 0) fail("second prior request while one is open");
      if (int'(prior_row) % 4 != 2) fail($sformatf("prior request for fine row %0d", prior_row));
      prior_pending.push_back((int'(prior_frame) << FROW_W) | int'(prior_row));
    end
  end

  initial begin
    prior_busy = 1'b0;
    forever begin
      int req;
      int slot;
      int g;
      int cols;
      @(posedge clk);
      if (prior_pending.size() == 0) continue;
      req = prior_pending.pop_front();
      prior_busy = 1'b1;
      slot = req >> FROW_W;
      g = (req & ((1 << FROW_W) - 1)) >> 2;
      repeat (rnd_range(0, 20)) @(posedge clk);
      if (pri_kind[slot][g] == PRI_NONE) begin
        prior_valid <= 1'b1;
        prior_beat <= '0;
        prior_beat.frame <= 1'(slot);
        prior_beat.pset <= PSET_W'(frm_pset[slot]);
        prior_beat.row <= FROW_W'(4 * g + 2);
        prior_beat.none <= 1'b1;
        prior_beat.last <= 1'b1;
        @(posedge clk);
      end else begin
        cols = frm_w[slot] / 4;
        for (int c = 0; c < cols; c++) begin
          while (rnd_range(
              0, 99
          ) < prior_gap_percent) begin
            prior_valid <= 1'b0;
            @(posedge clk);
          end
          prior_valid <= 1'b1;
          prior_beat.frame <= 1'(slot);
          prior_beat.pset <= PSET_W'(frm_pset[slot]);
          prior_beat.row <= FROW_W'(4 * g + 2);
          prior_beat.col <= FB_W'(c);
          prior_beat.none <= 1'b0;
          prior_beat.last <= (c == cols - 1);
          prior_beat.lr <= {pri_lr_valid[slot][g][c], D_W'(pri_lr_d[slot][g][c])};
          prior_beat.rl <= {pri_rl_valid[slot][g][c], D_W'(pri_rl_d[slot][g][c])};
          @(posedge clk);
        end
      end
      prior_valid <= 1'b0;
      prior_busy = 1'b0;
    end
  end

  // Result and event monitor
  // The right-to-left field is no port field. It is read in the unit, in the
  // register that holds it while its beat leaves.
  function automatic string beat_text(csd_gres_row_t beat, csd_gres_t rl);
    return $sformatf(
        "lr %0d/%0d rl %0d/%0d amb %0d last %0d",
        beat.lr.kept,
        beat.lr.k,
        rl.kept,
        rl.k,
        beat.amb,
        beat.last
    );
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // The unit's flops take their reset at the first clock edge
    if (rst_n) begin
      if (evt.g_search) got_search[evt.frame]++;
      if (evt.g_keep) got_keep[evt.frame]++;
      if (evt.g_reject) got_reject[evt.frame]++;
      if (evt.overrun) got_overrun++;
      if (evt.g_keep && evt.g_reject) fail("keep and reject in one event");
      if (evt.g_search && int'(evt.pset) != frm_pset[evt.frame])
        fail($sformatf("search event of slot %0d, frame in slot %0d", evt.pset,
                       frm_pset[evt.frame]));
      if (gres_valid) begin
        csd_gres_row_t want;
        csd_gres_t want_rl;
        last_progress <= cycle;
        if (exp_q.size() == 0) begin
          fail($sformatf("unexpected result beat %p", gres));
        end else begin
          want = exp_q.pop_front();
          want_rl = exp_rl_q.pop_front();
          if (gres !== want || u_dut.u_result.gres_rl_q !== want_rl)
            fail($sformatf(
                 "result frame %0d brow %0d block %0d: got %s, want %s",
                 want.frame,
                 want.brow,
                 want.block,
                 beat_text(
                     gres, u_dut.u_result.gres_rl_q
                 ),
                 beat_text(
                     want, want_rl
                 )
                 ));
          if (want.last) begin
            rows_done++;
            rows_left[want.frame]--;
            row_done_cycle.push_back(cycle);
          end
        end
      end
    end
  end

  // Array results for debugging, and stalls for coverage
  always @(posedge clk) begin
    if (rst_n && !u_dut.array_advance[0]) stall_cycles++;
    if (verbose && u_dut.best_valid)
      $display(
          "dut @%0d dir %0d found %0d k %0d cost %0d",
          cycle,
          u_dut.best.dir,
          u_dut.best.found,
          u_dut.best.k,
          u_dut.best.cost
      );
  end

  // Cycle watchdog
  initial begin
    cycle = 0;
    last_progress = 0;
    forever begin
      @(posedge clk);
      if (cycle - last_progress > 200000) begin
        fail("watchdog: no result beat for 200000 cycles");
        $display("tb result: FAIL");
        $finish;
      end
    end
  end

  // Line announcements and block peaks of one block-row
  task automatic send_lines(int slot, int first, int count);
    for (int y = first; y < first + count; y++) begin
      line_valid <= 1'b1;
      line_meta <= '0;
      line_meta.frame <= 1'(slot);
      line_meta.pset <= PSET_W'(frm_pset[slot]);
      line_meta.line <= LINE_W'(y);
      line_meta.seq <= LSEQ_W'(seq_next);
      seq_next = (seq_next + 1) % SEQ_MOD;
      @(posedge clk);
      line_valid <= 1'b0;
      repeat (rnd_range(0, 2)) @(posedge clk);
    end
  endtask

  task automatic send_peaks(int slot, int g);
    int nb;
    nb = frm_w[slot] / 32;
    for (int b = 0; b < nb; b++) begin
      while (rnd_range(
          0, 99
      ) < peak_gap_percent) begin
        peak_valid <= 1'b0;
        @(posedge clk);
      end
      peak_valid <= 1'b1;
      peak <= '0;
      peak.frame <= 1'(slot);
      peak.pset <= PSET_W'(frm_pset[slot]);
      peak.brow <= BROW_W'(g);
      peak.block <= GB_W'(b);
      peak.last <= (b == nb - 1);
      peak.search <= pk_search[slot][g][b];
      peak.row <= 4'(pk_row[slot][g][b]);
      peak.col <= 4'(pk_col[slot][g][b]);
      @(posedge clk);
    end
    peak_valid <= 1'b0;
  endtask

  // Frame plan
  typedef struct {
    string phase;
    int    w;
    int    h;
    int    offset;
    int    alpha;
    int    img_kind;
    int    prior_mode;
    int    prior_max;
    int    search_percent;
    bit    edges;
    int    gnt;
    int    prior_gap;
    int    peak_gap;
    bit    flood;
    int    margin;
    int    directed;
    bit    rl_none;
  } frame_cfg_t;

  frame_cfg_t plan[$];

  function automatic void add_frame(string phase, int w, int h, int offset, int alpha, int img_kind,
                                    int prior_mode, int prior_max, int search_percent, bit edges,
                                    int gnt, int prior_gap, int peak_gap, bit flood = 1'b0,
                                    int margin = int'(MARGIN_G_RESET), int directed = DIR_NONE,
                                    bit rl_none = 1'b0);
    frame_cfg_t cfg;
    cfg.flood = flood;
    cfg.margin = margin;
    cfg.directed = directed;
    cfg.rl_none = rl_none;
    cfg.phase = phase;
    cfg.w = w;
    cfg.h = h;
    cfg.offset = offset;
    cfg.alpha = alpha;
    cfg.img_kind = img_kind;
    cfg.prior_mode = prior_mode;
    cfg.prior_max = prior_max;
    cfg.search_percent = search_percent;
    cfg.edges = edges;
    cfg.gnt = gnt;
    cfg.prior_gap = prior_gap;
    cfg.peak_gap = peak_gap;
    plan.push_back(cfg);
  endfunction

  // One frame: parameters, content, lines and block-rows
  // A block-row is sent once fewer than two are held by the unit, so rows queue up
  // back to back without an overrun. The frame's parameters go into its own slot.
  task automatic run_frame(int slot, int pset, frame_cfg_t cfg);
    while (rows_left[slot] != 0) @(posedge clk);
    frm_pset[slot] = pset;
    sof_valid <= 1'b1;
    sof_pset <= PSET_W'(pset);
    @(posedge clk);
    sof_valid <= 1'b0;
    gnt_percent = cfg.gnt;
    prior_gap_percent = cfg.prior_gap;
    peak_gap_percent = cfg.peak_gap;
    frm_live[slot] = 1'b0;
    frm_w[slot] = cfg.w;
    frm_h[slot] = cfg.h;
    frm_offset[slot] = cfg.offset;
    frm_alpha[slot] = cfg.alpha;
    frm_margin[slot] = cfg.margin;
    frm_kind[slot] = cfg.img_kind;
    frm_rl_none[slot] = cfg.rl_none;
    params[pset].width    <= XW'(cfg.w);
    params[pset].height   <= LINE_W'(cfg.h);
    params[pset].offset   <= OFFSET_W'(cfg.offset);
    params[pset].alpha_g  <= ALPHA_W'(cfg.alpha);
    params[pset].margin_g <= MARGIN_W'(cfg.margin);
    make_images(slot, cfg.img_kind);
    make_priors(slot, cfg.prior_mode, cfg.prior_max);
    make_peaks(slot, cfg.search_percent, cfg.edges);
    if (cfg.directed != DIR_NONE) make_directed(slot, cfg.directed);
    rows_left[slot] = cfg.h / 16;
    frm_seq0[slot]  = seq_next;
    $display("frame %0d slot %0d: %0dx%0d offset %0d alpha %0d margin %0d image %0d prior %0d%s",
             slot, pset, cfg.w, cfg.h, cfg.offset, cfg.alpha, cfg.margin, cfg.img_kind,
             cfg.prior_mode,
             $sformatf(" search %0d%% gnt %0d%% directed %0d", cfg.search_percent, cfg.gnt,
                       cfg.directed));
    frm_live[slot] = 1'b1;
    @(posedge clk);
    for (int g = 0; g < cfg.h / 16; g++) begin
      send_lines(slot, 16 * g, 16);
      // A flood sends every block-row at once. The first two take the banks, and each
      // later one finds both held, is lost and leaves as a row of empty results.
      if (!cfg.flood) begin
        while (rows_sent - rows_done >= 2) @(posedge clk);
      end
      model_row(slot, g, cfg.flood && g >= 2);
      if (cfg.flood && g >= 2) exp_overrun++;
      rows_sent++;
      send_peaks(slot, g);
    end
    // The lines of a frame closed early after its last complete block-row
    send_lines(slot, 16 * (cfg.h / 16), cfg.h % 16);
  endtask

  task automatic wait_idle();
    while (rows_sent != rows_done) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic check_counts(string phase);
    for (int s = 0; s < SLOTS; s++) begin
      if (got_search[s] != exp_search[s] || got_keep[s] != exp_keep[s]
          || got_reject[s] != exp_reject[s])
        fail($sformatf(
             "%s: events of parity %0d search/keep/reject %0d/%0d/%0d, want %0d/%0d/%0d",
             phase,
             s,
             got_search[s],
             got_keep[s],
             got_reject[s],
             exp_search[s],
             exp_keep[s],
             exp_reject[s]
             ));
    end
    $display("phase %-8s done at cycle %0d, errors %0d", phase, cycle, errors);
  endtask

  // Counts of a phase against totals worked out by hand
  // The counts phase has four block-rows, each with one consistency reject and one
  // ambiguous block, so 8 searches, no keep and 4 rejects.
  task automatic check_fixed_counts(string phase, int search, int keep, int reject);
    int got[3];
    got = '{0, 0, 0};
    for (int s = 0; s < SLOTS; s++) begin
      got[0] += got_search[s] - phase_search0[s];
      got[1] += got_keep[s] - phase_keep0[s];
      got[2] += got_reject[s] - phase_reject0[s];
    end
    if (got[0] != search || got[1] != keep || got[2] != reject)
      fail($sformatf("%s: search/keep/reject %0d/%0d/%0d, want %0d/%0d/%0d", phase, got[0],
                     got[1], got[2], search, keep, reject));
  endtask

  // Budget from the rows of the last frame, which are full width, searched and back to back
  // The first row is left out, because its start waits for its own prior answer.
  task automatic report_budget();
    int  nb;
    int  rows;
    real per_row;
    real per_block;
    real overhead;
    real full_block;
    real budget_test;
    real budget_full;
    int  period_test;
    nb = W_MAX / 32;
    rows = row_done_cycle.size();
    per_row = real'(row_done_cycle[rows-1] - row_done_cycle[0]) / real'(rows - 1);
    per_block = per_row / nb;
    overhead = per_block - 2.0 * (GCELLS + 15);
    full_block = 2.0 * (GCELLS_FULL + 15) + overhead;
    period_test = ((W_MAX + 64) > ((90 * W_MAX + 7 * LANES - 1) / (7 * LANES))) ?
        (W_MAX + 64) : ((90 * W_MAX + 7 * LANES - 1) / (7 * LANES));
    budget_test = 7.0 * period_test / nb;
    budget_full = 7.0 * LINE_P_FULL / (W_FULL / 32);
    $display("budget: %0.1f cycles per block-row of %0d blocks, %0.1f cycles per block", per_row,
             nb, per_block);
    $display("budget: limit 7 P / (W/32) = %0.1f cycles per block at the minimum P = %0d",
             budget_test, period_test);
    $display("budget: %0.1f cycles per block beyond the 2 x (GCELLS + 15) array cycles", overhead);
    $display("budget: projected full size %0.1f cycles per block, limit 7 x 3148 / 60 = %0.1f",
             full_block, budget_full);
    if (per_block > budget_test) fail("block-row time over 7 P at the minimum line period");
    if (full_block > budget_full) fail("projected full-size block time over 7 P per block-row");
  endtask

  initial begin
    int seed;
    string phase;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = 0;
    void'($value$plusargs("verbose=%d", verbose));
    rng_state = 32'(seed) * 32'h9E37_79B9 + 32'h1;
    if (rng_state == 0) rng_state = 1;
    $display("seed %0d, GCELLS %0d, W_MAX %0d", seed, GCELLS, W_MAX);
    for (int p = 0; p < PSETS; p++) params[p] = '0;
    for (int s = 0; s < SLOTS; s++) begin
      frm_pset[s] = 0;
      frm_live[s] = 1'b0;
      rows_left[s] = 0;
      exp_search[s] = 0;
      exp_keep[s] = 0;
      exp_reject[s] = 0;
      got_search[s] = 0;
      got_keep[s] = 0;
      got_reject[s] = 0;
      phase_search0[s] = 0;
      phase_keep0[s] = 0;
      phase_reject0[s] = 0;
    end
    got_overrun = 0;
    errors = 0;
    rows_sent = 0;
    rows_done = 0;
    ties_seen = 0;
    keeps_seen = 0;
    edge_blocks = 0;
    meets_seen = 0;
    stall_cycles = 0;
    below_seen = 0;
    above_seen = 0;
    exp_overrun = 0;
    amb_seen = 0;
    rl_amb_seen = 0;
    at_margin_seen = 0;
    above_margin_seen = 0;
    far_tie_seen = 0;
    neighbour_tie_kept = 0;
    no_legal_seen = 0;
    rl_none_seen = 0;
    zero_margin_seen = 0;
    flat_seen = 0;
    reject_seen = 0;
    prior_flat_seen = 0;
    prior_stripes_seen = 0;
    away_amb_seen = 0;
    seq_next = SEQ_MOD - 200;

    budget_only = 0;
    void'($value$plusargs("budget_only=%d", budget_only));
    if (budget_only) begin
      add_frame("budget", W_MAX, BUDGET_ROWS * 16, 6, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100,
                1'b0, 100, 0, 0);
    end else begin
      // Matching images, prior samples, no offset
      add_frame("basic", 256, 64, 0, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100, 1'b0, 100, 0, 0);
      // Negative odd and positive offsets, no prior or no valid sample, edge peaks, slow tiles
      add_frame("offsets", 256, 64, -37, 16, IMG_SHIFT, PRI_NONE, 0, 100, 1'b1, 60, 0, 0);
      add_frame("offsets", 192, 48, 45, 16, IMG_SHIFT, PRI_INVALID, 0, 100, 1'b1, 60, 0, 0);
      // Ties on flat and striped images, prior with odd values
      // Flat windows tie everywhere, and stripes of period 4 tie at far positions, so
      // these blocks are ambiguous whatever the prior, unless they have too few legal
      // positions for a far one.
      add_frame("ties", 128, 32, 0, 1, IMG_FLAT, PRI_SAMPLES, 2 * GCELLS, 100, 1'b1, 100, 0, 0);
      add_frame("ties", 128, 32, -3, 0, IMG_STRIPES, PRI_NONE, 0, 100, 1'b0, 100, 0, 0);
      add_frame("ties", 160, 32, 7, 3, IMG_STRIPES, PRI_SAMPLES, 2 * GCELLS, 100, 1'b0, 100, 0, 0);
      add_frame("ties", 96, 32, 4, 16, IMG_FLAT, PRI_NONE, 0, 100, 1'b1, 100, 0, 0);
      add_frame("ties", 160, 32, 7, 40, IMG_STRIPES, PRI_SAMPLES, 2 * GCELLS, 100, 1'b0, 100, 0, 0,
                1'b0, 0);
      // Directed windows: the runner-up at s1 + MARGIN_G and one above it in either
      // direction, an exact far tie, a tie of neighbours, with the reset margin, with 0
      // and with a large one
      add_frame("directed", 256, 128, 0, 16, IMG_RANDOM, PRI_NONE, 0, 0, 1'b0, 100, 0, 0, 1'b0,
                int'(MARGIN_G_RESET), DIR_WINDOWS);
      add_frame("directed", 256, 128, 7, 16, IMG_RANDOM, PRI_NONE, 0, 0, 1'b0, 70, 10, 10, 1'b0, 0,
                DIR_WINDOWS);
      add_frame("directed", 256, 128, -6, 16, IMG_RANDOM, PRI_NONE, 0, 0, 1'b0, 100, 0, 0, 1'b0,
                777, DIR_WINDOWS);
      add_frame("directed", 256, 128, 3, 255, IMG_RANDOM, PRI_NONE, 0, 0, 1'b0, 100, 0, 0, 1'b0,
                int'(MARGIN_G_RESET), DIR_WINDOWS);
      // No legal position: every window centre left of the line, with the offset at 50
      add_frame("nolegal", 64, 32, 100, 16, IMG_SHIFT, PRI_NONE, 0, 100, 1'b0, 100, 0, 0, 1'b0,
                int'(MARGIN_G_RESET), DIR_NOLEGAL);
      // A right-to-left search always has its position k1 legal (its window centre is xp),
      // so a search without a legal position is forced on the unit by clearing the legal
      // range of every right-to-left descriptor of this phase.
      add_frame("rl_none", 128, 32, 6, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100, 1'b1, 100, 0,
                0, 1'b0, int'(MARGIN_G_RESET), DIR_NONE, 1'b1);
      add_frame("rl_none", 128, 32, -6, 0, IMG_RANDOM, PRI_NONE, 0, 100, 1'b1, 100, 0, 0, 1'b0, 64,
                DIR_NONE, 1'b1);
      // Narrow frames, where every window reaches past an edge of the line
      add_frame("narrow", 32, 128, -20, 16, IMG_RANDOM, -1, 254, 100, 1'b0, 100, 0, 0);
      // Tile port mostly busy, so that the feed stops the array
      add_frame("slow", 256, 32, -9, 16, IMG_SHIFT, -1, 254, 100, 1'b1, 12, 0, 0);
      add_frame("slow", 128, 32, 14, 16, IMG_RANDOM, -1, 254, 100, 1'b1, 25, 0, 0);
      add_frame("narrow", 32, 128, 9, 4, IMG_SHIFT, -1, 254, 100, 1'b0, 100, 0, 0);
      add_frame("narrow", 64, 128, -3, 0, IMG_RANDOM, PRI_NONE, 0, 100, 1'b1, 100, 0, 0);
      add_frame("narrow", 64, 128, 30, 2, IMG_SHIFT, -1, 254, 100, 1'b1, 100, 0, 0);
      // Kept pairs of neighbouring blocks meeting on one right block
      add_frame("meet", 256, 128, 0, 16, IMG_RANDOM, PRI_NONE, 0, 0, 1'b0, 100, 0, 0, 1'b0,
                int'(MARGIN_G_RESET), DIR_MEET);
      // Stale priors on flat and striped images, with 4 alpha above the margin
      // Every rival then costs more than c1 + MARGIN_G, but its SAD equals the winner's,
      // so each block must be ambiguous and none kept.
      add_frame("prior", 256, 64, 0, 33, IMG_FLAT, PRI_ALL, 2 * GCELLS, 100, 1'b0, 100, 0, 0, 1'b0,
                int'(MARGIN_G_RESET), DIR_PRIOR);
      add_frame("prior", 256, 64, 0, 40, IMG_STRIPES, PRI_ALL, 2 * GCELLS, 100, 1'b0, 100, 0, 0,
                1'b0, int'(MARGIN_G_RESET), DIR_PRIOR);
      // A consistency reject and an ambiguous block in every block-row, whose counts are
      // also checked against fixed totals below
      add_frame("counts", 256, 64, 0, 16, IMG_RANDOM, PRI_NONE, 0, 0, 1'b0, 100, 0, 0, 1'b0,
                int'(MARGIN_G_RESET), DIR_COUNTS);
      // Overrun: block-rows sent back to back, then a frame at the normal pace
      add_frame("flood", 256, 64, 0, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100, 1'b0, 100, 0, 0,
                1'b1);
      add_frame("after", 256, 64, 5, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100, 1'b0, 100, 0, 0);
      // Frames closed early in a row, one-line frames among them, then a whole frame
      add_frame("cut", 256, 40, 3, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100, 1'b0, 100, 0, 0);
      add_frame("cut", 128, 1, 0, 16, IMG_SHIFT, PRI_NONE, 0, 100, 1'b0, 100, 0, 0);
      add_frame("cut", 192, 17, -5, 16, IMG_RANDOM, PRI_NONE, 0, 100, 1'b0, 100, 0, 0);
      add_frame("cut", 256, 1, 0, 16, IMG_SHIFT, PRI_NONE, 0, 100, 1'b0, 100, 0, 0);
      add_frame("cut", 64, 1, 0, 16, IMG_SHIFT, PRI_NONE, 0, 100, 1'b0, 100, 0, 0);
      add_frame("cut", 96, 33, 7, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100, 1'b1, 100, 0, 0);
      add_frame("cut", 256, 64, 0, 16, IMG_RANDOM, -1, 254, 100, 1'b0, 100, 0, 0);
      // Mask skip, mixed priors, offsets at the register limits
      add_frame("mask", 256, 96, -100, 40, IMG_SHIFT, -1, 254, 50, 1'b1, 85, 20, 30);
      add_frame("mask", 224, 64, 90, 255, IMG_SHIFT, -1, 254, 0, 1'b0, 85, 20, 30);
      add_frame("mask", 256, 48, 255, 16, IMG_SHIFT, -1, 254, 70, 1'b1, 85, 20, 30);
      add_frame("mask", 256, 48, -256, 16, IMG_SHIFT, -1, 254, 70, 1'b1, 85, 20, 30);
      // Random frames, back to back
      // Margins from the reset value, 0, small ones and the register's largest
      for (int f = 0; f < 12; f++) begin
        int margin;
        case (rnd_range(0, 5))
          0: margin = 0;
          1: margin = rnd_range(1, 64);
          2: margin = rnd_range(0, 4095);
          3: margin = 4095;
          default: margin = int'(MARGIN_G_RESET);
        endcase
        add_frame("random", 32 * rnd_range(1, W_MAX / 32), 16 * rnd_range(1, H_MAX / 16), rnd_range(
                  -256, 255), (rnd_range(0, 3) == 0) ? 255 : rnd_range(0, 40), rnd_range(
                  0, IMG_KINDS - 1), -1, rnd_range(0, 254), rnd_range(0, 100), 1'(rnd_range(0, 1)),
                  rnd_range(40, 100), rnd_range(0, 50), rnd_range(0, 50), 1'b0, margin);
      end
      // Budget, full width, every block searched, tiles always granted
      add_frame("budget", W_MAX, BUDGET_ROWS * 16, 6, 16, IMG_SHIFT, PRI_SAMPLES, 2 * GCELLS, 100,
                1'b0, 100, 0, 0);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    phase = plan[0].phase;
    for (int f = 0; f < plan.size(); f++) begin
      if (plan[f].phase != phase) begin
        wait_idle();
        release u_dut.rl_legal;
        check_counts(phase);
        if (phase == "counts") check_fixed_counts(phase, 8, 0, 4);
        phase = plan[f].phase;
        row_done_cycle.delete();
        for (int s = 0; s < SLOTS; s++) begin
          phase_search0[s] = got_search[s];
          phase_keep0[s] = got_keep[s];
          phase_reject0[s] = got_reject[s];
        end
      end
      // Frames of one phase run back to back, so a forced phase holds only such frames
      // Slots follow the frames round, one ahead of their parity, so a set found by the
      // parity is another frame's.
      if (plan[f].rl_none) force u_dut.rl_legal = '0;
      run_frame(f % 2, (f + 1) % PSETS, plan[f]);
    end
    wait_idle();
    release u_dut.rl_legal;
    check_counts(phase);
    report_budget();

    if (exp_q.size() != 0) fail($sformatf("%0d expected beats never came", exp_q.size()));
    if (got_overrun != exp_overrun)
      fail($sformatf("%0d overruns counted, want %0d", got_overrun, exp_overrun));
    $display("coverage: %0d kept pairs, %0d tied costs, %0d blocks near an edge, %0d meetings",
             keeps_seen, ties_seen, edge_blocks, meets_seen);
    $display("coverage: %0d pairs kept with k2 = k1 - 1, %0d with k2 = k1 + 1", below_seen,
             above_seen);
    $display("coverage: %0d cycles with the array stopped", stall_cycles);
    $display(
        "coverage: %0d ambiguous blocks, %0d by the right-to-left search alone, %0d flat",
        amb_seen, rl_amb_seen, flat_seen);
    $display(
        "coverage: runner-up at s1 + MARGIN_G %0d, at s1 + MARGIN_G + 1 %0d, far ties %0d",
        at_margin_seen, above_margin_seen, far_tie_seen);
    $display(
        "coverage: %0d kept with a neighbour tie, %0d searched with MARGIN_G 0",
        neighbour_tie_kept, zero_margin_seen);
    $display(
        "coverage: %0d blocks without a legal position, %0d right-to-left searches without one",
        no_legal_seen, rl_none_seen);
    $display("coverage: %0d consistency rejects, %0d ambiguous with the cost winner off the SAD %s",
             reject_seen, away_amb_seen, "minimum");
    $display("coverage: unique by cost but not by SAD, %0d flat and %0d striped blocks",
             prior_flat_seen, prior_stripes_seen);
    if (!budget_only && (keeps_seen == 0 || ties_seen == 0 || edge_blocks == 0 || meets_seen == 0
                         || below_seen == 0 || above_seen == 0 || stall_cycles == 0
                         || amb_seen == 0 || rl_amb_seen == 0 || flat_seen == 0
                         || at_margin_seen == 0 || above_margin_seen == 0 || far_tie_seen == 0
                         || neighbour_tie_kept == 0 || zero_margin_seen == 0
                         || no_legal_seen == 0 || rl_none_seen == 0 || reject_seen == 0
                         || away_amb_seen == 0 || prior_flat_seen == 0
                         || prior_stripes_seen == 0))
      fail("a planned case never happened");
    if (errors == 0) begin
      $display("tb result: PASS");
    end else begin
      $display("%0d errors", errors);
      $display("tb result: FAIL");
    end
    $finish;
  end

endmodule
