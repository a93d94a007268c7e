// Unit testbench for csd_tstore: prior write and read-back against a DRAM model

module tb_csd_tstore;
  import csd_pkg::*;

  localparam int unsigned W = 128;
  localparam int unsigned H = 64;
  localparam int unsigned ROWS = H / 4;
  localparam int unsigned COLS = W / 4;
  localparam int unsigned STRIDE = 1 << $clog2(W_MAX / 2);
  localparam logic [ADDR_W-1:0] BASE0 = 40'h10_0000_0000 >> 4;
  localparam logic [ADDR_W-1:0] BASE1 = 40'h20_0000_0000 >> 4;
  localparam int unsigned LATE_LATENCY = 1750;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Resets through the project's synchronizer
  logic rst_raw_n = 1'b0;
  logic axi_raw_n = 1'b0;
  logic pipe_rst_n, pipe_quiesce, axi_rst_n, axi_quiesce;

  csd_rst_sync u_pipe_rst (
    .clk          (clk),
    .raw_rst_n    (rst_raw_n),
    .sync_rst_n   (pipe_rst_n),
    .sync_quiesce (pipe_quiesce)
  );

  csd_rst_sync u_axi_rst (
    .clk          (clk),
    .raw_rst_n    (axi_raw_n),
    .sync_rst_n   (axi_rst_n),
    .sync_quiesce (axi_quiesce)
  );

  csd_params_t     params [PSETS];
  logic            sof_valid = 1'b0;
  logic            sof_frame = 1'b0;
  logic [PSET_W-1:0] sof_pset = '0;
  // Each frame takes the next parameter set slot, as csd_in may give them
  logic [PSET_W-1:0] frame_pset [2] = '{default: '0};
  int pset_next = 0;
  logic [PSET_W-1:0] closed_pset = '0;
  logic            line_valid = 1'b0;
  csd_line_seq_t   line_meta = '0;
  logic            map_valid = 1'b0;
  csd_map_word_t   map_word = '0;
  logic            dense_valid = 1'b0;
  csd_prior_beat_t dense_beat = '0;
  logic            g_req = 1'b0, l_req = 1'b0;
  logic            g_frame = 1'b0, l_frame = 1'b0;
  logic [PSET_W-1:0] g_pset = '0, l_pset = '0;
  // Slot that the matchers ask with, per parity: the newest frame's unless a
  // case asks for an older frame
  logic [PSET_W-1:0] ask_pset [2] = '{default: '0};
  logic [FROW_W-1:0] g_row = '0, l_row = '0;
  logic            g_valid, l_valid;
  csd_prior_beat_t g_beat, l_beat;
  csd_evt_t        evt;
  csd_evt_t        evt_w;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready;
  logic rvalid, rready, rlast;
  logic [0:0] awid, arid, bid, rid;
  logic [ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_DATA_W/8-1:0] wstrb;

  csd_tstore dut (
    .clk                       (clk),
    .rst_n                     (pipe_rst_n),
    .pipe_quiesce              (pipe_quiesce),
    .aresetn                   (axi_rst_n),
    .axi_quiesce               (axi_quiesce),
    .csr_all_params            (params),
    .in_all_sof_valid          (sof_valid),
    .in_all_sof_frame          (sof_frame),
    .in_all_sof_pset           (sof_pset),
    .lbuf_all_line_valid       (line_valid),
    .lbuf_all_line             (line_meta),
    .dense_tstore_prior_valid  (dense_valid),
    .dense_tstore_prior        (dense_beat),
    .depth_tstore_map_valid    (map_valid),
    .depth_tstore_map          (map_word),
    .gmatch_tstore_prior_req   (g_req),
    .gmatch_tstore_prior_frame (g_frame),
    .gmatch_tstore_prior_pset  (g_pset),
    .gmatch_tstore_prior_row   (g_row),
    .tstore_gmatch_prior_valid (g_valid),
    .tstore_gmatch_prior       (g_beat),
    .lmatch_tstore_prior_req   (l_req),
    .lmatch_tstore_prior_frame (l_frame),
    .lmatch_tstore_prior_pset  (l_pset),
    .lmatch_tstore_prior_row   (l_row),
    .tstore_lmatch_prior_valid (l_valid),
    .tstore_lmatch_prior       (l_beat),
    .axi_awvalid (awvalid), .axi_awready (awready), .axi_awid (awid), .axi_awaddr (awaddr),
    .axi_awlen (awlen), .axi_awsize (awsize), .axi_awburst (awburst), .axi_awcache (awcache),
    .axi_awprot (awprot), .axi_wvalid (wvalid), .axi_wready (wready), .axi_wdata (wdata),
    .axi_wstrb (wstrb), .axi_wlast (wlast), .axi_bvalid (bvalid), .axi_bready (bready),
    .axi_bid (bid), .axi_bresp (bresp), .axi_arvalid (arvalid), .axi_arready (arready),
    .axi_arid (arid), .axi_araddr (araddr), .axi_arlen (arlen), .axi_arsize (arsize),
    .axi_arburst (arburst), .axi_arcache (arcache), .axi_arprot (arprot),
    .axi_rvalid (rvalid), .axi_rready (rready), .axi_rid (rid), .axi_rdata (rdata),
    .axi_rresp (rresp), .axi_rlast (rlast),
    .tstore_csr_evt            (evt),
    .tstore_csr_evt_w          (evt_w)
  );

  // Error bookkeeping
  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // DRAM model: byte memory, in-order single-ID slave. AW and W are paired
  // in order, whichever channel comes first, and slave_mode sets how the
  // slave orders its ready signals.
  localparam int unsigned SLAVE_FREE = 0;
  localparam int unsigned SLAVE_AW_ON_WVALID = 1;
  localparam int unsigned SLAVE_AW_AFTER_WLAST = 2;
  localparam int unsigned SLAVE_W_AFTER_AW = 3;

  typedef struct {
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic                    last;
  } wbeat_t;

  byte unsigned mem [logic [ADDR_W-1:0]];
  int aw_count = 0, ar_count = 0;
  int wbeats_expected [$];
  logic [ADDR_W-1:0] waddr_q [$];
  wbeat_t wbeats_q [$];
  int wbeat_in_burst = 0;
  int aw_in = 0;
  int w_bursts_in = 0;
  int w_ahead = 0;
  int b_pending = 0;
  int read_latency = 20;
  bit follow_serve = 1'b0;
  bit race_serve = 1'b0;
  int race_reached = 0;
  logic [ADDR_W-1:0] late_addr = '1;
  int late_rows = 1;
  int late_latency = LATE_LATENCY;
  bit slow_w = 1'b0;
  bit hold_w = 1'b0;
  bit hold_aw = 1'b0;
  bit error_reads = 1'b0;
  int slave_mode = SLAVE_FREE;
  logic aw_pick_q = 1'b1;
  logic aw_data_in_q = 1'b0;

  // AWREADY only while WVALID is high, or only once the burst's last W beat
  // is in. WREADY only for a burst whose address is in.
  assign awready = !hold_aw && aw_pick_q &&
                   (slave_mode != SLAVE_AW_ON_WVALID || wvalid) &&
                   (slave_mode != SLAVE_AW_AFTER_WLAST || aw_data_in_q);
  assign arready = 1'b1;
  assign bid = '0;
  assign rid = '0;

  always @(posedge clk) begin
    if (axi_raw_n) begin
      if (awvalid && awready) begin
        aw_count++;
        aw_in++;
        wbeats_expected.push_back(int'(awlen) + 1);
        waddr_q.push_back(awaddr);
      end
      if (wvalid && wready) begin
        wbeats_q.push_back('{data: wdata, strb: wstrb, last: wlast});
        if (wlast) begin
          w_bursts_in++;
          if (w_bursts_in > aw_in) w_ahead++;
        end
      end
      while (wbeats_expected.size() > 0 && wbeats_q.size() > 0) begin
        wbeat_t beat;
        beat = wbeats_q.pop_front();
        for (int b = 0; b < 16; b++) begin
          if (beat.strb[b]) mem[waddr_q[0] + ADDR_W'(16 * wbeat_in_burst + b)] = beat.data[8*b+:8];
        end
        wbeat_in_burst++;
        if (beat.last != (wbeat_in_burst == wbeats_expected[0])) fail("WLAST misplaced");
        if (wbeat_in_burst == wbeats_expected[0]) begin
          void'(wbeats_expected.pop_front());
          void'(waddr_q.pop_front());
          wbeat_in_burst = 0;
          b_pending++;
        end
      end
      if (wbeats_q.size() > 8 * 16) fail($sformatf("%0d W beats ahead of their AW", wbeats_q.size()));
    end
    aw_data_in_q <= (w_bursts_in > aw_in);
    aw_pick_q <= (slave_mode == SLAVE_FREE) || ($urandom_range(0, 3) != 0);
    wready <= !hold_w && (slow_w ? ($urandom_range(0, 3) == 0) : 1'b1) &&
              (slave_mode != SLAVE_W_AFTER_AW || aw_in > w_bursts_in);
  end

  // With b_with_rlast a response is shown only in a cycle with a last R beat,
  // which is safe because BREADY is always high
  logic bvalid_q = 1'b0;
  bit error_writes = 1'b0;
  bit b_with_rlast = 1'b0;
  // hold_b keeps every write response back, and the next err_b_left
  // responses are errors
  bit hold_b = 1'b0;
  int err_b_left = 0;
  int b_count = 0;
  int b_at_done = -1;

  assign bvalid = bvalid_q && (!b_with_rlast || (rvalid && rlast));

  always_ff @(posedge clk) begin
    if (!axi_raw_n) begin
      bvalid_q <= 1'b0;
    end else if (bvalid && bready) begin
      bvalid_q <= 1'b0;
    end else if (!bvalid_q && b_pending > 0 && !hold_b) begin
      bvalid_q <= 1'b1;
      bresp <= (error_writes || err_b_left > 0) ? 2'b10 : 2'b00;
      if (err_b_left > 0) err_b_left--;
      b_pending--;
    end
  end

  always @(posedge clk) begin
    if (bvalid && bready) b_count++;
    if (evt.map_done) b_at_done = b_count;
  end

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int beats;
    int due;
    int issued;
  } rburst_t;
  rburst_t rq [$];
  int rbeat = 0;

  // The slave is in reset with the interconnect while axi_raw_n is low
  always @(posedge clk) begin
    if (!axi_raw_n) begin
      wbeats_expected.delete();
      waddr_q.delete();
      wbeats_q.delete();
      rq.delete();
      wbeat_in_burst = 0;
      aw_in = 0;
      w_bursts_in = 0;
      b_pending = 0;
    end
  end


  always @(posedge clk) begin
    if (axi_raw_n && arvalid && arready) begin
      rburst_t burst;
      ar_count++;
      burst.addr = araddr;
      burst.beats = int'(arlen) + 1;
      burst.due = cycle + ((araddr >= late_addr && araddr < late_addr + late_rows * STRIDE) ?
                           late_latency : read_latency);
      burst.issued = cycle;
      if (follow_serve) burst.due += $urandom_range(0, 40);
      rq.push_back(burst);
    end
  end

  // R beats: one beat at a time from the oldest burst once it is due. With
  // follow_serve the latency varies by up to 40 cycles and a burst starts
  // only while csd_tstore serves a matcher, or FOLLOW_WAIT cycles after its
  // request, so that the beats meet slot reads.
  localparam int unsigned FOLLOW_WAIT = 850;
  logic r_gate;

  assign r_gate = !follow_serve || (rbeat != 0) || (int'(dut.serve_state_q) != 0) ||
                  (rq.size() > 0 && cycle >= rq[0].issued + FOLLOW_WAIT);

  always @(posedge clk) begin
    if (!axi_raw_n) begin
      rvalid <= 1'b0;
      rbeat = 0;
    end else begin
      if (rvalid && rready) begin
        if (rlast) begin
          void'(rq.pop_front());
          rbeat = 0;
        end else begin
          rbeat++;
        end
      end
      if (rq.size() > 0 && rq[0].due <= cycle && r_gate) begin
        rvalid <= 1'b1;
        rlast <= (rbeat == rq[0].beats - 1);
        rresp <= error_reads ? 2'b10 : 2'b00;
        for (int b = 0; b < 16; b++) begin
          logic [ADDR_W-1:0] a;
          a = rq[0].addr + ADDR_W'(16 * rbeat + b);
          rdata[8*b+:8] <= mem.exists(a) ? mem[a] : 8'hEE;
        end
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  // Expected prior bytes by frame parity: encode as stored in DRAM
  byte unsigned written [2][ROWS][W_MAX / 4][2];

  int cols_now = COLS;

  function automatic byte unsigned encode(input csd_prior_t sample);
    if (!sample.valid) return 8'hFF;
    return (sample.d > 8'd254) ? 8'd254 : sample.d;
  endfunction

  // Answers seen by the matchers
  int g_beats = 0, l_beats = 0, g_none = 0, l_none = 0, late_count = 0, dram_errs = 0;
  int map_dones = 0;
  int pin_errs = 0, both_errs = 0;
  int overruns = 0;
  bit line0_fall = 1'b0;
  bit line0_quiesce = 1'b0;
  bit line0_quiesce_before = 1'b0;
  bit line0_quiesce_last = 1'b0;
  bit quiesce_before = 1'b0;
  csd_prior_beat_t l_got [$];
  csd_prior_beat_t g_got [$];

  // Slot bank traffic: writes held behind a read, and rows whose first beat
  // directly follows a beat of another row
  int held_writes = 0, row_switches = 0;
  logic write_before = 1'b0;

  always @(posedge clk) begin
    if (dut.hold_fill) held_writes++;
    if (dut.slot_write && dut.rbeat_index == '0 && write_before) row_switches++;
    write_before <= dut.slot_write;
  end

  // Request and first beat cycles of each matcher
  int g_req_cycle = 0, l_req_cycle = 0, g_first_cycle = -1, l_first_cycle = -1;

  always @(posedge clk) begin
    if (g_req) g_req_cycle <= cycle;
    if (l_req) l_req_cycle <= cycle;
  end

  always @(posedge clk) begin
    if (g_valid && g_got.size() == 0) g_first_cycle <= cycle;
    if (l_valid && l_got.size() == 0) l_first_cycle <= cycle;
    if (g_valid) g_got.push_back(g_beat);
    if (l_valid) l_got.push_back(l_beat);
    if (evt.late_prior) late_count++;
    if (rvalid && rready && rlast && rresp != 2'b00) pin_errs++;
    if (bvalid && bready && bresp != 2'b00) pin_errs++;
    if (rvalid && rready && rlast && rresp != 2'b00 && bvalid && bready && bresp != 2'b00) both_errs++;
    dram_errs += int'(evt.dram_err) + int'(evt_w.dram_err);
    if (evt.map_done) map_dones++;
    if (evt.overrun) overruns++;
    quiesce_before <= axi_quiesce;
    if (map_valid && map_word.line == '0 && map_word.index == '0) begin
      line0_fall <= !axi_raw_n;
      line0_quiesce <= axi_quiesce;
      line0_quiesce_before <= quiesce_before;
      line0_quiesce_last <= axi_quiesce && u_axi_rst.lead_chain_q[1];
    end
  end

  task automatic tick(input int n = 1);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  task automatic set_params(input bit prior_en, input int width);
    for (int p = 0; p < PSETS; p++) begin
      params[p] = '0;
      params[p].width = XW'(width);
      params[p].height = LINE_W'(H);
      params[p].prior_en = prior_en;
      params[p].prior_base0 = BASE0 << 4;
      params[p].prior_base1 = BASE1 << 4;
      params[p].map_base0 = 40'h30_0000_0000;
      params[p].map_base1 = 40'h40_0000_0000;
    end
  endtask

  // Output settings that csd_in gives the lines of a frame of this parity
  function automatic csd_line_set_t line_set(input bit frame);
    csd_line_set_t set;
    set = '0;
    set.width = params[frame].width;
    set.height = params[frame].height;
    set.map_en = params[frame].map_en;
    set.map_page = frame ? params[frame].map_base1[ADDR_W-1:12] :
                           params[frame].map_base0[ADDR_W-1:12];
    return set;
  endfunction

  // Matcher request and its answer; returns 1 when the row had a prior
  task automatic ask(input bit lmatch, input bit frame, input int row, output bit had);
    csd_prior_beat_t got [$];
    if (lmatch) begin
      l_got.delete();
      l_req = 1'b1; l_frame = frame; l_pset = ask_pset[frame]; l_row = FROW_W'(row);
      tick();
      l_req = 1'b0;
      wait (l_got.size() > 0 && l_got[$].last);
      got = l_got;
    end else begin
      g_got.delete();
      g_req = 1'b1; g_frame = frame; g_pset = ask_pset[frame]; g_row = FROW_W'(row);
      tick();
      g_req = 1'b0;
      wait (g_got.size() > 0 && g_got[$].last);
      got = g_got;
    end
    tick();
    had = !got[0].none;
    if (got[0].none) begin
      if (got.size() != 1) fail("none answer with more than one beat");
    end else begin
      if (got.size() != cols_now) fail($sformatf("row %0d answered with %0d beats", row, got.size()));
      for (int c = 0; c < got.size() && c < cols_now; c++) begin
        byte unsigned lr, rl;
        lr = written[~frame][row][c][0];
        rl = written[~frame][row][c][1];
        if (got[c].col != FB_W'(c) || got[c].row != FROW_W'(row) ||
            got[c].lr.valid != (lr != 8'hFF) || (lr != 8'hFF && got[c].lr.d != lr) ||
            got[c].rl.valid != (rl != 8'hFF) || (rl != 8'hFF && got[c].rl.d != rl)) begin
          fail($sformatf("frame %0d row %0d col %0d: prior mismatch", frame, row, c));
        end
      end
    end
  endtask

  // Both matchers ask for one row in the same cycle while csd_tstore is idle.
  // csd_gmatch is served first, so csd_lmatch's first beat comes W/4 + 10
  // cycles after its request when the row has a prior.
  task automatic ask_both(input bit frame, input int row, output bit had_g, output bit had_l);
    int g_wait, l_wait;
    g_got.delete();
    l_got.delete();
    g_req = 1'b1; g_frame = frame; g_pset = ask_pset[frame]; g_row = FROW_W'(row);
    l_req = 1'b1; l_frame = frame; l_pset = ask_pset[frame]; l_row = FROW_W'(row);
    tick();
    g_req = 1'b0;
    l_req = 1'b0;
    wait (g_got.size() > 0 && g_got[$].last && l_got.size() > 0 && l_got[$].last);
    tick();
    had_g = !g_got[0].none;
    had_l = !l_got[0].none;
    g_wait = g_first_cycle - g_req_cycle;
    l_wait = l_first_cycle - l_req_cycle;
    if (had_g && had_l) begin
      if (g_got.size() != cols_now || l_got.size() != cols_now) fail($sformatf("row %0d: %0d and %0d beats in the race", row, g_got.size(), l_got.size()));
      if (g_wait != 6) fail($sformatf("row %0d: csd_gmatch's first beat %0d cycles after its request, expected 6", row, g_wait));
      if (l_wait != cols_now + 10) fail($sformatf("row %0d: csd_lmatch's first beat %0d cycles after its request, expected %0d", row, l_wait, cols_now + 10));
      if (l_wait == W_MAX / 4 + 10) race_reached++;
    end
  endtask

  // One frame: lines every LINE cycles, dense rows of this frame written as
  // they would be, requests by both matchers; returns the rows that had a prior.
  // A frame cut short after some lines matches and writes its complete
  // block-rows only.
  localparam int unsigned LINE = 200;
  int skip_write_row = -1;

  task automatic run_frame(input bit frame, input bit write_dense, output bit had [ROWS],
                           input int lines = H);
    int rows;
    rows = (lines / 16) * 4;
    foreach (had[j]) had[j] = 1'b0;
    start_frame(frame);
    for (int y = 0; y < lines; y++) begin
      tick(LINE / 2);
      line_valid = 1'b1;
      line_meta = '0;
      line_meta.frame = frame;
      line_meta.pset = frame_pset[frame];
      line_meta.line = LINE_W'(y);
      tick();
      line_valid = 1'b0;
      // Fine row j is matched once line 4j+4 is in, and written right after
      if (y >= 4 && (y % 4) == 0 && (y / 4 - 1) < rows) begin
        int j;
        bit got_g, got_l;
        j = y / 4 - 1;
        if ((j % 4) == 2 && race_serve) begin
          ask_both(frame, j, got_g, got_l);
        end else begin
          if ((j % 4) == 2) begin
            ask(1'b0, frame, j, got_g);
          end
          ask(1'b1, frame, j, got_l);
        end
        had[j] = got_l;
        if ((j % 4) == 2 && got_g != got_l) fail($sformatf("row %0d served to one matcher only", j));
        // A second answer for an older row, which sits in the same bank
        // parity as the row that is arriving
        if (follow_serve && j >= 2) begin
          bit got_again;
          ask(1'b1, frame, j - 2, got_again);
          if (got_again != had[j-2]) fail($sformatf("row %0d answered differently the second time", j - 2));
        end
        if (write_dense && j != skip_write_row) dense_row(frame, j);
      end
      tick(LINE / 2);
    end
    for (int j = ROWS - 1; j < rows; j++) begin
      bit got_l;
      ask(1'b1, frame, j, got_l);
      had[j] = got_l;
      if (write_dense) dense_row(frame, j);
    end
    tick(3000);
  endtask

  // Start of frame with the frame's slot
  task automatic start_frame(input bit frame);
    frame_pset[frame] = PSET_W'(pset_next);
    pset_next = (pset_next + 1) % PSETS;
    sof_valid = 1'b1; sof_frame = frame; sof_pset = frame_pset[frame];
    ask_pset[frame] = frame_pset[frame];
    tick();
    sof_valid = 1'b0;
  endtask

  // Lines of a frame without requests or dense rows
  task automatic run_lines(input bit frame, input int lines);
    start_frame(frame);
    for (int y = 0; y < lines; y++) begin
      tick(LINE / 2);
      line_valid = 1'b1;
      line_meta = '0;
      line_meta.frame = frame;
      line_meta.pset = frame_pset[frame];
      line_meta.line = LINE_W'(y);
      tick();
      line_valid = 1'b0;
      tick(LINE / 2);
    end
  endtask

  task automatic dense_row(input bit frame, input int row);
    for (int c = 0; c < cols_now; c++) begin
      dense_beat = '0;
      dense_beat.frame = frame;
      dense_beat.pset = frame_pset[frame];
      dense_beat.row = FROW_W'(row);
      dense_beat.col = FB_W'(c);
      dense_beat.last = (c == cols_now - 1);
      dense_beat.lr = '{valid: ($urandom_range(0, 5) != 0), d: 8'($urandom)};
      dense_beat.rl = '{valid: ($urandom_range(0, 5) != 0), d: 8'($urandom)};
      written[frame][row][c][0] = encode(dense_beat.lr);
      written[frame][row][c][1] = encode(dense_beat.rl);
      dense_valid = 1'b1;
      tick();
    end
    dense_valid = 1'b0;
  endtask

  // Map words of one line, from word first on, with gap idle cycles after each
  logic [AXI_DATA_W-1:0] line_words [W / 8];

  task automatic map_line(input bit frame, input int y, input int first = 0,
                          input int words = W / 8, input int gap = 7);
    for (int k = first; k < first + words; k++) begin
      map_word = '0;
      map_word.frame = frame;
      map_word.set = line_set(frame);
      map_word.line = LINE_W'(y);
      map_word.index = YCW_W'(k);
      map_word.last = (k == W / 8 - 1);
      map_word.data = {$urandom, $urandom, $urandom, $urandom};
      line_words[k] = map_word.data;
      map_valid = 1'b1;
      tick();
      map_valid = 1'b0;
      tick(gap);
    end
  endtask

  // Loop bounds in variables, so that Verilator does not unroll the check
  // into every call
  int line_count = H;
  int line_word_count = W / 8;
  int word_byte_count = 16;

  function automatic bit map_words_in_mem(input bit frame, input int y,
                                          input logic [AXI_DATA_W-1:0] words [W / 8]);
    for (int k = 0; k < line_word_count; k++) begin
      for (int b = 0; b < word_byte_count; b++) begin
        logic [ADDR_W-1:0] a;
        a = (frame ? params[0].map_base1 : params[0].map_base0) +
            ADDR_W'(y * (1 << $clog2(2 * W_MAX)) + 16 * k + b);
        if (!mem.exists(a) || mem[a] != words[k][8*b+:8]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit map_line_in_mem(input bit frame, input int y);
    return map_words_in_mem(frame, y, line_words);
  endfunction

  // A whole map frame, with the MAP_DONE events counted from its start
  task automatic map_frame(input bit frame);
    map_dones = 0;
    for (int y = 0; y < H; y++) map_line(frame, y);
    tick(500);
  endtask

  // A whole map frame of random words, beside a prior frame of the same
  // parity when asked, then every word checked at its place
  task automatic map_check(input bit frame, input bit with_prior);
    logic [AXI_DATA_W-1:0] words [H][W / 8];
    bit had_prior [ROWS];
    map_dones = 0;
    if (with_prior) begin
      fork
        run_frame(frame, 1'b1, had_prior);
      join_none
    end
    for (int y = 0; y < H; y++) begin
      for (int k = 0; k < W / 8; k++) begin
        words[y][k] = {$urandom, $urandom, $urandom, $urandom};
        map_word = '0;
        map_word.frame = frame;
        map_word.set = line_set(frame);
        map_word.line = LINE_W'(y);
        map_word.index = YCW_W'(k);
        map_word.last = (k == W / 8 - 1);
        map_word.data = words[y][k];
        map_valid = 1'b1;
        tick();
        map_valid = 1'b0;
        tick(7);
      end
    end
    tick(500);
    wait fork;
    if (with_prior && count(had_prior) != ROWS) begin
      fail($sformatf("prior beside map traffic: %0d of %0d rows", count(had_prior), ROWS));
    end
    if (map_dones != 1) fail($sformatf("map frame %0d: %0d MAP_DONE events", frame, map_dones));
    for (int y = 0; y < line_count; y++) begin
      if (!map_words_in_mem(frame, y, words[y])) begin
        fail($sformatf("map frame %0d line %0d not at its place", frame, y));
      end
    end
  endtask

  // Twelve map lines of one burst each, back to back, while AWREADY or
  // WREADY is held low. The first lines fit, the others count an overrun
  // each, and the lines that fit land at their places after the release.
  task automatic map_hold(input bit aw, input int fit);
    logic [AXI_DATA_W-1:0] words [12][W / 8];
    if (aw) hold_aw = 1'b1;
    else hold_w = 1'b1;
    overruns = 0;
    for (int y = 0; y < 12; y++) begin
      map_line(1'b0, y, 0, W / 8, 0);
      words[y] = line_words;
    end
    tick(40);
    if (overruns != 12 - fit) begin
      fail($sformatf("%s held: %0d map lines found no room, expected %0d", aw ? "AWREADY" : "WREADY",
                     overruns, 12 - fit));
    end
    if (aw && dut.u_axi.awpend_count != 8) begin
      fail($sformatf("AWREADY held: %0d bursts sent on W ahead of AW, expected 8",
                     dut.u_axi.awpend_count));
    end
    hold_aw = 1'b0;
    hold_w = 1'b0;
    tick(400);
    if (wbeats_expected.size() != 0 || wbeats_q.size() != 0) fail("map bursts left after a hold");
    for (int y = 0; y < fit; y++) begin
      if (!map_words_in_mem(1'b0, y, words[y])) begin
        fail($sformatf("%s held: map line %0d not at its place", aw ? "AWREADY" : "WREADY", y));
      end
    end
  endtask

  function automatic int count(input bit had [ROWS]);
    int n = 0;
    foreach (had[j]) n += had[j];
    return n;
  endfunction

  bit had [ROWS];
  int reads_before;
  logic [AXI_DATA_W-1:0] held_words [3][W / 8];
  int slave_modes [3] = '{SLAVE_AW_ON_WVALID, SLAVE_AW_AFTER_WLAST, SLAVE_W_AFTER_AW};
  int stress_widths [3] = '{256, 96, 32};

  initial begin
    set_params(1'b0, W);
    rready = 1'b1;
    tick(10);
    rst_raw_n = 1'b1;
    axi_raw_n = 1'b1;
    tick(20);

    // Disabled: no traffic at all
    run_frame(1'b0, 1'b1, had);
    run_frame(1'b1, 1'b1, had);
    if (aw_count != 0 || ar_count != 0) fail("AXI traffic while prior is disabled");
    if (count(had) != 0) fail("prior served while disabled");

    // Enabled: frame 0 has no prior, frame 1 gets frame 0's fields
    set_params(1'b1, W);
    run_frame(1'b0, 1'b1, had);
    if (count(had) != 0) fail("first enabled frame used a prior");
    run_frame(1'b1, 1'b1, had);
    if (count(had) != ROWS) fail($sformatf("frame 1: %0d of %0d rows had a prior", count(had), ROWS));
    $display("enabled: %0d writes, %0d reads", aw_count, ar_count);

    // A late row is used by nobody and counted once
    late_addr = (BASE1 << 4) + ADDR_W'(5 * STRIDE);
    late_count = 0;
    run_frame(1'b0, 1'b1, had);
    if (had[5] || count(had) != ROWS - 1) fail("late row 5 not dropped alone");
    if (late_count != 1) fail($sformatf("late rows counted %0d, expected 1", late_count));
    late_addr = '1;

    // From row 3 on every read comes back 36 line periods late, so rows 11
    // to 15 take their slots while the reads of rows 3 to 7 are still out.
    // Every late row counts once and none is served, the old answers that
    // reach the new rows' slots included, and the next frame has every row.
    late_addr = (BASE0 << 4) + ADDR_W'(3 * STRIDE);
    late_rows = ROWS - 3;
    late_latency = 36 * LINE;
    late_count = 0;
    run_frame(1'b1, 1'b1, had);
    tick(40 * LINE);
    if (count(had) != 3 || !had[0] || !had[1] || !had[2]) begin
      fail($sformatf("rows late past their slots: %0d rows had a prior, expected rows 0 to 2",
                     count(had)));
    end
    if (late_count != ROWS - 3) begin
      fail($sformatf("rows late past their slots: %0d counted late, expected %0d", late_count,
                     ROWS - 3));
    end
    late_addr = '1;
    late_rows = 1;
    late_latency = LATE_LATENCY;
    run_frame(1'b0, 1'b1, had);
    if (count(had) != ROWS) fail("prior not back after the rows late past their slots");

    // A row whose write in the frame before has no answer when it is fetched
    // is not read, and its first request counts one late prior. Leaving out
    // the write of row 5 keeps its answer from ever coming.
    skip_write_row = 5;
    run_frame(1'b1, 1'b1, had);
    skip_write_row = -1;
    late_count = 0;
    reads_before = ar_count;
    run_frame(1'b0, 1'b1, had);
    if (had[5] || count(had) != ROWS - 1) fail("row with an unanswered write not dropped alone");
    if (late_count != 1) begin
      fail($sformatf("row with an unanswered write counted %0d late, expected 1", late_count));
    end
    if (ar_count - reads_before != ROWS - 1) begin
      fail($sformatf("%0d row reads with one row unwritten, expected %0d", ar_count - reads_before,
                     ROWS - 1));
    end

    // A change of width drops the prior for one frame
    set_params(1'b1, W - 32);
    run_frame(1'b1, 1'b1, had);
    if (count(had) != 0) fail("prior used across a width change");
    set_params(1'b1, W);
    run_frame(1'b0, 1'b1, had);
    run_frame(1'b1, 1'b1, had);
    if (count(had) != ROWS) fail("prior not back after the width change");

    // A frame cut short after 40 lines writes 8 rows, and the next frame has no prior
    run_frame(1'b0, 1'b1, had, 40);
    if (count(had) != 8) fail($sformatf("cut frame: %0d of 8 rows had a prior", count(had)));
    run_frame(1'b1, 1'b1, had);
    if (count(had) != 0) fail($sformatf("frame after a cut frame: %0d rows had a prior", count(had)));
    run_frame(1'b0, 1'b1, had);
    run_frame(1'b1, 1'b1, had);
    if (count(had) != ROWS) fail("prior not back after the cut frame");

    // A frame closed early after 16 lines is still matched while a frame of
    // one line and the next frame of its own parity come in. Neither of them
    // has a prior, so they take no row slot, and the closed frame's rows are
    // served from its own fetches.
    late_count = 0;
    run_lines(1'b0, 16);
    closed_pset = frame_pset[0];
    tick(LINE);
    run_lines(1'b1, 1);
    run_lines(1'b0, 1);
    ask_pset[0] = closed_pset;
    foreach (had[j]) had[j] = 1'b0;
    for (int j = 0; j < 4; j++) begin
      bit got_g;
      if (j == 2) begin
        ask(1'b0, 1'b0, j, got_g);
        if (!got_g) fail("closed frame: row 2 not served to csd_gmatch after two short frames");
      end
      ask(1'b1, 1'b0, j, had[j]);
    end
    if (count(had) != 4) begin
      fail($sformatf("closed frame: %0d of 4 rows served after two short frames", count(had)));
    end
    if (late_count != 0) fail($sformatf("closed frame: %0d rows counted late", late_count));

    // A frame without a prior gets none of the rows left in the slots
    ask_pset[0] = frame_pset[0];
    run_lines(1'b0, 20);
    for (int j = 0; j < 4; j++) begin
      ask(1'b1, 1'b0, j, had[j]);
      if (had[j]) fail($sformatf("frame without a prior served row %0d of an older frame", j));
    end
    if (late_count != 0) fail($sformatf("frame without a prior: %0d rows counted late", late_count));
    run_frame(1'b1, 1'b1, had);
    run_frame(1'b0, 1'b1, had);
    if (count(had) != ROWS) fail("prior not back after the short frames");

    // The answers to the last rows of a whole frame come after the frame two
    // on has started behind a frame of one line. They are not rows of the new
    // frame, which never writes its row 13, so the frame after it counts row
    // 13 late and reads the other rows.
    fork
      run_frame(1'b1, 1'b1, had);
      begin
        wait (dense_valid && dense_beat.row == FROW_W'(12));
        hold_b = 1'b1;
      end
    join
    run_lines(1'b0, 1);
    fork
      begin
        skip_write_row = 13;
        run_frame(1'b1, 1'b1, had);
        skip_write_row = -1;
      end
      begin
        tick(LINE);
        if (b_pending < 4) fail($sformatf("%0d prior answers held, expected at least 4", b_pending));
        hold_b = 1'b0;
      end
    join
    late_count = 0;
    run_frame(1'b0, 1'b1, had);
    if (had[13] || count(had) != ROWS - 1) begin
      fail($sformatf("answers of the frame two before: row 13 served %0d, %0d of %0d rows had a prior",
                     had[13], count(had), ROWS));
    end
    if (late_count != 1) fail($sformatf("answers of the frame two before: %0d late, expected 1",
                                        late_count));
    run_frame(1'b1, 1'b1, had);

    // Read errors: rows unusable, counted as DRAM errors and late
    error_reads = 1'b1;
    dram_errs = 0;
    late_count = 0;
    run_frame(1'b0, 1'b1, had);
    error_reads = 1'b0;
    if (count(had) != 0) fail("row with a read error was used");
    if (dram_errs == 0 || late_count == 0) fail("read errors not counted");

    // A read error and a write error in one cycle count two. Write responses
    // come only with the last beat of a read burst, and both are errors.
    error_reads = 1'b1;
    error_writes = 1'b1;
    b_with_rlast = 1'b1;
    dram_errs = 0;
    pin_errs = 0;
    both_errs = 0;
    run_frame(1'b1, 1'b1, had);
    b_with_rlast = 1'b0;
    tick(100);
    error_reads = 1'b0;
    error_writes = 1'b0;
    $display("read and write errors: %0d at the pins, %0d cycles with both, %0d counted", pin_errs,
             both_errs, dram_errs);
    if (both_errs == 0) fail("no read error met a write error");
    if (dram_errs != pin_errs) begin
      fail($sformatf("%0d DRAM errors counted, %0d at the pins", dram_errs, pin_errs));
    end
    run_frame(1'b0, 1'b1, had);
    if (count(had) != 0) fail("frame with failed writes used as a prior");

    // Pipeline reset alone in the middle of write bursts
    slow_w = 1'b1;
    fork
      run_frame(1'b1, 1'b1, had);
      begin
        wait (wvalid && !wready && wbeats_expected.size() > 0);
        rst_raw_n = 1'b0;
        tick(12);
        reads_before = ar_count;
        rst_raw_n = 1'b1;
      end
    join
    slow_w = 1'b0;
    tick(2000);
    if (wbeats_expected.size() != 0 || wbeats_q.size() != 0 || b_pending != 0) begin
      fail("open write burst not finished after rst_n");
    end
    run_frame(1'b0, 1'b1, had);
    if (count(had) != 0) fail("first frame after rst_n used a prior");
    run_frame(1'b1, 1'b1, had);
    if (count(had) != ROWS) fail("prior not back after rst_n");

    // AXI reset alone: the frame being written is not used
    fork
      run_frame(1'b0, 1'b1, had);
      begin
        tick(LINE * 20);
        axi_raw_n = 1'b0;
        tick(12);
        axi_raw_n = 1'b1;
      end
    join
    run_frame(1'b1, 1'b1, had);
    if (count(had) != 0) fail("frame written across aresetn was used as a prior");
    run_frame(1'b0, 1'b1, had);
    if (count(had) != ROWS) fail("prior not back after aresetn");

    // Slot banks under load: read data of later rows streams in while the
    // matchers read, at 8, 3 and 1 beats a row
    follow_serve = 1'b1;
    foreach (stress_widths[i]) begin
      int held_before, switches_before;
      held_before = held_writes;
      switches_before = row_switches;
      cols_now = stress_widths[i] / 4;
      set_params(1'b1, stress_widths[i]);
      run_frame(1'b1, 1'b1, had);
      repeat (3) begin
        run_frame(1'b0, 1'b1, had);
        if (count(had) != ROWS) fail($sformatf("W %0d: %0d of %0d rows had a prior",
                                               stress_widths[i], count(had), ROWS));
        run_frame(1'b1, 1'b1, had);
        if (count(had) != ROWS) fail($sformatf("W %0d: %0d of %0d rows had a prior",
                                               stress_widths[i], count(had), ROWS));
      end
      $display("W %0d: %0d slot writes held behind a read, %0d rows right after another",
               stress_widths[i], held_writes - held_before, row_switches - switches_before);
      if (held_writes == held_before) fail($sformatf("W %0d: no slot write met a read",
                                                    stress_widths[i]));
      if (row_switches == switches_before) begin
        fail($sformatf("W %0d: no row started right after another row's beat", stress_widths[i]));
      end
    end
    follow_serve = 1'b0;

    // Prior wait of csd_lmatch at its bound, at W_MAX
    race_serve = 1'b1;
    cols_now = W_MAX / 4;
    set_params(1'b1, W_MAX);
    run_frame(1'b1, 1'b1, had);
    run_frame(1'b0, 1'b1, had);
    if (count(had) != ROWS) fail($sformatf("race: %0d of %0d rows had a prior", count(had), ROWS));
    race_serve = 1'b0;
    $display("csd_lmatch waited W_MAX/4 + 10 cycles behind csd_gmatch in %0d rows", race_reached);
    if (race_reached == 0) fail("no row reached the prior wait bound of csd_lmatch");

    cols_now = COLS;
    set_params(1'b1, W);
    run_frame(1'b0, 1'b1, had);
    run_frame(1'b1, 1'b1, had);

    // Pipeline reset alone while W is held off, with a map burst on AW and
    // the first 15 words of the next one queued, more words than the quiesce
    // lasts cycles. The map test below then finds every line at its place.
    for (int p = 0; p < PSETS; p++) params[p].map_en = 1'b1;
    hold_w = 1'b1;
    map_line(1'b0, 0, 0, W / 8, 0);
    map_line(1'b0, 1, 0, W / 8 - 1, 0);
    tick();
    if (dut.u_axi.axi_tstore_wdata_count[1] != 6'(W / 4 - 1)) begin
      fail($sformatf("%0d map words queued before the short rst_n, expected %0d",
                     dut.u_axi.axi_tstore_wdata_count[1], W / 4 - 1));
    end
    rst_raw_n = 1'b0;
    tick(8);
    rst_raw_n = 1'b1;
    tick(40);
    hold_w = 1'b0;
    tick(200);
    if (wbeats_expected.size() != 0 || wbeats_q.size() != 0) fail("map burst not finished after a short rst_n");
    map_line(1'b0, 5);
    tick(100);
    if (!map_line_in_mem(1'b0, 5)) fail("map line after a short rst_n not at its place");

    // A prior overrun and a map overrun in one cycle count two. W is held
    // until both queues are past the room for a burst.
    hold_w = 1'b1;
    map_line(1'b0, 0, 0, W / 8, 0);
    map_line(1'b0, 1, 0, W / 8, 0);
    for (int j = 0; j < 5; j++) dense_row(1'b0, j);
    overruns = 0;
    for (int c = 0; c < cols_now; c++) begin
      dense_beat = '0;
      dense_beat.frame = 1'b0;
      dense_beat.row = FROW_W'(5);
      dense_beat.col = FB_W'(c);
      dense_beat.last = (c == cols_now - 1);
      dense_valid = 1'b1;
      map_valid = 1'b0;
      if (c >= 7 && c < 7 + W / 8) begin
        map_word = '0;
        map_word.frame = 1'b0;
        map_word.set = line_set(1'b0);
        map_word.line = LINE_W'(2);
        map_word.index = YCW_W'(c - 7);
        map_word.last = (c - 7 == W / 8 - 1);
        map_valid = 1'b1;
      end
      tick();
    end
    dense_valid = 1'b0;
    map_valid = 1'b0;
    tick(2);
    if (overruns != 2) fail($sformatf("prior and map overrun in one cycle counted %0d, expected 2",
                                      overruns));
    hold_w = 1'b0;
    tick(500);

    // MAP_DONE against aresetn. The cut is the first cycle of axi_quiesce, 3
    // cycles after the fall, and the AXI side is out of reset when
    // axi_quiesce is low. A frame whose first map word comes after the fall
    // but before the cut raises none, nor does one with its first word in
    // the last cycle of the quiesce. One whose first word comes in the
    // first cycle out of reset raises it.
    axi_raw_n = 1'b0;
    map_line(1'b0, 0, 0, 1, 0);
    fork
      begin
        tick(7);
        axi_raw_n = 1'b1;
      end
      map_line(1'b0, 0, 1, W / 8 - 1);
    join
    for (int y = 1; y < H; y++) map_line(1'b0, y);
    tick(500);
    if (!line0_fall || line0_quiesce) fail("first map word not between the fall and the cut");
    if (map_dones != 0) fail("MAP_DONE for a frame whose first map word came before the cut");
    axi_raw_n = 1'b0;
    tick(8);
    axi_raw_n = 1'b1;
    wait (axi_quiesce);
    tick();
    while (u_axi_rst.lead_chain_q[0] == 1'b0) tick();
    map_frame(1'b1);
    if (!line0_quiesce_last) fail("first map word not in the last quiesce cycle");
    if (map_dones != 0) fail("MAP_DONE for a frame whose first map word came in the quiesce");
    axi_raw_n = 1'b0;
    tick(8);
    axi_raw_n = 1'b1;
    while (u_axi_rst.lead_chain_q[1] == 1'b0) tick();
    map_frame(1'b1);
    if (line0_quiesce || !line0_quiesce_before) fail("first map word not in the first cycle out of reset");
    if (map_dones != 1) begin
      fail($sformatf("%0d MAP_DONE for a frame whose first map word came as the AXI side left reset",
                     map_dones));
    end

    // A frame after the resets, so that the next frame of parity 1 has a prior
    run_frame(1'b0, 1'b1, had);

    // Depth map: every line of a frame lands at its place, then MAP_DONE.
    // The second frame runs beside prior traffic, so the two write sources
    // share the write channel.
    for (int p = 0; p < PSETS; p++) params[p].map_en = 1'b1;
    map_check(1'b0, 1'b0);
    map_check(1'b1, 1'b1);

    // Write answers held while a frame closed after 5 lines, one of 2 lines and
    // line 0 of a whole frame go out, all of one burst. Only the whole frame
    // raises MAP_DONE, once its last line is answered, with and without an
    // error on the first answer of the closed frame.
    for (int e = 0; e < 2; e++) begin
      int b_before;
      map_dones = 0;
      b_at_done = -1;
      overruns = 0;
      b_before = b_count;
      hold_b = 1'b1;
      err_b_left = e;
      for (int y = 0; y < 5; y++) map_line(1'b0, y);
      for (int y = 0; y < 2; y++) map_line(1'b1, y);
      map_line(1'b0, 0);
      tick(100);
      hold_b = 1'b0;
      for (int y = 1; y < H; y++) map_line(1'b0, y);
      tick(500);
      if (b_count - b_before != 5 + 2 + H) begin
        fail($sformatf("map frames in flight: %0d answers, expected %0d", b_count - b_before,
                       5 + 2 + H));
      end
      if (map_dones != 1 || b_at_done != b_count) begin
        fail($sformatf("map frames in flight, error %0d: %0d MAP_DONE, the last after %0d of %0d answers",
                       e, map_dones, b_at_done - b_before, b_count - b_before));
      end
      if (overruns != 0) fail($sformatf("map frames in flight: %0d overruns", overruns));
    end

    // AWREADY held low: W sends 8 bursts ahead of their addresses, as many
    // as the master commits to, 2 more wait in the map queue and the 11th
    // finds no room. With WREADY held low instead, 2 bursts go out on AW, 2
    // wait in the queue and the 3rd finds no room.
    map_hold(1'b1, 10);
    map_hold(1'b0, 2);

    // Pipeline reset alone while AWREADY is held low, with two map bursts
    // sent on W ahead of their addresses and 15 words of the next one
    // queued. The two bursts keep their data, and the next line after the
    // reset is at its place.
    hold_aw = 1'b1;
    for (int y = 0; y < 3; y++) begin
      map_line(1'b0, y, 0, (y < 2) ? W / 8 : W / 8 - 1, 0);
      held_words[y] = line_words;
    end
    tick(40);
    if (dut.u_axi.awpend_count != 2 || wbeats_q.size() != W / 4) begin
      fail($sformatf("%0d bursts and %0d beats on W ahead of AW before the short rst_n, expected 2 and %0d",
                     dut.u_axi.awpend_count, wbeats_q.size(), W / 4));
    end
    rst_raw_n = 1'b0;
    tick(8);
    rst_raw_n = 1'b1;
    tick(40);
    hold_aw = 1'b0;
    tick(200);
    if (wbeats_expected.size() != 0 || wbeats_q.size() != 0 || b_pending != 0) begin
      fail("bursts sent ahead on W not finished after a short rst_n");
    end
    for (int y = 0; y < 2; y++) begin
      if (!map_words_in_mem(1'b0, y, held_words[y])) fail($sformatf("map line %0d sent ahead on W not at its place", y));
    end
    map_line(1'b0, 5);
    tick(100);
    if (!map_line_in_mem(1'b0, 5)) fail("map line after a short rst_n with AWREADY held not at its place");
    run_frame(1'b0, 1'b1, had);

    // Slaves that order their ready signals: AWREADY only while WVALID is
    // high, AWREADY only once the burst's last W beat is in, and WREADY only
    // for a burst whose AW is in. Prior rows and map lines share the write
    // channel, and every one must land at its place. With the second slave
    // every burst finishes on W before its AW, with the third none does.
    run_frame(1'b1, 1'b1, had);
    foreach (slave_modes[i]) begin
      int ahead_before, aws_before;
      ahead_before = w_ahead;
      aws_before = aw_count;
      slave_mode = slave_modes[i];
      map_check(1'b0, 1'b1);
      map_check(1'b1, 1'b1);
      slave_mode = SLAVE_FREE;
      tick(10);
      $display("slave mode %0d: %0d bursts finished on W before their AW", slave_modes[i],
               w_ahead - ahead_before);
      if (slave_modes[i] == SLAVE_W_AFTER_AW && w_ahead != ahead_before) begin
        fail("W burst finished before its AW with a slave that waits for AW");
      end
      if (slave_modes[i] == SLAVE_AW_AFTER_WLAST && w_ahead - ahead_before != aw_count - aws_before) begin
        fail($sformatf("slave mode %0d: %0d of %0d bursts finished on W before their AW",
                       slave_modes[i], w_ahead - ahead_before, aw_count - aws_before));
      end
    end
    $display("cycles: %0d", cycle);

    if (errors == 0) begin
      $display("PASS test-csd_tstore");
    end else begin
      $display("FAIL test-csd_tstore (%0d errors)", errors);
    end
    $finish;
  end

  // The synchronized resets start at random values and reach the units
  // only some cycles after the raw resets, so the bound checkers wait for
  // both resets to take effect once
  initial begin
    $assertoff;
    wait (pipe_rst_n === 1'b0 && axi_rst_n === 1'b0);
    $asserton;
  end

  // Cycle watchdog
  initial begin
    #4000000;
    $display("FAIL test-csd_tstore (cycle watchdog)");
    $finish;
  end

endmodule
