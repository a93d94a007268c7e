// Luma tile port of the local matcher
//
// Lanes post one window fetch each, and a round-robin arbiter hands the port
// to one lane for its whole burst. The burst engine clamps every word to the
// line, and returning words get their edge pixels replicated and rows below
// the frame's last line replaced before they are written into the lane.

module csd_lmatch_tile
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input csd_lmatch_ctx_t ctx,

    // Lane fetches
    input  logic              [LANES-1:0] lane_tile_req,
    input  csd_lmatch_fetch_t [LANES-1:0] lane_tile_fetch,
    output logic              [LANES-1:0] tile_lane_ack,
    output logic              [LANES-1:0] tile_lane_fill_valid,
    output csd_lmatch_fill_t              tile_lane_fill,

    // Luma tile port
    output logic            lmatch_lbuf_tile_req,
    output csd_ltile_addr_t lmatch_lbuf_tile_addr,
    input  logic            lbuf_lmatch_tile_gnt,
    input  logic            lbuf_lmatch_tile_rvalid,
    input  csd_ltile_t      lbuf_lmatch_tile,

    output logic              tile_ctrl_idle,
    output logic [LANE_W-1:0] tile_burst_owner,
    output logic              tile_burst_end
);

  typedef struct packed {
    logic [LANE_W-1:0] lane;
    logic              rl;
    logic [SLOT_W-1:0] slot;
    logic              strip_lo;
    logic              strip_hi;
    logic              ref_en;
    logic              ref_lo;
    logic              ref_hi;
    logic              last;
  } tag_t;

  localparam int unsigned CAM_LEFT = 0;
  localparam int unsigned CAM_RIGHT = 1;
  // A taken read can wait in csd_lbuf before its LBUF_RD_LAT cycles start, and
  // no read is taken while one waits.
  localparam int unsigned TAG_DEPTH = LBUF_RD_LAT + 2;
  localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1);

  function automatic logic [YCW_W-1:0] clamp_word(input logic signed [WORD_W-1:0] word,
                                                  input logic signed [WORD_W-1:0] last_word);
    logic [YCW_W-1:0] clamped;
    clamped = YCW_W'(word);
    if (word < 0) begin
      clamped = '0;
    end else if (word > last_word) begin
      clamped = YCW_W'(last_word);
    end
    return clamped;
  endfunction

  function automatic csd_lmatch_word_t shape(
      input logic [WIN_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] tile_rows,
      input logic [WIN_ROWS-1:0][RROW_W-1:0] row_map, input logic below, input logic above);
    csd_lmatch_word_t word;
    logic [WORD_PIX-1:0][LUMA_W-1:0] row;
    for (int r = 0; r < WIN_ROWS; r++) begin
      row = tile_rows[WIN_ROWS-1];
      for (int t = 0; t < WIN_ROWS - 1; t++) begin
        if (row_map[r] == RROW_W'(t)) begin
          row = tile_rows[t];
        end
      end
      for (int e = 0; e < WORD_PIX; e++) begin
        if (below) begin
          word[r][e] = row[0];
        end else if (above) begin
          word[r][e] = row[WORD_PIX-1];
        end else begin
          word[r][e] = row[e];
        end
      end
    end
    return word;
  endfunction

  // Burst state
  logic busy_q;
  logic [LANE_W-1:0] owner_q;
  logic rl_q;
  logic split_q;
  logic [BURST_W-1:0] words_q;
  logic [BURST_W-1:0] count_q;
  logic signed [WORD_W-1:0] strip_word_q;
  logic signed [WORD_W-1:0] strip_b_q;
  logic signed [WORD_W-1:0] ref_word_q;
  logic [LANE_W-1:0] rr_q;
  logic signed [WORD_W-1:0] last_word;
  logic granted;
  logic burst_end;
  logic load;
  logic pick_valid;
  logic [LANE_W-1:0] pick_lane;
  logic signed [WORD_W-1:0] strip_next;
  logic signed [WORD_W-1:0] ref_next;
  csd_lmatch_fetch_t pick_fetch;
  logic [YCW_W-1:0] word_l_q;
  logic [YCW_W-1:0] word_r_q;

  // Return path
  tag_t take_tag;
  logic [$bits(tag_t)-1:0] tag_rdata;
  logic tag_empty;
  logic tag_full;
  logic [TAG_CNT_W-1:0] tag_count;
  tag_t ret_tag_q;
  logic [CAMS-1:0][WIN_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] ret_rows_q;

  assign last_word = WORD_W'(ctx.width >> 3) - WORD_W'(1);
  assign granted = busy_q && lbuf_lmatch_tile_gnt;
  assign burst_end = granted && (count_q == words_q - 1'b1);
  assign load = (!busy_q || burst_end) && pick_valid;

  // Round-robin pick, first request at or after the pointer
  // The acknowledge leaves from a register, so a lane still shows the request we
  // took in the cycle before, and it is masked here.
  always_comb begin
    logic [2**LANE_W-1:0] req_pad;
    logic [LANE_W:0] index;
    req_pad = '0;
    req_pad[LANES-1:0] = lane_tile_req & ~tile_lane_ack;
    pick_valid = 1'b0;
    pick_lane = '0;
    for (int n = LANES - 1; n >= 0; n--) begin
      index = {1'b0, rr_q} + (LANE_W + 1)'(n);
      if (index >= (LANE_W + 1)'(LANES)) begin
        index = index - (LANE_W + 1)'(LANES);
      end
      if (req_pad[index[LANE_W-1:0]]) begin
        pick_valid = 1'b1;
        pick_lane  = index[LANE_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      rr_q <= '0;
      tile_lane_ack <= '0;
    end else begin
      tile_lane_ack <= '0;
      if (load) begin
        tile_lane_ack[pick_lane] <= 1'b1;
      end
      if (load) begin
        busy_q <= 1'b1;
        rr_q   <= (pick_lane == LANE_W'(LANES - 1)) ? '0 : pick_lane + 1'b1;
      end else if (burst_end) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign pick_fetch = lane_tile_fetch[pick_lane];
  assign strip_next = (split_q && (count_q == BURST_W'(STRIP_WORDS / 2 - 1)))
                    ? strip_b_q : strip_word_q + 1'b1;
  assign ref_next = ref_word_q + 1'b1;

  // Tile request
  // The clamped word addresses are registered along with the words they come
  // from, so that the address port leaves csd_lmatch from flops.
  always_ff @(posedge clk) begin
    if (load) begin
      owner_q <= pick_lane;
      rl_q <= pick_fetch.rl;
      split_q <= pick_fetch.split;
      words_q <= pick_fetch.words;
      count_q <= '0;
      strip_word_q <= pick_fetch.strip_a;
      strip_b_q <= pick_fetch.strip_b;
      ref_word_q <= pick_fetch.ref_word;
      word_l_q <= clamp_word(pick_fetch.rl ? pick_fetch.strip_a : pick_fetch.ref_word, last_word);
      word_r_q <= clamp_word(pick_fetch.rl ? pick_fetch.ref_word : pick_fetch.strip_a, last_word);
    end else if (granted) begin
      count_q <= count_q + 1'b1;
      strip_word_q <= strip_next;
      ref_word_q <= ref_next;
      word_l_q <= clamp_word(rl_q ? strip_next : ref_next, last_word);
      word_r_q <= clamp_word(rl_q ? ref_next : strip_next, last_word);
    end
  end

  assign lmatch_lbuf_tile_req = busy_q;
  assign lmatch_lbuf_tile_addr.seq0 = ctx.tile_seq0;
  assign lmatch_lbuf_tile_addr.word_l = word_l_q;
  assign lmatch_lbuf_tile_addr.word_r = word_r_q;
  assign tile_burst_owner = owner_q;
  assign tile_burst_end = burst_end;

  // Tag FIFO
  // csd_lbuf may hold a taken read back for a few cycles, so the return is not a
  // fixed number of cycles after the take.
  always_comb begin
    take_tag.lane = owner_q;
    take_tag.rl = rl_q;
    take_tag.slot = SLOT_W'(count_q);
    take_tag.strip_lo = (strip_word_q < 0);
    take_tag.strip_hi = (strip_word_q > last_word);
    take_tag.ref_en = (count_q < BURST_W'(REF_WORDS));
    take_tag.ref_lo = (ref_word_q < 0);
    take_tag.ref_hi = (ref_word_q > last_word);
    take_tag.last = burst_end;
  end

  csd_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (granted),
      .fifo_wdata(take_tag),
      .fifo_pop  (lbuf_lmatch_tile_rvalid),
      .fifo_rdata(tag_rdata),
      .fifo_empty(tag_empty),
      .fifo_full (tag_full),
      .fifo_count(tag_count)
  );

  // Input register
  // csd_lbuf selects the tile rows after its bank registers, so the words are
  // registered here before they are shaped.
  logic ret_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= lbuf_lmatch_tile_rvalid && !tag_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (lbuf_lmatch_tile_rvalid) begin
      ret_tag_q  <= tag_t'(tag_rdata);
      ret_rows_q <= lbuf_lmatch_tile;
    end
  end

  // Edge replication and row replacement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_lane_fill_valid <= '0;
    end else begin
      tile_lane_fill_valid <= '0;
      if (ret_valid_q) begin
        tile_lane_fill_valid[ret_tag_q.lane] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ret_valid_q) begin
      tile_lane_fill.lane <= ret_tag_q.lane;
      tile_lane_fill.rl <= ret_tag_q.rl;
      tile_lane_fill.slot <= ret_tag_q.slot;
      tile_lane_fill.ref_en <= ret_tag_q.ref_en;
      tile_lane_fill.last <= ret_tag_q.last;
      tile_lane_fill.strip <= shape(
          ret_rows_q[ret_tag_q.rl?CAM_LEFT : CAM_RIGHT],
          ctx.row_map,
          ret_tag_q.strip_lo,
          ret_tag_q.strip_hi
      );
      tile_lane_fill.refw <= shape(
          ret_rows_q[ret_tag_q.rl?CAM_RIGHT : CAM_LEFT],
          ctx.row_map,
          ret_tag_q.ref_lo,
          ret_tag_q.ref_hi
      );
    end
  end

  assign tile_ctrl_idle = !busy_q && tag_empty && !ret_valid_q && (tile_lane_fill_valid == '0);

  logic unused_tile;
  assign unused_tile = ^{ctx.offset, ctx.alpha, ctx.margin, tag_full, tag_count};

endmodule
