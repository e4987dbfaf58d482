// Todo and force marks, book round robin and the block pick of the strike scan.
module qlb_sched_pick
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [NUM_BLOCKS-1:0] i_owner_valid,
    input  book_t     [NUM_BLOCKS-1:0] i_owner,
    input  book_vec_t                  i_ready,        // has a mid and not stale
    input  logic      [NUM_BLOCKS-1:0] i_cand,
    // MARKS
    input  book_vec_t                  i_restart,      // whole chain to scan
    input  book_vec_t                  i_force,        // whole chain dirty
    input  logic                       i_add_valid,
    input  block_t                     i_add_block,
    input  logic                       i_rearm_valid,
    input  block_t                     i_rearm_block,
    input  logic                       i_rearm_force,
    input  logic                       i_claim_valid,  // block taken by a book
    input  block_t                     i_claim_block,
    // ISSUE
    input  book_vec_t                  i_room,         // books that may take one more slot
    input  logic                       i_stall,
    output logic                       o_issue,
    output book_t                      o_book,
    output block_t                     o_block,
    output logic                       o_force
);

  block_vec_t todo_r;
  block_vec_t todo_nxt;
  block_vec_t force_r;
  block_vec_t force_nxt;

  // BOOK ARBITER
  // The books after the last selected one come first, so it has the lowest
  // priority. A book is new from the start of a refresh to its first issue,
  // and new books other than the selected one go ahead of the others, so that
  // a new refresh's first block waits for no other book's scan. A book takes
  // at most two slots, so a book that restarts often cannot keep the others
  // from the pick.
  block_vec_t eligible;
  book_vec_t  book_has;
  book_vec_t  book_new;
  book_vec_t  book_after;
  book_vec_t  book_first;
  book_vec_t  new_r;
  book_t      grant;  // the last selection while no book has work
  logic       grant_valid;
  logic       sel_valid_r;
  book_t      sel_book_r;

  always_comb begin
    eligible = todo_r & (i_cand | force_r) & i_owner_valid;
    for (int u = 0; u < NUM_BOOKS; u++) begin
      block_vec_t of_book;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        of_book[b] = (i_owner[b] == book_t'(u));
      end
      book_has[u]   = |(eligible & of_book) && i_ready[u] && i_room[u];
      book_new[u]   = book_has[u] && new_r[u] && !(sel_valid_r && (sel_book_r == book_t'(u)));
      book_after[u] = (u > 32'(sel_book_r));
    end

    begin
      book_vec_t pool;
      book_vec_t request;
      book_vec_t lower;
      pool    = (book_new != '0) ? book_new : book_has;
      request = ((pool & book_after) != '0) ? (pool & book_after) : pool;
      lower   = request << 1;
      for (int step = 1; step < NUM_BOOKS; step *= 2) begin
        lower |= lower << step;
      end
      book_first = request & ~lower;
    end

    grant_valid = (book_has != '0);
    for (int i = 0; i < BOOK_W; i++) begin
      book_vec_t with_bit;
      for (int u = 0; u < NUM_BOOKS; u++) begin
        with_bit[u] = ((u >> i) & 1) == 1;
      end
      grant[i] = grant_valid ? |(book_first & with_bit) : sel_book_r[i];
    end
  end

  // BLOCK PICK
  // Next eligible block of the selected book after its last pick, wrapping.
  // A block is after the last pick when its flag is set, and the pick sets the
  // flags of the book's blocks from the same prefix that finds the pick.
  block_vec_t book_blocks;
  block_vec_t pick_set;
  block_vec_t pick_upper;
  block_vec_t lower_set;
  block_vec_t lower_upper;
  block_vec_t pick_first;
  block_vec_t after_r;
  block_vec_t after_nxt;
  logic       any_upper;
  logic       pick_found;
  logic       issue;
  logic       hold;

  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      book_blocks[b] = i_owner_valid[b] && (i_owner[b] == sel_book_r);
    end
    pick_set = eligible & book_blocks;
    pick_upper = pick_set & after_r;
    lower_set = lower_any(pick_set);
    lower_upper = lower_any(pick_upper);
    any_upper = (pick_upper != '0);
    pick_first = any_upper ? (pick_upper & ~lower_upper) : (pick_set & ~lower_set);
    pick_found = (pick_set != '0);

    issue = sel_valid_r && i_ready[sel_book_r] && pick_found && i_room[sel_book_r] && !i_stall;

    // A selection that waits for a slot keeps its turn while no other book can
    // take one, so books alternate
    hold = sel_valid_r && i_ready[sel_book_r] && pick_found && !issue
        && (i_stall || ((book_has & ~(book_vec_t'(1) << sel_book_r)) == '0));

    for (int b = 0; b < NUM_BLOCKS; b++) begin
      after_nxt[b] = after_r[b];
      if (issue && book_blocks[b]) begin
        after_nxt[b] = any_upper ? lower_upper[b] : lower_set[b];
      end
      if (i_claim_valid && (i_claim_block == block_t'(b))) begin
        after_nxt[b] = 1'b1;
      end
    end
  end

  // MARKS
  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      logic taken;
      logic rearm;
      taken = issue && pick_first[b];
      rearm = i_rearm_valid && (i_rearm_block == block_t'(b));
      todo_nxt[b] = (todo_r[b] && !taken) || (i_owner_valid[b] && i_restart[i_owner[b]])
          || (i_add_valid && (i_add_block == block_t'(b))) || rearm;
      force_nxt[b] = (force_r[b] && !taken) || (i_owner_valid[b] && i_force[i_owner[b]])
          || (rearm && i_rearm_force);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      todo_r      <= '0;
      force_r     <= '0;
      new_r       <= '0;
      after_r     <= '1;
      sel_valid_r <= 1'b0;
      sel_book_r  <= '0;
    end else begin
      todo_r  <= todo_nxt;
      force_r <= force_nxt;
      new_r   <= new_r & ~(book_vec_t'(issue) << sel_book_r) | i_restart;
      after_r <= after_nxt;
      if (!hold) begin
        sel_valid_r <= grant_valid;
        sel_book_r  <= grant;
      end
    end
  end

  assign o_issue = issue;
  assign o_book  = sel_book_r;
  assign o_block = block_index(pick_first);
  assign o_force = |(force_r & pick_first);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> i_owner_valid[o_block] && (i_owner[o_block] == sel_book_r) && eligible[o_block]);

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> $onehot(pick_first));
`endif

endmodule
