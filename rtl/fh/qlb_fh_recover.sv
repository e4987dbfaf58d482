// Gap tracking, retransmission requests, retries and loss requests.
module qlb_fh_recover
  import qlb_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CONFIGURATION
    input logic        i_flush,
    input logic        i_recover_en,
    input timer_t      i_arb_wait,
    input timer_t      i_req_timeout,
    input retry_t      i_req_retries,
    input count_t      i_req_max,
    input high_water_t i_high_water,

    // HELD ON A AND B
    input held_t [1:0] i_held_words,
    input held_t [1:0] i_held_desc,

    // ARBITER
    input  logic i_based,
    input  seq_t i_next,
    input  logic i_moved,
    input  logic i_stuck,
    input  logic i_both_ahead,
    input  seq_t i_gap_end,
    output logic o_lose,
    input  logic i_lost,

    // REQUESTS
    output logic                  o_req_tvalid,
    input  logic                  i_req_tready,
    output logic [REQ_DATA_W-1:0] o_req_tdata,

    // STATUS AND COUNTS
    output logic o_gap_open,
    output logic o_gap_confirmed,
    output logic o_count_request,
    output logic o_count_retry,
    output logic o_count_recovered
);

  localparam int DESC_LIMIT = LINE_WORDS / 4 * 3 / 4;  // three quarters of the descriptor FIFO
  localparam int FRESH_W = 2;  // change history, one cycle short of the request pipeline
  localparam int REQ_LAG = FRESH_W + 1;  // cycles from a change of N or G to fresh request fields

  // Request beat
  typedef struct packed {
    count_t count;
    seq_t   first;
  } req_t;

  function automatic timer_t timer_load(timer_t cycles);
    return (cycles == '0) ? '0 : cycles - 1'b1;
  endfunction

  // The timer load of a confirmation or a move of N, REQ_LAG cycles longer and
  // saturating
  function automatic timer_t progress_load(timer_t cycles);
    timer_t base;
    base = timer_load(cycles);
    return (base > timer_t'('1) - timer_t'(REQ_LAG)) ? '1 : base + timer_t'(REQ_LAG);
  endfunction

  // GAP
  logic lose_r;
  logic open_r;
  logic open_nxt;
  logic confirmed_r;
  logic confirmed_nxt;
  seq_t gap_r;
  logic gap_write;
  logic gap_write_r;
  logic reached;
  logic gap_falls;
  logic opening;
  logic closing;
  logic confirm;
  logic recovered;

  assign reached       = open_r && (i_next >= gap_r);
  assign gap_falls     = (i_gap_end < gap_r);
  assign closing       = open_r && (i_flush || i_lost || reached);
  assign opening       = !open_r && i_stuck && i_based && !i_flush;
  // A write as the gap closes is harmless and keeps the close compare off the enable
  assign gap_write     = opening || (open_r && i_stuck && gap_falls);
  assign recovered     = closing && confirmed_r && reached && !i_lost && !i_flush;

  assign open_nxt      = opening || (open_r && !closing);
  assign confirmed_nxt = open_nxt && (confirmed_r || confirm);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      confirmed_r <= 1'b0;
      gap_write_r <= 1'b0;
      gap_r       <= '0;
    end else begin
      open_r      <= open_nxt;
      confirmed_r <= confirmed_nxt;
      gap_write_r <= gap_write;
      if (gap_write) begin
        gap_r <= i_gap_end;
      end
    end
  end

  // CONFIRMATION
  timer_t wait_left_r;
  logic   waiting;

  // A head that waits only for the reader queue is no gap, so the wait and the
  // progress timer start over while the last decision found one.
  assign waiting = open_r && !i_stuck;
  assign confirm = open_r && !confirmed_r && !closing && i_stuck &&
      (i_both_ahead || ((wait_left_r == '0) && !i_moved));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_left_r <= '0;
    end else if (opening || (open_r && i_moved) || waiting) begin
      wait_left_r <= timer_load(i_arb_wait);
    end else if (open_r && (wait_left_r != '0)) begin
      wait_left_r <= wait_left_r - 1'b1;
    end
  end

  // PROGRESS TIMER AND RETRIES
  logic   recovering;
  logic   timeout;
  logic   retry;
  logic   give_up;
  timer_t progress_left_r;
  retry_t retries_left_r;

  // The close is left out to keep the 64-bit compare off the request enables. A
  // close always comes with a move or a flush, and both hold the request back.
  assign recovering = confirmed_r && i_recover_en && !lose_r;
  assign timeout    = recovering && !i_moved && !waiting && (progress_left_r == '0);
  assign retry      = timeout && (retries_left_r != '0);
  assign give_up    = timeout && (retries_left_r == '0);

  // The first timeout after a confirmation or a move of N comes REQ_LAG cycles
  // late, so the request that they send leaves ahead of it even at a
  // REQ_TIMEOUT of 1. A retry finds the fields fresh and leaves the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      progress_left_r <= '0;
      retries_left_r  <= '0;
    end else begin
      if (confirm || (recovering && (i_moved || waiting))) begin
        progress_left_r <= progress_load(i_req_timeout);
      end else if (retry) begin
        progress_left_r <= timer_load(i_req_timeout);
      end else if (recovering && (progress_left_r != '0)) begin
        progress_left_r <= progress_left_r - 1'b1;
      end
      if (confirm || (recovering && (i_moved || waiting))) begin
        retries_left_r <= i_req_retries;
      end else if (retry) begin
        retries_left_r <= retries_left_r - 1'b1;
      end
    end
  end

  // LOSS REQUEST
  logic hold_full;
  logic lose_set;

  always_comb begin
    hold_full = 1'b0;
    for (int line = 0; line < 2; line++) begin
      if ((HIGH_WATER_W'(i_held_words[line]) > i_high_water) ||
          (i_held_desc[line] > held_t'(DESC_LIMIT))) begin
        hold_full = 1'b1;
      end
    end
  end

  // Clearing RECOVER during a confirmed gap gives it up at once
  assign lose_set = (open_r && hold_full) || (confirm && !i_recover_en) ||
      (confirmed_r && !i_recover_en) || give_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lose_r <= 1'b0;
    end else begin
      lose_r <= !closing && (lose_r || lose_set);
    end
  end

  assign o_lose = lose_r;

  // REQUEST PIPELINE
  // Runs every cycle on the current N and G, and its result is used only once
  // neither has changed for as many cycles as it is deep.
  seq_t                 pipe_diff_r;
  seq_t                 pipe_next_r;
  count_t               pipe_len_r;
  seq_t                 pipe_len_next_r;
  req_t                 pipe_req_r;
  seq_t                 pipe_end_r;
  count_t               max_len;
  logic                 diff_short;
  logic   [FRESH_W-1:0] stale_r;
  logic                 change;
  logic                 fresh;

  assign max_len    = (i_req_max == '0) ? count_t'(1) : i_req_max;
  assign diff_short = (pipe_diff_r[SEQ_W-1:COUNT_W] == '0) && (pipe_diff_r[COUNT_W-1:0] < max_len);

  always_ff @(posedge i_clk) begin
    pipe_diff_r      <= gap_r - i_next;
    pipe_next_r      <= i_next;
    pipe_len_r       <= diff_short ? pipe_diff_r[COUNT_W-1:0] : max_len;
    pipe_len_next_r  <= pipe_next_r;
    pipe_req_r.first <= pipe_len_next_r;
    pipe_req_r.count <= pipe_len_r;
    pipe_end_r       <= pipe_len_next_r + SEQ_W'(pipe_len_r);
  end

  assign change = i_moved || gap_write_r;
  assign fresh  = !change && (stale_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '1;
    end else begin
      stale_r <= {stale_r[FRESH_W-2:0], change};
    end
  end

  // REQUESTS
  logic req_due_r;
  logic req_due_retry_r;
  logic req_end_valid_r;
  seq_t req_end_r;
  logic req_valid_r;
  req_t req_r;
  logic req_retry_r;
  logic req_moves;
  logic issue;
  logic next_chunk;

  assign req_moves = req_valid_r && i_req_tready;
  assign issue = req_due_r && fresh && recovering && !i_flush && (!req_valid_r || i_req_tready);
  assign next_chunk = recovering && req_end_valid_r && !issue && (i_next >= req_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_due_r       <= 1'b0;
      req_due_retry_r <= 1'b0;
      req_end_valid_r <= 1'b0;
    end else if (closing || !confirmed_r) begin
      req_due_r       <= confirm && i_recover_en;
      req_due_retry_r <= 1'b0;
      req_end_valid_r <= 1'b0;
    end else if (issue) begin
      // A retry in the cycle of an issue is the next request
      req_due_r       <= retry;
      req_due_retry_r <= retry;
      req_end_valid_r <= 1'b1;
    end else begin
      req_due_r       <= req_due_r || next_chunk || retry;
      req_due_retry_r <= req_due_retry_r || retry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_end_r <= pipe_end_r;
    end
  end

  // The beat stays until it moves, also across a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_retry_r <= 1'b0;
      req_r       <= '0;
    end else if (issue) begin
      req_valid_r <= 1'b1;
      req_retry_r <= req_due_retry_r;
      req_r       <= pipe_req_r;
    end else if (req_moves) begin
      req_valid_r <= 1'b0;
    end
  end

  assign o_req_tvalid = req_valid_r;
  assign o_req_tdata  = req_r;

  // STATUS AND COUNTS
  logic count_request_r;
  logic count_retry_r;
  logic count_recovered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_request_r   <= 1'b0;
      count_retry_r     <= 1'b0;
      count_recovered_r <= 1'b0;
    end else begin
      count_request_r   <= req_moves;
      count_retry_r     <= req_moves && req_retry_r;
      count_recovered_r <= recovered;
    end
  end

  assign o_gap_open        = open_r;
  assign o_gap_confirmed   = confirmed_r;
  assign o_count_request   = count_request_r;
  assign o_count_retry     = count_retry_r;
  assign o_count_recovered = count_recovered_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_tvalid && !i_req_tready |=> o_req_tvalid && $stable(
      o_req_tdata
  ))
  else $error("qlb_fh_recover: request beat changed before it moved");
  a_req_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> pipe_req_r.count != '0)
  else $error("qlb_fh_recover: request for no messages");
  a_req_in_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (pipe_req_r.first == i_next) && (pipe_end_r <= gap_r))
  else $error("qlb_fh_recover: request outside the gap");
  a_gap_above_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) opening |-> i_gap_end > i_next)
  else $error("qlb_fh_recover: gap opened at or below N");
  a_gap_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r && open_nxt |=> gap_r <= $past(
      gap_r
  ))
  else $error("qlb_fh_recover: gap end rose while open");
  a_confirmed_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirmed_r |-> open_r)
  else $error("qlb_fh_recover: confirmed with no gap");
  a_lose_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lose |-> open_r)
  else $error("qlb_fh_recover: loss asked with no gap");
  a_lose_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lose && !i_lost && !i_flush && !reached |=> o_lose)
  else $error("qlb_fh_recover: loss request withdrawn");
  a_lose_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_lost || reached) |=> !o_lose)
  else $error("qlb_fh_recover: loss request held past its end");
  a_no_issue_at_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !closing)
  else $error("qlb_fh_recover: request issued as the gap closes");
  a_retry_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry |-> retries_left_r != '0)
  else $error("qlb_fh_recover: retry with no budget");
`endif

endmodule
