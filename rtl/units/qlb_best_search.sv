// Best-level search of one side after each occupancy update.
module qlb_best_search
  import qlb_pkg::*;
#(
    parameter side_e SIDE = SIDE_BID
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  occ_upd_t                 i_occ,        // updates of this side only
    input  logic     [SUMMARY_W-1:0] i_base_leaf,  // window base block of i_occ.book
    output logic                     o_valid,
    output book_t                    o_book,
    output logic                     o_found,
    output tick_t                    o_offset      // best level counted from the window base
);

  localparam int RAM_DEPTH = NUM_BOOKS * SUMMARY_BITS;
  localparam int RAM_ADDR_W = BOOK_W + SUMMARY_W;

  typedef logic [SUMMARY_BITS-1:0] summary_t;
  typedef logic [LEAF_BITS-1:0] leaf_t;
  typedef logic [SUMMARY_W-1:0] block_index_t;

  function automatic summary_t reverse_summary(summary_t word);
    summary_t result;
    for (int bit_index = 0; bit_index < SUMMARY_BITS; bit_index++) begin
      result[bit_index] = word[SUMMARY_BITS-1-bit_index];
    end
    return result;
  endfunction

  function automatic leaf_t reverse_leaf(leaf_t word);
    leaf_t result;
    for (int bit_index = 0; bit_index < LEAF_BITS; bit_index++) begin
      result[bit_index] = word[LEAF_BITS-1-bit_index];
    end
    return result;
  endfunction

  // STAGE 1: WINDOW SPLIT
  // Blocks below the base block sit at the top of the window. Both halves are
  // turned so that a highest-one search finds the best block, which for the
  // ask side means bit reversal.
  summary_t     below_base;
  summary_t     low_blocks;
  summary_t     high_blocks;
  summary_t     first_nxt;
  summary_t     second_nxt;

  logic         occ_valid_r;
  book_t        occ_book_r;
  block_index_t occ_leaf_index_r;
  leaf_t        occ_leaf_r;
  block_index_t occ_base_leaf_r;
  summary_t     first_r;  // searched before second_r
  summary_t     second_r;

  always_comb begin
    for (int position = 0; position < SUMMARY_BITS; position++) begin
      below_base[position] = (position < int'(i_base_leaf));
    end
    low_blocks  = i_occ.summary & below_base;
    high_blocks = i_occ.summary & ~below_base;
    if (SIDE == SIDE_BID) begin
      first_nxt  = low_blocks;
      second_nxt = high_blocks;
    end else begin
      first_nxt  = reverse_summary(high_blocks);
      second_nxt = reverse_summary(low_blocks);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_valid_r <= 1'b0;
    end else begin
      occ_valid_r <= i_occ.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    occ_book_r       <= i_occ.book;
    occ_leaf_index_r <= i_occ.leaf_index;
    occ_leaf_r       <= i_occ.leaf;
    occ_base_leaf_r  <= i_base_leaf;
    first_r          <= first_nxt;
    second_r         <= second_nxt;
  end

  // STAGE 2: SUMMARY ENCODE AND LEAF READ
  logic                          first_any;
  logic                          second_any;
  block_index_t                  first_index;
  block_index_t                  second_index;
  block_index_t                  turned_index;
  block_index_t                  best_block;
  logic         [RAM_ADDR_W-1:0] leaf_addr;
  logic         [RAM_ADDR_W-1:0] write_addr;
  logic                          rd_en;
  leaf_t                         rd_data;

  qlb_best_msb #(
      .WIDTH(SUMMARY_BITS)
  ) u_first_msb (
      .i_word (first_r),
      .o_any  (first_any),
      .o_index(first_index)
  );

  qlb_best_msb #(
      .WIDTH(SUMMARY_BITS)
  ) u_second_msb (
      .i_word (second_r),
      .o_any  (second_any),
      .o_index(second_index)
  );

  assign turned_index = first_any ? first_index : second_index;
  assign best_block   = (SIDE == SIDE_ASK) ? ~turned_index : turned_index;
  assign leaf_addr    = {occ_book_r, best_block};
  assign write_addr   = {occ_book_r, occ_leaf_index_r};

  // The leaf word is written one cycle after it arrives, in the same cycle as
  // the read of its own search. That search takes it from the forward path,
  // and the next update is written only after the read, so each search sees
  // exactly the occupancy after its own update.
  assign rd_en        = occ_valid_r && (first_any || second_any);

  qlb_ram_1r1w #(
      .WIDTH(LEAF_BITS),
      .DEPTH(RAM_DEPTH)
  ) u_leaf (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(leaf_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (occ_valid_r),
      .i_wr_addr(write_addr),
      .i_wr_data(occ_leaf_r)
  );

  logic search_valid_r;
  book_t search_book_r;
  logic search_found_r;
  logic search_forward_r;
  leaf_t search_leaf_r;
  block_index_t search_position_r;  // best block counted from the base block

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_valid_r <= 1'b0;
    end else begin
      search_valid_r <= occ_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    search_book_r     <= occ_book_r;
    search_found_r    <= first_any || second_any;
    search_forward_r  <= (best_block == occ_leaf_index_r);
    search_leaf_r     <= occ_leaf_r;
    search_position_r <= best_block - occ_base_leaf_r;
  end

  // STAGE 3: LEAF ENCODE
  leaf_t              read_leaf;
  leaf_t              turned_leaf;
  logic               leaf_any;
  logic  [LEAF_W-1:0] leaf_index;
  logic  [LEAF_W-1:0] best_bit;

  always_comb begin
    read_leaf   = search_forward_r ? search_leaf_r : rd_data;
    turned_leaf = (SIDE == SIDE_ASK) ? reverse_leaf(read_leaf) : read_leaf;
  end

  qlb_best_msb #(
      .WIDTH(LEAF_BITS)
  ) u_leaf_msb (
      .i_word (turned_leaf),
      .o_any  (leaf_any),
      .o_index(leaf_index)
  );

  assign best_bit = (SIDE == SIDE_ASK) ? ~leaf_index : leaf_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid  <= 1'b0;
      o_book   <= '0;
      o_found  <= 1'b0;
      o_offset <= '0;
    end else begin
      o_valid  <= search_valid_r;
      o_book   <= search_book_r;
      o_found  <= search_found_r;
      o_offset <= search_found_r ? {search_position_r, best_bit} : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_own_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_occ.valid |-> (i_occ.side == SIDE))
  else $error("qlb_best_search: update of the other side");
  a_leaf_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_valid_r && search_found_r |-> !$isunknown(
      read_leaf
  ))
  else $error("qlb_best_search: summary block set but leaf word never written");
  a_leaf_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_valid_r && search_found_r |-> leaf_any)
  else $error("qlb_best_search: summary block set over an empty leaf word");
  a_summary_matches_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_occ.valid |-> (i_occ.summary[i_occ.leaf_index] == (|i_occ.leaf)))
  else $error("qlb_best_search: summary bit disagrees with its leaf word");
`endif

endmodule
