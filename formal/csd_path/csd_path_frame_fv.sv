// Formal harness for the frame-end logic of csd_path

module csd_path_frame_fv
  import csd_pkg::*;
(
    input logic           clk,
    input csd_params_t    any_params,
    input logic           any_eof_valid,
    input csd_frame_end_t any_eof,
    input logic           any_fused_valid,
    input csd_fused_t     any_fused,
    input csd_path_mark_t any_hold
);

  // Reset for the first cycle only
  logic rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // One parameter set in every slot, W = 32 and H of 16 or 32 lines
  csd_params_t              params        [PSETS];
  logic        [LINE_W-1:0] height_q = '0;

  assign params = '{default: any_params};

  always @(posedge clk) begin
    height_q <= any_params.height;
    assume (any_params.width == XW'(32));
    assume (any_params.height == LINE_W'(16) || any_params.height == LINE_W'(32));
    if (rst_n) begin
      assume (any_params.height == height_q);
    end
  end

  logic           [EYES-1:0] rd_en;
  csd_path_addr_t [EYES-1:0] rd_addr;
  csd_path_data_t [EYES-1:0] rd_data;
  csd_path_mark_t            avail;
  csd_evt_t                  evt;

  assign rd_en   = '0;
  assign rd_addr = '0;

  csd_path #(
      .NUM_W(4)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_all_params        (params),
      .in_all_eof_valid      (any_eof_valid),
      .in_all_eof            (any_eof),
      .dense_path_fused_valid(any_fused_valid),
      .dense_path_fused      (any_fused),
      .synth_path_rd_en      (rd_en),
      .synth_path_rd_addr    (rd_addr),
      .path_synth_rd_data    (rd_data),
      .path_synth_avail      (avail),
      .synth_path_hold       (any_hold),
      .path_csr_evt          (evt)
  );

endmodule

`ifdef FV_ORDER
`define FV_ORDER_CHECK assert
`else
`define FV_ORDER_CHECK assume
`endif

`ifdef FV_LINES
`define FV_LINES_CHECK assert
`else
`define FV_LINES_CHECK assume
`endif

`ifdef FV_BASES
`define FV_BASES_CHECK assert
`define FV_BASES_ON
`elsif FV_USE_BASES
`define FV_BASES_CHECK assume
`define FV_BASES_ON
`endif

// Environment and properties, bound into csd_path. Frames are followed by a
// true index modulo 8 at the input, in the base rows, in the builder and in
// the renderer's hold.
module csd_path_frame_props
  import csd_pkg::*;
#(
    parameter int unsigned QE_W = 4 + 4 + LINE_W + XW
) (
    input logic                          clk,
    input logic                          rst_n,
    input csd_params_t                   params,
    input logic                          eof_valid,
    input csd_frame_end_t                eof,
    input logic                          fused_valid,
    input csd_fused_t                    fused,
    input csd_path_mark_t                hold,
    input csd_path_mark_t                hold_q,
    input csd_path_mark_t                avail,
    input csd_path_mark_t                built_q,
    input logic                          frame_end_full,
    input logic                          frame_end_known,
    input logic                          frame_end_run,
    input logic           [         3:0] frame_end_run_count,
    input logic           [ 8*QE_W-1:0] frame_end_q,
    input logic           [         3:0] frame_end_wr_q,
    input logic           [         3:0] frame_end_rd_q,
    input logic                          frame_end_push,
    input logic                          frame_end_merge,
    input logic                          frame_finish,
    input logic                          frame_without_bases,
    input logic                          build_start,
    input logic                          build_done,
    input logic                          build_frame_q,
    input logic           [         3:0] build_num_q,
    input logic           [         3:0] hold_num_q,
    input logic                          frame_bases,
    input logic                          later_bases,
    input logic           [         1:0] build_slot,
    input logic                          start_valid,
    input logic                          build_busy_q,
    input logic           [FROW_W+1-1:0] int_id_q,
    input logic           [FROW_W+1-1:0] int_last,
    input logic           [  FROW_W-1:0] build_rows,
    input logic           [  LINE_W-1:0] build_lines,
    input logic                          int_interp,
    input logic           [  FROW_W-1:0] row_a,
    input logic           [  FROW_W-1:0] row_b,
    input logic           [  LINE_W-1:0] lines_q,
    input logic           [  LINE_W-1:0] avail_line_d,
    input logic           [         3:0] run_last_q,
    input logic                          run_stable_q,
    input csd_path_mark_t                finished_q,
    input logic           [         3:0] finished_num_q,
    input logic                          finished_next_q
);

`ifdef FV_IDX_W
  localparam int unsigned IDX_W = `FV_IDX_W;
`else
  localparam int unsigned IDX_W = 3;
`endif
  localparam int unsigned FRAMES = 1 << IDX_W;
  localparam int unsigned INT_ID_W = FROW_W + 1;

  typedef logic [IDX_W-1:0] idx_t;

  function automatic logic signed [IDX_W-1:0] ahead(idx_t a, idx_t b);
    return $signed(a - b);
  endfunction

  // A line may enter the input in any cycle
  logic              any_line;

  // Input frames
  idx_t              in_idx_q;
  logic [LINE_W-1:0] in_lines_q;
  logic [LINE_W-1:0] frame_lines_q[FRAMES];

  function automatic logic [LINE_W-1:0] lines_of(idx_t idx);
    return (idx == in_idx_q) ? in_lines_q : frame_lines_q[idx];
  endfunction

  // Frames with a complete block-row that have ended and are not finished
  // before frame last, and the frames of the run at the head of the builder
  idx_t              build_idx_q;

  function automatic int long_waiting(idx_t last);
    int n;
    n = 0;
    for (int k = 0; k < FRAMES; k++) begin
      if (idx_t'(k) < idx_t'(last - build_idx_q) && idx_t'(build_idx_q + idx_t'(k)) != in_idx_q
          && frame_lines_q[idx_t'(build_idx_q+idx_t'(k))] >= LINE_W'(16)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic idx_t run_length();
    idx_t n;
    logic open;
    n = '0;
    open = 1'b1;
    for (int k = 0; k < FRAMES; k++) begin
      if (open && idx_t'(k) < idx_t'(in_idx_q - build_idx_q)
          && frame_lines_q[idx_t'(build_idx_q+idx_t'(k))] < LINE_W'(16)) begin
        n = n + 1'b1;
      end else begin
        open = 1'b0;
      end
    end
    return (n == '0) ? idx_t'(1) : n;
  endfunction

  // Base rows, in frame order
  idx_t              row_idx_q;
  logic [FROW_W-1:0] row_next_q;
  logic              in_row_q;
  logic [LINE_W-1:0] row_frame_lines;
  logic [FROW_W-1:0] row_frame_rows;
  logic              row_ready;

  assign row_frame_lines = lines_of(row_idx_q);
  assign row_frame_rows = FROW_W'({row_frame_lines >> 4, 2'b00});
  assign row_ready = (LINE_W + 2)'(row_frame_lines) >= (LINE_W + 2)'({row_next_q[FROW_W-1:2] + 1'b1, 4'b0000})
                     && (row_next_q != '0 || long_waiting(row_idx_q) <= 2);

  // Renderer
  idx_t              ren_idx_q;
  idx_t              ren_idx_d;
  logic [MARK_NUM_W-1:0] ren_num_q;
  logic [LINE_W-1:0] ren_line_q;
  logic              ren_valid_q;

  assign ren_idx_d = (hold.frame == ren_idx_q[0]) ? ren_idx_q : ren_idx_q + 1'b1;

  // Record of the interval buffer slots and of the lines built per frame
  logic              slot_valid_q [     3];
  idx_t              slot_idx_q   [     3];
  logic [LINE_W-1:0] slot_last_q  [     3];
  logic [LINE_W-1:0] built_lines_q[FRAMES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_idx_q <= '0;
      in_lines_q <= '0;
      row_idx_q <= '0;
      row_next_q <= '0;
      in_row_q <= 1'b0;
      build_idx_q <= '0;
      ren_idx_q <= '0;
      ren_line_q <= '0;
      ren_valid_q <= 1'b0;
      for (int f = 0; f < FRAMES; f++) begin
        frame_lines_q[f] <= '0;
        built_lines_q[f] <= '0;
      end
      for (int s = 0; s < 3; s++) begin
        slot_valid_q[s] <= 1'b0;
        slot_idx_q[s]   <= '0;
        slot_last_q[s]  <= '0;
      end
    end else begin
      if (eof_valid) begin
        frame_lines_q[in_idx_q] <= in_lines_q;
        in_idx_q <= in_idx_q + 1'b1;
        in_lines_q <= '0;
      end else if (any_line && in_lines_q < params.height) begin
        in_lines_q <= in_lines_q + 1'b1;
      end

      if (fused_valid) begin
        in_row_q <= !in_row_q;
        if (in_row_q) begin
          row_next_q <= row_next_q + 1'b1;
        end
      end else if (!in_row_q && row_idx_q != in_idx_q && row_next_q == row_frame_rows) begin
        row_idx_q  <= row_idx_q + 1'b1;
        row_next_q <= '0;
      end

      ren_valid_q <= hold.valid;
      ren_idx_q   <= ren_idx_d;
      ren_line_q  <= hold.line;
      ren_num_q   <= hold.num;

      if (build_done) begin
        slot_valid_q[build_slot] <= 1'b1;
        slot_idx_q[build_slot] <= build_idx_q;
        slot_last_q[build_slot] <= avail_line_d - 1'b1;
        built_lines_q[build_idx_q] <= avail_line_d;
      end
      if (frame_finish) begin
        build_idx_q <= build_idx_q + run_length();
        for (int k = 1; k < FRAMES; k++) begin
          if (idx_t'(k) <= run_length() + 1'b1) begin
            built_lines_q[idx_t'(build_idx_q+idx_t'(k))] <= '0;
          end
        end
      end
    end
  end

  // Environment
  always @(posedge clk) begin
    if (rst_n) begin
      // Frame ends alternate in parity and carry the lines that entered, at
      // least one. A frame with a complete block-row never ends while three
      // such frames wait, and the input stays less than half the index range
      // ahead of the build and of the hold, so that the index names every
      // frame and their distances.
      if (eof_valid) begin
        assume (eof.frame == in_idx_q[0]);
        assume (eof.lines == in_lines_q);
        assume (in_lines_q != '0);
        if (in_lines_q >= LINE_W'(16)) begin
          assume (long_waiting(in_idx_q) <= 2);
        end
        assume (idx_t'(in_idx_q - build_idx_q) < idx_t'(FRAMES / 2 - 1));
        assume (idx_t'(in_idx_q - ren_idx_q) < idx_t'(FRAMES / 2 - 1));
      end

      // A row starts with x = 0 and ends with its last sample, rows of a
      // frame in order from 0, row j once its block-row has entered, and row 0
      // only while at most two earlier frames with a complete block-row wait
      if (fused_valid) begin
        assume (fused.frame == row_idx_q[0]);
        assume (fused.row == row_next_q);
        if (in_row_q) begin
          assume (fused.x != '0 && fused.last);
        end else begin
          assume (fused.x == '0 && !fused.last && row_ready);
        end
      end

      // The hold is valid from reset, moves forward within a frame up to the
      // frame's end, and enters the next frame only once it has started. It
      // runs more than one frame ahead of the build only into a run of short
      // frames at the head of the builder.
      assume (hold.valid);
      assume (hold.line <= lines_of(ren_idx_d));
      if (ren_idx_d != ren_idx_q) begin
        assume (ren_idx_q != in_idx_q);
        assume (ahead(ren_idx_d, build_idx_q) <= 1
                || (frame_end_known && frame_end_run
                    && int'(ahead(ren_idx_d, build_idx_q)) <= int'(run_length())));
      end else if (ren_valid_q) begin
        assume (hold.line >= ren_line_q);
      end
      // The frame number the hold carries moves on with each frame it enters
      if (ren_valid_q) begin
        assume (hold.num == ren_num_q + MARK_NUM_W'(ren_idx_d != ren_idx_q));
      end
    end
  end

  // Shadow of the frame-end queue: the first frame and the number of frames of
  // every entry, following the pushes and merges
  idx_t              sh_first_q[8];
  idx_t              sh_count_q[8];
  logic [QE_W-1:0]   entry      [8];

  for (genvar e = 0; e < 8; e++) begin : g_entry
    assign entry[e] = frame_end_q[e*QE_W+:QE_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 8; e++) begin
        sh_first_q[e] <= '0;
        sh_count_q[e] <= '0;
      end
    end else begin
      if (frame_end_merge) begin
        sh_count_q[3'(frame_end_wr_q-1'b1)] <= sh_count_q[3'(frame_end_wr_q-1'b1)] + 1'b1;
      end
      if (frame_end_push) begin
        sh_first_q[3'(frame_end_wr_q)] <= in_idx_q;
        sh_count_q[3'(frame_end_wr_q)] <= idx_t'(1);
      end
    end
  end

  // Properties, in groups that the proof takes one at a time
  always @(posedge clk) begin
    if (rst_n) begin
      // Frames are built in input order and numbered as the renderer sees
      // them. The other groups take these as assumptions, which is sound
      // because the order group proves them with no assumption of theirs.
      `FV_ORDER_CHECK(build_frame_q == build_idx_q[0]);
      `FV_ORDER_CHECK(build_num_q[IDX_W-1:0] == build_idx_q);
      `FV_ORDER_CHECK(frame_end_known == (in_idx_q != build_idx_q));

      // Helper invariants that make the group inductive: the distances the
      // environment keeps, the lines of every waiting frame, the renderer's
      // copy of the hold and the frame numbers the finish logic keeps
      `FV_ORDER_CHECK(idx_t'(in_idx_q - build_idx_q) <= idx_t'(FRAMES / 2 - 1));
      `FV_ORDER_CHECK(idx_t'(in_idx_q - ren_idx_q) <= idx_t'(FRAMES / 2 - 1));
      `FV_ORDER_CHECK(in_lines_q <= params.height);
      for (int k = 0; k < FRAMES; k++) begin
        if (idx_t'(k) < idx_t'(in_idx_q - build_idx_q)) begin
          `FV_ORDER_CHECK(frame_lines_q[idx_t'(build_idx_q+idx_t'(k))] != '0
                          && frame_lines_q[idx_t'(build_idx_q+idx_t'(k))] <= params.height);
        end
      end
      `FV_ORDER_CHECK(hold_q.valid == ren_valid_q && hold_q.line == ren_line_q);
      if (run_stable_q) begin
        `FV_ORDER_CHECK(run_last_q == build_num_q + frame_end_run_count - 1'b1);
      end
      if (finished_q.valid && finished_next_q) begin
        `FV_ORDER_CHECK(finished_num_q == build_num_q - 1'b1);
      end

      `FV_ORDER_CHECK(!frame_end_full);
      // Every entry holds the frames that follow those of the entry before,
      // a run only frames of fewer than 16 lines
      if (frame_end_known) begin
        `FV_ORDER_CHECK(sh_first_q[3'(frame_end_rd_q)] == build_idx_q);
      end
      `FV_ORDER_CHECK(frame_end_wr_q - frame_end_rd_q <= 4'(idx_t'(in_idx_q - build_idx_q)));
      for (int k = 0; k < 8; k++) begin
        if (4'(k) < frame_end_wr_q - frame_end_rd_q) begin
          `FV_ORDER_CHECK(sh_count_q[3'(frame_end_rd_q+4'(k))] != '0);
          `FV_ORDER_CHECK(int'(idx_t'(sh_first_q[3'(frame_end_rd_q+4'(k))] - build_idx_q))
                          + int'(sh_count_q[3'(frame_end_rd_q+4'(k))])
                          <= int'(idx_t'(in_idx_q - build_idx_q)));
          `FV_ORDER_CHECK(entry[3'(frame_end_rd_q+4'(k))][QE_W-1]
                          == sh_first_q[3'(frame_end_rd_q+4'(k))][0]);
          `FV_ORDER_CHECK(entry[3'(frame_end_rd_q+4'(k))][QE_W-2]
                          == (frame_lines_q[sh_first_q[3'(frame_end_rd_q+4'(k))]] < LINE_W'(16)));
          `FV_ORDER_CHECK(entry[3'(frame_end_rd_q+4'(k))][QE_W-3]
                          == sh_count_q[3'(frame_end_rd_q+4'(k))][0]);
          `FV_ORDER_CHECK(entry[3'(frame_end_rd_q+4'(k))][XW+LINE_W+:4]
                          == 4'(sh_count_q[3'(frame_end_rd_q+4'(k))]));
          `FV_ORDER_CHECK(entry[3'(frame_end_rd_q+4'(k))][XW+:LINE_W]
                          == frame_lines_q[idx_t'(sh_first_q[3'(frame_end_rd_q+4'(k))]
                                                  + sh_count_q[3'(frame_end_rd_q+4'(k))] - 1'b1)]);
          if (sh_count_q[3'(frame_end_rd_q+4'(k))] != idx_t'(1)) begin
            `FV_ORDER_CHECK(entry[3'(frame_end_rd_q+4'(k))][QE_W-2]);
          end
          for (int j = 0; j < FRAMES; j++) begin
            if (idx_t'(j) < sh_count_q[3'(frame_end_rd_q+4'(k))]
                && entry[3'(frame_end_rd_q+4'(k))][QE_W-2]) begin
              `FV_ORDER_CHECK(frame_lines_q[idx_t'(sh_first_q[3'(frame_end_rd_q+4'(k))]+idx_t'(j))]
                              < LINE_W'(16));
            end
          end
          if (4'(k) + 1'b1 < frame_end_wr_q - frame_end_rd_q) begin
            `FV_ORDER_CHECK(!(entry[3'(frame_end_rd_q+4'(k))][QE_W-2]
                              && entry[3'(frame_end_rd_q+4'(k)+1'b1)][QE_W-2]));
            `FV_ORDER_CHECK(sh_first_q[3'(frame_end_rd_q+4'(k)+1'b1)]
                            == sh_first_q[3'(frame_end_rd_q+4'(k))]
                               + sh_count_q[3'(frame_end_rd_q+4'(k))]);
          end else begin
            `FV_ORDER_CHECK(in_idx_q == sh_first_q[3'(frame_end_rd_q+4'(k))]
                                        + sh_count_q[3'(frame_end_rd_q+4'(k))]);
          end
        end
      end
      if (frame_end_known) begin
        `FV_ORDER_CHECK(frame_end_run == (frame_lines_q[build_idx_q] < LINE_W'(16)));
        if (frame_end_run) begin
          `FV_ORDER_CHECK(frame_end_run_count == 4'(run_length()));
        end
      end
      if (hold_q.valid) begin
        `FV_ORDER_CHECK(hold_q.frame == ren_idx_q[0]);
        `FV_ORDER_CHECK(hold_num_q - build_num_q == 4'($signed(ahead(ren_idx_q, build_idx_q))));
        `FV_ORDER_CHECK(ahead(build_idx_q, ren_idx_q) <= 2 || !finished_next_q);
        `FV_ORDER_CHECK(ahead(build_idx_q, ren_idx_q) >= -1
                        || (frame_end_known && frame_end_run
                            && int'(ahead(ren_idx_q, build_idx_q)) <= int'(run_length())));
      end

      // The line count of the frame being built is that frame's own, proved
      // with the order group assumed and assumed by the groups after it
`ifndef FV_ORDER
      if (frame_end_known) begin
        `FV_LINES_CHECK(build_lines == frame_lines_q[idx_t'(build_idx_q+run_length()-1'b1)]);
      end
`endif

      // Rows of the frame being built against its bases flag, proved with
      // the two groups above assumed and assumed by the end-of-frame and
      // renderer groups
`ifdef FV_BASES_ON
      `FV_BASES_CHECK(idx_t'(row_idx_q - build_idx_q) <= idx_t'(4));
      if (!frame_bases) begin
        `FV_BASES_CHECK(int_id_q == '0 && !build_busy_q);
      end
      if (later_bases) begin
        `FV_BASES_CHECK(row_idx_q != build_idx_q);
      end
      if (row_idx_q == build_idx_q && row_next_q != '0) begin
        `FV_BASES_CHECK(frame_bases);
      end
      if (row_idx_q == build_idx_q && in_row_q) begin
        `FV_BASES_CHECK(frame_bases || start_valid);
      end
      if (row_idx_q != build_idx_q && frame_lines_q[build_idx_q] >= LINE_W'(16)) begin
        `FV_BASES_CHECK(frame_bases);
      end
`endif

`ifdef FV_INTERVALS
      // Bases of an interval: base 0 above the first, the last base below
      // the last, even in a frame cut after its first block-row
      if (build_start) begin
        assert (row_b < build_rows);
        if (int_id_q == '0) begin
          assert (row_a == '0 && row_b == '0 && !int_interp);
        end else if (int_id_q >= INT_ID_W'(build_rows)) begin
          assert (row_a == build_rows - 1'b1 && row_b == row_a && !int_interp);
        end else begin
          assert (INT_ID_W'(row_a) == int_id_q - 1'b1 && INT_ID_W'(row_b) == int_id_q && int_interp);
        end
      end

      // An interval ends at its own last line or the frame's
      if (build_done) begin
        assert (avail_line_d <= lines_q);
        if (int_id_q >= INT_ID_W'(((LINE_W + 1)'(lines_q) + 1'b1) >> 2)) begin
          assert (avail_line_d == lines_q);
        end
      end
`endif

`ifdef FV_FINISH
      // A frame with bases is finished after its last interval, with all of
      // its lines available
      if (frame_finish && frame_bases) begin
        assert (int_id_q == int_last + 1'b1);
        assert (built_q.valid && built_q.frame == build_frame_q && built_q.line == build_lines);
      end
`endif

`ifdef FV_NO_BASES
      // A frame finished without bases is shorter than a block-row and built
      // nothing
      if (frame_finish && !frame_bases) begin
        assert (frame_without_bases);
        assert (frame_lines_q[build_idx_q] < LINE_W'(16));
        assert (int_id_q == '0);
      end
`endif


`ifdef FV_RENDER
      // An interval slot is rebuilt only after the renderer has left its lines
      if (build_start && slot_valid_q[build_slot]) begin
        assert (ahead(ren_idx_q, slot_idx_q[build_slot]) > 0 ||
                (ren_idx_q == slot_idx_q[build_slot] && hold_q.line > slot_last_q[build_slot]));
      end

      // The lines reported available to the renderer's frame have been built
      if (avail.valid && hold_q.valid && avail.frame == hold_q.frame && avail.line > hold_q.line) begin
        assert (avail.line <= built_lines_q[ren_idx_q]);
      end
`endif
    end
  end

endmodule

bind csd_path csd_path_frame_props u_frame_props (
    .clk                (clk),
    .rst_n              (rst_n),
    .params             (csr_all_params[0]),
    .eof_valid          (in_all_eof_valid),
    .eof                (in_all_eof),
    .fused_valid        (dense_path_fused_valid),
    .fused              (dense_path_fused),
    .hold               (synth_path_hold),
    .hold_q             (hold_q),
    .avail              (path_synth_avail),
    .built_q            (built_q),
    .frame_end_full     (frame_end_full),
    .frame_end_known    (frame_end_known),
    .frame_end_run      (frame_end_head.run),
    .frame_end_run_count(frame_end_head.count),
    .frame_end_q        (frame_end_q),
    .frame_end_wr_q     (frame_end_wr_q),
    .frame_end_rd_q     (frame_end_rd_q),
    .frame_end_push     (frame_end_push),
    .frame_end_merge    (frame_end_merge),
    .frame_finish       (frame_finish_d),
    .frame_without_bases(frame_without_bases),
    .build_start        (build_start_d),
    .build_done         (build_done_d),
    .build_frame_q      (build_frame_q),
    .build_num_q        (build_num_q),
    .hold_num_q         (hold_num_q),
    .frame_bases        (frame_bases),
    .later_bases        (later_bases),
    .build_slot         (build_slot),
    .start_valid        (start_valid),
    .build_busy_q       (build_busy_q),
    .int_id_q           (int_id_q),
    .int_last           (int_last),
    .build_rows         (build_rows),
    .build_lines        (build_lines),
    .int_interp         (int_interp),
    .row_a              (row_a),
    .row_b              (row_b),
    .lines_q            (lines_q),
    .avail_line_d       (avail_line_d),
    .run_last_q         (run_last_q),
    .run_stable_q       (run_stable_q),
    .finished_q         (finished_q),
    .finished_num_q     (finished_num_q),
    .finished_next_q    (finished_next_q)
);
