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
    input  logic                       i_hold,         // no room to apply a command
    output logic                       o_apply_valid,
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
  always_comb begin
    scmd_t token_head;
    token_head = head[i_token.feed];
    o_apply_valid = i_token.valid && i_token.seq_ok && !o_empty[i_token.feed] && !i_hold
        && (token_head.immediate || (token_head.seq <= i_token.seq));
    o_apply = token_head;
    pop = '0;
    pop[i_token.feed] = o_apply_valid;
  end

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

  a_apply_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apply_valid |-> i_token.valid && i_token.seq_ok);

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_count_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count[f] <= SCMD_CNT_W'(SCMD_FIFO_DEPTH));
  end
`endif

endmodule
