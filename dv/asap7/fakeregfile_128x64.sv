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

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word being written returns X on the written bits and the stored
  // value on the masked ones. The check compares across ports, so it holds only
  // while rclk and wclk are the same clock, as they are in this design.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= (mem_r[raddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
      end else begin
        rdata_out <= mem_r[raddr_in];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
  a_write_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}));
`endif

endmodule
