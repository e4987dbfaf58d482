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

  // Fold of a slide, seen by qlb_best as an occupancy update with no record
  typedef struct {
    int      book;
    op_req_t req;
  } fold_req_t;

  typedef logic [1:0][NUM_BOOKS-1:0] window_t;

  // Bests of one book as a token carries them
  typedef struct packed {
    logic   bid_valid;
    price_t bid;
    logic   ask_valid;
    price_t ask;
  } bests_t;

  typedef bests_t [NUM_BOOKS-1:0] book_bests_t;

  typedef struct {
    slot_meta_t meta;
    window_t    window;
    int         num_ops;
    lvl_upd_t   upd[2];
    occ_upd_t   occ[2];
    occ_upd_t   slide_occ[2];  // fold and summary updates, by slot cycle
  } slot_s;

  // CLOCK AND DUT
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  slot_meta_t                   meta;
  lvl_upd_t                     upd;
  occ_upd_t                     occ;
  occ_upd_t                     slide_occ;
  logic                         lvl_tvalid;
  logic                         lvl_tready;
  logic        [LVL_DATA_W-1:0] lvl_tdata;
  logic        [LVL_USER_W-1:0] lvl_tuser;
  logic        [           1:0] lvl_credit;
  book_token_t                  token;
  book_vec_t                    stale;
  window_t                      window;
  snap_t                        snap;
  logic                         fold_credit;

  always #5 clk = ~clk;

  qlb_best u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_meta       (meta),
      .i_upd        (upd),
      .i_occ        (occ),
      .i_slide_occ  (slide_occ),
      .i_window     (window),
      .i_snap       (snap),
      .o_fold_credit(fold_credit),
      .o_lvl_tvalid (lvl_tvalid),
      .i_lvl_tready (lvl_tready),
      .o_lvl_tdata  (lvl_tdata),
      .o_lvl_tuser  (lvl_tuser),
      .o_lvl_credit (lvl_credit),
      .o_token      (token),
      .o_stale      (stale)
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
  int cover_slide = 0;  // accepted slides
  int cover_slide_summary = 0;  // slides whose summary updates both fit in the slot
  int cover_window = 0;  // beats with a window flag over a side that has levels
  int cover_fold = 0;  // fold updates
  int late_empty_book = -1;
  side_e late_empty_side;

  // BESTS UPDATES
  // Window flags and bests as the model holds them, the bests of each slot
  // (after the slot, and after the fold of its first cycle with the flags
  // before it), and what the scheduler last heard of every book
  bests_t raw_m[NUM_BOOKS];  // window flags not applied
  window_t window_m;
  book_bests_t slot_bests_queue[$];
  book_bests_t early_bests_queue[$];
  int bind_queue[$];  // book bound by the slot's command, else -1
  feed_t bind_feed_queue[$];
  book_bests_t bests_now;  // after the last slot token
  feed_t book_feed_m[NUM_BOOKS];
  seq_t feed_seq_m[NUM_FEEDS];
  book_vec_t last_stale;
  bit heard_mid[NUM_BOOKS];
  longint unsigned heard_sum[NUM_BOOKS];
  int bests_tokens = 0;
  int cover_bests_early = 0;  // bests update holding the next slot's first fold
  int cover_slide_wait = 0;  // slide of another book's slot that leaves it waiting

  logic [WIRE_BEAT_W-1:0] beat_queue[$];
  logic [WIRE_BEAT_W-1:0] fold_queue[$];  // fold beats, in snap order
  int beat_slide_book[$];  // book of an accepted slide's command beat, else -1
  int fold_slides_before[$];  // slides of the snap's book driven before the snap
  int fold_book[$];
  int slides_driven[NUM_BOOKS];
  int slide_beats_out[NUM_BOOKS];
  int force_snap_book = -1;  // next snap goes to this book at once
  int cover_snap_behind_slide = 0;  // snaps sent while their book owes a slide beat
  int fold_credits = FOLD_CREDITS;
  int snap_percent = 0;
  bit snaps_on = 1'b0;
  int cover_snap_stalled = 0;  // snaps sent while the level output is stalled
  int cover_credits_out = 0;  // snaps sent with the last fold credit
  int slot_beats_seen = 0;
  int fold_beats_seen = 0;
  book_token_t token_queue[$];
  longint issue_cycles[$];
  longint issue_log[$];  // issue cycles of a directed run that must be at full rate
  bit log_issues = 1'b0;
  int token_latency = -1;

  function automatic int tick_index(int book, int offset);
    return int'((base_m[book] + 32'(offset)) % NUM_TICKS);
  endfunction

  function automatic void reset_model();
    for (int book = 0; book < NUM_BOOKS; book++) begin
      base_m[book] = 0;
      clear_book(book);
      refresh_raw(book);
      book_feed_m[book] = '0;
      heard_mid[book]   = 1'b0;
      heard_sum[book]   = 0;
    end
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      feed_seq_m[feed] = '0;
    end
    stale_m    = '0;
    last_stale = '0;
    window_m   = '0;
    bests_now  = flagged_bests('0);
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

  // A side waiting for a fold reads as empty with its window flag
  function automatic lvl_user_t model_user(slot_meta_t slot_meta, window_t flags, int book);
    lvl_user_t user;
    int        bid_offset;
    int        ask_offset;
    bit        bid_valid;
    bit        ask_valid;
    bid_valid                   = model_best(book, SIDE_BID, bid_offset) && !flags[SIDE_BID][book];
    ask_valid                   = model_best(book, SIDE_ASK, ask_offset) && !flags[SIDE_ASK][book];
    user                        = '0;
    user.seq                    = slot_meta.seq;
    user.feed                   = 2'(slot_meta.feed);
    user.book                   = 4'(book);
    user.best_bid               = bid_valid ? base_m[book] + 32'(bid_offset) : '0;
    user.best_ask               = ask_valid ? base_m[book] + 32'(ask_offset) : '0;
    user.flags[FLAG_STALE]      = stale_m[book];
    user.flags[FLAG_BID_EMPTY]  = !bid_valid;
    user.flags[FLAG_ASK_EMPTY]  = !ask_valid;
    user.flags[FLAG_LOCKED]     = bid_valid && ask_valid && (bid_offset == ask_offset);
    user.flags[FLAG_CROSSED]    = bid_valid && ask_valid && (bid_offset > ask_offset);
    user.flags[FLAG_BID_WINDOW] = flags[SIDE_BID][book];
    user.flags[FLAG_ASK_WINDOW] = flags[SIDE_ASK][book];
    return user;
  endfunction

  function automatic void refresh_raw(int book);
    int offset;
    raw_m[book].bid_valid = model_best(book, SIDE_BID, offset);
    raw_m[book].bid       = raw_m[book].bid_valid ? base_m[book] + 32'(offset) : '0;
    raw_m[book].ask_valid = model_best(book, SIDE_ASK, offset);
    raw_m[book].ask       = raw_m[book].ask_valid ? base_m[book] + 32'(offset) : '0;
  endfunction

  function automatic book_bests_t flagged_bests(window_t flags);
    book_bests_t result;
    for (int book = 0; book < NUM_BOOKS; book++) begin
      result[book] = raw_m[book];
      if (flags[SIDE_BID][book]) begin
        result[book].bid_valid = 1'b0;
        result[book].bid       = '0;
      end
      if (flags[SIDE_ASK][book]) begin
        result[book].ask_valid = 1'b0;
        result[book].ask       = '0;
      end
    end
    return result;
  endfunction

  // The mid unit's rule: both sides, not crossed, sum at least 1
  function automatic bit bests_mid(bests_t bests, output longint unsigned sum);
    sum = longint'(bests.bid) + longint'(bests.ask);
    return bests.bid_valid && bests.ask_valid && (bests.bid <= bests.ask) && (sum >= 1);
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

  function automatic occ_upd_t model_occupancy(int book, side_e side, int leaf);
    occ_upd_t occupancy;
    occupancy            = '0;
    occupancy.valid      = 1'b1;
    occupancy.book       = book_t'(book);
    occupancy.side       = side;
    occupancy.leaf_index = SUMMARY_W'(leaf);
    for (int bit_index = 0; bit_index < LEAF_BITS; bit_index++) begin
      occupancy.leaf[bit_index] = (count_m[book][side][leaf*LEAF_BITS+bit_index] != 0);
    end
    for (int block = 0; block < SUMMARY_BITS; block++) begin
      occupancy.summary[block] = (leaf_fill[book][side][block] != 0);
    end
    return occupancy;
  endfunction

  // SLIDES
  // The ladder refuses a slide that would push a live best out of the window,
  // so the testbench only sends accepted slides that it would accept.
  function automatic bit slide_fits(int book, int shift);
    int best;
    int edge_offset;
    if (shift > 0) begin
      for (int offset = 0; offset < shift; offset++) begin
        if (count_m[book][SIDE_ASK][tick_index(book, offset)] != 0) return 1'b0;
      end
      if (model_best(book, SIDE_BID, best) && (best < shift)) return 1'b0;
    end else begin
      edge_offset = NUM_TICKS + shift;
      for (int offset = edge_offset; offset < NUM_TICKS; offset++) begin
        if (count_m[book][SIDE_BID][tick_index(book, offset)] != 0) return 1'b0;
      end
      if (model_best(book, SIDE_ASK, best) && (best >= edge_offset)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Empties the leaving blocks and moves the base, returning the first leaving leaf
  function automatic int slide_book(int book, int shift);
    int first_offset;
    int size;
    int first_leaf;
    int index;
    size         = (shift > 0) ? shift : -shift;
    first_offset = (shift > 0) ? 0 : NUM_TICKS + shift;
    first_leaf   = tick_index(book, first_offset) / LEAF_BITS;
    for (int offset = first_offset; offset < first_offset + size; offset++) begin
      index = tick_index(book, offset);
      for (int side = 0; side < 2; side++) begin
        count_m[book][side][index] = 0;
        qty_m[book][side][index] = 0;
        leaf_fill[book][side][index/LEAF_BITS] = 0;
      end
    end
    base_m[book] = base_m[book] + 32'(shift);
    cover_slide++;
    return first_leaf;
  endfunction

  function automatic bcmd_apply_t slide_command(int book, int shift);
    bcmd_apply_t command;
    longint      new_base;
    command       = '0;
    command.valid = 1'b1;
    command.kind  = BCMD_SLIDE;
    command.book  = book_t'(book);
    command.shift = SHIFT_W'(shift);
    command.tag   = tag_t'($urandom);
    new_base      = longint'(base_m[book]) + longint'(shift);
    if ((new_base < 0) || (new_base + NUM_TICKS > 64'h1_0000_0000)) begin
      command.status = CMD_ST_SLIDE_ARG;
    end else if (!slide_fits(book, shift)) begin
      command.status = CMD_ST_SLIDE_BEST;
    end else begin
      command.ok     = 1'b1;
      command.status = CMD_ST_OK;
    end
    return command;
  endfunction

  function automatic int random_shift();
    int blocks;
    blocks = (($urandom % 100) < 70) ? 1 + int'($urandom % 3) : 1 + int'($urandom % (SUMMARY_BITS - 1));
    return (($urandom % 2) == 0) ? blocks * LEAF_BITS : -blocks * LEAF_BITS;
  endfunction

  function automatic bit empties_command(bcmd_apply_t command);
    return command.valid && command.ok &&
        ((command.kind == BCMD_ADD_INSTR) || (command.kind == BCMD_REMOVE_INSTR));
  endfunction

  // Applies a slot to the model in the block's order and queues what must leave.
  // Summary updates of an accepted slide, then folds, go on the slide port in
  // the first slot cycle whose op is on the other side or absent. Whatever does
  // not fit in the slot is not sent.
  function automatic void build_slot(ref slot_s slot, input op_req_t reqs[$],
                                     input fold_req_t folds[$], input bit send_summary);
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
    int                            leaving_leaf;
    bit                            slid;
    lvl_upd_t                      unused_level;
    fold_req_t                     pending        [$];
    fold_req_t                     item;
    bit                            is_summary     [$];
    int                            summaries_sent;
    window_t                       flags_before;
    book_bests_t                   early;
    bit                            slide_wait;

    flags_before = window_m;
    m    = slot.meta;
    slid = 1'b0;
    leaving_leaf = 0;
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
      end else begin
        leaving_leaf = slide_book(bcmd_book, int'(m.bcmd.shift));
        slid = 1'b1;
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
    if (slid && send_summary) begin
      for (int side = 0; side < 2; side++) begin
        item.book = bcmd_book;
        item.req  = make_req(side_e'(side), 0, OP_QTY);
        pending.push_back(item);
        is_summary.push_back(1'b1);
      end
    end
    foreach (folds[index]) begin
      pending.push_back(folds[index]);
      is_summary.push_back(1'b0);
    end

    slot.slide_occ[0] = '0;
    slot.slide_occ[1] = '0;
    summaries_sent    = 0;
    for (int op = 0; op < 2; op++) begin
      bit had_best;
      bit has_best;
      int old_best;
      int new_best;
      if (op < reqs.size()) begin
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

      // One slide update a cycle, never on the side of the cycle's op
      for (int index = 0; index < pending.size(); index++) begin
        if ((op < reqs.size()) && (pending[index].req.side == reqs[op].side)) continue;
        if (is_summary[index]) begin
          slot.slide_occ[op] =
              model_occupancy(pending[index].book, pending[index].req.side, leaving_leaf);
          summaries_sent++;
        end else begin
          apply_op(pending[index].book, pending[index].req, unused_level, slot.slide_occ[op]);
          refresh_raw(pending[index].book);
          cover_fold++;
        end
        pending.delete(index);
        is_summary.delete(index);
        break;
      end

      // A bests update in the cycle before this slot's token can hold the
      // fold of its first cycle, under the flags of the slot before
      if (op == 0) early = flagged_bests(flags_before);
    end
    late_empty_book = emptied_book;
    late_empty_side = emptied_side;
    if (summaries_sent == 2) cover_slide_summary++;

    if (m.bcmd.valid) begin
      user           = model_user(m, slot.window, bcmd_book);
      record0        = '0;
      record0.kind   = REC_CMD;
      record0.tag    = m.bcmd.tag;
      record0.status = 4'(m.bcmd.status);
      beat           = {user, 128'(0), record0};
      beat_queue.push_back(beat);
      beat_slide_book.push_back(slid ? bcmd_book : -1);
    end
    user = model_user(m, slot.window, book);
    if (user.flags[FLAG_LOCKED]) cover_locked++;
    for (int side = 0; side < 2; side++) begin
      int offset;
      if (slot.window[side][book] && model_best(book, side_e'(side), offset)) cover_window++;
    end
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
      beat_slide_book.push_back(-1);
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
    slide_wait = slid && (slot.window[SIDE_BID][bcmd_book] || slot.window[SIDE_ASK][bcmd_book]) &&
        !(m.beat && (book == bcmd_book));
    if (slide_wait) cover_slide_wait++;
    expected.clr_valid = empties_command(m.bcmd) || slide_wait;
    expected.clr_book  = m.bcmd.book;
    expected.stale     = stale_m;
    token_queue.push_back(expected);

    refresh_raw(book);
    if (m.bcmd.valid) refresh_raw(bcmd_book);
    window_m = slot.window;
    slot_bests_queue.push_back(flagged_bests(slot.window));
    early_bests_queue.push_back(early);
    bind_queue.push_back((m.bcmd.valid && m.bcmd.ok && (m.bcmd.kind == BCMD_ADD_INSTR)) ? bcmd_book
                         : -1);
    bind_feed_queue.push_back(m.feed);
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
    fold_req_t  folds        [$];
    fold_req_t  fold;
    int         flag_side;
    int         flag_book;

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

    if (!m.bcmd.valid && (($urandom % 100) < 3)) begin
      m.bcmd =
          slide_command((($urandom % 4) != 0) ? book : int'($urandom % NUM_BOOKS), random_shift());
      if (m.bcmd.ok && (($urandom % 5) == 0)) begin
        m.bcmd.ok     = 1'b0;
        m.bcmd.status = CMD_ST_SLIDE_BUSY;
      end
    end

    if (($urandom % 100) < 8) begin
      fold.book = (($urandom % 100) < 70) ? book : int'($urandom % NUM_BOOKS);
      fold.req  = make_req(random_side(), 0, OP_ADD);
      if ((($urandom % 3) == 0) && pick_occupied(fold.book, fold.req.side, offset)) begin
        fold.req.offset = offset;
        fold.req.kind   = OP_DRAIN;
      end else begin
        fold.req.offset = near_offset(fold.book, fold.req.side);
      end
      folds.push_back(fold);
    end

    // Flags last until a slot changes them, and a slot changes those of one
    // or two books, as the slide of its book or the active slide does
    slot.window = window_m;
    flag_side   = int'($urandom % 2);
    flag_book   = int'($urandom % NUM_BOOKS);
    if (($urandom % 100) < 12) slot.window[flag_side][book] = !slot.window[flag_side][book];
    if (($urandom % 100) < 4) slot.window[flag_side][flag_book] = !slot.window[flag_side][flag_book];
    if (($urandom % 100) < 4) slot.window = '0;

    if (m.clear) reqs.delete();
    if (!m.beat) reqs.delete();
    slot.meta = m;
    build_slot(slot, reqs, folds, ($urandom % 100) < 80);
  endfunction

  // DRIVER
  task automatic idle_inputs();
    meta      <= '0;
    upd       <= '0;
    occ       <= '0;
    slide_occ <= '0;
  endtask


  // The ladder's flags after a slot are valid two cycles after its meta and
  // held until the next slot's replace them
  task automatic drive_window(window_t flags);
    fork
      begin
        repeat (2) @(posedge clk);
        window <= flags;
      end
    join_none
  endtask

  task automatic idle_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      idle_inputs();
    end
  endtask

  // One process builds the directed slots and drives every slot, so that this
  // code is compiled once. Verilator inlines each call of a task with timing,
  // and build_slot with it, and the directed cases made about 500,000 lines of
  // C++ that took most of the build.
  bit          drive_build;  // the slot is built from the directed fields first
  int          drive_book;
  bcmd_apply_t drive_command;
  bit          drive_clear;
  op_req_t     drive_reqs[$];
  window_t     drive_flags;
  fold_req_t   drive_folds[$];
  bit          drive_summary;
  slot_s       drive_item;
  int          drive_gap;
  event        drive_go;
  event        drive_done;

  task automatic drive_slot(slot_s slot, int gap);
    drive_build = 1'b0;
    drive_item  = slot;
    drive_gap   = gap;
    ->drive_go;
    @(drive_done);
  endtask

  initial begin
    forever begin
      int need;
      int waited;
      @(drive_go);
      if (drive_build) begin
        drive_item.meta      = event_meta(drive_book);
        drive_item.meta.bcmd = drive_command;
        drive_item.window    = drive_flags;
        if (drive_clear) begin
          drive_item.meta.clear     = 1'b1;
          drive_item.meta.stale_clr = book_vec_t'(1) << drive_book;
        end
        build_slot(drive_item, drive_reqs, drive_folds, drive_summary);
      end
      need   = drive_item.meta.bcmd.valid ? 2 : 1;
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
      meta      <= drive_item.meta;
      upd       <= (drive_item.num_ops > 0) ? drive_item.upd[0] : '0;
      occ       <= (drive_item.num_ops > 0) ? drive_item.occ[0] : '0;
      slide_occ <= drive_item.slide_occ[0];
      issue_cycles.push_back(cycle + 1);
      if (log_issues) issue_log.push_back(cycle + 1);
      drive_window(drive_item.window);
      if (drive_item.meta.bcmd.valid && drive_item.meta.bcmd.ok
          && (drive_item.meta.bcmd.kind == BCMD_SLIDE)) begin
        slides_driven[drive_item.meta.bcmd.book]++;
      end
      @(posedge clk);
      meta      <= '0;
      upd       <= (drive_item.num_ops > 1) ? drive_item.upd[1] : '0;
      occ       <= (drive_item.num_ops > 1) ? drive_item.occ[1] : '0;
      slide_occ <= drive_item.slide_occ[1];
      repeat (drive_gap) begin
        @(posedge clk);
        idle_inputs();
      end
      ->drive_done;
    end
  end

  task automatic run_slot(slot_s slot);
    drive_slot(slot, (($urandom % 100) < 70) ? 0 : int'($urandom % 4));
  endtask

  task automatic directed_slot_full(int book, bcmd_apply_t command, bit clear, op_req_t reqs[$],
                                    window_t flags, fold_req_t folds[$], bit send_summary);
    drive_build   = 1'b1;
    drive_book    = book;
    drive_command = command;
    drive_clear   = clear;
    drive_reqs    = reqs;
    drive_flags   = flags;
    drive_folds   = folds;
    drive_summary = send_summary;
    drive_gap     = 0;
    ->drive_go;
    @(drive_done);
  endtask

  task automatic directed_slot(int book, bcmd_apply_t command, bit clear, op_req_t reqs[$]);
    fold_req_t no_folds[$];
    directed_slot_full(book, command, clear, reqs, '0, no_folds, 1'b1);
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
      fold_credits = fold_credits + int'(fold_credit);
      if (fold_credits > FOLD_CREDITS) begin
        failed++;
        $display("FAIL cycle %0d: more fold credits returned than snaps sent", cycle);
      end
      if (token.valid) begin
        check_token();
      end
      if (lvl_tvalid && lvl_tready) begin
        check_beat();
      end
    end
  end

  // The scheduler's view of a book: clear first, then the token's own book
  function automatic void hear(book_token_t heard);
    bests_t          bests;
    longint unsigned sum;
    if (heard.clr_valid) heard_mid[heard.clr_book] = 1'b0;
    if (heard.book_valid && heard.seq_ok) begin
      bests = '{heard.bid_valid, heard.bid, heard.ask_valid, heard.ask};
      heard_mid[heard.book] = bests_mid(bests, sum);
      heard_sum[heard.book] = sum;
    end
  endfunction

  // A bests update carries the state after the last slot token, or with the
  // next slot's first fold, and the newest sequence of its book's feed
  task automatic check_bests_token();
    bests_t got;
    int     book;
    bit     match;
    book = int'(token.book);
    got  = '{token.bid_valid, token.bid, token.ask_valid, token.ask};
    bests_tokens++;
    match = (got == bests_now[book]);
    if (!match && (early_bests_queue.size() != 0) && (got == early_bests_queue[0][book])) begin
      match = 1'b1;
      cover_bests_early++;
    end
    if (!match || !token.seq_ok || !token.book_valid || token.clr_valid ||
        (token.feed != book_feed_m[book]) || (token.seq != feed_seq_m[book_feed_m[book]]) ||
        (token.stale != last_stale)) begin
      failed++;
      $display("FAIL cycle %0d: bests update of book %0d\n  got  %p\n  want %p, feed %0d seq %0d",
               cycle, book, token, bests_now[book], book_feed_m[book],
               feed_seq_m[book_feed_m[book]]);
    end else begin
      passed++;
    end
    hear(token);
  endtask

  // After a quiet spell the scheduler must hold every book's mid as it is now
  task automatic settle_check(string where);
    book_bests_t     want;
    bit              has_mid;
    longint unsigned sum;
    idle_cycles(24);
    want = flagged_bests(window_m);
    for (int book = 0; book < NUM_BOOKS; book++) begin
      has_mid = bests_mid(want[book], sum);
      if ((has_mid != heard_mid[book]) || (has_mid && (sum != heard_sum[book]))) begin
        failed++;
        $display("FAIL cycle %0d, %s: book %0d left with mid %0d (%0d), now %0d (%0d)", cycle,
                 where, book, heard_mid[book], heard_sum[book], has_mid, sum);
      end else begin
        passed++;
      end
    end
  endtask

  task automatic check_token();
    book_token_t expected;
    longint      issued;
    int          bound_book;
    if (token.bests_only) begin
      check_bests_token();
      return;
    end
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
    bests_now = slot_bests_queue.pop_front();
    void'(early_bests_queue.pop_front());
    bound_book = bind_queue.pop_front();
    if (bound_book >= 0) book_feed_m[bound_book] = bind_feed_queue[0];
    void'(bind_feed_queue.pop_front());
    if (expected.seq_ok) feed_seq_m[expected.feed] = expected.seq;
    last_stale = expected.stale;
    hear(token);
  endtask

  // Fold beats may pass slot beats, so each kind is checked in its own order
  task automatic check_beat();
    logic      [WIRE_BEAT_W-1:0] expected;
    lvl_user_t                   want_user;
    lvl_rec_t                    head_record;
    head_record = lvl_tdata[LVL_REC_W-1:0];
    if ((head_record.kind == REC_SNAPSHOT) || (head_record.kind == REC_SLIDE)) begin
      fold_beats_seen++;
      if (fold_queue.size() == 0) begin
        failed++;
        $display("FAIL cycle %0d: unexpected fold beat %h", cycle, lvl_tdata);
        return;
      end
      expected = fold_queue.pop_front();
      if (slide_beats_out[fold_book[0]] < fold_slides_before[0]) begin
        failed++;
        $display("FAIL cycle %0d: fold beat of book %0d ahead of its slide's command beat", cycle,
                 fold_book[0]);
      end
      void'(fold_book.pop_front());
      void'(fold_slides_before.pop_front());
      if ({lvl_tuser, lvl_tdata} !== expected) begin
        failed++;
        $display("FAIL cycle %0d: fold beat\n  got  %h %h\n  want %h", cycle, lvl_tuser, lvl_tdata,
                 expected);
      end else begin
        passed++;
      end
      return;
    end
    slot_beats_seen++;
    if (beat_queue.size() == 0) begin
      failed++;
      $display("FAIL cycle %0d: unexpected level beat", cycle);
      return;
    end
    expected = beat_queue.pop_front();
    if (beat_slide_book[0] >= 0) slide_beats_out[beat_slide_book[0]]++;
    void'(beat_slide_book.pop_front());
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

  // SNAP SOURCE
  // Sends a snap only while it holds a fold credit, as the ladder does
  function automatic snap_t random_snap();
    snap_t value;
    value       = '0;
    value.valid = 1'b1;
    value.done  = ($urandom % 100) < 20;
    value.book  = book_t'($urandom % NUM_BOOKS);
    value.feed  = feed_t'($urandom);
    value.seq   = {32'($urandom), 32'($urandom)};
    value.price = $urandom;
    if (!value.done) begin
      value.side  = random_side();
      value.qty   = qsum_t'({32'($urandom), 32'($urandom)});
      value.count = count_t'($urandom);
      if (($urandom % 8) == 0) begin
        value.qty   = '0;
        value.count = '0;
      end
    end
    return value;
  endfunction

  function automatic logic [WIRE_BEAT_W-1:0] fold_beat(snap_t value);
    lvl_user_t user;
    lvl_rec_t  record;
    user         = '0;
    user.seq     = value.seq;
    user.book    = 4'(value.book);
    user.feed    = 2'(value.feed);
    record       = '0;
    record.kind  = value.done ? REC_SLIDE : REC_SNAPSHOT;
    record.price = value.price;
    if (!value.done) begin
      record.side  = value.side;
      record.qty   = value.qty;
      record.count = value.count;
    end
    return {user, 128'(0), record};
  endfunction

  always @(posedge clk) begin
    snap_t value;
    value = '0;
    if (rst_n && (fold_credits > 0) &&
        ((force_snap_book >= 0) || (snaps_on && (($urandom % 100) < snap_percent)))) begin
      value = random_snap();
      if (force_snap_book >= 0) value.book = book_t'(force_snap_book);
      force_snap_book = -1;
      fold_credits--;
      fold_queue.push_back(fold_beat(value));
      fold_book.push_back(int'(value.book));
      fold_slides_before.push_back(slides_driven[value.book]);
      if (slides_driven[value.book] > slide_beats_out[value.book]) cover_snap_behind_slide++;
      if (lvl_tvalid && !lvl_tready) cover_snap_stalled++;
      if (fold_credits == 0) cover_credits_out++;
    end
    snap <= value;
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

  // SEARCHES TWO CYCLES APART
  // Each search must finish on its own when the next slot starts another one
  // for a different book, or for the same side of the same book.
  int back_to_back_faults = 0;

  function automatic int price_offset(int price);
    return price % NUM_TICKS;
  endfunction

  task automatic expect_bid(int book, int price);
    int offset;
    if (!model_best(book, SIDE_BID, offset) || (offset != price_offset(price))) begin
      failed++;
      $display("FAIL: model best bid of book %0d is not %0d", book, price);
    end
  endtask

  task automatic back_to_back_cases();
    bcmd_apply_t none;
    op_req_t     no_ops      [$];
    int          saved_ready;
    none          = '0;
    saved_ready   = ready_percent;
    ready_percent = 100;
    idle_cycles(4 * LVL_FIFO_DEPTH);

    directed_slot(0, add_command(0, 0), 0, no_ops);
    directed_slot(1, add_command(1, 0), 0, no_ops);
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(100), OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(99), OP_ADD)});
    directed_slot(1, none, 0, {make_req(SIDE_BID, price_offset(500), OP_ADD)});
    directed_slot(1, none, 0, {make_req(SIDE_BID, price_offset(499), OP_ADD)});

    // Two books, deletes in consecutive slots
    issue_log.delete();
    log_issues = 1'b1;
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(100), OP_DRAIN)});
    expect_bid(0, 99);
    directed_slot(1, none, 0, {make_req(SIDE_BID, price_offset(500), OP_DRAIN)});
    expect_bid(1, 499);
    directed_slot(0, none, 0, {make_req(SIDE_ASK, price_offset(700), OP_ADD)});
    directed_slot(1, none, 0, {make_req(SIDE_ASK, price_offset(700), OP_ADD)});

    // One book, 100 then 99 in consecutive slots
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(100), OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(98), OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(100), OP_DRAIN)});
    expect_bid(0, 99);
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(99), OP_DRAIN)});
    expect_bid(0, 98);
    directed_slot(0, none, 0, {make_req(SIDE_ASK, price_offset(700), OP_QTY)});

    // The same with the next level in another leaf word
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(100), OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(99), OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(98), OP_DRAIN)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(20), OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(100), OP_DRAIN)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(99), OP_DRAIN)});
    expect_bid(0, 20);
    directed_slot(1, none, 0, {make_req(SIDE_BID, price_offset(499), OP_DRAIN)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, price_offset(20), OP_DRAIN)});
    directed_slot(1, none, 0, {make_req(SIDE_ASK, price_offset(700), OP_QTY)});
    directed_slot(0, none, 0, {make_req(SIDE_ASK, price_offset(700), OP_QTY)});

    // Every slot above must have been issued two cycles after the one before
    log_issues = 1'b0;
    for (int index = 1; index < issue_log.size(); index++) begin
      if (issue_log[index] - issue_log[index-1] != 2) back_to_back_faults++;
    end
    if (back_to_back_faults != 0) begin
      failed++;
      $display("FAIL: back-to-back search slots were not issued at one every 2 cycles");
    end
    ready_percent = saved_ready;
  endtask

  // SLIDES, WINDOW FLAGS AND FOLDS
  task automatic expect_best(int book, side_e side, longint price);
    int offset;
    if (!model_best(book, side, offset) || (longint'(base_m[book]) + offset != price)) begin
      failed++;
      $display("FAIL: model best of book %0d side %0d is not %0d", book, side, price);
    end
  endtask

  function automatic bcmd_apply_t accepted_slide(int book, int shift);
    bcmd_apply_t command;
    command = slide_command(book, shift);
    if (!command.ok) begin
      failed++;
      $display("FAIL: directed slide of book %0d by %0d refused by the model", book, shift);
    end
    return command;
  endfunction

  task automatic slide_cases();
    bcmd_apply_t none;
    bcmd_apply_t refused;
    op_req_t     no_ops     [$];
    fold_req_t   no_folds   [$];
    fold_req_t   folds      [$];
    fold_req_t   fold;
    window_t     flags;
    int          leaf;
    int          last_block;
    int unsigned base0;
    none       = '0;
    leaf       = LEAF_BITS;
    last_block = (SUMMARY_BITS - 1) * LEAF_BITS;
    base0      = NUM_TICKS * 2 + NUM_TICKS / 2;

    // Book 0 with a window that wraps the ladder
    directed_slot(0, add_command(0, base0), 0, no_ops);
    directed_slot(1, add_command(1, NUM_TICKS), 0, no_ops);
    directed_slot(0, none, 0, {make_req(SIDE_BID, leaf + 2, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, 2 * leaf + 5, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_ASK, 3 * leaf + 1, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_ASK, last_block + 3, OP_ADD)});

    // Up one block with no ops, so both summary updates are sent. A snap of the
    // book sent right after the slot must still leave after the command beat.
    directed_slot(0, accepted_slide(0, leaf), 0, no_ops);
    force_snap_book = 0;
    expect_best(0, SIDE_BID, base0 + 2 * leaf + 5);
    expect_best(0, SIDE_ASK, base0 + 3 * leaf + 1);

    // Asks empty down into the block that just entered
    directed_slot(0, none, 0, {make_req(SIDE_ASK, last_block + 6, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_ASK, 2 * leaf + 1, OP_DRAIN)});
    expect_best(0, SIDE_ASK, base0 + last_block + 3);
    directed_slot(0, none, 0, {make_req(SIDE_ASK, last_block - leaf + 3, OP_DRAIN)});
    expect_best(0, SIDE_ASK, base0 + leaf + last_block + 6);
    directed_slot(0, none, 0, {make_req(SIDE_BID, leaf + 5, OP_DRAIN)});
    expect_best(0, SIDE_BID, base0 + leaf + 2);
    directed_slot(0, none, 0, {make_req(SIDE_ASK, leaf, OP_ADD)});

    // Down one block with a bid modify, so only the ask summary update is sent
    directed_slot(0, accepted_slide(0, -leaf), 0, {
                  make_req(SIDE_BID, leaf + 2, OP_DRAIN), make_req(SIDE_BID, 1, OP_ADD)});
    expect_best(0, SIDE_BID, base0 + 1);
    expect_best(0, SIDE_ASK, base0 + 2 * leaf);

    // Down two blocks with one ask op, beside the bid summary update
    directed_slot(0, accepted_slide(0, -2 * leaf), 0, {make_req(SIDE_ASK, 3 * leaf, OP_ADD)});
    expect_best(0, SIDE_ASK, base0 + leaf);
    directed_slot(0, none, 0, {make_req(SIDE_ASK, 3 * leaf, OP_DRAIN)});
    directed_slot(0, none, 0, {make_req(SIDE_BID, 2 * leaf + 1, OP_DRAIN)});

    // Slide of book 1 in a slot whose event is on book 0
    directed_slot(1, none, 0, {make_req(SIDE_BID, leaf + 3, OP_ADD)});
    directed_slot(1, none, 0, {make_req(SIDE_ASK, 3 * leaf, OP_ADD)});
    directed_slot(0, accepted_slide(1, leaf), 0, {make_req(SIDE_BID, 2 * leaf, OP_ADD)});
    expect_best(1, SIDE_BID, NUM_TICKS + leaf + 3);
    directed_slot(1, none, 0, {make_req(SIDE_BID, last_block + leaf - 1, OP_ADD)});
    directed_slot(1, none, 0, {make_req(SIDE_BID, last_block + leaf - 1, OP_DRAIN)});
    expect_best(1, SIDE_BID, NUM_TICKS + leaf + 3);

    // No summary update in the slot, as when the ladder sends it later
    directed_slot_full(1, accepted_slide(1, -leaf), 0, no_ops, '0, no_folds, 1'b0);
    expect_best(1, SIDE_BID, NUM_TICKS + leaf + 3);
    expect_best(1, SIDE_ASK, NUM_TICKS + 3 * leaf);
    directed_slot(1, none, 0, no_ops);
    directed_slot(1, accepted_slide(1, leaf), 0, no_ops);

    // A refused slide changes nothing
    refused = slide_command(1, 2 * leaf);
    if (refused.ok || (refused.status != CMD_ST_SLIDE_BEST)) begin
      failed++;
      $display("FAIL: the model accepts a slide past the best bid");
    end
    directed_slot(1, refused, 0, {make_req(SIDE_ASK, 3 * leaf, OP_QTY)});

    // Window flags hide a side with levels, and a book that was locked
    flags = '0;
    flags[SIDE_BID][0] = 1'b1;
    directed_slot_full(0, none, 0, {make_req(SIDE_ASK, 2 * leaf + 7, OP_ADD)}, flags, no_folds,
                       1'b1);
    flags[SIDE_ASK][1] = 1'b1;
    directed_slot_full(0, none, 0, {make_req(SIDE_BID, 2 * leaf + 7, OP_ADD)}, flags, no_folds,
                       1'b1);
    flags[SIDE_ASK][0] = 1'b1;
    refused            = '0;
    refused.valid      = 1'b1;
    refused.ok         = 1'b1;
    refused.kind       = BCMD_STALE_CLEAR;
    refused.book       = 1;
    directed_slot_full(0, refused, 0, no_ops, flags, no_folds, 1'b1);
    flags = '0;
    flags[SIDE_ASK][0] = 1'b1;
    directed_slot_full(0, none, 0, no_ops, flags, no_folds, 1'b1);
    directed_slot(0, none, 0, no_ops);

    // Folds arrive as occupancy updates in the cycles the slot leaves
    fold.book = 0;
    fold.req  = make_req(SIDE_BID, 2 * leaf + 8, OP_ADD);
    folds.push_back(fold);
    directed_slot_full(0, none, 0, no_ops, '0, folds, 1'b1);
    expect_best(0, SIDE_BID, base0 - 2 * leaf + 2 * leaf + 8);
    folds.delete();
    fold.book = 1;
    fold.req  = make_req(SIDE_ASK, 2, OP_ADD);
    folds.push_back(fold);
    directed_slot_full(0, none, 0, {make_req(SIDE_BID, 2 * leaf + 8, OP_DRAIN)}, '0, folds, 1'b1);
    directed_slot(1, none, 0, no_ops);
    expect_best(1, SIDE_ASK, NUM_TICKS + leaf + 2);
  endtask

  // BESTS OUTSIDE SLOTS
  // A fold, or a window flag change, with no slot of its book: the occupancy
  // update first and the flags a cycle later, as the ladder sends them
  task automatic drive_fold(int book, op_req_t req, bit with_fold, window_t flags);
    lvl_upd_t unused_level;
    occ_upd_t fold_occ;
    fold_occ = '0;
    if (with_fold) begin
      apply_op(book, req, unused_level, fold_occ);
      refresh_raw(book);
    end
    window_m  = flags;
    bests_now = flagged_bests(flags);
    @(posedge clk);
    slide_occ <= fold_occ;
    @(posedge clk);
    slide_occ <= '0;
    window    <= flags;
  endtask

  task automatic fold_return_cases();
    bcmd_apply_t none;
    op_req_t     no_ops  [$];
    fold_req_t   no_folds[$];
    window_t     flags;
    int          leaf;
    none = '0;
    leaf = LEAF_BITS;
    settle_check("before the fold cases");

    // Book 0 loses its ask, and a slide leaves the ask side waiting
    directed_slot(0, add_command(0, 32'(NUM_TICKS * 5)), 0, no_ops);
    directed_slot(0, none, 0, {make_req(SIDE_BID, 3 * leaf + 5, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_ASK, 3 * leaf + 7, OP_ADD)});
    directed_slot(0, none, 0, {make_req(SIDE_ASK, 3 * leaf + 7, OP_DRAIN)});
    flags = '0;
    flags[SIDE_ASK][0] = 1'b1;
    directed_slot_full(0, none, 0, {make_req(SIDE_BID, 3 * leaf + 1, OP_ADD)}, flags, no_folds,
                       1'b1);
    settle_check("ask side waiting");

    // The fold of an ask ends the wait, and no slot of the book follows
    drive_fold(0, make_req(SIDE_ASK, 4 * leaf + 2, OP_ADD), 1'b1, '0);
    settle_check("fold ends the wait");

    // Flags alone, as when a side's folds finish
    flags = '0;
    flags[SIDE_BID][0] = 1'b1;
    drive_fold(0, make_req(SIDE_BID, 0, OP_QTY), 1'b0, flags);
    settle_check("bid side waits");
    drive_fold(0, make_req(SIDE_BID, 0, OP_QTY), 1'b0, '0);
    settle_check("folds finished");

    // A fold that lands just before the book's next slot
    flags = '0;
    flags[SIDE_ASK][0] = 1'b1;
    directed_slot_full(0, none, 0, {make_req(SIDE_ASK, 4 * leaf + 2, OP_DRAIN)}, flags, no_folds,
                       1'b1);
    drive_fold(0, make_req(SIDE_ASK, 4 * leaf + 6, OP_ADD), 1'b1, '0);
    directed_slot(0, none, 0, {make_req(SIDE_BID, 3 * leaf + 1, OP_QTY)});
    settle_check("fold beside a slot");

    // Slide of book 1 in a slot of book 0, which leaves book 1 waiting
    directed_slot(1, add_command(1, 32'(NUM_TICKS * 6)), 0, no_ops);
    directed_slot(1, none, 0, {make_req(SIDE_BID, 2 * leaf + 1, OP_ADD)});
    directed_slot(1, none, 0, {make_req(SIDE_ASK, 3 * leaf, OP_ADD)});
    settle_check("book 1 two-sided");
    flags = '0;
    flags[SIDE_BID][1] = 1'b1;
    directed_slot_full(0, accepted_slide(1, leaf), 0, {make_req(SIDE_ASK, 4 * leaf + 6, OP_QTY)},
                       flags, no_folds, 1'b1);
    settle_check("slide of book 1 waits");
    drive_fold(1, make_req(SIDE_BID, 2 * leaf + 4, OP_ADD), 1'b1, '0);
    settle_check("book 1 back");
  endtask

  // Fold beats fill the entries kept for them while slot beats fill theirs
  task automatic snap_cases();
    int waited;
    ready_percent = 100;
    waited        = 0;
    while ((credits != LVL_FIFO_DEPTH) || (fold_credits != FOLD_CREDITS)) begin
      idle_cycles(1);
      waited++;
      if (waited > 1000) break;
    end
    ready_percent = 0;
    snap_percent  = 100;
    snaps_on      = 1'b1;
    idle_cycles(4);
    for (int index = 0; index < LVL_FIFO_DEPTH; index++) begin
      directed_slot(index % 2, '0, 0, {make_req(SIDE_ASK, near_offset(index % 2, SIDE_ASK), OP_ADD)
                    });
    end
    idle_cycles(30);
    if ((credits != 0) || (fold_credits != 0) || !lvl_tvalid) begin
      failed++;
      $display("FAIL: level output stalled with %0d level and %0d fold credits left", credits,
               fold_credits);
    end
    snap_percent  = 40;
    ready_percent = 30;
    idle_cycles(200);
    snap_percent  = 0;
    ready_percent = 100;
    idle_cycles(50);
    if ((credits != LVL_FIFO_DEPTH) || (fold_credits != FOLD_CREDITS) || (fold_queue.size() != 0))
    begin
      failed++;
      $display("FAIL: after the stall %0d level and %0d fold credits came back", credits,
               fold_credits);
    end
  endtask

  // MAIN
  int num_slots;
  int seed;

  initial begin
    slot_s slot;
    if (!$value$plusargs("slots=%d", num_slots)) num_slots = 20000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_inputs();
    window     = '0;
    lvl_tready = 1'b1;
    reset_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    directed_cases();
    settle_check("directed cases");
    back_to_back_cases();
    settle_check("back-to-back slots");
    slide_cases();
    settle_check("slides");
    fold_return_cases();
    snap_cases();
    settle_check("snaps");
    snaps_on = 1'b1;

    for (int index = 0; index < num_slots; index++) begin
      if ((index % 2000) == 0) begin
        case ((index / 2000) % 4)
          0: ready_percent = 100;
          1: ready_percent = 60;
          2: ready_percent = 15;
          default: ready_percent = 90;
        endcase
        snap_percent = int'($urandom % 3) * 10;
      end
      random_slot(slot);
      run_slot(slot);
      if ((index % 500) == 499) settle_check("random slots");

      // Reset in the middle of traffic, with the leaf RAMs holding old words
      if (index == num_slots / 2) begin
        settle_check("before reset");
        idle_cycles(3);
        snaps_on = 1'b0;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        beat_queue.delete();
        token_queue.delete();
        issue_cycles.delete();
        slot_bests_queue.delete();
        early_bests_queue.delete();
        bind_queue.delete();
        bind_feed_queue.delete();
        fold_queue.delete();
        beat_slide_book.delete();
        fold_book.delete();
        fold_slides_before.delete();
        for (int book = 0; book < NUM_BOOKS; book++) begin
          slides_driven[book]   = 0;
          slide_beats_out[book] = 0;
        end
        credits      = LVL_FIFO_DEPTH;
        fold_credits = FOLD_CREDITS;
        snaps_on     = 1'b1;
        reset_model();
        rst_n <= 1'b1;
        @(posedge clk);
        directed_cases();
      end
    end

    ready_percent = 100;
    snaps_on      = 1'b0;
    idle_cycles(200);
    settle_check("end of traffic");
    if (beat_queue.size() != 0 || token_queue.size() != 0 || fold_queue.size() != 0) begin
      failed++;
      $display("FAIL: %0d beats, %0d fold beats and %0d tokens never came out", beat_queue.size(),
               fold_queue.size(), token_queue.size());
    end
    if (credits != LVL_FIFO_DEPTH) begin
      failed++;
      $display("FAIL: %0d credits outstanding at the end", LVL_FIFO_DEPTH - credits);
    end
    if (fold_credits != FOLD_CREDITS) begin
      failed++;
      $display("FAIL: %0d fold credits outstanding at the end", FOLD_CREDITS - fold_credits);
    end
    $display("token latency %0d cycles from i_meta", token_latency);
    $display("cover: best emptied %0d, in second cycle %0d, next slot on that side %0d",
             cover_best_emptied, cover_late_empty, cover_refill_next);
    $display("cover: side recovered %0d, locked %0d, crossed %0d, clears %0d", cover_recovered,
             cover_locked, cover_crossed, cover_clear);
    $display("cover: slides %0d, with both summary updates %0d, window flags %0d, folds %0d",
             cover_slide, cover_slide_summary, cover_window, cover_fold);
    $display("cover: %0d slot and %0d fold beats, snaps while stalled %0d, credits used up %0d",
             slot_beats_seen, fold_beats_seen, cover_snap_stalled, cover_credits_out);
    $display("cover: snaps behind their book's slide beat %0d", cover_snap_behind_slide);
    $display("cover: bests updates %0d, with the next slot's fold %0d, slides left waiting %0d",
             bests_tokens, cover_bests_early, cover_slide_wait);
    if ((cover_late_empty == 0) || (cover_refill_next == 0) || (cover_recovered == 0) ||
        (cover_snap_behind_slide == 0) ||
        (cover_locked == 0) || (cover_crossed == 0) || (cover_clear == 0) ||
        (cover_slide == 0) || (cover_slide_summary == 0) || (cover_window == 0) ||
        (cover_fold == 0) || (cover_snap_stalled == 0) || (cover_credits_out == 0) ||
        (bests_tokens == 0) || (cover_bests_early == 0) || (cover_slide_wait == 0)) begin
      failed++;
      $display("FAIL: a cover point was never reached");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_best failed");
    $finish;
  end

endmodule
