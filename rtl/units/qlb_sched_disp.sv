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
    output logic                        o_merge,         // pushed block joins its waiting slot
    output logic                        o_pop,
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

  localparam int SLOT_W = (BLKQ_DEPTH > 1) ? $clog2(BLKQ_DEPTH) : 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BLKQ_DEPTH-1:0] slot_vec_t;

  // Lane 0 takes even strikes and lane 1 odd ones
  function automatic bmask_t lane_positions(int lane);
    bmask_t mask;
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      mask[j] = ((j % NUM_LANES) == lane);
    end
    return mask;
  endfunction

  // BLOCK SLOTS
  // A scanned block waits in a slot until its strikes are dispatched. The slot
  // keeps the strikes still to go, and the age order of the slots is a matrix.
  blk_entry_t [BLKQ_DEPTH-1:0] slot_r;
  slot_vec_t                   slot_valid_r;
  slot_vec_t  [BLKQ_DEPTH-1:0] older_r;  // older_r[i][j]: slot i came before slot j
  slot_t                       cur_r;
  slot_t                       cur_nxt;
  slot_t                       free_slot;
  blk_entry_t                  head;
  logic                        empty;

  assign head  = slot_r[cur_r];
  assign empty = !slot_valid_r[cur_r];

  always_comb begin
    free_slot = '0;
    for (int k = BLKQ_DEPTH - 1; k >= 0; k--) begin
      if (!slot_valid_r[k]) begin
        free_slot = slot_t'(k);
      end
    end
    o_slot_books = '0;
    o_slot_pairs = '0;
    for (int k = 0; k < BLKQ_DEPTH; k++) begin
      if (slot_valid_r[k]) begin
        if (o_slot_books[slot_r[k].book]) begin
          o_slot_pairs[slot_r[k].book] = 1'b1;
        end
        o_slot_books[slot_r[k].book] = 1'b1;
      end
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
    o_pop = !empty && (!ready || ((live & ~sent) == '0));
    o_rearm_valid = !empty && !ready;
    o_rearm_block = head.block;
    o_rearm_force = head.force_all;
  end

  // MERGE
  // A block scanned again while an older scan of it waits adds its strikes to
  // that slot and takes no slot of its own. A book that refreshes in quick
  // succession then holds one slot a block, and the new strikes go out in the
  // older scan's turn. A slot that leaves in this cycle is not joined.
  slot_vec_t match;
  slot_t     match_slot;
  bmask_t    merge_base;

  always_comb begin
    match      = '0;
    match_slot = '0;
    for (int k = 0; k < BLKQ_DEPTH; k++) begin
      match[k] = slot_valid_r[k] && (slot_r[k].block == i_entry.block)
          && (slot_r[k].book == i_entry.book) && !(o_pop && (slot_t'(k) == cur_r));
      if (match[k]) begin
        match_slot = slot_t'(k);
      end
    end
    o_merge    = i_push && (match != '0);
    merge_base = ((match_slot == cur_r) && send) ? (head.mask & ~sent) : slot_r[match_slot].mask;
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

  // NEXT SLOT
  // Books take the lanes in turn, one dispatch cycle each. The next slot is
  // the oldest slot of the first book after the turn's book, wrapping, and
  // the current book comes last. The turn's book is the current book, except
  // in the cycle after a jump.
  //
  // JUMP
  // A book is new from the start of a refresh to its first dispatch, and a
  // slot of a new book goes next, ahead of the turns, so that a new refresh's
  // first pair waits for no other book's. The cycle after a jump takes the
  // turns up again from the book before the jump, with the jumping book last,
  // and cannot jump, so the other books lose at most every other cycle to
  // jumps.
  //
  // Ranks from the turn's book and the choice among the slots that stay are
  // found from registered state, and the late pop and push only pick between
  // the results.
  localparam int RANK_W = BOOK_W + 2;

  typedef logic [RANK_W-1:0] rank_t;

  book_vec_t                  new_r;
  logic                       jump_r;
  logic                       jump;
  book_t                      prev_book_r;  // current book of the cycle before
  book_t                      turn_book;
  rank_t     [BLKQ_DEPTH-1:0] rank;
  rank_t                      push_rank;
  slot_vec_t                  stay_set;
  slot_vec_t                  stay_first;
  rank_t                      stay_rank;
  logic                       stay_any;
  slot_t                      stay_slot;
  logic                       take_push;
  logic                       other_any;
  rank_t                      other_rank;
  slot_t                      other_slot;

  // Slots of other new books rank first unless the last cycle jumped, the
  // current book ranks after every other book, and the turn's book after the
  // rest
  function automatic rank_t rank_of(logic fresh, book_t book, book_t turn, book_t current);
    return {!(fresh && (book != current)), book == current, book - turn - 1'b1};
  endfunction

  assign turn_book = jump_r ? prev_book_r : head.book;

  always_comb begin
    for (int k = 0; k < BLKQ_DEPTH; k++) begin
      rank[k]     = rank_of(new_r[slot_r[k].book] && !jump_r, slot_r[k].book, turn_book, head.book);
      stay_set[k] = slot_valid_r[k] && (slot_t'(k) != cur_r);
    end
    push_rank = rank_of(new_r[i_entry.book] && !jump_r, i_entry.book, turn_book, head.book);

    for (int k = 0; k < BLKQ_DEPTH; k++) begin
      stay_first[k] = stay_set[k];
      for (int j = 0; j < BLKQ_DEPTH; j++) begin
        if ((j != k) && stay_set[j]
            && ((rank[j] < rank[k]) || ((rank[j] == rank[k]) && older_r[j][k]))) begin
          stay_first[k] = 1'b0;
        end
      end
    end
    stay_any  = (stay_set != '0);
    stay_slot = '0;
    stay_rank = '1;
    for (int k = 0; k < BLKQ_DEPTH; k++) begin
      if (stay_first[k]) begin
        stay_slot = slot_t'(k);
        stay_rank = rank[k];
      end
    end

    // A pushed block is the youngest, so it wins only on a smaller rank
    take_push = i_push && !o_merge && (!stay_any || (push_rank < stay_rank));
    other_any = stay_any || (i_push && !o_merge);
    other_slot = take_push ? free_slot : stay_slot;
    other_rank = take_push ? push_rank : stay_rank;

    // The current slot stays while the best other slot is of its own book and
    // not new
    jump = !empty && other_any && !other_rank[RANK_W-1];
    if (!empty && !o_pop && (!other_any || (other_rank[RANK_W-1] && other_rank[RANK_W-2]))) begin
      cur_nxt = cur_r;
    end else if (other_any) begin
      cur_nxt = other_slot;
    end else begin
      cur_nxt = cur_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      new_r        <= '0;
      cur_r        <= '0;
      jump_r       <= 1'b0;
      prev_book_r  <= '0;
      credit_r     <= CREDIT_W'(DLT_FIFO_DEPTH);
      o_dispatch   <= '0;
    end else begin
      if (o_pop) begin
        slot_valid_r[cur_r] <= 1'b0;
      end
      if (i_push && !o_merge) begin
        slot_valid_r[free_slot] <= 1'b1;
      end
      new_r       <= new_r & ~(book_vec_t'(send) << head.book) | i_restart;
      cur_r       <= cur_nxt;
      jump_r      <= jump;
      prev_book_r <= head.book;
      credit_r    <= credit_r - CREDIT_W'(send) + CREDIT_W'(i_dlt_credit);
      o_dispatch  <= o_dispatch_nxt;
    end
  end

  // Slot contents and ages hold data only, so they need no reset
  always_ff @(posedge i_clk) begin
    if (send) begin
      slot_r[cur_r].mask <= head.mask & ~sent;
    end
    if (o_merge) begin
      slot_r[match_slot].mask      <= merge_base | i_entry.mask;
      slot_r[match_slot].force_all <= slot_r[match_slot].force_all | i_entry.force_all;
    end
    if (i_push && !o_merge) begin
      slot_r[free_slot] <= i_entry;
      for (int k = 0; k < BLKQ_DEPTH; k++) begin
        older_r[k][free_slot] <= 1'b1;
        older_r[free_slot][k] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && !o_merge |-> !slot_valid_r[free_slot])
  else $error("qlb_sched_disp: block pushed with every slot taken");

  // The current slot is taken whenever any slot is
  a_slot_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_valid_r != '0) |-> !empty)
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

  // The pick reserves at most two slots a book
  for (genvar u = 0; u < NUM_BOOKS; u++) begin : g_book_check
    slot_vec_t of_book;

    for (genvar k = 0; k < BLKQ_DEPTH; k++) begin : g_slot
      assign of_book[k] = slot_valid_r[k] && (slot_r[k].book == book_t'(u));
    end

    a_book_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(of_book) <= BOOK_SLOTS)
    else $error("qlb_sched_disp: book %0d holds more than %0d slots", u, BOOK_SLOTS);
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
