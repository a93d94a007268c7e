// Interval buffer: two intervals of four line paths and the first lines, one copy per eye
//
// A copy has one RAM per interval slot and one for the first lines. Word `index`
// of an interval slot holds that word of the interval's four lines side by side,
// with the interval's two flag words (fA for lane 0, fA & fB for lanes 1 to 3).
// Lines 0 to 2 all copy base 0, so their RAM is one line wide and is written from
// lane 0 while interval 0 is built. A reader finds the interval slot of its line
// by the interval number that slot 1 holds, because two readers can be in
// different frames. The slot being built is never one being read.

module csd_path_ibuf
  import csd_pkg::*;
#(
    parameter int unsigned LANES_I  = 4,
    parameter int unsigned INT_ID_W = FROW_W + 1
) (
    input logic clk,

    // Interpolator writes, one word per lane
    input logic                              ctrl_ibuf_we,
    input logic                              ctrl_ibuf_first,
    input logic                              ctrl_ibuf_slot,
    input logic [ PWORD_W-1:0]               ctrl_ibuf_index,
    input logic [ LANES_I-1:0][CMD_WORD-1:0] ctrl_ibuf_cmds,
    input logic [CMD_WORD-1:0]               ctrl_ibuf_flags_a,
    input logic [CMD_WORD-1:0]               ctrl_ibuf_flags_ab,

    // Interval held by interval slot 1
    input logic [INT_ID_W-1:0] ctrl_ibuf_interval,

    // Renderer reads
    input  logic           [EYES-1:0] synth_path_rd_en,
    input  csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    output csd_path_data_t [EYES-1:0] path_synth_rd_data
);

  localparam int unsigned SLOTS_I = 2;
  localparam int unsigned LANE_W = $clog2(LANES_I);
  localparam int unsigned AW = $clog2(PATH_WORDS_MAX);
  localparam int unsigned RAM_W = (LANES_I + 2) * CMD_WORD;
  localparam int unsigned FIRST_W = 2 * CMD_WORD;
  localparam int unsigned CMP_W = (INT_ID_W > LINE_W) ? INT_ID_W : LINE_W;

  logic [  RAM_W-1:0] wdata;
  logic [FIRST_W-1:0] first_wdata;
  logic               unused_bits;

  assign wdata = {ctrl_ibuf_flags_ab, ctrl_ibuf_flags_a, ctrl_ibuf_cmds};
  assign first_wdata = {ctrl_ibuf_flags_a, ctrl_ibuf_cmds[0]};
  assign unused_bits = ^{ctrl_ibuf_index, synth_path_rd_addr};

  // Line y sits in lane (y + 2) & 3 of interval (y + 2) >> 2
  for (genvar e = 0; e < EYES; e++) begin : g_eye
    logic [ LINE_W-1:0]            shifted_line;
    logic [  CMP_W-1:0]            rd_interval;
    logic                          first_lines;
    logic                          rd_slot;
    logic                          rd_first_q;
    logic                          rd_slot_q;
    logic [ LANE_W-1:0]            rd_lane_q;
    logic [SLOTS_I-1:0][RAM_W-1:0] slot_rdata;
    logic [  RAM_W-1:0]            rdata;
    logic [FIRST_W-1:0]            first_rdata;
    logic                          first_write;
    logic                          first_read;

    assign shifted_line = synth_path_rd_addr[e].line + LINE_W'(2);
    assign rd_interval = CMP_W'(shifted_line >> LANE_W);
    assign first_lines = synth_path_rd_addr[e].line < LINE_W'(3);
    assign rd_slot = rd_interval == CMP_W'(ctrl_ibuf_interval);

    always_ff @(posedge clk) begin
      if (synth_path_rd_en[e]) begin
        rd_first_q <= first_lines;
        rd_slot_q  <= rd_slot;
        rd_lane_q  <= shifted_line[LANE_W-1:0];
      end
    end

    for (genvar s = 0; s < SLOTS_I; s++) begin : g_slot
      logic slot_write;
      logic slot_read;

      assign slot_write = ctrl_ibuf_we && !ctrl_ibuf_first && ctrl_ibuf_slot == 1'(s);
      assign slot_read  = synth_path_rd_en[e] && !first_lines && rd_slot == 1'(s);

      csd_ram_sp #(
          .WIDTH(RAM_W),
          .DEPTH(PATH_WORDS_MAX)
      ) u_ram (
          .clk      (clk),
          .ram_en   (slot_write || slot_read),
          .ram_we   (slot_write),
          .ram_addr (slot_write ? ctrl_ibuf_index[AW-1:0] : synth_path_rd_addr[e].index[AW-1:0]),
          .ram_wdata(wdata),
          .ram_rdata(slot_rdata[s])
      );
    end

    // First lines
    assign first_write = ctrl_ibuf_we && ctrl_ibuf_first;
    assign first_read  = synth_path_rd_en[e] && first_lines;

    csd_ram_sp #(
        .WIDTH(FIRST_W),
        .DEPTH(PATH_WORDS_MAX)
    ) u_first_ram (
        .clk      (clk),
        .ram_en   (first_write || first_read),
        .ram_we   (first_write),
        .ram_addr (first_write ? ctrl_ibuf_index[AW-1:0] : synth_path_rd_addr[e].index[AW-1:0]),
        .ram_wdata(first_wdata),
        .ram_rdata(first_rdata)
    );

    assign rdata = slot_rdata[rd_slot_q];

    always_comb begin
      if (rd_first_q) begin
        path_synth_rd_data[e] = '{
            cmds: first_rdata[0+:CMD_WORD],
            flags: first_rdata[CMD_WORD+:CMD_WORD]
        };
      end else if (rd_lane_q == '0) begin
        path_synth_rd_data[e] = '{
            cmds: rdata[0+:CMD_WORD],
            flags: rdata[LANES_I*CMD_WORD+:CMD_WORD]
        };
      end else begin
        path_synth_rd_data[e] = '{
            cmds: rdata[rd_lane_q*CMD_WORD+:CMD_WORD],
            flags: rdata[(LANES_I+1)*CMD_WORD+:CMD_WORD]
        };
      end
    end
  end

endmodule
