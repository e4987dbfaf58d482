// AXI4-Lite register file, counters, interrupts and command staging.
module qlb_cfg
  import qlb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // AXI4-LITE
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [1:0]             s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0]             s_axil_rresp,
    output logic                   o_irq,
    // INGRESS
    output logic [NUM_FEEDS-1:0]   o_resync,
    output logic                   o_bcmd_valid,
    output bcmd_t                  o_bcmd,
    input  logic                   i_bcmd_accept,
    input  logic [NUM_FEEDS-1:0]   i_bcmd_empty,
    input  cmd_done_t              i_bcmd_done,
    input  book_vec_t              i_bound,
    input  feed_t [NUM_BOOKS-1:0]  i_book_feed,
    input  logic                   i_init_done,
    // SCHED
    output logic                   o_scmd_valid,
    output scmd_t                  o_scmd,
    input  logic                   i_scmd_accept,
    input  logic [NUM_FEEDS-1:0]   i_scmd_empty,
    input  cmd_done_t              i_scmd_done,
    output prm_wr_t                o_prm_wr,
    input  logic                   i_prm_wr_done,
    input  logic                   i_prm_wr_ok,
    output strike_t                o_state_strike,
    input  logic [31:0]            i_state,
    input  gen_t [NUM_BOOKS-1:0]   i_gen,
    input  book_vec_t              i_active_bank,
    // STATUS AND COUNTS
    input  book_vec_t              i_stale,
    input  cnt_evt_t [NUM_CNT_SRC-1:0] i_cnt
);
endmodule
