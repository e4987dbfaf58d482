// Functional cover points of the feed handler's test plan, bound into qlb_fh_top.
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fh_tb_cover
  import qlb_fh_pkg::*;
#(
    parameter int DESC_LIMIT = LINE_WORDS / 4 * 3 / 4  // descriptors held before the guard trips
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    // PORTS
    input logic        [NUM_LINES-1:0] i_tvalid,
    input logic        [NUM_LINES-1:0] i_tlast,
    input logic                        i_r_tready,
    input logic                        i_req_tvalid,
    input logic                        i_req_tready,
    input logic                        i_ev_tvalid,
    input logic                        i_ev_tready,
    input logic                        i_irq,
    input logic        [          1:0] i_ab_tvalid,
    // HOST PORT
    input logic                        i_awvalid,
    input logic                        i_awready,
    input logic        [         11:0] i_awaddr,
    input logic                        i_wvalid,
    input logic                        i_wready,
    input logic        [         31:0] i_wdata,
    input logic        [          3:0] i_wstrb,
    input logic                        i_bvalid,
    input logic                        i_bready,
    input logic                        i_arvalid,
    input logic                        i_arready,
    input logic        [         11:0] i_araddr,
    // CONFIGURATION
    input logic                        i_enable,
    input logic                        i_recover_en,
    input logic                        i_flush,
    input logic                        i_new_session,
    input high_water_t                 i_high_water,
    // LINES
    input logic        [NUM_LINES-1:0] i_head_valid,
    input head_t       [NUM_LINES-1:0] i_head,
    input logic        [NUM_LINES-1:0] i_head_pop,
    input logic        [NUM_LINES-1:0] i_head_take,
    input held_t       [          1:0] i_held_words,
    input held_t       [          1:0] i_held_desc,
    input line_count_t [NUM_LINES-1:0] i_line_count,
    // ARBITER AND RECOVERY
    input logic        [NUM_LINES-1:0] i_dup,
    input logic                        i_based,
    input logic                        i_both_ahead,
    input logic                        i_lose,
    input logic                        i_lost,
    input lost_t                       i_lost_range,
    input logic                        i_take_valid,
    input take_t                       i_take,
    input logic                        i_gap_open,
    input logic                        i_gap_confirmed,
    input logic                        i_count_request,
    input logic                        i_count_retry,
    input logic                        i_count_recovered,
    // DECODER
    input logic                        i_count_skipped,
    input logic                        i_count_unknown,
    input logic                        i_double_pop,  // head and the chunk behind it popped
    input logic                        i_ev_fifo_full
);

  // PACKETS IN PROGRESS
  logic [NUM_LINES-1:0] beat;
  logic [NUM_LINES-1:0] in_packet_r;

  assign beat = i_tvalid & {i_r_tready, 2'b11};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= '0;
    end else begin
      for (int line = 0; line < NUM_LINES; line++) begin
        if (beat[line] && i_enable) begin
          in_packet_r[line] <= !i_tlast[line];
        end
      end
    end
  end

  // DECISIONS
  logic [NUM_LINES-1:0] taken;
  logic [NUM_LINES-1:0] popped_dup;
  logic                 heartbeat_dup;

  assign taken      = i_head_pop & i_head_take;
  assign popped_dup = i_head_pop & ~i_head_take;

  always_comb begin
    heartbeat_dup = 1'b0;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (popped_dup[line] && (i_head[line].count == '0)) begin
        heartbeat_dup = 1'b1;
      end
    end
  end

  // GAP HISTORY
  // Cleared at every resync, so a point never joins two sequence spaces
  logic request_sent_r;  // a request moved since the gap was confirmed
  logic requests_r;  // a request of this gap moved, and no timeout has come
  logic retry_r;  // a timeout retry since the last resync
  logic retried_gap_r;  // a timeout retry in the open gap
  logic r_taken_r;
  seq_t r_take_seq_r;
  logic pending_loss_r;  // a loss request met a take
  logic lose_r;
  logic lose_lost_r;  // the loss request has been answered by a loss

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      request_sent_r <= 1'b0;
      requests_r     <= 1'b0;
      retry_r        <= 1'b0;
      retried_gap_r  <= 1'b0;
      r_taken_r      <= 1'b0;
      r_take_seq_r   <= '0;
      pending_loss_r <= 1'b0;
      lose_r         <= 1'b0;
      lose_lost_r    <= 1'b0;
    end else begin
      if (!i_gap_open) begin
        request_sent_r <= 1'b0;
        requests_r     <= 1'b0;
        retried_gap_r  <= 1'b0;
      end else begin
        if (i_req_tvalid && i_req_tready) begin
          request_sent_r <= 1'b1;
        end
        if (i_count_request) begin
          requests_r <= !i_count_retry;
        end
        if (i_count_retry) begin
          retried_gap_r <= 1'b1;
        end
      end
      if (i_count_retry) begin
        retry_r <= 1'b1;
      end
      if (taken[LINE_R]) begin
        r_taken_r    <= 1'b1;
        r_take_seq_r <= i_head[LINE_R].seq;
      end
      lose_r <= i_lose;
      if (!i_lose) begin
        pending_loss_r <= 1'b0;
        lose_lost_r    <= 1'b0;
      end else begin
        if (|taken) begin
          pending_loss_r <= 1'b1;
        end
        if (i_lost) begin
          lose_lost_r <= 1'b1;
        end
      end
    end
  end

  // RESYNC AND GAP AGE
  logic       resync_r;  // a resync with no baseline since
  logic       floor_r;  // a CTRL.RESYNC with no head of A or B popped since
  logic [4:0] open_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resync_r   <= 1'b0;
      floor_r    <= 1'b0;
      open_age_r <= '0;
    end else begin
      if (i_flush) begin
        resync_r <= 1'b1;
      end else if (i_based) begin
        resync_r <= 1'b0;
      end
      if (i_flush) begin
        floor_r <= !i_new_session;
      end else if (|i_head_pop[LINE_B:LINE_A]) begin
        floor_r <= 1'b0;
      end
      if (!i_gap_open) begin
        open_age_r <= '0;
      end else if (!(&open_age_r)) begin
        open_age_r <= open_age_r + 1'b1;
      end
    end
  end

  // HOLD GUARD
  logic words_over;
  logic desc_over;

  assign words_over = (i_held_words[LINE_A] > held_t'(i_high_water))
      || (i_held_words[LINE_B] > held_t'(i_high_water));
  assign desc_over = (i_held_desc[LINE_A] > held_t'(DESC_LIMIT))
      || (i_held_desc[LINE_B] > held_t'(DESC_LIMIT));

  // HOST PORT
  // Followed from the AXI4-Lite handshakes alone, by word address
  localparam logic [9:0] WORD_CTRL = qlb_fh_tb_pkg::REG_CTRL[11:2];
  localparam logic [9:0] WORD_EVENT_SEQ_LO = qlb_fh_tb_pkg::REG_EVENT_SEQ_LO[11:2];
  localparam logic [9:0] WORD_EVENT_SEQ_HI = qlb_fh_tb_pkg::REG_EVENT_SEQ_HI[11:2];
  localparam logic [9:0] WORD_IRQ_STATUS = qlb_fh_tb_pkg::REG_IRQ_STATUS[11:2];
  localparam logic [9:0] WORD_IRQ_ENABLE = qlb_fh_tb_pkg::REG_IRQ_ENABLE[11:2];
  localparam int IRQ_TAIL = 4;  // cycles o_irq is watched after a clear's response

  function automatic bit mapped(logic [9:0] word);
    return word <= 10'h006 || (word >= 10'h008 && word <= 10'h012) || (word >= 10'h014 && word <= 10'h016)
        || word == WORD_IRQ_STATUS || word == WORD_IRQ_ENABLE || (word >= 10'h040 && word <= 10'h057)
        || (word >= 10'h060 && word <= 10'h068);
  endfunction

  // Pair of a 64-bit register: 0 SESSION, 1 EVENT_BASE, 2 NEXT_SEQ, 3 EVENT_SEQ, 4 LOST_FIRST
  function automatic int pair_of(logic [9:0] word);
    case (word[9:1])
      9'h002:  return 0;
      9'h004:  return 1;
      9'h005:  return 2;
      9'h006:  return 3;
      9'h00A:  return 4;
      default: return -1;
    endcase
  endfunction

  logic        aw_fire;
  logic        w_fire;
  logic        ar_fire;
  logic        b_fire;
  logic        ev_fire;
  logic        aw_seen_r;
  logic        w_seen_r;
  logic [ 9:0] aw_word_r;
  logic [31:0] w_data_r;
  logic [ 3:0] w_strb_r;
  logic        write_taken;  // address and data both taken in this cycle
  logic [ 9:0] write_word;
  logic [31:0] write_data;
  logic [ 3:0] write_strb;
  logic [ 9:0] read_word;
  logic        write_taken_r;
  logic [ 9:0] write_word_r;
  logic        ar_fire_r;
  logic [ 9:0] read_word_r;
  logic        read_near_write;  // read and write of one word a cycle apart

  assign aw_fire     = i_awvalid && i_awready;
  assign w_fire      = i_wvalid && i_wready;
  assign ar_fire     = i_arvalid && i_arready;
  assign b_fire      = i_bvalid && i_bready;
  assign ev_fire     = i_ev_tvalid && i_ev_tready;
  assign write_taken = (aw_fire || w_fire) && (aw_fire || aw_seen_r) && (w_fire || w_seen_r);
  assign write_word  = aw_fire ? i_awaddr[11:2] : aw_word_r;
  assign write_data  = w_fire ? i_wdata : w_data_r;
  assign write_strb  = w_fire ? i_wstrb : w_strb_r;
  assign read_word   = i_araddr[11:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_seen_r     <= 1'b0;
      w_seen_r      <= 1'b0;
      aw_word_r     <= '0;
      w_data_r      <= '0;
      w_strb_r      <= '0;
      write_taken_r <= 1'b0;
      write_word_r  <= '0;
      ar_fire_r     <= 1'b0;
      read_word_r   <= '0;
    end else begin
      if (write_taken) begin
        aw_seen_r <= 1'b0;
        w_seen_r  <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_seen_r <= 1'b1;
          aw_word_r <= i_awaddr[11:2];
        end
        if (w_fire) begin
          w_seen_r <= 1'b1;
          w_data_r <= i_wdata;
          w_strb_r <= i_wstrb;
        end
      end
      write_taken_r <= write_taken;
      write_word_r  <= write_word;
      ar_fire_r     <= ar_fire;
      read_word_r   <= read_word;
    end
  end

  assign read_near_write = (ar_fire && write_taken_r && (read_word == write_word_r))
      || (ar_fire_r && write_taken && (read_word_r == write_word));

  // Counter clear and the counts seen at the ports
  logic clear_taken;
  logic clear_taken_r;
  logic port_count;
  logic port_count_r;

  assign clear_taken = write_taken && (write_word == WORD_CTRL) && write_strb[0] && write_data[3];
  assign port_count  = (|(i_ab_tvalid & i_tlast[LINE_B:LINE_A])) || ev_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_taken_r <= 1'b0;
      port_count_r  <= 1'b0;
    end else begin
      clear_taken_r <= clear_taken;
      port_count_r  <= port_count;
    end
  end

  // IRQ clear
  // A write of ones to every enabled bit of IRQ_STATUS while o_irq is high, and
  // whether o_irq dropped from then to IRQ_TAIL cycles after the response
  logic [2:0] irq_enable_r;
  logic       irq_clear;
  logic       irq_watch_r;
  logic       irq_dipped_r;
  logic       irq_answered_r;
  logic [2:0] irq_tail_r;
  logic       irq_watch_done;

  assign irq_clear = write_taken && (write_word == WORD_IRQ_STATUS) && write_strb[0]
      && (irq_enable_r != '0) && ((write_data[2:0] & irq_enable_r) == irq_enable_r) && i_irq;
  assign irq_watch_done = irq_watch_r && irq_answered_r && (irq_tail_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r   <= '0;
      irq_watch_r    <= 1'b0;
      irq_dipped_r   <= 1'b0;
      irq_answered_r <= 1'b0;
      irq_tail_r     <= '0;
    end else begin
      if (write_taken && (write_word == WORD_IRQ_ENABLE) && write_strb[0]) begin
        irq_enable_r <= write_data[2:0];
      end
      if (irq_clear) begin
        irq_watch_r    <= 1'b1;
        irq_dipped_r   <= 1'b0;
        irq_answered_r <= 1'b0;
        irq_tail_r     <= 3'(IRQ_TAIL);
      end else if (irq_watch_done) begin
        irq_watch_r <= 1'b0;
      end else if (irq_watch_r) begin
        if (!i_irq) begin
          irq_dipped_r <= 1'b1;
        end
        if (b_fire) begin
          irq_answered_r <= 1'b1;
        end else if (irq_answered_r) begin
          irq_tail_r <= irq_tail_r - 1'b1;
        end
      end
    end
  end

  // Reads of 64-bit pairs
  logic [4:0] low_read_r;  // a low word read since the last read of its high word
  logic       event_moved_r;  // an event beat left since the last read of EVENT_SEQ_LO
  logic       high_read;
  logic       high_without_low;

  assign high_read = ar_fire && read_word[0] && (pair_of(read_word) >= 0);
  assign high_without_low = high_read && !low_read_r[pair_of(read_word)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_read_r    <= '0;
      event_moved_r <= 1'b0;
    end else begin
      if (ar_fire && (pair_of(read_word) >= 0)) begin
        low_read_r[pair_of(read_word)] <= !read_word[0];
      end
      if (ar_fire && (read_word == WORD_EVENT_SEQ_LO)) begin
        event_moved_r <= 1'b0;
      end else if (ev_fire) begin
        event_moved_r <= 1'b1;
      end
    end
  end

  // COVER POINTS
  `define QLB_COVER(name, expr) \
  name : cover property (@(posedge i_clk) disable iff (!i_rst_n) (expr));

  // Requests that meet
  `QLB_COVER(mt_take_and_dup, (|taken) && (|popped_dup))
  `QLB_COVER(mt_late_take_while_lost, i_lose && (|taken))
  `QLB_COVER(mt_resync_packet, i_flush && (|in_packet_r))
  `QLB_COVER(mt_resync_request, i_flush && (request_sent_r || i_req_tvalid))
  `QLB_COVER(mt_resync_events, i_flush && i_ev_tvalid)
  `QLB_COVER(mt_retry_answered_twice,
             popped_dup[LINE_R] && r_taken_r && retry_r && (i_head[LINE_R].seq == r_take_seq_r))
  `QLB_COVER(mt_gap_both_lines, i_gap_confirmed && !$past(i_gap_confirmed)
             && i_both_ahead && (open_age_r < 5'd8))

  // Drops by line and reason
  `QLB_COVER(drop_frame_a, i_line_count[LINE_A].frame)
  `QLB_COVER(drop_frame_b, i_line_count[LINE_B].frame)
  `QLB_COVER(drop_frame_r, i_line_count[LINE_R].frame)
  `QLB_COVER(drop_runt_a, i_line_count[LINE_A].runt)
  `QLB_COVER(drop_runt_b, i_line_count[LINE_B].runt)
  `QLB_COVER(drop_runt_r, i_line_count[LINE_R].runt)
  `QLB_COVER(drop_oversize_a, i_line_count[LINE_A].oversize)
  `QLB_COVER(drop_oversize_b, i_line_count[LINE_B].oversize)
  `QLB_COVER(drop_oversize_r, i_line_count[LINE_R].oversize)
  `QLB_COVER(drop_session_a, i_line_count[LINE_A].session)
  `QLB_COVER(drop_session_b, i_line_count[LINE_B].session)
  `QLB_COVER(drop_session_r, i_line_count[LINE_R].session)
  `QLB_COVER(drop_malformed_a, i_line_count[LINE_A].malformed)
  `QLB_COVER(drop_malformed_b, i_line_count[LINE_B].malformed)
  `QLB_COVER(drop_malformed_r, i_line_count[LINE_R].malformed)
  `QLB_COVER(drop_overflow_a, i_line_count[LINE_A].overflow)
  `QLB_COVER(drop_overflow_b, i_line_count[LINE_B].overflow)

  // Arbitration
  `QLB_COVER(arb_take_a, taken[LINE_A])
  `QLB_COVER(arb_take_b, taken[LINE_B])
  `QLB_COVER(arb_take_r, taken[LINE_R])
  `QLB_COVER(arb_dup_a, i_dup[LINE_A])
  `QLB_COVER(arb_dup_b, i_dup[LINE_B])
  `QLB_COVER(arb_dup_r, i_dup[LINE_R])
  `QLB_COVER(arb_dup_heartbeat, heartbeat_dup)
  `QLB_COVER(arb_r_before_baseline, !i_based && popped_dup[LINE_R])
  `QLB_COVER(arb_skip_queued, i_take_valid && i_take.skip)
  `QLB_COVER(arb_skip_merged, i_take_valid && i_take.skip && (i_take.count > count_t'(1)))
  `QLB_COVER(arb_take_overlap, i_take_valid && !i_take.skip && (i_take.first != '0))

  // Gap recovery
  `QLB_COVER(gap_confirm_one_line, i_gap_confirmed && !$past(i_gap_confirmed) && !i_both_ahead)
  `QLB_COVER(gap_next_chunk, i_count_request && !i_count_retry && requests_r)
  `QLB_COVER(gap_retry, i_count_retry)
  `QLB_COVER(gap_recovered, i_count_recovered)
  `QLB_COVER(gap_lost_retries, i_lost && i_recover_en && retried_gap_r)
  `QLB_COVER(gap_lost_recover_off, i_lost && !i_recover_en && !resync_r)
  `QLB_COVER(gap_lost_resync, i_lost && resync_r)
  `QLB_COVER(gap_hold_words, i_lose && !lose_r && words_over)
  `QLB_COVER(gap_hold_desc, i_lose && !lose_r && desc_over)

  // Protocol model counterexamples
  `QLB_COVER(cx_pending_loss, i_lost && pending_loss_r && (i_lost_range.count != '0))
  `QLB_COVER(cx_resync_floor, floor_r && (|popped_dup[LINE_B:LINE_A]))
  `QLB_COVER(cx_empty_loss, lose_r && !i_lose && !lose_lost_r && !i_lost)

  // Decoder and output ports
  `QLB_COVER(dec_double_pop, i_double_pop)
  `QLB_COVER(dec_skipped, i_count_skipped)
  `QLB_COVER(dec_unknown, i_count_unknown)
  `QLB_COVER(port_ev_fifo_full, i_ev_fifo_full)
  `QLB_COVER(port_ev_backpressure, i_ev_tvalid && !i_ev_tready)
  `QLB_COVER(port_req_backpressure, i_req_tvalid && !i_req_tready)
  `QLB_COVER(port_r_backpressure, i_tvalid[LINE_R] && !i_r_tready)
  `QLB_COVER(port_irq, i_irq)

  // Host port, from its ports and the line and event ports alone
  `QLB_COVER(host_read_meets_write, ar_fire && write_taken && (read_word == write_word))
  `QLB_COVER(host_read_next_to_write, read_near_write)
  `QLB_COVER(host_clear_meets_count, clear_taken && port_count)
  `QLB_COVER(host_clear_next_to_count,
             (clear_taken && port_count_r) || (clear_taken_r && port_count))
  `QLB_COVER(host_irq_clear_held, irq_watch_done && !irq_dipped_r && i_irq)
  `QLB_COVER(host_irq_clear_taken, irq_watch_done && irq_dipped_r)
  `QLB_COVER(host_high_held_moving,
             ar_fire && (read_word == WORD_EVENT_SEQ_HI) && low_read_r[3] && event_moved_r)
  `QLB_COVER(host_high_without_low, high_without_low)
  `QLB_COVER(host_read_unmapped, ar_fire && !mapped(read_word))

  // Resyncs
  `QLB_COVER(rs_ctrl, i_flush && !i_new_session && i_based)
  `QLB_COVER(rs_session, i_flush && i_new_session)

  `undef QLB_COVER

  // Reset is the event itself here, so it is not a disable
  rst_under_traffic :
  cover property (@(posedge i_clk) i_rst_n ##1 (i_rst_n && (|in_packet_r)) ##1 !i_rst_n);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind qlb_fh_top qlb_fh_tb_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_tvalid         (tvalid),
    .i_tlast          ({i_r_tlast, i_b_tlast, i_a_tlast}),
    .i_r_tready       (o_r_tready),
    .i_req_tvalid     (o_req_tvalid),
    .i_req_tready     (i_req_tready),
    .i_ev_tvalid      (o_ev_tvalid),
    .i_ev_tready      (i_ev_tready),
    .i_irq            (o_irq),
    .i_ab_tvalid      ({i_b_tvalid, i_a_tvalid}),
    .i_awvalid        (i_axil_awvalid),
    .i_awready        (o_axil_awready),
    .i_awaddr         (i_axil_awaddr),
    .i_wvalid         (i_axil_wvalid),
    .i_wready         (o_axil_wready),
    .i_wdata          (i_axil_wdata),
    .i_wstrb          (i_axil_wstrb),
    .i_bvalid         (o_axil_bvalid),
    .i_bready         (i_axil_bready),
    .i_arvalid        (i_axil_arvalid),
    .i_arready        (o_axil_arready),
    .i_araddr         (i_axil_araddr),
    .i_enable         (enable),
    .i_recover_en     (recover_en),
    .i_flush          (flush),
    .i_new_session    (new_session),
    .i_high_water     (high_water),
    .i_head_valid     (head_valid),
    .i_head           (head),
    .i_head_pop       (head_pop),
    .i_head_take      (head_take),
    .i_held_words     (held_words[LINE_B:LINE_A]),
    .i_held_desc      (held_desc[LINE_B:LINE_A]),
    .i_line_count     (line_count),
    .i_dup            (dup),
    .i_based          (based),
    .i_both_ahead     (both_ahead),
    .i_lose           (lose),
    .i_lost           (lost),
    .i_lost_range     (lost_range),
    .i_take_valid     (take_valid),
    .i_take           (take),
    .i_gap_open       (gap_open),
    .i_gap_confirmed  (gap_confirmed),
    .i_count_request  (count_request),
    .i_count_retry    (count_retry),
    .i_count_recovered(count_recovered),
    .i_count_skipped  (count_skipped),
    .i_count_unknown  (count_unknown),
    .i_double_pop     (u_decode.pop_second),
    .i_ev_fifo_full   (u_decode.u_event_fifo.o_full)
);
