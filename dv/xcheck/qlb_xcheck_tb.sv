// Four-state testbench: runs a case's stimulus from unknown state and records every output beat.
`timescale 1ns / 1ps

module qlb_xcheck_tb;

  localparam realtime HALF_PERIOD = 1.111ns;  // 450 MHz
  localparam realtime DRIVE_DELAY = 0.1ns;
  localparam int RESET_CYCLES = 8;
  localparam int QUIET_CYCLES = 400;
  // A handshake or quiet wait that passes this many cycles ends the run, because
  // the rest of the stimulus would only wait out the same limit line by line.
  localparam int WAIT_LIMIT = 20000;
  localparam int MAX_PRINTED = 20;
  localparam int PROGRESS_CYCLES = 1000;

  // PORT WIDTHS
  localparam int EV_DATA_W = 128;
  localparam int EV_USER_W = 100;
  localparam int LVL_DATA_W = 256;
  localparam int LVL_USER_W = 144;
  localparam int DLT_DATA_W = 128;
  localparam int DLT_USER_W = 80;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int NUM_CONTROL = 9;

  // CLOCK AND RESET
  logic                   clk;
  logic                   rst_n;
  int                     cycle;

  // EVENT STREAM
  logic                   ev_tvalid;
  logic                   ev_tready;
  logic [  EV_DATA_W-1:0] ev_tdata;
  logic [  EV_USER_W-1:0] ev_tuser;
  logic [            1:0] ev_tid;

  // OUTPUT STREAMS
  logic                   lvl_tvalid;
  logic                   lvl_tready;
  logic [ LVL_DATA_W-1:0] lvl_tdata;
  logic [ LVL_USER_W-1:0] lvl_tuser;
  logic                   dlt_tvalid;
  logic                   dlt_tready;
  logic [ DLT_DATA_W-1:0] dlt_tdata;
  logic [ DLT_USER_W-1:0] dlt_tuser;

  // AXI4-LITE
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [            3:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   irq;

  // RESULTS
  int                     errors;
  int                     x_cycles;
  int                     reset_known;  // first cycle in reset with every control output known
  int                     first_x     [NUM_CONTROL];
  int                     lvl_beats;
  int                     dlt_beats;
  int                     reads;
  int                     writes;
  int                     events;
  bit                     checking;
  int                     lvl_percent;
  int                     dlt_percent;
  int                     seed;
  int                     line_number;
  string                  case_name;

  // BEAT FILE
  int                     beat_fd;
  int                     compare_fd;  // reference beat file, 0 for none
  int                     beat_lines;
  int                     resets;
  bit                     finished;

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

  // FAILURES
  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_PRINTED) $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // BEAT RECORDS
  // A run given a reference beat file stops at its first line that differs, so a
  // netlist with a planted fault need not run to the end.
  task automatic record(input string text);
    string expected;
    if (finished) return;
    beat_lines++;
    if (beat_fd != 0) $fdisplay(beat_fd, "%s", text);
    if (compare_fd == 0) return;
    expected = "";
    if ($fgets(expected, compare_fd) == 0) expected = "nothing";
    else if (expected[expected.len()-1] == "\n") expected = expected.substr(0, expected.len() - 2);
    if (expected != text) begin
      fail($sformatf(
           "beat line %0d differs from the reference, reference %s, seen %s",
           beat_lines,
           expected,
           text
           ));
      finish();
    end
  endtask

  // CLOCK
  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #HALF_PERIOD clk = 1'b1;
      cycle++;
      #HALF_PERIOD clk = 1'b0;
    end
  end

  // X MONITOR
  // Icarus 13 gets $isunknown of a concatenation wrong, so unknown bits are found
  // by a reduction XOR.
  // Outputs settle after the rising edge and are sampled on the falling one, where
  // cycle counts the rising edges so far. The interface note has every output
  // defined from the first edge with reset asserted, so the control outputs are
  // checked from that edge too, apart from the check after reset.
  function automatic string control_name(int index);
    case (index)
      0: return "o_ev_tready";
      1: return "o_lvl_tvalid";
      2: return "o_dlt_tvalid";
      3: return "o_axil_awready";
      4: return "o_axil_wready";
      5: return "o_axil_bvalid";
      6: return "o_axil_arready";
      7: return "o_axil_rvalid";
      default: return "o_irq";
    endcase
  endfunction

  always @(negedge clk) begin
    logic [NUM_CONTROL-1:0] control;
    bit                     unknown;
    control = {irq, rvalid, arready, bvalid, wready, awready, dlt_tvalid, lvl_tvalid, ev_tready};
    unknown = 1'b0;
    for (int i = 0; i < NUM_CONTROL; i++) begin
      if ((^control[i]) === 1'bx) begin
        unknown = 1'b1;
        if (checking && first_x[i] < 0) begin
          first_x[i] = cycle;
          fail($sformatf("%s unknown, stimulus line %0d", control_name(i), line_number));
        end
      end
    end
    if (!checking && !rst_n && cycle >= 1) begin
      if (!unknown && reset_known < 0) reset_known = cycle;
      if (unknown && cycle == 1) fail("control outputs unknown after the first edge in reset");
    end
    if (checking && unknown) x_cycles++;

    if (checking && lvl_tvalid === 1'b1 && ((^{lvl_tdata, lvl_tuser}) === 1'bx)) begin
      fail($sformatf("level beat with unknown payload %h %h", lvl_tuser, lvl_tdata));
    end
    if (checking && dlt_tvalid === 1'b1 && ((^{dlt_tdata, dlt_tuser}) === 1'bx)) begin
      fail($sformatf("delta beat with unknown payload %h %h", dlt_tuser, dlt_tdata));
    end
    if (checking && rvalid === 1'b1 && ((^{rdata, rresp}) === 1'bx)) begin
      fail($sformatf("read data unknown, stimulus line %0d", line_number));
    end
    if (checking && bvalid === 1'b1 && ((^bresp) === 1'bx)) begin
      fail($sformatf("write response unknown, stimulus line %0d", line_number));
    end

    if (lvl_tvalid === 1'b1 && lvl_tready) lvl_beats++;
    if (dlt_tvalid === 1'b1 && dlt_tready) dlt_beats++;

    // Handshakes complete on the next rising edge, which is the edge recorded. Edges
    // with reset asserted carry no beat.
    if (rst_n === 1'b1) begin
      if (ev_tvalid === 1'b1 && ev_tready === 1'b1) begin
        record($sformatf("ev %0d %0d %0d", cycle + 1, ev_tid, ev_tuser[63:0]));
      end
      if (lvl_tvalid !== 1'b0 && lvl_tready === 1'b1) begin
        record($sformatf("lvl %0d %h %h %b", cycle + 1, lvl_tuser, lvl_tdata, lvl_tvalid));
      end
      if (dlt_tvalid !== 1'b0 && dlt_tready === 1'b1) begin
        record($sformatf("dlt %0d %h %h %b", cycle + 1, dlt_tuser, dlt_tdata, dlt_tvalid));
      end
      if (rvalid !== 1'b0 && rready === 1'b1) begin
        record($sformatf("rd %0d %h %h %h %b", cycle + 1, araddr, rdata, rresp, rvalid));
      end
      if (bvalid !== 1'b0 && bready === 1'b1) begin
        record($sformatf("wr %0d %h %h %b", cycle + 1, awaddr, bresp, bvalid));
      end
    end
  end

  // PROGRESS
  // A gate-level run takes a long time, so the log shows where it is.
  always @(negedge clk) begin
    if (cycle % PROGRESS_CYCLES == 0) begin
      $display("cycle %0d, stimulus line %0d, %0d errors", cycle, line_number, errors);
      $fflush;
    end
  end

  // CONSUMERS
  always @(posedge clk) begin
    #(DRIVE_DELAY);
    lvl_tready = ($urandom(seed) % 100) < lvl_percent;
    dlt_tready = ($urandom(seed) % 100) < dlt_percent;
  end

  // DRIVERS
  task automatic next_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic idle_event_port();
    ev_tvalid = 1'b0;
    ev_tdata  = {$urandom(seed), $urandom(seed), $urandom(seed), $urandom(seed)};
    ev_tuser  = {$urandom(seed), $urandom(seed), $urandom(seed), $urandom(seed)};
    ev_tid    = $urandom(seed);
  endtask

  task automatic send_event(input int gap, input logic [1:0] feed, input logic [2:0] kind,
                            input logic side, input logic [31:0] instr, input logic [63:0] seq,
                            input logic [63:0] order_id, input logic [31:0] price,
                            input logic [31:0] qty);
    int waited;
    idle_event_port();
    repeat (gap) next_edge();
    ev_tvalid = 1'b1;
    ev_tdata  = {qty, price, order_id};
    ev_tuser  = {kind, side, instr, seq};
    ev_tid    = feed;
    waited    = 0;
    forever begin
      @(negedge clk);
      if (ev_tready === 1'b1) break;
      if (++waited > WAIT_LIMIT) begin
        fail($sformatf("event not taken, stimulus line %0d", line_number));
        finish();
      end
      next_edge();
    end
    next_edge();
    idle_event_port();
    events++;
  endtask

  `include "qlb_xcheck_host.svh"

  task automatic wait_quiet();
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < QUIET_CYCLES) begin
      @(negedge clk);
      quiet = (lvl_tvalid !== 1'b0 || dlt_tvalid !== 1'b0) ? 0 : quiet + 1;
      if (++waited > WAIT_LIMIT) begin
        fail($sformatf("outputs never idle, stimulus line %0d", line_number));
        finish();
      end
    end
    next_edge();
  endtask

  task automatic wait_ev_tready();
    int waited;
    waited = 0;
    forever begin
      @(negedge clk);
      if (ev_tready === 1'b1) break;
      if (++waited > WAIT_LIMIT) begin
        fail("o_ev_tready never rose after reset");
        finish();
      end
      next_edge();
    end
    next_edge();
  endtask

  task automatic reset_for(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) next_edge();
    rst_n = 1'b1;
  endtask

  // STIMULUS LINES
  // Only the lines that drive the block are run, and a line kind this one cannot
  // run fails. The beat file is judged against the case's expected files after
  // the run.
  task automatic run_line(input string text);
    int          gap;
    int          feed;
    int          kind;
    int          side;
    int          first;
    int          second;
    logic [31:0] instr;
    logic [63:0] seq;
    logic [63:0] order_id;
    logic [31:0] price;
    logic [31:0] qty;
    logic [31:0] addr;
    logic [31:0] data;
    if (text.len() == 0 || text[0] == "#" || text[0] == "\n") return;
    case (text[0])
      "E": begin
        if ($sscanf(
                text, "E %d %d %d %d %h %d %h %d %d", gap, feed, kind, side, instr, seq, order_id,
                price, qty
            ) != 9) begin
          fail($sformatf("cannot read line %0d", line_number));
        end else begin
          send_event(gap, feed[1:0], kind[2:0], side[0], instr, seq, order_id, price, qty);
        end
      end
      "W": begin
        if ($sscanf(text, "W %h %h", addr, data) != 2) fail($sformatf("cannot read line %0d", line_number));
        else begin
          host_write(addr[AXIL_ADDR_W-1:0], data, $sformatf("stimulus line %0d", line_number));
        end
      end
      "R", "G": begin
        if ($sscanf(text.substr(1, text.len() - 1), "%h", addr) != 1) begin
          fail($sformatf("cannot read line %0d", line_number));
        end else begin
          host_read(addr[AXIL_ADDR_W-1:0], $sformatf("stimulus line %0d", line_number));
        end
      end
      "I": begin
        if ($sscanf(text, "I %d", first) != 1) fail($sformatf("cannot read line %0d", line_number));
        else begin
          idle_event_port();
          repeat (first) next_edge();
        end
      end
      "Q": wait_quiet();
      "B": begin
        if ($sscanf(text, "B %d %d", first, second) != 2) begin
          fail($sformatf("cannot read line %0d", line_number));
        end else begin
          lvl_percent = first;
          dlt_percent = second;
        end
      end
      "Z": begin
        if ($sscanf(text, "Z %d", first) != 1) fail($sformatf("cannot read line %0d", line_number));
        else begin
          resets++;
          record($sformatf("reset %0d", cycle + 1));
          reset_for(first);
          wait_ev_tready();
        end
      end
      "S", "L", "T", "P": ;
      default: fail($sformatf("line %0d cannot run here: %s", line_number, text));
    endcase
  endtask

  // SEQUENCER
  initial begin
    string path;
    string text;
    int    fd;

    rst_n       = 1'b0;
    ev_tvalid   = 1'b0;
    ev_tdata    = '0;
    ev_tuser    = '0;
    ev_tid      = '0;
    lvl_tready  = 1'b0;
    dlt_tready  = 1'b0;
    awvalid     = 1'b0;
    awaddr      = '0;
    wvalid      = 1'b0;
    wdata       = '0;
    wstrb       = '0;
    bready      = 1'b0;
    arvalid     = 1'b0;
    araddr      = '0;
    rready      = 1'b0;
    errors      = 0;
    x_cycles    = 0;
    reset_known = -1;
    lvl_beats   = 0;
    dlt_beats   = 0;
    reads       = 0;
    writes      = 0;
    events      = 0;
    checking    = 1'b0;
    lvl_percent = 100;
    dlt_percent = 100;
    line_number = 0;
    beat_fd     = 0;
    compare_fd  = 0;
    beat_lines  = 0;
    resets      = 0;
    finished    = 1'b0;
    for (int i = 0; i < NUM_CONTROL; i++) first_x[i] = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = "unnamed";
    if (!$value$plusargs("stim=%s", path)) begin
      fail("no stimulus given, run with +stim=FILE");
      finish();
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish();
    end
    if ($value$plusargs("beats=%s", path)) begin
      beat_fd = $fopen(path, "w");
      if (beat_fd == 0) begin
        fail($sformatf("cannot write %s", path));
        finish();
      end
    end
    if ($value$plusargs("reference=%s", path)) begin
      compare_fd = $fopen(path, "r");
      if (compare_fd == 0) begin
        fail($sformatf("cannot open %s", path));
        finish();
      end
    end

    reset_for(RESET_CYCLES);
    checking = 1'b1;
    wait_ev_tready();

    while (!$feof(fd)) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      line_number++;
      run_line(text);
    end
    $fclose(fd);
    wait_quiet();
    finish();
  end

  // END OF RUN
  // A run that moved no beat or answered no read shows nothing, so it fails.
  task automatic finish();
    if (finished) return;
    finished = 1'b1;
    if (events == 0) fail("no event was sent");
    if (lvl_beats == 0) fail("no level beat left the block");
    if (reads == 0) fail("no register was read");
    for (int i = 0; i < NUM_CONTROL; i++) begin
      if (first_x[i] >= 0) $display("unknown %s first at cycle %0d", control_name(i), first_x[i]);
    end
    $display("figure reset_known cycle=%0d", reset_known);
    $display("figure cycles=%0d events=%0d level_beats=%0d delta_beats=%0d reads=%0d writes=%0d", cycle,
             events, lvl_beats, dlt_beats, reads, writes);
    $display("figure x_cycles=%0d", x_cycles);
    $display("figure beat_lines=%0d resets=%0d", beat_lines, resets);
    if (beat_fd != 0) begin
      $fdisplay(beat_fd, "end %0d", cycle);
      $fclose(beat_fd);
    end
    if (errors == 0) $display("RESULT PASS %s", case_name);
    else $display("RESULT FAIL %s errors=%0d", case_name, errors);
    $finish;
  endtask

endmodule
