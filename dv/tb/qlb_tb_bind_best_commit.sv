// Best and commit checkers of formal/ bound into the full-size design.
module qlb_tb_bind_best_commit
  import qlb_pkg::*;
#(
    parameter int BASE_W = PRICE_W - LEAF_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input slot_meta_t i_meta,
    input lop_t i_lop,
    input logic [1:0][NUM_BOOKS-1:0][SUMMARY_BITS-1:0] i_summary,
    input logic [LEAF_BITS-1:0] i_bid_leaf[NUM_BOOKS*SUMMARY_BITS],
    input logic [LEAF_BITS-1:0] i_ask_leaf[NUM_BOOKS*SUMMARY_BITS],
    input logic [NUM_BOOKS-1:0][BASE_W-1:0] i_base,
    input logic [NUM_BOOKS-1:0][1:0] i_best_valid,
    input tick_t [NUM_BOOKS-1:0][1:0] i_best_offset,
    input price_t [NUM_BOOKS-1:0] i_best_base,
    input logic [1:0][NUM_BOOKS-1:0] i_window,
    input slot_meta_t i_commit_meta,
    input book_token_t i_token
);

  // EVERY BOOK AND SIDE
  for (genvar book = 0; book < NUM_BOOKS; book++) begin : g_book
    for (genvar side = 0; side < 2; side++) begin : g_side
      qlb_fv_best #(
          .CHECK_BOOK(book),
          .CHECK_SIDE(side)
      ) u_fv_best (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n),
          .i_meta       (i_meta),
          .i_lop        (i_lop),
          .i_summary    (i_summary),
          .i_bid_leaf   (i_bid_leaf),
          .i_ask_leaf   (i_ask_leaf),
          .i_base       (i_base),
          .i_best_valid (i_best_valid),
          .i_best_offset(i_best_offset),
          .i_best_base  (i_best_base),
          .i_window     (i_window),
          .i_commit_meta(i_commit_meta),
          .i_token      (i_token)
      );
    end
  end

endmodule

// BINDS
bind qlb_top qlb_tb_bind_best_commit u_tb_best_checks (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_meta       (ot_meta),
    .i_lop        (ot_lop),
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

bind qlb_best_search qlb_fv_best_search u_fv_best_search (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_occ      (i_occ),
    .i_base_leaf(i_base_leaf),
    .i_read_leaf(read_leaf),
    .i_valid    (o_valid),
    .i_book     (o_book),
    .i_side     (SIDE),
    .i_found    (o_found),
    .i_offset   (o_offset)
);

bind qlb_top qlb_fv_commit u_fv_commit (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ev_tvalid  (i_ev_tvalid),
    .i_ev_tready  (o_ev_tready),
    .i_ev_tdata   (i_ev_tdata),
    .i_ev_tuser   (i_ev_tuser),
    .i_ev_tid     (i_ev_tid),
    .i_lvl_credit (lvl_credit),
    .i_credit     (u_ingress.credit_r),
    .i_slot       (slot),
    .i_meta       (ot_meta),
    .i_lop        (ot_lop),
    .i_cnt        (cnt[2]),
    .i_walk_active(walk_active)
);

bind qlb_order_table qlb_fv_ot_commit u_fv_ot_commit (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_slot     (i_slot),
    .i_init_done(o_init_done),
    .i_meta     (o_meta)
);
