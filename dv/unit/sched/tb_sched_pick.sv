// Unit testbench of the book round robin and block pick of qlb_sched_pick.
module tb_sched_pick;
  import qlb_pkg::*;

  // CLOCK AND DUT
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic      [NUM_BLOCKS-1:0] owner_valid = '0;
  book_t     [NUM_BLOCKS-1:0] owner = '0;
  book_vec_t                  ready = '1;
  logic      [NUM_BLOCKS-1:0] cand = '1;
  book_vec_t                  restart = '0;
  logic                       room = 1'b1;
  logic                       issue;
  book_t                      issue_book;
  block_t                     issue_block;
  logic                       issue_force;

  always #1 clk = !clk;

  qlb_sched_pick u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_owner_valid(owner_valid),
      .i_owner      (owner),
      .i_ready      (ready),
      .i_cand       (cand),
      .i_restart    (restart),
      .i_force      ('0),
      .i_add_valid  (1'b0),
      .i_add_block  ('0),
      .i_rearm_valid(1'b0),
      .i_rearm_block('0),
      .i_rearm_force(1'b0),
      .i_claim_valid(1'b0),
      .i_claim_block('0),
      .i_room       ({NUM_BOOKS{room}}),
      .i_stall      (1'b0),
      .o_issue      (issue),
      .o_book       (issue_book),
      .o_block      (issue_block),
      .o_force      (issue_force)
  );

  // CHECKS
  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %s (t=%0t)", what, $time);
    end
  endtask

  // ROUND-ROBIN MODEL
  // The next book is the first one after the last served book, wrapping, that
  // still has a block. Its block is the first one after its last pick, wrapping.
  int  last_book;
  int  last_block[NUM_BOOKS];
  bit  todo[NUM_BLOCKS];

  function automatic int blocks_left(int book);
    int count = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (todo[b] && owner_valid[b] && (int'(owner[b]) == book)) count++;
    end
    return count;
  endfunction

  function automatic int next_book();
    for (int step = 1; step <= NUM_BOOKS; step++) begin
      int book = (last_book + step) % NUM_BOOKS;
      if (blocks_left(book) != 0) return book;
    end
    return -1;
  endfunction

  function automatic int next_block(int book);
    for (int step = 1; step <= NUM_BLOCKS; step++) begin
      int block = (last_block[book] + step) % NUM_BLOCKS;
      if (todo[block] && owner_valid[block] && (int'(owner[block]) == book)) return block;
    end
    return -1;
  endfunction

  // Every owned block marked in the model and every book restarted
  task automatic restart_all();
    for (int b = 0; b < NUM_BLOCKS; b++) todo[b] = owner_valid[b];
    @(negedge clk);
    restart = '1;
    @(negedge clk);
    restart = '0;
  endtask

  // One round: every owned block is marked, then the issues are followed to the end
  task automatic run_round(string name, bit backpressure);
    int issues = 0;
    int expected = 0;
    int idle = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) expected += int'(owner_valid[b]);
    restart_all();
    while (idle < 20) begin
      @(negedge clk);
      room = backpressure ? ($urandom_range(0, 2) != 0) : 1'b1;
      #0.5;
      if (issue) begin
        int book;
        int block;
        book  = next_book();
        block = (book >= 0) ? next_block(book) : -1;
        check(int'(issue_book) == book, $sformatf("%s: issue %0d to book %0d, expected %0d", name,
                                                  issues, issue_book, book));
        check(int'(issue_block) == block, $sformatf("%s: issue %0d of block %0d, expected %0d",
                                                    name, issues, issue_block, block));
        if (book >= 0) begin
          last_book = book;
          last_block[book] = block;
          todo[block] = 1'b0;
        end
        issues++;
        idle = 0;
      end else begin
        idle++;
      end
    end
    room = 1'b1;
    check(issues == expected, $sformatf("%s: %0d issues for %0d blocks", name, issues, expected));
  endtask

  // A book whose refresh starts while the others are served is picked two
  // cycles after the restart, ahead of its turn, with an issue every cycle.
  // Every book has been picked once by then, so no other book is new.
  task automatic run_new_book(string name);
    int issues = 0;
    int late = -1;
    int book = -1;
    int idle = 0;
    bit pulse = 1'b0;
    restart_all();
    while (idle < 20) begin
      @(negedge clk);
      restart = pulse ? book_vec_t'(1) << book : '0;
      pulse = 1'b0;
      #0.5;
      if (issue) begin
        issues++;
        idle = 0;
        if (late >= 0) begin
          late++;
          if (int'(issue_book) == book) begin
            check(late <= 3, $sformatf("%s: book %0d picked %0d issues after its restart", name,
                                       book, late));
            late = -1;
          end
        end
        if (issues == NUM_BOOKS + 2) begin
          book  = (int'(issue_book) + NUM_BOOKS / 2) % NUM_BOOKS;
          pulse = 1'b1;
          late  = 0;
        end
      end else begin
        idle++;
      end
    end
    check(book >= 0 && late == -1, $sformatf("%s: book %0d never picked after its restart", name,
                                             book));
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    last_book = 0;
    foreach (last_block[book]) last_block[book] = -1;
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_all();

    // Every book owns the same number of blocks, interleaved
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      owner_valid[b] = 1'b1;
      owner[b] = book_t'(b % NUM_BOOKS);
    end
    run_round("interleaved", 1'b0);
    run_round("interleaved, queue full at times", 1'b1);
    if (NUM_BLOCKS >= 4 * NUM_BOOKS) begin
      reset_all();
      run_new_book("new book");
    end

    // Random owners, some blocks unowned. A reset between rounds stands in for
    // the claims that move a block to another book.
    for (int round = 0; round < 6; round++) begin
      reset_all();
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        owner_valid[b] = ($urandom_range(0, 3) != 0);
        owner[b] = book_t'($urandom_range(0, NUM_BOOKS - 1));
      end
      run_round($sformatf("random owners %0d", round), round[0]);
    end

    $display("qlb_sched_pick: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "qlb_sched_pick test failed");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "qlb_sched_pick: watchdog");
  end

endmodule
