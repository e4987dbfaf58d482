// Per-side level RAMs with read-modify-write forwarding and occupancy.
module qlb_ladder
  import qlb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  slot_meta_t i_meta,
    input  lop_t       i_lop,
    // Same two-cycle slot framing as the input, delayed by the pipeline
    output slot_meta_t o_meta,
    output lvl_upd_t   o_upd,
    output occ_upd_t   o_occ,
    output cnt_evt_t   o_cnt
);

  localparam int LATENCY = 3;  // i_lop to o_upd, matched by o_meta
  localparam int BASE_W = PRICE_W - LEAF_W;  // window base in leaf words
  localparam int HIGH_W = PRICE_W - TICK_W + 1;  // window number with a carry

  typedef logic [BASE_W-1:0] base_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [SUMMARY_W-1:0] leaf_index_t;

  // Equality on the upper price bits and a compare on the block bits keep the
  // check shallow enough to share a cycle with the RAM read.
  function automatic logic in_window(base_t price, base_t base);
    high_t price_high;
    high_t base_high;
    leaf_index_t price_block;
    leaf_index_t base_block;
    price_high  = {1'b0, price[BASE_W-1:SUMMARY_W]};
    base_high   = {1'b0, base[BASE_W-1:SUMMARY_W]};
    price_block = price[SUMMARY_W-1:0];
    base_block  = base[SUMMARY_W-1:0];
    return ((price_high == base_high) && (price_block >= base_block))
        || ((price_high == base_high + 1'b1) && (price_block < base_block));
  endfunction

  // BOOK COMMANDS
  logic                      instr_cmd;
  logic                      base_set;
  book_vec_t                 clear;
  base_t     [NUM_BOOKS-1:0] base_r;
  base_t     [NUM_BOOKS-1:0] base_nxt;

  assign instr_cmd = i_meta.valid && i_meta.bcmd.valid && i_meta.bcmd.ok
      && ((i_meta.bcmd.kind == BCMD_ADD_INSTR) || (i_meta.bcmd.kind == BCMD_REMOVE_INSTR));
  assign base_set = instr_cmd && (i_meta.bcmd.kind == BCMD_ADD_INSTR);

  always_comb begin
    clear = '0;
    if (instr_cmd) begin
      clear[i_meta.bcmd.book] = 1'b1;
    end
    if (i_meta.valid && i_meta.clear) begin
      clear[i_meta.book] = 1'b1;
    end
  end

  always_comb begin
    base_nxt = base_r;
    if (base_set) begin
      base_nxt[i_meta.bcmd.book] = i_meta.bcmd.base[PRICE_W-1:LEAF_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
    end else begin
      base_r <= base_nxt;
    end
  end

  // WINDOW
  // The first op of a slot sees a base set by its own slot.
  base_t op_base;
  logic  op_in_window;
  lop_t  bid_lop;
  lop_t  ask_lop;

  assign op_base = base_nxt[i_lop.book];
  assign op_in_window = in_window(i_lop.price[PRICE_W-1:LEAF_W], op_base);

  always_comb begin
    bid_lop       = i_lop;
    ask_lop       = i_lop;
    bid_lop.valid = i_lop.valid && op_in_window && (i_lop.side == SIDE_BID);
    ask_lop.valid = i_lop.valid && op_in_window && (i_lop.side == SIDE_ASK);
  end

  // SIDES
  lvl_upd_t bid_upd;
  lvl_upd_t ask_upd;
  occ_upd_t bid_occ;
  occ_upd_t ask_occ;

  qlb_ladder_side #(
      .SIDE(SIDE_BID)
  ) u_bid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_lop  (bid_lop),
      .o_upd  (bid_upd),
      .o_occ  (bid_occ)
  );

  qlb_ladder_side #(
      .SIDE(SIDE_ASK)
  ) u_ask (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_lop  (ask_lop),
      .o_upd  (ask_upd),
      .o_occ  (ask_occ)
  );

  assign o_upd = ask_upd.valid ? ask_upd : bid_upd;
  assign o_occ = ask_occ.valid ? ask_occ : bid_occ;

  // SLOT DELAY
  slot_meta_t [LATENCY-1:0] meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
    end else begin
      meta_r <= {meta_r[LATENCY-2:0], i_meta};
    end
  end

  assign o_meta = meta_r[LATENCY-1];

  // No count sources until window slides are built
  assign o_cnt  = '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  last_meta_valid_r;
  logic  last_lop_valid_r;
  side_e last_lop_side_r;
  logic  last_out_valid_r;

  always_ff @(posedge i_clk) begin
    last_meta_valid_r <= i_meta.valid;
    last_lop_valid_r  <= i_lop.valid;
    last_lop_side_r   <= i_lop.side;
    last_out_valid_r  <= o_meta.valid;
  end

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid |=> !i_meta.valid)
  else $error("qlb_ladder: slots closer than two cycles");
  a_op_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lop.valid |-> i_meta.valid || last_meta_valid_r)
  else $error("qlb_ladder: ladder op outside a slot");
  a_slot_one_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lop.valid && last_lop_valid_r && last_meta_valid_r |-> i_lop.side == last_lop_side_r);
  a_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      base_set |-> i_meta.bcmd.base[LEAF_W-1:0] == '0)
  else $error("qlb_ladder: window base not a multiple of a leaf word");
  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bid_upd.valid && ask_upd.valid));
  a_occ_with_upd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_occ.valid == o_upd.valid);
  a_out_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_meta.valid |=> !o_meta.valid);
  a_upd_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd.valid |-> o_meta.valid || last_out_valid_r);
`endif

endmodule
