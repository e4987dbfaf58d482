// Chain membership and rail states of the strikes, with adds and removals applied a block at a time.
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
    output blk_state_t   [ NUM_BLOCKS-1:0] o_block,
    output logic         [NUM_STRIKES-1:0] o_valid,
    output rail_e        [NUM_STRIKES-1:0] o_rail,        // an added strike reads as none
    output logic         [ NUM_BLOCKS-1:0] o_any_none,
    output logic         [ NUM_BLOCKS-1:0] o_any_low,
    output logic         [ NUM_BLOCKS-1:0] o_any_high,
    output logic         [ NUM_BLOCKS-1:0] o_set_low,     // a result at a rail returns now
    output logic         [ NUM_BLOCKS-1:0] o_set_high
);

  typedef logic [LSTRIKE_W-1:0] lane_index_t;  // strike index without its lane bit

  blk_state_t  [NUM_BLOCKS-1:0]                block_r;
  blk_state_t  [NUM_BLOCKS-1:0]                block_nxt;

  // RECENT DISPATCHES
  // Entry k holds the dispatch of k + 1 cycles ago, so the window covers every
  // dispatch younger than the one whose result returns now.
  logic        [LANE_DEPTH-1:0][NUM_LANES-1:0] recent_valid_r;
  lane_index_t [LANE_DEPTH-1:0][NUM_LANES-1:0] recent_index_r;
  logic        [ NUM_LANES-1:0]                dispatched;
  lane_index_t [ NUM_LANES-1:0]                dispatched_index;
  logic        [ NUM_LANES-1:0]                younger;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      dispatched[l]       = i_dispatch.valid && i_dispatch.lane[l].valid;
      dispatched_index[l] = i_dispatch.lane[l].strike[STRIKE_W-1:1];
      younger[l]          = 1'b0;
      for (int k = 0; k < LANE_DEPTH; k++) begin
        if (recent_valid_r[k][l] && (recent_index_r[k][l] == i_result[l].strike[STRIKE_W-1:1]))
        begin
          younger[l] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
    end else begin
      recent_valid_r <= {recent_valid_r[LANE_DEPTH-2:0], dispatched};
    end
  end

  always_ff @(posedge i_clk) begin
    recent_index_r <= {recent_index_r[LANE_DEPTH-2:0], dispatched_index};
  end

  // OPERATION MASK
  // A removal skips strikes that are already out of the chain
  bmask_t      op_mask;
  logic        op_exec;
  strike_evt_t evt_nxt;
  strike_evt_t evt_r;

  always_comb begin
    op_mask = i_op.mask;
    if (!i_op.alive) begin
      op_mask &= block_r[i_op.block].valid;
    end
    op_exec = i_op_valid && (op_mask != '0);
  end

  // STRIKE STATE
  // Priority rises from result to dispatch to operation, the newest cause winning.
  // A result sets the rail only while no younger dispatch of its strike is in
  // the lane and the strike has not been added since, because an older result
  // would hide the strike from a scan while a newer value is still coming.
  // Every write is decoded into a block select and a position mask, because a
  // write at a dynamic index into the 4,096-strike state costs synthesis a
  // full-width demux.
  logic   [ NUM_LANES-1:0][NUM_BLOCKS-1:0] result_block;
  bmask_t [ NUM_LANES-1:0]                 result_pos;
  logic   [NUM_BLOCKS-1:0]                 dispatch_block;
  bmask_t                                  dispatch_pos;
  logic   [NUM_BLOCKS-1:0]                 op_block;

  assign evt_nxt = '{valid: op_exec, block: i_op.block, mask: op_mask, alive: i_op.alive};

  always_comb begin
    dispatch_pos = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int j = 0; j < BLOCK_STRIKES; j++) begin
        result_pos[l][j] = i_result[l].valid && !younger[l]
            && (i_result[l].strike[BSTRIKE_W-1:0] == BSTRIKE_W'(j));
        if (dispatched[l] && (i_dispatch.lane[l].strike[BSTRIKE_W-1:0] == BSTRIKE_W'(j))) begin
          dispatch_pos[j] = 1'b1;
        end
      end
    end

    // Both lanes of a dispatch are in one block
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        result_block[l][b] = (i_result[l].strike[STRIKE_W-1:BSTRIKE_W] == block_t'(b));
      end
      dispatch_block[b] = dispatched[0]
          ? (i_dispatch.lane[0].strike[STRIKE_W-1:BSTRIKE_W] == block_t'(b))
          : (i_dispatch.lane[1].strike[STRIKE_W-1:BSTRIKE_W] == block_t'(b));
      op_block[b] = op_exec && (i_op.block == block_t'(b));
    end

    // Every returning rail counts, set or not, so the block bounds never miss one
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      o_set_low[b]  = 1'b0;
      o_set_high[b] = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (i_result[l].valid && result_block[l][b]) begin
          o_set_low[b] |= (i_result[l].rail == RAIL_LOW);
          o_set_high[b] |= (i_result[l].rail == RAIL_HIGH);
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block_state
    bmask_t op_set;
    bmask_t dispatch_clear;

    assign op_set = op_block[b] ? op_mask : '0;
    assign dispatch_clear = dispatch_block[b] ? dispatch_pos : '0;

    for (genvar j = 0; j < BLOCK_STRIKES; j++) begin : g_strike
      localparam int L = j % NUM_LANES;

      logic result_set;

      assign result_set = result_block[L][b] && result_pos[L][j] && block_r[b].valid[j]
          && (block_r[b].state[j] == STRIKE_NONE);
      assign block_nxt[b].valid[j] = op_set[j] ? i_op.alive : block_r[b].valid[j];
      assign block_nxt[b].state[j] = op_set[j] ? (i_op.alive ? STRIKE_ADDED : STRIKE_NONE)
          : dispatch_clear[j] ? STRIKE_NONE
          : result_set ? strike_state_e'(i_result[L].rail) : block_r[b].state[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        block_r[b] <= '0;  // out of its chain at STRIKE_NONE
      end
      evt_r <= '0;
    end else begin
      block_r <= block_nxt;
      evt_r   <= evt_nxt;
    end
  end

  // RAIL VIEWS AND BLOCK SUMMARIES
  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block_rails
    bmask_t none;
    bmask_t low;
    bmask_t high;

    for (genvar j = 0; j < BLOCK_STRIKES; j++) begin : g_strike
      assign o_valid[b*BLOCK_STRIKES+j] = block_r[b].valid[j];
      assign o_rail[b*BLOCK_STRIKES+j] = (block_r[b].state[j] == STRIKE_ADDED) ? RAIL_NONE
          : rail_e'(block_r[b].state[j]);
      assign none[j] = block_r[b].valid[j] && ((block_r[b].state[j] == STRIKE_NONE)
          || (block_r[b].state[j] == STRIKE_ADDED));
      assign low[j] = block_r[b].valid[j] && (block_r[b].state[j] == STRIKE_LOW);
      assign high[j] = block_r[b].valid[j] && (block_r[b].state[j] == STRIKE_HIGH);
    end

    assign o_any_none[b] = |none;
    assign o_any_low[b]  = |low;
    assign o_any_high[b] = |high;
  end

  assign o_add_valid  = op_exec && i_op.alive;
  assign o_add_block  = i_op.block;
  assign o_strike_evt = evt_r;
  assign o_block      = block_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_strike_evt.valid |-> (o_strike_evt.mask != '0));

  a_evt_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strike_evt.valid |-> ((o_strike_evt.mask
      & block_r[o_strike_evt.block].valid)
      == (o_strike_evt.alive ? o_strike_evt.mask : '0)))
  else $error("qlb_sched_strike: strike event does not match the chain state");

  // Dispatches of LANE_DEPTH + 1 cycles ago, for the lane latency check
  logic    [LANE_DEPTH:0][NUM_LANES-1:0] age_valid_r;
  strike_t [LANE_DEPTH:0][NUM_LANES-1:0] age_strike_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_valid_r <= '0;
    end else begin
      age_valid_r <= {age_valid_r[LANE_DEPTH-1:0], dispatched};
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      age_strike_r[0][l] <= i_dispatch.lane[l].strike;
    end
    age_strike_r[LANE_DEPTH:1] <= age_strike_r[LANE_DEPTH-1:0];
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_result_check
    logic evt_hit;

    assign evt_hit = o_strike_evt.valid
        && (o_strike_evt.block == i_result[l].strike[STRIKE_W-1:BSTRIKE_W])
        && o_strike_evt.mask[i_result[l].strike[BSTRIKE_W-1:0]];

    // The younger-dispatch window holds only if the lanes have exactly this latency
    a_result_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_result[l].valid |-> age_valid_r[LANE_DEPTH][l]
        && (age_strike_r[LANE_DEPTH][l] == i_result[l].strike))
    else $error("qlb_sched_strike: lane %0d result out of step with its dispatch", l);

    // The lanes drop every result whose strike changed after its dispatch,
    // except one that left the lane in the cycle of the change
    a_result_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_result[l].valid && o_valid[i_result[l].strike] && !younger[l] && !evt_hit
        |-> (block_r[i_result[l].strike[STRIKE_W-1:BSTRIKE_W]].state[i_result[l].strike[BSTRIKE_W-1:0]]
             == STRIKE_NONE))
    else $error("qlb_sched_strike: result of strike %0d after its add", i_result[l].strike);

    a_result_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_result[l].valid |-> (32'(i_result[l].strike[0]) == l));

    // The block of an operation is never dispatched in the cycle it is applied
    a_dispatch_applied :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        op_exec && dispatched[l] |-> (i_dispatch.lane[l].strike[STRIKE_W-1:BSTRIKE_W] != i_op.block))
    else $error("qlb_sched_strike: strike dispatched before its operation applied");

    a_dispatch_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dispatched[l] |-> o_valid[i_dispatch.lane[l].strike])
    else $error("qlb_sched_strike: strike dispatched outside its chain");
  end
`endif

endmodule
