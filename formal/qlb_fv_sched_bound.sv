// A strike found dirty when its refresh starts is dispatched within a bound.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_sched_bound
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
#(
    parameter int BOUND = 8,  // cycles from refresh start to the dispatch decision
    parameter int CHECK_STRIKE = 0  // simulation only, formal picks any
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_scmd_valid,
    input prm_wr_t                            i_prm_wr,
    input logic         [      NUM_FEEDS-1:0] i_scmd_empty,
    input book_vec_t                          i_restart,
    input book_vec_t                          i_force,
    input logic         [     NUM_BLOCKS-1:0] i_owner_valid,
    input book_t        [     NUM_BLOCKS-1:0] i_owner,
    input book_vec_t                          i_ready,
    input ln_t          [      NUM_BOOKS-1:0] i_ln_s,
    input book_vec_t                          i_bank,
    input logic         [    NUM_STRIKES-1:0] i_strike_valid,
    input rail_e        [    NUM_STRIKES-1:0] i_rail,
    input logic                               i_win_wr,
    input logic         [       CREDIT_W-1:0] i_credit,
    input dispatch_t                          i_dispatch,      // decided this cycle
    input dispatch_t                          i_dispatch_out,  // sent to the lanes
    input logic         [                1:0] i_dlt_credit,
    input lane_result_t [      NUM_LANES-1:0] i_result
);

  localparam int TIMER_W = $clog2(BOUND + 2);
  localparam int HELD_W = $clog2(DLT_FIFO_DEPTH + 1);

  // CHECKED STRIKE
  strike_t check_strike;

`ifdef FORMAL
  // An unreset flop that holds its value starts from any state, which makes
  // it the symbolic strike of the proof.
  strike_t any_strike_r;

  always_ff @(posedge i_clk) begin
    any_strike_r <= any_strike_r;
  end

  assign check_strike = any_strike_r;
`else
  // Simulation follows one strike, CHECK_STRIKE or +fv_bound_strike=N
  strike_t sim_strike;

  initial begin
    int strike;
    if (!$value$plusargs("fv_bound_strike=%d", strike)) begin
      strike = CHECK_STRIKE;
    end
    sim_strike = strike_t'(strike);
  end

  assign check_strike = sim_strike;
`endif

  // STRIKE STATE
  // Simulation reads the checked strike from unpacked copies of the ports.
  // A variable select straight on a packed port is built by Verilator as one
  // expression over the whole strike state, which took the C++ compiler
  // longer than the strike state itself.
  logic  check_valid;
  rail_e check_rail;

`ifdef FORMAL
  assign check_valid = i_strike_valid[check_strike];
  assign check_rail  = i_rail[check_strike];
`else
  logic  strike_valid[NUM_STRIKES];
  rail_e strike_rail [NUM_STRIKES];

  for (genvar s = 0; s < NUM_STRIKES; s++) begin : g_strike
    assign strike_valid[s] = i_strike_valid[s];
    assign strike_rail[s]  = i_rail[s];
  end

  assign check_valid = strike_valid[check_strike];
  assign check_rail  = strike_rail[check_strike];
`endif

  block_t check_block;
  book_t  check_book;
  logic   owned;

  assign check_block = check_strike[STRIKE_W-1:BSTRIKE_W];
  assign check_book  = i_owner[check_block];
  assign owned       = i_owner_valid[check_block] && check_valid;

  // SHADOW WINDOWS
  strike_win_t [1:0] win_r;
  logic        [1:0] win_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_known_r <= '0;
    end else if (i_win_wr && (i_prm_wr.strike == check_strike)) begin
      win_known_r[i_prm_wr.bank] <= 1'b1;
      win_r[i_prm_wr.bank]       <= i_prm_wr.win;
    end
  end

  // DIRTY RULE
  strike_win_t win;
  ln_t         ln_s;
  logic        in_window;
  logic        dirty;

  assign win = win_r[i_bank[check_book]];
  assign ln_s = i_ln_s[check_book];
  assign in_window = (ln_s >= win.lo) && (ln_s <= win.hi);
  assign dirty = owned && (in_window || (check_rail == RAIL_NONE)
      || ((check_rail == RAIL_LOW) && (ln_s > win.hi))
      || ((check_rail == RAIL_HIGH) && (ln_s < win.lo)));

  // OBLIGATION
  // A refresh starts the cycle after the restart, when the new ln S and bank
  // are in place. It is checked when it starts with no sched command waiting,
  // the window of the active bank known and every delta credit back in the
  // scheduler, which is the delta unit idle. A newer restart starts the count
  // again.
  logic               restart_r;
  logic               force_r;
  logic               start;
  logic               dispatched;
  logic               pending_r;
  logic               forced_r;
  logic               pending_nxt;
  logic               forced_nxt;
  logic [TIMER_W-1:0] timer_r;
  logic               credit_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= 1'b0;
      force_r   <= 1'b0;
    end else begin
      restart_r <= i_owner_valid[check_block] && i_restart[check_book];
      force_r   <= i_owner_valid[check_block] && i_force[check_book];
    end
  end

  always_comb begin
    dispatched = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_dispatch.valid && i_dispatch.lane[l].valid
          && (i_dispatch.lane[l].strike == check_strike)) begin
        dispatched = 1'b1;
      end
    end
  end

  assign start = restart_r && owned && i_ready[check_book] && (force_r || dirty)
      && win_known_r[i_bank[check_book]] && (i_scmd_empty == '1)
      && (i_credit == CREDIT_W'(DLT_FIFO_DEPTH));

  always_comb begin
    pending_nxt = pending_r;
    forced_nxt  = forced_r;
    if (restart_r) begin
      pending_nxt = start;
      forced_nxt  = start && force_r;
    end
    if (!owned || !i_ready[check_book] || !(forced_nxt || dirty) || dispatched) begin
      pending_nxt = 1'b0;
    end
`ifndef FORMAL
    // The testbench host does not keep quiet, so a wait it disturbs is dropped
    if (i_scmd_valid || i_prm_wr.valid) begin
      pending_nxt = 1'b0;
    end
`endif
  end

  logic               turn_wait;

`ifdef FORMAL
  assign credit_wait = 1'b0;
  assign turn_wait   = 1'b0;
`else
  // The bound holds for a delta consumer that drains, and the testbench consumer
  // can stall for any time, so cycles without a credit for every lane are not
  // counted in simulation.
  assign credit_wait = i_credit < CREDIT_W'(NUM_LANES);

  // TURNS OF OTHER BOOKS
  // The simulation bound is the dispatch time of one full chain, and the
  // lanes also serve other books, which can keep refreshing for as long as
  // their tokens come. A dispatch of another book is not counted when it is
  // that book's first turn since the checked book last sent, or the first
  // pair of a new refresh of it and the cycle before took no such pair.
  // A second turn of a book in one round is counted, so a book that is kept
  // from its turns still fails.
  book_vec_t served_r;  // books that had a turn since the checked book sent
  book_vec_t fresh_r;  // books restarted and not dispatched since
  logic      fresh_turn_r;
  logic      own_sent;
  logic      other_sent;
  logic      fresh_turn;

  assign own_sent   = i_dispatch.valid && (i_dispatch.book == check_book);
  assign other_sent = i_dispatch.valid && (i_dispatch.book != check_book);
  assign fresh_turn = other_sent && fresh_r[i_dispatch.book] && !fresh_turn_r;
  assign turn_wait  = other_sent && (fresh_turn || !served_r[i_dispatch.book]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      served_r     <= '0;
      fresh_r      <= '0;
      fresh_turn_r <= 1'b0;
    end else begin
      fresh_turn_r <= fresh_turn;
      for (int u = 0; u < NUM_BOOKS; u++) begin
        if (i_restart[u]) begin
          fresh_r[u] <= 1'b1;
        end else if (i_dispatch.valid && (i_dispatch.book == book_t'(u))) begin
          fresh_r[u] <= 1'b0;
        end
      end
      if (restart_r || own_sent) begin
        served_r <= '0;
      end else if (other_sent && !fresh_turn) begin
        served_r[i_dispatch.book] <= 1'b1;
      end
    end
  end
`endif

  // The timer holds the cycles since the start, so at the dispatch it is the wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      forced_r  <= 1'b0;
      timer_r   <= '0;
    end else begin
      pending_r <= pending_nxt;
      forced_r  <= forced_nxt;
      if (restart_r) begin
        timer_r <= TIMER_W'(1);
      end else if (timer_r != '1 && !credit_wait && !turn_wait) begin
        timer_r <= timer_r + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // From the start until the strike is dispatched the host pushes no sched
  // command and writes no parameter. The delta unit returns at most one
  // credit for each dispatch it holds, and its results come from the lane of
  // their parity.
  logic [HELD_W:0]   held_r;
  logic              env_quiet;
  logic              env_credit;
  logic              env_result;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (HELD_W + 1)'(i_dispatch_out.valid) - (HELD_W + 1)'(i_dlt_credit);
    end
  end

  assign env_quiet  = !(pending_r || (restart_r && start)) || (!i_scmd_valid && !i_prm_wr.valid);
  assign env_credit = (HELD_W + 1)'(i_dlt_credit) <= held_r;

  always_comb begin
    env_result = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_result[l].valid && (32'(i_result[l].strike[0]) != l)) begin
        env_result = 1'b0;
      end
    end
  end

  // ASSERTIONS
  // Left unguarded because Yosys reads with SYNTHESIS defined, and a checker
  // is never synthesized.
`ifdef FORMAL
  m_quiet :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_quiet);
`endif
  m_credit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_credit);
  m_result :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_result);

  a_dispatch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pending_r || (32'(timer_r) <= BOUND));

  // A block scanned again joins the slot where its older scan waits, and no
  // wait of the full bound is reached within the depth. The cover takes the
  // longest wait that is.
  c_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && dispatched && (32'(timer_r) == BOUND - 1));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
