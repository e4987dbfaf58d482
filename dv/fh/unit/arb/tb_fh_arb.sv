module tb_fh_arb;
  import qlb_fh_pkg::*;

  localparam int DESC_LIMIT = LINE_WORDS / 4 * 3 / 4;  // held descriptors the guard allows
  localparam int SLACK = 8;  // pipeline cycles allowed around a model event
  localparam int HISTORY = 4;

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT
  logic                         flush;
  logic                         new_session;
  logic        [ NUM_LINES-1:0] head_valid;
  head_t       [ NUM_LINES-1:0] head;
  logic        [ NUM_LINES-1:0] head_pop;
  logic        [ NUM_LINES-1:0] head_take;
  logic                         take_valid;
  take_t                        take;
  logic                         take_ready;
  logic        [ NUM_LINES-1:0] dup;
  logic                         based;
  seq_t                         next_seq;
  logic                         moved;
  logic                         stuck;
  logic                         both_ahead;
  seq_t                         gap_end;
  logic                         lose;
  logic                         lost;
  lost_t                        lost_range;
  logic                         recover_en;
  timer_t                       arb_wait;
  timer_t                       req_timeout;
  retry_t                       req_retries;
  count_t                       req_max;
  high_water_t                  high_water;
  held_t       [ LINE_B:LINE_A] held_words;
  held_t       [ LINE_B:LINE_A] held_desc;
  logic                         req_tvalid;
  logic                         req_tready;
  logic        [REQ_DATA_W-1:0] req_tdata;
  logic                         gap_open;
  logic                         gap_confirmed;
  logic                         count_request;
  logic                         count_retry;
  logic                         count_recovered;

  qlb_fh_arb u_arb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_new_session(new_session),
      .i_head_valid (head_valid),
      .i_head       (head),
      .o_head_pop   (head_pop),
      .o_head_take  (head_take),
      .o_take_valid (take_valid),
      .o_take       (take),
      .i_take_ready (take_ready),
      .o_dup        (dup),
      .o_based      (based),
      .o_next       (next_seq),
      .o_moved      (moved),
      .o_stuck      (stuck),
      .o_both_ahead (both_ahead),
      .o_gap_end    (gap_end),
      .i_lose       (lose),
      .o_lost       (lost),
      .o_lost_range (lost_range)
  );

  qlb_fh_recover u_recover (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_recover_en     (recover_en),
      .i_arb_wait       (arb_wait),
      .i_req_timeout    (req_timeout),
      .i_req_retries    (req_retries),
      .i_req_max        (req_max),
      .i_high_water     (high_water),
      .i_held_words     (held_words),
      .i_held_desc      (held_desc),
      .i_based          (based),
      .i_next           (next_seq),
      .i_moved          (moved),
      .i_stuck          (stuck),
      .i_both_ahead     (both_ahead),
      .i_gap_end        (gap_end),
      .o_lose           (lose),
      .i_lost           (lost),
      .o_req_tvalid     (req_tvalid),
      .i_req_tready     (req_tready),
      .o_req_tdata      (req_tdata),
      .o_gap_open       (gap_open),
      .o_gap_confirmed  (gap_confirmed),
      .o_count_request  (count_request),
      .o_count_retry    (count_retry),
      .o_count_recovered(count_recovered)
  );

  // CASE FILE
  typedef struct {
    int   arrival;
    seq_t seq;
    int   count;
    int   len;
  } packet_t;

  typedef struct {
    int    cycle;
    string name;
    longint value;
  } setting_t;

  typedef struct {
    string mode;
    int    delay;
    int    count;
  } answer_t;

  typedef struct {
    seq_t first;
    seq_t count;
  } range_t;

  packet_t feed[NUM_LINES][$];
  packet_t originals[$];  // the feed's own packets, for answers that resend them
  setting_t settings[$];
  answer_t plan[int];
  typedef struct {
    int cycle;
    bit new_session;  // a SESSION_HI write rather than CTRL.RESYNC
  } flush_t;

  flush_t flushes[$];
  range_t listed_requests[$];
  range_t listed_losses[$];
  longint expect_total[string];
  seq_t final_next;
  int end_cycle = 0;
  bit exact = 1'b1;
  int replay_msgs = 8;

  int errors = 0;
  int cycle;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("- ERROR cycle %0d: %s", cycle, text);
  endfunction

  task automatic load(string path);
    int fd, line_no, count, len, arrival, index, delay;
    string line, name, mode;
    longint value;
    seq_t seq, first;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2) continue;
      case (line[0])
        "K": begin
          if ($sscanf(line, "K %s %d", name, value) != 2) $fatal(1, "bad line %s", line);
          settings.push_back('{0, name, value});
        end
        "C": begin
          if ($sscanf(line, "C %d %s %d", arrival, name, value) != 3)
            $fatal(1, "bad line %s", line);
          settings.push_back('{arrival, name, value});
        end
        "P": begin
          if ($sscanf(
                  line, "P %d %d %d %d %d", line_no, arrival, seq, count, len
              ) != 5 || line_no < 0 || line_no >= NUM_LINES)
            $fatal(1, "bad line %s", line);
          feed[line_no].push_back('{arrival, seq, count, len});
        end
        "O": begin
          if ($sscanf(line, "O %d %d %d", seq, count, len) != 3) $fatal(1, "bad line %s", line);
          originals.push_back('{0, seq, count, len});
        end
        "S": begin
          if ($sscanf(line, "S %d %s %d %d", index, mode, delay, count) != 4)
            $fatal(1, "bad line %s", line);
          plan[index] = '{mode, delay, count};
        end
        "H": begin
          if ($sscanf(line, "H %d %d", arrival, index) != 2) $fatal(1, "bad line %s", line);
          flushes.push_back('{arrival, index != 0});
        end
        "Q": begin
          if ($sscanf(line, "Q %d %d", first, seq) != 2) $fatal(1, "bad line %s", line);
          listed_requests.push_back('{first, seq});
        end
        "L": begin
          if ($sscanf(line, "L %d %d", first, seq) != 2) $fatal(1, "bad line %s", line);
          listed_losses.push_back('{first, seq});
        end
        "X": begin
          if ($sscanf(line, "X %s %d", name, value) != 2) $fatal(1, "bad line %s", line);
          expect_total[name] = value;
        end
        "F": if ($sscanf(line, "F %d", final_next) != 1) $fatal(1, "bad line %s", line);
        "E": if ($sscanf(line, "E %d", end_cycle) != 1) $fatal(1, "bad line %s", line);
        default: $fatal(1, "bad line %s", line);
      endcase
    end
    $fclose(fd);
    if (end_cycle == 0) $fatal(1, "case file %s has no end", path);
    settings.sort() with (item.cycle);
  endtask

  // HOST SETTINGS
  int take_ready_pct = 100;
  int req_ready_pct = 100;
  int drain_pct = 100;

  function automatic void apply(setting_t s);
    case (s.name)
      "arb_wait": arb_wait <= timer_t'(s.value);
      "req_timeout": req_timeout <= timer_t'(s.value);
      "req_retries": req_retries <= retry_t'(s.value);
      "req_max": req_max <= count_t'(s.value == 0 ? 1 : s.value);
      "high_water": high_water <= high_water_t'(s.value);
      "recover": recover_en <= 1'(s.value);
      "take_ready": take_ready_pct = int'(s.value);
      "req_ready": req_ready_pct = int'(s.value);
      "drain": drain_pct = int'(s.value);
      "exact": exact = s.value != 0;
      "replay_msgs": replay_msgs = int'(s.value);
      default: $fatal(1, "unknown setting %s", s.name);
    endcase
  endfunction

  // LINE MODELS
  typedef struct {
    head_t head;
    int    words;
  } stored_t;

  stored_t stored            [NUM_LINES] [$];
  int      next_arrival      [NUM_LINES];
  waddr_t  write_ptr         [NUM_LINES];
  int      replay_free = 0;
  int      requests_seen = 0;

  function automatic void store(int line, packet_t p);
    stored_t s;
    int words = (p.len + 7) / 8;
    int ring = line == int'(LINE_R) ? REPLAY_WORDS : LINE_WORDS;
    s.head.seq = p.seq;
    s.head.seq_end = p.seq + seq_t'(p.count);
    s.head.count = count_t'(p.count);
    s.head.addr = write_ptr[line];
    s.head.len = pkt_len_t'(p.len);
    s.words = words;
    write_ptr[line] = waddr_t'((int'(write_ptr[line]) + words) % ring);
    stored[line].push_back(s);
  endfunction

  // Replay server: each answer is a run of packets on R, serialized with the ones before.
  function automatic void answer(seq_t first, int count);
    answer_t a;
    int copies, msgs, start;
    a = plan.exists(requests_seen) ? plan[requests_seen] : '{"full", 40, 0};
    requests_seen++;
    if (a.mode == "none") return;
    msgs   = a.mode == "part" ? (a.count < count ? a.count : count) : count;
    copies = a.mode == "twice" ? 2 : 1;
    start  = cycle + a.delay;
    if (start < replay_free) start = replay_free;
    if (a.mode == "orig") begin
      foreach (originals[i]) begin
        packet_t p = originals[i];
        if (p.seq >= first + seq_t'(count) || p.seq + seq_t'(p.count) <= first) continue;
        start += (p.len + 7) / 8;
        p.arrival = start;
        feed[LINE_R].push_back(p);
      end
      replay_free = start;
      return;
    end
    repeat (copies) begin
      for (int offset = 0; offset < msgs; offset += replay_msgs) begin
        packet_t p;
        int n = msgs - offset < replay_msgs ? msgs - offset : replay_msgs;
        p.seq   = first + seq_t'(offset);
        p.count = n;
        p.len   = HDR_BYTES + 20 * n > MAX_PKT_BYTES ? MAX_PKT_BYTES : HDR_BYTES + 20 * n;
        start += (p.len + 7) / 8;
        p.arrival = start;
        feed[LINE_R].push_back(p);
      end
    end
    replay_free = start;
  endfunction

  // READER QUEUE
  int queue_fill;

  // REFERENCE MODEL
  typedef struct {
    logic skip;
    line_e line;
    waddr_t addr;
    pkt_len_t len;
    count_t first;
    count_t count;
    seq_t seq;
  } take_exp_t;

  typedef struct {
    seq_t  first;
    seq_t  count;
    int    earliest;
    int    latest;
    string reason;
  } want_t;

  typedef struct {
    logic [NUM_LINES-1:0]  valid;
    head_t [NUM_LINES-1:0] head;
  } heads_t;

  bit model_based = 1'b0;
  seq_t model_next = '0;
  bit old_based = 1'b0;
  seq_t old_next = '0;
  bit keep_floor = 1'b0;  // no SESSION_HI write since the old N was set
  range_t resync_early[$];  // a baseline loss reported before its baseline pop
  range_t resync_due[$];
  take_exp_t takes_due[$];
  range_t covered[$];
  int last_move = 0;
  int last_flush = -100;
  int last_loss = -100;
  int dup_model[NUM_LINES];
  int dup_seen[NUM_LINES];
  int lost_msgs = 0, gaps_lost = 0, guard_losses = 0, resync_losses = 0;
  int retries_model = 0, recovered_model = 0;
  int lose_takes;  // takes made while a loss is requested
  int pulses_request, pulses_retry, pulses_recovered, request_beats;
  int listed_index = 0, listed_loss_index = 0;
  heads_t history               [HISTORY];

  // Gap state of the model
  bit     gap = 1'b0;
  bit     confirmed = 1'b0;
  bit     both_seen = 1'b0;
  int     wait_start = 0;
  int     timer_start = 0;
  int     retries_left = 0;
  seq_t   gap_limit = '0;
  seq_t   request_end = '0;
  int     gap_closed_at = -100;
  want_t  want_requests         [      $];
  want_t  want_losses           [      $];
  bit     confirmed_seen = 1'b0;

  function automatic seq_t min_seq(seq_t a, seq_t b);
    return a < b ? a : b;
  endfunction

  function automatic bit can_take(heads_t h, int line, seq_t n);
    return h.valid[line] && h.head[line].seq <= n && n < h.head[line].seq_end;
  endfunction

  function automatic bit any_take(heads_t h, seq_t n);
    return can_take(h, int'(LINE_A), n) || can_take(h, int'(LINE_B), n) ||
        can_take(h, int'(LINE_R), n);
  endfunction

  function automatic bit is_ahead(heads_t h, int line, seq_t n);
    return h.valid[line] && h.head[line].seq > n;
  endfunction

  function automatic seq_t request_count(seq_t n, seq_t limit);
    seq_t gap_size = limit - n;
    return gap_size < seq_t'(req_max) ? gap_size : seq_t'(req_max);
  endfunction

  function automatic void close_gap(bit recovered);
    if (gap && confirmed && recovered) recovered_model++;
    gap = 1'b0;
    confirmed = 1'b0;
    gap_closed_at = cycle;
    want_requests.delete();
    want_losses.delete();
  endfunction

  function automatic void want_request(string reason, int earliest, int latest);
    seq_t count = request_count(model_next, gap_limit);
    want_requests.push_back('{model_next, count, earliest, latest, reason});
    request_end = model_next + count;
    timer_start = cycle;
  endfunction

  function automatic void want_loss(string reason, int earliest, int latest);
    if (want_losses.size() == 0)
      want_losses.push_back('{model_next, gap_limit - model_next, earliest, latest, reason});
  endfunction

  function automatic void add_covered(seq_t first, seq_t count);
    if (count != 0) covered.push_back('{first, count});
  endfunction

  // Loss reported by the arbiter
  function automatic void model_loss(lost_t range);
    bit found = 1'b0;
    last_loss = cycle;
    if (!model_based) begin
      resync_early.push_back('{range.first, range.count});
      return;
    end
    if (resync_due.size() != 0) begin
      if (range.first == resync_due[0].first && range.count == resync_due[0].count) begin
        void'(resync_due.pop_front());
        resync_losses++;
        lost_msgs += int'(range.count);
        gaps_lost++;
        add_covered(range.first, range.count);
        check_listed_loss(range);
        return;
      end
    end
    if (range.first != model_next)
      fail($sformatf("loss from %0d while N is %0d", range.first, model_next));
    for (int i = 0; i < HISTORY; i++) begin
      for (int line = int'(LINE_A); line <= int'(LINE_B); line++) begin
        if (is_ahead(
                history[i], line, model_next
            ) && history[i].head[line].seq - model_next == range.count)
          found = 1'b1;
      end
    end
    if (!found) fail($sformatf("loss count %0d is not G - N for any head ahead", range.count));
    if (any_take(history[1], model_next) && any_take(history[2], model_next))
      fail("loss made while a head could be taken");
    if (!gap && cycle - gap_closed_at > SLACK) fail("loss with no gap open");
    if (exact) begin
      if (want_losses.size() == 0)
        fail($sformatf("loss [%0d, +%0d) not due", range.first, range.count));
      else if (want_losses[0].first != range.first || want_losses[0].count != range.count
               || cycle < want_losses[0].earliest)
        fail($sformatf(
             "loss [%0d, +%0d) at %0d, expected [%0d, +%0d) from %0d (%s)",
             range.first,
             range.count,
             cycle,
             want_losses[0].first,
             want_losses[0].count,
             want_losses[0].earliest,
             want_losses[0].reason
             ));
      else if (want_losses[0].reason == "guard") guard_losses++;
      if (want_losses.size() != 0)
        $display(
            "- loss [%0d, +%0d) at %0d (%s)", range.first, range.count, cycle, want_losses[0].reason
        );
    end
    check_listed_loss(range);
    lost_msgs += int'(range.count);
    gaps_lost++;
    add_covered(range.first, range.count);
    model_next = range.first + range.count;
    last_move  = cycle;
    takes_due.push_back('{1'b1, LINE_A, '0, '0, '0, '0, '0});
    close_gap(1'b0);
  endfunction

  function automatic void check_listed_loss(lost_t range);
    if (listed_losses.size() == 0) return;
    if (listed_loss_index >= listed_losses.size()) fail("loss beyond the listed ones");
    else if (listed_losses[listed_loss_index].first != range.first
             || listed_losses[listed_loss_index].count != range.count)
      fail($sformatf(
           "loss [%0d, +%0d), listed [%0d, +%0d)",
           range.first,
           range.count,
           listed_losses[listed_loss_index].first,
           listed_losses[listed_loss_index].count
           ));
    listed_loss_index++;
  endfunction

  function automatic void set_baseline(seq_t head_seq);
    seq_t baseline = head_seq;
    if (old_based && keep_floor && old_next > baseline) baseline = old_next;
    model_based = 1'b1;
    model_next  = baseline;
    last_move   = cycle;
    if (old_based && baseline > old_next) begin
      range_t r = '{old_next, baseline - old_next};
      if (resync_early.size() != 0) begin
        if (resync_early[0].first != r.first || resync_early[0].count != r.count)
          fail($sformatf(
               "resync loss [%0d, +%0d), expected [%0d, +%0d)",
               resync_early[0].first,
               resync_early[0].count,
               r.first,
               r.count
               ));
        resync_early.delete();
        resync_losses++;
        lost_msgs += int'(r.count);
        gaps_lost++;
        add_covered(r.first, r.count);
        check_listed_loss('{r.first, r.count});
      end else resync_due.push_back(r);
    end else if (resync_early.size() != 0) begin
      fail("loss reported at a baseline that needs none");
      resync_early.delete();
    end
    old_based  = 1'b0;
    keep_floor = 1'b0;
  endfunction

  // Pops judged against N and the heads the arbiter saw
  function automatic void model_pops(heads_t now);
    int   takes = 0;
    seq_t next_after;
    if (head_pop == '0 && head_take == '0) return;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (head_take[line] && !head_pop[line]) fail($sformatf("take without pop on line %0d", line));
      if (head_pop[line] && !now.valid[line])
        fail($sformatf("pop of an empty head on line %0d", line));
      if (head_take[line] && head_pop[line]) takes++;
    end
    if (takes > 1) fail("more than one take in a decision");

    if (!model_based && (head_pop[LINE_A] && now.valid[LINE_A] || head_pop[LINE_B] && now.valid[LINE_B])) begin
      if (now.valid[LINE_A] && history[1].valid[LINE_A]) set_baseline(now.head[LINE_A].seq);
      else if (now.valid[LINE_B]) set_baseline(now.head[LINE_B].seq);
      else set_baseline(now.head[LINE_A].seq);
    end

    next_after = model_next;
    for (int line = 0; line < NUM_LINES; line++) begin
      head_t h = now.head[line];
      if (!head_pop[line] || !now.valid[line]) continue;
      if (!model_based) begin
        if (head_take[line]) fail($sformatf("take on line %0d before the baseline", line));
        else dup_model[line]++;
        continue;
      end
      if (head_take[line]) begin
        if (!can_take(now, line, model_next))
          fail($sformatf(
               "line %0d taken [%0d, %0d) while N is %0d", line, h.seq, h.seq_end, model_next));
        else begin
          for (int other = 0; other < line; other++)
          if (can_take(now, other, model_next) && can_take(history[1], other, model_next))
            fail($sformatf("line %0d taken before line %0d", line, other));
          takes_due.push_back('{1'b0, line_e'(line), h.addr, h.len, count_t'(model_next - h.seq),
                              h.count, h.seq});
          add_covered(model_next, h.seq_end - model_next);
          next_after = h.seq_end;
        end
      end else if (h.seq_end > model_next)
        fail($sformatf(
             "line %0d popped [%0d, %0d) as a duplicate while N is %0d",
             line,
             h.seq,
             h.seq_end,
             model_next
             ));
      else dup_model[line]++;
    end
    if (next_after != model_next) begin
      model_next = next_after;
      last_move  = cycle;
    end
  endfunction

  // A skip entry carries every skip waiting in front of the next packet, so
  // it stands for that many skips of the model
  function automatic void model_take_entry();
    take_exp_t e;
    if (takes_due.size() == 0) begin
      fail("reader queue entry with no decision behind it");
      return;
    end
    e = takes_due.pop_front();
    if (e.skip) begin
      if (!take.skip) fail("packet entry where a skip is due");
      else begin
        int waiting = 1;
        while (waiting < takes_due.size() + 1 && takes_due[waiting-1].skip) waiting++;
        if (take.count == '0 || int'(take.count) > waiting)
          fail($sformatf("skip entry of %0d skips, %0d skips due", take.count, waiting));
        else for (int k = 1; k < int'(take.count); k++) void'(takes_due.pop_front());
      end
    end else if (take.skip || take.line != e.line || take.addr != e.addr || take.len != e.len
                 || take.first != e.first || take.count != e.count)
      fail($sformatf(
           "entry skip %b line %0d addr %0d len %0d first %0d count %0d, expected line %0d addr %0d len %0d first %0d count %0d",
           take.skip,
           take.line,
           take.addr,
           take.len,
           take.first,
           take.count,
           e.line,
           e.addr,
           e.len,
           e.first,
           e.count
           ));
  endfunction

  function automatic void model_request(seq_t first, seq_t count);
    if (count == 0 || count > seq_t'(req_max))
      fail($sformatf("request of %0d messages with REQ_MAX %0d", count, req_max));
    if (listed_requests.size() != 0) begin
      if (listed_index >= listed_requests.size()) fail("request beyond the listed ones");
      else if (listed_requests[listed_index].first != first
               || listed_requests[listed_index].count != count)
        fail($sformatf(
             "request [%0d, +%0d), listed [%0d, +%0d)",
             first,
             count,
             listed_requests[listed_index].first,
             listed_requests[listed_index].count
             ));
      listed_index++;
    end
    if (!gap && cycle - gap_closed_at > SLACK)
      fail($sformatf("request [%0d, +%0d) with no gap open", first, count));
    if (!exact) return;
    if (want_requests.size() == 0) fail($sformatf("request [%0d, +%0d) not due", first, count));
    else begin
      want_t w = want_requests.pop_front();
      $display("- request [%0d, +%0d) at %0d (%s)", first, count, cycle, w.reason);
      if (w.first != first || w.count != count || cycle < w.earliest)
        fail($sformatf(
             "request [%0d, +%0d) at %0d, expected [%0d, +%0d) from %0d (%s)",
             first,
             count,
             cycle,
             w.first,
             w.count,
             w.earliest,
             w.reason
             ));
    end
  endfunction

  // Gap rules, stepped once a cycle
  function automatic void model_gap(heads_t now, seq_t next_before, bit moved_now);
    bit   ahead_a = is_ahead(now, int'(LINE_A), next_before);
    bit   ahead_b = is_ahead(now, int'(LINE_B), next_before);
    bit   take_now = any_take(now, next_before);
    bit   stuck_now = model_based && !take_now && (ahead_a || ahead_b);
    seq_t limit = '1;
    if (ahead_a) limit = min_seq(limit, now.head[LINE_A].seq);
    if (ahead_b) limit = min_seq(limit, now.head[LINE_B].seq);

    if (!model_based) return;
    if (!gap && stuck_now && moved_now == 1'b0) begin
      gap = 1'b1;
      confirmed = 1'b0;
      both_seen = ahead_a && ahead_b;
      wait_start = cycle;
      gap_limit = limit;
      confirmed_seen = 1'b0;
    end else if (gap) begin
      if (stuck_now) gap_limit = limit;
      if (model_next >= gap_limit) begin
        close_gap(1'b1);
        return;
      end
      if (ahead_a && ahead_b && !take_now) both_seen = 1'b1;
      // A head that waits on a full reader queue is not a gap, so the wait starts again.
      if (take_now && !confirmed) wait_start = cycle;
      if (moved_now) begin
        if (!confirmed) wait_start = cycle;
        else begin
          timer_start  = cycle;
          retries_left = int'(req_retries);
          // A loss that met a take waits for the next decision that takes nothing
          if (want_losses.size() != 0) begin
            want_losses[0].first  = model_next;
            want_losses[0].count  = gap_limit - model_next;
            want_losses[0].latest = cycle + SLACK + 4;
          end
          if (recover_en && model_next >= request_end)
            want_request("next part", cycle - 2, cycle + SLACK + 4);
        end
      end
    end
    if (!gap) return;

    if (!confirmed && (both_seen || cycle - wait_start >= int'(arb_wait))) begin
      confirmed = 1'b1;
      timer_start = cycle;
      retries_left = int'(req_retries);
      if (recover_en) want_request("confirmation", cycle - SLACK, cycle + 16 + 4);
      else want_loss("confirmation", cycle - SLACK, cycle + 16 + SLACK);
    end else if (confirmed && recover_en && want_losses.size() == 0
                 && cycle - timer_start >= int'(req_timeout)) begin
      if (retries_left > 0) begin
        retries_left--;
        retries_model++;
        want_request("retry", cycle - SLACK, cycle + SLACK + 4);
      end else want_loss("timeout", cycle - SLACK, cycle + SLACK + 4);
    end

    if (held_words[LINE_A] > held_t'(high_water) || held_words[LINE_B] > held_t'(high_water)
        || held_desc[LINE_A] > held_t'(DESC_LIMIT) || held_desc[LINE_B] > held_t'(DESC_LIMIT)) begin
      if (want_losses.size() == 0 || want_losses[0].reason != "guard") begin
        want_losses.delete();
        want_loss("guard", cycle - 2, cycle + SLACK + 4);
      end
    end
  endfunction

  function automatic void model_flush(bit session_write);
    if (model_based) begin
      old_based  = 1'b1;
      old_next   = model_next;
      keep_floor = !session_write;
    end else keep_floor = keep_floor && !session_write;
    // A SESSION_HI write starts a new sequence space, so the ranges so far are checked and cleared
    if (session_write) begin
      check_tiling();
      covered.delete();
    end
    // A resync with no baseline skips no event sequence number
    if (model_based) takes_due.push_back('{1'b1, LINE_A, '0, '0, '0, '0, '0});
    model_based = 1'b0;
    resync_due.delete();
    resync_early.delete();
    gap = 1'b0;
    confirmed = 1'b0;
    gap_closed_at = cycle;
    want_requests.delete();
    want_losses.delete();
    last_flush = cycle;
  endfunction

  // TIMING WATCHES
  int waiting = 0;
  int confirm_rise = -1;
  bit last_confirmed = 1'b0;
  int progress_from = 0;

  function automatic void watch_decisions(heads_t now);
    bit work = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (!now.valid[line] || !history[1].valid[line]) continue;
      if (now.head[line] != history[1].head[line]) continue;
      if (!model_based) work |= line == int'(LINE_R) || take_ready && !take_valid;
      else if (now.head[line].seq_end <= model_next) work = 1'b1;
      else if (can_take(now, line, model_next) && take_ready && !take_valid) work = 1'b1;
    end
    if (cycle - last_flush < 6 || cycle - last_loss < 4) work = 1'b0;
    // Setting the baseline is a decision of its own that pops nothing.
    if (head_pop != '0 || !work) waiting = 0;
    else begin
      waiting++;
      if (waiting == (model_based ? 3 : 5))
        fail($sformatf("work waited %0d cycles without a decision", waiting));
    end
  endfunction

  function automatic void watch_recovery();
    if (gap_confirmed && !last_confirmed) begin
      confirm_rise = cycle;
      if (exact) begin
        if (!gap) fail("gap confirmed while the model has none");
        else if (!both_seen && cycle - wait_start < int'(arb_wait) - SLACK)
          fail($sformatf(
               "gap confirmed %0d cycles after it opened or last had a head to take",
               cycle - wait_start
               ));
      end
    end
    last_confirmed = gap_confirmed;
    if (confirm_rise >= 0 && recover_en && gap_confirmed) begin
      if (req_tvalid) confirm_rise = -1;
      else if (cycle - confirm_rise > 4) begin
        fail("no request within 4 cycles of confirmation");
        confirm_rise = -1;
      end
    end
    if (!gap_confirmed) confirm_rise = -1;

    // N can move just before the design confirms, which restarts its wait
    if (gap && !confirmed_seen && !gap_confirmed && model_next < gap_limit
        && cycle - wait_start > int'(arb_wait) + 16 + SLACK
        && cycle - last_move > int'(arb_wait) + 16 + SLACK) begin
      fail($sformatf("gap open since %0d not confirmed within ARB_WAIT + 16", wait_start));
      confirmed_seen = 1'b1;
    end
    if (gap_confirmed) confirmed_seen = 1'b1;

    if (!gap || !gap_confirmed) progress_from = cycle;
    else if (last_move > progress_from) progress_from = last_move;
    if (gap && gap_confirmed && req_ready_pct == 100
        && cycle - progress_from > (int'(req_retries) + 1) * int'(req_timeout) + 16 + SLACK) begin
      fail("gap open without progress beyond (REQ_RETRIES + 1) x REQ_TIMEOUT + 16");
      progress_from = cycle;
    end

    if (exact) begin
      if (want_requests.size() != 0 && cycle > want_requests[0].latest) begin
        if (!req_tready || req_tvalid && !req_tready) want_requests[0].latest++;
        else begin
          fail($sformatf(
               "request [%0d, +%0d) (%s) not sent",
               want_requests[0].first,
               want_requests[0].count,
               want_requests[0].reason
               ));
          void'(want_requests.pop_front());
        end
      end
      if (want_losses.size() != 0 && cycle > want_losses[0].latest) begin
        fail($sformatf(
             "loss [%0d, +%0d) (%s) not made",
             want_losses[0].first,
             want_losses[0].count,
             want_losses[0].reason
             ));
        void'(want_losses.pop_front());
      end
    end
  endfunction

  // HANDSHAKE ASSERTIONS
  a_take_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && !take_ready |=> take_valid && $stable(
      take
  ))
  else fail("reader queue entry changed before it was accepted");

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_tvalid && !req_tready |=> req_tvalid && $stable(
      req_tdata
  ))
  else fail("request beat changed before it moved");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~head_valid) == '0)
  else fail("pop of an empty head");

  a_lost_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lost |=> !lost)
  else fail("o_lost held for two cycles");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        head_pop,
        head_take,
        take_valid,
        dup,
        based,
        lost,
        req_tvalid,
        gap_confirmed,
        count_request,
        count_retry,
        count_recovered
      }
  ))
  else fail("control output unknown");

  function automatic bit baseline_near();
    foreach (history[i]) if (history[i].valid[LINE_A] || history[i].valid[LINE_B]) return 1'b1;
    return 1'b0;
  endfunction

  // TRACE
  int trace_from = -1, trace_to = -1;
  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end
  always @(posedge clk)
    if (cycle >= trace_from && cycle <= trace_to)
      $display(
          "- %0d valid %b pop %b take %b entry %b%b lost %b next %0d based %b N %0d gap %b%b req %b%b fill %0d held %0d %0d %0d %0d",
          cycle,
          head_valid,
          head_pop,
          head_take,
          take_valid,
          take_ready,
          lost,
          next_seq,
          based,
          model_next,
          gap_open,
          gap_confirmed,
          req_tvalid,
          req_tready,
          queue_fill,
          held_words[0],
          held_words[1],
          held_desc[0],
          held_desc[1]
      );

  // CYCLE
  int   next_setting;
  int   next_flush;
  int   stable_since;
  seq_t last_model_next;
  bit   last_model_based;
  bit   settle_reported;

  always @(posedge clk) begin
    heads_t now;
    seq_t   next_before;
    bit     moved_now;
    cycle <= cycle + 1;
    if (rst_n) begin
      now.valid = head_valid;
      now.head  = head;
      for (int i = HISTORY - 1; i > 0; i--) history[i] = history[i-1];
      history[0] = now;

      // Loss, then the decision of this cycle
      if (lost) model_loss(lost_range);
      next_before = model_next;

      if (model_next != last_model_next || model_based != last_model_based || lost)
        stable_since = cycle;
      last_model_next  = model_next;
      last_model_based = model_based;
      if (cycle - stable_since > 4 && cycle - last_flush > 4 && resync_due.size() == 0
          && resync_early.size() == 0 && (model_based || !baseline_near())) begin
        // One report for each stretch of mismatch
        if (based !== model_based || model_based && next_seq !== model_next) begin
          if (!settle_reported)
            fail($sformatf(
                 "o_based %b o_next %0d, model %b N %0d", based, next_seq, model_based, model_next
                 ));
          settle_reported = 1'b1;
        end else settle_reported = 1'b0;
      end

      watch_decisions(now);
      if (lose && (head_take & head_pop) != '0) lose_takes++;
      model_pops(now);
      moved_now = model_next != next_before || lost;

      if (take_valid && take_ready) begin
        model_take_entry();
        queue_fill++;
      end
      if (queue_fill > 0 && $urandom_range(99) < drain_pct) queue_fill--;

      for (int line = 0; line < NUM_LINES; line++) dup_seen[line] += int'(dup[line] === 1'b1);
      pulses_request += int'(count_request === 1'b1);
      pulses_retry += int'(count_retry === 1'b1);
      pulses_recovered += int'(count_recovered === 1'b1);

      if (req_tvalid && req_tready) begin
        request_beats++;
        model_request(req_tdata[SEQ_W-1:0], seq_t'(req_tdata[REQ_DATA_W-1:SEQ_W]));
        answer(req_tdata[SEQ_W-1:0], int'(req_tdata[REQ_DATA_W-1:SEQ_W]));
      end

      model_gap(now, next_before, moved_now);
      watch_recovery();
      if (flush) model_flush(new_session);

      // Line models: pops, flush, arrivals
      for (int line = 0; line < NUM_LINES; line++) begin
        if (head_pop[line] && stored[line].size() != 0) void'(stored[line].pop_front());
        if (flush) begin
          stored[line].delete();
          while (next_arrival[line] < feed[line].size()
                 && feed[line][next_arrival[line]].arrival <= cycle)
          next_arrival[line]++;
        end
        while (next_arrival[line] < feed[line].size()
               && feed[line][next_arrival[line]].arrival <= cycle + 1) begin
          store(line, feed[line][next_arrival[line]]);
          next_arrival[line]++;
        end
      end
    end

    // Drive the next cycle
    while (next_setting < settings.size() && settings[next_setting].cycle <= cycle + 1) begin
      apply(settings[next_setting]);
      next_setting++;
    end
    flush <= 1'b0;
    new_session <= 1'b0;
    while (next_flush < flushes.size() && flushes[next_flush].cycle <= cycle + 1) begin
      if (flushes[next_flush].cycle == cycle + 1) begin
        flush <= 1'b1;
        new_session <= flushes[next_flush].new_session;
      end
      next_flush++;
    end
    for (int line = 0; line < NUM_LINES; line++) begin
      head_valid[line] <= stored[line].size() != 0;
      head[line] <= stored[line].size() != 0 ? stored[line][0].head
                    : head_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    for (int line = int'(LINE_A); line <= int'(LINE_B); line++) begin
      automatic int words = 0;
      foreach (stored[line][i]) words += stored[line][i].words;
      held_words[line] <= held_t'(words);
      held_desc[line]  <= held_t'(stored[line].size());
    end
    take_ready <= queue_fill < TAKE_DEPTH && $urandom_range(99) < take_ready_pct;
    req_tready <= $urandom_range(99) < req_ready_pct;
  end

  // MAIN
  initial begin
    string path;
    cycle = 0;
    queue_fill = 0;
    lose_takes = 0;
    pulses_request = 0;
    pulses_retry = 0;
    pulses_recovered = 0;
    request_beats = 0;
    next_setting = 0;
    next_flush = 0;
    stable_since = 0;
    last_model_next = '0;
    last_model_based = 1'b0;
    settle_reported = 1'b0;
    if (!$value$plusargs("case=%s", path)) $fatal(1, "no +case");
    load(path);
    for (int line = 0; line < NUM_LINES; line++) begin
      next_arrival[line] = 0;
      write_ptr[line] = waddr_t'($urandom);
      dup_model[line] = 0;
      dup_seen[line] = 0;
    end
    foreach (history[i]) history[i] = '{default: '0};
    flush = 1'b0;
    new_session = 1'b0;
    head_valid = '0;
    head = '0;
    held_words = '0;
    held_desc = '0;
    take_ready = 1'b0;
    req_tready = 1'b0;
    recover_en = 1'b1;
    arb_wait = timer_t'(32'h1000);
    req_timeout = timer_t'(32'h10000);
    req_retries = 3;
    req_max = 256;
    high_water = high_water_t'(HIGH_WATER_RESET);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle >= end_cycle);
    report();
    $finish;
  end

  // Delivered and lost ranges tile the sequence space once
  function automatic void check_tiling();
    seq_t boundary;
    covered.sort() with (item.first);
    foreach (covered[i])
    if (i > 0 && covered[i].first < covered[i-1].first + covered[i-1].count)
      fail($sformatf("sequence %0d delivered or lost twice", covered[i].first));
    boundary = covered.size() != 0 ? covered[0].first : '0;
    foreach (covered[i]) begin
      if (covered[i].first != boundary)
        fail($sformatf("sequences [%0d, %0d) neither delivered nor lost", boundary, covered[i].first
             ));
      boundary = covered[i].first + covered[i].count;
    end
  endfunction

  function automatic void check_total(string name, int seen);
    if (expect_total.exists(name) && expect_total[name] != longint'(seen))
      fail($sformatf("%s %0d, expected %0d", name, seen, expect_total[name]));
  endfunction

  function automatic void report();
    for (int line = 0; line < NUM_LINES; line++) begin
      if (stored[line].size() != 0 || next_arrival[line] != feed[line].size())
        fail($sformatf("line %0d still holds %0d descriptors", line, stored[line].size()));
      if (dup_seen[line] != dup_model[line])
        fail($sformatf(
             "DUP on line %0d: %0d pulses, model %0d", line, dup_seen[line], dup_model[line]));
    end
    if (takes_due.size() != 0)
      fail($sformatf("%0d decided entries never reached the reader queue", takes_due.size()));
    if (!model_based || model_next != final_next)
      fail($sformatf("final N %0d, expected %0d", model_next, final_next));
    if (based !== 1'b1 || next_seq !== final_next) fail($sformatf("final o_next %0d", next_seq));
    if (listed_requests.size() != 0 && listed_index != listed_requests.size())
      fail($sformatf("%0d requests, %0d listed", listed_index, listed_requests.size()));
    if (listed_losses.size() != 0 && listed_loss_index != listed_losses.size())
      fail($sformatf("%0d losses, %0d listed", listed_loss_index, listed_losses.size()));
    if (resync_due.size() != 0) fail("resync loss never reported");
    if (pulses_request != request_beats)
      fail($sformatf("%0d request pulses for %0d request beats", pulses_request, request_beats));
    if (exact && pulses_retry != retries_model)
      fail($sformatf("%0d retry pulses, model %0d", pulses_retry, retries_model));
    if (exact && pulses_recovered != recovered_model)
      fail($sformatf("%0d recovered pulses, model %0d", pulses_recovered, recovered_model));
    check_total("lost_msgs", lost_msgs);
    check_total("retries", pulses_retry);
    check_total("recovered", pulses_recovered);
    check_total("requests", request_beats);
    check_total("guard", guard_losses);
    check_total("resync_losses", resync_losses);
    check_total("gaps_lost", gaps_lost);
    if (expect_total.exists("lose_takes_min") && lose_takes < int'(expect_total["lose_takes_min"]))
      fail($sformatf(
           "%0d takes met a loss request, expected at least %0d",
           lose_takes,
           expect_total["lose_takes_min"]
           ));

    check_tiling();
    $display(
        "RESULT %s errors %0d cycles %0d requests %0d retries %0d lost %0d gaps %0d met %0d dup %0d/%0d/%0d",
        errors == 0 ? "pass" : "fail", errors, cycle, request_beats, pulses_retry, lost_msgs,
        gaps_lost, lose_takes, dup_model[0], dup_model[1], dup_model[2]);
  endfunction

endmodule
