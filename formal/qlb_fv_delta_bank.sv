// Every delta of a strike is computed from the newest host write of its bank, fixed for its generation.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_delta_bank
  import qlb_pkg::*;
#(
    parameter int LATENCY = 12  // dispatch to FIFO push
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    // HOST WRITES AT THE SCHEDULER
    input prm_wr_t                               i_prm_wr,
    input logic                                  i_prm_wr_done,
    input logic                                  i_prm_wr_ok,
    // SCHED TO DELTA
    input dispatch_t                             i_dispatch,
    input strike_evt_t                           i_strike_evt,
    input gen_t        [          NUM_BOOKS-1:0] i_gen,
    // LANE READ POINTS
    input logic        [          NUM_LANES-1:0] i_read_valid,   // parameter word out of the RAM
    input strike_prm_t [          NUM_LANES-1:0] i_read_prm,
    input logic        [          NUM_LANES-1:0] i_mult_valid,   // mantissa into the multiplier
    input logic        [NUM_LANES-1:0][INV_M_W-1:0] i_mult_inv_m,
    input logic        [          NUM_LANES-1:0] i_shift_valid,  // shift after the product
    input logic        [NUM_LANES-1:0][INV_SH_W-1:0] i_shift_sh,
    input logic        [          NUM_LANES-1:0] i_add_valid,    // c into the d1 sum
    input d1_t         [          NUM_LANES-1:0] i_add_c,
    // BEATS INTO THE OUTPUT FIFO
    input logic                                  i_push,
    input dlt_user_t                             i_push_user,
    input dlt_lane_t   [          NUM_LANES-1:0] i_push_lanes
);

  localparam int LAST_STAGE = 5;

`ifdef FORMAL
  localparam int NUM_CHECKED = 1;
`else
  localparam int NUM_CHECKED = NUM_STRIKES;
`endif
  localparam int SLOT_W = (NUM_CHECKED > 1) ? $clog2(NUM_CHECKED) : 1;

  typedef logic [SLOT_W-1:0] slot_t;

  // CHECKED STRIKES
  // Formal checks one symbolic strike, simulation every strike.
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

  // ACCEPTED PARAMETER WRITES
  // A write is answered the cycle after the scheduler takes it, and a
  // dispatch from the next cycle on reads the new word.
  logic  write_hit;
  slot_t write_slot;

  assign write_hit = i_prm_wr_done && i_prm_wr_ok && i_prm_wr.write_prm
      && tracked(i_prm_wr.strike, check_strike);
  assign write_slot = slot_of(i_prm_wr.strike);

  // SHADOW BANKS
  // The newest accepted write of each checked strike and bank
  strike_prm_t [1:0] shadow_r      [NUM_CHECKED];
  logic        [1:0] shadow_known_r[NUM_CHECKED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_CHECKED; s++) begin
        shadow_known_r[s] <= '0;
      end
    end else if (write_hit) begin
      shadow_known_r[write_slot][i_prm_wr.bank] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_hit) begin
      shadow_r[write_slot][i_prm_wr.bank] <= i_prm_wr.prm;
    end
  end

  // EXPECTED WORDS ALONG THE LANES
  logic        [LAST_STAGE:1][NUM_LANES-1:0] expect_valid_r;
  logic        [LAST_STAGE:1][NUM_LANES-1:0] expect_known_r;
  strike_prm_t [LAST_STAGE:1][NUM_LANES-1:0] expect_prm_r;
  logic        [NUM_LANES-1:0]               lane_hit;
  logic        [NUM_LANES-1:0]               lane_known;
  strike_prm_t [NUM_LANES-1:0]               lane_prm;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_hit[l] = i_dispatch.valid && i_dispatch.lane[l].valid
          && tracked(i_dispatch.lane[l].strike, check_strike);
      lane_known[l] = shadow_known_r[slot_of(i_dispatch.lane[l].strike)][i_dispatch.bank];
      lane_prm[l] = shadow_r[slot_of(i_dispatch.lane[l].strike)][i_dispatch.bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= '0;
    end else begin
      expect_valid_r <= {expect_valid_r[LAST_STAGE-1:1], lane_hit};
    end
  end

  always_ff @(posedge i_clk) begin
    expect_known_r <= {expect_known_r[LAST_STAGE-1:1], lane_known};
    expect_prm_r   <= {expect_prm_r[LAST_STAGE-1:1], lane_prm};
  end

  logic [NUM_LANES-1:0] read_ok;
  logic [NUM_LANES-1:0] mult_ok;
  logic [NUM_LANES-1:0] shift_ok;
  logic [NUM_LANES-1:0] add_ok;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      read_ok[l] = !expect_valid_r[1][l] || (i_read_valid[l]
          && (!expect_known_r[1][l] || (i_read_prm[l].ln_k == expect_prm_r[1][l].ln_k)));
      mult_ok[l] = !expect_valid_r[2][l] || (i_mult_valid[l]
          && (!expect_known_r[2][l] || (i_mult_inv_m[l] == expect_prm_r[2][l].inv_m)));
      shift_ok[l] = !expect_valid_r[4][l] || (i_shift_valid[l]
          && (!expect_known_r[4][l] || (i_shift_sh[l] == expect_prm_r[4][l].inv_sh)));
      add_ok[l] = !expect_valid_r[5][l] || (i_add_valid[l]
          && (!expect_known_r[5][l] || (i_add_c[l] == expect_prm_r[5][l].c)));
    end
  end

  // BEAT TAGS
  // The beat of a checked strike carries the bank and generation that chose its words
  logic [LATENCY:1][NUM_LANES-1:0] tag_valid_r;
  logic [LATENCY:1]                tag_bank_r;
  gen_t [LATENCY:1]                tag_gen_r;
  logic                            tags_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[LATENCY-1:1], lane_hit};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_bank_r <= {tag_bank_r[LATENCY-1:1], i_dispatch.bank};
    tag_gen_r  <= {tag_gen_r[LATENCY-1:1], i_dispatch.gen};
  end

  always_comb begin
    tags_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_push && i_push_lanes[l].valid
          && tracked(strike_t'(i_push_lanes[l].strike), check_strike)) begin
        if (!tag_valid_r[LATENCY][l] || (i_push_user.bank != tag_bank_r[LATENCY])
            || (i_push_user.gen != tag_gen_r[LATENCY])) begin
          tags_ok = 1'b0;
        end
      end
    end
  end

  // GENERATION RULE
  // Once a strike has been computed under a (book, bank, generation), no
  // later write of that bank may reach it under the same tags. A new add of
  // the strike or a new generation of the book opens a new period.
  logic [1:0] seen_r     [NUM_CHECKED];
  logic [1:0] moved_r    [NUM_CHECKED];
  book_t      seen_book_r[NUM_CHECKED][2];
  gen_t       seen_gen_r [NUM_CHECKED][2];
  logic       gen_ok;
  logic [NUM_CHECKED-1:0] added;

  always_comb begin
    for (int s = 0; s < NUM_CHECKED; s++) begin
      added[s] = 1'b0;
    end
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      strike_t strike;
      strike = {i_strike_evt.block, BSTRIKE_W'(j)};
      if (i_strike_evt.valid && i_strike_evt.alive && i_strike_evt.mask[j]
          && tracked(strike, check_strike)) begin
        added[slot_of(strike)] = 1'b1;
      end
    end
  end

  always_comb begin
    gen_ok = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      slot_t slot;
      logic  bank;
      slot = slot_of(i_dispatch.lane[l].strike);
      bank = i_dispatch.bank;
      if (lane_hit[l] && seen_r[slot][bank] && moved_r[slot][bank]
          && (seen_book_r[slot][bank] == i_dispatch.book)
          && (seen_gen_r[slot][bank] == i_dispatch.gen)) begin
        gen_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_CHECKED; s++) begin
        seen_r[s]  <= '0;
        moved_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_CHECKED; s++) begin
        for (int b = 0; b < 2; b++) begin
          if (added[s] || (i_gen[seen_book_r[s][b]] != seen_gen_r[s][b])) begin
            seen_r[s][b] <= 1'b0;
          end
        end
      end
      if (write_hit) begin
        moved_r[write_slot][i_prm_wr.bank] <= 1'b1;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_hit[l]) begin
          seen_r[slot_of(i_dispatch.lane[l].strike)][i_dispatch.bank]  <= 1'b1;
          moved_r[slot_of(i_dispatch.lane[l].strike)][i_dispatch.bank] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_hit[l]) begin
        seen_book_r[slot_of(i_dispatch.lane[l].strike)][i_dispatch.bank] <= i_dispatch.book;
        seen_gen_r[slot_of(i_dispatch.lane[l].strike)][i_dispatch.bank]  <= i_dispatch.gen;
      end
    end
  end

  // COVER POINTS
  logic checked_read;  // a known c word reaches the d1 sum
  logic checked_swap;  // and after a bank swap

  always_comb begin
    checked_read = 1'b0;
    checked_swap = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (expect_valid_r[LAST_STAGE][l] && expect_known_r[LAST_STAGE][l]) begin
        checked_read = 1'b1;
        if (tag_gen_r[LAST_STAGE] != '0) begin
          checked_swap = 1'b1;
        end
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
`endif

  a_read_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ok == '1);
  a_mult_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mult_ok == '1);
  a_shift_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_ok == '1);
  a_add_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) add_ok == '1);
  a_beat_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tags_ok);
  a_one_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_ok);

  c_checked_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) checked_read);
  c_checked_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) checked_swap);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
