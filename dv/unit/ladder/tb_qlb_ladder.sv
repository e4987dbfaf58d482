// Random-traffic unit testbench of qlb_ladder against a level-array model.
module tb_qlb_ladder;
  import qlb_pkg::*;

  localparam int LATENCY = 3;  // i_lop to o_upd
  localparam longint QTY_MAX = 64'h0000_0000_FFFF_FFFF;
  localparam longint PRICE_SPAN = 64'h0000_0001_0000_0000;
  localparam int NUM_PHASES = 5;
  localparam int MAX_REPORTS = 20;

  // DUT
  logic       clk;
  logic       rst_n;
  slot_meta_t meta;
  lop_t       lop;
  slot_meta_t out_meta;
  lvl_upd_t   out_upd;
  occ_upd_t   out_occ;
  cnt_evt_t   out_cnt;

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
      .i_rb_add        ('0),
      .i_walk_done     ('0),
      .o_snap          (out_snap),
      .i_fold_credit   (1'b0),
      .o_window        (out_window),
      .o_slot_hold     (out_slot_hold),
      .i_guard_slots   (GUARD_W'(16)),
      .o_slide_cmd_done(out_cmd_done),
      .o_slide_pending (out_pending)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL
  longint model_qty  [NUM_BOOKS] [2][NUM_TICKS];
  int     model_count[NUM_BOOKS] [2][NUM_TICKS];
  longint model_base [NUM_BOOKS];

  typedef struct {
    int       due;
    lvl_upd_t upd;
    occ_upd_t occ;
  } exp_op_t;

  typedef struct {
    int         due;
    slot_meta_t meta;
  } exp_meta_t;

  exp_op_t   exp_ops  [$];
  exp_meta_t exp_metas[$];

  function automatic void model_reset();
    for (int b = 0; b < NUM_BOOKS; b++) begin
      model_base[b] = 0;
      model_clear(b);
    end
  endfunction

  function automatic void model_clear(int book);
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < NUM_TICKS; t++) begin
        model_qty[book][s][t]   = 0;
        model_count[book][s][t] = 0;
      end
    end
  endfunction

  function automatic bit model_in_window(int book, longint price);
    return (price >= model_base[book]) && (price < model_base[book] + longint'(NUM_TICKS));
  endfunction

  function automatic logic [LEAF_BITS-1:0] model_leaf(int book, int side, int block);
    logic [LEAF_BITS-1:0] leaf;
    for (int i = 0; i < LEAF_BITS; i++) begin
      leaf[i] = (model_count[book][side][block*LEAF_BITS+i] != 0);
    end
    return leaf;
  endfunction

  function automatic logic [SUMMARY_BITS-1:0] model_summary(int book, int side);
    logic [SUMMARY_BITS-1:0] summary;
    summary = '0;
    for (int k = 0; k < SUMMARY_BITS; k++) begin
      for (int i = 0; i < LEAF_BITS; i++) begin
        if (model_count[book][side][k*LEAF_BITS+i] != 0) begin
          summary[k] = 1'b1;
          break;
        end
      end
    end
    return summary;
  endfunction

  // RANDOM HELPERS
  function automatic longint rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint rand_range(longint lo, longint hi);
    longint unsigned span;
    if (hi <= lo) begin
      return lo;
    end
    span = longint'(hi - lo) + 1;
    return lo + longint'(longint'(rand64()) & 64'h7FFF_FFFF_FFFF_FFFF) % span;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic longint rand_qty();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 70) begin
      return rand_range(1, 1000);
    end else if (pick < 90) begin
      return rand_range(1, 1 << 20);
    end
    return QTY_MAX - rand_range(0, 1000);
  endfunction

  function automatic longint max64(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min64(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // STIMULUS SETTINGS
  typedef struct {
    int idle;  // percent of slot starts delayed by an idle cycle
    int op;  // percent of op cycles that carry an op
    int clear;  // percent of slots with a clear-book event
    int command;  // percent of slots with a book command
    int hot_level;  // price weights, in percent, the rest uniform
    int hot_block;
    int edge_tick;
    int outside;
    int books;  // books in use
  } phase_t;

  phase_t phase;
  int     hot_tick [NUM_BOOKS][4];
  int     hot_block[NUM_BOOKS][2];

  function automatic phase_t phase_setting(int index);
    phase_t setting;
    case (index)
      0:
      setting = '{
          idle: 10,
          op: 85,
          clear: 3,
          command: 6,
          hot_level: 30,
          hot_block: 30,
          edge_tick: 10,
          outside: 10,
          books: NUM_BOOKS
      };
      1:
      setting = '{
          idle: 0,
          op: 100,
          clear: 0,
          command: 0,
          hot_level: 70,
          hot_block: 25,
          edge_tick: 0,
          outside: 5,
          books: 1
      };
      2:
      setting = '{
          idle: 5,
          op: 95,
          clear: 20,
          command: 15,
          hot_level: 45,
          hot_block: 40,
          edge_tick: 5,
          outside: 5,
          books: 2
      };
      3:
      setting = '{
          idle: 20,
          op: 80,
          clear: 2,
          command: 4,
          hot_level: 5,
          hot_block: 10,
          edge_tick: 15,
          outside: 30,
          books: NUM_BOOKS
      };
      default:
      setting = '{
          idle: 0,
          op: 100,
          clear: 8,
          command: 4,
          hot_level: 50,
          hot_block: 45,
          edge_tick: 0,
          outside: 5,
          books: 2
      };
    endcase
    if (setting.books > NUM_BOOKS) begin
      setting.books = NUM_BOOKS;
    end
    return setting;
  endfunction

  function automatic void pick_hot(bit shared);
    for (int b = 0; b < NUM_BOOKS; b++) begin
      int block;
      block = $urandom_range(0, SUMMARY_BITS - 1);
      hot_block[b][0] = block;
      hot_block[b][1] = $urandom_range(0, SUMMARY_BITS - 1);
      hot_tick[b][0] = block * LEAF_BITS + $urandom_range(0, LEAF_BITS - 1);
      hot_tick[b][1] = block * LEAF_BITS + $urandom_range(0, LEAF_BITS - 1);
      hot_tick[b][2] = $urandom_range(0, NUM_TICKS - 1);
      hot_tick[b][3] = (block == 0) ? 0 : NUM_TICKS - 1;
      if (shared && (b > 0)) begin
        hot_block[b] = hot_block[0];
        hot_tick[b]  = hot_tick[0];
      end
    end
  endfunction

  function automatic longint pick_price(int book);
    int pick;
    int offset;
    pick = $urandom_range(0, 99);
    if (pick < phase.hot_level) begin
      offset = hot_tick[book][$urandom_range(0, 3)];
    end else if (pick < phase.hot_level + phase.hot_block) begin
      offset = hot_block[book][$urandom_range(0, 1)] * LEAF_BITS +
          int'($urandom_range(0, LEAF_BITS - 1));
    end else if (pick < phase.hot_level + phase.hot_block + phase.edge_tick) begin
      case ($urandom_range(
          0, 3
      ))
        0: offset = 0;
        1: offset = NUM_TICKS - 1;
        2: offset = LEAF_BITS - 1;
        default: offset = NUM_TICKS - LEAF_BITS;
      endcase
    end else if (pick < phase.hot_level + phase.hot_block + phase.edge_tick + phase.outside) begin
      // Outside the window, often on the index of a hot level
      case ($urandom_range(
          0, 4
      ))
        0: offset = -1 - int'($urandom_range(0, LEAF_BITS));
        1: offset = NUM_TICKS + int'($urandom_range(0, LEAF_BITS));
        2: offset = hot_tick[book][$urandom_range(0, 3)] + NUM_TICKS;
        3: offset = hot_tick[book][$urandom_range(0, 3)] - NUM_TICKS;
        default: return rand64() & (PRICE_SPAN - 1);
      endcase
    end else begin
      offset = int'($urandom_range(0, NUM_TICKS - 1));
    end
    return (model_base[book] + longint'(offset)) & (PRICE_SPAN - 1);
  endfunction

  function automatic longint pick_base();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) begin
      return longint'($urandom_range(0, 3 * SUMMARY_BITS)) * LEAF_BITS;
    end else if (pick < 80) begin
      return PRICE_SPAN - longint'($urandom_range(1, SUMMARY_BITS)) * LEAF_BITS;
    end
    return (rand64() & (PRICE_SPAN - 1)) & ~(longint'(LEAF_BITS) - 1);
  endfunction

  // Deltas that a consistent order table could send for the level
  function automatic void legal_delta(input longint qty, input int count, output longint qty_delta,
                                      output int count_delta);
    int     pick;
    int     rest;
    longint low;
    longint high;
    pick = $urandom_range(0, 99);
    if ((count == 0) || (pick < 40)) begin
      count_delta = 1;
      qty_delta   = rand_qty();
    end else if (pick < 75) begin
      rest        = count - 1;
      low         = max64(1, qty - longint'(rest) * QTY_MAX);
      high        = min64(QTY_MAX, qty - longint'(rest));
      count_delta = -1;
      qty_delta   = -rand_range(low, chance(80) ? min64(high, low + 1000) : high);
    end else begin
      low = max64(longint'(count) - qty, -QTY_MAX);
      high = min64(longint'(count) * QTY_MAX - qty, QTY_MAX);
      count_delta = 0;
      qty_delta = chance(80) ? rand_range(max64(low, -1000), min64(high, 1000)) :
          rand_range(low, high);
    end
  endfunction

  function automatic slot_meta_t random_meta();
    logic [$bits(slot_meta_t)-1:0] bits;
    bits = '0;
    for (int i = 0; i < ($bits(slot_meta_t) + 31) / 32; i++) begin
      bits = (bits << 32) | $bits(bits)'($urandom);
    end
    return slot_meta_t'(bits);
  endfunction

  function automatic lop_t random_lop();
    logic [$bits(lop_t)-1:0] bits;
    bits = '0;
    for (int i = 0; i < ($bits(lop_t) + 31) / 32; i++) begin
      bits = (bits << 32) | $bits(bits)'($urandom);
    end
    return lop_t'(bits);
  endfunction

  // STATISTICS
  int stat_ops;
  int stat_outside;
  int stat_clears;
  int stat_level_gap[1:LATENCY+1];
  int stat_leaf_gap [1:LATENCY+1];
  int stat_clear_gap[  1:LATENCY];
  int last_level            [int];
  int last_leaf             [int];
  int last_book_op  [  NUM_BOOKS];

  function automatic void note_op(int book, int side, int tick, int now);
    int level_key;
    int leaf_key;
    level_key = (book * 2 + side) * NUM_TICKS + tick;
    leaf_key  = (book * 2 + side) * SUMMARY_BITS + tick / LEAF_BITS;
    if (last_level.exists(level_key) && (now - last_level[level_key] <= LATENCY + 1)) begin
      stat_level_gap[now-last_level[level_key]]++;
    end
    if (last_leaf.exists(leaf_key) && (now - last_leaf[leaf_key] <= LATENCY + 1)) begin
      stat_leaf_gap[now-last_leaf[leaf_key]]++;
    end
    last_level[level_key] = now;
    last_leaf[leaf_key]   = now;
    last_book_op[book]    = now;
  endfunction

  function automatic void note_clear(int book, int now);
    stat_clears++;
    if ((now > last_book_op[book]) && (now - last_book_op[book] <= LATENCY)) begin
      stat_clear_gap[now-last_book_op[book]]++;
    end
  endfunction

  // DRIVE
  int    cycle;
  int    passed;
  int    failed;
  int    reports;
  int    slot_book;
  side_e slot_side;
  bit    in_slot;

  function automatic void fail(string text);
    failed++;
    if (reports < MAX_REPORTS) begin
      $display("FAIL cycle %0d: %s", cycle, text);
      reports++;
    end
  endfunction

  function automatic void apply_meta(slot_meta_t value);
    if (value.bcmd.valid && value.bcmd.ok && ((value.bcmd.kind == BCMD_ADD_INSTR)
        || (value.bcmd.kind == BCMD_REMOVE_INSTR))) begin
      model_clear(int'(value.bcmd.book));
      note_clear(int'(value.bcmd.book), cycle);
      if (value.bcmd.kind == BCMD_ADD_INSTR) begin
        model_base[value.bcmd.book] = longint'(value.bcmd.base);
      end
    end
    if (value.clear) begin
      model_clear(int'(value.book));
      note_clear(int'(value.book), cycle);
    end
  endfunction

  function automatic lop_t make_op(int book, side_e side);
    lop_t   op;
    longint price;
    longint qty_delta;
    int     count_delta;
    int     tick;
    int     s;
    price = pick_price(book);
    s     = int'(side);
    if (model_in_window(book, price)) begin
      tick = int'(price % longint'(NUM_TICKS));
      legal_delta(model_qty[book][s][tick], model_count[book][s][tick], qty_delta, count_delta);
    end else begin
      // Orders beyond the window edge are counted, so only sizes change there
      qty_delta   = rand_range(-QTY_MAX, QTY_MAX);
      count_delta = 0;
    end
    op.valid       = 1'b1;
    op.book        = book_t'(book);
    op.side        = side;
    op.price       = price_t'(price);
    op.qty_delta   = (QTY_W + 1)'(qty_delta);
    op.count_delta = 2'(count_delta);
    return op;
  endfunction

  // The second op of a slot is the add half of a price-moving modify
  function automatic lop_t make_add(int book, side_e side);
    lop_t op;
    op = make_op(book, side);
    op.count_delta = 2'sd1;
    op.qty_delta = (QTY_W + 1)'(rand_range(1, QTY_MAX));
    return op;
  endfunction

  function automatic void apply_op(lop_t op);
    exp_op_t expect_op;
    int      book;
    int      side;
    int      tick;
    int      block;
    book = int'(op.book);
    side = int'(op.side);
    if (!model_in_window(book, longint'(op.price))) begin
      stat_outside++;
      return;
    end
    tick  = int'(op.price % NUM_TICKS);
    block = tick / LEAF_BITS;
    model_qty[book][side][tick] += longint'(op.qty_delta);
    model_count[book][side][tick] += int'(op.count_delta);
    stat_ops++;
    note_op(book, side, tick, cycle);
    expect_op.due            = cycle + LATENCY;
    expect_op.upd.valid      = 1'b1;
    expect_op.upd.book       = op.book;
    expect_op.upd.side       = op.side;
    expect_op.upd.price      = op.price;
    expect_op.upd.qty        = qsum_t'(model_qty[book][side][tick]);
    expect_op.upd.count      = count_t'(model_count[book][side][tick]);
    expect_op.occ.valid      = 1'b1;
    expect_op.occ.book       = op.book;
    expect_op.occ.side       = op.side;
    expect_op.occ.leaf_index = SUMMARY_W'(block);
    expect_op.occ.leaf       = model_leaf(book, side, block);
    expect_op.occ.summary    = model_summary(book, side);
    exp_ops.push_back(expect_op);
  endfunction

  function automatic int pick_book();
    if (phase.books == 1) begin
      return 0;
    end
    return $urandom_range(0, phase.books - 1);
  endfunction

  // One cycle of input: a slot start, a slot's second op, or idle
  function automatic void drive_cycle();
    meta = random_meta();
    lop = random_lop();
    meta.valid = 1'b0;
    lop.valid = 1'b0;
    if (in_slot) begin
      in_slot = 1'b0;
      if (chance(phase.op)) begin
        lop = make_add(slot_book, slot_side);
        apply_op(lop);
      end
    end else if (!chance(phase.idle)) begin
      exp_meta_t expect_meta;
      in_slot    = 1'b1;
      slot_book  = pick_book();
      slot_side  = chance(50) ? SIDE_BID : SIDE_ASK;
      meta.valid = 1'b1;
      meta.book  = book_t'(slot_book);
      meta.clear = chance(phase.clear);
      meta.bcmd.valid = chance(phase.command);
      meta.bcmd.ok = chance(75);
      // Slides have a testbench of their own
      if (meta.bcmd.kind == BCMD_SLIDE) begin
        meta.bcmd.kind = BCMD_STALE_CLEAR;
      end
      meta.bcmd.book = book_t'(pick_book());
      if (meta.bcmd.kind == BCMD_ADD_INSTR) begin
        meta.bcmd.base = price_t'(pick_base());
      end
      apply_meta(meta);
      expect_meta.due  = cycle + LATENCY;
      expect_meta.meta = meta;
      exp_metas.push_back(expect_meta);
      if (chance(phase.op)) begin
        lop = make_op(slot_book, slot_side);
        apply_op(lop);
      end
    end
  endfunction

  // CHECK
  function automatic void check_cycle();
    if (out_cnt.valid) begin
      fail("o_cnt valid with no count source");
    end
    if (out_snap.valid || out_slide_req.valid || out_cmd_done.valid || out_slot_hold
        || (out_window != '0) || (out_pending != '0)) begin
      fail("slide output active with no slide command");
    end
    if (out_slide_occ.valid) begin
      fail("o_slide_occ valid with no slide command");
    end

    while ((exp_ops.size() > 0) && (exp_ops[0].due < cycle)) begin
      fail("update missing");
      void'(exp_ops.pop_front());
    end
    if ((exp_ops.size() > 0) && (exp_ops[0].due == cycle)) begin
      exp_op_t expect_op;
      expect_op = exp_ops.pop_front();
      if (out_upd !== expect_op.upd) begin
        fail($sformatf(
             "o_upd %0d book %0d side %0d price %0d qty %0d count %0d, want %0d %0d %0d %0d %0d",
             out_upd.valid,
             out_upd.book,
             out_upd.side,
             out_upd.price,
             out_upd.qty,
             out_upd.count,
             expect_op.upd.book,
             expect_op.upd.side,
             expect_op.upd.price,
             expect_op.upd.qty,
             expect_op.upd.count
             ));
      end else begin
        passed++;
      end
      if (out_occ !== expect_op.occ) begin
        fail($sformatf(
             "o_occ book %0d side %0d leaf %0d %h summary %h, expected %0d %0d %0d %h %h",
             out_occ.book,
             out_occ.side,
             out_occ.leaf_index,
             out_occ.leaf,
             out_occ.summary,
             expect_op.occ.book,
             expect_op.occ.side,
             expect_op.occ.leaf_index,
             expect_op.occ.leaf,
             expect_op.occ.summary
             ));
      end else begin
        passed++;
      end
    end else if (out_upd.valid || out_occ.valid) begin
      fail("unexpected update");
    end

    while ((exp_metas.size() > 0) && (exp_metas[0].due < cycle)) begin
      fail("slot missing");
      void'(exp_metas.pop_front());
    end
    if ((exp_metas.size() > 0) && (exp_metas[0].due == cycle)) begin
      exp_meta_t expect_meta;
      expect_meta = exp_metas.pop_front();
      if (out_meta !== expect_meta.meta) begin
        fail($sformatf("o_meta %h, expected %h", out_meta, expect_meta.meta));
      end else begin
        passed++;
      end
    end else if (out_meta.valid) begin
      fail("unexpected slot");
    end
  endfunction

  // Expected outputs due after a reset edge are lost with the pipeline
  function automatic void drop_after(int last);
    while ((exp_ops.size() > 0) && (exp_ops[$].due > last)) begin
      void'(exp_ops.pop_back());
    end
    while ((exp_metas.size() > 0) && (exp_metas[$].due > last)) begin
      void'(exp_metas.pop_back());
    end
  endfunction

  // MAIN
  int seed;
  int num_cycles;
  int phase_cycles;
  int reset_at[2];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", num_cycles)) begin
      num_cycles = 200000;
    end
    void'($urandom(seed));
    phase_cycles   = 5000;
    reset_at[0]    = num_cycles / 3;
    reset_at[1]    = (2 * num_cycles) / 3;
    passed         = 0;
    failed         = 0;
    reports        = 0;
    in_slot        = 1'b0;
    stat_ops       = 0;
    stat_outside   = 0;
    stat_clears    = 0;
    stat_level_gap = '{default: 0};
    stat_leaf_gap  = '{default: 0};
    stat_clear_gap = '{default: 0};
    last_book_op   = '{default: -100};
    model_reset();
    phase = phase_setting(0);
    pick_hot(1'b0);

    rst_n = 1'b0;
    meta  = random_meta();
    lop   = random_lop();
    for (cycle = 0; cycle < num_cycles + LATENCY + 4; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        check_cycle();
      end
      if ((cycle % phase_cycles) == 0) begin
        phase = phase_setting((cycle / phase_cycles) % NUM_PHASES);
        pick_hot(chance(30));
      end
      if ((cycle < 4) || ((cycle >= reset_at[0]) && (cycle < reset_at[0] + 4))
          || ((cycle >= reset_at[1]) && (cycle < reset_at[1] + 5))) begin
        // Reset under traffic, with garbage on the inputs until its last cycle
        rst_n = 1'b0;
        drop_after(cycle);
        model_reset();
        in_slot = 1'b0;
        meta = random_meta();
        lop = random_lop();
        if ((cycle == 3) || (cycle == reset_at[0] + 3) || (cycle == reset_at[1] + 4)) begin
          meta.valid = 1'b0;
          lop.valid  = 1'b0;
        end
      end else if (cycle < num_cycles) begin
        rst_n = 1'b1;
        drive_cycle();
      end else begin
        meta = random_meta();
        lop = random_lop();
        meta.valid = 1'b0;
        lop.valid = 1'b0;
        in_slot = 1'b0;
      end
    end

    if ((exp_ops.size() != 0) || (exp_metas.size() != 0)) begin
      fail($sformatf("%0d updates and %0d slots never seen", exp_ops.size(), exp_metas.size()));
    end
    $display("ops %0d in window, %0d outside, %0d clears", stat_ops, stat_outside, stat_clears);
    $display("same level again after 1..4 cycles: %0d %0d %0d %0d", stat_level_gap[1],
             stat_level_gap[2], stat_level_gap[3], stat_level_gap[4]);
    $display("same leaf again after 1..4 cycles: %0d %0d %0d %0d", stat_leaf_gap[1],
             stat_leaf_gap[2], stat_leaf_gap[3], stat_leaf_gap[4]);
    $display("clear 1..3 cycles after an op of its book: %0d %0d %0d", stat_clear_gap[1],
             stat_clear_gap[2], stat_clear_gap[3]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "qlb_ladder unit test failed");
    end
    $finish;
  end

endmodule
