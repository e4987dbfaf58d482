// Per-feed sched command FIFOs, push checks and the due-command pick of each token.
module qlb_sched_cmd
  import qlb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_scmd_valid,
    input  scmd_t                      i_scmd,
    output logic                       o_scmd_accept,
    output logic       [NUM_FEEDS-1:0] o_empty,
    // verilator lint_off UNUSEDSIGNAL
    // Commands need only the feed and sequence of a token
    input  mid_token_t                 i_token,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       o_apply_valid,  // the cycle after the token
    output scmd_t                      o_apply
);

  localparam int SCMD_CNT_W = $clog2(SCMD_FIFO_DEPTH + 1);

  seq_t                                  last_seq_r[NUM_FEEDS];
  scmd_t                                 head      [NUM_FEEDS];
  logic  [NUM_FEEDS-1:0]                 full;
  logic  [NUM_FEEDS-1:0]                 push;
  logic  [NUM_FEEDS-1:0]                 pop;
  logic  [NUM_FEEDS-1:0][SCMD_CNT_W-1:0] count;

  // PUSH CHECK
  always_comb begin
    o_scmd_accept = i_scmd_valid && !full[i_scmd.feed]
        && (i_scmd.immediate || (i_scmd.seq >= last_seq_r[i_scmd.feed]));
    push = '0;
    push[i_scmd.feed] = o_scmd_accept;
  end

  // DUE COMMAND
  // The sequence compare is a stage of its own. The head is popped in the token
  // cycle, so a token of the same feed in the next cycle already sees the next head.
  logic  due;
  logic  apply_valid_r;
  scmd_t apply_r;

  always_comb begin
    due = i_token.valid && i_token.seq_ok && !o_empty[i_token.feed]
        && (head[i_token.feed].immediate || (head[i_token.feed].seq <= i_token.seq));
    pop = '0;
    pop[i_token.feed] = due;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_valid_r <= 1'b0;
    end else begin
      apply_valid_r <= due;
    end
  end

  always_ff @(posedge i_clk) begin
    if (due) begin
      apply_r <= head[i_token.feed];
    end
  end

  assign o_apply_valid = apply_valid_r;
  assign o_apply       = apply_r;

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    qlb_fifo #(
        .WIDTH($bits(scmd_t)),
        .DEPTH(SCMD_FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push[f]),
        .i_data (i_scmd),
        .i_pop  (pop[f]),
        .o_data (head[f]),
        .o_empty(o_empty[f]),
        .o_full (full[f]),
        .o_count(count[f])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_seq_r[f] <= '0;
      end else if (push[f] && !i_scmd.immediate) begin
        last_seq_r[f] <= i_scmd.seq;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_accept_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scmd_accept |-> i_scmd_valid);

  a_due_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due |-> i_token.valid && i_token.seq_ok);

  a_apply_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply_valid |-> !$isunknown(o_apply));

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_count_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count[f] <= SCMD_CNT_W'(SCMD_FIFO_DEPTH));
  end
`endif

endmodule
