// Line release of one output stream.
// A line starts when its release time has come and the previous line has
// left; the compare is registered one cycle ahead, so the first beat is
// presented exactly at the release time. Beats come from a show-ahead source
// that the stream pops one per transfer.

module csd_depth_out_rel
  import csd_pkg::*;
  import csd_depth_out_pkg::*;
#(
    parameter int unsigned DATA_W = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] in_all_now,

    // Release descriptors
    input  logic           desc_rel_valid,
    input  csd_depth_rel_t desc_rel,
    output logic           rel_desc_pop,

    // Beats
    input  logic              src_rel_valid,
    input  logic [DATA_W-1:0] src_rel_data,
    output logic              rel_src_pop,

    // Stream
    output logic              rel_tvalid,
    input  logic              rel_tready,
    output logic [DATA_W-1:0] rel_tdata,
    output logic [       1:0] rel_tuser,
    output logic              rel_tlast,

    // Line has left
    output logic          rel_top_line_done,
    output logic [XW-1:0] rel_chk_beats
);

  logic              rel_ready_q;
  logic [  TS_W-1:0] rel_diff;
  logic              active_q;
  logic [    XW-1:0] beats_q;
  logic              bad_q;
  logic [    XW-1:0] count_q;
  logic              take;
  logic              start;
  logic              load;
  logic              load_last;
  logic              tvalid_q;
  logic [DATA_W-1:0] tdata_q;
  logic [       1:0] tuser_q;
  logic              tlast_q;

  // Release time reached by the next cycle
  assign rel_diff = in_all_now - desc_rel.release_m2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_ready_q <= 1'b0;
    end else begin
      rel_ready_q <= desc_rel_valid && !start && !rel_diff[TS_W-1];
    end
  end

  // Line start and beat loads
  assign take = !tvalid_q || rel_tready;
  assign start = !active_q && rel_ready_q && src_rel_valid && take;
  assign load = active_q && src_rel_valid && take;
  assign load_last = (count_q == beats_q - 1'b1);
  assign rel_src_pop = start || load;
  assign rel_desc_pop = start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      tvalid_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
      end else if (load && load_last) begin
        active_q <= 1'b0;
      end
      if (start || load) begin
        tvalid_q <= 1'b1;
      end else if (rel_tready) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beats_q <= desc_rel.beats;
      bad_q   <= desc_rel.bad;
      count_q <= XW'(1);
      tdata_q <= src_rel_data;
      tuser_q <= {desc_rel.bad, desc_rel.sof};
      tlast_q <= 1'b0;
    end else if (load) begin
      count_q <= count_q + 1'b1;
      tdata_q <= src_rel_data;
      tuser_q <= {bad_q, 1'b0};
      tlast_q <= load_last;
    end
  end

  assign rel_tvalid = tvalid_q;
  assign rel_tdata = tdata_q;
  assign rel_tuser = tuser_q;
  assign rel_tlast = tlast_q;
  assign rel_top_line_done = tvalid_q && rel_tready && tlast_q;
  assign rel_chk_beats = beats_q;

endmodule
