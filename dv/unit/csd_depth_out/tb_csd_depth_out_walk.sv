// Unit testbench for the map words of csd_depth_out_walk around a drop

module tb_csd_depth_out_walk;

  import csd_pkg::*;
  import csd_depth_out_pkg::*;

  localparam int unsigned BURST = 16;
  localparam logic [15:0] PIX_ZERO_D = 16'h0100;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           abort = 1'b0;
  logic                           desc_valid = 1'b0;
  csd_depth_walk_t                desc = '0;
  logic                           desc_pop;
  logic                           path_rd_en;
  csd_path_addr_t                 path_rd_addr;
  csd_path_data_t                 path_rd_data = '0;
  logic            [WQ_C_W-1:0]   held;
  logic                           disp_push;
  csd_depth_word_t                disp_word;
  logic                           map_valid;
  csd_map_word_t                  map_word;
  logic                           line_done;
  csd_depth_walk_t                line_done_desc;

  csd_depth_out_walk u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_walk_abort        (abort),
      .desc_walk_valid       (desc_valid),
      .desc_walk             (desc),
      .walk_desc_pop         (desc_pop),
      .walk_path_rd_en       (path_rd_en),
      .walk_path_rd_addr     (path_rd_addr),
      .path_walk_rd_data     (path_rd_data),
      .disp_walk_held        (held),
      .walk_disp_push        (disp_push),
      .walk_disp_word        (disp_word),
      .depth_tstore_map_valid(map_valid),
      .depth_tstore_map      (map_word),
      .walk_top_done         (line_done),
      .walk_top_done_desc    (line_done_desc)
  );

  always #1 clk = !clk;

  int            errors = 0;
  int            width = 0;
  int            cap = 0;
  int            pushes = 0;
  int            push_base = 0;
  int            dones = 0;
  longint        cyc = 0;
  localparam longint WATCHDOG = 200_000;
  longint        pop_at = -1;
  csd_map_word_t words[$];
  longint        word_at[$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: %s", msg);
  endfunction

  // Path of d = 0 everywhere: ML and MR in turn, every flag set, and the bits
  // past the last command clear
  function automatic logic [CMD_WORD-1:0] cmd_word(int k);
    logic [CMD_WORD-1:0] word = '0;
    for (int b = 0; b < CMD_WORD; b++) begin
      if (k * CMD_WORD + b < 2 * width - 2) word[b] = b[0];
    end
    return word;
  endfunction

  // Path port with one cycle of latency, and a word FIFO that never drains
  // once cap words have gone in, so the walker stops inside the line
  always @(posedge clk) begin
    path_rd_data <= {$urandom, $urandom};
    if (path_rd_en) begin
      path_rd_data.cmds  <= cmd_word(int'(path_rd_addr.index));
      path_rd_data.flags <= '1;
    end
    cyc <= cyc + 1;
    if (desc_pop) begin
      desc_valid <= 1'b0;
      pop_at <= cyc;
    end
    if (disp_push) pushes <= pushes + 1;
    if (map_valid) begin
      words.push_back(map_word);
      word_at.push_back(cyc);
    end
    if (line_done) dones <= dones + 1;

    // Cycle watchdog
    if (cyc > WATCHDOG) begin
      $display("ERROR: cycle watchdog at %0d", cyc);
      $display("TB FAIL");
      $finish;
    end
  end

  assign held = (pushes - push_base >= cap) ? WQ_C_W'(WORDQ_WORDS) : '0;

  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  // Settings of a line, with the fields the walker only passes on random
  function automatic csd_line_set_t random_set(int w);
    csd_line_set_t set;
    set = {$urandom, $urandom, $urandom, $urandom};
    set.width = XW'(w);
    set.offset = '0;
    set.map_en = 1'b1;
    return set;
  endfunction

  // One line of width w, stalled after about stop words (0 for none) and
  // then dropped. Checks every map word the walker sends for the line.
  task automatic run_line(string name, int w, int line, int stop);
    int n = w / MAP_PIX;
    int real_words = 0;
    int pads = 0;
    int expect_to;
    int word_base = words.size();
    int done_base = dones;
    csd_map_word_t got[$];
    csd_line_set_t lset = random_set(w);
    width = w;
    cap = (stop > 0) ? stop : 1 << 20;
    push_base = pushes;
    desc <= '{
        late: 1'b0,
        seq: 16'(line),
        frame: 1'b0,
        line: LINE_W'(line),
        last: 1'b0,
        set: lset
    };
    desc_valid <= 1'b1;
    do tick(1); while (desc_valid);
    if (stop == 0) begin
      do tick(1); while (dones == done_base);
      tick(20);
    end else begin
      do tick(1); while (pushes - push_base < cap);
      tick(20);
      abort <= 1'b1;
      tick(ABORT_CYCLES + 1);
      abort <= 1'b0;
      tick(4 * BURST + 20);
    end

    // Walked words carry the disparities in order, pads carry zero
    for (int i = word_base; i < words.size(); i++) got.push_back(words[i]);
    foreach (got[i]) begin
      if (got[i].line != LINE_W'(line) || got[i].frame != 1'b0) begin
        fail($sformatf("%s: word %0d names line %0d", name, i, got[i].line));
      end
      if (got[i].set != lset) begin
        fail($sformatf("%s: word %0d carries set %h, line's %h", name, i, got[i].set, lset));
      end
      if (int'(got[i].index) != i) begin
        fail($sformatf("%s: word %0d has index %0d", name, i, got[i].index));
      end
      if (got[i].data == {MAP_PIX{PIX_ZERO_D}} && pads == 0) begin
        real_words++;
      end else if (got[i].data == '0) begin
        pads++;
      end else begin
        fail($sformatf("%s: word %0d carries %h", name, i, got[i].data));
      end
      if (got[i].last != (stop == 0 && i == n - 1)) begin
        fail($sformatf("%s: word %0d of %0d has last %0d", name, i, n, got[i].last));
      end
    end

    // A whole line has every word. A cut line ends its open burst with pads,
    // up to the burst's sixteenth word or the line's last word.
    if (stop == 0) begin
      if (real_words != n || pads != 0 || dones != done_base + 1) begin
        fail($sformatf("%s: %0d words, %0d pads, %0d done", name, real_words, pads,
                       dones - done_base));
      end
    end else begin
      expect_to = ((real_words + BURST - 1) / BURST) * BURST;
      if (expect_to > n) expect_to = n;
      if (real_words == 0 || real_words >= n || got.size() != expect_to || dones != done_base) begin
        fail($sformatf("%s: %0d words walked, %0d sent in all, expected %0d, %0d done", name,
                       real_words, got.size(), expect_to, dones - done_base));
      end
    end
    $display("%s: W %0d, %0d words walked, %0d padded", name, w, real_words, pads);
  endtask

  // The longest padding: a line cut just after the first word of a burst,
  // with the next line's descriptor offered as soon as the emptying ends.
  // The pads come one a cycle from the cycle after the emptying starts, the
  // burst is closed 15 cycles after it starts, and the next line is taken
  // only after that.
  task automatic run_worst_pad(string name, int w, int line, int stop);
    int n = w / MAP_PIX;
    int word_base = words.size();
    int first_pad = -1;
    int pads = 0;
    longint abort_at;
    longint last_pad_at = -1;
    longint prev_at = -1;
    csd_line_set_t lset = random_set(w);
    csd_line_set_t nset = random_set(w);
    width = w;
    cap = stop;
    push_base = pushes;
    desc <= '{
        late: 1'b0,
        seq: 16'(line),
        frame: 1'b0,
        line: LINE_W'(line),
        last: 1'b0,
        set: lset
    };
    desc_valid <= 1'b1;
    do tick(1); while (desc_valid);
    do tick(1); while (pushes - push_base < cap);
    tick(20);
    abort <= 1'b1;
    tick(1);
    abort_at = cyc;
    tick(ABORT_CYCLES);
    abort <= 1'b0;
    cap = 1 << 20;
    push_base = pushes;
    desc <= '{
        late: 1'b0,
        seq: 16'(line + 1),
        frame: 1'b0,
        line: LINE_W'(line + 1),
        last: 1'b0,
        set: nset
    };
    desc_valid <= 1'b1;
    do tick(1); while (desc_valid);
    do tick(1); while (words.size() < word_base + ((stop + BURST - 1) / BURST) * BURST + n && cyc < abort_at + 20000);
    tick(20);

    for (int i = word_base; i < words.size(); i++) begin
      if (words[i].set != ((words[i].line == LINE_W'(line)) ? lset : nset)) begin
        fail($sformatf("%s: word %0d of line %0d carries set %h", name, i, words[i].line,
                       words[i].set));
      end
      if (words[i].line == LINE_W'(line)) begin
        if (words[i].data == '0) begin
          if (first_pad < 0) first_pad = i - word_base;
          if (prev_at >= 0 && pads > 0 && word_at[i] - prev_at != 1) begin
            fail($sformatf("%s: pad %0d comes %0d cycles after the one before", name, pads,
                           word_at[i] - prev_at));
          end
          if (pads == 0 && word_at[i] - abort_at != 1) begin
            fail($sformatf("%s: first pad %0d cycles after the emptying starts", name,
                           word_at[i] - abort_at));
          end
          pads++;
          last_pad_at = word_at[i];
        end
        prev_at = word_at[i];
      end else if (words[i].line == LINE_W'(line + 1)) begin
        if (word_at[i] <= last_pad_at || pop_at <= last_pad_at) begin
          fail($sformatf("%s: next line taken at %0d, its word at %0d, last pad at %0d", name,
                         pop_at, word_at[i], last_pad_at));
        end
      end else begin
        fail($sformatf("%s: word of line %0d", name, words[i].line));
      end
    end
    if (first_pad != stop || pads != BURST - 1 || last_pad_at - abort_at != 15) begin
      fail($sformatf("%s: %0d words walked, %0d padded, last pad %0d cycles after the emptying",
                     name, first_pad, pads, last_pad_at - abort_at));
    end
    $display("%s: W %0d, %0d words walked, %0d padded, last pad %0d cycles after the emptying starts, next line taken %0d cycles after it",
             name, w, first_pad, pads, last_pad_at - abort_at, pop_at - last_pad_at);
  endtask

  initial begin
    tick(4);
    rst_n <= 1'b1;
    tick(4);
    run_line("whole", 256, 3, 0);
    run_line("cut in the only burst", 128, 63, 5);
    run_line("cut in the first of two bursts", 256, 20, 5);
    run_line("cut in the last burst", 256, 21, 21);
    run_line("cut in a short last burst", 224, 22, 18);
    run_line("whole after the cuts", 224, 23, 0);
    run_worst_pad("cut after the first word of the only burst", 128, 40, 1);
    run_worst_pad("cut after the first word of the second burst", 256, 50, 17);
    run_line("whole after the longest pads", 256, 60, 0);
    $display("walker bench ended at cycle %0d", cyc);
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
