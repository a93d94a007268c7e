// Clarkston-SDE shared parameters and transaction types

package csd_pkg;

  // Build size
`ifdef CSD_CFG_TEST
  localparam int unsigned W_MAX = 256;
  localparam int unsigned H_MAX = 128;
  localparam int unsigned D_MAX = 63;
  localparam int unsigned LANES = 4;
`elsif CSD_CFG_LAYOUT
  localparam int unsigned W_MAX = 640;
  localparam int unsigned H_MAX = 480;
  localparam int unsigned D_MAX = 63;
  localparam int unsigned LANES = 2;
`else
  localparam int unsigned W_MAX = 1920;
  localparam int unsigned H_MAX = 1440;
  localparam int unsigned D_MAX = 255;
  localparam int unsigned LANES = 8;
`endif

  // Derived sizes
  localparam int unsigned GCELLS = D_MAX / 2 + 1;
  localparam int unsigned LCELLS = 32;
  localparam int unsigned GBLOCKS_MAX = W_MAX / 32;
  localparam int unsigned FBLOCKS_MAX = W_MAX / 4;
  localparam int unsigned BROWS_MAX = H_MAX / 16;
  localparam int unsigned FROWS_MAX = H_MAX / 4;
  localparam int unsigned WORD_PIX = 8;
  localparam int unsigned YC_WORDS_MAX = W_MAX / WORD_PIX;
  localparam int unsigned DEC_WORDS_MAX = W_MAX / 2 / WORD_PIX;
  localparam int unsigned YC_LINES = 52;
  localparam int unsigned DEC_LINES = 32;
  // Decimated ring banks
  // A RAM holds four lines, or two when that is all that fits in the 256 words of
  // the 256x32 macro, so the eight rows of a tile always lie in eight different
  // RAMs.
  localparam int unsigned DEC_LINE_WORDS = 2 ** $clog2(DEC_WORDS_MAX);
  localparam int unsigned DEC_RAM_LINES = (DEC_LINE_WORDS <= 64) ? 4 : 2;
  localparam int unsigned DEC_BANKS = DEC_LINES / DEC_RAM_LINES;
  // Luma ring of the depth build
  // The local matcher's hold lags the line being written by at most 27 lines
  // under the schedule.
  localparam int unsigned LUMA_LINES = 28;
  localparam int unsigned META_DEPTH = 64;
  localparam int unsigned SKID_DEPTH = 64;
  // Most output wait, in cycles, that a new frame's line 0 may inherit from the
  // lines before it. Fourteen lines at P - W >= 64 make it up whole.
  localparam int unsigned IN_WAIT_MAX = 896;
  localparam int unsigned CAMS = 2;
  localparam int unsigned EYES = 2;
  localparam int unsigned CMD_WORD = 32;
  localparam int unsigned LBUF_RD_LAT = 2;
  localparam int unsigned PATH_RD_LAT = 1;
  localparam int unsigned PATH_WORDS_MAX = (2 * W_MAX - 2 + CMD_WORD - 1) / CMD_WORD;
  // Parameter set slots, one per frame that the matching units may still need
  localparam int unsigned PSETS = 4;
  localparam int unsigned PSET_W = $clog2(PSETS);

  // Field widths
  localparam int unsigned PIX_W = 10;
  localparam int unsigned YC_W = 2 * PIX_W;
  localparam int unsigned LUMA_W = 8;
  localparam int unsigned XW = $clog2(W_MAX + 1);
  localparam int unsigned LINE_W = $clog2(H_MAX + 1);
  localparam int unsigned DXW = $clog2(W_MAX / 2 + 1);
  localparam int unsigned D_W = 8;
  localparam int unsigned GK_W = $clog2(GCELLS);
  localparam int unsigned GB_W = $clog2(GBLOCKS_MAX + 1);
  localparam int unsigned FB_W = $clog2(FBLOCKS_MAX + 1);
  localparam int unsigned BROW_W = $clog2(BROWS_MAX + 1);
  localparam int unsigned FROW_W = $clog2(FROWS_MAX + 1);
  localparam int unsigned YCW_W = $clog2(YC_WORDS_MAX + 1);
  localparam int unsigned DECW_W = $clog2(DEC_WORDS_MAX + 1);
  localparam int unsigned PWORD_W = $clog2(PATH_WORDS_MAX + 1);
  localparam int unsigned TS_W = 32;
  localparam int unsigned LSEQ_W = 16;
  localparam int unsigned DLY_W = 24;
  localparam int unsigned OFFSET_W = 9;
  localparam int unsigned EYEPOS_W = 16;
  localparam int unsigned ALPHA_W = 8;
  localparam int unsigned MARGIN_W = 12;
  localparam int unsigned INT_W = 10;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned STAT_W = 20;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;

  // Video constants
  localparam logic [PIX_W-1:0] BLACK_Y = 10'd64;
  localparam logic [PIX_W-1:0] BLACK_C = 10'd512;
  localparam int unsigned S_ONE = 256;
  localparam int unsigned S_HALF = 128;

  // Prior storage code for an empty sample
  localparam logic [D_W-1:0] PRIOR_NONE = 8'hFF;

  // Video pixel, tdata bit order
  typedef struct packed {
    logic [PIX_W-1:0] c;
    logic [PIX_W-1:0] y;
  } csd_yc_t;

  // Aligned camera pixel pair
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [LINE_W-1:0] line;
    logic [XW-1:0]     x;
    logic              eol;
    csd_yc_t           left;
    csd_yc_t           right;
  } csd_pix_pair_t;

  // Output settings of a line, taken from its frame's parameter set when the
  // line enters, so that they hold however many frames are in flight
  typedef struct packed {
    logic [XW-1:0]              width;
    logic [LINE_W-1:0]          height;
    logic [DLY_W-1:0]           out_delay;
    logic [D_W-1:0]             dmax;
    logic signed [OFFSET_W-1:0] offset;
    logic signed [EYEPOS_W-1:0] eye_x;
    logic [EYEPOS_W-1:0]        eye_dist;
    logic                       map_en;
    logic [ADDR_W-13:0]         map_page;
  } csd_line_set_t;

  // Line metadata
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    csd_line_set_t     set;
    logic [LINE_W-1:0] line;
    logic [LSEQ_W-1:0] seq;
    logic [TS_W-1:0]   ts;
    logic              err;
    logic              last;
  } csd_line_meta_t;

  // Line written to the rings
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [LINE_W-1:0] line;
    logic [LSEQ_W-1:0] seq;
  } csd_line_seq_t;

  // Reader hold
  typedef struct packed {
    logic              valid;
    logic [LSEQ_W-1:0] seq;
  } csd_hold_t;

  // Frame close
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [LINE_W-1:0] lines;
    logic              bad;
  } csd_frame_end_t;

  // Interest column, rows line-4 (index 0) to line (index 4)
  typedef struct packed {
    logic                   frame;
    logic [PSET_W-1:0]      pset;
    logic [LINE_W-1:0]      line;
    logic [DXW-1:0]         x;
    logic                   eol;
    logic [4:0][LUMA_W-1:0] luma;
  } csd_dcol_t;

  // Block peak and mask
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [BROW_W-1:0] brow;
    logic [GB_W-1:0]   block;
    logic              last;
    logic              search;
    logic [3:0]        row;
    logic [3:0]        col;
  } csd_peak_t;

  // Decimated tile read
  typedef struct packed {
    logic [LSEQ_W-1:0] seq0;
    logic [DECW_W-1:0] word_l;
    logic [DECW_W-1:0] word_r;
  } csd_dtile_addr_t;

  typedef logic [CAMS-1:0][7:0][WORD_PIX-1:0][LUMA_W-1:0] csd_dtile_t;

  // Luma tile read
  typedef struct packed {
    logic [LSEQ_W-1:0] seq0;
    logic [YCW_W-1:0]  word_l;
    logic [YCW_W-1:0]  word_r;
  } csd_ltile_addr_t;

  typedef logic [CAMS-1:0][4:0][WORD_PIX-1:0][LUMA_W-1:0] csd_ltile_t;

  // Y/C word read for the renderer
  typedef struct packed {
    logic [LSEQ_W-1:0] seq;
    logic [YCW_W-1:0]  word;
  } csd_ycrd_addr_t;

  typedef csd_yc_t [WORD_PIX-1:0] csd_ycword_t;

  // Global result
  typedef struct packed {
    logic            kept;
    logic [GK_W-1:0] k;
  } csd_gres_t;

  // Global row beat
  // amb marks a searched left block with a direction that is not unique.
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [BROW_W-1:0] brow;
    logic [GB_W-1:0]   block;
    logic              last;
    logic              amb;
    csd_gres_t         lr;
  } csd_gres_row_t;

  // Sparse local result
  typedef struct packed {
    logic           kept;
    logic [D_W-1:0] d;
  } csd_sparse_t;

  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [FROW_W-1:0] row;
    logic [FB_W-1:0]   col;
    logic              last;
    csd_sparse_t       lr;
    csd_sparse_t       rl;
  } csd_sparse_row_t;

  // Prior sample
  typedef struct packed {
    logic           valid;
    logic [D_W-1:0] d;
  } csd_prior_t;

  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [FROW_W-1:0] row;
    logic [FB_W-1:0]   col;
    logic              last;
    logic              none;
    csd_prior_t        lr;
    csd_prior_t        rl;
  } csd_prior_beat_t;

  // Fused row sample
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic [FROW_W-1:0] row;
    logic [XW-1:0]     x;
    logic              last;
    logic [XW-1:0]     r;
    logic              flag;
  } csd_fused_t;

  // Path command word, bit i is command 32*index+i, 1 for MR
  typedef struct packed {
    logic                frame;
    logic [LINE_W-1:0]   line;
    logic [PWORD_W-1:0]  index;
    logic                last;
    logic [CMD_WORD-1:0] cmds;
  } csd_path_word_t;

  // Path read port
  typedef struct packed {
    logic [LINE_W-1:0]  line;
    logic [PWORD_W-1:0] index;
  } csd_path_addr_t;

  typedef struct packed {
    logic [CMD_WORD-1:0] cmds;
    logic [CMD_WORD-1:0] flags;
  } csd_path_data_t;

  // Fine row mark
  typedef struct packed {
    logic              valid;
    logic              frame;
    logic [FROW_W-1:0] row;
  } csd_row_mark_t;

  // Path availability and hold
  // num counts the frames with lines in the output unit's own numbering. The
  // hold carries the unit's number of its frame, and csd_path gives the marks in
  // that numbering, so a mark never names the wrong one of two frames with one
  // parity. Five bits cover the 16 lines of an output unit's queue.
  localparam int unsigned MARK_NUM_W = 5;

  typedef struct packed {
    logic                  valid;
    logic                  frame;
    logic [MARK_NUM_W-1:0] num;
    logic [LINE_W-1:0]     line;
  } csd_path_mark_t;

  // Depth map word, pixels {7'b0, valid, d}
  localparam int unsigned MAP_PIX = AXI_DATA_W / 16;

  typedef struct packed {
    logic                  frame;
    csd_line_set_t         set;
    logic [LINE_W-1:0]     line;
    logic [YCW_W-1:0]      index;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } csd_map_word_t;

  // Frame parameter set
  typedef struct packed {
    logic [XW-1:0]              width;
    logic [LINE_W-1:0]          height;
    logic signed [OFFSET_W-1:0] offset;
    logic signed [EYEPOS_W-1:0] eye_x;
    logic [EYEPOS_W-1:0]        eye_dist;
    logic [D_W-1:0]             dmax;
    logic [ALPHA_W-1:0]         alpha_g;
    logic [ALPHA_W-1:0]         alpha_l;
    logic [MARGIN_W-1:0]        margin_g;
    logic [MARGIN_W-1:0]        margin_l;
    logic [INT_W-1:0]           tex_thresh;
    logic [CNT_W-1:0]           mask_min;
    logic [CNT_W-1:0]           mask_max;
    logic [DLY_W-1:0]           out_delay;
    logic                       prior_en;
    logic                       map_en;
    logic [ADDR_W-1:0]          prior_base0;
    logic [ADDR_W-1:0]          prior_base1;
    logic [ADDR_W-1:0]          map_base0;
    logic [ADDR_W-1:0]          map_base1;
  } csd_params_t;

  // Counter and statistics events
  typedef struct packed {
    logic              frame;
    logic [PSET_W-1:0] pset;
    logic              overrun;
    logic              line_err;
    logic              late_prior;
    logic              late_line;
    logic              dram_err;
    logic              g_search;
    logic              g_keep;
    logic              g_reject;
    logic              l_search;
    logic              l_keep;
    logic              l_reject;
    logic              textured;
    logic              frame_done;
    logic              map_done;
  } csd_evt_t;

  localparam int unsigned EVT_IN = 0;
  localparam int unsigned EVT_LBUF = 1;
  localparam int unsigned EVT_INTEREST = 2;
  localparam int unsigned EVT_GMATCH = 3;
  localparam int unsigned EVT_LMATCH = 4;
  localparam int unsigned EVT_DENSE = 5;
  localparam int unsigned EVT_PATH = 6;
  localparam int unsigned EVT_OUT = 7;
  localparam int unsigned EVT_TSTORE = 8;
  // csd_in's right camera line errors, so that both cameras' can count in one cycle
  localparam int unsigned EVT_IN_R = 9;
  // csd_tstore's write response errors, so that a read and a write error can count in one cycle
  localparam int unsigned EVT_TSTORE_W = 10;
  localparam int unsigned EVT_SRC = 11;

  // Register map, byte addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_FRAME_W = 12'h010;
  localparam logic [11:0] REG_FRAME_H = 12'h014;
  localparam logic [11:0] REG_OFFSET = 12'h018;
  localparam logic [11:0] REG_EYE_X = 12'h01C;
  localparam logic [11:0] REG_EYE_DIST = 12'h020;
  localparam logic [11:0] REG_DMAX = 12'h024;
  localparam logic [11:0] REG_ALPHA = 12'h028;
  localparam logic [11:0] REG_TEX_THRESH = 12'h02C;
  localparam logic [11:0] REG_MASK_MIN = 12'h030;
  localparam logic [11:0] REG_MASK_MAX = 12'h034;
  localparam logic [11:0] REG_OUT_DELAY = 12'h038;
  localparam logic [11:0] REG_MARGIN = 12'h03C;
  localparam logic [11:0] REG_PRIOR_BASE0_LO = 12'h040;
  localparam logic [11:0] REG_PRIOR_BASE0_HI = 12'h044;
  localparam logic [11:0] REG_PRIOR_BASE1_LO = 12'h048;
  localparam logic [11:0] REG_PRIOR_BASE1_HI = 12'h04C;
  localparam logic [11:0] REG_MAP_BASE0_LO = 12'h050;
  localparam logic [11:0] REG_MAP_BASE0_HI = 12'h054;
  localparam logic [11:0] REG_MAP_BASE1_LO = 12'h058;
  localparam logic [11:0] REG_MAP_BASE1_HI = 12'h05C;
  localparam logic [11:0] REG_LINE_PERIOD = 12'h060;
  localparam logic [11:0] REG_OUT_DELAY_MAX = 12'h064;
  localparam logic [11:0] REG_FRAME_COUNT = 12'h068;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h080;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h084;
  localparam logic [11:0] REG_CNT_OVERRUN = 12'h0A0;
  localparam logic [11:0] REG_CNT_LINE_ERR = 12'h0A4;
  localparam logic [11:0] REG_CNT_LATE_PRIOR = 12'h0A8;
  localparam logic [11:0] REG_CNT_LATE_LINE = 12'h0AC;
  localparam logic [11:0] REG_CNT_DRAM_ERR = 12'h0B0;
  localparam logic [11:0] REG_STAT_G_SEARCH = 12'h0C0;
  localparam logic [11:0] REG_STAT_G_KEEP = 12'h0C4;
  localparam logic [11:0] REG_STAT_G_REJECT = 12'h0C8;
  localparam logic [11:0] REG_STAT_L_SEARCH = 12'h0CC;
  localparam logic [11:0] REG_STAT_L_KEEP = 12'h0D0;
  localparam logic [11:0] REG_STAT_L_REJECT = 12'h0D4;
  localparam logic [11:0] REG_STAT_TEXTURED = 12'h0D8;

  // Block code "CS", then major and minor version (1.0)
  localparam logic [15:0] CSD_ID_BLOCK = 16'h4353;
  localparam logic [7:0] CSD_VERSION_MAJOR = 8'd1;
  localparam logic [7:0] CSD_VERSION_MINOR = 8'd0;
  localparam logic [31:0] CSD_ID = {CSD_ID_BLOCK, CSD_VERSION_MAJOR, CSD_VERSION_MINOR};

  // Register reset values
  localparam logic signed [EYEPOS_W-1:0] EYE_X_RESET = '0;
  localparam logic [EYEPOS_W-1:0] EYE_DIST_RESET = 16'd64;
  localparam logic [ALPHA_W-1:0] ALPHA_G_RESET = 8'd16;
  localparam logic [ALPHA_W-1:0] ALPHA_L_RESET = 8'd8;
  localparam logic [INT_W-1:0] TEX_THRESH_RESET = 10'd32;

  // One 8-bit luma level per window pixel, 16 x 8 global and 9 x 5 local
  localparam logic [MARGIN_W-1:0] MARGIN_G_RESET = 12'd128;
  localparam logic [MARGIN_W-1:0] MARGIN_L_RESET = 12'd45;
  localparam logic [DLY_W-1:0] OUT_DELAY_RESET = 24'd151104;
  localparam logic [CNT_W-1:0] MASK_MIN_RESET = 16'd1;

  // Interrupt bits
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_MAP_DONE = 2;
  localparam int unsigned IRQ_DELAY_OVER = 3;
  localparam int unsigned IRQ_BITS = 4;

  // Horizontal fill reciprocal, R(m) = round(2^20 / 4m)
  localparam int unsigned RECIP_FRAC = 20;
  localparam int unsigned RECIP_W = RECIP_FRAC - 1;

endpackage
