// Random and directed unit test of qlb_order_table against a behavioural model.
`timescale 1ns / 1ps
module tb_order_table;
  import qlb_pkg::*;

  localparam int RANDOM_SLOTS = 200000;
  localparam int GROUPS = 12;  // collision groups of IDs
  localparam int GROUP_SIZE = 24;  // IDs in a group, all of one candidate-set pair
  localparam int HOT_BOOKS = (NUM_BOOKS < 4) ? NUM_BOOKS : 4;
  localparam int LATENCY = 4;  // slot to o_meta, as built
  localparam int WRAP_CLEARS = (1 << EPOCH_W) / 2 + 64;  // slots of two epoch steps each

  typedef logic [BOOK_W+ORDER_ID_W-1:0] key_t;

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

  always #1 clk = !clk;

  qlb_order_table u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_slot     (slot),
      .o_init_done(init_done),
      .o_meta     (meta),
      .o_lop      (lop),
      .o_cnt      (cnt)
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

  function automatic int set_of(int half, logic [63:0] id);
    logic [25:0] both;
    both = folds(id);
    return (half == 0) ? int'(both[12:0]) % HALF_SETS : int'(both[25:13]) % HALF_SETS;
  endfunction

  typedef struct {
    side_e  side;
    price_t price;
    qty_t   qty;
    int     half;   // 0 or 1, or 2 for the CAM
    int     set;
  } order_t;

  order_t orders     [    key_t];
  int     occupancy  [        2] [HALF_SETS];
  int     cam_used;
  int     book_orders[NUM_BOOKS];

  typedef struct {
    longint     cycle;
    slot_meta_t meta;
    lop_t       lop0;
    lop_t       lop1;
    cnt_evt_t   cnt;
  } expect_t;

  expect_t expect_q   [ $];

  // Outcome counters for the test summary
  int      n_err      [16];
  int      n_cam_adds;
  int      n_moves;

  function automatic void drop_book(book_t book);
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
      order_t o;
      o = orders[keys[i]];
      if (o.half == 2) begin
        cam_used--;
      end else begin
        occupancy[o.half][o.set]--;
      end
      orders.delete(keys[i]);
    end
    book_orders[book] = 0;
  endfunction

  function automatic void remove(key_t key);
    order_t o;
    o = orders[key];
    if (o.half == 2) begin
      cam_used--;
    end else begin
      occupancy[o.half][o.set]--;
    end
    book_orders[key[BOOK_W+ORDER_ID_W-1:ORDER_ID_W]]--;
    orders.delete(key);
  endfunction

  function automatic lop_t make_lop(book_t book, side_e side, price_t price, longint qty,
                                    int count);
    lop_t op;
    op.valid       = 1'b1;
    op.book        = book;
    op.side        = side;
    op.price       = price;
    op.qty_delta   = (QTY_W + 1)'(qty);
    op.count_delta = 2'(count);
    return op;
  endfunction

  function automatic expect_t model(slot_t s);
    expect_t   e;
    key_t      key;
    logic      err;
    cnt_code_e code;
    e.meta = '0;
    e.lop0 = '0;
    e.lop1 = '0;
    e.cnt  = '0;
    err    = 1'b0;
    code   = CNT_UNKNOWN;

    if (s.bcmd.valid && s.bcmd.ok
        && (s.bcmd.kind == BCMD_ADD_INSTR || s.bcmd.kind == BCMD_REMOVE_INSTR)) begin
      drop_book(s.bcmd.book);
    end

    key = {s.book, s.order_id};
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
              o.set  = 0;
            end else if (free1 > free0) begin
              o.half = 1;
              o.set  = s1;
            end else begin
              o.half = 0;
              o.set  = s0;
            end
            if (o.half == 2 && cam_used == CAM_DEPTH) begin
              err  = 1'b1;
              code = CNT_FULL;
            end else begin
              if (o.half == 2) begin
                cam_used++;
                n_cam_adds++;
              end else begin
                occupancy[o.half][o.set]++;
              end
              orders[key] = o;
              book_orders[s.book]++;
              e.lop0 = make_lop(s.book, s.side, s.price, longint'(s.qty), 1);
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
            if (s.qty < o.qty) begin
              e.lop0 = make_lop(s.book, o.side, o.price, -longint'(s.qty), 0);
              o.qty = o.qty - s.qty;
              orders[key] = o;
            end else begin
              e.lop0 = make_lop(s.book, o.side, o.price, -longint'(o.qty), -1);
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
          e.meta.clear = 1'b1;
          e.meta.stale_clr[s.book] = 1'b1;
        end
        default: begin
        end
      endcase
    end

    e.meta.valid     = 1'b1;
    e.meta.feed      = s.feed;
    e.meta.seq       = s.seq;
    e.meta.seq_ok    = s.seq_ok;
    e.meta.beat      = s.apply;
    e.meta.book      = s.book;
    e.meta.stale_set = s.stale_set;
    e.meta.bcmd      = s.bcmd;
    if (err) begin
      e.meta.stale_set[s.book] = 1'b1;
      e.cnt.valid = 1'b1;
      e.cnt.code = code;
      e.cnt.index = 4'(s.book);
      n_err[int'(code)]++;
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  logic   [63:0] kernel       [     $];  // IDs that fold to zero in both halves
  logic   [63:0] group_id     [GROUPS]                                          [GROUP_SIZE];
  key_t          recent_q     [     $];
  key_t          last_key;
  longint        cycle;
  seq_t          seq_count;
  longint        trace_lo = 1;
  longint        trace_hi = 0;

  // Both folds are linear over GF(2), so eliminate over the 64 unit IDs
  function automatic void build_kernel();
    logic [25:0] pivot_image[26];
    logic [63:0] pivot_comb [26];
    bit          have       [26];
    foreach (have[p]) begin
      have[p] = 1'b0;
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
          if (have[p]) begin
            image = image ^ pivot_image[p];
            comb  = comb ^ pivot_comb[p];
          end else begin
            have[p]        = 1'b1;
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
    s          = '0;
    s.valid    = 1'b1;
    s.feed     = feed_t'($urandom_range(0, NUM_FEEDS - 1));
    s.seq      = seq_count;
    s.seq_ok   = 1'b1;
    s.apply    = 1'b1;
    s.book     = book;
    s.ev_type  = ev_type;
    s.order_id = id;
    s.side     = side_e'($urandom_range(0, 1));
    s.price    = price;
    s.qty      = qty;
    return s;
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

  function automatic slot_t random_slot(int add_weight, int clear_weight);
    slot_t    s;
    key_t     key;
    int       r;
    ev_type_e ev_type;
    qty_t     qty;
    key = pick_key();
    r   = $urandom_range(0, 999);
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
    if (ev_type == EV_EXECUTE && orders.exists(key) && $urandom_range(0, 1) == 1) begin
      qty_t live;
      live = orders[key].qty;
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
    s = base_slot(
        ev_type,
        key[BOOK_W+ORDER_ID_W-1:ORDER_ID_W],
        key[ORDER_ID_W-1:0],
        price_t'(32'd100 + 32'($urandom_range(
            0, 3
        ))),
        qty
    );
    if ($urandom_range(0, 99) < 4) begin
      s.apply  = 1'b0;
      s.seq_ok = 1'($urandom_range(0, 1));
    end
    if ($urandom_range(0, 99) < 4) begin
      s.stale_set = book_vec_t'($urandom());
    end
    if ($urandom_range(0, 99) < 3) begin
      s.bcmd.valid  = 1'b1;
      s.bcmd.ok     = ($urandom_range(0, 3) != 0);
      s.bcmd.status = s.bcmd.ok ? CMD_ST_OK : CMD_ST_BOUND;
      s.bcmd.kind   = bcmd_kind_e'($urandom_range(0, 3));
      s.bcmd.book   = book_t'($urandom_range(0, HOT_BOOKS - 1));
      s.bcmd.base   = price_t'($urandom());
      s.bcmd.tag    = tag_t'($urandom());
    end
    return s;
  endfunction

  // Drive one slot now and the model with it, then idle for gap - 1 cycles
  task automatic send(slot_t s, int gap);
    expect_t e;
    if (trace_lo <= seq_count && seq_count <= trace_hi) begin
      $display(
          "seq %0d gap %0d type %0d apply %0d book %0d id %h price %0d qty %0d cmd %0d/%0d/%0d/%0d",
          seq_count, gap, s.ev_type, s.apply, s.book, s.order_id, s.price, s.qty, s.bcmd.valid,
          s.bcmd.ok, s.bcmd.kind, s.bcmd.book);
    end
    slot <= s;
    e = model(s);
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
  endtask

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

  function automatic bit lop_equal(lop_t got, lop_t want);
    if (!want.valid) begin
      return !got.valid;
    end
    return got == want;
  endfunction

  task automatic fail(string what);
    failed++;
    if (failed <= 20) begin
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      lop1_due <= 1'b0;
      cycle    <= 0;
    end else begin
      cycle <= cycle + 1;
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
      end else if (meta.valid) begin
        expect_t e;
        if (expect_q.size() == 0) begin
          fail("slot output with no slot driven");
        end else begin
          bit good;
          e    = expect_q.pop_front();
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
                 "seq %0d first operation %s, expected %s",
                 e.meta.seq,
                 lop_text(
                     lop
                 ),
                 lop_text(
                     e.lop0
                 )
                 ));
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
          lop1_due    <= 1'b1;
          lop1_expect <= e.lop1;
        end
      end else if (lop.valid || cnt.valid) begin
        fail("operation or count outside a slot");
      end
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

  // Reset with slots still in the pipeline, then start from an empty table
  task automatic mid_reset();
    rst_n <= 1'b0;
    @(posedge clk);
    expect_q.delete();
    orders.delete();
    recent_q.delete();
    foreach (occupancy[h, s]) begin
      occupancy[h][s] = 0;
    end
    foreach (book_orders[b]) begin
      book_orders[b] = 0;
    end
    cam_used = 0;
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

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    void'($value$plusargs("trace_lo=%d", trace_lo));
    void'($value$plusargs("trace_hi=%d", trace_hi));
    passed    = 0;
    failed    = 0;
    seq_count = 0;
    cam_used  = 0;
    foreach (occupancy[h, s]) begin
      occupancy[h][s] = 0;
    end
    foreach (book_orders[b]) begin
      book_orders[b] = 0;
    end
    build_kernel();
    build_groups();
    last_key = {book_t'(0), group_id[0][0]};
    $display("kernel of the folds: %0d IDs", kernel.size());

    reset_and_sweep();
    directed();
    for (int i = 0; i < RANDOM_SLOTS; i++) begin
      if (i == RANDOM_SLOTS / 4) begin
        mid_reset();
      end
      if (i < RANDOM_SLOTS / 2) begin
        send(random_slot(400, 10), random_gap());
      end else begin
        send(random_slot(600, 1), random_gap());
      end
    end
    epoch_wrap();
    repeat (LATENCY + 4) @(posedge clk);
    if (expect_q.size() != 0) begin
      fail($sformatf("%0d slots gave no output", expect_q.size()));
    end

    $display("outcomes: UNKNOWN %0d DUP_ADD %0d FULL %0d QTY %0d, CAM adds %0d, moves %0d",
             n_err[int'(CNT_UNKNOWN)], n_err[int'(CNT_DUP_ADD)], n_err[int'(CNT_FULL)],
             n_err[int'(CNT_QTY)], n_cam_adds, n_moves);
    if (n_err[int'(CNT_UNKNOWN)] == 0 || n_err[int'(CNT_DUP_ADD)] == 0 || n_err[int'(CNT_FULL)] == 0
        || n_err[int'(CNT_QTY)] == 0 || n_cam_adds == 0 || n_moves == 0) begin
      fail("an outcome was never exercised");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "order table test failed");
    end
    $finish;
  end

endmodule
