// Feed handler: A/B line arbitration and gap recovery into normalized order events.
module qlb_fh_top
  import qlb_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LINE A
    input logic        i_a_tvalid,
    input logic [63:0] i_a_tdata,
    input logic [ 7:0] i_a_tkeep,
    input logic        i_a_tlast,
    input logic [ 0:0] i_a_tuser,

    // LINE B
    input logic        i_b_tvalid,
    input logic [63:0] i_b_tdata,
    input logic [ 7:0] i_b_tkeep,
    input logic        i_b_tlast,
    input logic [ 0:0] i_b_tuser,

    // REPLAY LINE
    input  logic        i_r_tvalid,
    output logic        o_r_tready,
    input  logic [63:0] i_r_tdata,
    input  logic [ 7:0] i_r_tkeep,
    input  logic        i_r_tlast,
    input  logic [ 0:0] i_r_tuser,

    // RETRANSMISSION REQUESTS
    output logic                  o_req_tvalid,
    input  logic                  i_req_tready,
    output logic [REQ_DATA_W-1:0] o_req_tdata,

    // EVENTS
    output logic                 o_ev_tvalid,
    input  logic                 i_ev_tready,
    output logic [EV_DATA_W-1:0] o_ev_tdata,
    output logic [EV_USER_W-1:0] o_ev_tuser,
    output logic [   FEED_W-1:0] o_ev_tid,

    // HOST
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_irq
);

  // CONFIGURATION
  logic                                       enable;
  logic                                       recover_en;
  logic                                       flush;
  logic                                       new_session;
  logic        [SESSION_W-1:0]                session;
  feed_t                                      feed;
  seq_t                                       event_base;
  timer_t                                     arb_wait;
  timer_t                                     req_timeout;
  retry_t                                     req_retries;
  count_t                                     req_max;
  high_water_t                                high_water;

  // LINES
  logic        [NUM_LINES-1:0]                tvalid;
  logic        [NUM_LINES-1:0]                tready;
  beat_t       [NUM_LINES-1:0]                beat;
  logic        [NUM_LINES-1:0]                head_valid;
  head_t       [NUM_LINES-1:0]                head;
  logic        [NUM_LINES-1:0]                head_pop;
  logic        [NUM_LINES-1:0]                head_take;
  logic        [NUM_LINES-1:0]                rd_en;
  waddr_t      [NUM_LINES-1:0]                rd_addr;
  word_t       [NUM_LINES-1:0][NUM_BANKS-1:0] rd_data;
  logic        [NUM_LINES-1:0]                read_done;
  held_t       [NUM_LINES-1:0]                held_words;
  held_t       [NUM_LINES-1:0]                held_desc;
  line_count_t [NUM_LINES-1:0]                line_count;

  // ARBITER AND RECOVERY
  logic                                       take_valid;
  take_t                                      take;
  logic                                       take_ready;
  logic        [NUM_LINES-1:0]                dup;
  logic                                       based;
  seq_t                                       next_seq;
  logic                                       moved;
  logic                                       stuck;
  logic                                       both_ahead;
  seq_t                                       gap_end;
  logic                                       lose;
  logic                                       lost;
  lost_t                                      lost_range;
  logic                                       gap_open;
  logic                                       gap_confirmed;
  logic                                       count_request;
  logic                                       count_retry;
  logic                                       count_recovered;

  // READER AND DECODER
  logic                                       chunk_valid;
  chunk_t                                     chunk;
  logic                                       chunk_credit;
  seq_t                                       event_seq;
  logic                                       count_event;
  logic                                       count_skipped;
  logic                                       count_unknown;

  assign tvalid = {i_r_tvalid, i_b_tvalid, i_a_tvalid};
  assign beat[LINE_A] = '{
          data: i_a_tdata,
          keep: i_a_tkeep,
          last: i_a_tlast,
          user: i_a_tuser[0]
      };
  assign beat[LINE_B] = '{
          data: i_b_tdata,
          keep: i_b_tkeep,
          last: i_b_tlast,
          user: i_b_tuser[0]
      };
  assign beat[LINE_R] = '{
          data: i_r_tdata,
          keep: i_r_tkeep,
          last: i_r_tlast,
          user: i_r_tuser[0]
      };
  assign o_r_tready = tready[LINE_R];

  // A and B never stop, and the hold guard watches A and B only
  logic unused_line_status;
  assign unused_line_status = &{1'b0, tready[LINE_B:LINE_A], held_words[LINE_R], held_desc[LINE_R]};

  // LINE BUFFERS
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
    localparam bit IS_REPLAY = (line == LINE_R);

    qlb_fh_line #(
        .WORDS    (IS_REPLAY ? REPLAY_WORDS : LINE_WORDS),
        .HAS_READY(IS_REPLAY)
    ) u_line (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (enable),
        .i_session   (session),
        .i_flush     (flush),
        .i_tvalid    (tvalid[line]),
        .o_tready    (tready[line]),
        .i_beat      (beat[line]),
        .o_head_valid(head_valid[line]),
        .o_head      (head[line]),
        .i_head_pop  (head_pop[line]),
        .i_head_take (head_take[line]),
        .i_rd_en     (rd_en[line]),
        .i_rd_addr   (rd_addr[line]),
        .o_rd_data   (rd_data[line]),
        .i_read_done (read_done[line]),
        .o_held_words(held_words[line]),
        .o_held_desc (held_desc[line]),
        .o_count     (line_count[line])
    );
  end

  // ARBITER
  qlb_fh_arb u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_new_session(new_session),
      .i_head_valid (head_valid),
      .i_head       (head),
      .o_head_pop   (head_pop),
      .o_head_take  (head_take),
      .o_take_valid (take_valid),
      .o_take       (take),
      .i_take_ready (take_ready),
      .o_dup        (dup),
      .o_based      (based),
      .o_next       (next_seq),
      .o_moved      (moved),
      .o_stuck      (stuck),
      .o_both_ahead (both_ahead),
      .o_gap_end    (gap_end),
      .i_lose       (lose),
      .o_lost       (lost),
      .o_lost_range (lost_range)
  );

  // RECOVERY
  qlb_fh_recover u_recover (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_recover_en     (recover_en),
      .i_arb_wait       (arb_wait),
      .i_req_timeout    (req_timeout),
      .i_req_retries    (req_retries),
      .i_req_max        (req_max),
      .i_high_water     (high_water),
      .i_held_words     (held_words[LINE_B:LINE_A]),
      .i_held_desc      (held_desc[LINE_B:LINE_A]),
      .i_based          (based),
      .i_next           (next_seq),
      .i_moved          (moved),
      .i_stuck          (stuck),
      .i_both_ahead     (both_ahead),
      .i_gap_end        (gap_end),
      .o_lose           (lose),
      .i_lost           (lost),
      .o_req_tvalid     (o_req_tvalid),
      .i_req_tready     (i_req_tready),
      .o_req_tdata      (o_req_tdata),
      .o_gap_open       (gap_open),
      .o_gap_confirmed  (gap_confirmed),
      .o_count_request  (count_request),
      .o_count_retry    (count_retry),
      .o_count_recovered(count_recovered)
  );

  // READER
  qlb_fh_reader u_reader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_take_valid  (take_valid),
      .i_take        (take),
      .o_take_ready  (take_ready),
      .o_rd_en       (rd_en),
      .o_rd_addr     (rd_addr),
      .i_rd_data     (rd_data),
      .o_read_done   (read_done),
      .o_chunk_valid (chunk_valid),
      .o_chunk       (chunk),
      .i_chunk_credit(chunk_credit)
  );

  // DECODER
  qlb_fh_decode u_decode (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chunk_valid  (chunk_valid),
      .i_chunk        (chunk),
      .o_chunk_credit (chunk_credit),
      .i_feed         (feed),
      .i_event_base   (event_base),
      .o_event_seq    (event_seq),
      .o_ev_tvalid    (o_ev_tvalid),
      .i_ev_tready    (i_ev_tready),
      .o_ev_tdata     (o_ev_tdata),
      .o_ev_tuser     (o_ev_tuser),
      .o_ev_tid       (o_ev_tid),
      .o_count_event  (count_event),
      .o_count_skipped(count_skipped),
      .o_count_unknown(count_unknown)
  );

  // REGISTERS
  qlb_fh_cfg u_cfg (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_irq            (o_irq),
      .o_enable         (enable),
      .o_recover_en     (recover_en),
      .o_flush          (flush),
      .o_new_session    (new_session),
      .o_session        (session),
      .o_feed           (feed),
      .o_event_base     (event_base),
      .o_arb_wait       (arb_wait),
      .o_req_timeout    (req_timeout),
      .o_req_retries    (req_retries),
      .o_req_max        (req_max),
      .o_high_water     (high_water),
      .i_line_count     (line_count),
      .i_dup            (dup),
      .i_based          (based),
      .i_next           (next_seq),
      .i_event_seq      (event_seq),
      .i_gap_open       (gap_open),
      .i_gap_confirmed  (gap_confirmed),
      .i_lost           (lost),
      .i_lost_range     (lost_range),
      .i_count_request  (count_request),
      .i_count_retry    (count_retry),
      .i_count_recovered(count_recovered),
      .i_count_event    (count_event),
      .i_count_skipped  (count_skipped),
      .i_count_unknown  (count_unknown)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_tvalid && !i_ev_tready |=> o_ev_tvalid && $stable(
      {o_ev_tdata, o_ev_tuser, o_ev_tid}
  ))
  else $error("qlb_fh_top: event beat changed while stalled");
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_tvalid && !i_req_tready |=> o_req_tvalid && $stable(
      o_req_tdata
  ))
  else $error("qlb_fh_top: request beat changed while stalled");
  a_ab_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &tready[LINE_B:LINE_A])
  else $error("qlb_fh_top: line A or B not ready");
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_ev_tvalid, o_req_tvalid, o_r_tready, o_irq}
  ))
  else $error("qlb_fh_top: valid, ready or interrupt output unknown");
`endif

endmodule
