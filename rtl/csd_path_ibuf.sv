// Interval buffer: two intervals of four line paths, one copy per eye
//
// A copy is one RAM per interval slot. Word `index` of a slot holds that word
// of the interval's four lines side by side, with the interval's two flag
// words (fA for lane 0, fA & fB for lanes 1 to 3). The interpolators write
// the four lanes of a word in one access, and a renderer read is one access
// to the slot that holds its line. The slot being built is never the one
// being read, because a slot is rebuilt only once the renderer has released
// its lines and its new lines become readable only when the build is done.

module csd_path_ibuf
  import csd_pkg::*;
#(
    parameter int unsigned LANES_I = 4
) (
    input logic clk,

    // Interpolator writes, one word per lane
    input logic                              ctrl_ibuf_we,
    input logic                              ctrl_ibuf_slot,
    input logic                              ctrl_ibuf_first,
    input logic                              ctrl_ibuf_flip,
    input logic [ PWORD_W-1:0]               ctrl_ibuf_index,
    input logic [ LANES_I-1:0][CMD_WORD-1:0] ctrl_ibuf_cmds,
    input logic [CMD_WORD-1:0]               ctrl_ibuf_flags_a,
    input logic [CMD_WORD-1:0]               ctrl_ibuf_flags_ab,

    // Renderer reads
    input  logic           [EYES-1:0] synth_path_rd_en,
    input  csd_path_addr_t [EYES-1:0] synth_path_rd_addr,
    output csd_path_data_t [EYES-1:0] path_synth_rd_data
);

  localparam int unsigned SLOTS_I = 2;
  localparam int unsigned LANE_W = $clog2(LANES_I);
  localparam int unsigned AW = $clog2(PATH_WORDS_MAX);
  localparam int unsigned RAM_W = (LANES_I + 2) * CMD_WORD;

  logic [RAM_W-1:0] wdata;
  logic             unused_bits;

  assign wdata = {ctrl_ibuf_flags_ab, ctrl_ibuf_flags_a, ctrl_ibuf_cmds};
  assign unused_bits = ^{ctrl_ibuf_index, synth_path_rd_addr};

  // Line y sits in lane (y + 2) & 3. Lines 0 and 1 are in the slot of interval 0,
  // and any later line y in slot ((y + 2) >> 2) & 1, flipped as the writer says.
  for (genvar e = 0; e < EYES; e++) begin : g_eye
    logic [ LINE_W-1:0]            shifted_line;
    logic                          first_lines;
    logic                          rd_slot;
    logic                          rd_slot_q;
    logic [ LANE_W-1:0]            rd_lane_q;
    logic [SLOTS_I-1:0][RAM_W-1:0] slot_rdata;
    logic [  RAM_W-1:0]            rdata;

    assign shifted_line = synth_path_rd_addr[e].line + LINE_W'(2);
    assign first_lines = synth_path_rd_addr[e].line[LINE_W-1:1] == '0;
    assign rd_slot = first_lines ? ctrl_ibuf_first : shifted_line[LANE_W] ^ ctrl_ibuf_flip;

    always_ff @(posedge clk) begin
      if (synth_path_rd_en[e]) begin
        rd_slot_q <= rd_slot;
        rd_lane_q <= shifted_line[LANE_W-1:0];
      end
    end

    for (genvar s = 0; s < SLOTS_I; s++) begin : g_slot
      logic slot_write;
      logic slot_read;

      assign slot_write = ctrl_ibuf_we && ctrl_ibuf_slot == 1'(s);
      assign slot_read  = synth_path_rd_en[e] && rd_slot == 1'(s);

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

    assign rdata = slot_rdata[rd_slot_q];
    assign path_synth_rd_data[e] = '{
            cmds: rdata[rd_lane_q*CMD_WORD+:CMD_WORD],
            flags:
            (
            rd_lane_q == '0
            ) ?
            rdata[LANES_I*CMD_WORD+:CMD_WORD]
            :
            rdata[(LANES_I+1)*CMD_WORD+:CMD_WORD]
        };
  end

endmodule
