// System testbench: the feed handler feeding qlb_top, both checked against their models.
module qlb_fh_sys_tb;

  localparam realtime HALF_PERIOD = 1.111ns;  // 450 MHz
  localparam int RESET_CYCLES = qlb_fh_tb_pkg::RESET_CYCLES;
  localparam longint DRAIN_IDLE = 2000;  // idle feed handler events that end the drain
  localparam longint QUIET_CYCLES = 400;  // idle qlb_top outputs that end the drain
  localparam longint READ_LIMIT = 100000;  // cycles allowed to the end-of-case reads
  localparam int LOB_ADDR_W = qlb_pkg::AXIL_ADDR_W;

  // CLOCK AND CONTROL
  logic                             clk;
  logic                             rst_n;
  string                            case_name;
  bit                               fh_writes_done;
  bit                               lob_setup_done;
  bit                               finishing;
  longint                           finish_cycle;
  longint                           ev_idle;
  longint                           lob_idle;
  longint                           ev_stalls;  // cycles qlb_top held back a feed handler event
  int                               first_event_line;  // first E line of the qlb_top stimulus
  int                               drain_line;  // its first Q line
  logic   [                    7:0] lvl_percent;
  logic   [                    7:0] dlt_percent;
  int                               segment;

  // LINES
  logic                             a_tvalid;
  logic   [                   63:0] a_tdata;
  logic   [                    7:0] a_tkeep;
  logic                             a_tlast;
  logic   [                    0:0] a_tuser;
  logic                             a_done;
  logic                             b_tvalid;
  logic   [                   63:0] b_tdata;
  logic   [                    7:0] b_tkeep;
  logic                             b_tlast;
  logic   [                    0:0] b_tuser;
  logic                             b_done;

  // The line models report their last packet. Only the checks of the feed handler
  // testbench read these, so they are left open here.
  /* verilator lint_off UNUSEDSIGNAL */
  longint                           a_last_end;
  logic   [                   63:0] a_last_seq;
  logic   [                   15:0] a_last_count;
  logic                             a_last_user;
  longint                           b_last_end;
  logic   [                   63:0] b_last_seq;
  logic   [                   15:0] b_last_count;
  logic                             b_last_user;
  /* verilator lint_on UNUSEDSIGNAL */

  // REPLAY LINE AND REQUESTS
  // No server is attached. Recovery is off, so a request fails the checker.
  logic                             r_tready;
  logic                             req_tvalid;
  logic                             req_tready;
  logic   [                   79:0] req_tdata;

  // EVENTS BETWEEN THE BLOCKS
  logic                             ev_tvalid;
  logic                             ev_tready;
  logic   [                  127:0] ev_tdata;
  logic   [                   99:0] ev_tuser;
  logic   [                    1:0] ev_tid;

  // LEVEL AND DELTA STREAMS
  logic                             lvl_tvalid;
  logic                             lvl_tready;
  logic   [qlb_pkg::LVL_DATA_W-1:0] lvl_tdata;
  logic   [qlb_pkg::LVL_USER_W-1:0] lvl_tuser;
  logic                             dlt_tvalid;
  logic                             dlt_tready;
  logic   [qlb_pkg::DLT_DATA_W-1:0] dlt_tdata;
  logic   [qlb_pkg::DLT_USER_W-1:0] dlt_tuser;

  // FEED HANDLER HOST
  logic                             fh_awvalid;
  logic                             fh_awready;
  logic   [                   11:0] fh_awaddr;
  logic                             fh_wvalid;
  logic                             fh_wready;
  logic   [                   31:0] fh_wdata;
  logic   [                    3:0] fh_wstrb;
  logic                             fh_bvalid;
  logic                             fh_bready;
  logic   [                    1:0] fh_bresp;
  logic                             fh_arvalid;
  logic                             fh_arready;
  logic   [                   11:0] fh_araddr;
  logic                             fh_rvalid;
  logic                             fh_rready;
  logic   [                   31:0] fh_rdata;
  logic   [                    1:0] fh_rresp;
  logic                             fh_irq;

  // QLB_TOP HOST
  logic                             lob_awvalid;
  logic                             lob_awready;
  logic   [         LOB_ADDR_W-1:0] lob_awaddr;
  logic                             lob_wvalid;
  logic                             lob_wready;
  logic   [                   31:0] lob_wdata;
  logic   [                    3:0] lob_wstrb;
  logic                             lob_bvalid;
  logic                             lob_bready;
  logic   [                    1:0] lob_bresp;
  logic                             lob_arvalid;
  logic                             lob_arready;
  logic   [         LOB_ADDR_W-1:0] lob_araddr;
  logic                             lob_rvalid;
  logic                             lob_rready;
  logic   [                   31:0] lob_rdata;
  logic   [                    1:0] lob_rresp;
  logic                             lob_irq;

  // Both testbench packages keep a cycle count. Each moves on the falling edge, the
  // feed handler's from -RESET_CYCLES so that 0 is the first edge out of reset.
  initial begin
    clk                  = 1'b0;
    qlb_fh_tb_pkg::cycle = 64'(-RESET_CYCLES);
    qlb_tb_pkg::cycle    = 0;
    forever begin
      #HALF_PERIOD clk = 1'b1;
      #HALF_PERIOD qlb_fh_tb_pkg::cycle++;
      qlb_tb_pkg::cycle++;
      clk = 1'b0;
    end
  end

  // DESIGN
  qlb_fh_top u_fh (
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
      .i_r_tvalid    (1'b0),
      .o_r_tready    (r_tready),
      .i_r_tdata     (64'h0),
      .i_r_tkeep     (8'h0),
      .i_r_tlast     (1'b0),
      .i_r_tuser     (1'b0),
      .o_req_tvalid  (req_tvalid),
      .i_req_tready  (req_tready),
      .o_req_tdata   (req_tdata),
      .o_ev_tvalid   (ev_tvalid),
      .i_ev_tready   (ev_tready),
      .o_ev_tdata    (ev_tdata),
      .o_ev_tuser    (ev_tuser),
      .o_ev_tid      (ev_tid),
      .i_axil_awvalid(fh_awvalid),
      .o_axil_awready(fh_awready),
      .i_axil_awaddr (fh_awaddr),
      .i_axil_wvalid (fh_wvalid),
      .o_axil_wready (fh_wready),
      .i_axil_wdata  (fh_wdata),
      .i_axil_wstrb  (fh_wstrb),
      .o_axil_bvalid (fh_bvalid),
      .i_axil_bready (fh_bready),
      .o_axil_bresp  (fh_bresp),
      .i_axil_arvalid(fh_arvalid),
      .o_axil_arready(fh_arready),
      .i_axil_araddr (fh_araddr),
      .o_axil_rvalid (fh_rvalid),
      .i_axil_rready (fh_rready),
      .o_axil_rdata  (fh_rdata),
      .o_axil_rresp  (fh_rresp),
      .o_irq         (fh_irq)
  );

  qlb_top u_lob (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ev_tvalid   (ev_tvalid),
      .o_ev_tready   (ev_tready),
      .i_ev_tdata    (ev_tdata),
      .i_ev_tuser    (ev_tuser),
      .i_ev_tid      (ev_tid),
      .o_lvl_tvalid  (lvl_tvalid),
      .i_lvl_tready  (lvl_tready),
      .o_lvl_tdata   (lvl_tdata),
      .o_lvl_tuser   (lvl_tuser),
      .o_dlt_tvalid  (dlt_tvalid),
      .i_dlt_tready  (dlt_tready),
      .o_dlt_tdata   (dlt_tdata),
      .o_dlt_tuser   (dlt_tuser),
      .i_axil_awvalid(lob_awvalid),
      .o_axil_awready(lob_awready),
      .i_axil_awaddr (lob_awaddr),
      .i_axil_wvalid (lob_wvalid),
      .o_axil_wready (lob_wready),
      .i_axil_wdata  (lob_wdata),
      .i_axil_wstrb  (lob_wstrb),
      .o_axil_bvalid (lob_bvalid),
      .i_axil_bready (lob_bready),
      .o_axil_bresp  (lob_bresp),
      .i_axil_arvalid(lob_arvalid),
      .o_axil_arready(lob_arready),
      .i_axil_araddr (lob_araddr),
      .o_axil_rvalid (lob_rvalid),
      .i_axil_rready (lob_rready),
      .o_axil_rdata  (lob_rdata),
      .o_axil_rresp  (lob_rresp),
      .o_irq         (lob_irq)
  );

  // LINE MODELS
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
      .o_last_end  (a_last_end),
      .o_last_seq  (a_last_seq),
      .o_last_count(a_last_count),
      .o_last_user (a_last_user)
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
      .o_last_end  (b_last_end),
      .o_last_seq  (b_last_seq),
      .o_last_count(b_last_count),
      .o_last_user (b_last_user)
  );

  assign req_tready = 1'b1;

  // HOSTS
  qlb_fh_tb_host u_fh_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(fh_awvalid),
      .i_awready(fh_awready),
      .o_awaddr (fh_awaddr),
      .o_wvalid (fh_wvalid),
      .i_wready (fh_wready),
      .o_wdata  (fh_wdata),
      .o_wstrb  (fh_wstrb),
      .i_bvalid (fh_bvalid),
      .o_bready (fh_bready),
      .i_bresp  (fh_bresp),
      .o_arvalid(fh_arvalid),
      .i_arready(fh_arready),
      .o_araddr (fh_araddr),
      .i_rvalid (fh_rvalid),
      .o_rready (fh_rready),
      .i_rdata  (fh_rdata),
      .i_rresp  (fh_rresp)
  );

  qlb_tb_host u_lob_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(lob_awvalid),
      .i_awready(lob_awready),
      .o_awaddr (lob_awaddr),
      .o_wvalid (lob_wvalid),
      .i_wready (lob_wready),
      .o_wdata  (lob_wdata),
      .o_wstrb  (lob_wstrb),
      .i_bvalid (lob_bvalid),
      .o_bready (lob_bready),
      .i_bresp  (lob_bresp),
      .o_arvalid(lob_arvalid),
      .i_arready(lob_arready),
      .o_araddr (lob_araddr),
      .i_rvalid (lob_rvalid),
      .o_rready (lob_rready),
      .i_rdata  (lob_rdata),
      .i_rresp  (lob_rresp),
      .i_irq    (lob_irq)
  );

  // CONSUMERS
  qlb_tb_consumer u_lvl_consumer (
      .i_clk    (clk),
      .i_percent(lvl_percent),
      .o_ready  (lvl_tready)
  );

  qlb_tb_consumer u_dlt_consumer (
      .i_clk    (clk),
      .i_percent(dlt_percent),
      .o_ready  (dlt_tready)
  );

  // CHECKERS
  qlb_fh_tb_check u_fh_check (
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

  qlb_fh_tb_assert u_fh_assert (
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
      .i_awready   (fh_awready),
      .i_wready    (fh_wready),
      .i_bvalid    (fh_bvalid),
      .i_bresp     (fh_bresp),
      .i_arready   (fh_arready),
      .i_rvalid    (fh_rvalid),
      .i_rdata     (fh_rdata),
      .i_rresp     (fh_rresp),
      .i_irq       (fh_irq)
  );

  qlb_tb_lvl_check u_lvl_check (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_segment   (segment),
      .i_ev_tvalid (ev_tvalid),
      .i_ev_tready (ev_tready),
      .i_ev_seq    (ev_tuser[63:0]),
      .i_ev_feed   (ev_tid),
      .i_lvl_tvalid(lvl_tvalid),
      .i_lvl_tready(lvl_tready),
      .i_lvl_tdata (lvl_tdata),
      .i_lvl_tuser (lvl_tuser)
  );

  qlb_tb_dlt_check u_dlt_check (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_segment   (segment),
      .i_ev_tvalid (ev_tvalid),
      .i_ev_tready (ev_tready),
      .i_ev_seq    (ev_tuser[63:0]),
      .i_dlt_tvalid(dlt_tvalid),
      .i_dlt_tready(dlt_tready),
      .i_dlt_tdata (dlt_tdata),
      .i_dlt_tuser (dlt_tuser)
  );

  // FAILURES
  // Each testbench package counts its own, so a message goes to the feed handler's.
  function automatic int unsigned total_errors();
    return qlb_fh_tb_pkg::errors + qlb_tb_pkg::errors;
  endfunction

  function automatic void fail(string message);
    qlb_fh_tb_pkg::fail(message, 1'b1);
  endfunction

  task automatic next_edge();
    @(posedge clk);
    #(qlb_fh_tb_pkg::DRIVE_DELAY);
  endtask

  // Returns just after the rising edge before the one with the given cycle.
  task automatic wait_until(longint target);
    while (qlb_fh_tb_pkg::cycle + 1 < target) next_edge();
  endtask

  // IDLE AND STALL COUNTS
  initial begin
    ev_idle   = 0;
    lob_idle  = 0;
    ev_stalls = 0;
    forever begin
      @(negedge clk);
      ev_idle  = ev_tvalid || !rst_n ? 0 : ev_idle + 1;
      lob_idle = lvl_tvalid || dlt_tvalid || !rst_n ? 0 : lob_idle + 1;
      if (rst_n && ev_tvalid && !ev_tready) ev_stalls++;
    end
  end

  // The book commands name the first event sequences, so they must be queued
  // before the first event reaches qlb_top.
  initial begin
    bit seen;
    seen = 1'b0;
    forever begin
      @(negedge clk);
      if (!seen && rst_n && ev_tvalid && ev_tready) begin
        seen = 1'b1;
        if (!lob_setup_done) fail("first event taken by qlb_top before its host set-up was done");
      end
    end
  end

  // QLB_TOP STIMULUS
  // The host lines of the qlb_top case run here. Its E lines are the feed handler
  // model's events, which the feed handler itself sends, so they are only noted.
  function automatic void note_event(int line);
    int           feed;
    logic  [63:0] seq;
    string        text;
    text = qlb_tb_pkg::stim_text[line-1];
    if ($sscanf(text, "E %*d %d", feed) != 1 || feed < 0 || feed > 3) return;
    if (!qlb_tb_pkg::field_u64(text, 6, seq)) return;
    qlb_tb_pkg::stim_line_of_seq[seq]                = line;
    qlb_tb_pkg::stim_line_of_event[{feed[1:0], seq}] = line;
  endfunction

  function automatic void load_stim(string path);
    int    fd;
    string text;
    fd = qlb_tb_pkg::open_read(path);
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      qlb_tb_pkg::stim_text.push_back(qlb_tb_pkg::strip(text));
      note_event(qlb_tb_pkg::stim_text.size());
    end
    $fclose(fd);

    // Set-up lines, then only events up to the first Q, then the end-of-case lines
    first_event_line = 0;
    drain_line       = 0;
    foreach (qlb_tb_pkg::stim_text[i]) begin
      text = qlb_tb_pkg::stim_text[i];
      if (text.len() == 0 || text[0] == "#") continue;
      if (text[0] == "E" && first_event_line == 0) first_event_line = i + 1;
      if (text[0] == "Q" && first_event_line != 0 && drain_line == 0) drain_line = i + 1;
      if (first_event_line != 0 && drain_line == 0 && text[0] != "E") begin
        fail($sformatf("%s line %0d: host line among the events: %s", path, i + 1, text));
      end
    end
    if (first_event_line == 0 || drain_line == 0)
      fail($sformatf("%s: no events or no Q line", path));
  endfunction

  task automatic lob_line(int line);
    string                  text;
    logic  [LOB_ADDR_W-1:0] addr;
    logic  [          31:0] data;
    logic  [          31:0] mask;
    logic  [          31:0] seen;
    logic  [           1:0] resp;
    int                     expected;
    int                     first;
    int                     second;

    text = qlb_tb_pkg::stim_text[line-1];
    qlb_tb_pkg::current_line = line;
    if (text.len() == 0 || text[0] == "#") return;
    case (text[0])
      "E": ;
      "P": $display("P %s", text.substr(2, text.len() - 1));
      "W": begin
        if ($sscanf(text, "W %h %h %d", addr, data, expected) != 3) begin
          fail($sformatf("cannot read %s", qlb_tb_pkg::stim_line(line)));
          return;
        end
        u_lob_host.write(addr, data, resp);
        if (32'(resp) != expected) begin
          qlb_tb_pkg::mismatch("write response", qlb_tb_pkg::stim_line(line), $sformatf(
                               "bresp %0d", expected), $sformatf("bresp %0d", resp), 1'b1);
        end
      end
      "R": begin
        if ($sscanf(text, "R %h %h %h", addr, data, mask) != 3) begin
          fail($sformatf("cannot read %s", qlb_tb_pkg::stim_line(line)));
          return;
        end
        u_lob_host.read(addr, seen, resp);
        if ((seen & mask) != data || resp != 2'b00) begin
          qlb_tb_pkg::mismatch("qlb_top read", qlb_tb_pkg::stim_line(line), $sformatf(
                               "rdata & %h = %h, rresp 0", mask, data), $sformatf(
                               "rdata %h, rresp %0d", seen, resp), 1'b1);
        end
      end
      "B": begin
        if ($sscanf(
                text, "B %d %d", first, second
            ) != 2 || first < 0 || first > 100 || second < 0 || second > 100) begin
          fail($sformatf("cannot read %s", qlb_tb_pkg::stim_line(line)));
          return;
        end
        lvl_percent = 8'(first);
        dlt_percent = 8'(second);
      end
      "Q": begin
        while (lob_idle < QUIET_CYCLES) next_edge();
      end
      default: fail($sformatf("line kind not run here, %s", qlb_tb_pkg::stim_line(line)));
    endcase
  endtask

  // Lines before the first event, after qlb_top has swept its table
  initial begin
    lob_setup_done = 1'b0;
    wait (qlb_fh_tb_pkg::loaded);
    forever begin
      @(negedge clk);
      if (rst_n && ev_tready) break;
    end
    next_edge();
    for (int line = 1; line < first_event_line; line++) lob_line(line);
    lob_setup_done = 1'b1;
  end

  // FEED HANDLER HOST WRITES
  initial begin
    fh_writes_done = 1'b0;
    wait (qlb_fh_tb_pkg::loaded);
    wait_until(0);
    foreach (qlb_fh_tb_pkg::writes[i]) begin
      wait_until(qlb_fh_tb_pkg::writes[i].cycle);
      u_fh_host.write(qlb_fh_tb_pkg::writes[i].addr, qlb_fh_tb_pkg::writes[i].data, $sformatf(
                      "expected line %0d", qlb_fh_tb_pkg::writes[i].line));
    end
    fh_writes_done = 1'b1;
  end

  // END OF CASE
  // A 64-bit register is read low word first, so its high word is the one that read holds.
  function automatic bit high_word(logic [11:0] addr);
    return addr == 12'h014 || addr == 12'h024 || addr == 12'h02C || addr == 12'h034
        || addr == 12'h054;
  endfunction

  task automatic check_fh_reads();
    logic [31:0] value;
    foreach (qlb_fh_tb_pkg::reads[i]) begin
      if (high_word(
              qlb_fh_tb_pkg::reads[i].addr
          ) && (i == 0 ||
                qlb_fh_tb_pkg::reads[i-1].addr != qlb_fh_tb_pkg::reads[i].addr - 12'h4)) begin
        u_fh_host.read(qlb_fh_tb_pkg::reads[i].addr - 12'h4, value,
                       "the low word before a high word");
      end
      u_fh_host.read(qlb_fh_tb_pkg::reads[i].addr, value, $sformatf(
                     "expected line %0d", qlb_fh_tb_pkg::reads[i].line));
      if (value != qlb_fh_tb_pkg::reads[i].value) begin
        fail($sformatf(
             "feed handler register %03h, expected line %0d\n  expected %08h\n  seen     %08h",
             qlb_fh_tb_pkg::reads[i].addr,
             qlb_fh_tb_pkg::reads[i].line,
             qlb_fh_tb_pkg::reads[i].value,
             value
             ));
      end
    end
  endtask

  // Both blocks drive o_irq from IRQ_STATUS and IRQ_ENABLE, whose values the reads
  // have already checked against the models.
  task automatic check_irqs();
    logic [31:0] status;
    logic [31:0] enable;
    logic [ 1:0] resp;
    u_fh_host.read(12'h060, status, "IRQ_STATUS");
    u_fh_host.read(12'h064, enable, "IRQ_ENABLE");
    @(negedge clk);
    if (fh_irq != |(status & enable & 32'h7)) begin
      fail($sformatf(
           "feed handler o_irq %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", fh_irq, status, enable
           ));
    end
    next_edge();
    u_lob_host.read(LOB_ADDR_W'(16'h014), status, resp);
    if (resp != 2'b00) fail($sformatf("qlb_top IRQ_STATUS read, rresp %0d", resp));
    u_lob_host.read(LOB_ADDR_W'(16'h018), enable, resp);
    if (resp != 2'b00) fail($sformatf("qlb_top IRQ_ENABLE read, rresp %0d", resp));
    @(negedge clk);
    if (lob_irq != |(status & enable & 32'h1ff)) begin
      fail($sformatf(
           "qlb_top o_irq %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", lob_irq, status, enable));
    end
    next_edge();
  endtask

  task automatic end_case(bit read_registers);
    if (finishing) return;
    finishing    = 1'b1;
    finish_cycle = qlb_fh_tb_pkg::cycle;
    if (read_registers) begin
      check_fh_reads();
      for (int line = drain_line + 1; line <= qlb_tb_pkg::stim_text.size(); line++) lob_line(line);
      check_irqs();
    end
    void'(u_fh_check.finish());
    u_lvl_check.finish(segment);
    u_dlt_check.finish(segment);
    $display("figure ev_stall cycles=%0d", ev_stalls);
    $display("cycles %0d", qlb_fh_tb_pkg::cycle);
    if (total_errors() == 0) begin
      $display("RESULT PASS %s", case_name);
      $finish;
    end else begin
      $display("RESULT FAIL %s errors=%0d", case_name, total_errors());
      $fatal(1, "case %s failed", case_name);
    end
  endtask

  // SEQUENCER
  initial begin
    string case_dir;
    string base;
    rst_n       = 1'b0;
    finishing   = 1'b0;
    segment     = 0;
    lvl_percent = 8'd100;
    dlt_percent = 8'd100;
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "unnamed";
      fail("no case given, run with +case=NAME");
    end
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = ".";
    base = {case_dir, "/", case_name};
    qlb_fh_tb_pkg::load_case(base);
    load_stim({base, ".stim"});
    u_lvl_check.load({base, ".lvl"});
    u_dlt_check.load({base, ".dlt"}, {base, ".err"});
    if (qlb_fh_tb_pkg::loose_from >= 0 || qlb_fh_tb_pkg::resets.size() > 0) begin
      fail("the feed handler case must be exact and without resets");
    end
    if (qlb_fh_tb_pkg::unasked.size() > 0 || qlb_fh_tb_pkg::copies.size() > 0) begin
      fail("the feed handler case sends on line R, which has no server here");
    end
    foreach (qlb_fh_tb_pkg::answers[i]) begin
      if (qlb_fh_tb_pkg::answers[i].mode != "none") fail("the feed handler case needs a server");
    end
    $display("case %s: %0d and %0d packets on A and B, %0d events expected, %0d qlb_top lines",
             case_name, qlb_fh_tb_pkg::line_packets[0].size(),
             qlb_fh_tb_pkg::line_packets[1].size(), qlb_fh_tb_pkg::events_after.size(),
             qlb_tb_pkg::stim_text.size());
    qlb_fh_tb_pkg::loaded = 1'b1;
    if (total_errors() > 0) end_case(1'b0);

    wait_until(0);
    rst_n = 1'b1;

    // Drain
    wait_until(qlb_fh_tb_pkg::end_cycle);
    forever begin
      @(negedge clk);
      if (a_done && b_done && fh_writes_done && lob_setup_done && ev_idle >= DRAIN_IDLE
          && lob_idle >= QUIET_CYCLES && u_fh_check.all_arrived()) begin
        break;
      end
    end
    next_edge();
    end_case(1'b1);
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (qlb_fh_tb_pkg::loaded && !finishing
        && qlb_fh_tb_pkg::cycle >= longint'(qlb_fh_tb_pkg::knobs["max_cycles"])) begin
      fail($sformatf(
           "watchdog: not drained within %0d cycles (lines %0s, set-up %0s, %0s), qlb_top host at %s",
           qlb_fh_tb_pkg::knobs["max_cycles"],
           a_done && b_done ? "done" : "sending",
           fh_writes_done && lob_setup_done ? "done" : "open",
           u_fh_check.all_arrived() ? "every expected event seen" : "events missing",
           qlb_tb_pkg::stim_line(
               qlb_tb_pkg::current_line
           )
           ));
      end_case(1'b0);
    end
    if (finishing && qlb_fh_tb_pkg::cycle == finish_cycle + READ_LIMIT) begin
      fail($sformatf("watchdog: end-of-case reads not done within %0d cycles", READ_LIMIT));
      $display("RESULT FAIL %s errors=%0d", case_name, total_errors());
      $fatal(1, "case %s failed", case_name);
    end
  end

endmodule
