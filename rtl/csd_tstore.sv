// Temporal prior store: last frame's grid fields in DRAM, prefetched by row
//
// Each frame writes its median-filtered grid fields to the DRAM buffer of its
// parity and reads the other buffer, row j when the input reaches line 4j-4,
// into slot j mod 8. A request is answered from a slot only when the row is
// complete at that moment, and otherwise neither matcher gets a prior for that
// row in this frame. Nothing here waits on DRAM, so a slow or failing memory
// costs priors, not video. In the depth build the same AXI master also writes
// the depth map.

module csd_tstore
  import csd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pipe_quiesce,
    input logic                       aresetn,
    input logic                       axi_quiesce,
    input csd_params_t                csr_all_params     [PSETS],
    input logic                       in_all_sof_valid,
    input logic                       in_all_sof_frame,
    input logic          [PSET_W-1:0] in_all_sof_pset,
    input logic                       lbuf_all_line_valid,
    input csd_line_seq_t              lbuf_all_line,

    // Next frame's prior
    input logic            dense_tstore_prior_valid,
    input csd_prior_beat_t dense_tstore_prior,

    // Depth map words, depth build only
    input logic          depth_tstore_map_valid,
    input csd_map_word_t depth_tstore_map,

    // Prior rows to the matchers
    input  logic                         gmatch_tstore_prior_req,
    input  logic                         gmatch_tstore_prior_frame,
    input  logic            [PSET_W-1:0] gmatch_tstore_prior_pset,
    input  logic            [FROW_W-1:0] gmatch_tstore_prior_row,
    output logic                         tstore_gmatch_prior_valid,
    output csd_prior_beat_t              tstore_gmatch_prior,
    input  logic                         lmatch_tstore_prior_req,
    input  logic                         lmatch_tstore_prior_frame,
    input  logic            [PSET_W-1:0] lmatch_tstore_prior_pset,
    input  logic            [FROW_W-1:0] lmatch_tstore_prior_row,
    output logic                         tstore_lmatch_prior_valid,
    output csd_prior_beat_t              tstore_lmatch_prior,

    // AXI4 master
    output logic                    axi_awvalid,
    input  logic                    axi_awready,
    output logic [             0:0] axi_awid,
    output logic [      ADDR_W-1:0] axi_awaddr,
    output logic [             7:0] axi_awlen,
    output logic [             2:0] axi_awsize,
    output logic [             1:0] axi_awburst,
    output logic [             3:0] axi_awcache,
    output logic [             2:0] axi_awprot,
    output logic                    axi_wvalid,
    input  logic                    axi_wready,
    output logic [  AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_DATA_W/8-1:0] axi_wstrb,
    output logic                    axi_wlast,
    input  logic                    axi_bvalid,
    output logic                    axi_bready,
    input  logic [             0:0] axi_bid,
    input  logic [             1:0] axi_bresp,
    output logic                    axi_arvalid,
    input  logic                    axi_arready,
    output logic [             0:0] axi_arid,
    output logic [      ADDR_W-1:0] axi_araddr,
    output logic [             7:0] axi_arlen,
    output logic [             2:0] axi_arsize,
    output logic [             1:0] axi_arburst,
    output logic [             3:0] axi_arcache,
    output logic [             2:0] axi_arprot,
    input  logic                    axi_rvalid,
    output logic                    axi_rready,
    input  logic [             0:0] axi_rid,
    input  logic [  AXI_DATA_W-1:0] axi_rdata,
    input  logic [             1:0] axi_rresp,
    input  logic                    axi_rlast,

    output csd_evt_t tstore_csr_evt,
    output csd_evt_t tstore_csr_evt_w
);

  // Sizes
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ROWIDX_W = $clog2(FROWS_MAX);
  localparam int unsigned ROW_BEATS_MAX = W_MAX / 32;
  localparam int unsigned BEAT_W = $clog2(ROW_BEATS_MAX + 16 + 1);
  localparam int unsigned STRIDE_LOG2 = $clog2(W_MAX / 2);
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned JOBS_MAX = 16;  // read bursts csd_tstore_axi holds, queued and issued
  localparam int unsigned JOBS_W = $clog2(JOBS_MAX + 1);
  localparam int unsigned TAG_INDEX_W = (LINE_W > FROW_W) ? LINE_W : FROW_W;
  localparam int unsigned TAG_W = 1 + PSET_W + TAG_INDEX_W + 1;
  localparam int unsigned WDATA_DEPTH = 32;
  localparam int unsigned HALF_W = $clog2((ROW_BEATS_MAX + 1) / 2);
  localparam int unsigned BANK_AW = SLOT_W + HALF_W;
  localparam int unsigned BANK_DEPTH = 1 << BANK_AW;
  localparam logic [D_W-1:0] PRIOR_CLAMP = 8'd254;

  typedef enum logic [2:0] {
    SLOT_EMPTY,
    SLOT_FILLING,
    SLOT_READY,
    SLOT_DEAD,
    SLOT_ERROR,
    SLOT_SKIPPED
  } slot_state_e;

  typedef struct packed {
    slot_state_e       state;
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [FROW_W-1:0] row;
    logic              err;
    logic              bank0;
  } slot_t;

  typedef struct packed {
    logic              valid;
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [FROW_W-1:0] row;
  } request_t;

  typedef enum logic [1:0] {
    SERVE_IDLE,
    SERVE_LOOKUP,
    SERVE_STREAM,
    SERVE_NONE
  } serve_state_e;

  // AXI side handshakes
  logic                                        rjob_push;
  logic        [    ADDR_W-1:0]                rjob_addr;
  logic        [           4:0]                rjob_len;
  logic        [    SLOT_W-1:0]                rjob_slot;
  logic        [    BEAT_W-1:0]                rjob_index;
  logic                                        rjob_row_end;
  logic                                        rjob_full;
  logic                                        rbeat_valid;
  logic        [    SLOT_W-1:0]                rbeat_slot;
  logic        [    BEAT_W-1:0]                rbeat_index;
  logic        [AXI_DATA_W-1:0]                rbeat_data;
  logic                                        rbeat_err;
  logic                                        rbeat_last;
  logic                                        rbeat_row_end;
  logic                                        wjob_push;
  logic        [    ADDR_W-1:0]                wjob_addr;
  logic        [           4:0]                wjob_len;
  logic        [     TAG_W-1:0]                wjob_tag;
  logic                                        wjob_full;
  logic                                        wdata_push;
  logic        [AXI_DATA_W-1:0]                wdata_word;
  logic        [           5:0]                wdata_count;
  logic                                        mjob_push;
  logic        [    ADDR_W-1:0]                mjob_addr;
  logic        [           4:0]                mjob_len;
  logic        [     TAG_W-1:0]                mjob_tag;
  logic                                        mjob_full;
  logic                                        mdata_push;
  logic        [           5:0]                mdata_count;
  logic                                        bdone_valid;
  logic                                        bdone_src;
  logic        [     TAG_W-1:0]                bdone_tag;
  logic                                        bdone_err;

  // Input frame tracking
  logic                                        sof_seen_q;
  logic                                        in_frame_q;
  logic        [    PSET_W-1:0]                in_pset_q;
  logic                                        prev_valid_q;
  logic        [        XW-1:0]                prev_width_q;
  logic        [    LINE_W-1:0]                prev_height_q;
  logic        [  OFFSET_W-1:0]                prev_offset_q;
  logic                                        prev_prior_en_q;
  logic        [     PSETS-1:0]                prior_use_q;
  logic                                        prior_use;
  logic        [           1:0][   PSET_W-1:0] owner_pset_q;
  logic        [           1:0][   PSET_W-1:0] owner_pset;
  logic        [           1:0][  ADDR_W-13:0] buf_page_q;
  logic        [     PSETS-1:0][   LINE_W-1:0] height_m1_q;
  logic        [           1:0]                complete_q;
  logic        [           1:0]                wfail_q;
  logic        [           1:0]                wopen_q;
  logic        [           1:0][   FROW_W-1:0] rows_m1_q;
  logic        [           1:0][FROWS_MAX-1:0] written_q;
  csd_params_t                                 in_params;

  assign in_params = csr_all_params[in_pset_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_seen_q <= 1'b0;
      in_frame_q <= 1'b0;
      in_pset_q  <= '0;
    end else begin
      sof_seen_q <= in_all_sof_valid;
      if (in_all_sof_valid) begin
        in_frame_q <= in_all_sof_frame;
        in_pset_q  <= in_all_sof_pset;
      end
    end
  end

  // Frames that reached their last line, by parity
  // A frame cut short writes only its complete block-rows, so the next frame
  // must not use any of its prior. The last line of a frame is readable no
  // later than the next start of frame, so the flag is settled at the decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      height_m1_q <= '0;
      complete_q  <= '0;
    end else begin
      for (int set = 0; set < PSETS; set++) begin
        height_m1_q[set] <= csr_all_params[set].height - LINE_W'(1);
      end
      for (int f = 0; f < 2; f++) begin
        if (in_all_sof_valid && (in_all_sof_frame == 1'(f))) begin
          complete_q[f] <= 1'b0;
        end else if (lbuf_all_line_valid && (lbuf_all_line.frame == 1'(f)) &&
                     (lbuf_all_line.line == height_m1_q[lbuf_all_line.pset])) begin
          complete_q[f] <= 1'b1;
        end
      end
    end
  end

  // Prior use decision
  logic same_geometry;

  assign same_geometry = (in_params.width == prev_width_q) &&
                         (in_params.height == prev_height_q) &&
                         (in_params.offset == prev_offset_q);
  assign prior_use = in_params.prior_en && prev_valid_q && prev_prior_en_q &&
                     complete_q[~in_frame_q] && same_geometry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_width_q <= '0;
      prev_height_q <= '0;
      prev_offset_q <= '0;
      prev_prior_en_q <= 1'b0;
      prior_use_q <= '0;
    end else if (sof_seen_q) begin
      prior_use_q[in_pset_q] <= prior_use;
      prev_valid_q <= 1'b1;
      prev_width_q <= in_params.width;
      prev_height_q <= in_params.height;
      prev_offset_q <= in_params.offset;
      prev_prior_en_q <= in_params.prior_en;
    end
  end

  // Buffer owners
  // A buffer belongs to the newest frame of its parity from that frame's start
  // on. The frame two before may still be writing its last rows into it, so its
  // answers are told apart by their slot and change nothing. Reads go to the
  // page that the owner of the other buffer writes, whatever the reading
  // frame's own set says.
  always_comb begin
    owner_pset = owner_pset_q;
    if (sof_seen_q) begin
      owner_pset[in_frame_q] = in_pset_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_pset_q <= '0;
      buf_page_q   <= '0;
    end else if (sof_seen_q) begin
      owner_pset_q[in_frame_q] <= in_pset_q;
      buf_page_q[in_frame_q] <= in_frame_q ? in_params.prior_base1[ADDR_W-1:12] :
                                             in_params.prior_base0[ADDR_W-1:12];
    end
  end

  // Prefetch schedule
  logic              fetch_req;
  logic [FROW_W-1:0] fetch_req_row;
  logic [FROW_W-1:0] fetch_rows;

  assign fetch_rows = FROW_W'(in_params.height >> 2);

  always_comb begin
    fetch_req = 1'b0;
    fetch_req_row = '0;
    if (sof_seen_q) begin
      fetch_req = 1'b1;
    end else if (lbuf_all_line_valid && (lbuf_all_line.frame == in_frame_q) &&
                 (lbuf_all_line.line[1:0] == 2'b00)) begin
      fetch_req_row = FROW_W'(lbuf_all_line.line >> 2) + 1'b1;
      fetch_req = (fetch_req_row < fetch_rows);
    end
  end

  // Row fetch sequencer
  logic               fetch_busy_q;
  logic  [FROW_W-1:0] fetch_row_q;
  logic               fetch_frame_q;
  logic  [PSET_W-1:0] fetch_pset_q;
  logic  [BEAT_W-1:0] fetch_beat_q;
  logic  [BEAT_W-1:0] fetch_beats_q;
  logic  [ADDR_W-1:0] fetch_row_addr_q;
  logic               fetch_start_q;
  logic               fetch_usable;
  logic               fetch_take;
  logic               fetch_ok;
  logic  [BEAT_W-1:0] fetch_left;
  logic               fetch_last_burst;
  slot_t              slot_q           [SLOTS];
  logic  [SLOT_W-1:0] fetch_slot;

  assign fetch_slot = fetch_row_q[SLOT_W-1:0];
  assign fetch_usable = prior_use_q[fetch_pset_q] && !wfail_q[~fetch_frame_q] && !axi_quiesce;
  assign fetch_take = fetch_start_q && prior_use_q[fetch_pset_q];
  assign fetch_ok = fetch_usable && written_q[~fetch_frame_q][ROWIDX_W'(fetch_row_q)];
  assign fetch_left = fetch_beats_q - fetch_beat_q;
  assign fetch_last_burst = (fetch_left <= BEAT_W'(BURST_MAX));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q <= 1'b0;
      fetch_row_q <= '0;
      fetch_frame_q <= 1'b0;
      fetch_pset_q <= '0;
      fetch_beat_q <= '0;
      fetch_beats_q <= '0;
      fetch_row_addr_q <= '0;
      fetch_start_q <= 1'b0;
    end else begin
      fetch_start_q <= 1'b0;
      if (fetch_req) begin
        fetch_busy_q <= 1'b1;
        fetch_start_q <= 1'b1;
        fetch_row_q <= fetch_req_row;
        fetch_frame_q <= in_frame_q;
        fetch_pset_q <= in_pset_q;
        fetch_beat_q <= '0;
        fetch_beats_q <= BEAT_W'(in_params.width >> 5);
        fetch_row_addr_q <= {buf_page_q[~in_frame_q], 12'h000} +
                            (ADDR_W'(fetch_req_row) << STRIDE_LOG2);
      end else if (fetch_busy_q && !fetch_start_q) begin
        if (!fetch_ok) begin
          fetch_busy_q <= 1'b0;
        end else if (!rjob_full) begin
          fetch_beat_q <= fetch_beat_q + BEAT_W'(BURST_MAX);
          fetch_busy_q <= !fetch_last_burst;
        end
      end
    end
  end

  assign rjob_push = fetch_busy_q && !fetch_start_q && fetch_ok && !rjob_full;
  assign rjob_addr = fetch_row_addr_q | (ADDR_W'(fetch_beat_q) << 4);
  assign rjob_len = fetch_last_burst ? 5'(fetch_left) : 5'(BURST_MAX);
  assign rjob_slot = fetch_slot;
  assign rjob_index = fetch_beat_q;
  assign rjob_row_end = fetch_last_burst;

  // Read bursts in flight, by slot
  // A row can take its slot while the slot's previous row is still being
  // read, which happens whenever DRAM answers more than eight rows late. The
  // answers come back in job order, so the slot drops as many bursts as it had
  // in flight when the new row took it, and only then takes beats again.
  logic [SLOTS-1:0][JOBS_W-1:0] slot_jobs_q;
  logic [SLOTS-1:0][JOBS_W-1:0] slot_stale_q;
  logic [SLOTS-1:0][JOBS_W-1:0] slot_jobs;
  logic [SLOTS-1:0][JOBS_W-1:0] slot_stale;
  logic [SLOTS-1:0]             slot_own_q;
  logic                         rbeat_own;

  always_comb begin
    slot_jobs  = slot_jobs_q;
    slot_stale = slot_stale_q;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (rbeat_valid && rbeat_last && (rbeat_slot == SLOT_W'(slot)) &&
          (slot_jobs_q[slot] != '0)) begin
        slot_jobs[slot] = slot_jobs_q[slot] - 1'b1;
        if (slot_stale_q[slot] != '0) begin
          slot_stale[slot] = slot_stale_q[slot] - 1'b1;
        end
      end
      if (fetch_take && (fetch_slot == SLOT_W'(slot))) begin
        slot_stale[slot] = slot_jobs[slot];
      end
      if (rjob_push && (fetch_slot == SLOT_W'(slot))) begin
        slot_jobs[slot] = slot_jobs[slot] + 1'b1;
      end
    end
  end

  // Every read in flight is lost to the AXI reset inside axi_quiesce
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_jobs_q  <= '0;
      slot_stale_q <= '0;
      slot_own_q   <= '0;
    end else if (axi_quiesce) begin
      slot_jobs_q  <= '0;
      slot_stale_q <= '0;
      slot_own_q   <= '0;
    end else begin
      slot_jobs_q  <= slot_jobs;
      slot_stale_q <= slot_stale;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_own_q[slot] <= (slot_stale[slot] == '0) && (slot_jobs[slot] != '0);
      end
    end
  end

  assign rbeat_own = rbeat_valid && slot_own_q[rbeat_slot];

  // Slot banks, word k of a slot in bank k[0] ^ bank0 at {slot, k >> 1}
  // A row's first beat picks bank0 so that it lands in the other bank than the
  // write of the cycle before, so writes of consecutive cycles never share a
  // bank. A read wins its bank and a write that meets it waits one cycle in
  // the hold register, which drains in the next cycle because reads are at
  // least eight cycles apart.
  logic [           1:0]                 bank_read;
  logic [           1:0]                 bank_drain;
  logic [           1:0]                 bank_write;
  logic [           1:0]                 bank_en;
  logic [           1:0]                 bank_we;
  logic [           1:0][   BANK_AW-1:0] bank_addr;
  logic [           1:0][AXI_DATA_W-1:0] bank_wdata;
  logic [           1:0][AXI_DATA_W-1:0] bank_rdata;
  logic                                  slot_write;
  logic                                  slot_write_bank;
  logic [   BANK_AW-1:0]                 slot_write_addr;
  logic                                  slot_read_bank;
  logic [   BANK_AW-1:0]                 slot_read_addr;
  logic                                  last_write_bank_q;
  logic                                  hold_valid_q;
  logic                                  hold_bank_q;
  logic [   BANK_AW-1:0]                 hold_addr_q;
  logic [AXI_DATA_W-1:0]                 hold_data_q;
  logic                                  hold_drain;
  logic                                  hold_fill;
  logic                                  serve_rd_en;
  logic [    SLOT_W-1:0]                 serve_slot_q;
  logic [    BEAT_W-1:0]                 serve_word_q;
  logic                                  serve_bank_q;

  assign slot_write = rbeat_own && (slot_q[rbeat_slot].state == SLOT_FILLING);
  assign slot_write_bank = (rbeat_index == '0) ? !last_write_bank_q :
                           (rbeat_index[0] ^ slot_q[rbeat_slot].bank0);
  assign slot_write_addr = {rbeat_slot, HALF_W'(rbeat_index >> 1)};
  assign slot_read_bank = serve_word_q[0] ^ slot_q[serve_slot_q].bank0;
  assign slot_read_addr = {serve_slot_q, HALF_W'(serve_word_q >> 1)};

  assign hold_drain = hold_valid_q && !(serve_rd_en && (slot_read_bank == hold_bank_q));
  assign hold_fill = slot_write && ((serve_rd_en && (slot_read_bank == slot_write_bank)) ||
                                    (hold_drain && (hold_bank_q == slot_write_bank)));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_read[bank] = serve_rd_en && (slot_read_bank == 1'(bank));
    assign bank_drain[bank] = hold_drain && (hold_bank_q == 1'(bank));
    assign bank_write[bank] = slot_write && !hold_fill && (slot_write_bank == 1'(bank));

    assign bank_en[bank] = bank_read[bank] || bank_drain[bank] || bank_write[bank];
    assign bank_we[bank] = !bank_read[bank];
    assign bank_addr[bank] = bank_read[bank] ? slot_read_addr :
                             bank_drain[bank] ? hold_addr_q : slot_write_addr;
    assign bank_wdata[bank] = bank_drain[bank] ? hold_data_q : rbeat_data;

    csd_ram_sp #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_slot_bank (
        .clk      (clk),
        .ram_en   (bank_en[bank]),
        .ram_we   (bank_we[bank]),
        .ram_addr (bank_addr[bank]),
        .ram_wdata(bank_wdata[bank]),
        .ram_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_bank_q <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_bank_q <= 1'b0;
      hold_addr_q <= '0;
    end else begin
      if (slot_write) begin
        last_write_bank_q <= slot_write_bank;
      end
      hold_valid_q <= hold_fill || (hold_valid_q && !hold_drain);
      if (hold_fill) begin
        hold_bank_q <= slot_write_bank;
        hold_addr_q <= slot_write_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_fill) begin
      hold_data_q <= rbeat_data;
    end
  end

  // Requests, one outstanding per matcher
  request_t                         g_req_q;
  request_t                         l_req_q;
  serve_state_e                     serve_state_q;
  logic                             serve_lmatch_q;
  request_t                         serve_req;
  slot_t                            serve_slot;
  logic            [      FB_W-1:0] serve_col_q;
  logic            [      FB_W-1:0] serve_cols_q;
  logic                             serve_word_valid_q;
  logic                             serve_rd_pending_q;
  logic            [AXI_DATA_W-1:0] serve_word_data_q;
  logic                             serve_done;
  logic                             late_event;
  logic                             serve_beat_valid;
  csd_prior_beat_t                  serve_beat;

  assign serve_req  = serve_lmatch_q ? l_req_q : g_req_q;
  assign serve_slot = slot_q[serve_req.row[SLOT_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_req_q <= '0;
      l_req_q <= '0;
    end else begin
      if (gmatch_tstore_prior_req) begin
        g_req_q <= '{
            valid: 1'b1,
            frame: gmatch_tstore_prior_frame,
            pset: gmatch_tstore_prior_pset,
            row: gmatch_tstore_prior_row
        };
      end else if (serve_done && !serve_lmatch_q) begin
        g_req_q.valid <= 1'b0;
      end
      if (lmatch_tstore_prior_req) begin
        l_req_q <= '{
            valid: 1'b1,
            frame: lmatch_tstore_prior_frame,
            pset: lmatch_tstore_prior_pset,
            row: lmatch_tstore_prior_row
        };
      end else if (serve_done && serve_lmatch_q) begin
        l_req_q.valid <= 1'b0;
      end
    end
  end

  // Serve one request at a time
  logic serve_hit;
  logic serve_col_word_end;
  logic serve_more_words;

  assign serve_hit = prior_use_q[serve_req.pset] && (serve_slot.frame == serve_req.frame) &&
                     (serve_slot.pset == serve_req.pset) && (serve_slot.row == serve_req.row);
  assign serve_col_word_end = (serve_col_q[2:0] == 3'd7) || (serve_col_q == serve_cols_q - 1'b1);
  assign serve_more_words = (serve_word_q != BEAT_W'(serve_cols_q >> 3));
  assign serve_rd_en = (serve_state_q == SERVE_STREAM) && serve_more_words &&
                       ((!serve_word_valid_q && !serve_rd_pending_q) ||
                        (serve_word_valid_q && (serve_col_q[2:0] == 3'd6)));
  assign serve_done = ((serve_state_q == SERVE_STREAM) && serve_word_valid_q &&
                       (serve_col_q == serve_cols_q - 1'b1)) ||
                      (serve_state_q == SERVE_NONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_state_q <= SERVE_IDLE;
      serve_lmatch_q <= 1'b0;
      serve_slot_q <= '0;
      serve_word_q <= '0;
      serve_bank_q <= 1'b0;
      serve_col_q <= '0;
      serve_cols_q <= '0;
      serve_word_valid_q <= 1'b0;
      serve_rd_pending_q <= 1'b0;
    end else begin
      serve_rd_pending_q <= serve_rd_en;
      case (serve_state_q)
        SERVE_IDLE: begin
          if (g_req_q.valid && !gmatch_tstore_prior_req) begin
            serve_lmatch_q <= 1'b0;
            serve_state_q  <= SERVE_LOOKUP;
          end else if (l_req_q.valid && !lmatch_tstore_prior_req) begin
            serve_lmatch_q <= 1'b1;
            serve_state_q  <= SERVE_LOOKUP;
          end
        end
        SERVE_LOOKUP: begin
          serve_slot_q <= serve_req.row[SLOT_W-1:0];
          serve_word_q <= '0;
          serve_col_q <= '0;
          serve_cols_q <= FB_W'(csr_all_params[serve_req.pset].width >> 2);
          serve_word_valid_q <= 1'b0;
          if (serve_hit && (serve_slot.state == SLOT_READY)) begin
            serve_state_q <= SERVE_STREAM;
          end else begin
            serve_state_q <= SERVE_NONE;
          end
        end
        SERVE_STREAM: begin
          if (serve_rd_en) begin
            serve_word_q <= serve_word_q + 1'b1;
            serve_bank_q <= slot_read_bank;
          end
          if (serve_rd_pending_q) begin
            serve_word_valid_q <= 1'b1;
          end else if (serve_word_valid_q && serve_col_word_end) begin
            serve_word_valid_q <= 1'b0;
          end
          if (serve_word_valid_q) begin
            serve_col_q <= serve_col_q + 1'b1;
          end
          if (serve_done) begin
            serve_state_q <= SERVE_IDLE;
          end
        end
        default: begin
          serve_state_q <= SERVE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (serve_rd_pending_q) begin
      serve_word_data_q <= bank_rdata[serve_bank_q];
    end
  end

  // The first request of a row that is not complete kills it for the frame
  assign late_event = (serve_state_q == SERVE_LOOKUP) && serve_hit &&
                      ((serve_slot.state == SLOT_FILLING) || (serve_slot.state == SLOT_ERROR) ||
                       (serve_slot.state == SLOT_SKIPPED));

  // Beat out
  logic [15:0] serve_pair;

  assign serve_pair = serve_word_data_q[16*serve_col_q[2:0]+:16];
  assign serve_beat_valid = ((serve_state_q == SERVE_STREAM) && serve_word_valid_q) ||
                            (serve_state_q == SERVE_NONE);

  always_comb begin
    serve_beat = '0;
    serve_beat.frame = serve_req.frame;
    serve_beat.pset = serve_req.pset;
    serve_beat.row = serve_req.row;
    if (serve_state_q == SERVE_NONE) begin
      serve_beat.none = 1'b1;
      serve_beat.last = 1'b1;
    end else begin
      serve_beat.col  = serve_col_q;
      serve_beat.last = (serve_col_q == serve_cols_q - 1'b1);
      serve_beat.lr   = '{valid: (serve_pair[7:0] != PRIOR_NONE), d: serve_pair[7:0]};
      serve_beat.rl   = '{valid: (serve_pair[15:8] != PRIOR_NONE), d: serve_pair[15:8]};
    end
  end

  // Shared beat register
  csd_prior_beat_t prior_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tstore_gmatch_prior_valid <= 1'b0;
      tstore_lmatch_prior_valid <= 1'b0;
    end else begin
      tstore_gmatch_prior_valid <= serve_beat_valid && !serve_lmatch_q;
      tstore_lmatch_prior_valid <= serve_beat_valid && serve_lmatch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (serve_beat_valid) begin
      prior_beat_q <= serve_beat;
    end
  end

  assign tstore_gmatch_prior = prior_beat_q;
  assign tstore_lmatch_prior = prior_beat_q;

  // Slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_q[slot] <= '{
            state: SLOT_EMPTY,
            frame: 1'b0,
            pset: '0,
            row: '0,
            err: 1'b0,
            bank0: 1'b0
        };
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (axi_quiesce && (slot_q[slot].state == SLOT_FILLING)) begin
          slot_q[slot].state <= SLOT_DEAD;
        end
      end

      if (slot_write && (rbeat_index == '0)) begin
        slot_q[rbeat_slot].bank0 <= slot_write_bank;
      end
      if (rbeat_own && rbeat_last && rbeat_err) begin
        slot_q[rbeat_slot].err <= 1'b1;
      end
      if (rbeat_own && rbeat_row_end && (slot_q[rbeat_slot].state == SLOT_FILLING)) begin
        slot_q[rbeat_slot].state <= (slot_q[rbeat_slot].err || rbeat_err) ? SLOT_ERROR : SLOT_READY;
      end

      if (late_event) begin
        slot_q[serve_req.row[SLOT_W-1:0]].state <= SLOT_DEAD;
      end

      // A row whose write of the frame before is still unanswered is skipped, so
      // that its first request counts it late. A frame without a prior takes no
      // slot, so that the rows of the frame before it stay served.
      if (fetch_take) begin
        slot_q[fetch_slot] <= '{
            state: fetch_ok ? SLOT_FILLING : fetch_usable ? SLOT_SKIPPED : SLOT_EMPTY,
            frame: fetch_frame_q,
            pset: fetch_pset_q,
            row: fetch_row_q,
            err: 1'b0,
            bank0: 1'b0
        };
      end
    end
  end

  // Write path
  csd_params_t                  wr_params;
  logic        [AXI_DATA_W-1:0] wword_q;
  logic        [    BEAT_W-1:0] wbeat_q;
  logic        [    BEAT_W-1:0] wburst_start_q;
  logic        [    ADDR_W-1:0] wrow_addr_q;
  logic                         wrow_frame_q;
  logic        [    PSET_W-1:0] wrow_pset_q;
  logic        [    FROW_W-1:0] wrow_q;
  logic        [           7:0] wbyte_lr;
  logic        [           7:0] wbyte_rl;
  logic                         wbeat_in;
  logic                         wword_end;
  logic                         wburst_end;
  logic        [AXI_DATA_W-1:0] wword_next;
  logic                         woverflow;
  logic                         wburst_first;
  logic                         wburst_room;
  logic                         wburst_ok_q;
  logic                         wburst_ok;
  logic                         wrow_cut_q;
  logic                         wrow_take;

  assign wr_params = csr_all_params[dense_tstore_prior.pset];
  assign wbeat_in = dense_tstore_prior_valid && wr_params.prior_en && !axi_quiesce;
  assign wbyte_lr = !dense_tstore_prior.lr.valid ? PRIOR_NONE :
                    (dense_tstore_prior.lr.d > PRIOR_CLAMP) ? PRIOR_CLAMP :
                                                              dense_tstore_prior.lr.d;
  assign wbyte_rl = !dense_tstore_prior.rl.valid ? PRIOR_NONE :
                    (dense_tstore_prior.rl.d > PRIOR_CLAMP) ? PRIOR_CLAMP :
                                                              dense_tstore_prior.rl.d;
  assign wword_end = (dense_tstore_prior.col[2:0] == 3'd7) || dense_tstore_prior.last;
  assign wburst_end = dense_tstore_prior.last
      || (wbeat_q - wburst_start_q == BEAT_W'(BURST_MAX - 1));

  // Whole bursts only
  // A burst is taken or dropped whole at its first word, so that data and jobs stay
  // paired. Room is checked for all 16 words at once.
  assign wburst_first = (wbeat_q == wburst_start_q);
  assign wburst_room = (wdata_count <= 6'(WDATA_DEPTH - BURST_MAX)) && !wjob_full;
  assign wburst_ok = wburst_first ? wburst_room : wburst_ok_q;
  assign woverflow = wbeat_in && wrow_take && wword_end && wburst_first && !wburst_room;

  // A row cut by the AXI reset is dropped to its end. Its column 0 may have
  // been missed, and the row address would then still be the last row's,
  // possibly in the buffer that this frame reads.
  assign wrow_take = !wrow_cut_q || (dense_tstore_prior.col == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrow_cut_q <= 1'b0;
    end else if (axi_quiesce) begin
      wrow_cut_q <= 1'b1;
    end else if (wbeat_in && (dense_tstore_prior.col == '0)) begin
      wrow_cut_q <= 1'b0;
    end
  end

  always_comb begin
    wword_next = (dense_tstore_prior.col[2:0] == 3'd0) ? '0 : wword_q;
    wword_next[16*dense_tstore_prior.col[2:0]+:16] = {wbyte_rl, wbyte_lr};
  end

  // The row address is formed at column 0, at least seven beats before the
  // first word of the row completes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wword_q <= '0;
      wbeat_q <= '0;
      wburst_start_q <= '0;
      wrow_addr_q <= '0;
      wrow_frame_q <= 1'b0;
      wrow_pset_q <= '0;
      wrow_q <= '0;
      wburst_ok_q <= 1'b0;
    end else if (axi_quiesce) begin
      wburst_ok_q <= 1'b0;
    end else if (wbeat_in) begin
      wword_q <= wword_next;
      if (dense_tstore_prior.col == '0) begin
        wrow_frame_q <= dense_tstore_prior.frame;
        wrow_pset_q <= dense_tstore_prior.pset;
        wrow_q <= dense_tstore_prior.row;
        wrow_addr_q <= (dense_tstore_prior.frame ? wr_params.prior_base1 :
                                                   wr_params.prior_base0) +
                       (ADDR_W'(dense_tstore_prior.row) << STRIDE_LOG2);
        wbeat_q <= '0;
        wburst_start_q <= '0;
      end else if (wword_end) begin
        wburst_ok_q <= wburst_ok;
        wbeat_q <= dense_tstore_prior.last ? '0 : wbeat_q + 1'b1;
        if (wburst_end) begin
          wburst_start_q <= wbeat_q + 1'b1;
        end
      end
    end
  end

  assign wdata_push = wbeat_in && wrow_take && wword_end && wburst_ok;
  assign wdata_word = wword_next;
  assign wjob_push  = wdata_push && wburst_end;
  assign wjob_addr  = wrow_addr_q | (ADDR_W'(wburst_start_q) << 4);
  assign wjob_len   = 5'(wbeat_q - wburst_start_q + 1'b1);
  assign wjob_tag   = {wrow_frame_q, wrow_pset_q, TAG_INDEX_W'(wrow_q), dense_tstore_prior.last};

  // Written rows and failed frames, by buffer
  // A buffer is open from its frame's start until the answer to its last row,
  // which comes after every other answer of the frame. The AXI reset fails
  // only open buffers, so a frame written whole before it stays usable.
  logic              wdone_frame;
  logic [PSET_W-1:0] wdone_pset;
  logic [FROW_W-1:0] wdone_row;
  logic              wdone_own;
  logic              wover_own;
  logic [       1:0] wopen;
  logic              wlast_row_done;

  assign wdone_frame = bdone_tag[TAG_W-1];
  assign wdone_pset = bdone_tag[TAG_W-2-:PSET_W];
  assign wdone_row = FROW_W'(bdone_tag[TAG_INDEX_W:1]);
  assign wdone_own = bdone_valid && !bdone_src && (wdone_pset == owner_pset[wdone_frame]);
  assign wover_own = woverflow && (dense_tstore_prior.pset == owner_pset[dense_tstore_prior.frame]);
  assign wlast_row_done = wdone_own && !bdone_err && bdone_tag[0] &&
                          (wdone_row == rows_m1_q[wdone_frame]);

  always_comb begin
    wopen = wopen_q;
    if (wlast_row_done) begin
      wopen[wdone_frame] = 1'b0;
    end
    if (sof_seen_q) begin
      wopen[in_frame_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_m1_q <= '0;
    end else if (sof_seen_q) begin
      rows_m1_q[in_frame_q] <= FROW_W'(in_params.height >> 2) - FROW_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfail_q   <= '0;
      wopen_q   <= '0;
      written_q <= '0;
    end else begin
      wopen_q <= wopen;
      if (sof_seen_q) begin
        wfail_q[in_frame_q]   <= 1'b0;
        written_q[in_frame_q] <= '0;
      end
      if (wdone_own) begin
        if (bdone_err) begin
          wfail_q[wdone_frame] <= 1'b1;
        end else if (bdone_tag[0]) begin
          written_q[wdone_frame][ROWIDX_W'(wdone_row)] <= 1'b1;
        end
      end
      if (wover_own) begin
        wfail_q[dense_tstore_prior.frame] <= 1'b1;
      end
      for (int f = 0; f < 2; f++) begin
        if (axi_quiesce && wopen[f]) begin
          wfail_q[f] <= 1'b1;
        end
      end
    end
  end

  // Depth map writer
  logic moverflow;
  logic map_done;
  logic map_done_frame;

  csd_tstore_map #(
      .TAG_W      (TAG_W),
      .BURST_MAX  (BURST_MAX),
      .WDATA_DEPTH(WDATA_DEPTH)
  ) u_map (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .axi_quiesce           (axi_quiesce),
      .depth_tstore_map_valid(depth_tstore_map_valid),
      .depth_tstore_map      (depth_tstore_map),
      .axi_map_data_count    (mdata_count),
      .axi_map_job_full      (mjob_full),
      .axi_map_bdone_valid   (bdone_valid && bdone_src),
      .axi_map_bdone_tag     (bdone_tag),
      .axi_map_bdone_err     (bdone_err),
      .map_axi_data_push     (mdata_push),
      .map_axi_job_push      (mjob_push),
      .map_axi_job_addr      (mjob_addr),
      .map_axi_job_len       (mjob_len),
      .map_axi_job_tag       (mjob_tag),
      .map_evt_overrun       (moverflow),
      .map_evt_done          (map_done),
      .map_evt_frame         (map_done_frame)
  );

  // A map overrun in the cycle of a prior overrun is counted a cycle later.
  // Each comes only at the first word of a burst, so neither can follow in
  // the next cycle.
  logic moverflow_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moverflow_late_q <= 1'b0;
    end else begin
      moverflow_late_q <= moverflow && woverflow;
    end
  end

  // Events
  always_comb begin
    tstore_csr_evt = '0;
    tstore_csr_evt.frame = late_event ? serve_req.frame :
                           map_done ? map_done_frame : dense_tstore_prior.frame;
    tstore_csr_evt.late_prior = late_event;
    tstore_csr_evt.overrun = woverflow || moverflow || moverflow_late_q;
    tstore_csr_evt.dram_err = rbeat_valid && rbeat_last && rbeat_err;
    tstore_csr_evt.map_done = map_done;
  end

  // Write responses on a source of their own, so that a read error and a
  // write error of one cycle count two
  always_comb begin
    tstore_csr_evt_w = '0;
    tstore_csr_evt_w.frame = bdone_tag[TAG_W-1];
    tstore_csr_evt_w.dram_err = bdone_valid && bdone_err;
  end

  // Unused struct fields
  logic unused_ok;
  assign unused_ok = &{1'b0, lbuf_all_line, dense_tstore_prior.none, in_params, wr_params,
                       serve_req.valid, serve_slot.err, serve_slot.bank0};

  csd_tstore_axi #(
      .SLOT_W(SLOT_W),
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W)
  ) u_axi (
      .clk                     (clk),
      .aresetn                 (aresetn),
      .pipe_quiesce            (pipe_quiesce),
      .tstore_axi_rjob_push    (rjob_push),
      .tstore_axi_rjob_addr    (rjob_addr),
      .tstore_axi_rjob_len     (rjob_len),
      .tstore_axi_rjob_slot    (rjob_slot),
      .tstore_axi_rjob_index   (rjob_index),
      .tstore_axi_rjob_row_end (rjob_row_end),
      .axi_tstore_rjob_full    (rjob_full),
      .axi_tstore_rbeat_valid  (rbeat_valid),
      .axi_tstore_rbeat_slot   (rbeat_slot),
      .axi_tstore_rbeat_index  (rbeat_index),
      .axi_tstore_rbeat_data   (rbeat_data),
      .axi_tstore_rbeat_err    (rbeat_err),
      .axi_tstore_rbeat_last   (rbeat_last),
      .axi_tstore_rbeat_row_end(rbeat_row_end),
      .tstore_axi_wjob_push    ({mjob_push, wjob_push}),
      .tstore_axi_wjob_addr    ({mjob_addr, wjob_addr}),
      .tstore_axi_wjob_len     ({mjob_len, wjob_len}),
      .tstore_axi_wjob_tag     ({mjob_tag, wjob_tag}),
      .axi_tstore_wjob_full    ({mjob_full, wjob_full}),
      .tstore_axi_wdata_push   ({mdata_push, wdata_push}),
      .tstore_axi_wdata        ({depth_tstore_map.data, wdata_word}),
      .axi_tstore_wdata_count  ({mdata_count, wdata_count}),
      .axi_tstore_bdone_valid  (bdone_valid),
      .axi_tstore_bdone_src    (bdone_src),
      .axi_tstore_bdone_tag    (bdone_tag),
      .axi_tstore_bdone_err    (bdone_err),
      .axi_awvalid             (axi_awvalid),
      .axi_awready             (axi_awready),
      .axi_awid                (axi_awid),
      .axi_awaddr              (axi_awaddr),
      .axi_awlen               (axi_awlen),
      .axi_awsize              (axi_awsize),
      .axi_awburst             (axi_awburst),
      .axi_awcache             (axi_awcache),
      .axi_awprot              (axi_awprot),
      .axi_wvalid              (axi_wvalid),
      .axi_wready              (axi_wready),
      .axi_wdata               (axi_wdata),
      .axi_wstrb               (axi_wstrb),
      .axi_wlast               (axi_wlast),
      .axi_bvalid              (axi_bvalid),
      .axi_bready              (axi_bready),
      .axi_bid                 (axi_bid),
      .axi_bresp               (axi_bresp),
      .axi_arvalid             (axi_arvalid),
      .axi_arready             (axi_arready),
      .axi_arid                (axi_arid),
      .axi_araddr              (axi_araddr),
      .axi_arlen               (axi_arlen),
      .axi_arsize              (axi_arsize),
      .axi_arburst             (axi_arburst),
      .axi_arcache             (axi_arcache),
      .axi_arprot              (axi_arprot),
      .axi_rvalid              (axi_rvalid),
      .axi_rready              (axi_rready),
      .axi_rid                 (axi_rid),
      .axi_rdata               (axi_rdata),
      .axi_rresp               (axi_rresp),
      .axi_rlast               (axi_rlast)
  );

endmodule
