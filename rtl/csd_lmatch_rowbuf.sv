// Result rows of the local matcher
//
// Lane results are written in any order into the row being searched, keeping the
// larger disparity when two right-to-left samples meet. A finished row leaves in
// column order while the next row is written, and the sweep clears the right-to-left
// field behind it. Both rows and both fields share one RAM of one sample a word.

module csd_lmatch_rowbuf
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
#(
    localparam int unsigned SRC = LANES + 1
) (
    input logic clk,
    input logic rst_n,

    // Row control
    input  logic              ctrl_frame,
    input  logic [PSET_W-1:0] ctrl_pset,
    input  logic [  FB_W-1:0] ctrl_blocks,
    input  logic              ctrl_clear_start,
    input  logic              ctrl_row_start,
    input  logic              ctrl_row_bank,
    input  logic              ctrl_abort,
    output logic              rowbuf_ctrl_clear_busy,
    output logic              rowbuf_ctrl_row_done,
    output logic              rowbuf_ctrl_idle,

    // Spatial bounds of each job
    input logic              [LANES-1:0] disp_lane_job_valid,
    input csd_lmatch_above_t             disp_rowbuf_above,

    // Results from lanes and dispatcher
    input  logic            [SRC-1:0] src_rowbuf_valid,
    input  csd_lmatch_res_t           src_rowbuf_res  [SRC],
    output logic            [SRC-1:0] rowbuf_src_ack,

    // Candidates of the previous row
    input  logic                   disp_cand_en,
    input  logic        [FB_W-1:0] disp_cand_col,
    output csd_sparse_t            rowbuf_disp_cand,
    output logic                   rowbuf_disp_busy,

    // Sparse rows out
    input  logic                         ctrl_send_start,
    input  logic            [FROW_W-1:0] ctrl_send_row,
    input  logic                         ctrl_send_permit,
    output logic                         rowbuf_ctrl_send_busy,
    output logic                         lmatch_dense_sparse_valid,
    output csd_sparse_row_t              lmatch_dense_sparse,
    output csd_evt_t                     lmatch_csr_evt
);

  localparam int unsigned SRC_W = $clog2(SRC);
  localparam int unsigned COL_AW = $clog2(FBLOCKS_MAX);
  localparam int unsigned RAM_AW = COL_AW + 2;
  localparam logic FIELD_LR = 1'b0;
  localparam logic FIELD_RL = 1'b1;

  typedef enum logic [1:0] {
    S_IDLE,
    S_READ_LR,
    S_READ_RL,
    S_CLEAR
  } send_state_t;

  // A sample sits at {col, field, bank}
  function automatic logic [RAM_AW-1:0] ram_at(input logic [COL_AW-1:0] col, input logic field,
                                               input logic bank);
    return {col, field, bank};
  endfunction

  // Writer
  logic              [ SRC_W-1:0]      rr_q;
  logic                                pick_valid;
  logic              [ SRC_W-1:0]      pick_src;
  logic                                grant_ok;
  logic                                w0_valid_q;
  csd_lmatch_res_t                     w0_res_q;
  csd_lmatch_res_t                     pick_res;
  logic                                w1_valid_q;
  logic                                w2_valid_q;
  logic              [  FB_W-1:0]      w1_col_q;
  logic              [   D_W-1:0]      w1_d_q;
  logic              [  FB_W-1:0]      count_q;
  logic                                wr_bank_q;
  csd_sparse_t                         rl_old;
  csd_sparse_t                         rl_new;

  // Candidate bounds per lane
  csd_lmatch_above_t                   above_q         [LANES][2];
  logic              [ LANES-1:0][1:0] above_count_q;
  logic              [ LANES-1:0]      above_wr_q;
  logic              [ LANES-1:0]      above_rd_q;
  csd_lmatch_above_t                   pick_above;
  logic                                pick_lane;
  logic                                pick_edge;

  // Sweep and clear
  send_state_t                         send_state_q;
  logic                                send_bank_q;
  logic              [FROW_W-1:0]      send_row_q;
  logic              [  FB_W-1:0]      send_col_q;
  logic                                send_last;
  logic                                sweep_req;
  logic                                sweep_gnt;
  logic                                beat_valid_q;
  csd_sparse_row_t                     beat_q;
  logic                                beat_take;
  logic                                clear_busy_q;
  logic              [  FB_W-1:0]      clear_col_q;
  logic                                clear_bank_q;

  // Lane acknowledges
  logic              [   SRC-1:0]      grant;
  logic              [   SRC-2:0]      lane_ack_q;

  // RAM port
  logic                                ram_en;
  logic                                ram_we;
  logic              [RAM_AW-1:0]      ram_addr;
  csd_sparse_t                         ram_wdata;
  csd_sparse_t                         ram_rdata;
  logic                                cand_read_q;
  csd_sparse_t                         cand_hold_q;
  logic                                sweep_lr_read_q;
  logic                                sweep_rl_read_q;
  csd_sparse_t                         sweep_lr_q;
  csd_sparse_t                         sweep_rl_q;
  csd_sparse_t                         sweep_rl;

  // Round-robin pick, first request at or after the pointer
  // A lane gets its acknowledge from a register and still shows the result we took
  // in the cycle before, so it is masked here.
  always_comb begin
    logic [2**SRC_W-1:0] req_pad;
    logic [SRC_W:0] index;
    req_pad = '0;
    req_pad[SRC-1:0] = src_rowbuf_valid & ~{1'b0, lane_ack_q};
    pick_valid = 1'b0;
    pick_src = '0;
    for (int n = SRC - 1; n >= 0; n--) begin
      index = {1'b0, rr_q} + (SRC_W + 1)'(n);
      if (index >= (SRC_W + 1)'(SRC)) begin
        index = index - (SRC_W + 1)'(SRC);
      end
      if (req_pad[index[SRC_W-1:0]]) begin
        pick_valid = 1'b1;
        pick_src   = index[SRC_W-1:0];
      end
    end
  end

  always_comb begin
    pick_res = src_rowbuf_res[0];
    for (int n = 1; n < SRC; n++) begin
      if (pick_src == SRC_W'(n)) begin
        pick_res = src_rowbuf_res[n];
      end
    end
  end

  // Bounds queue of every lane
  // A lane holds at most two blocks, one per slot, and hands back its results in the
  // order it took the jobs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < LANES; n++) begin
        above_count_q[n] <= '0;
        above_wr_q[n] <= 1'b0;
        above_rd_q[n] <= 1'b0;
      end
    end else begin
      for (int n = 0; n < LANES; n++) begin
        if (disp_lane_job_valid[n]) begin
          above_wr_q[n] <= !above_wr_q[n];
        end
        if (rowbuf_src_ack[n]) begin
          above_rd_q[n] <= !above_rd_q[n];
        end
        above_count_q[n] <= above_count_q[n] + 2'(disp_lane_job_valid[n]) - 2'(rowbuf_src_ack[n]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < LANES; n++) begin
      if (disp_lane_job_valid[n]) begin
        above_q[n][above_wr_q[n]] <= disp_rowbuf_above;
      end
    end
  end

  always_comb begin
    pick_above = '0;
    for (int n = 0; n < LANES; n++) begin
      if (pick_src == SRC_W'(n)) begin
        pick_above = above_q[n][above_rd_q[n]];
      end
    end
  end

  // Edge check, on the widened disparities
  // A kept pair more than EDGE_STEP outside its block's spatial candidates is
  // written as not kept.
  assign pick_lane = (pick_src != SRC_W'(LANES));
  assign pick_edge = pick_lane && pick_above.any && pick_res.lr.kept
                  && (({1'b0, pick_res.lr.d} > {1'b0, pick_above.lo} + (D_W + 1)'(EDGE_STEP))
                   || ({1'b0, pick_res.lr.d} + (D_W + 1)'(EDGE_STEP) < {1'b0, pick_above.hi}));

  // A kept result takes the port for two more cycles, to read and then
  // write its right-to-left sample, so the next grant waits.
  assign grant_ok = pick_valid && !(w0_valid_q && w0_res_q.lr.kept) && !w1_valid_q;

  always_comb begin
    grant = '0;
    if (grant_ok) begin
      grant[pick_src] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ack_q <= '0;
    end else begin
      lane_ack_q <= grant[SRC-2:0];
    end
  end

  assign rowbuf_src_ack = {grant[SRC-1], lane_ack_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      w0_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
      count_q <= '0;
      wr_bank_q <= 1'b0;
    end else begin
      if (grant_ok) begin
        rr_q <= (pick_src == SRC_W'(SRC - 1)) ? '0 : pick_src + 1'b1;
      end
      w0_valid_q <= grant_ok && !ctrl_abort;
      w1_valid_q <= w0_valid_q && w0_res_q.lr.kept;
      w2_valid_q <= w1_valid_q;
      if (ctrl_row_start) begin
        count_q   <= '0;
        wr_bank_q <= ctrl_row_bank;
      end else if (w0_valid_q) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_ok) begin
      w0_res_q <= pick_res;
      if (pick_edge) begin
        w0_res_q.lr <= '0;
      end
    end
    if (w0_valid_q) begin
      w1_col_q <= w0_res_q.rl_col;
      w1_d_q   <= w0_res_q.rl_d;
    end
  end

  // Compare on write
  assign rl_old = ram_rdata;
  assign rl_new = (rl_old.kept && (rl_old.d >= w1_d_q)) ? rl_old : '{kept: 1'b1, d: w1_d_q};

  assign rowbuf_ctrl_row_done = (count_q == ctrl_blocks) && !w0_valid_q && !w1_valid_q
                             && !w2_valid_q;
  assign rowbuf_ctrl_idle = !w0_valid_q && !w1_valid_q && !w2_valid_q;

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lmatch_csr_evt <= '0;
    end else begin
      lmatch_csr_evt <= '0;
      lmatch_csr_evt.frame <= ctrl_frame;
      lmatch_csr_evt.pset <= ctrl_pset;
      if (w0_valid_q && w0_res_q.searched) begin
        lmatch_csr_evt.l_search <= 1'b1;
        lmatch_csr_evt.l_keep   <= w0_res_q.lr.kept;
        lmatch_csr_evt.l_reject <= w0_res_q.reject;
      end
    end
  end

  // Sweep and right-to-left clear
  assign beat_take = beat_valid_q && ctrl_send_permit;
  assign send_last = (send_col_q == ctrl_blocks - 1'b1);
  assign sweep_req = (send_state_q == S_READ_LR) || (send_state_q == S_READ_RL)
                  || ((send_state_q == S_CLEAR) && (!beat_valid_q || beat_take));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_state_q <= S_IDLE;
      send_bank_q  <= 1'b0;
      send_row_q   <= '0;
      send_col_q   <= '0;
      beat_valid_q <= 1'b0;
      clear_busy_q <= 1'b0;
      clear_col_q  <= '0;
      clear_bank_q <= 1'b0;
    end else begin
      if (beat_take) begin
        beat_valid_q <= 1'b0;
      end
      if (ctrl_abort) begin
        send_state_q <= S_IDLE;
        beat_valid_q <= 1'b0;
      end else begin
        unique case (send_state_q)
          S_IDLE: begin
            if (ctrl_send_start) begin
              send_state_q <= S_READ_LR;
              send_bank_q  <= ctrl_send_row[0];
              send_row_q   <= ctrl_send_row;
              send_col_q   <= '0;
            end
          end
          S_READ_LR: begin
            if (sweep_gnt) begin
              send_state_q <= S_READ_RL;
            end
          end
          S_READ_RL: begin
            if (sweep_gnt) begin
              send_state_q <= S_CLEAR;
            end
          end
          S_CLEAR: begin
            if (sweep_gnt) begin
              beat_valid_q <= 1'b1;
              send_col_q   <= send_col_q + 1'b1;
              send_state_q <= send_last ? S_IDLE : S_READ_LR;
            end
          end
          default: send_state_q <= S_IDLE;
        endcase
      end

      // Frame clear
      if (ctrl_clear_start) begin
        clear_busy_q <= 1'b1;
        clear_col_q  <= '0;
        clear_bank_q <= 1'b0;
      end else if (clear_busy_q) begin
        clear_bank_q <= !clear_bank_q;
        if (clear_bank_q) begin
          clear_col_q <= clear_col_q + 1'b1;
          if (clear_col_q == ctrl_blocks - 1'b1) begin
            clear_busy_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((send_state_q == S_CLEAR) && sweep_gnt) begin
      beat_q.frame <= ctrl_frame;
      beat_q.pset <= ctrl_pset;
      beat_q.row <= send_row_q;
      beat_q.col <= send_col_q;
      beat_q.last <= send_last;
      beat_q.lr <= sweep_lr_q;
      beat_q.rl <= sweep_rl;
    end
  end

  assign rowbuf_ctrl_send_busy  = (send_state_q != S_IDLE) || beat_valid_q;
  assign rowbuf_ctrl_clear_busy = clear_busy_q;

  // Sparse beats leave from a register, one cycle after the free mark allowed them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lmatch_dense_sparse_valid <= 1'b0;
    end else begin
      lmatch_dense_sparse_valid <= beat_take;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      lmatch_dense_sparse <= beat_q;
    end
  end

  // Port order: frame clear, writer, dispatcher, sweep
  // The dispatcher waits while the writer holds the port, and the sweep takes the
  // cycles left.
  assign rowbuf_disp_busy = clear_busy_q || w0_valid_q || w1_valid_q || w2_valid_q;
  assign sweep_gnt = sweep_req && !rowbuf_disp_busy && !disp_cand_en;

  always_comb begin
    ram_en = 1'b1;
    ram_we = 1'b0;
    ram_addr = ram_at(COL_AW'(send_col_q), FIELD_RL, send_bank_q);
    ram_wdata = '0;
    if (clear_busy_q) begin
      ram_we   = 1'b1;
      ram_addr = ram_at(COL_AW'(clear_col_q), FIELD_RL, clear_bank_q);
    end else if (w0_valid_q) begin
      ram_we = 1'b1;
      ram_addr = ram_at(COL_AW'(w0_res_q.block), FIELD_LR, wr_bank_q);
      ram_wdata = w0_res_q.lr;
    end else if (w1_valid_q) begin
      ram_addr = ram_at(COL_AW'(w1_col_q), FIELD_RL, wr_bank_q);
    end else if (w2_valid_q) begin
      ram_we = 1'b1;
      ram_addr = ram_at(COL_AW'(w1_col_q), FIELD_RL, wr_bank_q);
      ram_wdata = rl_new;
    end else if (disp_cand_en) begin
      ram_addr = ram_at(COL_AW'(disp_cand_col), FIELD_LR, !wr_bank_q);
    end else if (sweep_gnt) begin
      if (send_state_q == S_READ_LR) begin
        ram_addr = ram_at(COL_AW'(send_col_q), FIELD_LR, send_bank_q);
      end
      ram_we = (send_state_q == S_CLEAR);
    end else begin
      ram_en = 1'b0;
    end
  end

  csd_ram_sp #(
      .WIDTH($bits(csd_sparse_t)),
      .DEPTH(4 * FBLOCKS_MAX)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Read data is taken in the cycle after its read and held, because the
  // next access may change the RAM output before the reader moves on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_read_q <= 1'b0;
      sweep_lr_read_q <= 1'b0;
      sweep_rl_read_q <= 1'b0;
    end else begin
      cand_read_q <= disp_cand_en;
      sweep_lr_read_q <= sweep_gnt && (send_state_q == S_READ_LR);
      sweep_rl_read_q <= sweep_gnt && (send_state_q == S_READ_RL);
    end
  end

  always_ff @(posedge clk) begin
    if (cand_read_q) begin
      cand_hold_q <= ram_rdata;
    end
    if (sweep_lr_read_q) begin
      sweep_lr_q <= ram_rdata;
    end
    if (sweep_rl_read_q) begin
      sweep_rl_q <= ram_rdata;
    end
  end

  assign rowbuf_disp_cand = cand_read_q ? ram_rdata : cand_hold_q;
  assign sweep_rl = sweep_rl_read_q ? ram_rdata : sweep_rl_q;

  logic unused_rowbuf;
  assign unused_rowbuf = ^{disp_cand_col, w1_col_q};

endmodule
