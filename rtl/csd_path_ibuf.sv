// Interval buffer: two intervals of four line paths, one copy per eye and one for the monitor

module csd_path_ibuf
  import csd_pkg::*;
#(
    parameter int unsigned LANES_I = 4
) (
    input logic clk,

    // Interpolator writes, one word per lane
    input logic                             ctrl_ibuf_we,
    input logic                             ctrl_ibuf_slot,
    input logic [PWORD_W-1:0]               ctrl_ibuf_index,
    input logic [LANES_I-1:0][CMD_WORD-1:0] ctrl_ibuf_cmds,
    input logic [LANES_I-1:0][CMD_WORD-1:0] ctrl_ibuf_flags,

    // Renderer reads
    input  logic           [EYES-1:0] synth_path_rd_en,
    input  csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    output csd_path_data_t [EYES-1:0] path_synth_rd_data,

    // Monitor reads
    input  logic                       ctrl_ibuf_mon_en,
    input  logic                       ctrl_ibuf_mon_slot,
    input  logic [$clog2(LANES_I)-1:0] ctrl_ibuf_mon_lane,
    input  logic [        PWORD_W-1:0] ctrl_ibuf_mon_index,
    output logic [       CMD_WORD-1:0] ibuf_ctrl_mon_cmds
);

  localparam int unsigned SLOTS_I = 2;
  localparam int unsigned LANE_W = $clog2(LANES_I);
  localparam int unsigned LINES_I = SLOTS_I * LANES_I;
  localparam int unsigned LINE_SEL_W = $clog2(LINES_I);
  localparam int unsigned AW = $clog2(PATH_WORDS_MAX);

  logic unused_bits;

  assign unused_bits = ^{ctrl_ibuf_index, ctrl_ibuf_mon_index};

  // Line y sits in slot ((y + 2) >> 2) & 1, lane (y + 2) & 3
  logic           [LINE_SEL_W-1:0]                 rd_line_sel   [EYES];
  logic           [      EYES-1:0][LINE_SEL_W-1:0] rd_line_sel_q;
  csd_path_data_t [      EYES-1:0][   LINES_I-1:0] eye_rdata;

  for (genvar e = 0; e < EYES; e++) begin : g_eye
    logic [LINE_W-1:0] shifted_line;

    assign shifted_line   = synth_path_rd_addr[e].line + LINE_W'(2);
    assign rd_line_sel[e] = {shifted_line[LANE_W], shifted_line[LANE_W-1:0]};

    always_ff @(posedge clk) begin
      if (synth_path_rd_en[e]) begin
        rd_line_sel_q[e] <= rd_line_sel[e];
      end
    end

    for (genvar l = 0; l < LINES_I; l++) begin : g_line
      logic line_write;
      logic line_read;

      assign line_write = ctrl_ibuf_we && ctrl_ibuf_slot == 1'(l / LANES_I);
      assign line_read  = synth_path_rd_en[e] && rd_line_sel[e] == LINE_SEL_W'(l);

      csd_ram_sp #(
          .WIDTH($bits(csd_path_data_t)),
          .DEPTH(PATH_WORDS_MAX)
      ) u_eye_ram (
          .clk      (clk),
          .ram_en   (line_write || line_read),
          .ram_we   (line_write),
          .ram_addr (line_write ? ctrl_ibuf_index[AW-1:0] : synth_path_rd_addr[e].index[AW-1:0]),
          .ram_wdata({ctrl_ibuf_cmds[l%LANES_I], ctrl_ibuf_flags[l%LANES_I]}),
          .ram_rdata(eye_rdata[e][l])
      );
    end

    assign path_synth_rd_data[e] = eye_rdata[e][rd_line_sel_q[e]];
  end

  // Monitor copy, commands only
  logic [LINE_SEL_W-1:0] mon_sel_q;
  logic [LINES_I-1:0][CMD_WORD-1:0] mon_rdata;

  always_ff @(posedge clk) begin
    if (ctrl_ibuf_mon_en) begin
      mon_sel_q <= {ctrl_ibuf_mon_slot, ctrl_ibuf_mon_lane};
    end
  end

  for (genvar l = 0; l < LINES_I; l++) begin : g_mon
    logic line_write;
    logic line_read;

    assign line_write = ctrl_ibuf_we && ctrl_ibuf_slot == 1'(l / LANES_I);
    assign line_read = ctrl_ibuf_mon_en
                       && {ctrl_ibuf_mon_slot, ctrl_ibuf_mon_lane} == LINE_SEL_W'(l);

    csd_ram_sp #(
        .WIDTH(CMD_WORD),
        .DEPTH(PATH_WORDS_MAX)
    ) u_mon_ram (
        .clk      (clk),
        .ram_en   (line_write || line_read),
        .ram_we   (line_write),
        .ram_addr (line_write ? ctrl_ibuf_index[AW-1:0] : ctrl_ibuf_mon_index[AW-1:0]),
        .ram_wdata(ctrl_ibuf_cmds[l%LANES_I]),
        .ram_rdata(mon_rdata[l])
    );
  end

  assign ibuf_ctrl_mon_cmds = mon_rdata[mon_sel_q];

endmodule
