// Window bases, slide decisions and per-book slide state of the ladder.
module qlb_ladder_slide
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_meta_t i_meta,  // sequence and flags unused
    /* verilator lint_on UNUSEDSIGNAL */
    // STATE FOR THE DECISION
    output book_t o_query_book,
    input summary_t [1:0] i_query_summary,  // per side, ops before c1
    input logic [1:0] i_c1_add,  // c1 op adds to the query book
    input block_index_t i_c1_block,
    input logic [1:0] i_c1_beyond,  // c1 op adds beyond the window
    // BEYOND COUNTS
    input logic i_beyond_valid,  // op classified in c1
    input book_t i_beyond_book,
    input side_e i_beyond_side,
    input logic signed [1:0] i_beyond_delta,
    input logic i_rb_beyond,  // walk counts an order
    input side_e i_rb_side,
    input book_t i_rb_book,
    // ACTIVE SLIDE
    input logic i_activate,
    input book_t i_activate_book,
    input logic i_complete,
    input book_t i_complete_book,
    input logic [1:0] i_side_done,  // of the active slide
    input logic i_active,
    input book_t i_active_book,
    input summary_t [1:0][NUM_BOOKS-1:0] i_summary,
    output logic o_next_valid,  // oldest slide not started
    output book_t o_next_book,
    // PER-BOOK STATE
    output base_t [NUM_BOOKS-1:0] o_base,
    output book_vec_t o_pending,
    output enter_t [NUM_BOOKS-1:0] o_enter,
    output base_t [NUM_BOOKS-1:0] o_enter_low,  // lowest entering price
    output feed_t [NUM_BOOKS-1:0] o_feed,
    output epoch_t [NUM_BOOKS-1:0] o_epoch,
    output book_vec_t o_end,  // slides ended by a clear
    // DECISION, ONE CYCLE AFTER THE SLOT
    output logic o_decided,
    output logic o_accept,
    output cmd_status_e o_status,
    output block_clear_t o_block_clear,
    output tick_t o_summary_tick,  // a level outside the range
    output cnt_evt_t o_cnt,
    output cmd_done_t o_cmd_done,
    output logic [1:0][NUM_BOOKS-1:0] o_window
);

  localparam int SBLK_W = SHIFT_W - LEAF_W;  // signed shift in leaf words
  localparam int WIDE_W = BASE_W + 2;

  typedef logic signed [SBLK_W-1:0] shift_blocks_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic summary_t rotate_left(summary_t word, block_index_t amount);
    summary_t result;
    for (int i = 0; i < SUMMARY_BITS; i++) begin
      result[block_index_t'(i)+amount] = word[i];
    end
    return result;
  endfunction

  // BOOK COMMANDS AND CLEARS
  /* verilator lint_off UNUSEDSIGNAL */
  bcmd_apply_t bcmd;  // the status of a passed command is always OK
  /* verilator lint_on UNUSEDSIGNAL */
  logic        slide_cmd;
  logic        instr_cmd;
  book_vec_t   emptied;

  assign bcmd = i_meta.bcmd;
  assign slide_cmd = i_meta.valid && bcmd.valid && bcmd.ok && (bcmd.kind == BCMD_SLIDE);
  assign instr_cmd = i_meta.valid && bcmd.valid && bcmd.ok
      && ((bcmd.kind == BCMD_ADD_INSTR) || (bcmd.kind == BCMD_REMOVE_INSTR));

  always_comb begin
    emptied = '0;
    if (instr_cmd) begin
      emptied[bcmd.book] = 1'b1;
    end
    if (i_meta.valid && i_meta.clear) begin
      emptied[i_meta.book] = 1'b1;
    end
  end

  // SLIDE CHECK
  base_t         [NUM_BOOKS-1:0]      base_r;
  book_vec_t                          pending_r;
  count_t        [NUM_BOOKS-1:0][1:0] beyond_r;

  shift_blocks_t                      shift_blocks;
  logic                               shift_up;
  block_index_t                       blocks;
  logic                               arg_bad;
  wide_t                              new_base;
  block_index_t                       base_index;
  block_index_t                       low_index;
  summary_t                           leave_mask;
  summary_t                           bid_summary;
  summary_t                           ask_summary;
  logic                               best_bad;
  logic          [          1:0]      build;
  count_t                             bid_beyond;
  count_t                             ask_beyond;
  logic                               accept;
  cmd_status_e                        status;

  assign o_query_book = bcmd.book;
  assign shift_blocks = shift_blocks_t'(bcmd.shift >>> LEAF_W);
  assign shift_up = !bcmd.shift[SHIFT_W-1];
  assign blocks = block_index_t'(shift_up ? shift_blocks : -shift_blocks);
  assign new_base = wide_t'(base_r[bcmd.book]) + wide_t'(shift_blocks);
  assign base_index = base_r[bcmd.book][SUMMARY_W-1:0];
  assign low_index = shift_up ? base_index : base_index - blocks;
  assign leave_mask = rotate_left(summary_t'((SUMMARY_BITS + 1)'(1) << blocks) - 1'b1, low_index);

  always_comb begin
    logic [SBLK_W-1:0] magnitude;
    magnitude = shift_up ? shift_blocks : -shift_blocks;
    arg_bad = (bcmd.shift == '0) || (bcmd.shift[LEAF_W-1:0] != '0)
        || (magnitude >= SBLK_W'(SUMMARY_BITS)) || (new_base < 0)
        || (new_base + wide_t'(SUMMARY_BITS) > (wide_t'(1) <<< BASE_W));
  end

  always_comb begin
    bid_summary = i_query_summary[SIDE_BID];
    ask_summary = i_query_summary[SIDE_ASK];
    if (i_c1_add[SIDE_BID]) begin
      bid_summary[i_c1_block] = 1'b1;
    end
    if (i_c1_add[SIDE_ASK]) begin
      ask_summary[i_c1_block] = 1'b1;
    end
    if (shift_up) begin
      best_bad = ((ask_summary & leave_mask) != '0)
          || ((bid_summary != '0) && ((bid_summary & ~leave_mask) == '0));
    end else begin
      best_bad = ((bid_summary & leave_mask) != '0)
          || ((ask_summary != '0) && ((ask_summary & ~leave_mask) == '0));
    end
  end

  assign bid_beyond = beyond_r[bcmd.book][SIDE_BID];
  assign ask_beyond = beyond_r[bcmd.book][SIDE_ASK];

  always_comb begin
    build = 2'b11;
    if (shift_up) begin
      build[SIDE_BID] = (bid_beyond != '0) || i_c1_beyond[SIDE_BID];
    end else begin
      build[SIDE_ASK] = (ask_beyond != '0) || i_c1_beyond[SIDE_ASK];
    end
  end

  always_comb begin
    status = CMD_ST_OK;
    if (arg_bad) begin
      status = CMD_ST_SLIDE_ARG;
    end else if (pending_r[bcmd.book]) begin
      status = CMD_ST_SLIDE_BUSY;
    end else if (best_bad) begin
      status = CMD_ST_SLIDE_BEST;
    end
    accept = slide_cmd && (status == CMD_ST_OK);
  end

  // PER-BOOK STATE
  // A slide accepted in the slot of a clear of its own book ends at once.
  book_vec_t                 started_r;
  enter_t    [NUM_BOOKS-1:0] enter_r;
  base_t     [NUM_BOOKS-1:0] enter_low_r;
  feed_t     [NUM_BOOKS-1:0] feed_r;
  epoch_t    [NUM_BOOKS-1:0] epoch_r;
  book_vec_t [NUM_BOOKS-1:0] older_r;  // older_r[i][j]: slide i accepted before slide j
  book_vec_t                 pending_nxt;

  always_comb begin
    pending_nxt = pending_r;
    if (i_complete) begin
      pending_nxt[i_complete_book] = 1'b0;
    end
    if (accept) begin
      pending_nxt[bcmd.book] = 1'b1;
    end
    pending_nxt = pending_nxt & ~emptied;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r    <= '0;
      pending_r <= '0;
      started_r <= '0;
      older_r   <= '0;
    end else begin
      if (instr_cmd && (bcmd.kind == BCMD_ADD_INSTR)) begin
        base_r[bcmd.book] <= bcmd.base[PRICE_W-1:LEAF_W];
      end
      if (accept) begin
        base_r[bcmd.book]    <= new_base[BASE_W-1:0];
        started_r[bcmd.book] <= 1'b0;
        for (int j = 0; j < NUM_BOOKS; j++) begin
          older_r[j][bcmd.book] <= 1'b1;
          older_r[bcmd.book][j] <= 1'b0;
        end
      end
      if (i_activate) begin
        started_r[i_activate_book] <= 1'b1;
      end
      pending_r <= pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      enter_r[bcmd.book].low <= low_index;
      enter_r[bcmd.book].blocks <= blocks;
      enter_r[bcmd.book].build <= build;
      enter_low_r[bcmd.book]    <= shift_up ? base_r[bcmd.book] + base_t'(SUMMARY_BITS)
                                            : new_base[BASE_W-1:0];
      feed_r[bcmd.book] <= i_meta.feed;
      epoch_r[bcmd.book] <= bcmd.epoch;
    end
  end

  assign o_base      = base_r;
  assign o_pending   = pending_r;
  assign o_enter     = enter_r;
  assign o_enter_low = enter_low_r;
  assign o_feed      = feed_r;
  assign o_epoch     = epoch_r;
  assign o_end       = emptied & pending_r;

  // ORDER OF WAITING SLIDES
  // The accept order is total, so exactly one waiting slide has none older and
  // its book is encoded with an OR instead of a priority chain.
  book_vec_t waiting;
  book_vec_t oldest;

  always_comb begin
    waiting     = pending_r & ~started_r;
    o_next_book = '0;
    for (int i = 0; i < NUM_BOOKS; i++) begin
      logic behind;
      behind = 1'b0;
      for (int j = 0; j < NUM_BOOKS; j++) begin
        behind = behind || (waiting[j] && older_r[j][i]);
      end
      oldest[i]   = waiting[i] && !behind;
      o_next_book = o_next_book | (oldest[i] ? book_t'(i) : '0);
    end
    o_next_valid = (oldest != '0);
  end

  // BEYOND COUNTS
  // Orders beyond the market edge of the window: bids at or above its top and
  // asks below its base. A slide starts them again from the walk.
  // An op and a walk count can meet on one counter in the same cycle
  count_t [NUM_BOOKS-1:0][1:0] beyond_nxt;

  always_comb begin
    beyond_nxt = beyond_r;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      for (int s = 0; s < 2; s++) begin
        if (i_beyond_valid && (32'(i_beyond_book) == b) && (32'(i_beyond_side) == s)) begin
          beyond_nxt[b][s] = beyond_nxt[b][s] + count_t'(i_beyond_delta);
        end
        if (i_rb_beyond && (32'(i_rb_book) == b) && (32'(i_rb_side) == s)) begin
          beyond_nxt[b][s] = beyond_nxt[b][s] + 1'b1;
        end
      end
      if (emptied[b] || (accept && (32'(bcmd.book) == b))) begin
        beyond_nxt[b] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beyond_r <= '0;
    end else begin
      beyond_r <= beyond_nxt;
    end
  end

  // DECISION OUTPUTS
  logic        decided_r;
  logic        accept_r;
  cmd_status_e status_r;
  book_t       book_r;
  tag_t        tag_r;
  summary_t    mask_r;
  tick_t       summary_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_r <= 1'b0;
      accept_r  <= 1'b0;
    end else begin
      decided_r <= slide_cmd;
      accept_r  <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    status_r       <= status;
    book_r         <= bcmd.book;
    tag_r          <= bcmd.tag;
    mask_r         <= leave_mask;
    summary_tick_r <= {low_index + blocks, LEAF_W'(0)};
  end

  assign o_decided           = decided_r;
  assign o_accept            = accept_r;
  assign o_status            = status_r;
  assign o_block_clear.valid = accept_r;
  assign o_block_clear.book  = book_r;
  assign o_block_clear.mask  = mask_r;
  assign o_summary_tick      = summary_tick_r;
  assign o_cnt.valid         = decided_r && !accept_r;
  assign o_cnt.code          = CNT_CMD_REJ;
  assign o_cnt.index         = 4'(book_r);
  assign o_cmd_done.valid    = decided_r;
  assign o_cmd_done.tag      = tag_r;
  assign o_cmd_done.status   = status_r;

  // WINDOW FLAGS
  // A built side waits while its best may lie in a quiet level: the market
  // side until a live level sits in the entering range, the other side while
  // it holds no live level at all.
  //
  // A slot takes its flags four cycles after its meta, when the summary holds
  // exactly the ops up to that slot. The next slot's slide or clear can be in
  // pending_r by then, so the flags read the slide state two cycles late.
  // The decision registers give the first cycle of the delay.
  logic up_d1_r;
  logic flag_valid_r;
  book_t flag_book_r;
  logic flag_up_r;
  summary_t flag_mask_r;
  logic [1:0][NUM_BOOKS-1:0] armed;  // pending and built, side not done
  logic [1:0][1:0][NUM_BOOKS-1:0] armed_r;  // one and two cycles ago
  logic [NUM_BOOKS-1:0] up_r;  // the slide moves the window up
  summary_t [NUM_BOOKS-1:0] enter_mask_r;
  logic [1:0][NUM_BOOKS-1:0] window_r;

  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      for (int s = 0; s < 2; s++) begin
        logic done;
        done = i_active && (32'(i_active_book) == b) && i_side_done[s];
        armed[s][b] = pending_r[b] && enter_r[b].build[s] && !done;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_valid_r <= 1'b0;
      armed_r      <= '0;
    end else begin
      flag_valid_r <= accept_r;
      armed_r      <= {armed_r[0], armed};
    end
  end

  always_ff @(posedge i_clk) begin
    up_d1_r     <= shift_up;
    flag_book_r <= book_r;
    flag_up_r   <= up_d1_r;
    flag_mask_r <= mask_r;
    if (flag_valid_r) begin
      up_r[flag_book_r]         <= flag_up_r;
      enter_mask_r[flag_book_r] <= flag_mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BOOKS; b++) begin
        for (int s = 0; s < 2; s++) begin
          logic market;
          logic live;
          market = (side_e'(s) == SIDE_BID) ? up_r[b] : !up_r[b];
          live   = market ? ((i_summary[s][b] & enter_mask_r[b]) != '0) : (i_summary[s][b] != '0);
          window_r[s][b] <= armed_r[1][s][b] && !live;
        end
      end
    end
  end

  assign o_window = window_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid |=> !i_meta.valid);
  a_activate_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_activate |-> pending_r[i_activate_book] && !started_r[i_activate_book]);
  a_complete_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_complete |-> started_r[i_complete_book]);
  a_one_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiting != '0) |-> o_next_valid)
  else $error("qlb_ladder_slide: waiting slides with no oldest");
  a_oldest_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(oldest))
  else $error("qlb_ladder_slide: more than one oldest waiting slide");
  a_beyond_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beyond_valid && (i_beyond_delta < 0) && !pending_r[i_beyond_book] |->
      beyond_r[i_beyond_book][i_beyond_side] != '0)
  else $error("qlb_ladder_slide: beyond count below zero");
  a_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      instr_cmd && (bcmd.kind == BCMD_ADD_INSTR) |-> bcmd.base[LEAF_W-1:0] == '0)
  else $error("qlb_ladder_slide: window base not a multiple of a leaf word");
`endif

endmodule
