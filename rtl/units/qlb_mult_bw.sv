// Signed-by-unsigned 32 x 18 Baugh-Wooley array multiplier in two pipeline stages.
module qlb_mult_bw #(
    localparam int A_W = 32,
    localparam int B_W = 18,
    localparam int P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic signed [A_W-1:0] i_a,
    input  logic        [B_W-1:0] i_b,
    output logic                  o_valid,
    output logic signed [P_W-1:0] o_product
);

  localparam int ROWS = B_W + 1;  // partial products and the correction row
  localparam int L1_ROWS = 13;
  localparam int L2_ROWS = 9;
  localparam int L3_ROWS = 6;
  localparam int L4_ROWS = 4;
  localparam int L5_ROWS = 3;

  typedef logic [P_W-1:0] row_t;

  typedef struct packed {
    row_t sum;
    row_t carry;
  } csa_t;

  function automatic csa_t csa(row_t x, row_t y, row_t z);
    csa_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // PARTIAL PRODUCTS
  // The sign row -a[31] * b[j] * 2^(31+j) is written as its complement minus
  // 2^(31+j). The sum of those constants, -2^49 + 2^31, is 2^49 + 2^31 modulo 2^50.
  row_t rows[ROWS];

  always_comb begin
    for (int j = 0; j < B_W; j++) begin
      row_t row;
      row = '0;
      for (int i = 0; i < A_W - 1; i++) begin
        row[i+j] = i_a[i] & i_b[j];
      end
      row[A_W-1+j] = ~(i_a[A_W-1] & i_b[j]);
      rows[j] = row;
    end
    rows[B_W] = (row_t'(1) << (P_W - 1)) | (row_t'(1) << (A_W - 1));
  end

  // STAGE 1: 19 ROWS TO 2
  row_t l1[L1_ROWS];
  row_t l2[L2_ROWS];
  row_t l3[L3_ROWS];
  row_t l4[L4_ROWS];
  row_t l5[L5_ROWS];
  csa_t stage1_nxt;
  csa_t stage1_r;
  logic stage1_valid_r;

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      csa_t step;
      step = csa(rows[3*k], rows[3*k+1], rows[3*k+2]);
      l1[2*k] = step.sum;
      l1[2*k+1] = step.carry;
    end
    l1[12] = rows[18];

    for (int k = 0; k < 4; k++) begin
      csa_t step;
      step = csa(l1[3*k], l1[3*k+1], l1[3*k+2]);
      l2[2*k] = step.sum;
      l2[2*k+1] = step.carry;
    end
    l2[8] = l1[12];

    for (int k = 0; k < 3; k++) begin
      csa_t step;
      step = csa(l2[3*k], l2[3*k+1], l2[3*k+2]);
      l3[2*k] = step.sum;
      l3[2*k+1] = step.carry;
    end

    for (int k = 0; k < 2; k++) begin
      csa_t step;
      step = csa(l3[3*k], l3[3*k+1], l3[3*k+2]);
      l4[2*k] = step.sum;
      l4[2*k+1] = step.carry;
    end

    begin
      csa_t step;
      step  = csa(l4[0], l4[1], l4[2]);
      l5[0] = step.sum;
      l5[1] = step.carry;
    end
    l5[2] = l4[3];

    stage1_nxt = csa(l5[0], l5[1], l5[2]);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      stage1_r <= stage1_nxt;
    end
  end

  // STAGE 2: CARRY-PROPAGATE ADD
  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      o_product <= stage1_r.sum + stage1_r.carry;
    end
  end

  // VALID PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      o_valid        <= 1'b0;
    end else begin
      stage1_valid_r <= i_valid;
      o_valid        <= stage1_valid_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 o_valid);
  a_no_extra_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      stage1_valid_r
  ) && $past(
      i_valid, 2
  ));
  a_known_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !$isunknown(
      $past({i_a, i_b}, 2)
  ) |-> !$isunknown(
      o_product
  ));
`endif

endmodule
