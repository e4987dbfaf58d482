// Simulation model of the ASAP7 platform's 128x64 register-file macro.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_r[128];

  // An unknown enable makes the addressed bits unknown, so that a four-state run
  // sees the corruption a real macro could suffer. Two-state runs never take it.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
    end
  end

  // A read of the word being written returns X on the written bits and the stored
  // value on the masked ones. The check compares across ports, so it holds only
  // while rclk and wclk are the same clock, as they are in this design.
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b0 && ren_in !== 1'b1) begin
      rdata_out <= {64{1'bx}};
    end else if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= (mem_r[raddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
      end else begin
        rdata_out <= mem_r[raddr_in];
      end
    end
  end

  // ASSERTIONS
  // Immediate assertions, because Icarus runs this model in the four-state check
  // and parses no concurrent ones. The reduction XOR stands in for $isunknown,
  // which Icarus 13 gets wrong on a concatenation.
`ifndef SYNTHESIS
  always @(posedge rclk) begin
    if (ren_in) begin
      a_raddr_known : assert ((^raddr_in) !== 1'bx)
      else $error("fakeregfile_128x64: read address unknown");
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      a_write_known : assert ((^{waddr_in, wmask_in}) !== 1'bx)
      else $error("fakeregfile_128x64: write address or mask unknown");
    end
  end
`endif

endmodule
