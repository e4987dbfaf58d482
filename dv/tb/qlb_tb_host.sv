// Host model: an AXI4-Lite master with one transaction at a time.
module qlb_tb_host
  import qlb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic                   o_awvalid,
    input  logic                   i_awready,
    output logic [AXIL_ADDR_W-1:0] o_awaddr,
    output logic                   o_wvalid,
    input  logic                   i_wready,
    output logic [AXIL_DATA_W-1:0] o_wdata,
    output logic [            3:0] o_wstrb,
    input  logic                   i_bvalid,
    output logic                   o_bready,
    input  logic [            1:0] i_bresp,
    output logic                   o_arvalid,
    input  logic                   i_arready,
    output logic [AXIL_ADDR_W-1:0] o_araddr,
    input  logic                   i_rvalid,
    output logic                   o_rready,
    input  logic [AXIL_DATA_W-1:0] i_rdata,
    input  logic [            1:0] i_rresp,
    input  logic                   i_irq
);

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_rready  = 1'b0;
  end

  task automatic next_edge();
    @(posedge i_clk);
    #(qlb_tb_pkg::DRIVE_DELAY);
  endtask

  // WRITE
  // Address and data are offered together and may be taken in either order.
  // Both tasks are called and return just after a clock edge.
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                       output logic [1:0] resp);
    logic aw_fire;
    logic w_fire;
    logic b_fire;
    logic aw_pending;
    logic w_pending;

    o_awvalid  = 1'b1;
    o_awaddr   = addr;
    o_wvalid   = 1'b1;
    o_wdata    = data;
    o_wstrb    = 4'hf;
    o_bready   = 1'b1;
    aw_pending = 1'b1;
    w_pending  = 1'b1;
    resp       = 2'b00;

    forever begin
      @(negedge i_clk);
      aw_fire = aw_pending && i_awready;
      w_fire  = w_pending && i_wready;
      b_fire  = i_bvalid;
      if (b_fire) begin
        resp = i_bresp;
        if (aw_pending || w_pending) begin
          qlb_tb_pkg::fail("AXI4-Lite: bvalid before both write address and data were taken");
        end
      end
      next_edge();
      if (aw_fire) begin
        o_awvalid  = 1'b0;
        aw_pending = 1'b0;
      end
      if (w_fire) begin
        o_wvalid  = 1'b0;
        w_pending = 1'b0;
      end
      if (b_fire) break;
    end
    o_bready = 1'b0;
  endtask

  // READ
  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                      output logic [1:0] resp);
    logic ar_fire;
    logic r_fire;
    logic ar_pending;

    o_arvalid  = 1'b1;
    o_araddr   = addr;
    o_rready   = 1'b1;
    ar_pending = 1'b1;
    data       = '0;
    resp       = 2'b00;

    forever begin
      @(negedge i_clk);
      ar_fire = ar_pending && i_arready;
      r_fire  = i_rvalid;
      if (r_fire) begin
        data = i_rdata;
        resp = i_rresp;
        if (ar_pending) qlb_tb_pkg::fail("AXI4-Lite: rvalid before the read address was taken");
      end
      next_edge();
      if (ar_fire) begin
        o_arvalid  = 1'b0;
        ar_pending = 1'b0;
      end
      if (r_fire) break;
    end
    o_rready = 1'b0;
  endtask

  // ASSERTIONS
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ))
  else qlb_tb_pkg::fail("AXI4-Lite: write address dropped or changed while stalled");

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wstrb}
  ))
  else qlb_tb_pkg::fail("AXI4-Lite: write data dropped or changed while stalled");

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ))
  else qlb_tb_pkg::fail("AXI4-Lite: read address dropped or changed while stalled");

  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !o_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else qlb_tb_pkg::fail("AXI4-Lite: bvalid dropped or bresp changed while stalled");

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !o_rready |=> i_rvalid && $stable(
      {i_rdata, i_rresp}
  ))
  else qlb_tb_pkg::fail("AXI4-Lite: rvalid dropped or read data changed while stalled");

  a_master_known :
  assert property (@(posedge i_clk) !$isunknown(
      {o_awvalid, o_wvalid, o_bready, o_arvalid, o_rready}
  ) && (o_awvalid -> !$isunknown(
      o_awaddr
  )) && (o_wvalid -> !$isunknown(
      {o_wdata, o_wstrb}
  )) && (o_arvalid -> !$isunknown(
      o_araddr
  )))
  else qlb_tb_pkg::fail("AXI4-Lite: X on a host valid or on valid host data");

  a_slave_known :
  assert property (@(posedge i_clk) disable iff (qlb_tb_pkg::cycle == 0) !$isunknown(
      {i_awready, i_wready, i_bvalid, i_arready, i_rvalid, i_irq}
  ) && (i_bvalid -> !$isunknown(
      i_bresp
  )) && (i_rvalid -> !$isunknown(
      {i_rdata, i_rresp}
  )))
  else qlb_tb_pkg::fail("AXI4-Lite: X on a block ready or valid, on o_irq, or on a valid response");

endmodule
