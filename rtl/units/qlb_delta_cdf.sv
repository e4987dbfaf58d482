// Folded normal CDF of d1 by table interpolation, rounded to the call delta.
module qlb_delta_cdf
  import qlb_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_valid,
    input  d1_t    i_d1,
    output logic   o_valid,
    output delta_t o_call
);

  localparam int ENTRY_W = CDF_FRAC + 1;
  localparam int SPAN_W = 14;
  localparam int INDEX_W = $clog2(CDF_SEGS);
  localparam int RAIL_BIT = D1_FRAC + INDEX_W;  // |d1| of 256 segments or more is at the rail
  localparam int GRAIN_W = 16;
  localparam int GRAIN_LSB = D1_FRAC - GRAIN_W;
  localparam int ROUND_SHIFT = CDF_FRAC + 1 - DELTA_W;
  localparam logic [ENTRY_W-1:0] ONE = ENTRY_W'(1) << CDF_FRAC;
  localparam logic [ENTRY_W-1:0] HALF_LSB = ENTRY_W'(1) << (ROUND_SHIFT - 1);
  localparam delta_t CALL_MAX = {1'b0, {(DELTA_W - 1) {1'b1}}};

  logic [4:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:0], i_valid};
    end
  end

  // MAGNITUDE
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the 16-bit grain do not reach the table
  logic [D1_W-1:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [D1_W-1:GRAIN_LSB] magnitude_r;
  logic negative_r[1:4];

  assign magnitude = i_d1[D1_W-1] ? D1_W'(-i_d1) : D1_W'(i_d1);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      magnitude_r   <= magnitude[D1_W-1:GRAIN_LSB];
      negative_r[1] <= i_d1[D1_W-1];
    end
  end

  // TABLE READ
  logic [ENTRY_W-1:0] entry_lo;
  logic [ENTRY_W-1:0] entry_hi;
  logic [GRAIN_W-1:0] grain_r  [2:3];
  logic               rail_r   [2:4];

  qlb_cdf_table u_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(valid_r[0]),
      .i_index(magnitude_r[RAIL_BIT-1:D1_FRAC]),
      .o_lo   (entry_lo),
      .o_hi   (entry_hi)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      grain_r[2]    <= magnitude_r[D1_FRAC-1:GRAIN_LSB];
      rail_r[2]     <= |magnitude_r[D1_W-1:RAIL_BIT];
      negative_r[2] <= negative_r[1];
    end
  end

  // SPAN AND FOLDED BASE
  // The rounding half LSB of the delta is added here, so the last stage has one adder.
  logic [ SPAN_W-1:0] span_r;
  logic [ENTRY_W-1:0] base_r [3:4];

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      span_r        <= SPAN_W'(entry_hi - entry_lo);
      base_r[3]     <= negative_r[2] ? (ONE + HALF_LSB - entry_lo) : (entry_lo + HALF_LSB);
      grain_r[3]    <= grain_r[2];
      rail_r[3]     <= rail_r[2];
      negative_r[3] <= negative_r[2];
    end
  end

  // INTERPOLATION MULTIPLY
  /* verilator lint_off UNUSEDSIGNAL */  // low bits are the dropped fraction of the step
  logic [SPAN_W+GRAIN_W-1:0] step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        SPAN_W-1:0] step_r;

  assign step = span_r * grain_r[3];

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      step_r        <= step[SPAN_W+GRAIN_W-1:GRAIN_W];
      base_r[4]     <= base_r[3];
      rail_r[4]     <= rail_r[3];
      negative_r[4] <= negative_r[3];
    end
  end

  // FOLD AND ROUND
  logic [ENTRY_W-1:0] rounded;

  always_comb begin
    if (rail_r[4]) begin
      rounded = negative_r[4] ? HALF_LSB : (ONE + HALF_LSB);
    end else if (negative_r[4]) begin
      rounded = base_r[4] - ENTRY_W'(step_r);
    end else begin
      rounded = base_r[4] + ENTRY_W'(step_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      o_call <= rounded[ENTRY_W-1] ? CALL_MAX : {1'b0, rounded[ENTRY_W-2:ROUND_SHIFT]};
    end
  end

  assign o_valid = valid_r[4];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rounded_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> (rounded <= ONE + HALF_LSB) && (rounded >= HALF_LSB))
  else $error("qlb_delta_cdf: N out of [0, 1]");
`endif

endmodule
