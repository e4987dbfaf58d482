// Beat recorder bound into the feed handler testbench, so that two builds of one case can be compared cycle for cycle.
module qlb_fh_gl_beats
  import qlb_fh_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_r_tvalid,
    input logic                   i_r_tready,
    input logic                   i_req_tvalid,
    input logic                   i_req_tready,
    input logic [ REQ_DATA_W-1:0] i_req_tdata,
    input logic                   i_ev_tvalid,
    input logic                   i_ev_tready,
    input logic [  EV_DATA_W-1:0] i_ev_tdata,
    input logic [  EV_USER_W-1:0] i_ev_tuser,
    input logic [     FEED_W-1:0] i_ev_tid,
    input logic                   i_awvalid,
    input logic [AXIL_ADDR_W-1:0] i_awaddr,
    input logic                   i_bvalid,
    input logic                   i_bready,
    input logic [            1:0] i_bresp,
    input logic [AXIL_ADDR_W-1:0] i_araddr,
    input logic                   i_rvalid,
    input logic                   i_rready,
    input logic [AXIL_DATA_W-1:0] i_rdata,
    input logic [            1:0] i_rresp,
    input logic                   i_irq
);

  int                      beat_fd;
  string                   path;
  logic                    rst_last;
  logic                    irq_last;
  logic  [AXIL_ADDR_W-1:0] write_addr;

  initial begin
    beat_fd    = 0;
    rst_last   = 1'b0;
    irq_last   = 1'b0;
    write_addr = '0;
    if ($value$plusargs("beats=%s", path)) begin
      beat_fd = $fopen(path, "w");
      if (beat_fd == 0) $fatal(1, "cannot write %s", path);
    end
  end

  // The values before each rising edge are the ones recorded, with that edge's
  // cycle. The write address is kept from its handshake, because the host
  // model may move it before the response.
  always @(posedge i_clk) begin
    if (beat_fd != 0) begin
      if (i_rst_n !== rst_last) begin
        $fdisplay(beat_fd, "rst %0d %b", qlb_fh_tb_pkg::cycle, i_rst_n);
      end
      if (i_rst_n) begin
        if (i_ev_tvalid && i_ev_tready) begin
          $fdisplay(beat_fd, "ev %0d %h %h %h %b", qlb_fh_tb_pkg::cycle, i_ev_tdata, i_ev_tuser,
                    i_ev_tid, i_ev_tvalid);
        end
        if (i_req_tvalid && i_req_tready) begin
          $fdisplay(beat_fd, "req %0d %h %b", qlb_fh_tb_pkg::cycle, i_req_tdata, i_req_tvalid);
        end
        if (i_r_tvalid && i_r_tready)
          $fdisplay(beat_fd, "rb %0d %b", qlb_fh_tb_pkg::cycle, i_r_tready);
        if (i_rvalid && i_rready) begin
          $fdisplay(beat_fd, "rd %0d %h %h %h %b", qlb_fh_tb_pkg::cycle, i_araddr, i_rdata,
                    i_rresp, i_rvalid);
        end
        if (i_bvalid && i_bready) begin
          $fdisplay(beat_fd, "wr %0d %h %h %b", qlb_fh_tb_pkg::cycle, write_addr, i_bresp,
                    i_bvalid);
        end
        if (i_irq !== irq_last) $fdisplay(beat_fd, "irq %0d %b", qlb_fh_tb_pkg::cycle, i_irq);
      end
    end
    if (i_awvalid) write_addr <= i_awaddr;
    rst_last <= i_rst_n;
    irq_last <= i_irq;
  end

  final begin
    if (beat_fd != 0) begin
      $fdisplay(beat_fd, "end %0d", qlb_fh_tb_pkg::cycle);
      $fclose(beat_fd);
    end
  end

endmodule

bind qlb_fh_tb qlb_fh_gl_beats u_gl_beats (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_r_tvalid  (r_tvalid),
    .i_r_tready  (r_tready),
    .i_req_tvalid(req_tvalid),
    .i_req_tready(req_tready),
    .i_req_tdata (req_tdata),
    .i_ev_tvalid (ev_tvalid),
    .i_ev_tready (ev_tready),
    .i_ev_tdata  (ev_tdata),
    .i_ev_tuser  (ev_tuser),
    .i_ev_tid    (ev_tid),
    .i_awvalid   (awvalid),
    .i_awaddr    (awaddr),
    .i_bvalid    (bvalid),
    .i_bready    (bready),
    .i_bresp     (bresp),
    .i_araddr    (araddr),
    .i_rvalid    (rvalid),
    .i_rready    (rready),
    .i_rdata     (rdata),
    .i_rresp     (rresp),
    .i_irq       (irq)
);
