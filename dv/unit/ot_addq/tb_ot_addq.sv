// Unit test of qlb_ot_addq against a cycle model of the queue.
`timescale 1ns / 1ps
module tb_ot_addq;
  import qlb_pkg::*;
  import qlb_ot_pkg::*;

`ifdef QLB_SMALL
  localparam string SIZE = "small";
`elsif QLB_REDUCED
  localparam string SIZE = "reduced";
`else
  localparam string SIZE = "full";
`endif
  localparam int NUM_PATTERNS = 2 ** STEP_ADDS;

  // DUT
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  step_vec_t                    push = '0;
  ot_rb_entry_t [STEP_ADDS-1:0] entry;
  epoch_t       [NUM_BOOKS-1:0] epoch;
  logic         [ADD_QUEUE_W:0] count;
  logic                         busy;
  rb_add_t                      rb_add;

  always #1 clk = !clk;

  qlb_ot_addq u_addq (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_push  (push),
      .i_entry (entry),
      .i_epoch (epoch),
      .o_count (count),
      .o_busy  (busy),
      .o_rb_add(rb_add)
  );

  // MODEL
  // Every queued entry carries its push serial, cycle and lane for the messages,
  // and the epoch of its book in the pop and head cycles.
  typedef struct {
    ot_rb_entry_t entry;
    int           tag;
    longint       cycle;
    int           lane;
    epoch_t       pop_epoch;
    epoch_t       head_epoch;
  } item_t;

  longint cycle = 0;
  int next_tag = 0;

  bit known = 1'b0;  // the model holds from the first reset edge
  item_t queue_m[$];  // entries behind the head
  bit busy_m;
  item_t head_m;
  bit zero_m;  // o_rb_add all zero after a reset
  bit due_m;  // an entry reaches the output this cycle
  bit valid_m;
  item_t out_m;

  function automatic void model_edge();
    if (!rst_n) begin
      queue_m.delete();
      known   = 1'b1;
      busy_m  = 1'b0;
      zero_m  = 1'b1;
      due_m   = 1'b0;
      valid_m = 1'b0;
      return;
    end
    if (!known) return;

    // Output stage, compared with the head-cycle epoch
    zero_m = 1'b0;
    due_m = busy_m;
    out_m = head_m;
    out_m.head_epoch = epoch[head_m.entry.book];
    valid_m = busy_m && head_m.entry.epoch == epoch[head_m.entry.book];

    // Pop before push, so an entry pushed into an empty queue waits a cycle
    busy_m = queue_m.size() != 0;
    if (busy_m) begin
      head_m = queue_m.pop_front();
      head_m.pop_epoch = epoch[head_m.entry.book];
    end

    for (int lane = 0; lane < STEP_ADDS; lane++) begin
      if (push[lane]) begin
        queue_m.push_back('{entry[lane], next_tag, cycle, lane, '0, '0});
        next_tag++;
      end
    end
  endfunction

  // CHECKS
  int passed = 0;
  int failed = 0;
  int n_kept = 0;
  int n_dropped = 0;
  int n_late = 0;  // pop-cycle and head-cycle compares disagree
  int n_after = 0;  // head-cycle and output-cycle compares disagree
  int n_direct = 0;
  bit direct_due[longint];  // hand-computed valid by output cycle

  function automatic string entry_text(ot_rb_entry_t e);
    return $sformatf(
        "book %0d epoch %0d side %0d beyond %0d price %0h qty %0h",
        e.book,
        e.epoch,
        e.side,
        e.beyond,
        e.price,
        e.qty
    );
  endfunction

  function automatic string add_text(rb_add_t a);
    return $sformatf(
        "valid %0d book %0d side %0d beyond %0d price %0h qty %0h",
        a.valid,
        a.book,
        a.side,
        a.beyond,
        a.price,
        a.qty
    );
  endfunction

  function automatic string item_text(item_t it);
    string what;
    what = $sformatf("entry #%0d pushed in cycle %0d on lane %0d", it.tag, it.cycle, it.lane);
    return {what, " (", entry_text(it.entry), $sformatf("), head-cycle epoch %0d", it.head_epoch)};
  endfunction

  function automatic void fail(string what);
    failed++;
    $display("FAIL %s cycle %0d: %s", SIZE, cycle, what);
    $display("%s: %0d passed, %0d failed", SIZE, passed, failed);
    $fatal(1, "qlb_ot_addq unit test failed");
  endfunction

  function automatic void check_outputs();
    logic  [ADD_QUEUE_W:0] count_m;
    string                 what;
    if (!known) return;
    count_m = (ADD_QUEUE_W + 1)'(queue_m.size());

    if (count !== count_m) begin
      fail($sformatf("o_count expected %0d, seen %0d", count_m, count));
    end
    passed++;

    if (busy !== busy_m) begin
      fail($sformatf("o_busy expected %0d, seen %0d", busy_m, busy));
    end
    passed++;

    if (zero_m) begin
      if (rb_add !== '0) fail($sformatf("o_rb_add after reset not zero: %s", add_text(rb_add)));
    end else if (rb_add.valid !== valid_m) begin
      what = $sformatf("o_rb_add.valid expected %0d, seen %0d, ", valid_m, rb_add.valid);
      if (due_m) fail({what, "for ", item_text(out_m), ", seen ", add_text(rb_add)});
      else fail({what, "with no entry popped: ", add_text(rb_add)});
    end else if (valid_m && (rb_add.book !== out_m.entry.book || rb_add.side !== out_m.entry.side
                             || rb_add.beyond !== out_m.entry.beyond
                             || rb_add.price !== out_m.entry.price
                             || rb_add.qty !== out_m.entry.qty)) begin
      fail($sformatf("o_rb_add expected %s, seen %s", item_text(out_m), add_text(rb_add)));
    end
    passed++;

    // Hand-computed outcomes of the directed epoch cases
    if (direct_due.exists(cycle)) begin
      if (rb_add.valid !== direct_due[cycle]) begin
        what = $sformatf("expected %0d, seen %0d", direct_due[cycle], rb_add.valid);
        fail({"directed epoch case: o_rb_add.valid ", what});
      end
      direct_due.delete(cycle);
      n_direct++;
      passed++;
    end

    if (due_m) begin
      bit pop_match;
      bit head_match;
      bit after_match;
      pop_match   = out_m.entry.epoch == out_m.pop_epoch;
      head_match  = out_m.entry.epoch == out_m.head_epoch;
      after_match = out_m.entry.epoch == epoch[out_m.entry.book];
      if (valid_m) n_kept++;
      else n_dropped++;
      if (pop_match != head_match) n_late++;
      if (after_match != head_match) n_after++;
    end
  endfunction

  // STIMULUS COVERAGE
  bit pattern_seen[NUM_PATTERNS];
  int n_full = 0;  // cycles with o_count plus pushes at the depth
  int n_peak = 0;  // cycles with o_count at its highest reachable value
  int n_all_lanes = 0;
  int n_empty_push = 0;  // pushes into an empty queue with nothing past it
  int n_drained = 0;
  int n_reset_busy = 0;  // reset edges with entries queued and one at the head
  bit drained = 1'b0;

  function automatic void note_cycle();
    int pushes;
    if (!known) return;
    pushes = $countones(push);
    if (queue_m.size() + pushes > ADD_QUEUE_DEPTH) begin
      $fatal(1, "stimulus error in cycle %0d: %0d pushes over the room", cycle, pushes);
    end
    if (!rst_n) begin
      if (queue_m.size() != 0 && busy_m) n_reset_busy++;
      return;
    end
    pattern_seen[push] = 1'b1;
    if (queue_m.size() + pushes == ADD_QUEUE_DEPTH) n_full++;
    if (queue_m.size() == ADD_QUEUE_DEPTH - 1) n_peak++;
    if (pushes == STEP_ADDS) n_all_lanes++;
    if (queue_m.size() == 0 && !busy_m && !due_m) begin
      if (pushes != 0) n_empty_push++;
      if (!drained) n_drained++;
      drained = 1'b1;
    end else begin
      drained = 1'b0;
    end
  endfunction

  // Inputs change at the falling edge and are sampled with the outputs just
  // before the rising edge. The checker is its own process, because a timed
  // task is copied by Verilator into every place that calls it.
  initial begin
    forever begin
      #0.5;
      check_outputs();
      note_cycle();
      @(posedge clk);
      model_edge();
      cycle++;
      @(negedge clk);
    end
  end

  task automatic tick();
    @(negedge clk);
  endtask

  // EPOCHS
  // Every book's epoch is its base or one above, so entries match and miss
  // about evenly when it flickers, and an advance retires a book's entries.
  epoch_t base_epoch[NUM_BOOKS];

  function automatic epoch_t other_epoch(int book);
    return (epoch[book] == base_epoch[book]) ? base_epoch[book] + 1'b1 : base_epoch[book];
  endfunction

  function automatic void move_epochs(int flicker_pct, int advance_permille);
    for (int book = 0; book < NUM_BOOKS; book++) begin
      if ($urandom_range(999) < advance_permille) begin
        base_epoch[book] = base_epoch[book] + 1'b1;
        epoch[book] = base_epoch[book];
      end else if ($urandom_range(99) < flicker_pct) begin
        epoch[book] = other_epoch(book);
      end
    end
  endfunction

  // ENTRIES
  // An epoch one bit away from a match finds a compare that misses a bit
  function automatic epoch_t one_bit();
    return epoch_t'(1) << $urandom_range(EPOCH_W - 1);
  endfunction

  function automatic ot_rb_entry_t random_entry();
    ot_rb_entry_t e;
    int           pick;
    e.book   = book_t'($urandom_range(NUM_BOOKS - 1));
    e.side   = side_e'($urandom_range(1));
    e.beyond = 1'($urandom_range(1));
    e.price  = $urandom;
    e.qty    = $urandom;
    pick     = $urandom_range(99);
    if (pick < 75) e.epoch = epoch[e.book];
    else if (pick < 85) e.epoch = other_epoch(e.book);
    else if (pick < 95) e.epoch = epoch[e.book] ^ one_bit();
    else e.epoch = epoch_t'($urandom);
    return e;
  endfunction

  // Lanes without a push bit carry random entries too
  task automatic drive(step_vec_t pattern);
    push = pattern;
    for (int lane = 0; lane < STEP_ADDS; lane++) entry[lane] = random_entry();
  endtask

  function automatic int room();
    return known ? ADD_QUEUE_DEPTH - queue_m.size() : 0;
  endfunction

  function automatic step_vec_t fit(step_vec_t pattern, int limit);
    while ($countones(pattern) > limit) pattern[$urandom_range(STEP_ADDS-1)] = 1'b0;
    return pattern;
  endfunction

  function automatic step_vec_t pick_lanes(int lanes);
    step_vec_t pattern = '0;
    while ($countones(pattern) < lanes) pattern[$urandom_range(STEP_ADDS-1)] = 1'b1;
    return pattern;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) begin
      drive('0);
      tick();
    end
  endtask

  task automatic drain();
    while (queue_m.size() != 0 || busy_m || due_m) idle(1);
  endtask

  // Random pushes at load_pct percent of the cycles, with epoch movement
  task automatic traffic(int cycles, int load_pct, int flicker_pct, int advance_permille);
    repeat (cycles) begin
      move_epochs(flicker_pct, advance_permille);
      if ($urandom_range(99) < load_pct) drive(fit(step_vec_t'($urandom), room()));
      else drive('0);
      tick();
    end
  endtask

  // Pushes continue on the reset cycles and must be lost
  task automatic reset_for(int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      drive(fit(step_vec_t'($urandom), room()));
      tick();
    end
    rst_n = 1'b1;
  endtask

  // SEQUENCES
  // Every push pattern, ascending and then shuffled, each waiting for room
  task automatic all_patterns();
    int order[$];
    for (int pattern = 0; pattern < NUM_PATTERNS; pattern++) order.push_back(pattern);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) order.shuffle();
      foreach (order[i]) begin
        step_vec_t pattern;
        int        lanes;
        pattern = step_vec_t'(order[i]);
        lanes   = $countones(pattern);
        while (lanes > room()) begin
          move_epochs(5, 2);
          idle(1);
        end
        move_epochs(5, 2);
        drive(pattern);
        tick();
        if ($urandom_range(3) == 0) idle($urandom_range(1, 3));
      end
    end
  endtask

  // Fill to the depth and keep every free place taken
  task automatic hold_full(int cycles);
    repeat (cycles) begin
      int lanes;
      move_epochs(10, 2);
      lanes = (room() < STEP_ADDS) ? room() : STEP_ADDS;
      if ($urandom_range(9) == 0) lanes = $urandom_range(lanes);
      drive(pick_lanes(lanes));
      tick();
    end
  endtask

  // Bursts that end with the queue and output empty, then a push into it
  task automatic empty_rounds(int rounds);
    repeat (rounds) begin
      int kind;
      traffic($urandom_range(1, 20), 60, 10, 5);
      drain();
      idle($urandom_range(0, 3));
      kind = $urandom_range(3);
      case (kind)
        0: drive('1);
        1: drive(pick_lanes(1));
        default: drive(fit(step_vec_t'($urandom), room()));
      endcase
      tick();
      if ($urandom_range(1) == 0) drain();
    end
  endtask

  // One entry into an empty queue, with its book's epoch matching only in the
  // head cycle (keep) or everywhere but the head cycle (drop). Other books'
  // epochs move at random.
  task automatic head_case(int lane, int book, bit keep);
    epoch_t hit;
    epoch_t miss;
    drain();
    hit  = epoch_t'($urandom);
    miss = hit ^ one_bit();

    for (int step = 0; step < 4; step++) begin
      move_epochs(50, 50);
      epoch[book] = ((step == 2) == keep) ? hit : miss;
      drive('0);
      if (step == 0) begin
        push = '0;
        push[lane] = 1'b1;
        entry[lane].book = book_t'(book);
        entry[lane].epoch = hit;
        direct_due[cycle+3] = keep;
      end
      tick();
    end
    base_epoch[book] = epoch[book];
  endtask

  // Eight entries into an empty queue, with their books' epochs drawn afresh in
  // every cycle, so each entry's outcome follows its own head cycle.
  task automatic head_burst();
    ot_rb_entry_t pushed[STEP_ADDS];
    epoch_t       hit   [NUM_BOOKS];
    epoch_t       miss  [NUM_BOOKS];
    drain();
    for (int book = 0; book < NUM_BOOKS; book++) begin
      hit[book]  = epoch_t'($urandom);
      miss[book] = hit[book] + 1'b1;
    end

    for (int step = 0; step < STEP_ADDS + 3; step++) begin
      for (int book = 0; book < NUM_BOOKS; book++) begin
        epoch[book] = $urandom_range(1) ? hit[book] : miss[book];
      end
      drive('0);
      if (step == 0) begin
        push = '1;
        for (int lane = 0; lane < STEP_ADDS; lane++) begin
          entry[lane].epoch = hit[entry[lane].book];
          pushed[lane] = entry[lane];
        end
      end
      // Lane step-2 is at the head in this cycle
      if (step >= 2 && step < STEP_ADDS + 2) begin
        direct_due[cycle+1] = epoch[pushed[step-2].book] == pushed[step-2].epoch;
      end
      tick();
    end
    for (int book = 0; book < NUM_BOOKS; book++) base_epoch[book] = epoch[book];
  endtask

  // MAIN
  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int book = 0; book < NUM_BOOKS; book++) begin
      base_epoch[book] = epoch_t'($urandom);
      epoch[book] = base_epoch[book];
    end
    drive('0);

    // Outputs are random until the first reset edge
    rst_n = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;
    idle(3);

    all_patterns();
    drain();
    hold_full(3000);
    reset_for(2);
    empty_rounds(300);

    for (int lane = 0; lane < STEP_ADDS; lane++) begin
      for (int book = 0; book < NUM_BOOKS; book++) begin
        head_case(lane, book, 1'b1);
        head_case(lane, book, 1'b0);
      end
    end
    repeat (50) head_burst();

    // Random traffic with a reset in the middle of each round
    for (int round = 0; round < 40; round++) begin
      int load;
      int flicker;
      int advance;
      load    = (round % 4 == 0) ? 100 : $urandom_range(20, 90);
      flicker = (round % 3 == 0) ? 0 : $urandom_range(2, 30);
      advance = $urandom_range(0, 10);
      traffic($urandom_range(100, 600), load, flicker, advance);
      while (!(queue_m.size() != 0 && busy_m)) traffic(1, 100, flicker, advance);
      reset_for($urandom_range(1, 3));
      traffic($urandom_range(100, 600), load, flicker, advance);
      if (round % 8 == 0) begin
        hold_full(200);
        reset_for(1);
      end
    end
    drain();
    idle(4);

    // Every stimulus goal must have been met
    for (int pattern = 0; pattern < NUM_PATTERNS; pattern++) begin
      if (!pattern_seen[pattern]) fail($sformatf("push pattern %b never driven", pattern));
    end
    if (n_full == 0 || n_peak == 0 || n_all_lanes == 0 || n_empty_push == 0 || n_drained == 0
        || n_reset_busy == 0 || n_kept == 0 || n_dropped == 0 || n_late == 0 || n_after == 0) begin
      fail("a stimulus goal was never met");
    end
    if (direct_due.size() != 0 || n_direct == 0) fail("directed epoch cases not all checked");

    $display(
        "%s: %0d cycles, %0d pushed, %0d kept, %0d dropped, %0d at the depth, %0d all-lane pushes",
        SIZE, cycle, next_tag, n_kept, n_dropped, n_full, n_all_lanes);
    $display(
        "%s: %0d pushes into an empty queue, %0d drains, %0d resets under traffic, %0d directed epoch outcomes",
        SIZE, n_empty_push, n_drained, n_reset_busy, n_direct);
    $display("%s: head-cycle epoch differs from the pop cycle %0d times, from the output cycle %0d",
             SIZE, n_late, n_after);
    $display("%s: %0d passed, %0d failed", SIZE, passed, failed);
    $finish;
  end

endmodule
