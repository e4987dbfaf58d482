// Every accepted event beat commits once, as the ladder operations its order implies.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_commit
  import qlb_pkg::*;
#(
    parameter int LATENCY = 4,  // slot into the order table to its slot meta
    parameter int CREDIT_W = $clog2(LVL_FIFO_DEPTH + 3)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    // EVENT PORT
    input logic                       i_ev_tvalid,
    input logic                       i_ev_tready,
    input logic       [EV_DATA_W-1:0] i_ev_tdata,
    input logic       [EV_USER_W-1:0] i_ev_tuser,
    input logic       [          1:0] i_ev_tid,
    // INGRESS
    input logic       [          1:0] i_lvl_credit,
    input logic       [ CREDIT_W-1:0] i_credit,      // credits ingress holds
    input slot_t                      i_slot,
    // ORDER TABLE
    input slot_meta_t                 i_meta,
    input lop_t                       i_lop,
    input cnt_evt_t                   i_cnt,
    input logic                       i_walk_active
);

  localparam int INDEX_W = 5;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [QTY_W:0] qty_delta_t;

  // CHECKED EVENT AND ORDER
  index_t    check_index;
  book_t     check_book;
  order_id_t check_id;

`ifdef FORMAL
  // Unreset flops that hold their value start from any state, which makes
  // them the symbolic constants of the proof.
  index_t    any_index_r;
  book_t     any_book_r;
  order_id_t any_id_r;

  always_ff @(posedge i_clk) begin
    any_index_r <= any_index_r;
    any_book_r  <= any_book_r;
    any_id_r    <= any_id_r;
  end

  assign check_index = any_index_r;
  assign check_book  = any_book_r;
  assign check_id    = any_id_r;
`endif

  // BEAT AND SLOT COUNTS
  // Counts saturate, so the checked event must be among the first 31.
  logic   beat;
  index_t beat_count_r;
  index_t slot_count_r;

  assign beat = i_ev_tvalid && i_ev_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
      slot_count_r <= '0;
    end else begin
      if (beat && (beat_count_r != '1)) begin
        beat_count_r <= beat_count_r + 1'b1;
      end
      if (i_slot.valid && (slot_count_r != '1)) begin
        slot_count_r <= slot_count_r + 1'b1;
      end
    end
  end

  // CHECKED BEAT
  // Formal keeps the N-th beat. Simulation keeps every beat not yet issued
  // and compares each slot with the oldest.
  typedef struct packed {
    feed_t     feed;
    seq_t      seq;
    ev_type_e  ev_type;
    side_e     side;
    order_id_t order_id;
    price_t    price;
    qty_t      qty;
  } beat_rec_t;

  beat_rec_t port_rec;
  logic      beat_seen_r;
  beat_rec_t beat_rec_r;
  logic      slot_checked;
  logic      slot_match;

  always_comb begin
    port_rec.feed     = feed_t'(i_ev_tid);
    port_rec.seq      = i_ev_tuser[EV_SEQ_LSB+:SEQ_W];
    port_rec.ev_type  = ev_type_e'(i_ev_tuser[EV_TYPE_LSB+:3]);
    port_rec.side     = side_e'(i_ev_tuser[EV_SIDE_BIT]);
    port_rec.order_id = i_ev_tdata[EV_ID_LSB+:ORDER_ID_W];
    port_rec.price    = i_ev_tdata[EV_PRICE_LSB+:PRICE_W];
    port_rec.qty      = i_ev_tdata[EV_QTY_LSB+:QTY_W];
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_seen_r <= 1'b0;
    end else if (beat && (beat_count_r == check_index)) begin
      beat_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && (beat_count_r == check_index)) begin
      beat_rec_r <= port_rec;
    end
  end

  assign slot_checked = i_slot.valid && (slot_count_r == check_index) && (check_index != '1);
`else
  beat_rec_t beats_q[$];

  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_q.delete();
    end else begin
      if (i_slot.valid && (beats_q.size() != 0)) begin
        void'(beats_q.pop_front());
      end
      if (beat) begin
        beats_q.push_back(port_rec);
      end
    end
    beat_seen_r <= (beats_q.size() != 0);
    beat_rec_r  <= (beats_q.size() != 0) ? beats_q[0] : '0;
  end
  /* verilator lint_on BLKSEQ */

  assign slot_checked = i_slot.valid;
`endif

  assign slot_match = beat_seen_r && (i_slot.feed == beat_rec_r.feed)
      && (i_slot.seq == beat_rec_r.seq) && (i_slot.ev_type == beat_rec_r.ev_type)
      && (i_slot.side == beat_rec_r.side) && (i_slot.order_id == beat_rec_r.order_id)
      && (i_slot.price == beat_rec_r.price) && (i_slot.qty == beat_rec_r.qty);

  // SLOTS IN THE ORDER TABLE
  // Only what the meta and the checked order need is carried.
  typedef struct packed {
    logic      valid;
    feed_t     feed;
    seq_t      seq;
    logic      seq_ok;
    logic      apply;
    book_t     book;
    ev_type_e  ev_type;
    order_id_t order_id;
    logic      drop;       // the slot's command empties drop_book
    book_t     drop_book;
    side_e     side;
    price_t    price;
    qty_t      qty;
  } slot_rec_t;

  slot_rec_t               slot_rec;
  slot_rec_t [LATENCY-1:0] slot_rec_r;
  slot_rec_t               out_rec;

  always_comb begin
    slot_rec = '0;
    slot_rec.valid = i_slot.valid;
    slot_rec.feed = i_slot.feed;
    slot_rec.seq = i_slot.seq;
    slot_rec.seq_ok = i_slot.seq_ok;
    slot_rec.apply = i_slot.apply;
    slot_rec.book = i_slot.book;
    slot_rec.ev_type = i_slot.ev_type;
    slot_rec.order_id = i_slot.order_id;
    slot_rec.drop      = i_slot.bcmd.valid && i_slot.bcmd.ok
        && ((i_slot.bcmd.kind == BCMD_ADD_INSTR) || (i_slot.bcmd.kind == BCMD_REMOVE_INSTR));
    slot_rec.drop_book = i_slot.bcmd.book;
    slot_rec.side = i_slot.side;
    slot_rec.price = i_slot.price;
    slot_rec.qty = i_slot.qty;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_rec_r <= '0;
    end else begin
      slot_rec_r <= {slot_rec_r[LATENCY-2:0], slot_rec};
    end
  end

  assign out_rec = slot_rec_r[LATENCY-1];

`ifndef FORMAL
  // Simulation checks the order of every slot as it leaves
  assign check_index = '0;
  assign check_book  = out_rec.book;
  assign check_id    = out_rec.order_id;
`endif

  logic meta_match;

  assign meta_match = (i_meta.valid == out_rec.valid) && (!i_meta.valid
      || ((i_meta.feed == out_rec.feed) && (i_meta.seq == out_rec.seq)
      && (i_meta.seq_ok == out_rec.seq_ok) && (i_meta.beat == out_rec.apply)
      && (!out_rec.apply || ((i_meta.book == out_rec.book)
      && (i_meta.clear == (out_rec.ev_type == EV_CLEAR))))));

  // CHECKED ORDER
  // The order as a table that completes each event before the next would
  // hold it, updated in the cycle each slot leaves the order table. An add
  // refused as FULL is taken from the table's count, because whether the table
  // has room depends on every other order.
  logic      live_r;
  side_e     side_r;
  price_t    price_r;
  qty_t      qty_r;

  logic      live_before;
  logic      own_event;
  logic      own_clear;
  logic      table_full;
  logic      live_nxt;
  side_e     side_nxt;
  price_t    price_nxt;
  qty_t      qty_nxt;

  lop_t      expect_first;
  lop_t      expect_second;
  logic      expect_err;
  cnt_code_e expect_code;
  logic      full_allowed;

  function automatic lop_t level_op(book_t book, side_e side, price_t price, qty_delta_t qty_delta,
                                    logic signed [1:0] count_delta);
    lop_t op;
    op             = '0;
    op.valid       = 1'b1;
    op.book        = book;
    op.side        = side;
    op.price       = price;
    op.qty_delta   = qty_delta;
    op.count_delta = count_delta;
    return op;
  endfunction

  assign live_before = live_r && !(out_rec.valid && out_rec.drop
      && (out_rec.drop_book == check_book));
  assign own_event   = out_rec.valid && out_rec.apply && (out_rec.book == check_book)
      && (out_rec.order_id == check_id);
  assign own_clear   = out_rec.valid && out_rec.apply && (out_rec.book == check_book)
      && (out_rec.ev_type == EV_CLEAR);
  assign table_full = i_cnt.valid && (i_cnt.code == CNT_FULL);

  always_comb begin
    qty_delta_t old_qty;
    qty_delta_t new_qty;
    old_qty       = qty_delta_t'({1'b0, qty_r});
    new_qty       = qty_delta_t'({1'b0, out_rec.qty});
    live_nxt      = live_before && !own_clear;
    side_nxt      = side_r;
    price_nxt     = price_r;
    qty_nxt       = qty_r;
    expect_first  = '0;
    expect_second = '0;
    expect_err    = 1'b0;
    expect_code   = CNT_UNKNOWN;
    full_allowed  = 1'b0;

    if (own_event) begin
      case (out_rec.ev_type)
        EV_ADD: begin
          if (live_before) begin
            expect_err  = 1'b1;
            expect_code = CNT_DUP_ADD;
          end else if (out_rec.qty == '0) begin
            expect_err  = 1'b1;
            expect_code = CNT_QTY;
          end else begin
            full_allowed = 1'b1;
            if (!table_full) begin
              expect_first = level_op(check_book, out_rec.side, out_rec.price, new_qty, 2'sd1);
              live_nxt     = 1'b1;
              side_nxt     = out_rec.side;
              price_nxt    = out_rec.price;
              qty_nxt      = out_rec.qty;
            end
          end
        end
        EV_MODIFY: begin
          if (!live_before) begin
            expect_err = 1'b1;
          end else if (out_rec.qty == '0) begin
            expect_err  = 1'b1;
            expect_code = CNT_QTY;
          end else begin
            if (out_rec.price == price_r) begin
              expect_first = level_op(check_book, side_r, price_r, new_qty - old_qty, 2'sd0);
            end else begin
              expect_first  = level_op(check_book, side_r, price_r, -old_qty, -2'sd1);
              expect_second = level_op(check_book, side_r, out_rec.price, new_qty, 2'sd1);
            end
            price_nxt = out_rec.price;
            qty_nxt   = out_rec.qty;
          end
        end
        EV_DELETE: begin
          if (!live_before) begin
            expect_err = 1'b1;
          end else begin
            expect_first = level_op(check_book, side_r, price_r, -old_qty, -2'sd1);
            live_nxt     = 1'b0;
          end
        end
        EV_EXECUTE: begin
          if (!live_before) begin
            expect_err = 1'b1;
          end else if (out_rec.qty == '0) begin
            expect_err  = 1'b1;
            expect_code = CNT_QTY;
          end else if (out_rec.qty < qty_r) begin
            expect_first = level_op(check_book, side_r, price_r, -new_qty, 2'sd0);
            qty_nxt      = qty_r - out_rec.qty;
          end else begin
            expect_first = level_op(check_book, side_r, price_r, -old_qty, -2'sd1);
            live_nxt     = 1'b0;
            if (out_rec.qty != qty_r) begin
              expect_err  = 1'b1;
              expect_code = CNT_QTY;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= live_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    side_r  <= side_nxt;
    price_r <= price_nxt;
    qty_r   <= qty_nxt;
  end
`else
  // Every live order is kept by key. The state of the next slot to leave is
  // looked up a cycle ahead, after the slot leaving now has written back,
  // which slots two cycles apart allow.
  typedef struct packed {
    side_e  side;
    price_t price;
    qty_t   qty;
  } order_t;

  typedef logic [BOOK_W+ORDER_ID_W-1:0] key_t;

  order_t    orders[key_t];
  slot_rec_t next_rec;

  assign next_rec = slot_rec_r[LATENCY-2];

  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    key_t dropped[$];
    dropped.delete();
    if (!i_rst_n) begin
      orders.delete();
    end else if (out_rec.valid) begin
      // The table is walked only for a slot that empties a book, because a
      // walk in every slot is too slow with the table full.
      if (out_rec.drop || own_clear) begin
        foreach (orders[key]) begin
          if ((out_rec.drop && (key[ORDER_ID_W+:BOOK_W] == out_rec.drop_book))
              || (own_clear && (key[ORDER_ID_W+:BOOK_W] == out_rec.book))) begin
            dropped.push_back(key);
          end
        end
      end
      foreach (dropped[i]) begin
        orders.delete(dropped[i]);
      end
      if (own_event) begin
        if (live_nxt) begin
          orders[{check_book, check_id}] = '{side: side_nxt, price: price_nxt, qty: qty_nxt};
        end else begin
          orders.delete({check_book, check_id});
        end
      end
    end
    if (orders.exists({next_rec.book, next_rec.order_id})) begin
      live_r  <= 1'b1;
      side_r  <= orders[{next_rec.book, next_rec.order_id}].side;
      price_r <= orders[{next_rec.book, next_rec.order_id}].price;
      qty_r   <= orders[{next_rec.book, next_rec.order_id}].qty;
    end else begin
      live_r  <= 1'b0;
      side_r  <= SIDE_BID;
      price_r <= '0;
      qty_r   <= '0;
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

  // The second op of the checked slot follows in the next cycle
  logic own_second_r;
  lop_t expect_second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_second_r <= 1'b0;
    end else begin
      own_second_r <= own_event;
    end
  end

  always_ff @(posedge i_clk) begin
    expect_second_r <= expect_second;
  end

  logic lop_match;
  logic cnt_match;
  lop_t lop_seen;

  // The walked mark belongs to the slide walk and is not compared
  always_comb begin
    lop_seen        = i_lop;
    lop_seen.walked = 1'b0;
    if (!i_lop.valid) begin
      lop_seen = '0;
    end
  end

  assign lop_match = own_event ? (lop_seen == expect_first)
      : (!own_second_r || (lop_seen == expect_second_r));
  assign cnt_match = !own_event || (full_allowed && table_full && (i_cnt.index == 4'(check_book)))
      || ((i_cnt.valid == expect_err) && (!expect_err || ((i_cnt.code == expect_code)
      && (i_cnt.index == 4'(check_book)))));

  // OP FRAMING
  // An op leaves only in the first cycle of a slot whose event acts on its
  // book, or in the second cycle after an op in the first.
  logic meta_event_r;
  logic lop_r;
  logic lop_framed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_event_r <= 1'b0;
      lop_r        <= 1'b0;
    end else begin
      meta_event_r <= i_meta.valid && i_meta.beat && !i_meta.clear;
      lop_r        <= i_lop.valid;
    end
  end

  assign lop_framed = !i_lop.valid || (i_meta.valid && i_meta.beat && !i_meta.clear
      && (i_lop.book == i_meta.book)) || (!i_meta.valid && meta_event_r && lop_r);

  // ENVIRONMENT
  // A beat holds its content while it waits, and no more level credits come
  // back than ingress has given out.
  logic                 held_r;
  logic [EV_DATA_W-1:0] held_data_r;
  logic [EV_USER_W-1:0] held_user_r;
  logic [          1:0] held_id_r;
  logic                 env_hold;
  logic                 env_credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_ev_tvalid && !i_ev_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    held_data_r <= i_ev_tdata;
    held_user_r <= i_ev_tuser;
    held_id_r   <= i_ev_tid;
  end

  assign env_hold = !held_r || (i_ev_tvalid && (i_ev_tdata == held_data_r)
      && (i_ev_tuser == held_user_r) && (i_ev_tid == held_id_r));
  assign env_credit = (32'(i_credit) + 32'(i_lvl_credit)) <= LVL_FIFO_DEPTH;

  // ASSERTIONS
  // Left unguarded because Yosys reads with SYNTHESIS defined, and a checker
  // is never synthesized.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif  m_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_hold);
  m_credit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_credit);

  a_slot_after_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_count_r <= beat_count_r);
  a_slot_content :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_checked || slot_match);
  a_meta_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_match);
  a_order_ops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lop_match);
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_match);
  a_op_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lop_framed);

  c_price_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) own_second_r && expect_second_r.valid);
  c_walk_op :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) own_event && i_lop.valid && i_walk_active);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
