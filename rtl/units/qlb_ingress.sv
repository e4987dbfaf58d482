// Event input, sequence check, subscription filter and slot issue.
module qlb_ingress
  import qlb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // EVENT STREAM
    input  logic                  i_ev_tvalid,
    output logic                  o_ev_tready,
    input  logic [EV_DATA_W-1:0]  i_ev_tdata,
    input  logic [EV_USER_W-1:0]  i_ev_tuser,
    input  logic [1:0]            i_ev_tid,
    // PIPELINE
    input  logic                  i_init_done,   // order table swept
    input  logic [1:0]            i_lvl_credit,  // level beat credits returned
    input  logic                  i_slot_hold,   // leave the next slot empty
    output slot_t                 o_slot,
    // HOST
    input  logic [NUM_FEEDS-1:0]  i_resync,
    input  logic                  i_bcmd_valid,
    input  bcmd_t                 i_bcmd,
    output logic                  o_bcmd_accept, // same cycle as i_bcmd_valid
    output logic [NUM_FEEDS-1:0]  o_bcmd_empty,
    output cmd_done_t             o_bcmd_done,
    output book_vec_t             o_bound,
    output feed_t [NUM_BOOKS-1:0] o_book_feed,
    output cnt_evt_t              o_cnt_feed,
    output cnt_evt_t              o_cnt_cmd
);
endmodule
