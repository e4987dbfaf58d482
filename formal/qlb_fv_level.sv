// A level of the ladder holds the sum of the live orders of the order table at its price.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_level
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
  import qlb_ladder_pkg::*;
#(
    parameter int DELAY = 4  // order table state to ladder state
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // ORDER TABLE
    input slot_t                                     i_slot,
    input logic                                      i_init_done,
    input epoch_t         [NUM_BOOKS-1:0]            i_epoch,
    input logic           [NUM_HALVES-1:0]           i_row_wr_en,
    input set_idx_t                                  i_row_wr_idx [NUM_HALVES],
    input logic           [$bits(ot_row_t)-1:0]      i_row_wr_data[NUM_HALVES],
    input ot_cam_t                                   i_cam,
`ifdef FORMAL
    input logic           [$bits(ot_row_t)-1:0]      i_half0_mem  [ HALF_SETS],
    input logic           [$bits(ot_row_t)-1:0]      i_half1_mem  [ HALF_SETS],
`endif
    // LADDER
    input slot_meta_t                                i_meta,
    input lop_t                                      i_lop,
    input lvl_upd_t                                  i_upd,
    input snap_t                                     i_snap,
    input logic                                      i_fold_credit,
    input cmd_done_t                                 i_slide_done,
    input book_vec_t                                 i_pending,
    input enter_t         [NUM_BOOKS-1:0]            i_enter,
    input summary_t       [          1:0][NUM_BOOKS-1:0] i_summary,
    input logic           [          1:0]            i_wr_valid,    // level and leaf RAM writes
    input book_t          [          1:0]            i_wr_book,
    input price_t         [          1:0]            i_wr_price,
    input level_t         [          1:0]            i_wr_level,
    input leaf_t          [          1:0]            i_wr_leaf
);

  typedef logic [PRICE_W:0] wide_price_t;

  function automatic logic in_window(price_t price, price_t base);
    wide_price_t offset;
    offset = {1'b0, price} - {1'b0, base};
    return (price >= base) && (offset < wide_price_t'(NUM_TICKS));
  endfunction

  function automatic logic entering(price_t price, enter_t enter);
    block_index_t rank;
    rank = block_index_t'(price[TICK_W-1:LEAF_W]) - enter.low;
    return rank < enter.blocks;
  endfunction

  // Quantity and count of one level, qualified by its leaf and summary bits
  function automatic level_t held_level(logic summary_bit, leaf_t leaf, level_t level,
                                        pos_t pos);
    return (summary_bit && leaf[pos]) ? level : '0;
  endfunction

  // WINDOW BASES
  // Both kinds of base change reach these registers two cycles after the slot
  // meta, because the slide decision returns one cycle after it. One more
  // register puts them in step with the ladder state that the checks read.
  slot_meta_t                                    meta_r;
  price_t         [NUM_BOOKS-1:0]                base_r;
  price_t         [NUM_BOOKS-1:0]                view_base_r;
  book_vec_t                                     view_pending_r[2];
  enter_t         [NUM_BOOKS-1:0]                view_enter_r  [2];
  logic                                          slide_ok;
  logic                                          add_instr;

  assign add_instr = meta_r.valid && meta_r.bcmd.valid && meta_r.bcmd.ok
      && (meta_r.bcmd.kind == BCMD_ADD_INSTR);
  assign slide_ok = meta_r.valid && meta_r.bcmd.valid && meta_r.bcmd.ok
      && (meta_r.bcmd.kind == BCMD_SLIDE) && i_slide_done.valid
      && (i_slide_done.status == CMD_ST_OK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r         <= '0;
      base_r         <= '0;
      view_base_r    <= '0;
      view_pending_r <= '{default: '0};
    end else begin
      meta_r <= i_meta;
      if (add_instr) begin
        base_r[meta_r.bcmd.book] <= meta_r.bcmd.base;
      end
      if (slide_ok) begin
        base_r[meta_r.bcmd.book] <= base_r[meta_r.bcmd.book]
            + price_t'($signed(meta_r.bcmd.shift));
      end
      view_base_r    <= base_r;
      view_pending_r <= '{i_pending, view_pending_r[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    view_enter_r <= '{i_enter, view_enter_r[0]};
  end

  // SECOND OPS IN FLIGHT
  // The add of a price-moving modify reaches the ladder state a cycle after
  // the order table shows the modify, so its level is not compared in that
  // cycle. Its record is still checked.
  lop_t [1:0] second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= '0;
    end else begin
      second_r[0]       <= i_lop;
      second_r[0].valid <= i_lop.valid && !i_meta.valid;
      second_r[1]       <= second_r[0];
    end
  end

  // FOLD CREDITS
  // Every record on the snapshot channel returns one credit from the best
  // tracker, and no other credit comes back.
  logic [$clog2(FOLD_CREDITS+1):0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + ($bits(owed_r))'(i_snap.valid) - ($bits(owed_r))'(i_fold_credit);
    end
  end

  logic slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= 1'b0;
    end else begin
      slot_r <= i_slot.valid;
    end
  end

  logic env_slot;
  logic env_base;
  logic env_credit;

  assign env_slot = !i_slot.valid || (!slot_r && i_init_done);
  assign env_base = !(i_slot.valid && i_slot.bcmd.valid && (i_slot.bcmd.kind == BCMD_ADD_INSTR))
      || (i_slot.bcmd.base[LEAF_W-1:0] == '0);
  assign env_credit = !i_fold_credit || (owed_r != '0);

  logic record_ok;
  logic state_ok;

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // CHECKED LEVEL
  // ---------------------------------------------------------------------------
  // Unreset flops that hold their value start from any state, which makes
  // them the symbolic level of the proof. The level is named by its price,
  // so it has the tick of that price in every window that holds it.
  book_t  check_book;
  side_e  check_side;
  price_t check_price;
  book_t  any_book_r;
  side_e  any_side_r;
  price_t any_price_r;

  always_ff @(posedge i_clk) begin
    any_book_r  <= any_book_r;
    any_side_r  <= any_side_r;
    any_price_r <= any_price_r;
  end

  assign check_book  = any_book_r;
  assign check_side  = any_side_r;
  assign check_price = any_price_r;

  // SHADOW
  // The live orders at the checked price after every resolved operation: RAM
  // rows, the row in the write stage, which is not in the RAM yet, and the CAM.
  ot_row_t mem_row [NUM_HALVES][HALF_SETS];
  ot_row_t row     [NUM_HALVES][HALF_SETS];
  level_t  table_level;
  level_t  [DELAY-1:0] shadow_r;
  logic    [DELAY-1:0] shadow_valid_r;

  always_comb begin
    for (int s = 0; s < HALF_SETS; s++) begin
      mem_row[0][s] = ot_row_t'(i_half0_mem[s]);
      mem_row[1][s] = ot_row_t'(i_half1_mem[s]);
    end
  end

  always_comb begin
    table_level = '0;
    for (int h = 0; h < NUM_HALVES; h++) begin
      for (int s = 0; s < HALF_SETS; s++) begin
        if (i_row_wr_en[h] && (i_row_wr_idx[h] == set_idx_t'(s))) begin
          row[h][s] = ot_row_t'(i_row_wr_data[h]);
        end else begin
          row[h][s] = mem_row[h][s];
        end
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (row[h][s][w].valid && (row[h][s][w].book == check_book)
              && (row[h][s][w].epoch == i_epoch[check_book])
              && (row[h][s][w].side == check_side) && (row[h][s][w].price == check_price)) begin
            table_level.qty   = table_level.qty + QSUM_W'(row[h][s][w].qty);
            table_level.count = table_level.count + 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < CAM_DEPTH; i++) begin
      if (i_cam[i].valid && (i_cam[i].book == check_book) && (i_cam[i].side == check_side)
          && (i_cam[i].price == check_price)) begin
        table_level.qty   = table_level.qty + QSUM_W'(i_cam[i].qty);
        table_level.count = table_level.count + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      shadow_valid_r <= {shadow_valid_r[DELAY-2:0], i_init_done};
    end
  end

  always_ff @(posedge i_clk) begin
    shadow_r <= {shadow_r[DELAY-2:0], table_level};
  end

  // LADDER WORDS
  // Watched copies of the level word and leaf word of the checked level, with
  // the write in the write-back stage applied, so they give the state after
  // every op that has left the pipeline.
  tick_t        check_tick;
  block_index_t check_block;
  logic         level_write;
  logic         leaf_write;
  level_t       level_word_r;
  leaf_t        leaf_word_r;
  level_t       level_word;
  leaf_t        leaf_word;
  level_t       ladder_level;

  assign check_tick  = check_price[TICK_W-1:0];
  assign check_block = check_price[TICK_W-1:LEAF_W];
  assign level_write = i_wr_valid[check_side] && (i_wr_book[check_side] == check_book)
      && (i_wr_price[check_side][TICK_W-1:0] == check_tick);
  assign leaf_write = i_wr_valid[check_side] && (i_wr_book[check_side] == check_book)
      && (i_wr_price[check_side][TICK_W-1:LEAF_W] == check_block);
  assign level_word = level_write ? i_wr_level[check_side] : level_word_r;
  assign leaf_word = leaf_write ? i_wr_leaf[check_side] : leaf_word_r;

  always_ff @(posedge i_clk) begin
    level_word_r <= level_word;
    leaf_word_r  <= leaf_word;
  end

  assign ladder_level = held_level(i_summary[check_side][check_book][check_block], leaf_word,
                                   level_word, check_price[LEAF_W-1:0]);

  // COMPARE
  logic   compared;
  logic   building;
  logic   second_here;
  logic   record_here;
  logic   snap_here;
  level_t expected;

  assign expected = shadow_r[DELAY-1];
  assign building = view_pending_r[1][check_book]
      && view_enter_r[1][check_book].build[check_side]
      && entering(check_price, view_enter_r[1][check_book]);
  assign second_here = second_r[1].valid && (second_r[1].book == check_book)
      && (second_r[1].side == check_side) && (second_r[1].price == check_price);
  assign compared = shadow_valid_r[DELAY-1] && in_window(check_price, view_base_r[check_book])
      && !building && !second_here;
  assign record_here = i_upd.valid && (i_upd.book == check_book) && (i_upd.side == check_side)
      && (i_upd.price == check_price);
  assign snap_here = i_snap.valid && !i_snap.done && (i_snap.book == check_book)
      && (i_snap.side == check_side) && (i_snap.price == check_price);

  assign record_ok = (!record_here || ((i_upd.qty == expected.qty)
      && (i_upd.count == expected.count))) && (!snap_here || ((i_snap.qty == expected.qty)
      && (i_snap.count == expected.count)));
  assign state_ok = !compared || (ladder_level == expected);

  logic slide_clear;

  assign slide_clear = i_meta.valid && i_meta.clear && (i_meta.book == check_book)
      && i_pending[check_book];
`else
  // ---------------------------------------------------------------------------
  // EVERY LEVEL, IN SIMULATION
  // ---------------------------------------------------------------------------
  // The shadow keeps the live quantity and count of every (book, side, price)
  // that holds an order. It follows the row writes, CAM changes and epoch
  // advances of the order table and applies each change DELAY cycles late.
  // The ladder words are copied from the write-back ports.
  typedef logic [BOOK_W+PRICE_W:0] key_t;  // {book, side, price}

  typedef struct packed {
    longint due;
    logic   kill;  // the epoch of the book advanced
    key_t   key;
    qsum_t  qty;
    count_t count;
  } change_t;

  level_t   shadow_map  [key_t];
  change_t  change_q    [$];
  ot_row_t  mirror_row  [NUM_HALVES][HALF_SETS];
  ot_cam_t  cam_prev;
  epoch_t   [NUM_BOOKS-1:0] epoch_prev;
  level_t   level_copy  [2][NUM_BOOKS*NUM_TICKS];
  leaf_t    leaf_copy   [2][NUM_BOOKS*SUMMARY_BITS];
  longint   cycle;
  logic     record_bad;
  logic     state_bad;
  longint   record_count;
  longint   state_count;

  function automatic void report(string what, key_t key, level_t seen, level_t expected);
    $display("qlb_fv_level: %s of book %0d side %0d price %0d is count %0d qty %0d, live orders give count %0d qty %0d",
             what, key[BOOK_W+PRICE_W:PRICE_W+1], key[PRICE_W], key[PRICE_W-1:0], seen.count,
             seen.qty, expected.count, expected.qty);
  endfunction

  function automatic key_t make_key(book_t book, side_e side, price_t price);
    return {book, side, price};
  endfunction

  function automatic level_t shadow_of(key_t key);
    return shadow_map.exists(key) ? shadow_map[key] : '0;
  endfunction

  function automatic level_t ladder_of(key_t key);
    book_t  book;
    side_e  side;
    price_t price;
    {book, side, price} = key;
    return held_level(i_summary[side][book][price[TICK_W-1:LEAF_W]],
                      leaf_copy[side][{book, price[TICK_W-1:LEAF_W]}],
                      level_copy[side][{book, price[TICK_W-1:0]}], price[LEAF_W-1:0]);
  endfunction

  function automatic void push_change(logic kill, key_t key, qsum_t qty, count_t count);
    change_q.push_back('{due: cycle + longint'(DELAY), kill: kill, key: key, qty: qty, count: count});
  endfunction

  function automatic void note_entry(logic live, ot_entry_t entry, logic add);
    if (live) begin
      push_change(1'b0, make_key(entry.book, entry.side, entry.price),
                  add ? QSUM_W'(entry.qty) : -QSUM_W'(entry.qty), add ? count_t'(1) : '1);
    end
  endfunction

  function automatic logic compared_at(key_t key);
    book_t  book;
    side_e  side;
    price_t price;
    logic   building;
    {book, side, price} = key;
    building = view_pending_r[1][book] && view_enter_r[1][book].build[side]
        && entering(price, view_enter_r[1][book]);
    return in_window(price, view_base_r[book]) && !building
        && !(second_r[1].valid && (key == make_key(second_r[1].book, second_r[1].side,
                                                   second_r[1].price)));
  endfunction

  function automatic void check_state(key_t key);
    if (compared_at(key)) begin
      state_count++;
      if (ladder_of(key) != shadow_of(key)) begin
        state_bad = 1'b1;
        report("level", key, ladder_of(key), shadow_of(key));
      end
    end
  endfunction

  function automatic void check_record(key_t key, qsum_t qty, count_t count);
    level_t seen;
    seen.qty   = qty;
    seen.count = count;
    record_count++;
    if (seen != shadow_of(key)) begin
      record_bad = 1'b1;
      report("record", key, seen, shadow_of(key));
    end
  endfunction

  task automatic on_edge();
    book_vec_t killed;
    key_t      touched[$];

    record_bad = 1'b0;
    state_bad  = 1'b0;
    if (!i_rst_n) begin
      shadow_map.delete();
      change_q.delete();
      cycle = 0;
    end else begin
      cycle++;
    end

    // ORDER TABLE CHANGES
    killed = '0;
    if (i_rst_n && i_init_done) begin
      for (int b = 0; b < NUM_BOOKS; b++) begin
        if (i_epoch[b] != epoch_prev[b]) begin
          killed[b] = 1'b1;
          push_change(1'b1, make_key(book_t'(b), SIDE_BID, '0), '0, '0);
        end
      end
      for (int h = 0; h < NUM_HALVES; h++) begin
        if (i_row_wr_en[h]) begin
          ot_row_t new_row;
          new_row = ot_row_t'(i_row_wr_data[h]);
          for (int w = 0; w < NUM_WAYS; w++) begin
            ot_entry_t old_entry;
            old_entry = mirror_row[h][i_row_wr_idx[h]][w];
            note_entry(old_entry.valid && (old_entry.epoch == i_epoch[old_entry.book]), old_entry,
                       1'b0);
            note_entry(new_row[w].valid && (new_row[w].epoch == i_epoch[new_row[w].book]),
                       new_row[w], 1'b1);
          end
        end
      end
      // A CAM entry of a book whose epoch advanced is counted again if it is
      // still valid, because the advance emptied the whole book.
      for (int i = 0; i < CAM_DEPTH; i++) begin
        logic changed;
        changed = (cam_prev[i] != i_cam[i]);
        if (changed && cam_prev[i].valid && !killed[cam_prev[i].book]) begin
          push_change(1'b0, make_key(cam_prev[i].book, cam_prev[i].side, cam_prev[i].price),
                      -QSUM_W'(cam_prev[i].qty), '1);
        end
        if ((changed || killed[i_cam[i].book]) && i_cam[i].valid) begin
          push_change(1'b0, make_key(i_cam[i].book, i_cam[i].side, i_cam[i].price),
                      QSUM_W'(i_cam[i].qty), count_t'(1));
        end
      end
    end
    for (int h = 0; h < NUM_HALVES; h++) begin
      if (i_row_wr_en[h]) begin
        mirror_row[h][i_row_wr_idx[h]] = ot_row_t'(i_row_wr_data[h]);
      end
    end
    cam_prev   = i_cam;
    epoch_prev = i_epoch;

    // LADDER WORDS AFTER THIS CYCLE'S WRITE
    for (int s = 0; s < 2; s++) begin
      if (i_wr_valid[s]) begin
        level_copy[s][{i_wr_book[s], i_wr_price[s][TICK_W-1:0]}] = i_wr_level[s];
        leaf_copy[s][{i_wr_book[s], i_wr_price[s][TICK_W-1:LEAF_W]}] = i_wr_leaf[s];
        touched.push_back(make_key(i_wr_book[s], side_e'(s), i_wr_price[s]));
      end
    end

    // DUE CHANGES
    // A book whose epoch advanced must read empty at every level it held.
    while ((change_q.size() != 0) && (change_q[0].due <= cycle)) begin
      change_t change;
      change = change_q.pop_front();
      if (change.kill) begin
        book_t book;
        book = change.key[BOOK_W+PRICE_W:PRICE_W+1];
        foreach (shadow_map[key]) begin
          if (key[BOOK_W+PRICE_W:PRICE_W+1] == book) begin
            shadow_map.delete(key);
            touched.push_back(key);
          end
        end
      end else begin
        level_t level;
        level = shadow_of(change.key);
        level.qty = level.qty + change.qty;
        level.count = level.count + change.count;
        if (level == '0) begin
          shadow_map.delete(change.key);
        end else begin
          shadow_map[change.key] = level;
        end
        touched.push_back(change.key);
      end
    end

    // CHECKS
    if (i_rst_n && (cycle > longint'(DELAY))) begin
      foreach (touched[i]) begin
        check_state(touched[i]);
      end
      if (i_upd.valid) begin
        check_record(make_key(i_upd.book, i_upd.side, i_upd.price), i_upd.qty, i_upd.count);
      end
      if (i_snap.valid && !i_snap.done) begin
        check_record(make_key(i_snap.book, i_snap.side, i_snap.price), i_snap.qty, i_snap.count);
      end
    end
  endtask

  always @(posedge i_clk) on_edge();

  initial begin
    record_count = 0;
    state_count  = 0;
  end

  final begin
    $display("figure level_shadow records=%0d levels=%0d", record_count, state_count);
  end

  // The flags are set by the task in the same edge, so the assertions read them one cycle on
  logic record_bad_r;
  logic state_bad_r;

  always_ff @(posedge i_clk) begin
    record_bad_r <= record_bad;
    state_bad_r  <= state_bad;
  end

  assign record_ok = !record_bad_r;
  assign state_ok  = !state_bad_r;
`endif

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
`endif

  m_slot :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_slot);
  m_base :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_base);
  m_fold_credit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_credit);

  a_level_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_ok);
  a_level_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_ok);

`ifdef FORMAL
  c_state :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) compared && (expected.count != '0));
  c_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_here && (i_upd.count == 2));
  c_fold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) snap_here && (i_snap.count != '0));
  c_slide_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slide_clear);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
