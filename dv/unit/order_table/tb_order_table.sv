// Random and directed unit test of qlb_order_table and its slide walk against a behavioural model.
`timescale 1ns / 1ps
module tb_order_table;
  import qlb_pkg::*;

  localparam int RANDOM_SLOTS = 200000;
  localparam int SLIDE_SLOTS = (HALF_SETS > 64) ? 150000 : 60000;
  localparam int GROUPS = 12;  // collision groups of IDs
  localparam int GROUP_SIZE = 24;  // IDs in a group, all of one candidate-set pair
  localparam int HOT_BOOKS = (NUM_BOOKS < 4) ? NUM_BOOKS : 4;
  localparam int LATENCY = 4;  // slot to o_meta, as built
  localparam int WRAP_CLEARS = (1 << EPOCH_W) / 2 + 64;  // slots of two epoch steps each
  localparam int WRAP_SETS = 3;  // set indices from 1 that hold orders of the cleared book
  localparam int WRAP_ORDERS = 2 * WRAP_SETS;
  localparam int WRAP_LEAD = 16;  // clears before those orders, so the wrap falls inside the run
  localparam int CAPACITY = NUM_SETS * NUM_WAYS + CAM_DEPTH;
  // Walk figure: every set index at one walk step a slot, then every entry at one add a cycle
  localparam int WALK_BUDGET = 2 * HALF_SETS + CAPACITY;
  localparam int GRACE = 3;  // samples after walk done in which an op may still be walked
  localparam int CAM_GROUP = (CAM_DEPTH < 8) ? CAM_DEPTH : 8;  // CAM entries read by one step
  localparam int EPOCH_MOD = 1 << EPOCH_W;
  localparam longint PRICE0 = 20000;

  typedef logic [BOOK_W+ORDER_ID_W-1:0] key_t;
  typedef logic [BOOK_W+ORDER_ID_W+15:0] okey_t;  // order at one location
  typedef logic [65:0] rbkey_t;  // side, beyond, price, quantity

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  slot_t      slot;
  logic       init_done;
  slot_meta_t meta;
  lop_t       lop;
  cnt_evt_t   cnt;
  slide_req_t slide_req;
  rb_add_t    rb_add;
  walk_done_t walk_done;
  logic       walk_active;
  book_t      walk_book;

  always #1 clk = !clk;

  qlb_order_table u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slot       (slot),
      .o_init_done  (init_done),
      .o_meta       (meta),
      .o_lop        (lop),
      .o_cnt        (cnt),
      .i_slide_req  (slide_req),
      .o_rb_add     (rb_add),
      .o_walk_done  (walk_done),
      .o_walk_active(walk_active),
      .o_walk_book  (walk_book)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  // Hash folds as the interface note gives them
  function automatic logic [12:0] rot13(logic [12:0] value, int amount);
    logic [12:0] result;
    result = value;
    for (int i = 0; i < amount; i++) begin
      result = {result[11:0], result[12]};
    end
    return result;
  endfunction

  function automatic logic [25:0] folds(logic [63:0] id);
    logic [12:0] c0, c1, c2, c3, c4, f0, f1;
    c0 = id[12:0];
    c1 = id[25:13];
    c2 = id[38:26];
    c3 = id[51:39];
    c4 = {1'b0, id[63:52]};
    f0 = c0 ^ c1 ^ c2 ^ c3 ^ c4;
    f1 = rot13(c0, 7) ^ rot13(c1, 2) ^ rot13(c2, 11) ^ rot13(c3, 5) ^ rot13(c4, 9);
    return {f1, f0};
  endfunction

  typedef struct {
    side_e  side;
    price_t price;
    qty_t   qty;
    int     half;   // 0 or 1, or 2 for the CAM
    int     set;    // set index, or CAM entry
  } order_t;

  // A walk step covers one set index of both halves, so that index is the location
  function automatic int loc_of(order_t o);
    return (o.half == 2) ? HALF_SETS + o.set : o.set;
  endfunction

  typedef struct {
    longint     cycle;
    slot_meta_t meta;
    lop_t       lop0;
    lop_t       lop1;
    cnt_evt_t   cnt;
    bit         ord;        // the ladder operations act on one order
    key_t       key;
    int         loc;
    bit         old_live;
    order_t     old_state;
    bit         new_live;
    order_t     new_state;
    book_vec_t  adv_cmd;    // epoch advance by the command, before the event
    book_vec_t  adv_clear;  // epoch advance by a clear-book event
    bit         slide_cmd;
  } expect_t;

  expect_t expect_q[$];

  // Placement and outcome of every slot, at the time it is driven
  class tb_model;
    order_t orders     [    key_t];
    int     occupancy  [        2] [HALF_SETS];
    int     cam_used;
    bit     cam_busy   [CAM_DEPTH];
    int     book_orders[NUM_BOOKS];
    int     model_epoch[NUM_BOOKS];

    // Outcome counters for the test summary
    int     n_err      [       16];
    int     n_cam_adds;
    int     n_moves;

    function new();
      clear();
    endfunction

    function void clear();
      orders.delete();
      foreach (occupancy[h, i]) begin
        occupancy[h][i] = 0;
      end
      foreach (cam_busy[c]) begin
        cam_busy[c] = 1'b0;
      end
      for (int b = 0; b < NUM_BOOKS; b++) begin
        book_orders[b] = 0;
        model_epoch[b] = 0;
      end
      cam_used = 0;
    endfunction

    function int set_of(int half, logic [63:0] id);
      logic [25:0] both;
      both = folds(id);
      return (half == 0) ? int'(both[12:0]) % HALF_SETS : int'(both[25:13]) % HALF_SETS;
    endfunction

    // A walk step covers one set index of both halves, so that index is the location
    function int loc_of(order_t o);
      return (o.half == 2) ? HALF_SETS + o.set : o.set;
    endfunction

    function void free_place(order_t o);
      if (o.half == 2) begin
        cam_used--;
        cam_busy[o.set] = 1'b0;
      end else begin
        occupancy[o.half][o.set]--;
      end
    endfunction

    function void drop_book(book_t book);
      key_t keys[$];
      if (book_orders[book] == 0) begin
        return;
      end
      foreach (orders[k]) begin
        if (k[BOOK_W+ORDER_ID_W-1:ORDER_ID_W] == book) begin
          keys.push_back(k);
        end
      end
      foreach (keys[i]) begin
        free_place(orders[keys[i]]);
        orders.delete(keys[i]);
      end
      book_orders[book] = 0;
    endfunction

    function void remove(key_t key);
      free_place(orders[key]);
      book_orders[key[BOOK_W+ORDER_ID_W-1:ORDER_ID_W]]--;
      orders.delete(key);
    endfunction

    function lop_t make_lop(book_t book, side_e side, price_t price, longint qty, int count);
      lop_t op;
      op             = '0;
      op.valid       = 1'b1;
      op.book        = book;
      op.side        = side;
      op.price       = price;
      op.qty_delta   = (QTY_W + 1)'(qty);
      op.count_delta = 2'(count);
      return op;
    endfunction

    function void advance(book_t book);
      model_epoch[book] = (model_epoch[book] + 1) % EPOCH_MOD;
    endfunction

    function expect_t model(slot_t s);
      expect_t   e;
      key_t      key;
      logic      err;
      cnt_code_e code;
      epoch_t    cmd_epoch;
      e.meta      = '0;
      e.lop0      = '0;
      e.lop1      = '0;
      e.cnt       = '0;
      e.ord       = 1'b0;
      e.adv_cmd   = '0;
      e.adv_clear = '0;
      e.slide_cmd = 1'b0;
      err         = 1'b0;
      code        = CNT_UNKNOWN;

      if (s.bcmd.valid && s.bcmd.ok
          && (s.bcmd.kind == BCMD_ADD_INSTR || s.bcmd.kind == BCMD_REMOVE_INSTR)) begin
        drop_book(s.bcmd.book);
        advance(s.bcmd.book);
        e.adv_cmd[s.bcmd.book] = 1'b1;
      end
      if (s.bcmd.valid && s.bcmd.ok && s.bcmd.kind == BCMD_SLIDE) begin
        e.slide_cmd = 1'b1;
      end
      cmd_epoch = epoch_t'(model_epoch[s.bcmd.book]);

      key = {s.book, s.order_id};
      e.key = key;
      if (s.apply) begin
        case (s.ev_type)
          EV_ADD: begin
            if (orders.exists(key)) begin
              err  = 1'b1;
              code = CNT_DUP_ADD;
            end else if (s.qty == 0) begin
              err  = 1'b1;
              code = CNT_QTY;
            end else begin
              int s0, s1, free0, free1;
              order_t o;
              s0    = set_of(0, s.order_id);
              s1    = set_of(1, s.order_id);
              free0 = NUM_WAYS - occupancy[0][s0];
              free1 = NUM_WAYS - occupancy[1][s1];
              o.side  = s.side;
              o.price = s.price;
              o.qty   = s.qty;
              if (free0 == 0 && free1 == 0) begin
                o.half = 2;
                o.set  = -1;
                for (int c = CAM_DEPTH - 1; c >= 0; c--) begin
                  if (!cam_busy[c]) begin
                    o.set = c;
                  end
                end
              end else if (free1 > free0) begin
                o.half = 1;
                o.set  = s1;
              end else begin
                o.half = 0;
                o.set  = s0;
              end
              if (o.half == 2 && o.set < 0) begin
                err  = 1'b1;
                code = CNT_FULL;
              end else begin
                if (o.half == 2) begin
                  cam_used++;
                  cam_busy[o.set] = 1'b1;
                  n_cam_adds++;
                end else begin
                  occupancy[o.half][o.set]++;
                end
                orders[key] = o;
                book_orders[s.book]++;
                e.lop0 = make_lop(s.book, s.side, s.price, longint'(s.qty), 1);
                e.ord = 1'b1;
                e.loc = loc_of(o);
                e.old_live = 1'b0;
                e.new_live = 1'b1;
                e.new_state = o;
              end
            end
          end
          EV_MODIFY: begin
            if (!orders.exists(key)) begin
              err  = 1'b1;
              code = CNT_UNKNOWN;
            end else if (s.qty == 0) begin
              err  = 1'b1;
              code = CNT_QTY;
            end else begin
              order_t o;
              o = orders[key];
              e.ord = 1'b1;
              e.loc = loc_of(o);
              e.old_live = 1'b1;
              e.old_state = o;
              if (o.price == s.price) begin
                e.lop0 = make_lop(s.book, o.side, o.price, longint'(s.qty) - longint'(o.qty), 0);
              end else begin
                e.lop0 = make_lop(s.book, o.side, o.price, -longint'(o.qty), -1);
                e.lop1 = make_lop(s.book, o.side, s.price, longint'(s.qty), 1);
                n_moves++;
              end
              o.price     = s.price;
              o.qty       = s.qty;
              orders[key] = o;
              e.new_live  = 1'b1;
              e.new_state = o;
            end
          end
          EV_DELETE: begin
            if (!orders.exists(key)) begin
              err  = 1'b1;
              code = CNT_UNKNOWN;
            end else begin
              order_t o;
              o = orders[key];
              e.lop0 = make_lop(s.book, o.side, o.price, -longint'(o.qty), -1);
              e.ord = 1'b1;
              e.loc = loc_of(o);
              e.old_live = 1'b1;
              e.old_state = o;
              e.new_live = 1'b0;
              remove(key);
            end
          end
          EV_EXECUTE: begin
            if (!orders.exists(key)) begin
              err  = 1'b1;
              code = CNT_UNKNOWN;
            end else if (s.qty == 0) begin
              err  = 1'b1;
              code = CNT_QTY;
            end else begin
              order_t o;
              o = orders[key];
              e.ord = 1'b1;
              e.loc = loc_of(o);
              e.old_live = 1'b1;
              e.old_state = o;
              if (s.qty < o.qty) begin
                e.lop0 = make_lop(s.book, o.side, o.price, -longint'(s.qty), 0);
                o.qty = o.qty - s.qty;
                orders[key] = o;
                e.new_live = 1'b1;
                e.new_state = o;
              end else begin
                e.lop0 = make_lop(s.book, o.side, o.price, -longint'(o.qty), -1);
                e.new_live = 1'b0;
                remove(key);
                if (s.qty > o.qty) begin
                  err  = 1'b1;
                  code = CNT_QTY;
                end
              end
            end
          end
          EV_CLEAR: begin
            drop_book(s.book);
            advance(s.book);
            e.adv_clear[s.book] = 1'b1;
            e.meta.clear = 1'b1;
            e.meta.stale_clr[s.book] = 1'b1;
          end
          default: begin
          end
        endcase
      end

      e.meta.valid      = 1'b1;
      e.meta.feed       = s.feed;
      e.meta.seq        = s.seq;
      e.meta.seq_ok     = s.seq_ok;
      e.meta.beat       = s.apply;
      e.meta.book       = s.book;
      e.meta.stale_set  = s.stale_set;
      e.meta.bcmd       = s.bcmd;
      e.meta.bcmd.epoch = cmd_epoch;
      if (err) begin
        e.meta.stale_set[s.book] = 1'b1;
        e.cnt.valid = 1'b1;
        e.cnt.code = code;
        e.cnt.index = 4'(s.book);
        n_err[int'(code)]++;
      end
      return e;
    endfunction
  endclass

  tb_model m;

  // ---------------------------------------------------------------------------
  // WALK MODEL
  // ---------------------------------------------------------------------------
  // The walk is checked from outside: each location (set index or CAM entry)
  // is passed once, at a point between its last op seen unwalked and its first
  // op seen walked, and after every set index for a CAM entry. An order's
  // rebuild add is its state at that point, which its own walked bits fix.
  //
  // The set indices are passed in cyclic order from a start, and the CAM groups
  // in ascending order. The start is not seen, so the model keeps the arc of
  // starts that agree with every op so far. A set seen walked before a set seen
  // unwalked bounds the start to the arc after the unwalked set up to the
  // nearest walked one. A build that runs to its end starts the next one at the
  // same index, and after a reset or a build that a clear ended any start is taken.
  class build_c;
    slide_req_t req;
    longint     req_cycle;
    bit         fell;
    longint     fell_cycle;
    bit         pass_live       [ okey_t];
    order_t     pass_state      [ okey_t];
    bit         loc_passed[int];
    longint     loc_last0[int];
    bit         cam_seen;
    int         rb_seen         [rbkey_t];
    int         n_rb;
    int         start_lo;
    int         start_len;
    int         cam_group_max;
  endclass

  slide_req_t slides_q    [        $];  // accepted by the table, not started
  longint     slides_cycle[        $];
  build_c     cur;
  bit         tb_pending  [NUM_BOOKS];  // the ladder holds a slide of the book
  int         ck_epoch    [NUM_BOOKS];
  order_t     ck_orders   [    key_t];
  int         ck_count    [NUM_BOOKS];  // keys of each book in ck_orders

  // Starts of the next build, an arc of scan_len set indices from scan_lo
  int         scan_lo;
  int         scan_len;

  typedef struct {
    book_t  book;
    epoch_t epoch;
    longint due;
    bit     stale;
  } ladder_todo_t;

  ladder_todo_t todo_q           [$];
  bit           force_stale;
  bit           last_done_valid;
  book_t        last_done_book;
  longint       last_done_cycle;
  bit           walk_active_d;
  int           probe_set;
  int           probe_jump;
  key_t         probe_keys       [$];
  bit           wide_prices;
  bit           probe_cam;
  bit           random_stale;
  key_t         cam_keys         [$];
  bit           fixed_window;
  bit           walk_trace;

  int           n_builds;
  int           n_done;
  int           n_killed;
  int           n_dropped;
  int           n_skipped;
  int           n_walked_ops;
  int           n_cam_walked;
  int           n_meet;
  int           n_cam_meet;
  int           n_rb_enter;
  int           n_rb_beyond;
  int           n_order_checks;
  int           n_order_fails;
  longint       walk_cycles_max;
  longint       full_walk_cycles;
  bit           full_walk_armed;
  bit           wrap_probe_on;
  bit           wrap_probe_walked[key_t];  // walked bit of the last event on each key

  function automatic okey_t okey(key_t key, int loc);
    return {16'(loc), key};
  endfunction

  function automatic bit has_inflight_adv(book_t book);
    foreach (expect_q[i]) begin
      if (expect_q[i].adv_cmd[book] || expect_q[i].adv_clear[book]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Rebuild add of one order state for a slide, if any
  function automatic bit classify(slide_req_t req, order_t o, output rbkey_t rk);
    longint price;
    longint base;
    price = longint'(o.price);
    base  = longint'(req.base);
    rk    = '0;
    if (req.build[o.side] && price >= longint'(req.enter_lo) && price < longint'(req.enter_hi)) begin
      rk = {o.side, 1'b0, o.price, o.qty};
      return 1'b1;
    end
    if ((o.side == SIDE_BID && price >= base + NUM_TICKS) || (o.side == SIDE_ASK && price < base))
        begin
      rk = {o.side, 1'b1, o.price, 32'd0};
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void expected_adds(build_c b, ref int want[rbkey_t]);
    rbkey_t rk;
    foreach (b.pass_live[k]) begin
      if (b.pass_live[k] && classify(b.req, b.pass_state[k], rk)) begin
        want[rk] = want.exists(rk) ? want[rk] + 1 : 1;
      end
    end
    foreach (ck_orders[k]) begin
      if (k[BOOK_W+ORDER_ID_W-1:ORDER_ID_W] == b.req.book && !b.pass_live.exists(
              okey(k, loc_of(ck_orders[k]))
          ) && classify(
              b.req, ck_orders[k], rk
          )) begin
        want[rk] = want.exists(rk) ? want[rk] + 1 : 1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  logic   [63:0] kernel       [     $];  // IDs that fold to zero in both halves
  logic   [63:0] group_id     [GROUPS]                                          [GROUP_SIZE];
  logic   [25:0] pivot_image  [    26];
  logic   [63:0] pivot_comb   [    26];
  bit            pivot_have   [    26];
  key_t          recent_q     [     $];
  key_t          last_key;
  longint        cycle;
  seq_t          seq_count;
  longint        trace_lo = 1;
  longint        trace_hi = 0;

  // Both folds are linear over GF(2), so eliminate over the 64 unit IDs
  function automatic void build_kernel();
    foreach (pivot_have[p]) begin
      pivot_have[p] = 1'b0;
    end
    for (int i = 0; i < ORDER_ID_W; i++) begin
      logic [25:0] image;
      logic [63:0] comb;
      bit          placed;
      comb   = 64'd1 << i;
      image  = folds(comb);
      placed = 1'b0;
      for (int p = 25; p >= 0; p--) begin
        if (!placed && image[p]) begin
          if (pivot_have[p]) begin
            image = image ^ pivot_image[p];
            comb  = comb ^ pivot_comb[p];
          end else begin
            pivot_have[p]  = 1'b1;
            pivot_image[p] = image;
            pivot_comb[p]  = comb;
            placed         = 1'b1;
          end
        end
      end
      if (!placed) begin
        kernel.push_back(comb);
      end
    end
  endfunction

  function automatic logic [63:0] random_id();
    return {$urandom(), $urandom()};
  endfunction

  // A random ID that the placement rule puts at the given set index, or the
  // last one tried when no try fits
  function automatic logic [63:0] id_for_set(int index);
    logic [63:0] id;
    id = '0;
    for (int attempt = 0; attempt < 32; attempt++) begin
      logic [25:0] target;
      int s0, s1, free0, free1;
      target = {13'($urandom()), 13'($urandom())};
      target[SET_W-1:0] = SET_W'(index);
      if (attempt % 2 == 0) begin
        target[13+:SET_W] = SET_W'(index);
      end
      id = '0;
      for (int p = 25; p >= 0; p--) begin
        if (target[p] && pivot_have[p]) begin
          target = target ^ pivot_image[p];
          id     = id ^ pivot_comb[p];
        end
      end
      foreach (kernel[k]) begin
        if ($urandom_range(0, 1) == 1) begin
          id = id ^ kernel[k];
        end
      end
      s0    = m.set_of(0, id);
      s1    = m.set_of(1, id);
      free0 = NUM_WAYS - m.occupancy[0][s0];
      free1 = NUM_WAYS - m.occupancy[1][s1];
      if ((s0 == index && free0 >= free1 && free0 > 0) || (s1 == index && free1 > free0)) begin
        return id;
      end
    end
    return id;
  endfunction

  function automatic void build_groups();
    for (int g = 0; g < GROUPS; g++) begin
      logic [63:0] base;
      base = random_id();
      for (int m = 0; m < GROUP_SIZE; m++) begin
        logic [63:0] id;
        id = base;
        foreach (kernel[k]) begin
          if ($urandom_range(0, 1) == 1) begin
            id = id ^ kernel[k];
          end
        end
        group_id[g][m] = id;
      end
    end
  endfunction

  function automatic slot_t idle_slot();
    slot_t s;
    s = '0;
    return s;
  endfunction

  function automatic slot_t base_slot(ev_type_e ev_type, book_t book, logic [63:0] id,
                                      price_t price, qty_t qty);
    slot_t s;
    s            = '0;
    s.valid      = 1'b1;
    s.feed       = feed_t'($urandom_range(0, NUM_FEEDS - 1));
    s.seq        = seq_count;
    s.seq_ok     = 1'b1;
    s.apply      = 1'b1;
    s.book       = book;
    s.ev_type    = ev_type;
    s.order_id   = id;
    s.side       = side_e'($urandom_range(0, 1));
    s.price      = price;
    s.qty        = qty;
    s.bcmd.epoch = epoch_t'($urandom());  // ingress leaves the field to the order table
    return s;
  endfunction

  // Slide prices reach below the lowest base and above the highest window
  function automatic price_t slot_price();
    if (wide_prices) begin
      return price_t'(PRICE0 - NUM_TICKS / 2 + longint'($urandom_range(0, 3 * NUM_TICKS)));
    end
    return price_t'(32'd100 + 32'($urandom_range(0, 3)));
  endfunction

  function automatic key_t pick_key();
    int    r;
    book_t book;
    r    = $urandom_range(0, 99);
    book = book_t'($urandom_range(0, HOT_BOOKS - 1));
    if (r < 30) begin
      return last_key;
    end else if (r < 55 && recent_q.size() > 0) begin
      return recent_q[$urandom_range(0, recent_q.size()-1)];
    end else if (r < 90) begin
      return {book, group_id[$urandom_range(0, GROUPS-1)][$urandom_range(0, GROUP_SIZE-1)]};
    end
    return {book_t'($urandom_range(0, NUM_BOOKS - 1)), random_id()};
  endfunction

  function automatic slot_t event_slot(key_t key, int add_weight, int clear_weight);
    slot_t    s;
    int       r;
    ev_type_e ev_type;
    qty_t     qty;
    r = $urandom_range(0, 999);
    if (r < add_weight) begin
      ev_type = EV_ADD;
    end else if (r < add_weight + (1000 - clear_weight - add_weight) / 4) begin
      ev_type = EV_MODIFY;
    end else if (r < add_weight + (1000 - clear_weight - add_weight) / 2) begin
      ev_type = EV_DELETE;
    end else if (r < 1000 - clear_weight) begin
      ev_type = EV_EXECUTE;
    end else begin
      ev_type = EV_CLEAR;
    end
    qty = ($urandom_range(0, 19) == 0) ? '0 : qty_t'($urandom_range(1, 60));
    if (ev_type == EV_EXECUTE && m.orders.exists(key) && $urandom_range(0, 1) == 1) begin
      qty_t live;
      live = m.orders[key].qty;
      case ($urandom_range(
          0, 2
      ))
        0: qty = live;
        1: qty = live + 1;
        default: qty = (live > 1) ? live - 1 : live;
      endcase
    end
    if ($urandom_range(0, 7) == 0) begin
      qty = 32'hFFFF_FFF0 + qty_t'($urandom_range(0, 15));
    end
    s = base_slot(ev_type, key[BOOK_W+ORDER_ID_W-1:ORDER_ID_W], key[ORDER_ID_W-1:0], slot_price(),
                  qty);
    return s;
  endfunction

  function automatic slot_t random_slot(int add_weight, int clear_weight, int cmd_percent);
    slot_t s;
    s = event_slot(pick_key(), add_weight, clear_weight);
    if ($urandom_range(0, 99) < 4) begin
      s.apply  = 1'b0;
      s.seq_ok = 1'($urandom_range(0, 1));
    end
    if ($urandom_range(0, 99) < 4) begin
      s.stale_set = book_vec_t'($urandom());
    end
    if ($urandom_range(0, 99) < cmd_percent) begin
      s.bcmd.valid  = 1'b1;
      s.bcmd.ok     = ($urandom_range(0, 3) != 0);
      s.bcmd.status = s.bcmd.ok ? CMD_ST_OK : CMD_ST_BOUND;
      s.bcmd.kind   = bcmd_kind_e'($urandom_range(0, 3));
      s.bcmd.book   = book_t'($urandom_range(0, HOT_BOOKS - 1));
      s.bcmd.base   = price_t'($urandom());
      s.bcmd.tag    = tag_t'($urandom());
      // Slides come only from the ladder's own sequence
      if (s.bcmd.kind == BCMD_SLIDE) begin
        s.bcmd.ok = 1'b0;
      end
    end
    return s;
  endfunction

  // Events on the set index just ahead of the walk, or on the CAM
  function automatic slot_t probe_slot(book_t book);
    int   r;
    key_t key;
    r = $urandom_range(0, 99);
    if (probe_cam && cam_keys.size() > 0) begin
      price_t price;
      key   = cam_keys[$urandom_range(0, cam_keys.size()-1)];
      price = price_t'(PRICE0 + longint'($urandom_range(0, NUM_TICKS - 1)));
      if (m.orders.exists(key)) begin
        return
            base_slot(EV_MODIFY, book, key[ORDER_ID_W-1:0], price, qty_t'($urandom_range(1, 60)));
      end
      return event_slot(key, 1000, 0);
    end
    if (r < 45 || probe_keys.size() == 0) begin
      key = {book, id_for_set(probe_set)};
      probe_keys.push_back(key);
      if (probe_keys.size() > 32) begin
        void'(probe_keys.pop_front());
      end
      return event_slot(key, 1000, 0);
    end else if (r < 75) begin
      return event_slot(probe_keys[$], 0, 0);
    end else if (r < 90) begin
      return event_slot(probe_keys[$urandom_range(0, probe_keys.size()-1)], 0, 0);
    end
    key = {book, group_id[$urandom_range(0, GROUPS-1)][$urandom_range(0, GROUP_SIZE-1)]};
    return event_slot(key, 500, 0);
  endfunction

  function automatic slot_t slide_slot(book_t book);
    slot_t s;
    s = base_slot(
        EV_ADD,
        book_t'($urandom_range(
            0, NUM_BOOKS - 1
        )),
        random_id(),
        slot_price(),
        qty_t'($urandom_range(
            1, 60))
    );
    s.bcmd.valid = 1'b1;
    s.bcmd.ok = 1'b1;
    s.bcmd.status = CMD_ST_OK;
    s.bcmd.kind = BCMD_SLIDE;
    s.bcmd.book = book;
    s.bcmd.shift = 13'sd64;
    s.bcmd.tag = tag_t'($urandom());
    tb_pending[book] = 1'b1;
    return s;
  endfunction

  // Every slot goes through one driver, so the model is called from one place
  slot_t drive_slot;
  int    drive_gap;
  event  drive_go;
  event  drive_done;

  task automatic send(slot_t s, int gap);
    drive_slot = s;
    drive_gap  = gap;
    ->drive_go;
    @(drive_done);
  endtask

  // Drive one slot now and the model with it, then idle for gap - 1 cycles
  initial begin
    forever begin
      slot_t s;
      int    gap;
      @(drive_go);
      s   = drive_slot;
      gap = drive_gap;
      begin
        expect_t e;
        if (trace_lo <= seq_count && seq_count <= trace_hi) begin
          $display(
              "seq %0d gap %0d type %0d apply %0d book %0d id %h price %0d qty %0d cmd %0d/%0d/%0d/%0d",
              seq_count, gap, s.ev_type, s.apply, s.book, s.order_id, s.price, s.qty, s.bcmd.valid,
              s.bcmd.ok, s.bcmd.kind, s.bcmd.book);
        end
        slot <= s;
        e = m.model(s);
        e.cycle = cycle + LATENCY + 1;  // the checker samples one edge after the output
        expect_q.push_back(e);
        seq_count = seq_count + 1;
        last_key  = {s.book, s.order_id};
        if (s.ev_type == EV_ADD) begin
          recent_q.push_back(last_key);
          if (recent_q.size() > 64) begin
            void'(recent_q.pop_front());
          end
        end
        @(posedge clk);
        slot <= idle_slot();
        repeat (gap - 1) @(posedge clk);
      end
      ->drive_done;
    end
  end

  function automatic int random_gap();
    int r;
    r = $urandom_range(0, 99);
    if (r < 80) begin
      return 2;
    end else if (r < 95) begin
      return 3;
    end
    return $urandom_range(4, 9);
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKER
  // ---------------------------------------------------------------------------
  int   passed;
  int   failed;
  logic lop1_due;
  lop_t lop1_expect;
  logic lop1_walked;

  function automatic string lop_text(lop_t op);
    if (!op.valid) begin
      return "none";
    end
    return $sformatf(
        "book %0d side %0d price %0d qty %0d count %0d",
        int'(op.book),
        int'(op.side),
        longint'(op.price),
        longint'(op.qty_delta),
        int'(op.count_delta)
    );
  endfunction

  // The walked bit is checked on its own
  function automatic bit lop_equal(lop_t got, lop_t want);
    lop_t plain;
    if (!want.valid) begin
      return !got.valid && !got.walked;
    end
    plain        = got;
    plain.walked = 1'b0;
    return plain == want;
  endfunction

  function automatic void fail(string what);
    failed++;
    if (failed <= 20) begin
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void ck_put(key_t key, order_t o);
    if (!ck_orders.exists(key)) begin
      ck_count[key[BOOK_W+ORDER_ID_W-1:ORDER_ID_W]]++;
    end
    ck_orders[key] = o;
  endfunction

  function automatic void ck_remove(key_t key);
    if (ck_orders.exists(key)) begin
      ck_count[key[BOOK_W+ORDER_ID_W-1:ORDER_ID_W]]--;
      ck_orders.delete(key);
    end
  endfunction

  // Return at once for an empty book, because a run of clears would otherwise
  // walk every live order of the full table once a slot
  function automatic void drop_ck_book(book_t book);
    key_t keys[$];
    if (ck_count[book] == 0) begin
      return;
    end
    foreach (ck_orders[k]) begin
      if (k[BOOK_W+ORDER_ID_W-1:ORDER_ID_W] == book) begin
        keys.push_back(k);
      end
    end
    foreach (keys[i]) begin
      ck_orders.delete(keys[i]);
    end
    ck_count[book] = 0;
  endfunction

  // Epoch advance seen at the output: the build of the book ends with what it
  // sent so far, and a waiting slide of the book is dropped
  function automatic void ck_advance(book_vec_t books);
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (books[b]) begin
        if (cur != null && cur.req.book == book_t'(b)) begin
          int want[rbkey_t];
          if (!cur.fell) begin
            fail($sformatf("clear or removal of book %0d did not end its build", b));
          end
          expected_adds(cur, want);
          foreach (cur.rb_seen[k]) begin
            if (!want.exists(k) || want[k] < cur.rb_seen[k]) begin
              fail($sformatf("ended build of book %0d sent add %h that no order had", b, k));
            end
          end
          n_killed++;
          scan_lo  = 0;
          scan_len = HALF_SETS;
          if (walk_trace) begin
            $display("cycle %0d: build of book %0d ended by a clear", cycle, b);
          end
          cur = null;
          tb_pending[b] = 1'b0;
        end
        for (int i = slides_q.size() - 1; i >= 0; i--) begin
          if (slides_q[i].book == book_t'(b)) begin
            slides_q.delete(i);
            slides_cycle.delete(i);
            n_skipped++;
            tb_pending[b] = 1'b0;
          end
        end
        drop_ck_book(book_t'(b));
        ck_epoch[b] = (ck_epoch[b] + 1) % EPOCH_MOD;
      end
    end
  endfunction

  // Keep the starts of the build that also lie in the arc of len indices from lo.
  // Of two pieces the hull is kept, which only loses strength.
  function automatic bit narrow_start(build_c b, int lo, int len);
    int rel;
    int hi;
    int wrap_hi;
    int keep_lo;
    int keep_hi;
    if (b.start_len == HALF_SETS) begin
      b.start_lo  = lo % HALF_SETS;
      b.start_len = len;
      return 1'b1;
    end
    rel     = (lo - b.start_lo + HALF_SETS) % HALF_SETS;
    hi      = rel + len - 1;
    wrap_hi = hi - HALF_SETS;
    if (rel < b.start_len) begin
      keep_lo = (wrap_hi >= 0) ? 0 : rel;
      keep_hi = (hi < b.start_len - 1) ? hi : b.start_len - 1;
    end else if (wrap_hi >= 0) begin
      keep_lo = 0;
      keep_hi = (wrap_hi < b.start_len - 1) ? wrap_hi : b.start_len - 1;
    end else begin
      return 1'b0;
    end
    b.start_lo  = (b.start_lo + keep_lo) % HALF_SETS;
    b.start_len = keep_hi - keep_lo + 1;
    return 1'b1;
  endfunction

  // A set seen unwalked must come after every set seen walked in the scan
  function automatic void check_set_order(expect_t e);
    int next;
    next = e.loc;
    if (!(cur.loc_passed.next(next) && next < HALF_SETS)) begin
      if (!(cur.loc_passed.first(next) && next < HALF_SETS)) begin
        return;
      end
    end
    n_order_checks++;
    if (!narrow_start(cur, e.loc + 1, (next - e.loc + HALF_SETS) % HALF_SETS)) begin
      n_order_fails++;
      fail($sformatf(
           "seq %0d set %0d not passed after set %0d was, out of cyclic order",
           e.meta.seq,
           e.loc,
           next
           ));
    end
  endfunction

  function automatic void check_walked(expect_t e, bit walked);
    book_t book;
    bit    own;
    bit    cam;
    okey_t ok;
    book = e.key[BOOK_W+ORDER_ID_W-1:ORDER_ID_W];
    own  = (cur != null) && !cur.fell && (cur.req.book == book);
    if (!own) begin
      if (walked && !(last_done_valid && last_done_book == book
                      && cycle <= last_done_cycle + GRACE)) begin
        fail($sformatf("seq %0d walked with no build of book %0d", e.meta.seq, book));
      end
      return;
    end
    cam = (e.loc >= HALF_SETS);
    ok  = okey(e.key, e.loc);
    if (walked) begin
      n_walked_ops++;
      if (cam) begin
        n_cam_walked++;
      end
      if (!cur.pass_live.exists(ok)) begin
        cur.pass_live[ok]  = e.old_live;
        cur.pass_state[ok] = e.old_state;
      end
      if (!cur.loc_passed.exists(
              e.loc
          ) && cur.loc_last0.exists(
              e.loc
          ) && cycle - cur.loc_last0[e.loc] <= 4) begin
        n_meet++;
        if (cam) begin
          n_cam_meet++;
        end
      end
      cur.loc_passed[e.loc] = 1'b1;
      if (cam) begin
        cur.cam_seen = 1'b1;
        if ((e.loc - HALF_SETS) / CAM_GROUP > cur.cam_group_max) begin
          cur.cam_group_max = (e.loc - HALF_SETS) / CAM_GROUP;
        end
      end
      if (!cam && e.loc == probe_set) begin
        probe_set  = (probe_set + probe_jump) % HALF_SETS;
        probe_jump = (2 * probe_jump < HALF_SETS / 4) ? 2 * probe_jump : probe_jump;
      end
    end else begin
      if (cur.pass_live.exists(ok)) begin
        fail($sformatf("seq %0d order walked before, now not", e.meta.seq));
      end
      if (cur.loc_passed.exists(e.loc)) begin
        fail($sformatf("seq %0d location %0d passed before, now not", e.meta.seq, e.loc));
      end
      if (!cam && cur.cam_seen) begin
        fail($sformatf("seq %0d set %0d not passed after the CAM was", e.meta.seq, e.loc));
      end
      if (cam && (e.loc - HALF_SETS) / CAM_GROUP < cur.cam_group_max) begin
        n_order_fails++;
        fail($sformatf(
             "seq %0d CAM entry %0d not passed after CAM group %0d was",
             e.meta.seq,
             e.loc - HALF_SETS,
             cur.cam_group_max
             ));
      end
      if (!cam) begin
        check_set_order(e);
      end
      cur.loc_last0[e.loc] = cycle;
      if (e.loc == probe_set) begin
        probe_jump = 1;
      end
    end
  endfunction

  // Slot outputs and the walk bookkeeping of their events
  function automatic void check_slot(expect_t e);
    bit good;
    good = 1'b1;
    if (e.cycle != cycle) begin
      fail($sformatf("o_meta at cycle %0d, expected %0d", cycle, e.cycle));
      good = 1'b0;
    end
    if (meta != e.meta) begin
      fail($sformatf("seq %0d meta %h, expected %h", e.meta.seq, meta, e.meta));
      good = 1'b0;
    end
    if (!lop_equal(lop, e.lop0)) begin
      fail($sformatf(
           "seq %0d first operation %s, expected %s", e.meta.seq, lop_text(lop), lop_text(e.lop0)));
      good = 1'b0;
    end
    if (cnt.valid != e.cnt.valid || (e.cnt.valid && cnt != e.cnt)) begin
      fail($sformatf(
           "seq %0d count %0d/%0d, expected %0d/%0d",
           e.meta.seq,
           cnt.valid,
           cnt.code,
           e.cnt.valid,
           e.cnt.code
           ));
      good = 1'b0;
    end
    if (good) begin
      passed++;
    end

    if (e.adv_cmd != '0) begin
      ck_advance(e.adv_cmd);
    end
    if (e.ord && e.lop0.valid) begin
      check_walked(e, lop.walked);
      if (e.new_live) begin
        ck_put(e.key, e.new_state);
      end else begin
        ck_remove(e.key);
      end
      if (wrap_probe_on && wrap_probe_walked.exists(e.key)) begin
        wrap_probe_walked[e.key] = lop.walked;
      end
    end
    if (e.adv_clear != '0) begin
      ck_advance(e.adv_clear);
    end
    if (e.slide_cmd) begin
      ladder_todo_t t;
      t.book  = e.meta.bcmd.book;
      t.epoch = meta.bcmd.epoch;
      t.due   = cycle + longint'($urandom_range(1, 6));
      t.stale = force_stale || (random_stale && $urandom_range(0, 9) == 0);
      todo_q.push_back(t);
      if (walk_trace) begin
        $display("cycle %0d: slide of book %0d in seq %0d", cycle, t.book, e.meta.seq);
      end
    end
  endfunction

  function automatic void check_rb_add();
    rbkey_t rk;
    if (!rb_add.valid) begin
      return;
    end
    if (cur == null || cur.fell || rb_add.book != cur.req.book) begin
      fail($sformatf("rebuild add of book %0d outside its build", rb_add.book));
      return;
    end
    rk = {rb_add.side, rb_add.beyond, rb_add.price, rb_add.beyond ? 32'd0 : rb_add.qty};
    cur.rb_seen[rk] = cur.rb_seen.exists(rk) ? cur.rb_seen[rk] + 1 : 1;
    cur.n_rb++;
    if (rb_add.beyond) begin
      n_rb_beyond++;
    end else begin
      n_rb_enter++;
    end
  endfunction

  function automatic void finish_build();
    int     want   [rbkey_t];
    longint took;
    int     errors;
    expected_adds(cur, want);
    errors = 0;
    foreach (want[k]) begin
      if (!cur.rb_seen.exists(k) || cur.rb_seen[k] != want[k]) begin
        errors++;
        if (errors <= 4) begin
          fail($sformatf(
               "book %0d add %h sent %0d times, expected %0d",
               cur.req.book,
               k,
               cur.rb_seen.exists(
                   k
               ) ? cur.rb_seen[k] : 0,
               want[k]
               ));
        end
      end
    end
    foreach (cur.rb_seen[k]) begin
      if (!want.exists(k)) begin
        errors++;
        if (errors <= 4) begin
          fail($sformatf(
               "book %0d add %h sent %0d times, expected none", cur.req.book, k, cur.rb_seen[k]));
        end
      end
    end
    if (errors == 0) begin
      passed++;
    end
    took = cycle - cur.req_cycle;
    if (took > walk_cycles_max) begin
      walk_cycles_max = took;
    end
    if (full_walk_armed) begin
      full_walk_cycles = took;
      full_walk_armed  = 1'b0;
      $display("walk latency of a full table (%0d adds): %0d cycles, figure %0d", cur.n_rb, took,
               WALK_BUDGET);
      if (HALF_SETS > 64 && cur.n_rb != CAPACITY) begin
        fail($sformatf("walk of the full table sent %0d adds, expected %0d", cur.n_rb, CAPACITY));
      end
    end
    n_done++;
    if (walk_trace) begin
      $display("cycle %0d: walk done of book %0d after %0d cycles, %0d adds", cycle, cur.req.book,
               took, cur.n_rb);
    end
    scan_lo = cur.start_lo;
    scan_len = cur.start_len;
    last_done_valid = 1'b1;
    last_done_book = cur.req.book;
    last_done_cycle = cycle;
    tb_pending[cur.req.book] = 1'b0;
    cur = null;
  endfunction

  function automatic void check_walk_state();
    if (walk_done.valid) begin
      if (cur == null || cur.fell) begin
        fail($sformatf("walk done of book %0d with no build", walk_done.book));
      end else if (walk_done.book != cur.req.book) begin
        fail($sformatf("walk done of book %0d, building %0d", walk_done.book, cur.req.book));
      end else begin
        finish_build();
      end
      if (walk_active) begin
        fail("walk still active with its walk done");
      end
    end else if (walk_active_d && !walk_active) begin
      if (cur == null) begin
        fail("walk ended with no build");
      end else begin
        cur.fell       = 1'b1;
        cur.fell_cycle = cycle;
      end
    end
    if (cur != null && cur.fell && cycle > cur.fell_cycle + 3) begin
      fail($sformatf("build of book %0d ended with no walk done and no clear", cur.req.book));
      cur      = null;
      scan_lo  = 0;
      scan_len = HALF_SETS;
    end

    // A new build takes the oldest waiting slide. One whose clear is still
    // inside the table was dropped there already.
    if (walk_active && (!walk_active_d || walk_done.valid)) begin
      while (slides_q.size() > 0 && slides_q[0].book != walk_book && has_inflight_adv(
          slides_q[0].book
      )) begin
        tb_pending[slides_q[0].book] = 1'b0;
        void'(slides_q.pop_front());
        void'(slides_cycle.pop_front());
        n_skipped++;
      end
      if (cur != null) begin
        fail($sformatf("build of book %0d started during build of %0d", walk_book, cur.req.book));
      end else if (slides_q.size() == 0 || slides_q[0].book != walk_book) begin
        fail($sformatf(
             "build of book %0d started, expected %0d",
             walk_book,
             (slides_q.size() == 0) ? -1 : int'(slides_q[0].book)
             ));
      end else begin
        cur               = new();
        cur.req           = slides_q.pop_front();
        cur.req_cycle     = slides_cycle.pop_front();
        cur.fell          = 1'b0;
        cur.cam_seen      = 1'b0;
        cur.n_rb          = 0;
        cur.start_lo      = scan_lo;
        cur.start_len     = scan_len;
        cur.cam_group_max = -1;
        n_builds++;
        if (walk_trace) begin
          $display("cycle %0d: build of book %0d starts", cycle, walk_book);
        end
      end
    end
  endfunction

  // The ladder's side of a slide: a request a few cycles after the command's slot
  function automatic slide_req_t next_request();
    slide_req_t req;
    req = '0;
    for (int i = 0; i < todo_q.size(); i++) begin
      if (todo_q[i].due <= cycle) begin
        ladder_todo_t t;
        longint       base;
        t = todo_q[i];
        if (has_inflight_adv(t.book)) begin
          todo_q[i].due = cycle + 1;
          return req;
        end
        todo_q.delete(i);
        base         = PRICE0 + LEAF_BITS * longint'($urandom_range(0, 4));
        req.valid    = 1'b1;
        req.book     = t.book;
        req.epoch    = t.stale ? t.epoch - 1'b1 : t.epoch;
        req.base     = price_t'(base);
        req.build    = 2'($urandom_range(1, 3));
        req.enter_lo = price_t'(($urandom_range(0, 1) == 1) ? base + NUM_TICKS / 2 : base);
        req.enter_hi = req.enter_lo + price_t'(NUM_TICKS / 2);
        if (full_walk_armed || fixed_window) begin
          req.base     = price_t'(PRICE0);
          req.enter_lo = price_t'(PRICE0);
          req.enter_hi = price_t'(PRICE0 + NUM_TICKS);
          req.build    = 2'b11;
        end
        if (walk_trace) begin
          $display("cycle %0d: request book %0d epoch %0d, table epoch %0d", cycle, req.book,
                   req.epoch, ck_epoch[t.book]);
        end
        if (int'(req.epoch) == ck_epoch[t.book]) begin
          slides_q.push_back(req);
          slides_cycle.push_back(cycle);
        end else begin
          n_dropped++;
          tb_pending[t.book] = 1'b0;
        end
        return req;
      end
    end
    return req;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lop1_due      <= 1'b0;
      cycle         <= 0;
      slide_req     <= '0;
      walk_active_d <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      check_rb_add();
      if (lop1_due) begin
        lop1_due <= 1'b0;
        if (meta.valid || cnt.valid) begin
          fail("slot output in the second cycle of a slot");
        end
        if (lop_equal(lop, lop1_expect)) begin
          passed++;
        end else begin
          fail($sformatf("second operation %s, expected %s", lop_text(lop), lop_text(lop1_expect)));
        end
        if (lop.valid && lop.walked != lop1_walked) begin
          fail("the two operations of a modify differ in the walked bit");
        end
      end else if (meta.valid) begin
        if (expect_q.size() == 0) begin
          fail("slot output with no slot driven");
        end else begin
          expect_t e;
          e = expect_q.pop_front();
          check_slot(e);
          lop1_due    <= 1'b1;
          lop1_expect <= e.lop1;
          lop1_walked <= lop.walked;
        end
      end else if (lop.valid || cnt.valid) begin
        fail("operation or count outside a slot");
      end
      check_walk_state();
      walk_active_d <= walk_active;
      slide_req     <= next_request();
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic wait_sweep();
    longint waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
    end
    if (waited > HALF_SETS + 4) begin
      fail($sformatf("sweep took %0d cycles", waited));
    end else begin
      passed++;
    end
    @(posedge clk);
  endtask

  task automatic reset_and_sweep();
    rst_n = 1'b0;
    slot  = idle_slot();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_sweep();
  endtask

  function automatic void clear_model();
    expect_q.delete();
    m.clear();
    recent_q.delete();
    probe_keys.delete();
    ck_orders.delete();
    slides_q.delete();
    slides_cycle.delete();
    todo_q.delete();
    for (int b = 0; b < NUM_BOOKS; b++) begin
      ck_epoch[b]   = 0;
      ck_count[b]   = 0;
      tb_pending[b] = 1'b0;
    end
    cur             = null;
    scan_lo         = 0;
    scan_len        = HALF_SETS;
    last_done_valid = 1'b0;
    probe_set       = 0;
    probe_jump      = 1;
  endfunction

  // Reset with slots still in the pipeline, then start from an empty table
  task automatic mid_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    clear_model();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_sweep();
  endtask

  // Cases of the "Requests that meet" table and the order-event checks
  task automatic directed();
    logic [63:0] a, b;
    book_t book;
    a    = group_id[0][0];
    b    = group_id[0][1];
    book = book_t'(0);
    // add then modify, delete and a double delete, back to back
    send(base_slot(EV_ADD, book, a, 32'd100, 32'd10), 2);
    send(base_slot(EV_MODIFY, book, a, 32'd100, 32'd12), 2);
    send(base_slot(EV_MODIFY, book, a, 32'd101, 32'd7), 2);
    send(base_slot(EV_EXECUTE, book, a, 32'd0, 32'd3), 2);
    send(base_slot(EV_DELETE, book, a, 32'd0, 32'd0), 2);
    send(base_slot(EV_DELETE, book, a, 32'd0, 32'd0), 2);
    // adds to one set pair in flight, until both sets, the CAM and then the table are full
    for (int m = 0; m < GROUP_SIZE; m++) begin
      send(base_slot(EV_ADD, book, group_id[1][m], 32'd100, 32'd5), 2);
    end
    for (int m = 0; m < GROUP_SIZE; m++) begin
      send(base_slot(EV_ADD, book_t'(1), group_id[1][m], 32'd100, 32'd5), 2);
    end
    // duplicate add, zero quantities, execute above, equal and below
    send(base_slot(EV_ADD, book, group_id[1][0], 32'd100, 32'd5), 2);
    send(base_slot(EV_ADD, book, b, 32'd100, 32'd0), 2);
    send(base_slot(EV_MODIFY, book, group_id[1][0], 32'd100, 32'd0), 2);
    send(base_slot(EV_EXECUTE, book, group_id[1][0], 32'd100, 32'd0), 2);
    send(base_slot(EV_EXECUTE, book, group_id[1][0], 32'd100, 32'd9), 2);
    send(base_slot(EV_EXECUTE, book, group_id[1][1], 32'd100, 32'd5), 2);
    send(base_slot(EV_EXECUTE, book, group_id[1][2], 32'd100, 32'd4), 2);
    // clear-book right behind an add of the book, then the freed ways are reused
    send(base_slot(EV_ADD, book, b, 32'd100, 32'd5), 2);
    send(base_slot(EV_CLEAR, book, 64'd0, 32'd0, 32'd0), 2);
    send(base_slot(EV_DELETE, book, b, 32'd0, 32'd0), 2);
    for (int m = 0; m < GROUP_SIZE; m++) begin
      send(base_slot(EV_ADD, book, group_id[1][m], 32'd100, 32'd6), 2);
    end
    // remove-instrument command in the slot of an add of the same book
    begin
      slot_t s;
      s = base_slot(EV_ADD, book_t'(1), b, 32'd100, 32'd8);
      s.bcmd.valid = 1'b1;
      s.bcmd.ok    = 1'b1;
      s.bcmd.kind  = BCMD_REMOVE_INSTR;
      s.bcmd.book  = book_t'(1);
      send(s, 3);
      send(base_slot(EV_ADD, book_t'(1), group_id[1][0], 32'd100, 32'd8), 2);
    end
    send(base_slot(EV_CLEAR, book, 64'd0, 32'd0, 32'd0), 2);
    send(base_slot(EV_CLEAR, book_t'(1), 64'd0, 32'd0, 32'd0), 4);
  endtask

  // Two epoch steps a slot for more than a full epoch cycle: an entry that
  // the walk failed to empty would come back to life
  task automatic epoch_wrap();
    book_t book;
    book = book_t'(0);
    for (int m = 0; m < 8; m++) begin
      send(base_slot(EV_ADD, book, group_id[2][m], 32'd100, 32'd5), 2);
      send(base_slot(EV_ADD, book, random_id(), 32'd100, 32'd5), 2);
    end
    for (int i = 0; i < WRAP_CLEARS; i++) begin
      slot_t s;
      s = base_slot(EV_CLEAR, book, 64'd0, 32'd0, 32'd0);
      s.bcmd.valid = 1'b1;
      s.bcmd.ok    = 1'b1;
      s.bcmd.kind  = BCMD_ADD_INSTR;
      s.bcmd.book  = book;
      send(s, 2);
    end
    for (int m = 0; m < 8; m++) begin
      send(base_slot(EV_DELETE, book, group_id[2][m], 32'd0, 32'd0), 2);
    end
  endtask

  // ---------------------------------------------------------------------------
  // SLIDE SEQUENCES
  // ---------------------------------------------------------------------------
  // Load at one event every 2 cycles, probing the walk of the building book.
  // One process makes the slots for every caller. Verilator inlines each call
  // of a task, and the initial block grew to one C++ function of 80,000 lines.
  int   traffic_slots;
  int   traffic_probe;
  event traffic_go;
  event traffic_done;

  task automatic traffic(int slots, int probe_percent);
    traffic_slots = slots;
    traffic_probe = probe_percent;
    ->traffic_go;
    @(traffic_done);
  endtask

  initial begin
    forever begin
      @(traffic_go);
      for (int i = 0; i < traffic_slots; i++) begin
        if (cur != null && !cur.fell && $urandom_range(0, 99) < traffic_probe) begin
          send(probe_slot(cur.req.book), 2);
        end else begin
          send(random_slot(500, 0, 0), 2);
        end
      end
      ->traffic_done;
    end
  end

  task automatic wait_build(book_t book, bit started);
    int waited;
    waited = 0;
    while ((cur == null || cur.req.book != book) == started && waited < 2 * WALK_BUDGET) begin
      traffic(1, 0);
      waited++;
    end
    if (waited >= 2 * WALK_BUDGET) begin
      fail($sformatf("build of book %0d did not %s", book, started ? "start" : "end"));
    end
  endtask

  task automatic wait_all_builds();
    int waited;
    traffic(LATENCY + 2, 0);
    waited = 0;
    while ((cur != null || slides_q.size() != 0 || todo_q.size() != 0)
           && waited < 8 * WALK_BUDGET) begin
      traffic(1, 50);
      waited++;
    end
    if (waited >= 8 * WALK_BUDGET) begin
      fail("slides still waiting");
    end
    traffic(LATENCY, 0);
  endtask

  function automatic slot_t clear_slot(book_t book);
    return base_slot(EV_CLEAR, book, 64'd0, 32'd0, 32'd0);
  endfunction

  task automatic fill_books(int per_book);
    for (int i = 0; i < per_book; i++) begin
      for (int b = 0; b < HOT_BOOKS; b++) begin
        send(base_slot(EV_ADD, book_t'(b), random_id(), slot_price(), qty_t'($urandom_range(1, 60))
             ), 2);
      end
    end
    for (int m = 0; m < GROUP_SIZE; m++) begin
      send(base_slot(
           EV_ADD,
           book_t'(m % HOT_BOOKS),
           group_id[3][m],
           slot_price(),
           qty_t'($urandom_range(
               1, 60))
           ), 2);
    end
  endtask

  task automatic slide_directed();
    book_t b0, b1;
    b0 = book_t'(0);
    b1 = book_t'(1);
    fill_books((HALF_SETS > 64) ? 1500 : 6);

    // A request that a clear overtook, and one with an old epoch
    send(slide_slot(b0), 2);
    send(clear_slot(b0), 2);
    traffic(16, 0);
    force_stale = 1'b1;
    send(slide_slot(b1), 2);
    traffic(16, 0);
    force_stale = 1'b0;
    wait_all_builds();

    // Slides of two books in order
    send(slide_slot(b1), 2);
    send(slide_slot(b0), 2);
    wait_all_builds();

    // A clear of the book being built, while the next one waits
    send(slide_slot(b0), 2);
    send(slide_slot(b1), 2);
    wait_build(b0, 1'b1);
    traffic((HALF_SETS > 64) ? 2000 : 3, 60);
    send(clear_slot(b0), 2);
    wait_all_builds();

    // A clear of the waiting book, then a removal of the book being built
    for (int attempt = 0; attempt < 20; attempt++) begin
      int skipped;
      int waited;
      skipped = n_skipped;
      fill_books((HALF_SETS > 64) ? 300 : 4);
      send(slide_slot(b0), 2);
      send(slide_slot(b1), 2);
      waited = 0;
      while (!(cur != null && cur.req.book == b0 && slides_q.size() > 0 && slides_q[0].book == b1)
             && waited < 40) begin
        traffic(1, 0);
        waited++;
      end
      send(clear_slot(b1), 2);
      traffic((HALF_SETS > 64) ? 1000 : 2, 60);
      begin
        slot_t s;
        s = base_slot(EV_ADD, b0, random_id(), slot_price(), 32'd5);
        s.bcmd.valid = 1'b1;
        s.bcmd.ok    = 1'b1;
        s.bcmd.kind  = BCMD_REMOVE_INSTR;
        s.bcmd.book  = b0;
        send(s, 2);
      end
      wait_all_builds();
      if (n_skipped > skipped) begin
        break;
      end
    end

    // Every CAM entry holds an entering order of the book being built, and
    // events keep hitting them while the walk passes
    for (int attempt = 0; attempt < 4 && n_cam_meet == 0; attempt++) begin
      for (int b = 0; b < HOT_BOOKS; b++) begin
        send(clear_slot(book_t'(b)), 2);
      end
      cam_keys.delete();
      for (int g = 4; g < 6; g++) begin
        for (int i = 0; i < GROUP_SIZE; i++) begin
          key_t   key;
          price_t price;
          key   = {b0, group_id[g][i]};
          price = price_t'(PRICE0 + longint'($urandom_range(0, NUM_TICKS - 1)));
          send(base_slot(EV_ADD, b0, group_id[g][i], price, qty_t'($urandom_range(1, 60))), 2);
          // One order in the first and one in the last CAM group take the events
          if (m.orders.exists(
                  key
              ) && m.orders[key].half == 2 &&
                  (m.orders[key].set == 0 || m.orders[key].set == CAM_DEPTH - 1)) begin
            cam_keys.push_back(key);
          end
        end
      end
      fixed_window = 1'b1;
      probe_cam    = 1'b1;
      send(slide_slot(b0), 2);
      wait_build(b0, 1'b1);
      for (int i = 0; i < 4 * WALK_BUDGET && cur != null; i++) begin
        traffic(1, 100);
      end
      probe_cam    = 1'b0;
      fixed_window = 1'b0;
      wait_all_builds();
    end
  endtask

  task automatic slide_random();
    random_stale = 1'b1;
    for (int i = 0; i < SLIDE_SLOTS; i++) begin
      int r;
      r = $urandom_range(0, 99999);
      if (r < ((HALF_SETS > 64) ? 40 : 2000)) begin
        book_t b;
        b = book_t'($urandom_range(0, HOT_BOOKS - 1));
        if (!tb_pending[b]) begin
          send(slide_slot(b), 2);
          continue;
        end
      end else if (r < ((HALF_SETS > 64) ? 45 : 2300)) begin
        send(clear_slot(book_t'($urandom_range(0, HOT_BOOKS - 1))), 2);
        continue;
      end
      if (cur != null && !cur.fell && $urandom_range(0, 99) < 60) begin
        send(probe_slot(cur.req.book), ($urandom_range(0, 9) == 0) ? 3 : 2);
      end else begin
        send(random_slot(450, 0, 0), ($urandom_range(0, 9) == 0) ? 3 : 2);
      end
    end
    random_stale = 1'b0;
    wait_all_builds();
  endtask

  // Every way and CAM entry holds an entering order of one book
  task automatic full_table_walk();
    book_t other;
    int    waited;
    mid_reset();
    other = book_t'(1);
    for (int i = 0; i < CAPACITY; i++) begin
      send(base_slot(
           EV_ADD,
           book_t'(0),
           64'(i),
           price_t'(PRICE0 + longint'($urandom_range(
               0, NUM_TICKS - 1
           ))),
           qty_t'($urandom_range(
               1, 60))
           ), 2);
    end
    if (HALF_SETS > 64 && m.book_orders[0] != CAPACITY) begin
      fail($sformatf("full table holds %0d orders, expected %0d", m.book_orders[0], CAPACITY));
    end
    full_walk_armed = 1'b1;
    send(slide_slot(book_t'(0)), 2);
    waited = 0;
    while (full_walk_armed && waited < 4 * WALK_BUDGET + 1000) begin
      // Modifies keep every order of the book entering, so each gives one add
      if ($urandom_range(0, 3) == 0) begin
        send(base_slot(
             EV_MODIFY,
             book_t'(0),
             64'($urandom_range(
                 0, CAPACITY - 1
             )),
             price_t'(PRICE0 + longint'($urandom_range(
                 0, NUM_TICKS - 1
             ))),
             qty_t'($urandom_range(
                 1, 60))
             ), 2);
      end else begin
        send(event_slot({other, 64'($urandom_range(0, 4095))}, 300, 0), 2);
      end
      waited++;
    end
    if (full_walk_armed) begin
      fail("walk of the full table did not finish");
      full_walk_armed = 1'b0;
    end else if (HALF_SETS > 64) begin
      if (full_walk_cycles > WALK_BUDGET) begin
        fail($sformatf(
             "walk of the full table took %0d cycles, figure %0d", full_walk_cycles, WALK_BUDGET));
      end else begin
        passed++;
      end
    end else begin
      $display("walk figure not checked at this size, it holds for the full table");
    end
    traffic(LATENCY, 0);
  endtask

  // In-window modify of a book-0 order, so that every order still gives one add
  function automatic slot_t dense_modify(logic [63:0] id);
    return base_slot(EV_MODIFY, book_t'(0), id,
                     price_t'(PRICE0 + longint'($urandom_range(0, NUM_TICKS - 1))),
                     qty_t'($urandom_range(1, 60)));
  endfunction

  function automatic int wrap_set(int j);
    return (1 + j) % HALF_SETS;
  endfunction

  // Book 1 holds orders in set indices 1 to 3, which the first build after a
  // reset scans just after index 0, so their next visit by the scan comes only
  // after the last set. Index 0 is left out, because a retire walk that
  // follows the scan index would read it again once the scan has wrapped.
  // Book 1 is cleared in every slot from there until its epoch is back at the
  // one of those orders, while the walk of a full book 0 still waits on its
  // adds. The run stops at exactly one epoch round, because after a further
  // clear an entry that no walk step emptied reads as dead again and the fault
  // no longer shows.
  task automatic wrap_during_walk();
    book_t       dense;
    book_t       other;
    logic [63:0] tracked        [WRAP_ORDERS];
    key_t        probes         [WRAP_SETS];
    logic [63:0] next_id;
    int          wrap_epoch;
    int          unknown_before;
    int          done_before;
    int          waited;
    int          not_walked;
    bit          waiting;
    mid_reset();
    dense = book_t'(0);
    other = book_t'(1);

    // lead clears
    for (int i = 0; i < WRAP_LEAD; i++) begin
      send(clear_slot(other), 2);
    end
    wrap_epoch = m.model_epoch[other];

    // book 1 in set indices 1 to 3
    for (int i = 0; i < WRAP_ORDERS; i++) begin
      int index;
      index      = wrap_set(i / 2);
      tracked[i] = id_for_set(index);
      send(base_slot(EV_ADD, other, tracked[i], price_t'(PRICE0 + 8 * i), qty_t'(10 + i)), 2);
      if (!m.orders.exists({other, tracked[i]}) || m.orders[{other, tracked[i]}].half == 2
          || m.orders[{other, tracked[i]}].set != index) begin
        fail($sformatf("order %h of book 1 not placed in set index %0d", tracked[i], index));
      end
    end

    // book 0 fills the rest
    next_id = '0;
    while (m.book_orders[dense] + WRAP_ORDERS < CAPACITY && next_id < 64'(CAPACITY + 4096)) begin
      send(base_slot(EV_ADD, dense, next_id,
                     price_t'(PRICE0 + longint'($urandom_range(0, NUM_TICKS - 1))),
                     qty_t'($urandom_range(1, 60))), 2);
      next_id++;
    end
    if (m.book_orders[dense] + WRAP_ORDERS != CAPACITY) begin
      fail($sformatf("table holds %0d orders of book 0 and %0d of book 1, expected %0d in all",
                     m.book_orders[dense], WRAP_ORDERS, CAPACITY));
    end

    // One book-0 order in each of those sets shows by its walked bit that the
    // scan has passed the set
    wrap_probe_walked.delete();
    for (int j = 0; j < WRAP_SETS; j++) begin
      probes[j] = '0;
      foreach (m.orders[k]) begin
        if (probes[j] == '0 && k[BOOK_W+ORDER_ID_W-1:ORDER_ID_W] == dense
            && m.orders[k].half != 2 && m.orders[k].set == wrap_set(j)) begin
          probes[j] = k;
        end
      end
      if (probes[j] == '0) begin
        fail($sformatf("no order of book 0 in set index %0d", wrap_set(j)));
      end
      wrap_probe_walked[probes[j]] = 1'b0;
    end

    // slide of book 0
    fixed_window = 1'b1;
    done_before  = n_done;
    send(slide_slot(dense), 2);
    waited = 0;
    while ((cur == null || cur.req.book != dense) && waited < 64) begin
      send(dense_modify(64'($urandom_range(0, CAPACITY - 1))), 2);
      waited++;
    end
    if (cur == null || cur.req.book != dense) begin
      fail("build of book 0 did not start");
    end
    // one slot for the scan's first steps, then the probes
    wrap_probe_on = 1'b1;
    send(dense_modify(64'($urandom_range(0, CAPACITY - 1))), 2);
    for (int j = 0; j < WRAP_SETS; j++) begin
      send(dense_modify(probes[j][ORDER_ID_W-1:0]), 2);
    end

    // one epoch round of clears
    for (int i = 0; i < EPOCH_MOD; i++) begin
      send(clear_slot(other), 2);
    end
    waiting       = (cur != null) && !cur.fell && (cur.req.book == dense);
    wrap_probe_on = 1'b0;
    if (m.model_epoch[other] != wrap_epoch) begin
      fail($sformatf("model epoch of book 1 is %0d after the round, expected %0d",
                     m.model_epoch[other], wrap_epoch));
    end

    // old IDs are unknown
    unknown_before = m.n_err[int'(CNT_UNKNOWN)];
    for (int i = 0; i < WRAP_ORDERS; i++) begin
      ev_type_e ev_type;
      ev_type = (i % 3 == 0) ? EV_MODIFY : ((i % 3 == 1) ? EV_DELETE : EV_EXECUTE);
      send(base_slot(ev_type, other, tracked[i], price_t'(PRICE0 + 8 * i), 32'd3), 2);
    end
    if (m.n_err[int'(CNT_UNKNOWN)] - unknown_before != WRAP_ORDERS) begin
      fail($sformatf("model gave %0d UNKNOWN outcomes for the %0d old orders",
                     m.n_err[int'(CNT_UNKNOWN)] - unknown_before, WRAP_ORDERS));
    end

    // new orders of the same IDs
    for (int i = 0; i < WRAP_ORDERS; i++) begin
      send(base_slot(EV_ADD, other, tracked[i], price_t'(PRICE0 + 8 * i + 1), qty_t'(20 + i)), 2);
      // The small table has too few ways for every new order to find one
      if (HALF_SETS > 64 && (!m.orders.exists({other, tracked[i]})
                             || m.orders[{other, tracked[i]}].half == 2)) begin
        fail($sformatf("model did not place the new order %h in a way", tracked[i]));
      end
    end
    for (int i = 0; i < WRAP_ORDERS; i++) begin
      send(base_slot(EV_DELETE, other, tracked[i], 32'd0, 32'd0), 2);
    end

    // walk runs to its end
    waited = 0;
    while (cur != null && waited < 4 * WALK_BUDGET) begin
      send(dense_modify(64'($urandom_range(0, CAPACITY - 1))), 2);
      waited++;
    end
    if (cur != null || n_done != done_before + 1) begin
      fail("walk of book 0 did not run to its end");
    end
    fixed_window = 1'b0;
    traffic(LATENCY, 0);

    not_walked = 0;
    foreach (wrap_probe_walked[k]) begin
      not_walked += int'(!wrap_probe_walked[k]);
    end
    $display("epoch wrap: book 1 at epoch %0d with %0d orders in %0d set indices, then %0d clears",
             wrap_epoch, WRAP_ORDERS, WRAP_SETS, EPOCH_MOD);
    $display("epoch wrap: %0d of those sets not walked before the clears, walk waiting at the last clear %0d",
             not_walked, waiting);
    if (HALF_SETS > 64) begin
      if (not_walked != 0) begin
        fail("the walk had not passed set indices 1 to 3 when the clears of book 1 began");
      end
      if (!waiting) begin
        fail("the walk of book 0 ended before the epoch of book 1 came round");
      end
    end else begin
      $display("walk wait not checked at this size, the walk ends long before the epoch wraps");
    end
  endtask

  initial begin
    int    seed;
    string part;
    bit    events;
    bit    slides;
    bit    full_walk;
    bit    wrap_walk;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("part=%s", part)) begin
      part = "all";
    end
    events    = (part == "all" || part == "events");
    slides    = (part == "all" || part == "slides");
    full_walk = (part == "all" || part == "full_walk");
    wrap_walk = (part == "all" || part == "epoch_wrap");
    if (!(events || slides || full_walk || wrap_walk)) begin
      $fatal(1, "unknown part %s, expected all, events, slides, full_walk or epoch_wrap", part);
    end
    void'($urandom(seed));
    void'($value$plusargs("trace_lo=%d", trace_lo));
    void'($value$plusargs("trace_hi=%d", trace_hi));
    walk_trace      = $test$plusargs("walk_trace");
    passed          = 0;
    failed          = 0;
    seq_count       = 0;
    force_stale     = 1'b0;
    wide_prices     = 1'b0;
    probe_cam       = 1'b0;
    random_stale    = 1'b0;
    fixed_window    = 1'b0;
    full_walk_armed = 1'b0;
    wrap_probe_on   = 1'b0;
    walk_cycles_max = 0;
    m               = new();
    clear_model();
    build_kernel();
    build_groups();
    last_key = {book_t'(0), group_id[0][0]};
    $display("kernel of the folds: %0d IDs", kernel.size());

    $display("part %s", part);
    reset_and_sweep();
    if (events) begin
      directed();
      for (int i = 0; i < RANDOM_SLOTS; i++) begin
        if (i == RANDOM_SLOTS / 4) begin
          mid_reset();
        end
        if (i < RANDOM_SLOTS / 2) begin
          send(random_slot(400, 10, 3), random_gap());
        end else begin
          send(random_slot(600, 1, 3), random_gap());
        end
      end
      epoch_wrap();
    end

    // Each part starts from an empty table, so the parts can run apart
    wide_prices = 1'b1;
    if (slides) begin
      mid_reset();
      slide_directed();
      slide_random();
    end
    if (full_walk) begin
      full_table_walk();
    end
    if (wrap_walk) begin
      wrap_during_walk();
    end
    repeat (LATENCY + 4) @(posedge clk);
    if (expect_q.size() != 0) begin
      fail($sformatf("%0d slots gave no output", expect_q.size()));
    end

    $display("outcomes: UNKNOWN %0d DUP_ADD %0d FULL %0d QTY %0d, CAM adds %0d, moves %0d",
             m.n_err[int'(CNT_UNKNOWN)], m.n_err[int'(CNT_DUP_ADD)], m.n_err[int'(CNT_FULL)],
             m.n_err[int'(CNT_QTY)], m.n_cam_adds, m.n_moves);
    $display(
        "slides: %0d built, %0d walk done, %0d ended by a clear, %0d requests dropped, %0d skipped",
        n_builds, n_done, n_killed, n_dropped, n_skipped);
    $display(
        "walk: %0d walked ops (%0d on the CAM), %0d met the walk (%0d on the CAM), adds %0d entering %0d beyond, longest walk %0d cycles",
        n_walked_ops, n_cam_walked, n_meet, n_cam_meet, n_rb_enter, n_rb_beyond, walk_cycles_max);
    $display("scan order: %0d ops bound the start, %0d out of order, last arc of starts %0d sets",
             n_order_checks, n_order_fails, scan_len);
    if (events && (m.n_err[int'(CNT_UNKNOWN)] == 0 || m.n_err[int'(CNT_DUP_ADD)] == 0
                   || m.n_err[int'(CNT_FULL)] == 0 || m.n_err[int'(CNT_QTY)] == 0
                   || m.n_cam_adds == 0 || m.n_moves == 0)) begin
      fail("an outcome was never exercised");
    end
    if (slides && (n_done == 0 || n_killed == 0 || n_dropped == 0 || n_skipped == 0 || n_meet == 0
                   || n_cam_meet == 0 || n_cam_walked == 0 || n_rb_enter == 0 || n_rb_beyond == 0
                   || (HALF_SETS > 64 && n_order_checks == 0))) begin
      fail("a walk outcome was never exercised");
    end
    if (full_walk && n_done == 0) begin
      fail("the full-table walk gave no walk done");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "order table test failed");
    end
    $finish;
  end

endmodule
