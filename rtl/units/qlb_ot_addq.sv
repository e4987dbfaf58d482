// Rebuild add queue of the slide walk, up to one step in and one add out a cycle.
module qlb_ot_addq
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  step_vec_t                    i_push,
    input  ot_rb_entry_t [STEP_ADDS-1:0] i_entry,
    input  epoch_t       [NUM_BOOKS-1:0] i_epoch,
    output logic         [ADD_QUEUE_W:0] o_count,
    output logic                         o_busy,   // an add is past the queue
    output rb_add_t                      o_rb_add
);

  localparam int RANK_W = $clog2(STEP_ADDS + 1);

  typedef logic [ADD_QUEUE_W-1:0] ptr_t;
  typedef logic [ADD_QUEUE_W:0] count_t;
  typedef logic [RANK_W-1:0] rank_t;

  ot_rb_entry_t [ADD_QUEUE_DEPTH-1:0] mem_r;  // packed, so synthesis keeps it in flops
  ptr_t                               wr_ptr_r;
  ptr_t                               rd_ptr_r;
  count_t                             count_r;
  ptr_t                               position                                         [STEP_ADDS];
  rank_t                              push_cnt;
  logic                               pop;
  logic                               head_valid_r;
  ot_rb_entry_t                       head_r;

  // PUSH
  always_comb begin
    push_cnt = '0;
    for (int i = 0; i < STEP_ADDS; i++) begin
      position[i] = wr_ptr_r + ptr_t'(push_cnt);
      push_cnt    = push_cnt + rank_t'(i_push[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < ADD_QUEUE_DEPTH; j++) begin
      for (int i = 0; i < STEP_ADDS; i++) begin
        if (i_push[i] && (position[i] == ptr_t'(j))) begin
          mem_r[j] <= i_entry[i];
        end
      end
    end
  end

  // POP
  assign pop = (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      head_valid_r <= 1'b0;
    end else begin
      wr_ptr_r     <= wr_ptr_r + ptr_t'(push_cnt);
      rd_ptr_r     <= rd_ptr_r + ptr_t'(pop);
      count_r      <= count_r + count_t'(push_cnt) - count_t'(pop);
      head_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= mem_r[rd_ptr_r];
  end

  // An add whose book has been cleared, removed or added since its walk step
  // is dropped here, the last point before the ladder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_add <= '0;
    end else begin
      o_rb_add.valid  <= head_valid_r && (head_r.epoch == i_epoch[head_r.book]);
      o_rb_add.book   <= head_r.book;
      o_rb_add.side   <= head_r.side;
      o_rb_add.beyond <= head_r.beyond;
      o_rb_add.price  <= head_r.price;
      o_rb_add.qty    <= head_r.qty;
    end
  end

  assign o_count = count_r;
  assign o_busy  = head_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (32'(count_r) + 32'(push_cnt)) <= ADD_QUEUE_DEPTH)
  else $error("qlb_ot_addq: step pushed into a full queue");
  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> !$isunknown(
      {head_r.book, head_r.epoch}
  ))
  else $error("qlb_ot_addq: head read an unwritten entry");
`endif

endmodule
