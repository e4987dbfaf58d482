// Feed handler decoder with free chunks under the reader's rules, for the event sequence proof.
module qlb_fv_fh_dec_harness
  import qlb_fh_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_chunk_valid,
    input chunk_t i_chunk,
    input feed_t  i_feed,
    input seq_t   i_event_base,
    input logic   i_ev_tready
);

  localparam int CREDIT_W = $clog2(CHUNK_CREDITS + 1);
  localparam int POS_W = PKT_LEN_W + 1;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [MSG_LEN_W-1:0] msg_len_t;

  // DECODER
  logic                  chunk_credit;
  seq_t                  event_seq;
  logic                  ev_tvalid;
  logic  [EV_DATA_W-1:0] ev_tdata;
  logic  [EV_USER_W-1:0] ev_tuser;
  feed_t                 ev_tid;
  logic                  count_event;
  logic                  count_skipped;
  logic                  count_unknown;

  qlb_fh_decode u_decode (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chunk_valid  (i_chunk_valid),
      .i_chunk        (i_chunk),
      .o_chunk_credit (chunk_credit),
      .i_feed         (i_feed),
      .i_event_base   (i_event_base),
      .o_event_seq    (event_seq),
      .o_ev_tvalid    (ev_tvalid),
      .i_ev_tready    (i_ev_tready),
      .o_ev_tdata     (ev_tdata),
      .o_ev_tuser     (ev_tuser),
      .o_ev_tid       (ev_tid),
      .o_count_event  (count_event),
      .o_count_skipped(count_skipped),
      .o_count_unknown(count_unknown)
  );

  qlb_fv_fh_evseq u_fv_fh_evseq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_chunk_valid(i_chunk_valid),
      .i_chunk(i_chunk),
      .i_event_base(i_event_base),
      .i_event_seq(event_seq),
      .i_ev_tvalid(ev_tvalid),
      .i_ev_tready(i_ev_tready),
      .i_ev_tuser(ev_tuser),
      .i_walk_start(u_decode.starting && (u_decode.go || !u_decode.has_message)),
      .i_in_packet(u_decode.in_packet_r),
      .i_event_made(u_decode.is_event),
      .i_skip_done(u_decode.skip_chunk),
      .i_fifo_full(u_decode.fifo_full),
      .i_message_waits(u_decode.has_message && u_decode.data_ready && u_decode.deliver
          && u_decode.book && u_decode.long_enough && !u_decode.room)
  );

  // CREDITS
  // A chunk is sent only with a credit, and a credit returned in a cycle can
  // be spent in it
  logic [CREDIT_W-1:0] credit_r;
  logic                credit_ok;

  assign credit_ok = (credit_r != '0) || chunk_credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(CHUNK_CREDITS);
    end else begin
      credit_r <= credit_r + CREDIT_W'(chunk_credit) - CREDIT_W'(i_chunk_valid);
    end
  end

  // FRAMING
  // Packets arrive whole in chunks of 32 bytes from the header on, the last
  // one holding the rest, and skips come only between packets. The first
  // message to deliver lies inside the count, as every take's does.
  logic in_packet_r;
  pos_t pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      pos_r       <= '0;
    end else if (i_chunk_valid && !i_chunk.skip) begin
      in_packet_r <= !i_chunk.eop;
      pos_r       <= i_chunk.eop ? '0 : (i_chunk.sop ? '0 : pos_r) + pos_t'(CHUNK_BYTES);
    end
  end

  // MESSAGE WALK
  // The line checks store a packet only when its messages, each with a body
  // of at least 6 bytes, end exactly at its last byte and number the count.
  // The walk follows the length fields, at most four message starts a chunk
  // because every message takes 8 bytes or more. A length field that starts
  // in the last byte of a chunk finishes in the next one.
  localparam int STARTS = CHUNK_BYTES / 8;
  localparam int NEXT_W = MSG_LEN_W + 2;

  typedef logic [NEXT_W-1:0] next_t;

  next_t        next_r;  // packet byte where the next message starts
  logic         split_r;  // length field waits for its low byte
  logic   [7:0] split_high_r;
  count_t       started_r;
  count_t       count_r;
  next_t        next_nxt;
  logic         split_nxt;
  logic   [7:0] split_high_nxt;
  count_t       started_nxt;
  logic         short_body;
  pos_t         chunk_start;
  next_t        chunk_end;

  assign chunk_start = i_chunk.sop ? '0 : pos_r;
  assign chunk_end   = next_t'(chunk_start) + next_t'(i_chunk.bytes);

  function automatic logic [7:0] chunk_byte(logic [CHUNK_BYTES*8-1:0] data, next_t index);
    return data[8*index[$clog2(CHUNK_BYTES)-1:0]+:8];
  endfunction

  always_comb begin
    next_t    lane;
    msg_len_t length;

    next_nxt       = i_chunk.sop ? next_t'(HDR_BYTES) : next_r;
    split_nxt      = i_chunk.sop ? 1'b0 : split_r;
    split_high_nxt = split_high_r;
    started_nxt    = i_chunk.sop ? '0 : started_r;
    short_body     = 1'b0;
    if (split_nxt) begin
      length     = {split_high_nxt, chunk_byte(i_chunk.data, '0)};
      short_body = (length < msg_len_t'(MIN_BODY_BYTES));
      next_nxt   = next_nxt + next_t'(length) + 1'b1;
      split_nxt  = 1'b0;
    end
    for (int k = 0; k < STARTS; k++) begin
      if (next_nxt < chunk_end) begin
        lane        = next_nxt - next_t'(chunk_start);
        started_nxt = started_nxt + 1'b1;
        if (next_nxt + 1'b1 == chunk_end) begin
          split_nxt      = 1'b1;
          split_high_nxt = chunk_byte(i_chunk.data, lane);
          next_nxt       = next_nxt + 1'b1;
        end else begin
          length = {chunk_byte(i_chunk.data, lane), chunk_byte(i_chunk.data, lane + 1'b1)};
          short_body = short_body || (length < msg_len_t'(MIN_BODY_BYTES));
          next_nxt = next_nxt + next_t'(length) + next_t'(2);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid && !i_chunk.skip) begin
      next_r       <= next_nxt;
      split_r      <= split_nxt;
      split_high_r <= split_high_nxt;
      started_r    <= started_nxt;
      if (i_chunk.sop) begin
        count_r <= i_chunk.count;
      end
    end
  end

  logic chunk_ok;
  logic walk_ok;

  always_comb begin
    chunk_ok = 1'b1;
    walk_ok  = 1'b1;
    if (i_chunk_valid) begin
      if (i_chunk.skip) begin
        chunk_ok = !in_packet_r && !i_chunk.sop && !i_chunk.eop;
      end else begin
        chunk_ok = (i_chunk.sop == !in_packet_r) && (i_chunk.bytes != '0)
            && (i_chunk.bytes <= chunk_bytes_t'(CHUNK_BYTES))
            && (i_chunk.eop || (i_chunk.bytes == chunk_bytes_t'(CHUNK_BYTES)))
            && (!i_chunk.sop || (i_chunk.first < i_chunk.count))
            && (chunk_start + pos_t'(i_chunk.bytes) <= pos_t'(MAX_PKT_BYTES))
            && (!i_chunk.eop || (chunk_start + pos_t'(i_chunk.bytes) >= pos_t'(HDR_BYTES)));
        walk_ok = !short_body && (!i_chunk.eop || ((next_nxt == chunk_end) && !split_nxt
            && (started_nxt == (i_chunk.sop ? i_chunk.count : count_r))));
      end
    end
  end

  logic init_r = 1'b0;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b1;
  end

  m_credit :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_chunk_valid || credit_ok);
  m_chunk :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) chunk_ok);
  m_walk :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) walk_ok);
  m_reset_first :
  assume property (@(posedge i_clk) init_r || !i_rst_n);
  m_no_chunk_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_chunk_valid);

endmodule
