// Port rules of the feed handler seen from outside: stream holds, reset values and no X.
module qlb_fh_tb_assert (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_ev_tvalid,
    input logic         i_ev_tready,
    input logic [127:0] i_ev_tdata,
    input logic [ 99:0] i_ev_tuser,
    input logic [  1:0] i_ev_tid,
    input logic         i_req_tvalid,
    input logic         i_req_tready,
    input logic [ 79:0] i_req_tdata,
    input logic         i_r_tready,
    input logic         i_awready,
    input logic         i_wready,
    input logic         i_bvalid,
    input logic [  1:0] i_bresp,
    input logic         i_arready,
    input logic         i_rvalid,
    input logic [ 31:0] i_rdata,
    input logic [  1:0] i_rresp,
    input logic         i_irq
);

  import qlb_fh_tb_pkg::*;

  logic past_reset;  // at least one edge with reset asserted

  initial past_reset = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) past_reset <= 1'b1;

  // STREAM HOLDS
  a_ev_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ev_tvalid && !i_ev_tready |=> i_ev_tvalid && $stable(
      {i_ev_tdata, i_ev_tuser, i_ev_tid}
  ))
  else fail("o_ev: beat dropped or changed while stalled");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_tvalid && !i_req_tready |=> i_req_tvalid && $stable(
      i_req_tdata
  ))
  else fail("o_req: beat dropped or changed while stalled");

  // RESET
  // Every valid is low after an edge with reset asserted, as AXI requires.
  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !i_ev_tvalid && !i_req_tvalid && !i_bvalid
                   && !i_rvalid)
  else fail("a valid output is high after an edge with reset asserted");

  // KNOWN OUTPUTS
  a_known :
  assert property (@(posedge i_clk) disable iff (!past_reset) !$isunknown(
      {i_ev_tvalid, i_ev_tdata, i_ev_tuser, i_ev_tid, i_req_tvalid, i_req_tdata, i_r_tready}
  ) && !$isunknown(
      {i_awready, i_wready, i_bvalid, i_bresp, i_arready, i_rvalid, i_rdata, i_rresp, i_irq}
  ))
  else fail("X on an output after reset");

endmodule
