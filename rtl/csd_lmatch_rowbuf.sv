// Result rows of the local matcher.
// Lane results are written in any order into the row being searched, with a
// read-modify-write that keeps the larger disparity when two right-to-left
// samples meet. Kept left-to-right results also go into the candidate store
// for the next row. A finished row leaves in column order while the next row
// is written into the other bank, and the sweep clears the right-to-left
// field behind it.

module csd_lmatch_rowbuf
  import csd_pkg::*;
  import csd_lmatch_pkg::*;
#(
    localparam int unsigned SRC = LANES + 1
) (
    input logic clk,
    input logic rst_n,

    // Row control
    input  logic            ctrl_frame,
    input  logic [FB_W-1:0] ctrl_blocks,
    input  logic            ctrl_clear_start,
    input  logic            ctrl_row_start,
    input  logic            ctrl_row_bank,
    input  logic            ctrl_abort,
    output logic            rowbuf_ctrl_clear_busy,
    output logic            rowbuf_ctrl_row_done,
    output logic            rowbuf_ctrl_idle,

    // Results from the lanes and, for blocks without a search, the dispatcher
    input  logic            [SRC-1:0] src_rowbuf_valid,
    input  csd_lmatch_res_t           src_rowbuf_res  [SRC],
    output logic            [SRC-1:0] rowbuf_src_ack,

    // Candidates of the previous row
    input  logic                   disp_cand_en,
    input  logic        [FB_W-1:0] disp_cand_col,
    output csd_sparse_t            rowbuf_disp_cand,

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
  localparam int unsigned SAMPLE_W = $bits(csd_sparse_t);
  localparam int unsigned RAM_AW = $clog2(FBLOCKS_MAX);

  typedef enum logic [1:0] {
    S_IDLE,
    S_READ,
    S_WRITE
  } send_state_t;

  // Writer
  logic            [   SRC_W-1:0] rr_q;
  logic                           pick_valid;
  logic            [   SRC_W-1:0] pick_src;
  logic                           grant_ok;
  logic                           w0_valid_q;
  csd_lmatch_res_t                w0_res_q;
  csd_lmatch_res_t                pick_res;
  logic                           w1_valid_q;
  logic            [    FB_W-1:0] w1_col_q;
  logic            [     D_W-1:0] w1_d_q;
  logic            [    FB_W-1:0] count_q;
  logic                           wr_bank_q;
  csd_sparse_t                    rl_old;
  csd_sparse_t                    rl_new;

  // Sweep and clear
  send_state_t                    send_state_q;
  logic                           send_bank_q;
  logic            [  FROW_W-1:0] send_row_q;
  logic            [    FB_W-1:0] send_col_q;
  logic                           beat_valid_q;
  csd_sparse_row_t                beat_q;
  logic                           beat_take;
  logic                           clear_busy_q;
  logic            [    FB_W-1:0] clear_col_q;

  logic            [SAMPLE_W-1:0] cand_rdata   [2];
  logic            [SAMPLE_W-1:0] lr_rdata     [2];
  logic            [SAMPLE_W-1:0] rl_rdata     [2];

  // Round-robin pick, the first request at or after the pointer
  always_comb begin
    logic [2**SRC_W-1:0] req_pad;
    logic [SRC_W:0] index;
    req_pad = '0;
    req_pad[SRC-1:0] = src_rowbuf_valid;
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

  // A kept result holds the right-to-left port for a second cycle
  assign grant_ok = pick_valid && !(w0_valid_q && w0_res_q.lr.kept);

  always_comb begin
    rowbuf_src_ack = '0;
    if (grant_ok) begin
      rowbuf_src_ack[pick_src] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      w0_valid_q <= 1'b0;
      w1_valid_q <= 1'b0;
      count_q <= '0;
      wr_bank_q <= 1'b0;
    end else begin
      if (grant_ok) begin
        rr_q <= (pick_src == SRC_W'(SRC - 1)) ? '0 : pick_src + 1'b1;
      end
      w0_valid_q <= grant_ok && !ctrl_abort;
      w1_valid_q <= w0_valid_q && w0_res_q.lr.kept;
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
    end
    if (w0_valid_q) begin
      w1_col_q <= w0_res_q.rl_col;
      w1_d_q   <= w0_res_q.rl_d;
    end
  end

  // Compare on write
  assign rl_old = rl_rdata[wr_bank_q];
  assign rl_new = (rl_old.kept && (rl_old.d >= w1_d_q)) ? rl_old : '{kept: 1'b1, d: w1_d_q};

  assign rowbuf_ctrl_row_done = (count_q == ctrl_blocks) && !w0_valid_q && !w1_valid_q;
  assign rowbuf_ctrl_idle = !w0_valid_q && !w1_valid_q;

  // Events, one block per cycle at most
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lmatch_csr_evt <= '0;
    end else begin
      lmatch_csr_evt <= '0;
      lmatch_csr_evt.frame <= ctrl_frame;
      if (w0_valid_q && w0_res_q.searched) begin
        lmatch_csr_evt.l_search <= 1'b1;
        lmatch_csr_evt.l_keep   <= w0_res_q.lr.kept;
        lmatch_csr_evt.l_reject <= w0_res_q.reject;
      end
    end
  end

  // Sweep: read a column, hand it out, clear its right-to-left sample
  assign beat_take = beat_valid_q && ctrl_send_permit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_state_q <= S_IDLE;
      send_bank_q  <= 1'b0;
      send_row_q   <= '0;
      send_col_q   <= '0;
      beat_valid_q <= 1'b0;
      clear_busy_q <= 1'b0;
      clear_col_q  <= '0;
    end else begin
      if (beat_take) begin
        beat_valid_q <= 1'b0;
      end
      unique case (send_state_q)
        S_IDLE: begin
          if (ctrl_send_start) begin
            send_state_q <= S_READ;
            send_bank_q  <= ctrl_send_row[0];
            send_row_q   <= ctrl_send_row;
            send_col_q   <= '0;
          end
        end
        S_READ: begin
          if (ctrl_abort) begin
            send_state_q <= S_IDLE;
          end else if (!beat_valid_q || beat_take) begin
            send_state_q <= S_WRITE;
          end
        end
        S_WRITE: begin
          beat_valid_q <= 1'b1;
          send_col_q   <= send_col_q + 1'b1;
          send_state_q <= (send_col_q == ctrl_blocks - 1'b1) ? S_IDLE : S_READ;
        end
        default: send_state_q <= S_IDLE;
      endcase
      if (ctrl_abort) begin
        beat_valid_q <= 1'b0;
      end

      if (ctrl_clear_start) begin
        clear_busy_q <= 1'b1;
        clear_col_q  <= '0;
      end else if (clear_busy_q) begin
        clear_col_q <= clear_col_q + 1'b1;
        if (clear_col_q == ctrl_blocks - 1'b1) begin
          clear_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_state_q == S_WRITE) begin
      beat_q.frame <= ctrl_frame;
      beat_q.row <= send_row_q;
      beat_q.col <= send_col_q;
      beat_q.last <= (send_col_q == ctrl_blocks - 1'b1);
      beat_q.lr <= lr_rdata[send_bank_q];
      beat_q.rl <= rl_rdata[send_bank_q];
    end
  end

  assign rowbuf_ctrl_send_busy = (send_state_q != S_IDLE) || beat_valid_q;
  assign rowbuf_ctrl_clear_busy = clear_busy_q;
  assign lmatch_dense_sparse_valid = beat_take;
  assign lmatch_dense_sparse = beat_q;

  // Banks
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic                     write_here;
    logic                     send_here;
    logic                     cand_en;
    logic                     cand_we;
    logic        [RAM_AW-1:0] cand_addr;
    logic                     lr_en;
    logic                     lr_we;
    logic        [RAM_AW-1:0] lr_addr;
    logic                     rl_en;
    logic                     rl_we;
    logic        [RAM_AW-1:0] rl_addr;
    csd_sparse_t              rl_wdata;

    assign write_here = (wr_bank_q == 1'(bank));
    assign send_here = (send_bank_q == 1'(bank));

    // Candidates: written by this row, read by the next
    assign cand_we = w0_valid_q && write_here;
    assign cand_en = cand_we || (disp_cand_en && !write_here);
    assign cand_addr = cand_we ? RAM_AW'(w0_res_q.block) : RAM_AW'(disp_cand_col);

    // Left-to-right field
    assign lr_we = w0_valid_q && write_here;
    assign lr_en = lr_we || ((send_state_q == S_READ) && send_here);
    assign lr_addr = lr_we ? RAM_AW'(w0_res_q.block) : RAM_AW'(send_col_q);

    // Right-to-left field: writer, then sweep, then clear
    always_comb begin
      rl_en = 1'b0;
      rl_we = 1'b0;
      rl_addr = RAM_AW'(send_col_q);
      rl_wdata = '0;
      if (clear_busy_q) begin
        rl_en   = 1'b1;
        rl_we   = 1'b1;
        rl_addr = RAM_AW'(clear_col_q);
      end else if (write_here && w1_valid_q) begin
        rl_en = 1'b1;
        rl_we = 1'b1;
        rl_addr = RAM_AW'(w1_col_q);
        rl_wdata = rl_new;
      end else if (write_here && w0_valid_q && w0_res_q.lr.kept) begin
        rl_en   = 1'b1;
        rl_addr = RAM_AW'(w0_res_q.rl_col);
      end else if (send_here && (send_state_q == S_READ)) begin
        rl_en = 1'b1;
      end else if (send_here && (send_state_q == S_WRITE)) begin
        rl_en = 1'b1;
        rl_we = 1'b1;
      end
    end

    csd_ram_sp #(
        .WIDTH(SAMPLE_W),
        .DEPTH(FBLOCKS_MAX)
    ) u_cand_ram (
        .clk      (clk),
        .ram_en   (cand_en),
        .ram_we   (cand_we),
        .ram_addr (cand_addr),
        .ram_wdata(w0_res_q.lr),
        .ram_rdata(cand_rdata[bank])
    );

    csd_ram_sp #(
        .WIDTH(SAMPLE_W),
        .DEPTH(FBLOCKS_MAX)
    ) u_lr_ram (
        .clk      (clk),
        .ram_en   (lr_en),
        .ram_we   (lr_we),
        .ram_addr (lr_addr),
        .ram_wdata(w0_res_q.lr),
        .ram_rdata(lr_rdata[bank])
    );

    csd_ram_sp #(
        .WIDTH(SAMPLE_W),
        .DEPTH(FBLOCKS_MAX)
    ) u_rl_ram (
        .clk      (clk),
        .ram_en   (rl_en),
        .ram_we   (rl_we),
        .ram_addr (rl_addr),
        .ram_wdata(rl_wdata),
        .ram_rdata(rl_rdata[bank])
    );
  end

  // Candidates come from the bank the current row does not write
  assign rowbuf_disp_cand = cand_rdata[!wr_bank_q];

  logic unused_rowbuf;
  assign unused_rowbuf = ^{disp_cand_col, w1_col_q};

endmodule
