// Four-state feed handler testbench: resets from unknown state, runs one case and records every output beat.
`timescale 1ns / 1ps

module qlb_fh_xcheck_tb;

  localparam realtime HALF_PERIOD = 1.111ns;  // 450 MHz
  localparam realtime DRIVE_DELAY = 0.1ns;
  localparam int RESET_CYCLES = 8;
  localparam int WAIT_LIMIT = 20000;  // cycles a handshake may wait
  localparam int MAX_PRINTED = 20;
  localparam int PROGRESS_CYCLES = 1000;
  localparam int MAX_REQUESTS = 64;  // requests the server answers

  // PORT WIDTHS
  localparam int WORD_W = 64;
  localparam int KEEP_W = 8;
  localparam int REQ_DATA_W = 80;
  localparam int EV_DATA_W = 128;
  localparam int EV_USER_W = 100;
  localparam int FEED_W = 2;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int NUM_CONTROL = 9;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int cycle;  // the next rising edge, cycle 0 the first out of reset

  // LINES
  logic a_tvalid;
  logic [WORD_W-1:0] a_tdata;
  logic [KEEP_W-1:0] a_tkeep;
  logic a_tlast;
  logic [0:0] a_tuser;
  logic b_tvalid;
  logic [WORD_W-1:0] b_tdata;
  logic [KEEP_W-1:0] b_tkeep;
  logic b_tlast;
  logic [0:0] b_tuser;
  logic r_tvalid;
  logic r_tready;
  logic [WORD_W-1:0] r_tdata;
  logic [KEEP_W-1:0] r_tkeep;
  logic r_tlast;
  logic [0:0] r_tuser;

  // REQUESTS AND EVENTS
  logic req_tvalid;
  logic req_tready;
  logic [REQ_DATA_W-1:0] req_tdata;
  logic ev_tvalid;
  logic ev_tready;
  logic [EV_DATA_W-1:0] ev_tdata;
  logic [EV_USER_W-1:0] ev_tuser;
  logic [FEED_W-1:0] ev_tid;

  // HOST
  logic awvalid;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // RESULTS
  int errors;
  int first_x[NUM_CONTROL];
  int reset_known;  // first edge in reset with every control output known
  bit reset_seen;
  int x_cycles;
  int line_beats;
  int replay_beats;
  int ev_beats;
  int req_beats;
  int req_cycle[MAX_REQUESTS];  // edge at which each request moved
  int end_cycle;
  int reads;
  int writes;
  int seed;
  int ev_percent;
  bit lines_done;
  bit replay_done;
  bit finished;
  string case_path;
  string beat_path;
  int beat_fd;
  int beat_lines;
  logic irq_last;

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

  // FAILURES
  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_PRINTED) $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  task automatic record(input string text);
    if (finished) return;
    beat_lines++;
    if (beat_fd != 0) $fdisplay(beat_fd, "%s", text);
  endtask

  // CLOCK
  // The cycle moves on the falling edge, so every process at a rising edge reads one value.
  initial begin
    clk   = 1'b0;
    cycle = -RESET_CYCLES;
    forever begin
      #HALF_PERIOD clk = 1'b1;
      #HALF_PERIOD cycle++;
      clk = 1'b0;
    end
  end

  task automatic next_edge();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // Returns just after the rising edge before the one with the given cycle.
  task automatic wait_until(int target);
    while (cycle + 1 < target) next_edge();
  endtask

  // X MONITOR
  // Icarus 13 gets $isunknown of a concatenation wrong, so unknown bits are found
  // by a reduction XOR. Outputs are sampled on the falling edge, and every output
  // is defined from the first edge with reset asserted.
  function automatic string control_name(int index);
    case (index)
      0: return "o_ev_tvalid";
      1: return "o_req_tvalid";
      2: return "o_r_tready";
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
    control = {irq, rvalid, arready, bvalid, wready, awready, r_tready, req_tvalid, ev_tvalid};
    unknown = 1'b0;
    for (int i = 0; i < NUM_CONTROL; i++) begin
      if ((^control[i]) === 1'bx) begin
        unknown = 1'b1;
        if (first_x[i] < 0) begin
          first_x[i] = cycle - 1;
          fail($sformatf("%s unknown after edge %0d", control_name(i), cycle - 1));
        end
      end
    end
    if (!unknown && !reset_seen && rst_n === 1'b0) begin
      reset_known = cycle - 1;
      reset_seen  = 1'b1;
    end
    if (unknown) x_cycles++;

    if (ev_tvalid === 1'b1 && ((^{ev_tdata, ev_tuser, ev_tid}) === 1'bx)) begin
      fail($sformatf("event beat with unknown payload %h %h %h", ev_tdata, ev_tuser, ev_tid));
    end
    if (req_tvalid === 1'b1 && ((^req_tdata) === 1'bx)) begin
      fail($sformatf("request beat with unknown payload %h", req_tdata));
    end
    if (rvalid === 1'b1 && ((^{rdata, rresp}) === 1'bx)) begin
      fail($sformatf("read data unknown, address %h", araddr));
    end
    if (bvalid === 1'b1 && ((^bresp) === 1'bx)) begin
      fail($sformatf("write response unknown, address %h", awaddr));
    end

    // Handshakes complete on the next rising edge, which is the edge recorded.
    if (rst_n === 1'b1) begin
      if (ev_tvalid !== 1'b0 && ev_tready === 1'b1) begin
        record($sformatf("ev %0d %h %h %h %b", cycle, ev_tdata, ev_tuser, ev_tid, ev_tvalid));
        ev_beats++;
      end
      if (req_tvalid !== 1'b0 && req_tready === 1'b1) begin
        record($sformatf("req %0d %h %b", cycle, req_tdata, req_tvalid));
        if (req_beats < MAX_REQUESTS) req_cycle[req_beats] = cycle;
        req_beats++;
      end
      if (r_tvalid === 1'b1 && r_tready !== 1'b0) record($sformatf("rb %0d %b", cycle, r_tready));
      if (rvalid !== 1'b0 && rready === 1'b1) begin
        record($sformatf("rd %0d %h %h %h %b", cycle, araddr, rdata, rresp, rvalid));
      end
      if (bvalid !== 1'b0 && bready === 1'b1) begin
        record($sformatf("wr %0d %h %h %b", cycle, awaddr, bresp, bvalid));
      end
      if (irq !== irq_last) record($sformatf("irq %0d %b", cycle - 1, irq));
    end
    irq_last = irq;
  end

  // PROGRESS
  // A netlist run takes a long time, so the log shows where it is.
  always @(negedge clk) begin
    if (cycle % PROGRESS_CYCLES == 0) begin
      $display("cycle %0d, %0d events, %0d errors", cycle, ev_beats, errors);
      $fflush;
    end
  end

  // CONSUMER
  always @(posedge clk) begin
    #(DRIVE_DELAY);
    ev_tready  = ($urandom(seed) % 100) < ev_percent;
    req_tready = 1'b1;
  end

  // LINES A AND B
  // Bytes past a packet's end and TKEEP and TUSER before TLAST come with the
  // case. Between beats the data carries random values.
  task automatic idle_a();
    a_tvalid = 1'b0;
    a_tdata  = {$urandom(seed), $urandom(seed)};
    a_tkeep  = $urandom(seed);
    a_tlast  = $urandom(seed);
    a_tuser  = $urandom(seed);
  endtask

  task automatic idle_b();
    b_tvalid = 1'b0;
    b_tdata  = {$urandom(seed), $urandom(seed)};
    b_tkeep  = $urandom(seed);
    b_tlast  = $urandom(seed);
    b_tuser  = $urandom(seed);
  endtask

  task automatic run_lines(input string path);
    int          fd;
    int          fields;
    int          when;
    int          line;
    int          last;
    int          user;
    logic [63:0] data;
    logic [ 7:0] keep;
    bit          have;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    fields = $fscanf(fd, "%d %d %h %h %d %d\n", when, line, data, keep, last, user);
    have   = fields == 6;
    for (int now = 0; have; now++) begin
      wait_until(now);
      idle_a();
      idle_b();
      while (have && when == now) begin
        if (line == 0) begin
          a_tvalid = 1'b1;
          a_tdata  = data;
          a_tkeep  = keep;
          a_tlast  = last[0];
          a_tuser  = user[0];
        end else begin
          b_tvalid = 1'b1;
          b_tdata  = data;
          b_tkeep  = keep;
          b_tlast  = last[0];
          b_tuser  = user[0];
        end
        line_beats++;
        fields = $fscanf(fd, "%d %d %h %h %d %d\n", when, line, data, keep, last, user);
        have   = fields == 6;
      end
      if (have && when <= now) begin
        fail($sformatf("%s: beat for cycle %0d out of order", path, when));
        have = 1'b0;
      end
    end
    if (!$feof(fd)) fail($sformatf("%s: cannot read the beat after %0d beats", path, line_beats));
    $fclose(fd);
    next_edge();
    idle_a();
    idle_b();
  endtask

  // LINE R
  task automatic idle_r();
    r_tvalid = 1'b0;
    r_tdata  = {$urandom(seed), $urandom(seed)};
    r_tkeep  = $urandom(seed);
    r_tlast  = $urandom(seed);
    r_tuser  = $urandom(seed);
  endtask

  task automatic send_r(input logic [63:0] data, input logic [7:0] keep, input int last,
                        input int user);
    int waited;
    r_tvalid = 1'b1;
    r_tdata  = data;
    r_tkeep  = keep;
    r_tlast  = last[0];
    r_tuser  = user[0];
    waited   = 0;
    forever begin
      @(negedge clk);
      if (r_tready === 1'b1) break;
      if (++waited > WAIT_LIMIT) begin
        fail("line R beat not taken");
        finish();
      end
      next_edge();
    end
    next_edge();
    idle_r();
    replay_beats++;
  endtask

  // The server sends the answer to request k delay cycles after that request
  // moved, and an unasked packet from its cycle, behind any answer that is due.
  task automatic run_replay(input string unasked_path, input string answer_path);
    int          unasked_fd;
    int          answer_fd;
    int          when;
    int          last;
    int          user;
    int          delay;
    int          beats;
    int          answered;
    bit          have_unasked;
    bit          have_answer;
    logic [63:0] data;
    logic [ 7:0] keep;
    unasked_fd = $fopen(unasked_path, "r");
    answer_fd  = $fopen(answer_path, "r");
    if (unasked_fd == 0 || answer_fd == 0) begin
      fail($sformatf("cannot open %s or %s", unasked_path, answer_path));
      return;
    end
    have_unasked = $fscanf(unasked_fd, "%d %h %h %d %d\n", when, data, keep, last, user) == 5;
    have_answer  = $fscanf(answer_fd, "%d %d\n", delay, beats) == 2;
    answered     = 0;
    while (have_unasked || (have_answer && cycle < end_cycle)) begin
      if (have_answer && req_beats > answered && cycle + 1 >= req_cycle[answered] + delay) begin
        for (int i = 0; i < beats; i++) begin
          if ($fscanf(answer_fd, "%h %h %d %d\n", data, keep, last, user) != 4) begin
            fail($sformatf("%s: cannot read answer %0d", answer_path, answered));
            have_answer = 1'b0;
            break;
          end
          send_r(data, keep, last, user);
        end
        answered++;
        if (have_answer) have_answer = $fscanf(answer_fd, "%d %d\n", delay, beats) == 2;
      end else if (have_unasked && cycle + 1 >= when) begin
        send_r(data, keep, last, user);
        while (last == 0 && have_unasked) begin
          have_unasked = $fscanf(unasked_fd, "%d %h %h %d %d\n", when, data, keep, last, user) == 5;
          if (!have_unasked) fail($sformatf("%s: packet without TLAST", unasked_path));
          else send_r(data, keep, last, user);
        end
        have_unasked = $fscanf(unasked_fd, "%d %h %h %d %d\n", when, data, keep, last, user) == 5;
      end else begin
        next_edge();
      end
    end
    if (!$feof(unasked_fd) || !$feof(answer_fd)) begin
      fail($sformatf("%s or %s not read to its end", unasked_path, answer_path));
    end
    if (answered != req_beats) fail($sformatf("%0d of %0d requests answered", answered, req_beats));
    $fclose(unasked_fd);
    $fclose(answer_fd);
  endtask

  // HOST
  `include "qlb_xcheck_host.svh"

  // Writes start no earlier than their cycle, and the reads follow the end
  // cycle, once the lines are done.
  task automatic run_host(input string path);
    int          fd;
    int          code;
    int          when;
    logic [31:0] addr;
    logic [31:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fgetc(fd);
      if (code < 0) begin
        fail($sformatf("%s has no end line", path));
        break;
      end
      if (code == "W") begin
        if ($fscanf(fd, " %d %h %h\n", when, addr, data) != 3) begin
          fail($sformatf("%s: cannot read a write", path));
          break;
        end
        wait_until(when);
        host_write(addr[AXIL_ADDR_W-1:0], data);
      end else if (code == "E") begin
        if ($fscanf(fd, " %d\n", when) != 1) fail($sformatf("%s: cannot read the end", path));
        while (!lines_done || !replay_done) next_edge();
        wait_until(when);
      end else if (code == "R") begin
        if ($fscanf(fd, " %h\n", addr) != 1) begin
          fail($sformatf("%s: cannot read a read", path));
          break;
        end
        if (!lines_done) fail($sformatf("%s: a read before the end line", path));
        host_read(addr[AXIL_ADDR_W-1:0]);
      end else begin
        fail($sformatf("%s: unknown record %c", path, code));
        break;
      end
      if ($feof(fd)) break;
    end
    $fclose(fd);
  endtask

  // SEQUENCER
  initial begin
    int fd;
    errors       = 0;
    reset_known  = 0;
    reset_seen   = 1'b0;
    x_cycles     = 0;
    line_beats   = 0;
    replay_beats = 0;
    ev_beats     = 0;
    req_beats    = 0;
    reads        = 0;
    writes       = 0;
    lines_done   = 1'b0;
    replay_done  = 1'b0;
    finished     = 1'b0;
    beat_fd      = 0;
    beat_lines   = 0;
    irq_last     = 1'b0;
    ev_percent   = 100;
    seed         = 1;
    for (int i = 0; i < NUM_CONTROL; i++) first_x[i] = -1;

    rst_n   = 1'b0;
    awvalid = 1'b0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    rready  = 1'b0;
    idle_a();
    idle_b();
    idle_r();

    if (!$value$plusargs("case=%s", case_path)) begin
      fail("no case given, run with +case=PATH without extension");
      finish();
    end
    fd = $fopen({case_path, ".knobs"}, "r");
    if (fd == 0 || $fscanf(fd, "%d %d %d", ev_percent, seed, end_cycle) != 3) begin
      fail($sformatf("cannot read %s.knobs", case_path));
      finish();
    end
    $fclose(fd);
    if ($value$plusargs("beats=%s", beat_path)) begin
      beat_fd = $fopen(beat_path, "w");
      if (beat_fd == 0) begin
        fail($sformatf("cannot write %s", beat_path));
        finish();
      end
    end

    wait_until(0);
    rst_n = 1'b1;
    fork
      begin
        run_lines({case_path, ".lines"});
        lines_done = 1'b1;
      end
      begin
        run_replay({case_path, ".replay"}, {case_path, ".answers"});
        replay_done = 1'b1;
      end
      run_host({case_path, ".host"});
    join
    repeat (4) next_edge();
    finish();
  end

  // END OF RUN
  // A run that moved no beat or answered no read shows nothing, so it fails.
  task automatic finish();
    if (finished) return;
    if (ev_beats == 0) fail("no event left the block");
    if (line_beats == 0) fail("no line beat was sent");
    if (reads == 0) fail("no register was read");
    if (!reset_seen) fail("the control outputs were never all known in reset");
    finished = 1'b1;
    for (int i = 0; i < NUM_CONTROL; i++) begin
      if (first_x[i] >= 0) $display("unknown %s first after edge %0d", control_name(i), first_x[i]);
    end
    $display("figure reset_known edge=%0d", reset_known);
    $display(
        "figure cycles=%0d line_beats=%0d replay_beats=%0d events=%0d requests=%0d reads=%0d writes=%0d",
        cycle, line_beats, replay_beats, ev_beats, req_beats, reads, writes);
    $display("figure x_cycles=%0d beat_lines=%0d", x_cycles, beat_lines);
    if (beat_fd != 0) begin
      $fdisplay(beat_fd, "end %0d", cycle);
      $fclose(beat_fd);
    end
    if (errors == 0) $display("RESULT PASS %s", case_path);
    else $display("RESULT FAIL %s errors=%0d", case_path, errors);
    $finish;
  endtask

endmodule
