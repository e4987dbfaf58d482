// One-read one-write RAM with a registered read, behind which every RAM sits.
module qlb_ram_1r1w #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

`ifdef QLB_ASAP7
  qlb_ram_asap7 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macro (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data)
  );
`else
  logic [WIDTH-1:0] mem_r[DEPTH];

  // The array is never initialized, so a read of an unwritten word gives X
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // A read of the word written in the same cycle is undefined
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      if (i_wr_en && (i_wr_addr == i_rd_addr)) begin
        o_rd_data <= 'x;
      end else begin
        o_rd_data <= mem_r[i_rd_addr];
      end
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
  a_wr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));
`endif

endmodule
