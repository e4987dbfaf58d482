// Dispatches of one strike leave the scheduler in stamp order.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_sched_order
  import qlb_pkg::*;
#(
    parameter bit AS_ASSUMPTION = 1'b0  // the rules as the environment of the delta unit
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input strike_t     i_check_strike,
    input dispatch_t   i_dispatch,
    input strike_evt_t i_strike_evt,
    input prm_wr_t     i_lane_prm_wr
);

`ifdef FORMAL
  localparam int NUM_CHECKED = 1;
`else
  localparam int NUM_CHECKED = NUM_STRIKES;
`endif
  localparam int SLOT_W = (NUM_CHECKED > 1) ? $clog2(NUM_CHECKED) : 1;

  typedef logic [SLOT_W-1:0] slot_t;

  // CHECKED STRIKES
  // Formal checks the one symbolic strike given by the harness, simulation
  // every strike.
  strike_t check_strike;

`ifdef FORMAL
  assign check_strike = i_check_strike;
`else
  assign check_strike = '0;
`endif

  function automatic logic tracked(strike_t strike, strike_t checked);
`ifdef FORMAL
    return strike == checked;
`else
    return 1'b1;
`endif
  endfunction

  function automatic slot_t slot_of(strike_t strike);
`ifdef FORMAL
    return '0;
`else
    return slot_t'(strike);
`endif
  endfunction

  // STRIKE EVENTS AND WRITES
  logic [NUM_CHECKED-1:0] event_hit;
  logic [NUM_CHECKED-1:0] write_hit;

  always_comb begin
    event_hit = '0;
    write_hit = '0;
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      strike_t strike;
      strike = {i_strike_evt.block, BSTRIKE_W'(j)};
      if (i_strike_evt.valid && i_strike_evt.mask[j] && tracked(strike, check_strike)) begin
        event_hit[slot_of(strike)] = 1'b1;
      end
    end
    if (i_lane_prm_wr.valid && tracked(i_lane_prm_wr.strike, check_strike)) begin
      write_hit[slot_of(i_lane_prm_wr.strike)] = 1'b1;
    end
  end

  // LAST DISPATCH OF EACH STRIKE
  logic [NUM_CHECKED-1:0] alive_r;
  logic [NUM_CHECKED-1:0] dispatched_r;
  logic [NUM_CHECKED-1:0] added_r;  // added since its last dispatch
  logic [1:0]             written_r  [NUM_CHECKED];  // bank written since its last dispatch
  seq_t                   stamp_r    [NUM_CHECKED];
  ln_t                    ln_s_r     [NUM_CHECKED];
  logic                   bank_r     [NUM_CHECKED];
  book_t                  book_r     [NUM_CHECKED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r      <= '0;
      dispatched_r <= '0;
      added_r      <= '0;
      for (int s = 0; s < NUM_CHECKED; s++) begin
        written_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_CHECKED; s++) begin
        if (event_hit[s]) begin
          alive_r[s] <= i_strike_evt.alive;
          added_r[s] <= added_r[s] || i_strike_evt.alive;
        end
        if (write_hit[s]) begin
          written_r[s][i_lane_prm_wr.bank] <= 1'b1;
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (i_dispatch.valid && i_dispatch.lane[l].valid
            && tracked(i_dispatch.lane[l].strike, check_strike)) begin
          dispatched_r[slot_of(i_dispatch.lane[l].strike)] <= 1'b1;
          added_r[slot_of(i_dispatch.lane[l].strike)]      <= 1'b0;
          // A write of the dispatch cycle lands after its read
          written_r[slot_of(i_dispatch.lane[l].strike)]    <= '0;
          if (write_hit[slot_of(i_dispatch.lane[l].strike)]) begin
            written_r[slot_of(i_dispatch.lane[l].strike)][i_lane_prm_wr.bank] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_dispatch.valid && i_dispatch.lane[l].valid
          && tracked(i_dispatch.lane[l].strike, check_strike)) begin
        stamp_r[slot_of(i_dispatch.lane[l].strike)] <= i_dispatch.stamp;
        ln_s_r[slot_of(i_dispatch.lane[l].strike)]  <= i_dispatch.ln_s;
        bank_r[slot_of(i_dispatch.lane[l].strike)]  <= i_dispatch.bank;
        book_r[slot_of(i_dispatch.lane[l].strike)]  <= i_dispatch.book;
      end
    end
  end

  // RULES
  // Stamps of a strike never fall while it stays with one book, and the first
  // dispatch after an add has a newer one. A strike changes book only through
  // an add, and then starts again, because its stamps count the sequences of
  // the new book's feed. Only that dispatch forces its result out. A strike is
  // dispatched only in its chain and never in the cycle of its own add or
  // removal. Two dispatches with one stamp carry one ln S and one bank, and no
  // write of that bank reaches the lanes between them, so they compute one delta.
  logic again;  // a later dispatch of a strike with the same book
  logic readded;  // a dispatch of a strike added again since its last one
  logic order_ok;
  logic book_ok;
  logic parity_ok;
  logic live_ok;
  logic force_ok;
  logic same_ok;

  always_comb begin
    again     = 1'b0;
    readded   = 1'b0;
    order_ok  = 1'b1;
    book_ok   = 1'b1;
    parity_ok = 1'b1;
    live_ok   = 1'b1;
    force_ok = 1'b1;
    same_ok  = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      slot_t slot;
      logic  added;
      logic  same_book;
      slot  = slot_of(i_dispatch.lane[l].strike);
      added = added_r[slot] || (event_hit[slot] && i_strike_evt.alive);
      same_book = dispatched_r[slot] && (book_r[slot] == i_dispatch.book);
      if (i_dispatch.valid && i_dispatch.lane[l].valid && (32'(i_dispatch.lane[l].strike[0]) != l))
      begin
        parity_ok = 1'b0;
      end
      if (i_dispatch.valid && i_dispatch.lane[l].valid
          && tracked(i_dispatch.lane[l].strike, check_strike)) begin
        if (same_book && ((i_dispatch.stamp < stamp_r[slot])
            || (added && (i_dispatch.stamp == stamp_r[slot])))) begin
          order_ok = 1'b0;
        end
        if (same_book) begin
          again = 1'b1;
        end
        if (dispatched_r[slot] && added) begin
          readded = 1'b1;
        end
        if (dispatched_r[slot] && !same_book && !added) begin
          book_ok = 1'b0;
        end
        if (!alive_r[slot] || event_hit[slot]) begin
          live_ok = 1'b0;
        end
        if (i_dispatch.lane[l].force_emit && !added) begin
          force_ok = 1'b0;
        end
        if (same_book && !added && (i_dispatch.stamp == stamp_r[slot])
            && ((i_dispatch.ln_s != ln_s_r[slot]) || (i_dispatch.bank != bank_r[slot])
            || written_r[slot][i_dispatch.bank])) begin
          same_ok = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  // Left unguarded because Yosys reads with SYNTHESIS defined, and a checker
  // is never synthesized.
  if (AS_ASSUMPTION) begin : g_assume
    m_stamp_order :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
    m_one_book :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) book_ok);
    m_lane_parity :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) parity_ok);
    m_chain_only :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) live_ok);
    m_force_first :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) force_ok);
    m_same_stamp :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) same_ok);
  end else begin : g_assert
    a_stamp_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
    a_one_book :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) book_ok);
    a_lane_parity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) parity_ok);
    a_chain_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_ok);
    a_force_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) force_ok);
    a_same_stamp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) same_ok);

    c_again :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) again);
    c_readded :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) readded);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
