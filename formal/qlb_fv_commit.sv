// Every accepted event beat leaves ingress as exactly one slot, in order.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_commit
  import qlb_pkg::*;
#(
    parameter int CHECK_INDEX = 0  // simulation only, formal picks any
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_ev_tvalid,
    input logic                  i_ev_tready,
    input logic  [EV_DATA_W-1:0] i_ev_tdata,
    input logic  [EV_USER_W-1:0] i_ev_tuser,
    input logic  [          1:0] i_ev_tid,
    input logic                  i_init_done,
    input logic  [          1:0] i_lvl_credit,
    input slot_t                 i_slot
);

  localparam int INDEX_W = 5;

  typedef logic [INDEX_W-1:0] index_t;

  // CHECKED EVENT
  index_t check_index;

`ifdef FORMAL
  // An unreset flop that holds its value starts from any state, which makes
  // it the symbolic event index of the proof.
  index_t any_index_r;

  always_ff @(posedge i_clk) begin
    any_index_r <= any_index_r;
  end

  assign check_index = any_index_r;
`else
  assign check_index = index_t'(CHECK_INDEX);
`endif

  // COUNTS
  // Counts saturate, so the checked event must be among the first 31.
  logic   beat;
  index_t beat_count_r;
  index_t slot_count_r;
  logic   beat_seen_r;
  logic   slot_seen_r;

  assign beat = i_ev_tvalid && i_ev_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
      slot_count_r <= '0;
      beat_seen_r  <= 1'b0;
      slot_seen_r  <= 1'b0;
    end else begin
      if (beat && (beat_count_r != '1)) begin
        beat_count_r <= beat_count_r + 1'b1;
      end
      if (i_slot.valid && (slot_count_r != '1)) begin
        slot_count_r <= slot_count_r + 1'b1;
      end
      if (beat && (beat_count_r == check_index)) begin
        beat_seen_r <= 1'b1;
      end
      if (i_slot.valid && (slot_count_r == check_index)) begin
        slot_seen_r <= 1'b1;
      end
    end
  end

  // CHECKED EVENT CONTENT
  feed_t     beat_feed_r;
  seq_t      beat_seq_r;
  order_id_t beat_id_r;
  price_t    beat_price_r;
  qty_t      beat_qty_r;

  always_ff @(posedge i_clk) begin
    if (beat && (beat_count_r == check_index)) begin
      beat_feed_r  <= feed_t'(i_ev_tid);
      beat_seq_r   <= i_ev_tuser[EV_SEQ_LSB+:SEQ_W];
      beat_id_r    <= i_ev_tdata[EV_ID_LSB+:ORDER_ID_W];
      beat_price_r <= i_ev_tdata[EV_PRICE_LSB+:PRICE_W];
      beat_qty_r   <= i_ev_tdata[EV_QTY_LSB+:QTY_W];
    end
  end

  // CHECKS
  logic slot_match;

  assign slot_match = !(i_slot.valid && (slot_count_r == check_index) && (check_index != '1))
      || (beat_seen_r && (i_slot.feed == beat_feed_r) && (i_slot.seq == beat_seq_r)
      && (i_slot.order_id == beat_id_r) && (i_slot.price == beat_price_r)
      && (i_slot.qty == beat_qty_r));


  // ENVIRONMENT
  // An event beat holds its content until it is accepted. The reset sweep
  // ends once, and no level credit comes back, so at most 16 slots issue.
  logic                 held_r;
  logic [EV_DATA_W-1:0] held_data_r;
  logic [EV_USER_W-1:0] held_user_r;
  logic [          1:0] held_id_r;
  logic                 env_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_ev_tvalid && !i_ev_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    held_data_r <= i_ev_tdata;
    held_user_r <= i_ev_tuser;
    held_id_r   <= i_ev_tid;
  end

  logic init_done_r;
  logic env_init;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_init_done;
    end
  end

  assign env_init = !init_done_r || i_init_done;

  assign env_hold = !held_r || (i_ev_tvalid && (i_ev_tdata == held_data_r)
      && (i_ev_tuser == held_user_r) && (i_ev_tid == held_id_r));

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
`endif  m_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_hold);
  m_init :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_init);
  m_no_credit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_lvl_credit == '0);

  a_slot_after_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_count_r <= beat_count_r);
  a_slot_content :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_match);

  c_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slot_seen_r && (check_index == 3));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind qlb_ingress qlb_fv_commit u_fv_commit (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ev_tvalid (i_ev_tvalid),
    .i_ev_tready (o_ev_tready),
    .i_ev_tdata  (i_ev_tdata),
    .i_ev_tuser  (i_ev_tuser),
    .i_ev_tid    (i_ev_tid),
    .i_init_done (i_init_done),
    .i_lvl_credit(i_lvl_credit),
    .i_slot      (o_slot)
);
