// Change filter of one lane, with its last-delta RAM.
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
    input  logic                             i_live,         // no add or removal since dispatch
    input  strike_t                          i_strike,
    input  logic                             i_force_emit,
    input  logic         [DISPATCH_ID_W-1:0] i_dispatch_id,
    input  delta_t                           i_call,
    output lane_result_t                     o_result,
    output logic                             o_emit,
    output delta_t                           o_call,
    output delta_t                           o_put,
    output logic                             o_stage_valid,
    output logic         [DISPATCH_ID_W-1:0] o_dispatch_id
);

  localparam delta_t CALL_MAX = {1'b0, {(DELTA_W - 1) {1'b1}}};

  typedef logic [LSTRIKE_W-1:0] index_t;

  index_t index;
  logic   current;

  assign index   = i_strike[STRIKE_W-1:1];
  assign current = i_valid && i_live;

  // LAST-DELTA RAM
  // A result written in the cycle of the next read of its strike collides in
  // the RAM, so that write is kept a cycle and replaces the read data. The
  // first result after an add is forced out, which also overwrites whatever
  // the strike's earlier life left in the RAM.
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

  assign last       = last_fwd_r ? last_fwd_data_r : last_rd_data;
  assign changed    = i_force_emit || (i_call != last);
  assign emit       = current && changed;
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
      result_rail_r   <= rail;
      o_call          <= i_call;
      o_put           <= {1'b1, i_call[DELTA_W-2:0]};
      o_dispatch_id   <= i_dispatch_id;
    end
  end

  always_comb begin
    o_result.valid  = result_valid_r;
    o_result.strike = result_strike_r;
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
  a_live_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live |-> i_valid);
  a_last_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) current && !i_force_emit |-> !$isunknown(
      last
  ))
  else $error("qlb_delta_filter: unforced result of a strike that has not emitted since its add");
  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |=> i_valid && (i_strike == $past(
      i_rd_strike
  )));
`endif

endmodule
