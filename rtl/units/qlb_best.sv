// Best-price search, book flags and level beat assembly.
module qlb_best
  import qlb_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  slot_meta_t                                  i_meta,
    input  lvl_upd_t                                    i_upd,
    input  occ_upd_t                                    i_occ,
    // WINDOW SLIDES
    input  occ_upd_t                                    i_slide_occ,
    input  logic        [           1:0][NUM_BOOKS-1:0] i_window,
    input  snap_t                                       i_snap,
    output logic                                        o_fold_credit,
    // LEVEL STREAM
    output logic                                        o_lvl_tvalid,
    input  logic                                        i_lvl_tready,
    output logic        [LVL_DATA_W-1:0]                o_lvl_tdata,
    output logic        [LVL_USER_W-1:0]                o_lvl_tuser,
    output logic        [           1:0]                o_lvl_credit,
    // TOKENS AND STATUS
    output book_token_t                                 o_token,
    output book_vec_t                                   o_stale
);

  typedef logic [SUMMARY_W-1:0] block_index_t;
  typedef logic [1:0][NUM_BOOKS-1:0] window_t;

  typedef struct packed {
    slot_meta_t meta;
    window_t    window;
    lvl_upd_t   first;   // update in the slot's first cycle
    lvl_upd_t   second;  // update in the slot's second cycle
  } slot_stage_t;

  typedef struct packed {
    lvl_user_t user;
    lvl_rec_t  record1;
    lvl_rec_t  record0;
  } beat_t;

  // The helpers below read a few fields of the records they are given
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic empties_book(bcmd_apply_t bcmd);
    return bcmd.valid && bcmd.ok && ((bcmd.kind == BCMD_ADD_INSTR) ||
                                     (bcmd.kind == BCMD_REMOVE_INSTR));
  endfunction

  function automatic logic clears_stale(bcmd_apply_t bcmd);
    return bcmd.valid && bcmd.ok && (bcmd.kind != BCMD_SLIDE);
  endfunction

  function automatic logic sets_base(bcmd_apply_t bcmd);
    return bcmd.valid && bcmd.ok && (bcmd.kind == BCMD_ADD_INSTR);
  endfunction

  function automatic logic shifts_base(bcmd_apply_t bcmd);
    return bcmd.valid && bcmd.ok && (bcmd.kind == BCMD_SLIDE);
  endfunction

  function automatic lvl_rec_t level_record(lvl_upd_t upd);
    lvl_rec_t record;
    record       = '0;
    record.kind  = REC_LEVEL;
    record.side  = upd.side;
    record.count = upd.count;
    record.qty   = upd.qty;
    record.price = upd.price;
    return record;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // A side waiting for a slide fold reads as empty, whatever its levels hold
  function automatic lvl_user_t book_user(
      seq_t seq, feed_t feed, book_t book, logic stale, logic bid_found, tick_t bid_offset,
      logic bid_window, logic ask_found, tick_t ask_offset, logic ask_window, price_t base);
    lvl_user_t user;
    logic      bid_valid;
    logic      ask_valid;
    bid_valid                   = bid_found && !bid_window;
    ask_valid                   = ask_found && !ask_window;
    user                        = '0;
    user.seq                    = seq;
    user.best_bid               = bid_valid ? (base + PRICE_W'(bid_offset)) : '0;
    user.best_ask               = ask_valid ? (base + PRICE_W'(ask_offset)) : '0;
    user.book                   = 4'(book);
    user.feed                   = 2'(feed);
    user.flags[FLAG_STALE]      = stale;
    user.flags[FLAG_BID_EMPTY]  = !bid_valid;
    user.flags[FLAG_ASK_EMPTY]  = !ask_valid;
    user.flags[FLAG_LOCKED]     = bid_valid && ask_valid && (bid_offset == ask_offset);
    user.flags[FLAG_CROSSED]    = bid_valid && ask_valid && (bid_offset > ask_offset);
    user.flags[FLAG_BID_WINDOW] = bid_window;
    user.flags[FLAG_ASK_WINDOW] = ask_window;
    return user;
  endfunction

  // WINDOW BASE AT SEARCH LAUNCH
  // An added or slid book takes its base in the command's own slot, before the
  // slot's first update reaches the search.
  block_index_t [NUM_BOOKS-1:0] base_leaf_r;
  block_index_t [NUM_BOOKS-1:0] base_leaf_nxt;

  always_comb begin
    base_leaf_nxt = base_leaf_r;
    if (i_meta.valid && sets_base(i_meta.bcmd)) begin
      base_leaf_nxt[i_meta.bcmd.book] = i_meta.bcmd.base[TICK_W-1:LEAF_W];
    end
    if (i_meta.valid && shifts_base(i_meta.bcmd)) begin
      base_leaf_nxt[i_meta.bcmd.book] = base_leaf_r[i_meta.bcmd.book]
          + i_meta.bcmd.shift[TICK_W-1:LEAF_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_leaf_r <= '0;
    end else begin
      base_leaf_r <= base_leaf_nxt;
    end
  end

  // SEARCH
  // Every update takes the search of its side, so its result is the exact
  // best of that side after the update, and results land in update order.
  // Slot ops and slide updates in one cycle are always on different sides.
  occ_upd_t     [1:0] side_occ;
  block_index_t [1:0] side_base_leaf;
  logic         [1:0] search_valid;
  book_t        [1:0] search_book;
  logic         [1:0] search_found;
  tick_t        [1:0] search_offset;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      if (i_occ.valid && (i_occ.side == side_e'(side))) begin
        side_occ[side] = i_occ;
      end else begin
        side_occ[side]       = i_slide_occ;
        side_occ[side].valid = i_slide_occ.valid && (i_slide_occ.side == side_e'(side));
      end
      side_base_leaf[side] = base_leaf_nxt[side_occ[side].book];
    end
  end

  qlb_best_search #(
      .SIDE(SIDE_BID)
  ) u_bid_search (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_occ      (side_occ[SIDE_BID]),
      .i_base_leaf(side_base_leaf[SIDE_BID]),
      .o_valid    (search_valid[SIDE_BID]),
      .o_book     (search_book[SIDE_BID]),
      .o_found    (search_found[SIDE_BID]),
      .o_offset   (search_offset[SIDE_BID])
  );

  qlb_best_search #(
      .SIDE(SIDE_ASK)
  ) u_ask_search (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_occ      (side_occ[SIDE_ASK]),
      .i_base_leaf(side_base_leaf[SIDE_ASK]),
      .o_valid    (search_valid[SIDE_ASK]),
      .o_book     (search_book[SIDE_ASK]),
      .o_found    (search_found[SIDE_ASK]),
      .o_offset   (search_offset[SIDE_ASK])
  );

  // SLOT PIPELINE
  // The slot's meta reaches stage 3 in the cycle its first search result
  // does, and stage 4 in the cycle of its second. The ladder's window flags
  // of a slot are valid two cycles after its meta, so stage 2 takes them.
  slot_stage_t stage1_r;
  slot_stage_t stage2_r;
  slot_stage_t stage3_r;
  slot_stage_t stage4_r;
  slot_stage_t stage1_nxt;
  slot_stage_t stage2_nxt;
  slot_stage_t stage3_nxt;

  always_comb begin
    stage1_nxt       = '0;
    stage1_nxt.meta  = i_meta;
    stage1_nxt.first = i_meta.valid ? i_upd : '0;
    stage2_nxt       = stage1_r;
    if (stage1_r.meta.valid) begin
      stage2_nxt.second = i_upd;
    end
    stage3_nxt        = stage2_r;
    stage3_nxt.window = i_window;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= '0;
      stage2_r <= '0;
      stage3_r <= '0;
      stage4_r <= '0;
    end else begin
      stage1_r <= stage1_nxt;
      stage2_r <= stage2_nxt;
      stage3_r <= stage3_nxt;
      stage4_r <= stage3_r;
    end
  end

  // BOOK STATE COMMIT
  // Command and clear effects of a slot land together with its first search
  // result and are applied before it.
  logic       [NUM_BOOKS-1:0][1:0] best_valid_r;
  logic       [NUM_BOOKS-1:0][1:0] best_valid_nxt;
  tick_t      [NUM_BOOKS-1:0][1:0] best_offset_r;
  tick_t      [NUM_BOOKS-1:0][1:0] best_offset_nxt;
  price_t     [NUM_BOOKS-1:0]      base_r;
  price_t     [NUM_BOOKS-1:0]      base_nxt;
  book_vec_t                       stale_r;
  book_vec_t                       stale_nxt;
  price_t                          slide_base_r;
  tick_t                           slide_ticks_r;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_meta_t                      commit_meta;  // sequence and beat are not needed here
  /* verilator lint_on UNUSEDSIGNAL */

  assign commit_meta = stage3_r.meta;

  always_comb begin
    best_valid_nxt  = best_valid_r;
    best_offset_nxt = best_offset_r;
    base_nxt        = base_r;
    stale_nxt       = stale_r;

    if (commit_meta.valid) begin
      if (empties_book(commit_meta.bcmd)) begin
        best_valid_nxt[commit_meta.bcmd.book] = '0;
      end
      if (sets_base(commit_meta.bcmd)) begin
        base_nxt[commit_meta.bcmd.book] = {commit_meta.bcmd.base[PRICE_W-1:LEAF_W], LEAF_W'(0)};
      end

      // Bests found before the slide count from the old base. The slide never
      // moves a live best out of the window, so the same level stays best.
      if (shifts_base(commit_meta.bcmd)) begin
        base_nxt[commit_meta.bcmd.book] = slide_base_r;
        for (int side = 0; side < 2; side++) begin
          best_offset_nxt[commit_meta.bcmd.book][side] =
              best_offset_r[commit_meta.bcmd.book][side] - slide_ticks_r;
        end
      end
      if (commit_meta.clear) begin
        best_valid_nxt[commit_meta.book] = '0;
      end

      // The command applies before the event, so a gap in the same slot
      // marks the book again, and a clear-book event clears it last.
      if (clears_stale(commit_meta.bcmd)) begin
        stale_nxt[commit_meta.bcmd.book] = 1'b0;
      end
      stale_nxt = (stale_nxt | commit_meta.stale_set) & ~commit_meta.stale_clr;
    end

    for (int side = 0; side < 2; side++) begin
      if (search_valid[side]) begin
        best_valid_nxt[search_book[side]][side]  = search_found[side];
        best_offset_nxt[search_book[side]][side] = search_offset[side];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_valid_r  <= '0;
      best_offset_r <= '0;
      base_r        <= '0;
      stale_r       <= '0;
    end else begin
      best_valid_r  <= best_valid_nxt;
      best_offset_r <= best_offset_nxt;
      base_r        <= base_nxt;
      stale_r       <= stale_nxt;
    end
  end

  // The new base of a slid book is added up a stage ahead of the commit. The
  // slot before has committed by then, so base_r is current.
  always_ff @(posedge i_clk) begin
    slide_base_r  <= base_r[stage2_r.meta.bcmd.book] + PRICE_W'(stage2_r.meta.bcmd.shift);
    slide_ticks_r <= stage2_r.meta.bcmd.shift[TICK_W-1:0];
  end

  // BEAT AND TOKEN ASSEMBLY
  // Stage 4 reads the committed state with the slot's second result bypassed
  // in, which is the book state after the whole slot.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_meta_t                  out_meta;  // slide shift and command base are not reported
  /* verilator lint_on UNUSEDSIGNAL */
  window_t                     out_window;
  book_t                       event_book;
  book_t                       command_book;
  lvl_user_t                   event_user;
  lvl_user_t                   command_user;
  beat_t                       event_beat;
  beat_t                       command_beat;
  logic                        command_waits;
  logic                        own_event;  // the slot's event is of the command's book
  logic                        slide_wait;
  book_token_t                 token_nxt;
  logic                        bests_go_r;  // a bests update takes this cycle
  book_t                       token_book_r;  // book of this cycle's token
  feed_t       [NUM_BOOKS-1:0] book_feed_r;
  seq_t        [NUM_FEEDS-1:0] feed_seq_r;  // newest accepted sequence of each feed, in token order

  assign out_meta      = stage4_r.meta;
  assign out_window    = stage4_r.window;
  assign event_book    = token_book_r;
  assign command_book  = out_meta.bcmd.book;

  // A slide carried by another book's event can leave its own book waiting
  assign command_waits = out_window[SIDE_BID][command_book] || out_window[SIDE_ASK][command_book];
  assign own_event     = out_meta.beat && (event_book == command_book);
  assign slide_wait    = shifts_base(out_meta.bcmd) && command_waits && !own_event;

  always_comb begin
    event_user = book_user(
      out_meta.seq,
      out_meta.feed,
      event_book,
      stale_r[event_book],
      best_valid_nxt[event_book][SIDE_BID],
      best_offset_nxt[event_book][SIDE_BID],
      out_window[SIDE_BID][event_book],
      best_valid_nxt[event_book][SIDE_ASK],
      best_offset_nxt[event_book][SIDE_ASK],
      out_window[SIDE_ASK][event_book],
      base_r[event_book]
    );
    command_user = book_user(
      out_meta.seq,
      out_meta.feed,
      command_book,
      stale_r[command_book],
      best_valid_nxt[command_book][SIDE_BID],
      best_offset_nxt[command_book][SIDE_BID],
      out_window[SIDE_BID][command_book],
      best_valid_nxt[command_book][SIDE_ASK],
      best_offset_nxt[command_book][SIDE_ASK],
      out_window[SIDE_ASK][command_book],
      base_r[command_book]
    );

    event_beat = '0;
    event_beat.user = event_user;
    if (out_meta.clear) begin
      event_beat.record0.kind = REC_CLEAR;
    end else if (stage4_r.first.valid) begin
      event_beat.record0 = level_record(stage4_r.first);
      if (stage4_r.second.valid) begin
        event_beat.record1 = level_record(stage4_r.second);
      end
    end else if (stage4_r.second.valid) begin
      event_beat.record0 = level_record(stage4_r.second);
    end

    command_beat                = '0;
    command_beat.user           = command_user;
    command_beat.record0.kind   = REC_CMD;
    command_beat.record0.tag    = out_meta.bcmd.tag;
    command_beat.record0.status = out_meta.bcmd.status;

    token_nxt                   = '0;
    token_nxt.valid             = out_meta.valid || bests_go_r;
    token_nxt.book              = event_book;
    token_nxt.bid_valid         = !event_user.flags[FLAG_BID_EMPTY];
    token_nxt.bid               = event_user.best_bid;
    token_nxt.ask_valid         = !event_user.flags[FLAG_ASK_EMPTY];
    token_nxt.ask               = event_user.best_ask;
    token_nxt.stale             = stale_r;
    if (out_meta.valid) begin
      token_nxt.feed       = out_meta.feed;
      token_nxt.seq        = out_meta.seq;
      token_nxt.seq_ok     = out_meta.seq_ok;
      token_nxt.book_valid = out_meta.beat;
      token_nxt.clr_valid  = empties_book(out_meta.bcmd) || slide_wait;
      token_nxt.clr_book   = command_book;
    end else begin
      token_nxt.feed       = book_feed_r[event_book];
      token_nxt.seq        = feed_seq_r[book_feed_r[event_book]];
      token_nxt.seq_ok     = 1'b1;
      token_nxt.book_valid = 1'b1;
      token_nxt.bests_only = 1'b1;
    end
  end

  // BESTS UPDATES
  // Folds and window flag changes move a book's bests outside its slots. Such
  // a book owes a token, which takes a cycle that has no slot token. A token or
  // clear of the book carries the state of its own cycle and settles the debt.
  //
  // The update for the next cycle is picked a cycle ahead, from the search
  // results and window flags that land then. It skips the book of this
  // cycle's token and the books of the slot two cycles on, so tokens of one
  // book never meet in the mid unit and no update sees half a slot.
  book_vec_t       owed_r;
  book_vec_t       owed_nxt;
  book_vec_t       moving;  // bests that can move in the next cycle
  book_vec_t       covered;  // books carried by this cycle's token
  book_vec_t       excluded;
  book_vec_t       candidates;
  book_vec_t       grant;
  book_t           grant_book;
  logic            bests_go_nxt;
  book_t           last_grant_r;
  logic      [1:0] fold_valid_r;  // slide updates one and two cycles ago
  book_t     [1:0] fold_book_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= '0;
    end else begin
      fold_valid_r <= {fold_valid_r[0], i_slide_occ.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    fold_book_r <= {fold_book_r[0], i_slide_occ.book};
  end

  always_comb begin
    moving = '0;
    if (fold_valid_r[1]) begin
      moving[fold_book_r[1]] = 1'b1;
    end
    for (int book = 0; book < NUM_BOOKS; book++) begin
      for (int side = 0; side < 2; side++) begin
        if (stage3_r.window[side][book] != stage4_r.window[side][book]) begin
          moving[book] = 1'b1;
        end
      end
    end

    covered = '0;
    if (out_meta.valid && out_meta.beat) begin
      covered[out_meta.book] = 1'b1;
    end
    if (out_meta.valid && (empties_book(out_meta.bcmd) || slide_wait)) begin
      covered[command_book] = 1'b1;
    end
    if (bests_go_r) begin
      covered[token_book_r] = 1'b1;
    end
    owed_nxt = (owed_r & ~covered) | moving;

    excluded = covered;
    if (stage2_r.meta.valid && stage2_r.meta.beat) begin
      excluded[stage2_r.meta.book] = 1'b1;
    end
    if (stage2_r.meta.valid && stage2_r.meta.bcmd.valid) begin
      excluded[stage2_r.meta.bcmd.book] = 1'b1;
    end
    candidates   = owed_nxt & ~excluded;
    bests_go_nxt = !stage3_r.meta.valid && (candidates != '0);
  end

  // Round robin from the book after the last one served
  always_comb begin
    book_vec_t after_last;
    book_vec_t pool;
    for (int book = 0; book < NUM_BOOKS; book++) begin
      after_last[book] = book > int'(last_grant_r);
    end
    pool       = ((candidates & after_last) != '0) ? (candidates & after_last) : candidates;
    grant      = pool & (~pool + 1'b1);
    grant_book = '0;
    for (int book = 0; book < NUM_BOOKS; book++) begin
      if (grant[book]) begin
        grant_book = grant_book | book_t'(book);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r       <= '0;
      bests_go_r   <= 1'b0;
      token_book_r <= '0;
      last_grant_r <= '0;
      book_feed_r  <= '0;
      feed_seq_r   <= '0;
    end else begin
      owed_r       <= owed_nxt;
      bests_go_r   <= bests_go_nxt;
      token_book_r <= stage3_r.meta.valid ? stage3_r.meta.book : grant_book;
      if (bests_go_nxt) begin
        last_grant_r <= grant_book;
      end
      if (commit_meta.valid && sets_base(commit_meta.bcmd)) begin
        book_feed_r[commit_meta.bcmd.book] <= commit_meta.feed;
      end
      if (out_meta.valid && out_meta.seq_ok) begin
        feed_seq_r[out_meta.feed] <= out_meta.seq;
      end
    end
  end

  // OUTPUT REGISTERS
  book_token_t token_r;
  logic        command_valid_r;
  logic        event_valid_r;
  logic        hold_valid_r;
  logic        no_beat_r;
  beat_t       command_beat_r;
  logic        command_slide_r;  // the command beat is an accepted slide's
  beat_t       event_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r         <= '0;
      command_valid_r <= 1'b0;
      command_slide_r <= 1'b0;
      event_valid_r   <= 1'b0;
      hold_valid_r    <= 1'b0;
      no_beat_r       <= 1'b0;
    end else begin
      token_r         <= token_nxt;
      command_valid_r <= out_meta.valid && out_meta.bcmd.valid;
      command_slide_r <= out_meta.valid && shifts_base(out_meta.bcmd);
      event_valid_r   <= out_meta.valid && out_meta.beat;
      hold_valid_r    <= command_valid_r && event_valid_r;
      no_beat_r       <= out_meta.valid && !out_meta.beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_meta.valid) begin
      command_beat_r <= command_beat;
      event_beat_r   <= event_beat;
    end
  end

  assign o_token = token_r;
  assign o_stale = stale_r;

  // FOLD BEATS
  // Snapshots wait here for a cycle without a slot beat. The ladder holds a
  // fold credit for each snap it sends, so the queue never overflows. Slot
  // beats fill both cycles of a slot only when it applies a book command, and
  // the command FIFOs hold 16 at most, so a snap is never held for long.
  /* verilator lint_off UNUSEDSIGNAL */
  snap_t snap_head;  // valid is implied by the queue
  /* verilator lint_on UNUSEDSIGNAL */
  logic snap_empty;
  logic snap_full;
  logic snap_take;
  beat_t fold_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FOLD_CREDITS+1)-1:0] snap_count;  // fold credits bound the occupancy
  /* verilator lint_on UNUSEDSIGNAL */

  qlb_fifo #(
      .WIDTH($bits(snap_t)),
      .DEPTH(FOLD_CREDITS)
  ) u_snap_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_snap.valid),
      .i_data (i_snap),
      .i_pop  (snap_take),
      .o_data (snap_head),
      .o_empty(snap_empty),
      .o_full (snap_full),
      .o_count(snap_count)
  );

  always_comb begin
    fold_beat               = '0;
    fold_beat.user.seq      = snap_head.seq;
    fold_beat.user.book     = 4'(snap_head.book);
    fold_beat.user.feed     = 2'(snap_head.feed);
    fold_beat.record0.price = snap_head.price;
    if (snap_head.done) begin
      fold_beat.record0.kind = REC_SLIDE;
    end else begin
      fold_beat.record0.kind  = REC_SNAPSHOT;
      fold_beat.record0.side  = snap_head.side;
      fold_beat.record0.count = snap_head.count;
      fold_beat.record0.qty   = snap_head.qty;
    end
  end

  // A slide's snapshots must follow its command beat, so snaps wait while
  // any accepted slide's command beat is still inside the unit.
  localparam int OWED_W = 3;

  logic [OWED_W-1:0] slide_beats_owed_r;
  logic              slide_enters;
  logic              slide_beat_leaves;

  assign slide_enters      = i_meta.valid && shifts_base(i_meta.bcmd);
  assign slide_beat_leaves = command_valid_r && !hold_valid_r && command_slide_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slide_beats_owed_r <= '0;
    end else begin
      slide_beats_owed_r <= slide_beats_owed_r + OWED_W'(slide_enters) - OWED_W'(slide_beat_leaves);
    end
  end

  // OUTPUT FIFO
  // A slot with both beats pushes the command beat first and its event beat
  // in the next cycle, which is free because slots are two cycles apart. Fold
  // beats take the cycles that slot beats leave, and carry a mark so that
  // their pop returns a fold credit instead of a level credit.
  localparam int LEVEL_DEPTH = LVL_FIFO_DEPTH + FOLD_CREDITS;

  typedef struct packed {
    logic  fold;
    beat_t beat;
  } entry_t;

  logic                               slot_push;
  logic                               fifo_push;
  entry_t                             fifo_push_entry;
  logic                               fifo_pop;
  entry_t                             fifo_head;
  logic                               fifo_empty;
  logic                               fifo_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [$clog2(LEVEL_DEPTH+1)-1:0] fifo_count;  // credits bound the occupancy instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [                      1:0] credit_r;
  logic                               fold_credit_r;

  always_comb begin
    slot_push = hold_valid_r || command_valid_r || event_valid_r;
    snap_take = !slot_push && !snap_empty && (slide_beats_owed_r == '0);
    fifo_push = slot_push || snap_take;
    if (slot_push) begin
      fifo_push_entry.fold = 1'b0;
      fifo_push_entry.beat = (command_valid_r && !hold_valid_r) ? command_beat_r : event_beat_r;
    end else begin
      fifo_push_entry.fold = 1'b1;
      fifo_push_entry.beat = fold_beat;
    end
  end

  qlb_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(LEVEL_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (fifo_push_entry),
      .i_pop  (fifo_pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign o_lvl_tvalid = !fifo_empty;
  assign o_lvl_tdata  = {fifo_head.beat.record1, fifo_head.beat.record0};
  assign o_lvl_tuser  = fifo_head.beat.user;
  assign fifo_pop     = o_lvl_tvalid && i_lvl_tready;

  // CREDIT RETURN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r      <= '0;
      fold_credit_r <= 1'b0;
    end else begin
      credit_r      <= 2'(fifo_pop && !fifo_head.fold) + 2'(no_beat_r);
      fold_credit_r <= fifo_pop && fifo_head.fold;
    end
  end

  assign o_lvl_credit  = credit_r;
  assign o_fold_credit = fold_credit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid |=> !i_meta.valid)
  else $error("qlb_best: slots closer than two cycles");
  a_slide_occ_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_occ.valid && i_slide_occ.valid |-> (i_occ.side != i_slide_occ.side))
  else $error("qlb_best: two occupancy updates of one side in a cycle");
  a_occ_with_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_occ.valid |-> i_upd.valid)
  else $error("qlb_best: slot occupancy update without its level update");
  a_update_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd.valid |-> i_occ.valid && (i_upd.book == i_occ.book) && (i_upd.side == i_occ.side))
  else $error("qlb_best: level update without its occupancy update");
  a_update_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd.valid |-> (i_occ.leaf_index == i_upd.price[TICK_W-1:LEAF_W]) &&
      (i_occ.leaf[i_upd.price[LEAF_W-1:0]] == (i_upd.count != '0)))
  else $error("qlb_best: occupancy bit disagrees with the level count");
  a_update_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd.valid |-> i_meta.valid || stage1_r.meta.valid)
  else $error("qlb_best: level update outside a slot would give no record");
  a_update_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta.valid || stage1_r.meta.valid) && i_upd.valid |->
      (i_upd.book == (i_meta.valid ? i_meta.book : stage1_r.meta.book)))
  else $error("qlb_best: slot update for a book other than the slot's");
  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_meta.valid && i_meta.clear) || (stage1_r.meta.valid && stage1_r.meta.clear) |->
      !i_upd.valid)
  else $error("qlb_best: clear-book slot carries a level update");
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full || fifo_pop)
  else $error("qlb_best: level FIFO overflow, credits lost");
  a_hold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r |-> !command_valid_r && !event_valid_r)
  else $error("qlb_best: two slots leave in back-to-back cycles");
  a_lvl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lvl_tvalid && !i_lvl_tready |=>
      o_lvl_tvalid && $stable(
      o_lvl_tdata
  ) && $stable(
      o_lvl_tuser
  ))
  else $error("qlb_best: level beat changed while stalled");
  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_push |-> !(fifo_push_entry.beat.user.flags[FLAG_LOCKED] &&
                      fifo_push_entry.beat.user.flags[FLAG_CROSSED]))
  else $error("qlb_best: book both locked and crossed");
  a_window_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage2_r.meta.valid |-> !$isunknown(
      i_window
  ))
  else $error("qlb_best: window flags unknown in a slot");
  a_slide_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slide_enters |-> (i_meta.bcmd.shift[LEAF_W-1:0] == '0))
  else $error("qlb_best: slide shift not a multiple of a leaf word");
  a_slide_beats_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slide_beats_owed_r <= OWED_W'(3)) && !(slide_beat_leaves && (slide_beats_owed_r == '0)))
  else $error("qlb_best: slide command beats miscounted");
  a_snap_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap.valid |-> !$isunknown(i_snap))
  else $error("qlb_best: snap with unknown fields");
  a_snap_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap.valid |-> !snap_full)
  else $error("qlb_best: snap sent without a fold credit");

  localparam int FOLDS_W = $clog2(FOLD_CREDITS + 1) + 1;

  logic [FOLDS_W-1:0] folds_out_r;  // snaps taken, fold credits not yet returned

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      folds_out_r <= '0;
    end else begin
      folds_out_r <= folds_out_r + FOLDS_W'(i_snap.valid) - FOLDS_W'(o_fold_credit);
    end
  end

  a_fold_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) folds_out_r <= FOLDS_W'(FOLD_CREDITS))
  else $error("qlb_best: more fold beats outstanding than fold credits");
  a_token_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token.valid |-> !$isunknown(o_token))
  else $error("qlb_best: token with unknown fields");
  a_bests_free_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bests_go_r |-> !out_meta.valid)
  else $error("qlb_best: bests update in a slot token cycle");
  a_token_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_meta.valid |-> (token_book_r == out_meta.book))
  else $error("qlb_best: token book out of step with stage 4");

  // Each free cycle serves one owed book, and a book is skipped only while a
  // token of its own, or a command of it, is at most two cycles away. The age
  // is that of the oldest update still owed. A token or clear of the book
  // carries every update before it, so a fold in the same cycle starts a new
  // debt at age 0, even though the owed flag stays up.
  localparam int OWED_LIMIT = 4 * NUM_BOOKS + 8;

  logic [7:0] owed_age_r[NUM_BOOKS];

  always_ff @(posedge i_clk) begin
    for (int book = 0; book < NUM_BOOKS; book++) begin
      if (!i_rst_n || !owed_r[book] || covered[book]) begin
        owed_age_r[book] <= '0;
      end else if (owed_age_r[book] != '1) begin
        owed_age_r[book] <= owed_age_r[book] + 1'b1;
      end
    end
  end

  for (genvar book = 0; book < NUM_BOOKS; book++) begin : g_owed_check
    a_owed_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_age_r[book] <= 8'(OWED_LIMIT))
    else $error("qlb_best: book %0d owes a bests update for too long", book);
  end
`endif

endmodule
