// Ladder and best tracker joined as in qlb_top, with the order table's outputs free.
module qlb_fv_best_harness
  import qlb_pkg::*;
#(
    parameter int CHECK_SIDE = 0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input slot_meta_t               i_meta,
    input lop_t                     i_lop,
    input rb_add_t                  i_rb_add,
    input walk_done_t               i_walk_done,
    input logic       [GUARD_W-1:0] i_guard_slots,
    input logic                     i_lvl_tready
);

  slot_meta_t                                  ld_meta;
  lvl_upd_t                                    ld_upd;
  occ_upd_t                                    ld_occ;
  occ_upd_t                                    ld_slide_occ;
  cnt_evt_t                                    ld_cnt;
  slide_req_t                                  slide_req;
  snap_t                                       snap;
  logic                                        fold_credit;
  logic        [           1:0][NUM_BOOKS-1:0] window;
  logic                                        slot_hold;
  cmd_done_t                                   slide_cmd_done;
  book_vec_t                                   slide_pending;
  logic                                        lvl_tvalid;
  logic        [LVL_DATA_W-1:0]                lvl_tdata;
  logic        [LVL_USER_W-1:0]                lvl_tuser;
  logic        [           1:0]                lvl_credit;
  book_token_t                                 book_token;
  book_vec_t                                   stale;

  qlb_ladder u_ladder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_meta          (i_meta),
      .i_lop           (i_lop),
      .o_meta          (ld_meta),
      .o_upd           (ld_upd),
      .o_occ           (ld_occ),
      .o_cnt           (ld_cnt),
      .o_slide_occ     (ld_slide_occ),
      .o_slide_req     (slide_req),
      .i_rb_add        (i_rb_add),
      .i_walk_done     (i_walk_done),
      .o_snap          (snap),
      .i_fold_credit   (fold_credit),
      .o_window        (window),
      .o_slot_hold     (slot_hold),
      .i_guard_slots   (i_guard_slots),
      .o_slide_cmd_done(slide_cmd_done),
      .o_slide_pending (slide_pending)
  );

  qlb_best u_best (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_meta       (ld_meta),
      .i_upd        (ld_upd),
      .i_occ        (ld_occ),
      .i_slide_occ  (ld_slide_occ),
      .i_window     (window),
      .i_snap       (snap),
      .o_fold_credit(fold_credit),
      .o_lvl_tvalid (lvl_tvalid),
      .i_lvl_tready (i_lvl_tready),
      .o_lvl_tdata  (lvl_tdata),
      .o_lvl_tuser  (lvl_tuser),
      .o_lvl_credit (lvl_credit),
      .o_token      (book_token),
      .o_stale      (stale)
  );

  qlb_fv_best #(
      .CHECK_SIDE(CHECK_SIDE)
  ) u_fv_best (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_meta       (i_meta),
      .i_lop        (i_lop),
      .i_summary    (u_ladder.side_summary),
      .i_bid_leaf   (u_ladder.g_side[0].u_side.u_leaf_ram.mem_r),
      .i_ask_leaf   (u_ladder.g_side[1].u_side.u_leaf_ram.mem_r),
      .i_base       (u_ladder.base),
      .i_best_valid (u_best.best_valid_r),
      .i_best_offset(u_best.best_offset_r),
      .i_best_base  (u_best.base_r),
      .i_window     (u_best.stage4_r.window),
      .i_commit_meta(u_best.commit_meta),
      .i_token      (book_token)
  );

endmodule
