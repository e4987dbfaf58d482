// Event input, sequence check, subscription filter and slot issue.
//
// Pipeline, with the FIFO empty and the gate free:
//   cycle t    beat accepted on the port; it passes the skid buffer and
//              bypasses the event FIFO into the gate, which issues it (stage C:
//              64-bit sequence compares, subscription and command matches)
//   cycle t+1  stage A: sequence verdict, book command, table update, counts
//   cycle t+2  o_slot.valid
// The gate issues at most one slot every 2 cycles, so stage C of a slot always
// sees the state written by stage A of the slot before it.
//
// The skid buffer registers o_ev_tready only: while it is empty the beat's
// data reaches stage C combinationally, so the port should come from flops.
//
// Book commands and CTRL.RESYNC act only on beats accepted on the port after
// them: every beat is stamped at the port with its feed's push count and a
// pending-resync flag, so events still in the FIFO at a host write keep the
// order of the stimulus.
module qlb_ingress
  import qlb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // EVENT STREAM
    input  logic                  i_ev_tvalid,
    output logic                  o_ev_tready,
    input  logic [EV_DATA_W-1:0]  i_ev_tdata,
    input  logic [EV_USER_W-1:0]  i_ev_tuser,
    input  logic [1:0]            i_ev_tid,
    // PIPELINE
    input  logic                  i_init_done,   // order table swept
    input  logic [1:0]            i_lvl_credit,  // level beat credits returned
    input  logic                  i_slot_hold,   // leave the next slot empty
    output slot_t                 o_slot,
    // HOST
    input  logic [NUM_FEEDS-1:0]  i_resync,
    input  logic                  i_bcmd_valid,
    input  bcmd_t                 i_bcmd,
    output logic                  o_bcmd_accept, // same cycle as i_bcmd_valid
    output logic [NUM_FEEDS-1:0]  o_bcmd_empty,
    output cmd_done_t             o_bcmd_done,
    output book_vec_t             o_bound,
    output feed_t [NUM_BOOKS-1:0] o_book_feed,
    output cnt_evt_t              o_cnt_feed,
    output cnt_evt_t              o_cnt_cmd
);

  localparam int CRED_W = $clog2(LVL_FIFO_DEPTH + 3);
  localparam int PSTAMP_W = 4;  // covers the at most 4 pushes either side
  localparam int EVQ_CNT_W = $clog2(EV_FIFO_DEPTH + 1);
  localparam int BQ_CNT_W = $clog2(BCMD_FIFO_DEPTH + 1);
  localparam int EV_TYPE_W = 3;

  typedef logic [PSTAMP_W-1:0] pstamp_t;

  typedef struct packed {
    pstamp_t              pstamp;  // book-command pushes of its feed before it
    logic                 resync;  // first beat of its feed after a RESYNC
    feed_t                feed;
    logic [EV_USER_W-1:0] user;
    logic [EV_DATA_W-1:0] data;
  } beat_t;

  typedef struct packed {
    pstamp_t pstamp;  // pushes of its feed before it
    bcmd_t   cmd;
  } bq_ent_t;

  // ---------------------------------------------------------------------------
  // PORT AND SKID BUFFER
  // ---------------------------------------------------------------------------
  logic                 init_r;
  logic                 skid_ready;
  logic                 skid_valid;
  logic                 down_ready;
  logic                 ev_acc;
  beat_t                in_beat;
  beat_t                skid_beat;
  logic [NUM_FEEDS-1:0] resync_pend_r;
  pstamp_t              push_cnt_r   [NUM_FEEDS];

  assign o_ev_tready = skid_ready && init_r;
  assign ev_acc      = i_ev_tvalid && o_ev_tready;

  always_comb begin
    in_beat.data   = i_ev_tdata;
    in_beat.user   = i_ev_tuser;
    in_beat.feed   = feed_t'(i_ev_tid);
    in_beat.resync = resync_pend_r[i_ev_tid] || i_resync[i_ev_tid];
    in_beat.pstamp = push_cnt_r[i_ev_tid];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r        <= 1'b0;
      resync_pend_r <= '0;
    end else begin
      init_r <= i_init_done;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (ev_acc && (i_ev_tid == 2'(f))) begin
          resync_pend_r[f] <= 1'b0;
        end else if (i_resync[f]) begin
          resync_pend_r[f] <= 1'b1;
        end
      end
    end
  end

  qlb_skid #(
      .WIDTH($bits(beat_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ev_tvalid && init_r),
      .o_ready(skid_ready),
      .i_data (in_beat),
      .o_valid(skid_valid),
      .i_ready(down_ready),
      .o_data (skid_beat)
  );

  // ---------------------------------------------------------------------------
  // EVENT FIFO AND ISSUE GATE
  // ---------------------------------------------------------------------------
  logic                 evq_push;
  logic                 evq_pop;
  logic                 evq_empty;
  logic                 evq_full;
  beat_t                evq_head;
  logic [EVQ_CNT_W-1:0] evq_count_unused;
  logic                 bypass;
  logic                 issue;
  logic                 issued_r;
  logic                 cand_valid;
  beat_t                cand;
  logic [CRED_W-1:0]    credit_r;
  logic                 cred_ok;
  logic                 a_take;
  logic [NUM_FEEDS-1:0] bq_empty;

  qlb_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(EV_FIFO_DEPTH)
  ) u_evq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (evq_push),
      .i_data (skid_beat),
      .i_pop  (evq_pop),
      .o_data (evq_head),
      .o_empty(evq_empty),
      .o_full (evq_full),
      .o_count(evq_count_unused)
  );

  assign cand_valid = !evq_empty || skid_valid;
  assign cand       = evq_empty ? skid_beat : evq_head;

  // A slot that may carry a book command needs a credit for the command beat
  always_comb begin
    if (!bq_empty[cand.feed]) begin
      cred_ok = (credit_r >= CRED_W'(2));
    end else begin
      cred_ok = (credit_r != '0);
    end
  end

  assign issue      = cand_valid && !issued_r && cred_ok && !i_slot_hold;
  assign evq_pop    = issue && !evq_empty;
  assign bypass     = issue && evq_empty;
  assign down_ready = evq_empty || !evq_full || evq_pop;
  assign evq_push   = skid_valid && down_ready && !bypass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= 1'b0;
      credit_r <= CRED_W'(LVL_FIFO_DEPTH);
    end else begin
      issued_r <= issue;
      credit_r <= credit_r + CRED_W'(i_lvl_credit) - CRED_W'(issue) - CRED_W'(a_take);
    end
  end

  // ---------------------------------------------------------------------------
  // STATE: SEQUENCES, SUBSCRIPTIONS, BOOK-COMMAND FIFOS
  // ---------------------------------------------------------------------------
  seq_t                 exp_r      [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] has_base_r;
  book_vec_t            ent_bound_r;
  feed_t                ent_feed_r [NUM_BOOKS];
  logic [INSTR_W-1:0]   ent_instr_r[NUM_BOOKS];

  bq_ent_t              bq_head    [NUM_FEEDS];
  logic [NUM_FEEDS-1:0] bq_full;
  logic [NUM_FEEDS-1:0] bq_push;
  logic [NUM_FEEDS-1:0] bq_pop;
  bq_ent_t              bq_in;
  seq_t                 last_named_r[NUM_FEEDS];
  logic [NUM_FEEDS-1:0] has_named_r;

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_bq
    logic [BQ_CNT_W-1:0] count_unused;
    qlb_fifo #(
        .WIDTH($bits(bq_ent_t)),
        .DEPTH(BCMD_FIFO_DEPTH)
    ) u_bq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (bq_push[f]),
        .i_data (bq_in),
        .i_pop  (bq_pop[f]),
        .o_data (bq_head[f]),
        .o_empty(bq_empty[f]),
        .o_full (bq_full[f]),
        .o_count(count_unused)
    );
  end

  // Push: refused when the FIFO is full or a named sequence is not above the
  // last named one of the feed
  always_comb begin
    o_bcmd_accept = i_bcmd_valid && !bq_full[i_bcmd.feed];
    if (!i_bcmd.immediate && has_named_r[i_bcmd.feed]
        && (i_bcmd.seq <= last_named_r[i_bcmd.feed])) begin
      o_bcmd_accept = 1'b0;
    end
    bq_in.pstamp = push_cnt_r[i_bcmd.feed];
    bq_in.cmd    = i_bcmd;
    for (int f = 0; f < NUM_FEEDS; f++) begin
      bq_push[f] = o_bcmd_accept && (i_bcmd.feed == feed_t'(f));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_named_r <= '0;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        push_cnt_r[f]   <= '0;
        last_named_r[f] <= '0;
      end
    end else if (o_bcmd_accept) begin
      push_cnt_r[i_bcmd.feed] <= push_cnt_r[i_bcmd.feed] + 1'b1;
      if (!i_bcmd.immediate) begin
        has_named_r[i_bcmd.feed]  <= 1'b1;
        last_named_r[i_bcmd.feed] <= i_bcmd.seq;
      end
    end
  end

  assign o_bcmd_empty = bq_empty;
  assign o_bound      = ent_bound_r;
  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      o_book_feed[b] = ent_feed_r[b];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE C: COMPARES
  // ---------------------------------------------------------------------------
  feed_t              c_feed;
  seq_t               c_seq;
  logic [INSTR_W-1:0] c_instr;
  seq_t               c_hseq;
  logic               c_himm;
  logic [INSTR_W-1:0] c_hinstr;
  book_t              c_hbook;
  pstamp_t            c_pdiff;
  book_vec_t          c_feedv;
  book_vec_t          c_match;
  book_vec_t          c_hpairv;

  assign c_feed   = cand.feed;
  assign c_seq    = cand.user[EV_SEQ_LSB+:SEQ_W];
  assign c_instr  = cand.user[EV_INSTR_LSB+:INSTR_W];
  assign c_hseq   = bq_head[c_feed].cmd.seq;
  assign c_himm   = bq_head[c_feed].cmd.immediate;
  assign c_hinstr = bq_head[c_feed].cmd.instr;
  assign c_hbook  = bq_head[c_feed].cmd.book;
  // Negative when the head was pushed after the beat was accepted
  assign c_pdiff  = cand.pstamp - bq_head[c_feed].pstamp - 1'b1;

  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      c_feedv[b]  = ent_bound_r[b] && (ent_feed_r[b] == c_feed);
      c_match[b]  = c_feedv[b] && (ent_instr_r[b] == c_instr);
      c_hpairv[b] = c_feedv[b] && (ent_instr_r[b] == c_hinstr);
    end
  end

  // Stage C results, registered: the 64-bit compares end here
  logic                 a_valid_r;
  feed_t                a_feed_r;
  logic [EV_USER_W-1:0] a_user_r;
  logic [EV_DATA_W-1:0] a_data_r;
  logic                 a_base_r;       // sets the feed's baseline
  logic                 a_eq_r;         // sequence equals the expected one
  logic                 a_gt_r;         // sequence above the expected one
  book_vec_t            a_match_r;      // book bound to (feed, instrument)
  book_vec_t            a_feedv_r;      // books bound to the feed
  logic                 a_hdue_r;       // head present, pushed before the beat, due
  logic                 a_hinstr_eq_r;  // head instrument equals the event's
  logic                 a_hbound_r;     // an add would be refused with BOUND
  logic                 a_hfeed_ok_r;   // head's book bound to the feed

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      a_feed_r      <= cand.feed;
      a_user_r      <= cand.user;
      a_data_r      <= cand.data;
      a_base_r      <= !has_base_r[c_feed] || cand.resync;
      a_eq_r        <= (c_seq == exp_r[c_feed]);
      a_gt_r        <= (c_seq > exp_r[c_feed]);
      a_match_r     <= c_match;
      a_feedv_r     <= c_feedv;
      a_hdue_r      <= !bq_empty[c_feed] && !c_pdiff[PSTAMP_W-1]
                       && (c_himm || (c_seq >= c_hseq));
      a_hinstr_eq_r <= (c_hinstr == c_instr);
      a_hbound_r    <= ent_bound_r[c_hbook] || (|c_hpairv);
      a_hfeed_ok_r  <= ent_bound_r[c_hbook] && (ent_feed_r[c_hbook] == c_feed);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE A: VERDICT, COMMAND, TABLE UPDATE
  // ---------------------------------------------------------------------------
  feed_t                a_feed;
  logic                 a_seq_ok;
  logic                 a_gap;
  logic [EV_TYPE_W-1:0] a_type;
  logic                 a_good_type;
  bcmd_kind_e           a_hkind;
  book_t                a_hbook;
  logic [INSTR_W-1:0]   a_hinstr;
  logic [PRICE_W-1:LEAF_W] a_hbase_hi;
  logic [SHIFT_W-1:0]   a_hshift;
  tag_t                 a_htag;
  cmd_status_e          a_status;
  logic                 a_ok;
  logic                 a_add;
  logic                 a_rem;
  book_vec_t            a_match;
  book_vec_t            a_feedv;
  logic                 a_bound;
  book_t                a_book;
  logic                 a_apply;
  cnt_evt_t             a_cnt1;
  cnt_evt_t             a_cnt2;
  price_t               a_base_masked;

  assign a_feed      = a_feed_r;
  assign a_seq_ok    = a_base_r || a_eq_r || a_gt_r;
  assign a_gap       = !a_base_r && a_gt_r;
  assign a_type      = a_user_r[EV_TYPE_LSB+:EV_TYPE_W];
  assign a_good_type = (a_type <= EV_TYPE_W'(EV_CLEAR));
  // The head is the one seen in stage C: only stage A pops, and a push does
  // not change a non-empty FIFO's head
  assign a_hkind     = bq_head[a_feed].cmd.kind;
  assign a_hbook     = bq_head[a_feed].cmd.book;
  assign a_hinstr    = bq_head[a_feed].cmd.instr;
  assign a_hbase_hi  = bq_head[a_feed].cmd.base[PRICE_W-1:LEAF_W];
  assign a_hshift    = bq_head[a_feed].cmd.shift;
  assign a_htag      = bq_head[a_feed].cmd.tag;
  assign a_take      = a_valid_r && a_hdue_r && a_seq_ok;

  always_comb begin
    unique case (a_hkind)
      BCMD_ADD_INSTR:    a_status = a_hbound_r ? CMD_ST_BOUND : CMD_ST_OK;
      BCMD_REMOVE_INSTR: a_status = a_hfeed_ok_r ? CMD_ST_OK : CMD_ST_UNBOUND;
      BCMD_SLIDE:        a_status = CMD_ST_SLIDE_ARG;  // slides are not built yet
      BCMD_STALE_CLEAR:  a_status = a_hfeed_ok_r ? CMD_ST_OK : CMD_ST_UNBOUND;
    endcase
    a_ok  = (a_status == CMD_ST_OK);
    a_add = a_take && a_ok && (a_hkind == BCMD_ADD_INSTR);
    a_rem = a_take && a_ok && (a_hkind == BCMD_REMOVE_INSTR);
  end

  // Subscription after the slot's command
  always_comb begin
    a_match = a_match_r;
    a_feedv = a_feedv_r;
    if (a_add) begin
      a_feedv[a_hbook] = 1'b1;
      a_match[a_hbook] = a_hinstr_eq_r;
    end
    if (a_rem) begin
      a_feedv[a_hbook] = 1'b0;
      a_match[a_hbook] = 1'b0;
    end
    a_bound = |a_match;
    a_book  = '0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (a_match[b]) begin
        a_book = book_t'(b);
      end
    end
    a_apply = a_seq_ok && a_good_type && a_bound;
  end

  // Feed counts: the first in the cycle after stage A, a second (gap and then
  // bad type or unbound) the cycle after
  always_comb begin
    a_cnt1 = '0;
    a_cnt2 = '0;
    if (!a_seq_ok) begin
      a_cnt1 = '{valid: 1'b1, code: CNT_OLD, index: 4'(a_feed)};
    end else begin
      if (!a_good_type) begin
        a_cnt2 = '{valid: 1'b1, code: CNT_BAD_TYPE, index: 4'(a_feed)};
      end else if (!a_bound) begin
        a_cnt2 = '{valid: 1'b1, code: CNT_UNSUB, index: 4'(a_feed)};
      end
      if (a_gap) begin
        a_cnt1 = '{valid: 1'b1, code: CNT_GAP, index: 4'(a_feed)};
      end else begin
        a_cnt1 = a_cnt2;
        a_cnt2 = '0;
      end
    end
  end

  assign a_base_masked = {a_hbase_hi, LEAF_W'(0)};

  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      bq_pop[f] = a_take && (a_feed == feed_t'(f));
    end
  end

  cnt_evt_t cnt2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_base_r  <= '0;
      ent_bound_r <= '0;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        exp_r[f] <= '0;
      end
      for (int b = 0; b < NUM_BOOKS; b++) begin
        ent_feed_r[b]  <= '0;
        ent_instr_r[b] <= '0;
      end
    end else if (a_valid_r) begin
      has_base_r[a_feed] <= 1'b1;
      if (a_seq_ok) begin
        exp_r[a_feed] <= a_user_r[EV_SEQ_LSB+:SEQ_W] + 1'b1;
      end
      if (a_add) begin
        ent_bound_r[a_hbook] <= 1'b1;
        ent_feed_r[a_hbook]  <= a_feed;
        ent_instr_r[a_hbook] <= a_hinstr;
      end
      if (a_rem) begin
        ent_bound_r[a_hbook] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_slot      <= '0;
      o_bcmd_done <= '0;
      o_cnt_feed  <= '0;
      o_cnt_cmd   <= '0;
      cnt2_r      <= '0;
    end else begin
      o_slot.valid      <= a_valid_r;
      o_slot.bcmd.valid <= a_take;
      if (a_valid_r) begin
        o_slot.feed      <= a_feed;
        o_slot.seq       <= a_user_r[EV_SEQ_LSB+:SEQ_W];
        o_slot.seq_ok    <= a_seq_ok;
        o_slot.apply     <= a_apply;
        o_slot.book      <= a_book;
        o_slot.ev_type   <= ev_type_e'(a_type);
        o_slot.order_id  <= a_data_r[EV_ID_LSB+:ORDER_ID_W];
        o_slot.side      <= side_e'(a_user_r[EV_SIDE_BIT]);
        o_slot.price     <= a_data_r[EV_PRICE_LSB+:PRICE_W];
        o_slot.qty       <= a_data_r[EV_QTY_LSB+:QTY_W];
        o_slot.stale_set <= a_gap ? a_feedv : '0;
        o_slot.bcmd.ok     <= a_take && a_ok;
        o_slot.bcmd.status <= a_status;
        o_slot.bcmd.kind   <= a_hkind;
        o_slot.bcmd.book   <= a_hbook;
        o_slot.bcmd.base   <= a_base_masked;
        o_slot.bcmd.shift  <= a_hshift;
        o_slot.bcmd.tag    <= a_htag;
      end
      o_bcmd_done.valid  <= a_take;
      o_bcmd_done.tag    <= a_htag;
      o_bcmd_done.status <= a_status;
      o_cnt_cmd.valid    <= a_take && !a_ok;
      o_cnt_cmd.code     <= CNT_CMD_REJ;
      o_cnt_cmd.index    <= 4'(a_hbook);
      if (a_valid_r) begin
        o_cnt_feed <= a_cnt1;
        cnt2_r     <= a_cnt2;
      end else begin
        o_cnt_feed <= cnt2_r;
        cnt2_r     <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot.valid |=> !o_slot.valid)
  else $error("qlb_ingress: slots in consecutive cycles");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   credit_r <= CRED_W'(LVL_FIFO_DEPTH))
  else $error("qlb_ingress: more level credits than beats");
`endif

endmodule
