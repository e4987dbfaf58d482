// One delta lane: parameter RAM, d1 datapath, CDF and change filter.
module qlb_delta_lane
  import qlb_pkg::*;
#(
    parameter int LANE = 0,
    parameter int DISPATCH_ID_W = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  lane_req_t                        i_req,
    input  logic                             i_bank,
    input  ln_t                              i_ln_s,
    input  logic         [DISPATCH_ID_W-1:0] i_dispatch_id,
    /* verilator lint_off UNUSEDSIGNAL */  // window fields are for qlb_sched
    input  prm_wr_t                          i_prm_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // adds and removals alike drop results in flight
    input  strike_evt_t                      i_strike_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_result_t                     o_result,
    output logic                             o_emit,
    output delta_t                           o_call,
    output delta_t                           o_put,
    output logic                             o_stage_valid,
    output logic         [DISPATCH_ID_W-1:0] o_dispatch_id
);

  localparam int PRM_W = $bits(strike_prm_t);
  localparam int PRM_DEPTH = 2 * LANE_STRIKES;
  localparam int PRM_ADDR_W = LSTRIKE_W + 1;
  localparam int PRODUCT_W = LN_W + INV_M_W;
  localparam int SHIFT_BIAS = LN_FRAC - D1_FRAC;  // the product has LN_FRAC + SH fraction bits
  localparam int MULT_STAGE = 2;
  localparam int CDF_STAGE = 6;
  localparam int READ_STAGE = 10;  // last-delta read, one ahead of the filter
  localparam int FILTER_STAGE = 11;

  typedef struct packed {
    strike_t                  strike;
    logic                     force_emit;
    logic [DISPATCH_ID_W-1:0] dispatch_id;
  } stage_t;

  typedef struct packed {
    logic [PRM_ADDR_W-1:0] addr;
    strike_prm_t           prm;
  } prm_write_t;

  localparam d1_t D1_MIN = {1'b1, {(D1_W - 1) {1'b0}}};
  localparam d1_t D1_MAX = {1'b0, {(D1_W - 1) {1'b1}}};

  function automatic d1_t saturate(logic signed [D1_W:0] value);
    if (value[D1_W] != value[D1_W-1]) begin
      return value[D1_W] ? D1_MIN : D1_MAX;
    end
    return value[D1_W-1:0];
  endfunction

  // An add or removal of a strike drops every result of it still in the lane
  logic [BLOCK_STRIKES-1:0] evt_mask;

  assign evt_mask = i_strike_evt.valid ? i_strike_evt.mask : '0;

  function automatic logic evt_hit(block_t block, logic [BLOCK_STRIKES-1:0] mask, strike_t strike);
    return (block == strike[STRIKE_W-1:BSTRIKE_W]) && mask[strike[BSTRIKE_W-1:0]];
  endfunction

  // STAGE PIPELINE
  // valid_r steps the datapath and live_r says the result still counts
  stage_t                  stage_r     [1:FILTER_STAGE];
  logic   [FILTER_STAGE:1] valid_r;
  logic   [FILTER_STAGE:1] live_r;
  logic                    filter_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      live_r  <= '0;
    end else begin
      valid_r   <= {valid_r[FILTER_STAGE-1:1], i_req.valid};
      live_r[1] <= i_req.valid && !evt_hit(i_strike_evt.block, evt_mask, i_req.strike);
      for (int k = 2; k <= FILTER_STAGE; k++) begin
        live_r[k] <= live_r[k-1] && !evt_hit(i_strike_evt.block, evt_mask, stage_r[k-1].strike);
      end
    end
  end

  assign filter_live = live_r[FILTER_STAGE] && !evt_hit(
      i_strike_evt.block, evt_mask, stage_r[FILTER_STAGE].strike
  );

  always_ff @(posedge i_clk) begin
    if (i_req.valid) begin
      stage_r[1].strike      <= i_req.strike;
      stage_r[1].force_emit  <= i_req.force_emit;
      stage_r[1].dispatch_id <= i_dispatch_id;
    end
    for (int k = 2; k <= FILTER_STAGE; k++) begin
      if (valid_r[k-1]) begin
        stage_r[k].strike      <= stage_r[k-1].strike;
        stage_r[k].force_emit  <= stage_r[k-1].force_emit;
        stage_r[k].dispatch_id <= stage_r[k-1].dispatch_id;
      end
    end
  end

  // PARAMETER RAM
  // Host writes are delayed one cycle and forwarded into a read of the same
  // word, because the RAM returns X for a read of the word written that cycle.
  // A read therefore sees every write of earlier cycles and none of its own.
  logic                         prm_write_valid_r;
  prm_write_t                   prm_write_r;
  logic        [PRM_ADDR_W-1:0] prm_rd_addr;
  strike_prm_t                  prm_rd_data;
  logic                         prm_fwd_r;
  strike_prm_t                  prm_fwd_data_r;
  strike_prm_t                  prm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prm_write_valid_r <= 1'b0;
    end else begin
      prm_write_valid_r <= i_prm_wr.valid && i_prm_wr.write_prm && (i_prm_wr.strike[0] == LANE[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_prm_wr.valid) begin
      prm_write_r.addr <= {i_prm_wr.bank, i_prm_wr.strike[STRIKE_W-1:1]};
      prm_write_r.prm  <= i_prm_wr.prm;
    end
  end

  assign prm_rd_addr = {i_bank, i_req.strike[STRIKE_W-1:1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prm_fwd_r <= 1'b0;
    end else begin
      prm_fwd_r <= i_req.valid && prm_write_valid_r && (prm_write_r.addr == prm_rd_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req.valid && prm_write_valid_r) begin
      prm_fwd_data_r <= prm_write_r.prm;
    end
  end

  qlb_ram_1r1w #(
      .WIDTH(PRM_W),
      .DEPTH(PRM_DEPTH)
  ) u_prm_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_req.valid),
      .i_rd_addr(prm_rd_addr),
      .o_rd_data(prm_rd_data),
      .i_wr_en  (prm_write_valid_r),
      .i_wr_addr(prm_write_r.addr),
      .i_wr_data(prm_write_r.prm)
  );

  assign prm = prm_fwd_r ? prm_fwd_data_r : prm_rd_data;

  // LN S MINUS LN K
  ln_t                 ln_s_r;
  d1_t                 diff_r;
  logic [ INV_M_W-1:0] inv_m_r;
  logic [INV_SH_W-1:0] inv_sh_r[MULT_STAGE:MULT_STAGE+2];
  d1_t                 c_r     [MULT_STAGE:MULT_STAGE+3];

  always_ff @(posedge i_clk) begin
    if (i_req.valid) begin
      ln_s_r <= i_ln_s;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      diff_r  <= saturate({ln_s_r[LN_W-1], ln_s_r} - {prm.ln_k[LN_W-1], prm.ln_k});
      inv_m_r <= prm.inv_m;
    end
  end

  // SH AND C ALONGSIDE THE MULTIPLIER
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      inv_sh_r[MULT_STAGE] <= prm.inv_sh;
      c_r[MULT_STAGE]      <= prm.c;
    end
    for (int k = MULT_STAGE + 1; k <= MULT_STAGE + 2; k++) begin
      if (valid_r[k-1]) begin
        inv_sh_r[k] <= inv_sh_r[k-1];
        c_r[k]      <= c_r[k-1];
      end
    end
    if (valid_r[MULT_STAGE+2]) begin
      c_r[MULT_STAGE+3] <= c_r[MULT_STAGE+2];
    end
  end

  // MULTIPLY BY THE INVERSE MANTISSA
  logic                        product_valid;
  logic signed [PRODUCT_W-1:0] product;

  qlb_mult_bw u_mult (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid_r[MULT_STAGE]),
      .i_a      (diff_r),
      .i_b      (inv_m_r),
      .o_valid  (product_valid),
      .o_product(product)
  );

  // SHIFT BY SH + 5
  logic signed [PRODUCT_W-1:0] shifted;
  d1_t                         q_r;

  assign shifted = (product >>> SHIFT_BIAS) >>> inv_sh_r[MULT_STAGE+2];

  always_ff @(posedge i_clk) begin
    if (valid_r[MULT_STAGE+2]) begin
      if (shifted[PRODUCT_W-1:D1_W-1] == {(PRODUCT_W - D1_W + 1) {shifted[PRODUCT_W-1]}}) begin
        q_r <= shifted[D1_W-1:0];
      end else begin
        q_r <= shifted[PRODUCT_W-1] ? D1_MIN : D1_MAX;
      end
    end
  end

  // ADD C
  d1_t d1_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[MULT_STAGE+3]) begin
      d1_r <= saturate({q_r[D1_W-1], q_r} + {c_r[MULT_STAGE+3][D1_W-1], c_r[MULT_STAGE+3]});
    end
  end

  // NORMAL CDF AND DELTA
  logic   cdf_valid;
  delta_t call;

  qlb_delta_cdf u_cdf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[CDF_STAGE]),
      .i_d1   (d1_r),
      .o_valid(cdf_valid),
      .o_call (call)
  );

  // CHANGE FILTER
  qlb_delta_filter #(
      .LANE(LANE),
      .DISPATCH_ID_W(DISPATCH_ID_W)
  ) u_filter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (valid_r[READ_STAGE]),
      .i_rd_strike  (stage_r[READ_STAGE].strike),
      .i_valid      (valid_r[FILTER_STAGE]),
      .i_live       (filter_live),
      .i_strike     (stage_r[FILTER_STAGE].strike),
      .i_force_emit (stage_r[FILTER_STAGE].force_emit),
      .i_dispatch_id(stage_r[FILTER_STAGE].dispatch_id),
      .i_call       (call),
      .o_result     (o_result),
      .o_emit       (o_emit),
      .o_call       (o_call),
      .o_put        (o_put),
      .o_stage_valid(o_stage_valid),
      .o_dispatch_id(o_dispatch_id)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req.valid |-> (i_req.strike[0] == LANE[0]))
  else $error("qlb_delta_lane: strike of the other parity");
  a_mult_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) product_valid == valid_r[MULT_STAGE+2])
  else $error("qlb_delta_lane: multiplier out of step with the stage pipeline");
  a_cdf_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cdf_valid == valid_r[FILTER_STAGE])
  else $error("qlb_delta_lane: CDF out of step with the stage pipeline");
  a_live_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r & ~valid_r) == '0);
`endif

endmodule
