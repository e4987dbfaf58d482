// Best tracker against a shadow occupancy bitmap of one book and side.
module qlb_fv_best
  import qlb_pkg::*;
#(
    parameter int CHECK_BOOK = 0,  // simulation only, formal picks any
    parameter int CHECK_SIDE = 0
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input slot_meta_t                           i_meta,
    input lvl_upd_t                             i_upd,
    input occ_upd_t                             i_occ,
    input logic       [NUM_BOOKS-1:0][     1:0] i_best_valid,
    input tick_t      [NUM_BOOKS-1:0][     1:0] i_best_offset
);

  localparam int DELAY = 4;  // update to committed best

  typedef logic [SUMMARY_BITS-1:0] summary_t;
  typedef logic [LEAF_BITS-1:0] leaf_t;
  typedef logic [SUMMARY_W-1:0] block_index_t;

  // CHECKED BOOK AND SIDE
  book_t check_book;
  side_e check_side;

`ifdef FORMAL
  // Unreset flops that hold their value start from any state, which makes
  // them the symbolic constants of the proof.
  book_t any_book_r;
  side_e any_side_r;

  always_ff @(posedge i_clk) begin
    any_book_r <= any_book_r;
    any_side_r <= any_side_r;
  end

  assign check_book = any_book_r;
  assign check_side = any_side_r;
`else
  assign check_book = book_t'(CHECK_BOOK);
  assign check_side = side_e'(CHECK_SIDE);
`endif

  // The fields below are read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic empties_book(bcmd_apply_t bcmd);
    return bcmd.valid && bcmd.ok && ((bcmd.kind == BCMD_ADD_INSTR) ||
                                     (bcmd.kind == BCMD_REMOVE_INSTR));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SHADOW OCCUPANCY
  summary_t                    summary_r;
  summary_t                    summary_cmd;
  summary_t                    summary_nxt;
  leaf_t    [SUMMARY_BITS-1:0] leaf_r;
  leaf_t    [SUMMARY_BITS-1:0] leaf_nxt;
  block_index_t                base_r;
  block_index_t                base_nxt;
  logic                        slot_r;
  book_t                       slot_book_r;
  logic                        occ_checked;

  assign occ_checked = i_occ.valid && (i_occ.book == check_book) && (i_occ.side == check_side);

  always_comb begin
    summary_cmd = summary_r;
    base_nxt    = base_r;
    if (i_meta.valid && empties_book(i_meta.bcmd) && (i_meta.bcmd.book == check_book)) begin
      summary_cmd = '0;
      if (i_meta.bcmd.kind == BCMD_ADD_INSTR) begin
        base_nxt = i_meta.bcmd.base[TICK_W-1:LEAF_W];
      end
    end
    if (i_meta.valid && i_meta.clear && (i_meta.book == check_book)) begin
      summary_cmd = '0;
    end

    summary_nxt = summary_cmd;
    leaf_nxt    = leaf_r;
    if (occ_checked) begin
      summary_nxt                   = i_occ.summary;
      leaf_nxt[i_occ.leaf_index]    = i_occ.leaf;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      summary_r   <= '0;
      base_r      <= '0;
      slot_r      <= 1'b0;
      slot_book_r <= '0;
    end else begin
      summary_r   <= summary_nxt;
      base_r      <= base_nxt;
      slot_r      <= i_meta.valid;
      slot_book_r <= i_meta.book;
    end
  end

  always_ff @(posedge i_clk) begin
    leaf_r <= leaf_nxt;
  end

  // TRUE BEST
  // Offsets count from the window base, the bid best is the highest one
  logic  true_valid;
  tick_t true_offset;

  always_comb begin
    true_valid  = 1'b0;
    true_offset = '0;
    for (int offset = 0; offset < NUM_TICKS; offset++) begin
      tick_t        tick;
      block_index_t block;
      tick  = tick_t'(offset) + {base_nxt, LEAF_W'(0)};
      block = tick[TICK_W-1:LEAF_W];
      if (summary_nxt[block] && leaf_nxt[block][tick[LEAF_W-1:0]]) begin
        if ((check_side == SIDE_BID) || !true_valid) begin
          true_offset = tick_t'(offset);
        end
        true_valid = 1'b1;
      end
    end
  end

  logic  [DELAY-1:0] delay_valid_r;
  tick_t [DELAY-1:0] delay_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r  <= '0;
      delay_offset_r <= '0;
    end else begin
      delay_valid_r  <= {delay_valid_r[DELAY-2:0], true_valid};
      delay_offset_r <= {delay_offset_r[DELAY-2:0], true_offset};
    end
  end

  logic  expect_valid;
  tick_t expect_offset;
  logic  seen_valid;
  tick_t seen_offset;

  assign expect_valid  = delay_valid_r[DELAY-1];
  assign expect_offset = delay_offset_r[DELAY-1];
  assign seen_valid    = i_best_valid[check_book][check_side];
  assign seen_offset   = i_best_offset[check_book][check_side];

  // ENVIRONMENT
  // The ladder sends updates in the two cycles of a slot, for the slot's own
  // book, and every summary it sends is its running summary.
  logic env_spacing;
  logic env_update_pair;
  logic env_update_slot;
  logic env_summary;
  logic env_base_aligned;

  assign env_spacing = !(i_meta.valid && slot_r);
  assign env_update_pair = (i_upd.valid == i_occ.valid)
      && (!i_occ.valid || ((i_upd.book == i_occ.book) && (i_upd.side == i_occ.side)));
  assign env_update_slot = !i_occ.valid || (i_meta.valid && (i_occ.book == i_meta.book) &&
                                            !i_meta.clear)
      || (!i_meta.valid && slot_r && (i_occ.book == slot_book_r));
  assign env_summary = !occ_checked || ((i_occ.summary[i_occ.leaf_index] == (|i_occ.leaf)) && (
      (i_occ.summary | (summary_t'(1) << i_occ.leaf_index))
      == (summary_cmd | (summary_t'(1) << i_occ.leaf_index))));
  assign env_base_aligned = !(i_meta.valid && i_meta.bcmd.valid)
      || (i_meta.bcmd.base[LEAF_W-1:0] == '0);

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
  m_spacing :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_spacing);
  m_update_pair :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_update_pair);
  m_update_slot :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_update_slot);
  m_summary :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_summary);
  m_base_aligned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_base_aligned);

  a_best_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_valid == expect_valid);
  a_best_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !expect_valid || (seen_offset == expect_offset));

endmodule

bind qlb_best qlb_fv_best u_fv_best (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_meta       (i_meta),
    .i_upd        (i_upd),
    .i_occ        (i_occ),
    .i_best_valid (best_valid_r),
    .i_best_offset(best_offset_r)
);
