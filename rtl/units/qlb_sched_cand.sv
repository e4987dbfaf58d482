// Scan candidates of the strike blocks, from owner copies, window unions and rail bounds kept in groups of blocks.
module qlb_sched_cand
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  book_t     [NUM_BLOCKS-1:0] i_owner,
    input  ln_t       [ NUM_BOOKS-1:0] i_ln_s,          // for the copy check only
    input  book_vec_t                  i_bank,          // for the copy check only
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
    input  logic      [NUM_BLOCKS-1:0] i_set_low,       // a result at that rail returns
    input  logic      [NUM_BLOCKS-1:0] i_set_high,
    // RAIL BOUNDS
    input  logic                       i_read_valid,    // block read by the scan
    input  block_t                     i_read_block,
    input  logic                       i_bound_valid,   // exact bounds of a block read before
    input  block_t                     i_bound_block,
    input  bound_t                     i_bound_lo,
    input  bound_t                     i_bound_hi,
    output logic      [NUM_BLOCKS-1:0] o_loose,
    // HOST WINDOW WRITE
    input  logic                       i_win_wr_valid,
    input  logic                       i_win_wr_bank,
    input  block_t                     i_win_wr_block,
    input  union_t                     i_win_wr_lo,     // upper bits of the window
    input  union_t                     i_win_wr_hi,
    output logic      [NUM_BLOCKS-1:0] o_cand
);

  // Groups of 16 blocks keep every owner and union module above the flow's
  // minimum size for a kept module, so ABC maps the blocks a group at a time
  // instead of all of them in one run.
  localparam int GROUP_BLOCKS = (NUM_BLOCKS < 16) ? NUM_BLOCKS : 16;
  localparam int NUM_GROUPS = NUM_BLOCKS / GROUP_BLOCKS;

  logic   [NUM_BLOCKS-1:0] claim;
  logic   [NUM_BLOCKS-1:0] win_wr;
  union_t [NUM_BLOCKS-1:0] owner_ln_nxt;
  logic   [NUM_BLOCKS-1:0] owner_bank_nxt;
  logic   [NUM_BLOCKS-1:0] moved;
  logic   [NUM_BLOCKS-1:0] read;
  logic   [NUM_BLOCKS-1:0] bound_wr;

  // BLOCK SELECTS
  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      claim[b]    = i_claim_valid && (i_claim_block == block_t'(b));
      win_wr[b]   = i_win_wr_valid && (i_win_wr_block == block_t'(b));
      read[b]     = i_read_valid && (i_read_block == block_t'(b));
      bound_wr[b] = i_bound_valid && (i_bound_block == block_t'(b));
    end
  end

  // GROUPS
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP_BLOCKS;

    qlb_sched_owner #(
        .BLOCKS(GROUP_BLOCKS)
    ) u_owner (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_owner     (i_owner[FIRST+:GROUP_BLOCKS]),
        .i_ln_s      (i_ln_s),
        .i_bank      (i_bank),
        .i_ln_load   (i_ln_load),
        .i_ln_new    (i_ln_new),
        .i_bank_flip (i_bank_flip),
        .i_claim     (claim[FIRST+:GROUP_BLOCKS]),
        .i_claim_ln  (i_claim_ln),
        .i_claim_bank(i_claim_bank),
        .o_ln_nxt    (owner_ln_nxt[FIRST+:GROUP_BLOCKS]),
        .o_bank_nxt  (owner_bank_nxt[FIRST+:GROUP_BLOCKS]),
        .o_moved     (moved[FIRST+:GROUP_BLOCKS])
    );

    qlb_sched_union #(
        .BLOCKS(GROUP_BLOCKS)
    ) u_union (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_owner_ln   (owner_ln_nxt[FIRST+:GROUP_BLOCKS]),
        .i_owner_bank (owner_bank_nxt[FIRST+:GROUP_BLOCKS]),
        .i_any_none   (i_any_none[FIRST+:GROUP_BLOCKS]),
        .i_any_low    (i_any_low[FIRST+:GROUP_BLOCKS]),
        .i_any_high   (i_any_high[FIRST+:GROUP_BLOCKS]),
        .i_set_low    (i_set_low[FIRST+:GROUP_BLOCKS]),
        .i_set_high   (i_set_high[FIRST+:GROUP_BLOCKS]),
        .i_moved      (moved[FIRST+:GROUP_BLOCKS]),
        .i_read       (read[FIRST+:GROUP_BLOCKS]),
        .i_bound_wr   (bound_wr[FIRST+:GROUP_BLOCKS]),
        .i_bound_lo   (i_bound_lo),
        .i_bound_hi   (i_bound_hi),
        .o_loose      (o_loose[FIRST+:GROUP_BLOCKS]),
        .i_win_wr     (win_wr[FIRST+:GROUP_BLOCKS]),
        .i_win_wr_bank(i_win_wr_bank),
        .i_win_wr_lo  (i_win_wr_lo),
        .i_win_wr_hi  (i_win_wr_hi),
        .o_cand       (o_cand[FIRST+:GROUP_BLOCKS])
    );
  end

endmodule
