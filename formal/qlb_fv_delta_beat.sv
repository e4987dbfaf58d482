// Every delta beat carries the book, bank, generation and stamp of its own dispatch.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_delta_beat
  import qlb_pkg::*;
#(
    parameter int LATENCY = 12  // dispatch to FIFO push
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input dispatch_t                 i_dispatch,
    input logic                      i_meta_valid,
    input book_t                     i_meta_book,
    input logic                      i_meta_bank,
    input gen_t                      i_meta_gen,
    input seq_t                      i_meta_stamp,
    input logic                      i_push,
    input dlt_user_t                 i_push_user,
    input dlt_lane_t [NUM_LANES-1:0] i_push_lanes
);

  // EXPECTED DISPATCH
  // The interface fields of a dispatch that matter at the output
  typedef struct packed {
    logic                    valid;
    book_t                   book;
    logic                    bank;
    gen_t                    gen;
    seq_t                    stamp;
    logic [NUM_LANES-1:0]    lane_valid;
    strike_t [NUM_LANES-1:0] lane_strike;
  } expect_t;

  expect_t               in_expect;
  expect_t [LATENCY-1:0] expect_r;
  expect_t               out_expect;

  always_comb begin
    in_expect       = '0;
    in_expect.valid = i_dispatch.valid;
    in_expect.book  = i_dispatch.book;
    in_expect.bank  = i_dispatch.bank;
    in_expect.gen   = i_dispatch.gen;
    in_expect.stamp = i_dispatch.stamp;
    for (int l = 0; l < NUM_LANES; l++) begin
      in_expect.lane_valid[l]  = i_dispatch.valid && i_dispatch.lane[l].valid;
      in_expect.lane_strike[l] = i_dispatch.lane[l].strike;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r <= '0;
    end else begin
      expect_r <= {expect_r[LATENCY-2:0], in_expect};
    end
  end

  assign out_expect = expect_r[LATENCY-1];

  // CHECKS
  logic meta_match;
  logic push_match;
  logic lanes_match;

  assign meta_match = !i_meta_valid || (out_expect.valid && (i_meta_book == out_expect.book)
      && (i_meta_bank == out_expect.bank) && (i_meta_gen == out_expect.gen)
      && (i_meta_stamp == out_expect.stamp));

  assign push_match = !i_push || (out_expect.valid
      && (i_push_user.book == 4'(out_expect.book)) && (i_push_user.bank == out_expect.bank)
      && (i_push_user.gen == out_expect.gen) && (i_push_user.seq == out_expect.stamp));

  always_comb begin
    lanes_match = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_push && i_push_lanes[l].valid && !(out_expect.lane_valid[l]
          && (i_push_lanes[l].strike == 12'(out_expect.lane_strike[l])))) begin
        lanes_match = 1'b0;
      end
    end
  end

  // ENVIRONMENT
  // Dispatches from qlb_sched put even strikes in lane 0 and odd ones in lane 1
  logic env_parity;

  always_comb begin
    env_parity = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_dispatch.valid && i_dispatch.lane[l].valid && (32'(i_dispatch.lane[l].strike[0]) != l))
      begin
        env_parity = 1'b0;
      end
    end
  end

  // ASSERTIONS
  // Left unguarded because Yosys reads with SYNTHESIS defined, and a checker
  // is never synthesized.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif  m_parity :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_parity);

  a_meta_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_match);
  a_beat_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_match);
  a_beat_strikes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lanes_match);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind qlb_delta qlb_fv_delta_beat #(
    .LATENCY(OUT_STAGE)
) u_fv_delta_beat (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dispatch  (i_dispatch),
    .i_meta_valid(meta_valid_r[OUT_STAGE]),
    .i_meta_book (meta_r[OUT_STAGE].book),
    .i_meta_bank (meta_r[OUT_STAGE].bank),
    .i_meta_gen  (meta_r[OUT_STAGE].gen),
    .i_meta_stamp(meta_r[OUT_STAGE].stamp),
    .i_push      (push),
    .i_push_user (beat_user),
    .i_push_lanes(beat_lanes)
);
