// Unit testbench of qlb_mid_log against Python ln S vectors and a mid model.
module tb_mid_log;
  import qlb_pkg::*;

  localparam real TOLERANCE = 2.0e-7;

  typedef struct {
    longint unsigned bid;
    longint unsigned ask;
    longint          ln_q26;
    real             ln_real;
  } vector_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  book_token_t token_in;
  mid_token_t  token_out;

  always #5 clk = ~clk;

  qlb_mid_log u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_token(token_in),
      .o_token(token_out)
  );

  // MODEL
  vector_t         vectors           [        $];
  bit              last_valid_m      [NUM_BOOKS];
  longint unsigned last_mid_m        [NUM_BOOKS];
  int              last_vector       [NUM_BOOKS];

  mid_token_t      expect_queue      [        $];
  int              vector_queue      [        $];  // vector behind each expected ln, or -1
  longint          issue_cycles      [        $];

  int              passed = 0;
  int              failed = 0;
  int              changes = 0;
  longint          cycle = 0;
  int              latency = -1;
  real             worst_error = 0.0;

  function automatic mid_token_t model_token(book_token_t token, int vector_index);
    mid_token_t      result;
    longint unsigned mid;
    bit              has_mid;
    int              book;
    book              = int'(token.book);
    result            = '0;
    result.valid      = 1'b1;
    result.feed       = token.feed;
    result.seq        = token.seq;
    result.seq_ok     = token.seq_ok;
    result.book_valid = token.book_valid;
    result.book       = token.book;
    result.clr_valid  = token.clr_valid;
    result.clr_book   = token.clr_book;
    result.stale      = token.stale;
    if (token.clr_valid) last_valid_m[int'(token.clr_book)] = 1'b0;
    if (token.book_valid) begin
      mid = longint'(token.bid) + longint'(token.ask);
      has_mid = token.bid_valid && token.ask_valid && (token.bid <= token.ask) && (mid >= 1);
      result.has_mid = has_mid;
      result.mid_changed = has_mid && (!last_valid_m[book] || (last_mid_m[book] != mid));
      if (has_mid) begin
        if (vector_index < 0) $fatal(1, "tb_mid_log: a mid without a vector");
        result.ln_s = ln_t'(vectors[vector_index].ln_q26);
      end
      last_valid_m[book] = has_mid;
      last_mid_m[book]   = mid;
    end
    return result;
  endfunction

  // STIMULUS
  function automatic book_token_t random_token(output int vector_index);
    book_token_t token;
    int          book;
    int          choice;
    vector_t     vector;
    book             = (($urandom % 100) < 60) ? int'($urandom % 2) : int'($urandom % NUM_BOOKS);
    token            = '0;
    token.valid      = 1'b1;
    token.feed       = feed_t'($urandom);
    token.seq        = seq_t'({$urandom, $urandom});
    token.seq_ok     = 1'b1;
    token.book_valid = 1'b1;
    token.book       = book_t'(book);
    token.stale      = book_vec_t'($urandom);
    vector_index     = int'($urandom % vectors.size());
    choice           = $urandom % 100;
    if ((choice < 25) && (last_vector[book] >= 0)) begin
      vector_index = last_vector[book];  // mid unchanged
    end
    vector          = vectors[vector_index];
    token.bid_valid = 1'b1;
    token.ask_valid = 1'b1;
    token.bid       = price_t'(vector.bid);
    token.ask       = price_t'(vector.ask);
    if ((choice >= 25) && (choice < 30) && (vector.bid < vector.ask)) begin
      token.bid = price_t'(vector.ask);  // crossed
      token.ask = price_t'(vector.bid);
    end else if ((choice >= 30) && (choice < 34)) begin
      token.bid_valid = 1'b0;
      token.bid       = '0;
    end else if ((choice >= 34) && (choice < 38)) begin
      token.ask_valid = 1'b0;
      token.ask       = '0;
    end else if ((choice >= 38) && (choice < 41)) begin
      token.bid = '0;  // two-sided at zero, no mid
      token.ask = '0;
    end else if ((choice >= 41) && (choice < 46)) begin
      token.book_valid = 1'b0;
    end
    if (($urandom % 100) < 5) begin
      token.clr_valid = 1'b1;
      token.clr_book  = book_t'((($urandom % 2) == 0) ? book : int'($urandom % NUM_BOOKS));
    end
    if (token.book_valid && token.bid_valid && token.ask_valid && (token.bid <= token.ask) &&
        ((token.bid != 0) || (token.ask != 0))) begin
      last_vector[book] = vector_index;
    end else begin
      vector_index = -1;
    end
    return token;
  endfunction

  // CHECKER
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n && token_out.valid) check_token();
  end

  task automatic check_token();
    mid_token_t expected;
    int         vector_index;
    longint     issued;
    real        error;
    bit         ok;
    if (expect_queue.size() == 0) begin
      failed++;
      $display("FAIL cycle %0d: unexpected token", cycle);
      return;
    end
    expected     = expect_queue.pop_front();
    vector_index = vector_queue.pop_front();
    issued       = issue_cycles.pop_front();
    if (latency < 0) latency = int'(cycle - issued);
    ok = (int'(cycle - issued) == latency);
    ok = ok && (token_out.has_mid == expected.has_mid);
    ok = ok && (token_out.mid_changed == expected.mid_changed);
    ok = ok && (token_out.feed == expected.feed) && (token_out.seq == expected.seq);
    ok = ok && (token_out.seq_ok == expected.seq_ok) && (token_out.stale == expected.stale);
    ok = ok && (token_out.book_valid == expected.book_valid) && (token_out.book == expected.book);
    ok = ok && (token_out.clr_valid == expected.clr_valid);
    ok = ok && (!expected.clr_valid || (token_out.clr_book == expected.clr_book));
    if (expected.mid_changed) begin
      changes++;
      ok    = ok && (token_out.ln_s === expected.ln_s);
      error = real'(token_out.ln_s) / real'(64'd1 << LN_FRAC) - vectors[vector_index].ln_real;
      if (error < 0.0) error = -error;
      if (error > worst_error) worst_error = error;
      ok = ok && (error <= TOLERANCE);
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: seq %0d latency %0d\n  got  %p\n  want %p", cycle, expected.seq,
               cycle - issued, token_out, expected);
    end
  endtask

  // MAIN
  int    num_tokens;
  int    seed;
  string vector_path;

  initial begin
    int          fd;
    int          fields;
    vector_t     vector;
    book_token_t token;
    int          vector_index;

    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "tb_mid_log: +vectors= missing");
    if (!$value$plusargs("tokens=%d", num_tokens)) num_tokens = 20000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    fd = $fopen(vector_path, "r");
    if (fd == 0) $fatal(1, "tb_mid_log: cannot open %s", vector_path);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%d %d %d %f\n", vector.bid, vector.ask, vector.ln_q26, vector.ln_real);
      if (fields == 4) vectors.push_back(vector);
    end
    $fclose(fd);
    if (vectors.size() == 0) $fatal(1, "tb_mid_log: no vectors read");

    for (int book = 0; book < NUM_BOOKS; book++) begin
      last_valid_m[book] = 1'b0;
      last_vector[book]  = -1;
    end
    token_in = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Every vector once on book 0, then random traffic
    for (int index = 0; index < vectors.size() + num_tokens; index++) begin
      if (index < vectors.size()) begin
        token            = '0;
        token.valid      = 1'b1;
        token.seq        = seq_t'(index);
        token.book_valid = 1'b1;
        token.bid_valid  = 1'b1;
        token.ask_valid  = 1'b1;
        token.bid        = price_t'(vectors[index].bid);
        token.ask        = price_t'(vectors[index].ask);
        vector_index     = index;
      end else begin
        token = random_token(vector_index);
      end
      expect_queue.push_back(model_token(token, vector_index));
      vector_queue.push_back(vector_index);
      @(posedge clk);
      token_in <= token;
      issue_cycles.push_back(cycle + 1);
      @(posedge clk);
      token_in <= '0;
      repeat ((($urandom % 100) < 70) ? 0 : int'($urandom % 3)) @(posedge clk);
    end

    repeat (20) @(posedge clk);
    if (expect_queue.size() != 0) begin
      failed++;
      $display("FAIL: %0d tokens never came out", expect_queue.size());
    end
    $display("token latency %0d cycles, %0d ln S values checked, worst error %.3e", latency,
             changes, worst_error);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mid_log failed");
    $finish;
  end

endmodule
