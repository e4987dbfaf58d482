// Best-price search, book flags and level beat assembly.
module qlb_best
  import qlb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  slot_meta_t            i_meta,
    input  lvl_upd_t              i_upd,
    input  occ_upd_t              i_occ,
    // LEVEL STREAM
    output logic                  o_lvl_tvalid,
    input  logic                  i_lvl_tready,
    output logic [LVL_DATA_W-1:0] o_lvl_tdata,
    output logic [LVL_USER_W-1:0] o_lvl_tuser,
    output logic [1:0]            o_lvl_credit,
    // TOKENS AND STATUS
    output book_token_t           o_token,
    output book_vec_t             o_stale
);
endmodule
