// Delta unit alone, driven within the dispatch rules that the scheduler is proved to keep.
module qlb_fv_dlt_stamp
  import qlb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  dispatch_t              i_dispatch,
    input  prm_wr_t                i_prm_wr,
    input  strike_evt_t            i_strike_evt,
    input  logic                   i_dlt_tready,
    output logic [            1:0] o_dlt_credit
);

  // NARROW DATA
  // With the CDF output cut, stamps, ln S and the parameter words are only
  // copied and compared, so every trace of the proof depth has a twin whose
  // values fit in DATA_FREE_W bits. The upper bits are tied to zero.
  localparam int DATA_FREE_W = 8;

  dispatch_t dispatch;
  prm_wr_t   prm_wr;

  always_comb begin
    dispatch            = i_dispatch;
    dispatch.stamp      = SEQ_W'(i_dispatch.stamp[DATA_FREE_W-1:0]);
    dispatch.ln_s       = LN_W'(i_dispatch.ln_s[DATA_FREE_W-1:0]);
    prm_wr              = i_prm_wr;
    prm_wr.prm          = '0;
    prm_wr.prm.ln_k     = LN_W'(i_prm_wr.prm.ln_k[DATA_FREE_W-1:0]);
  end

  // An unreset flop that holds its value is the symbolic strike
  strike_t any_strike_r;

  always_ff @(posedge i_clk) begin
    any_strike_r <= any_strike_r;
  end

  logic                  dlt_tvalid;
  logic [DLT_DATA_W-1:0] dlt_tdata;
  logic [DLT_USER_W-1:0] dlt_tuser;

  qlb_delta u_delta (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dispatch  (dispatch),
      .i_prm_wr    (prm_wr),
      .i_strike_evt(i_strike_evt),
      .o_result    (),
      .o_dlt_tvalid(dlt_tvalid),
      .i_dlt_tready(i_dlt_tready),
      .o_dlt_tdata (dlt_tdata),
      .o_dlt_tuser (dlt_tuser),
      .o_dlt_credit(o_dlt_credit)
  );

  // CHECKERS
  qlb_fv_sched_order #(
      .AS_ASSUMPTION(1'b1)
  ) u_fv_sched_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_check_strike(any_strike_r),
      .i_dispatch    (dispatch),
      .i_strike_evt  (i_strike_evt),
      .i_lane_prm_wr (prm_wr)
  );

  qlb_fv_delta_stamp u_fv_delta_stamp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_check_strike (any_strike_r),
      .i_read_valid   ({u_delta.g_lane[1].u_lane.valid_r[1], u_delta.g_lane[0].u_lane.valid_r[1]}),
      .i_read_strike  ({u_delta.g_lane[1].u_lane.stage_r[1].strike,
                        u_delta.g_lane[0].u_lane.stage_r[1].strike}),
      .i_read_ln_s    ({u_delta.g_lane[1].u_lane.ln_s_r, u_delta.g_lane[0].u_lane.ln_s_r}),
      .i_read_prm     ({u_delta.g_lane[1].u_lane.prm, u_delta.g_lane[0].u_lane.prm}),
      .i_filter_valid ({u_delta.g_lane[1].u_lane.valid_r[11], u_delta.g_lane[0].u_lane.valid_r[11]}),
      .i_filter_strike({u_delta.g_lane[1].u_lane.stage_r[11].strike,
                        u_delta.g_lane[0].u_lane.stage_r[11].strike}),
      .i_filter_call  ({u_delta.g_lane[1].u_lane.call, u_delta.g_lane[0].u_lane.call}),
      .i_dlt_tvalid   (dlt_tvalid),
      .i_dlt_tready   (i_dlt_tready),
      .i_dlt_tdata    (dlt_tdata),
      .i_dlt_tuser    (dlt_tuser)
  );

endmodule
