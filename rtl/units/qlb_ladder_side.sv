// Level and occupancy read-modify-write pipeline of one book side.
module qlb_ladder_side
  import qlb_pkg::*;
#(
    parameter side_e SIDE = SIDE_BID,
    parameter int TRACK_BOOK = 0  // book whose leaf words the assertions shadow
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  book_vec_t i_clear,  // books emptied ahead of this cycle's op
    input  lop_t      i_lop,    // valid only for an in-window op of this side
    output lvl_upd_t  o_upd,
    output occ_upd_t  o_occ
);

  localparam int NUM_FWD = 3;  // ops between a RAM read and the write it must see
  localparam int FWD_NEXT = 0;
  localparam int FWD_WRITE = 1;
  localparam int FWD_DONE = 2;
  localparam int CLEAR_DUE = 1;  // clear_r entry the summary flops take now

  typedef struct packed {
    count_t count;
    qsum_t  qty;
  } level_t;

  typedef logic [LEAF_BITS-1:0] leaf_t;
  typedef logic [SUMMARY_BITS-1:0] summary_t;
  typedef logic [SUMMARY_W-1:0] leaf_index_t;
  typedef logic [LEAF_W-1:0] pos_t;

  typedef struct packed {
    leaf_index_t block;
    pos_t pos;
  } tick_split_t;

  typedef struct packed {
    book_t       book;
    tick_split_t tick;
  } level_addr_t;

  typedef struct packed {
    logic                  valid;
    book_t                 book;
    price_t                price;
    logic signed [QTY_W:0] qty_delta;
    logic signed [1:0]     count_delta;
  } op_t;

  function automatic level_addr_t level_addr(book_t book, tick_t tick);
    level_addr_t addr;
    addr.book = book;
    addr.tick = tick_split_t'(tick);
    return addr;
  endfunction

  // STAGE REGISTERS
  op_t                         c1_op_r;
  logic        [  NUM_FWD-1:0] c1_level_hit_r;
  logic        [  NUM_FWD-1:0] c1_leaf_hit_r;

  op_t                         c2_op_r;
  level_t                      c2_level_r;
  leaf_t                       c2_leaf_r;
  logic                        c2_bit_r;  // bit of the level in c2_leaf_r
  logic                        c2_fwd_level_r;
  logic                        c2_fwd_leaf_r;

  logic                        c3_valid_r;
  book_t                       c3_book_r;
  price_t                      c3_price_r;
  level_t                      c3_level_r;
  leaf_t                       c3_leaf_r;
  summary_t                    c3_summary_r;

  level_t                      c4_level_r;
  leaf_t                       c4_leaf_r;

  summary_t    [NUM_BOOKS-1:0] summary_r;
  summary_t    [NUM_BOOKS-1:0] summary_nxt;
  book_vec_t   [  NUM_FWD-1:0] clear_r;  // clear_r[n] landed n + 1 cycles ago

  // RAM PORTS
  level_t                      level_rd;
  leaf_t                       leaf_rd;

  // READ AND HIT DETECT
  // The three ops ahead have not yet written the words this read returns.
  level_addr_t                 addr0;
  level_addr_t                 addr1;
  level_addr_t                 addr2;
  level_addr_t                 addr3;
  level_addr_t [  NUM_FWD-1:0] ahead_addr;
  logic        [  NUM_FWD-1:0] ahead_valid;
  logic        [  NUM_FWD-1:0] c0_level_hit;
  logic        [  NUM_FWD-1:0] c0_leaf_hit;

  assign addr0 = level_addr(i_lop.book, i_lop.price[TICK_W-1:0]);
  assign addr1 = level_addr(c1_op_r.book, c1_op_r.price[TICK_W-1:0]);
  assign addr2 = level_addr(c2_op_r.book, c2_op_r.price[TICK_W-1:0]);
  assign addr3 = level_addr(c3_book_r, c3_price_r[TICK_W-1:0]);

  assign ahead_valid = {c3_valid_r, c2_op_r.valid, c1_op_r.valid};
  assign ahead_addr = {addr3, addr2, addr1};

  always_comb begin
    for (int i = 0; i < NUM_FWD; i++) begin
      c0_level_hit[i] = i_lop.valid && ahead_valid[i] && (ahead_addr[i] == addr0);
      c0_leaf_hit[i] = i_lop.valid && ahead_valid[i] && (ahead_addr[i].book == addr0.book)
          && (ahead_addr[i].tick.block == addr0.tick.block);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= '0;
    end else begin
      clear_r <= {clear_r[NUM_FWD-2:0], i_clear};
    end
  end

  always_ff @(posedge i_clk) begin
    c1_op_r.valid       <= i_lop.valid;
    c1_op_r.book        <= i_lop.book;
    c1_op_r.price       <= i_lop.price;
    c1_op_r.qty_delta   <= i_lop.qty_delta;
    c1_op_r.count_delta <= i_lop.count_delta;
    c1_level_hit_r      <= c0_level_hit;
    c1_leaf_hit_r       <= c0_leaf_hit;
    if (!i_rst_n) begin
      c1_op_r.valid <= 1'b0;
    end
  end

  // FORWARD SELECT
  // A leaf word is forwarded only if no clear of the book landed between the
  // op ahead and the op reading, and a clear in the cycle of an op applies
  // before that op. Level words need no such check because a cleared level
  // always comes with a clear leaf bit.
  logic   [NUM_FWD-1:0] cleared_since;
  logic   [NUM_FWD-1:0] fwd_level;
  logic   [NUM_FWD-1:0] fwd_leaf;
  logic                 summary_live;
  leaf_t                c1_leaf;
  level_t               c1_level;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < NUM_FWD; i++) begin
      seen = seen || clear_r[i][addr1.book];
      cleared_since[i] = seen;
    end
    fwd_leaf  = c1_leaf_hit_r & ~cleared_since;
    fwd_level = c1_level_hit_r;
  end

  // The summary flops lag a clear by two cycles, so a clear still on its way
  // hides the RAM word as well.
  assign summary_live = summary_r[addr1.book][addr1.tick.block] && !cleared_since[CLEAR_DUE];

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
      c1_level = c3_level_r;
    end else if (fwd_level[FWD_DONE]) begin
      c1_level = c4_level_r;
    end else begin
      c1_level = level_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_op_r        <= c1_op_r;
    c2_level_r     <= c1_level;
    c2_leaf_r      <= c1_leaf;
    c2_bit_r       <= c1_leaf[addr1.tick.pos];
    c2_fwd_level_r <= fwd_level[FWD_NEXT];
    c2_fwd_leaf_r  <= fwd_leaf[FWD_NEXT];
    if (!i_rst_n) begin
      c2_op_r.valid <= 1'b0;
    end
  end

  // ADD
  leaf_t    leaf_old;
  logic     bit_old;
  level_t   level_raw;
  qsum_t    qty_step;
  count_t   count_step;
  qsum_t    qty_sum;
  count_t   count_sum;
  level_t   level_new;
  logic     occupied;
  leaf_t    leaf_new;
  summary_t summary_new;

  assign leaf_old = c2_fwd_leaf_r ? c3_leaf_r : c2_leaf_r;
  assign bit_old = c2_fwd_leaf_r ? c3_leaf_r[addr2.tick.pos] : c2_bit_r;
  assign level_raw = c2_fwd_level_r ? c3_level_r : c2_level_r;

  assign qty_step = {{(QSUM_W - QTY_W - 1) {c2_op_r.qty_delta[QTY_W]}}, c2_op_r.qty_delta};
  assign count_step = {{(COUNT_W - 2) {c2_op_r.count_delta[1]}}, c2_op_r.count_delta};
  assign qty_sum = level_raw.qty + qty_step;
  assign count_sum = level_raw.count + count_step;

  // The leaf bit selects the sum late, so the adders start from the raw word
  assign level_new.qty = bit_old ? qty_sum : qty_step;
  assign level_new.count = bit_old ? count_sum : count_step;
  assign occupied = (level_new.count != '0);

  always_comb begin
    leaf_new                 = leaf_old;
    leaf_new[addr2.tick.pos] = occupied;
  end

  // SUMMARY
  // Clears reach the flops two cycles late, in step with the ops, so every
  // summary word sent out is the one after its own op.
  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      summary_nxt[b] = clear_r[CLEAR_DUE][b] ? '0 : summary_r[b];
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

  // WRITE BACK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r <= 1'b0;
    end else begin
      c3_valid_r <= c2_op_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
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
      .i_rd_en  (i_lop.valid),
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
      .i_rd_en  (i_lop.valid),
      .i_rd_addr({addr0.book, addr0.tick.block}),
      .o_rd_data(leaf_rd),
      .i_wr_en  (c3_valid_r),
      .i_wr_addr({addr3.book, addr3.tick.block}),
      .i_wr_data(c3_leaf_r)
  );

  // OUTPUTS
  always_comb begin
    o_upd.valid      = c3_valid_r;
    o_upd.book       = c3_book_r;
    o_upd.side       = SIDE;
    o_upd.price      = c3_price_r;
    o_upd.qty        = c3_level_r.qty;
    o_upd.count      = c3_level_r.count;
    o_occ.valid      = c3_valid_r;
    o_occ.book       = c3_book_r;
    o_occ.side       = SIDE;
    o_occ.leaf_index = addr3.tick.block;
    o_occ.leaf       = c3_leaf_r;
    o_occ.summary    = c3_summary_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                           c2_from_ram_r;  // c2_level_r came from the level RAM
  level_addr_t                    c4_addr_r;
  logic        [        QSUM_W:0] qty_floor;
  logic        [       COUNT_W:0] count_floor;
  logic                           leaf_rd_live;
  logic                           level_rd_live;
  summary_t                       shadow_summary;
  leaf_t       [SUMMARY_BITS-1:0] shadow_leaf_r;

  always_ff @(posedge i_clk) begin
    c2_from_ram_r <= !fwd_level[FWD_WRITE] && !fwd_level[FWD_DONE];
    c4_addr_r     <= addr3;
  end

  assign qty_floor = {1'b0, bit_old ? level_raw.qty : '0} + {qty_step[QSUM_W-1], qty_step};
  assign count_floor = {1'b0, bit_old ? level_raw.count : '0} + {count_step[COUNT_W-1], count_step};
  assign leaf_rd_live = !$isunknown(leaf_rd) && (leaf_rd != '0);
  assign level_rd_live = !$isunknown(c2_level_r) && (c2_level_r.count != '0);

  // Leaf words of the tracked book as the summary flops should see them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_r[CLEAR_DUE][TRACK_BOOK]) begin
      shadow_leaf_r <= '0;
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

  a_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lop.valid |-> i_lop.side == SIDE);
  a_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lop.valid |-> !$isunknown(i_lop));
  a_level_hit_in_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c1_level_hit_r & ~c1_leaf_hit_r) == '0);
  a_hit_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c1_leaf_hit_r != '0) |-> c1_op_r.valid);
  a_fwd_done_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_level[FWD_DONE] |-> c4_addr_r == addr1);
  a_live_leaf_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c1_op_r.valid && (fwd_leaf[FWD_DONE:FWD_WRITE] == '0) && summary_live |-> leaf_rd_live)
  else $error("qlb_ladder_side: summary bit set over an empty or unwritten leaf word");
  a_live_level_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_op_r.valid && bit_old && !c2_fwd_level_r && c2_from_ram_r |-> level_rd_live)
  else $error("qlb_ladder_side: leaf bit set over an empty or unwritten level");
  a_count_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_op_r.valid |-> !count_floor[COUNT_W])
  else $error("qlb_ladder_side: order count below zero");
  a_qty_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_op_r.valid |-> !qty_floor[QSUM_W])
  else $error("qlb_ladder_side: quantity below zero");
  a_empty_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_op_r.valid && !occupied |-> level_new.qty == '0)
  else $error("qlb_ladder_side: quantity left on a level without orders");
  a_leaf_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c3_valid_r |-> c3_leaf_r[addr3.tick.pos] == (c3_level_r.count != '0));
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
