// Unit testbench of qlb_sched with a lane model and a behavioural dirty-rule model.
module tb_sched;
  import qlb_pkg::*;
  import qlb_sched_pkg::*;

  localparam int LANE_LAT = 12;  // dispatch seen to result driven, as in qlb_delta
  localparam int CREDIT_LAT = 16;  // dispatch to credit return when the consumer is ready
  localparam int HIST = 8;  // snapshots kept for the dispatch check
  localparam int CHAIN_BLOCKS = (NUM_BLOCKS >= 32) ? 16 : 1;
  localparam int CHAIN_STRIKES = CHAIN_BLOCKS * BLOCK_STRIKES;
  localparam int ONE = 1 << LN_FRAC;

  typedef logic [BLOCK_STRIKES-1:0] mask_t;

  // CLOCK AND DUT
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  mid_token_t                   token;
  logic                         scmd_valid;
  scmd_t                        scmd;
  logic                         scmd_accept;
  logic         [NUM_FEEDS-1:0] scmd_empty;
  cmd_done_t                    scmd_done;
  cnt_evt_t                     cnt;
  prm_wr_t                      prm_wr;
  logic                         prm_wr_done;
  logic                         prm_wr_ok;
  strike_t                      state_strike;
  logic         [         31:0] state;
  gen_t         [NUM_BOOKS-1:0] gen;
  book_vec_t                    active_bank;
  prm_wr_t                      lane_prm_wr;
  strike_evt_t                  strike_evt;
  dispatch_t                    dispatch;
  logic         [          1:0] dlt_credit;
  lane_result_t [NUM_LANES-1:0] result;

  always #1 clk = !clk;

  qlb_sched u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_token       (token),
      .i_scmd_valid  (scmd_valid),
      .i_scmd        (scmd),
      .o_scmd_accept (scmd_accept),
      .o_scmd_empty  (scmd_empty),
      .o_scmd_done   (scmd_done),
      .o_cnt         (cnt),
      .i_prm_wr      (prm_wr),
      .o_prm_wr_done (prm_wr_done),
      .o_prm_wr_ok   (prm_wr_ok),
      .i_state_strike(state_strike),
      .o_state       (state),
      .o_gen         (gen),
      .o_active_bank (active_bank),
      .o_prm_wr      (lane_prm_wr),
      .o_strike_evt  (strike_evt),
      .o_dispatch    (dispatch),
      .i_dlt_credit  (dlt_credit),
      .i_result      (result)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL @%0d: %s", cyc, what);
    end
  endtask

  // Per-cycle checks are counted once per test, so the pass count stays readable
  int cycle_errors = 0;
  task automatic cycle_check(input bit ok, input string what);
    if (!ok) begin
      cycle_errors++;
      if (cycle_errors < 40) $display("FAIL @%0d: %s", cyc, what);
    end
  endtask

  // REFERENCE MODEL
  typedef struct {
    ln_t  ln_s;
    seq_t stamp;
    seq_t mid_stamp;    // stamp of the last ln S change
    seq_t force_stamp;  // stamp of the last swap or stale clear
    bit   has_mid;
    bit   stale;
    bit   bank;
    gen_t gen;
  } book_s;

  book_s books[NUM_BOOKS];
  book_s snap[HIST][NUM_BOOKS];
  bit snap_own_valid[HIST][NUM_BLOCKS];
  book_t snap_owner[HIST][NUM_BLOCKS];
  bit own_valid[NUM_BLOCKS];
  book_t owner[NUM_BLOCKS];
  bit m_valid[NUM_STRIKES];  // strike in a chain
  seq_t add_stamp[NUM_STRIKES];
  ln_t win_lo[2][NUM_STRIKES];
  ln_t win_hi[2][NUM_STRIKES];
  seq_t feed_seq[NUM_FEEDS];

  // Lane view, from the strike events only
  bit lane_alive[NUM_STRIKES];
  int last_evt_cyc[NUM_STRIKES];  // cycle of the newest add or removal
  int last_disp_cyc[NUM_STRIKES];  // cycle of the newest dispatch
  int evt_count;
  int evt_beats;
  int done_seen;

  // Last dispatch of each strike since its add
  bit d_seen[NUM_STRIKES];
  seq_t d_stamp[NUM_STRIKES];
  ln_t d_ln[NUM_STRIKES];
  bit d_bank[NUM_STRIKES];
  gen_t d_gen[NUM_STRIKES];
  // Rail the scheduler must hold: none from an add or a dispatch on, set by a
  // result only when no younger dispatch or change of the strike came after it
  rail_e rail_now[NUM_STRIKES];
  int rail_errors;
  int disp_count;
  int disp_of_book[NUM_BOOKS];
  int disp_of_stamp[seq_t];
  int strike_disp_of_stamp[seq_t][strike_t];

  function automatic rail_e lane_rail(ln_t ln, ln_t lo, ln_t hi);
    if (ln < lo) return RAIL_LOW;
    if (ln > hi) return RAIL_HIGH;
    return RAIL_NONE;
  endfunction

  function automatic bit dirty_rule(ln_t ln, ln_t lo, ln_t hi, rail_e rail);
    return ((lo <= ln) && (ln <= hi)) || (rail == RAIL_NONE)
        || ((rail == RAIL_LOW) && (ln > hi)) || ((rail == RAIL_HIGH) && (ln < lo));
  endfunction

  function automatic feed_t feed_of(int book);
    return feed_t'(book % NUM_FEEDS);
  endfunction

  // LANE MODEL
  typedef struct {
    int        due;
    dispatch_t d;
    bit        killed[NUM_LANES];  // an add or removal of the strike came after the dispatch
  } inflight_s;

  int         killed_count;
  strike_t    touched[$];  // strikes whose rail may have changed at this edge
  strike_t    touched_next[$];

  inflight_s  inflight                                                  [$];
  int         credit_due                                                [$];
  int         credit_held;  // credits the consumer has not released yet
  int         outstanding;
  int         max_outstanding;
  int         consumer_ready = 100;  // percent

  // RAIL BOUNDS OF THE DUT
  // Every strike at a rail must lie inside its block's bound for the window of
  // the active bank that the host wrote.
  localparam int GROUP_BLOCKS = (NUM_BLOCKS < 16) ? NUM_BLOCKS : 16;

  bound_t [NUM_BLOCKS-1:0] dut_low_bound;
  bound_t [NUM_BLOCKS-1:0] dut_high_bound;
  int                      bound_checks;

  for (genvar g = 0; g < NUM_BLOCKS / GROUP_BLOCKS; g++) begin : g_bound_view
    assign dut_low_bound[g*GROUP_BLOCKS+:GROUP_BLOCKS] =
        u_dut.u_scan.u_cand.g_group[g].u_union.low_bound_r;
    assign dut_high_bound[g*GROUP_BLOCKS+:GROUP_BLOCKS] =
        u_dut.u_scan.u_cand.g_group[g].u_union.high_bound_r;
  end

  function automatic bound_t bound_of(ln_t ln);
    return ln[LN_W-1-:BOUND_W];
  endfunction

  // First and last dispatch of each book and stamp
  int first_of_stamp[longint];
  int last_of_stamp[longint];

  function automatic longint stamp_key(int book, seq_t stamp);
    return (longint'(book) << 48) + longint'(stamp);
  endfunction

  // STIMULUS STATE
  mid_token_t token_next;
  bit         token_pending;

  // Book of every dispatch, for the arbitration check
  int         disp_seq_book                                             [$];
  int         first_disp_cycle;
  int         last_disp_cycle;
  bit         timing_on;

  // CYCLE
  // Outputs are sampled just after the clock edge, and inputs for the next
  // edge are driven at the same time.
  always @(posedge clk) begin
    #0.1;
    cyc++;
    monitor();
    drive_lanes();
    drive_token();
  end

  task automatic step();
    @(posedge clk);
    #0.2;
  endtask

  task automatic monitor();
    int sidx;
    sidx = (cyc - 3) % HIST;
    if (!rst_n) return;
    if (scmd_done.valid) done_seen++;
    touched = touched_next;
    touched_next.delete();

    // Strike events, one block at a time
    if (strike_evt.valid) begin
      cycle_check(strike_evt.mask != '0, "strike event without strikes");
      evt_beats++;
      for (int j = 0; j < BLOCK_STRIKES; j++) begin
        strike_t s;
        if (!strike_evt.mask[j]) continue;
        s = strike_t'(int'(strike_evt.block) * BLOCK_STRIKES + j);
        cycle_check(strike_evt.alive || lane_alive[s], $sformatf(
                    "removal of strike %0d that the lanes do not hold", s));
        evt_count++;
        touched.push_back(s);
        lane_alive[s]   = strike_evt.alive;
        last_evt_cyc[s] = cyc;
        d_seen[s]       = 1'b0;
        rail_now[s]     = RAIL_NONE;
        // The lanes drop every result of the strike still in flight
        for (int k = 0; k < inflight.size(); k++) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            if (inflight[k].due > cyc && inflight[k].d.lane[l].valid
                && inflight[k].d.lane[l].strike == s) begin
              inflight[k].killed[l] = 1'b1;
              killed_count++;
            end
          end
        end
      end
    end

    // Dispatches
    if (dispatch.valid) begin
      book_s b;
      int    blk;
      b = snap[sidx][dispatch.book];
      // The token applied in the dispatch cycle must already hold a book back
      cycle_check(snap[(cyc-2)%HIST][dispatch.book].has_mid
                  && !snap[(cyc-2)%HIST][dispatch.book].stale, $sformatf(
                  "dispatch for book %0d in the cycle its token holds it", dispatch.book));
      disp_count++;
      disp_of_book[dispatch.book]++;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      cycle_check(outstanding <= DLT_FIFO_DEPTH, "dispatch beyond the delta credits");
      cycle_check(dispatch.lane[0].valid || dispatch.lane[1].valid, "empty dispatch");
      cycle_check(b.has_mid && !b.stale, $sformatf(
                  "dispatch for book %0d stale %0d mid %0d", dispatch.book, b.stale, b.has_mid));
      cycle_check(dispatch.ln_s == b.ln_s, "dispatch ln S is not the newest");
      cycle_check(dispatch.stamp == b.stamp, $sformatf(
                  "dispatch stamp %0d, model %0d", dispatch.stamp, b.stamp));
      cycle_check(dispatch.bank == b.bank && dispatch.gen == b.gen, "dispatch bank or generation");
      begin
        inflight_s f;
        f = '{due: cyc + LANE_LAT, d: dispatch, killed: '{default: 1'b0}};
        for (int l = 0; l < NUM_LANES; l++) begin
          f.killed[l] = strike_evt.valid && dispatch.lane[l].valid
              && (int'(dispatch.lane[l].strike) / BLOCK_STRIKES == int'(strike_evt.block))
              && strike_evt.mask[int'(dispatch.lane[l].strike)%BLOCK_STRIKES];
        end
        inflight.push_back(f);
      end
      credit_due.push_back(cyc + CREDIT_LAT);
      if (!disp_of_stamp.exists(dispatch.stamp)) disp_of_stamp[dispatch.stamp] = 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (dispatch.lane[l].valid) begin
          strike_t s;
          s   = dispatch.lane[l].strike;
          blk = int'(s) / BLOCK_STRIKES;
          disp_of_stamp[dispatch.stamp]++;
          if (!strike_disp_of_stamp[dispatch.stamp].exists(s)) begin
            strike_disp_of_stamp[dispatch.stamp][s] = 0;
          end
          strike_disp_of_stamp[dispatch.stamp][s]++;
          cycle_check(int'(s[0]) == l, $sformatf("strike %0d in lane %0d", s, l));
          cycle_check(snap_own_valid[sidx][blk] && snap_owner[sidx][blk] == dispatch.book,
                      $sformatf("strike %0d not in the chain of book %0d", s, dispatch.book));
          cycle_check(lane_alive[s] && last_evt_cyc[s] < cyc, $sformatf(
                      "strike %0d dispatched while the lanes hold it removed", s));
          cycle_check(!d_seen[s] || d_stamp[s] <= dispatch.stamp, $sformatf(
                      "stamp of strike %0d went back", s));
          cycle_check(dispatch.lane[l].force_emit == !d_seen[s], $sformatf(
                      "force flag of strike %0d", s));
          d_seen[s]  = 1'b1;
          d_stamp[s] = dispatch.stamp;
          last_disp_cyc[s] = cyc;
          rail_now[s] = RAIL_NONE;
          touched.push_back(s);
          d_ln[s]    = dispatch.ln_s;
          d_bank[s]  = dispatch.bank;
          d_gen[s]   = dispatch.gen;
        end
      end
      if (dispatch.lane[0].valid && dispatch.lane[1].valid) begin
        cycle_check(
            dispatch.lane[0].strike / BLOCK_STRIKES == dispatch.lane[1].strike / BLOCK_STRIKES,
            "lanes of one dispatch from two blocks");
      end
      disp_seq_book.push_back(int'(dispatch.book));
      if (timing_on && first_disp_cycle < 0) first_disp_cycle = cyc;
      last_disp_cycle = cyc;
      if (!first_of_stamp.exists(stamp_key(dispatch.book, dispatch.stamp))) begin
        first_of_stamp[stamp_key(dispatch.book, dispatch.stamp)] = cyc;
      end
      last_of_stamp[stamp_key(dispatch.book, dispatch.stamp)] = cyc;
    end

    // Rail bounds against the host's windows
    for (int blk = 0; blk < NUM_BLOCKS; blk++) begin
      bit bank;
      if (!u_dut.owner_valid_r[blk]) continue;
      bank = u_dut.bank_r[u_dut.owner_r[blk]];
      for (int j = 0; j < BLOCK_STRIKES; j++) begin
        int s;
        s = blk * BLOCK_STRIKES + j;
        if (!u_dut.strike_valid[s]) continue;
        if (u_dut.strike_rail[s] == RAIL_LOW) begin
          bound_checks++;
          cycle_check(dut_low_bound[blk] <= bound_of(win_lo[bank][s]), $sformatf(
                      "strike %0d at the low rail below the bound of block %0d", s, blk));
        end
        if (u_dut.strike_rail[s] == RAIL_HIGH) begin
          bound_checks++;
          cycle_check(dut_high_bound[blk] >= bound_of(win_hi[bank][s]), $sformatf(
                      "strike %0d at the high rail above the bound of block %0d", s, blk));
        end
      end
    end

    // Rail and chain state of the scheduler against the model
    foreach (touched[i]) begin
      strike_t s;
      s = touched[i];
      if (u_dut.strike_rail[s] != rail_now[s] || u_dut.strike_valid[s] != lane_alive[s]) begin
        rail_errors++;
        cycle_check(1'b0, $sformatf(
                    "strike %0d rail %0d valid %0d, model %0d %0d",
                    s,
                    u_dut.strike_rail[s],
                    u_dut.strike_valid[s],
                    rail_now[s],
                    lane_alive[s]
                    ));
      end
    end
  endtask

  task automatic drive_lanes();
    int returned;
    result = '0;
    while (inflight.size() > 0 && inflight[0].due <= cyc) begin
      inflight_s f;
      f = inflight.pop_front();
      for (int l = 0; l < NUM_LANES; l++) begin
        if (f.d.lane[l].valid) begin
          strike_t s;
          s = f.d.lane[l].strike;
          if (f.killed[l]) continue;
          result[l].valid = 1'b1;
          result[l].strike = s;
          result[l].rail = lane_rail(f.d.ln_s, win_lo[f.d.bank][s], win_hi[f.d.bank][s]);
          if (lane_alive[s] && last_evt_cyc[s] < f.due - LANE_LAT
              && last_disp_cyc[s] == f.due - LANE_LAT) begin
            rail_now[s] = result[l].rail;
          end
          touched_next.push_back(s);
        end
      end
      // One dispatch a cycle leaves the lanes
      break;
    end

    // The consumer releases credits two a cycle at most
    returned = 0;
    while (credit_due.size() > 0 && credit_due[0] <= cyc && returned < 2) begin
      if ($urandom_range(99) >= consumer_ready) break;
      void'(credit_due.pop_front());
      returned++;
    end
    dlt_credit = 2'(returned);
    outstanding -= returned;
  endtask

  task automatic drive_token();
    token = '0;
    if (token_pending) begin
      token = token_next;
      token_pending = 1'b0;
    end
    // Snapshot after this cycle's token, for the dispatch seen three cycles later
    snap[cyc%HIST] = books;
    snap_own_valid[cyc%HIST] = own_valid;
    snap_owner[cyc%HIST] = owner;
  endtask

  // SCHED COMMAND QUEUE OF THE MODEL
  typedef struct {scmd_t cmd;} mcmd_s;

  mcmd_s       mq          [NUM_FEEDS][$];
  int          expect_done;
  int          expect_rej;
  cmd_status_e last_status;

  // Apply the due command of a token, as the model sees it
  function automatic void model_apply(int feed, seq_t seq, output bit applied, output scmd_t cmd,
                                      output cmd_status_e status);
    applied = 1'b0;
    status = CMD_ST_OK;
    cmd = '0;
    if (mq[feed].size() == 0) return;
    cmd = mq[feed][0].cmd;
    if (!cmd.immediate && cmd.seq > seq) return;
    void'(mq[feed].pop_front());
    applied = 1'b1;
    begin
      int blk;
      blk = int'(cmd.strike) / BLOCK_STRIKES;
      case (cmd.kind)
        SCMD_BANK_SWAP: begin
          books[cmd.book].bank = !books[cmd.book].bank;
          books[cmd.book].gen++;
          books[cmd.book].stamp = seq;
          books[cmd.book].force_stamp = seq;
        end
        SCMD_ADD_STRIKE, SCMD_ADD_BLOCK: begin
          if (own_valid[blk] && owner[blk] != cmd.book) begin
            status = CMD_ST_OWNER;
          end else begin
            own_valid[blk] = 1'b1;
            owner[blk] = cmd.book;
            books[cmd.book].stamp = seq;
            for (int j = 0; j < BLOCK_STRIKES; j++) begin
              int s;
              s = blk * BLOCK_STRIKES + j;
              if ((cmd.kind == SCMD_ADD_BLOCK) ? cmd.mask[j] : (s == int'(cmd.strike))) begin
                m_valid[s]   = 1'b1;
                add_stamp[s] = seq;
              end
            end
          end
        end
        SCMD_REMOVE_STRIKE: m_valid[cmd.strike] = 1'b0;
        SCMD_REMOVE_BLOCK: begin
          own_valid[blk] = 1'b0;
          for (int j = 0; j < BLOCK_STRIKES; j++) m_valid[blk*BLOCK_STRIKES+j] = 1'b0;
        end
        default: ;
      endcase
    end
  endfunction

  // Queue one token for the next cycle and update the model
  task automatic send_token(input int book, input bit book_valid, input bit has_mid,
                            input ln_t ln_s, input book_vec_t stale, input bit clr = 0,
                            input int clr_book = 0, input int feed_override = -1,
                            input bit quick = 1'b0);
    mid_token_t  t;
    int          feed;
    bit          applied;
    scmd_t       cmd;
    cmd_status_e status;
    feed = (feed_override >= 0) ? feed_override : feed_of(book);
    feed_seq[feed]++;
    t = '0;
    t.valid = 1'b1;
    t.feed = feed_t'(feed);
    t.seq = feed_seq[feed];
    t.seq_ok = 1'b1;
    t.book_valid = book_valid;
    t.book = book_t'(book);
    t.has_mid = has_mid;
    t.ln_s = ln_s;
    t.mid_changed = book_valid && has_mid && (!books[book].has_mid || books[book].ln_s != ln_s);
    t.clr_valid = clr;
    t.clr_book = book_t'(clr_book);
    t.stale = stale;

    for (int u = 0; u < NUM_BOOKS; u++) begin
      if (books[u].stale && !stale[u]) begin
        books[u].stamp = t.seq;
        books[u].force_stamp = t.seq;
      end
      books[u].stale = stale[u];
    end
    if (clr) books[clr_book].has_mid = 1'b0;
    if (book_valid) begin
      if (has_mid && (!books[book].has_mid || t.mid_changed)) begin
        books[book].ln_s = ln_s;
        books[book].stamp = t.seq;
        books[book].mid_stamp = t.seq;
      end
      books[book].has_mid = has_mid;
    end
    model_apply(feed, t.seq, applied, cmd, status);
    if (applied) begin
      expect_done++;
      if (status != CMD_ST_OK) expect_rej++;
    end
    token_next = t;
    token_pending = 1'b1;
    step();
    // The done record follows the token by two cycles. A quick token leaves
    // after two cycles, the slot rate, and carries no command.
    step();
    if (quick) begin
      check(!applied, "command applied by a quick token");
      return;
    end
    step();
    if (applied) begin
      check(scmd_done.valid && scmd_done.tag == cmd.tag && scmd_done.status == status, $sformatf(
            "command tag %0d done %0d status %0d, model %0d",
            cmd.tag,
            scmd_done.valid,
            scmd_done.status,
            status
            ));
      check(cnt.valid == (status != CMD_ST_OK), "reject count of a command");
      if (status != CMD_ST_OK) begin
        check(cnt.code == CNT_CMD_REJ && cnt.index == 4'(cmd.book), "reject count fields");
      end
    end else begin
      check(!scmd_done.valid, "command applied when the model holds none due");
    end
  endtask

  function automatic book_vec_t stale_vec();
    book_vec_t v;
    for (int u = 0; u < NUM_BOOKS; u++) v[u] = books[u].stale;
    return v;
  endfunction

  task automatic mid(input int book, input ln_t ln_s);
    send_token(book, 1'b1, 1'b1, ln_s, stale_vec());
  endtask

  task automatic idle(input int n);
    repeat (n) step();
  endtask

  // Push a sched command, checking accept against the model
  task automatic push_cmd(input scmd_kind_e kind, input int book, input int strike,
                          input mask_t mask, input bit immediate, input seq_t seq, input int tag,
                          input bit expect_ok = 1'b1);
    scmd_t c;
    c = '0;
    c.kind = kind;
    c.immediate = immediate;
    c.seq = seq;
    c.feed = feed_of(book);
    c.book = book_t'(book);
    c.strike = strike_t'(strike);
    c.mask = mask;
    c.tag = tag_t'(tag);
    scmd = c;
    scmd_valid = 1'b1;
    #0.1;
    check(scmd_accept == expect_ok, $sformatf(
          "command push accept %0d, expected %0d", scmd_accept, expect_ok));
    if (scmd_accept) mq[c.feed].push_back('{cmd: c});
    step();
    scmd_valid = 1'b0;
  endtask

  // Apply pending commands with empty tokens of the book's feed
  task automatic flush_cmds(input int book);
    while (mq[feed_of(
        book
    )].size() > 0) begin
      send_token(book, 1'b0, 1'b0, '0, stale_vec());
      idle(18);
    end
  endtask

  // Tokens without a mid at one every 2 cycles, the sustained slot rate
  task automatic token_burst(input int book, input int count);
    for (int i = 0; i < count; i++) begin
      mid_token_t  t;
      int          feed;
      bit          applied;
      scmd_t       cmd;
      cmd_status_e status;
      feed = feed_of(book);
      feed_seq[feed]++;
      t = '0;
      t.valid = 1'b1;
      t.feed = feed_t'(feed);
      t.seq = feed_seq[feed];
      t.seq_ok = 1'b1;
      t.stale = stale_vec();
      model_apply(feed, t.seq, applied, cmd, status);
      if (applied) begin
        expect_done++;
        if (status != CMD_ST_OK) expect_rej++;
      end
      token_next = t;
      token_pending = 1'b1;
      step();
      step();
    end
  endtask

  // Host window and parameter write
  task automatic host_write(input int strike, input bit bank, input ln_t lo, input ln_t hi,
                            input bit write_prm, input bit expect_ok);
    int wait_cycles;
    prm_wr = '0;
    prm_wr.valid = 1'b1;
    prm_wr.write_win = 1'b1;
    prm_wr.write_prm = write_prm;
    prm_wr.bank = bank;
    prm_wr.strike = strike_t'(strike);
    prm_wr.win.lo = lo;
    prm_wr.win.hi = hi;
    prm_wr.prm.ln_k = ln_t'(strike);
    wait_cycles = 0;
    do begin
      step();
      wait_cycles++;
    end while (!prm_wr_done && wait_cycles < 100);
    check(
        prm_wr_done && prm_wr_ok == expect_ok, $sformatf(
        "host write of strike %0d bank %0d ok %0d, expected %0d", strike, bank, prm_wr_ok, expect_ok
        ));
    if (prm_wr_ok) begin
      win_lo[bank][strike] = lo;
      win_hi[bank][strike] = hi;
    end
    prm_wr.valid = 1'b0;
    step();
  endtask

  // Wait until the lanes and queues are idle
  task automatic quiesce();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      step();
      quiet = (dispatch.valid || inflight.size() != 0 || credit_due.size() != 0
               || result[0].valid || result[1].valid) ? 0 : quiet + 1;
    end
  endtask

  // FINAL CHECK
  // Every strike of a book that can refresh has been dispatched since its add and
  // its last force, and a strike that is dirty now was computed at the newest ln S.
  task automatic check_final(input string name);
    int bad;
    bad = 0;
    for (int s = 0; s < NUM_STRIKES; s++) begin
      int    blk;
      book_s b;
      rail_e rail;
      blk = s / BLOCK_STRIKES;
      if (lane_alive[s] != m_valid[s]) begin
        bad++;
        if (bad < 8)
          $display(
              "  %s: strike %0d alive %0d in lanes, model %0d", name, s, lane_alive[s], m_valid[s]
          );
      end
      if (u_dut.strike_rail[s] != rail_now[s] || u_dut.strike_valid[s] != lane_alive[s]) begin
        bad++;
        if (bad < 8)
          $display("  %s: strike %0d rail %0d, model %0d", name, s, u_dut.strike_rail[s],
                   rail_now[s]);
      end
      if (!m_valid[s]) continue;
      b = books[owner[blk]];
      if (!b.has_mid || b.stale) continue;
      if (!d_seen[s]) begin
        bad++;
        if (bad < 8) $display("  %s: strike %0d never dispatched", name, s);
        continue;
      end
      if (d_stamp[s] < add_stamp[s] || d_stamp[s] < b.force_stamp || d_bank[s] != b.bank
          || d_gen[s] != b.gen) begin
        bad++;
        if (bad < 8)
          $display("  %s: strike %0d last stamp %0d before its add or force", name, s, d_stamp[s]);
        continue;
      end
      rail = lane_rail(d_ln[s], win_lo[d_bank[s]][s], win_hi[d_bank[s]][s]);
      if (dirty_rule(
              b.ln_s, win_lo[b.bank][s], win_hi[b.bank][s], rail
          ) && !(d_stamp[s] >= b.mid_stamp && d_ln[s] == b.ln_s)) begin
        bad++;
        if (bad < 8)
          $display("  %s: strike %0d dirty but last computed at stamp %0d", name, s, d_stamp[s]);
      end
    end
    check(bad == 0, $sformatf("%s: final state, %0d strikes wrong", name, bad));
    check(cycle_errors == 0, $sformatf("%s: %0d per-cycle errors", name, cycle_errors));
    cycle_errors = 0;
  endtask

  // Strikes dirty for a new ln S of a book, from the model's rails
  function automatic int count_dirty(int book, ln_t ln, output bit dirty[NUM_STRIKES]);
    int n;
    n = 0;
    for (int s = 0; s < NUM_STRIKES; s++) begin
      dirty[s] = 1'b0;
      if (m_valid[s] && own_valid[s/BLOCK_STRIKES] && owner[s/BLOCK_STRIKES] == book_t'(book)) begin
        dirty[s] =
            dirty_rule(ln, win_lo[books[book].bank][s], win_hi[books[book].bank][s], rail_now[s]);
        n += int'(dirty[s]);
      end
    end
    return n;
  endfunction

  // One refresh from idle: exactly the dirty strikes go out, once each
  task automatic exact_refresh(input string name, input int book, input ln_t ln);
    bit   dirty [NUM_STRIKES];
    int   n;
    int   wrong;
    seq_t stamp;
    n = count_dirty(book, ln, dirty);
    stamp = feed_seq[feed_of(book)] + 1;
    mid(book, ln);
    quiesce();
    wrong = 0;
    for (int s = 0; s < NUM_STRIKES; s++) begin
      int got;
      got = strike_disp_of_stamp.exists(stamp) && strike_disp_of_stamp[stamp].exists(strike_t'(s)) ?
          strike_disp_of_stamp[stamp][strike_t'(s)] : 0;
      if (got != int'(dirty[s])) begin
        wrong++;
        if (wrong < 6)
          $display("  %s: strike %0d dispatched %0d times, dirty %0d", name, s, got, dirty[s]);
      end
    end
    check(wrong == 0, $sformatf("%s: %0d dirty strikes, %0d dispatched wrongly", name, n, wrong));
    check_final(name);
  endtask

  // SETUP
  ln_t base_ln;

  // Windows around base_ln, some narrower than the union rounding
  task automatic write_windows(input int first, input int count);
    for (int s = first; s < first + count; s++) begin
      for (int k = 0; k < 2; k++) begin
        ln_t center;
        ln_t half;
        center = base_ln + ln_t'($signed($urandom_range(0, 2 * ONE)) - ONE);
        half   = ln_t'($urandom_range(1, ONE / 4));
        if ($urandom_range(3) == 0) half = ln_t'($urandom_range(1, 64));
        host_write(s, k[0], center - half, center + half, 1'b1, 1'b1);
      end
    end
  endtask


  // REVIEW CASES
  // Each case starts from reset, so the block unions hold only its own windows
  task automatic reset_dut();
    inflight.delete();
    credit_due.delete();
    touched.delete();
    touched_next.delete();
    outstanding = 0;
    token_pending = 1'b0;
    rst_n = 1'b0;
    repeat (4) step();
    for (int u = 0; u < NUM_BOOKS; u++) books[u] = '{default: 0};
    for (int f = 0; f < NUM_FEEDS; f++) mq[f].delete();
    for (int s = 0; s < NUM_STRIKES; s++) begin
      m_valid[s] = 0;
      lane_alive[s] = 0;
      last_evt_cyc[s] = -1;
      last_disp_cyc[s] = -1;
      d_seen[s] = 0;
      rail_now[s] = RAIL_NONE;
      add_stamp[s] = 0;
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      own_valid[b] = 0;
      owner[b] = '0;
    end
    for (int h = 0; h < HIST; h++) begin
      snap[h] = books;
      snap_own_valid[h] = own_valid;
      snap_owner[h] = owner;
    end
    rst_n = 1'b1;
    idle(4);
  endtask

  // ln S of a mid given in ticks
  function automatic ln_t ln_of(real ticks);
    return ln_t'(longint'($ln(2.0 * ticks) * real'(ONE)));
  endfunction

  // Token of an old or duplicate sequence, which the book pipeline dropped
  task automatic dropped_token(input int book, input seq_t seq);
    mid_token_t t;
    t = '0;
    t.valid = 1'b1;
    t.feed = feed_of(book);
    t.seq = seq;
    t.seq_ok = 1'b0;
    t.stale = stale_vec();
    token_next = t;
    token_pending = 1'b1;
    step();
    step();
    step();
    check(!scmd_done.valid, $sformatf("command applied by the dropped token of sequence %0d", seq));
  endtask

  // Dispatches of the given stamp to the strikes of a range
  function automatic int dispatched_with(seq_t stamp, int first, int count);
    int n;
    n = 0;
    for (int s = first; s < first + count; s++) begin
      if (strike_disp_of_stamp.exists(stamp) && strike_disp_of_stamp[stamp].exists(strike_t'(s)))
        n += strike_disp_of_stamp[stamp][strike_t'(s)];
    end
    return n;
  endfunction

  // The mid jumps across every window of a block, away from the rails
  task automatic case_skip_jump(inout int tag);
    mask_t full_mask;
    seq_t  stamp;
    full_mask = '1;
    reset_dut();
    // Windows of 600 ticks whose union is 9,000 to 10,500
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      real lo;
      lo = 9000.0 + 900.0 * j / (BLOCK_STRIKES - 1);
      for (int k = 0; k < 2; k++) host_write(j, k[0], ln_of(lo), ln_of(lo + 600.0), 1'b1, 1'b1);
    end
    push_cmd(SCMD_ADD_BLOCK, 0, 0, full_mask, 1'b1, '0, tag++);
    flush_cmds(0);
    for (int dir = 0; dir < 2; dir++) begin
      int at_rail;
      real from;
      real to;
      from = (dir == 0) ? 8800.0 : 10800.0;
      to   = (dir == 0) ? 10800.0 : 8800.0;
      mid(0, ln_of(from));
      quiesce();
      at_rail = 0;
      for (int j = 0; j < BLOCK_STRIKES; j++) begin
        at_rail += int'(rail_now[j] == ((dir == 0) ? RAIL_LOW : RAIL_HIGH));
      end
      check(at_rail == BLOCK_STRIKES, $sformatf(
            "skip jump %0d: %0d of %0d strikes at the rail", dir, at_rail, BLOCK_STRIKES));
      // The ask side empties, and the book comes back on the far side of the union
      send_token(0, 1'b1, 1'b0, '0, stale_vec());
      quiesce();
      stamp = feed_seq[feed_of(0)] + 1;
      mid(0, ln_of(to));
      quiesce();
      check(dispatched_with(stamp, 0, BLOCK_STRIKES) == BLOCK_STRIKES, $sformatf(
            "skip jump %0d: %0d of %0d strikes refreshed after the jump",
            dir,
            dispatched_with(stamp, 0, BLOCK_STRIKES),
            BLOCK_STRIKES
            ));
      check_final($sformatf("skip jump %0d", dir));
    end
  endtask

  // A result comes back while a younger dispatch of its strike is in flight
  task automatic case_overtaken(inout int tag);
    int iteration;
    reset_dut();
    for (int k = 0; k < 2; k++) host_write(0, k[0], ln_of(9000.0), ln_of(9600.0), 1'b1, 1'b1);
    push_cmd(SCMD_ADD_STRIKE, 0, 0, '0, 1'b1, '0, tag++);
    flush_cmds(0);
    iteration = 0;
    for (int second = 3; second <= 9; second += 2) begin
      for (int third = 3; third <= 17; third++) begin
        // Delta of about 0.3 and no rail, then below, inside and below again
        mid(0, ln_of(9300.0 + iteration));
        quiesce();
        iteration++;
        mid(0, ln_of(8800.0));
        idle(second - 3);
        mid(0, ln_of(9250.0));
        idle(third - 3);
        mid(0, ln_of(8700.0));
        quiesce();
        check(d_ln[0] == ln_of(8700.0), $sformatf(
              "overtaken %0d %0d: strike 0 last computed at ln S %0d", second, third, d_ln[0]));
        check_final($sformatf("overtaken %0d %0d", second, third));
      end
    end
  endtask

  // A gap marks several books stale, one of them through an unsubscribed event
  task automatic case_gap(inout int tag);
    mask_t     full_mask;
    book_vec_t v;
    int        count0;
    int        count1;
    seq_t      clear_stamp;
    full_mask = '1;
    reset_dut();
    write_windows(0, 2 * CHAIN_STRIKES);
    for (int b = 0; b < CHAIN_BLOCKS; b++) begin
      push_cmd(SCMD_ADD_BLOCK, 0, b * BLOCK_STRIKES, full_mask, 1'b1, '0, tag++);
      push_cmd(SCMD_ADD_BLOCK, 1, (CHAIN_BLOCKS + b) * BLOCK_STRIKES, full_mask, 1'b1, '0, tag++);
      flush_cmds(0);
      flush_cmds(1);
    end
    mid(0, base_ln);
    mid(1, base_ln);
    quiesce();
    check_final("gap setup");

    // Both books refresh, and a gap on feed 0 stops them, with a swap in its slot
    mid(0, base_ln + ONE / 3);
    mid(1, base_ln - ONE / 3);
    push_cmd(SCMD_BANK_SWAP, 0, 0, '0, 1'b1, '0, tag++);
    v = stale_vec();
    v[0] = 1'b1;
    v[1] = 1'b1;
    send_token(2 % NUM_BOOKS, 1'b0, 1'b0, '0, v, 0, 0, feed_of(0));
    count0 = disp_of_book[0];
    count1 = disp_of_book[1];
    idle(60);
    check(disp_of_book[0] == count0 && disp_of_book[1] == count1, $sformatf(
          "gap: %0d and %0d dispatches for stale books", disp_of_book[0] - count0,
          disp_of_book[1] - count1));
    check(gen[0] == 1 && active_bank[0], "gap: swap in the gap slot applied");

    // A swap for a stale book is applied and its refresh held
    push_cmd(SCMD_BANK_SWAP, 1, 0, '0, 1'b1, '0, tag++);
    send_token(1, 1'b0, 1'b0, '0, v);
    idle(40);
    check(disp_of_book[0] == count0 && disp_of_book[1] == count1, "gap: swap of a stale book refreshed");
    check(gen[1] == 1 && active_bank[1], "gap: swap of a stale book applied");

    // Clearing book 1 refreshes its whole chain with the new bank, book 0 still held
    v[1] = 1'b0;
    clear_stamp = feed_seq[feed_of(1)] + 1;
    send_token(1, 1'b0, 1'b0, '0, v);
    quiesce();
    check(dispatched_with(clear_stamp, CHAIN_STRIKES, CHAIN_STRIKES) == CHAIN_STRIKES, $sformatf(
          "gap: %0d of %0d strikes of book 1 refreshed at the clear",
          dispatched_with(clear_stamp, CHAIN_STRIKES, CHAIN_STRIKES), CHAIN_STRIKES));
    check(disp_of_book[0] == count0, "gap: book 0 refreshed while stale");
    v[0] = 1'b0;
    send_token(0, 1'b0, 1'b0, '0, v);
    quiesce();
    check_final("gap");
  endtask

  // Tokens of dropped events apply no command and give no stamp
  task automatic case_dropped(inout int tag);
    seq_t named;
    int   count;
    int   done_before;
    gen_t gen_before;
    for (int named_cmd = 0; named_cmd < 2; named_cmd++) begin
      quiesce();
      named = feed_seq[feed_of(0)] - 5;
      push_cmd(SCMD_BANK_SWAP, 0, 0, '0, !named_cmd[0], named_cmd[0] ? named : '0, tag++);
      count = disp_of_book[0];
      done_before = done_seen;
      gen_before = gen[0];
      dropped_token(0, named_cmd[0] ? named + 2 : feed_seq[feed_of(0)] - 1);
      dropped_token(0, feed_seq[feed_of(0)]);
      idle(30);
      check(done_seen == done_before && gen[0] == gen_before && !scmd_empty[feed_of(0)],
            $sformatf("dropped %0d: command applied by a dropped event", named_cmd));
      check(disp_of_book[0] == count, $sformatf("dropped %0d: refresh from a dropped event",
                                                named_cmd));
      // The next in-order token applies it and stamps the refresh
      send_token(0, 1'b0, 1'b0, '0, stale_vec());
      quiesce();
      check(gen[0] == gen_before + 1'b1 && scmd_empty[feed_of(0)], $sformatf(
            "dropped %0d: command applied by the next token", named_cmd));
      check(dispatched_with(feed_seq[feed_of(0)], 0, CHAIN_STRIKES) == CHAIN_STRIKES, $sformatf(
            "dropped %0d: %0d of %0d strikes refreshed with the next token's stamp",
            named_cmd, dispatched_with(feed_seq[feed_of(0)], 0, CHAIN_STRIKES), CHAIN_STRIKES));
      check_final($sformatf("dropped %0d", named_cmd));
    end
  endtask

  // One strike goes out three times within a lane latency, its block is removed
  // and added behind them, and a fourth mid follows
  task automatic case_readd(inout int tag);
    int killed_before;
    reset_dut();
    for (int k = 0; k < 2; k++) host_write(0, k[0], base_ln - ONE, base_ln + ONE, 1'b1, 1'b1);
    push_cmd(SCMD_ADD_BLOCK, 0, 0, 'b1, 1'b1, '0, tag++);
    flush_cmds(0);
    mid(0, base_ln);
    quiesce();
    killed_before = killed_count;
    for (int later = 0; later <= 8; later++) begin
      for (int with_mid = 0; with_mid < 2; with_mid++) begin
        seq_t first;
        ln_t  last_ln;
        first = feed_seq[feed_of(0)] + 1;
        push_cmd(SCMD_REMOVE_BLOCK, 0, 0, '0, 1'b0, first + 3 + seq_t'(later), tag++);
        push_cmd(SCMD_ADD_BLOCK, 0, 0, 'b1, 1'b0, first + 4 + seq_t'(later), tag++);
        mid(0, base_ln + ONE / 5);
        mid(0, base_ln - ONE / 6);
        mid(0, base_ln + ONE / 7);
        for (int i = 0; i < later; i++) send_token(2 % NUM_BOOKS, 1'b0, 1'b0, '0, stale_vec(), 0,
                                                   0, feed_of(0));
        send_token(0, 1'b0, 1'b0, '0, stale_vec());
        last_ln = base_ln - ONE / (8 + later);
        if (with_mid != 0) begin
          mid(0, last_ln);
        end else begin
          send_token(0, 1'b0, 1'b0, '0, stale_vec());
          mid(0, last_ln);
        end
        quiesce();
        check(d_ln[0] == last_ln && d_stamp[0] == feed_seq[feed_of(0)], $sformatf(
              "readd %0d %0d: strike 0 last computed at ln S %0d stamp %0d", later, with_mid,
              d_ln[0], d_stamp[0]));
        check_final($sformatf("readd %0d %0d", later, with_mid));
      end
    end
    check(killed_count > killed_before, "readd: no result was dropped in the lanes");
  endtask

  // LATENCY CASES
  // The scheduler's share of the event-to-delta budget is 6 cycles from the
  // token to the dispatch, as for the first mid of a chain on an idle engine.
  localparam int SCHED_SHARE = 6;
  localparam int NEW_BOOK_OTHERS[4] = '{2, 4, 8, 15};  // refreshing books beside a new one
  localparam int RAIL_BLOCKS = (NUM_BLOCKS >= 16) ? 16 : NUM_BLOCKS;
  localparam int SHARED_BLOCKS = (NUM_BLOCKS >= CHAIN_BLOCKS + 2) ? 2 : 1;  // of the second book

  // Cycles from a token to the first and last dispatch of its stamp
  function automatic int first_wait(int book, seq_t stamp, int start);
    return first_of_stamp.exists(stamp_key(book, stamp)) ?
        first_of_stamp[stamp_key(book, stamp)] - start : -1;
  endfunction

  function automatic int last_wait(int book, seq_t stamp, int start);
    return last_of_stamp.exists(stamp_key(book, stamp)) ?
        last_of_stamp[stamp_key(book, stamp)] - start : -1;
  endfunction

  // Blocks whose strikes sit at both rails ahead of one near the money, so that
  // every block's union holds the mid while only the last block is dirty
  task automatic case_rail_blocks(inout int tag);
    mask_t full_mask;
    int    start;
    int    worst;
    seq_t  stamp;
    full_mask = '1;
    reset_dut();
    for (int s = 0; s < RAIL_BLOCKS * BLOCK_STRIKES; s++) begin
      for (int k = 0; k < 2; k++) begin
        ln_t lo;
        ln_t hi;
        if (s >= (RAIL_BLOCKS - 1) * BLOCK_STRIKES) begin
          lo = base_ln - ONE / 4;
          hi = base_ln + ONE / 4;
        end else if (s % 2 == 0) begin
          lo = base_ln + 2 * ONE + ln_t'(s) * 64;
          hi = lo + ONE / 2;
        end else begin
          hi = base_ln - 2 * ONE - ln_t'(s) * 64;
          lo = hi - ONE / 2;
        end
        host_write(s, k[0], lo, hi, 1'b1, 1'b1);
      end
    end
    for (int b = 0; b < RAIL_BLOCKS; b++) begin
      push_cmd(SCMD_ADD_BLOCK, 0, b * BLOCK_STRIKES, full_mask, 1'b1, '0, tag++);
      flush_cmds(0);
    end
    mid(0, base_ln);
    quiesce();
    check_final("rail blocks setup");

    // Small moves dirty only the last block
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      stamp = feed_seq[feed_of(0)] + 1;
      start = cyc + 1;
      exact_refresh($sformatf("rail blocks move %0d", i), 0,
                    base_ln + ln_t'((i % 2 == 0) ? ONE / 16 : -ONE / 16) + ln_t'(i));
      if (first_wait(0, stamp, start) > worst) worst = first_wait(0, stamp, start);
      check(first_wait(0, stamp, start) >= 0 && first_wait(0, stamp, start) <= SCHED_SHARE,
            $sformatf("rail blocks move %0d: first dispatch %0d cycles after the token", i,
                      first_wait(0, stamp, start)));
    end
    $display("rail blocks: %0d blocks, first dispatch at most %0d cycles after the token",
             RAIL_BLOCKS, worst);

    // Moves across the rails, with the banks swapped in between
    for (int i = 0; i < 6; i++) begin
      ln_t ln;
      ln = base_ln + ln_t'($signed($urandom_range(0, 6 * ONE)) - 3 * ONE);
      exact_refresh($sformatf("rail blocks jump %0d", i), 0, ln);
      if (i == 2) begin
        for (int s = 0; s < BLOCK_STRIKES; s++) begin
          host_write(s, !active_bank[0], win_lo[active_bank[0]][s] - ONE,
                     win_hi[active_bank[0]][s] + ONE, 1'b1, 1'b1);
        end
        push_cmd(SCMD_BANK_SWAP, 0, 0, '0, 1'b1, '0, tag++);
        send_token(0, 1'b0, 1'b0, '0, stale_vec());
        quiesce();
        check_final("rail blocks swap");
      end
    end
    check(bound_checks > 0, "rail bounds were never checked");
  endtask

  // A refresh starts while another book's whole chain is being dispatched
  task automatic case_shared_lanes(inout int tag);
    mask_t full_mask;
    int    worst;
    int    worst_last;
    full_mask = '1;
    reset_dut();
    for (int s = 0; s < CHAIN_STRIKES + SHARED_BLOCKS * BLOCK_STRIKES; s++) begin
      for (int k = 0; k < 2; k++) host_write(s, k[0], base_ln - 2 * ONE, base_ln + 2 * ONE, 1'b1,
                                             1'b1);
    end
    for (int b = 0; b < CHAIN_BLOCKS; b++) begin
      push_cmd(SCMD_ADD_BLOCK, 0, b * BLOCK_STRIKES, full_mask, 1'b1, '0, tag++);
      flush_cmds(0);
    end
    for (int b = 0; b < SHARED_BLOCKS; b++) begin
      push_cmd(SCMD_ADD_BLOCK, 1, (CHAIN_BLOCKS + b) * BLOCK_STRIKES, full_mask, 1'b1, '0, tag++);
      flush_cmds(1);
    end
    mid(0, base_ln);
    mid(1, base_ln);
    quiesce();
    check_final("shared lanes setup");

    worst = 0;
    worst_last = 0;
    for (int spacing = 3; spacing <= CHAIN_STRIKES / 2 + 8; spacing += 3) begin
      seq_t stamp0;
      seq_t stamp1;
      int   start0;
      int   start1;
      stamp0 = feed_seq[feed_of(0)] + 1;
      stamp1 = feed_seq[feed_of(1)] + 1;
      start0 = cyc + 1;
      mid(0, base_ln + ln_t'(spacing) * 16);
      idle(spacing - 3);
      start1 = cyc + 1;
      mid(1, base_ln - ln_t'(spacing) * 16);
      quiesce();
      if (first_wait(1, stamp1, start1) > worst) worst = first_wait(1, stamp1, start1);
      if (last_wait(0, stamp0, start0) > worst_last) worst_last = last_wait(0, stamp0, start0);
      check(first_wait(1, stamp1, start1) >= 0 && first_wait(1, stamp1, start1) <= SCHED_SHARE,
            $sformatf("shared lanes %0d: first dispatch of book 1 %0d cycles after its token",
                      spacing, first_wait(1, stamp1, start1)));
      check(dispatched_with(stamp0, 0, CHAIN_STRIKES) == CHAIN_STRIKES, $sformatf(
            "shared lanes %0d: %0d of %0d strikes of book 0 dispatched", spacing,
            dispatched_with(stamp0, 0, CHAIN_STRIKES), CHAIN_STRIKES));
      check_final($sformatf("shared lanes %0d", spacing));
    end
    $display("shared lanes: first dispatch of the second book at most %0d cycles after its token,",
             worst);
    $display("  last dispatch of a %0d-strike chain at most %0d cycles after its token",
             CHAIN_STRIKES, worst_last);
  endtask

  // One book moves its mid in every slot while the other refreshes its chain.
  // Neither the other book's first dispatch nor its whole chain may starve.
  task automatic case_busy_book(inout int tag);
    seq_t stamp0;
    int   start0;
    int   first0;
    int   last0;
    int   count0;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 30 + 20 * round; i++) begin
        send_token(1, 1'b1, 1'b1, base_ln + ln_t'((i % 2 == 0) ? ONE / 8 : -ONE / 8) + ln_t'(i),
                   stale_vec(), 0, 0, -1, 1'b1);
      end
      stamp0 = feed_seq[feed_of(0)] + 1;
      start0 = cyc + 1;
      send_token(0, 1'b1, 1'b1, base_ln + ln_t'(round + 1) * ONE / 32, stale_vec(), 0, 0, -1,
                 1'b1);
      for (int i = 0; i < 2 * CHAIN_STRIKES; i++) begin
        send_token(1, 1'b1, 1'b1, base_ln + ln_t'((i % 2 == 0) ? -ONE / 8 : ONE / 8) - ln_t'(i),
                   stale_vec(), 0, 0, -1, 1'b1);
      end
      // Book 1 has kept moving for twice the chain's pair count, so book 0's
      // chain must be out by now, taken before the lanes go quiet
      first0 = first_wait(0, stamp0, start0);
      last0  = last_wait(0, stamp0, start0);
      count0 = dispatched_with(stamp0, 0, CHAIN_STRIKES);
      quiesce();
      $display("busy book %0d: other book's first dispatch %0d cycles, last %0d cycles", round,
               first0, last0);
      check(first0 >= 0 && first0 <= SCHED_SHARE, $sformatf(
            "busy book %0d: first dispatch of book 0 after %0d cycles", round, first0));
      check(count0 == CHAIN_STRIKES && last0 <= SCHED_SHARE + 2 * CHAIN_STRIKES, $sformatf(
            "busy book %0d: %0d of %0d strikes of book 0, last after %0d cycles", round, count0,
            CHAIN_STRIKES, last0));
      check_final($sformatf("busy book %0d", round));
    end
  endtask

  // A new book starts while other books refresh whole chains and hold their
  // slots. Every book has slots of its own, so the new book's first block goes
  // out ahead of their turns however many others refresh.
  task automatic case_new_book(inout int tag, input int others);
    mask_t full_mask;
    int    worst;
    int    last;
    full_mask = '1;
    reset_dut();
    last = (others * CHAIN_BLOCKS + 2) * BLOCK_STRIKES;
    for (int s = 0; s < last; s++) begin
      for (int k = 0; k < 2; k++) host_write(s, k[0], base_ln - 2 * ONE, base_ln + 2 * ONE, 1'b1,
                                             1'b1);
    end
    for (int u = 0; u < others; u++) begin
      for (int b = 0; b < CHAIN_BLOCKS; b++) begin
        push_cmd(SCMD_ADD_BLOCK, u, (u * CHAIN_BLOCKS + b) * BLOCK_STRIKES, full_mask, 1'b1, '0,
                 tag++);
        flush_cmds(u);
      end
    end
    for (int b = 0; b < 2; b++) begin
      push_cmd(SCMD_ADD_BLOCK, others, (others * CHAIN_BLOCKS + b) * BLOCK_STRIKES, full_mask,
               1'b1, '0, tag++);
      flush_cmds(others);
    end
    for (int u = 0; u <= others; u++) mid(u, base_ln);
    quiesce();
    check_final($sformatf("new book %0d setup", others));

    worst = 0;
    for (int spacing = 3; spacing <= 30; spacing += 3) begin
      seq_t stamp;
      seq_t chain_stamp[NUM_BOOKS];
      int   start;
      int   wait_cycles;
      for (int u = 0; u < others; u++) begin
        mid(u, base_ln + ln_t'(spacing) * 16 * ((u % 2) ? -1 : 1));
        chain_stamp[u] = feed_seq[feed_of(u)];
      end
      idle(spacing - 3);
      stamp = feed_seq[feed_of(others)] + 1;
      start = cyc + 1;
      mid(others, base_ln + ln_t'(spacing) * 8);
      quiesce();
      wait_cycles = first_wait(others, stamp, start);
      if (wait_cycles > worst) worst = wait_cycles;
      check(wait_cycles >= 0 && wait_cycles <= SCHED_SHARE, $sformatf(
            "new book %0d %0d: first dispatch %0d cycles after its token", others, spacing,
            wait_cycles));
      for (int u = 0; u < others; u++) begin
        check(dispatched_with(chain_stamp[u], u * CHAIN_STRIKES, CHAIN_STRIKES)
              == CHAIN_STRIKES, $sformatf(
              "new book %0d %0d: chain of book %0d not dispatched whole", others, spacing, u));
      end
      check_final($sformatf("new book %0d %0d", others, spacing));
    end
    $display("new book beside %0d chains: first dispatch at most %0d cycles after its token",
             others, worst);
  endtask

  initial begin
    mask_t full_mask;
    int    tag;
    full_mask = '1;
    tag = 0;
    base_ln = 10 * ONE;
    token = '0;
    token_pending = 1'b0;
    scmd_valid = 1'b0;
    scmd = '0;
    prm_wr = '0;
    state_strike = '0;
    dlt_credit = '0;
    result = '0;
    first_disp_cycle = -1;
    timing_on = 1'b0;
    evt_count = 0;
    evt_beats = 0;
    done_seen = 0;
    bound_checks = 0;
    for (int u = 0; u < NUM_BOOKS; u++) books[u] = '{default: 0};
    for (int f = 0; f < NUM_FEEDS; f++) feed_seq[f] = 100;
    for (int s = 0; s < NUM_STRIKES; s++) begin
      m_valid[s] = 0;
      lane_alive[s] = 0;
      last_evt_cyc[s] = -1;
      last_disp_cyc[s] = -1;
      d_seen[s] = 0;
      rail_now[s] = RAIL_NONE;
      add_stamp[s] = 0;
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      own_valid[b] = 0;
      owner[b] = '0;
    end
    void'($urandom(7));

    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    idle(4);

    // WINDOWS AND CHAINS
    // Book 0 owns blocks 0 to CHAIN_BLOCKS-1 and book 1 the next CHAIN_BLOCKS
    write_windows(0, 2 * CHAIN_STRIKES);
    for (int b = 0; b < CHAIN_BLOCKS; b++) begin
      push_cmd(SCMD_ADD_BLOCK, 0, b * BLOCK_STRIKES, full_mask, 1'b1, '0, tag++);
      push_cmd(SCMD_ADD_BLOCK, 1, (CHAIN_BLOCKS + b) * BLOCK_STRIKES, full_mask, 1'b1, '0, tag++);
      flush_cmds(0);
      flush_cmds(1);
    end
    check(evt_count == 2 * CHAIN_STRIKES, $sformatf(
          "%0d strikes in strike events for %0d adds", evt_count, 2 * CHAIN_STRIKES));
    check(evt_beats == 2 * CHAIN_BLOCKS, $sformatf(
          "%0d strike events for %0d block adds", evt_beats, 2 * CHAIN_BLOCKS));
    check(disp_count == 0, "dispatch before any book had a mid");
    quiesce();
    check_final("setup");

    // FIRST MID, WHOLE CHAIN
    timing_on = 1'b1;
    first_disp_cycle = -1;
    begin
      int start;
      start = cyc + 1;
      mid(0, base_ln);
      quiesce();
      $display("chain of %0d strikes: first dispatch %0d cycles after the token, last %0d",
               CHAIN_STRIKES, first_disp_cycle - start, last_disp_cycle - start);
      check(first_disp_cycle - start <= 6, "first dispatch within 6 cycles of the token");
      check(last_disp_cycle - start <= 6 + CHAIN_STRIKES / 2 - 1, $sformatf(
            "chain dispatched within %0d cycles", 6 + CHAIN_STRIKES / 2 - 1));
    end
    timing_on = 1'b0;
    check_final("first mid");

    // SMALL MOVES FROM IDLE
    for (int i = 0; i < 6; i++) begin
      exact_refresh($sformatf("move %0d", i), 0, base_ln + ln_t'($signed($urandom_range(0, ONE)
                    ) - ONE / 2));
    end

    // RESTART DURING A REFRESH
    mid(1, base_ln);
    idle(12);
    mid(1, base_ln + ONE / 3);
    idle(20);
    mid(1, base_ln - ONE / 3);
    quiesce();
    check_final("restart");

    // Mid returns to the old value partway through
    mid(0, base_ln + ONE / 8);
    quiesce();
    mid(0, base_ln + ONE / 2);
    idle(10);
    mid(0, base_ln + ONE / 8);
    quiesce();
    check_final("mid returns");

    // RESULTS OVERTAKEN IN FLIGHT
    // A strike goes out twice before its first result returns, and the next mid
    // comes between the two results.
    for (int gap = 2; gap <= 16; gap += 2) begin
      mid(0, base_ln + 3 * ONE);
      quiesce();
      check_final($sformatf("above every window, gap %0d", gap));
      mid(0, base_ln - 3 * ONE);
      idle(gap);
      mid(0, base_ln);
      idle(LANE_LAT - gap);
      mid(0, base_ln - 3 * ONE);
      quiesce();
      check_final($sformatf("overtaken, gap %0d", gap));
    end

    // ROUND ROBIN
    // Both chains refresh at once, and the books take the lanes pair by pair.
    // A book's next block reaches a slot within 3 cycles of its last one
    // leaving, so the other book runs alone for at most 3 dispatches.
    begin
      int first;
      int run;
      int longest;
      int last0;
      int last1;
      first = disp_seq_book.size();
      // A swap dirties every strike of a chain
      push_cmd(SCMD_BANK_SWAP, 0, 0, '0, 1'b1, '0, tag++);
      push_cmd(SCMD_BANK_SWAP, 1, 0, '0, 1'b1, '0, tag++);
      send_token(0, 1'b0, 1'b0, '0, stale_vec());
      send_token(1, 1'b0, 1'b0, '0, stale_vec(), 0, 0);
      quiesce();
      last0 = -1;
      last1 = -1;
      for (int i = first; i < disp_seq_book.size(); i++) begin
        if (disp_seq_book[i] == 0) last0 = i;
        if (disp_seq_book[i] == 1) last1 = i;
      end
      // Book 1 joins two cycles after book 0, so the turns start at its first pair
      while (first < disp_seq_book.size() && disp_seq_book[first] != 1) first++;
      run = 1;
      longest = 1;
      for (int i = first + 1; i <= ((last0 < last1) ? last0 : last1); i++) begin
        run = (disp_seq_book[i] == disp_seq_book[i-1]) ? run + 1 : 1;
        if (run > longest) longest = run;
      end
      $display("round robin: %0d dispatches in turns, at most %0d of one book in a row",
               ((last0 < last1) ? last0 : last1) - first + 1, longest);
      check(last0 >= 0 && last1 >= first, "both chains refreshed after the swaps");
      check(longest <= 3, $sformatf("round robin: %0d dispatches of one book in a row", longest));
      if (CHAIN_BLOCKS > 1) begin
        check(((last0 < last1) ? last0 : last1) - first >= CHAIN_STRIKES / 2 - 1, $sformatf(
              "round robin seen over %0d dispatches", ((last0 < last1) ? last0 : last1) - first));
      end
      check(active_bank[0] && active_bank[1] && gen[0] == 1 && gen[1] == 1,
            "bank and generation after the swaps");
    end
    check_final("round robin");

    // STALE BOOK
    begin
      int count_before;
      book_vec_t v;
      v = stale_vec();
      v[0] = 1'b1;
      send_token(0, 1'b1, 1'b1, base_ln + ONE / 4, v);
      idle(30);
      count_before = disp_count;
      mid(0, base_ln - ONE / 4);
      quiesce();
      check(disp_count == count_before, "dispatch for a stale book");
      v[0] = 1'b0;
      send_token(2 % NUM_BOOKS, 1'b0, 1'b0, '0, v, 0, 0, feed_of(0));
      quiesce();
      check_final("stale clear");
    end

    // MID LOST AND REGAINED
    begin
      int count_before;
      send_token(0, 1'b1, 1'b0, '0, stale_vec());
      idle(30);
      count_before = disp_count;
      send_token(0, 1'b0, 1'b0, '0, stale_vec(), 1, 1);
      quiesce();
      check(disp_count == count_before, "dispatch for a book without a mid");
      mid(0, base_ln + ONE / 5);
      mid(1, base_ln + ONE / 6);
      quiesce();
      check_final("mid regained");
    end

    // BACKPRESSURE
    // Mids that flip every rail keep both chains dirty while the consumer holds
    // its credits, so the credit limit is reached in both builds.
    consumer_ready = 10;
    mid(0, base_ln - ONE / 2);
    mid(1, base_ln + ONE / 2);
    idle(60);
    mid(0, base_ln);
    consumer_ready = 1;
    for (int i = 0; i < 24; i++) begin
      mid(i % 2, base_ln + ((i / 2) % 2 == 0 ? 3 * ONE : -3 * ONE));
      idle(10);
    end
    consumer_ready = 100;
    while (credit_due.size() > 0 || inflight.size() > 0) step();
    quiesce();
    $display("backpressure: %0d dispatches in flight at most", max_outstanding);
    check(max_outstanding == DLT_FIFO_DEPTH, $sformatf(
          "credit limit reached and kept, %0d in flight at most", max_outstanding));
    check_final("backpressure");

    // COMMANDS
    // A block owned by book 0 refuses book 1, and the refusal is counted
    push_cmd(SCMD_ADD_STRIKE, 1, 1, '0, 1'b1, '0, tag++);
    flush_cmds(1);
    // Named sequences and the order check
    begin
      seq_t next;
      next = feed_seq[feed_of(0)] + 3;
      push_cmd(SCMD_REMOVE_STRIKE, 0, 2, '0, 1'b0, next, tag++);
      push_cmd(SCMD_REMOVE_STRIKE, 0, 3, '0, 1'b0, next - 1, tag++, 1'b0);
      push_cmd(SCMD_ADD_STRIKE, 0, 2, '0, 1'b0, next, tag++);
      mid(0, base_ln + ONE / 7);
      idle(4);
      mid(0, base_ln + ONE / 9);
      idle(4);
      mid(0, base_ln + ONE / 11);  // the remove applies here
      idle(4);
      mid(0, base_ln + ONE / 13);  // and the re-add here
      quiesce();
      check_final("named commands");
    end
    // Strike added in the slot of a mid change
    push_cmd(SCMD_REMOVE_BLOCK, 0, 0, '0, 1'b1, '0, tag++);
    flush_cmds(0);
    quiesce();
    push_cmd(SCMD_ADD_BLOCK, 0, 0, 'b1011, 1'b1, '0, tag++);
    mid(0, base_ln + ONE / 3);
    quiesce();
    check_final("add with a mid");
    // FIFO full refuses
    for (int i = 0; i < SCMD_FIFO_DEPTH; i++) begin
      push_cmd(SCMD_REMOVE_STRIKE, 3 % NUM_BOOKS, NUM_STRIKES - 1, '0, 1'b1, '0, tag++);
    end
    push_cmd(SCMD_REMOVE_STRIKE, 3 % NUM_BOOKS, NUM_STRIKES - 1, '0, 1'b1, '0, tag++, 1'b0);
    check(!scmd_empty[feed_of(3%NUM_BOOKS)], "command FIFO reports not empty");
    flush_cmds(3 % NUM_BOOKS);
    check(scmd_empty == '1, "command FIFOs empty");
    check(expect_done > 0, "commands were applied");

    // COMMAND DRAIN AT THE SLOT RATE
    // Block commands named at consecutive sequences are applied one per token
    // with no deferral, so the FIFO is empty after as many tokens as commands.
    begin
      seq_t next;
      int   done_before;
      int   beats_before;
      push_cmd(SCMD_REMOVE_BLOCK, 0, 0, '0, 1'b1, '0, tag++);
      flush_cmds(0);
      quiesce();
      for (int round = 0; round < 2; round++) begin
        next = feed_seq[feed_of(0)] + 1;
        for (int i = 0; i < SCMD_FIFO_DEPTH; i++) begin
          push_cmd((i % 2 == 0) ? SCMD_ADD_BLOCK : SCMD_REMOVE_BLOCK, 0, 0, full_mask, 1'b0,
                   next + seq_t'(i), tag++);
        end
        done_before  = done_seen;
        beats_before = evt_beats;
        token_burst(0, SCMD_FIFO_DEPTH);
        idle(4);
        check(done_seen - done_before == SCMD_FIFO_DEPTH, $sformatf(
              "%0d commands done for %0d tokens", done_seen - done_before, SCMD_FIFO_DEPTH));
        check(evt_beats - beats_before == SCMD_FIFO_DEPTH, $sformatf(
              "%0d strike events for %0d block commands", evt_beats - beats_before, SCMD_FIFO_DEPTH
              ));
        check(scmd_empty[feed_of(0)], "command FIFO empty after the burst");
      end
      push_cmd(SCMD_ADD_BLOCK, 0, 0, full_mask, 1'b1, '0, tag++);
      mid(0, base_ln + ONE / 17);
      quiesce();
      check_final("command drain");
    end

    // REMOVE AND ADD WITHOUT A MID CHANGE
    // The re-added strike goes out with the stamp of the token that added it
    begin
      seq_t next;
      next = feed_seq[feed_of(0)] + 1;
      push_cmd(SCMD_REMOVE_STRIKE, 0, 1, '0, 1'b0, next, tag++);
      push_cmd(SCMD_ADD_STRIKE, 0, 1, '0, 1'b0, next + 1, tag++);
      send_token(0, 1'b1, 1'b1, books[0].ln_s, stale_vec());
      send_token(0, 1'b1, 1'b1, books[0].ln_s, stale_vec());
      quiesce();
      check(d_seen[1] && d_stamp[1] == next + 1, $sformatf(
            "re-added strike 1 stamp %0d, expected %0d", d_stamp[1], next + 1));
      check_final("remove and add");
    end

    // HOST WRITES
    // The active bank of a strike in a chain is refused, the shadow bank taken
    host_write(1, active_bank[0], base_ln, base_ln + 10, 1'b1, 1'b0);
    host_write(1, !active_bank[0], win_lo[!active_bank[0]][1], win_hi[!active_bank[0]][1], 1'b1,
               1'b1);
    state_strike = strike_t'(1);
    step();
    step();
    check(state[0] && state[1] && state[7:4] == 4'd0 && state[8] == active_bank[0], $sformatf(
          "strike state %h", state));

    // RANDOM TRAFFIC
    for (int round = 0; round < 6; round++) begin
      consumer_ready = (round % 2 == 0) ? 100 : 40;
      for (int i = 0; i < 60; i++) begin
        int        book;
        int        choice;
        book_vec_t v;
        book = $urandom_range(1);
        choice = $urandom_range(99);
        v = stale_vec();
        if (choice < 70) begin
          mid(book, base_ln + ln_t'($signed($urandom_range(0, ONE)) - ONE / 2));
        end else if (choice < 78) begin
          v[book] = !v[book];
          send_token(book, 1'b1, 1'b1, books[book].ln_s, v);
        end else if (choice < 84) begin
          send_token(book, 1'b1, 1'b0, '0, v);
        end else if (choice < 90) begin
          push_cmd(SCMD_BANK_SWAP, book, 0, '0, 1'b1, '0, tag++);
          mid(book, base_ln + ln_t'($signed($urandom_range(0, ONE)) - ONE / 2));
        end else begin
          idle($urandom_range(1, 30));
        end
        idle($urandom_range(0, 6));
      end
      // Leave every book able to refresh, then check
      // Each stale clear rides on a token of the book's own feed
      for (int u = 0; u < 2; u++) begin
        book_vec_t v;
        v = stale_vec();
        v[u] = 1'b0;
        send_token(u, 1'b1, 1'b1, base_ln + ln_t'((2 * u - 1) * (ONE / 10)), v);
      end
      while (credit_due.size() > 0 || inflight.size() > 0) step();
      quiesce();
      check_final($sformatf("random round %0d", round));
    end

    // REVIEW CASES
    consumer_ready = 100;
    case_skip_jump(tag);
    case_overtaken(tag);
    case_gap(tag);
    case_dropped(tag);
    case_readd(tag);
    case_rail_blocks(tag);
    case_shared_lanes(tag);
    case_busy_book(tag);
    foreach (NEW_BOOK_OTHERS[i]) begin
      if (NUM_BOOKS > NEW_BOOK_OTHERS[i] && NUM_BLOCKS >= NEW_BOOK_OTHERS[i] * CHAIN_BLOCKS + 2)
        case_new_book(tag, NEW_BOOK_OTHERS[i]);
    end

    $display("%0d dispatches, %0d strike events, %0d commands applied (%0d refused)", disp_count,
             evt_count, expect_done, expect_rej);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "qlb_sched unit test failed");
    $finish;
  end

endmodule
