// Order table and ladder joined as in qlb_top, with the slots and fold credits left free.
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_level_book
  import qlb_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input slot_t               i_slot,
    input logic                i_fold_credit,
    input logic  [GUARD_W-1:0] i_guard_slots
);

  // ORDER TABLE
  logic       init_done;
  slot_meta_t ot_meta;
  lop_t       ot_lop;
  cnt_evt_t   ot_cnt;
  slide_req_t slide_req;
  rb_add_t    rb_add;
  walk_done_t walk_done;
  logic       walk_active;
  book_t      walk_book;

  qlb_order_table u_order_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot       (i_slot),
      .o_init_done  (init_done),
      .o_meta       (ot_meta),
      .o_lop        (ot_lop),
      .o_cnt        (ot_cnt),
      .i_slide_req  (slide_req),
      .o_rb_add     (rb_add),
      .o_walk_done  (walk_done),
      .o_walk_active(walk_active),
      .o_walk_book  (walk_book)
  );

  // LADDER
  slot_meta_t                      ld_meta;
  lvl_upd_t                        ld_upd;
  occ_upd_t                        ld_occ;
  cnt_evt_t                        ld_cnt;
  occ_upd_t                        ld_slide_occ;
  snap_t                           snap;
  logic       [1:0][NUM_BOOKS-1:0] window;
  logic                            slot_hold;
  cmd_done_t                       slide_cmd_done;
  book_vec_t                       slide_pending;

  qlb_ladder u_ladder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_meta          (ot_meta),
      .i_lop           (ot_lop),
      .o_meta          (ld_meta),
      .o_upd           (ld_upd),
      .o_occ           (ld_occ),
      .o_cnt           (ld_cnt),
      .o_slide_occ     (ld_slide_occ),
      .o_slide_req     (slide_req),
      .i_rb_add        (rb_add),
      .i_walk_done     (walk_done),
      .o_snap          (snap),
      .i_fold_credit   (i_fold_credit),
      .o_window        (window),
      .o_slot_hold     (slot_hold),
      .i_guard_slots   (i_guard_slots),
      .o_slide_cmd_done(slide_cmd_done),
      .o_slide_pending (slide_pending)
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind qlb_fv_level_book qlb_fv_level u_fv_level (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot       (u_order_table.i_slot),
    .i_init_done  (u_order_table.o_init_done),
    .i_epoch      (u_order_table.epoch_vec),
    .i_row_wr_en  (u_order_table.u_rows.ram_wr_en),
    .i_row_wr_idx (u_order_table.u_rows.ram_wr_idx),
    .i_row_wr_data(u_order_table.u_rows.ram_wr_data),
    .i_cam        (u_order_table.u_rows.u_cam.cam_r),
    .i_half0_mem  (u_order_table.u_rows.g_half[0].u_ram.mem_r),
    .i_half1_mem  (u_order_table.u_rows.g_half[1].u_ram.mem_r),
    .i_meta       (u_ladder.i_meta),
    .i_lop        (u_ladder.i_lop),
    .i_upd        (u_ladder.o_upd),
    .i_snap       (u_ladder.o_snap),
    .i_fold_credit(u_ladder.i_fold_credit),
    .i_slide_done (u_ladder.o_slide_cmd_done),
    .i_pending    (u_ladder.pending),
    .i_enter      (u_ladder.enter),
    .i_summary    (u_ladder.side_summary),
    .i_wr_valid   ({u_ladder.g_side[1].u_side.c3_valid_r, u_ladder.g_side[0].u_side.c3_valid_r}),
    .i_wr_book    ({u_ladder.g_side[1].u_side.c3_book_r, u_ladder.g_side[0].u_side.c3_book_r}),
    .i_wr_price   ({u_ladder.g_side[1].u_side.c3_price_r, u_ladder.g_side[0].u_side.c3_price_r}),
    .i_wr_level   ({u_ladder.g_side[1].u_side.c3_level_r, u_ladder.g_side[0].u_side.c3_level_r}),
    .i_wr_leaf    ({u_ladder.g_side[1].u_side.c3_leaf_r, u_ladder.g_side[0].u_side.c3_leaf_r})
);
