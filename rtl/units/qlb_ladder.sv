// Per-side level RAMs with read-modify-write forwarding, occupancy and window slides.
module qlb_ladder
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  slot_meta_t                              i_meta,
    input  lop_t                                    i_lop,
    // Same two-cycle slot framing as the input, delayed by the pipeline
    output slot_meta_t                              o_meta,
    output lvl_upd_t                                o_upd,
    output occ_upd_t                                o_occ,
    output cnt_evt_t                                o_cnt,
    // WINDOW SLIDES
    output occ_upd_t                                o_slide_occ,
    output slide_req_t                              o_slide_req,
    input  rb_add_t                                 i_rb_add,
    input  walk_done_t                              i_walk_done,
    output snap_t                                   o_snap,
    input  logic                                    i_fold_credit,
    output logic       [        1:0][NUM_BOOKS-1:0] o_window,
    output logic                                    o_slot_hold,
    input  logic       [GUARD_W-1:0]                i_guard_slots,
    output cmd_done_t                               o_slide_cmd_done,
    output book_vec_t                               o_slide_pending
);

  // Equality on the upper price bits and a compare on the block bits keep the
  // check shallow enough to share a cycle with the RAM read.
  function automatic logic in_window(base_t price, base_t window);
    logic         [BASE_W-SUMMARY_W:0] price_high;
    logic         [BASE_W-SUMMARY_W:0] base_high;
    block_index_t                      price_block;
    block_index_t                      base_block;
    price_high  = {1'b0, price[BASE_W-1:SUMMARY_W]};
    base_high   = {1'b0, window[BASE_W-1:SUMMARY_W]};
    price_block = price[SUMMARY_W-1:0];
    base_block  = window[SUMMARY_W-1:0];
    return ((price_high == base_high) && (price_block >= base_block))
        || ((price_high == base_high + 1'b1) && (price_block < base_block));
  endfunction

  // Entering levels beyond the fold frontier are still quiet
  function automatic logic beyond_front(side_e side, frontier_t front, block_index_t rank,
                                        pos_t pos);
    if (front.done) begin
      return 1'b0;
    end
    if (side == SIDE_BID) begin
      return (rank < front.rank) || ((rank == front.rank) && (!front.any || (pos < front.pos)));
    end
    return (rank > front.rank) || ((rank == front.rank) && (!front.any || (pos > front.pos)));
  endfunction

  // SLIDE STATE
  book_t                                       query_book;
  summary_t     [          1:0]                query_summary;
  logic         [          1:0]                c1_add;
  logic         [          1:0]                c1_beyond_add;
  logic                                        beyond_valid;
  logic signed  [          1:0]                beyond_delta;
  logic                                        rb_beyond;
  logic         [          1:0]                side_done;
  logic         [          1:0]                side_done_late;
  summary_t     [          1:0][NUM_BOOKS-1:0] side_summary;
  logic                                        next_valid;
  book_t                                       next_book;
  base_t        [NUM_BOOKS-1:0]                base;
  book_vec_t                                   pending;
  enter_t       [NUM_BOOKS-1:0]                enter;
  base_t        [NUM_BOOKS-1:0]                enter_low;
  feed_t        [NUM_BOOKS-1:0]                book_feed;
  epoch_t       [NUM_BOOKS-1:0]                book_epoch;
  book_vec_t                                   slide_end;
  logic                                        decided;
  logic                                        accepted;
  cmd_status_e                                 decided_status;
  block_clear_t                                block_clear;
  tick_t                                       summary_tick;
  lop_t                                        c1_lop_r;

  logic                                        active;
  book_t                                       active_book;
  slide_phase_e                                phase;
  logic                                        drop;
  logic                                        arm;
  logic                                        completion_go;

  qlb_ladder_slide u_slide (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_meta         (i_meta),
      .o_query_book   (query_book),
      .i_query_summary(query_summary),
      .i_c1_add       (c1_add),
      .i_c1_block     (c1_lop_r.price[TICK_W-1:LEAF_W]),
      .i_c1_beyond    (c1_beyond_add),
      .i_beyond_valid (beyond_valid),
      .i_beyond_book  (c1_lop_r.book),
      .i_beyond_side  (c1_lop_r.side),
      .i_beyond_delta (beyond_delta),
      .i_rb_beyond    (rb_beyond),
      .i_rb_side      (i_rb_add.side),
      .i_rb_book      (i_rb_add.book),
      .i_activate     (arm),
      .i_activate_book(next_book),
      .i_complete     (completion_go),
      .i_complete_book(active_book),
      .i_side_done    (side_done_late),
      .i_active       (active),
      .i_active_book  (active_book),
      .i_summary      (side_summary),
      .o_next_valid   (next_valid),
      .o_next_book    (next_book),
      .o_base         (base),
      .o_pending      (pending),
      .o_enter        (enter),
      .o_enter_low    (enter_low),
      .o_feed         (book_feed),
      .o_epoch        (book_epoch),
      .o_end          (slide_end),
      .o_decided      (decided),
      .o_accept       (accepted),
      .o_status       (decided_status),
      .o_block_clear  (block_clear),
      .o_summary_tick (summary_tick),
      .o_cnt          (o_cnt),
      .o_cmd_done     (o_slide_cmd_done),
      .o_window       (o_window)
  );

  assign o_slide_pending = pending;

  // BOOK CLEARS
  logic      instr_cmd;
  book_vec_t clear;

  assign instr_cmd = i_meta.valid && i_meta.bcmd.valid && i_meta.bcmd.ok
      && ((i_meta.bcmd.kind == BCMD_ADD_INSTR) || (i_meta.bcmd.kind == BCMD_REMOVE_INSTR));

  always_comb begin
    clear = '0;
    if (instr_cmd) begin
      clear[i_meta.bcmd.book] = 1'b1;
    end
    if (i_meta.valid && i_meta.clear) begin
      clear[i_meta.book] = 1'b1;
    end
  end

  feed_t active_feed;

  assign active_feed = book_feed[active_book];

  // C1 CLASSIFICATION
  // Ops are read in c0 and classified one cycle later, once the slot's own
  // slide decision and the base it sets are in the registers.
  typedef struct packed {
    logic valid;
    level_mode_e mode;
  } nev_t;

  frontier_t [1:0] frontier;
  logic      [1:0] quiet;
  side_cls_t [1:0] cls;
  nev_t      [1:0] c1_nev_r;
  level_t    [1:0] rebuild_level;
  side_cls_t       event_cls;
  logic            event_quiet;

  always_ff @(posedge i_clk) begin
    c1_lop_r <= i_lop;
    if (!i_rst_n) begin
      c1_lop_r.valid <= 1'b0;
    end
  end

  always_comb begin
    base_t        op_base;
    base_t        price_blocks;
    logic         in_win;
    logic         below;
    logic         above;
    logic         own_slide;
    logic         entering;
    block_index_t rank;
    logic         counted;
    op_base = base[c1_lop_r.book];
    price_blocks = c1_lop_r.price[PRICE_W-1:LEAF_W];
    in_win = in_window(price_blocks, op_base);
    below = price_blocks < op_base;
    above = !in_win && !below;
    own_slide = active && (active_book == c1_lop_r.book);
    rank = price_blocks[SUMMARY_W-1:0] - enter[c1_lop_r.book].low;
    entering     = in_win && pending[c1_lop_r.book] && (rank < enter[c1_lop_r.book].blocks)
        && enter[c1_lop_r.book].build[c1_lop_r.side];

    event_cls = '0;
    event_cls.qty_delta = QSUM_W'(c1_lop_r.qty_delta);
    event_cls.count_delta = COUNT_W'(c1_lop_r.count_delta);
    event_quiet = 1'b0;
    if (entering) begin
      if (own_slide && (phase == PHASE_BUILD)) begin
        event_quiet = c1_lop_r.walked;
      end else if (own_slide) begin
        event_quiet =
            beyond_front(c1_lop_r.side, frontier[c1_lop_r.side], rank, c1_lop_r.price[LEAF_W-1:0]);
        event_cls.valid = !event_quiet;
      end
      event_cls.valid = event_cls.valid || event_quiet;
      event_cls.mode  = event_quiet ? MODE_QUIET : MODE_NORMAL;
    end else begin
      event_cls.valid = in_win;
      event_cls.mode  = MODE_NORMAL;
    end
    event_cls.valid = event_cls.valid && c1_lop_r.valid;
    event_quiet = event_quiet && c1_lop_r.valid;

    // Beyond the market edge: bids at or above the top, asks below the base
    counted = !pending[c1_lop_r.book] || (own_slide && ((phase != PHASE_BUILD) || c1_lop_r.walked));
    beyond_valid = c1_lop_r.valid && counted
        && (((c1_lop_r.side == SIDE_BID) && above) || ((c1_lop_r.side == SIDE_ASK) && below));
    beyond_delta = c1_lop_r.count_delta;
  end

  // The decision in this cycle must also see the op in c1, which is always the
  // order added by the second half of a price-moving modify.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      c1_add[s] = event_cls.valid && (event_cls.mode == MODE_NORMAL) && (c1_lop_r.side == side_e'(s))
          && (c1_lop_r.book == query_book) && (c1_lop_r.count_delta == 2'sd1);
      c1_beyond_add[s] = beyond_valid && (c1_lop_r.side == side_e'(s)) && (c1_lop_r.book == query_book)
          && (c1_lop_r.count_delta == 2'sd1);
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      quiet[s] = event_quiet && (c1_lop_r.side == side_e'(s));
      if (c1_lop_r.valid && (c1_lop_r.side == side_e'(s))) begin
        cls[s] = event_cls;
      end else begin
        cls[s]             = '0;
        cls[s].valid       = c1_nev_r[s].valid && !(drop && (c1_nev_r[s].mode == MODE_FOLD));
        cls[s].mode        = c1_nev_r[s].mode;
        cls[s].qty_delta   = (c1_nev_r[s].mode == MODE_FOLD) ? rebuild_level[s].qty : '0;
        cls[s].count_delta = (c1_nev_r[s].mode == MODE_FOLD) ? rebuild_level[s].count : '0;
      end
    end
  end

  // ACTIVE SLIDE
  logic [1:0] rebuild_busy;
  logic [1:0] rb_add;
  logic       building;
  logic       start;
  logic       channel_busy;
  logic       have_credit;

  qlb_ladder_phase u_phase (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_meta          (i_meta),
      .i_next_valid    (next_valid),
      .i_next_book     (next_book),
      .i_end           (slide_end),
      .i_enter         (enter),
      .i_walk_done     (i_walk_done),
      .i_rb_add        (i_rb_add),
      .i_rebuild_busy  (rebuild_busy),
      .i_side_done     (side_done),
      .i_have_credit   (have_credit),
      .i_channel_busy  (channel_busy),
      .o_active        (active),
      .o_active_book   (active_book),
      .o_phase         (phase),
      .o_building      (building),
      .o_drop          (drop),
      .o_arm           (arm),
      .o_start         (start),
      .o_complete      (completion_go),
      .o_rb_add        (rb_add),
      .o_rb_beyond     (rb_beyond),
      .o_side_done_late(side_done_late)
  );

  // NON-EVENT OPS
  // A side's cycle is free when no event op enters it. Summary words go first,
  // then folds, and at most one of them a cycle, so one snapshot port does.
  typedef struct packed {
    logic  valid;
    book_t book;
    tick_t tick;
  } owed_t;

  logic         [                 1:0] side_free;
  logic         [                 1:0] pick;
  tick_t        [                 1:0] pick_tick;
  logic         [                 1:0] issue;
  logic         [                 1:0] issue_en;
  logic         [                 1:0] summary_go;
  owed_t        [                 1:0] owed_r;
  logic                                prefer_ask_r;
  side_rd_t     [                 1:0] rd;

  // Prices of the active book's window, so a fold carries its full price
  logic         [BASE_W-SUMMARY_W-1:0] fold_high0_r;
  logic         [BASE_W-SUMMARY_W-1:0] fold_high1_r;
  block_index_t                        fold_base_index_r;

  always_ff @(posedge i_clk) begin
    fold_high0_r      <= base[active_book][BASE_W-1:SUMMARY_W];
    fold_high1_r      <= base[active_book][BASE_W-1:SUMMARY_W] + 1'b1;
    fold_base_index_r <= base[active_book][SUMMARY_W-1:0];
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      side_free[s] = !(i_lop.valid && (i_lop.side == side_e'(s)));
    end
    summary_go = '0;
    if (owed_r[SIDE_BID].valid && side_free[SIDE_BID]) begin
      summary_go[SIDE_BID] = 1'b1;
    end else if (owed_r[SIDE_ASK].valid && side_free[SIDE_ASK]) begin
      summary_go[SIDE_ASK] = 1'b1;
    end
    issue_en = '0;
    if ((summary_go == '0) && have_credit && !drop && (phase == PHASE_FOLD)) begin
      if (pick[SIDE_ASK] && side_free[SIDE_ASK] && (prefer_ask_r || !(pick[SIDE_BID]
          && side_free[SIDE_BID]))) begin
        issue_en[SIDE_ASK] = 1'b1;
      end else begin
        issue_en[SIDE_BID] = side_free[SIDE_BID];
      end
    end
  end

  assign channel_busy = (summary_go != '0) || (issue != '0);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (!side_free[s]) begin
        rd[s].valid = 1'b1;
        rd[s].book  = i_lop.book;
        rd[s].price = i_lop.price;
      end else if (summary_go[s]) begin
        rd[s].valid = 1'b1;
        rd[s].book  = owed_r[s].book;
        rd[s].price = price_t'(owed_r[s].tick);
      end else begin
        rd[s].valid = issue[s];
        rd[s].book = active_book;
        rd[s].price = {
          (pick_tick[s][TICK_W-1:LEAF_W] < fold_base_index_r) ? fold_high1_r : fold_high0_r,
          pick_tick[s]
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r       <= '0;
      c1_nev_r     <= '0;
      prefer_ask_r <= 1'b0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (summary_go[s]) begin
          owed_r[s].valid <= 1'b0;
        end
        if (accepted) begin
          owed_r[s].valid <= 1'b1;
          owed_r[s].book  <= block_clear.book;
          owed_r[s].tick  <= summary_tick;
        end
        c1_nev_r[s].valid <= side_free[s] && (summary_go[s] || issue[s]);
        c1_nev_r[s].mode  <= summary_go[s] ? MODE_SUMMARY : MODE_FOLD;
      end
      if (issue != '0) begin
        prefer_ask_r <= issue[SIDE_BID];
      end
    end
  end

  // SIDES
  lvl_upd_t [1:0] upd;
  occ_upd_t [1:0] occ;
  occ_upd_t [1:0] slide_occ;
  lvl_upd_t [1:0] fold_upd;
  logic [1:0][NUM_TICKS-1:0] partial;
  logic [1:0][NUM_TICKS-1:0] touched;
  logic [1:0] folding;

  for (genvar s = 0; s < 2; s++) begin : g_side
    qlb_ladder_side #(
        .SIDE(side_e'(s))
    ) u_side (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_clear        (clear),
        .i_block_clear  (block_clear),
        .i_rd           (rd[s]),
        .i_cls          (cls[s]),
        .i_partial      (partial[s]),
        .i_partial_book (active_book),
        .i_query_book   (query_book),
        .o_query_summary(query_summary[s]),
        .o_summary      (side_summary[s]),
        .o_upd          (upd[s]),
        .o_occ          (occ[s]),
        .o_slide_occ    (slide_occ[s]),
        .o_fold         (fold_upd[s])
    );

    qlb_ladder_rebuild u_rebuild (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_drop    (drop || arm),
        .i_adding  (building),
        .i_folding (folding[s]),
        .i_add     (rb_add[s]),
        .i_add_tick(i_rb_add.price[TICK_W-1:0]),
        .i_add_qty (i_rb_add.qty),
        .i_rd      (issue[s]),
        .i_rd_tick (pick_tick[s]),
        .o_rd_level(rebuild_level[s]),
        .o_busy    (rebuild_busy[s]),
        .o_touched (touched[s])
    );

    qlb_ladder_fold #(
        .SIDE(side_e'(s))
    ) u_fold (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_drop      (drop),
        .i_arm       (arm),
        .i_enter     (enter[next_book]),
        .i_start     (start),
        .i_quiet     (quiet[s]),
        .i_quiet_tick(c1_lop_r.price[TICK_W-1:0]),
        .i_touched   (touched[s]),
        .i_issue_en  (issue_en[s]),
        .o_pick      (pick[s]),
        .o_pick_tick (pick_tick[s]),
        .o_issue     (issue[s]),
        .o_partial   (partial[s]),
        .o_frontier  (frontier[s]),
        .o_folding   (folding[s])
    );

    assign side_done[s] = frontier[s].done;
  end

  assign o_upd = upd[SIDE_ASK].valid ? upd[SIDE_ASK] : upd[SIDE_BID];
  assign o_occ = occ[SIDE_ASK].valid ? occ[SIDE_ASK] : occ[SIDE_BID];
  assign o_slide_occ = slide_occ[SIDE_ASK].valid ? slide_occ[SIDE_ASK] : slide_occ[SIDE_BID];

  // SLIDE REQUEST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slide_req <= '0;
    end else begin
      o_slide_req.valid <= arm;
      o_slide_req.book <= next_book;
      o_slide_req.epoch <= book_epoch[next_book];
      o_slide_req.base <= {base[next_book], LEAF_W'(0)};
      o_slide_req.enter_lo <= {enter_low[next_book], LEAF_W'(0)};
      o_slide_req.enter_hi <= {enter_low[next_book] + base_t'(enter[next_book].blocks), LEAF_W'(0)};
      o_slide_req.build <= enter[next_book].build;
    end
  end

  // SNAPSHOT CHANNEL
  qlb_ladder_snap u_snap (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_meta       (i_meta),
      .i_active_book(active_book),
      .i_active_feed(active_feed),
      .i_active_base(base[active_book]),
      .i_drop       (drop),
      .i_issue      (issue),
      .i_completion (completion_go),
      .i_fold_credit(i_fold_credit),
      .i_fold       (fold_upd),
      .o_have_credit(have_credit),
      .o_snap       (o_snap)
  );

  // GUARD
  qlb_ladder_guard u_guard (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot       (i_meta.valid),
      .i_side_free  (side_free),
      .i_folding    (folding),
      .i_guard_slots(i_guard_slots),
      .o_slot_hold  (o_slot_hold)
  );

  // SLOT DELAY
  slot_meta_t [NUM_STAGES-1:0] meta_r;
  slot_meta_t                  meta_decided;

  always_comb begin
    meta_decided = meta_r[0];
    if (decided) begin
      meta_decided.bcmd.ok     = accepted;
      meta_decided.bcmd.status = decided_status;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
    end else begin
      meta_r[0] <= i_meta;
      meta_r[1] <= meta_decided;
      meta_r[2] <= meta_r[1];
    end
  end

  assign o_meta = meta_r[NUM_STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  last_meta_valid_r;
  logic  last_lop_valid_r;
  side_e last_lop_side_r;
  logic  last_out_valid_r;

  always_ff @(posedge i_clk) begin
    last_meta_valid_r <= i_meta.valid;
    last_lop_valid_r  <= i_lop.valid;
    last_lop_side_r   <= i_lop.side;
    last_out_valid_r  <= o_meta.valid;
  end

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid |=> !i_meta.valid)
  else $error("qlb_ladder: slots closer than two cycles");
  a_op_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lop.valid |-> i_meta.valid || last_meta_valid_r)
  else $error("qlb_ladder: ladder op outside a slot");
  a_slot_one_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lop.valid && last_lop_valid_r && last_meta_valid_r |-> i_lop.side == last_lop_side_r);
  a_second_op_adds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lop.valid && !i_meta.valid |-> i_lop.count_delta == 2'sd1)
  else $error("qlb_ladder: second op of a slot does not add an order");
  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(upd[SIDE_BID].valid && upd[SIDE_ASK].valid));
  a_one_slide_occ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(slide_occ[SIDE_BID].valid && slide_occ[SIDE_ASK].valid));
  a_occ_sides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_occ.valid && o_slide_occ.valid |-> o_occ.side != o_slide_occ.side)
  else $error("qlb_ladder: two occupancy updates of one side in a cycle");
  a_occ_with_upd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_occ.valid == o_upd.valid);
  a_out_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_meta.valid |=> !o_meta.valid);
  a_upd_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd.valid |-> o_meta.valid || last_out_valid_r);
`endif

endmodule
