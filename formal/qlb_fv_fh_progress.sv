// A gap is confirmed, and then moves N or is declared lost, within the stated bounds.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_fh_progress
  import qlb_fh_pkg::*;
#(
    parameter int COUNT_W = 40,  // cycle counts, wide enough for the largest bound
    parameter int SLACK = 16,  // latency allowed on each bound
    parameter int TOTAL_SLACK = 32,
    parameter int REQ_LAG = 3  // late first timeout after a confirmation or a move of N
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic                   i_recover_en,
    input timer_t                 i_arb_wait,
    input timer_t                 i_req_timeout,
    input retry_t                 i_req_retries,
    input logic   [NUM_LINES-1:0] i_head_valid,
    input head_t  [NUM_LINES-1:0] i_head,
    input logic                   i_based,
    input seq_t                   i_next,
    input logic                   i_lost,
    input logic                   i_gap_open,
    input logic                   i_gap_confirmed,
    input logic                   i_count_retry,
    input logic                   i_count_recovered,
    // Recovery state for the induction
    input logic                   i_stuck,
    input logic                   i_both_ahead,
    input seq_t                   i_gap_end,          // arbiter's G
    input seq_t                   i_gap_held,         // recovery's gap_r
    input logic                   i_lose,
    input timer_t                 i_wait_left,
    input timer_t                 i_progress_left,
    input retry_t                 i_retries_left
);

  typedef logic [COUNT_W-1:0] cycles_t;

  // GAP AT THE HEADS
  // No head can be taken and A or B holds a head that is ahead. A head that
  // only waits for the reader queue can be taken, so it is no gap.
  logic [NUM_LINES-1:0] can_take;
  logic                 ahead_a;
  logic                 ahead_b;
  logic                 gap;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    assign can_take[line] = i_head_valid[line] && (i_head[line].seq <= i_next) &&
        (i_next < i_head[line].seq_end);
  end

  assign ahead_a = i_head_valid[LINE_A] && (i_head[LINE_A].seq > i_next);
  assign ahead_b = i_head_valid[LINE_B] && (i_head[LINE_B].seq > i_next);
  assign gap     = i_based && (can_take == '0) && (ahead_a || ahead_b);

  // SETTINGS
  // The bounds are stated for fixed settings, so a change starts every count again
  logic    settings_r;
  logic    recover_en_r;
  timer_t  arb_wait_r;
  timer_t  req_timeout_r;
  retry_t  req_retries_r;
  logic    settings_changed;
  cycles_t wait_bound;
  cycles_t stall_bound;
  cycles_t total_bound;

  always_ff @(posedge i_clk) begin
    recover_en_r  <= i_recover_en;
    arb_wait_r    <= i_arb_wait;
    req_timeout_r <= i_req_timeout;
    req_retries_r <= i_req_retries;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settings_r <= 1'b0;
    end else begin
      settings_r <= 1'b1;
    end
  end

  assign settings_changed = !settings_r || (i_recover_en != recover_en_r) ||
      (i_arb_wait != arb_wait_r) || (i_req_timeout != req_timeout_r) ||
      (i_req_retries != req_retries_r);

  // A REQ_TIMEOUT of 0 acts as 1, because every timeout takes a cycle
  cycles_t timeout_norm;

  assign timeout_norm = (i_req_timeout == '0) ? cycles_t'(1) : cycles_t'(i_req_timeout);
  assign wait_bound = cycles_t'(i_arb_wait) + cycles_t'(SLACK);
  assign stall_bound = (cycles_t'(i_req_retries) + 1'b1) * timeout_norm + cycles_t'(SLACK);
  assign total_bound = cycles_t'(i_arb_wait) + (cycles_t'(i_req_retries) + 1'b1) * timeout_norm +
      cycles_t'(TOTAL_SLACK);

  // CYCLE COUNTS
  // gap_cycles counts the cycles the gap has stood at the heads with N still,
  // stall_cycles those of them with the gap confirmed, and both_cycles those
  // with heads ahead on A and B. Each includes this cycle.
  seq_t    next_r;
  logic    moved;
  cycles_t gap_cycles_r;
  cycles_t stall_cycles_r;
  cycles_t both_cycles_r;
  cycles_t gap_cycles;
  cycles_t stall_cycles;
  cycles_t both_cycles;

  always_ff @(posedge i_clk) begin
    next_r <= i_next;
  end

  // Recovery loads its timers as a gap opens, is confirmed and moves N, so a
  // change of settings drops every count until the gap closes or N moves
  logic event_restart;
  logic settled_r;

  assign moved         = settings_r && (i_next != next_r);
  assign event_restart = moved || i_lost || i_flush || settings_changed || !settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else if (settings_changed) begin
      settled_r <= 1'b0;
    end else if (!gap || moved || i_lost || i_flush) begin
      settled_r <= 1'b1;
    end
  end

  // The first cycle of a gap counts as 1
  always_comb begin
    gap_cycles   = '0;
    stall_cycles = '0;
    both_cycles  = '0;
    if (gap) begin
      gap_cycles = event_restart ? cycles_t'(1) : gap_cycles_r + 1'b1;
      if (i_gap_confirmed) begin
        stall_cycles = event_restart ? cycles_t'(1) : stall_cycles_r + 1'b1;
      end
      if (ahead_a && ahead_b) begin
        both_cycles = event_restart ? cycles_t'(1) : both_cycles_r + 1'b1;
      end
    end
  end

  // Counts stop one above their bound, which is enough to fail it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_cycles_r   <= '0;
      stall_cycles_r <= '0;
      both_cycles_r  <= '0;
    end else begin
      gap_cycles_r   <= (gap_cycles > total_bound) ? total_bound + 1'b1 : gap_cycles;
      stall_cycles_r <= (stall_cycles > stall_bound) ? stall_bound + 1'b1 : stall_cycles;
      both_cycles_r  <= (both_cycles > cycles_t'(SLACK)) ? cycles_t'(SLACK) + 1'b1 : both_cycles;
    end
  end

  // RULES
  logic confirm_wait;
  logic confirm_both;
  logic stall;
  logic total;

  assign confirm_wait = !gap || (gap_cycles <= wait_bound) || i_gap_confirmed;
  assign confirm_both = !gap || (both_cycles <= cycles_t'(SLACK)) || i_gap_confirmed;
  assign stall        = stall_cycles <= stall_bound;
  assign total        = !gap || (gap_cycles <= total_bound);

  // RECOVERY STATE
  // Recovery follows the gap at the heads with a fixed lag. The decision
  // flags it by the 4th cycle, the gap opens by the 5th, and from then on the
  // wait, the progress timer and the retries left add up to the cycles still
  // allowed, the timer up to REQ_LAG cycles more. These invariants carry the
  // induction.
  cycles_t wait_norm;
  cycles_t stall_room;
  cycles_t lose_cycles_r;
  cycles_t lose_cycles;
  logic    live;
  logic    flagged;
  logic    opened;
  logic    waiting_ok;
  logic    confirmed_ok;
  logic    timers_ok;
  logic    lose_ok;

  assign wait_norm   = (i_arb_wait == '0) ? cycles_t'(1) : cycles_t'(i_arb_wait);
  assign stall_room  = (cycles_t'(i_req_retries) + 1'b1) * timeout_norm;

  assign live        = gap && settled_r && !settings_changed;
  assign lose_cycles = (live && i_lose && (gap_cycles >= 3)) ? lose_cycles_r + 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lose_cycles_r <= '0;
    end else begin
      lose_cycles_r <= (lose_cycles > 3) ? cycles_t'(4) : lose_cycles;
    end
  end

  // The head that set G is ahead, so it stays until N reaches it
  logic held_ahead;
  logic held_found;
  logic flag_found;

  assign held_found = (i_head_valid[LINE_A] && (i_head[LINE_A].seq >= i_gap_held)) ||
      (i_head_valid[LINE_B] && (i_head[LINE_B].seq >= i_gap_held));
  assign flag_found = (i_head_valid[LINE_A] && (i_head[LINE_A].seq >= i_gap_end)) ||
      (i_head_valid[LINE_B] && (i_head[LINE_B].seq >= i_gap_end));
  assign held_ahead = !settings_r || (!i_based && !i_gap_open && !i_stuck) ||
      (i_based && (!i_gap_open || (i_next >= i_gap_held) || held_found) &&
       (!i_stuck || ((i_gap_end > i_next) && flag_found)));

  assign flagged = !live || (gap_cycles < 4) ||
      (i_stuck && (!(ahead_a && ahead_b) || (both_cycles < 4) || i_both_ahead));
  assign opened = !live || (gap_cycles < 5) || i_gap_open;
  assign waiting_ok = !live || !i_gap_open || i_gap_confirmed || (gap_cycles < 2) ||
      ((32'(i_wait_left) < 32'(wait_norm)) && (cycles_t'(i_wait_left) + gap_cycles <= wait_norm + 4));
  assign confirmed_ok = !live || !i_gap_confirmed || (gap_cycles <= stall_cycles + wait_norm + 5);
  assign timers_ok = !live || !i_gap_confirmed || !i_recover_en || i_lose || (gap_cycles < 2) ||
      ((i_retries_left <= i_req_retries) && (32'(i_progress_left) < 32'(timeout_norm) + REQ_LAG) &&
      (stall_cycles + cycles_t'(i_progress_left) +
      cycles_t'(i_retries_left) * timeout_norm <= stall_room + 2 + cycles_t'(REQ_LAG)));
  assign lose_ok = (lose_cycles <= 2) && (!live || !i_gap_confirmed || !i_lose ||
      (stall_cycles <= stall_room + 2 + cycles_t'(REQ_LAG) + lose_cycles));

  // ASSERTIONS
  a_held_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_ahead);
  a_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flagged);
  a_opened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) opened);
  a_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_ok);
  a_confirmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirmed_ok);
  a_timers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timers_ok);
  a_lose :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lose_ok);
  a_confirm_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirm_wait);
  a_confirm_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirm_both);
  a_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall);
  a_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total);

  // COVERS
  // A loss counts as given up after the retries once every retry of the
  // stall has been sent, so a hold guard loss in the middle is not taken.
  logic   confirmed_r;
  retry_t retries_seen_r;
  logic   lost_after_retries;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirmed_r    <= 1'b0;
      retries_seen_r <= '0;
    end else begin
      confirmed_r <= i_gap_confirmed;
      if (!i_gap_confirmed || (stall_cycles == '0) || moved) begin
        retries_seen_r <= '0;
      end else if (i_count_retry) begin
        retries_seen_r <= retries_seen_r + 1'b1;
      end
    end
  end

  assign lost_after_retries = i_lost && confirmed_r && i_recover_en &&
      (retries_seen_r == i_req_retries);

  c_confirm_after_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      gap && i_gap_confirmed && !confirmed_r && !(ahead_a && ahead_b) && (i_arb_wait >= 2) &&
      (gap_cycles > cycles_t'(i_arb_wait)));
  c_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_retry);
  c_recovered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_recovered && i_recover_en);
  c_lost_after_retries :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost_after_retries &&
      (i_req_retries >= 1) && (i_req_timeout >= 2));
  c_stall_past_budget :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_retries >= 1) && (i_req_timeout >= 2) && (stall_cycles > stall_room));
  c_confirm_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      gap && i_gap_confirmed && !confirmed_r && (both_cycles != '0) &&
      (gap_cycles < cycles_t'(i_arb_wait)));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
