// Command reader: fetches each line's path words for the command stream.
// Reads run a few words ahead of the stream into a small FIFO, and a late line
// gets zero words without reading the path. Bits past the last command are
// cleared on the way. Reads leave from registers, so a word comes back two cycles
// after its issue.

module csd_depth_out_cmd
  import csd_pkg::*;
  import csd_depth_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Drop of the stream
    input logic top_cmd_abort,
    input logic rel_cmd_flush,
    output logic [XW-1:0] cmd_rel_count,

    // Line descriptors
    input  logic            desc_cmd_valid,
    input  csd_depth_read_t desc_cmd,
    output logic            cmd_desc_pop,

    // Path read port
    output logic           cmd_path_rd_en,
    output csd_path_addr_t cmd_path_rd_addr,
    input  csd_path_data_t path_cmd_rd_data,

    // Words to the command stream
    output logic                cmd_rel_valid,
    output logic [CMD_WORD-1:0] cmd_rel_word,
    input  logic                rel_cmd_pop,

    // Line finished with its path
    output logic            cmd_top_done,
    output csd_depth_read_t cmd_top_done_desc
);

  localparam int unsigned CQ_C_W = $clog2(CMDQ_DEPTH + 1);
  localparam logic [CMD_WORD-1:0] LAST_MASK = {2'b00, {CMD_MASK_BITS{1'b1}}};

  logic                           active_q;
  csd_depth_read_t                desc_q;
  logic            [ PWORD_W-1:0] idx_q;
  logic                           start;
  logic                           issue;
  logic                           issue_last;
  logic                           rd_q;
  logic                           rd_en_q;
  logic                           rd_late_q;
  logic                           rd_last_q;
  csd_path_addr_t                 rd_addr_q;
  logic                           pend_q;
  logic                           pend_late_q;
  logic                           pend_last_q;
  logic            [CMD_WORD-1:0] word_d;
  logic                           cq_empty;
  logic                           cq_full;
  logic            [  CQ_C_W-1:0] cq_count;
  logic                           unused_ok;

  // The next line starts in the cycle of the last issue. A held stream that
  // catches up sends its lines back to back, and with a cycle between the
  // lines here the first word of a line with only four words of queue ahead
  // would reach the release stage a cycle after its release time.
  assign start = (!active_q || (issue && issue_last)) && desc_cmd_valid && !top_cmd_abort
              && !rel_cmd_flush;
  assign cmd_desc_pop = start;
  assign issue = active_q && ((32'(cq_count) + 32'(rd_q) + 32'(pend_q)) < CMDQ_DEPTH)
              && !top_cmd_abort;
  assign issue_last = (idx_q == desc_q.words - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      idx_q <= '0;
      rd_q <= 1'b0;
      rd_en_q <= 1'b0;
      pend_q <= 1'b0;
    end else if (top_cmd_abort) begin
      active_q <= 1'b0;
      rd_q <= issue;
      rd_en_q <= 1'b0;
      pend_q <= rd_q;
    end else begin
      rd_q <= issue;
      rd_en_q <= issue && !desc_q.late;
      pend_q <= rd_q;
      if (start) begin
        active_q <= 1'b1;
        idx_q <= '0;
      end else if (issue) begin
        idx_q <= idx_q + 1'b1;
        if (issue_last) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      desc_q <= desc_cmd;
    end
    if (issue) begin
      rd_late_q <= desc_q.late;
      rd_last_q <= issue_last;
      rd_addr_q <= '{line: desc_q.line, index: idx_q};
    end
    if (rd_q) begin
      pend_late_q <= rd_late_q;
      pend_last_q <= rd_last_q;
    end
  end

  assign cmd_path_rd_en = rd_en_q;
  assign cmd_path_rd_addr = rd_addr_q;
  assign cmd_top_done = issue && issue_last;
  assign cmd_top_done_desc = desc_q;

  // Returned words
  always_comb begin
    if (pend_late_q) begin
      word_d = '0;
    end else if (pend_last_q) begin
      word_d = path_cmd_rd_data.cmds & LAST_MASK;
    end else begin
      word_d = path_cmd_rd_data.cmds;
    end
  end

  csd_fifo #(
      .WIDTH(CMD_WORD),
      .DEPTH(CMDQ_DEPTH)
  ) u_wordq (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_push (pend_q && !rel_cmd_flush),
      .fifo_wdata(word_d),
      .fifo_pop  (rel_cmd_pop || (rel_cmd_flush && !cq_empty)),
      .fifo_rdata(cmd_rel_word),
      .fifo_empty(cq_empty),
      .fifo_full (cq_full),
      .fifo_count(cq_count)
  );

  assign cmd_rel_valid = !cq_empty;
  assign cmd_rel_count = XW'(cq_count);

  // Flags go to the walker only, and the full flag is a checker tap
  assign unused_ok = ^{path_cmd_rd_data.flags, cq_full};

endmodule
