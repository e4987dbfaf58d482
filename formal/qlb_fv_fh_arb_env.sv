// Rules that the three lines and the host keep at the inputs of the arbiter and recovery.
// Checkers read only some fields of the records they watch, and the size limits
// are for formal only
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module qlb_fv_fh_arb_env
  import qlb_fh_pkg::*;
#(
    parameter int SEQ_LIMIT_W = SEQ_W,  // formal only, heads below 2^SEQ_LIMIT_W
    parameter int COUNT_LIMIT = 1 << COUNT_W,  // formal only, messages a head below this
    parameter int TIMER_LIMIT = 1 << TIMER_W,  // formal only, timers below this
    parameter int RETRY_LIMIT = 1 << RETRY_W  // formal only, retries below this
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic   [NUM_LINES-1:0] i_head_valid,
    input head_t  [NUM_LINES-1:0] i_head,
    input logic   [NUM_LINES-1:0] i_head_pop,
    input logic                   i_recover_en,
    input timer_t                 i_arb_wait,
    input timer_t                 i_req_timeout,
    input retry_t                 i_req_retries
);

  // HEAD HISTORY
  logic                  flush_r;
  logic  [NUM_LINES-1:0] kept_r;  // a head was shown and not popped
  head_t [NUM_LINES-1:0] head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
      kept_r  <= '0;
    end else begin
      flush_r <= i_flush;
      kept_r  <= i_head_valid & ~i_head_pop & {NUM_LINES{!i_flush}};
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= i_head;
  end

  // LINE RULES
  // A head is held until it is popped, a flush empties every line for a
  // cycle, and a head's end is its sequence plus its count with no wrap.
  logic [NUM_LINES-1:0] head_held;
  logic [NUM_LINES-1:0] head_flushed;
  logic [NUM_LINES-1:0] head_end;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    assign head_held[line] = !kept_r[line] || (i_head_valid[line] && (i_head[line] == head_r[line]));
    assign head_flushed[line] = !flush_r || !i_head_valid[line];
    assign head_end[line] = !i_head_valid[line] ||
        ((i_head[line].seq_end == i_head[line].seq + SEQ_W'(i_head[line].count)) &&
         (i_head[line].seq_end >= i_head[line].seq));
  end

  // ASSUMPTIONS
  m_head_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) head_held == '1);
  m_head_flushed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) head_flushed == '1);
  m_head_end :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) head_end == '1);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Small heads and timers keep the traces short. The arbiter only adds,
  // subtracts and compares sequences, so a narrow window loses no case the
  // depth could reach.
  logic [NUM_LINES-1:0] head_small;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_small
    assign head_small[line] = !i_head_valid[line] ||
        ((SEQ_LIMIT_W >= SEQ_W || (i_head[line].seq_end >> SEQ_LIMIT_W) == '0) &&
         (32'(i_head[line].count) < COUNT_LIMIT));
  end

  m_head_small :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) head_small == '1);
  m_timer_small :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(i_arb_wait) < TIMER_LIMIT) && (32'(i_req_timeout) < TIMER_LIMIT) &&
      (32'(i_req_retries) < RETRY_LIMIT));

  // Settings are written before traffic. The progress checker drops its
  // counts across a change, which the testbench makes.
  logic   settings_r;
  logic   recover_en_r;
  timer_t arb_wait_r;
  timer_t req_timeout_r;
  retry_t req_retries_r;

  always_ff @(posedge i_clk) begin
    settings_r    <= i_rst_n;
    recover_en_r  <= i_recover_en;
    arb_wait_r    <= i_arb_wait;
    req_timeout_r <= i_req_timeout;
    req_retries_r <= i_req_retries;
  end

  m_settings_fixed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !settings_r ||
      ((i_recover_en == recover_en_r) && (i_arb_wait == arb_wait_r) &&
       (i_req_timeout == req_timeout_r) && (i_req_retries == req_retries_r)));
`endif

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
