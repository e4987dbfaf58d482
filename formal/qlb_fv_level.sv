// A level record of the ladder equals the sum of the operations applied to that level.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_level
  import qlb_pkg::*;
#(
    parameter int LATENCY = 3,  // ladder op to level update
    parameter int CHECK_BOOK = 0,  // simulation only, formal picks any
    parameter int CHECK_SIDE = 0,
    parameter int CHECK_TICK = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input slot_meta_t i_meta,
    input lop_t       i_lop,
    input rb_add_t    i_rb_add,
    input walk_done_t i_walk_done,
    input lvl_upd_t   i_upd
);

  // CHECKED LEVEL
  book_t check_book;
  side_e check_side;
  tick_t check_tick;

`ifdef FORMAL
  // Unreset flops that hold their value start from any state, which makes
  // them the symbolic level of the proof.
  book_t any_book_r;
  side_e any_side_r;
  tick_t any_tick_r;

  always_ff @(posedge i_clk) begin
    any_book_r <= any_book_r;
    any_side_r <= any_side_r;
    any_tick_r <= any_tick_r;
  end

  assign check_book = any_book_r;
  assign check_side = any_side_r;
  assign check_tick = any_tick_r;
`else
  assign check_book = book_t'(CHECK_BOOK);
  assign check_side = side_e'(CHECK_SIDE);
  assign check_tick = tick_t'(CHECK_TICK);
`endif

  // WINDOW BASE
  logic   instr_cmd;
  logic   clear;
  price_t base_r;
  price_t base_nxt;

  assign instr_cmd = i_meta.valid && i_meta.bcmd.valid && i_meta.bcmd.ok
      && (i_meta.bcmd.book == check_book) && ((i_meta.bcmd.kind == BCMD_ADD_INSTR)
      || (i_meta.bcmd.kind == BCMD_REMOVE_INSTR));
  assign clear = instr_cmd || (i_meta.valid && i_meta.clear && (i_meta.book == check_book));

  always_comb begin
    base_nxt = base_r;
    if (instr_cmd && (i_meta.bcmd.kind == BCMD_ADD_INSTR)) begin
      base_nxt = i_meta.bcmd.base;
    end
  end

  // SHADOW LEVEL
  // Sums wrap at the width of the level fields, as the RAM does
  logic   [PRICE_W:0] offset;
  logic               hit;
  qsum_t              qty_step;
  count_t             count_step;
  qsum_t              qty_r;
  qsum_t              qty_nxt;
  count_t             count_r;
  count_t             count_nxt;

  assign offset = {1'b0, i_lop.price} - {1'b0, base_nxt};
  assign hit = i_lop.valid && (i_lop.book == check_book) && (i_lop.side == check_side)
      && (offset < (PRICE_W + 1)'(NUM_TICKS)) && (i_lop.price[TICK_W-1:0] == check_tick);
  assign qty_step = QSUM_W'(i_lop.qty_delta);
  assign count_step = COUNT_W'(i_lop.count_delta);

  always_comb begin
    qty_nxt   = clear ? '0 : qty_r;
    count_nxt = clear ? '0 : count_r;
    if (hit) begin
      qty_nxt   = qty_nxt + qty_step;
      count_nxt = count_nxt + count_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r  <= '0;
      qty_r   <= '0;
      count_r <= '0;
    end else begin
      base_r  <= base_nxt;
      qty_r   <= qty_nxt;
      count_r <= count_nxt;
    end
  end

  // EXPECTED RECORD
  logic   [LATENCY-1:0] hit_r;
  qsum_t  [LATENCY-1:0] expect_qty_r;
  count_t [LATENCY-1:0] expect_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= {hit_r[LATENCY-2:0], hit};
    end
  end

  always_ff @(posedge i_clk) begin
    expect_qty_r   <= {expect_qty_r[LATENCY-2:0], qty_nxt};
    expect_count_r <= {expect_count_r[LATENCY-2:0], count_nxt};
  end

  logic seen;
  logic record_match;

  assign seen = i_upd.valid && (i_upd.book == check_book) && (i_upd.side == check_side)
      && (i_upd.price[TICK_W-1:0] == check_tick);
  assign record_match = (seen == hit_r[LATENCY-1]) && (!seen
      || ((i_upd.qty == expect_qty_r[LATENCY-1]) && (i_upd.count == expect_count_r[LATENCY-1])));

  // ENVIRONMENT
  // The order table sends ops in the two cycles of a slot, both of a slot on
  // one side and the second only as the add of a price-moving modify, and its
  // orders keep every level at a non-negative count whose quantity is zero
  // exactly when the count is.
  logic  slot_r;
  logic  slot_op_r;
  side_e slot_side_r;
  logic  env_spacing;
  logic  env_op_slot;
  logic  env_op_side;
  logic  env_level;
  logic  env_count_step;
  logic  env_second_add;
  logic  env_base;
  logic  env_no_slide;
  logic  env_no_rebuild;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r    <= 1'b0;
      slot_op_r <= 1'b0;
    end else begin
      slot_r    <= i_meta.valid;
      slot_op_r <= i_meta.valid && i_lop.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_side_r <= i_lop.side;
  end

  assign env_spacing = !(i_meta.valid && slot_r);
  assign env_op_slot = !i_lop.valid || i_meta.valid || slot_r;
  assign env_op_side = !(i_lop.valid && !i_meta.valid && slot_op_r) || (i_lop.side == slot_side_r);
  assign env_level = !hit || (!count_nxt[COUNT_W-1] && !qty_nxt[QSUM_W-1]
      && ((count_nxt == '0) == (qty_nxt == '0)));
  assign env_count_step = !i_lop.valid || (i_lop.count_delta != -2'sd2);
  assign env_second_add = !(i_lop.valid && !i_meta.valid) || (i_lop.count_delta == 2'sd1);
  assign env_base = !(i_meta.valid && i_meta.bcmd.valid) || (i_meta.bcmd.base[LEAF_W-1:0] == '0);

  // No window slides, so the ladder issues no folds or summary reads. A fold
  // writes levels rebuilt from the order table's walk, which is not modelled.
  assign env_no_slide = !(i_meta.valid && i_meta.bcmd.valid && (i_meta.bcmd.kind == BCMD_SLIDE));
  assign env_no_rebuild = !i_rb_add.valid && !i_walk_done.valid;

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
`endif  m_spacing :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_spacing);
  m_op_slot :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_op_slot);
  m_op_side :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_op_side);
  m_level :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_level);
  m_count_step :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_count_step);
  m_second_add :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_second_add);
  m_base :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_base);
  m_no_slide :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_no_slide);
  m_no_rebuild :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_no_rebuild);

  a_level_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_match);

  c_level :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seen && (i_upd.count == count_t'(2)));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind qlb_ladder qlb_fv_level u_fv_level (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_meta     (i_meta),
    .i_lop      (i_lop),
    .i_rb_add   (i_rb_add),
    .i_walk_done(i_walk_done),
    .i_upd      (o_upd)
);
