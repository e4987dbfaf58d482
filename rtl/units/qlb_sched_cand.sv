// Window unions and scan candidates of the strike blocks, with a copy of each block owner's ln S.
module qlb_sched_cand
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  book_t     [NUM_BLOCKS-1:0] i_owner,
    // verilator lint_off UNUSEDSIGNAL
    // Book state is read only by the copy check
    input  ln_t       [ NUM_BOOKS-1:0] i_ln_s,
    input  book_vec_t                  i_bank,
    // verilator lint_on UNUSEDSIGNAL
    // BOOK CHANGES APPLIED THIS CYCLE
    input  book_vec_t                  i_ln_load,       // books that take i_ln_new
    input  union_t                     i_ln_new,        // upper bits of the new ln S
    input  book_vec_t                  i_bank_flip,
    input  logic                       i_claim_valid,   // block taken by a book
    input  block_t                     i_claim_block,
    input  union_t                     i_claim_ln,      // next ln S and bank of that book
    input  logic                       i_claim_bank,
    // RAIL FLAGS
    input  logic      [NUM_BLOCKS-1:0] i_any_none,
    input  logic      [NUM_BLOCKS-1:0] i_any_low,
    input  logic      [NUM_BLOCKS-1:0] i_any_high,
    // HOST WINDOW WRITE
    input  logic                       i_win_wr_valid,
    input  logic                       i_win_wr_bank,
    input  block_t                     i_win_wr_block,
    input  union_t                     i_win_wr_lo,     // upper bits of the window
    input  union_t                     i_win_wr_hi,
    output logic      [NUM_BLOCKS-1:0] o_cand
);

  localparam union_t UNION_MAX = {1'b0, {(UNION_W - 1) {1'b1}}};
  localparam union_t UNION_MIN = {1'b1, {(UNION_W - 1) {1'b0}}};

  union_t [NUM_BLOCKS-1:0]      owner_ln_r;  // upper ln S and bank of each block's owner
  union_t [NUM_BLOCKS-1:0]      owner_ln_nxt;
  logic   [NUM_BLOCKS-1:0]      owner_bank_r;
  logic   [NUM_BLOCKS-1:0]      owner_bank_nxt;
  union_t [NUM_BLOCKS-1:0][1:0] union_lo_r;  // packed, so synthesis keeps them in flops
  union_t [NUM_BLOCKS-1:0][1:0] union_hi_r;
  logic   [NUM_BLOCKS-1:0]      cand_r;
  logic   [NUM_BLOCKS-1:0]      cand_nxt;

  // OWNER COPIES
  // Each block keeps the upper ln S and bank of its owner, loaded with the
  // book's next values, so that the candidate compare needs no book mux.
  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (i_claim_valid && (i_claim_block == block_t'(b))) begin
        owner_ln_nxt[b]   = i_claim_ln;
        owner_bank_nxt[b] = i_claim_bank;
      end else begin
        owner_ln_nxt[b]   = i_ln_load[i_owner[b]] ? i_ln_new : owner_ln_r[b];
        owner_bank_nxt[b] = owner_bank_r[b] ^ i_bank_flip[i_owner[b]];
      end
    end
  end

  // CANDIDATES
  // Candidates are registered from the ln S and bank of the next cycle, so they
  // are in place with the restart that the new ln S brings. Rail flags may lag
  // by a cycle, which only reorders the scan, because a block leaves the todo
  // set only when it is read.
  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      union_t lo;
      union_t hi;
      logic   above;
      logic   below;
      lo = union_lo_r[b][owner_bank_nxt[b]];
      hi = union_hi_r[b][owner_bank_nxt[b]];
      above = owner_ln_nxt[b] > hi;
      below = owner_ln_nxt[b] < lo;
      cand_nxt[b] = i_any_none[b] || (!above && !below) || (above && i_any_low[b])
          || (below && i_any_high[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_ln_r   <= '0;  // the reset ln S and bank of book 0, the reset owner
      owner_bank_r <= '0;
      cand_r       <= '0;
    end else begin
      owner_ln_r   <= owner_ln_nxt;
      owner_bank_r <= owner_bank_nxt;
      cand_r       <= cand_nxt;
    end
  end

  assign o_cand = cand_r;

  // WINDOW UNIONS
  // A union only widens. Narrowing it would need every window of the block, and a
  // union that is too wide only costs scan cycles.
  logic widen_lo;
  logic widen_hi;

  assign widen_lo = i_win_wr_lo < union_lo_r[i_win_wr_block][i_win_wr_bank];
  assign widen_hi = i_win_wr_hi > union_hi_r[i_win_wr_block][i_win_wr_bank];

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_union
    for (genvar k = 0; k < 2; k++) begin : g_bank
      logic here;

      assign here = i_win_wr_valid && (i_win_wr_block == block_t'(b)) && (i_win_wr_bank == 1'(k));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          union_lo_r[b][k] <= UNION_MAX;
          union_hi_r[b][k] <= UNION_MIN;
        end else begin
          if (here && widen_lo) begin
            union_lo_r[b][k] <= i_win_wr_lo;
          end
          if (here && widen_hi) begin
            union_hi_r[b][k] <= i_win_wr_hi;
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The owner copies follow the book state of every block, owned or not
  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_copy_check
    a_owner_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (owner_ln_r[b] == i_ln_s[i_owner[b]][LN_W-1-:UNION_W])
        && (owner_bank_r[b] == i_bank[i_owner[b]]))
    else $error("qlb_sched_cand: owner copy of block %0d differs from its book", b);
  end
`endif

endmodule
