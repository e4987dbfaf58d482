// Types shared by the ladder's side pipelines, rebuild RAMs and fold engines.
package qlb_ladder_pkg;
  import qlb_pkg::*;

  localparam int BASE_W = PRICE_W - LEAF_W;  // price or window base in leaf words
  localparam int NUM_STAGES = 3;  // ladder stages between an op and its result

  typedef logic [SUMMARY_BITS-1:0] summary_t;
  typedef logic [LEAF_BITS-1:0] leaf_t;
  typedef logic [SUMMARY_W-1:0] block_index_t;
  typedef logic [LEAF_W-1:0] pos_t;
  typedef logic [BASE_W-1:0] base_t;

  // How an op treats its level
  typedef enum logic [1:0] {
    MODE_NORMAL  = 2'd0,  // live level, reported
    MODE_QUIET   = 2'd1,  // entering level, signed partial sum, not reported
    MODE_FOLD    = 2'd2,  // adds the rebuild value and makes the level live
    MODE_SUMMARY = 2'd3   // zero delta, publishes the summary word only
  } level_mode_e;

  // Phase of the active window slide
  typedef enum logic [2:0] {
    PHASE_IDLE     = 3'd0,
    PHASE_BUILD    = 3'd1,  // walk under way
    PHASE_DRAIN    = 3'd2,  // walk done, rebuild adds still in flight
    PHASE_FOLD     = 3'd3,
    PHASE_COMPLETE = 3'd4   // folds issued, completion record owed
  } slide_phase_e;

  typedef struct packed {
    count_t count;
    qsum_t  qty;
  } level_t;

  // Read side of an op entering a side pipeline
  typedef struct packed {
    logic   valid;
    book_t  book;
    price_t price;
  } side_rd_t;

  // Final classification of the op one stage later
  typedef struct packed {
    logic        valid;
    level_mode_e mode;
    qsum_t       qty_delta;    // two's complement
    count_t      count_delta;
  } side_cls_t;

  // Blocks of one book emptied by an accepted slide
  typedef struct packed {
    logic     valid;
    book_t    book;
    summary_t mask;
  } block_clear_t;

  // Fold progress of one side, which splits quiet from live entering levels
  typedef struct packed {
    logic         done;
    block_index_t rank;  // entering blocks counted from the low end
    logic         any;   // a fold has been issued in the block at rank
    pos_t         pos;   // position of that fold
  } frontier_t;

  // Entering range of a book, in leaf words
  typedef struct packed {
    block_index_t low;  // block index of the lowest entering block
    block_index_t blocks;  // entering blocks, 0 for no slide
    logic [1:0] build;  // per side: the entering orders are rebuilt
  } enter_t;

endpackage
