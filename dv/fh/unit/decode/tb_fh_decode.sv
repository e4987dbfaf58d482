module tb_fh_decode;
  import qlb_fh_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT
  logic                   chunk_valid = 1'b0;
  chunk_t                 chunk = '0;
  logic                   chunk_credit;
  feed_t                  feed = '0;
  seq_t                   event_base = '0;
  seq_t                   event_seq;
  logic                   ev_tvalid;
  logic                   ev_tready;
  logic   [EV_DATA_W-1:0] ev_tdata;
  logic   [EV_USER_W-1:0] ev_tuser;
  feed_t                  ev_tid;
  logic                   count_event;
  logic                   count_skipped;
  logic                   count_unknown;

  qlb_fh_decode u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_chunk_valid  (chunk_valid),
      .i_chunk        (chunk),
      .o_chunk_credit (chunk_credit),
      .i_feed         (feed),
      .i_event_base   (event_base),
      .o_event_seq    (event_seq),
      .o_ev_tvalid    (ev_tvalid),
      .i_ev_tready    (ev_tready),
      .o_ev_tdata     (ev_tdata),
      .o_ev_tuser     (ev_tuser),
      .o_ev_tid       (ev_tid),
      .o_count_event  (count_event),
      .o_count_skipped(count_skipped),
      .o_count_unknown(count_unknown)
  );

  // CASE FILE
  typedef struct {
    byte   kind;  // C chunk, E base, F feed, H hold, M and N measure marks
    chunk_t chunk;
    seq_t  value;
    int    events;
  } step_t;

  typedef struct {
    logic [EV_DATA_W-1:0] tdata;
    logic [EV_USER_W-1:0] tuser;
    feed_t                tid;
  } event_t;

  step_t steps[$];
  event_t expected[$];
  string measure_name = "decode_rate";
  int ready_pct = 100, gap_pct = 0;
  int exp_events = -1, exp_skipped, exp_unknown;
  seq_t exp_seq;
  int   errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("- ERROR %0t %s", $time, text);
  endfunction

  task automatic load(string path);
    int fd, n;
    string line, name;
    byte kind;
    step_t step;
    event_t ev;
    int sop, eop, skip, first, count, bytes, tid;
    logic [CHUNK_BYTES*8-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2) continue;
      kind = line[0];
      step = '{default: '0};
      step.kind = kind;
      case (kind)
        "K": begin
          n = $sscanf(line, "K %s %d", name, first);
          if (n != 2) $fatal(1, "bad line %s", line);
          if (name == "ready") ready_pct = first;
          else if (name == "gap") gap_pct = first;
          else $fatal(1, "bad knob %s", name);
        end
        "C": begin
          n = $sscanf(line, "C %d %d %d %d %d %d %h", sop, eop, skip, first, count, bytes, data);
          if (n != 7 || !(sop inside {0, 1}) || !(eop inside {0, 1}) || !(skip inside {0, 1})
              || count < 0 || count >= 2 ** COUNT_W || bytes < 0 || bytes > CHUNK_BYTES)
            $fatal(1, "bad line %s", line);
          step.chunk.data  = data;
          step.chunk.bytes = chunk_bytes_t'(bytes);
          step.chunk.sop   = 1'(sop);
          step.chunk.eop   = 1'(eop);
          step.chunk.skip  = 1'(skip);
          step.chunk.first = count_t'(first);
          step.chunk.count = count_t'(count);
          steps.push_back(step);
        end
        "E": begin
          if ($sscanf(line, "E %h", step.value) != 1) $fatal(1, "bad line %s", line);
          steps.push_back(step);
        end
        "F": begin
          if ($sscanf(line, "F %d %d", first, step.events) != 2) $fatal(1, "bad line %s", line);
          step.value = seq_t'(first);
          steps.push_back(step);
        end
        "Z": begin
          if ($sscanf(line, "Z %d %d", first, step.events) != 2) $fatal(1, "bad line %s", line);
          step.value = seq_t'(first);
          steps.push_back(step);
        end
        "H": begin
          if ($sscanf(line, "H %d %d", first, step.events) != 2 || first < 1 || step.events < 0)
            $fatal(1, "bad line %s", line);
          step.value = seq_t'(first);
          steps.push_back(step);
        end
        "M": begin
          if ($sscanf(line, "M %d %s", step.events, name) != 2) $fatal(1, "bad line %s", line);
          measure_name = name;
          steps.push_back(step);
        end
        "N": begin
          if ($sscanf(line, "N %d", step.events) != 1) $fatal(1, "bad line %s", line);
          steps.push_back(step);
        end
        "V": begin
          if ($sscanf(
                  line, "V %h %h %d", ev.tdata, ev.tuser, tid
              ) != 3 || tid < 0 || tid >= 2 ** FEED_W)
            $fatal(1, "bad line %s", line);
          ev.tid = feed_t'(tid);
          expected.push_back(ev);
        end
        "T": begin
          if ($sscanf(line, "T %d %d %d %h", exp_events, exp_skipped, exp_unknown, exp_seq) != 4)
            $fatal(1, "bad line %s", line);
        end
        default: $fatal(1, "bad line %s", line);
      endcase
    end
    $fclose(fd);
    if (exp_events != expected.size()) $fatal(1, "case file %s is incomplete", path);
  endtask

  // CREDITS
  int credits;
  always @(posedge clk) begin
    if (!rst_n) credits <= CHUNK_CREDITS;
    else begin
      if (chunk_credit === 1'bx) fail("o_chunk_credit is X");
      credits <= credits + int'(chunk_credit === 1'b1) - int'(chunk_valid);
      if (chunk_valid && credits + int'(chunk_credit === 1'b1) < 1)
        fail("chunk sent without a credit");
      if (credits + int'(chunk_credit === 1'b1) - int'(chunk_valid) > CHUNK_CREDITS)
        fail("credit returned for no chunk");
    end
  end

  // CONSUMER
  int received;
  int cycle;
  bit measuring = 1'b0;
  bit holding = 1'b0;  // o_ev held off while FEED changes
  bit draining = 1'b0;  // o_ev always ready while the reader holds
  int holds = 0;
  int measure_first, measure_last, measure_from = 0, measure_to = 0;
  int pulses_event, pulses_skipped, pulses_unknown;
  bit   started = 1'b0;
  seq_t last_event_seq;

  always @(posedge clk) cycle <= cycle + 1;

  // TRACE
  int trace_cycles = 0;
  initial void'($value$plusargs("trace=%d", trace_cycles));
  always @(posedge clk)
    if (cycle < trace_cycles)
      $display(
          "- %0d chunk %b sop %b eop %b skip %b bytes %0d credit %b credits %0d ev %b%b seq %h",
          cycle,
          chunk_valid,
          chunk.sop,
          chunk.eop,
          chunk.skip,
          chunk.bytes,
          chunk_credit,
          credits,
          ev_tvalid,
          ev_tready,
          event_seq
      );

  always @(negedge clk) begin
    if (!rst_n) ev_tready <= 1'b0;
    else ev_tready <= !holding && (draining || measuring || ($urandom_range(99) < ready_pct));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      received       <= 0;
      measure_first  <= -1;
      measure_last   <= -1;
      pulses_event   <= 0;
      pulses_skipped <= 0;
      pulses_unknown <= 0;
      last_event_seq <= '0;
    end else begin
      if ($isunknown({ev_tvalid, count_event, count_skipped, count_unknown}))
        fail("control output is X");
      pulses_event   <= pulses_event + int'(count_event === 1'b1);
      pulses_skipped <= pulses_skipped + int'(count_skipped === 1'b1);
      pulses_unknown <= pulses_unknown + int'(count_unknown === 1'b1);
      if (started) begin
        if (event_seq < last_event_seq) fail("o_event_seq went back");
        last_event_seq <= event_seq;
      end
      if (ev_tvalid && ev_tready) begin
        if (received >= expected.size()) fail("event beyond the expected ones");
        else begin
          if (ev_tdata !== expected[received].tdata || ev_tuser !== expected[received].tuser
              || ev_tid !== expected[received].tid)
            fail($sformatf(
                 "event %0d: tdata %h tuser %h tid %0d, expected %h %h %0d",
                 received,
                 ev_tdata,
                 ev_tuser,
                 ev_tid,
                 expected[received].tdata,
                 expected[received].tuser,
                 expected[received].tid
                 ));
          if (event_seq <= ev_tuser[63:0])
            fail($sformatf(
                 "o_event_seq %h not past the event leaving (%h)", event_seq, ev_tuser[63:0]));
        end
        if (received == measure_from) measure_first <= cycle;
        if (received == measure_to - 1) measure_last <= cycle;
        received <= received + 1;
      end
    end
  end

  // HANDSHAKE ASSERTIONS
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_tvalid && !ev_tready |=> ev_tvalid && $stable(
      ev_tdata
  ) && $stable(
      ev_tuser
  ) && $stable(
      ev_tid
  ))
  else fail("o_ev beat changed before it moved");

  a_credit_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(chunk_credit))
  else fail("o_chunk_credit unknown");

  // READER
  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  task automatic wait_drained(int events);
    while (received < events || credits != CHUNK_CREDITS || ev_tvalid) tick();
  endtask

  task automatic play();
    foreach (steps[i]) begin
      case (steps[i].kind)
        "E": begin
          event_base <= steps[i].value;
          repeat (4) tick();
          if (event_seq !== steps[i].value)
            fail($sformatf("o_event_seq %h does not follow EVENT_BASE %h", event_seq, steps[i].value
                 ));
        end
        "F": begin
          wait_drained(steps[i].events);
          feed <= feed_t'(steps[i].value);
          tick();
        end
        "Z": begin
          wait_drained(steps[i].events);
          holding = 1'b1;
          fork
            begin
              automatic feed_t value = feed_t'(steps[i].value);
              repeat (400) tick();
              feed <= value;
              repeat (4) tick();
              holding = 1'b0;
            end
          join_none
        end
        "M": begin
          wait_drained(steps[i].events);
          measure_from = steps[i].events;
          measuring = 1'b1;
        end
        "H": begin
          draining = 1'b1;
          repeat (int'(steps[i].value)) tick();
          if (received != steps[i].events)
            fail($sformatf(
                 "hold %0d: expected %0d events, seen %0d", holds, steps[i].events, received));
          else if (ev_tvalid)
            fail($sformatf(
                 "hold %0d: an event beyond the expected %0d is on o_ev", holds, steps[i].events));
          holds++;
          draining = 1'b0;
        end
        "N": measure_to = steps[i].events;
        "C": begin
          while (credits == 0 || (!measuring && $urandom_range(99) < gap_pct)) tick();
          chunk_valid <= 1'b1;
          chunk <= steps[i].chunk;
          started = 1'b1;
          @(posedge clk);
          // Changes of EVENT_BASE after the first chunk must be ignored.
          event_base <= {$urandom, $urandom};
          chunk_valid <= 1'b0;
          chunk <= chunk_t'({
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom
          });
          #0.1;
        end
        default: ;
      endcase
    end
  endtask

  // MAIN
  initial begin
    string path;
    int limit;
    cycle = 0;
    if (!$value$plusargs("case=%s", path)) $fatal(1, "no +case");
    load(path);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    #0.1;
    fork
      play();
      begin
        repeat (MAX_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_any
    limit = cycle + 200_000;
    while ((received < expected.size() || credits != CHUNK_CREDITS) && cycle < limit)
    @(posedge clk);
    repeat (64) @(posedge clk);
    if (received != expected.size())
      fail($sformatf("%0d events out of %0d", received, expected.size()));
    if (credits != CHUNK_CREDITS)
      fail($sformatf("%0d credits back out of %0d", credits, CHUNK_CREDITS));
    if (pulses_event != exp_events)
      fail($sformatf("%0d event pulses, expected %0d", pulses_event, exp_events));
    if (pulses_skipped != exp_skipped)
      fail($sformatf("%0d skipped pulses, expected %0d", pulses_skipped, exp_skipped));
    if (pulses_unknown != exp_unknown)
      fail($sformatf("%0d unknown pulses, expected %0d", pulses_unknown, exp_unknown));
    if (event_seq !== exp_seq) fail($sformatf("o_event_seq %h, expected %h", event_seq, exp_seq));
    if (measure_to > measure_from) begin
      real rate;
      if (measure_first < 0 || measure_last < measure_first) fail("rate window not seen");
      else begin
        rate = real'(measure_to - measure_from) / real'(measure_last - measure_first + 1);
        $display("measure %s %0.4f", measure_name, rate);
        if (rate < 1.0) fail($sformatf("%s %0.4f below one message a cycle", measure_name, rate));
      end
    end
    $display("RESULT %s errors %0d events %0d cycles %0d%s", errors == 0 ? "pass" : "fail", errors,
             received, cycle, holds > 0 ? $sformatf(" hold checks %0d", holds) : "");
    $finish;
  end

endmodule
