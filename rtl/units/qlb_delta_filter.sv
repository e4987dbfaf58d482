// Add-count check and change filter of one lane, with its last-delta RAM.
module qlb_delta_filter
  import qlb_pkg::*;
#(
    parameter int LANE = 0,
    parameter int DISPATCH_ID_W = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_rd_valid,
    input  strike_t                          i_rd_strike,
    input  logic                             i_valid,
    input  strike_t                          i_strike,
    input  addcnt_t                          i_addcnt,
    input  logic                             i_force_emit,
    input  logic         [DISPATCH_ID_W-1:0] i_dispatch_id,
    input  delta_t                           i_call,
    input  strike_evt_t                      i_strike_evt,
    output lane_result_t                     o_result,
    output logic                             o_emit,
    output delta_t                           o_call,
    output delta_t                           o_put,
    output logic                             o_stage_valid,
    output logic         [DISPATCH_ID_W-1:0] o_dispatch_id
);

  localparam delta_t CALL_MAX = {1'b0, {(DELTA_W - 1) {1'b1}}};
  localparam int BLOCK_LANE_STRIKES = BLOCK_STRIKES / NUM_LANES;

  typedef logic [LSTRIKE_W-1:0] index_t;

  // STRIKE STATE
  logic    [LANE_STRIKES-1:0] alive_r;  // packed, so synthesis keeps them in flops
  logic    [LANE_STRIKES-1:0] emitted_r;
  addcnt_t [LANE_STRIKES-1:0] addcnt_r;
  index_t  index;
  logic    evt_hit;
  addcnt_t evt_addcnt;

  assign index = i_strike[STRIKE_W-1:1];

  // Event on the strike in the filter cycle
  always_comb begin
    logic [BSTRIKE_W-1:0] offset;
    offset = i_strike[BSTRIKE_W-1:0];
    evt_hit = i_strike_evt.valid && (i_strike[STRIKE_W-1:BSTRIKE_W] == i_strike_evt.block)
        && i_strike_evt.mask[offset];
    evt_addcnt = i_strike_evt.addcnt[offset];
  end

  // An add or removal in the filter cycle applies before the result, so a result
  // of the old add is dropped as soon as the event is seen.
  logic    alive;
  addcnt_t addcnt;
  logic    emitted;
  logic    current;

  always_comb begin
    alive   = alive_r[index];
    addcnt  = addcnt_r[index];
    emitted = emitted_r[index];
    if (evt_hit) begin
      alive = i_strike_evt.alive;
      if (i_strike_evt.alive) begin
        addcnt  = evt_addcnt;
        emitted = 1'b0;
      end
    end
    current = i_valid && alive && (addcnt == i_addcnt);
  end

  // LAST-DELTA RAM
  // A result written in the cycle of the next read of its strike collides in
  // the RAM, so that write is kept a cycle and replaces the read data.
  logic   last_wr_en;
  delta_t last_rd_data;
  logic   last_fwd_r;
  delta_t last_fwd_data_r;
  delta_t last;
  logic   changed;
  logic   emit;

  qlb_ram_1r1w #(
      .WIDTH(DELTA_W),
      .DEPTH(LANE_STRIKES)
  ) u_last_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(i_rd_strike[STRIKE_W-1:1]),
      .o_rd_data(last_rd_data),
      .i_wr_en  (last_wr_en),
      .i_wr_addr(index),
      .i_wr_data(i_call)
  );

  assign last    = last_fwd_r ? last_fwd_data_r : last_rd_data;
  assign changed = !emitted || i_force_emit || (i_call != last);
  assign emit    = current && changed;
  assign last_wr_en = emit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_fwd_r <= 1'b0;
    end else begin
      last_fwd_r <= emit && i_rd_valid && (i_rd_strike[STRIKE_W-1:1] == index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      last_fwd_data_r <= i_call;
    end
  end

  // STATE UPDATE
  // The emit write comes last, so a result of the new add in the cycle of the
  // add itself still marks the strike as emitted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < LANE_STRIKES; i++) begin
        alive_r[i]   <= 1'b0;
        emitted_r[i] <= 1'b0;
        addcnt_r[i]  <= '0;
      end
    end else begin
      for (int k = 0; k < BLOCK_LANE_STRIKES; k++) begin
        int     j;
        index_t evt_index;
        j = NUM_LANES * k + LANE;
        evt_index = {i_strike_evt.block, (BSTRIKE_W - 1)'(k)};
        if (i_strike_evt.valid && i_strike_evt.mask[j]) begin
          alive_r[evt_index] <= i_strike_evt.alive;
          if (i_strike_evt.alive) begin
            addcnt_r[evt_index]  <= i_strike_evt.addcnt[j];
            emitted_r[evt_index] <= 1'b0;
          end
        end
      end
      if (emit) begin
        emitted_r[index] <= 1'b1;
      end
    end
  end

  // OUTPUT
  rail_e rail;

  always_comb begin
    if (i_call == '0) begin
      rail = RAIL_LOW;
    end else if (i_call == CALL_MAX) begin
      rail = RAIL_HIGH;
    end else begin
      rail = RAIL_NONE;
    end
  end

  logic    result_valid_r;
  strike_t result_strike_r;
  addcnt_t result_addcnt_r;
  rail_e   result_rail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      o_emit         <= 1'b0;
      o_stage_valid  <= 1'b0;
    end else begin
      result_valid_r <= current;
      o_emit         <= emit;
      o_stage_valid  <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      result_strike_r <= i_strike;
      result_addcnt_r <= i_addcnt;
      result_rail_r   <= rail;
      o_call          <= i_call;
      o_put           <= {1'b1, i_call[DELTA_W-2:0]};
      o_dispatch_id   <= i_dispatch_id;
    end
  end

  always_comb begin
    o_result.valid  = result_valid_r;
    o_result.strike = result_strike_r;
    o_result.addcnt = result_addcnt_r;
    o_result.rail   = result_rail_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_strike[0] == LANE[0]));
  a_call_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !i_call[DELTA_W-1]);
  a_emit_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> current);
  a_last_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    current && emitted && !i_force_emit |-> !$isunknown(
      last
  ))
  else $error("qlb_delta_filter: last delta unknown for a strike that has emitted");
  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |=> i_valid && (i_strike == $past(
      i_rd_strike
  )));
`endif

endmodule
