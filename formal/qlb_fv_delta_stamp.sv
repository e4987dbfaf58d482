// Stamps of one strike on the delta stream strictly increase.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_delta_stamp
  import qlb_pkg::*;
#(
    parameter int CHECK_STRIKE = 0  // simulation only, formal picks any
) (
    input logic i_clk,
    input logic i_rst_n,
    input dispatch_t i_dispatch,
    input strike_evt_t i_strike_evt,
    input logic i_result_stage,  // lane results at the filter output
    input seq_t i_result_stamp,
    input logic i_result_valid[NUM_LANES],
    input lane_result_t [NUM_LANES-1:0] i_result,
    input delta_t i_result_call[NUM_LANES],
    input logic i_dlt_tvalid,
    input logic i_dlt_tready,
    input logic [DLT_DATA_W-1:0] i_dlt_tdata,
    input logic [DLT_USER_W-1:0] i_dlt_tuser
);

  // CHECKED STRIKE
  strike_t check_strike;

`ifdef FORMAL
  // An unreset flop that holds its value starts from any state, which makes
  // it the symbolic strike of the proof.
  strike_t any_strike_r;

  always_ff @(posedge i_clk) begin
    any_strike_r <= any_strike_r;
  end

  assign check_strike = any_strike_r;
`else
  assign check_strike = strike_t'(CHECK_STRIKE);
`endif

  // EMITTED STAMPS
  dlt_lane_t [NUM_LANES-1:0] beat_lanes;
  dlt_user_t                 beat_user;
  logic                      beat_hit;
  logic                      emitted_r;
  seq_t                      emitted_stamp_r;

  assign beat_lanes = i_dlt_tdata;
  assign beat_user  = i_dlt_tuser;

  always_comb begin
    beat_hit = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_dlt_tvalid && i_dlt_tready && beat_lanes[l].valid
          && (beat_lanes[l].strike == 12'(check_strike))) begin
        beat_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emitted_r <= 1'b0;
    end else if (beat_hit) begin
      emitted_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_hit) begin
      emitted_stamp_r <= beat_user.seq;
    end
  end

  // DISPATCHED STAMPS
  logic dispatch_hit;
  logic dispatch_force;
  logic dispatched_r;
  seq_t dispatch_stamp_r;
  logic added;
  logic added_r;  // strike added since its last dispatch
  logic event_hit;
  logic alive_r;

  always_comb begin
    dispatch_hit   = 1'b0;
    dispatch_force = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_dispatch.valid && i_dispatch.lane[l].valid
          && (i_dispatch.lane[l].strike == check_strike)) begin
        dispatch_hit   = 1'b1;
        dispatch_force = i_dispatch.lane[l].force_emit;
      end
    end
  end

  assign event_hit = i_strike_evt.valid
      && (i_strike_evt.block == check_strike[STRIKE_W-1:BSTRIKE_W])
      && i_strike_evt.mask[check_strike[BSTRIKE_W-1:0]];
  assign added = event_hit && i_strike_evt.alive;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dispatched_r <= 1'b0;
      added_r      <= 1'b0;
      alive_r      <= 1'b0;
    end else begin
      if (event_hit) begin
        alive_r <= i_strike_evt.alive;
      end
      if (dispatch_hit) begin
        dispatched_r <= 1'b1;
      end
      if (added) begin
        added_r <= 1'b1;
      end else if (dispatch_hit) begin
        added_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dispatch_hit) begin
      dispatch_stamp_r <= i_dispatch.stamp;
    end
  end

  // COMPUTED RESULTS
  // The datapath is cut in the proof, so one stamp is tied to one call delta
  // here. A stamp fixes ln S and the bank, and the active bank of a strike in
  // a chain cannot be written, so the real datapath gives the same.
  logic   result_hit;
  delta_t result_call;
  logic   computed_r;
  seq_t   computed_stamp_r;
  delta_t computed_call_r;

  always_comb begin
    result_hit  = 1'b0;
    result_call = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_result_stage && i_result_valid[l] && (i_result[l].strike == check_strike)) begin
        result_hit  = 1'b1;
        result_call = i_result_call[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      computed_r <= 1'b0;
    end else if (result_hit) begin
      computed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_hit) begin
      computed_stamp_r <= i_result_stamp;
      computed_call_r  <= result_call;
    end
  end

  // ENVIRONMENT
  // qlb_sched dispatches a strike with stamps that never decrease, even and
  // odd strikes in their own lanes. An add takes the stamp of a newer token,
  // so the first dispatch after it has a higher stamp, and only that dispatch
  // forces its result out. A strike is dispatched only while it is in a
  // chain, after its add has reached the lanes.
  logic env_live;
  logic env_order;
  logic env_force;
  logic env_parity;
  logic env_same_call;

  assign env_order = !(dispatch_hit && dispatched_r) || ((i_dispatch.stamp >= dispatch_stamp_r)
      && (!(added_r || added) || (i_dispatch.stamp > dispatch_stamp_r)));
  assign env_live = !dispatch_hit || (alive_r && !event_hit);
  assign env_force = !(dispatch_hit && dispatch_force) || added_r || added;
  assign env_same_call = !(result_hit && computed_r && (i_result_stamp == computed_stamp_r))
      || (result_call == computed_call_r);

  always_comb begin
    env_parity = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_dispatch.valid && i_dispatch.lane[l].valid && (32'(i_dispatch.lane[l].strike[0]) != l))
      begin
        env_parity = 1'b0;
      end
    end
  end

  // ASSERTIONS
  // Left unguarded because Yosys reads with SYNTHESIS defined, and a checker
  // is never synthesized.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  m_reset_once :
  assume property (@(posedge i_clk) !started_r || i_rst_n);
`endif  m_order :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_order);
  m_live :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_live);
  m_force :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_force);
  m_parity :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_parity);
  m_same_call :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_same_call);

  a_stamp_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(beat_hit && emitted_r) || (beat_user.seq > emitted_stamp_r));

  c_second_emit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) beat_hit && emitted_r);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// The proof watches the beats as they enter the output FIFO, which keeps the
// FIFO out of the model. A simulation can bind the stream ports to the unit's
// delta output instead.
bind qlb_delta qlb_fv_delta_stamp u_fv_delta_stamp (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_dispatch    (i_dispatch),
    .i_strike_evt  (i_strike_evt),
    .i_result_stage(meta_valid_r[OUT_STAGE]),
    .i_result_stamp(meta_r[OUT_STAGE].stamp),
    .i_result_valid(lane_stage_valid),
    .i_result      (o_result),
    .i_result_call (lane_call),
    .i_dlt_tvalid  (push),
    .i_dlt_tready  (1'b1),
    .i_dlt_tdata   (beat_lanes),
    .i_dlt_tuser   (beat_user)
);
