// Framing checks and message walk of the packet arriving on a line.
module qlb_fh_line_check
  import qlb_fh_pkg::*;
#(
    parameter bit HAS_READY = 1'b0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_restart,      // abandon the packet in progress
    input  logic                        i_valid,        // beat of a packet, not discarded
    input  beat_t                       i_beat,
    input  logic        [SESSION_W-1:0] i_session,
    input  logic                        i_buffer_full,
    input  logic                        i_desc_full,
    output logic                        o_first,        // the beat would start a packet
    output logic                        o_drop,
    output logic                        o_store,
    output line_count_t                 o_reason,       // store or the first drop reason
    output seq_t                        o_seq,
    output count_t                      o_count,
    output pkt_len_t                    o_len
);

  localparam int BEAT_W = 8;  // beats of a packet, up to the oversize beat
  localparam int OFFSET_W = 12;  // packet byte offset, bit 11 set is past any packet
  localparam int LANE_W = $clog2(KEEP_W);
  localparam int BYTES_W = LANE_W + 1;
  localparam int COUNT_BEAT = 2;  // beat that carries the message count
  localparam int SEQ_BEAT = 1;  // beat that carries the sequence

  typedef logic [BEAT_W-1:0] beat_index_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [BYTES_W-1:0] lane_bytes_t;
  typedef logic [MSG_LEN_W-1:0] msg_len_t;

  function automatic logic [63:0] swap_bytes(logic [63:0] data);
    logic [63:0] swapped;
    for (int i = 0; i < 8; i++) begin
      swapped[8*i+:8] = data[8*(7-i)+:8];
    end
    return swapped;
  endfunction

  // PACKET STATE
  beat_index_t       beat_r;  // beats of the packet so far
  offset_t           next_r;  // byte where the next message starts
  count_t            started_r;  // messages started
  logic              split_r;  // length field waits for its low byte
  logic        [7:0] split_high_r;
  seq_t              seq_r;
  count_t            count_r;

  // BEAT BYTES
  logic        [7:0] lane_byte                                       [KEEP_W];
  logic              last;
  logic              keep_ok;
  lane_bytes_t       last_bytes;  // bytes of a TLAST beat
  offset_t           pkt_bytes;

  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      lane_byte[i] = i_beat.data[8*i+:8];
    end
  end

  assign last    = i_beat.last;
  assign keep_ok = (i_beat.keep != '0) && ((i_beat.keep & (i_beat.keep + 1'b1)) == '0);

  // A TKEEP that is not a run of ones is malformed, and its bytes count up to
  // the highest lane set, so that the runt check still has a length.
  always_comb begin
    last_bytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (i_beat.keep[i]) begin
        last_bytes = lane_bytes_t'(i + 1);
      end
    end
  end

  assign pkt_bytes = {beat_r, 3'b000} + OFFSET_W'(last_bytes);

  // MESSAGE WALK
  // At most one message starts in a beat, so the loop is one byte select and
  // one short add. A length field in the last lane finishes in the next beat,
  // and a 6-byte body behind it puts the next start in that lane again.
  lane_t       offset;
  logic        in_beat;
  logic        lane_start;  // start found by the walk pointer
  logic        chain_start;  // start in lane 7 behind a split field
  logic        starts;
  logic        field_done;
  msg_len_t    field;
  offset_t     next_sum;
  count_t      count_now;
  logic        extra_msg;
  logic        short_msg;
  logic        end_ok;
  logic        count_ok;
  lane_bytes_t tail_bytes;  // body bytes after a field that ends in this beat

  assign offset = next_r[LANE_W-1:0];
  assign in_beat = (next_r[OFFSET_W-1:LANE_W] == {1'b0, beat_r});
  assign lane_start = !o_first && !split_r && in_beat && (!last || (BYTES_W'(offset) < last_bytes));
  assign chain_start = split_r && (field == MSG_LEN_W'(MIN_BODY_BYTES)) &&
      (!last || (last_bytes == BYTES_W'(KEEP_W)));
  assign starts = lane_start || chain_start;

  always_comb begin
    if (split_r) begin
      field      = {split_high_r, lane_byte[0]};
      field_done = 1'b1;
    end else begin
      field = {lane_byte[offset], lane_byte[offset+1'b1]};
      field_done = lane_start && (offset != lane_t'(KEEP_W - 1)) &&
          (!last || (BYTES_W'(offset) + 1'b1 < last_bytes));
    end
  end

  always_comb begin
    if (field[MSG_LEN_W-1:PKT_LEN_W] != '0) begin
      next_sum = '1;
    end else begin
      next_sum = OFFSET_W'(next_r[PKT_LEN_W-1:0]) + OFFSET_W'(field[PKT_LEN_W-1:0]) + OFFSET_W'(2);
    end
  end

  assign count_now  = (beat_r == BEAT_W'(COUNT_BEAT)) ? {lane_byte[0], lane_byte[1]} : count_r;
  assign extra_msg  = starts && (started_r == count_now);
  assign short_msg  = field_done && (field < MSG_LEN_W'(MIN_BODY_BYTES));
  assign tail_bytes = last_bytes - BYTES_W'(offset) - BYTES_W'(2);

  // The end is checked without the walk's add: a field that ends in the
  // TLAST beat must give exactly the bytes left in it.
  always_comb begin
    if (split_r) begin
      end_ok = (field == MSG_LEN_W'(last_bytes) - 1'b1);
    end else if (lane_start) begin
      end_ok = field_done && (field == MSG_LEN_W'(tail_bytes));
    end else begin
      end_ok = (next_r == pkt_bytes);
    end
  end

  assign count_ok = starts ? (started_r + 1'b1 == count_now) : (started_r == count_now);

  // DROP REASONS
  logic frame;
  logic runt;
  logic oversize;
  logic session;
  logic malformed;
  logic overflow;
  logic any_drop;

  assign o_first = (beat_r == '0);
  assign frame = last && i_beat.user;
  assign runt = last && ((beat_r < BEAT_W'(COUNT_BEAT)) ||
      ((beat_r == BEAT_W'(COUNT_BEAT)) && (last_bytes < BYTES_W'(HDR_BYTES - 8 * COUNT_BEAT))));
  assign oversize = (beat_r == BEAT_W'(MAX_PKT_BEATS));
  assign session = o_first && !last && (swap_bytes(i_beat.data) != i_session);
  assign malformed = extra_msg || short_msg || (last && (!keep_ok || !end_ok || !count_ok));
  assign overflow = !HAS_READY && (i_buffer_full || (last && i_desc_full));
  assign any_drop = frame || runt || oversize || session || malformed || overflow;

  assign o_drop = i_valid && any_drop;
  assign o_store = i_valid && last && !any_drop;

  always_comb begin
    o_reason = '0;
    if (i_valid) begin
      if (frame) begin
        o_reason.frame = 1'b1;
      end else if (runt) begin
        o_reason.runt = 1'b1;
      end else if (oversize) begin
        o_reason.oversize = 1'b1;
      end else if (session) begin
        o_reason.session = 1'b1;
      end else if (malformed) begin
        o_reason.malformed = 1'b1;
      end else if (overflow) begin
        o_reason.overflow = 1'b1;
      end else if (last) begin
        o_reason.packet = 1'b1;
      end
    end
  end

  assign o_seq   = seq_r;
  assign o_count = count_now;
  assign o_len   = pkt_bytes[PKT_LEN_W-1:0];

  // STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r  <= '0;
      split_r <= 1'b0;
    end else if (i_restart) begin
      beat_r  <= '0;
      split_r <= 1'b0;
    end else if (i_valid) begin
      if (any_drop || last) begin
        beat_r  <= '0;
        split_r <= 1'b0;
      end else begin
        beat_r  <= beat_r + 1'b1;
        split_r <= chain_start || (lane_start && !field_done);
      end
    end
  end

  // The first beat loads the walk as well, but the walk is reset too. Without
  // it the netlist folds that load into the increment and keeps an unknown
  // count unknown through the load in a four-state run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r    <= OFFSET_W'(MSG_FIRST);
      started_r <= '0;
    end else if (i_valid) begin
      if (o_first) begin
        next_r    <= OFFSET_W'(MSG_FIRST);
        started_r <= '0;
      end else begin
        if (field_done) begin
          next_r <= next_sum;
        end
        if (starts) begin
          started_r <= started_r + 1'b1;
        end
      end
    end
  end

  // Header fields need no reset, because the first beats load them
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (!o_first && starts) begin
        split_high_r <= lane_byte[KEEP_W-1];
      end
      if (beat_r == BEAT_W'(SEQ_BEAT)) begin
        seq_r <= swap_bytes(i_beat.data);
      end
      if (beat_r == BEAT_W'(COUNT_BEAT)) begin
        count_r <= count_now;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_reason))
  else $error("qlb_fh_line_check: more than one count at a beat");
  a_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_r <= BEAT_W'(MAX_PKT_BEATS))
  else $error("qlb_fh_line_check: packet past the oversize beat");
  a_walk_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && field_done && !short_msg |-> (next_sum > next_r))
  else $error("qlb_fh_line_check: walk did not move forward");
`endif

endmodule
