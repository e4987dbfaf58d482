// AXI4-Lite host tasks of the four-state testbenches, included inside the module.

// The including testbench declares the AXI4-Lite nets, AXIL_ADDR_W, AXIL_DATA_W,
// WAIT_LIMIT, reads, writes, next_edge, fail and finish.
function automatic string host_timeout(input string what, input logic [AXIL_ADDR_W-1:0] addr,
                                       input string where);
  string message;
  message = $sformatf("%s of %h not answered", what, addr);
  if (where != "") message = {message, ", ", where};
  return message;
endfunction

task automatic host_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                          input string where = "");
  bit aw_pending;
  bit w_pending;
  bit aw_fire;
  bit w_fire;
  bit b_fire;
  int waited;
  awvalid    = 1'b1;
  awaddr     = addr;
  wvalid     = 1'b1;
  wdata      = data;
  wstrb      = 4'hf;
  bready     = 1'b1;
  aw_pending = 1'b1;
  w_pending  = 1'b1;
  waited     = 0;
  forever begin
    @(negedge clk);
    aw_fire = aw_pending && awready === 1'b1;
    w_fire  = w_pending && wready === 1'b1;
    b_fire  = bvalid === 1'b1;
    next_edge();
    if (aw_fire) begin
      awvalid    = 1'b0;
      aw_pending = 1'b0;
    end
    if (w_fire) begin
      wvalid    = 1'b0;
      w_pending = 1'b0;
    end
    if (b_fire) break;
    if (++waited > WAIT_LIMIT) begin
      fail(host_timeout("write", addr, where));
      finish();
    end
  end
  awvalid = 1'b0;
  wvalid  = 1'b0;
  bready  = 1'b0;
  writes++;
endtask

task automatic host_read(input logic [AXIL_ADDR_W-1:0] addr, input string where = "");
  bit ar_pending;
  bit ar_fire;
  bit r_fire;
  int waited;
  arvalid    = 1'b1;
  araddr     = addr;
  rready     = 1'b1;
  ar_pending = 1'b1;
  waited     = 0;
  forever begin
    @(negedge clk);
    ar_fire = ar_pending && arready === 1'b1;
    r_fire  = rvalid === 1'b1;
    next_edge();
    if (ar_fire) begin
      arvalid    = 1'b0;
      ar_pending = 1'b0;
    end
    if (r_fire) break;
    if (++waited > WAIT_LIMIT) begin
      fail(host_timeout("read", addr, where));
      finish();
    end
  end
  arvalid = 1'b0;
  rready  = 1'b0;
  reads++;
endtask
