// Event sequence of the feed handler decoder against the skip entries of the chunk stream.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_fh_evseq
  import qlb_fh_pkg::*;
#(
    localparam int QUEUE_DEPTH = CHUNK_CREDITS,  // skips in the window at most
    localparam int GHOST_DEPTH = EV_FIFO_DEPTH
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    // CHUNKS
    input logic                   i_chunk_valid,
    input chunk_t                 i_chunk,
    // SEQUENCE
    input seq_t                   i_event_base,
    input seq_t                   i_event_seq,
    // EVENTS
    input logic                   i_ev_tvalid,
    input logic                   i_ev_tready,
    input logic   [EV_USER_W-1:0] i_ev_tuser,
    // WALK OF THE UNIT
    input logic                   i_walk_start,    // a packet's walk begins
    input logic                   i_in_packet,
    input logic                   i_event_made,    // event pushed into the event FIFO
    input logic                   i_skip_done,     // skip entry taken from the window
    input logic                   i_fifo_full,
    input logic                   i_message_waits  // a book message waits for FIFO room
);

  localparam int POS_W = 8;  // packets counted modulo 256
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int GHOST_PTR_W = $clog2(GHOST_DEPTH);

  typedef logic [POS_W-1:0] pos_t;

  seq_t ev_seq;

  assign ev_seq = i_ev_tuser[EV_SEQ_LSB+:SEQ_W];

  // BASE
  // The sequence follows EVENT_BASE until the first chunk arrives. The unit's
  // sequence register holds its reset value in the first cycle after reset,
  // which no host read can sample, so the check starts a cycle later.
  logic   started_r;
  logic   live_r;
  seq_t   next_r;  // sequence the next event will carry
  count_t skip_due_count;  // count of the oldest skip not taken

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      live_r    <= 1'b0;
    end else begin
      started_r <= started_r || i_chunk_valid;
      live_r    <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      next_r <= i_event_base;
    end else begin
      next_r <= next_r + seq_t'(i_event_made) + (i_skip_done ? seq_t'(skip_due_count) : '0);
    end
  end

  // ENTRY ORDER
  // Each skip is queued with the number of packets that arrived before it
  // and with its count. It must be taken exactly when the walk has started
  // those packets and is outside a packet, and no packet may start while it
  // is due.
  pos_t                     arrived_r;  // packets arrived
  pos_t                     walked_r;  // packet walks started
  pos_t   [QUEUE_DEPTH-1:0] skip_pos_r;
  count_t [QUEUE_DEPTH-1:0] skip_count_r;
  logic   [  QUEUE_PTR_W:0] skip_wr_r;
  logic   [  QUEUE_PTR_W:0] skip_rd_r;
  logic                     skip_pending;
  pos_t                     skip_due_pos;
  logic                     skip_due;

  assign skip_pending   = (skip_wr_r != skip_rd_r);
  assign skip_due_pos   = skip_pos_r[skip_rd_r[QUEUE_PTR_W-1:0]];
  assign skip_due       = skip_pending && (skip_due_pos == walked_r);
  assign skip_due_count = skip_count_r[skip_rd_r[QUEUE_PTR_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_r <= '0;
      walked_r  <= '0;
      skip_wr_r <= '0;
      skip_rd_r <= '0;
    end else begin
      if (i_chunk_valid && !i_chunk.skip && i_chunk.sop) begin
        arrived_r <= arrived_r + 1'b1;
      end
      if (i_walk_start) begin
        walked_r <= walked_r + 1'b1;
      end
      if (i_chunk_valid && i_chunk.skip) begin
        skip_wr_r <= skip_wr_r + 1'b1;
      end
      if (i_skip_done) begin
        skip_rd_r <= skip_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid && i_chunk.skip) begin
      skip_pos_r[skip_wr_r[QUEUE_PTR_W-1:0]]   <= arrived_r;
      skip_count_r[skip_wr_r[QUEUE_PTR_W-1:0]] <= i_chunk.count;
    end
  end

  // GHOST EVENT FIFO
  // Every event made is queued with the sequence that it must carry, and
  // must leave the port in order with it.
  seq_t [GHOST_DEPTH-1:0] expect_r;
  logic [  GHOST_PTR_W:0] ghost_wr_r;
  logic [  GHOST_PTR_W:0] ghost_rd_r;
  logic                   out_seen_r;
  seq_t                   out_seq_r;
  seq_t                   base_r;
  logic                   ghost_empty;
  logic [  GHOST_PTR_W:0] ghost_count;
  seq_t                   out_expect;

  assign ghost_empty = (ghost_wr_r == ghost_rd_r);
  assign ghost_count = ghost_wr_r - ghost_rd_r;
  assign out_expect  = expect_r[ghost_rd_r[GHOST_PTR_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ghost_wr_r <= '0;
      ghost_rd_r <= '0;
      out_seen_r <= 1'b0;
    end else begin
      if (i_event_made) begin
        ghost_wr_r <= ghost_wr_r + 1'b1;
      end
      if (i_ev_tvalid && i_ev_tready) begin
        ghost_rd_r <= ghost_rd_r + 1'b1;
        out_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      base_r <= i_event_base;
    end
    if (i_event_made) begin
      expect_r[ghost_wr_r[GHOST_PTR_W-1:0]] <= next_r;
    end
    if (i_ev_tvalid && i_ev_tready) begin
      out_seq_r <= ev_seq;
    end
  end

  // CHECKS
  logic sequence_ok;
  logic output_ok;
  logic skip_ok;
  logic walk_ok;
  logic count_ok;

  assign sequence_ok = !live_r || (i_event_seq == next_r);
  assign output_ok = !i_ev_tvalid || (!ghost_empty && (ev_seq == out_expect));
  assign skip_ok = !i_skip_done || (skip_due && !i_in_packet);
  assign walk_ok = !i_walk_start || ((arrived_r != walked_r) && !skip_due);
  assign count_ok = (ghost_count <= (GHOST_PTR_W + 1)'(GHOST_DEPTH))
      && ((skip_wr_r - skip_rd_r) <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH))
      && (!i_event_made || i_in_packet || i_walk_start);

  // ASSERTIONS
  a_event_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sequence_ok);
  a_event_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_ok);
  a_skip_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_ok);
  a_walk_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_ok);
  a_ghost_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);

  // COVERS
  logic       out_step;
  logic [1:0] skips_r;  // skip chunks taken since the last event made, saturating
  logic       skip_between_r;
  logic       two_skips_r;
  logic       first_skip_r;
  logic       full_skip_r;

  assign out_step = i_ev_tvalid && i_ev_tready && out_seen_r;

  // A skip taken between two events made, two skips back to back, and one
  // skip entry that carries the most skips a count can hold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skips_r        <= '0;
      skip_between_r <= 1'b0;
      two_skips_r    <= 1'b0;
      first_skip_r   <= 1'b0;
      full_skip_r    <= 1'b0;
    end else begin
      if (i_event_made) begin
        skips_r <= '0;
      end else if (i_skip_done && (skips_r != '1)) begin
        skips_r <= skips_r + 1'b1;
      end
      if (i_skip_done && (ghost_wr_r != '0) && (skips_r == '0) && (skip_due_count == count_t'(1)))
      begin
        skip_between_r <= 1'b1;
      end
      if (i_skip_done && (skips_r == 2'd1) && (skip_due_count == count_t'(1))) begin
        two_skips_r <= 1'b1;
      end
      if (i_skip_done && (ghost_wr_r != '0) && (skips_r == '0) && (skip_due_count == '1)) begin
        full_skip_r <= 1'b1;
      end
      if (i_skip_done && (ghost_wr_r == '0)) begin
        first_skip_r <= 1'b1;
      end
    end
  end

  c_skip_between :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_step && skip_between_r && (ev_seq == out_seq_r + seq_t'(2)));
  c_two_skips :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_step && two_skips_r && (ev_seq == out_seq_r + seq_t'(3)));
  c_skip_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      out_step && full_skip_r && (ev_seq == out_seq_r + seq_t'(1) + seq_t'(count_t'('1))));
  c_skip_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_tvalid && i_ev_tready && !out_seen_r && first_skip_r && (ev_seq != base_r));
  c_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fifo_full && i_message_waits);
  c_next_after_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fifo_full && i_ev_tvalid && i_ev_tready && i_message_waits && out_seen_r);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
