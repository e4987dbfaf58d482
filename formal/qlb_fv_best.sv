// Bests of the best tracker against the occupancy that the ladder holds.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_best
  import qlb_pkg::*;
#(
    parameter int CHECK_BOOK = 0,                // simulation only, formal picks any
    parameter int CHECK_SIDE = 0,                // one proof task each
    parameter int BASE_W     = PRICE_W - LEAF_W
) (
    input logic i_clk,
    input logic i_rst_n,
    // LADDER INPUT
    input slot_meta_t i_meta,
    input lop_t i_lop,
    // LADDER OCCUPANCY
    input logic [1:0][NUM_BOOKS-1:0][SUMMARY_BITS-1:0] i_summary,
    input logic [LEAF_BITS-1:0] i_bid_leaf[NUM_BOOKS*SUMMARY_BITS],
    input logic [LEAF_BITS-1:0] i_ask_leaf[NUM_BOOKS*SUMMARY_BITS],
    input logic [NUM_BOOKS-1:0][BASE_W-1:0] i_base,  // window base in leaf words
    // BEST TRACKER
    input logic [NUM_BOOKS-1:0][1:0] i_best_valid,
    input tick_t [NUM_BOOKS-1:0][1:0] i_best_offset,
    input price_t [NUM_BOOKS-1:0] i_best_base,
    input logic [1:0][NUM_BOOKS-1:0] i_window,  // flags of the slot in stage 4
    input slot_meta_t i_commit_meta,
    input book_token_t i_token
);

  localparam int DELAY = 4;  // ladder summary to the tracker's committed state

  typedef logic [SUMMARY_BITS-1:0] summary_t;
  typedef logic [LEAF_BITS-1:0] leaf_t;
  typedef logic [SUMMARY_W-1:0] block_index_t;
  typedef logic [LEAF_W-1:0] bit_index_t;

  typedef struct packed {
    logic   found;
    price_t price;
  } best_t;

  // CHECKED BOOK AND SIDE
  book_t check_book;
  side_e check_side;

`ifdef FORMAL
  // An unreset flop that holds its value starts from any state, which makes
  // it the symbolic book of the proof.
  book_t any_book_r;

  always_ff @(posedge i_clk) begin
    any_book_r <= any_book_r;
  end

  assign check_book = any_book_r;
`else
  assign check_book = book_t'(CHECK_BOOK);
`endif
  assign check_side = side_e'(CHECK_SIDE);

  // LADDER STATE
  // The leaf RAM takes the word of an op one cycle after the summary flops
  // take its bit, so the summary is registered once to line up. The base is
  // taken as the op classified two cycles before the summary saw it, because
  // a command sets it in its own slot, ahead of the ops of that slot.
  localparam int BASE_LAG = 3;

  summary_t                            summary_r;
  logic     [BASE_LAG-1:0][BASE_W-1:0] base_lag_r;
  logic     [  BASE_W-1:0]             base_r;

  always_ff @(posedge i_clk) begin
    summary_r  <= i_summary[check_side][check_book];
    base_lag_r <= {base_lag_r[BASE_LAG-2:0], i_base[check_book]};
  end

  assign base_r = base_lag_r[BASE_LAG-1];

  leaf_t [SUMMARY_BITS-1:0] leaf;

  always_comb begin
    for (int block = 0; block < SUMMARY_BITS; block++) begin
      leaf[block] = (check_side == SIDE_ASK) ? i_ask_leaf[{check_book, block_index_t'(block)}]
          : i_bid_leaf[{check_book, block_index_t'(block)}];
    end
  end

  // TRUE BEST
  // A level is live when its summary bit and its leaf bit are both set. The
  // bid best is the live level furthest from the window base, the ask best
  // the nearest.
  best_t        ladder_best;
  block_index_t base_block;
  block_index_t best_block;
  block_index_t best_position;
  bit_index_t   best_bit;

  always_comb begin
    logic block_found;
    logic bit_found;
    base_block    = base_r[SUMMARY_W-1:0];
    block_found   = 1'b0;
    best_block    = '0;
    best_position = '0;
    for (int position = 0; position < SUMMARY_BITS; position++) begin
      block_index_t block;
      block = base_block + block_index_t'(position);
      if (summary_r[block] && (leaf[block] != '0)) begin
        if ((check_side == SIDE_BID) || !block_found) begin
          best_block    = block;
          best_position = block_index_t'(position);
        end
        block_found = 1'b1;
      end
    end

    bit_found = 1'b0;
    best_bit  = '0;
    for (int position = 0; position < LEAF_BITS; position++) begin
      if (leaf[best_block][position]) begin
        if ((check_side == SIDE_BID) || !bit_found) begin
          best_bit = bit_index_t'(position);
        end
        bit_found = 1'b1;
      end
    end

    ladder_best.found = block_found;
    ladder_best.price = block_found ? ({base_r, LEAF_W'(0)} + PRICE_W'({best_position, best_bit}))
        : '0;
  end

  // The true best of each cycle is kept until the tracker's state of that
  // cycle is committed, DELAY - 1 cycles later.
  // The lagged base is first valid in the fourth cycle after reset.
  best_t [DELAY-2:0] ladder_best_r;
  logic [DELAY-2:0] ladder_live_r;
  logic [BASE_LAG-1:0] state_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_live_r  <= '0;
      ladder_live_r <= '0;
    end else begin
      state_live_r  <= {state_live_r[BASE_LAG-2:0], 1'b1};
      ladder_live_r <= {ladder_live_r[DELAY-3:0], state_live_r[BASE_LAG-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    ladder_best_r <= {ladder_best_r[DELAY-3:0], ladder_best};
  end

  best_t expect_best;
  logic  expect_live;

  assign expect_best = ladder_best_r[DELAY-2];
  assign expect_live = ladder_live_r[DELAY-2];

  // TRACKER STATE
  best_t tracker_best;
  logic  tracker_found;

  assign tracker_found      = i_best_valid[check_book][check_side];
  assign tracker_best.found = tracker_found;
  assign tracker_best.price = tracker_found
      ? (i_best_base[check_book] + PRICE_W'(i_best_offset[check_book][check_side])) : '0;

  // TOKEN
  // A token is registered from the same next state as the tracker, so it
  // carries the state of its own cycle, with the window flags of its slot.
  logic  [1:0] window_r;
  logic        token_checked;
  best_t       token_best;

  always_ff @(posedge i_clk) begin
    window_r[SIDE_BID] <= i_window[SIDE_BID][check_book];
    window_r[SIDE_ASK] <= i_window[SIDE_ASK][check_book];
  end

  assign token_checked = i_token.valid && i_token.book_valid && (i_token.book == check_book)
      && expect_live;

  always_comb begin
    if (check_side == SIDE_ASK) begin
      token_best.found = i_token.ask_valid;
      token_best.price = i_token.ask;
    end else begin
      token_best.found = i_token.bid_valid;
      token_best.price = i_token.bid;
    end
  end

  // ENVIRONMENT
  // The order table sends a slot at most every other cycle, and the ops of a
  // slot in its two cycles, on one side, with only the add of a price-moving
  // modify in the second cycle.
  logic  meta_r;
  logic  lop_r;
  side_e lop_side_r;
  logic  env_spacing;
  logic  env_op_slot;
  logic  env_op_side;
  logic  env_second_add;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= 1'b0;
      lop_r  <= 1'b0;
    end else begin
      meta_r <= i_meta.valid;
      lop_r  <= i_lop.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    lop_side_r <= i_lop.side;
  end

  assign env_spacing    = !(meta_r && i_meta.valid);
  assign env_op_slot    = !i_lop.valid || i_meta.valid || meta_r;
  assign env_op_side    = !(i_lop.valid && lop_r && meta_r) || (i_lop.side == lop_side_r);
  assign env_second_add = !(i_lop.valid && !i_meta.valid) || (i_lop.count_delta == 2'sd1);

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
  m_second_add :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_second_add);

  // COVERS
  logic  slide_commit_r;
  logic  token_seen_r;
  best_t token_best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slide_commit_r <= 1'b0;
      token_seen_r   <= 1'b0;
    end else begin
      slide_commit_r <= i_commit_meta.valid && i_commit_meta.bcmd.valid && i_commit_meta.bcmd.ok
          && (i_commit_meta.bcmd.kind == BCMD_SLIDE) && (i_commit_meta.bcmd.book == check_book);
      if (token_checked) begin
        token_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (token_checked) begin
      token_best_r <= token_best;
    end
  end

  logic worse_best;

  assign worse_best = (check_side == SIDE_BID) ? (token_best.price < token_best_r.price)
      : (token_best.price > token_best_r.price);

  a_best_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !expect_live || (tracker_best == expect_best));
  a_token_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !token_checked || (window_r[check_side] ? !token_best.found : (token_best == expect_best)));


  c_slide_shift :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      slide_commit_r && expect_live && tracker_best.found);
  c_next_best :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      token_checked && token_seen_r && token_best_r.found && token_best.found && worse_best);
  c_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) token_checked && window_r[check_side]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
