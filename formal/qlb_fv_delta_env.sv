// Rules that the book pipeline and the host keep at the inputs of qlb_sched.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_delta_env
  import qlb_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input feed_t       [ NUM_BOOKS-1:0] i_book_feed,
    input mid_token_t                   i_token,
    input logic                         i_scmd_valid,
    input scmd_t                        i_scmd,
    input prm_wr_t                      i_prm_wr,
    input logic                         i_prm_wr_done
);

  // TOKEN HISTORY
  logic                      token_r;  // a slot token in the last cycle
  logic                      bests_r;  // a bests update in the last cycle
  book_vec_t                 books_r;  // books of the last cycle's token
  book_vec_t                 stale_r;
  book_vec_t                 mid_r;  // books with a mid, as the scheduler holds them
  book_vec_t                 mid_nxt;
  logic      [NUM_FEEDS-1:0] seq_seen_r;
  seq_t                      seq_last_r [NUM_FEEDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r    <= 1'b0;
      bests_r    <= 1'b0;
      books_r    <= '0;
      stale_r    <= '0;
      mid_r      <= '0;
      seq_seen_r <= '0;
    end else begin
      token_r <= i_token.valid && !i_token.bests_only;
      bests_r <= i_token.valid && i_token.bests_only;
      books_r <= '0;
      if (i_token.valid && i_token.book_valid) begin
        books_r[i_token.book] <= 1'b1;
      end
      if (i_token.valid && i_token.clr_valid) begin
        books_r[i_token.clr_book] <= 1'b1;
      end
      if (i_token.valid) begin
        stale_r <= i_token.stale;
        mid_r   <= mid_nxt;
      end
      if (i_token.valid && i_token.seq_ok) begin
        seq_seen_r[i_token.feed] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_token.valid && i_token.seq_ok) begin
      seq_last_r[i_token.feed] <= i_token.seq;
    end
  end

  // Mid flags after the token
  always_comb begin
    mid_nxt = mid_r;
    if (i_token.clr_valid) begin
      mid_nxt[i_token.clr_book] = 1'b0;
    end
    if (i_token.book_valid && i_token.seq_ok) begin
      mid_nxt[i_token.book] = i_token.has_mid;
    end
  end

  // TOKEN RULES
  // Every change a token makes to a book comes from an accepted event of the
  // book's own feed, and accepted sequences of one feed rise.
  logic token_gap;
  logic token_feed;
  logic token_dropped;
  logic token_rises;

  // Slot tokens come at most every other cycle, and a bests update can take
  // the cycle between. The best tracker picks an update a cycle ahead and
  // leaves out the books of the token before it and of the slot behind it, so
  // no token follows a token of its own book.
  assign token_gap = !(i_token.valid && !i_token.bests_only && token_r)
      && !(i_token.valid && i_token.bests_only && books_r[i_token.book])
      && !(i_token.valid && i_token.book_valid && bests_r && books_r[i_token.book])
      && !(i_token.valid && i_token.clr_valid && bests_r && books_r[i_token.clr_book]);

  // A bests update names its book with an accepted sequence and clears no book
  logic bests_shape;

  assign bests_shape = !(i_token.valid && i_token.bests_only)
      || (i_token.book_valid && i_token.seq_ok && !i_token.clr_valid);

  always_comb begin
    token_feed = 1'b1;
    token_dropped = 1'b1;
    if (i_token.valid) begin
      if (i_token.book_valid && (i_token.feed != i_book_feed[i_token.book])) begin
        token_feed = 1'b0;
      end
      if (i_token.clr_valid && (i_token.feed != i_book_feed[i_token.clr_book])) begin
        token_feed = 1'b0;
      end
      for (int u = 0; u < NUM_BOOKS; u++) begin
        if (stale_r[u] && !i_token.stale[u] && (i_token.feed != i_book_feed[u])) begin
          token_feed = 1'b0;
        end
      end
      if (!i_token.seq_ok && (i_token.book_valid || i_token.clr_valid
          || ((stale_r & ~i_token.stale) != '0))) begin
        token_dropped = 1'b0;
      end
    end
  end

  // A bests update carries the newest accepted sequence of its feed again. A
  // fold moves a book's bests only by ending a side's wait, so such an update
  // leaves the mid of a book that has one as it is. Without this rule a second
  // ln S under a stamp already dispatched would reach the lanes.
  logic seq_repeat;
  logic bests_mid;

  assign seq_repeat = i_token.valid && i_token.bests_only && i_token.seq_ok
      && seq_seen_r[i_token.feed] && (i_token.seq == seq_last_r[i_token.feed]);

  assign token_rises = !(i_token.valid && i_token.seq_ok && seq_seen_r[i_token.feed])
      || (i_token.seq > seq_last_r[i_token.feed]) || seq_repeat;

  assign bests_mid = !(seq_repeat && mid_r[i_token.book])
      || (i_token.has_mid && !i_token.mid_changed);

  // HOST RULES
  // A sched command names its book's feed, and a parameter write is held
  // until the scheduler answers it, as qlb_cfg does.
  logic    scmd_feed;
  logic    prm_wait_r;
  prm_wr_t prm_wr_r;
  logic    prm_held;

  assign scmd_feed = !i_scmd_valid || (i_scmd.feed == i_book_feed[i_scmd.book]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prm_wait_r <= 1'b0;
    end else begin
      prm_wait_r <= i_prm_wr.valid && !i_prm_wr_done;
    end
  end

  always_ff @(posedge i_clk) begin
    prm_wr_r <= i_prm_wr;
  end

  assign prm_held = !prm_wait_r || (i_prm_wr == prm_wr_r);

  // ASSUMPTIONS
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  m_reset_once :
  assume property (@(posedge i_clk) !started_r || i_rst_n);
`endif

  m_token_gap :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) token_gap);
  m_bests_shape :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) bests_shape);
  m_token_dropped :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) token_dropped);
  m_prm_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) prm_held);
  m_bests_mid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) bests_mid);

  // The host may name another feed, rebind a book or resync a feed backwards,
  // so the testbench breaks these three on purpose. They narrow the proofs
  // only, and simulation does not check them.
`ifdef FORMAL
  m_token_feed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) token_feed);
  m_seq_rises :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) token_rises);
  m_scmd_feed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) scmd_feed);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
