// Delta unit alone with free dispatches, parameter writes, strike events and backpressure.
module qlb_fv_dlt_port
  import qlb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_watch,
    input  dispatch_t              i_dispatch,
    input  prm_wr_t                i_prm_wr,
    input  strike_evt_t            i_strike_evt,
    input  logic                   i_dlt_tready,
    output logic [            1:0] o_dlt_credit
);

  logic                  dlt_tvalid;
  logic [DLT_DATA_W-1:0] dlt_tdata;

  qlb_delta u_delta (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dispatch  (i_dispatch),
      .i_prm_wr    (i_prm_wr),
      .i_strike_evt(i_strike_evt),
      .o_result    (),
      .o_dlt_tvalid(dlt_tvalid),
      .i_dlt_tready(i_dlt_tready),
      .o_dlt_tdata (dlt_tdata),
      .o_dlt_tuser (),
      .o_dlt_credit(o_dlt_credit)
  );

  qlb_fv_delta_port u_fv_delta_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_watch       (i_watch),
      .i_dispatch    (i_dispatch),
      .i_stage_valid ({u_delta.lane_stage_valid[1], u_delta.lane_stage_valid[0]}),
      .i_stage_emit  ({u_delta.lane_emit[1], u_delta.lane_emit[0]}),
      .i_stage_result(u_delta.o_result),
      .i_push        (u_delta.push),
      .i_dlt_tvalid  (dlt_tvalid),
      .i_dlt_tready  (i_dlt_tready),
      .i_dlt_tdata   (dlt_tdata),
      .i_dlt_credit  (o_dlt_credit)
  );

endmodule
