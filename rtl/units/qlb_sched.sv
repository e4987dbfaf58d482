// Strike refresh scheduler: dirty marking, block scan and lane dispatch.
module qlb_sched
  import qlb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  mid_token_t            i_token,
    // HOST COMMANDS AND WRITES
    input  logic                  i_scmd_valid,
    input  scmd_t                 i_scmd,
    output logic                  o_scmd_accept,   // same cycle as i_scmd_valid
    output logic [NUM_FEEDS-1:0]  o_scmd_empty,
    output cmd_done_t             o_scmd_done,
    output cnt_evt_t              o_cnt,
    input  prm_wr_t               i_prm_wr,        // held until o_prm_wr_done
    output logic                  o_prm_wr_done,
    output logic                  o_prm_wr_ok,
    input  strike_t               i_state_strike,
    output logic [31:0]           o_state,         // PRM_STATE fields
    output gen_t [NUM_BOOKS-1:0]  o_gen,
    output book_vec_t             o_active_bank,
    // LANES
    output prm_wr_t               o_prm_wr,        // accepted parameter writes
    output strike_evt_t           o_strike_evt,
    output dispatch_t             o_dispatch,
    input  logic [1:0]            i_dlt_credit,
    input  lane_result_t [NUM_LANES-1:0] i_result
);
endmodule
