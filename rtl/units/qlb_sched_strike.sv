// Per-strike chain state and rails, and the engine that applies strike adds and removals.
module qlb_sched_strike
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // OPERATIONS
    input  logic                           i_op_push,
    input  strike_op_t                     i_op,
    output logic                           o_op_full,
    output logic                           o_op_busy,
    output logic                           o_add_valid,
    output block_t                         o_add_block,
    output strike_evt_t                    o_strike_evt,
    // DISPATCH AND RESULTS
    // verilator lint_off UNUSEDSIGNAL
    // Only the lane strikes of a dispatch change strike state
    input  dispatch_t                      i_dispatch,
    // verilator lint_on UNUSEDSIGNAL
    input  lane_result_t [  NUM_LANES-1:0] i_result,
    // STATE
    output logic         [NUM_STRIKES-1:0] o_valid,
    output addcnt_t      [NUM_STRIKES-1:0] o_addcnt,
    output rail_e        [NUM_STRIKES-1:0] o_rail,
    output logic         [NUM_STRIKES-1:0] o_force,
    output logic         [ NUM_BLOCKS-1:0] o_any_none,
    output logic         [ NUM_BLOCKS-1:0] o_any_low,
    output logic         [ NUM_BLOCKS-1:0] o_any_high
);

  localparam int OPQ_CNT_W = $clog2(OPQ_DEPTH + 1);
  localparam int FLIGHT_W = 4;  // dispatches of one strike between dispatch and result

  typedef logic [FLIGHT_W-1:0] flight_t;

  logic        [NUM_STRIKES-1:0] valid_r;
  logic        [NUM_STRIKES-1:0] valid_nxt;
  addcnt_t     [NUM_STRIKES-1:0] addcnt_r;
  addcnt_t     [NUM_STRIKES-1:0] addcnt_nxt;
  rail_e       [NUM_STRIKES-1:0] rail_r;
  rail_e       [NUM_STRIKES-1:0] rail_nxt;
  logic        [NUM_STRIKES-1:0] force_r;
  logic        [NUM_STRIKES-1:0] force_nxt;
  flight_t     [NUM_STRIKES-1:0] flight_r;
  flight_t     [NUM_STRIKES-1:0] flight_nxt;

  // OPERATION QUEUE
  strike_op_t                    op_head;
  logic                          op_empty;
  logic                          op_pop;
  logic        [  OPQ_CNT_W-1:0] op_count;
  bmask_t                        op_done_r;
  bmask_t                        op_done_nxt;
  bmask_t                        op_live;
  bmask_t                        op_pick;
  logic                          op_exec;
  strike_t                       op_strike;
  strike_evt_t                   evt_r;

  qlb_fifo #(
      .WIDTH($bits(strike_op_t)),
      .DEPTH(OPQ_DEPTH)
  ) u_op_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_op_push),
      .i_data (i_op),
      .i_pop  (op_pop),
      .o_data (op_head),
      .o_empty(op_empty),
      .o_full (o_op_full),
      .o_count(op_count)
  );

  // A removal skips strikes that are already out of the chain
  always_comb begin
    op_live = op_head.mask & ~op_done_r;
    if (!op_head.alive) begin
      op_live &= valid_r[{op_head.block, {BSTRIKE_W{1'b0}}}+:BLOCK_STRIKES];
    end
    op_pick = op_live & (~op_live + 1'b1);
    op_exec = !op_empty && (op_live != '0);
    op_pop = !op_empty && ((op_live & ~op_pick) == '0);
    op_strike = {op_head.block, {BSTRIKE_W{1'b0}}};
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      if (op_pick[j]) begin
        op_strike[BSTRIKE_W-1:0] = BSTRIKE_W'(j);
      end
    end
    if (op_pop) begin
      op_done_nxt = '0;
    end else if (op_exec) begin
      op_done_nxt = op_done_r | op_pick;
    end else begin
      op_done_nxt = op_done_r;
    end
  end

  // STRIKE STATE
  // Priority rises from result to dispatch to operation, the newest cause winning.
  // Only the result of the last dispatch in flight sets a rail. An older result
  // would hide the strike from a later scan while a newer value is still coming.
  always_comb begin
    valid_nxt  = valid_r;
    addcnt_nxt = addcnt_r;
    rail_nxt   = rail_r;
    force_nxt  = force_r;
    flight_nxt = flight_r;

    for (int l = 0; l < NUM_LANES; l++) begin
      strike_t s;
      s = i_result[l].strike;
      if (i_result[l].valid && valid_r[s] && (addcnt_r[s] == i_result[l].addcnt)
          && (flight_r[s] != '0)) begin
        flight_nxt[s] = flight_r[s] - 1'b1;
        if (flight_r[s] == flight_t'(1)) begin
          rail_nxt[s] = i_result[l].rail;
        end
      end
    end

    for (int l = 0; l < NUM_LANES; l++) begin
      strike_t s;
      s = i_dispatch.lane[l].strike;
      if (i_dispatch.valid && i_dispatch.lane[l].valid) begin
        rail_nxt[s]   = RAIL_NONE;
        force_nxt[s]  = 1'b0;
        flight_nxt[s] = flight_nxt[s] + 1'b1;
      end
    end

    if (op_exec) begin
      valid_nxt[op_strike]  = op_head.alive;
      addcnt_nxt[op_strike] = addcnt_r[op_strike] + 1'b1;
      rail_nxt[op_strike]   = RAIL_NONE;
      force_nxt[op_strike]  = op_head.alive;
      flight_nxt[op_strike] = '0;
    end
  end

  // verilator lint_off WIDTHCONCAT
  // The reset of the add counts is one wide constant, which is intended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      addcnt_r  <= '0;
      rail_r    <= '0;  // every strike at RAIL_NONE
      force_r   <= '0;
      flight_r  <= '0;
      op_done_r <= '0;
      evt_r     <= '0;
    end else begin
      valid_r      <= valid_nxt;
      addcnt_r     <= addcnt_nxt;
      rail_r       <= rail_nxt;
      force_r      <= force_nxt;
      flight_r     <= flight_nxt;
      op_done_r    <= op_done_nxt;
      evt_r.valid  <= op_exec;
      evt_r.strike <= op_strike;
      evt_r.addcnt <= addcnt_r[op_strike] + 1'b1;
      evt_r.alive  <= op_head.alive;
    end
  end
  // verilator lint_on WIDTHCONCAT

  // BLOCK RAIL SUMMARIES
  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block_rails
    bmask_t none;
    bmask_t low;
    bmask_t high;

    for (genvar j = 0; j < BLOCK_STRIKES; j++) begin : g_strike
      assign none[j] = valid_r[b*BLOCK_STRIKES+j] && (rail_r[b*BLOCK_STRIKES+j] == RAIL_NONE);
      assign low[j]  = valid_r[b*BLOCK_STRIKES+j] && (rail_r[b*BLOCK_STRIKES+j] == RAIL_LOW);
      assign high[j] = valid_r[b*BLOCK_STRIKES+j] && (rail_r[b*BLOCK_STRIKES+j] == RAIL_HIGH);
    end

    assign o_any_none[b] = |none;
    assign o_any_low[b]  = |low;
    assign o_any_high[b] = |high;
  end

  assign o_op_busy    = !op_empty;
  assign o_add_valid  = op_exec && op_head.alive;
  assign o_add_block  = op_head.block;
  assign o_strike_evt = evt_r;
  assign o_valid      = valid_r;
  assign o_addcnt     = addcnt_r;
  assign o_rail       = rail_r;
  assign o_force      = force_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_op_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_count <= OPQ_CNT_W'(OPQ_DEPTH));

  a_op_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_push |-> !o_op_full)
  else $error("qlb_sched_strike: operation pushed while full");

  a_evt_one_strike :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_exec |-> $onehot(op_pick));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_result_check
    // A result whose add count is stale leaves the rail alone
    a_rail_addcnt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_result[l].valid
        && (!valid_r[i_result[l].strike] || (addcnt_r[i_result[l].strike] != i_result[l].addcnt))
        |-> (rail_nxt[i_result[l].strike] == rail_r[i_result[l].strike])
        || (rail_nxt[i_result[l].strike] == RAIL_NONE))
    else $error("qlb_sched_strike: rail set by a stale add count");

    a_flight_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dispatch.valid && i_dispatch.lane[l].valid
        |-> (flight_r[i_dispatch.lane[l].strike] != '1))
    else $error("qlb_sched_strike: too many dispatches of one strike in flight");

    a_result_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_result[l].valid |-> (32'(i_result[l].strike[0]) == l));
  end
`endif

endmodule
