// Functional cover points of the test plan, bound into qlb_top.
/* verilator lint_off UNUSEDSIGNAL */
module qlb_tb_cover
  import qlb_pkg::*;
#(
    parameter int LVL_COUNT_W = $clog2(LVL_FIFO_DEPTH + FOLD_CREDITS + 1),
    parameter int BASE_W = PRICE_W - LEAF_W  // window base in leaf words
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // PORTS
    input logic                                      i_ev_tvalid,
    input logic                                      i_lvl_tvalid,
    input logic                                      i_lvl_tready,
    input logic        [ LVL_DATA_W-1:0]             i_lvl_tdata,
    input logic        [ LVL_USER_W-1:0]             i_lvl_tuser,
    input logic                                      i_dlt_tvalid,
    input logic                                      i_dlt_tready,
    // INGRESS
    input slot_t                                     i_slot,
    input cnt_evt_t                                  i_cnt_feed,
    input logic                                      i_hold_take,
    input logic                                      i_cand_valid,
    // ORDER TABLE
    input logic                                      i_ot_c_event,
    input logic        [            1:0]             i_ot_c_patch,
    input logic        [            1:0]             i_ot_c_fwd_new,
    input logic        [            1:0]             i_ot_c_fwd_old,
    input logic                                      i_ot_x_event,
    input logic                                      i_ot_acts,
    input slot_t                                     i_ot_x_slot,
    input logic                                      i_ot_found,
    input logic                                      i_ot_cam_hit,
    input logic                                      i_ot_cam_add,
    input logic                                      i_ot_cam_update,
    input logic                                      i_ot_set_free,
    input logic                                      i_ot_do_place,
    input logic                                      i_ot_do_remove,
    input logic                                      i_ot_err_valid,
    input cnt_code_e                                 i_ot_err_code,
    input price_t                                    i_ot_old_price,
    // LADDER
    input logic        [            1:0]             i_ld_c1_valid,
    input logic        [            1:0][       2:0] i_ld_fwd_level,
    input logic                                      i_sl_cmd,
    input logic                                      i_sl_accept,
    input cmd_status_e                               i_sl_status,
    input bcmd_apply_t                               i_sl_bcmd,
    input book_vec_t                                 i_sl_end,
    input slot_meta_t                                i_sl_meta,
    input logic        [  NUM_BOOKS-1:0][BASE_W-1:0] i_sl_base,
    input book_vec_t                                 i_slide_pending,
    // BEST AND MID
    input logic        [LVL_COUNT_W-1:0]             i_lvl_fifo_count,
    input book_token_t                               i_book_token,
    // SCHEDULER
    input mid_token_t                                i_sch_token,
    input logic                                      i_sch_apply_valid,
    input scmd_t                                     i_sch_apply,
    input cmd_status_e                               i_sch_apply_status,
    input book_vec_t                                 i_sch_ln_load,
    input book_vec_t                                 i_sch_restart,
    input ln_t         [  NUM_BOOKS-1:0]             i_sch_ln_s,
    input seq_t        [  NUM_BOOKS-1:0]             i_sch_stamp,
    input dispatch_t                                 i_dispatch,
    // DELTA
    input logic                                      i_dlt_fifo_full
);

  typedef longint unsigned cycle_t;

  localparam cycle_t REFRESH_GAP = 8;  // cycles between dispatches of a running refresh
  localparam cycle_t LANE_CYCLES = 12;  // dispatch to result in a delta lane
  localparam logic [PRICE_W+1:0] EDGE_TICKS = (PRICE_W + 2)'(LEAF_BITS);  // near a window edge

  function automatic logic better(side_e side, price_t a, price_t b);
    return (side == SIDE_BID) ? (a > b) : (a < b);
  endfunction

  function automatic logic near(price_t price, logic [PRICE_W:0] edge_price);
    logic [PRICE_W+1:0] wide;
    wide = {2'b0, price};
    return (wide + EDGE_TICKS > {1'b0, edge_price}) && (wide < {1'b0, edge_price} + EDGE_TICKS);
  endfunction

  cycle_t cycle_r;

  always_ff @(posedge i_clk) begin
    cycle_r <= cycle_r + 1;
  end

  // LEVEL BEATS
  lvl_user_t       user;
  lvl_rec_t  [1:0] record;
  logic            beat;
  book_t           beat_book;
  logic            event_beat;

  assign user      = lvl_user_t'(i_lvl_tuser);
  assign record[0] = lvl_rec_t'(i_lvl_tdata[LVL_REC_W-1:0]);
  assign record[1] = lvl_rec_t'(i_lvl_tdata[LVL_DATA_W-1:LVL_REC_W]);
  assign beat      = i_lvl_tvalid && i_lvl_tready;
  assign beat_book = book_t'(user.book);

  always_comb begin
    event_beat = beat;
    for (int r = 0; r < 2; r++) begin
      if ((record[r].kind == REC_SNAPSHOT) || (record[r].kind == REC_SLIDE)) begin
        event_beat = 1'b0;
      end
    end
  end

  // Book state as the last beat of each book showed it
  logic   [NUM_BOOKS-1:0]                seen_r;
  logic   [NUM_BOOKS-1:0][NUM_FLAGS-1:0] flags_r;
  price_t [NUM_BOOKS-1:0][          1:0] best_r;
  seq_t   [NUM_BOOKS-1:0]                seq_r;
  logic   [NUM_BOOKS-1:0][          1:0] feed_r;
  logic   [NUM_BOOKS-1:0][          1:0] emptied_r;  // the last beat emptied the best
  logic   [NUM_BOOKS-1:0][          1:0] deleted_r;  // with its only record
  price_t [NUM_BOOKS-1:0][          1:0] after_r;  // best after that beat
  logic   [NUM_BOOKS-1:0][          1:0] after_empty_r;

  logic   [NUM_FLAGS-1:0]                prev_flags;
  logic   [NUM_FLAGS-1:0]                cur_flags;
  logic   [          1:0]                cur_empty;
  logic   [          1:0]                cur_window;
  price_t [          1:0]                cur_best;
  logic                                  next_slot;
  logic   [          1:0]                emptied;
  logic   [          1:0]                deleted;
  logic   [          1:0]                refilled;
  logic   [          1:0]                new_best_next;
  logic   [          1:0]                across;

  logic                                  known_book;  // event beat of a book seen before
  logic                                  one_sided_in;
  logic                                  one_sided_out;
  logic                                  locked_in;
  logic                                  locked_out;
  logic                                  crossed_in;
  logic                                  crossed_out;
  logic                                  empty_new_same;
  logic                                  empty_new_next;
  logic                                  modify_across;

  function automatic logic one_sided(logic [NUM_FLAGS-1:0] flags);
    return (flags[FLAG_BID_EMPTY] != flags[FLAG_ASK_EMPTY])
        && !flags[FLAG_BID_WINDOW] && !flags[FLAG_ASK_WINDOW];
  endfunction

  always_comb begin
    prev_flags = flags_r[beat_book];
    cur_flags = user.flags;
    known_book = event_beat && seen_r[beat_book];
    cur_empty = {cur_flags[FLAG_ASK_EMPTY], cur_flags[FLAG_BID_EMPTY]};
    cur_window = {cur_flags[FLAG_ASK_WINDOW], cur_flags[FLAG_BID_WINDOW]};
    cur_best = {user.best_ask, user.best_bid};
    next_slot     = seen_r[beat_book] && (feed_r[beat_book] == user.feed)
                    && (user.seq == seq_r[beat_book] + 1);
    emptied = '0;
    deleted = '0;
    refilled = '0;
    new_best_next = '0;
    across = '0;
    for (int s = 0; s < 2; s++) begin
      logic [1:0] level;
      logic [1:0] gone;
      logic [1:0] live;
      logic [1:0] at_best;
      logic [1:0] moved_ahead;  // the record is the new best, ahead of the last one
      logic [1:0] came_from_behind;
      for (int r = 0; r < 2; r++) begin
        level[r] = (record[r].kind == REC_LEVEL) && (record[r].side == side_e'(s));
        gone[r] = level[r] && (record[r].count == '0) && (record[r].price == best_r[beat_book][s]);
        live[r] = level[r] && (record[r].count != '0);
        at_best[r] = live[r] && (record[r].price == cur_best[s]);
        moved_ahead[r] = at_best[r] && better(side_e'(s), cur_best[s], after_r[beat_book][s]);
        came_from_behind[r] = !better(side_e'(s), record[r].price, after_r[beat_book][s]);
      end
      if (event_beat && seen_r[beat_book] && !prev_flags[FLAG_BID_EMPTY+s]
          && !prev_flags[FLAG_BID_WINDOW+s] && !cur_window[s]) begin
        emptied[s]  = gone != '0;
        deleted[s]  = (gone != '0) && (level == gone) && (record[0].kind != record[1].kind);
        refilled[s] = (gone != '0) && !cur_empty[s] && (at_best != '0);
      end
      if (event_beat && next_slot && emptied_r[beat_book][s] && !cur_empty[s] && !cur_window[s]
          && (at_best != '0)) begin
        new_best_next[s] = after_empty_r[beat_book][s] ||
            better(side_e'(s), cur_best[s], after_r[beat_book][s]);
      end
      // A modify that moves a price gives both its records on one side
      if (event_beat && next_slot && deleted_r[beat_book][s] && !after_empty_r[beat_book][s]
          && (level == 2'b11) && (record[0].price != record[1].price) && !cur_empty[s]) begin
        across[s] = (moved_ahead[0] && came_from_behind[1])
            || (moved_ahead[1] && came_from_behind[0]);
      end
    end

    one_sided_in   = known_book && !one_sided(prev_flags) && one_sided(cur_flags);
    one_sided_out  = known_book && one_sided(prev_flags) && !one_sided(cur_flags);
    locked_in      = known_book && !prev_flags[FLAG_LOCKED] && cur_flags[FLAG_LOCKED];
    locked_out     = known_book && prev_flags[FLAG_LOCKED] && !cur_flags[FLAG_LOCKED];
    crossed_in     = known_book && !prev_flags[FLAG_CROSSED] && cur_flags[FLAG_CROSSED];
    crossed_out    = known_book && prev_flags[FLAG_CROSSED] && !cur_flags[FLAG_CROSSED];
    empty_new_same = refilled != '0;
    empty_new_next = new_best_next != '0;
    modify_across  = across != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r    <= '0;
      emptied_r <= '0;
      deleted_r <= '0;
    end else if (event_beat) begin
      seen_r[beat_book]        <= 1'b1;
      flags_r[beat_book]       <= cur_flags;
      best_r[beat_book]        <= cur_best;
      seq_r[beat_book]         <= user.seq;
      feed_r[beat_book]        <= user.feed;
      emptied_r[beat_book]     <= emptied;
      deleted_r[beat_book]     <= deleted;
      after_r[beat_book]       <= cur_best;
      after_empty_r[beat_book] <= cur_empty;
    end
  end

  // FEED SEQUENCES
  logic [NUM_FEEDS-1:0] seq_seen_r;
  seq_t [NUM_FEEDS-1:0] last_seq_r;
  logic [NUM_FEEDS-1:0] seq_gap;
  logic [NUM_FEEDS-1:0] seq_old;
  logic [NUM_FEEDS-1:0] seq_dup;

  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      logic late;
      late       = i_slot.valid && (i_slot.feed == feed_t'(f)) && !i_slot.seq_ok && seq_seen_r[f];
      seq_gap[f] = i_cnt_feed.valid && (i_cnt_feed.code == CNT_GAP) && (i_cnt_feed.index == 4'(f));
      seq_old[f] = late && (i_slot.seq < last_seq_r[f]);
      seq_dup[f] = late && (i_slot.seq == last_seq_r[f]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_seen_r <= '0;
    end else if (i_slot.valid && i_slot.seq_ok) begin
      seq_seen_r[i_slot.feed] <= 1'b1;
      last_seq_r[i_slot.feed] <= i_slot.seq;
    end
  end

  // ORDER TABLE
  logic      ot_event_wr_r;  // event flag of the op in the write stage
  logic      ot_event_done_r;  // and of the op written the cycle before
  logic      cam_wr_valid_r;
  order_id_t cam_wr_id_r;
  book_t     cam_wr_book_r;
  cycle_t    cam_wr_cycle_r;
  localparam int REMOVED_IDS = 8;
  logic      [        REMOVED_IDS-1:0]             removed_valid_r;
  order_id_t [        REMOVED_IDS-1:0]             removed_id_r;
  book_t     [        REMOVED_IDS-1:0]             removed_book_r;
  logic      [$clog2(REMOVED_IDS)-1:0]             removed_next_r;

  logic                                            fwd_resolve;
  logic                                            fwd_write;
  logic                                            fwd_written;
  logic                                            cam_forward;
  logic                                            set_full;
  logic                                            cam_full;
  logic                                            unknown_id;
  logic                                            double_delete;
  logic                                            duplicate_add;
  logic                                            edge_modify;
  logic                                            recently_removed;
  logic      [              PRICE_W:0]             edges            [4];
  logic      [          NUM_BOOKS-1:0][BASE_W-1:0] old_base_r;

  always_comb begin
    fwd_resolve = i_ot_c_event && (i_ot_c_patch != '0);
    fwd_write = i_ot_c_event && (i_ot_c_fwd_new != '0) && ot_event_wr_r;
    fwd_written = i_ot_c_event && (i_ot_c_fwd_old != '0) && ot_event_done_r;
    cam_forward = i_ot_acts && i_ot_cam_hit && cam_wr_valid_r
                  && (cam_wr_id_r == i_ot_x_slot.order_id) && (cam_wr_book_r == i_ot_x_slot.book)
                  && (cycle_r - cam_wr_cycle_r <= 3);
    set_full = i_ot_acts && (i_ot_x_slot.ev_type == EV_ADD) && i_ot_do_place && !i_ot_set_free;
    cam_full = i_ot_err_valid && (i_ot_err_code == CNT_FULL);

    recently_removed = 1'b0;
    for (int i = 0; i < REMOVED_IDS; i++) begin
      if (removed_valid_r[i] && (removed_id_r[i] == i_ot_x_slot.order_id)
          && (removed_book_r[i] == i_ot_x_slot.book)) begin
        recently_removed = 1'b1;
      end
    end
    double_delete = i_ot_err_valid && (i_ot_err_code == CNT_UNKNOWN)
                    && (i_ot_x_slot.ev_type == EV_DELETE) && recently_removed;
    unknown_id = i_ot_err_valid && (i_ot_err_code == CNT_UNKNOWN) && !recently_removed;
    duplicate_add = i_ot_err_valid && (i_ot_err_code == CNT_DUP_ADD);

    edges[0] = {1'b0, i_sl_base[i_ot_x_slot.book], LEAF_W'(0)};
    edges[1] = edges[0] + NUM_TICKS;
    edges[2] = {1'b0, old_base_r[i_ot_x_slot.book], LEAF_W'(0)};
    edges[3] = edges[2] + NUM_TICKS;
    edge_modify = 1'b0;
    if (i_ot_acts && (i_ot_x_slot.ev_type == EV_MODIFY) && i_ot_found
        && i_slide_pending[i_ot_x_slot.book]) begin
      for (int e = 0; e < 4; e++) begin
        if (near(i_ot_old_price, edges[e]) || near(i_ot_x_slot.price, edges[e])) begin
          edge_modify = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ot_event_wr_r   <= i_ot_x_event;
    ot_event_done_r <= ot_event_wr_r;
    if (!i_rst_n) begin
      cam_wr_valid_r  <= 1'b0;
      removed_valid_r <= '0;
      removed_next_r  <= '0;
    end else begin
      if (i_ot_acts && (i_ot_cam_add || i_ot_cam_update)) begin
        cam_wr_valid_r <= 1'b1;
        cam_wr_id_r    <= i_ot_x_slot.order_id;
        cam_wr_book_r  <= i_ot_x_slot.book;
        cam_wr_cycle_r <= cycle_r;
      end
      if (i_ot_acts && i_ot_do_remove) begin
        removed_valid_r[removed_next_r] <= 1'b1;
        removed_id_r[removed_next_r]    <= i_ot_x_slot.order_id;
        removed_book_r[removed_next_r]  <= i_ot_x_slot.book;
        removed_next_r                  <= removed_next_r + 1'b1;
      end
      if (i_ot_acts && (i_ot_x_slot.ev_type == EV_ADD) && i_ot_do_place) begin
        for (int i = 0; i < REMOVED_IDS; i++) begin
          if ((removed_id_r[i] == i_ot_x_slot.order_id)
              && (removed_book_r[i] == i_ot_x_slot.book)) begin
            removed_valid_r[i] <= 1'b0;
          end
        end
      end
    end
  end

  // LADDER FORWARDING
  logic [2:0] ladder_forward;

  always_comb begin
    for (int d = 0; d < 3; d++) begin
      ladder_forward[d] = (i_ld_c1_valid[0] && i_ld_fwd_level[0][d])
                          || (i_ld_c1_valid[1] && i_ld_fwd_level[1][d]);
    end
  end

  // SLIDES
  logic slide_unbound;
  logic slide_end_clear;
  logic slide_end_remove;
  logic guard_empty;

  always_comb begin
    slide_unbound    = i_slot.valid && i_slot.bcmd.valid && (i_slot.bcmd.kind == BCMD_SLIDE)
                       && (i_slot.bcmd.status == CMD_ST_UNBOUND);
    slide_end_clear = i_sl_meta.valid && i_sl_meta.clear && i_sl_end[i_sl_meta.book];
    slide_end_remove = i_sl_meta.valid && i_sl_meta.bcmd.valid && i_sl_meta.bcmd.ok
        && (i_sl_meta.bcmd.kind == BCMD_REMOVE_INSTR) && i_sl_end[i_sl_meta.bcmd.book];
    guard_empty = i_hold_take && i_cand_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_sl_accept) begin
      old_base_r[i_sl_bcmd.book] <= i_sl_base[i_sl_bcmd.book];
    end
  end

  // ONE-SIDED RECOVERY
  // A book recovers when it is two-sided again after losing a side, and the
  // point waits for the refresh that the returning mid starts.
  logic [NUM_BOOKS-1:0] two_sided_r;
  logic [NUM_BOOKS-1:0] lost_side_r;
  logic [NUM_BOOKS-1:0] recovering_r;
  logic                 recovered;
  logic                 token_book;
  logic                 token_two;
  logic                 token_one;
  logic                 was_two_sided;

  always_comb begin
    token_book = i_book_token.valid && i_book_token.book_valid && i_book_token.seq_ok;
    token_two = i_book_token.bid_valid && i_book_token.ask_valid;
    token_one = i_book_token.bid_valid != i_book_token.ask_valid;
    was_two_sided = two_sided_r[i_book_token.book];
    recovered = i_dispatch.valid && recovering_r[i_dispatch.book];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      two_sided_r  <= '0;
      lost_side_r  <= '0;
      recovering_r <= '0;
    end else begin
      if (i_dispatch.valid) begin
        recovering_r[i_dispatch.book] <= 1'b0;
      end
      if (token_book) begin
        two_sided_r[i_book_token.book] <= token_two || (token_one && was_two_sided);
        lost_side_r[i_book_token.book] <= token_one && was_two_sided;
        if (!token_two) begin
          recovering_r[i_book_token.book] <= 1'b0;
        end else if (lost_side_r[i_book_token.book]) begin
          recovering_r[i_book_token.book] <= 1'b1;
        end
      end
    end
  end

  // REFRESHES
  cycle_t    [    NUM_BOOKS-1:0] book_cycle_r;  // last dispatch of each book
  seq_t      [    NUM_BOOKS-1:0] book_stamp_r;
  logic      [    NUM_BOOKS-1:0] book_sent_r;
  ln_t       [    NUM_BOOKS-1:0] prev_ln_r;  // ln S before the last load
  logic      [    NUM_BOOKS-1:0] prev_ln_valid_r;
  cycle_t                        strike_cycle_r                              [NUM_STRIKES];
  logic      [  NUM_STRIKES-1:0] strike_sent_r;
  logic      [  NUM_STRIKES-1:0] removed_r;
  book_vec_t                     refreshing;
  logic                          restart_running;
  logic                          mid_return;
  logic                          swap_running;
  logic                          add_mid_change;
  logic                          readd_in_flight;
  logic                          apply_add;
  logic      [BLOCK_STRIKES-1:0] apply_mask;
  block_t                        apply_block;

  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      refreshing[b] = book_sent_r[b] && (cycle_r - book_cycle_r[b] <= REFRESH_GAP)
                      && (book_stamp_r[b] == i_sch_stamp[b]);
    end
    restart_running = 1'b0;
    mid_return      = 1'b0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (i_sch_ln_load[b] && refreshing[b]) begin
        restart_running = 1'b1;
        if (prev_ln_valid_r[b] && (i_sch_token.ln_s == prev_ln_r[b])) begin
          mid_return = 1'b1;
        end
      end
    end

    apply_add   = i_sch_apply_valid && (i_sch_apply_status == CMD_ST_OK)
        && ((i_sch_apply.kind == SCMD_ADD_STRIKE) || (i_sch_apply.kind == SCMD_ADD_BLOCK));
    apply_block = i_sch_apply.strike[STRIKE_W-1:BSTRIKE_W];
    apply_mask  = (i_sch_apply.kind == SCMD_ADD_BLOCK) ? i_sch_apply.mask
                  : BLOCK_STRIKES'(1) << i_sch_apply.strike[BSTRIKE_W-1:0];
    swap_running   = i_sch_apply_valid && (i_sch_apply.kind == SCMD_BANK_SWAP)
                     && refreshing[i_sch_apply.book];
    add_mid_change = apply_add && i_sch_ln_load[i_sch_apply.book];
    readd_in_flight = 1'b0;
    for (int i = 0; i < BLOCK_STRIKES; i++) begin
      strike_t strike;
      strike = {apply_block, BSTRIKE_W'(i)};
      if (apply_add && apply_mask[i] && removed_r[strike] && strike_sent_r[strike]
          && (cycle_r - strike_cycle_r[strike] <= LANE_CYCLES)) begin
        readd_in_flight = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      book_sent_r     <= '0;
      prev_ln_valid_r <= '0;
      strike_sent_r   <= '0;
      removed_r       <= '0;
    end else begin
      for (int b = 0; b < NUM_BOOKS; b++) begin
        if (i_sch_ln_load[b]) begin
          prev_ln_r[b]       <= i_sch_ln_s[b];
          prev_ln_valid_r[b] <= 1'b1;
        end
      end
      if (i_dispatch.valid) begin
        book_sent_r[i_dispatch.book]  <= 1'b1;
        book_cycle_r[i_dispatch.book] <= cycle_r;
        book_stamp_r[i_dispatch.book] <= i_dispatch.stamp;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (i_dispatch.lane[l].valid) begin
            strike_sent_r[i_dispatch.lane[l].strike]  <= 1'b1;
            strike_cycle_r[i_dispatch.lane[l].strike] <= cycle_r;
          end
        end
      end
      if (i_sch_apply_valid) begin
        for (int i = 0; i < BLOCK_STRIKES; i++) begin
          strike_t strike;
          strike = {apply_block, BSTRIKE_W'(i)};
          if ((i_sch_apply.kind == SCMD_REMOVE_BLOCK)
              || ((i_sch_apply.kind == SCMD_REMOVE_STRIKE) && (i_sch_apply.strike == strike))) begin
            removed_r[strike] <= 1'b1;
          end
          if (apply_add && apply_mask[i]) begin
            removed_r[strike] <= 1'b0;
          end
        end
      end
    end
  end

  // OUTPUT PORTS
  logic lvl_full_stall;
  logic dlt_full_stall;
  logic traffic;

  assign lvl_full_stall = (32'(i_lvl_fifo_count) >= LVL_FIFO_DEPTH) && !i_lvl_tready;
  assign dlt_full_stall = i_dlt_fifo_full && !i_dlt_tready;
  assign traffic        = i_ev_tvalid || i_lvl_tvalid || i_dlt_tvalid;

  // COVER POINTS
  `define QLB_COVER(name, expr) \
  name : cover property (@(posedge i_clk) disable iff (!i_rst_n) (expr));

  // Requirement corner cases
  `QLB_COVER(cc_modify_across_after_delete, modify_across)
  `QLB_COVER(cc_strike_add_mid_change, add_mid_change)
  `QLB_COVER(cc_slide_edge_modify, edge_modify)
  `QLB_COVER(cc_one_sided_recover, recovered)
  `QLB_COVER(cc_mid_return_refresh, mid_return)

  // Order table
  `QLB_COVER(ot_fwd_resolve, fwd_resolve)
  `QLB_COVER(ot_fwd_write, fwd_write)
  `QLB_COVER(ot_fwd_written, fwd_written)
  `QLB_COVER(ot_fwd_cam, cam_forward)
  `QLB_COVER(ot_set_full, set_full)
  `QLB_COVER(ot_cam_full, cam_full)
  `QLB_COVER(ot_unknown_id, unknown_id)
  `QLB_COVER(ot_double_delete, double_delete)
  `QLB_COVER(ot_duplicate_add, duplicate_add)

  // Ladder and best
  `QLB_COVER(ld_fwd_distance1, ladder_forward[0])
  `QLB_COVER(ld_fwd_distance2, ladder_forward[1])
  `QLB_COVER(ld_fwd_distance3, ladder_forward[2])
  `QLB_COVER(best_empty_new_same_slot, empty_new_same)
  `QLB_COVER(best_empty_new_next_slot, empty_new_next)
  `QLB_COVER(best_one_sided_enter, one_sided_in)
  `QLB_COVER(best_one_sided_exit, one_sided_out)
  `QLB_COVER(best_locked_enter, locked_in)
  `QLB_COVER(best_locked_exit, locked_out)
  `QLB_COVER(best_crossed_enter, crossed_in)
  `QLB_COVER(best_crossed_exit, crossed_out)

  // Feed sequences
  `QLB_COVER(seq_gap_feed0, seq_gap[0])
  `QLB_COVER(seq_gap_feed1, seq_gap[1])
  `QLB_COVER(seq_gap_feed2, seq_gap[2])
  `QLB_COVER(seq_gap_feed3, seq_gap[3])
  `QLB_COVER(seq_old_feed0, seq_old[0])
  `QLB_COVER(seq_old_feed1, seq_old[1])
  `QLB_COVER(seq_old_feed2, seq_old[2])
  `QLB_COVER(seq_old_feed3, seq_old[3])
  `QLB_COVER(seq_dup_feed0, seq_dup[0])
  `QLB_COVER(seq_dup_feed1, seq_dup[1])
  `QLB_COVER(seq_dup_feed2, seq_dup[2])
  `QLB_COVER(seq_dup_feed3, seq_dup[3])

  // Scheduler
  `QLB_COVER(sch_restart_running, restart_running)
  `QLB_COVER(sch_swap_running, swap_running)
  `QLB_COVER(sch_readd_in_flight, readd_in_flight)

  // Slides
  `QLB_COVER(sl_accept, i_sl_accept)
  `QLB_COVER(sl_refuse_unbound, slide_unbound)
  `QLB_COVER(sl_refuse_arg, i_sl_cmd && (i_sl_status == CMD_ST_SLIDE_ARG))
  `QLB_COVER(sl_refuse_busy, i_sl_cmd && (i_sl_status == CMD_ST_SLIDE_BUSY))
  `QLB_COVER(sl_refuse_best, i_sl_cmd && (i_sl_status == CMD_ST_SLIDE_BEST))
  `QLB_COVER(sl_end_clear, slide_end_clear)
  `QLB_COVER(sl_end_remove, slide_end_remove)
  `QLB_COVER(sl_guard_empty, guard_empty)

  // Output ports and reset
  `QLB_COVER(port_lvl_full_stall, lvl_full_stall)
  `QLB_COVER(port_dlt_full_stall, dlt_full_stall)

  `undef QLB_COVER

  // Reset is the event itself here, so it is not a disable
  rst_under_traffic :
  cover property (@(posedge i_clk) i_rst_n ##1 (i_rst_n && traffic) ##1 !i_rst_n);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind qlb_top qlb_tb_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ev_tvalid(i_ev_tvalid),
    .i_lvl_tvalid(o_lvl_tvalid),
    .i_lvl_tready(i_lvl_tready),
    .i_lvl_tdata(o_lvl_tdata),
    .i_lvl_tuser(o_lvl_tuser),
    .i_dlt_tvalid(o_dlt_tvalid),
    .i_dlt_tready(i_dlt_tready),
    .i_slot(slot),
    .i_cnt_feed(cnt[0]),
    .i_hold_take(u_ingress.hold_take),
    .i_cand_valid(u_ingress.cand_valid_r),
    .i_ot_c_event(u_order_table.u_rows.c_event_r),
    .i_ot_c_patch(u_order_table.u_rows.c_patch),
    .i_ot_c_fwd_new(u_order_table.u_rows.c_fwd_new_r),
    .i_ot_c_fwd_old(u_order_table.u_rows.c_fwd_old_r),
    .i_ot_x_event(u_order_table.u_rows.x_event_r),
    .i_ot_acts(u_order_table.u_rows.acts),
    .i_ot_x_slot(u_order_table.u_rows.x_slot_r),
    .i_ot_found(u_order_table.u_rows.found),
    .i_ot_cam_hit(u_order_table.u_rows.cam_hit),
    .i_ot_cam_add(u_order_table.u_rows.do_place && !u_order_table.u_rows.set_free),
    .i_ot_cam_update(u_order_table.u_rows.cam_hit
                     && (u_order_table.u_rows.do_update || u_order_table.u_rows.do_reduce)),
    .i_ot_set_free(u_order_table.u_rows.set_free),
    .i_ot_do_place(u_order_table.u_rows.do_place),
    .i_ot_do_remove(u_order_table.u_rows.do_remove),
    .i_ot_err_valid(u_order_table.u_rows.err_valid),
    .i_ot_err_code(u_order_table.u_rows.err_code),
    .i_ot_old_price(u_order_table.u_rows.old_price),
    .i_ld_c1_valid({u_ladder.g_side[1].u_side.c1_valid, u_ladder.g_side[0].u_side.c1_valid}),
    .i_ld_fwd_level({u_ladder.g_side[1].u_side.fwd_level, u_ladder.g_side[0].u_side.fwd_level}),
    .i_sl_cmd(u_ladder.u_slide.slide_cmd),
    .i_sl_accept(u_ladder.u_slide.accept),
    .i_sl_status(u_ladder.u_slide.status),
    .i_sl_bcmd(u_ladder.u_slide.bcmd),
    .i_sl_end(u_ladder.u_slide.o_end),
    .i_sl_meta(u_ladder.u_slide.i_meta),
    .i_sl_base(u_ladder.u_slide.base_r),
    .i_slide_pending(slide_pending),
    .i_lvl_fifo_count(u_best.fifo_count),
    .i_book_token(book_token),
    .i_sch_token(u_sched.token_r),
    .i_sch_apply_valid(u_sched.apply_valid),
    .i_sch_apply(u_sched.apply),
    .i_sch_apply_status(u_sched.apply_status),
    .i_sch_ln_load(u_sched.ln_load),
    .i_sch_restart(u_sched.restart),
    .i_sch_ln_s(u_sched.ln_s_r),
    .i_sch_stamp(u_sched.stamp_r),
    .i_dispatch(dispatch),
    .i_dlt_fifo_full(u_delta.fifo_full)
);
