// Seven-tap vertical median, a sorting network of six layers, two per stage
//
// Tap 3 is the centre row's own value, or that of the row that replaces an
// empty centre. The flag is resolved beside the network: a long gap of the
// centre row is valid unless the row above (tap 2) is valid there within 4,
// and the result keeps its flag only where tap 3 lies within 1 of the median
// and, beside an empty row, within 1 of the filled row on the other side.
// A second network sorts the taps with the valid ones first, and where the
// centre row has no valid value of its own, the lower median of at least three
// valid taps that span at most 2 becomes the value, with its flag set. Taps
// from one side only need a filled row on the other side.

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
    input  logic [      6:0]          tap_median_valid_taps,
    input  logic                      tap_median_own,
    input  logic                      tap_median_flag,
    input  logic                      tap_median_gap,
    input  logic                      tap_median_above,
    input  logic                      tap_median_above_open,
    input  logic                      tap_median_below_open,
    input  logic                      tap_median_check_above,
    input  logic                      tap_median_check_below,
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
  localparam int signed EDGE_AGREE = 1;
  localparam int unsigned CONSENSUS_TAPS = 3;
  localparam int unsigned CONSENSUS_SPREAD = 2;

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

  // Key of the second network, an invalid tap with its top bit set
  typedef logic [TAPS-1:0][D_W:0] keys_t;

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

  function automatic keys_t sort_keys(input keys_t keys, input logic [2:0] layer);
    keys_t sorted;
    sorted = keys;
    for (int s = 0; s < SWAPS; s++) begin
      if (NET_LO[layer][s] != NET_HI[layer][s]) begin
        if (keys[NET_LO[layer][s]] > keys[NET_HI[layer][s]]) begin
          sorted[NET_LO[layer][s]] = keys[NET_HI[layer][s]];
          sorted[NET_HI[layer][s]] = keys[NET_LO[layer][s]];
        end
      end
    end
    return sorted;
  endfunction

  logic  [  STAGES:0] valid_q;
  logic  [ TAG_W-1:0] tag_q      [STAGES+1];
  taps_t              taps_q     [  STAGES];
  keys_t              keys_q     [  STAGES];
  logic  [STAGES-1:0] flag_q;
  logic  [   D_W-1:0] own_q      [  STAGES];
  logic  [       2:0] count_q    [  STAGES];
  logic  [STAGES-1:0] open_q;
  logic  [STAGES-1:0] sides_q;
  keys_t              keys_in;
  logic  [       2:0] count_in;
  logic               gap_open_d;
  logic               edge_ok_d;
  logic               sides_d;
  logic  [   D_W-1:0] out_d_q;
  logic               out_flag_q;

  always_comb begin
    count_in = '0;
    for (int t = 0; t < TAPS; t++) begin
      keys_in[t] = {!tap_median_valid_taps[t], tap_median_d[t]};
      count_in   = count_in + 3'(tap_median_valid_taps[t]);
    end
  end

  assign valid_q[0] = tap_median_valid;
  assign tag_q[0]   = tap_median_tag;
  assign taps_q[0]  = tap_median_d;
  assign keys_q[0]  = keys_in;
  assign own_q[0]   = tap_median_d[3];
  assign count_q[0] = count_in;
  assign open_q[0]  = !tap_median_own;
  assign sides_q[0] = sides_d;

  // Long gap under another surface, or under a row that is not valid there
  always_comb begin
    int signed step;
    step = int'(tap_median_d[2]) - int'(tap_median_d[3]);
    gap_open_d = tap_median_gap && !(tap_median_above && step <= GAP_STEP && step >= -GAP_STEP);
  end

  // A row beside an empty row against its other neighbour
  always_comb begin
    int signed to_above;
    int signed to_below;
    to_above = int'(tap_median_d[2]) - int'(tap_median_d[3]);
    to_below = int'(tap_median_d[4]) - int'(tap_median_d[3]);
    edge_ok_d = !(tap_median_check_above && (to_above > EDGE_AGREE || to_above < -EDGE_AGREE))
                && !(tap_median_check_below && (to_below > EDGE_AGREE || to_below < -EDGE_AGREE));
  end

  // Valid taps on both sides, or on one side with a filled row on the other
  always_comb begin
    logic from_above;
    logic from_below;
    from_above = |tap_median_valid_taps[2:0];
    from_below = |tap_median_valid_taps[6:4];
    sides_d = (from_above && from_below) || (from_above && tap_median_below_open)
              || (from_below && tap_median_above_open);
  end

  assign flag_q[0] = (tap_median_flag || gap_open_d) && edge_ok_d;

  for (genvar st = 0; st < STAGES; st++) begin : g_stage
    taps_t half_d;
    taps_t full_d;
    keys_t half_keys_d;
    keys_t full_keys_d;

    assign half_d = sort_layer(taps_q[st], 3'(2 * st));
    assign full_d = sort_layer(half_d, 3'(2 * st + 1));
    assign half_keys_d = sort_keys(keys_q[st], 3'(2 * st));
    assign full_keys_d = sort_keys(half_keys_d, 3'(2 * st + 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[st+1] <= 1'b0;
      end else begin
        valid_q[st+1] <= valid_q[st];
      end
    end

    if (st < STAGES - 1) begin : g_carry
      always_ff @(posedge clk) begin
        if (valid_q[st]) begin
          tag_q[st+1]   <= tag_q[st];
          taps_q[st+1]  <= full_d;
          keys_q[st+1]  <= full_keys_d;
          own_q[st+1]   <= own_q[st];
          count_q[st+1] <= count_q[st];
          flag_q[st+1]  <= flag_q[st];
          open_q[st+1]  <= open_q[st];
          sides_q[st+1] <= sides_q[st];
        end
      end
    end else begin : g_resolve
      int signed           off;
      logic                flag_d;
      logic      [D_W-1:0] low_d;
      logic      [D_W-1:0] high_d;
      logic      [D_W-1:0] mid_d;
      logic                consensus_d;

      assign off = int'(full_d[TAPS/2]) - int'(own_q[st]);
      assign flag_d = flag_q[st] && off <= AGREE && off >= -AGREE;
      // Highest and lower middle valid value for 3 to 7 valid taps
      always_comb begin
        low_d = full_keys_d[0][D_W-1:0];
        case (count_q[st])
          3'd3: begin
            high_d = full_keys_d[2][D_W-1:0];
            mid_d  = full_keys_d[1][D_W-1:0];
          end
          3'd4: begin
            high_d = full_keys_d[3][D_W-1:0];
            mid_d  = full_keys_d[1][D_W-1:0];
          end
          3'd5: begin
            high_d = full_keys_d[4][D_W-1:0];
            mid_d  = full_keys_d[2][D_W-1:0];
          end
          3'd6: begin
            high_d = full_keys_d[5][D_W-1:0];
            mid_d  = full_keys_d[2][D_W-1:0];
          end
          default: begin
            high_d = full_keys_d[6][D_W-1:0];
            mid_d  = full_keys_d[3][D_W-1:0];
          end
        endcase
      end
      assign consensus_d = open_q[st] && sides_q[st] && !flag_d && count_q[st] >= 3'(CONSENSUS_TAPS)
                           && high_d - low_d <= D_W'(CONSENSUS_SPREAD);

      always_ff @(posedge clk) begin
        if (valid_q[st]) begin
          tag_q[st+1] <= tag_q[st];
          out_d_q <= consensus_d ? mid_d : full_d[TAPS/2];
          out_flag_q <= flag_d || consensus_d;
        end
      end
    end
  end

  assign median_fuse_valid = valid_q[STAGES];
  assign median_fuse_tag = tag_q[STAGES];
  assign median_fuse_d = out_d_q;
  assign median_fuse_flag = out_flag_q;

endmodule
