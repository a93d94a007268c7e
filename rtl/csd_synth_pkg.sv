// Renderer sizes and the descriptors passed between its stages

package csd_synth_pkg;

  import csd_pkg::*;

  // Walker lead and record queue
  localparam int unsigned LEAD_CYCLES = D_MAX / 2 + 160;
  localparam int unsigned REC_DEPTH = 2 ** $clog2(LEAD_CYCLES + 64);
  localparam int unsigned REC_PER_WORD = 4;
  localparam int unsigned REC_WORDS = REC_DEPTH / REC_PER_WORD;

  // Fetch and output buffering
  localparam int unsigned PEND_DEPTH = 16;
  localparam int unsigned REQQ_DEPTH = 4;
  localparam int unsigned WORDQ_DEPTH = 4;
  localparam int unsigned PIXQ_DEPTH = 16;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned LINEQ_DEPTH = 16;

  // Frame numbers, enough for every frame between the path hold and the newest
  // queued line and a sign
  localparam int unsigned NUM_W = $clog2(LINEQ_DEPTH) + 2;

  // Stream drops, emptying time and window
  localparam int unsigned ABORT_CYCLES = PEND_DEPTH + 4;
  localparam int unsigned BACK_W = 3;
  localparam int unsigned OWED_W = 6;

  // Widths
  localparam int unsigned SX_W = XW + 2;
  localparam int unsigned S_W = 9;
  localparam int unsigned WGT_W = 9;
  localparam int unsigned EACC_W = 12;
  localparam int unsigned PROD_W = PIX_W + WGT_W;
  localparam int unsigned SUB_W = $clog2(WORD_PIX);
  localparam int unsigned WIDX_W = XW - SUB_W;

  localparam logic [WGT_W-1:0] WGT_ONE = WGT_W'(S_ONE);

  // Left weight of a path point
  typedef enum logic [1:0] {
    WCODE_MIX   = 2'd0,
    WCODE_LEFT  = 2'd1,
    WCODE_RIGHT = 2'd2
  } csd_wcode_e;

  // Chosen path point
  typedef struct packed {
    logic [XW-1:0] l;
    logic [XW-1:0] r;
    csd_wcode_e    code;
  } csd_synth_rec_t;

  // Record queue word, cnt_m1 + 1 records valid
  typedef struct packed {
    logic [1:0]                        cnt_m1;
    csd_synth_rec_t [REC_PER_WORD-1:0] rec;
  } csd_synth_recword_t;

  // Walker line descriptor
  typedef struct packed {
    logic                   black;
    logic [LSEQ_W-1:0]      seq;
    logic                   frame;
    logic [NUM_W-1:0]       num;
    logic [LINE_W-1:0]      line;
    logic                   last;
    logic [XW-1:0]          width;
    logic [WGT_W-1:0]       wl;
    logic [WGT_W-1:0]       wr;
    logic signed [SX_W-1:0] pmin;
    logic signed [SX_W-1:0] pmax;
  } csd_synth_walk_t;

  // Output column sequencer descriptor
  typedef struct packed {
    logic                   black;
    logic [LSEQ_W-1:0]      seq;
    logic [XW-1:0]          width;
    logic [WGT_W-1:0]       wl;
    logic signed [SX_W-1:0] o_lo;
    logic signed [SX_W-1:0] o_hi;
    logic signed [SX_W-1:0] border_lo;
    logic signed [SX_W-1:0] border_hi;
  } csd_synth_seq_t;

  // Release descriptor
  typedef struct packed {
    logic [TS_W-1:0]   release_m3;
    logic [LSEQ_W-1:0] seq;
    logic [XW-1:0]     width;
    logic              sof;
    logic              bad;
  } csd_synth_out_t;

  // Column to the word fetch
  typedef struct packed {
    logic              rec;
    logic              black;
    logic              odd;
    logic              own_cr;
    logic              first_rec;
    logic              last;
    logic [WGT_W-1:0]  wgt;
    logic [XW-1:0]     l;
    logic [XW-1:0]     r;
    logic [LSEQ_W-1:0] seq;
  } csd_synth_slot_t;

  // Column waiting for its camera words
  typedef struct packed {
    logic              need_l;
    logic              need_r;
    logic              last;
    logic [LSEQ_W-1:0] seq;
    logic              rec;
    logic              black;
    logic              odd;
    logic              own_cr;
    logic [WGT_W-1:0]  wgt;
    logic [SUB_W-1:0]  l_sub;
    logic [SUB_W-1:0]  r_sub;
  } csd_synth_pend_t;

  // Column with its camera samples
  typedef struct packed {
    logic             miss;
    logic             rec;
    logic             black;
    logic             odd;
    logic             own_cr;
    logic [WGT_W-1:0] wgt;
    logic [WGT_W-1:0] wgt_r;
    logic [PIX_W-1:0] y_l;
    logic [PIX_W-1:0] cb_l;
    logic [PIX_W-1:0] cr_l;
    logic [PIX_W-1:0] y_r;
    logic [PIX_W-1:0] cb_r;
    logic [PIX_W-1:0] cr_r;
  } csd_synth_samp_t;

  // Oldest line an eye still needs, with the number of its frame counted as
  // csd_path counts the frames of the hold
  typedef struct packed {
    logic              valid;
    logic [LSEQ_W-1:0] seq;
    logic              frame;
    logic [NUM_W-1:0]  num;
    logic [LINE_W-1:0] line;
  } csd_synth_need_t;

endpackage
