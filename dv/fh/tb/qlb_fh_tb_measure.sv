// Figures of the feed handler targets, taken when the case asks for them.
module qlb_fh_tb_measure (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_a_tvalid,
    input logic          i_b_tvalid,
    input longint        i_last_end  [2],  // TLAST of A and B
    input logic   [63:0] i_last_seq  [2],
    input logic   [15:0] i_last_count[2],
    input logic          i_last_user [2],
    input int            i_restarts,       // writes and resets that restart the lines
    input logic          i_ev_tvalid,
    input logic          i_ev_tready
);

  import qlb_fh_tb_pkg::*;

  localparam longint IDLE_BEFORE = 64;  // o_ev idle cycles that make the block idle
  localparam longint RATE_WINDOW = 128;  // ready cycles counted after each stall
  localparam longint RATE_IDLE = 16;
  localparam longint RATE_MIN_BEATS = 32;  // beats that make a window a sample
  localparam longint FULL_RATE_RUN = 1000;  // cycles of both lines sending, at least
  localparam longint LATENCY_TARGET = 16;
  localparam longint REQUEST_TARGET = 4;
  localparam longint SLACK = 16;

  // Measurement probes, never used to check data
  logic        gap_open;
  logic        gap_confirmed;
  logic        request_valid;
  logic [63:0] next_seq;

  assign gap_open      = qlb_fh_tb.u_dut.u_recover.o_gap_open;
  assign gap_confirmed = qlb_fh_tb.u_dut.u_recover.o_gap_confirmed;
  assign request_valid = qlb_fh_tb.u_dut.u_recover.o_req_tvalid;
  assign next_seq      = qlb_fh_tb.u_dut.u_arb.o_next;

  // LATENCY
  longint        idle_cycles;
  longint        latency_worst;
  int            latency_samples;
  logic          ev_valid_last;
  longint        seen_end                                         [2];
  int            seen_restarts;
  bit            skip                                             [2];
  bit            based;
  logic   [63:0] high_end;
  bit            timed_valid;
  longint        timed_end;

  // EVENT RATE
  logic          ready_last;
  bit            stalled;
  bit            in_window;
  int            window_ready;
  int            window_beats;
  int            window_last;  // ready cycles up to the last beat
  int            window_idle;
  real           rate_worst;
  int            rate_samples;

  // LINE RATE
  longint        both_run;
  longint        both_run_best;

  // GAP
  logic          open_last;
  logic          confirmed_last;
  logic   [63:0] next_last;
  longint        wait_start;
  longint        confirm_cycle;
  bit            request_due;
  longint        still_start;
  longint        confirm_worst;
  longint        request_worst;
  longint        still_worst;
  int            confirm_samples;
  int            request_samples;

  initial begin
    idle_cycles     = 0;
    latency_worst   = 0;
    latency_samples = 0;
    ev_valid_last   = 1'b0;
    seen_end        = '{-1, -1};
    seen_restarts   = 0;
    skip            = '{1'b1, 1'b1};
    based           = 1'b0;
    high_end        = '0;
    timed_valid     = 1'b0;
    timed_end       = 0;
    seen_end        = '{-1, -1};
    seen_restarts   = 0;
    skip            = '{1'b1, 1'b1};
    based           = 1'b0;
    high_end        = '0;
    timed_valid     = 1'b0;
    timed_end       = 0;
    ready_last      = 1'b0;
    stalled         = 1'b0;
    in_window       = 1'b0;
    window_ready    = 0;
    window_beats    = 0;
    window_last     = 0;
    window_idle     = 0;
    rate_worst      = 2.0;
    rate_samples    = 0;
    both_run        = 0;
    both_run_best   = 0;
    open_last       = 1'b0;
    confirmed_last  = 1'b0;
    next_last       = '0;
    wait_start      = 0;
    confirm_cycle   = 0;
    request_due     = 1'b0;
    still_start     = 0;
    confirm_worst   = 0;
    request_worst   = 0;
    still_worst     = 0;
    confirm_samples = 0;
    request_samples = 0;
  end

  // A packet is timed when it ends on an idle block and is the next in order. The
  // first TLAST of each line after a restart is skipped, because the line discards
  // up to it. A packet without a book message would be timed against a later
  // one, so a latency case sends none.
  function automatic void take_packet(bit line);
    logic [63:0] seq_end;
    bit          in_order;
    if (skip[line]) begin
      skip[line] = 1'b0;
      return;
    end
    if (i_last_user[line] || i_last_count[line] == 0) return;
    seq_end  = i_last_seq[line] + 64'(i_last_count[line]);
    in_order = !based || (i_last_seq[line] <= high_end && seq_end > high_end);
    if (in_order && idle_cycles >= IDLE_BEFORE && !timed_valid) begin
      timed_valid = 1'b1;
      timed_end   = i_last_end[line];
    end
    if (!based || seq_end > high_end) high_end = seq_end;
    based = 1'b1;
  endfunction

  function automatic void take_latency();
    for (int line = 0; line < 2; line++) begin
      if (i_last_end[line] != seen_end[line]) take_packet(1'(line));
      seen_end[line] = i_last_end[line];
    end
    if (i_restarts != seen_restarts) begin
      skip          = '{1'b1, 1'b1};
      based         = 1'b0;
      seen_restarts = i_restarts;
    end
    if (i_ev_tvalid && !ev_valid_last && timed_valid) begin
      timed_valid = 1'b0;
      latency_samples++;
      if (cycle - timed_end > latency_worst) latency_worst = cycle - timed_end;
    end
  endfunction

  // A window opens on the first ready cycle after a full stall of the consumer
  // with an event waiting, so it measures the block draining its backlog. It
  // closes after RATE_WINDOW ready cycles, or once o_ev has been idle for
  // RATE_IDLE of them, and counts the ready cycles up to its last beat only, so
  // the end of a backlog is not taken for a slow block.
  function automatic void close_window();
    real rate;
    in_window = 1'b0;
    if (longint'(window_beats) < RATE_MIN_BEATS) return;
    rate = real'(window_beats) / real'(window_last);
    rate_samples++;
    if (rate < rate_worst) rate_worst = rate;
  endfunction

  function automatic void take_rate();
    if (!i_ev_tready && ready_last && i_ev_tvalid) stalled = 1'b1;
    if (!i_ev_tready && !i_ev_tvalid) stalled = 1'b0;
    if (i_ev_tready && stalled && !in_window) begin
      in_window    = 1'b1;
      stalled      = 1'b0;
      window_ready = 0;
      window_beats = 0;
      window_last  = 0;
      window_idle  = 0;
    end
    if (in_window && i_ev_tready) begin
      window_ready++;
      window_idle = i_ev_tvalid ? 0 : window_idle + 1;
      if (i_ev_tvalid) begin
        window_beats++;
        window_last = window_ready;
      end
      if (longint'(window_ready) == RATE_WINDOW || longint'(window_idle) == RATE_IDLE) begin
        close_window();
      end
    end
  endfunction

  function automatic void take_gap();
    bit moved;
    moved = next_seq != next_last;
    if (gap_open && (!open_last || moved)) wait_start = cycle;
    if (gap_confirmed && !confirmed_last && gap_open) begin
      confirm_samples++;
      if (cycle - wait_start > confirm_worst) confirm_worst = cycle - wait_start;
      confirm_cycle = cycle;
      request_due   = 1'b1;
    end
    if (request_due && request_valid) begin
      request_due = 1'b0;
      request_samples++;
      if (cycle - confirm_cycle > request_worst) request_worst = cycle - confirm_cycle;
    end
    if (!gap_open) request_due = 1'b0;
    // The progress bound holds once the gap is confirmed
    if (gap_confirmed && (!confirmed_last || moved)) still_start = cycle;
    if (gap_confirmed && cycle - still_start > still_worst) still_worst = cycle - still_start;
    open_last      = gap_open;
    confirmed_last = gap_confirmed;
    next_last      = next_seq;
  endfunction

  initial
    forever begin
      @(negedge i_clk);
      if (!i_rst_n || !loaded) begin
        idle_cycles   = 0;
        ev_valid_last = 1'b0;
        timed_valid   = 1'b0;
        skip          = '{1'b1, 1'b1};
        based         = 1'b0;
        both_run      = 0;
        open_last     = 1'b0;
        request_due   = 1'b0;
      end else begin
        take_latency();
        idle_cycles   = i_ev_tvalid ? 0 : idle_cycles + 1;
        ev_valid_last = i_ev_tvalid;

        take_rate();
        ready_last = i_ev_tready;

        both_run   = i_a_tvalid && i_b_tvalid ? both_run + 1 : 0;
        if (both_run > both_run_best) both_run_best = both_run;

        if (knobs["measure_gap"] != 0) take_gap();
      end
    end

  // REPORT
  function automatic void check(string name, longint value, longint target, int samples);
    $display("measure %s %0d", name, value);
    if (samples == 0) fail($sformatf("measure %s took no sample", name), 1'b1);
    else if (value > target)
      fail($sformatf("measure %s %0d above its target %0d", name, value, target), 1'b1);
  endfunction

  function automatic void report(longint drops);
    longint arb_wait;
    longint timeout;
    longint retries;
    arb_wait = longint'(written(REG_ARB_WAIT, 64'h1000, 32'h00ff_ffff));
    timeout  = longint'(written(REG_REQ_TIMEOUT, 64'h1_0000, 32'h00ff_ffff));
    retries  = longint'(written(REG_REQ_RETRIES, 64'h3, 32'h0000_00ff));
    if (timeout == 0) timeout = 1;  // a timeout of 0 acts as 1

    if (knobs["measure_latency"] != 0) begin
      check("latency", latency_worst, LATENCY_TARGET, latency_samples);
    end
    if (knobs["measure_rate"] != 0) begin
      $display("measure event_rate %0.3f", rate_samples > 0 ? rate_worst : 0.0);
      if (rate_samples == 0) fail("measure event_rate took no sample", 1'b1);
      else if (rate_worst < 1.0)
        fail($sformatf("measure event_rate %0.3f below one a cycle", rate_worst), 1'b1);
    end
    if (knobs["measure_drops"] != 0) begin
      if (knobs["ev_ready"] != 100 || knobs["ev_stall"] != 0) begin
        fail("measure line_drops needs the event output always ready", 1'b1);
      end
      check("line_drops", drops, 0, 1);
      if (both_run_best < FULL_RATE_RUN) begin
        fail($sformatf(
             "measure line_drops: both lines sent every cycle for %0d cycles at most, not %0d",
             both_run_best,
             FULL_RATE_RUN
             ), 1'b1);
      end
    end
    if (knobs["measure_gap"] != 0) begin
      // TVALID of a request may not wait for TREADY, so the request bound holds
      // at any req_ready. The progress bound holds only while o_req is ready.
      check("confirm_to_request", request_worst, REQUEST_TARGET, request_samples);
      check("open_to_confirm", confirm_worst, arb_wait + SLACK, confirm_samples);
      if (knobs["req_ready"] == 100) begin
        check("stall_confirmed", still_worst, (retries + 1) * timeout + SLACK, confirm_samples);
      end
    end
  endfunction

endmodule
