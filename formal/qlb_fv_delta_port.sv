// A dispatched strike is decided 12 cycles later and its beat leaves the port within the FIFO wait.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_delta_port
  import qlb_pkg::*;
#(
    parameter int LATENCY = 12,  // dispatch to the filter output
    parameter int READY_GAP = 4  // i_dlt_tready is high at least once in this many cycles
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_watch,  // formal: free choice of the dispatch
    input dispatch_t                            i_dispatch,
    input logic         [      NUM_LANES-1:0] i_stage_valid,  // lane results at the filter output
    input logic         [      NUM_LANES-1:0] i_stage_emit,
    input lane_result_t [      NUM_LANES-1:0] i_stage_result,
    input logic                                 i_push,
    input logic                                 i_dlt_tvalid,
    input logic                                 i_dlt_tready,
    input logic         [     DLT_DATA_W-1:0] i_dlt_tdata,
    input logic         [                1:0] i_dlt_credit
);

  localparam int AGE_W = $clog2(LATENCY + 1);
  localparam int COUNT_W = $clog2(DLT_FIFO_DEPTH + 1);
  localparam int WAIT_W = $clog2(READY_GAP * (DLT_FIFO_DEPTH + 1) + 1);
  localparam int GAP_W = $clog2(READY_GAP + 1);

  // DELTA FIFO OCCUPANCY
  logic               pop;
  logic [COUNT_W-1:0] count_r;

  assign pop = i_dlt_tvalid && i_dlt_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  // ENVIRONMENT
  // The consumer takes a beat at least once in every READY_GAP cycles.
  // Dispatches put even strikes in lane 0 and odd ones in lane 1, and each
  // takes one of the DLT_FIFO_DEPTH credits that the unit returns.
  logic [GAP_W-1:0]   low_r;
  logic [COUNT_W-1:0] credit_r;
  logic               env_ready;
  logic               env_parity;
  logic               env_credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= COUNT_W'(DLT_FIFO_DEPTH);
    end else begin
      credit_r <= credit_r - COUNT_W'(i_dispatch.valid) + COUNT_W'(i_dlt_credit);
    end
  end

  assign env_credit = !i_dispatch.valid || (credit_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= '0;
    end else begin
      low_r <= i_dlt_tready ? '0 : low_r + 1'b1;
    end
  end

  assign env_ready = i_dlt_tready || (32'(low_r) < READY_GAP - 1);

  always_comb begin
    env_parity = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_dispatch.valid && i_dispatch.lane[l].valid && (32'(i_dispatch.lane[l].strike[0]) != l))
      begin
        env_parity = 1'b0;
      end
    end
  end

  // WATCHED DISPATCH
  // One lane of one dispatch is followed at a time. Formal picks it freely,
  // simulation takes the next one whenever the last has left.
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_LANE,
    WATCH_PORT
  } watch_e;

  watch_e             watch_r;
  logic               lane_r;
  strike_t            strike_r;
  logic [AGE_W-1:0]   age_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [COUNT_W-1:0] ahead_push_r;
  logic [WAIT_W-1:0]  wait_r;
  logic               take;
  logic               take_lane;
  logic               decided;
  logic               emitted;
  logic               left;

  always_comb begin
    take_lane = i_dispatch.lane[0].valid ? 1'b0 : 1'b1;
    if (i_dispatch.lane[0].valid && i_dispatch.lane[1].valid) begin
      take_lane = i_watch;
    end
  end

`ifdef FORMAL
  assign take = (watch_r == WATCH_IDLE) && i_dispatch.valid && i_watch
      && (i_dispatch.lane[0].valid || i_dispatch.lane[1].valid);
`else
  assign take = (watch_r == WATCH_IDLE) && i_dispatch.valid
      && (i_dispatch.lane[0].valid || i_dispatch.lane[1].valid);
`endif

  assign decided = (watch_r == WATCH_LANE) && (32'(age_r) == LATENCY);
  assign emitted = decided && i_stage_emit[lane_r];
  assign left    = (watch_r == WATCH_PORT) && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= WATCH_IDLE;
    end else begin
      case (watch_r)
        WATCH_IDLE: if (take) watch_r <= WATCH_LANE;
        WATCH_LANE: if (decided) watch_r <= emitted ? WATCH_PORT : WATCH_IDLE;
        // A consumer that stalls past the gap ends the watch, which only a
        // simulation can meet
        WATCH_PORT: if (left || !env_ready) watch_r <= WATCH_IDLE;
        default: watch_r <= WATCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      lane_r   <= take_lane;
      strike_r <= i_dispatch.lane[take_lane].strike;
    end
    age_r <= take ? AGE_W'(1) : age_r + 1'b1;
    if (emitted) begin
      ahead_r      <= count_r - COUNT_W'(pop);
      ahead_push_r <= count_r - COUNT_W'(pop);
      wait_r       <= WAIT_W'(1);
    end else begin
      if (pop && (ahead_r != '0)) begin
        ahead_r <= ahead_r - 1'b1;
      end
      if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  // CHECKS
  dlt_lane_t [NUM_LANES-1:0] beat_lanes;
  logic                      decided_ok;
  logic                      beat_ok;
  logic                      wait_ok;

  assign beat_lanes = i_dlt_tdata;
  assign decided_ok = !decided || (i_stage_valid[lane_r]
      && (i_stage_result[lane_r].strike == strike_r));
  assign beat_ok = !left || (beat_lanes[lane_r].valid
      && (beat_lanes[lane_r].strike == 12'(strike_r)));
  assign wait_ok = (watch_r != WATCH_PORT)
      || (32'(wait_r) <= READY_GAP * (32'(ahead_push_r) + 1));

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

`ifdef FORMAL
  m_ready :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_ready);
`endif
  m_parity :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_parity);
  m_credit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_credit);

  a_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decided_ok);
  a_port_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_ok);
  a_port_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_ok);

  c_port_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      left && (ahead_push_r == '0) && (32'(wait_r) == READY_GAP));
  c_port_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      left && (32'(ahead_push_r) == 1) && (32'(wait_r) == 2 * READY_GAP - 1));
  c_unchanged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decided && !emitted);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
