// Event and request checker: each beat that moves against the next expected record.
module qlb_fh_tb_check (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_ev_tvalid,
    input logic         i_ev_tready,
    input logic [127:0] i_ev_tdata,
    input logic [ 99:0] i_ev_tuser,
    input logic [  1:0] i_ev_tid,
    input logic         i_req_tvalid,
    input logic         i_req_tready,
    input logic [ 79:0] i_req_tdata
);

  import qlb_fh_tb_pkg::*;

  int          events_seen;
  int          event_before;  // next record of each list
  int          event_after;
  int          loose_next;
  int          loose_matched;
  int          request_before;
  int          request_after;
  logic [63:0] last_seq;
  bit          have_seq;
  bit          feed_moved;  // an event met by a FEED change carried the new value

  initial begin
    events_seen    = 0;
    event_before   = 0;
    event_after    = 0;
    loose_next     = 0;
    loose_matched  = 0;
    request_before = 0;
    request_after  = 0;
    have_seq       = 1'b0;
    feed_moved     = 1'b0;
    wait (loaded);
    loose_next = loose_from;
  end

  function automatic string show_event(logic [127:0] tdata, logic [99:0] tuser, logic [1:0] tid);
    return $sformatf("V %032h %025h %0h", tdata, tuser, tid);
  endfunction

  function automatic string show_expected(event_t expected);
    if (!expected.either) return show_event(expected.tdata, expected.tuser, expected.tid);
    return $sformatf(
        "V %032h %025h %0h|%0h", expected.tdata, expected.tuser, expected.tid, expected.new_tid
    );
  endfunction

  function automatic bit same_event(event_t expected, bit with_seq);
    logic [99:0] mask;
    mask = with_seq ? '1 : {36'hf_ffff_ffff, 64'h0};
    return expected.tdata == i_ev_tdata && (expected.tuser & mask) == (i_ev_tuser & mask)
        && (expected.tid == i_ev_tid || expected.either && expected.new_tid == i_ev_tid);
  endfunction

  // The events that meet a FEED change take the new value from one event on,
  // because the register changes in one cycle and events enter the FIFO in order
  function automatic void check_feed(event_t expected, int index);
    if (!expected.either) begin
      feed_moved = 1'b0;
    end else if (i_ev_tid == expected.new_tid) begin
      feed_moved = 1'b1;
    end else if (feed_moved) begin
      fail($sformatf(
           "event %0d carries the old FEED after an event with the new one, expected line %0d\n  seen     %s",
           index,
           expected.line,
           show_event(
               i_ev_tdata, i_ev_tuser, i_ev_tid
           )
           ));
    end
  endfunction

  // EVENTS
  function automatic void exact_event(event_t expected, int index, string where);
    if (!same_event(expected, 1'b1)) begin
      fail($sformatf(
           "event %0d%s differs from expected line %0d\n  expected %s\n  seen     %s",
           index,
           where,
           expected.line,
           show_expected(
               expected
           ),
           show_event(
               i_ev_tdata, i_ev_tuser, i_ev_tid
           )
           ));
    end else begin
      check_feed(expected, index);
    end
  endfunction

  function automatic void extra_event(int expected, string where);
    fail($sformatf(
         "event beyond the %0d expected%s\n  seen     %s",
         expected,
         where,
         show_event(
             i_ev_tdata, i_ev_tuser, i_ev_tid
         )
         ));
  endfunction

  // The first record that matches is taken, which finds a subsequence whenever one exists.
  function automatic void loose_event();
    int found;
    found = -1;
    for (int i = loose_next; i < events_after.size(); i++) begin
      if (same_event(events_after[i], 1'b0)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "event not among the expected ones after line %0d, in order\n  seen     %s",
           loose_next < events_after.size() ? events_after[loose_next].line : 0,
           show_event(
               i_ev_tdata, i_ev_tuser, i_ev_tid
           )
           ));
      return;
    end
    loose_next = found + 1;
    loose_matched++;
  endfunction

  function automatic void take_event();
    events_seen++;
    if (cycle < last_reset()) begin
      if (event_before < events_before.size()) begin
        exact_event(events_before[event_before], event_before, " before the reset");
      end else begin
        extra_event(events_before.size(), " before the reset");
      end
      event_before++;
      return;
    end
    if (loose_from >= 0 && have_seq && i_ev_tuser[63:0] <= last_seq) begin
      fail($sformatf("event sequence %0d after %0d in a loose case", i_ev_tuser[63:0], last_seq));
    end
    last_seq = i_ev_tuser[63:0];
    have_seq = 1'b1;
    if (loose_from >= 0 && event_after >= loose_from) begin
      loose_event();
    end else begin
      if (event_after < events_after.size())
        exact_event(events_after[event_after], event_after, "");
      else extra_event(events_after.size(), "");
      event_after++;
    end
  endfunction

  // REQUESTS
  function automatic void compare_request(request_t expected, int index, string where);
    if (expected.seq != i_req_tdata[63:0] || expected.count != i_req_tdata[79:64]) begin
      fail($sformatf(
           "request %0d%s differs from expected line %0d\n  expected Q %0d %0d\n  seen     Q %0d %0d",
           index,
           where,
           expected.line,
           expected.seq,
           expected.count,
           i_req_tdata[63:0],
           i_req_tdata[79:64]
           ));
    end
  endfunction

  // A loose case has no Q records, and its requests are not checked.
  function automatic void take_request();
    if (cycle < last_reset()) begin
      if (request_before < requests_before.size()) begin
        compare_request(requests_before[request_before], request_before, " before the reset");
      end else if (loose_from < 0) begin
        fail($sformatf(
             "request beyond the %0d expected before the reset\n  seen     Q %0d %0d",
             requests_before.size(),
             i_req_tdata[63:0],
             i_req_tdata[79:64]
             ));
      end
      request_before++;
    end else begin
      if (request_after < requests_after.size()) begin
        compare_request(requests_after[request_after], request_after, "");
      end else if (loose_from < 0) begin
        fail($sformatf(
             "request beyond the %0d expected\n  seen     Q %0d %0d",
             requests_after.size(),
             i_req_tdata[63:0],
             i_req_tdata[79:64]
             ));
      end
      request_after++;
    end
  endfunction

  initial begin
    wait (loaded);
    forever begin
      @(negedge i_clk);
      if (i_rst_n && i_ev_tvalid && i_ev_tready) take_event();
      if (i_rst_n && i_req_tvalid && i_req_tready) take_request();
    end
  end

  // END OF CASE
  function automatic bit all_arrived();
    if (loose_from >= 0) return event_after >= loose_from;
    return event_after == events_after.size();
  endfunction

  // Returns the expected events that a loose case did not deliver.
  function automatic int finish();
    int exact_end;
    exact_end = loose_from >= 0 ? loose_from : events_after.size();
    if (event_after < exact_end) begin
      fail($sformatf(
           "%0d expected events missing, the first is line %0d",
           exact_end - event_after,
           events_after[event_after].line
           ), 1'b1);
    end
    if (request_after < requests_after.size()) begin
      fail($sformatf(
           "%0d expected requests missing, the first is line %0d",
           requests_after.size() - request_after,
           requests_after[request_after].line
           ), 1'b1);
    end
    $display("events %0d seen, requests %0d before the last reset and %0d after", events_seen,
             request_before, request_after);
    if (loose_from < 0) return 0;
    return events_after.size() - loose_from - loose_matched;
  endfunction

endmodule
