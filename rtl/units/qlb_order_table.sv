// Order table with two hashed halves, overflow CAM and in-flight forwarding.
module qlb_order_table
  import qlb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  slot_t      i_slot,
    output logic       o_init_done,
    // Cycle A of a slot carries o_meta and the first operation, cycle B the second
    output slot_meta_t o_meta,
    output lop_t       o_lop,
    output cnt_evt_t   o_cnt
);
endmodule
