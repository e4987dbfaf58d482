// Message walk over a two-chunk byte window, event build and the event FIFO.
module qlb_fh_decode
  import qlb_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CHUNKS
    input  logic   i_chunk_valid,
    input  chunk_t i_chunk,
    output logic   o_chunk_credit,

    // SEQUENCE
    input  feed_t i_feed,
    input  seq_t  i_event_base,
    output seq_t  o_event_seq,

    // EVENTS
    output logic                 o_ev_tvalid,
    input  logic                 i_ev_tready,
    output logic [EV_DATA_W-1:0] o_ev_tdata,
    output logic [EV_USER_W-1:0] o_ev_tuser,
    output logic [   FEED_W-1:0] o_ev_tid,

    // COUNTS
    output logic o_count_event,
    output logic o_count_skipped,
    output logic o_count_unknown
);

  localparam int SLOT_CNT_W = $clog2(CHUNK_CREDITS + 1);
  localparam int WINDOW_BYTES = 2 * CHUNK_BYTES;
  localparam int OFF_W = $clog2(CHUNK_BYTES);
  localparam int NEXT_W = MSG_LEN_W + 1;  // offset, length field and body
  localparam int DROP_W = NEXT_W - OFF_W;
  localparam int LEN_BYTES = 2;
  localparam int MSG_BYTES = LEN_BYTES + BODY_ADD;  // longest layout
  localparam int EV_TYPE_W = 3;
  localparam int FIFO_CNT_W = $clog2(EV_FIFO_DEPTH + 1);

  typedef logic [OFF_W-1:0] off_t;
  typedef logic [OFF_W+1:0] low_t;  // offset, length field and the low length bits
  typedef logic [NEXT_W-1:0] next_t;
  typedef logic [DROP_W-1:0] drop_t;
  typedef logic [MSG_BYTES*8-1:0] message_t;

  typedef struct packed {
    feed_t                tid;
    logic [EV_USER_W-1:0] user;
    logic [EV_DATA_W-1:0] data;
  } ev_beat_t;

  // Byte k of a message, length field included
  function automatic logic [7:0] msg_byte(message_t fields, int k);
    return fields[8*k+:8];
  endfunction

  function automatic logic [31:0] msg_be32(message_t fields, int k);
    return {
      msg_byte(fields, k), msg_byte(fields, k + 1), msg_byte(fields, k + 2), msg_byte(fields, k + 3)
    };
  endfunction

  // CHUNK WINDOW
  // Slot 0 is the head chunk and slot 1 the chunk behind it, so the window
  // needs no pointer mux in front of the byte select.
  chunk_t       [ CHUNK_CREDITS-1:0] slot_r;
  chunk_t       [ CHUNK_CREDITS-1:0] slot_nxt;
  logic         [    SLOT_CNT_W-1:0] slot_count_r;
  logic         [    SLOT_CNT_W-1:0] slot_count_nxt;
  logic         [    SLOT_CNT_W-1:0] fill;
  logic                              pop;
  logic                              pop_second;  // with pop, the chunk behind the head too
  chunk_t                            head;
  logic         [ CHUNK_BYTES*8-1:0] behind_data;
  logic                              behind_eop;
  chunk_bytes_t                      behind_bytes;
  logic         [WINDOW_BYTES*8-1:0] window;
  logic                              head_valid;
  logic                              behind_valid;

  assign head         = slot_r[0];
  assign behind_data  = slot_r[1].data;
  assign behind_eop   = slot_r[1].eop;
  assign behind_bytes = slot_r[1].bytes;
  assign window       = {behind_data, head.data};
  assign head_valid   = (slot_count_r != '0);
  assign behind_valid = (slot_count_r > SLOT_CNT_W'(1));
  assign fill         = slot_count_r - SLOT_CNT_W'(pop) - SLOT_CNT_W'(pop_second);

  always_comb begin
    slot_nxt = slot_r;
    if (pop_second) begin
      for (int slot = 0; slot < CHUNK_CREDITS - 2; slot++) begin
        slot_nxt[slot] = slot_r[slot+2];
      end
    end else if (pop) begin
      for (int slot = 0; slot < CHUNK_CREDITS - 1; slot++) begin
        slot_nxt[slot] = slot_r[slot+1];
      end
    end
    if (i_chunk_valid) begin
      slot_nxt[fill] = i_chunk;
    end
    slot_count_nxt = fill + SLOT_CNT_W'(i_chunk_valid);
  end

  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
  end

  // WALK STATE
  logic                     in_packet_r;
  logic                     in_packet_nxt;
  logic                     drain_r;  // last message walked, pop up to the end of the packet
  logic                     drain_nxt;
  off_t                     off_r;
  off_t                     off_nxt;
  drop_t                    drop_r;  // 2 or more: chunks to pop before the next message
  drop_t                    drop_nxt;
  count_t                   left_r;  // messages left in the packet
  count_t                   left_nxt;
  count_t                   skip_left_r;  // messages left to skip
  count_t                   skip_left_nxt;

  // MESSAGE SELECT
  logic                     starting;
  logic                     skip_chunk;
  logic                     at_message;
  logic                     dropping;
  off_t                     off_sel;
  message_t                 message;
  logic     [MSG_LEN_W-1:0] msg_len;
  next_t                    next_pos;
  low_t                     low_sum;
  logic                     len_high;
  logic                     crosses;
  logic                     fits;
  count_t                   skip_sel;
  count_t                   left_sel;
  logic                     deliver;
  logic                     has_message;
  logic                     data_ready;
  logic                     room;
  logic                     go;
  logic                     last;
  logic                     fifo_full;

  assign starting = !in_packet_r && head_valid && !head.skip;
  assign skip_chunk = !in_packet_r && head_valid && head.skip;
  assign at_message = in_packet_r && !drain_r && (drop_r[DROP_W-1:1] == '0);
  assign dropping = in_packet_r && !drain_r && (drop_r[DROP_W-1:1] != '0);

  assign off_sel = starting ? off_t'(MSG_FIRST) : off_r;
  assign message = message_t'(window >> {off_sel, 3'b000});
  assign msg_len = {msg_byte(message, 0), msg_byte(message, 1)};

  // WALK LOOP
  // Only the low length bits go through the add, so the pop and the next
  // offset wait on a short add and not a full-length one. A fit is judged
  // only where the length field lies in the head, because the chunk behind
  // may not have arrived.
  assign low_sum = low_t'(off_sel) + low_t'(LEN_BYTES) + low_t'(msg_len[OFF_W-1:0]);
  assign len_high = (msg_len[MSG_LEN_W-1:OFF_W] != '0);
  assign crosses = len_high || (low_sum[OFF_W+1:OFF_W] != '0);
  assign fits = (off_sel <= off_t'(CHUNK_BYTES - LEN_BYTES - MIN_BODY_BYTES)) && !len_high &&
      (low_sum <= low_t'(CHUNK_BYTES));
  assign next_pos = {
    msg_len[MSG_LEN_W-1:OFF_W] + DROP_W'(low_sum[OFF_W+1:OFF_W]), low_sum[OFF_W-1:0]
  };

  assign skip_sel = starting ? head.first : skip_left_r;
  assign left_sel = starting ? head.count : left_r;
  assign deliver = (skip_sel == '0);
  assign last = (left_sel == count_t'(1));
  assign has_message = starting ? (head.count != '0) : at_message;

  // A message that does not end in the head chunk needs the chunk behind it
  assign data_ready = head_valid && (head.eop || behind_valid || fits);
  assign room = !deliver || !fifo_full;
  assign go = has_message && data_ready && room;

  always_comb begin
    pop           = 1'b0;
    pop_second    = 1'b0;
    in_packet_nxt = in_packet_r;
    drain_nxt     = drain_r;
    off_nxt       = off_r;
    drop_nxt      = drop_r;
    left_nxt      = left_r;
    skip_left_nxt = skip_left_r;

    if (skip_chunk) begin
      pop = 1'b1;
    end else if (starting && !has_message) begin
      in_packet_nxt = 1'b1;
      drain_nxt     = 1'b1;
    end else if (go) begin
      in_packet_nxt = 1'b1;
      left_nxt      = left_sel - 1'b1;
      skip_left_nxt = deliver ? '0 : skip_sel - 1'b1;
      if (last) begin
        // The packet ends in the head or in the chunk behind it, or a drain
        // pops the rest.
        pop           = 1'b1;
        pop_second    = !head.eop && behind_valid && behind_eop;
        in_packet_nxt = !head.eop && !pop_second;
        drain_nxt     = !head.eop && !pop_second;
        drop_nxt      = '0;
      end else begin
        off_nxt  = low_sum[OFF_W-1:0];
        drop_nxt = next_pos[NEXT_W-1:OFF_W];
        pop      = crosses;
      end
    end else if (dropping && head_valid) begin
      pop      = 1'b1;
      drop_nxt = drop_r - 1'b1;
    end else if (drain_r && head_valid) begin
      pop = 1'b1;
      if (head.eop) begin
        drain_nxt     = 1'b0;
        in_packet_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_count_r <= '0;
      in_packet_r  <= 1'b0;
      drain_r      <= 1'b0;
      off_r        <= '0;
      drop_r       <= '0;
      left_r       <= '0;
      skip_left_r  <= '0;
    end else begin
      slot_count_r <= slot_count_nxt;
      in_packet_r  <= in_packet_nxt;
      drain_r      <= drain_nxt;
      off_r        <= off_nxt;
      drop_r       <= drop_nxt;
      left_r       <= left_nxt;
      skip_left_r  <= skip_left_nxt;
    end
  end

  // EVENT BUILD
  logic     [           7:0] msg_type;
  logic                      book;
  logic                      ignored;
  logic                      long_enough;
  ev_type_e                  ev_type;
  logic     [   INSTR_W-1:0] instr;
  logic     [ORDER_ID_W-1:0] order_id;
  logic     [   PRICE_W-1:0] price;
  logic     [     QTY_W-1:0] qty;
  logic                      side;
  logic                      is_event;

  assign msg_type = msg_byte(message, LEN_BYTES);
  assign instr    = msg_be32(message, LEN_BYTES + OFF_INSTR);

  always_comb begin
    book = 1'b1;
    ignored = 1'b0;
    long_enough = 1'b0;
    ev_type = EV_ADD;
    order_id = {
      msg_be32(message, LEN_BYTES + OFF_ORDER_ID), msg_be32(message, LEN_BYTES + OFF_ORDER_ID + 4)
    };
    price = '0;
    qty = '0;
    side = 1'b0;
    case (msg_type)
      MSG_ADD: begin
        long_enough = (msg_len >= MSG_LEN_W'(BODY_ADD));
        side        = message[8*(LEN_BYTES+OFF_ADD_SIDE)];
        price       = msg_be32(message, LEN_BYTES + OFF_ADD_PRICE);
        qty         = msg_be32(message, LEN_BYTES + OFF_ADD_QTY);
      end
      MSG_MODIFY: begin
        ev_type     = EV_MODIFY;
        long_enough = (msg_len >= MSG_LEN_W'(BODY_MODIFY));
        price       = msg_be32(message, LEN_BYTES + OFF_MODIFY_PRICE);
        qty         = msg_be32(message, LEN_BYTES + OFF_MODIFY_QTY);
      end
      MSG_DELETE: begin
        ev_type     = EV_DELETE;
        long_enough = (msg_len >= MSG_LEN_W'(BODY_DELETE));
      end
      MSG_EXECUTE: begin
        ev_type     = EV_EXECUTE;
        long_enough = (msg_len >= MSG_LEN_W'(BODY_EXECUTE));
        qty         = msg_be32(message, LEN_BYTES + OFF_EXECUTE_QTY);
      end
      MSG_CLEAR: begin
        ev_type     = EV_CLEAR;
        long_enough = (msg_len >= MSG_LEN_W'(BODY_CLEAR));
        order_id    = '0;
      end
      MSG_SYSTEM, MSG_TRADE, MSG_STATUS: begin
        book    = 1'b0;
        ignored = 1'b1;
      end
      default: begin
        book = 1'b0;
      end
    endcase
  end

  assign is_event = go && deliver && book && long_enough;

  // EVENT SEQUENCE
  logic started_r;
  seq_t seq_r;
  seq_t seq_inc;

  // A skip chunk carries the number of sequences it skips in its count
  assign seq_inc = seq_r + (skip_chunk ? seq_t'(head.count) : seq_t'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      seq_r     <= '0;
    end else begin
      started_r <= started_r || i_chunk_valid;
      if (!started_r) begin
        seq_r <= i_event_base;
      end else if (is_event || skip_chunk) begin
        seq_r <= seq_inc;
      end
    end
  end

  assign o_event_seq = seq_r;

  // EVENT FIFO
  ev_beat_t                  ev_in;
  ev_beat_t                  ev_out;
  logic                      fifo_empty;
  logic                      fifo_pop;
  logic     [FIFO_CNT_W-1:0] fifo_count;

  always_comb begin
    ev_in                              = '0;
    ev_in.tid                          = i_feed;
    ev_in.data[EV_ID_LSB+:ORDER_ID_W]  = order_id;
    ev_in.data[EV_PRICE_LSB+:PRICE_W]  = price;
    ev_in.data[EV_QTY_LSB+:QTY_W]      = qty;
    ev_in.user[EV_SEQ_LSB+:SEQ_W]      = seq_r;
    ev_in.user[EV_INSTR_LSB+:INSTR_W]  = instr;
    ev_in.user[EV_SIDE_BIT]            = side;
    ev_in.user[EV_TYPE_LSB+:EV_TYPE_W] = ev_type;
  end

  assign fifo_pop = o_ev_tvalid && i_ev_tready;

  qlb_fifo #(
      .WIDTH($bits(ev_beat_t)),
      .DEPTH(EV_FIFO_DEPTH)
  ) u_event_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (is_event),
      .i_data (ev_in),
      .i_pop  (fifo_pop),
      .o_data (ev_out),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign o_ev_tvalid = !fifo_empty;
  assign o_ev_tdata  = ev_out.data;
  assign o_ev_tuser  = ev_out.user;
  assign o_ev_tid    = ev_out.tid;

  // CREDITS AND COUNTS
  // A double pop owes one credit to the next cycle, since a pulse returns one.
  logic [SLOT_CNT_W-1:0] credit_owed_r;
  logic [SLOT_CNT_W-1:0] credit_owed;
  logic                  credit_send;
  logic                  credit_r;
  logic                  count_event_r;
  logic                  count_skipped_r;
  logic                  count_unknown_r;

  assign credit_owed = credit_owed_r + SLOT_CNT_W'(pop) + SLOT_CNT_W'(pop_second);
  assign credit_send = (credit_owed != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_owed_r   <= '0;
      credit_r        <= 1'b0;
      count_event_r   <= 1'b0;
      count_skipped_r <= 1'b0;
      count_unknown_r <= 1'b0;
    end else begin
      credit_owed_r   <= credit_owed - SLOT_CNT_W'(credit_send);
      credit_r        <= credit_send;
      count_event_r   <= fifo_pop;
      count_skipped_r <= go && deliver && ignored;
      count_unknown_r <= go && deliver && !ignored && !(book && long_enough);
    end
  end

  assign o_chunk_credit  = credit_r;
  assign o_count_event   = count_event_r;
  assign o_count_skipped = count_skipped_r;
  assign o_count_unknown = count_unknown_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_count_r <= SLOT_CNT_W'(CHUNK_CREDITS))
  else $error("qlb_fh_decode: more chunks held than credits");
  a_chunk_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid |-> (slot_count_r != SLOT_CNT_W'(CHUNK_CREDITS)))
  else $error("qlb_fh_decode: chunk sent without a credit");
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid)
  else $error("qlb_fh_decode: pop of an empty window");
  a_pop_second_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_second |-> pop && behind_valid)
  else $error("qlb_fh_decode: double pop without a chunk behind the head");
  a_credit_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_owed_r + SLOT_CNT_W'(credit_r) + slot_count_r <= SLOT_CNT_W'(CHUNK_CREDITS))
  else $error("qlb_fh_decode: credits owed exceed the chunks taken");
  a_last_crosses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && last && !head.eop |-> (next_pos > next_t'(CHUNK_BYTES)))
  else $error("qlb_fh_decode: last message ends in a head that is not the end of its packet");
  a_chunk_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chunk_valid |-> !$isunknown(
      {i_chunk.sop, i_chunk.eop, i_chunk.skip}
  ))
  else $error("qlb_fh_decode: chunk flags unknown");
  a_start_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starting |-> head.sop)
  else $error("qlb_fh_decode: packet does not start with a first chunk");
  a_no_skip_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_packet_r && head_valid |-> !head.skip)
  else $error("qlb_fh_decode: skip chunk inside a packet");
  a_first_in_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      starting && has_message |-> (head.first < head.count))
  else $error("qlb_fh_decode: first message beyond the packet count");
  a_walk_in_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && head.eop |-> (next_pos <= next_t'(head.bytes)))
  else $error("qlb_fh_decode: message runs past the packet");
  a_walk_in_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && !head.eop && behind_eop |-> (next_pos <= next_t'(CHUNK_BYTES) + next_t'(behind_bytes)))
  else $error("qlb_fh_decode: message runs past the packet");
  a_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && last && head.eop |-> (next_pos == next_t'(head.bytes)))
  else $error("qlb_fh_decode: last message does not end the packet");
  a_more_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && !last && head.eop |-> (next_pos < next_t'(head.bytes)))
  else $error("qlb_fh_decode: packet ends before its count");
  a_drop_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dropping && head_valid |-> !head.eop)
  else $error("qlb_fh_decode: long message runs past the packet");
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_event |-> !fifo_full)
  else $error("qlb_fh_decode: event FIFO overflow");
  a_fifo_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= FIFO_CNT_W'(EV_FIFO_DEPTH))
  else $error("qlb_fh_decode: event FIFO count out of range");
  a_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_tvalid && !i_ev_tready |=> o_ev_tvalid && $stable(
      {o_ev_tdata, o_ev_tuser, o_ev_tid}
  ))
  else $error("qlb_fh_decode: event beat changed while stalled");
`endif

endmodule
