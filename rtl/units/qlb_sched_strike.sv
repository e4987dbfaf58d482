// Per-strike chain state and rails, with strike adds and removals applied a block at a time.
module qlb_sched_strike
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // OPERATIONS
    input  logic                           i_op_valid,
    input  strike_op_t                     i_op,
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

  // OPERATION MASK
  // A removal skips strikes that are already out of the chain
  bmask_t                        op_mask;
  logic                          op_exec;
  strike_evt_t                   evt_nxt;
  strike_evt_t                   evt_r;

  always_comb begin
    op_mask = i_op.mask;
    if (!i_op.alive) begin
      op_mask &= valid_r[{i_op.block, {BSTRIKE_W{1'b0}}}+:BLOCK_STRIKES];
    end
    op_exec = i_op_valid && (op_mask != '0);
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
    evt_nxt    = '0;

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

    evt_nxt.valid = op_exec;
    evt_nxt.block = i_op.block;
    evt_nxt.mask  = op_mask;
    evt_nxt.alive = i_op.alive;
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      strike_t s;
      s = {i_op.block, BSTRIKE_W'(j)};
      evt_nxt.addcnt[j] = addcnt_r[s] + 1'b1;
      if (op_exec && op_mask[j]) begin
        valid_nxt[s]  = i_op.alive;
        addcnt_nxt[s] = addcnt_r[s] + 1'b1;
        rail_nxt[s]   = RAIL_NONE;
        force_nxt[s]  = i_op.alive;
        flight_nxt[s] = '0;
      end
    end
  end

  // verilator lint_off WIDTHCONCAT
  // The reset of the add counts and flight counts is one wide constant, which is intended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      addcnt_r <= '0;
      rail_r   <= '0;  // every strike at RAIL_NONE
      force_r  <= '0;
      flight_r <= '0;
      evt_r    <= '0;
    end else begin
      valid_r  <= valid_nxt;
      addcnt_r <= addcnt_nxt;
      rail_r   <= rail_nxt;
      force_r  <= force_nxt;
      flight_r <= flight_nxt;
      evt_r    <= evt_nxt;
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

  assign o_add_valid  = op_exec && i_op.alive;
  assign o_add_block  = i_op.block;
  assign o_strike_evt = evt_r;
  assign o_valid      = valid_r;
  assign o_addcnt     = addcnt_r;
  assign o_rail       = rail_r;
  assign o_force      = force_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_strike_evt.valid |-> (o_strike_evt.mask != '0));

  a_evt_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strike_evt.valid |-> ((o_strike_evt.mask
      & valid_r[{o_strike_evt.block, {BSTRIKE_W{1'b0}}}+:BLOCK_STRIKES])
      == (o_strike_evt.alive ? o_strike_evt.mask : '0)))
  else $error("qlb_sched_strike: strike event does not match the chain state");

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

    // The block of an operation is never dispatched in the cycle it is applied
    a_dispatch_applied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        op_exec && i_dispatch.valid && i_dispatch.lane[l].valid
        |-> (i_dispatch.lane[l].strike[STRIKE_W-1:BSTRIKE_W] != i_op.block))
    else $error("qlb_sched_strike: strike dispatched before its operation applied");
  end
`endif

endmodule
