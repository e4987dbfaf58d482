// Top-level testbench: runs one case of stimulus and expected files against qlb_top.
module qlb_tb;

  import qlb_pkg::*;
  import qlb_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.111ns;  // 450 MHz
  localparam int RESET_CYCLES = 8;
  localparam int QUIET_CYCLES = 400;  // idle outputs that end a Q line
  localparam longint unsigned SWEEP_CYCLES = 8192;  // order-table sweep after every reset
  localparam longint unsigned DRAIN_CYCLES = 4096;  // allowance for a full refresh to leave
  localparam int SLIDE_WAIT = 140000;  // U line without its own limit

  // CLOCK, RESET AND TESTBENCH CONTROL
  logic                              clk;
  logic                              rst_n;
  logic            [            7:0] lvl_percent;
  logic            [            7:0] dlt_percent;
  int                                segment;  // Z lines executed, seen by the checkers
  logic                              tready_check;
  logic                              tready_last;
  int                                tready_falls;
  longint unsigned                   stall_cycles;
  longint unsigned                   budget;
  string                             case_name;
  string                             waiting;
  bit                                finishing;

  // EVENT STREAM
  logic                              ev_tvalid;
  logic                              ev_tready;
  logic            [  EV_DATA_W-1:0] ev_tdata;
  logic            [  EV_USER_W-1:0] ev_tuser;
  logic            [            1:0] ev_tid;

  // LEVEL STREAM
  logic                              lvl_tvalid;
  logic                              lvl_tready;
  logic            [ LVL_DATA_W-1:0] lvl_tdata;
  logic            [ LVL_USER_W-1:0] lvl_tuser;

  // DELTA STREAM
  logic                              dlt_tvalid;
  logic                              dlt_tready;
  logic            [ DLT_DATA_W-1:0] dlt_tdata;
  logic            [ DLT_USER_W-1:0] dlt_tuser;

  // AXI4-LITE
  logic                              awvalid;
  logic                              awready;
  logic            [AXIL_ADDR_W-1:0] awaddr;
  logic                              wvalid;
  logic                              wready;
  logic            [AXIL_DATA_W-1:0] wdata;
  logic            [            3:0] wstrb;
  logic                              bvalid;
  logic                              bready;
  logic            [            1:0] bresp;
  logic                              arvalid;
  logic                              arready;
  logic            [AXIL_ADDR_W-1:0] araddr;
  logic                              rvalid;
  logic                              rready;
  logic            [AXIL_DATA_W-1:0] rdata;
  logic            [            1:0] rresp;
  logic                              irq;

  // The counter moves on the falling edge, so every process at a rising edge reads
  // one value.
  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #HALF_PERIOD clk = 1'b1;
      #HALF_PERIOD clk = 1'b0;
      cycle++;
    end
  end

  // DESIGN
  qlb_top u_dut (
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
  qlb_tb_feed u_feed (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_ev_tvalid(ev_tvalid),
      .i_ev_tready(ev_tready),
      .o_ev_tdata (ev_tdata),
      .o_ev_tuser (ev_tuser),
      .o_ev_tid   (ev_tid)
  );

  qlb_tb_host u_host (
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
      .i_rresp  (rresp),
      .i_irq    (irq)
  );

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
  qlb_tb_lvl_check u_lvl_check (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_segment   (segment),
      .i_ev_tvalid (ev_tvalid),
      .i_ev_tready (ev_tready),
      .i_ev_seq    (ev_tuser[SEQ_W-1:0]),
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
      .i_ev_seq    (ev_tuser[SEQ_W-1:0]),
      .i_dlt_tvalid(dlt_tvalid),
      .i_dlt_tready(dlt_tready),
      .i_dlt_tdata (dlt_tdata),
      .i_dlt_tuser (dlt_tuser)
  );

  // TREADY MONITOR
  // Only the first fall is printed in any case. The rest are counted.
  function automatic void check_tready();
    if (tready_check && rst_n && tready_last && !ev_tready) begin
      tready_falls++;
      fail($sformatf("o_ev_tready fell, %s", stim_line(current_line)), tready_falls == 1);
    end
    tready_last = rst_n && ev_tready;
    if (rst_n && ev_tvalid && !ev_tready) stall_cycles++;
  endfunction

  always @(posedge clk) check_tready();

  // STIMULUS FILE
  // Events are noted once at load, so an expected beat whose event never ran still
  // names its line, and again as they run, so a reused sequence names the latest.
  function automatic void note_event(int line);
    int          feed;
    logic [63:0] seq;
    bit          running;
    if ($sscanf(
            stim_text[line-1], "E %*d %d %*d %*d %*h %d", feed, seq
        ) != 2 || feed < 0 || feed > 3 || !qlb_tb_pkg::field_u64(
            stim_text[line-1], 6, seq
        )) begin
      return;
    end
    running = current_line != 0;
    if (running || !stim_line_of_seq.exists(seq)) stim_line_of_seq[seq] = line;
    if (running || !stim_line_of_event.exists({feed[1:0], seq})) begin
      stim_line_of_event[{feed[1:0], seq}] = line;
    end
  endfunction

  function automatic void load_stim(string path);
    int    fd;
    string text;
    fd = open_read(path);
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      stim_text.push_back(strip(text));
      note_event(stim_text.size());
    end
    $fclose(fd);
  endfunction

  // The budget is four times the cycles the stimulus names, stretched by the lowest
  // ready probability, so a slow but live case always fits.
  function automatic longint unsigned stim_budget();
    longint unsigned nominal;
    int              slowest;
    int              first;
    int              second;
    nominal = 64'(RESET_CYCLES + QUIET_CYCLES) + SWEEP_CYCLES + DRAIN_CYCLES;
    slowest = 100;
    foreach (stim_text[i]) begin
      if (stim_text[i].len() == 0) continue;
      case (stim_text[i][0])
        "E": if ($sscanf(stim_text[i], "E %d", first) == 1) nominal += 64'(first) + 4;
        "I": if ($sscanf(stim_text[i], "I %d", first) == 1) nominal += 64'(first);
        "W", "R": nominal += 64;
        "Q": nominal += 64'(QUIET_CYCLES) + DRAIN_CYCLES;
        "Z": if ($sscanf(stim_text[i], "Z %d", first) == 1) nominal += 64'(first) + SWEEP_CYCLES;
        "U": begin
          if ($sscanf(stim_text[i], "U %*d %*d %d", second) == 1) nominal += 64'(second);
          else nominal += 64'(SLIDE_WAIT);
        end
        "B": begin
          if ($sscanf(stim_text[i], "B %d %d", first, second) == 2) begin
            if (first > 0 && first < slowest) slowest = first;
            if (second > 0 && second < slowest) slowest = second;
          end
        end
        default: ;
      endcase
    end
    return 4 * nominal * 100 / 64'(slowest) + 20000;
  endfunction

  // ONE STIMULUS LINE
  function automatic void bad_line();
    fail($sformatf("cannot read %s", stim_line(current_line)));
  endfunction

  task automatic next_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic wait_quiet();
    int quiet;
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(negedge clk);
      quiet = (lvl_tvalid || dlt_tvalid) ? 0 : quiet + 1;
    end
    next_edge();
  endtask

  // A slide that never completes fails here after the limit, so the case goes on.
  task automatic wait_slide(int feed, logic [63:0] seq, int limit);
    longint unsigned start;
    start = cycle;
    while (!u_lvl_check.completed(
        feed, seq
    )) begin
      if (cycle - start > 64'(limit)) begin
        fail($sformatf("no completion record within %0d cycles, %s", limit, stim_line(current_line)
             ), 1'b1);
        break;
      end
      next_edge();
    end
  endtask

  task automatic wait_ev_tready();
    forever begin
      @(negedge clk);
      if (ev_tready) break;
      next_edge();
    end
    next_edge();
  endtask

  task automatic run_line(string text);
    int                      count;
    int                      gap;
    int                      feed;
    int                      kind;
    int                      side;
    int                      first;
    int                      second;
    logic  [           31:0] instr;
    logic  [           63:0] seq;
    logic  [           63:0] order_id;
    logic  [           31:0] price;
    logic  [           31:0] qty;
    logic  [AXIL_ADDR_W-1:0] addr;
    logic  [AXIL_DATA_W-1:0] data;
    logic  [AXIL_DATA_W-1:0] mask;
    logic  [AXIL_DATA_W-1:0] seen;
    logic  [            1:0] resp;
    string                   name;

    if (text.len() == 0 || text[0] == "#") return;
    case (text[0])
      "E": begin
        count = $sscanf(
            text,
            "E %d %d %d %d %h %d %h %d %d",
            gap,
            feed,
            kind,
            side,
            instr,
            seq,
            order_id,
            price,
            qty
        );
        if (count != 9 || gap < 0 || feed < 0 || feed > 3 || kind < 0 || kind > 7 || side < 0
            || side > 1 || !qlb_tb_pkg::field_u64(text, 6, seq)) begin
          bad_line();
          return;
        end
        note_event(current_line);
        waiting = "o_ev_tready";
        u_feed.send(gap, 2'(feed), 3'(kind), side[0], instr, seq, order_id, price, qty);
      end

      "W": begin
        if ($sscanf(text, "W %h %h %d", addr, data, first) != 3) begin
          bad_line();
          return;
        end
        waiting = "the write response";
        u_host.write(addr, data, resp);
        if (32'(resp) != first) begin
          mismatch("write response", stim_line(current_line), $sformatf("bresp %0d", first),
                   $sformatf("bresp %0d", resp));
        end
      end

      "R": begin
        if ($sscanf(text, "R %h %h %h", addr, data, mask) != 3) begin
          bad_line();
          return;
        end
        waiting = "the read data";
        u_host.read(addr, seen, resp);
        if ((seen & mask) != data || resp != 2'b00) begin
          mismatch("read", stim_line(current_line), $sformatf("rdata & %h = %h, rresp 0", mask, data
                   ), $sformatf("rdata %h (& mask %h), rresp %0d", seen, seen & mask, resp));
        end
      end

      "I": begin
        if ($sscanf(text, "I %d", first) != 1 || first < 0) begin
          bad_line();
          return;
        end
        waiting = "idle cycles";
        u_feed.idle(first);
      end

      "Q": begin
        waiting = "both outputs to be idle";
        wait_quiet();
      end

      "B": begin
        if ($sscanf(
                text, "B %d %d", first, second
            ) != 2 || first < 0 || first > 100 || second < 0 || second > 100) begin
          bad_line();
          return;
        end
        lvl_percent = 8'(first);
        dlt_percent = 8'(second);
      end

      // The checkers see the new segment on the first edge with reset asserted.
      "Z": begin
        if ($sscanf(text, "Z %d", first) != 1 || first < 1) begin
          bad_line();
          return;
        end
        waiting = "o_ev_tready after reset";
        rst_n   = 1'b0;
        segment = segment + 1;
        repeat (first) next_edge();
        rst_n = 1'b1;
        wait_ev_tready();
      end

      "S": begin
        if ($sscanf(text, "S %d", first) != 1) begin
          bad_line();
          return;
        end
        tready_check = first != 0;
      end

      "L": begin
        if ($sscanf(
                text, "L %d %d %d", seq, first, second
            ) != 3 || !qlb_tb_pkg::field_u64(
                text, 1, seq
            )) begin
          bad_line();
          return;
        end
        u_dlt_check.add_bound(seq, first, second, current_line);
      end

      "T": begin
        if ($sscanf(
                text, "T %d %d %d", feed, seq, first
            ) != 3 || feed < 0 || feed > 3 || !qlb_tb_pkg::field_u64(
                text, 2, seq
            )) begin
          bad_line();
          return;
        end
        u_lvl_check.add_bound(feed, seq, first, current_line);
      end

      "U": begin
        count = $sscanf(text, "U %d %d %d", feed, seq, first);
        if (count < 2 || feed < 0 || feed > 3 || !qlb_tb_pkg::field_u64(text, 2, seq)) begin
          bad_line();
          return;
        end
        waiting = $sformatf("the completion record of the slide at sequence %0d", seq);
        wait_slide(feed, seq, count == 3 ? first : SLIDE_WAIT);
      end

      "G": begin
        if ($sscanf(text, "G %h %d %s", addr, first, name) != 3) begin
          bad_line();
          return;
        end
        waiting = "the read data";
        u_host.read(addr, seen, resp);
        $display("figure %s value=%0d", name, seen);
        if (seen > 32'(first) || resp != 2'b00) begin
          mismatch($sformatf("%s", name), stim_line(current_line), $sformatf(
                   "at most %0d, rresp 0", first), $sformatf("%0d, rresp %0d", seen, resp), 1'b1);
        end
      end

      "P": $display("P %s", text.substr(2, text.len() - 1));

      default: bad_line();
    endcase
  endtask

  // END OF CASE
  task automatic end_case();
    if (finishing) return;
    finishing = 1'b1;
    u_lvl_check.finish(segment);
    u_dlt_check.finish(segment);
    if (tready_falls > 0) $display("figure tready_falls count=%0d", tready_falls);
    $display("figure ev_stall cycles=%0d", stall_cycles);
    $display("figure cycles=%0d", cycle);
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
    string base;

    rst_n        = 1'b0;
    segment      = 0;
    lvl_percent  = 8'd100;
    dlt_percent  = 8'd100;
    tready_check = 1'b0;
    tready_falls = 0;
    stall_cycles = 0;
    budget       = 0;
    finishing    = 1'b0;
    current_line = 0;

    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "unnamed";
      fail("no case given, run with +case=NAME");
    end
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    base = {case_dir, "/", case_name};
    load_stim({base, ".stim"});
    u_lvl_check.load({base, ".lvl"});
    u_dlt_check.load({base, ".dlt"}, {base, ".err"});
    if (stim_text.size() == 0) fail("the stimulus is empty");
    if (errors > 0) end_case();

    if (!$value$plusargs("max_cycles=%d", budget)) budget = stim_budget();
    $display("case %s: %0d stimulus lines, budget %0d cycles", case_name, stim_text.size(), budget);

    // The first reset is handled like a Z line, so every case starts on a swept table.
    waiting = "o_ev_tready after reset";
    repeat (RESET_CYCLES) next_edge();
    rst_n = 1'b1;
    wait_ev_tready();

    foreach (stim_text[i]) begin
      current_line = i + 1;
      run_line(stim_text[i]);
    end

    // Trailing output must still arrive before the final checks.
    waiting = "both outputs to be idle at the end";
    wait_quiet();
    end_case();
  end

  // WATCHDOG
  initial begin
    forever begin
      @(posedge clk);
      if (budget != 0 && cycle >= budget) begin
        fail($sformatf(
             "watchdog: not finished within %0d cycles, %s, waiting for %s",
             budget,
             stim_line(
                 current_line
             ),
             waiting
             ), 1'b1);
        end_case();
      end
    end
  end

endmodule
