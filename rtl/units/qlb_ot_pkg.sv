// Entry, row and compare records of the order table.
package qlb_ot_pkg;
  import qlb_pkg::*;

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

endpackage
