// Index of the highest set bit of a word, found by halving.
module qlb_best_msb #(
    parameter  int WIDTH   = 64,
    localparam int INDEX_W = $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_word,
    output logic               o_any,
    output logic [INDEX_W-1:0] o_index
);

  logic [WIDTH-1:0] window;
  logic [WIDTH-1:0] upper;
  logic [WIDTH-1:0] half_mask;

  always_comb begin
    window  = i_word;
    o_index = '0;
    for (int level = INDEX_W - 1; level >= 0; level--) begin
      half_mask = (WIDTH'(1) << (1 << level)) - WIDTH'(1);
      upper     = (window >> (1 << level)) & half_mask;
      if (|upper) begin
        o_index[level] = 1'b1;
        window         = upper;
      end else begin
        window = window & half_mask;
      end
    end
    o_any = |i_word;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH == (1 << INDEX_W))
    else $error("qlb_best_msb: WIDTH must be a power of two");
  end
`endif

endmodule
