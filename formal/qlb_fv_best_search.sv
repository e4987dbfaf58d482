// Best search result against the summary it was given and the leaf words it should read.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_best_search
  import qlb_pkg::*;
#(
    parameter int CHECK_BOOK  = 0,  // simulation only, formal picks any
    parameter int CHECK_SIDE  = 0,
    parameter int CHECK_BLOCK = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input occ_upd_t i_occ,
    input logic [SUMMARY_W-1:0] i_base_leaf,
    input logic [LEAF_BITS-1:0] i_read_leaf,  // leaf word the search encodes
`ifdef FORMAL
    input logic [LEAF_BITS-1:0] i_bid_mem[NUM_BOOKS*SUMMARY_BITS],
    input logic [LEAF_BITS-1:0] i_ask_mem[NUM_BOOKS*SUMMARY_BITS],
`endif
    input logic i_valid,
    input book_t i_book,
    input side_e i_side,
    input logic i_found,
    input tick_t i_offset
);

  typedef logic [SUMMARY_BITS-1:0] summary_t;
  typedef logic [LEAF_BITS-1:0] leaf_t;
  typedef logic [SUMMARY_W-1:0] block_index_t;
  typedef logic [LEAF_W-1:0] bit_index_t;

  // CHECKED BOOK, SIDE AND BLOCK
  book_t        check_book;
  side_e        check_side;
  block_index_t check_block;

`ifdef FORMAL
  // Unreset flops that hold their value start from any state, which makes
  // them the symbolic constants of the proof.
  book_t        any_book_r;
  side_e        any_side_r;
  block_index_t any_block_r;

  always_ff @(posedge i_clk) begin
    any_book_r  <= any_book_r;
    any_side_r  <= any_side_r;
    any_block_r <= any_block_r;
  end

  assign check_book  = any_book_r;
  assign check_side  = any_side_r;
  assign check_block = any_block_r;
`else
  assign check_book  = book_t'(CHECK_BOOK);
  assign check_side  = side_e'(CHECK_SIDE);
  assign check_block = block_index_t'(CHECK_BLOCK);
`endif

  // UPDATE PIPELINE
  // Summary and base of each update, lined up with the leaf encode two
  // cycles later.
  logic         [1:0] valid_r;
  book_t        [1:0] book_r;
  side_e        [1:0] side_r;
  summary_t     [1:0] summary_r;
  block_index_t [1:0] base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_occ.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    book_r    <= {book_r[0], i_occ.book};
    side_r    <= {side_r[0], i_occ.side};
    summary_r <= {summary_r[0], i_occ.summary};
    base_r    <= {base_r[0], i_base_leaf};
  end

  // EXPECTED RESULT
  // Offsets count from the window base. The bid best is the highest one.
  logic         expect_found;
  block_index_t expect_block;
  block_index_t expect_position;
  bit_index_t   expect_bit;
  logic         leaf_any;

  always_comb begin
    expect_found    = 1'b0;
    expect_block    = '0;
    expect_position = '0;
    for (int position = 0; position < SUMMARY_BITS; position++) begin
      block_index_t block;
      block = block_index_t'(position) + base_r[1];
      if (summary_r[1][block]) begin
        if ((side_r[1] == SIDE_BID) || !expect_found) begin
          expect_block    = block;
          expect_position = block_index_t'(position);
        end
        expect_found = 1'b1;
      end
    end

    leaf_any   = 1'b0;
    expect_bit = '0;
    for (int position = 0; position < LEAF_BITS; position++) begin
      if (i_read_leaf[position]) begin
        if ((side_r[1] == SIDE_BID) || !leaf_any) begin
          expect_bit = bit_index_t'(position);
        end
        leaf_any = 1'b1;
      end
    end
  end

  logic  result_valid_r;
  book_t result_book_r;
  side_e result_side_r;
  logic  result_found_r;
  logic  result_leaf_any_r;
  tick_t result_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= valid_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    result_book_r   <= book_r[1];
    result_side_r   <= side_r[1];
    result_found_r    <= expect_found;
    result_leaf_any_r <= leaf_any;
    result_offset_r <= expect_found ? {expect_position, expect_bit} : '0;
  end

  // SHADOW OCCUPANCY
  // Summary of the checked book and side, and the newest leaf word of the
  // checked block, both as they stand after each update and lined up with
  // its leaf encode
  logic           occ_checked;
  logic           block_update;
  summary_t       shadow_summary_r;
  leaf_t          shadow_leaf_r;
  leaf_t          shadow_leaf_nxt;
  logic           leaf_written_r;
  logic           leaf_written_nxt;
  leaf_t    [1:0] after_leaf_r;
  logic     [1:0] after_written_r;

  assign occ_checked = i_occ.valid && (i_occ.book == check_book) && (i_occ.side == check_side);
  assign block_update = occ_checked && (i_occ.leaf_index == check_block);
  assign shadow_leaf_nxt = block_update ? i_occ.leaf : shadow_leaf_r;
  assign leaf_written_nxt = leaf_written_r || block_update;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_summary_r <= '0;
      leaf_written_r   <= 1'b0;
      after_written_r  <= '0;
    end else begin
      if (occ_checked) begin
        shadow_summary_r <= i_occ.summary;
      end
      leaf_written_r  <= leaf_written_nxt;
      after_written_r <= {after_written_r[0], leaf_written_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    shadow_leaf_r <= shadow_leaf_nxt;
    after_leaf_r  <= {after_leaf_r[0], shadow_leaf_nxt};
  end

  logic leaf_checked;

  assign leaf_checked = valid_r[1] && expect_found && (book_r[1] == check_book)
      && (side_r[1] == check_side) && (expect_block == check_block);

  // ENVIRONMENT
  // Every summary the ladder sends is its running summary with the bit of
  // the updated block following that block's leaf word. A clear of the book
  // only drops summary bits, so any summary bit that the update does not set
  // must have been set before or be clear.
  logic env_summary;

  assign env_summary = !occ_checked
      || ((i_occ.summary[i_occ.leaf_index] == (|i_occ.leaf))
      && (((i_occ.summary & ~shadow_summary_r) & ~(summary_t'(1) << i_occ.leaf_index)) == '0));

  // LEAF RAM WORD
  // The RAM takes a word one cycle after it arrives, so it holds the shadow
  // of the cycle before.
  leaf_t shadow_leaf_d_r;
  logic  leaf_written_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_written_d_r <= 1'b0;
    end else begin
      leaf_written_d_r <= leaf_written_r;
    end
  end

  always_ff @(posedge i_clk) begin
    shadow_leaf_d_r <= shadow_leaf_r;
  end

  // The offset is compared only over a live leaf word. a_leaf_occupied shows
  // that the leaf word of any block holds when the search picks it.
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
  m_checked_side :
  assume property (@(posedge i_clk) check_side == i_side);

  // Induction strengthening on the leaf RAM word of the checked block
  leaf_t mem_word;

  assign mem_word = (check_side == SIDE_ASK) ? i_ask_mem[{check_book, check_block}]
      : i_bid_mem[{check_book, check_block}];

  a_mem_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !leaf_written_d_r || (mem_word == shadow_leaf_d_r));
  a_summary_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !shadow_summary_r[check_block] || (leaf_written_r && (shadow_leaf_r != '0)));
`endif  m_summary :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_summary);
  m_own_side :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_occ.valid || (i_occ.side == i_side));

  a_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid == result_valid_r) && (!i_valid || ((i_book == result_book_r)
      && (i_side == result_side_r) && (i_found == result_found_r)
      && (!result_leaf_any_r || (i_offset == result_offset_r)))));
  a_leaf_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !leaf_checked || (after_written_r[1] && (i_read_leaf == after_leaf_r[1])));
  a_leaf_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !leaf_checked || leaf_any);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// Simulation binds the checker from the testbench, without the RAM arrays
`ifdef FORMAL
bind qlb_best_search qlb_fv_best_search u_fv_best_search (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_occ      (i_occ),
    .i_base_leaf(i_base_leaf),
    .i_read_leaf(read_leaf),
    .i_bid_mem  (u_leaf.mem_r),
    .i_ask_mem  (u_leaf.mem_r),
    .i_valid    (o_valid),
    .i_book     (o_book),
    .i_side     (SIDE),
    .i_found    (o_found),
    .i_offset   (o_offset)
);
`endif
