// Event input, sequence check, subscription filter and slot issue.
module qlb_ingress
  import qlb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // EVENT STREAM
    input  logic                      i_ev_tvalid,
    output logic                      o_ev_tready,
    input  logic      [EV_DATA_W-1:0] i_ev_tdata,
    input  logic      [EV_USER_W-1:0] i_ev_tuser,
    input  logic      [          1:0] i_ev_tid,
    // PIPELINE
    input  logic                      i_init_done,    // order table swept
    input  logic      [          1:0] i_lvl_credit,   // level beat credits returned
    input  logic                      i_slot_hold,    // leave the next slot empty
    output slot_t                     o_slot,
    // HOST
    input  logic      [NUM_FEEDS-1:0] i_resync,
    input  logic                      i_bcmd_valid,
    input  bcmd_t                     i_bcmd,
    output logic                      o_bcmd_accept,  // same cycle as i_bcmd_valid
    output logic      [NUM_FEEDS-1:0] o_bcmd_empty,
    output cmd_done_t                 o_bcmd_done,
    output book_vec_t                 o_bound,
    output feed_t     [NUM_BOOKS-1:0] o_book_feed,
    output cnt_evt_t                  o_cnt_feed,
    output cnt_evt_t                  o_cnt_cmd
);

  localparam int CREDIT_W = $clog2(LVL_FIFO_DEPTH + 3);
  localparam int PUSH_STAMP_W = 4;  // wider than the book-command FIFO depth
  localparam int FIFO_COUNT_W = $clog2(EV_FIFO_DEPTH + 1);
  localparam int BCMD_COUNT_W = $clog2(BCMD_FIFO_DEPTH + 1);
  localparam int EV_TYPE_W = 3;

  typedef logic [PUSH_STAMP_W-1:0] push_stamp_t;

  typedef struct packed {
    push_stamp_t [NUM_FEEDS-1:0] push_stamp;  // book-command pushes of each feed before it
    logic [NUM_FEEDS-1:0]        resync;      // RESYNC pending for each feed
    feed_t                       feed;
    logic [EV_USER_W-1:0]        user;
    logic [EV_DATA_W-1:0]        data;
  } beat_t;

  typedef struct packed {
    push_stamp_t push_stamp;
    bcmd_t cmd;
  } bcmd_entry_t;

  // PORT
  // Every beat is stamped at the port with the push count and pending RESYNC of
  // every feed, so a book command or RESYNC acts only on beats accepted after
  // it, even while older beats of the feed still wait in the FIFO. The stamps
  // of all feeds are kept because selecting one by TID would put logic behind
  // the pins.
  logic                        tready_r;
  logic                        ev_accept;
  beat_t                       port_beat;
  logic        [NUM_FEEDS-1:0] resync_pending_r;
  push_stamp_t                 push_count_r     [NUM_FEEDS];

  assign o_ev_tready = tready_r;
  assign ev_accept   = i_ev_tvalid && tready_r;

  always_comb begin
    port_beat.data   = i_ev_tdata;
    port_beat.user   = i_ev_tuser;
    port_beat.feed   = feed_t'(i_ev_tid);
    port_beat.resync = resync_pending_r | i_resync;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      port_beat.push_stamp[f] = push_count_r[f];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resync_pending_r <= '0;
    end else begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (ev_accept && (i_ev_tid == 2'(f))) begin
          resync_pending_r[f] <= 1'b0;
        end else if (i_resync[f]) begin
          resync_pending_r[f] <= 1'b1;
        end
      end
    end
  end

  // EVENT FIFO AND ISSUE REGISTER
  // A beat goes straight into the issue register when the FIFO is empty and
  // the register is free, and into the FIFO otherwise, so the event inputs end
  // at flops and the compare stage reads only the issue register.
  logic                     fifo_push;
  logic                     fifo_pop;
  logic                     fifo_empty;
  logic                     fifo_full_unused;
  beat_t                    fifo_head;
  logic  [FIFO_COUNT_W-1:0] fifo_count;
  logic  [FIFO_COUNT_W-1:0] fifo_count_nxt;
  logic                     cand_valid_r;
  beat_t                    cand_r;
  logic                     cand_free;
  logic                     issue;
  logic                     issued_r;
  logic  [    CREDIT_W-1:0] credit_r;
  logic                     credit_ok;
  logic                     app_bcmd_take;
  logic  [   NUM_FEEDS-1:0] bcmd_empty;

  qlb_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(EV_FIFO_DEPTH)
  ) u_event_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (port_beat),
      .i_pop  (fifo_pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_full (fifo_full_unused),
      .o_count(fifo_count)
  );

  assign cand_free      = !cand_valid_r || issue;
  assign fifo_pop       = cand_free && !fifo_empty;
  assign fifo_push      = ev_accept && !(cand_free && fifo_empty);
  assign fifo_count_nxt = fifo_count + FIFO_COUNT_W'(fifo_push) - FIFO_COUNT_W'(fifo_pop);

  // Ready for the next cycle only if the FIFO will have room for its beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r     <= 1'b0;
      cand_valid_r <= 1'b0;
    end else begin
      tready_r <= i_init_done && (fifo_count_nxt != FIFO_COUNT_W'(EV_FIFO_DEPTH));
      if (cand_free) begin
        cand_valid_r <= !fifo_empty || ev_accept;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_free) begin
      cand_r <= fifo_empty ? port_beat : fifo_head;
    end
  end

  // Issue gate
  // A slot-hold pulse leaves the next issue opportunity empty, with nothing
  // issued in that cycle or the one after, whether or not a beat is waiting.
  logic opportunity;
  logic hold_owed_r;
  logic hold_take;
  logic hold_skip_r;

  assign opportunity = !issued_r && !hold_skip_r;
  assign hold_take   = opportunity && (hold_owed_r || i_slot_hold);

  // A slot that can carry a book command needs a second credit for its beat
  always_comb begin
    if (!bcmd_empty[cand_r.feed]) begin
      credit_ok = (credit_r >= CREDIT_W'(2));
    end else begin
      credit_ok = (credit_r != '0);
    end
  end

  assign issue = cand_valid_r && opportunity && !hold_take && credit_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r    <= 1'b0;
      hold_owed_r <= 1'b0;
      hold_skip_r <= 1'b0;
      credit_r    <= CREDIT_W'(LVL_FIFO_DEPTH);
    end else begin
      issued_r <= issue;
      hold_owed_r <= (hold_owed_r || i_slot_hold) && !hold_take;
      hold_skip_r <= hold_take;
      credit_r <= credit_r + CREDIT_W'(i_lvl_credit) - CREDIT_W'(issue) - CREDIT_W'(app_bcmd_take);
    end
  end

  // SEQUENCES, SUBSCRIPTIONS AND BOOK-COMMAND FIFOS
  seq_t                        expected_r      [NUM_FEEDS];
  logic        [NUM_FEEDS-1:0] has_baseline_r;
  book_vec_t                   sub_bound_r;
  feed_t                       sub_feed_r      [NUM_BOOKS];
  logic        [  INSTR_W-1:0] sub_instr_r     [NUM_BOOKS];

  bcmd_entry_t                 bcmd_head       [NUM_FEEDS];
  logic        [NUM_FEEDS-1:0] bcmd_full;
  logic        [NUM_FEEDS-1:0] bcmd_push;
  logic        [NUM_FEEDS-1:0] bcmd_pop;
  bcmd_entry_t                 bcmd_entry;
  seq_t                        last_named_seq_r[NUM_FEEDS];
  logic        [NUM_FEEDS-1:0] has_named_r;

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_bcmd_fifo
    logic [BCMD_COUNT_W-1:0] count_unused;
    qlb_fifo #(
        .WIDTH($bits(bcmd_entry_t)),
        .DEPTH(BCMD_FIFO_DEPTH)
    ) u_bcmd_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (bcmd_push[f]),
        .i_data (bcmd_entry),
        .i_pop  (bcmd_pop[f]),
        .o_data (bcmd_head[f]),
        .o_empty(bcmd_empty[f]),
        .o_full (bcmd_full[f]),
        .o_count(count_unused)
    );
  end

  // Sequence order of a named push
  // The 64-bit compare is registered for every feed ahead of the push. The
  // staged sequence and the last named one never change in the cycle before a
  // push, because the register file takes one write at a time.
  logic [NUM_FEEDS-1:0] named_order_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      named_order_bad_r <= '0;
    end else begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        named_order_bad_r[f] <= has_named_r[f] && (i_bcmd.seq <= last_named_seq_r[f]);
      end
    end
  end

  // Push refusal
  always_comb begin
    o_bcmd_accept = i_bcmd_valid && !bcmd_full[i_bcmd.feed]
                 && (i_bcmd.immediate || !named_order_bad_r[i_bcmd.feed]);
    bcmd_entry.push_stamp = push_count_r[i_bcmd.feed];
    bcmd_entry.cmd = i_bcmd;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      bcmd_push[f] = o_bcmd_accept && (i_bcmd.feed == feed_t'(f));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_named_r <= '0;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        push_count_r[f] <= '0;
        last_named_seq_r[f] <= '0;
      end
    end else if (o_bcmd_accept) begin
      push_count_r[i_bcmd.feed] <= push_count_r[i_bcmd.feed] + 1'b1;
      if (!i_bcmd.immediate) begin
        has_named_r[i_bcmd.feed] <= 1'b1;
        last_named_seq_r[i_bcmd.feed] <= i_bcmd.seq;
      end
    end
  end

  assign o_bcmd_empty = bcmd_empty;
  assign o_bound      = sub_bound_r;

  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      o_book_feed[b] = sub_feed_r[b];
    end
  end

  // COMPARE STAGE
  feed_t                     cmp_feed;
  seq_t                      cmp_seq;
  logic        [INSTR_W-1:0] cmp_instr;
  logic                      cmp_resync;
  seq_t                      cmp_head_seq;
  logic                      cmp_head_immediate;
  logic        [INSTR_W-1:0] cmp_head_instr;
  book_t                     cmp_head_book;
  push_stamp_t               cmp_push_diff;
  book_vec_t                 cmp_feed_books;
  book_vec_t                 cmp_match;
  book_vec_t                 cmp_head_pair;

  assign cmp_feed           = cand_r.feed;
  assign cmp_seq            = cand_r.user[EV_SEQ_LSB+:SEQ_W];
  assign cmp_instr          = cand_r.user[EV_INSTR_LSB+:INSTR_W];
  assign cmp_resync         = cand_r.resync[cmp_feed];
  assign cmp_head_seq       = bcmd_head[cmp_feed].cmd.seq;
  assign cmp_head_immediate = bcmd_head[cmp_feed].cmd.immediate;
  assign cmp_head_instr     = bcmd_head[cmp_feed].cmd.instr;
  assign cmp_head_book      = bcmd_head[cmp_feed].cmd.book;
  // Negative when the head was pushed after the beat
  assign cmp_push_diff      = cand_r.push_stamp[cmp_feed] - bcmd_head[cmp_feed].push_stamp - 1'b1;

  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      cmp_feed_books[b] = sub_bound_r[b] && (sub_feed_r[b] == cmp_feed);
      cmp_match[b] = cmp_feed_books[b] && (sub_instr_r[b] == cmp_instr);
      cmp_head_pair[b] = cmp_feed_books[b] && (sub_instr_r[b] == cmp_head_instr);
    end
  end

  // Compare results
  logic                      app_valid_r;
  feed_t                     app_feed_r;
  logic      [EV_USER_W-1:0] app_user_r;
  logic      [EV_DATA_W-1:0] app_data_r;
  logic                      app_baseline_r;  // sets the feed's baseline
  logic                      app_seq_equal_r;  // sequence equals the expected one
  logic                      app_seq_above_r;  // sequence above the expected one
  book_vec_t                 app_match_r;  // book bound to (feed, instrument)
  book_vec_t                 app_feed_books_r;  // books bound to the feed
  logic                      app_head_due_r;  // head present, pushed before the beat, due
  logic                      app_head_instr_equal_r;  // head instrument equals the event's
  logic                      app_head_bound_r;  // an add would be refused with BOUND
  logic                      app_head_feed_ok_r;  // head's book bound to the feed

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_valid_r <= 1'b0;
    end else begin
      app_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      app_feed_r <= cmp_feed;
      app_user_r <= cand_r.user;
      app_data_r <= cand_r.data;
      app_baseline_r <= !has_baseline_r[cmp_feed] || cmp_resync;
      app_seq_equal_r <= (cmp_seq == expected_r[cmp_feed]);
      app_seq_above_r <= (cmp_seq > expected_r[cmp_feed]);
      app_match_r <= cmp_match;
      app_feed_books_r <= cmp_feed_books;
      app_head_due_r <= !bcmd_empty[cmp_feed] && !cmp_push_diff[PUSH_STAMP_W-1]
          && (cmp_head_immediate || (cmp_seq >= cmp_head_seq));
      app_head_instr_equal_r <= (cmp_head_instr == cmp_instr);
      app_head_bound_r <= sub_bound_r[cmp_head_book] || (|cmp_head_pair);
      app_head_feed_ok_r <= sub_bound_r[cmp_head_book] && (sub_feed_r[cmp_head_book] == cmp_feed);
    end
  end

  // APPLY STAGE
  feed_t                          app_feed;
  logic                           app_seq_ok;
  logic                           app_gap;
  logic        [   EV_TYPE_W-1:0] app_type;
  logic                           app_type_ok;
  bcmd_kind_e                     app_head_kind;
  book_t                          app_head_book;
  logic        [     INSTR_W-1:0] app_head_instr;
  logic        [PRICE_W-1:LEAF_W] app_head_base_high;
  logic        [     SHIFT_W-1:0] app_head_shift;
  tag_t                           app_head_tag;
  cmd_status_e                    app_status;
  logic                           app_bcmd_ok;
  logic                           app_bcmd_add;
  logic                           app_bcmd_remove;
  book_vec_t                      app_match;
  book_vec_t                      app_feed_books;
  logic                           app_subscribed;
  book_t                          app_book;
  logic                           app_book_apply;
  cnt_evt_t                       app_count_first;
  cnt_evt_t                       app_count_second;
  price_t                         app_head_base;

  assign app_feed           = app_feed_r;
  assign app_seq_ok         = app_baseline_r || app_seq_equal_r || app_seq_above_r;
  assign app_gap            = !app_baseline_r && app_seq_above_r;
  assign app_type           = app_user_r[EV_TYPE_LSB+:EV_TYPE_W];
  assign app_type_ok        = (app_type <= EV_TYPE_W'(EV_CLEAR));
  // Only this stage pops and a push leaves a non-empty head alone, so the head
  // is still the one the compare stage saw.
  assign app_head_kind      = bcmd_head[app_feed].cmd.kind;
  assign app_head_book      = bcmd_head[app_feed].cmd.book;
  assign app_head_instr     = bcmd_head[app_feed].cmd.instr;
  assign app_head_base_high = bcmd_head[app_feed].cmd.base[PRICE_W-1:LEAF_W];
  assign app_head_shift     = bcmd_head[app_feed].cmd.shift;
  assign app_head_tag       = bcmd_head[app_feed].cmd.tag;
  assign app_bcmd_take      = app_valid_r && app_head_due_r && app_seq_ok;

  always_comb begin
    unique case (app_head_kind)
      BCMD_ADD_INSTR: app_status = app_head_bound_r ? CMD_ST_BOUND : CMD_ST_OK;
      BCMD_REMOVE_INSTR, BCMD_SLIDE, BCMD_STALE_CLEAR: begin
        app_status = app_head_feed_ok_r ? CMD_ST_OK : CMD_ST_UNBOUND;
      end
    endcase
    app_bcmd_ok = (app_status == CMD_ST_OK);
    app_bcmd_add = app_bcmd_take && app_bcmd_ok && (app_head_kind == BCMD_ADD_INSTR);
    app_bcmd_remove = app_bcmd_take && app_bcmd_ok && (app_head_kind == BCMD_REMOVE_INSTR);
  end

  // Subscription after the command
  always_comb begin
    app_match = app_match_r;
    app_feed_books = app_feed_books_r;
    if (app_bcmd_add) begin
      app_feed_books[app_head_book] = 1'b1;
      app_match[app_head_book] = app_head_instr_equal_r;
    end
    if (app_bcmd_remove) begin
      app_feed_books[app_head_book] = 1'b0;
      app_match[app_head_book] = 1'b0;
    end
    app_subscribed = |app_match;
    app_book = '0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (app_match[b]) begin
        app_book = book_t'(b);
      end
    end
    app_book_apply = app_seq_ok && app_type_ok && app_subscribed;
  end

  // A gap and an unbound or bad-type drop give two counts in one slot. The
  // second leaves in the idle cycle of the slot.
  always_comb begin
    app_count_first  = '0;
    app_count_second = '0;
    if (!app_seq_ok) begin
      app_count_first = '{valid: 1'b1, code: CNT_OLD, index: 4'(app_feed)};
    end else begin
      if (!app_type_ok) begin
        app_count_second = '{valid: 1'b1, code: CNT_BAD_TYPE, index: 4'(app_feed)};
      end else if (!app_subscribed) begin
        app_count_second = '{valid: 1'b1, code: CNT_UNSUB, index: 4'(app_feed)};
      end
      if (app_gap) begin
        app_count_first = '{valid: 1'b1, code: CNT_GAP, index: 4'(app_feed)};
      end else begin
        app_count_first  = app_count_second;
        app_count_second = '0;
      end
    end
  end

  assign app_head_base = {app_head_base_high, LEAF_W'(0)};

  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      bcmd_pop[f] = app_bcmd_take && (app_feed == feed_t'(f));
    end
  end

  cnt_evt_t count_second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_baseline_r <= '0;
      sub_bound_r <= '0;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        expected_r[f] <= '0;
      end
      for (int b = 0; b < NUM_BOOKS; b++) begin
        sub_feed_r[b]  <= '0;
        sub_instr_r[b] <= '0;
      end
    end else if (app_valid_r) begin
      has_baseline_r[app_feed] <= 1'b1;
      if (app_seq_ok) begin
        expected_r[app_feed] <= app_user_r[EV_SEQ_LSB+:SEQ_W] + 1'b1;
      end
      if (app_bcmd_add) begin
        sub_bound_r[app_head_book] <= 1'b1;
        sub_feed_r[app_head_book]  <= app_feed;
        sub_instr_r[app_head_book] <= app_head_instr;
      end
      if (app_bcmd_remove) begin
        sub_bound_r[app_head_book] <= 1'b0;
      end
    end
  end

  // SLOT
  // The slot leaves the apply logic unregistered and the order table registers
  // it on entry, so the issue register at the port adds no cycle. Valid and the
  // order ID come straight from flops, because the order table addresses its
  // RAM with them in this cycle.
  always_comb begin
    o_slot             = '0;
    o_slot.valid       = app_valid_r;
    o_slot.feed        = app_feed;
    o_slot.seq         = app_user_r[EV_SEQ_LSB+:SEQ_W];
    o_slot.seq_ok      = app_valid_r && app_seq_ok;
    o_slot.apply       = app_valid_r && app_book_apply;
    o_slot.book        = app_book;
    o_slot.ev_type     = ev_type_e'(app_type);
    o_slot.order_id    = app_data_r[EV_ID_LSB+:ORDER_ID_W];
    o_slot.side        = side_e'(app_user_r[EV_SIDE_BIT]);
    o_slot.price       = app_data_r[EV_PRICE_LSB+:PRICE_W];
    o_slot.qty         = app_data_r[EV_QTY_LSB+:QTY_W];
    o_slot.stale_set   = (app_valid_r && app_gap) ? app_feed_books : '0;
    o_slot.bcmd.valid  = app_bcmd_take;
    o_slot.bcmd.ok     = app_bcmd_take && app_bcmd_ok;
    o_slot.bcmd.status = app_status;
    o_slot.bcmd.kind   = app_head_kind;
    o_slot.bcmd.book   = app_head_book;
    o_slot.bcmd.base   = app_head_base;
    o_slot.bcmd.shift  = app_head_shift;
    o_slot.bcmd.tag    = app_head_tag;
  end

  // COMMAND REPORTS AND COUNTS
  // The ladder reports a slide that passes here, once it has decided it.
  logic app_bcmd_report;

  assign app_bcmd_report = app_bcmd_take && !(app_bcmd_ok && (app_head_kind == BCMD_SLIDE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bcmd_done    <= '0;
      o_cnt_feed     <= '0;
      o_cnt_cmd      <= '0;
      count_second_r <= '0;
    end else begin
      o_bcmd_done.valid  <= app_bcmd_report;
      o_bcmd_done.tag    <= app_head_tag;
      o_bcmd_done.status <= app_status;
      o_cnt_cmd.valid    <= app_bcmd_take && !app_bcmd_ok;
      o_cnt_cmd.code     <= CNT_CMD_REJ;
      o_cnt_cmd.index    <= 4'(app_head_book);
      if (app_valid_r) begin
        o_cnt_feed     <= app_count_first;
        count_second_r <= app_count_second;
      end else begin
        o_cnt_feed     <= count_second_r;
        count_second_r <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot.valid |=> !o_slot.valid)
  else $error("qlb_ingress: slots in consecutive cycles");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(LVL_FIFO_DEPTH))
  else $error("qlb_ingress: more level credits than beats");
  a_push_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bcmd_valid |-> $stable(i_bcmd.seq))
  else $error("qlb_ingress: push sequence changed in the cycle before the push");
  a_push_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bcmd_accept |=> !i_bcmd_valid)
  else $error("qlb_ingress: pushes in consecutive cycles");
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) app_bcmd_take |-> !bcmd_empty[app_feed])
  else $error("qlb_ingress: book command taken from an empty FIFO");
  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_push |-> (fifo_count != FIFO_COUNT_W'(EV_FIFO_DEPTH)))
  else $error("qlb_ingress: beat accepted with the event FIFO full");
  a_fifo_behind_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_empty |-> cand_valid_r)
  else $error("qlb_ingress: beats wait in the FIFO with the issue register empty");
  a_hold_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_hold |=> !i_slot_hold)
  else $error("qlb_ingress: slot-hold pulses in consecutive cycles");
  a_hold_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_take |-> !issue ##1 !issue)
  else $error("qlb_ingress: slot issued while held");
`endif

endmodule
