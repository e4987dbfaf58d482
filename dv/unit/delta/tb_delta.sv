// Unit testbench of qlb_delta: vector-driven lanes, change-filter model and credits.
module tb_delta;
  import qlb_pkg::*;

  localparam int FILTER_DELAY = 11;  // dispatch cycle to the filter cycle of its results
  localparam int BEAT_DELAY = 2;  // filter cycle to the first cycle its beat can be valid
  localparam int DRAIN_CYCLES = 200;
  localparam int DRAIN_LIMIT = 20000;

  typedef struct {
    int          gap;
    int          reset_cycles;
    bit          has_ready;
    int          ready;
    bit          has_prm;
    prm_wr_t     prm;
    bit          has_evt;
    strike_evt_t evt;
    bit          has_dispatch;
    dispatch_t   dispatch;
    int          call[NUM_LANES];
    int          put[NUM_LANES];
  } step_t;

  typedef struct {
    int        cycle;
    dispatch_t dispatch;
    int        call[NUM_LANES];
    int        put[NUM_LANES];
    bit        killed[NUM_LANES];  // an add or removal of the strike came after the dispatch
  } flight_t;

  typedef struct {
    int           cycle;
    lane_result_t result;
  } result_t;

  typedef struct {
    dlt_lane_t [NUM_LANES-1:0] lanes;
    dlt_user_t                 user;
    int                        cycle;
  } beat_t;

  logic                          clk = 1'b0;
  logic                          rst_n;
  dispatch_t                     dispatch;
  prm_wr_t                       prm_wr;
  strike_evt_t                   strike_evt;
  lane_result_t [ NUM_LANES-1:0] result;
  logic                          dlt_tvalid;
  logic                          dlt_tready;
  logic         [DLT_DATA_W-1:0] dlt_tdata;
  logic         [DLT_USER_W-1:0] dlt_tuser;
  logic         [           1:0] dlt_credit;

  always #5 clk = ~clk;

  qlb_delta dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_dispatch  (dispatch),
      .i_prm_wr    (prm_wr),
      .i_strike_evt(strike_evt),
      .o_result    (result),
      .o_dlt_tvalid(dlt_tvalid),
      .i_dlt_tready(dlt_tready),
      .o_dlt_tdata (dlt_tdata),
      .o_dlt_tuser (dlt_tuser),
      .o_dlt_credit(dlt_credit)
  );

  // COUNTS
  int passed = 0;
  int failed = 0;
  int dropped = 0;
  int suppressed = 0;
  int forced = 0;
  int back_to_back = 0;
  int two_apart = 0;
  int prm_same_cycle = 0;
  int prm_cycle_before = 0;
  int evt_in_flight = 0;
  int evt_multi = 0;  // strike events of more than one strike
  int beats = 0;
  int resets = 0;
  int lost = 0;  // dispatches and beats thrown away by a reset

  function automatic void fail(string text);
    failed++;
    if (failed <= 20) $display("FAIL %0t: %s", $time, text);
  endfunction

  // VECTORS
  step_t steps[$];

  task automatic load(input string path);
    int    fd;
    string line;
    step_t step;
    bit    open_step;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    open_step = 1'b0;
    while ($fgets(
        line, fd
    ) > 0) begin
      int     fields;
      int     a      [18];
      longint stamp;
      fields = 0;
      case (line.getc(
          0
      ))
        "C": begin
          if (open_step) steps.push_back(step);
          step = '{default: 0, prm: '0, evt: '0, dispatch: '0, call: '{0, 0}, put: '{0, 0}};
          open_step = 1'b1;
          fields = $sscanf(line, "C %d", step.gap);
        end
        "Z": begin
          fields = $sscanf(line, "Z %d", step.reset_cycles);
        end
        "R": begin
          step.has_ready = 1'b1;
          fields = $sscanf(line, "R %d", step.ready);
        end
        "P": begin
          fields = $sscanf(line, "P %d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5]);
          step.has_prm = 1'b1;
          step.prm = '0;
          step.prm.valid = 1'b1;
          step.prm.write_prm = 1'b1;
          step.prm.bank = a[0][0];
          step.prm.strike = strike_t'(a[1]);
          step.prm.prm.ln_k = a[2];
          step.prm.prm.inv_m = INV_M_W'(a[3]);
          step.prm.prm.inv_sh = INV_SH_W'(a[4]);
          step.prm.prm.c = a[5];
          step.prm.win = '{lo: 32'h5a5a5a5a, hi: 32'ha5a5a5a5};
        end
        "E": begin
          logic [BLOCK_STRIKES-1:0] mask;
          fields = $sscanf(line, "E %d %d %h", a[0], a[1], mask);
          step.has_evt   = 1'b1;
          step.evt.valid = 1'b1;
          step.evt.block = block_t'(a[0]);
          step.evt.alive = a[1][0];
          step.evt.mask  = mask;
          fields -= 2;
        end
        "D": begin
          fields = $sscanf(
              line,
              "D %d %d %d %d %h %d %d %d %d %d %d %d %d %d %d",
              a[0],
              a[1],
              a[2],
              a[3],
              stamp,
              a[4],
              a[5],
              a[6],
              a[7],
              a[8],
              a[9],
              a[10],
              a[11],
              a[12],
              a[13]
          );
          step.has_dispatch = 1'b1;
          step.dispatch.valid = 1'b1;
          step.dispatch.book = book_t'(a[0]);
          step.dispatch.bank = a[1][0];
          step.dispatch.gen = gen_t'(a[2]);
          step.dispatch.ln_s = a[3];
          step.dispatch.stamp = stamp;
          for (int l = 0; l < NUM_LANES; l++) begin
            step.dispatch.lane[l].valid      = a[4+5*l][0];
            step.dispatch.lane[l].strike     = strike_t'(a[5+5*l]);
            step.dispatch.lane[l].force_emit = a[6+5*l][0];
            step.call[l]                     = a[7+5*l];
            step.put[l]                      = a[8+5*l];
          end
          fields -= 14;
        end
        default: fields = 1;
      endcase
      if (fields < 1) $fatal(1, "bad vector line: %s", line);
    end
    if (open_step) steps.push_back(step);
    $fclose(fd);
  endtask

  // CHANGE-FILTER MODEL
  // m_emitted only checks the stimulus: a strike that has not emitted since its
  // add must be dispatched with its result forced out.
  logic    m_emitted[NUM_STRIKES];
  int      m_last   [NUM_STRIKES];
  int      m_sent_at[NUM_STRIKES];
  flight_t flights  [          $];
  result_t results  [  NUM_LANES] [$];
  beat_t   expected [          $];

  function automatic rail_e rail_of(int call);
    if (call == 0) return RAIL_LOW;
    if (call == 32767) return RAIL_HIGH;
    return RAIL_NONE;
  endfunction

  function automatic void model_cycle(int cycle, bit has_evt, strike_evt_t evt);
    if (has_evt) begin
      if ($countones(evt.mask) > 1) evt_multi++;
      for (int j = 0; j < BLOCK_STRIKES; j++) begin
        int s;
        if (!evt.mask[j]) continue;
        s = int'(evt.block) * BLOCK_STRIKES + j;
        // Every result of the strike still in the lane is dropped
        for (int k = 0; k < flights.size(); k++) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            if (flights[k].dispatch.lane[l].valid && int'(flights[k].dispatch.lane[l].strike) == s)
            begin
              evt_in_flight++;
              flights[k].killed[l] = 1'b1;
            end
          end
        end
        m_emitted[s] = 1'b0;
      end
    end
    while (flights.size() != 0 && flights[0].cycle + FILTER_DELAY == cycle) begin
      flight_t flight;
      beat_t   beat;
      bit      any;
      flight = flights.pop_front();
      beat   = '{lanes: '0, user: '0, cycle: cycle + BEAT_DELAY};
      any    = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_req_t req;
        req = flight.dispatch.lane[l];
        if (!req.valid) continue;
        if (flight.killed[l]) begin
          dropped++;
          continue;
        end
        if (!m_emitted[req.strike] && !req.force_emit) begin
          $fatal(1, "stimulus: strike %0d dispatched unforced before its first result", req.strike);
        end
        results[l].push_back('{cycle: cycle + 1,
                             result: '{
                                 valid: 1'b1,
                                 strike: req.strike,
                                 rail: rail_of(flight.call[l])
                             }
                             });
        if (m_last[req.strike] == flight.call[l]) begin
          if (!req.force_emit) begin
            suppressed++;
            continue;
          end
          forced++;
        end
        m_emitted[req.strike] = 1'b1;
        m_last[req.strike]    = flight.call[l];
        beat.lanes[l].valid   = 1'b1;
        beat.lanes[l].strike  = 12'(req.strike);
        beat.lanes[l].call    = delta_t'(flight.call[l]);
        beat.lanes[l].put     = delta_t'(flight.put[l]);
        any                   = 1'b1;
      end
      if (any) begin
        beat.user.seq  = flight.dispatch.stamp;
        beat.user.book = 4'(flight.dispatch.book);
        beat.user.gen  = flight.dispatch.gen;
        beat.user.bank = flight.dispatch.bank;
        expected.push_back(beat);
      end
    end
  endfunction

  function automatic string show(beat_t beat);
    string text;
    text = $sformatf(
        "seq %0d book %0d gen %0d bank %0d",
        beat.user.seq,
        beat.user.book,
        beat.user.gen,
        beat.user.bank
    );
    for (int l = 0; l < NUM_LANES; l++) begin
      dlt_lane_t lane;
      int        call;
      int        put;
      lane = beat.lanes[l];
      call = int'($signed(lane.call));
      put = int'($signed(lane.put));
      text = {
        text, $sformatf(" | v %0b strike %0d call %0d put %0d", lane.valid, lane.strike, call, put)
      };
    end
    return text;
  endfunction

  // OUTPUT CHECKS
  function automatic void check_outputs(int cycle);
    for (int l = 0; l < NUM_LANES; l++) begin
      bit due;
      due = (results[l].size() != 0) && (results[l][0].cycle == cycle);
      if (result[l].valid && !due) begin
        fail($sformatf("lane %0d result for strike %0d not expected", l, result[l].strike));
      end else if (due && !result[l].valid) begin
        fail($sformatf("lane %0d result for strike %0d missing", l, results[l][0].result.strike));
        void'(results[l].pop_front());
      end else if (due) begin
        result_t want;
        want = results[l].pop_front();
        if (result[l] == want.result) begin
          passed++;
        end else begin
          fail($sformatf("lane %0d result %p, expected %p", l, result[l], want.result));
        end
      end
    end

    // A beat must be offered from its first possible cycle, and not before
    if (expected.size() != 0 && expected[0].cycle <= cycle && !dlt_tvalid) begin
      fail($sformatf("beat due in cycle %0d not offered", expected[0].cycle));
    end

    if (dlt_tvalid && dlt_tready) begin
      beat_t got;
      got.lanes = dlt_tdata;
      got.user  = dlt_tuser;
      got.cycle = cycle;
      beats++;
      if (expected.size() == 0) begin
        fail("delta beat not expected");
      end else begin
        beat_t want;
        bit    match;
        want  = expected.pop_front();
        match = (got.user == want.user) && (cycle >= want.cycle);
        for (int l = 0; l < NUM_LANES; l++) begin
          match &= (got.lanes[l].valid == want.lanes[l].valid) && (got.lanes[l].reserved == '0);
          if (want.lanes[l].valid) begin
            match &= (got.lanes[l].strike == want.lanes[l].strike)
                  && (got.lanes[l].call == want.lanes[l].call)
                  && (got.lanes[l].put == want.lanes[l].put);
          end
        end
        if (match) begin
          passed++;
        end else begin
          fail($sformatf("beat %s, expected %s", show(got), show(want)));
        end
      end
    end
  endfunction

  // RESET UNDER TRAFFIC
  // Everything in flight is lost, so the model starts again from an empty unit.
  string vectors;
  int    credits;
  int    cycle;

  task automatic reset_under_traffic(input int length);
    rst_n      = 1'b0;
    dispatch   = '0;
    prm_wr     = '0;
    strike_evt = '0;
    lost += flights.size() + expected.size();
    flights.delete();
    expected.delete();
    for (int l = 0; l < NUM_LANES; l++) results[l].delete();
    for (int s = 0; s < NUM_STRIKES; s++) begin
      m_emitted[s] = 1'b0;
      m_sent_at[s] = -100;
    end
    repeat (length) begin
      @(negedge clk);
      cycle++;
      if (dlt_tvalid || result[0].valid || result[1].valid || dlt_credit != '0) begin
        fail("output active in reset");
      end
    end
    rst_n   = 1'b1;
    credits = DLT_FIFO_DEPTH;
    resets++;
    passed++;
  endtask

  // STIMULUS
  int ready;
  int index;
  int wait_cycles;
  int last_prm_addr;
  int seen_prm_addr;

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "missing +vectors=FILE");
    void'($urandom(32'd11));
    load(vectors);
    $display("tb_delta: %0d steps from %s", steps.size(), vectors);
    for (int s = 0; s < NUM_STRIKES; s++) begin
      m_emitted[s] = 1'b0;
      m_last[s]    = 0;
      m_sent_at[s] = -100;
    end

    rst_n      = 1'b0;
    dispatch   = '0;
    prm_wr     = '0;
    strike_evt = '0;
    dlt_tready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n         = 1'b1;

    credits       = DLT_FIFO_DEPTH;
    ready         = 100;
    cycle         = 0;
    index         = 0;
    wait_cycles   = -1;
    last_prm_addr = -1;
    while (index < steps.size() || wait_cycles < DRAIN_CYCLES
           || ((flights.size() != 0 || expected.size() != 0) && wait_cycles < DRAIN_LIMIT)) begin
      step_t step;
      bit    go;
      @(negedge clk);
      dlt_tready = ($urandom % 100) < ready;
      check_outputs(cycle);
      credits += int'(dlt_credit);
      if (credits > DLT_FIFO_DEPTH) fail("more credits returned than taken");

      dispatch      = '0;
      prm_wr        = '0;
      strike_evt    = '0;
      go            = 1'b0;
      seen_prm_addr = -1;
      if (index < steps.size()) begin
        step = steps[index];
        if (wait_cycles < 0) wait_cycles = step.gap;
        if (wait_cycles > 0) begin
          wait_cycles--;
        end else if (!step.has_dispatch || credits > 0) begin
          go          = 1'b1;
          wait_cycles = -1;
          index++;
        end
      end else begin
        wait_cycles++;
      end

      if (go && step.reset_cycles > 0) begin
        reset_under_traffic(step.reset_cycles);
        go = 1'b0;
      end

      if (go) begin
        if (step.has_ready) ready = step.ready;
        if (step.has_dispatch) begin
          dispatch = step.dispatch;
          credits--;
          flights.push_back('{cycle: cycle, dispatch: step.dispatch, call: step.call,
                            put: step.put, killed: '{default: 1'b0}});
          for (int l = 0; l < NUM_LANES; l++) begin
            if (step.dispatch.lane[l].valid) begin
              int s;
              s = int'(step.dispatch.lane[l].strike);
              if (m_sent_at[s] == cycle - 1) back_to_back++;
              if (m_sent_at[s] == cycle - 2) two_apart++;
              m_sent_at[s] = cycle;
              if ({step.dispatch.bank, step.dispatch.lane[l].strike} == last_prm_addr)
                prm_cycle_before++;
              if (step.has_prm && step.prm.bank == step.dispatch.bank
                  && step.prm.strike == step.dispatch.lane[l].strike)
                prm_same_cycle++;
            end
          end
        end
        if (step.has_prm) begin
          prm_wr        = step.prm;
          seen_prm_addr = int'({step.prm.bank, step.prm.strike});
        end
        if (step.has_evt) strike_evt = step.evt;
      end
      last_prm_addr = seen_prm_addr;

      model_cycle(cycle, go && step.has_evt, step.evt);
      cycle++;
    end

    // END OF RUN
    repeat (4) begin
      @(negedge clk);
      dlt_tready = 1'b1;
      check_outputs(cycle);
      credits += int'(dlt_credit);
      cycle++;
    end
    if (credits == DLT_FIFO_DEPTH) passed++;
    else fail($sformatf("%0d credits back at the end, expected %0d", credits, DLT_FIFO_DEPTH));
    if (expected.size() != 0) fail($sformatf("%0d beats never came out", expected.size()));
    for (int l = 0; l < NUM_LANES; l++) begin
      if (results[l].size() != 0) fail($sformatf("lane %0d results never came out", l));
    end

    // Every path the test aims at must have been taken
    if (dropped == 0) fail("no result was dropped");
    if (suppressed == 0) fail("no result was suppressed by the change filter");
    if (forced == 0) fail("no forced emission of an unchanged delta");
    if (back_to_back == 0) fail("no back-to-back dispatch of one strike");
    if (two_apart == 0) fail("no dispatch of one strike two cycles apart");
    if (prm_same_cycle == 0) fail("no parameter write in the cycle of its read");
    if (prm_cycle_before == 0) fail("no parameter write one cycle before its read");
    if (evt_in_flight == 0) fail("no strike event with a result in flight");
    if (evt_multi == 0) fail("no strike event of more than one strike");
    if (resets == 0 || lost == 0) fail("no reset under traffic");

    $display("tb_delta: %0d cycles, %0d beats, %0d dropped, %0d suppressed, %0d forced", cycle,
             beats, dropped, suppressed, forced);
    $display(
        "tb_delta: %0d back to back, %0d two apart, %0d writes in the read cycle, %0d one before",
        back_to_back, two_apart, prm_same_cycle, prm_cycle_before);
    $display("tb_delta: %0d strike events with a result in flight, %0d of several strikes",
             evt_in_flight, evt_multi);
    $display("tb_delta: %0d resets losing %0d", resets, lost);
    $display("qlb_delta: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "qlb_delta test failed");
    $finish;
  end

endmodule
