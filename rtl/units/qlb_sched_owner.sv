// Copies of the owner's upper ln S and bank for a group of strike blocks.
module qlb_sched_owner
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
#(
    parameter int BLOCKS = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  book_t     [   BLOCKS-1:0] i_owner,
    // verilator lint_off UNUSEDSIGNAL
    // Book state is read only by the copy check
    input  ln_t       [NUM_BOOKS-1:0] i_ln_s,
    input  book_vec_t                 i_bank,
    // verilator lint_on UNUSEDSIGNAL
    // BOOK CHANGES APPLIED THIS CYCLE
    input  book_vec_t                 i_ln_load,     // books that take i_ln_new
    input  union_t                    i_ln_new,      // upper bits of the new ln S
    input  book_vec_t                 i_bank_flip,
    input  logic      [   BLOCKS-1:0] i_claim,       // block taken by a book
    input  union_t                    i_claim_ln,    // next ln S and bank of that book
    input  logic                      i_claim_bank,
    // NEXT CYCLE'S COPIES
    output union_t    [   BLOCKS-1:0] o_ln_nxt,
    output logic      [   BLOCKS-1:0] o_bank_nxt,
    output logic      [   BLOCKS-1:0] o_moved        // claimed, or its owner's bank flips
);

  union_t [BLOCKS-1:0] ln_r;
  union_t [BLOCKS-1:0] ln_nxt;
  logic   [BLOCKS-1:0] bank_r;
  logic   [BLOCKS-1:0] bank_nxt;

  // OWNER COPIES
  // Each block keeps the upper ln S and bank of its owner, loaded with the
  // book's next values, so that the candidate compare needs no book mux.
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      o_moved[b] = i_claim[b] || i_bank_flip[i_owner[b]];
      if (i_claim[b]) begin
        ln_nxt[b]   = i_claim_ln;
        bank_nxt[b] = i_claim_bank;
      end else begin
        ln_nxt[b]   = i_ln_load[i_owner[b]] ? i_ln_new : ln_r[b];
        bank_nxt[b] = bank_r[b] ^ i_bank_flip[i_owner[b]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ln_r   <= '0;  // the reset ln S and bank of book 0, the reset owner
      bank_r <= '0;
    end else begin
      ln_r   <= ln_nxt;
      bank_r <= bank_nxt;
    end
  end

  assign o_ln_nxt   = ln_nxt;
  assign o_bank_nxt = bank_nxt;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The copies follow the book state of every block, owned or not
  for (genvar b = 0; b < BLOCKS; b++) begin : g_copy_check
    a_owner_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ln_r[b] == i_ln_s[i_owner[b]][LN_W-1-:UNION_W]) && (bank_r[b] == i_bank[i_owner[b]]))
    else $error("%m: owner copy of block %0d of the group differs from its book", b);
  end
`endif

endmodule
