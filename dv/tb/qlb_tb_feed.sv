// Feed-handler model: the event stream master, one beat at a time with exact gaps.
module qlb_tb_feed
  import qlb_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    output logic                 o_ev_tvalid,
    input  logic                 i_ev_tready,
    output logic [EV_DATA_W-1:0] o_ev_tdata,
    output logic [EV_USER_W-1:0] o_ev_tuser,
    output logic [          1:0] o_ev_tid
);

  initial begin
    o_ev_tvalid = 1'b0;
    o_ev_tdata  = '0;
    o_ev_tuser  = '0;
    o_ev_tid    = '0;
  end

  task automatic next_edge();
    @(posedge i_clk);
    #(qlb_tb_pkg::DRIVE_DELAY);
  endtask

  // IDLE PORT
  // The payload carries random values while valid is low, to catch a block that samples it.
  task automatic drive_idle();
    o_ev_tvalid = 1'b0;
    o_ev_tdata  = {$urandom, $urandom, $urandom, $urandom};
    o_ev_tuser  = EV_USER_W'({$urandom, $urandom, $urandom, $urandom});
    o_ev_tid    = 2'($urandom);
  endtask

  task automatic idle(input int cycles);
    drive_idle();
    repeat (cycles) next_edge();
  endtask

  // SEND ONE BEAT
  // Called and returning just after a clock edge. Returns after the edge where the
  // beat is accepted, so a following send with gap 0 is back to back.
  task automatic send(input int gap, input logic [1:0] feed, input logic [2:0] kind,
                      input logic side, input logic [31:0] instr, input logic [63:0] seq,
                      input logic [63:0] order_id, input logic [31:0] price,
                      input logic [31:0] qty);
    if (gap > 0) idle(gap);

    o_ev_tvalid = 1'b1;
    o_ev_tdata  = {qty, price, order_id};
    o_ev_tuser  = {kind, side, instr, seq};
    o_ev_tid    = feed;

    forever begin
      @(negedge i_clk);
      if (i_ev_tready) break;
      next_edge();
    end
    next_edge();
    drive_idle();
  endtask

  // ASSERTIONS
  a_ev_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_tvalid && !i_ev_tready |=> o_ev_tvalid)
  else qlb_tb_pkg::fail("event stream: tvalid dropped while stalled");

  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_tvalid && !i_ev_tready |=> $stable(
      {o_ev_tdata, o_ev_tuser, o_ev_tid}
  ))
  else qlb_tb_pkg::fail("event stream: payload changed while stalled");

  a_ev_known :
  assert property (@(posedge i_clk) !$isunknown(
      o_ev_tvalid
  ) && (o_ev_tvalid -> !$isunknown(
      {o_ev_tdata, o_ev_tuser, o_ev_tid}
  )))
  else qlb_tb_pkg::fail("event stream: X on tvalid or on a valid payload");

  a_ready_known :
  assert property (@(posedge i_clk) disable iff (qlb_tb_pkg::cycle == 0) !$isunknown(i_ev_tready))
  else qlb_tb_pkg::fail("event stream: X on o_ev_tready");

endmodule
