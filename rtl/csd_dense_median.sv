// Seven-tap vertical median, a sorting network of six layers, two per stage
//
// Tap 3 is the centre row's own value, or that of the row that replaces an
// empty centre. The flag is resolved beside the network: a long gap of the
// centre row is valid unless the row above (tap 2) is valid there within 4,
// and the result keeps its flag only where tap 3 lies within 1 of the median.

module csd_dense_median
  import csd_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tap_median_valid,
    input  logic [TAG_W-1:0]          tap_median_tag,
    input  logic [      6:0][D_W-1:0] tap_median_d,
    input  logic                      tap_median_flag,
    input  logic                      tap_median_gap,
    input  logic                      tap_median_above,
    output logic                      median_fuse_valid,
    output logic [TAG_W-1:0]          median_fuse_tag,
    output logic [  D_W-1:0]          median_fuse_d,
    output logic                      median_fuse_flag
);

  localparam int unsigned TAPS = 7;
  localparam int unsigned STAGES = 3;
  localparam int unsigned LAYERS = 6;
  localparam int unsigned SWAPS = 3;
  localparam int signed GAP_STEP = 4;
  localparam int signed AGREE = 1;

  // Comparator pairs by layer, an unused slot repeating (0, 0)
  localparam int unsigned NET_LO[LAYERS][SWAPS] = '{
      '{0, 2, 4},
      '{0, 1, 3},
      '{0, 2, 3},
      '{1, 4, 0},
      '{2, 4, 0},
      '{1, 3, 5}
  };
  localparam int unsigned NET_HI[LAYERS][SWAPS] = '{
      '{6, 3, 5},
      '{2, 4, 6},
      '{1, 5, 4},
      '{2, 6, 0},
      '{3, 5, 0},
      '{2, 4, 6}
  };

  typedef logic [TAPS-1:0][D_W-1:0] taps_t;

  function automatic taps_t sort_layer(input taps_t taps, input logic [2:0] layer);
    taps_t sorted;
    sorted = taps;
    for (int s = 0; s < SWAPS; s++) begin
      if (NET_LO[layer][s] != NET_HI[layer][s]) begin
        if (taps[NET_LO[layer][s]] > taps[NET_HI[layer][s]]) begin
          sorted[NET_LO[layer][s]] = taps[NET_HI[layer][s]];
          sorted[NET_HI[layer][s]] = taps[NET_LO[layer][s]];
        end
      end
    end
    return sorted;
  endfunction

  logic  [ STAGES:0] valid_q;
  logic  [TAG_W-1:0] tag_q      [STAGES+1];
  taps_t             taps_q     [STAGES+1];
  logic  [ STAGES:0] flag_q;
  logic  [  D_W-1:0] own_q      [STAGES+1];
  logic              gap_open_d;

  assign valid_q[0] = tap_median_valid;
  assign tag_q[0]   = tap_median_tag;
  assign taps_q[0]  = tap_median_d;
  assign own_q[0]   = tap_median_d[3];

  // Long gap under another surface, or under a row that is not valid there
  always_comb begin
    int signed step;
    step = int'(tap_median_d[2]) - int'(tap_median_d[3]);
    gap_open_d = tap_median_gap && !(tap_median_above && step <= GAP_STEP && step >= -GAP_STEP);
  end

  assign flag_q[0] = tap_median_flag || gap_open_d;

  for (genvar st = 0; st < STAGES; st++) begin : g_stage
    taps_t half_d;
    taps_t full_d;
    logic  flag_d;

    assign half_d = sort_layer(taps_q[st], 3'(2 * st));
    assign full_d = sort_layer(half_d, 3'(2 * st + 1));

    if (st == STAGES - 1) begin : g_agree
      int signed off;
      assign off = int'(full_d[TAPS/2]) - int'(own_q[st]);
      assign flag_d = flag_q[st] && off <= AGREE && off >= -AGREE;
    end else begin : g_carry
      assign flag_d = flag_q[st];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[st+1] <= 1'b0;
      end else begin
        valid_q[st+1] <= valid_q[st];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[st]) begin
        tag_q[st+1]  <= tag_q[st];
        taps_q[st+1] <= full_d;
        own_q[st+1]  <= own_q[st];
        flag_q[st+1] <= flag_d;
      end
    end
  end

  assign median_fuse_valid = valid_q[STAGES];
  assign median_fuse_tag = tag_q[STAGES];
  assign median_fuse_d = taps_q[STAGES][TAPS/2];
  assign median_fuse_flag = flag_q[STAGES];

endmodule
