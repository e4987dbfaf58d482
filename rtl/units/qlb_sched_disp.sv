// Block slots, book turns and two-lane dispatch of the strike scheduler, with the delta-output credits.
module qlb_sched_disp
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // BLOCK SLOTS
    input  logic                        i_push,
    input  blk_entry_t                  i_entry,
    output book_vec_t                   o_slot_books,    // books that hold a slot
    output book_vec_t                   o_slot_pairs,    // books that hold two slots
    // STATE
    input  blk_state_t [NUM_BLOCKS-1:0] i_block,
    input  logic       [NUM_BLOCKS-1:0] i_owner_valid,
    input  book_t      [NUM_BLOCKS-1:0] i_owner,
    input  book_vec_t                   i_ready,
    input  ln_t        [ NUM_BOOKS-1:0] i_ln_s,
    input  seq_t       [ NUM_BOOKS-1:0] i_stamp,
    input  book_vec_t                   i_bank,
    input  gen_t       [ NUM_BOOKS-1:0] i_gen,
    input  book_vec_t                   i_restart,       // refreshes that start
    input  logic                        i_hold_valid,    // strike operation applied this cycle
    input  block_t                      i_hold_block,
    // REARM OF A HELD BLOCK
    output logic                        o_rearm_valid,
    output block_t                      o_rearm_block,
    output logic                        o_rearm_force,
    // LANES
    input  logic       [           1:0] i_dlt_credit,
    output dispatch_t                   o_dispatch_nxt,
    output dispatch_t                   o_dispatch
);

  localparam int INDEX_W = (BOOK_SLOTS > 1) ? $clog2(BOOK_SLOTS) : 1;
  localparam int HELD_W = $clog2(BOOK_SLOTS + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [BOOK_SLOTS-1:0] index_vec_t;

  typedef struct packed {
    block_t block;
    bmask_t mask;
    logic   force_all;
  } slot_t;

  // Lane 0 takes even strikes and lane 1 odd ones
  function automatic bmask_t lane_positions(int lane);
    bmask_t mask;
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      mask[j] = ((j % NUM_LANES) == lane);
    end
    return mask;
  endfunction

  // First book of a set from the book after the turn's book, wrapping
  function automatic book_t first_after(book_vec_t books, book_t turn);
    book_vec_t after;
    book_vec_t pool;
    book_vec_t lower;
    book_t     first;
    for (int u = 0; u < NUM_BOOKS; u++) begin
      after[u] = u > int'(turn);
    end
    pool  = ((books & after) != '0) ? (books & after) : books;
    lower = pool << 1;
    for (int step = 1; step < NUM_BOOKS; step *= 2) begin
      lower |= lower << step;
    end
    first = '0;
    for (int u = 0; u < NUM_BOOKS; u++) begin
      if (pool[u] && !lower[u]) begin
        first = first | book_t'(u);
      end
    end
    return first;
  endfunction

  // BLOCK SLOTS
  // Each book has BOOK_SLOTS slots kept in age order as a small ring, and a
  // scanned block waits in one until its strikes are dispatched. The slot
  // keeps the strikes still to go. The current slot is the oldest slot of
  // the current book.
  slot_t      [NUM_BOOKS-1:0][BOOK_SLOTS-1:0] slot_r;
  held_t      [NUM_BOOKS-1:0]                 count_r;
  index_t     [NUM_BOOKS-1:0]                 first_r;  // oldest slot of each book
  book_t                                      cur_r;
  book_t                                      cur_nxt;
  slot_t                                      head_slot;
  blk_entry_t                                 head;
  logic                                       empty;
  index_t                                     tail;
  logic                                       pop;
  logic                                       merge;  // pushed block joins its waiting slot

  assign head_slot = slot_r[cur_r][first_r[cur_r]];
  assign head = '{
          book: cur_r,
          block: head_slot.block,
          mask: head_slot.mask,
          force_all: head_slot.force_all
      };
  assign empty = (count_r[cur_r] == '0);
  assign tail = first_r[i_entry.book] + index_t'(count_r[i_entry.book]);

  always_comb begin
    for (int u = 0; u < NUM_BOOKS; u++) begin
      o_slot_books[u] = (count_r[u] != '0);
      o_slot_pairs[u] = (count_r[u] == HELD_W'(BOOK_SLOTS));
    end
  end

  // PICK
  // The strike state of the head block is one block-wide mux, not a read per strike
  logic       [CREDIT_W-1:0] credit_r;
  blk_state_t                head_state;
  bmask_t                    added;
  bmask_t                    live;
  bmask_t                    pick       [NUM_LANES];
  bmask_t                    sent;
  logic                      owned;
  logic                      held;
  logic                      ready;
  logic                      send;
  strike_t                   lane_strike[NUM_LANES];
  logic                      lane_force [NUM_LANES];

  always_comb begin
    head_state = i_block[head.block];
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      added[j] = (head_state.state[j] == STRIKE_ADDED);
    end
    owned = i_owner_valid[head.block] && (i_owner[head.block] == head.book);
    ready = i_ready[head.book];
    live  = head.mask & head_state.valid;
    if (!owned) begin
      live = '0;
    end

    // A block whose strikes change this cycle waits a cycle for their new state
    held = i_hold_valid && (i_hold_block == head.block);

    for (int l = 0; l < NUM_LANES; l++) begin
      bmask_t lane_live;
      lane_live = live & lane_positions(l);
      pick[l] = lane_live & (~lane_live + 1'b1);
      lane_strike[l] = {head.block, {BSTRIKE_W{1'b0}}};
      for (int i = 0; i < BSTRIKE_W; i++) begin
        bmask_t with_bit;
        for (int j = 0; j < BLOCK_STRIKES; j++) begin
          with_bit[j] = ((j >> i) & 1) == 1;
        end
        lane_strike[l][i] = |(pick[l] & with_bit);
      end
      lane_force[l] = |(pick[l] & added);
    end

    send = !empty && ready && (live != '0) && (credit_r != '0) && !held;
    sent = send ? (pick[0] | pick[1]) : '0;

    // A block of a book that lost its mid or went stale is handed back to the scan
    pop = !empty && (!ready || ((live & ~sent) == '0));
    o_rearm_valid = !empty && !ready;
    o_rearm_block = head.block;
    o_rearm_force = head.force_all;
  end

  // MERGE
  // A block scanned again while an older scan of it waits adds its strikes to
  // that slot and takes no slot of its own. A book that refreshes in quick
  // succession then holds one slot a block, and the new strikes go out in the
  // older scan's turn. A slot that leaves in this cycle is not joined.
  index_vec_t match;
  index_t     match_slot;
  bmask_t     merge_base;
  logic       merge_head;

  always_comb begin
    match      = '0;
    match_slot = '0;
    for (int k = 0; k < BOOK_SLOTS; k++) begin
      logic   taken;
      logic   leaves;
      index_t age;
      age = index_t'(k) - first_r[i_entry.book];
      taken = (HELD_W'(age) < count_r[i_entry.book]);
      leaves = pop && (i_entry.book == cur_r) && (index_t'(k) == first_r[cur_r]);
      match[k] = taken && !leaves && (slot_r[i_entry.book][k].block == i_entry.block);
      if (match[k]) begin
        match_slot = index_t'(k);
      end
    end
    merge = i_push && (match != '0);
    merge_head = (i_entry.book == cur_r) && (match_slot == first_r[cur_r]);
    merge_base = (merge_head && send) ? (head.mask & ~sent) : slot_r[i_entry.book][match_slot].mask;
  end

  // DISPATCH RECORD
  always_comb begin
    o_dispatch_nxt = '0;
    o_dispatch_nxt.valid = send;
    o_dispatch_nxt.book = head.book;
    o_dispatch_nxt.bank = i_bank[head.book];
    o_dispatch_nxt.gen = i_gen[head.book];
    o_dispatch_nxt.ln_s = i_ln_s[head.book];
    o_dispatch_nxt.stamp = i_stamp[head.book];
    for (int l = 0; l < NUM_LANES; l++) begin
      if (send && (pick[l] != '0)) begin
        o_dispatch_nxt.lane[l].valid = 1'b1;
        o_dispatch_nxt.lane[l].strike = lane_strike[l];
        o_dispatch_nxt.lane[l].force_emit = lane_force[l];
      end
    end
    if (!send) begin
      o_dispatch_nxt = '0;
    end
  end

  // NEXT BOOK
  // Books take the lanes in turn, one dispatch cycle each. The next book is
  // the first book with a slot after the turn's book, wrapping, and the
  // current book comes last. The turn's book is the current book, except in
  // the cycle after a jump.
  //
  // JUMP
  // A book is new from the start of a refresh to its first dispatch, and a
  // new book goes next, ahead of the turns, so that a new refresh's first
  // pair waits for no other book's. The cycle after a jump takes the turns up
  // again from the book before the jump, with the jumping book last, and
  // cannot jump, so the other books lose at most every other cycle to jumps.
  //
  // The choice among the slots that stay is made from registered state, and
  // the late pop and push only pick between it and the pushed block's book.
  localparam int RANK_W = BOOK_W + 2;

  typedef logic [RANK_W-1:0] rank_t;

  book_vec_t new_r;
  logic      jump_r;
  logic      jump;
  book_t     prev_book_r;  // current book of the cycle before
  book_t     turn_book;
  book_vec_t current;
  book_vec_t fresh;
  book_vec_t stay;
  book_vec_t stay_fresh;
  book_vec_t stay_other;
  logic      stay_any;
  book_t     stay_book;
  rank_t     stay_rank;
  rank_t     push_rank;
  logic      take_push;
  logic      other_any;
  rank_t     other_rank;
  book_t     other_book;

  // New books other than the current one rank first unless the last cycle
  // jumped, the current book ranks after every other book, and the turn's
  // book after the rest
  function automatic rank_t rank_of(logic is_new, book_t book, book_t turn, book_t now);
    return {!(is_new && (book != now)), book == now, book - turn - 1'b1};
  endfunction

  assign turn_book = jump_r ? prev_book_r : cur_r;

  always_comb begin
    current = book_vec_t'(1) << cur_r;
    fresh   = jump_r ? '0 : (new_r & ~current);
    for (int u = 0; u < NUM_BOOKS; u++) begin
      stay[u] = current[u] ? (count_r[u] > HELD_W'(1)) : (count_r[u] != '0);
    end
    stay_fresh = stay & fresh;
    stay_other = stay & ~current;
    stay_any   = (stay != '0);
    if (stay_fresh != '0) begin
      stay_book = first_after(stay_fresh, turn_book);
    end else if (stay_other != '0) begin
      stay_book = first_after(stay_other, turn_book);
    end else begin
      stay_book = cur_r;
    end
    stay_rank = rank_of(new_r[stay_book] && !jump_r, stay_book, turn_book, cur_r);
    push_rank = rank_of(new_r[i_entry.book] && !jump_r, i_entry.book, turn_book, cur_r);

    // A pushed block is the youngest, so it wins only on a smaller rank
    take_push = i_push && !merge && (!stay_any || (push_rank < stay_rank));
    other_any = stay_any || (i_push && !merge);
    other_book = take_push ? i_entry.book : stay_book;
    other_rank = take_push ? push_rank : stay_rank;

    // The current book stays while the best other slot is its own and not new
    jump = !empty && other_any && !other_rank[RANK_W-1];
    if (!empty && !pop && (!other_any || (other_rank[RANK_W-1] && other_rank[RANK_W-2]))) begin
      cur_nxt = cur_r;
    end else if (other_any) begin
      cur_nxt = other_book;
    end else begin
      cur_nxt = cur_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      first_r     <= '0;
      new_r       <= '0;
      cur_r       <= '0;
      jump_r      <= 1'b0;
      prev_book_r <= '0;
      credit_r    <= CREDIT_W'(DLT_FIFO_DEPTH);
      o_dispatch  <= '0;
    end else begin
      for (int u = 0; u < NUM_BOOKS; u++) begin
        logic leaves;
        logic joins;
        leaves = pop && (cur_r == book_t'(u));
        joins  = i_push && !merge && (i_entry.book == book_t'(u));
        count_r[u] <= count_r[u] + HELD_W'(joins) - HELD_W'(leaves);
        if (leaves) begin
          first_r[u] <= first_r[u] + 1'b1;
        end
      end
      new_r       <= new_r & ~(book_vec_t'(send) << cur_r) | i_restart;
      cur_r       <= cur_nxt;
      jump_r      <= jump;
      prev_book_r <= cur_r;
      credit_r    <= credit_r - CREDIT_W'(send) + CREDIT_W'(i_dlt_credit);
      o_dispatch  <= o_dispatch_nxt;
    end
  end

  // Slot contents hold data only, so they need no reset
  always_ff @(posedge i_clk) begin
    if (send) begin
      slot_r[cur_r][first_r[cur_r]].mask <= head.mask & ~sent;
    end
    if (merge) begin
      slot_r[i_entry.book][match_slot].mask <= merge_base | i_entry.mask;
      slot_r[i_entry.book][match_slot].force_all <=
          slot_r[i_entry.book][match_slot].force_all | i_entry.force_all;
    end
    if (i_push && !merge) begin
      slot_r[i_entry.book][tail] <= '{
          block: i_entry.block,
          mask: i_entry.mask,
          force_all: i_entry.force_all
      };
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The room rule of the scan leaves a free slot for every push
  a_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && !merge |-> (count_r[i_entry.book] < HELD_W'(BOOK_SLOTS)))
  else $error("qlb_sched_disp: block pushed with every slot of book %0d taken", i_entry.book);

  // The current book holds a slot whenever any book does
  a_slot_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_slot_books != '0) |-> !empty)
  else $error("qlb_sched_disp: current slot empty while a block waits");

  // Two books with slots take turns, so the current book changes whenever
  // another book holds a slot and the current slot is ready to send
  a_book_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send && (o_slot_books & ~(book_vec_t'(1) << head.book)) != '0
      |=> (head.book != $past(
      head.book
  )) || empty)
  else $error("qlb_sched_disp: a book kept the lanes while another book waited");

  for (genvar u = 0; u < NUM_BOOKS; u++) begin : g_book_check
    a_book_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[u] <= HELD_W'(BOOK_SLOTS))
    else $error("qlb_sched_disp: book %0d holds more than %0d slots", u, BOOK_SLOTS);
  end

  // The slot rings wrap by index arithmetic
  if ((BOOK_SLOTS & (BOOK_SLOTS - 1)) != 0) begin : g_slots_check
    $error("qlb_sched_disp: BOOK_SLOTS must be a power of two");
  end

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(DLT_FIFO_DEPTH))
  else $error("qlb_sched_disp: more credits returned than taken");

  a_credit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> (credit_r != '0))
  else $error("qlb_sched_disp: dispatch without a credit");

  a_ready_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> i_ready[head.book])
  else $error("qlb_sched_disp: dispatch for a stale or mid-less book");

  a_one_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dispatch_nxt.lane[0].valid && o_dispatch_nxt.lane[1].valid
      |-> (o_dispatch_nxt.lane[0].strike[STRIKE_W-1:BSTRIKE_W]
           == o_dispatch_nxt.lane[1].strike[STRIKE_W-1:BSTRIKE_W])
      && owned);

  a_merge_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match))
  else $error("qlb_sched_disp: a block waits in two slots");

  a_no_empty_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dispatch.valid |-> o_dispatch.lane[0].valid || o_dispatch.lane[1].valid);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_dispatch.lane[l].valid |-> o_dispatch.valid && (32'(o_dispatch.lane[l].strike[0]) == l))
    else $error("qlb_sched_disp: strike in the wrong lane");
  end

  // Stamps of one strike never decrease while it stays added. A forced
  // dispatch is the first since an add, so it starts the strike's order again.
  seq_t last_stamp_r[NUM_STRIKES];
  logic [NUM_STRIKES-1:0] stamp_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_seen_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (o_dispatch.lane[l].valid) begin
          if (stamp_seen_r[o_dispatch.lane[l].strike] && !o_dispatch.lane[l].force_emit) begin
            a_stamp_order :
            assert (o_dispatch.stamp >= last_stamp_r[o_dispatch.lane[l].strike])
            else $error("qlb_sched_disp: stamp of strike %0d went back", o_dispatch.lane[l].strike);
          end
          stamp_seen_r[o_dispatch.lane[l].strike] <= 1'b1;
          last_stamp_r[o_dispatch.lane[l].strike] <= o_dispatch.stamp;
        end
      end
    end
  end
`endif

endmodule
