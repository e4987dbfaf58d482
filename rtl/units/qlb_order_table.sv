// Order table with two hashed halves, overflow CAM and in-flight forwarding.
module qlb_order_table
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  slot_t      i_slot,
    output logic       o_init_done,
    // Cycle A of a slot carries o_meta, o_cnt and the first operation, cycle B the second
    output slot_meta_t o_meta,
    output lop_t       o_lop,
    output cnt_evt_t   o_cnt,
    // SLIDE WALK
    input  slide_req_t i_slide_req,
    output rb_add_t    o_rb_add,
    output walk_done_t o_walk_done,
    output logic       o_walk_active,
    output book_t      o_walk_book
);

  // The row pipeline and the walk are laid out as two tops, so this level
  // holds nothing but their connections.
  epoch_t    [ NUM_BOOKS-1:0] epoch_vec;
  book_vec_t                  epoch_adv;
  logic                       op_walk;
  logic                       walk_scan;
  set_idx_t                   scan_idx;
  ot_row_t   [NUM_HALVES-1:0] walk_row;
  ot_cam_t                    cam_entries;
  logic                       walk_building;
  book_t                      walk_book;
  set_idx_t                   set_start;
  set_cnt_t                   set_done;
  cam_vec_t                   cam_walked_mask;

  qlb_ot_rows u_rows (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot      (i_slot),
      .o_init_done (o_init_done),
      .o_meta      (o_meta),
      .o_lop       (o_lop),
      .o_cnt       (o_cnt),
      .o_epoch     (epoch_vec),
      .o_epoch_adv (epoch_adv),
      .o_walk      (op_walk),
      .i_scan      (walk_scan),
      .i_scan_idx  (scan_idx),
      .o_walk_row  (walk_row),
      .o_cam       (cam_entries),
      .i_building  (walk_building),
      .i_walk_book (walk_book),
      .i_set_start (set_start),
      .i_set_done  (set_done),
      .i_cam_walked(cam_walked_mask)
  );

  qlb_ot_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slide_req  (i_slide_req),
      .i_epoch      (epoch_vec),
      .i_epoch_adv  (epoch_adv),
      .i_walk       (op_walk),
      .o_scan       (walk_scan),
      .o_scan_idx   (scan_idx),
      .i_row        (walk_row),
      .i_cam        (cam_entries),
      .o_building   (walk_building),
      .o_book       (walk_book),
      .o_set_start  (set_start),
      .o_set_done   (set_done),
      .o_cam_walked (cam_walked_mask),
      .o_rb_add     (o_rb_add),
      .o_walk_done  (o_walk_done),
      .o_walk_active(o_walk_active),
      .o_walk_book  (o_walk_book)
  );

endmodule
