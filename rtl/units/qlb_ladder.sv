// Per-side level RAMs with read-modify-write forwarding, occupancy and window slides.
module qlb_ladder
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  slot_meta_t                      i_meta,
    input  lop_t                            i_lop,
    // Same two-cycle slot framing as the input, delayed by the pipeline
    output slot_meta_t                      o_meta,
    output lvl_upd_t                        o_upd,
    output occ_upd_t                        o_occ,
    output cnt_evt_t                        o_cnt,
    // WINDOW SLIDES
    output occ_upd_t                        o_slide_occ,
    output slide_req_t                      o_slide_req,
    input  rb_add_t                         i_rb_add,
    input  walk_done_t                      i_walk_done,
    output snap_t                           o_snap,
    input  logic                            i_fold_credit,
    output logic       [1:0][NUM_BOOKS-1:0] o_window,
    output logic                            o_slot_hold,
    input  logic       [     GUARD_W-1:0]   i_guard_slots,
    output cmd_done_t                       o_slide_cmd_done,
    output book_vec_t                       o_slide_pending
);

  localparam int CREDIT_W = $clog2(FOLD_CREDITS + 1) + 1;
  localparam int GUARD_CNT_W = GUARD_W + 1;
  localparam int DONE_DELAY = NUM_STAGES + 1;  // a side's last fold reaches the summary

  typedef enum logic [2:0] {
    PHASE_IDLE     = 3'd0,
    PHASE_BUILD    = 3'd1,  // walk under way
    PHASE_DRAIN    = 3'd2,  // walk done, rebuild adds still in flight
    PHASE_FOLD     = 3'd3,
    PHASE_COMPLETE = 3'd4   // folds issued, completion record owed
  } phase_e;

  typedef struct packed {
    logic  valid;
    logic  done;
    side_e side;
    seq_t  seq;
  } channel_t;

  // Equality on the upper price bits and a compare on the block bits keep the
  // check shallow enough to share a cycle with the RAM read.
  function automatic logic in_window(base_t price, base_t window);
    logic [BASE_W-SUMMARY_W:0] price_high;
    logic [BASE_W-SUMMARY_W:0] base_high;
    block_index_t              price_block;
    block_index_t              base_block;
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
  book_t                                   query_book;
  summary_t     [     1:0]                 query_summary;
  logic         [     1:0]                 c1_add;
  logic         [     1:0]                 c1_beyond_add;
  logic                                    beyond_valid;
  logic signed  [     1:0]                 beyond_delta;
  logic                                    rb_beyond;
  logic                                    activate;
  book_t                                   activate_book;
  logic                                    complete;
  logic         [     1:0]                 side_done;
  logic         [     1:0]                 side_done_late;
  summary_t     [1:0][NUM_BOOKS-1:0]       side_summary;
  logic                                    next_valid;
  book_t                                   next_book;
  base_t        [NUM_BOOKS-1:0]            base;
  book_vec_t                               pending;
  enter_t       [NUM_BOOKS-1:0]            enter;
  base_t        [NUM_BOOKS-1:0]            enter_low;
  feed_t        [NUM_BOOKS-1:0]            book_feed;
  epoch_t       [NUM_BOOKS-1:0]            book_epoch;
  book_vec_t                               slide_end;
  logic                                    decided;
  logic                                    accepted;
  cmd_status_e                             decided_status;
  block_clear_t                            block_clear;
  tick_t                                   summary_tick;
  lop_t                                    c1_lop_r;

  logic                                    active_r;
  book_t                                   active_book_r;
  phase_e                                  phase_r;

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
      .i_activate     (activate),
      .i_activate_book(activate_book),
      .i_complete     (complete),
      .i_complete_book(active_book_r),
      .i_side_done    (side_done_late),
      .i_active       (active_r),
      .i_active_book  (active_book_r),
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
  logic      drop;  // the active slide ends in this cycle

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

  assign drop = active_r && slide_end[active_book_r];

  // NEWEST SEQUENCE PER FEED
  // A slot's ops on a side are all in once its second cycle starts, so a fold
  // in that cycle already carries the slot's sequence.
  logic                       meta_d1_valid_r;
  feed_t                      meta_d1_feed_r;
  seq_t                       meta_d1_seq_r;
  seq_t       [NUM_FEEDS-1:0] feed_seq_r;
  seq_t                       fold_seq;
  feed_t                      active_feed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_d1_valid_r <= 1'b0;
      feed_seq_r      <= '0;
    end else begin
      meta_d1_valid_r <= i_meta.valid && i_meta.seq_ok;
      if (meta_d1_valid_r) begin
        feed_seq_r[meta_d1_feed_r] <= meta_d1_seq_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    meta_d1_feed_r <= i_meta.feed;
    meta_d1_seq_r  <= i_meta.seq;
  end

  assign active_feed = book_feed[active_book_r];
  assign fold_seq = (meta_d1_valid_r && (meta_d1_feed_r == active_feed)) ? meta_d1_seq_r
                                                                        : feed_seq_r[active_feed];

  // C1 CLASSIFICATION
  // Ops are read in c0 and classified one cycle later, once the slot's own
  // slide decision and the base it sets are in the registers.
  typedef struct packed {
    logic valid;
    level_mode_e mode;
  } nev_t;

  frontier_t  [1:0] frontier;
  logic       [1:0] quiet;
  side_cls_t  [1:0] cls;
  nev_t       [1:0] c1_nev_r;
  level_t     [1:0] rebuild_level;
  side_cls_t        event_cls;
  logic             event_quiet;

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
    op_base      = base[c1_lop_r.book];
    price_blocks = c1_lop_r.price[PRICE_W-1:LEAF_W];
    in_win       = in_window(price_blocks, op_base);
    below        = price_blocks < op_base;
    above        = !in_win && !below;
    own_slide    = active_r && (active_book_r == c1_lop_r.book);
    rank         = price_blocks[SUMMARY_W-1:0] - enter[c1_lop_r.book].low;
    entering     = in_win && pending[c1_lop_r.book] && (rank < enter[c1_lop_r.book].blocks)
        && enter[c1_lop_r.book].build[c1_lop_r.side];

    event_cls             = '0;
    event_cls.qty_delta   = QSUM_W'(c1_lop_r.qty_delta);
    event_cls.count_delta = COUNT_W'(c1_lop_r.count_delta);
    event_quiet           = 1'b0;
    if (entering) begin
      if (own_slide && (phase_r == PHASE_BUILD)) begin
        event_quiet = c1_lop_r.walked;
      end else if (own_slide) begin
        event_quiet = beyond_front(c1_lop_r.side, frontier[c1_lop_r.side], rank,
                                   c1_lop_r.price[LEAF_W-1:0]);
        event_cls.valid = !event_quiet;
      end
      event_cls.valid = event_cls.valid || event_quiet;
      event_cls.mode  = event_quiet ? MODE_QUIET : MODE_NORMAL;
    end else begin
      event_cls.valid = in_win;
      event_cls.mode  = MODE_NORMAL;
    end
    event_cls.valid = event_cls.valid && c1_lop_r.valid;
    event_quiet     = event_quiet && c1_lop_r.valid;

    // Beyond the market edge: bids at or above the top, asks below the base
    counted = !pending[c1_lop_r.book] || (own_slide && ((phase_r != PHASE_BUILD) || c1_lop_r.walked));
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
  logic       walk_done;
  logic       drained;
  logic       arm;
  logic       start;

  assign activate = !active_r && next_valid && !slide_end[next_book];
  assign activate_book = next_book;
  assign walk_done = active_r && (phase_r == PHASE_BUILD) && i_walk_done.valid
      && (i_walk_done.book == active_book_r);
  assign drained = (phase_r == PHASE_DRAIN) && (rebuild_busy == '0) && (rb_add == '0);
  assign arm = activate;
  assign start = drained && !drop;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      rb_add[s] = i_rb_add.valid && !i_rb_add.beyond && active_r && (phase_r == PHASE_BUILD)
          && (i_rb_add.book == active_book_r) && (i_rb_add.side == side_e'(s))
          && enter[active_book_r].build[s] && !drop;
    end
  end

  assign rb_beyond = i_rb_add.valid && i_rb_add.beyond && active_r && (phase_r == PHASE_BUILD)
      && (i_rb_add.book == active_book_r) && !drop;

  // NON-EVENT OPS
  // A side's cycle is free when no event op enters it. Summary words go first,
  // then folds, and at most one of them a cycle, so one snapshot port does.
  typedef struct packed {
    logic  valid;
    book_t book;
    tick_t tick;
  } owed_t;

  logic     [     1:0] side_free;
  logic     [     1:0] pick;
  tick_t    [     1:0] pick_tick;
  logic     [     1:0] issue;
  logic     [     1:0] issue_en;
  logic     [     1:0] summary_go;
  owed_t    [     1:0] owed_r;
  logic                prefer_ask_r;
  logic                completion_go;
  logic                channel_busy;
  logic [CREDIT_W-1:0] credit_r;
  logic                have_credit;
  channel_t [NUM_STAGES-1:0] channel_r;
  side_rd_t [     1:0] rd;

  // Prices of the active book's window, so a fold carries its full price
  logic [BASE_W-SUMMARY_W-1:0] fold_high0_r;
  logic [BASE_W-SUMMARY_W-1:0] fold_high1_r;
  block_index_t                fold_base_index_r;

  always_ff @(posedge i_clk) begin
    fold_high0_r      <= base[active_book_r][BASE_W-1:SUMMARY_W];
    fold_high1_r      <= base[active_book_r][BASE_W-1:SUMMARY_W] + 1'b1;
    fold_base_index_r <= base[active_book_r][SUMMARY_W-1:0];
  end

  assign have_credit = (credit_r != '0);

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
    if ((summary_go == '0) && have_credit && !drop && (phase_r == PHASE_FOLD)) begin
      if (pick[SIDE_ASK] && side_free[SIDE_ASK] && (prefer_ask_r || !(pick[SIDE_BID]
          && side_free[SIDE_BID]))) begin
        issue_en[SIDE_ASK] = 1'b1;
      end else begin
        issue_en[SIDE_BID] = side_free[SIDE_BID];
      end
    end
  end

  always_comb begin
    channel_busy  = (summary_go != '0) || (issue != '0);
    completion_go = active_r && (phase_r == PHASE_COMPLETE) && have_credit && !drop
        && !channel_busy;
  end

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
        rd[s].book  = active_book_r;
        rd[s].price = {(pick_tick[s][TICK_W-1:LEAF_W] < fold_base_index_r) ? fold_high1_r
                                                                            : fold_high0_r,
                       pick_tick[s]};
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
        .i_partial_book (active_book_r),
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

  // PHASES
  logic [DONE_DELAY-1:0][1:0] done_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      active_book_r <= '0;
      phase_r       <= PHASE_IDLE;
    end else if (drop || complete) begin
      active_r <= 1'b0;
      phase_r  <= PHASE_IDLE;
    end else if (activate) begin
      active_r      <= 1'b1;
      active_book_r <= next_book;
      phase_r       <= PHASE_BUILD;
    end else begin
      case (phase_r)
        PHASE_BUILD: begin
          if (walk_done) begin
            phase_r <= PHASE_DRAIN;
          end
        end
        PHASE_DRAIN: begin
          if (drained) begin
            phase_r <= PHASE_FOLD;
          end
        end
        PHASE_FOLD: begin
          if (side_done == 2'b11) begin
            phase_r <= PHASE_COMPLETE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign complete = completion_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_delay_r <= '0;
    end else begin
      done_delay_r <= {done_delay_r[DONE_DELAY-2:0], side_done & {2{active_r && !arm}}};
    end
  end

  assign side_done_late = done_delay_r[DONE_DELAY-1] & side_done;

  // SLIDE REQUEST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slide_req <= '0;
    end else begin
      o_slide_req.valid    <= activate;
      o_slide_req.book     <= next_book;
      o_slide_req.epoch    <= book_epoch[next_book];
      o_slide_req.base     <= {base[next_book], LEAF_W'(0)};
      o_slide_req.enter_lo <= {enter_low[next_book], LEAF_W'(0)};
      o_slide_req.enter_hi <= {enter_low[next_book] + base_t'(enter[next_book].blocks), LEAF_W'(0)};
      o_slide_req.build    <= enter[next_book].build;
    end
  end

  // SNAPSHOT CHANNEL AND CREDITS
  // A dropped slide takes its snapshots still in the pipeline with it and
  // gives their credits back. The one leaving in the drop cycle still goes,
  // and so does a completion record, which belongs to the slide before.
  logic [CREDIT_W-1:0] killed;
  channel_t            channel_in;

  always_comb begin
    channel_in       = '0;
    channel_in.valid = (issue != '0) || completion_go;
    channel_in.done  = completion_go;
    channel_in.side  = issue[SIDE_ASK] ? SIDE_ASK : SIDE_BID;
    channel_in.seq   = fold_seq;
    killed           = '0;
    if (drop) begin
      for (int i = 0; i < NUM_STAGES - 1; i++) begin
        killed = killed + CREDIT_W'(channel_r[i].valid && !channel_r[i].done);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_r <= '0;
      credit_r  <= CREDIT_W'(FOLD_CREDITS);
    end else begin
      channel_r <= {channel_r[NUM_STAGES-2:0], channel_in};
      if (drop) begin
        for (int i = 0; i < NUM_STAGES - 1; i++) begin
          channel_r[i+1].valid <= channel_r[i].valid && channel_r[i].done;
        end
      end
      credit_r <= credit_r + CREDIT_W'(i_fold_credit) + killed - CREDIT_W'(channel_in.valid);
    end
  end

  // Book, feed and base stay fixed while a slide has records in the channel
  book_t    snap_book_r;
  feed_t    snap_feed_r;
  price_t   snap_base_r;
  /* verilator lint_off UNUSEDSIGNAL */
  lvl_upd_t snap_fold;  // book and side come from the channel
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (channel_in.valid) begin
      snap_book_r <= active_book_r;
      snap_feed_r <= active_feed;
      snap_base_r <= {base[active_book_r], LEAF_W'(0)};
    end
  end

  assign snap_fold = fold_upd[channel_r[NUM_STAGES-1].side];

  always_comb begin
    o_snap       = '0;
    o_snap.valid = channel_r[NUM_STAGES-1].valid;
    o_snap.done  = channel_r[NUM_STAGES-1].done;
    o_snap.book  = snap_book_r;
    o_snap.feed  = snap_feed_r;
    o_snap.seq   = channel_r[NUM_STAGES-1].seq;
    if (channel_r[NUM_STAGES-1].done) begin
      o_snap.price = snap_base_r;
    end else begin
      o_snap.side  = channel_r[NUM_STAGES-1].side;
      o_snap.price = snap_fold.price;
      o_snap.qty   = snap_fold.qty;
      o_snap.count = snap_fold.count;
    end
  end

  // GUARD
  // A side with folds left that saw no free cycle for the set number of slots
  // asks ingress for one empty slot.
  logic [1:0]                  free_seen_r;
  logic [1:0][GUARD_CNT_W-1:0] busy_slots_r;
  logic [GUARD_CNT_W-1:0]      guard_limit;
  logic                        hold;

  assign guard_limit = (i_guard_slots == '0) ? GUARD_CNT_W'(1 << GUARD_W) : GUARD_CNT_W'(i_guard_slots);

  always_comb begin
    hold = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (i_meta.valid && !free_seen_r[s] && folding[s] && (busy_slots_r[s] + 1'b1 >= guard_limit)) begin
        hold = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_seen_r  <= '1;
      busy_slots_r <= '0;
      o_slot_hold  <= 1'b0;
    end else begin
      o_slot_hold <= hold;
      for (int s = 0; s < 2; s++) begin
        if (i_meta.valid) begin
          free_seen_r[s] <= side_free[s];
          if (free_seen_r[s] || !folding[s] || hold) begin
            busy_slots_r[s] <= '0;
          end else begin
            busy_slots_r[s] <= busy_slots_r[s] + 1'b1;
          end
        end else if (side_free[s]) begin
          free_seen_r[s] <= 1'b1;
        end
      end
    end
  end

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
  a_snap_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snap.valid && !o_snap.done |-> snap_fold.valid)
  else $error("qlb_ladder: snapshot without its fold");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(FOLD_CREDITS))
  else $error("qlb_ladder: more fold credits than FOLD_CREDITS");
  a_walk_done_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_done.valid |-> active_r && (phase_r == PHASE_BUILD) && (i_walk_done.book == active_book_r))
  else $error("qlb_ladder: walk done for a book that is not being built");
  a_rb_add_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rb_add.valid && active_r && (phase_r != PHASE_BUILD) |-> i_rb_add.book != active_book_r)
  else $error("qlb_ladder: rebuild add after the walk finished");
`endif

endmodule
