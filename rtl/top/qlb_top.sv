// Queenstown-LOB top level: order books and delta refresh.
module qlb_top
  import qlb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // EVENT STREAM
    input  logic                   i_ev_tvalid,
    output logic                   o_ev_tready,
    input  logic [  EV_DATA_W-1:0] i_ev_tdata,
    input  logic [  EV_USER_W-1:0] i_ev_tuser,
    input  logic [            1:0] i_ev_tid,
    // LEVEL STREAM
    output logic                   o_lvl_tvalid,
    input  logic                   i_lvl_tready,
    output logic [ LVL_DATA_W-1:0] o_lvl_tdata,
    output logic [ LVL_USER_W-1:0] o_lvl_tuser,
    // DELTA STREAM
    output logic                   o_dlt_tvalid,
    input  logic                   i_dlt_tready,
    output logic [ DLT_DATA_W-1:0] o_dlt_tdata,
    output logic [ DLT_USER_W-1:0] o_dlt_tuser,
    // AXI4-LITE
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_irq
);

  // BOOK PIPELINE
  slot_t                                         slot;
  slot_meta_t                                    ot_meta;
  lop_t                                          ot_lop;
  slot_meta_t                                    ld_meta;
  lvl_upd_t                                      ld_upd;
  occ_upd_t                                      ld_occ;
  book_token_t                                   book_token;
  mid_token_t                                    mid_token;
  logic                                          init_done;
  logic         [            1:0]                lvl_credit;
  book_vec_t                                     stale;

  // WINDOW SLIDES
  slide_req_t                                    slide_req;
  rb_add_t                                       rb_add;
  walk_done_t                                    walk_done;
  logic                                          walk_active;
  book_t                                         walk_book;
  occ_upd_t                                      ld_slide_occ;
  snap_t                                         snap;
  logic                                          fold_credit;
  logic         [            1:0][NUM_BOOKS-1:0] window;
  logic                                          slot_hold;
  logic         [    GUARD_W-1:0]                guard_slots;
  cmd_done_t                                     slide_cmd_done;
  book_vec_t                                     slide_pending;
  slide_stat_t                                   slide_stat;

  // DELTA PIPELINE
  dispatch_t                                     dispatch;
  prm_wr_t                                       lane_prm_wr;
  strike_evt_t                                   strike_evt;
  lane_result_t [  NUM_LANES-1:0]                lane_result;
  logic         [            1:0]                dlt_credit;

  // HOST
  logic         [  NUM_FEEDS-1:0]                resync;
  logic                                          bcmd_valid;
  bcmd_t                                         bcmd;
  logic                                          bcmd_accept;
  logic         [  NUM_FEEDS-1:0]                bcmd_empty;
  cmd_done_t                                     bcmd_done;
  book_vec_t                                     bound;
  feed_t        [  NUM_BOOKS-1:0]                book_feed;
  logic                                          scmd_valid;
  scmd_t                                         scmd;
  logic                                          scmd_accept;
  logic         [  NUM_FEEDS-1:0]                scmd_empty;
  cmd_done_t                                     scmd_done;
  prm_wr_t                                       host_prm_wr;
  logic                                          prm_wr_done;
  logic                                          prm_wr_ok;
  strike_t                                       state_strike;
  logic         [           31:0]                strike_state;
  gen_t         [  NUM_BOOKS-1:0]                gen;
  book_vec_t                                     active_bank;
  cnt_evt_t     [NUM_CNT_SRC-1:0]                cnt;

  qlb_ingress u_ingress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ev_tvalid  (i_ev_tvalid),
      .o_ev_tready  (o_ev_tready),
      .i_ev_tdata   (i_ev_tdata),
      .i_ev_tuser   (i_ev_tuser),
      .i_ev_tid     (i_ev_tid),
      .i_init_done  (init_done),
      .i_lvl_credit (lvl_credit),
      .i_slot_hold  (slot_hold),
      .o_slot       (slot),
      .i_resync     (resync),
      .i_bcmd_valid (bcmd_valid),
      .i_bcmd       (bcmd),
      .o_bcmd_accept(bcmd_accept),
      .o_bcmd_empty (bcmd_empty),
      .o_bcmd_done  (bcmd_done),
      .o_bound      (bound),
      .o_book_feed  (book_feed),
      .o_cnt_feed   (cnt[0]),
      .o_cnt_cmd    (cnt[1])
  );

  qlb_order_table u_order_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot       (slot),
      .o_init_done  (init_done),
      .o_meta       (ot_meta),
      .o_lop        (ot_lop),
      .o_cnt        (cnt[2]),
      .i_slide_req  (slide_req),
      .o_rb_add     (rb_add),
      .o_walk_done  (walk_done),
      .o_walk_active(walk_active),
      .o_walk_book  (walk_book)
  );

  qlb_ladder u_ladder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_meta          (ot_meta),
      .i_lop           (ot_lop),
      .o_meta          (ld_meta),
      .o_upd           (ld_upd),
      .o_occ           (ld_occ),
      .o_cnt           (cnt[3]),
      .o_slide_occ     (ld_slide_occ),
      .o_slide_req     (slide_req),
      .i_rb_add        (rb_add),
      .i_walk_done     (walk_done),
      .o_snap          (snap),
      .i_fold_credit   (fold_credit),
      .o_window        (window),
      .o_slot_hold     (slot_hold),
      .i_guard_slots   (guard_slots),
      .o_slide_cmd_done(slide_cmd_done),
      .o_slide_pending (slide_pending)
  );

  assign slide_stat.pending   = slide_pending;
  assign slide_stat.walking   = walk_active;
  assign slide_stat.walk_book = walk_book;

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
      .o_lvl_tvalid (o_lvl_tvalid),
      .i_lvl_tready (i_lvl_tready),
      .o_lvl_tdata  (o_lvl_tdata),
      .o_lvl_tuser  (o_lvl_tuser),
      .o_lvl_credit (lvl_credit),
      .o_token      (book_token),
      .o_stale      (stale)
  );

  qlb_mid_log u_mid_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_token(book_token),
      .o_token(mid_token)
  );

  qlb_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_token       (mid_token),
      .i_scmd_valid  (scmd_valid),
      .i_scmd        (scmd),
      .o_scmd_accept (scmd_accept),
      .o_scmd_empty  (scmd_empty),
      .o_scmd_done   (scmd_done),
      .o_cnt         (cnt[4]),
      .i_prm_wr      (host_prm_wr),
      .o_prm_wr_done (prm_wr_done),
      .o_prm_wr_ok   (prm_wr_ok),
      .i_state_strike(state_strike),
      .o_state       (strike_state),
      .o_gen         (gen),
      .o_active_bank (active_bank),
      .o_prm_wr      (lane_prm_wr),
      .o_strike_evt  (strike_evt),
      .o_dispatch    (dispatch),
      .i_dlt_credit  (dlt_credit),
      .i_result      (lane_result)
  );

  qlb_delta u_delta (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dispatch  (dispatch),
      .i_prm_wr    (lane_prm_wr),
      .i_strike_evt(strike_evt),
      .o_result    (lane_result),
      .o_dlt_tvalid(o_dlt_tvalid),
      .i_dlt_tready(i_dlt_tready),
      .o_dlt_tdata (o_dlt_tdata),
      .o_dlt_tuser (o_dlt_tuser),
      .o_dlt_credit(dlt_credit)
  );

  qlb_cfg u_cfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_irq           (o_irq),
      .o_resync        (resync),
      .o_bcmd_valid    (bcmd_valid),
      .o_bcmd          (bcmd),
      .i_bcmd_accept   (bcmd_accept),
      .i_bcmd_empty    (bcmd_empty),
      .i_bcmd_done     (bcmd_done),
      .i_bound         (bound),
      .i_book_feed     (book_feed),
      .i_init_done     (init_done),
      .o_scmd_valid    (scmd_valid),
      .o_scmd          (scmd),
      .i_scmd_accept   (scmd_accept),
      .i_scmd_empty    (scmd_empty),
      .i_scmd_done     (scmd_done),
      .o_prm_wr        (host_prm_wr),
      .i_prm_wr_done   (prm_wr_done),
      .i_prm_wr_ok     (prm_wr_ok),
      .o_state_strike  (state_strike),
      .i_state         (strike_state),
      .i_gen           (gen),
      .i_active_bank   (active_bank),
      .i_stale         (stale),
      .o_guard_slots   (guard_slots),
      .i_slide_stat    (slide_stat),
      .i_slide_done    (snap.valid && snap.done),
      .i_slot_hold     (slot_hold),
      .i_slide_cmd_done(slide_cmd_done),
      .i_cnt           (cnt)
  );

endmodule
