// Entry, row and compare records of the order table.
package qlb_ot_pkg;
  import qlb_pkg::*;

  localparam int NUM_HALVES = 2;

  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [NUM_WAYS-1:0] way_vec_t;
  typedef logic [CAM_DEPTH-1:0] cam_vec_t;

  // RAM ENTRY
  typedef struct packed {
    logic      valid;
    order_id_t id;
    book_t     book;
    epoch_t    epoch;
    side_e     side;
    price_t    price;
    qty_t      qty;
  } ot_entry_t;

  typedef ot_entry_t [NUM_WAYS-1:0] ot_row_t;

  // CAM ENTRY
  // An entry is cleared when its book's epoch advances, so it needs no epoch
  typedef struct packed {
    logic      valid;
    order_id_t id;
    book_t     book;
    side_e     side;
    price_t    price;
    qty_t      qty;
  } ot_cam_entry_t;

  typedef ot_cam_entry_t [CAM_DEPTH-1:0] ot_cam_t;

  // Event quantity against a stored one
  typedef struct packed {
    logic equal;  // event quantity equals the stored one
    logic above;  // event quantity above the stored one
    qty_t left;   // stored minus event quantity
  } ot_qty_cmp_t;

  // Resolved event, as handed to the output stage
  typedef enum logic [2:0] {
    LOP_NONE,
    LOP_ADD,     // +q, +1
    LOP_REMOVE,  // -stored, -1
    LOP_REDUCE,  // -q, 0
    LOP_MODIFY   // one or two operations, by price
  } ot_lop_kind_e;

  // SLIDE WALK
  localparam int STEP_ADDS = 2 * NUM_WAYS;  // candidates of one walk step
  localparam int CAM_STEP = (CAM_DEPTH < STEP_ADDS) ? CAM_DEPTH : STEP_ADDS;  // CAM entries a step
  localparam int CAM_STEPS = CAM_DEPTH / CAM_STEP;
  localparam int CAM_STEP_W = (CAM_STEPS > 1) ? $clog2(CAM_STEPS) : 1;
`ifdef QLB_REDUCED
  // The queue is flops, and 64 entries were the largest part of the reduced
  // order table. A shallower queue only holds back the scan, and 16 leaves each
  // bank two words.
  localparam int ADD_QUEUE_DEPTH = 16;
`else
  localparam int ADD_QUEUE_DEPTH = 64;
`endif
  localparam int ADD_QUEUE_W = $clog2(ADD_QUEUE_DEPTH);

  typedef logic [SET_W:0] set_cnt_t;  // 0 to HALF_SETS
  typedef logic [CAM_STEP_W-1:0] cam_step_t;
  typedef logic [STEP_ADDS-1:0] step_vec_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_SETS,  // one set index a step, both halves
    WALK_CAM,   // CAM_STEP entries a step
    WALK_DRAIN  // every step issued, adds still queued
  } ot_walk_phase_e;

  // Entry of one walk step, as the scan stage compares it
  typedef struct packed {
    logic   valid;
    book_t  book;
    epoch_t epoch;
    side_e  side;
    price_t price;
    qty_t   qty;
  } ot_scan_entry_t;

  // Queued rebuild add
  typedef struct packed {
    book_t  book;
    epoch_t epoch;
    side_e  side;
    logic   beyond;
    price_t price;
    qty_t   qty;
  } ot_rb_entry_t;

endpackage
