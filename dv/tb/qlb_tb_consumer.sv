// Quoting-consumer model: random tready on one output port.
module qlb_tb_consumer (
    input  logic       i_clk,
    input  logic [7:0] i_percent,  // ready probability
    output logic       o_ready
);

  always @(posedge i_clk) o_ready <= $urandom_range(99) < 32'(i_percent);

endmodule
