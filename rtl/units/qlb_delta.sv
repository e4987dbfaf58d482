// Two delta lanes, change filter and the delta output stream.
module qlb_delta
  import qlb_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  dispatch_t                     i_dispatch,
    input  prm_wr_t                       i_prm_wr,
    input  strike_evt_t                   i_strike_evt,
    output lane_result_t [ NUM_LANES-1:0] o_result,
    // DELTA STREAM
    output logic                          o_dlt_tvalid,
    input  logic                          i_dlt_tready,
    output logic         [DLT_DATA_W-1:0] o_dlt_tdata,
    output logic         [DLT_USER_W-1:0] o_dlt_tuser,
    output logic         [           1:0] o_dlt_credit
);

  localparam int DISPATCH_ID_W = 4;
  localparam int OUT_STAGE = 12;  // lane results leave their filters in this cycle
  localparam int BEAT_W = DLT_DATA_W + DLT_USER_W;
  localparam int FIFO_CNT_W = $clog2(DLT_FIFO_DEPTH + 1);

  typedef struct packed {
    book_t                    book;
    logic                     bank;
    gen_t                     gen;
    seq_t                     stamp;
    logic [DISPATCH_ID_W-1:0] dispatch_id;
  } meta_t;

  // DISPATCH ID
  logic [DISPATCH_ID_W-1:0] dispatch_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dispatch_id_r <= '0;
    end else if (i_dispatch.valid) begin
      dispatch_id_r <= dispatch_id_r + 1'b1;
    end
  end

  // DISPATCH PIPELINE
  meta_t               meta_r       [1:OUT_STAGE];
  logic  [OUT_STAGE:1] meta_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_valid_r <= '0;
    end else begin
      meta_valid_r <= {meta_valid_r[OUT_STAGE-1:1], i_dispatch.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dispatch.valid) begin
      meta_r[1].book <= i_dispatch.book;
      meta_r[1].bank <= i_dispatch.bank;
      meta_r[1].gen <= i_dispatch.gen;
      meta_r[1].stamp <= i_dispatch.stamp;
      meta_r[1].dispatch_id <= dispatch_id_r;
    end
    for (int k = 2; k <= OUT_STAGE; k++) begin
      if (meta_valid_r[k-1]) begin
        meta_r[k] <= meta_r[k-1];
      end
    end
  end

  // LANES
  lane_req_t                     lane_req        [NUM_LANES];
  logic                          lane_emit       [NUM_LANES];
  delta_t                        lane_call       [NUM_LANES];
  delta_t                        lane_put        [NUM_LANES];
  logic                          lane_stage_valid[NUM_LANES];
  logic      [DISPATCH_ID_W-1:0] lane_dispatch_id[NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    always_comb begin
      lane_req[l]       = i_dispatch.lane[l];
      lane_req[l].valid = i_dispatch.valid && i_dispatch.lane[l].valid;
    end

    qlb_delta_lane #(
        .LANE(l),
        .DISPATCH_ID_W(DISPATCH_ID_W)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (lane_req[l]),
        .i_bank       (i_dispatch.bank),
        .i_ln_s       (i_dispatch.ln_s),
        .i_dispatch_id(dispatch_id_r),
        .i_prm_wr     (i_prm_wr),
        .i_strike_evt (i_strike_evt),
        .o_result     (o_result[l]),
        .o_emit       (lane_emit[l]),
        .o_call       (lane_call[l]),
        .o_put        (lane_put[l]),
        .o_stage_valid(lane_stage_valid[l]),
        .o_dispatch_id(lane_dispatch_id[l])
    );
  end

  // BEAT ASSEMBLY
  dlt_lane_t [NUM_LANES-1:0] beat_lanes;
  dlt_user_t                 beat_user;
  logic                      push;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      beat_lanes[l] = '0;
      if (lane_emit[l]) begin
        beat_lanes[l].valid  = 1'b1;
        beat_lanes[l].strike = 12'(o_result[l].strike);
        beat_lanes[l].put    = lane_put[l];
        beat_lanes[l].call   = lane_call[l];
      end
    end
    beat_user      = '0;
    beat_user.bank = meta_r[OUT_STAGE].bank;
    beat_user.gen  = meta_r[OUT_STAGE].gen;
    beat_user.book = 4'(meta_r[OUT_STAGE].book);
    beat_user.seq  = meta_r[OUT_STAGE].stamp;
    push           = lane_emit[0] || lane_emit[1];
  end

  // OUTPUT FIFO
  logic [    BEAT_W-1:0] fifo_data;
  logic                  fifo_empty;
  logic                  fifo_full;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic                  pop;

  assign pop = o_dlt_tvalid && i_dlt_tready;

  qlb_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DLT_FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data ({beat_user, beat_lanes}),
      .i_pop  (pop),
      .o_data (fifo_data),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign o_dlt_tvalid = !fifo_empty;
  assign o_dlt_tdata  = fifo_data[DLT_DATA_W-1:0];
  assign o_dlt_tuser  = fifo_data[BEAT_W-1:DLT_DATA_W];

  // CREDITS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dlt_credit <= '0;
    end else begin
      o_dlt_credit <= 2'(pop) + 2'(meta_valid_r[OUT_STAGE] && !push);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Credits held here: dispatches in the lanes, beats in the FIFO and credits on their way back
  int held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 0;
    end else begin
      held_r <= held_r + int'(i_dispatch.valid) - int'(o_dlt_credit);
    end
  end

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= DLT_FIFO_DEPTH)
  else $error("qlb_delta: more dispatches in flight than delta credits");
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full)
  else $error("qlb_delta: output FIFO overflow");
  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) <= held_r);
  a_parity_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dispatch.valid && i_dispatch.lane[0].valid |-> !i_dispatch.lane[0].strike[0])
  else $error("qlb_delta: odd strike in lane 0");
  a_parity_lane1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dispatch.valid && i_dispatch.lane[1].valid |-> i_dispatch.lane[1].strike[0])
  else $error("qlb_delta: even strike in lane 1");
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_assert
    a_shared_dispatch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_stage_valid[l] |-> meta_valid_r[OUT_STAGE]
        && (lane_dispatch_id[l] == meta_r[OUT_STAGE].dispatch_id))
    else $error("qlb_delta: lane %0d result out of step with its dispatch", l);
    a_emit_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_emit[l] |-> o_result[l].valid && lane_stage_valid[l]);
  end
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dlt_tvalid && !i_dlt_tready |=> o_dlt_tvalid && $stable(
      o_dlt_tdata
  ) && $stable(
      o_dlt_tuser
  ))
  else $error("qlb_delta: delta beat changed under backpressure");
`endif

endmodule
