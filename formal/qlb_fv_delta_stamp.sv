// Stamps of one strike strictly increase at the delta port.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_delta_stamp
  import qlb_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input strike_t                                i_check_strike,
    // LANE INPUTS AND CDF OUTPUTS
    input logic        [NUM_LANES-1:0]            i_read_valid,  // parameter word out of the RAM
    input strike_t     [NUM_LANES-1:0]            i_read_strike,
    input ln_t         [NUM_LANES-1:0]            i_read_ln_s,
    input strike_prm_t [NUM_LANES-1:0]            i_read_prm,
    input logic        [NUM_LANES-1:0]            i_filter_valid,  // CDF result into the filter
    input strike_t     [NUM_LANES-1:0]            i_filter_strike,
    input delta_t      [NUM_LANES-1:0]            i_filter_call,
    // DELTA PORT
    input logic                                   i_dlt_tvalid,
    input logic                                   i_dlt_tready,
    input logic        [DLT_DATA_W-1:0]           i_dlt_tdata,
    input logic        [DLT_USER_W-1:0]           i_dlt_tuser
);

  localparam int KEY_STAGES = 10;  // stage 1 to the filter

`ifdef FORMAL
  localparam int NUM_CHECKED = 1;
`else
  localparam int NUM_CHECKED = NUM_STRIKES;
`endif
  localparam int SLOT_W = (NUM_CHECKED > 1) ? $clog2(NUM_CHECKED) : 1;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    ln_t         ln_s;
    strike_prm_t prm;
  } key_t;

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

  // EMITTED STAMPS
  // A strike moved to another book starts again, as in the dispatch rules
  dlt_lane_t [NUM_LANES-1:0] beat_lanes;
  dlt_user_t                 beat_user;
  logic      [NUM_LANES-1:0] beat_hit;
  logic      [NUM_LANES-1:0] beat_rises;
  logic                      emitted_r     [NUM_CHECKED];
  seq_t                      emitted_seq_r [NUM_CHECKED];
  gen_t                      emitted_gen_r [NUM_CHECKED];
  logic [3:0]                emitted_book_r[NUM_CHECKED];

  assign beat_lanes = i_dlt_tdata;
  assign beat_user  = i_dlt_tuser;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      slot_t slot;
      slot = slot_of(strike_t'(beat_lanes[l].strike));
      beat_hit[l] = i_dlt_tvalid && i_dlt_tready && beat_lanes[l].valid
          && (beat_lanes[l].strike == 12'(strike_t'(beat_lanes[l].strike)))
          && tracked(strike_t'(beat_lanes[l].strike), check_strike);
      beat_rises[l] = !beat_hit[l] || !emitted_r[slot] || (beat_user.book != emitted_book_r[slot])
          || (beat_user.seq > emitted_seq_r[slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_CHECKED; s++) begin
        emitted_r[s] <= 1'b0;
      end
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (beat_hit[l]) begin
          emitted_r[slot_of(strike_t'(beat_lanes[l].strike))] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (beat_hit[l]) begin
        emitted_seq_r[slot_of(strike_t'(beat_lanes[l].strike))] <= beat_user.seq;
        emitted_gen_r[slot_of(strike_t'(beat_lanes[l].strike))] <= beat_user.gen;
        emitted_book_r[slot_of(strike_t'(beat_lanes[l].strike))] <= beat_user.book;
      end
    end
  end

  // DATAPATH KEYS
  // The CDF output is cut in the proof. Each result of a strike is tied to
  // the previous one of the same strike when both came from the same ln S
  // and the same parameter word, which is what the real datapath gives.
  logic                              read_hit;
  logic [NUM_LANES-1:0]              read_same;
  key_t                              key_r     [NUM_CHECKED];
  logic                              key_seen_r[NUM_CHECKED];
  logic [KEY_STAGES:1][NUM_LANES-1:0] same_r;
  logic [NUM_LANES-1:0]              filter_hit;
  logic [NUM_LANES-1:0]              filter_same;
  delta_t                            call_r    [NUM_CHECKED];
  logic                              call_seen_r[NUM_CHECKED];

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      slot_t slot;
      key_t  key;
      slot = slot_of(i_read_strike[l]);
      key = '{ln_s: i_read_ln_s[l], prm: i_read_prm[l]};
      read_same[l] = i_read_valid[l] && tracked(i_read_strike[l], check_strike)
          && key_seen_r[slot] && (key == key_r[slot]);
      filter_hit[l] = i_filter_valid[l] && tracked(i_filter_strike[l], check_strike);
      filter_same[l] = !(filter_hit[l] && same_r[KEY_STAGES][l]
          && call_seen_r[slot_of(i_filter_strike[l])])
          || (i_filter_call[l] == call_r[slot_of(i_filter_strike[l])]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_r <= '0;
      for (int s = 0; s < NUM_CHECKED; s++) begin
        key_seen_r[s]  <= 1'b0;
        call_seen_r[s] <= 1'b0;
      end
    end else begin
      same_r <= {same_r[KEY_STAGES-1:1], read_same};
      for (int l = 0; l < NUM_LANES; l++) begin
        if (i_read_valid[l] && tracked(i_read_strike[l], check_strike)) begin
          key_seen_r[slot_of(i_read_strike[l])] <= 1'b1;
        end
        if (filter_hit[l]) begin
          call_seen_r[slot_of(i_filter_strike[l])] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_read_valid[l] && tracked(i_read_strike[l], check_strike)) begin
        key_r[slot_of(i_read_strike[l])] <= '{ln_s: i_read_ln_s[l], prm: i_read_prm[l]};
      end
      if (filter_hit[l]) begin
        call_r[slot_of(i_filter_strike[l])] <= i_filter_call[l];
      end
    end
  end

  // COVER POINTS
  logic second_hit;  // a later beat of a strike that has emitted
  logic new_gen_hit;  // and under another generation

  always_comb begin
    second_hit  = 1'b0;
    new_gen_hit = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      slot_t slot;
      slot = slot_of(strike_t'(beat_lanes[l].strike));
      if (beat_hit[l] && emitted_r[slot]) begin
        second_hit = 1'b1;
        if (beat_user.gen != emitted_gen_r[slot]) begin
          new_gen_hit = 1'b1;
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
  m_reset_once :
  assume property (@(posedge i_clk) !started_r || i_rst_n);
`endif

  m_same_call :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) filter_same == '1);

  a_stamp_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_rises == '1);

  c_second_emit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) second_hit);
  c_new_generation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) new_gen_hit);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
