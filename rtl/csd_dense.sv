// Dense fields, with fill, vertical median and fusion of the sparse rows
//
// Each sparse row is staged with, for every column, the kept sample before it.
// Once complete it is filled backwards to full resolution into a ring of eight
// rows per field, and the median of rows j-3..j+3 runs in x order as soon as
// row j+3 (or the bottom row) is filled. The median rows go to csd_dense_fuse,
// which sends the fused row and the prior samples.

module csd_dense
  import csd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input csd_params_t                 csr_all_params  [PSETS],
    input logic                        in_all_sof_valid,
    input logic           [PSET_W-1:0] in_all_sof_pset,
    input logic                        in_all_eof_valid,
    input csd_frame_end_t              in_all_eof,

    // Sparse rows
    input  logic            lmatch_dense_sparse_valid,
    input  csd_sparse_row_t lmatch_dense_sparse,
    output csd_row_mark_t   dense_lmatch_free,

    // Fused rows and next prior
    output logic            dense_path_fused_valid,
    output csd_fused_t      dense_path_fused,
    output logic            dense_tstore_prior_valid,
    output csd_prior_beat_t dense_tstore_prior,
    output csd_evt_t        dense_csr_evt
);

  localparam int unsigned FIELDS = 2;
  localparam int unsigned FIELD_LR = 0;
  localparam int unsigned FIELD_RL = 1;
  localparam int unsigned STAGE_SLOTS = 2;
  localparam int unsigned RING_ROWS = 8;
  localparam int unsigned RING_W = $clog2(RING_ROWS);
  localparam int unsigned TAPS = 7;
  localparam int unsigned CENTRE = 3;
  localparam int unsigned GROUP = 4;
  localparam int unsigned COL_AW = $clog2(FBLOCKS_MAX);
  localparam int unsigned ROWC_W = FROW_W + 1;
  localparam int unsigned TAG_W = XW + 1;

  typedef struct packed {
    logic            kept;
    logic [D_W-1:0]  d;
    logic            has_prev;
    logic [FB_W-1:0] prev_col;
    logic [D_W-1:0]  prev_d;
  } stage_field_t;

  typedef stage_field_t [FIELDS-1:0] stage_word_t;

  typedef struct packed {
    logic           flag;
    logic [D_W-1:0] d;
  } sample_t;

  // The long-gap marks are kept for the left-to-right field only
  typedef struct packed {
    logic [GROUP-1:0]                gap;
    sample_t [FIELDS-1:0][GROUP-1:0] px;
  } ring_word_t;

  typedef enum logic [1:0] {
    MED_IDLE,
    MED_MAP,
    MED_PICK,
    MED_RUN
  } med_state_e;

  // Frame in work and its size
  // Frames are told apart by their parameter set slot, which stays with a frame
  // until well after we finish it, so the frame ends are kept per slot.
  logic                                     work_q;
  logic                                     drop_q;
  logic                                     cur_frame_q;
  logic            [PSET_W-1:0]             cur_pset_q;
  csd_params_t                              cur_params;
  logic            [ PSETS-1:0]             eof_seen_q;
  logic            [ PSETS-1:0][LINE_W-1:0] eof_lines_q;
  logic            [FROW_W-1:0]             rows_total;
  logic            [  FB_W-1:0]             cols_total;
  logic                                     frame_start_d;
  logic                                     frame_end_d;
  logic                                     drop_d;
  logic                                     beat_ok;
  csd_sparse_row_t                          sparse;

  logic                                     unused_inputs;

  assign sparse = lmatch_dense_sparse;

  assign cur_params = csr_all_params[cur_pset_q];
  assign unused_inputs = ^{in_all_eof.frame, in_all_eof.bad, cur_params};
  assign cols_total = FB_W'(cur_params.width >> 2);

  always_comb begin
    if (eof_seen_q[cur_pset_q]) begin
      rows_total = FROW_W'({eof_lines_q[cur_pset_q] >> 4, 2'b00});
    end else begin
      rows_total = FROW_W'(cur_params.height >> 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eof_seen_q  <= '0;
      eof_lines_q <= '0;
    end else begin
      if (in_all_sof_valid) begin
        eof_seen_q[in_all_sof_pset] <= 1'b0;
      end
      if (in_all_eof_valid) begin
        eof_seen_q[in_all_eof.pset]  <= 1'b1;
        eof_lines_q[in_all_eof.pset] <= in_all_eof.lines;
      end
    end
  end

  // Frame start and end
  // Between frames the first beat of any frame's row 0 starts the next one, because
  // csd_lmatch sends a new frame only once we have finished the one before. A new
  // frame in our slot means csd_lmatch has given up on ours, so we drop it as soon
  // as the fill and the median are idle.
  assign frame_start_d = !work_q && lmatch_dense_sparse_valid && !drop_d
                         && (sparse.row == '0) && (sparse.col == '0);
  assign drop_d = work_q && in_all_sof_valid && (in_all_sof_pset == cur_pset_q);
  assign beat_ok = frame_start_d
                   || (work_q && !drop_d && !drop_q && (sparse.frame == cur_frame_q)
                       && (sparse.pset == cur_pset_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q <= 1'b0;
      drop_q <= 1'b0;
      cur_frame_q <= 1'b0;
      cur_pset_q <= '0;
    end else begin
      if (frame_start_d) begin
        work_q <= 1'b1;
        cur_frame_q <= sparse.frame;
        cur_pset_q <= sparse.pset;
      end else if (frame_end_d) begin
        work_q <= 1'b0;
      end
      if (drop_d) begin
        drop_q <= 1'b1;
      end else if (frame_end_d) begin
        drop_q <= 1'b0;
      end
    end
  end

  // Row counters
  logic        [     FROW_W-1:0]                      fill_next_q;
  logic        [     FROW_W-1:0]                      med_next_q;
  logic                                               fill_done_d;

  // Staging write, with the previous kept sample of every column
  logic                                               stage_slot;
  logic        [     FIELDS-1:0]                      prev_valid_q;
  logic        [       FB_W-1:0]                      prev_col_q     [FIELDS];
  logic        [        D_W-1:0]                      prev_d_q       [FIELDS];
  csd_sparse_t                                        sparse_field   [FIELDS];
  stage_word_t                                        stage_wdata;
  logic        [     FIELDS-1:0]                      prev_valid_d;
  logic        [STAGE_SLOTS-1:0]                      stage_full_q;
  logic        [STAGE_SLOTS-1:0][FROW_W-1:0]          stage_row_q;
  logic        [STAGE_SLOTS-1:0][FIELDS-1:0]          stage_any_q;
  logic        [STAGE_SLOTS-1:0][FIELDS-1:0][D_W-1:0] stage_last_d_q;
  logic                                               fill_slot_q;

  assign stage_slot = sparse.row[0];
  assign sparse_field[FIELD_LR] = sparse.lr;
  assign sparse_field[FIELD_RL] = sparse.rl;

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      stage_wdata[f].kept = sparse_field[f].kept;
      stage_wdata[f].d = sparse_field[f].d;
      stage_wdata[f].has_prev = prev_valid_q[f] && (sparse.col != '0);
      stage_wdata[f].prev_col = prev_col_q[f];
      stage_wdata[f].prev_d = prev_d_q[f];
      prev_valid_d[f] = stage_wdata[f].has_prev || sparse_field[f].kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= '0;
      for (int f = 0; f < FIELDS; f++) begin
        prev_col_q[f] <= '0;
        prev_d_q[f]   <= '0;
      end
    end else if (lmatch_dense_sparse_valid) begin
      prev_valid_q <= prev_valid_d;
      for (int f = 0; f < FIELDS; f++) begin
        if (sparse_field[f].kept) begin
          prev_col_q[f] <= sparse.col;
          prev_d_q[f]   <= sparse_field[f].d;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_full_q <= '0;
      for (int s = 0; s < STAGE_SLOTS; s++) begin
        stage_row_q[s] <= '0;
        stage_any_q[s] <= '0;
        for (int f = 0; f < FIELDS; f++) begin
          stage_last_d_q[s][f] <= '0;
        end
      end
    end else begin
      for (int s = 0; s < STAGE_SLOTS; s++) begin
        if (lmatch_dense_sparse_valid && beat_ok && sparse.last && stage_slot == 1'(s)) begin
          stage_full_q[s] <= 1'b1;
          stage_row_q[s]  <= sparse.row;
          stage_any_q[s]  <= prev_valid_d;
          for (int f = 0; f < FIELDS; f++) begin
            stage_last_d_q[s][f] <= sparse_field[f].kept ? sparse_field[f].d : prev_d_q[f];
          end
        end else if ((fill_done_d && fill_slot_q == 1'(s)) || frame_end_d) begin
          stage_full_q[s] <= 1'b0;
        end
      end
    end
  end

  // Writes past the free mark go ahead and are counted
  logic overrun_d;

  assign overrun_d = lmatch_dense_sparse_valid && sparse.last
                     && (!beat_ok || ROWC_W'(sparse.row) >= ROWC_W'(fill_next_q) + ROWC_W'(2));

  always_comb begin
    dense_csr_evt = '0;
    dense_csr_evt.frame = sparse.frame;
    dense_csr_evt.pset = sparse.pset;
    dense_csr_evt.overrun = overrun_d;
  end

  // Free mark, registered at the port
  // It follows the next values of work_q, cur_frame_q and fill_next_q, so the
  // mark is the same in every cycle as one taken from them directly. Between
  // frames it is not valid and lets rows 0 and 1 of the next frame in.
  logic              free_valid_q;
  logic              free_frame_q;
  logic [FROW_W-1:0] free_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_frame_q <= 1'b0;
      free_row_q   <= FROW_W'(2);
    end else if (frame_start_d) begin
      free_valid_q <= 1'b1;
      free_frame_q <= sparse.frame;
    end else if (frame_end_d) begin
      free_valid_q <= 1'b0;
      free_row_q   <= FROW_W'(2);
    end else if (fill_done_d) begin
      free_row_q <= fill_next_q + FROW_W'(3);
    end
  end

  assign dense_lmatch_free = '{valid: free_valid_q, frame: free_frame_q, row: free_row_q};

  // Fill sequencing, columns read from the last one down
  logic              fill_busy_q;
  logic              fill_read_q;
  logic [  FB_W-1:0] fill_col_q;
  logic              fill_first_q;
  logic [RING_W-1:0] fill_ring_slot_q;
  logic [FIELDS-1:0] fill_any_q;
  logic [   D_W-1:0] fill_last_d_q    [FIELDS];
  logic              fill_start_d;
  logic              fill_ring_room;

  assign fill_ring_room = ROWC_W'(fill_next_q) < ROWC_W'(med_next_q) + ROWC_W'(5);
  assign fill_start_d = !fill_busy_q && stage_full_q[fill_next_q[0]]
                        && stage_row_q[fill_next_q[0]] == fill_next_q
                        && fill_next_q < rows_total && fill_ring_room && work_q && !drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q <= 1'b0;
      fill_read_q <= 1'b0;
      fill_col_q <= '0;
      fill_first_q <= 1'b0;
      fill_slot_q <= 1'b0;
      fill_ring_slot_q <= '0;
      fill_any_q <= '0;
      fill_last_d_q[0] <= '0;
      fill_last_d_q[1] <= '0;
    end else begin
      if (fill_start_d) begin
        fill_busy_q <= 1'b1;
        fill_read_q <= 1'b1;
        fill_col_q <= cols_total - 1'b1;
        fill_first_q <= 1'b1;
        fill_slot_q <= fill_next_q[0];
        fill_ring_slot_q <= fill_next_q[RING_W-1:0];
        fill_any_q <= stage_any_q[fill_next_q[0]];
        for (int f = 0; f < FIELDS; f++) begin
          fill_last_d_q[f] <= stage_last_d_q[fill_next_q[0]][f];
        end
      end else if (fill_read_q) begin
        fill_first_q <= 1'b0;
        fill_col_q   <= fill_col_q - 1'b1;
        if (fill_col_q == '0) begin
          fill_read_q <= 1'b0;
        end
      end
      if (fill_done_d) begin
        fill_busy_q <= 1'b0;
      end
    end
  end

  // Staging RAMs
  stage_word_t [STAGE_SLOTS-1:0] stage_rdata;

  for (genvar s = 0; s < STAGE_SLOTS; s++) begin : g_stage
    logic stage_write;
    logic stage_read;

    assign stage_write = lmatch_dense_sparse_valid && stage_slot == 1'(s);
    assign stage_read  = fill_read_q && fill_slot_q == 1'(s);

    csd_ram_sp #(
        .WIDTH($bits(stage_word_t)),
        .DEPTH(FBLOCKS_MAX)
    ) u_stage_ram (
        .clk      (clk),
        .ram_en   (stage_write || stage_read),
        .ram_we   (stage_write),
        .ram_addr (stage_write ? sparse.col[COL_AW-1:0] : fill_col_q[COL_AW-1:0]),
        .ram_wdata(stage_wdata),
        .ram_rdata(stage_rdata[s])
    );
  end

  // Fill datapaths, one per field
  logic                   fill_valid_s1;
  logic                   fill_first_s1;
  logic        [FB_W-1:0] fill_col_s1;
  stage_word_t            fill_word_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_s1 <= 1'b0;
      fill_first_s1 <= 1'b0;
      fill_col_s1   <= '0;
    end else begin
      fill_valid_s1 <= fill_read_q;
      if (fill_read_q) begin
        fill_first_s1 <= fill_first_q;
        fill_col_s1   <= fill_col_q;
      end
    end
  end

  assign fill_word_s1 = stage_rdata[fill_slot_q];

  logic       [FIELDS-1:0]            fill_out_valid;
  logic       [FIELDS-1:0]            fill_out_last;
  logic       [  FB_W-1:0]            fill_out_col   [FIELDS];
  logic       [FIELDS-1:0][GROUP-1:0] fill_out_flag;
  logic       [FIELDS-1:0][GROUP-1:0] fill_out_gap;
  logic       [ GROUP-1:0][  D_W-1:0] fill_out_d     [FIELDS];
  ring_word_t                         ring_wdata;

  for (genvar f = 0; f < FIELDS; f++) begin : g_fill
    csd_dense_fill u_fill (
        .clk                  (clk),
        .rst_n                (rst_n),
        .stage_fill_valid     (fill_valid_s1),
        .stage_fill_first     (fill_first_s1),
        .stage_fill_last      (fill_col_s1 == '0),
        .stage_fill_col       (fill_col_s1),
        .stage_fill_kept      (fill_word_s1[f].kept),
        .stage_fill_d         (fill_word_s1[f].d),
        .stage_fill_has_prev  (fill_word_s1[f].has_prev),
        .stage_fill_prev_col  (fill_word_s1[f].prev_col),
        .stage_fill_prev_d    (fill_word_s1[f].prev_d),
        .stage_fill_row_any   (fill_any_q[f]),
        .stage_fill_row_last_d(fill_last_d_q[f]),
        .fill_ring_valid      (fill_out_valid[f]),
        .fill_ring_last       (fill_out_last[f]),
        .fill_ring_col        (fill_out_col[f]),
        .fill_ring_flag       (fill_out_flag[f]),
        .fill_ring_gap        (fill_out_gap[f]),
        .fill_ring_d          (fill_out_d[f])
    );

    for (genvar k = 0; k < GROUP; k++) begin : g_pix
      assign ring_wdata.px[f][k] = '{flag: fill_out_flag[f][k], d: fill_out_d[f][k]};
    end
  end

  logic unused_gap_rl;

  assign ring_wdata.gap = fill_out_gap[FIELD_LR];
  assign unused_gap_rl = ^fill_out_gap[FIELD_RL];

  assign fill_done_d = fill_out_valid[FIELD_LR] && fill_out_last[FIELD_LR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_next_q <= '0;
    end else if (frame_end_d) begin
      fill_next_q <= '0;
    end else if (fill_done_d) begin
      fill_next_q <= fill_next_q + 1'b1;
    end
  end

  // Empty rows of the ring
  logic [RING_ROWS-1:0] ring_empty_q[FIELDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_empty_q[0] <= '1;
      ring_empty_q[1] <= '1;
    end else if (fill_done_d) begin
      for (int f = 0; f < FIELDS; f++) begin
        ring_empty_q[f][fill_ring_slot_q] <= !fill_any_q[f];
      end
    end
  end

  // Median sequencing
  med_state_e              med_state_q;
  logic       [    XW-1:0] med_x_q;
  logic       [RING_W-1:0] tap_slot_q        [  TAPS];
  logic       [RING_W-1:0] tap_pick_q        [FIELDS] [TAPS];
  logic       [FIELDS-1:0] tap_zero_q;
  logic       [FIELDS-1:0] tap_near_q;
  logic       [  TAPS-1:0] tap_keep_q        [FIELDS];
  logic       [FIELDS-1:0] tap_above_open_q;
  logic       [FIELDS-1:0] tap_below_open_q;
  logic       [FIELDS-1:0] tap_check_above_q;
  logic       [FIELDS-1:0] tap_check_below_q;
  logic                    med_start_d;
  logic                    med_last_d;
  logic                    med_fuse_ready;
  logic       [FROW_W-1:0] med_need_row;

  assign med_need_row = (ROWC_W'(med_next_q) + ROWC_W'(3) < ROWC_W'(rows_total))
                        ? med_next_q + FROW_W'(3) : rows_total - 1'b1;
  assign med_start_d = med_state_q == MED_IDLE && work_q && !drop_q && med_next_q < rows_total
                       && fill_next_q > med_need_row && med_fuse_ready;
  assign med_last_d = med_state_q == MED_RUN && med_x_q == cur_params.width - 1'b1;
  assign frame_end_d = work_q && (med_state_q == MED_IDLE) && !fill_busy_q
                       && ((med_next_q >= rows_total) || drop_q);

  // Tap rows clamped to the frame, then empty rows replaced from the centre out
  logic [RING_W-1:0] tap_slot_d        [  TAPS];
  logic [RING_W-1:0] tap_pick_d        [FIELDS] [TAPS];
  logic [FIELDS-1:0] tap_zero_d;
  logic [FIELDS-1:0] tap_near_d;
  logic [  TAPS-1:0] tap_keep_d        [FIELDS];
  logic [FIELDS-1:0] tap_above_open_d;
  logic [FIELDS-1:0] tap_below_open_d;
  logic [FIELDS-1:0] tap_check_above_d;
  logic [FIELDS-1:0] tap_check_below_d;
  logic              row_above_in;
  logic              row_below_in;

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      logic signed [ROWC_W:0] row_t;
      row_t = $signed({2'b00, med_next_q}) + (ROWC_W + 1)'(t) - (ROWC_W + 1)'(CENTRE);
      if (row_t < 0) begin
        tap_slot_d[t] = '0;
      end else if (row_t >= $signed({2'b00, rows_total})) begin
        tap_slot_d[t] = RING_W'(rows_total - 1'b1);
      end else begin
        tap_slot_d[t] = RING_W'(row_t);
      end
    end
  end

  // The row below comes first, because the first rows of an object are the
  // ones that the drop rule of the local matcher empties.
  localparam int unsigned SEARCH[TAPS] = '{3, 4, 2, 5, 1, 6, 0};

  assign row_above_in = med_next_q != '0;
  assign row_below_in = ROWC_W'(med_next_q) + ROWC_W'(1) < ROWC_W'(rows_total);

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      logic [RING_W-1:0] fallback;
      logic              found;
      logic              own_filled;
      logic              above_filled;
      logic              below_filled;
      fallback = '0;
      found = 1'b0;
      for (int i = TAPS - 1; i >= 0; i--) begin
        if (!ring_empty_q[f][tap_slot_q[SEARCH[i]]]) begin
          fallback = tap_slot_q[SEARCH[i]];
          found = 1'b1;
        end
      end
      own_filled = !ring_empty_q[f][tap_slot_q[CENTRE]];
      above_filled = row_above_in && !ring_empty_q[f][tap_slot_q[CENTRE-1]];
      below_filled = row_below_in && !ring_empty_q[f][tap_slot_q[CENTRE+1]];
      tap_zero_d[f] = !found;
      // An empty row takes the flags of the row below only between two filled rows
      tap_near_d[f] = own_filled || (above_filled && below_filled);
      tap_above_open_d[f] = !row_above_in || above_filled;
      tap_below_open_d[f] = !row_below_in || below_filled;
      tap_check_below_d[f] = own_filled && row_above_in && !above_filled && below_filled;
      tap_check_above_d[f] = own_filled && row_below_in && !below_filled && above_filled;
      for (int t = 0; t < TAPS; t++) begin
        tap_pick_d[f][t] = ring_empty_q[f][tap_slot_q[t]] ? fallback : tap_slot_q[t];
        tap_keep_d[f][t] = !ring_empty_q[f][tap_slot_q[t]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      med_state_q <= MED_IDLE;
      med_x_q <= '0;
      med_next_q <= '0;
      tap_zero_q <= '0;
      tap_near_q <= '0;
      tap_above_open_q <= '0;
      tap_below_open_q <= '0;
      tap_check_above_q <= '0;
      tap_check_below_q <= '0;
      tap_keep_q[0] <= '0;
      tap_keep_q[1] <= '0;
      for (int t = 0; t < TAPS; t++) begin
        tap_slot_q[t] <= '0;
        tap_pick_q[0][t] <= '0;
        tap_pick_q[1][t] <= '0;
      end
    end else begin
      case (med_state_q)
        MED_IDLE: begin
          if (med_start_d) begin
            med_state_q <= MED_MAP;
          end
        end
        MED_MAP: begin
          tap_slot_q  <= tap_slot_d;
          med_state_q <= MED_PICK;
        end
        MED_PICK: begin
          tap_pick_q <= tap_pick_d;
          tap_zero_q <= tap_zero_d;
          tap_near_q <= tap_near_d;
          tap_keep_q <= tap_keep_d;
          tap_above_open_q <= tap_above_open_d;
          tap_below_open_q <= tap_below_open_d;
          tap_check_above_q <= tap_check_above_d;
          tap_check_below_q <= tap_check_below_d;
          med_x_q <= '0;
          med_state_q <= MED_RUN;
        end
        default: begin
          med_x_q <= med_x_q + 1'b1;
          if (med_last_d) begin
            med_state_q <= MED_IDLE;
            med_next_q  <= med_next_q + 1'b1;
          end
        end
      endcase
      if (frame_end_d) begin
        med_next_q <= '0;
      end
    end
  end

  // Ring of filled rows, one bank per row slot
  ring_word_t [RING_ROWS-1:0] ring_rdata;
  logic                       ring_fill_we;

  assign ring_fill_we = fill_out_valid[FIELD_LR];

  for (genvar r = 0; r < RING_ROWS; r++) begin : g_ring
    logic ring_write;
    logic ring_read;

    assign ring_write = ring_fill_we && fill_ring_slot_q == RING_W'(r);
    assign ring_read  = med_state_q == MED_RUN;

    csd_ram_sp #(
        .WIDTH($bits(ring_word_t)),
        .DEPTH(FBLOCKS_MAX)
    ) u_ring_ram (
        .clk      (clk),
        .ram_en   (ring_write || ring_read),
        .ram_we   (ring_write),
        .ram_addr (ring_write ? fill_out_col[FIELD_LR][COL_AW-1:0] : med_x_q[COL_AW+1:2]),
        .ram_wdata(ring_wdata),
        .ram_rdata(ring_rdata[r])
    );
  end

  // Tap gather
  logic                       med_valid_s1;
  logic                       med_last_s1;
  logic [    XW-1:0]          med_x_s1;
  logic                       tap_valid_s2;
  logic [ TAG_W-1:0]          tap_tag_s2;
  logic [  TAPS-1:0][D_W-1:0] tap_d_s2           [FIELDS];
  logic [FIELDS-1:0]          tap_flag_s2;
  logic [  TAPS-1:0]          tap_ok_s2          [FIELDS];
  logic [FIELDS-1:0]          tap_own_s2;
  logic [FIELDS-1:0]          tap_above_open_s2;
  logic [FIELDS-1:0]          tap_below_open_s2;
  logic [FIELDS-1:0]          tap_check_above_s2;
  logic [FIELDS-1:0]          tap_check_below_s2;
  logic                       tap_gap_s2;
  logic                       tap_above_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      med_valid_s1 <= 1'b0;
      tap_valid_s2 <= 1'b0;
    end else begin
      med_valid_s1 <= med_state_q == MED_RUN;
      tap_valid_s2 <= med_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (med_state_q == MED_RUN) begin
      med_last_s1 <= med_last_d;
      med_x_s1 <= med_x_q;
    end
  end

  always_ff @(posedge clk) begin
    if (med_valid_s1) begin
      tap_tag_s2 <= {med_last_s1, med_x_s1};
      for (int f = 0; f < FIELDS; f++) begin
        for (int t = 0; t < TAPS; t++) begin
          tap_d_s2[f][t] <= tap_zero_q[f] ? '0
                            : ring_rdata[tap_pick_q[f][t]].px[f][med_x_s1[1:0]].d;
          // Only the filled rows of the window take part in the consensus
          tap_ok_s2[f][t] <= !tap_zero_q[f] && tap_keep_q[f][t]
                                && ring_rdata[tap_pick_q[f][t]].px[f][med_x_s1[1:0]].flag;
        end
        tap_own_s2[f] <= ring_rdata[tap_slot_q[CENTRE]].px[f][med_x_s1[1:0]].flag;
        tap_above_open_s2[f] <= tap_above_open_q[f];
        tap_below_open_s2[f] <= tap_below_open_q[f];
        tap_check_above_s2[f] <= tap_check_above_q[f];
        tap_check_below_s2[f] <= tap_check_below_q[f];
        tap_flag_s2[f] <= !tap_zero_q[f] && tap_near_q[f]
                          && ring_rdata[tap_pick_q[f][CENTRE]].px[f][med_x_s1[1:0]].flag;
      end
      // Row 0 has no row above, so its long gaps stay invalid
      tap_gap_s2   <= med_next_q != '0 && ring_rdata[tap_slot_q[CENTRE]].gap[med_x_s1[1:0]];
      tap_above_s2 <= ring_rdata[tap_slot_q[CENTRE-1]].px[FIELD_LR][med_x_s1[1:0]].flag;
    end
  end

  // Median per field
  logic [FIELDS-1:0] median_valid;
  logic [TAG_W-1:0]  median_tag [FIELDS];
  logic [D_W-1:0]    median_d [FIELDS];
  logic [FIELDS-1:0] median_flag;

  for (genvar f = 0; f < FIELDS; f++) begin : g_median
    csd_dense_median #(
        .TAG_W(TAG_W)
    ) u_median (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .tap_median_valid      (tap_valid_s2),
        .tap_median_tag        (tap_tag_s2),
        .tap_median_d          (tap_d_s2[f]),
        .tap_median_valid_taps (tap_ok_s2[f]),
        .tap_median_own        (tap_own_s2[f]),
        .tap_median_flag       (tap_flag_s2[f]),
        .tap_median_gap        (f == FIELD_LR && tap_gap_s2),
        .tap_median_above      (f == FIELD_LR && tap_above_s2),
        .tap_median_above_open (tap_above_open_s2[f]),
        .tap_median_below_open (tap_below_open_s2[f]),
        .tap_median_check_above(tap_check_above_s2[f]),
        .tap_median_check_below(tap_check_below_s2[f]),
        .median_fuse_valid     (median_valid[f]),
        .median_fuse_tag       (median_tag[f]),
        .median_fuse_d         (median_d[f]),
        .median_fuse_flag      (median_flag[f])
    );
  end

  // Fusion
  csd_dense_fuse u_fuse (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .median_fuse_start       (med_state_q == MED_PICK),
      .median_fuse_frame       (cur_frame_q),
      .median_fuse_pset        (cur_pset_q),
      .median_fuse_row         (med_next_q),
      .median_fuse_width       (cur_params.width),
      .median_fuse_offset      (cur_params.offset),
      .median_fuse_valid       (median_valid[FIELD_LR]),
      .median_fuse_x           (median_tag[FIELD_LR][XW-1:0]),
      .median_fuse_last        (median_tag[FIELD_LR][XW]),
      .median_fuse_ml          (median_d[FIELD_LR]),
      .median_fuse_fl          (median_flag[FIELD_LR]),
      .median_fuse_mr          (median_d[FIELD_RL]),
      .median_fuse_fr          (median_flag[FIELD_RL]),
      .fuse_median_ready       (med_fuse_ready),
      .dense_path_fused_valid  (dense_path_fused_valid),
      .dense_path_fused        (dense_path_fused),
      .dense_tstore_prior_valid(dense_tstore_prior_valid),
      .dense_tstore_prior      (dense_tstore_prior)
  );

endmodule
