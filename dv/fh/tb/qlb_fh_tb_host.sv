// Host model: an AXI4-Lite master with one write and one read at a time and random gaps.
module qlb_fh_tb_host (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [11:0] o_awaddr,
    output logic        o_wvalid,
    input  logic        i_wready,
    output logic [31:0] o_wdata,
    output logic [ 3:0] o_wstrb,
    input  logic        i_bvalid,
    output logic        o_bready,
    input  logic [ 1:0] i_bresp,
    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [11:0] o_araddr,
    input  logic        i_rvalid,
    output logic        o_rready,
    input  logic [31:0] i_rdata,
    input  logic [ 1:0] i_rresp
);

  import qlb_fh_tb_pkg::*;

  localparam int MAX_GAP = 4;  // cycles before a channel is offered
  localparam int READY_PERCENT = 60;  // chance of bready and rready in a cycle

  rng random;
  int writes_open;  // address or data taken, response not yet seen
  int reads_open;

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
    wait (loaded);
    random = new(knobs["seed"], 30);
  end

  task automatic next_edge();
    @(posedge i_clk);
    #(DRIVE_DELAY);
  endtask

  // WRITE
  // Address and data are each offered after their own random gap, so either can
  // come first, or both at once with no gap. AWADDR[1:0] is random, because the
  // block ignores it.
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input string what,
                       input logic [3:0] strb = 4'hf, input bit at_once = 1'b0);
    int address_gap;
    int data_gap;
    bit address_done;
    bit data_done;
    bit address_fire;
    bit data_fire;
    bit response_fire;
    int waited;

    address_gap   = at_once ? 0 : random.below(MAX_GAP);
    data_gap      = at_once ? 0 : random.below(MAX_GAP);
    address_done  = 1'b0;
    data_done     = 1'b0;
    o_awaddr      = addr;
    o_awaddr[1:0] = 2'(random.next());
    o_wdata       = data;
    o_wstrb       = strb;
    waited        = 0;
    forever begin
      o_awvalid = !address_done && waited >= address_gap;
      o_wvalid  = !data_done && waited >= data_gap;
      o_bready  = random.percent(READY_PERCENT);
      @(negedge i_clk);
      if (!i_rst_n) begin
        fail($sformatf("write of %s cut by a reset", what), 1'b1);
        break;
      end
      address_fire  = o_awvalid && i_awready;
      data_fire     = o_wvalid && i_wready;
      response_fire = i_bvalid && o_bready;
      if (response_fire && !(address_done && data_done)) begin
        fail($sformatf("AXI4-Lite: write response before address and data were taken, %s", what));
      end
      if (response_fire && i_bresp != 2'b00) begin
        fail($sformatf("AXI4-Lite: bresp %0d, not OKAY, %s", i_bresp, what));
      end
      next_edge();
      address_done |= address_fire;
      data_done |= data_fire;
      waited++;
      if (response_fire) break;
    end
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
  endtask

  // READ
  task automatic read(input logic [11:0] addr, output logic [31:0] data, input string what,
                      input bit at_once = 1'b0);
    int address_gap;
    bit address_done;
    bit address_fire;
    bit data_fire;
    int waited;

    address_gap   = at_once ? 0 : random.below(MAX_GAP);
    address_done  = 1'b0;
    o_araddr      = addr;
    o_araddr[1:0] = 2'(random.next());
    data          = '0;
    waited        = 0;
    forever begin
      o_arvalid = !address_done && waited >= address_gap;
      o_rready  = random.percent(READY_PERCENT);
      @(negedge i_clk);
      if (!i_rst_n) begin
        fail($sformatf("read of %s cut by a reset", what), 1'b1);
        break;
      end
      address_fire = o_arvalid && i_arready;
      data_fire    = i_rvalid && o_rready;
      if (data_fire) begin
        data = i_rdata;
        if (!address_done) fail($sformatf("AXI4-Lite: read data before its address, %s", what));
        if (i_rresp != 2'b00) fail($sformatf("AXI4-Lite: rresp %0d, not OKAY, %s", i_rresp, what));
      end
      next_edge();
      address_done |= address_fire;
      waited++;
      if (data_fire) break;
    end
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  endtask

  // OPEN TRANSACTIONS
  initial begin
    forever begin
      @(negedge i_clk);
      if (!i_rst_n) begin
        writes_open = 0;
        reads_open  = 0;
      end else begin
        if (i_bvalid && writes_open == 0) fail("AXI4-Lite: bvalid with no write open");
        if (i_rvalid && reads_open == 0) fail("AXI4-Lite: rvalid with no read open");
        writes_open += int'(o_awvalid && i_awready) - int'(i_bvalid && o_bready);
        reads_open += int'(o_arvalid && i_arready) - int'(i_rvalid && o_rready);
      end
    end
  end

  // ASSERTIONS
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !o_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else fail("AXI4-Lite: bvalid dropped or bresp changed while stalled");

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !o_rready |=> i_rvalid && $stable(
      {i_rdata, i_rresp}
  ))
  else fail("AXI4-Lite: rvalid dropped or read data changed while stalled");

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ))
  else fail("AXI4-Lite: host dropped or changed a stalled write address");

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wstrb}
  ))
  else fail("AXI4-Lite: host dropped or changed stalled write data");

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ))
  else fail("AXI4-Lite: host dropped or changed a stalled read address");

endmodule
