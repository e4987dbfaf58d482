// Feed handler testbench: runs one case of stimulus and expected files against qlb_fh_top.
module qlb_fh_tb;

  import qlb_fh_pkg::*;
  import qlb_fh_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.111ns;  // 450 MHz
  localparam longint DRAIN_IDLE = 2000;  // idle o_ev cycles that end the drain
  localparam int READ_LIMIT = 100000;  // cycles allowed to the end-of-case reads

  // CLOCK AND CONTROL
  logic                     clk;
  logic                     rst_n;
  string                    case_name;
  bit                       writes_done;
  bit                       finishing;
  longint                   ev_idle;

  // LINES
  logic                     a_tvalid;
  logic   [           63:0] a_tdata;
  logic   [            7:0] a_tkeep;
  logic                     a_tlast;
  logic   [            0:0] a_tuser;
  logic                     a_done;
  logic                     b_tvalid;
  logic   [           63:0] b_tdata;
  logic   [            7:0] b_tkeep;
  logic                     b_tlast;
  logic   [            0:0] b_tuser;
  logic                     b_done;
  longint                   last_end                                                   [2];
  logic   [           63:0] last_seq                                                   [2];
  logic   [           15:0] last_count                                                 [2];
  logic                     last_user                                                  [2];
  int                       restarts;  // host writes and resets that restart the lines
  logic                     r_tvalid;
  logic                     r_tready;
  logic   [           63:0] r_tdata;
  logic   [            7:0] r_tkeep;
  logic                     r_tlast;
  logic   [            0:0] r_tuser;
  logic                     replay_done;

  // REQUESTS AND EVENTS
  logic                     req_tvalid;
  logic                     req_tready;
  logic   [ REQ_DATA_W-1:0] req_tdata;
  logic                     ev_tvalid;
  logic                     ev_tready;
  logic   [  EV_DATA_W-1:0] ev_tdata;
  logic   [  EV_USER_W-1:0] ev_tuser;
  logic   [     FEED_W-1:0] ev_tid;

  // HOST
  logic                     awvalid;
  logic                     awready;
  logic   [AXIL_ADDR_W-1:0] awaddr;
  logic                     wvalid;
  logic                     wready;
  logic   [AXIL_DATA_W-1:0] wdata;
  logic   [            3:0] wstrb;
  logic                     bvalid;
  logic                     bready;
  logic   [            1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic   [AXIL_ADDR_W-1:0] araddr;
  logic                     rvalid;
  logic                     rready;
  logic   [AXIL_DATA_W-1:0] rdata;
  logic   [            1:0] rresp;
  logic                     irq;

  // The cycle moves on the falling edge, so every process at a rising edge reads one value.
  initial begin
    clk   = 1'b0;
    cycle = 64'(-RESET_CYCLES);
    forever begin
      #HALF_PERIOD clk = 1'b1;
      #HALF_PERIOD cycle++;
      clk = 1'b0;
    end
  end

  // DESIGN
  qlb_fh_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_a_tvalid    (a_tvalid),
      .i_a_tdata     (a_tdata),
      .i_a_tkeep     (a_tkeep),
      .i_a_tlast     (a_tlast),
      .i_a_tuser     (a_tuser),
      .i_b_tvalid    (b_tvalid),
      .i_b_tdata     (b_tdata),
      .i_b_tkeep     (b_tkeep),
      .i_b_tlast     (b_tlast),
      .i_b_tuser     (b_tuser),
      .i_r_tvalid    (r_tvalid),
      .o_r_tready    (r_tready),
      .i_r_tdata     (r_tdata),
      .i_r_tkeep     (r_tkeep),
      .i_r_tlast     (r_tlast),
      .i_r_tuser     (r_tuser),
      .o_req_tvalid  (req_tvalid),
      .i_req_tready  (req_tready),
      .o_req_tdata   (req_tdata),
      .o_ev_tvalid   (ev_tvalid),
      .i_ev_tready   (ev_tready),
      .o_ev_tdata    (ev_tdata),
      .o_ev_tuser    (ev_tuser),
      .o_ev_tid      (ev_tid),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_irq         (irq)
  );

  // MODELS
  qlb_fh_tb_line #(
      .LINE(0)
  ) u_line_a (
      .i_clk       (clk),
      .o_tvalid    (a_tvalid),
      .o_tdata     (a_tdata),
      .o_tkeep     (a_tkeep),
      .o_tlast     (a_tlast),
      .o_tuser     (a_tuser),
      .o_done      (a_done),
      .o_last_end  (last_end[0]),
      .o_last_seq  (last_seq[0]),
      .o_last_count(last_count[0]),
      .o_last_user (last_user[0])
  );

  qlb_fh_tb_line #(
      .LINE(1)
  ) u_line_b (
      .i_clk       (clk),
      .o_tvalid    (b_tvalid),
      .o_tdata     (b_tdata),
      .o_tkeep     (b_tkeep),
      .o_tlast     (b_tlast),
      .o_tuser     (b_tuser),
      .o_done      (b_done),
      .o_last_end  (last_end[1]),
      .o_last_seq  (last_seq[1]),
      .o_last_count(last_count[1]),
      .o_last_user (last_user[1])
  );

  qlb_fh_tb_replay u_replay (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_req_tvalid(req_tvalid),
      .o_req_tready(req_tready),
      .i_req_tdata (req_tdata),
      .o_r_tvalid  (r_tvalid),
      .i_r_tready  (r_tready),
      .o_r_tdata   (r_tdata),
      .o_r_tkeep   (r_tkeep),
      .o_r_tlast   (r_tlast),
      .o_r_tuser   (r_tuser),
      .o_done      (replay_done)
  );

  qlb_fh_tb_host u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  qlb_fh_tb_consumer u_consumer (
      .i_clk  (clk),
      .o_ready(ev_tready)
  );

  // CHECKERS
  qlb_fh_tb_check u_check (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ev_tvalid (ev_tvalid),
      .i_ev_tready (ev_tready),
      .i_ev_tdata  (ev_tdata),
      .i_ev_tuser  (ev_tuser),
      .i_ev_tid    (ev_tid),
      .i_req_tvalid(req_tvalid),
      .i_req_tready(req_tready),
      .i_req_tdata (req_tdata)
  );

  qlb_fh_tb_assert u_assert (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ev_tvalid (ev_tvalid),
      .i_ev_tready (ev_tready),
      .i_ev_tdata  (ev_tdata),
      .i_ev_tuser  (ev_tuser),
      .i_ev_tid    (ev_tid),
      .i_req_tvalid(req_tvalid),
      .i_req_tready(req_tready),
      .i_req_tdata (req_tdata),
      .i_r_tready  (r_tready),
      .i_awready   (awready),
      .i_wready    (wready),
      .i_bvalid    (bvalid),
      .i_bresp     (bresp),
      .i_arready   (arready),
      .i_rvalid    (rvalid),
      .i_rdata     (rdata),
      .i_rresp     (rresp),
      .i_irq       (irq)
  );

  qlb_fh_tb_measure u_measure (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_a_tvalid  (a_tvalid),
      .i_b_tvalid  (b_tvalid),
      .i_last_end  (last_end),
      .i_last_seq  (last_seq),
      .i_last_count(last_count),
      .i_last_user (last_user),
      .i_restarts  (restarts),
      .i_ev_tvalid (ev_tvalid),
      .i_ev_tready (ev_tready)
  );

  task automatic next_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // Returns just after the rising edge before the one with the given cycle.
  task automatic wait_until(longint target);
    while (cycle + 1 < target) next_edge();
  endtask

  // RESETS UNDER TRAFFIC
  initial begin
    wait (loaded);
    foreach (resets[i]) begin
      wait_until(resets[i].cycle);
      rst_n = 1'b0;
      wait_until(resets[i].cycle + resets[i].length);
      rst_n = 1'b1;
      restarts++;
    end
  end

  // HOST WRITES
  // ENABLE or RESYNC set, or a session change
  function automatic bit restarts_lines(write_t write);
    if (write.addr[11:2] == REG_SESSION_HI[11:2]) return 1'b1;
    return write.addr[11:2] == REG_CTRL[11:2] && (write.data[0] || write.data[2]);
  endfunction

  function automatic void check_read(write_t read, logic [31:0] expected, logic [31:0] value);
    string alternative;
    if (!read.check || value == expected || (read.either && value == read.other)) return;
    alternative = read.either ? $sformatf(" or %08h", read.other) : "";
    fail($sformatf(
         "register %03h read at stimulus line %0d\n  expected %08h%s\n  seen     %08h",
         read.addr,
         read.line,
         expected,
         alternative,
         value
         ), 1'b1);
  endfunction

  // A read during traffic returns the given value, or only has to complete
  task automatic traffic_read(write_t read);
    logic [31:0] value;
    u_host.read(read.addr, value, $sformatf("stimulus line %0d", read.line));
    $display("read cycle %0d register %03h value %08h", cycle, read.addr, value);
    check_read(read, read.data, value);
  endtask

  // A write and a read of one register, each offered with no gap, the read
  // offset cycles after the write's address and data (before them when negative)
  task automatic paired_access(write_t item);
    logic [31:0] value;
    fork
      begin
        repeat (item.offset < 0 ? -item.offset : 0) next_edge();
        u_host.write(item.addr, item.data, $sformatf("stimulus line %0d", item.line), item.strb,
                     1'b1);
      end
      begin
        repeat (item.offset > 0 ? item.offset : 0) next_edge();
        u_host.read(item.addr, value, $sformatf("stimulus line %0d", item.line), 1'b1);
      end
    join
    $display("paired cycle %0d register %03h write %08h read %08h", cycle, item.addr, item.data,
             value);
    check_read(item, item.value, value);
  endtask

  initial begin
    writes_done = 1'b0;
    restarts    = 0;
    wait (loaded);
    wait_until(0);
    foreach (writes[i]) begin
      wait_until(writes[i].cycle);
      while (!rst_n) next_edge();
      if (writes[i].read) begin
        traffic_read(writes[i]);
        continue;
      end
      if (writes[i].paired) begin
        paired_access(writes[i]);
        if (restarts_lines(writes[i])) restarts++;
        continue;
      end
      u_host.write(writes[i].addr, writes[i].data, $sformatf("expected line %0d", writes[i].line),
                   writes[i].strb);
      if (restarts_lines(writes[i])) restarts++;
    end
    writes_done = 1'b1;
  end

  // DRAIN
  initial begin
    ev_idle = 0;
    forever begin
      @(negedge clk);
      ev_idle = ev_tvalid || !rst_n ? 0 : ev_idle + 1;
    end
  end

  // END OF CASE
  // A 64-bit register is read low word first, so its high word is the one held by
  // that read.
  function automatic bit high_word(logic [11:0] addr);
    return addr == 12'h014 || addr == 12'h024 || addr == 12'h02C || addr == 12'h034
        || addr == 12'h054;
  endfunction

  task automatic check_reads();
    logic [31:0] value;
    foreach (reads[i]) begin
      if (high_word(reads[i].addr) && (i == 0 || reads[i-1].addr != reads[i].addr - 12'h4)) begin
        u_host.read(reads[i].addr - 12'h4, value, "the low word before a high word");
      end
      u_host.read(reads[i].addr, value, $sformatf("expected line %0d", reads[i].line));
      if (value != reads[i].value) begin
        fail($sformatf(
             "register %03h, expected line %0d\n  expected %08h\n  seen     %08h",
             reads[i].addr,
             reads[i].line,
             reads[i].value,
             value
             ), 1'b1);
      end
    end
  endtask

  task automatic check_irq();
    logic [31:0] status;
    logic [31:0] enable;
    u_host.read(REG_IRQ_STATUS, status, "IRQ_STATUS");
    u_host.read(REG_IRQ_ENABLE, enable, "IRQ_ENABLE");
    @(negedge clk);
    if (irq != |(status & enable & 32'h7)) begin
      fail($sformatf("o_irq %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", irq, status, enable),
           1'b1);
    end
    next_edge();
  endtask

  task automatic line_drops(output longint drops);
    logic [31:0] value;
    drops = 0;
    for (int line = 0; line < 2; line++) begin
      for (int counter = 2; counter < 8; counter++) begin
        u_host.read(REG_LINE_CNT + 12'(32 * line + 4 * counter), value, "a drop counter");
        drops += longint'(value);
      end
    end
  endtask

  task automatic end_case(bit read_registers);
    int            missing;
    logic   [31:0] lost;
    longint        drops;
    if (finishing) return;
    finishing = 1'b1;
    drops     = 0;
    if (read_registers) begin
      check_reads();
      check_irq();
      if (knobs["measure_drops"] != 0) line_drops(drops);
    end
    missing = u_check.finish();
    if (loose_from >= 0 && read_registers) begin
      u_host.read(REG_MSGS_LOST, lost, "MSGS_LOST");
      if (longint'(lost) < longint'(missing)) begin
        fail($sformatf("loose case: %0d expected events missing but MSGS_LOST is %0d", missing, lost
             ), 1'b1);
      end
    end
    u_measure.report(drops);
    $display("cycles %0d", cycle);
    if (errors == 0) begin
      $display("RESULT PASS %s", case_name);
      $finish;
    end else begin
      $display("RESULT FAIL %s errors=%0d", case_name, errors);
      $fatal(1, "case %s failed", case_name);
    end
  endtask

  // SEQUENCER
  initial begin
    string case_dir;
    rst_n     = 1'b0;
    finishing = 1'b0;
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "unnamed";
      fail("no case given, run with +case=NAME", 1'b1);
    end
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases/fh";
    load_case({case_dir, "/", case_name});
    $display(
        "case %s: %0d and %0d packets on A and B, %0d unasked on R, %0d writes, %0d events expected",
        case_name, line_packets[0].size(), line_packets[1].size(), unasked.size(), writes.size(),
        events_before.size() + events_after.size());
    loaded = 1'b1;
    if (errors > 0) end_case(1'b0);

    wait_until(0);
    rst_n = 1'b1;

    // Drain
    wait_until(end_cycle);
    forever begin
      @(negedge clk);
      if (a_done && b_done && replay_done && writes_done && ev_idle >= DRAIN_IDLE
          && u_check.all_arrived() && rst_n) begin
        break;
      end
    end
    next_edge();
    end_case(1'b1);
  end

  // WATCHDOG
  // The registers are still read after the watchdog, for the log, unless a write
  // is open on the host port.
  initial begin
    wait (loaded);
    forever begin
      @(posedge clk);
      if (!finishing && cycle >= longint'(knobs["max_cycles"])) break;
    end
    fail($sformatf(
         "watchdog: not drained within %0d cycles (lines %0s, replay %0s, writes %0s, %0s)",
         knobs["max_cycles"],
         a_done && b_done ? "done" : "sending",
         replay_done ? "done" : "sending",
         writes_done ? "done" : "open",
         u_check.all_arrived() ? "every expected event seen" : "events missing"
         ), 1'b1);
    #(DRIVE_DELAY);
    end_case(writes_done && rst_n);
  end

  // A block that never answers a read would hold the end of the case.
  initial begin
    wait (finishing);
    repeat (READ_LIMIT) @(posedge clk);
    fail($sformatf("watchdog: end-of-case register reads not done within %0d cycles", READ_LIMIT),
         1'b1);
    $display("RESULT FAIL %s errors=%0d", case_name, errors);
    $fatal(1, "case %s failed", case_name);
  end

endmodule
