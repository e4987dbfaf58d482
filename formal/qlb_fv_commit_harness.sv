// Ingress and order table joined as in qlb_top, with the host and ladder inputs free.
module qlb_fv_commit_harness
  import qlb_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_ev_tvalid,
    input logic       [EV_DATA_W-1:0] i_ev_tdata,
    input logic       [EV_USER_W-1:0] i_ev_tuser,
    input logic       [          1:0] i_ev_tid,
    input logic       [          1:0] i_lvl_credit,
    input logic                       i_slot_hold,
    input logic       [NUM_FEEDS-1:0] i_resync,
    input logic                       i_bcmd_valid,
    input bcmd_t                      i_bcmd,
    input slide_req_t                 i_slide_req
);

  logic                       ev_tready;
  logic                       init_done;
  slot_t                      slot;
  logic                       bcmd_accept;
  logic       [NUM_FEEDS-1:0] bcmd_empty;
  cmd_done_t                  bcmd_done;
  book_vec_t                  bound;
  feed_t      [NUM_BOOKS-1:0] book_feed;
  cnt_evt_t                   cnt_feed;
  cnt_evt_t                   cnt_cmd;
  slot_meta_t                 ot_meta;
  lop_t                       ot_lop;
  cnt_evt_t                   ot_cnt;
  rb_add_t                    rb_add;
  walk_done_t                 walk_done;
  logic                       walk_active;
  book_t                      walk_book;

  qlb_ingress u_ingress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ev_tvalid  (i_ev_tvalid),
      .o_ev_tready  (ev_tready),
      .i_ev_tdata   (i_ev_tdata),
      .i_ev_tuser   (i_ev_tuser),
      .i_ev_tid     (i_ev_tid),
      .i_init_done  (init_done),
      .i_lvl_credit (i_lvl_credit),
      .i_slot_hold  (i_slot_hold),
      .o_slot       (slot),
      .i_resync     (i_resync),
      .i_bcmd_valid (i_bcmd_valid),
      .i_bcmd       (i_bcmd),
      .o_bcmd_accept(bcmd_accept),
      .o_bcmd_empty (bcmd_empty),
      .o_bcmd_done  (bcmd_done),
      .o_bound      (bound),
      .o_book_feed  (book_feed),
      .o_cnt_feed   (cnt_feed),
      .o_cnt_cmd    (cnt_cmd)
  );

  qlb_order_table u_order_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot       (slot),
      .o_init_done  (init_done),
      .o_meta       (ot_meta),
      .o_lop        (ot_lop),
      .o_cnt        (ot_cnt),
      .i_slide_req  (i_slide_req),
      .o_rb_add     (rb_add),
      .o_walk_done  (walk_done),
      .o_walk_active(walk_active),
      .o_walk_book  (walk_book)
  );

  qlb_fv_commit u_fv_commit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ev_tvalid  (i_ev_tvalid),
      .i_ev_tready  (ev_tready),
      .i_ev_tdata   (i_ev_tdata),
      .i_ev_tuser   (i_ev_tuser),
      .i_ev_tid     (i_ev_tid),
      .i_lvl_credit (i_lvl_credit),
      .i_credit     (u_ingress.credit_r),
      .i_slot       (slot),
      .i_meta       (ot_meta),
      .i_lop        (ot_lop),
      .i_cnt        (ot_cnt),
      .i_walk_active(walk_active)
  );

endmodule
