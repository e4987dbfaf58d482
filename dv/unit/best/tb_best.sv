// Unit testbench of qlb_best against a behavioural book model.
module tb_best;
  import qlb_pkg::*;

  localparam int WIRE_BEAT_W = LVL_USER_W + LVL_DATA_W;

  // OP KINDS
  typedef enum int {
    OP_ADD,    // one more order on the level
    OP_DRAIN,  // last orders leave, level empties
    OP_DEC,    // one order fewer, empties the level at one order
    OP_QTY     // quantity change, same orders
  } op_kind_e;

  typedef struct {
    side_e    side;
    int       offset;  // from the window base
    op_kind_e kind;
  } op_req_t;

  typedef struct {
    slot_meta_t meta;
    int         num_ops;
    lvl_upd_t   upd[2];
    occ_upd_t   occ[2];
  } slot_s;

  // CLOCK AND DUT
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  slot_meta_t                   meta;
  lvl_upd_t                     upd;
  occ_upd_t                     occ;
  logic                         lvl_tvalid;
  logic                         lvl_tready;
  logic        [LVL_DATA_W-1:0] lvl_tdata;
  logic        [LVL_USER_W-1:0] lvl_tuser;
  logic        [           1:0] lvl_credit;
  book_token_t                  token;
  book_vec_t                    stale;

  always #5 clk = ~clk;

  qlb_best u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_meta      (meta),
      .i_upd       (upd),
      .i_occ       (occ),
      .o_lvl_tvalid(lvl_tvalid),
      .i_lvl_tready(lvl_tready),
      .o_lvl_tdata (lvl_tdata),
      .o_lvl_tuser (lvl_tuser),
      .o_lvl_credit(lvl_credit),
      .o_token     (token),
      .o_stale     (stale)
  );

  // BOOK MODEL
  int unsigned count_m[NUM_BOOKS][2][NUM_TICKS];
  longint unsigned qty_m[NUM_BOOKS][2][NUM_TICKS];
  int leaf_fill[NUM_BOOKS][2][SUMMARY_BITS];  // occupied levels per leaf
  int unsigned base_m[NUM_BOOKS];
  bit [NUM_BOOKS-1:0] stale_m;

  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int credits = LVL_FIFO_DEPTH;
  int ready_percent = 100;
  int seq_counter = 1;

  // COVER COUNTS
  int cover_best_emptied = 0;
  int cover_late_empty = 0;  // best empties in the slot's second cycle
  int cover_refill_next = 0;  // next slot moves a side whose best emptied
  int cover_recovered = 0;  // empty side gets a level
  int cover_locked = 0;
  int cover_crossed = 0;
  int cover_clear = 0;
  int late_empty_book = -1;
  side_e late_empty_side;

  logic [WIRE_BEAT_W-1:0] beat_queue[$];
  book_token_t token_queue[$];
  longint issue_cycles[$];
  int token_latency = -1;

  function automatic int tick_index(int book, int offset);
    return int'((base_m[book] + 32'(offset)) % NUM_TICKS);
  endfunction

  function automatic void reset_model();
    for (int book = 0; book < NUM_BOOKS; book++) begin
      base_m[book] = 0;
      clear_book(book);
    end
    stale_m = '0;
  endfunction

  function automatic void clear_book(int book);
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < NUM_TICKS; index++) begin
        count_m[book][side][index] = 0;
        qty_m[book][side][index]   = 0;
      end
      for (int leaf = 0; leaf < SUMMARY_BITS; leaf++) begin
        leaf_fill[book][side][leaf] = 0;
      end
    end
  endfunction

  // Best by a straight walk of the window from the market side
  function automatic bit model_best(int book, side_e side, output int offset);
    for (int step = 0; step < NUM_TICKS; step++) begin
      offset = (side == SIDE_BID) ? (NUM_TICKS - 1 - step) : step;
      if (count_m[book][side][tick_index(book, offset)] != 0) begin
        return 1'b1;
      end
    end
    offset = 0;
    return 1'b0;
  endfunction

  function automatic lvl_user_t model_user(slot_meta_t slot_meta, int book);
    lvl_user_t user;
    int        bid_offset;
    int        ask_offset;
    bit        bid_valid;
    bit        ask_valid;
    bid_valid                  = model_best(book, SIDE_BID, bid_offset);
    ask_valid                  = model_best(book, SIDE_ASK, ask_offset);
    user                       = '0;
    user.seq                   = slot_meta.seq;
    user.feed                  = 2'(slot_meta.feed);
    user.book                  = 4'(book);
    user.best_bid              = bid_valid ? base_m[book] + 32'(bid_offset) : '0;
    user.best_ask              = ask_valid ? base_m[book] + 32'(ask_offset) : '0;
    user.flags[FLAG_STALE]     = stale_m[book];
    user.flags[FLAG_BID_EMPTY] = !bid_valid;
    user.flags[FLAG_ASK_EMPTY] = !ask_valid;
    user.flags[FLAG_LOCKED]    = bid_valid && ask_valid && (bid_offset == ask_offset);
    user.flags[FLAG_CROSSED]   = bid_valid && ask_valid && (bid_offset > ask_offset);
    return user;
  endfunction

  function automatic lvl_rec_t model_level_record(lvl_upd_t level);
    lvl_rec_t record;
    record       = '0;
    record.price = level.price;
    record.qty   = level.qty;
    record.count = level.count;
    record.side  = level.side;
    record.kind  = REC_LEVEL;
    return record;
  endfunction

  // Applies one op to the model and returns what the ladder would send
  function automatic void apply_op(int book, op_req_t req, output lvl_upd_t level,
                                   output occ_upd_t occupancy);
    int          index;
    int          leaf;
    bit          was_set;
    int unsigned add_qty;
    index   = tick_index(book, req.offset);
    leaf    = index / LEAF_BITS;
    was_set = (count_m[book][req.side][index] != 0);
    add_qty = 1 + ($urandom % 1000);
    case (req.kind)
      OP_ADD: begin
        count_m[book][req.side][index] += 1;
        qty_m[book][req.side][index] += longint'(add_qty);
      end
      OP_DRAIN: begin
        count_m[book][req.side][index] = 0;
        qty_m[book][req.side][index]   = 0;
      end
      OP_DEC: begin
        if (count_m[book][req.side][index] <= 1) begin
          count_m[book][req.side][index] = 0;
          qty_m[book][req.side][index]   = 0;
        end else begin
          count_m[book][req.side][index] -= 1;
          qty_m[book][req.side][index] = qty_m[book][req.side][index] / 2 + 1;
        end
      end
      default: begin
        if (count_m[book][req.side][index] != 0) begin
          qty_m[book][req.side][index] += longint'(add_qty);
        end
      end
    endcase
    if (!was_set && (count_m[book][req.side][index] != 0)) begin
      leaf_fill[book][req.side][leaf] += 1;
    end else if (was_set && (count_m[book][req.side][index] == 0)) begin
      leaf_fill[book][req.side][leaf] -= 1;
    end

    level                = '0;
    level.valid          = 1'b1;
    level.book           = book_t'(book);
    level.side           = req.side;
    level.price          = base_m[book] + 32'(req.offset);
    level.qty            = qsum_t'(qty_m[book][req.side][index]);
    level.count          = count_t'(count_m[book][req.side][index]);

    occupancy            = '0;
    occupancy.valid      = 1'b1;
    occupancy.book       = book_t'(book);
    occupancy.side       = req.side;
    occupancy.leaf_index = SUMMARY_W'(leaf);
    for (int bit_index = 0; bit_index < LEAF_BITS; bit_index++) begin
      occupancy.leaf[bit_index] = (count_m[book][req.side][leaf*LEAF_BITS+bit_index] != 0);
    end
    for (int block = 0; block < SUMMARY_BITS; block++) begin
      occupancy.summary[block] = (leaf_fill[book][req.side][block] != 0);
    end
  endfunction

  function automatic bit empties_command(bcmd_apply_t command);
    return command.valid && command.ok &&
        ((command.kind == BCMD_ADD_INSTR) || (command.kind == BCMD_REMOVE_INSTR));
  endfunction

  // Applies a slot to the model in the block's order and queues what must leave
  function automatic void build_slot(ref slot_s slot, input op_req_t reqs[$]);
    slot_meta_t                    m;
    book_token_t                   expected;
    lvl_user_t                     user;
    logic        [WIRE_BEAT_W-1:0] beat;
    lvl_rec_t                      record0;
    lvl_rec_t                      record1;
    int                            book;
    int                            bcmd_book;
    int                            emptied_book;
    side_e                         emptied_side;

    m    = slot.meta;
    book = int'(m.book);
    bcmd_book = int'(m.bcmd.book);

    if (m.bcmd.valid && m.bcmd.ok) begin
      if (m.bcmd.kind == BCMD_ADD_INSTR) begin
        base_m[bcmd_book] = m.bcmd.base & ~32'(LEAF_BITS - 1);
      end
      if ((m.bcmd.kind == BCMD_ADD_INSTR) || (m.bcmd.kind == BCMD_REMOVE_INSTR)) begin
        clear_book(bcmd_book);
      end
      if (m.bcmd.kind != BCMD_SLIDE) begin
        stale_m[bcmd_book] = 1'b0;
      end
    end
    stale_m = stale_m | m.stale_set;
    if (m.clear) begin
      clear_book(book);
    end
    stale_m = stale_m & ~m.stale_clr;

    emptied_book = -1;
    emptied_side = SIDE_BID;
    if (m.clear || empties_command(m.bcmd)) cover_clear++;
    slot.num_ops = reqs.size();
    for (int op = 0; op < reqs.size(); op++) begin
      bit had_best;
      bit has_best;
      int old_best;
      int new_best;
      had_best = model_best(book, reqs[op].side, old_best);
      apply_op(book, reqs[op], slot.upd[op], slot.occ[op]);
      has_best = model_best(book, reqs[op].side, new_best);
      if ((op == 0) && (late_empty_book == book) && (late_empty_side == reqs[op].side)) begin
        cover_refill_next++;
      end
      if (had_best && (!has_best || (new_best != old_best)) && (reqs[op].offset == old_best)) begin
        cover_best_emptied++;
        if (op == 1) cover_late_empty++;
        emptied_book = book;
        emptied_side = reqs[op].side;
      end
      if (!had_best && has_best) cover_recovered++;
    end
    late_empty_book = emptied_book;
    late_empty_side = emptied_side;

    if (m.bcmd.valid) begin
      user           = model_user(m, bcmd_book);
      record0        = '0;
      record0.kind   = REC_CMD;
      record0.tag    = m.bcmd.tag;
      record0.status = 4'(m.bcmd.status);
      beat           = {user, 128'(0), record0};
      beat_queue.push_back(beat);
    end
    user = model_user(m, book);
    if (user.flags[FLAG_LOCKED]) cover_locked++;
    if (user.flags[FLAG_CROSSED]) cover_crossed++;
    if (m.beat) begin
      record0 = '0;
      record1 = '0;
      if (m.clear) begin
        record0.kind = REC_CLEAR;
      end else begin
        if (slot.num_ops > 0) record0 = model_level_record(slot.upd[0]);
        if (slot.num_ops > 1) record1 = model_level_record(slot.upd[1]);
      end
      beat = {user, record1, record0};
      beat_queue.push_back(beat);
    end

    expected            = '0;
    expected.valid      = 1'b1;
    expected.feed       = m.feed;
    expected.seq        = m.seq;
    expected.seq_ok     = m.seq_ok;
    expected.book_valid = m.beat;
    expected.book       = m.book;
    expected.bid_valid  = !user.flags[FLAG_BID_EMPTY];
    expected.bid        = user.best_bid;
    expected.ask_valid  = !user.flags[FLAG_ASK_EMPTY];
    expected.ask        = user.best_ask;
    expected.clr_valid  = empties_command(m.bcmd);
    expected.clr_book   = m.bcmd.book;
    expected.stale      = stale_m;
    token_queue.push_back(expected);
  endfunction

  // STIMULUS HELPERS
  function automatic slot_meta_t event_meta(int book);
    slot_meta_t m;
    m        = '0;
    m.valid  = 1'b1;
    m.feed   = feed_t'($urandom);
    m.seq    = seq_t'(seq_counter);
    m.seq_ok = 1'b1;
    m.beat   = 1'b1;
    m.book   = book_t'(book);
    seq_counter++;
    return m;
  endfunction

  function automatic bcmd_apply_t add_command(int book, int unsigned base);
    bcmd_apply_t command;
    command        = '0;
    command.valid  = 1'b1;
    command.ok     = 1'b1;
    command.status = CMD_ST_OK;
    command.kind   = BCMD_ADD_INSTR;
    command.book   = book_t'(book);
    command.base   = base;
    command.tag    = tag_t'($urandom);
    return command;
  endfunction

  function automatic int unsigned random_base();
    int unsigned base;
    base = $urandom;
    if (base > 32'hFFFF_FFFF - NUM_TICKS) base = base - NUM_TICKS;
    case ($urandom % 4)
      0: base = base % (4 * NUM_TICKS);
      default: ;
    endcase
    return base & ~32'(LEAF_BITS - 1);
  endfunction

  function automatic op_req_t make_req(side_e side, int offset, op_kind_e kind);
    op_req_t req;
    req.side   = side;
    req.offset = offset;
    req.kind   = kind;
    return req;
  endfunction

  // A level worth removing: the best most of the time, else one near it
  function automatic bit pick_occupied(int book, side_e side, output int offset);
    int start;
    if (!model_best(book, side, offset)) return 1'b0;
    if (($urandom % 100) < 55) return 1'b1;
    start = $urandom % NUM_TICKS;
    for (int step = 0; step < NUM_TICKS; step++) begin
      offset = (start + step) % NUM_TICKS;
      if (count_m[book][side][tick_index(book, offset)] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int near_offset(int book, side_e side);
    int best;
    int other;
    int offset;
    if (($urandom % 100) < 8) begin
      return (($urandom % 3) == 0) ? ((($urandom % 2) == 0) ? 0 : NUM_TICKS - 1)
                                   : int'($urandom % NUM_TICKS);
    end
    if (model_best(book, side, best)) begin
      offset = best + int'($urandom % 7) - 3;
    end else if (model_best(book, (side == SIDE_BID) ? SIDE_ASK : SIDE_BID, other)) begin
      offset = other + int'($urandom % 5) - 2;
    end else begin
      offset = NUM_TICKS / 2 + int'($urandom % 9) - 4;
    end
    if (offset < 0) offset = 0;
    if (offset >= NUM_TICKS) offset = NUM_TICKS - 1;
    return offset;
  endfunction

  function automatic side_e random_side();
    return (($urandom % 2) == 0) ? SIDE_BID : SIDE_ASK;
  endfunction

  // One random slot on a small set of busy books
  function automatic void random_slot(ref slot_s slot);
    op_req_t    reqs         [$];
    int         book;
    int         choice;
    int         offset;
    int         other_offset;
    side_e      side;
    slot_meta_t m;

    book = ($urandom % 100 < 70) ? int'($urandom % 2) : int'($urandom % NUM_BOOKS);
    m    = event_meta(book);
    side = random_side();
    choice = $urandom % 100;

    if (choice < 30) begin
      reqs.push_back(make_req(side, near_offset(book, side), OP_ADD));
    end else if (choice < 50) begin
      if (pick_occupied(book, side, offset)) begin
        reqs.push_back(make_req(side, offset, (($urandom % 3) == 0) ? OP_DEC : OP_DRAIN));
      end
    end else if (choice < 72) begin
      // modify that moves price, often out of the best
      if (pick_occupied(book, side, offset)) begin
        other_offset = near_offset(book, side);
        reqs.push_back(make_req(side, offset, (($urandom % 4) == 0) ? OP_DEC : OP_DRAIN));
        reqs.push_back(make_req(side, other_offset, OP_ADD));
      end
    end else if (choice < 77) begin
      // level emptied and refilled in one slot
      if (pick_occupied(book, side, offset)) begin
        reqs.push_back(make_req(side, offset, OP_DRAIN));
        reqs.push_back(make_req(side, offset, OP_ADD));
      end
    end else if (choice < 82) begin
      if (pick_occupied(book, side, offset)) begin
        reqs.push_back(make_req(side, offset, OP_QTY));
      end
    end else if (choice < 84) begin
      m.clear     = 1'b1;
      m.stale_clr = book_vec_t'(1) << book;
    end else if (choice < 88) begin
      m.stale_set = book_vec_t'(1) << book;  // error dropped by the order table
    end else if (choice < 92) begin
      m.beat = 1'b0;  // dropped before the book
    end else if (choice < 96) begin
      // best empties in the slot's second cycle
      if (pick_occupied(book, side, offset)) begin
        reqs.push_back(make_req(random_side(), near_offset(book, side), OP_ADD));
        reqs.push_back(make_req(side, offset, OP_DRAIN));
      end
    end

    if (($urandom % 100) < 3) begin
      m.stale_set = m.stale_set | book_vec_t'($urandom);
    end

    if (($urandom % 100) < 6) begin
      m.bcmd       = '0;
      m.bcmd.valid = 1'b1;
      m.bcmd.book  = book_t'(($urandom % 2 == 0) ? book : int'($urandom % NUM_BOOKS));
      m.bcmd.tag   = tag_t'($urandom);
      case ($urandom % 4)
        0: m.bcmd = add_command(int'(m.bcmd.book), random_base());
        1: begin
          m.bcmd.kind   = BCMD_REMOVE_INSTR;
          m.bcmd.ok     = ($urandom % 4) != 0;
          m.bcmd.status = m.bcmd.ok ? CMD_ST_OK : CMD_ST_UNBOUND;
        end
        2: begin
          m.bcmd.kind   = BCMD_STALE_CLEAR;
          m.bcmd.ok     = ($urandom % 4) != 0;
          m.bcmd.status = m.bcmd.ok ? CMD_ST_OK : CMD_ST_UNBOUND;
        end
        default: begin
          m.bcmd.kind   = BCMD_SLIDE;
          m.bcmd.status = CMD_ST_SLIDE_ARG;
        end
      endcase
    end

    if (m.clear) reqs.delete();
    if (!m.beat) reqs.delete();
    slot.meta = m;
    build_slot(slot, reqs);
  endfunction

  // DRIVER
  task automatic idle_inputs();
    meta <= '0;
    upd  <= '0;
    occ  <= '0;
  endtask

  task automatic drive_slot(slot_s slot, int gap);
    int need;
    int waited;
    need   = slot.meta.bcmd.valid ? 2 : 1;
    waited = 0;
    while (credits < need) begin
      @(posedge clk);
      idle_inputs();
      waited++;
      if (waited > 4 * LVL_FIFO_DEPTH + 1000) begin
        $display("FAIL cycle %0d: level credits never came back", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "tb_best failed");
      end
    end
    credits -= need;
    @(posedge clk);
    meta <= slot.meta;
    upd  <= (slot.num_ops > 0) ? slot.upd[0] : '0;
    occ  <= (slot.num_ops > 0) ? slot.occ[0] : '0;
    issue_cycles.push_back(cycle + 1);
    @(posedge clk);
    meta <= '0;
    upd  <= (slot.num_ops > 1) ? slot.upd[1] : '0;
    occ  <= (slot.num_ops > 1) ? slot.occ[1] : '0;
    repeat (gap) begin
      @(posedge clk);
      idle_inputs();
    end
  endtask

  task automatic run_slot(slot_s slot);
    drive_slot(slot, (($urandom % 100) < 70) ? 0 : int'($urandom % 4));
  endtask

  task automatic directed_slot(int book, bcmd_apply_t command, bit clear, op_req_t reqs[$]);
    slot_s slot;
    slot.meta      = event_meta(book);
    slot.meta.bcmd = command;
    if (clear) begin
      slot.meta.clear     = 1'b1;
      slot.meta.stale_clr = book_vec_t'(1) << book;
    end
    build_slot(slot, reqs);
    drive_slot(slot, 0);
  endtask

  // CHECKERS
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin
      credits = credits + int'(lvl_credit);
      if (credits > LVL_FIFO_DEPTH) begin
        failed++;
        $display("FAIL cycle %0d: more credits returned than reserved", cycle);
      end
      if (token.valid) begin
        check_token();
      end
      if (lvl_tvalid && lvl_tready) begin
        check_beat();
      end
    end
  end

  task automatic check_token();
    book_token_t expected;
    longint      issued;
    if (token_queue.size() == 0) begin
      failed++;
      $display("FAIL cycle %0d: unexpected token", cycle);
      return;
    end
    expected = token_queue.pop_front();
    issued   = issue_cycles.pop_front();
    if (token_latency < 0) token_latency = int'(cycle - issued);
    if (token !== expected || stale !== expected.stale || int'(cycle - issued) != token_latency)
    begin
      failed++;
      $display("FAIL cycle %0d: token seq %0d\n  got  %p\n  want %p\n  latency %0d", cycle,
               expected.seq, token, expected, cycle - issued);
    end else begin
      passed++;
    end
  endtask

  task automatic check_beat();
    logic      [WIRE_BEAT_W-1:0] expected;
    lvl_user_t                   want_user;
    if (beat_queue.size() == 0) begin
      failed++;
      $display("FAIL cycle %0d: unexpected level beat", cycle);
      return;
    end
    expected = beat_queue.pop_front();
    if ({lvl_tuser, lvl_tdata} !== expected) begin
      failed++;
      want_user = expected[WIRE_BEAT_W-1-:LVL_USER_W];
      $display("FAIL cycle %0d: level beat\n  got  user %p\n  want user %p", cycle,
               lvl_user_t'(lvl_tuser), want_user);
      $display("  got  data %h\n  want data %h", lvl_tdata, expected[LVL_DATA_W-1:0]);
    end else begin
      passed++;
    end
  endtask

  always @(posedge clk) begin
    lvl_tready <= ($urandom % 100) < ready_percent;
  end

  // DIRECTED CASES
  task automatic directed_cases();
    bcmd_apply_t none;
    op_req_t     no_ops[$];
    int          mid;
    none = '0;
    mid  = NUM_TICKS / 2;

    // Book 0 at a base whose block sits mid-ladder, so the window wraps
    directed_slot(0, add_command(0, 32'(NUM_TICKS * 3 + NUM_TICKS / 2 + LEAF_BITS)), 0, no_ops);
    directed_slot(1, add_command(1, 32'(LEAF_BITS * 2)), 0, no_ops);

    // Bid 100 empties and a modify moves the order to 130 in one slot
    directed_slot(0, none, 0, {make_req(SIDE_BID, mid - 5, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, mid, OP_ADD)});
    directed_slot(0, none, 0, {
                  make_req(SIDE_BID, mid, OP_DRAIN), make_req(SIDE_BID, mid + 3, OP_ADD)});

    // Best empties in a slot's second cycle and the next slot adds and removes
    directed_slot(0, none, 0, {
                  make_req(SIDE_ASK, mid + 8, OP_ADD), make_req(SIDE_BID, mid + 3, OP_DRAIN)});
    directed_slot(0, none, 0, {
                  make_req(SIDE_BID, mid - 2, OP_ADD), make_req(SIDE_BID, mid - 5, OP_DRAIN)});
    directed_slot(0, none, 0, {
                  make_req(SIDE_BID, mid - 2, OP_DRAIN), make_req(SIDE_BID, mid - 9, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, mid - 9, OP_DRAIN)});

    // One-sided book recovering, then locked and crossed
    directed_slot(0, none, 0, {make_req(SIDE_BID, mid + 1, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, mid + 8, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, mid + 9, OP_ADD)});
    directed_slot(0, none, 0, {
                  make_req(SIDE_BID, mid + 9, OP_DRAIN), make_req(SIDE_ASK, mid + 8, OP_DRAIN)});

    // Window edges, both ends of the circular ladder
    directed_slot(1, none, 0, {
                  make_req(SIDE_BID, 0, OP_ADD), make_req(SIDE_ASK, NUM_TICKS - 1, OP_ADD)});
    directed_slot(1, none, 0, {
                  make_req(SIDE_BID, NUM_TICKS - 1, OP_ADD), make_req(SIDE_ASK, 0, OP_ADD)});
    directed_slot(1, none, 0, {
                  make_req(SIDE_BID, NUM_TICKS - 1, OP_DRAIN), make_req(SIDE_ASK, 0, OP_DRAIN)});

    // Clear-book event, then adds in the very next slot
    directed_slot(0, none, 1, no_ops);
    directed_slot(0, none, 0, {make_req(SIDE_ASK, mid, OP_ADD), make_req(SIDE_BID, mid - 1, OP_ADD)
                  });

    // Re-added book with an event in the same slot
    directed_slot(0, add_command(0, 32'(LEAF_BITS * 5)), 0, {
                  make_req(SIDE_BID, 3, OP_ADD), make_req(SIDE_ASK, 4, OP_ADD)});
  endtask

  // MAIN
  int num_slots;
  int seed;

  initial begin
    slot_s slot;
    if (!$value$plusargs("slots=%d", num_slots)) num_slots = 20000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_inputs();
    lvl_tready = 1'b1;
    reset_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    directed_cases();

    for (int index = 0; index < num_slots; index++) begin
      if ((index % 2000) == 0) begin
        case ((index / 2000) % 4)
          0: ready_percent = 100;
          1: ready_percent = 60;
          2: ready_percent = 15;
          default: ready_percent = 90;
        endcase
      end
      random_slot(slot);
      run_slot(slot);

      // Reset in the middle of traffic, with the leaf RAMs holding old words
      if (index == num_slots / 2) begin
        repeat (3) @(posedge clk);
        idle_inputs();
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        beat_queue.delete();
        token_queue.delete();
        issue_cycles.delete();
        credits = LVL_FIFO_DEPTH;
        reset_model();
        rst_n <= 1'b1;
        @(posedge clk);
        directed_cases();
      end
    end

    ready_percent = 100;
    repeat (200) @(posedge clk);
    if (beat_queue.size() != 0 || token_queue.size() != 0) begin
      failed++;
      $display("FAIL: %0d beats and %0d tokens never came out", beat_queue.size(),
               token_queue.size());
    end
    if (credits != LVL_FIFO_DEPTH) begin
      failed++;
      $display("FAIL: %0d credits outstanding at the end", LVL_FIFO_DEPTH - credits);
    end
    $display("token latency %0d cycles from i_meta", token_latency);
    $display("cover: best emptied %0d, in second cycle %0d, next slot on that side %0d",
             cover_best_emptied, cover_late_empty, cover_refill_next);
    $display("cover: side recovered %0d, locked %0d, crossed %0d, clears %0d", cover_recovered,
             cover_locked, cover_crossed, cover_clear);
    if ((cover_late_empty == 0) || (cover_refill_next == 0) || (cover_recovered == 0) ||
        (cover_locked == 0) || (cover_crossed == 0) || (cover_clear == 0)) begin
      failed++;
      $display("FAIL: a cover point was never reached");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_best failed");
    $finish;
  end

endmodule
