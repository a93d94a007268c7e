// Depth output sizes and the descriptors passed between its stages

package csd_depth_out_pkg;

  import csd_pkg::*;

  // Disparity word FIFO and walker lead
  // A line reaches the walker W / 2 + LEAD_BASE cycles before its release, enough
  // for a path that opens with W - 1 MR commands. The FIFO holds a whole line, a
  // partly sent word and the words in flight. At the minimum line period a line
  // that opens with ML runs is walked while the previous one drains, and a walker
  // stalled on that line would cross the MR runs at its end and at the start of
  // the next too late.
  localparam int unsigned WALK_SLACK = 4;
  localparam int unsigned LEAD_BASE = 64;
  localparam int unsigned WORDQ_WORDS = W_MAX / MAP_PIX + 2 + WALK_SLACK;

  // Queues
  // A stream held off within its window can still have seven lines queued behind
  // the one it sends when the other stream is handed the next one, so each
  // descriptor FIFO holds eight.
  localparam int unsigned LINEQ_DEPTH = 16;
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned CMDQ_DEPTH = 4;
  localparam int unsigned PATHQ_DEPTH = 2;

  // Stream drops, emptying time and window
  localparam int unsigned ABORT_CYCLES = DESC_DEPTH + 4;
  localparam int unsigned BACK_W = 3;
  localparam int unsigned OWED_W = 6;

  // Widths
  localparam int unsigned Q_W = XW + 2;
  localparam int unsigned WQ_C_W = $clog2(WORDQ_WORDS + 1);
  localparam int unsigned CMD_MASK_BITS = CMD_WORD - 2;

  // One disparity
  typedef struct packed {
    logic           valid;
    logic [D_W-1:0] d;
  } csd_depth_pix_t;

  typedef csd_depth_pix_t [MAP_PIX-1:0] csd_depth_word_t;

  // Walker line descriptor
  typedef struct packed {
    logic              late;
    logic [LSEQ_W-1:0] seq;
    logic              frame;
    logic [LINE_W-1:0] line;
    logic              last;
    csd_line_set_t     set;
  } csd_depth_walk_t;

  // Command reader line descriptor
  typedef struct packed {
    logic               late;
    logic [LSEQ_W-1:0]  seq;
    logic               frame;
    logic [LINE_W-1:0]  line;
    logic               last;
    logic [PWORD_W-1:0] words;
  } csd_depth_read_t;

  // Release descriptor of one stream
  typedef struct packed {
    logic [TS_W-1:0]   release_m2;
    logic [LSEQ_W-1:0] seq;
    logic [XW-1:0]     beats;
    logic              sof;
    logic              bad;
  } csd_depth_rel_t;

  // Walker pipeline line info
  typedef struct packed {
    logic              late;
    logic              frame;
    logic [LINE_W-1:0] line;
    csd_line_set_t     set;
    logic [YCW_W-1:0]  last_word;
  } csd_depth_wline_t;

  // Oldest line a consumer still needs
  typedef struct packed {
    logic              valid;
    logic [LSEQ_W-1:0] seq;
    logic              frame;
    logic [LINE_W-1:0] line;
  } csd_depth_need_t;

endpackage
