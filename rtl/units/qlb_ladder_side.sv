// Level and occupancy read-modify-write pipeline of one book side.
module qlb_ladder_side
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
#(
    parameter side_e SIDE = SIDE_BID,
    parameter int TRACK_BOOK = 0  // book whose leaf words the assertions shadow
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  book_vec_t                    i_clear,          // books emptied ahead of this cycle's op
    input  block_clear_t                 i_block_clear,    // blocks emptied ahead of the last op
    input  side_rd_t                     i_rd,             // op entering, read side only
    input  side_cls_t                    i_cls,            // the op that entered last cycle
    input  logic         [NUM_TICKS-1:0] i_partial,        // levels holding partial sums
    input  book_t                        i_partial_book,
    input  book_t                        i_query_book,
    output summary_t                     o_query_summary,  // after every op older than c1
    output summary_t     [NUM_BOOKS-1:0] o_summary,
    output lvl_upd_t                     o_upd,
    output occ_upd_t                     o_occ,
    output occ_upd_t                     o_slide_occ,      // folds and summary words
    output lvl_upd_t                     o_fold            // level after a fold
);

  localparam int NUM_FWD = 3;  // ops between a RAM read and the write it must see
  localparam int FWD_NEXT = 0;
  localparam int FWD_WRITE = 1;
  localparam int FWD_DONE = 2;
  localparam int CLEAR_DUE = 1;  // clear stage the summary flops take now

  typedef struct packed {
    block_index_t block;
    pos_t         pos;
  } tick_split_t;

  typedef struct packed {
    book_t       book;
    tick_split_t tick;
  } level_addr_t;

  typedef struct packed {
    logic        valid;
    level_mode_e mode;
    book_t       book;
    price_t      price;
    qsum_t       qty_delta;
    count_t      count_delta;
  } op_t;

  function automatic level_addr_t level_addr(book_t book, tick_t tick);
    level_addr_t addr;
    addr.book = book;
    addr.tick = tick_split_t'(tick);
    return addr;
  endfunction

  function automatic logic mode_partial(level_mode_e mode);
    return (mode == MODE_QUIET) || (mode == MODE_FOLD);
  endfunction

  // STAGE REGISTERS
  side_rd_t                     c1_rd_r;  // valid until the classification says otherwise
  logic         [  NUM_FWD-1:0] c1_level_hit_r;
  logic         [  NUM_FWD-1:0] c1_leaf_hit_r;
  leaf_t                        c1_partial_word_r;  // partial flags of the block read

  op_t                          c2_op_r;
  level_t                       c2_level_r;
  leaf_t                        c2_leaf_r;
  logic                         c2_bit_r;  // bit of the level in c2_leaf_r
  logic                         c2_fwd_level_r;
  logic                         c2_fwd_leaf_r;
  logic                         c2_partial_r;
  logic                         c2_fwd_partial_r;

  logic                         c3_valid_r;
  level_mode_e                  c3_mode_r;
  book_t                        c3_book_r;
  price_t                       c3_price_r;
  level_t                       c3_level_r;
  leaf_t                        c3_leaf_r;
  summary_t                     c3_summary_r;

  level_t                       c4_level_r;
  leaf_t                        c4_leaf_r;

  summary_t     [NUM_BOOKS-1:0] summary_r;
  summary_t     [NUM_BOOKS-1:0] summary_nxt;
  book_vec_t    [  NUM_FWD-1:0] clear_r;  // clear_r[n] landed n + 1 cycles ago
  block_clear_t [  NUM_FWD-2:0] block_clear_r;
  block_clear_t [  NUM_FWD-1:0] block_stage;  // same ages as clear_r

  // RAM PORTS
  level_t                       level_rd;
  leaf_t                        leaf_rd;

  // READ AND HIT DETECT
  // The three ops ahead have not yet written the words this read returns. The
  // op in c1 may still be dropped, so its hit is checked again one stage on.
  level_addr_t                  addr0;
  level_addr_t                  addr1;
  level_addr_t                  addr2;
  level_addr_t                  addr3;
  level_addr_t  [  NUM_FWD-1:0] ahead_addr;
  logic         [  NUM_FWD-1:0] ahead_valid;
  logic         [  NUM_FWD-1:0] c0_level_hit;
  logic         [  NUM_FWD-1:0] c0_leaf_hit;

  assign addr0 = level_addr(i_rd.book, i_rd.price[TICK_W-1:0]);
  assign addr1 = level_addr(c1_rd_r.book, c1_rd_r.price[TICK_W-1:0]);
  assign addr2 = level_addr(c2_op_r.book, c2_op_r.price[TICK_W-1:0]);
  assign addr3 = level_addr(c3_book_r, c3_price_r[TICK_W-1:0]);

  assign ahead_valid = {c3_valid_r, c2_op_r.valid, c1_rd_r.valid};
  assign ahead_addr = {addr3, addr2, addr1};

  always_comb begin
    for (int i = 0; i < NUM_FWD; i++) begin
      c0_level_hit[i] = i_rd.valid && ahead_valid[i] && (ahead_addr[i] == addr0);
      c0_leaf_hit[i] = i_rd.valid && ahead_valid[i] && (ahead_addr[i].book == addr0.book)
          && (ahead_addr[i].tick.block == addr0.tick.block);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r       <= '0;
      block_clear_r <= '0;
    end else begin
      clear_r       <= {clear_r[NUM_FWD-2:0], i_clear};
      block_clear_r <= {block_clear_r[NUM_FWD-3:0], i_block_clear};
    end
  end

  assign block_stage = {block_clear_r, i_block_clear};

  // PARTIAL FLAG READ
  // Only the block index selects a flag word here, and c1 picks the bit from the
  // registered tick. A fold's position comes late from the fold pick, while its
  // block comes from a register.
  leaf_t c0_partial_word;

  always_comb begin
    c0_partial_word = '0;
    if (i_rd.book == i_partial_book) begin
      c0_partial_word = i_partial[addr0.tick.block*LEAF_BITS+:LEAF_BITS];
    end
  end

  always_ff @(posedge i_clk) begin
    c1_rd_r           <= i_rd;
    c1_level_hit_r    <= c0_level_hit;
    c1_leaf_hit_r     <= c0_leaf_hit;
    c1_partial_word_r <= c0_partial_word;
    if (!i_rst_n) begin
      c1_rd_r.valid <= 1'b0;
    end
  end

  // FORWARD SELECT
  // A leaf word is forwarded only if no clear of its block landed between the
  // op ahead and the op reading, and a clear in the cycle of an op applies
  // before that op. Live level words need no such check because a cleared
  // level always comes with a clear leaf bit, but partial sums do.
  logic   [NUM_FWD-1:0] cleared_since;
  logic   [NUM_FWD-1:0] ahead_final;
  logic   [NUM_FWD-1:0] fwd_level;
  logic   [NUM_FWD-1:0] fwd_leaf;
  logic                 summary_live;
  logic                 c1_valid;
  leaf_t                c1_leaf;
  level_t               c1_level;
  logic                 c1_partial;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < NUM_FWD; i++) begin
      seen = seen || clear_r[i][addr1.book] || (block_stage[i].valid
          && (block_stage[i].book == addr1.book) && block_stage[i].mask[addr1.tick.block]);
      cleared_since[i] = seen;
    end
    ahead_final = {2'b11, c2_op_r.valid};
    fwd_leaf    = c1_leaf_hit_r & ahead_final & ~cleared_since;
    fwd_level   = c1_level_hit_r & ahead_final;
  end

  // The summary flops lag a clear by two cycles, so a clear still on its way
  // hides the RAM word as well.
  assign summary_live = summary_r[addr1.book][addr1.tick.block] && !cleared_since[CLEAR_DUE];
  assign c1_valid = c1_rd_r.valid && i_cls.valid;

  always_comb begin
    if (fwd_leaf[FWD_WRITE]) begin
      c1_leaf = c3_leaf_r;
    end else if (fwd_leaf[FWD_DONE]) begin
      c1_leaf = c4_leaf_r;
    end else if (summary_live) begin
      c1_leaf = leaf_rd;
    end else begin
      c1_leaf = '0;
    end

    if (fwd_level[FWD_WRITE]) begin
      c1_level   = c3_level_r;
      c1_partial = !cleared_since[FWD_WRITE];
    end else if (fwd_level[FWD_DONE]) begin
      c1_level   = c4_level_r;
      c1_partial = !cleared_since[FWD_DONE];
    end else begin
      c1_level   = level_rd;
      c1_partial = c1_partial_word_r[addr1.tick.pos] && !cleared_since[NUM_FWD-1];
    end
  end

  always_ff @(posedge i_clk) begin
    c2_op_r.valid       <= c1_valid;
    c2_op_r.mode        <= i_cls.mode;
    c2_op_r.book        <= c1_rd_r.book;
    c2_op_r.price       <= c1_rd_r.price;
    c2_op_r.qty_delta   <= i_cls.qty_delta;
    c2_op_r.count_delta <= i_cls.count_delta;
    c2_level_r          <= c1_level;
    c2_leaf_r           <= c1_leaf;
    c2_bit_r            <= c1_leaf[addr1.tick.pos];
    c2_partial_r        <= c1_partial;
    c2_fwd_level_r      <= fwd_level[FWD_NEXT];
    c2_fwd_leaf_r       <= fwd_leaf[FWD_NEXT];
    c2_fwd_partial_r    <= !cleared_since[FWD_NEXT];
    if (!i_rst_n) begin
      c2_op_r.valid <= 1'b0;
    end
  end

  // ADD
  // Quiet and fold ops take the level word as a partial sum when it was
  // written during the slide, and every other op only while its leaf bit is set.
  leaf_t    leaf_old;
  logic     bit_old;
  level_t   level_raw;
  logic     partial_old;
  logic     word_live;
  qsum_t    qty_sum;
  count_t   count_sum;
  level_t   level_new;
  logic     occupied;
  leaf_t    leaf_new;
  summary_t summary_new;

  assign leaf_old = c2_fwd_leaf_r ? c3_leaf_r : c2_leaf_r;
  assign bit_old = c2_fwd_leaf_r ? c3_leaf_r[addr2.tick.pos] : c2_bit_r;
  assign level_raw = c2_fwd_level_r ? c3_level_r : c2_level_r;
  assign partial_old = c2_fwd_level_r ? c2_fwd_partial_r : c2_partial_r;
  assign word_live = mode_partial(c2_op_r.mode) ? partial_old : bit_old;

  assign qty_sum = level_raw.qty + c2_op_r.qty_delta;
  assign count_sum = level_raw.count + c2_op_r.count_delta;

  // The live bit selects the sum late, so the adders start from the raw word
  assign level_new.qty = word_live ? qty_sum : c2_op_r.qty_delta;
  assign level_new.count = word_live ? count_sum : c2_op_r.count_delta;
  assign occupied = (level_new.count != '0);

  always_comb begin
    leaf_new = leaf_old;
    if (c2_op_r.mode != MODE_QUIET) begin
      leaf_new[addr2.tick.pos] = occupied;
    end
  end

  // SUMMARY
  // Clears reach the flops two cycles late, in step with the ops, so every
  // summary word sent out is the one after its own op.
  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      summary_nxt[b] = clear_r[CLEAR_DUE][b] ? '0 : summary_r[b];
      if (block_stage[CLEAR_DUE].valid && (32'(block_stage[CLEAR_DUE].book) == b)) begin
        summary_nxt[b] = summary_nxt[b] & ~block_stage[CLEAR_DUE].mask;
      end
    end
    summary_new = summary_nxt[addr2.book];
    summary_new[addr2.tick.block] = (leaf_new != '0);
    if (c2_op_r.valid) begin
      summary_nxt[addr2.book] = summary_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      summary_r <= '0;
    end else begin
      summary_r <= summary_nxt;
    end
  end

  assign o_summary = summary_r;

  // SUMMARY FOR THE SLIDE CHECK
  // A live level with its bit set holds at least one order, so a count compare
  // stands in for the adder on this path.
  logic     fast_occupied;
  leaf_t    fast_leaf;
  summary_t query;

  assign fast_occupied = bit_old ? !((c2_op_r.count_delta == '1) && (level_raw.count == 1))
                                 : (c2_op_r.count_delta != '0);

  always_comb begin
    fast_leaf = leaf_old;
    fast_leaf[addr2.tick.pos] = fast_occupied;
    query = clear_r[CLEAR_DUE][i_query_book] ? '0 : summary_r[i_query_book];
    if (block_stage[CLEAR_DUE].valid && (block_stage[CLEAR_DUE].book == i_query_book)) begin
      query = query & ~block_stage[CLEAR_DUE].mask;
    end
    if (c2_op_r.valid && !mode_partial(c2_op_r.mode) && (addr2.book == i_query_book)) begin
      query[addr2.tick.block] = (fast_leaf != '0);
    end
    if (clear_r[0][i_query_book]) begin
      query = '0;
    end
    if (block_stage[0].valid && (block_stage[0].book == i_query_book)) begin
      query = query & ~block_stage[0].mask;
    end
  end

  assign o_query_summary = query;

  // WRITE BACK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r <= 1'b0;
    end else begin
      c3_valid_r <= c2_op_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c3_mode_r    <= c2_op_r.mode;
    c3_book_r    <= c2_op_r.book;
    c3_price_r   <= c2_op_r.price;
    c3_level_r   <= level_new;
    c3_leaf_r    <= leaf_new;
    c3_summary_r <= summary_new;
    c4_level_r   <= c3_level_r;
    c4_leaf_r    <= c3_leaf_r;
  end

  qlb_ram_1r1w #(
      .WIDTH($bits(level_t)),
      .DEPTH(NUM_BOOKS * NUM_TICKS)
  ) u_level_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd.valid),
      .i_rd_addr(addr0),
      .o_rd_data(level_rd),
      .i_wr_en  (c3_valid_r),
      .i_wr_addr(addr3),
      .i_wr_data(c3_level_r)
  );

  qlb_ram_1r1w #(
      .WIDTH(LEAF_BITS),
      .DEPTH(NUM_BOOKS * SUMMARY_BITS)
  ) u_leaf_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd.valid),
      .i_rd_addr({addr0.book, addr0.tick.block}),
      .o_rd_data(leaf_rd),
      .i_wr_en  (c3_valid_r),
      .i_wr_addr({addr3.book, addr3.tick.block}),
      .i_wr_data(c3_leaf_r)
  );

  // OUTPUTS
  logic     normal_out;
  logic     slide_out;
  occ_upd_t occ;

  assign normal_out = c3_valid_r && (c3_mode_r == MODE_NORMAL);
  assign slide_out  = c3_valid_r && ((c3_mode_r == MODE_FOLD) || (c3_mode_r == MODE_SUMMARY));

  always_comb begin
    occ.valid         = 1'b1;
    occ.book          = c3_book_r;
    occ.side          = SIDE;
    occ.leaf_index    = addr3.tick.block;
    occ.leaf          = c3_leaf_r;
    occ.summary       = c3_summary_r;

    o_upd.valid       = normal_out;
    o_upd.book        = c3_book_r;
    o_upd.side        = SIDE;
    o_upd.price       = c3_price_r;
    o_upd.qty         = c3_level_r.qty;
    o_upd.count       = c3_level_r.count;

    o_fold            = o_upd;
    o_fold.valid      = c3_valid_r && (c3_mode_r == MODE_FOLD);

    o_occ             = occ;
    o_occ.valid       = normal_out;
    o_slide_occ       = occ;
    o_slide_occ.valid = slide_out;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                           c2_from_ram_r;  // c2_level_r came from the level RAM
  level_addr_t                    c4_addr_r;
  logic        [        QSUM_W:0] qty_floor;
  logic        [       COUNT_W:0] count_floor;
  qsum_t                          fold_ceiling;  // every folded order at the largest quantity
  logic                           leaf_rd_live;
  logic                           level_rd_live;
  logic                           normal_c2;
  summary_t                       shadow_summary;
  leaf_t       [SUMMARY_BITS-1:0] shadow_leaf_r;

  always_ff @(posedge i_clk) begin
    c2_from_ram_r <= !fwd_level[FWD_WRITE] && !fwd_level[FWD_DONE];
    c4_addr_r     <= addr3;
  end

  assign normal_c2 = c2_op_r.valid && !mode_partial(c2_op_r.mode);
  assign qty_floor = {1'b0, bit_old ? level_raw.qty : '0} + {c2_op_r.qty_delta[QSUM_W-1], c2_op_r.qty_delta};
  assign count_floor = {1'b0, bit_old ? level_raw.count : '0}
      + {c2_op_r.count_delta[COUNT_W-1], c2_op_r.count_delta};
  assign fold_ceiling = QSUM_W'(level_new.count) * QSUM_W'({QTY_W{1'b1}});
  assign leaf_rd_live = !$isunknown(leaf_rd) && (leaf_rd != '0);
  assign level_rd_live = !$isunknown(c2_level_r) && (c2_level_r.count != '0);

  // Leaf words of the tracked book as the summary flops should see them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r[CLEAR_DUE][TRACK_BOOK]) begin
      shadow_leaf_r <= '0;
    end else if (block_stage[CLEAR_DUE].valid && (32'(block_stage[CLEAR_DUE].book) == TRACK_BOOK)) begin
      for (int k = 0; k < SUMMARY_BITS; k++) begin
        if (block_stage[CLEAR_DUE].mask[k]) begin
          shadow_leaf_r[k] <= '0;
        end
      end
    end
    if (i_rst_n && c2_op_r.valid && (32'(addr2.book) == TRACK_BOOK)) begin
      shadow_leaf_r[addr2.tick.block] <= leaf_new;
    end
  end

  always_comb begin
    for (int k = 0; k < SUMMARY_BITS; k++) begin
      shadow_summary[k] = (shadow_leaf_r[k] != '0);
    end
  end

  a_rd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd.valid |-> !$isunknown(i_rd));
  a_cls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c1_valid |-> !$isunknown(i_cls));
  a_level_hit_in_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c1_level_hit_r & ~c1_leaf_hit_r) == '0);
  a_hit_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c1_leaf_hit_r != '0) |-> c1_rd_r.valid);
  a_fwd_done_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_level[FWD_DONE] |-> c4_addr_r == addr1);
  a_live_leaf_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c1_rd_r.valid && (fwd_leaf[FWD_DONE:FWD_WRITE] == '0) && summary_live |-> leaf_rd_live)
  else $error("qlb_ladder_side: summary bit set over an empty or unwritten leaf word");
  a_live_level_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      normal_c2 && bit_old && !c2_fwd_level_r && c2_from_ram_r |-> level_rd_live)
  else $error("qlb_ladder_side: leaf bit set over an empty or unwritten level");
  a_count_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) normal_c2 |-> !count_floor[COUNT_W])
  else $error("qlb_ladder_side: order count below zero");
  a_qty_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) normal_c2 |-> !qty_floor[QSUM_W])
  else $error("qlb_ladder_side: quantity below zero");
  a_fast_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) normal_c2 |-> fast_occupied == occupied)
  else $error("qlb_ladder_side: slide check occupancy differs from the adder");
  a_empty_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_op_r.valid && (c2_op_r.mode != MODE_QUIET) && !occupied |-> level_new.qty == '0)
  else $error("qlb_ladder_side: quantity left on a level without orders");
  // Both fields are unsigned and a full level reaches their top bits, and the
  // partial sum alone cannot tell a large gain from a loss. A fold that went
  // below zero wraps to a word its orders cannot add up to, with less quantity
  // than orders or more than every order at the largest quantity.
  a_fold_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_op_r.valid && (c2_op_r.mode == MODE_FOLD) |->
      (QSUM_W'(level_new.count) <= level_new.qty) && (level_new.qty <= fold_ceiling))
  else $error("qlb_ladder_side: fold left a negative level");
  a_leaf_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r && (c3_mode_r != MODE_QUIET) |-> c3_leaf_r[addr3.tick.pos] == (c3_level_r.count != '0));
  a_summary_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r |-> c3_summary_r[addr3.tick.block] == (c3_leaf_r != '0));
  a_summary_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) summary_r[TRACK_BOOK] == shadow_summary)
  else $error("qlb_ladder_side: summary word disagrees with its leaf words");
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd.valid |-> !$isunknown(o_upd));
`endif

endmodule
