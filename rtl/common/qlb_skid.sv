// Skid buffer with a registered ready.
module qlb_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // INPUT
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // OUTPUT
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             full_r;
  logic [WIDTH-1:0] data_r;

  // While empty the beat passes straight through, so o_data is not registered
  assign o_ready = !full_r;
  assign o_valid = full_r || i_valid;
  assign o_data  = full_r ? data_r : i_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else if (full_r) begin
      if (i_ready) begin
        full_r <= 1'b0;
      end
    end else if (i_valid && !i_ready) begin
      full_r <= 1'b1;
    end
  end

  // Held beat
  always_ff @(posedge i_clk) begin
    if (!full_r && i_valid && !i_ready) begin
      data_r <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic output_stall;

  assign output_stall = o_valid && !i_ready;

  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_stall |=> o_valid)
  else $error("qlb_skid: beat dropped while stalled");
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_stall |=> $stable(o_data))
  else $error("qlb_skid: beat changed while stalled");
`endif

endmodule
