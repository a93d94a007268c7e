// Systolic search array of the global matcher
//
// GCELLS cells hold one search position each. Reference columns enter at the top cell
// and move down one cell per cycle while every cell sees the same search column, so
// cell k meets the search column displaced by k, and the costs merge into a running
// minimum that leaves cell 0 one search after another, lowest k winning ties. The feed
// stops the whole array in a cycle without data. Its enable is fanned out as registered
// copies of one flop, one per group of GM_GROUP cells and one for the entry registers,
// so that no copy drives more than a group.

module csd_gmatch_array
  import csd_pkg::*;
  import csd_gmatch_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic       [GM_ADV_COPIES-1:0] feed_array_advance,
    input  gm_token_t                      feed_array_token,
    input  gm_column_t                     feed_array_search,
    output logic                           array_ctrl_best_valid,
    output gm_best_t                       array_ctrl_best
);

  gm_token_t  token_s1;
  gm_token_t  entry_data_s1;
  logic       entry_valid_s1;
  logic       entry_first_s1;
  logic       entry_last_s1;
  gm_column_t search_s1;
  gm_column_t search_s2      [ GM_GROUPS];
  gm_token_t  token_chain    [GCELLS + 1];
  gm_best_t   best_chain     [GCELLS + 2];
  logic       entry_advance;

  assign entry_advance = feed_array_advance[GM_ADV_ENTRY];

  // Entry registers
  // The token takes two registers, as the search column does through its fan-out tree.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_s1 <= 1'b0;
      entry_first_s1 <= 1'b0;
      entry_last_s1  <= 1'b0;
    end else if (entry_advance) begin
      entry_valid_s1 <= feed_array_token.valid;
      entry_first_s1 <= feed_array_token.first;
      entry_last_s1  <= feed_array_token.last;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_advance) begin
      entry_data_s1 <= feed_array_token;
      search_s1 <= feed_array_search;
    end
  end

  always_comb begin
    token_s1 = entry_data_s1;
    token_s1.valid = entry_valid_s1;
    token_s1.first = entry_first_s1;
    token_s1.last = entry_last_s1;
  end

  // Search column fan-out, one register per group of cells, under the group's enable
  for (genvar group = 0; group < GM_GROUPS; group++) begin : g_search_fanout
    always_ff @(posedge clk) begin
      if (feed_array_advance[group]) begin
        search_s2[group] <= search_s1;
      end
    end
  end

  // Cells, the top one fed by the entry register
  // Above the top cell the running minimum is empty, for best_in and best_skip alike.
  assign token_chain[GCELLS]  = token_s1;
  assign best_chain[GCELLS]   = '0;
  assign best_chain[GCELLS+1] = '0;

  for (genvar position = 0; position < GCELLS; position++) begin : g_cell
    csd_gmatch_cell u_cell (
        .clk          (clk),
        .rst_n        (rst_n),
        .array_cell_k (GK_W'(position)),
        .array_advance(feed_array_advance[position/GM_GROUP]),
        .search_col   (search_s2[position/GM_GROUP]),
        .token_in     (token_chain[position+1]),
        .token_q      (token_chain[position]),
        .best_in      (best_chain[position+1]),
        .best_skip    (best_chain[position+2]),
        .best_q       (best_chain[position])
    );
  end

  // A result counts in a cycle that advances the array, because it stays put in a stall
  assign array_ctrl_best_valid = best_chain[0].valid && feed_array_advance[0];
  assign array_ctrl_best = best_chain[0];

  logic unused_fields;
  assign unused_fields = ^{entry_data_s1.valid, entry_data_s1.first, entry_data_s1.last};

endmodule
