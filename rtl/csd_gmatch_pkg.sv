// Global matcher internal types

package csd_gmatch_pkg;
  import csd_pkg::*;

  // Window and search sizes
  localparam int unsigned GM_ROWS = 8;
  localparam int unsigned GM_REF_COLS = 16;
  localparam int unsigned GM_SPAN = GCELLS + GM_REF_COLS - 1;
  localparam int unsigned GM_SPAN_W = $clog2(GM_SPAN + 1);
  localparam int unsigned GM_GROUP = 8;
  localparam int unsigned GM_GROUPS = (GCELLS + GM_GROUP - 1) / GM_GROUP;

  // Copies of the array enable, one per group of cells and one for the entry registers
  localparam int unsigned GM_ADV_COPIES = GM_GROUPS + 1;
  localparam int unsigned GM_ADV_ENTRY = GM_GROUPS;
  localparam int unsigned GM_WORD_DEPTH = 4;
  localparam int unsigned GM_DESC_DEPTH = 2;

  // Arithmetic widths
  localparam int unsigned GM_XS_W = ((DXW > OFFSET_W) ? DXW : OFFSET_W) + 3;
  localparam int unsigned GM_GROUP_W = GM_XS_W - 3;
  localparam int unsigned GM_SAD_W = $clog2(GM_REF_COLS * GM_ROWS * 255 + 1);
  localparam int unsigned GM_PEN_W = ALPHA_W + D_W;
  localparam int unsigned GM_COST_W = ((GM_SAD_W > GM_PEN_W) ? GM_SAD_W : GM_PEN_W) + 1;
  localparam int unsigned GM_STEP_W = ALPHA_W + 1;
  localparam int unsigned GM_THR_W = ((GM_SAD_W > MARGIN_W) ? GM_SAD_W : MARGIN_W) + 1;

  // One decimated column of the window
  typedef logic [GM_ROWS-1:0][LUMA_W-1:0] gm_column_t;

  // One camera's part of a decimated tile
  typedef logic [GM_ROWS-1:0][WORD_PIX-1:0][LUMA_W-1:0] gm_word_t;

  // Legal search positions, lo to hi when any is set
  typedef struct packed {
    logic            any;
    logic [GK_W-1:0] lo;
    logic [GK_W-1:0] hi;
  } gm_legal_t;

  // Reference column travelling down the array
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic                 dir;
    gm_column_t           col;
    logic [GM_PEN_W-1:0]  pen;
    logic [D_W-1:0]       prior;
    logic [GM_STEP_W-1:0] step;
    gm_legal_t            legal;
  } gm_token_t;

  // Running minimum travelling down the array, in falling k
  // The winner k is chosen by cost and sad is its own SAD. far_sad is the lowest SAD of
  // the legal positions at least two from k, and low_sad the lowest SAD of all legal
  // positions so far.
  typedef struct packed {
    logic                 valid;
    logic                 dir;
    logic                 found;
    logic [GM_COST_W-1:0] cost;
    logic [GK_W-1:0]      k;
    logic [GM_SAD_W-1:0]  sad;
    logic                 far_found;
    logic [GM_SAD_W-1:0]  far_sad;
    logic [GM_SAD_W-1:0]  low_sad;
  } gm_best_t;

  // One search, dir 0 for left to right
  typedef struct packed {
    logic                      dir;
    logic [LSEQ_W-1:0]         seq0;
    logic signed [GM_XS_W-1:0] ref_x0;
    logic signed [GM_XS_W-1:0] search_x0;
    logic [DECW_W-1:0]         last_word;
    logic [GM_PEN_W-1:0]       pen;
    logic [D_W-1:0]            prior;
    logic [GM_STEP_W-1:0]      step;
    gm_legal_t                 legal;
  } gm_desc_t;

  // Element of a clamped word that holds column x
  function automatic logic [2:0] gm_element(logic signed [GM_XS_W-1:0] x,
                                            logic [DECW_W-1:0] last_word);
    logic signed [GM_GROUP_W-1:0] group;
    group = GM_GROUP_W'(x >>> 3);
    if (group < 0) begin
      return 3'd0;
    end else if (group > $signed(GM_GROUP_W'(last_word))) begin
      return 3'd7;
    end
    return x[2:0];
  endfunction

  // Word address of a group, clamped to the line
  function automatic logic [DECW_W-1:0] gm_word(logic signed [GM_GROUP_W-1:0] group,
                                                logic [DECW_W-1:0] last_word);
    if (group < 0) begin
      return '0;
    end else if (group > $signed(GM_GROUP_W'(last_word))) begin
      return last_word;
    end
    return DECW_W'(group);
  endfunction

endpackage
