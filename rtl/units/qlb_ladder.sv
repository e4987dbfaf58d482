// Per-side level RAMs with read-modify-write forwarding and occupancy.
module qlb_ladder
  import qlb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  slot_meta_t i_meta,
    input  lop_t       i_lop,
    // Same two-cycle slot framing as the input, delayed by the pipeline
    output slot_meta_t o_meta,
    output lvl_upd_t   o_upd,
    output occ_upd_t   o_occ,
    output cnt_evt_t   o_cnt
);
endmodule
