// Block queue, two-lane dispatch and delta-output credits of the strike scheduler.
module qlb_sched_disp
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // BLOCK QUEUE
    input  logic                        i_push,
    input  blk_entry_t                  i_entry,
    output logic                        o_pop,
    // STATE
    input  blk_state_t [NUM_BLOCKS-1:0] i_block,
    input  logic       [NUM_BLOCKS-1:0] i_owner_valid,
    input  book_t      [NUM_BLOCKS-1:0] i_owner,
    input  book_vec_t                   i_ready,
    input  ln_t        [ NUM_BOOKS-1:0] i_ln_s,
    input  seq_t       [ NUM_BOOKS-1:0] i_stamp,
    input  book_vec_t                   i_bank,
    input  gen_t       [ NUM_BOOKS-1:0] i_gen,
    input  logic                        i_hold_valid,    // strike operation applied this cycle
    input  block_t                      i_hold_block,
    // REARM OF A HELD BLOCK
    output logic                        o_rearm_valid,
    output block_t                      o_rearm_block,
    output logic                        o_rearm_force,
    // LANES
    input  logic       [           1:0] i_dlt_credit,
    output dispatch_t                   o_dispatch_nxt,
    output dispatch_t                   o_dispatch
);

  localparam int BLKQ_CNT_W = $clog2(BLKQ_DEPTH + 1);

  // Lane 0 takes even strikes and lane 1 odd ones
  function automatic bmask_t lane_positions(int lane);
    bmask_t mask;
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      mask[j] = ((j % NUM_LANES) == lane);
    end
    return mask;
  endfunction

  // BLOCK QUEUE
  blk_entry_t                  head;
  logic                        empty;
  logic                        full;
  logic       [BLKQ_CNT_W-1:0] count;
  bmask_t                      done_r;
  bmask_t                      done_nxt;

  qlb_fifo #(
      .WIDTH($bits(blk_entry_t)),
      .DEPTH(BLKQ_DEPTH)
  ) u_block_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_entry),
      .i_pop  (o_pop),
      .o_data (head),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // PICK
  // The strike state of the head block is one block-wide mux, not a read per strike
  logic       [CREDIT_W-1:0] credit_r;
  blk_state_t                head_state;
  bmask_t                    added;
  bmask_t                    live;
  bmask_t                    pick       [NUM_LANES];
  bmask_t                    sent;
  logic                      owned;
  logic                      held;
  logic                      ready;
  logic                      send;
  strike_t                   lane_strike[NUM_LANES];
  logic                      lane_force [NUM_LANES];

  always_comb begin
    head_state = i_block[head.block];
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      added[j] = (head_state.state[j] == STRIKE_ADDED);
    end
    owned = i_owner_valid[head.block] && (i_owner[head.block] == head.book);
    ready = i_ready[head.book];
    live  = head.mask & ~done_r & head_state.valid;
    if (!owned) begin
      live = '0;
    end

    // A block whose strikes change this cycle waits a cycle for their new state
    held = i_hold_valid && (i_hold_block == head.block);

    for (int l = 0; l < NUM_LANES; l++) begin
      bmask_t lane_live;
      lane_live = live & lane_positions(l);
      pick[l] = lane_live & (~lane_live + 1'b1);
      lane_strike[l] = {head.block, {BSTRIKE_W{1'b0}}};
      for (int i = 0; i < BSTRIKE_W; i++) begin
        bmask_t with_bit;
        for (int j = 0; j < BLOCK_STRIKES; j++) begin
          with_bit[j] = ((j >> i) & 1) == 1;
        end
        lane_strike[l][i] = |(pick[l] & with_bit);
      end
      lane_force[l] = |(pick[l] & added);
    end

    send = !empty && ready && (live != '0) && (credit_r != '0) && !held;
    sent = send ? (pick[0] | pick[1]) : '0;

    // A block of a book that lost its mid or went stale is handed back to the scan
    o_pop = !empty && (!ready || ((live & ~sent) == '0));
    o_rearm_valid = !empty && !ready;
    o_rearm_block = head.block;
    o_rearm_force = head.force_all;
    done_nxt = o_pop ? '0 : (done_r | sent);
  end

  // DISPATCH RECORD
  always_comb begin
    o_dispatch_nxt = '0;
    o_dispatch_nxt.valid = send;
    o_dispatch_nxt.book = head.book;
    o_dispatch_nxt.bank = i_bank[head.book];
    o_dispatch_nxt.gen = i_gen[head.book];
    o_dispatch_nxt.ln_s = i_ln_s[head.book];
    o_dispatch_nxt.stamp = i_stamp[head.book];
    for (int l = 0; l < NUM_LANES; l++) begin
      if (send && (pick[l] != '0)) begin
        o_dispatch_nxt.lane[l].valid = 1'b1;
        o_dispatch_nxt.lane[l].strike = lane_strike[l];
        o_dispatch_nxt.lane[l].force_emit = lane_force[l];
      end
    end
    if (!send) begin
      o_dispatch_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= '0;
      credit_r   <= CREDIT_W'(DLT_FIFO_DEPTH);
      o_dispatch <= '0;
    end else begin
      done_r     <= done_nxt;
      credit_r   <= credit_r - CREDIT_W'(send) + CREDIT_W'(i_dlt_credit);
      o_dispatch <= o_dispatch_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full || o_pop)
  else $error("qlb_sched_disp: block pushed while the queue is full");

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= BLKQ_CNT_W'(BLKQ_DEPTH));

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(DLT_FIFO_DEPTH))
  else $error("qlb_sched_disp: more credits returned than taken");

  a_credit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> (credit_r != '0))
  else $error("qlb_sched_disp: dispatch without a credit");

  a_ready_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> i_ready[head.book])
  else $error("qlb_sched_disp: dispatch for a stale or mid-less book");

  a_one_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dispatch_nxt.lane[0].valid && o_dispatch_nxt.lane[1].valid
      |-> (o_dispatch_nxt.lane[0].strike[STRIKE_W-1:BSTRIKE_W]
           == o_dispatch_nxt.lane[1].strike[STRIKE_W-1:BSTRIKE_W])
      && owned);

  a_no_empty_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dispatch.valid |-> o_dispatch.lane[0].valid || o_dispatch.lane[1].valid);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_dispatch.lane[l].valid |-> o_dispatch.valid && (32'(o_dispatch.lane[l].strike[0]) == l))
    else $error("qlb_sched_disp: strike in the wrong lane");
  end

  // Stamps of one strike never decrease while it stays added. A forced
  // dispatch is the first since an add, so it starts the strike's order again.
  seq_t last_stamp_r[NUM_STRIKES];
  logic [NUM_STRIKES-1:0] stamp_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_seen_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (o_dispatch.lane[l].valid) begin
          if (stamp_seen_r[o_dispatch.lane[l].strike] && !o_dispatch.lane[l].force_emit) begin
            a_stamp_order :
            assert (o_dispatch.stamp >= last_stamp_r[o_dispatch.lane[l].strike])
            else $error("qlb_sched_disp: stamp of strike %0d went back", o_dispatch.lane[l].strike);
          end
          stamp_seen_r[o_dispatch.lane[l].strike] <= 1'b1;
          last_stamp_r[o_dispatch.lane[l].strike] <= o_dispatch.stamp;
        end
      end
    end
  end
`endif

endmodule
