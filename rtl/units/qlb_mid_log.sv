// Mid in half ticks and its natural log.
module qlb_mid_log
  import qlb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  book_token_t i_token,
    output mid_token_t  o_token
);
endmodule
