// Window-slide testbench of qlb_ladder against an order-level model of the books.
module tb_qlb_ladder_slide;
  import qlb_pkg::*;

  localparam int LATENCY = 3;  // op to level update, and fold to snapshot
  localparam longint PRICE_SPAN = 64'h0000_0001_0000_0000;
  localparam int WALK_STEPS = (HALF_SETS > 16) ? HALF_SETS + 1 : 16;  // sets, then the CAM
  localparam int MAX_REPORTS = 40;
  localparam int FLAG_DELAY = 4;  // op to the window flags that include it
  localparam int FLAG_SETTLE = 8;
  localparam int HISTORY = 8;  // cycles of level changes kept for rewinding
  localparam int START_LIMIT = 16;  // cycles a queued slide may wait with none active
  localparam longint QTY_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam int TABLE_ORDERS = 2 * HALF_SETS * NUM_WAYS + CAM_DEPTH;  // sets and CAM full
`ifdef QLB_SMALL
  localparam int RANDOM_ROUNDS = 6;
`else
  localparam int RANDOM_ROUNDS = 2;  // the full size spends its time on the budget case
`endif

  // DUT
  logic                      clk;
  logic                      rst_n;
  slot_meta_t                meta;
  lop_t                      lop;
  rb_add_t                   rb_add;
  walk_done_t                walk_done;
  logic                      fold_credit;
  logic       [ GUARD_W-1:0] guard_slots;
  slot_meta_t                out_meta;
  lvl_upd_t                  out_upd;
  occ_upd_t                  out_occ;
  cnt_evt_t                  out_cnt;
  occ_upd_t                  out_slide_occ;
  slide_req_t                out_slide_req;
  snap_t                     out_snap;
  logic [1:0][NUM_BOOKS-1:0] out_window;
  logic                      out_slot_hold;
  cmd_done_t                 out_cmd_done;
  book_vec_t                 out_pending;

  qlb_ladder u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_meta          (meta),
      .i_lop           (lop),
      .o_meta          (out_meta),
      .o_upd           (out_upd),
      .o_occ           (out_occ),
      .o_cnt           (out_cnt),
      .o_slide_occ     (out_slide_occ),
      .o_slide_req     (out_slide_req),
      .i_rb_add        (rb_add),
      .i_walk_done     (walk_done),
      .o_snap          (out_snap),
      .i_fold_credit   (fold_credit),
      .o_window        (out_window),
      .o_slot_hold     (out_slot_hold),
      .i_guard_slots   (guard_slots),
      .o_slide_cmd_done(out_cmd_done),
      .o_slide_pending (out_pending)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REPORTING
  int cycle;
  int passed;
  int failed;
  int reports;

  int trace_from;  // cycle from which the testbench prints its slide events
  bit wrong_fold;  // the walk drops a level's rebuild, which the fold check must catch

  function automatic void note(string text);
    if ((trace_from >= 0) && (cycle >= trace_from)) begin
      $display("%0d: %s", cycle, text);
    end
  endfunction

  function automatic void fail(string text);
    failed++;
    if (reports < MAX_REPORTS) begin
      $display("FAIL cycle %0d: %s", cycle, text);
      reports++;
    end
  endfunction

  // A check's message is formatted only when it fails. As a function argument it
  // was formatted for every passing check too, which took most of the run.
  `define CHECK(good, text) if (good) passed++; else fail(text)

  // RANDOM HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic longint pick(longint low, longint high);
    if (high <= low) begin
      return low;
    end
    return low + longint'({$urandom, $urandom} & 64'h7FFF_FFFF_FFFF_FFFF) % (high - low + 1);
  endfunction

  // ORDER MODEL
  typedef struct {
    int     book;
    int     side;
    longint price;
    longint qty;
  } order_t;

  order_t orders    [longint];
  int     id_index  [longint];
  longint book_ids  [NUM_BOOKS][$];
  longint next_id;
  bit     step_ids  [WALK_STEPS][longint];  // orders of each walk index
  longint agg_qty   [longint];
  int     agg_count [longint];

  function automatic longint level_key(int book, int side, longint price);
    return (longint'(book * 2 + side) * PRICE_SPAN) + price;
  endfunction

  function automatic int walk_step_of(longint id);
    return int'(id % WALK_STEPS);
  endfunction

  // WINDOW AND SLIDE MODEL
  typedef enum {
    SLIDE_NONE,
    SLIDE_QUEUED,
    SLIDE_BUILD,
    SLIDE_AFTER   // walk done, folds under way
  } slide_phase_e;

  typedef struct {
    slide_phase_e phase;
    longint       new_base;
    longint       enter_lo;
    longint       enter_hi;
    bit           up;
    bit [1:0]     build;
    int           feed;
    int           epoch;
    int           accept_cycle;
    int           order;
    int           walk_done_cycle;
    longint       last_snap_price[2];
    bit           any_snap[2];
    int           folds;
  } slide_t;

  longint base           [NUM_BOOKS];
  int     epoch          [NUM_BOOKS];
  int     feed_of        [NUM_BOOKS];
  int     window_change  [NUM_BOOKS];  // last cycle the window or contents were reset
  slide_t slide          [NUM_BOOKS];
  int     win_count      [NUM_BOOKS][2][NUM_TICKS];  // orders at the window price of a tick
  int     live_time      [NUM_BOOKS][2][NUM_TICKS];  // entering level live from, -1 quiet
  bit     touched        [NUM_BOOKS][2][NUM_TICKS];
  bit     snapped        [NUM_BOOKS][2][NUM_TICKS];
  int     live_occ       [NUM_BOOKS][2][SUMMARY_BITS];  // live occupied levels per block
  int     accept_order;

  function automatic int tick_of(longint price);
    return int'(price % NUM_TICKS);
  endfunction

  function automatic longint window_price(int book, int tick);
    return base[book] + longint'((tick - tick_of(base[book]) + NUM_TICKS) % NUM_TICKS);
  endfunction

  function automatic bit in_window(int book, longint price);
    return (price >= base[book]) && (price < base[book] + NUM_TICKS);
  endfunction

  function automatic bit entering(int book, int side, longint price);
    return (slide[book].phase != SLIDE_NONE) && slide[book].build[side]
        && (price >= slide[book].enter_lo) && (price < slide[book].enter_hi);
  endfunction

  function automatic bit quiet_tick(int book, int side, int tick);
    return entering(book, side, window_price(book, tick)) && (live_time[book][side][tick] < 0);
  endfunction

  function automatic bit live_occupied(int book, int side, int tick);
    return (win_count[book][side][tick] > 0) && !quiet_tick(book, side, tick);
  endfunction

  function automatic void recount_book(int book);
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < NUM_TICKS; t++) begin
        longint price;
        longint key;
        price = window_price(book, t);
        key = level_key(book, s, price);
        win_count[book][s][t] = agg_count.exists(key) ? agg_count[key] : 0;
      end
      for (int k = 0; k < SUMMARY_BITS; k++) begin
        live_occ[book][s][k] = 0;
        for (int i = 0; i < LEAF_BITS; i++) begin
          live_occ[book][s][k] += int'(live_occupied(book, s, k * LEAF_BITS + i));
        end
      end
    end
  endfunction

  function automatic void reset_marks(int book);
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < NUM_TICKS; t++) begin
        live_time[book][s][t] = -1;
        touched[book][s][t]   = 1'b0;
        snapped[book][s][t]   = 1'b0;
      end
    end
  endfunction

  // Entering level turns live
  function automatic void make_live(int book, int side, int tick, int from);
    bit was_live;
    was_live = live_occupied(book, side, tick);
    live_time[book][side][tick] = from;
    if (!was_live && live_occupied(book, side, tick)) begin
      live_occ[book][side][tick/LEAF_BITS]++;
    end
  endfunction

  // LEVEL CHANGES, KEPT FOR REWINDING TO AN EARLIER CYCLE
  typedef struct {
    int     cycle;
    int     book;
    int     side;
    longint price;
    longint qty;
    int     count;
  } change_t;

  change_t changes[$];

  function automatic void level_change(int book, int side, longint price, longint qty, int count);
    longint  key;
    change_t entry;
    bit      was_live;
    int      tick;
    key = level_key(book, side, price);
    if (!agg_qty.exists(key)) begin
      agg_qty[key]   = 0;
      agg_count[key] = 0;
    end
    tick = tick_of(price);
    if (in_window(book, price)) begin
      was_live = live_occupied(book, side, tick);
    end
    agg_qty[key] += qty;
    agg_count[key] += count;
    if (in_window(book, price)) begin
      win_count[book][side][tick] = agg_count[key];
      live_occ[book][side][tick/LEAF_BITS] += int'(live_occupied(book, side, tick)) - int'(was_live);
    end
    if ((agg_count[key] == 0) && (agg_qty[key] == 0)) begin
      agg_qty.delete(key);
      agg_count.delete(key);
    end
    entry = '{cycle: cycle, book: book, side: side, price: price, qty: qty, count: count};
    changes.push_back(entry);
    forget_changes();
  endfunction

  // Changes older than HISTORY cycles are never rewound. Dropping them every
  // cycle keeps each lookup short after a burst, such as a full level's adds.
  function automatic void forget_changes();
    while ((changes.size() > 0) && (changes[0].cycle < cycle - HISTORY)) begin
      void'(changes.pop_front());
    end
  endfunction

  function automatic void rewind_check(int when);
    if (when < cycle - HISTORY) begin
      fail($sformatf("level rewound to cycle %0d, past the %0d cycles kept", when, HISTORY));
    end
  endfunction

  function automatic void level_at(int book, int side, longint price, int when, output longint qty,
                                   output int count);
    longint key;
    rewind_check(when);
    key   = level_key(book, side, price);
    qty   = agg_qty.exists(key) ? agg_qty[key] : 0;
    count = agg_count.exists(key) ? agg_count[key] : 0;
    foreach (changes[i]) begin
      if ((changes[i].cycle > when) && (changes[i].book == book) && (changes[i].side == side)
          && (changes[i].price == price)) begin
        qty -= changes[i].qty;
        count -= changes[i].count;
      end
    end
  endfunction

  function automatic bit occupied_at(int book, int side, int tick, int when);
    longint qty;
    int     count;
    if (quiet_tick(book, side, tick)) begin
      return 1'b0;
    end
    level_at(book, side, window_price(book, tick), when, qty, count);
    return count > 0;
  endfunction

  function automatic bit block_changed(int book, int side, int block, int when);
    rewind_check(when);
    foreach (changes[i]) begin
      if ((changes[i].cycle > when) && (changes[i].book == book) && (changes[i].side == side)
          && in_window(book, changes[i].price) && (tick_of(changes[i].price) / LEAF_BITS == block)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Occupancy words as the ladder must publish them after its op of cycle when
  function automatic void expected_occ(int book, int side, int block, int when,
                                       output logic [LEAF_BITS-1:0] leaf,
                                       output logic [SUMMARY_BITS-1:0] summary);
    for (int i = 0; i < LEAF_BITS; i++) begin
      leaf[i] = occupied_at(book, side, block * LEAF_BITS + i, when);
    end
    for (int k = 0; k < SUMMARY_BITS; k++) begin
      if (block_changed(book, side, k, when)) begin
        summary[k] = 1'b0;
        for (int i = 0; i < LEAF_BITS; i++) begin
          summary[k] = summary[k] | occupied_at(book, side, k * LEAF_BITS + i, when);
        end
      end else begin
        summary[k] = (live_occ[book][side][k] > 0);
      end
    end
  endfunction

  // FEED SEQUENCES
  // A fold carries the newest accepted sequence of slots that started before it
  typedef struct {
    int   cycle;
    seq_t seq;
  } seq_entry_t;

  seq_t       feed_seq [NUM_FEEDS];
  seq_entry_t feed_hist[NUM_FEEDS][$];

  function automatic seq_t sequence_before(int feed, int when);
    seq_t result;
    result = '0;
    foreach (feed_hist[feed][i]) begin
      if (feed_hist[feed][i].cycle < when) begin
        result = feed_hist[feed][i].seq;
      end
    end
    return result;
  endfunction

  // EXPECTED OUTPUTS
  typedef enum {
    EXPECT_UPDATE,
    EXPECT_NONE,
    EXPECT_EITHER  // entering level after the walk, quiet or already past the frontier
  } expect_e;

  typedef struct {
    int      due;
    int      issued;
    expect_e kind;
    int      book;
    int      side;
    longint  price;
    longint  qty;
    int      count;
  } exp_op_t;

  typedef struct {
    int         due;
    slot_meta_t meta;
  } exp_meta_t;

  typedef struct {
    int          due;
    int          book;
    tag_t        tag;
    cmd_status_e status;
  } exp_cmd_t;

  exp_op_t   exp_ops  [$];
  exp_meta_t exp_metas[$];
  exp_cmd_t  exp_cmds [$];

  // STATISTICS
  int stat_slides;
  int stat_accepted;
  int stat_refused   [cmd_status_e];
  int stat_completed;
  int stat_ended_build;
  int stat_ended_fold;
  int stat_folds;
  int stat_max_folds;
  int stat_max_cycles;
  int stat_holds;
  int stat_quiet_ops;
  int stat_either_live;
  int stat_either_quiet;
  int stat_both_folding;
  int stat_window_checks;
  int stat_occ_checks;
  int stat_c1_decisions;
  int stat_drop_adds;  // a clear ends the build in the cycle of one of its rebuild adds
  int stat_drop_beyond;
  int last_fold_cycle  [2];
  int budget_walk_cycles;
  int budget_cycles;

  // SLIDE DECISION MODEL
  function automatic cmd_status_e decide(int book, int shift, output bit [1:0] build);
    longint new_base;
    bit     bid_any;
    bit     ask_any;
    bit     bid_left;  // a bid stays in the new window
    bit     ask_left;
    bit     bid_gone;  // a bid leaves the window
    bit     ask_gone;
    int     beyond_bid;
    int     beyond_ask;
    new_base = base[book] + longint'(shift);
    build = 2'b11;
    if ((shift == 0) || (shift % LEAF_BITS != 0) || (shift >= NUM_TICKS) || (shift <= -NUM_TICKS)
        || (new_base < 0) || (new_base + NUM_TICKS > PRICE_SPAN)) begin
      return CMD_ST_SLIDE_ARG;
    end
    if ((slide[book].phase != SLIDE_NONE) && !completed_early(book)) begin
      return CMD_ST_SLIDE_BUSY;
    end
    bid_any = 0;
    ask_any = 0;
    bid_left = 0;
    ask_left = 0;
    bid_gone = 0;
    ask_gone = 0;
    for (int t = 0; t < NUM_TICKS; t++) begin
      longint price;
      bit     leaving;
      price = window_price(book, t);
      leaving = (price < new_base) || (price >= new_base + NUM_TICKS);
      if (win_count[book][SIDE_BID][t] > 0) begin
        bid_any = 1;
        bid_left |= !leaving;
        bid_gone |= leaving;
      end
      if (win_count[book][SIDE_ASK][t] > 0) begin
        ask_any = 1;
        ask_left |= !leaving;
        ask_gone |= leaving;
      end
    end
    if (shift > 0) begin
      if (ask_gone || (bid_any && !bid_left)) begin
        return CMD_ST_SLIDE_BEST;
      end
    end else begin
      if (bid_gone || (ask_any && !ask_left)) begin
        return CMD_ST_SLIDE_BEST;
      end
    end
    beyond_bid = 0;
    beyond_ask = 0;
    foreach (book_ids[book][i]) begin
      order_t order;
      order = orders[book_ids[book][i]];
      if ((order.side == SIDE_BID) && (order.price >= base[book] + NUM_TICKS)) begin
        beyond_bid++;
      end
      if ((order.side == SIDE_ASK) && (order.price < base[book])) begin
        beyond_ask++;
      end
    end
    if (shift > 0) begin
      build[SIDE_BID] = (beyond_bid != 0);
    end else begin
      build[SIDE_ASK] = (beyond_ask != 0);
    end
    return CMD_ST_OK;
  endfunction

  function automatic void empty_book(int book);
    note($sformatf("book %0d emptied in phase %0d", book, slide[book].phase));
    void'(completed_early(book));
    if (slide[book].phase == SLIDE_BUILD) begin
      stat_ended_build++;
      if (rb_add.valid && (int'(rb_add.book) == book)) begin
        if (rb_add.beyond) begin
          stat_drop_beyond++;
        end else begin
          stat_drop_adds++;
        end
      end
    end else if (slide[book].phase == SLIDE_AFTER) begin
      stat_ended_fold++;
    end
    if ((slide[book].phase == SLIDE_BUILD) || (slide[book].phase == SLIDE_AFTER)) begin
      walk_abort(book);
    end
    slide[book].phase = SLIDE_NONE;
    while (book_ids[book].size() > 0) begin
      longint id;
      longint key;
      id  = book_ids[book][0];
      key = level_key(book, orders[id].side, orders[id].price);
      agg_qty[key] -= orders[id].qty;
      agg_count[key]--;
      if (agg_count[key] == 0) begin
        agg_qty.delete(key);
        agg_count.delete(key);
      end
      remove_order(id);
    end
    epoch[book]++;
    window_change[book] = cycle;
    reset_marks(book);
    recount_book(book);
  endfunction

  function automatic void accept_slide(int book, int shift, bit [1:0] build, int feed, int ep);
    longint old_base;
    old_base = base[book];
    base[book] = old_base + longint'(shift);
    slide[book].phase = SLIDE_QUEUED;
    slide[book].new_base = base[book];
    slide[book].up = (shift > 0);
    slide[book].enter_lo = (shift > 0) ? old_base + NUM_TICKS : base[book];
    slide[book].enter_hi = (shift > 0) ? base[book] + NUM_TICKS : old_base;
    slide[book].build = build;
    slide[book].feed = feed;
    slide[book].epoch = ep;
    slide[book].accept_cycle = cycle;
    slide[book].order = accept_order++;
    slide[book].walk_done_cycle = -1;
    slide[book].any_snap = '{0, 0};
    slide[book].folds = 0;
    window_change[book] = cycle;
    reset_marks(book);
    recount_book(book);
  endfunction

  // ORDERS
  function automatic void insert_order(longint id, int book, int side, longint price, longint qty);
    orders[id] = '{book: book, side: side, price: price, qty: qty};
    step_ids[walk_step_of(id)][id] = 1'b1;
    id_index[id] = book_ids[book].size();
    book_ids[book].push_back(id);
  endfunction

  function automatic void remove_order(longint id);
    int     book;
    int     index;
    longint last;
    book  = orders[id].book;
    index = id_index[id];
    last  = book_ids[book][book_ids[book].size()-1];
    book_ids[book][index] = last;
    id_index[last] = index;
    void'(book_ids[book].pop_back());
    id_index.delete(id);
    orders.delete(id);
    step_ids[walk_step_of(id)].delete(id);
  endfunction

  // WALK AND ORDER-TABLE EMULATION
  bit        walk_active;
  int        walk_book;
  int        walk_pos;
  int        walk_next;
  rb_add_t   walk_adds[$];
  longint    walk_base;
  bit        walk_done_owed;
  longint    lost_price;  // ask price whose rebuild adds the walk drops, -1 for none

  function automatic bit walked(int book, longint id);
    return walk_active && (walk_book == book) && (walk_step_of(id) < walk_pos);
  endfunction

  function automatic void walk_abort(int book);
    if (walk_active && (walk_book == book)) begin
      walk_active = 0;
      walk_adds.delete();
      walk_done_owed = 0;
    end
  endfunction

  function automatic void walk_start(slide_req_t req);
    walk_active    = 1;
    walk_book      = int'(req.book);
    walk_pos       = 0;
    walk_next      = cycle + 2;
    walk_base      = longint'(req.base);
    walk_done_owed = 0;
  endfunction

  // One walk index every two cycles, its live orders queued at one add a cycle
  function automatic void walk_cycle();
    rb_add = '0;
    walk_done = '0;
    if (!walk_active) begin
      return;
    end
    if ((walk_pos < WALK_STEPS) && (cycle >= walk_next)) begin
      foreach (step_ids[walk_pos][id]) begin
        order_t  order;
        rb_add_t entry;
        order = orders[id];
        if (order.book != walk_book) begin
          continue;
        end
        entry = '0;
        entry.valid = 1'b1;
        entry.book  = book_t'(walk_book);
        entry.side  = side_e'(order.side);
        entry.price = price_t'(order.price);
        entry.qty   = qty_t'(order.qty);
        if ((order.price >= slide[walk_book].enter_lo) && (order.price < slide[walk_book].enter_hi)
            && slide[walk_book].build[order.side]
            && !((order.side == SIDE_ASK) && (order.price == lost_price))) begin
          walk_adds.push_back(entry);
        end
        if (((order.side == SIDE_BID) && (order.price >= walk_base + NUM_TICKS))
            || ((order.side == SIDE_ASK) && (order.price < walk_base))) begin
          entry.beyond = 1'b1;
          walk_adds.push_back(entry);
        end
      end
      walk_pos++;
      walk_next = cycle + 2;
    end
    if (walk_adds.size() > 0) begin
      rb_add = walk_adds.pop_front();
      if (!rb_add.beyond) begin
        touched[walk_book][rb_add.side][tick_of(longint'(rb_add.price))] = 1'b1;
      end
      walk_done_owed = 1;
    end else if (walk_pos == WALK_STEPS) begin
      note($sformatf("walk done book %0d", walk_book));
      walk_done.valid = 1'b1;
      walk_done.book  = book_t'(walk_book);
      walk_active = 0;
      slide[walk_book].phase = SLIDE_AFTER;
      slide[walk_book].walk_done_cycle = cycle;
      budget_walk_cycles = cycle - slide[walk_book].accept_cycle;
    end
  endfunction

  // FOLD CREDITS, RETURNED AS BEST WOULD
  int credit_due[$];
  int credits_out;
  bit withhold;

  function automatic void credit_cycle();
    fold_credit = 1'b0;
    if (!withhold && (credit_due.size() > 0) && (credit_due[0] <= cycle)) begin
      void'(credit_due.pop_front());
      fold_credit = 1'b1;
      credits_out--;
    end
  endfunction

  // TRAFFIC SETTINGS
  typedef struct {
    int books;  // books in use
    int idle;  // percent of slots followed by an idle cycle
    int add;  // event mix in percent, the rest deletes and executes
    int modify;
    int move;  // percent of modifies that move the price
    int clear;
    int slide;
    int bad_slide;  // percent of slides with a bad argument
    int instr;
    int beyond;  // percent of adds beyond the window edge
    int one_side;  // every event on the bid side with price-moving modifies
    int target;  // book that the one-sided stream uses
    int slide_event;  // percent of directed slides whose slot also carries an event
  } traffic_t;

  traffic_t traffic;
  int       slot_book;
  bit       in_slot;
  lop_t     second_op;
  bit       second_walked;
  int       idle_owed;
  int       hold_owed;
  int       slot_start;
  int       last_slot_start;
  int       busy_slots[2];
  bit       free_seen[2];
  int       guard_limit;

  function automatic longint pick_price(int book, int side);
    int pick;
    pick = $urandom_range(0, 99);
    if ((pick < traffic.beyond) && (base[book] >= NUM_TICKS)
        && (base[book] + 2 * NUM_TICKS <= PRICE_SPAN)) begin
      // Beyond the window on either edge, often inside a possible entering range
      if (chance(50)) begin
        return base[book] + NUM_TICKS + longint'($urandom_range(0, NUM_TICKS - 1));
      end
      return base[book] - 1 - longint'($urandom_range(0, NUM_TICKS - 1));
    end
    if (side == SIDE_BID) begin
      return base[book] + longint'($urandom_range(0, (NUM_TICKS * 5) / 8));
    end
    return base[book] + longint'($urandom_range((NUM_TICKS * 3) / 8, NUM_TICKS - 1));
  endfunction

  function automatic longint pick_qty();
    if (chance(80)) begin
      return pick(1, 1000);
    end
    return pick(1, 64'h0000_0000_FFFF_FFFF);
  endfunction

  function automatic lop_t make_lop(int book, int side, longint price, longint qty, int count,
                                    bit is_walked);
    lop_t op;
    op             = '0;
    op.valid       = 1'b1;
    op.book        = book_t'(book);
    op.side        = side_e'(side);
    op.price       = price_t'(price);
    op.qty_delta   = (QTY_W + 1)'(qty);
    op.count_delta = 2'(count);
    op.walked      = is_walked;
    return op;
  endfunction

  // Expected update of one op, classified as the ladder must at the op's cycle
  function automatic void expect_op(lop_t op);
    exp_op_t expect_entry;
    int      book;
    int      side;
    longint  price;
    int      tick;
    book  = int'(op.book);
    side  = int'(op.side);
    price = longint'(op.price);
    tick  = tick_of(price);
    level_change(book, side, price, longint'(op.qty_delta), int'(op.count_delta));
    expect_entry.due    = cycle + LATENCY;
    expect_entry.issued = cycle;
    expect_entry.book   = book;
    expect_entry.side   = side;
    expect_entry.price  = price;
    expect_entry.qty    = agg_qty.exists(level_key(book, side, price)) ? agg_qty[level_key(book, side, price)] : 0;
    expect_entry.count  = agg_count.exists(level_key(book, side, price)) ? agg_count[level_key(book, side, price)] : 0;
    if (!in_window(book, price)) begin
      expect_entry.kind = EXPECT_NONE;
    end else if (entering(book, side, price)) begin
      case (slide[book].phase)
        SLIDE_BUILD: begin
          expect_entry.kind = EXPECT_NONE;
          if (op.walked) begin
            touched[book][side][tick] = 1'b1;
            stat_quiet_ops++;
          end
        end
        SLIDE_AFTER: begin
          expect_entry.kind = (live_time[book][side][tick] >= 0) ? EXPECT_UPDATE : EXPECT_EITHER;
        end
        default: expect_entry.kind = EXPECT_NONE;
      endcase
    end else begin
      expect_entry.kind = EXPECT_UPDATE;
    end
    exp_ops.push_back(expect_entry);
  endfunction

  // Book event of a slot: ops of cycle A now, the add of a move in cycle B
  function automatic void make_event(int book);
    int     pick_kind;
    longint id;
    order_t order;
    bit     is_walked;
    lop      = '0;
    second_op = '0;
    pick_kind = $urandom_range(0, 99);
    if (traffic.one_side && (book_ids[book].size() > 0)) begin
      pick_kind = traffic.add;  // a modify
    end
    if ((book_ids[book].size() == 0) || (pick_kind < traffic.add)) begin
      int     side;
      longint price;
      longint qty;
      side  = traffic.one_side ? SIDE_BID : int'($urandom_range(0, 1));
      price = pick_price(book, side);
      if ((price < 0) || (price >= PRICE_SPAN)) begin
        return;
      end
      qty = pick_qty();
      id  = next_id++;
      insert_order(id, book, side, price, qty);
      lop = make_lop(book, side, price, qty, 1, walked(book, id));
      expect_op(lop);
      return;
    end
    id = book_ids[book][$urandom_range(0, book_ids[book].size() - 1)];
    if (traffic.one_side) begin
      int tries;
      tries = 0;
      while ((orders[id].side != SIDE_BID) && (tries < 8)) begin
        id = book_ids[book][$urandom_range(0, book_ids[book].size() - 1)];
        tries++;
      end
    end
    order = orders[id];
    is_walked = walked(book, id);
    if (pick_kind < traffic.add + traffic.modify) begin
      longint new_qty;
      new_qty = pick_qty();
      if (traffic.one_side || chance(traffic.move)) begin
        longint new_price;
        new_price = pick_price(book, order.side);
        if ((new_price < 0) || (new_price >= PRICE_SPAN) || (new_price == order.price)) begin
          new_price = (order.price == 0) ? 1 : order.price - 1;
        end
        lop = make_lop(book, order.side, order.price, -order.qty, -1, is_walked);
        expect_op(lop);
        second_op = make_lop(book, order.side, new_price, new_qty, 1, is_walked);
        orders[id].price = new_price;
      end else begin
        lop = make_lop(book, order.side, order.price, new_qty - order.qty, 0, is_walked);
        expect_op(lop);
      end
      orders[id].qty = new_qty;
    end else if (chance(50) || (order.qty == 1)) begin
      lop = make_lop(book, order.side, order.price, -order.qty, -1, is_walked);
      expect_op(lop);
      remove_order(id);
    end else begin
      longint cut;
      cut = pick(1, order.qty - 1);
      lop = make_lop(book, order.side, order.price, -cut, 0, is_walked);
      expect_op(lop);
      orders[id].qty -= cut;
    end
  endfunction

  function automatic int random_shift();
    int blocks;
    blocks = $urandom_range(1, SUMMARY_BITS - 1);
    if (chance(traffic.bad_slide)) begin
      case ($urandom_range(0, 3))
        0: return 0;
        1: return LEAF_BITS / 2 + 1;
        2: return NUM_TICKS;
        default: return -NUM_TICKS;
      endcase
    end
    return chance(50) ? blocks * LEAF_BITS : -blocks * LEAF_BITS;
  endfunction

  // Book command riding in the slot: slide, or an instrument add or removal
  function automatic void make_command(int feed, int shift_chosen, bit chosen);
    int          book;
    int          shift;
    cmd_status_e status;
    bit [1:0]    build;
    exp_cmd_t    expect_cmd;
    book = feed;
    if ((NUM_BOOKS > NUM_FEEDS) && chance(50)) begin
      book = feed + NUM_FEEDS;
    end
    if (chosen) begin
      book = command_book_request;
    end
    if (book >= NUM_BOOKS) begin
      return;
    end
    meta.bcmd       = '0;
    meta.bcmd.valid = 1'b1;
    meta.bcmd.ok    = 1'b1;
    meta.bcmd.book  = book_t'(book);
    meta.bcmd.tag   = tag_t'($urandom);
    meta.bcmd.epoch = epoch_t'(epoch[book]);
    if (!chosen && chance(traffic.instr)) begin
      meta.bcmd.kind = chance(50) ? BCMD_ADD_INSTR : BCMD_REMOVE_INSTR;
      meta.bcmd.base = price_t'(longint'($urandom_range(NUM_TICKS, 4 * NUM_TICKS)) & ~longint'(LEAF_BITS - 1));
      empty_book(book);
      if (meta.bcmd.kind == BCMD_ADD_INSTR) begin
        base[book] = longint'(meta.bcmd.base);
        window_change[book] = cycle;
        recount_book(book);
      end
      return;
    end
    meta.bcmd.kind  = BCMD_SLIDE;
    shift = chosen ? shift_chosen : random_shift();
    meta.bcmd.shift = SHIFT_W'(shift);
    shift = int'($signed(meta.bcmd.shift));
    if (!chosen && chance(3)) begin
      // Refused by ingress, passed through untouched
      meta.bcmd.ok = 1'b0;
      meta.bcmd.status = CMD_ST_UNBOUND;
      return;
    end
    stat_slides++;
    status = decide(book, shift, build);
    note($sformatf("slide book %0d shift %0d status %0d build %b", book, shift, status, build));
    stat_refused[status]++;
    expect_cmd.due    = cycle + 1;
    expect_cmd.book   = book;
    expect_cmd.tag    = meta.bcmd.tag;
    expect_cmd.status = status;
    exp_cmds.push_back(expect_cmd);
    if (u_dut.c1_lop_r.valid && (int'(u_dut.c1_lop_r.book) == book)) begin
      stat_c1_decisions++;
    end
    if (status == CMD_ST_OK) begin
      stat_accepted++;
      accept_slide(book, shift, build, int'(meta.feed), epoch[book]);
    end
  endfunction

  int command_book_request;

  function automatic void start_slot();
    exp_meta_t expect_meta;
    int        feed;
    slot_book  = $urandom_range(0, traffic.books - 1);
    if (traffic.one_side) begin
      slot_book = traffic.target;
    end
    feed       = feed_of[slot_book];
    meta       = '0;
    meta.valid = 1'b1;
    meta.feed  = feed_t'(feed);
    meta.seq_ok = chance(97);
    meta.book  = book_t'(slot_book);
    lop        = '0;
    second_op  = '0;
    if (meta.seq_ok) begin
      feed_seq[feed]++;
      meta.seq = feed_seq[feed];
      feed_hist[feed].push_back('{cycle: cycle, seq: meta.seq});
      if (feed_hist[feed].size() > 8) begin
        void'(feed_hist[feed].pop_front());
      end
      if (!traffic.one_side && chance(traffic.slide)) begin
        make_command(feed, 0, 1'b0);
      end
      if (!traffic.one_side && chance(traffic.clear)) begin
        meta.clear = 1'b1;
        empty_book(slot_book);
      end else if (chance(97)) begin
        meta.beat = 1'b1;
        make_event(slot_book);
      end
    end else begin
      meta.seq = feed_seq[feed];
    end
    expect_meta.due  = cycle + LATENCY;
    expect_meta.meta = meta;
    if (meta.bcmd.valid && meta.bcmd.ok && (meta.bcmd.kind == BCMD_SLIDE)) begin
      expect_meta.meta.bcmd.ok     = (exp_cmds[$].status == CMD_ST_OK);
      expect_meta.meta.bcmd.status = exp_cmds[$].status;
    end
    exp_metas.push_back(expect_meta);
    in_slot = 1'b1;
  endfunction

  // GUARD MODEL
  function automatic void guard_cycle(bit slot_now);
    for (int s = 0; s < 2; s++) begin
      bit busy_now;
      busy_now = lop.valid && (int'(lop.side) == s);
      if (slot_now) begin
        busy_slots[s] = free_seen[s] ? 0 : busy_slots[s] + 1;
        free_seen[s]  = !busy_now;
      end else if (!busy_now) begin
        free_seen[s] = 1'b1;
      end
    end
  endfunction

  function automatic void drive_cycle(bit traffic_on);
    meta = '0;
    lop  = '0;
    if (in_slot) begin
      in_slot = 1'b0;
      if (second_op.valid) begin
        lop = second_op;
        expect_op(lop);
      end
      if (chance(traffic.idle)) begin
        idle_owed = 1;
      end
      guard_cycle(1'b0);
      return;
    end
    if ((hold_owed > 0) || (idle_owed > 0) || !traffic_on) begin
      if (hold_owed > 0) begin
        hold_owed--;
      end else if (idle_owed > 0) begin
        idle_owed--;
      end
      guard_cycle(1'b0);
      return;
    end
    start_slot();
    guard_cycle(1'b1);
  endfunction

  // CHECKS
  typedef int flags_t[NUM_BOOKS][2];
  flags_t flag_hist[$];

  function automatic void check_update();
    exp_op_t entry;
    int      tick;
    bit      present;
    while ((exp_ops.size() > 0) && (exp_ops[0].due < cycle)) begin
      fail("expected op lost");
      void'(exp_ops.pop_front());
    end
    if ((exp_ops.size() == 0) || (exp_ops[0].due != cycle)) begin
      if (out_upd.valid) begin
        fail("level update with no op");
      end
      return;
    end
    entry   = exp_ops.pop_front();
    tick    = tick_of(entry.price);
    present = out_upd.valid;
    if (entry.kind == EXPECT_EITHER) begin
      if ((live_time[entry.book][entry.side][tick] >= 0)
          && (live_time[entry.book][entry.side][tick] < entry.issued)) begin
        entry.kind = EXPECT_UPDATE;
      end else if (touched[entry.book][entry.side][tick] || snapped[entry.book][entry.side][tick]) begin
        entry.kind = EXPECT_NONE;
        stat_either_quiet++;
      end else if (present) begin
        entry.kind = EXPECT_UPDATE;
        make_live(entry.book, entry.side, tick, entry.issued);
        stat_either_live++;
      end else begin
        entry.kind = EXPECT_NONE;
        touched[entry.book][entry.side][tick] = 1'b1;
        stat_either_quiet++;
      end
    end
    if (entry.kind == EXPECT_NONE) begin
      `CHECK(!present, $sformatf("update of book %0d side %0d price %0d that must stay quiet",
                                 entry.book, entry.side, entry.price));
      `CHECK(!out_occ.valid, "occupancy update without a level update");
      return;
    end
    `CHECK(present && (int'(out_upd.book) == entry.book) && (int'(out_upd.side) == entry.side)
           && (longint'(out_upd.price) == entry.price) && (longint'(out_upd.qty) == entry.qty)
           && (int'(out_upd.count) == entry.count),
           $sformatf("o_upd %0d book %0d side %0d price %0d qty %0d count %0d, want %0d %0d %0d %0d %0d",
                     out_upd.valid, out_upd.book, out_upd.side, out_upd.price, out_upd.qty,
                     out_upd.count, entry.book, entry.side, entry.price, entry.qty, entry.count));
    if (present && out_occ.valid && (window_change[entry.book] <= entry.issued)) begin
      logic [LEAF_BITS-1:0]    leaf;
      logic [SUMMARY_BITS-1:0] summary;
      expected_occ(entry.book, entry.side, tick / LEAF_BITS, entry.issued, leaf, summary);
      stat_occ_checks++;
      `CHECK((int'(out_occ.leaf_index) == tick / LEAF_BITS) && (out_occ.leaf == leaf)
             && (out_occ.summary == summary),
             $sformatf("o_occ book %0d side %0d leaf %0d %h summary %h, want %0d %h %h",
                       entry.book, entry.side, out_occ.leaf_index, out_occ.leaf, out_occ.summary,
                       tick / LEAF_BITS, leaf, summary));
    end
  endfunction

  function automatic void finish_slide(int book, int when);
    stat_completed++;
    budget_cycles = cycle - slide[book].accept_cycle;
    stat_max_folds = (slide[book].folds > stat_max_folds) ? slide[book].folds : stat_max_folds;
    if (cycle - slide[book].accept_cycle > stat_max_cycles) begin
      stat_max_cycles = cycle - slide[book].accept_cycle;
    end
    slide[book].phase = SLIDE_NONE;
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < NUM_TICKS; t++) begin
        if (live_time[book][s][t] < 0) begin
          live_time[book][s][t] = when;
        end
      end
    end
    recount_book(book);
  endfunction

  // A completion issued just before a clear or a new command of the book is
  // still on its way, and the ladder's pending flag already shows it.
  int     late_until[NUM_BOOKS];
  slide_t late_slide[NUM_BOOKS];

  function automatic bit completed_early(int book);
    if ((slide[book].phase != SLIDE_AFTER) || out_pending[book]) begin
      return 1'b0;
    end
    late_until[book] = cycle + LATENCY;
    late_slide[book] = slide[book];
    late_slide[book].phase = SLIDE_AFTER;
    finish_slide(book, cycle - 1);
    return 1'b1;
  endfunction

  function automatic void check_snap();
    int     book;
    int     side;
    int     tick;
    int     fold_cycle;
    longint qty;
    int     count;
    if (!out_snap.valid) begin
      if (out_slide_occ.valid) begin
        // Summary word after a slide's leaving blocks were emptied
        logic [LEAF_BITS-1:0]    leaf;
        logic [SUMMARY_BITS-1:0] summary;
        book = int'(out_slide_occ.book);
        side = int'(out_slide_occ.side);
        if (window_change[book] <= cycle - LATENCY) begin
          expected_occ(book, side, int'(out_slide_occ.leaf_index), cycle - LATENCY, leaf, summary);
          `CHECK((out_slide_occ.leaf == leaf) && (out_slide_occ.summary == summary),
                 $sformatf("summary update book %0d side %0d leaf %h summary %h, want %h %h", book,
                           side, out_slide_occ.leaf, out_slide_occ.summary, leaf, summary));
        end
      end
      return;
    end
    book = int'(out_snap.book);
    fold_cycle = cycle - LATENCY;
    if (out_snap.done && (late_until[book] >= cycle) && (late_slide[book].phase == SLIDE_AFTER)) begin
      credit_due.push_back(cycle + int'($urandom_range(2, 9)));
      credits_out++;
      `CHECK((longint'(out_snap.price) == late_slide[book].new_base)
             && (int'(out_snap.feed) == late_slide[book].feed), "late completion record");
      late_slide[book].phase = SLIDE_NONE;
      if (completion_owed == book) begin
        completion_owed = -1;
      end
      return;
    end
    note($sformatf("snap book %0d done %0d side %0d price %0d", book, out_snap.done, out_snap.side,
                   out_snap.price));
    credit_due.push_back(cycle + int'($urandom_range(2, 9)));
    credits_out++;
    `CHECK(credits_out <= FOLD_CREDITS, "more snapshots out than fold credits");
    `CHECK(slide[book].phase == SLIDE_AFTER, $sformatf("snapshot of book %0d with no fold under way", book));
    `CHECK(int'(out_snap.feed) == slide[book].feed, "snapshot feed");
    `CHECK(out_snap.seq == sequence_before(slide[book].feed, fold_cycle),
           $sformatf("snapshot sequence %0d, want %0d", out_snap.seq,
                     sequence_before(slide[book].feed, fold_cycle)));
    if (out_snap.done) begin
      int missing;
      missing = 0;
      for (int s = 0; s < 2; s++) begin
        for (int t = 0; t < NUM_TICKS; t++) begin
          if (touched[book][s][t] && !snapped[book][s][t]) begin
            missing++;
          end
        end
      end
      `CHECK(missing == 0, $sformatf("slide of book %0d completed with %0d touched levels unfolded",
                                     book, missing));
      `CHECK(!out_slide_occ.valid, "occupancy update with the completion record");
      `CHECK(longint'(out_snap.price) == slide[book].new_base, "completion record price");
      if (completion_owed == book) begin
        completion_owed = -1;
      end
      finish_slide(book, fold_cycle);
      return;
    end
    side = int'(out_snap.side);
    tick = tick_of(longint'(out_snap.price));
    stat_folds++;
    slide[book].folds++;
    if (cycle - last_fold_cycle[1-side] < 4) begin
      stat_both_folding++;
    end
    last_fold_cycle[side] = cycle;
    `CHECK(entering(book, side, longint'(out_snap.price)),
           $sformatf("snapshot of book %0d side %0d price %0d outside the entering range", book,
                     side, out_snap.price));
    `CHECK(touched[book][side][tick] && !snapped[book][side][tick],
           $sformatf("snapshot of book %0d side %0d price %0d not touched or folded twice", book,
                     side, out_snap.price));
    if (slide[book].any_snap[side]) begin
      `CHECK((side == SIDE_BID) ? (longint'(out_snap.price) < slide[book].last_snap_price[side])
                                : (longint'(out_snap.price) > slide[book].last_snap_price[side]),
             "folds not in order from the market outward");
    end
    slide[book].any_snap[side] = 1'b1;
    slide[book].last_snap_price[side] = longint'(out_snap.price);
    level_at(book, side, longint'(out_snap.price), fold_cycle, qty, count);
    `CHECK((longint'(out_snap.qty) == qty) && (int'(out_snap.count) == count),
           $sformatf("snapshot book %0d side %0d price %0d qty %0d count %0d, want %0d %0d", book,
                     side, out_snap.price, out_snap.qty, out_snap.count, qty, count));
    snapped[book][side][tick] = 1'b1;
    make_live(book, side, tick, fold_cycle);
    if (out_slide_occ.valid && (window_change[book] <= fold_cycle)) begin
      logic [LEAF_BITS-1:0]    leaf;
      logic [SUMMARY_BITS-1:0] summary;
      expected_occ(book, side, tick / LEAF_BITS, fold_cycle, leaf, summary);
      stat_occ_checks++;
      `CHECK((int'(out_slide_occ.book) == book) && (int'(out_slide_occ.side) == side)
             && (int'(out_slide_occ.leaf_index) == tick / LEAF_BITS) && (out_slide_occ.leaf == leaf)
             && (out_slide_occ.summary == summary),
             $sformatf("fold occupancy book %0d side %0d leaf %h summary %h, want %h %h", book, side,
                       out_slide_occ.leaf, out_slide_occ.summary, leaf, summary));
    end else if (!out_slide_occ.valid) begin
      fail("fold without its occupancy update");
    end
  endfunction

  function automatic void check_request();
    int oldest;
    if (!out_slide_req.valid) begin
      return;
    end
    oldest = -1;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      // The completion record of the slide before may still be on its way
      `CHECK(!(walk_active && (walk_book == b)), "slide request while another slide is built");
      if (slide[b].phase == SLIDE_AFTER) begin
        completion_owed = b;
        completion_since = cycle;
      end
      if ((slide[b].phase == SLIDE_QUEUED) && ((oldest < 0) || (slide[b].order < slide[oldest].order))) begin
        oldest = b;
      end
    end
    if (oldest < 0) begin
      fail("slide request with no slide waiting");
      return;
    end
    `CHECK((int'(out_slide_req.book) == oldest)
           && (int'(out_slide_req.epoch) == slide[oldest].epoch)
           && (longint'(out_slide_req.base) == slide[oldest].new_base)
           && (longint'(out_slide_req.enter_lo) == slide[oldest].enter_lo)
           && (longint'(out_slide_req.enter_hi) == slide[oldest].enter_hi)
           && (out_slide_req.build == slide[oldest].build),
           $sformatf("slide request book %0d base %0d range %0d %0d build %b, want %0d %0d %0d %0d %b",
                     out_slide_req.book, out_slide_req.base, out_slide_req.enter_lo,
                     out_slide_req.enter_hi, out_slide_req.build, oldest, slide[oldest].new_base,
                     slide[oldest].enter_lo, slide[oldest].enter_hi, slide[oldest].build));
    slide[oldest].phase = SLIDE_BUILD;
    note($sformatf("request book %0d", oldest));
    walk_start(out_slide_req);
  endfunction

  int queued_since;
  int completion_owed;
  int completion_since;

  function automatic void check_commands();
    bit any_active;
    bit any_queued;
    while ((exp_cmds.size() > 0) && (exp_cmds[0].due < cycle)) begin
      fail("slide command not reported");
      void'(exp_cmds.pop_front());
    end
    if ((exp_cmds.size() > 0) && (exp_cmds[0].due == cycle)) begin
      exp_cmd_t entry;
      entry = exp_cmds.pop_front();
      `CHECK(out_cmd_done.valid && (out_cmd_done.tag == entry.tag) && (out_cmd_done.status == entry.status),
             $sformatf("slide command of book %0d reported %0d status %0d, want %0d", entry.book,
                       out_cmd_done.valid, out_cmd_done.status, entry.status));
      `CHECK(out_cnt.valid == (entry.status != CMD_ST_OK), "CMD_REJ count of a slide");
      if (out_cnt.valid) begin
        `CHECK((out_cnt.code == CNT_CMD_REJ) && (int'(out_cnt.index) == entry.book), "CMD_REJ count fields");
      end
    end else begin
      `CHECK(!out_cmd_done.valid && !out_cnt.valid, "slide report or count with no slide command");
    end
    while ((exp_metas.size() > 0) && (exp_metas[0].due < cycle)) begin
      fail("slot lost");
      void'(exp_metas.pop_front());
    end
    if ((exp_metas.size() > 0) && (exp_metas[0].due == cycle)) begin
      exp_meta_t entry;
      entry = exp_metas.pop_front();
      `CHECK(out_meta === entry.meta, $sformatf("o_meta %h, want %h", out_meta, entry.meta));
    end else if (out_meta.valid) begin
      fail("unexpected slot");
    end
    any_active = 0;
    any_queued = 0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      any_active |= (slide[b].phase == SLIDE_BUILD) || (slide[b].phase == SLIDE_AFTER);
      any_queued |= (slide[b].phase == SLIDE_QUEUED);
      // A completion clears the flag before its record reaches the check
      if (slide[b].phase != SLIDE_AFTER) begin
        `CHECK(out_pending[b] == (slide[b].phase != SLIDE_NONE),
               $sformatf("o_slide_pending of book %0d", b));
      end
    end
    if (any_active || !any_queued) begin
      queued_since = cycle;
    end
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if ((late_slide[b].phase == SLIDE_AFTER) && (cycle > late_until[b])) begin
        fail($sformatf("completion record of book %0d missing", b));
        late_slide[b].phase = SLIDE_NONE;
      end
    end
    if ((completion_owed >= 0) && (cycle - completion_since > LATENCY)) begin
      fail("slide request before the slide ahead of it completed");
      completion_owed = -1;
    end
    `CHECK(cycle - queued_since < START_LIMIT, "queued slide not started");
  endfunction

  // Window flags of books that are queued or building, and of books with no slide
  function automatic void check_window();
    flags_t now_flags;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      for (int s = 0; s < 2; s++) begin
        int live_levels;
        bit market;
        live_levels = 0;
        market = (s == SIDE_BID) ? slide[b].up : !slide[b].up;
        case (slide[b].phase)
          SLIDE_NONE: now_flags[b][s] = 0;
          SLIDE_AFTER: now_flags[b][s] = 2;
          default: begin
            if (!slide[b].build[s]) begin
              now_flags[b][s] = 0;
            end else if (market) begin
              now_flags[b][s] = 1;
            end else begin
              for (int k = 0; k < SUMMARY_BITS; k++) begin
                live_levels += live_occ[b][s][k];
              end
              now_flags[b][s] = (live_levels == 0) ? 1 : 0;
            end
          end
        endcase
      end
    end
    flag_hist.push_back(now_flags);
    if (flag_hist.size() > FLAG_SETTLE + 1) begin
      void'(flag_hist.pop_front());
    end
    if (flag_hist.size() <= FLAG_SETTLE) begin
      return;
    end
    for (int b = 0; b < NUM_BOOKS; b++) begin
      for (int s = 0; s < 2; s++) begin
        bit stable;
        stable = 1;
        foreach (flag_hist[i]) begin
          stable &= (flag_hist[i][b][s] == flag_hist[0][b][s]);
        end
        // The flags follow ops a few cycles late, so recent ops of the side wait
        foreach (changes[i]) begin
          if ((changes[i].cycle > cycle - FLAG_SETTLE) && (changes[i].book == b)
              && (changes[i].side == s)) begin
            stable = 0;
          end
        end
        if (stable && (flag_hist[0][b][s] != 2)) begin
          stat_window_checks++;
          `CHECK(out_window[s][b] == flag_hist[0][b][s][0],
                 $sformatf("window flag book %0d side %0d is %0d, want %0d", b, s, out_window[s][b],
                           flag_hist[0][b][s]));
        end
      end
    end
  endfunction

  function automatic void check_guard();
    if (!out_slot_hold) begin
      return;
    end
    stat_holds++;
    `CHECK((busy_slots[0] >= guard_limit) || (busy_slots[1] >= guard_limit),
           $sformatf("slot hold after %0d and %0d busy slots, limit %0d", busy_slots[0],
                     busy_slots[1], guard_limit));
    hold_owed = 2;
    busy_slots = '{0, 0};
  endfunction

  function automatic void check_cycle();
    check_snap();
    check_update();
    check_request();
    check_commands();
    check_window();
    check_guard();
  endfunction

  // CASES
  function automatic traffic_t traffic_default();
    traffic_t value;
    value = '{
        books: NUM_BOOKS,
        idle: 20,
        add: 45,
        modify: 30,
        move: 50,
        clear: 1,
        slide: 4,
        bad_slide: 20,
        instr: 5,
        beyond: 15,
        one_side: 0,
        target: 0,
        slide_event: 90
    };
    return value;
  endfunction

  // DIRECTED SLOTS
  // Cases queue the slots they need, and the cycle loop sends each one at the
  // next slot start instead of a random slot.
  typedef enum {
    DIRECT_OPEN,   // instrument add with a window base
    DIRECT_ADD,    // one add event
    DIRECT_CLEAR,  // clear-book event
    DIRECT_DELETE, // delete event of one order
    DIRECT_SLIDE   // slide command in a slot of the book
  } direct_e;

  typedef struct {
    direct_e kind;
    int      book;
    int      side;
    longint  value;  // base, price, order ID or shift
    longint  qty;    // of an add, 0 for a random one
  } direct_t;

  direct_t directs[$];
  bit      traffic_on;
  bit      running;

  function automatic void send_direct(direct_t entry);
    exp_meta_t expect_meta;
    int        feed;
    feed            = feed_of[entry.book];
    meta            = '0;
    lop             = '0;
    second_op       = '0;
    meta.valid      = 1'b1;
    meta.feed       = feed_t'(feed);
    meta.seq_ok     = 1'b1;
    meta.book       = book_t'(entry.book);
    feed_seq[feed]++;
    meta.seq        = feed_seq[feed];
    feed_hist[feed].push_back('{cycle: cycle, seq: meta.seq});
    if (feed_hist[feed].size() > 8) begin
      void'(feed_hist[feed].pop_front());
    end
    case (entry.kind)
      DIRECT_OPEN: begin
        meta.bcmd.valid = 1'b1;
        meta.bcmd.ok    = 1'b1;
        meta.bcmd.kind  = BCMD_ADD_INSTR;
        meta.bcmd.book  = book_t'(entry.book);
        meta.bcmd.base  = price_t'(entry.value);
        meta.bcmd.epoch = epoch_t'(epoch[entry.book]);
        empty_book(entry.book);
        base[entry.book] = entry.value;
        recount_book(entry.book);
      end
      DIRECT_ADD: begin
        longint id;
        id = next_id++;
        meta.beat = 1'b1;
        insert_order(id, entry.book, entry.side, entry.value, (entry.qty > 0) ? entry.qty : pick_qty());
        lop = make_lop(entry.book, entry.side, entry.value, orders[id].qty, 1, walked(entry.book, id));
        expect_op(lop);
      end
      DIRECT_CLEAR: begin
        meta.beat  = 1'b1;
        meta.clear = 1'b1;
        empty_book(entry.book);
      end
      DIRECT_DELETE: begin
        order_t order;
        order = orders[entry.value];
        meta.beat = 1'b1;
        lop = make_lop(entry.book, order.side, order.price, -order.qty, -1,
                       walked(entry.book, entry.value));
        expect_op(lop);
        remove_order(entry.value);
      end
      default: begin
        command_book_request = entry.book;
        make_command(feed, int'(entry.value), 1'b1);
        if (chance(traffic.slide_event)) begin
          meta.beat = 1'b1;
          make_event(entry.book);
        end
      end
    endcase
    expect_meta.due  = cycle + LATENCY;
    expect_meta.meta = meta;
    if (meta.bcmd.valid && meta.bcmd.ok && (meta.bcmd.kind == BCMD_SLIDE)) begin
      expect_meta.meta.bcmd.ok     = (exp_cmds[$].status == CMD_ST_OK);
      expect_meta.meta.bcmd.status = exp_cmds[$].status;
    end
    exp_metas.push_back(expect_meta);
    in_slot = 1'b1;
  endfunction

  // CYCLE LOOP
  always @(negedge clk) begin
    if (running) begin
      cycle++;
      forget_changes();
      check_cycle();
      walk_cycle();
      credit_cycle();
      if (!in_slot && (hold_owed == 0) && (idle_owed == 0) && (directs.size() > 0)) begin
        send_direct(directs.pop_front());
        guard_cycle(1'b1);
      end else begin
        drive_cycle(traffic_on);
      end
    end
  end

  // Traffic on book 0 with no commands or clears of its own
  function automatic traffic_t directed_traffic();
    traffic_t value;
    value = traffic_default();
    value.slide = 0;
    value.clear = 0;
    value.instr = 0;
    value.books = 1;
    return value;
  endfunction

  task automatic run(int cycles, bit with_traffic);
    traffic_on = with_traffic;
    repeat (cycles) @(negedge clk);
  endtask

  function automatic bit open_slides();
    bit busy;
    busy = in_slot || (exp_ops.size() > 0) || (directs.size() > 0);
    for (int b = 0; b < NUM_BOOKS; b++) begin
      busy |= (slide[b].phase != SLIDE_NONE);
    end
    return busy;
  endfunction

  // Run without new random slots until every slide has completed
  task automatic drain(int limit);
    int start;
    start = cycle;
    withhold = 0;
    traffic_on = 0;
    while (open_slides() && (cycle - start < limit)) begin
      @(negedge clk);
    end
    if (open_slides()) begin
      fail($sformatf("slides still open %0d cycles after the traffic stopped", limit));
    end
    run(8, 0);
  endtask

  function automatic void direct(direct_e kind, int book, int side, longint value,
                                longint qty = 0);
    directs.push_back('{kind: kind, book: book, side: side, value: value, qty: qty});
  endfunction

  task automatic wait_directs();
    while (directs.size() > 0) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  // Set the window of a book and fill it with a plain two-sided book
  task automatic open_book(int book, longint window_base, int orders_per_side);
    bit keep;
    keep = traffic_on;
    traffic_on = 0;
    direct(DIRECT_OPEN, book, 0, window_base);
    wait_directs();
    for (int i = 0; i < 2 * orders_per_side; i++) begin
      direct(DIRECT_ADD, book, i % 2, pick_price(book, i % 2));
    end
    wait_directs();
    traffic_on = keep;
  endtask

  // Slide with a chosen shift on a chosen book, in the next slot of that book
  task automatic request_slide(int book, int shift);
    direct(DIRECT_SLIDE, book, 0, longint'(shift));
    wait_directs();
  endtask

  // Orders beyond a window edge, as earlier traffic would have placed them
  task automatic add_beyond(int book, int side, int count);
    for (int i = 0; i < count; i++) begin
      add_at(book, side, (side == SIDE_BID)
             ? base[book] + NUM_TICKS + longint'($urandom_range(0, NUM_TICKS / 2))
             : base[book] - 1 - longint'($urandom_range(0, NUM_TICKS / 2)));
    end
  endtask

  task automatic add_at(int book, int side, longint price);
    direct(DIRECT_ADD, book, side, price);
    wait_directs();
  endtask

  task automatic empty_on_next_slot(int book);
    direct(DIRECT_CLEAR, book, 0, 0);
    wait_directs();
  endtask

  function automatic bit active_phase(int book, slide_phase_e phase);
    return slide[book].phase == phase;
  endfunction

  task automatic wait_phase(int book, slide_phase_e phase, int limit);
    int start;
    start = cycle;
    traffic_on = 1;
    while (!active_phase(book, phase) && (cycle - start < limit)) begin
      @(negedge clk);
    end
    if (!active_phase(book, phase)) begin
      fail($sformatf("book %0d never reached slide phase %0d", book, phase));
    end
  endtask

  task automatic report_case(string name, int start_failed, int start_cycle);
    $display("case %-26s %6d cycles, %0d failed", name, cycle - start_cycle, failed - start_failed);
  endtask

  // MAIN
  int seed;
  int start_failed;
  int start_cycle;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("trace=%d", trace_from)) begin
      trace_from = -1;
    end
    wrong_fold = $test$plusargs("wrong_fold");
    lost_price = -1;
    void'($urandom(seed));
    cycle = 0;
    passed = 0;
    failed = 0;
    reports = 0;
    next_id = 1;
    accept_order = 0;
    walk_active = 0;
    withhold = 0;
    credits_out = 0;
    in_slot = 0;
    idle_owed = 0;
    hold_owed = 0;
    busy_slots = '{0, 0};
    free_seen = '{1, 1};
    last_fold_cycle = '{-100, -100};
    guard_limit = 4;
    guard_slots = GUARD_W'(guard_limit);
    queued_since = 0;
    completion_owed = -1;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      feed_seq[f] = seq_t'(f * 1000);
    end
    for (int b = 0; b < NUM_BOOKS; b++) begin
      late_until[b] = 0;
      late_slide[b].phase = SLIDE_NONE;
      base[b] = 0;
      epoch[b] = 0;
      feed_of[b] = b % NUM_FEEDS;
      window_change[b] = 0;
      slide[b].phase = SLIDE_NONE;
      reset_marks(b);
      recount_book(b);
    end
    traffic = traffic_default();
    running = 1'b0;
    traffic_on = 1'b0;

    rst_n = 1'b0;
    meta = '0;
    lop = '0;
    rb_add = '0;
    walk_done = '0;
    fold_credit = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;

    for (int b = 0; b < NUM_BOOKS; b++) begin
      open_book(b, longint'(2 * NUM_TICKS + b * LEAF_BITS), 3 * LEAF_BITS);
    end
    drain(100);

    // The walk loses the rebuild of a level whose orders are then deleted, so
    // its fold goes below zero. The ladder's fold check must end the run there.
    if (wrong_fold) begin
      lost_price = top_price();
      empty_fold_case();
      fail("a fold below zero passed the fold check of the ladder");
      $fatal(1, "qlb_ladder slide test failed");
    end

    // Slide up with entering orders walked before and after events on them
    start_failed = failed;
    start_cycle = cycle;
    add_beyond(0, SIDE_BID, 2 * LEAF_BITS);
    traffic = directed_traffic();
    request_slide(0, 2 * LEAF_BITS);
    run(WALK_STEPS * 3 + 400, 1);
    drain(20000);
    report_case("slide_up", start_failed, start_cycle);

    // Slide down, ask side built from the orders below the base
    start_failed = failed;
    start_cycle = cycle;
    add_beyond(0, SIDE_ASK, 2 * LEAF_BITS);
    traffic.books = 1;
    request_slide(0, -3 * LEAF_BITS);
    run(WALK_STEPS * 3 + 400, 1);
    drain(20000);
    report_case("slide_down", start_failed, start_cycle);

    // One refusal of each kind
    start_failed = failed;
    start_cycle = cycle;
    traffic.books = 1;
    request_slide(0, 0);
    request_slide(0, LEAF_BITS + 1);
    request_slide(0, LEAF_BITS / 2);
    request_slide(0, NUM_TICKS);
    request_slide(0, -NUM_TICKS + LEAF_BITS);
    request_slide(0, NUM_TICKS - LEAF_BITS);
    request_slide(0, LEAF_BITS);
    request_slide(0, -LEAF_BITS);
    run(40, 1);
    drain(20000);
    open_book(0, 0, 2 * LEAF_BITS);
    request_slide(0, -LEAF_BITS);
    open_book(0, PRICE_SPAN - NUM_TICKS, 2 * LEAF_BITS);
    request_slide(0, LEAF_BITS);
    run(40, 1);
    drain(20000);
    `CHECK(stat_refused[CMD_ST_SLIDE_ARG] >= 6, "SLIDE_ARG cases");
    `CHECK(stat_refused[CMD_ST_SLIDE_BEST] >= 1, "SLIDE_BEST cases");
    `CHECK(stat_refused[CMD_ST_SLIDE_BUSY] >= 1, "SLIDE_BUSY cases");
    report_case("refusals", start_failed, start_cycle);

    // Both sides built and folded at once
    start_failed = failed;
    start_cycle = cycle;
    open_book(0, longint'(2 * NUM_TICKS), 3 * LEAF_BITS);
    add_beyond(0, SIDE_BID, 3 * LEAF_BITS);
    add_beyond(0, SIDE_ASK, 3 * LEAF_BITS);
    traffic.books = 1;
    request_slide(0, LEAF_BITS);
    wait_phase(0, SLIDE_AFTER, 200000);
    run(200, 1);
    drain(20000);
    report_case("both_sides", start_failed, start_cycle);

    // A clear during the build and another during the fold
    start_failed = failed;
    start_cycle = cycle;
    add_beyond(0, SIDE_BID, 2 * LEAF_BITS);
    traffic.books = 1;
    request_slide(0, LEAF_BITS);
    wait_phase(0, SLIDE_BUILD, 1000);
    run(WALK_STEPS / 2, 1);
    empty_on_next_slot(0);
    open_book(0, longint'(2 * NUM_TICKS), 3 * LEAF_BITS);
    add_beyond(0, SIDE_BID, 3 * LEAF_BITS);
    add_beyond(0, SIDE_ASK, 3 * LEAF_BITS);
    traffic.books = 1;
    withhold = 1;
    request_slide(0, LEAF_BITS);
    wait_phase(0, SLIDE_AFTER, 200000);
    run(20, 1);
    empty_on_next_slot(0);
    withhold = 0;
    drain(20000);
    report_case("clear_build_and_fold", start_failed, start_cycle);

    // Guard under a stream of price-moving modifies on the bid side
    start_failed = failed;
    start_cycle = cycle;
    open_book(0, longint'(2 * NUM_TICKS), 3 * LEAF_BITS);
    add_beyond(0, SIDE_BID, 3 * LEAF_BITS);
    traffic.books = 1;
    request_slide(0, 2 * LEAF_BITS);
    wait_phase(0, SLIDE_AFTER, 200000);
    traffic.one_side = 1;
    traffic.target = 0;
    traffic.idle = 0;
    run(2000, 1);
    traffic = directed_traffic();
    drain(20000);
    `CHECK(stat_holds > 0, "guard never left a slot empty");
    report_case("guard", start_failed, start_cycle);

    // Fold credits withheld, then returned
    start_failed = failed;
    start_cycle = cycle;
    open_book(0, longint'(2 * NUM_TICKS), 3 * LEAF_BITS);
    for (int i = 0; i < 2 * LEAF_BITS; i++) begin
      add_at(0, SIDE_ASK, base[0] - 1 - i);
    end
    traffic.books = 1;
    withhold = 1;
    request_slide(0, -2 * LEAF_BITS);
    wait_phase(0, SLIDE_AFTER, 200000);
    run(400, 1);
    `CHECK(credits_out == FOLD_CREDITS, $sformatf("%0d snapshots out with credits withheld", credits_out));
    withhold = 0;
    drain(20000);
    report_case("credits_withheld", start_failed, start_cycle);

    // Walked orders deleted before their fold, which leaves an empty snapshot
    start_failed = failed;
    start_cycle = cycle;
    empty_fold_case();
    report_case("empty_fold", start_failed, start_cycle);

`ifndef QLB_SMALL
    // Every order the table holds at one level, from the walk alone
    start_failed = failed;
    start_cycle = cycle;
    full_level_case();
    report_case("full_level", start_failed, start_cycle);

    // Every order the table holds at one level, mostly from quiet adds
    start_failed = failed;
    start_cycle = cycle;
    full_quiet_case();
    report_case("full_quiet", start_failed, start_cycle);

    // Full table entering on the bid side at one event every two cycles
    start_failed = failed;
    start_cycle = cycle;
    budget_case();
    report_case("budget", start_failed, start_cycle);
`endif

    // Random traffic on every book with slides, clears and instrument commands
    start_failed = failed;
    start_cycle = cycle;
    traffic = traffic_default();
    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      traffic.slide = 3 + round;
      traffic.move = 30 + 10 * round;
      run(30000, 1);
    end
    drain(200000);
    report_case("random", start_failed, start_cycle);

    $display("slides %0d, accepted %0d, completed %0d, ended in build %0d, in fold %0d",
             stat_slides, stat_accepted, stat_completed, stat_ended_build, stat_ended_fold);
    $display("builds ended in the cycle of a rebuild add %0d, of a beyond count %0d",
             stat_drop_adds, stat_drop_beyond);
    $display("refused: arg %0d, busy %0d, best %0d; decisions with an op in c1: %0d",
             stat_refused[CMD_ST_SLIDE_ARG], stat_refused[CMD_ST_SLIDE_BUSY],
             stat_refused[CMD_ST_SLIDE_BEST], stat_c1_decisions);
    $display("folds %0d, most in one slide %0d, both sides within 4 cycles %0d, longest slide %0d cycles",
             stat_folds, stat_max_folds, stat_both_folding, stat_max_cycles);
    $display("quiet ops in build %0d, after the walk quiet %0d, live %0d, guard holds %0d",
             stat_quiet_ops, stat_either_quiet, stat_either_live, stat_holds);
    $display("occupancy checks %0d, window flag checks %0d", stat_occ_checks, stat_window_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "qlb_ladder slide test failed");
    end
    $finish;
  end

  // Orders that the order table holds outside the window need no ladder op
  task automatic budget_case();
    longint old_base;
    int     accept_at;
    int     folds_before;
    open_book(0, longint'(64 * NUM_TICKS), 0);
    old_base = base[0];
    for (int i = 0; i < 8; i++) begin
      add_at(0, SIDE_BID, old_base + i);
      add_at(0, SIDE_ASK, old_base + LEAF_BITS - 1 - i);
    end
    drain(100);
    traffic = traffic_default();
    traffic.idle = 0;
    traffic.slide = 0;
    traffic.clear = 0;
    traffic.instr = 0;
    traffic.beyond = 0;
    for (int i = 0; i < HALF_SETS * NUM_WAYS * 2 + CAM_DEPTH - 16 - 1; i++) begin
      longint price;
      price = old_base - NUM_TICKS + LEAF_BITS + longint'($urandom_range(0, NUM_TICKS - LEAF_BITS - 1));
      insert_order(next_id, 0, SIDE_BID, price, pick_qty());
      level_change(0, SIDE_BID, price, orders[next_id].qty, 1);
      next_id++;
    end
    $display("budget: %0d orders in book 0", book_ids[0].size());
    folds_before = stat_folds;
    request_slide(0, -(NUM_TICKS - LEAF_BITS));
    accept_at = slide[0].accept_cycle;
    `CHECK(slide[0].phase != SLIDE_NONE, "budget slide refused");
    traffic_on = 1;
    while ((slide[0].phase != SLIDE_NONE) && (cycle - accept_at < 200000)) begin
      @(negedge clk);
    end
    `CHECK(slide[0].phase == SLIDE_NONE, "budget slide never completed");
    $display("budget: walk done after %0d cycles, %0d folds, complete after %0d cycles (limit 140000)",
             budget_walk_cycles, stat_folds - folds_before, budget_cycles);
    `CHECK(budget_cycles <= 140000, "budget slide over 140000 cycles");
    drain(20000);
  endtask

  // FOLDS AT THE LIMITS OF THE LEVEL WORD
  // A full level reaches the top bits of both level fields. These cases keep
  // to what the order table could hold, with the other books emptied.
  function automatic traffic_t fold_traffic();
    traffic_t value;
    value = directed_traffic();
    value.slide_event = 0;
    return value;
  endfunction

  // Top entering ask level of a slide up by two leaf words from base 2 * NUM_TICKS
  function automatic longint top_price();
    return longint'(3 * NUM_TICKS + 2 * LEAF_BITS - 1);
  endfunction

  task automatic empty_other_books();
    for (int b = 1; b < NUM_BOOKS; b++) begin
      empty_on_next_slot(b);
    end
  endtask

  task automatic delete_at(int book, int side, longint price);
    foreach (book_ids[book][i]) begin
      longint id;
      id = book_ids[book][i];
      if ((orders[id].side == side) && (orders[id].price == price)) begin
        direct(DIRECT_DELETE, book, side, id);
      end
    end
    wait_directs();
  endtask

  task automatic check_level(int book, int side, longint price, int want_count, longint want_qty,
                             string what);
    longint qty;
    int     count;
    level_at(book, side, price, cycle, qty, count);
    `CHECK((count == want_count) && (qty == want_qty),
           $sformatf("%s: level holds %0d orders and %0d, want %0d and %0d", what, count, qty,
                     want_count, want_qty));
  endtask

  // Ask slide up past one order at each of the lowest entering levels. With
  // the credits withheld, the folds use them all and the frontier waits at the
  // next of these levels, below the top one, which stays quiet.
  task automatic anchored_slide(int top_orders, longint qty);
    int start;
    traffic = fold_traffic();
    open_book(0, longint'(2 * NUM_TICKS), 0);
    for (int i = 0; i <= FOLD_CREDITS; i++) begin
      direct(DIRECT_ADD, 0, SIDE_ASK, base[0] + NUM_TICKS + i, qty);
    end
    for (int i = 0; i < top_orders; i++) begin
      direct(DIRECT_ADD, 0, SIDE_ASK, top_price(), qty);
    end
    wait_directs();
    withhold = 1;
    request_slide(0, 2 * LEAF_BITS);
    start = cycle;
    while (((slide[0].phase != SLIDE_AFTER) || (credits_out < FOLD_CREDITS))
           && (cycle - start < 200000)) begin
      @(negedge clk);
    end
    `CHECK((slide[0].phase == SLIDE_AFTER) && (credits_out == FOLD_CREDITS),
           "folds below the top entering level did not take every credit");
    `CHECK(!snapped[0][SIDE_ASK][tick_of(top_price())], "top entering level folded too early");
  endtask

  task automatic empty_fold_case();
    anchored_slide(3, 0);
    delete_at(0, SIDE_ASK, top_price());
    check_level(0, SIDE_ASK, top_price(), 0, 0, "empty_fold");
    drain(20000);
    `CHECK(snapped[0][SIDE_ASK][tick_of(top_price())], "empty_fold: top entering level not folded");
    traffic = directed_traffic();
  endtask

  task automatic full_level_case();
    longint price;
    traffic = fold_traffic();
    empty_other_books();
    open_book(0, longint'(2 * NUM_TICKS), 0);
    price = base[0] + NUM_TICKS + 5;
    for (int i = 0; i < TABLE_ORDERS; i++) begin
      insert_order(next_id, 0, SIDE_ASK, price, QTY_MAX);
      level_change(0, SIDE_ASK, price, QTY_MAX, 1);
      next_id++;
    end
    check_level(0, SIDE_ASK, price, TABLE_ORDERS, longint'(TABLE_ORDERS) * QTY_MAX, "full_level");
    request_slide(0, LEAF_BITS);
    `CHECK(slide[0].phase != SLIDE_NONE, "full_level: slide refused");
    drain(200000);
    `CHECK(snapped[0][SIDE_ASK][tick_of(price)], "full_level: level not folded");
    traffic = directed_traffic();
  endtask

  // The quiet sum, 20 walked orders deleted and the rest of the table added,
  // passes 2^16 orders by itself, so the partial word has its top count bit
  // set before the fold adds the rebuild.
  task automatic full_quiet_case();
    int adds;
    empty_other_books();
    anchored_slide(20, QTY_MAX);
    delete_at(0, SIDE_ASK, top_price());
    adds = TABLE_ORDERS - book_ids[0].size();
    for (int i = 0; i < adds; i++) begin
      direct(DIRECT_ADD, 0, SIDE_ASK, top_price(), QTY_MAX);
    end
    wait_directs();
    `CHECK(adds - 20 >= (1 << 16), $sformatf("full_quiet: quiet sum of %0d orders", adds - 20));
    check_level(0, SIDE_ASK, top_price(), adds, longint'(adds) * QTY_MAX, "full_quiet");
    drain(20000);
    `CHECK(snapped[0][SIDE_ASK][tick_of(top_price())], "full_quiet: top entering level not folded");
    traffic = directed_traffic();
  endtask

  `undef CHECK

endmodule
