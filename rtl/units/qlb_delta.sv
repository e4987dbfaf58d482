// Two delta lanes, change filter and the delta output stream.
module qlb_delta
  import qlb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  dispatch_t             i_dispatch,
    input  prm_wr_t               i_prm_wr,
    input  strike_evt_t           i_strike_evt,
    output lane_result_t [NUM_LANES-1:0] o_result,
    // DELTA STREAM
    output logic                  o_dlt_tvalid,
    input  logic                  i_dlt_tready,
    output logic [DLT_DATA_W-1:0] o_dlt_tdata,
    output logic [DLT_USER_W-1:0] o_dlt_tuser,
    output logic [1:0]            o_dlt_credit
);
endmodule
