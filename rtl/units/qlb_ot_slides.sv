// Accepted slides waiting for their walk, oldest first.
module qlb_ot_slides
  import qlb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  slide_req_t                 i_req,
    input  epoch_t     [NUM_BOOKS-1:0] i_epoch,
    input  book_vec_t                  i_epoch_adv,  // books whose epoch advances this cycle
    input  logic                       i_take,       // the walk starts the oldest slide
    output logic                       o_valid,
    output slide_req_t                 o_req
);

  // Each book holds its own entry, and an epoch advance drops it at once. A
  // plain FIFO of NUM_BOOKS would overflow when a waiting book is cleared and
  // slid again while another build runs.
  book_vec_t                  pend_r;
  book_vec_t                  pend_nxt;
  book_vec_t  [NUM_BOOKS-1:0] ahead_r;  // pending books that were accepted earlier
  slide_req_t [NUM_BOOKS-1:0] req_r;
  book_vec_t                  push;
  book_vec_t                  oldest;
  logic                       epoch_ok;

  assign epoch_ok = (i_req.epoch == i_epoch[i_req.book]);

  always_comb begin
    push = '0;
    if (i_req.valid && epoch_ok) begin
      push[i_req.book] = 1'b1;
    end
  end

  // OLDEST
  always_comb begin
    o_req = '0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      oldest[b] = pend_r[b] && ((ahead_r[b] & pend_r) == '0);
      if (oldest[b]) begin
        o_req = o_req | req_r[b];
      end
    end
    o_valid = (oldest != '0) && ((oldest & i_epoch_adv) == '0);
  end

  // UPDATE
  always_comb begin
    pend_nxt = (pend_r | push) & ~i_epoch_adv;
    if (i_take) begin
      pend_nxt = pend_nxt & ~oldest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (push[b]) begin
        ahead_r[b] <= pend_r;
        req_r[b]   <= i_req;
      end else begin
        ahead_r[b] <= ahead_r[b] & ~push;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_per_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((push & pend_r) == '0))
  else $error("qlb_ot_slides: second slide of a book while one waits");
  a_oldest_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(oldest))
  else $error("qlb_ot_slides: two oldest slides");
  a_oldest_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r != '0) |-> (oldest != '0))
  else $error("qlb_ot_slides: slides wait but none is oldest");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("qlb_ot_slides: walk took a slide that was not offered");
`endif

endmodule
