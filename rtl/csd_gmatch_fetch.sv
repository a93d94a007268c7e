// Tile fetch and column feed of the global matcher
//
// Each search descriptor becomes a run of tile reads, one per 8-column group of the
// search range in stream order, carrying the reference group of the other camera on
// the first reads. Small word FIFOs absorb the read latency, and the feed turns their
// heads into one reference and one search column per cycle, stalling the whole array
// when a word is late, so that the columns of one search reach the array unbroken.

module csd_gmatch_fetch
  import csd_pkg::*;
  import csd_gmatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Searches
    input  logic     ctrl_fetch_desc_valid,
    input  gm_desc_t ctrl_fetch_desc,
    output logic     fetch_ctrl_desc_ready,

    // Decimated tiles
    output logic            gmatch_lbuf_tile_req,
    output csd_dtile_addr_t gmatch_lbuf_tile_addr,
    input  logic            lbuf_gmatch_tile_gnt,
    input  logic            lbuf_gmatch_tile_rvalid,
    input  csd_dtile_t      lbuf_gmatch_tile,

    // Array feed
    output logic       [GM_ADV_COPIES-1:0] feed_array_advance,
    output gm_token_t                      feed_array_token,
    output gm_column_t                     feed_array_search
);

  localparam int unsigned DESC_W = $bits(gm_desc_t);
  localparam int unsigned WORD_W = $bits(gm_word_t);
  localparam int unsigned DCNT_W = $clog2(GM_DESC_DEPTH + 1);
  localparam int unsigned WCNT_W = $clog2(GM_WORD_DEPTH + 1);
  localparam int unsigned GROUPS_MAX = (GM_SPAN + 7) / 8 + 1;
  localparam int unsigned GCNT_W = $clog2(GROUPS_MAX + 1);
  localparam int unsigned CAM_LEFT = 0;
  localparam int unsigned CAM_RIGHT = 1;
  // A taken read can wait one cycle or more in csd_lbuf before its LBUF_RD_LAT
  // cycles start, and no read is taken while one waits.
  localparam int unsigned FLIGHT_DEPTH = LBUF_RD_LAT + 2;
  localparam int unsigned FLIGHT_CNT_W = $clog2(FLIGHT_DEPTH + 1);

  // Descriptor queues, one per consumer
  logic                                desc_push;
  logic                                rq_desc_pop;
  logic            [       DESC_W-1:0] rq_desc_rdata;
  logic                                rq_desc_empty;
  logic                                rq_desc_full;
  logic            [       DCNT_W-1:0] rq_desc_count;
  logic                                fd_desc_pop;
  logic            [       DESC_W-1:0] fd_desc_rdata;
  logic                                fd_desc_empty;
  logic                                fd_desc_full;
  logic            [       DCNT_W-1:0] fd_desc_count;
  gm_desc_t                            rq_desc_head;
  gm_desc_t                            fd_desc_head;

  // Request generator
  logic                                rq_active_q;
  logic                                rq_dir_q;
  logic            [       LSEQ_W-1:0] rq_seq0_q;
  logic            [       DECW_W-1:0] rq_last_word_q;
  logic signed     [   GM_GROUP_W-1:0] rq_search_group_q;
  logic signed     [   GM_GROUP_W-1:0] rq_ref_group_q;
  logic            [       GCNT_W-1:0] rq_search_left_q;
  logic            [       GCNT_W-1:0] rq_ref_left_q;
  logic signed     [   GM_GROUP_W-1:0] load_search_first;
  logic signed     [   GM_GROUP_W-1:0] load_search_last;
  logic signed     [   GM_GROUP_W-1:0] load_ref_first;
  logic signed     [   GM_GROUP_W-1:0] load_ref_last;
  logic signed     [      GM_XS_W-1:0] load_search_end_x;
  logic signed     [      GM_XS_W-1:0] load_ref_end_x;
  logic                                rq_need_ref;
  logic                                rq_credit_ok;
  logic                                rq_slot_free;
  logic                                rq_issue;
  logic            [       DECW_W-1:0] rq_search_word;
  logic            [       DECW_W-1:0] rq_ref_word;
  logic                                tile_req_q;
  csd_dtile_addr_t                     tile_addr_q;
  logic                                tile_ref_q;
  logic                                tile_dir_q;
  logic            [       WCNT_W-1:0] search_used_q;
  logic            [       WCNT_W-1:0] ref_used_q;

  // Reads in flight
  logic                                tile_take;
  logic            [              1:0] flight_rdata;
  logic                                flight_empty;
  logic                                flight_full;
  logic            [ FLIGHT_CNT_W-1:0] flight_count;
  logic                                arrive_dir;
  logic                                arrive_ref;

  // Word queues
  logic                                search_push;
  logic                                search_pop;
  gm_word_t                            search_wdata;
  logic            [       WORD_W-1:0] search_rdata;
  logic                                search_empty;
  logic                                search_full;
  logic            [       WCNT_W-1:0] search_count;
  logic                                ref_push;
  logic                                ref_pop;
  gm_word_t                            ref_wdata;
  logic            [       WORD_W-1:0] ref_rdata;
  logic                                ref_empty;
  logic                                ref_full;
  logic            [       WCNT_W-1:0] ref_count;
  gm_word_t                            search_head;
  gm_word_t                            ref_head;

  // Feed
  logic                                fd_active_q;
  gm_desc_t                            fd_desc_q;
  logic            [    GM_SPAN_W-1:0] fd_t_q;
  logic signed     [      GM_XS_W-1:0] fd_search_x_q;
  logic signed     [      GM_XS_W-1:0] fd_ref_x_q;
  logic                                fd_ref_phase;
  logic                                fd_data_ok;
  logic                                fd_emit;
  logic                                fd_final;
  logic                                fd_search_end;
  logic                                fd_ref_end;
  logic            [              2:0] fd_search_element;
  logic            [              2:0] fd_ref_element;
  gm_token_t                           feed_token_d;
  gm_column_t                          feed_search_d;
  logic                                feed_advance_d;
  gm_token_t                           feed_token_q;
  gm_token_t                           feed_data_q;
  logic                                feed_valid_q;
  logic                                feed_first_q;
  logic                                feed_last_q;
  gm_column_t                          feed_search_q;
  logic            [GM_ADV_COPIES-1:0] feed_advance_q;

  // Descriptor queues
  assign fetch_ctrl_desc_ready = !rq_desc_full && !fd_desc_full;
  assign desc_push = ctrl_fetch_desc_valid && fetch_ctrl_desc_ready;
  assign rq_desc_head = gm_desc_t'(rq_desc_rdata);
  assign fd_desc_head = gm_desc_t'(fd_desc_rdata);

  csd_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(GM_DESC_DEPTH)
  ) u_rq_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (desc_push),
      .fifo_wdata(ctrl_fetch_desc),
      .fifo_pop  (rq_desc_pop),
      .fifo_rdata(rq_desc_rdata),
      .fifo_empty(rq_desc_empty),
      .fifo_full (rq_desc_full),
      .fifo_count(rq_desc_count)
  );

  csd_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(GM_DESC_DEPTH)
  ) u_fd_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (desc_push),
      .fifo_wdata(ctrl_fetch_desc),
      .fifo_pop  (fd_desc_pop),
      .fifo_rdata(fd_desc_rdata),
      .fifo_empty(fd_desc_empty),
      .fifo_full (fd_desc_full),
      .fifo_count(fd_desc_count)
  );

  // Group ranges of a new search
  always_comb begin
    if (rq_desc_head.dir) begin
      load_search_end_x = rq_desc_head.search_x0 - GM_XS_W'(GM_SPAN - 1);
      load_ref_end_x = rq_desc_head.ref_x0 - GM_XS_W'(GM_REF_COLS - 1);
    end else begin
      load_search_end_x = rq_desc_head.search_x0 + GM_XS_W'(GM_SPAN - 1);
      load_ref_end_x = rq_desc_head.ref_x0 + GM_XS_W'(GM_REF_COLS - 1);
    end
    load_search_first = GM_GROUP_W'($signed(rq_desc_head.search_x0) >>> 3);
    load_search_last = GM_GROUP_W'(load_search_end_x >>> 3);
    load_ref_first = GM_GROUP_W'($signed(rq_desc_head.ref_x0) >>> 3);
    load_ref_last = GM_GROUP_W'(load_ref_end_x >>> 3);
  end

  // Tile requests
  assign rq_desc_pop = !rq_active_q && !rq_desc_empty;
  assign rq_need_ref = (rq_ref_left_q != '0);
  assign rq_credit_ok = (search_used_q < WCNT_W'(GM_WORD_DEPTH))
      && (!rq_need_ref || (ref_used_q < WCNT_W'(GM_WORD_DEPTH)));
  assign rq_slot_free = !tile_req_q || lbuf_gmatch_tile_gnt;
  assign rq_issue = rq_active_q && rq_slot_free && rq_credit_ok;
  assign rq_search_word = gm_word(rq_search_group_q, rq_last_word_q);
  assign rq_ref_word = gm_word(rq_ref_group_q, rq_last_word_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_active_q <= 1'b0;
      rq_search_left_q <= '0;
      rq_ref_left_q <= '0;
      tile_req_q <= 1'b0;
    end else begin
      if (rq_desc_pop) begin
        rq_active_q <= 1'b1;
        rq_search_left_q <= GCNT_W'(rq_desc_head.dir ? load_search_first - load_search_last
                                                     : load_search_last - load_search_first) + 1'b1;
        rq_ref_left_q <= GCNT_W'(rq_desc_head.dir ? load_ref_first - load_ref_last
                                                  : load_ref_last - load_ref_first) + 1'b1;
      end else if (rq_issue) begin
        rq_active_q <= (rq_search_left_q != GCNT_W'(1));
        rq_search_left_q <= rq_search_left_q - 1'b1;
        if (rq_need_ref) begin
          rq_ref_left_q <= rq_ref_left_q - 1'b1;
        end
      end
      if (rq_issue) begin
        tile_req_q <= 1'b1;
      end else if (lbuf_gmatch_tile_gnt) begin
        tile_req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rq_desc_pop) begin
      rq_dir_q <= rq_desc_head.dir;
      rq_seq0_q <= rq_desc_head.seq0;
      rq_last_word_q <= rq_desc_head.last_word;
      rq_search_group_q <= load_search_first;
      rq_ref_group_q <= load_ref_first;
    end else if (rq_issue) begin
      rq_search_group_q <= rq_dir_q ? rq_search_group_q - 1'b1 : rq_search_group_q + 1'b1;
      rq_ref_group_q <= rq_dir_q ? rq_ref_group_q - 1'b1 : rq_ref_group_q + 1'b1;
    end
  end

  // Left to right reads the reference from the left camera, right to left from the right
  always_ff @(posedge clk) begin
    if (rq_issue) begin
      tile_addr_q.seq0 <= rq_seq0_q;
      tile_addr_q.word_l <= rq_dir_q ? rq_search_word : rq_ref_word;
      tile_addr_q.word_r <= rq_dir_q ? rq_ref_word : rq_search_word;
      tile_ref_q <= rq_need_ref;
      tile_dir_q <= rq_dir_q;
    end
  end

  assign gmatch_lbuf_tile_req  = tile_req_q;
  assign gmatch_lbuf_tile_addr = tile_addr_q;

  // Word credits, taken at the request and returned when the feed pops the word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_used_q <= '0;
      ref_used_q <= '0;
    end else begin
      if (rq_issue != search_pop) begin
        search_used_q <= rq_issue ? search_used_q + 1'b1 : search_used_q - 1'b1;
      end
      if ((rq_issue && rq_need_ref) != ref_pop) begin
        ref_used_q <= ref_pop ? ref_used_q - 1'b1 : ref_used_q + 1'b1;
      end
    end
  end

  // Reads in flight. csd_lbuf answers in order, after a wait that depends on
  // the other clients, so the direction and reference flag of each taken read
  // queue up until its tile comes back.
  assign tile_take = tile_req_q && lbuf_gmatch_tile_gnt;

  csd_fifo #(
      .WIDTH(2),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (tile_take),
      .fifo_wdata({tile_dir_q, tile_ref_q}),
      .fifo_pop  (lbuf_gmatch_tile_rvalid),
      .fifo_rdata(flight_rdata),
      .fifo_empty(flight_empty),
      .fifo_full (flight_full),
      .fifo_count(flight_count)
  );

  assign arrive_dir = flight_rdata[1];
  assign arrive_ref = flight_rdata[0];

  // Word queues
  assign search_push = lbuf_gmatch_tile_rvalid;
  assign search_wdata = arrive_dir ? lbuf_gmatch_tile[CAM_LEFT] : lbuf_gmatch_tile[CAM_RIGHT];
  assign ref_push = lbuf_gmatch_tile_rvalid && arrive_ref;
  assign ref_wdata = arrive_dir ? lbuf_gmatch_tile[CAM_RIGHT] : lbuf_gmatch_tile[CAM_LEFT];
  assign search_head = gm_word_t'(search_rdata);
  assign ref_head = gm_word_t'(ref_rdata);

  csd_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(GM_WORD_DEPTH)
  ) u_search_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (search_push),
      .fifo_wdata(search_wdata),
      .fifo_pop  (search_pop),
      .fifo_rdata(search_rdata),
      .fifo_empty(search_empty),
      .fifo_full (search_full),
      .fifo_count(search_count)
  );

  csd_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(GM_WORD_DEPTH)
  ) u_ref_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (ref_push),
      .fifo_wdata(ref_wdata),
      .fifo_pop  (ref_pop),
      .fifo_rdata(ref_rdata),
      .fifo_empty(ref_empty),
      .fifo_full (ref_full),
      .fifo_count(ref_count)
  );

  // Column feed
  assign fd_desc_pop = !fd_active_q && !fd_desc_empty;
  assign fd_ref_phase = (fd_t_q < GM_SPAN_W'(GM_REF_COLS));
  assign fd_data_ok = !search_empty && (!fd_ref_phase || !ref_empty);
  assign fd_emit = fd_active_q && fd_data_ok;
  assign fd_final = (fd_t_q == GM_SPAN_W'(GM_SPAN - 1));
  assign fd_search_end = fd_final
      || (fd_desc_q.dir ? (fd_search_x_q[2:0] == 3'd0) : (fd_search_x_q[2:0] == 3'd7));
  assign fd_ref_end = (fd_t_q == GM_SPAN_W'(GM_REF_COLS - 1))
      || (fd_desc_q.dir ? (fd_ref_x_q[2:0] == 3'd0) : (fd_ref_x_q[2:0] == 3'd7));
  assign search_pop = fd_emit && fd_search_end;
  assign ref_pop = fd_emit && fd_ref_phase && fd_ref_end;
  assign fd_search_element = gm_element(fd_search_x_q, fd_desc_q.last_word);
  assign fd_ref_element = gm_element(fd_ref_x_q, fd_desc_q.last_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_active_q <= 1'b0;
      fd_t_q <= '0;
    end else if (fd_desc_pop) begin
      fd_active_q <= 1'b1;
      fd_t_q <= '0;
    end else if (fd_emit) begin
      fd_active_q <= !fd_final;
      fd_t_q <= fd_t_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fd_desc_pop) begin
      fd_desc_q <= fd_desc_head;
      fd_search_x_q <= fd_desc_head.search_x0;
      fd_ref_x_q <= fd_desc_head.ref_x0;
    end else if (fd_emit) begin
      fd_search_x_q <= fd_desc_q.dir ? fd_search_x_q - 1'b1 : fd_search_x_q + 1'b1;
      fd_ref_x_q <= fd_desc_q.dir ? fd_ref_x_q - 1'b1 : fd_ref_x_q + 1'b1;
    end
  end

  // Next feed beat
  // Once a search has sent its first column, a missing word stops the array instead of
  // sending a bubble, because the cells pair columns by arrival order.
  always_comb begin
    feed_token_d.valid = fd_emit && fd_ref_phase;
    feed_token_d.first = (fd_t_q == '0);
    feed_token_d.last  = (fd_t_q == GM_SPAN_W'(GM_REF_COLS - 1));
    feed_token_d.dir   = fd_desc_q.dir;
    feed_token_d.pen   = fd_desc_q.pen;
    feed_token_d.prior = fd_desc_q.prior;
    feed_token_d.step  = fd_desc_q.step;
    feed_token_d.legal = fd_desc_q.legal;
    for (int row = 0; row < GM_ROWS; row++) begin
      feed_token_d.col[row] = ref_head[row][fd_ref_element];
      feed_search_d[row] = search_head[row][fd_search_element];
    end
    feed_advance_d = fd_emit || !(fd_active_q && (fd_t_q != '0));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_q <= 1'b0;
      feed_first_q <= 1'b0;
      feed_last_q  <= 1'b0;
    end else begin
      feed_valid_q <= feed_token_d.valid;
      feed_first_q <= feed_token_d.first;
      feed_last_q  <= feed_token_d.last;
    end
  end

  // Array enable, one flop per copy, all loaded from feed_advance_d
  // keep stops synthesis from merging the copies back into one flop.
  for (genvar copy = 0; copy < GM_ADV_COPIES; copy++) begin : g_advance
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        feed_advance_q[copy] <= 1'b1;
      end else begin
        feed_advance_q[copy] <= feed_advance_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fd_emit) begin
      feed_data_q   <= feed_token_d;
      feed_search_q <= feed_search_d;
    end
  end

  always_comb begin
    feed_token_q = feed_data_q;
    feed_token_q.valid = feed_valid_q;
    feed_token_q.first = feed_first_q;
    feed_token_q.last = feed_last_q;
  end

  assign feed_array_advance = feed_advance_q;
  assign feed_array_token   = feed_token_q;
  assign feed_array_search  = feed_search_q;

  // Fields each side does not use
  logic unused_fields;
  assign unused_fields = ^{rq_desc_count, fd_desc_count, rq_desc_head, fd_desc_q, search_full,
      search_count, ref_full, ref_count, flight_empty, flight_full, flight_count, feed_data_q.valid,
      feed_data_q.first,
      feed_data_q.last};

endmodule
