// Random read and write traffic on one RAM geometry, checked against a flat array.
module qlb_ram_asap7_check #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 16,
    parameter  int CYCLES = 20000,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_checks,
    output int   o_errors,
    output logic o_done
);

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  qlb_ram_asap7 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem        [DEPTH];
  logic             ref_known      [DEPTH];
  logic [WIDTH-1:0] expect_r;
  logic             expect_known_r;
  int               cycle_r;

  function automatic logic [ADDR_W-1:0] draw_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] draw_data();
    logic [WIDTH+31:0] data;
    data = '0;
    for (int bit_lsb = 0; bit_lsb < WIDTH; bit_lsb += 32) begin
      data = (data << 32) | (WIDTH + 32)'($urandom);
    end
    return data[WIDTH-1:0];
  endfunction

  // Stimulus, with writes aimed at the read word and its packed neighbours
  always_ff @(negedge i_clk) begin
    rd_en   <= ($urandom_range(3) != 0);
    rd_addr <= draw_addr();
    wr_en   <= ($urandom_range(1) != 0);
    wr_data <= draw_data();
    case ($urandom_range(
        3
    ))
      0: wr_addr <= rd_addr;
      1: wr_addr <= rd_addr ^ ADDR_W'(1);
      default: wr_addr <= draw_addr();
    endcase
  end

  // The stimulus above is one half cycle old at the rising edge, so the
  // reference samples the same values that the RAM does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r        <= 0;
      o_checks       <= 0;
      o_errors       <= 0;
      o_done         <= 1'b0;
      expect_known_r <= 1'b0;
      for (int word = 0; word < DEPTH; word++) begin
        ref_known[word] <= 1'b0;
      end
    end else begin
      cycle_r <= cycle_r + 1;
      o_done  <= (cycle_r >= CYCLES);

      if (expect_known_r) begin
        o_checks <= o_checks + 1;
        if (rd_data !== expect_r) begin
          o_errors <= o_errors + 1;
          $error("W%0d D%0d: read %h, expected %h", WIDTH, DEPTH, rd_data, expect_r);
        end
      end

      if (rd_en) begin
        expect_r       <= ref_mem[rd_addr];
        expect_known_r <= ref_known[rd_addr] && !(wr_en && (wr_addr == rd_addr));
      end

      if (wr_en) begin
        ref_mem[wr_addr]   <= wr_data;
        ref_known[wr_addr] <= 1'b1;
      end
    end
  end

endmodule
