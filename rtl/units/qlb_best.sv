// Best-price search, book flags and level beat assembly.
module qlb_best
  import qlb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  slot_meta_t                   i_meta,
    input  lvl_upd_t                     i_upd,
    input  occ_upd_t                     i_occ,
    // LEVEL STREAM
    output logic                         o_lvl_tvalid,
    input  logic                         i_lvl_tready,
    output logic        [LVL_DATA_W-1:0] o_lvl_tdata,
    output logic        [LVL_USER_W-1:0] o_lvl_tuser,
    output logic        [           1:0] o_lvl_credit,
    // TOKENS AND STATUS
    output book_token_t                  o_token,
    output book_vec_t                    o_stale
);

  localparam int BEAT_W = LVL_USER_W + LVL_DATA_W;

  typedef logic [SUMMARY_W-1:0] block_index_t;

  typedef struct packed {
    slot_meta_t meta;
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

  function automatic lvl_user_t book_user(seq_t seq, feed_t feed, book_t book, logic stale,
                                          logic bid_valid, tick_t bid_offset, logic ask_valid,
                                          tick_t ask_offset, price_t base);
    lvl_user_t user;
    user                       = '0;
    user.seq                   = seq;
    user.best_bid              = bid_valid ? (base + PRICE_W'(bid_offset)) : '0;
    user.best_ask              = ask_valid ? (base + PRICE_W'(ask_offset)) : '0;
    user.book                  = 4'(book);
    user.feed                  = 2'(feed);
    user.flags[FLAG_STALE]     = stale;
    user.flags[FLAG_BID_EMPTY] = !bid_valid;
    user.flags[FLAG_ASK_EMPTY] = !ask_valid;
    user.flags[FLAG_LOCKED]    = bid_valid && ask_valid && (bid_offset == ask_offset);
    user.flags[FLAG_CROSSED]   = bid_valid && ask_valid && (bid_offset > ask_offset);
    return user;
  endfunction

  // WINDOW BASE AT SEARCH LAUNCH
  // An added book takes its base in the command's own slot, before the slot's
  // first update reaches the search.
  block_index_t [NUM_BOOKS-1:0] base_leaf_r;
  block_index_t [NUM_BOOKS-1:0] base_leaf_nxt;
  block_index_t                 occ_base_leaf;

  always_comb begin
    base_leaf_nxt = base_leaf_r;
    if (i_meta.valid && sets_base(i_meta.bcmd)) begin
      base_leaf_nxt[i_meta.bcmd.book] = i_meta.bcmd.base[TICK_W-1:LEAF_W];
    end
  end

  assign occ_base_leaf = base_leaf_nxt[i_occ.book];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_leaf_r <= '0;
    end else begin
      base_leaf_r <= base_leaf_nxt;
    end
  end

  // SEARCH
  // Every update takes the search, so its result is the exact best of its side
  // after that update, and results land in update order.
  logic  search_valid;
  book_t search_book;
  side_e search_side;
  logic  search_found;
  tick_t search_offset;

  qlb_best_search u_search (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_occ      (i_occ),
      .i_base_leaf(occ_base_leaf),
      .o_valid    (search_valid),
      .o_book     (search_book),
      .o_side     (search_side),
      .o_found    (search_found),
      .o_offset   (search_offset)
  );

  // SLOT PIPELINE
  // The slot's meta reaches stage 3 in the cycle its first search result
  // does, and stage 4 in the cycle of its second.
  slot_stage_t stage1_r;
  slot_stage_t stage2_r;
  slot_stage_t stage3_r;
  slot_stage_t stage4_r;
  slot_stage_t stage1_nxt;
  slot_stage_t stage2_nxt;

  always_comb begin
    stage1_nxt       = '0;
    stage1_nxt.meta  = i_meta;
    stage1_nxt.first = i_meta.valid ? i_upd : '0;
    stage2_nxt       = stage1_r;
    if (stage1_r.meta.valid) begin
      stage2_nxt.second = i_upd;
    end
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
      stage3_r <= stage2_r;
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
  /* verilator lint_off UNUSEDSIGNAL */
  slot_meta_t                      commit_meta;  // feed, sequence and beat are not needed here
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

    if (search_valid) begin
      best_valid_nxt[search_book][search_side]  = search_found;
      best_offset_nxt[search_book][search_side] = search_offset;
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

  // BEAT AND TOKEN ASSEMBLY
  // Stage 4 reads the committed state with the slot's second result bypassed
  // in, which is the book state after the whole slot.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_meta_t  out_meta;  // slide shift and command base are not reported
  /* verilator lint_on UNUSEDSIGNAL */
  book_t       event_book;
  book_t       command_book;
  lvl_user_t   event_user;
  lvl_user_t   command_user;
  beat_t       event_beat;
  beat_t       command_beat;
  book_token_t token_nxt;

  assign out_meta     = stage4_r.meta;
  assign event_book   = out_meta.book;
  assign command_book = out_meta.bcmd.book;

  always_comb begin
    event_user = book_user(
      out_meta.seq,
      out_meta.feed,
      event_book,
      stale_r[event_book],
      best_valid_nxt[event_book][SIDE_BID],
      best_offset_nxt[event_book][SIDE_BID],
      best_valid_nxt[event_book][SIDE_ASK],
      best_offset_nxt[event_book][SIDE_ASK],
      base_r[event_book]
    );
    command_user = book_user(
      out_meta.seq,
      out_meta.feed,
      command_book,
      stale_r[command_book],
      best_valid_nxt[command_book][SIDE_BID],
      best_offset_nxt[command_book][SIDE_BID],
      best_valid_nxt[command_book][SIDE_ASK],
      best_offset_nxt[command_book][SIDE_ASK],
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
    token_nxt.valid             = out_meta.valid;
    token_nxt.feed              = out_meta.feed;
    token_nxt.seq               = out_meta.seq;
    token_nxt.seq_ok            = out_meta.seq_ok;
    token_nxt.book_valid        = out_meta.beat;
    token_nxt.book              = event_book;
    token_nxt.bid_valid         = best_valid_nxt[event_book][SIDE_BID];
    token_nxt.bid               = event_user.best_bid;
    token_nxt.ask_valid         = best_valid_nxt[event_book][SIDE_ASK];
    token_nxt.ask               = event_user.best_ask;
    token_nxt.clr_valid         = empties_book(out_meta.bcmd);
    token_nxt.clr_book          = command_book;
    token_nxt.stale             = stale_r;
  end

  // OUTPUT REGISTERS
  book_token_t token_r;
  logic        command_valid_r;
  logic        event_valid_r;
  logic        hold_valid_r;
  logic        no_beat_r;
  beat_t       command_beat_r;
  beat_t       event_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r         <= '0;
      command_valid_r <= 1'b0;
      event_valid_r   <= 1'b0;
      hold_valid_r    <= 1'b0;
      no_beat_r       <= 1'b0;
    end else begin
      token_r         <= token_nxt;
      command_valid_r <= out_meta.valid && out_meta.bcmd.valid;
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

  // OUTPUT FIFO
  // A slot with both beats pushes the command beat first and its event beat
  // in the next cycle, which is free because slots are two cycles apart.
  logic                                 fifo_push;
  beat_t                                fifo_push_beat;
  logic                                 fifo_pop;
  logic  [                  BEAT_W-1:0] fifo_pop_data;
  logic                                 fifo_empty;
  logic                                 fifo_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [$clog2(LVL_FIFO_DEPTH+1)-1:0] fifo_count;  // credits bound the occupancy instead
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t                                head_beat;
  logic  [                         1:0] credit_r;

  always_comb begin
    fifo_push      = hold_valid_r || command_valid_r || event_valid_r;
    fifo_push_beat = (command_valid_r && !hold_valid_r) ? command_beat_r : event_beat_r;
  end

  qlb_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(LVL_FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (fifo_push_beat),
      .i_pop  (fifo_pop),
      .o_data (fifo_pop_data),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign head_beat    = fifo_pop_data;
  assign o_lvl_tvalid = !fifo_empty;
  assign o_lvl_tdata  = {head_beat.record1, head_beat.record0};
  assign o_lvl_tuser  = head_beat.user;
  assign fifo_pop     = o_lvl_tvalid && i_lvl_tready;

  // CREDIT RETURN
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= 2'(fifo_pop) + 2'(no_beat_r);
    end
  end

  assign o_lvl_credit = credit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid |=> !i_meta.valid)
  else $error("qlb_best: slots closer than two cycles");
  a_update_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_upd.valid == i_occ.valid) &&
      (!i_upd.valid || ((i_upd.book == i_occ.book) && (i_upd.side == i_occ.side))))
  else $error("qlb_best: level and occupancy updates out of step");
  a_update_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_occ.valid |-> (i_occ.leaf_index == i_upd.price[TICK_W-1:LEAF_W]) &&
      (i_occ.leaf[i_upd.price[LEAF_W-1:0]] == (i_upd.count != '0)))
  else $error("qlb_best: occupancy bit disagrees with the level count");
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
      fifo_push |-> !(fifo_push_beat.user.flags[FLAG_LOCKED] &&
                      fifo_push_beat.user.flags[FLAG_CROSSED]))
  else $error("qlb_best: book both locked and crossed");
  a_token_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token.valid |-> !$isunknown(o_token))
  else $error("qlb_best: token with unknown fields");
`endif

endmodule
