// Testbench of the ASAP7 RAM mapping on the geometries that the design uses.
module qlb_ram_asap7_tb;

  localparam int NUM_CHECKS = 7;

  logic                  clk;
  logic                  rst_n;
  int                    checks[NUM_CHECKS];
  int                    errors[NUM_CHECKS];
  logic [NUM_CHECKS-1:0] done;

  // GEOMETRIES
  qlb_ram_asap7_check #(
      .WIDTH(66),
      .DEPTH(65536)
  ) u_level (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_checks(checks[0]),
      .o_errors(errors[0]),
      .o_done  (done[0])
  );

  qlb_ram_asap7_check #(
      .WIDTH(596),
      .DEPTH(1024)
  ) u_order_row (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_checks(checks[1]),
      .o_errors(errors[1]),
      .o_done  (done[1])
  );

  qlb_ram_asap7_check #(
      .WIDTH(88),
      .DEPTH(4096)
  ) u_prm (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_checks(checks[2]),
      .o_errors(errors[2]),
      .o_done  (done[2])
  );

  qlb_ram_asap7_check #(
      .WIDTH(16),
      .DEPTH(2048)
  ) u_last (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_checks(checks[3]),
      .o_errors(errors[3]),
      .o_done  (done[3])
  );

  qlb_ram_asap7_check #(
      .WIDTH(64),
      .DEPTH(512)
  ) u_window (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_checks(checks[4]),
      .o_errors(errors[4]),
      .o_done  (done[4])
  );

  qlb_ram_asap7_check #(
      .WIDTH(40),
      .DEPTH(200)
  ) u_odd_depth (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_checks(checks[5]),
      .o_errors(errors[5]),
      .o_done  (done[5])
  );

  qlb_ram_asap7_check #(
      .WIDTH(8),
      .DEPTH(64)
  ) u_flops (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_checks(checks[6]),
      .o_errors(errors[6]),
      .o_done  (done[6])
  );

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // RESULT
  initial begin
    int passed;
    int failed;
    wait (&done);
    passed = 0;
    failed = 0;
    for (int check = 0; check < NUM_CHECKS; check++) begin
      $display("geometry %0d: %0d reads checked, %0d wrong", check, checks[check], errors[check]);
      if ((errors[check] == 0) && (checks[check] > 1000)) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "RAM mapping mismatch");
    end
    $finish;
  end

endmodule
