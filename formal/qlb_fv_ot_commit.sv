// Every slot leaves the order table exactly once, a fixed number of cycles later.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_ot_commit
  import qlb_pkg::*;
#(
    parameter int LATENCY = 4  // slot in to slot meta out
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input slot_t      i_slot,
    input logic       i_init_done,
    input slot_meta_t i_meta
);

  typedef struct packed {
    logic  valid;
    feed_t feed;
    seq_t  seq;
    logic  seq_ok;
    logic  apply;
    book_t book;
  } expect_t;

  // EXPECTED COMMITS
  expect_t               in_expect;
  expect_t [LATENCY-1:0] expect_r;
  expect_t               out_expect;

  always_comb begin
    in_expect        = '0;
    in_expect.valid  = i_slot.valid;
    in_expect.feed   = i_slot.feed;
    in_expect.seq    = i_slot.seq;
    in_expect.seq_ok = i_slot.seq_ok;
    in_expect.apply  = i_slot.apply;
    in_expect.book   = i_slot.book;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r <= '0;
    end else begin
      expect_r <= {expect_r[LATENCY-2:0], in_expect};
    end
  end

  assign out_expect = expect_r[LATENCY-1];

  logic commit_match;

  assign commit_match = (i_meta.valid == out_expect.valid) && (!i_meta.valid
      || ((i_meta.feed == out_expect.feed) && (i_meta.seq == out_expect.seq)
      && (i_meta.seq_ok == out_expect.seq_ok) && (i_meta.beat == out_expect.apply)
      && (!out_expect.apply || (i_meta.book == out_expect.book))));

  // ENVIRONMENT
  // qlb_ingress issues a slot at most every other cycle, and only after the
  // reset sweep.
  logic slot_r;
  logic env_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= 1'b0;
    end else begin
      slot_r <= i_slot.valid;
    end
  end

  assign env_slot = !i_slot.valid || (!slot_r && i_init_done);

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
`endif  m_slot :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_slot);

  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_match);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// Simulation binds the checker from the testbench
`ifdef FORMAL
bind qlb_order_table qlb_fv_ot_commit u_fv_ot_commit (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_slot     (i_slot),
    .i_init_done(o_init_done),
    .i_meta     (o_meta)
);
`endif
