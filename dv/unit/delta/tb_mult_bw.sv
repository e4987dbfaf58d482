// Unit testbench of the Baugh-Wooley multiplier: corner pairs and random pairs.
module tb_mult_bw;

  localparam int A_W = 32;
  localparam int B_W = 18;
  localparam int P_W = A_W + B_W;
  localparam int LATENCY = 2;
  localparam int RANDOM_PAIRS = 200000;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  valid;
  logic signed [A_W-1:0] a;
  logic        [B_W-1:0] b;
  logic                  product_valid;
  logic signed [P_W-1:0] product;

  always #5 clk = ~clk;

  qlb_mult_bw dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_a      (a),
      .i_b      (b),
      .o_valid  (product_valid),
      .o_product(product)
  );

  // EXPECTED PRODUCTS
  logic signed [P_W-1:0] expected   [$];
  logic                  sent       [$];
  int                    passed = 0;
  int                    failed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic was_sent;
      was_sent = (sent.size() > LATENCY) ? sent.pop_front() : 1'b0;
      if (product_valid != was_sent) begin
        failed++;
        $display("FAIL valid %0b, expected %0b", product_valid, was_sent);
      end
      if (product_valid && was_sent) begin
        logic signed [P_W-1:0] want;
        want = expected.pop_front();
        if (product === want) begin
          passed++;
        end else begin
          failed++;
          if (failed < 20) $display("FAIL product %0d, expected %0d", product, want);
        end
      end
    end
  end

  task automatic send(input logic doit, input logic signed [A_W-1:0] x, input logic [B_W-1:0] y);
    @(negedge clk);
    valid = doit;
    a     = doit ? x : A_W'($urandom);
    b     = doit ? y : B_W'($urandom);
    sent.push_back(doit);
    if (doit) begin
      expected.push_back(P_W'(x) * $signed({1'b0, y}));
    end
  endtask

  // CORNER VALUES
  logic signed [A_W-1:0] a_corner[$];
  logic        [B_W-1:0] b_corner[$];

  initial begin
    void'($urandom(32'd7));
    a_corner = '{
        0,
        1,
        -1,
        2,
        -2,
        32'h7fffffff,
        32'h80000000,
        32'h80000001,
        32'h7ffffffe,
        32'h55555555,
        32'haaaaaaaa,
        32'h0000ffff,
        32'hffff0000
    };
    for (int i = 0; i < A_W; i++) begin
      a_corner.push_back(A_W'(1) << i);
      a_corner.push_back(-(A_W'(1) << i));
      a_corner.push_back((A_W'(1) << i) - 1);
    end
    b_corner = '{0, 1, 2, 18'h3ffff, 18'h3fffe, 18'h20000, 18'h1ffff, 18'h15555, 18'h2aaaa};
    for (int i = 0; i < B_W; i++) begin
      b_corner.push_back(B_W'(1) << i);
      b_corner.push_back((B_W'(1) << i) - 1);
    end

    rst_n = 1'b0;
    valid = 1'b0;
    a     = '0;
    b     = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (a_corner[i]) begin
      foreach (b_corner[j]) begin
        send(1'b1, a_corner[i], b_corner[j]);
      end
    end
    for (int k = 0; k < RANDOM_PAIRS; k++) begin
      send(($urandom % 8) != 0, A_W'($urandom), B_W'($urandom));
    end
    repeat (LATENCY + 2) send(1'b0, '0, '0);

    if (expected.size() != 0) begin
      failed++;
      $display("FAIL %0d products never came out", expected.size());
    end
    $display("qlb_mult_bw: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "qlb_mult_bw test failed");
    $finish;
  end

endmodule
