// Feed handler line buffer with free beats, pops, takes and read-done pulses, for the ownership proof.
module qlb_fv_fh_line_harness
  import qlb_fh_pkg::*;
  import qlb_fv_fh_ring_pkg::*;
#(
    parameter  int WORDS     = LINE_WORDS,
    parameter  bit HAS_READY = 1'b0,
    localparam int ADDR_W    = $clog2(WORDS),
    localparam int BANK_W    = $clog2(NUM_BANKS)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_enable,
    input logic   [SESSION_W-1:0] i_session,
    input logic                   i_flush,
    input logic                   i_tvalid,
    input beat_t                  i_beat,
    input logic                   i_head_pop,
    input logic                   i_head_take,
    input logic                   i_rd_en,
    input waddr_t                 i_rd_addr,
    input logic                   i_read_done
);

  localparam int TAKE_W = 4;
  localparam int MAX_UNREAD = TAKE_DEPTH + 1;  // reader queue and the take leaving it

  typedef logic [TAKE_W-1:0] take_count_t;

  // LINE
  logic                        tready;
  logic                        head_valid;
  head_t                       head;
  word_t       [NUM_BANKS-1:0] rd_data;
  held_t                       held_words;
  held_t                       held_desc;
  line_count_t                 count;

  qlb_fh_line #(
      .WORDS    (WORDS),
      .HAS_READY(HAS_READY)
  ) u_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_session   (i_session),
      .i_flush     (i_flush),
      .i_tvalid    (i_tvalid),
      .o_tready    (tready),
      .i_beat      (i_beat),
      .o_head_valid(head_valid),
      .o_head      (head),
      .i_head_pop  (i_head_pop),
      .i_head_take (i_head_take),
      .i_rd_en     (i_rd_en),
      .i_rd_addr   (i_rd_addr),
      .o_rd_data   (rd_data),
      .i_read_done (i_read_done),
      .o_held_words(held_words),
      .o_held_desc (held_desc),
      .o_count     (count)
  );

  // The buffer RAMs have no reader in this model, so the front end removes
  // them with part of their write enables. The write is taken from the terms
  // that the line builds its bank write enables from.
  logic [NUM_BANKS-1:0] buffer_write;

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      buffer_write[k] = u_line.check_valid && !u_line.buffer_full
          && (u_line.wr_ptr_r[BANK_W-1:0] == BANK_W'(k));
    end
  end

  qlb_fv_fh_ring #(
      .WORDS(WORDS)
  ) u_fv_fh_ring (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_wr_en      (buffer_write),
      .i_wr_row     (u_line.wr_ptr_r[ADDR_W-1:BANK_W]),
      .i_store      (u_line.store),
      .i_store_first(u_line.first_word),
      .i_store_len  (u_line.desc_len),
      .i_head_valid (head_valid),
      .i_head       (head),
      .i_head_pop   (i_head_pop),
      .i_head_take  (i_head_take),
      .i_read_done  (i_read_done),
      .i_line_drop  ((count != '0) && !count.packet)
  );

  // ARBITER AND READER RULES
  // A head is popped only while valid and never in the cycle of a flush,
  // which cancels the decision in flight. The reader queue holds 4 takes, and
  // the read-done of the one leaving it comes a cycle late. A read-done
  // belongs to a take popped in an earlier cycle.
  take_count_t unread_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unread_r <= '0;
    end else begin
      unread_r <= unread_r + take_count_t'(i_head_pop && i_head_take) - take_count_t'(i_read_done);
    end
  end

  logic pop_ok;
  logic done_ok;
  logic room_ok;

  assign pop_ok = !i_head_pop || (head_valid && !i_flush);
  assign done_ok = !i_read_done || (unread_r != '0);
  assign room_ok = (unread_r + take_count_t'(i_head_pop && i_head_take) - take_count_t'(i_read_done))
      <= take_count_t'(MAX_UNREAD);

  logic init_r = 1'b0;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) init_r || !i_rst_n);
  m_pop :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) pop_ok);
  m_read_done :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) done_ok);
  m_reader_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) room_ok);

  // A descriptor that waits in the descriptor RAM, behind a full prefetch
  c_desc_ram :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_line.u_desc.ram_write);

`ifdef FV_LEMMAS
  // INDUCTION INVARIANTS
  // Every pointer of the line lies within one ring of the late free pointer,
  // in this order: the outstanding takes, the end of the last popped packet,
  // the queued descriptors end to end, the packet in progress and the write
  // pointer.
  localparam int PTR_W = ADDR_W + 1;
  localparam int DESC_DEPTH = WORDS / NUM_BANKS;
  localparam int DESC_PTR_W = $clog2(DESC_DEPTH) + 1;
  localparam int OUT_DEPTH = TAKE_DEPTH + 2;
  localparam int DIST_W = PTR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [DESC_PTR_W-1:0] desc_ptr_t;

  // A span of at most one ring, so that a distance plus a span fits DIST_W
  function automatic logic span_ok(pkt_len_t len);
    return (span_of(len) != '0) && (span_of(len) <= span_t'(WORDS));
  endfunction

  function automatic dist_t dist_of(ptr_t ptr);
    return dist_t'(ptr_t'(ptr - u_line.free_ptr_r));
  endfunction

  // Full pointer of the owner's first word, which the checker keeps in ring
  // bits only
  ptr_t owner_ptr_r;
  logic owner_store;

  assign owner_store = u_line.store && (span_t'(ADDR_W'(u_fv_fh_ring.word
      - u_line.first_word[ADDR_W-1:0])) < span_of(u_line.desc_len));

  always_ff @(posedge i_clk) begin
    if (owner_store) begin
      owner_ptr_r <= u_line.first_word;
    end
  end

  // Descriptor queue from the head to the push register. Each place holds
  // the descriptor that starts where the one before it ends, and the owner's
  // descriptor is found by its place in the queue.
  localparam int DESC_ADDR_W = DESC_PTR_W - 1;

  typedef logic [DESC_ADDR_W-1:0] desc_addr_t;
  typedef logic [7:0] place_t;

  ptr_t      ram_first [DESC_DEPTH];
  pkt_len_t  ram_len   [DESC_DEPTH];
  ptr_t      prefetch_end [2];
  pkt_len_t  prefetch_len [2];
  waddr_t    prefetch_addr [2];
  ptr_t      after_head;
  ptr_t      after_prefetch;
  ptr_t      after_inflight;
  ptr_t      after_ram;
  ptr_t      after_push;
  desc_ptr_t ram_used;
  logic      desc_chain_ok;
  logic      owner_found;
  logic      owner_entry_ok;

  assign ram_used = u_line.u_desc.ram_wr_ptr_r - u_line.u_desc.ram_rd_ptr_r;

  // Counted from the end of the last popped packet, which a move of the free
  // pointer leaves in place
  function automatic logic fits(ptr_t first, pkt_len_t len);
    return span_ok(len) && (dist_t'(ptr_t'(first - u_line.popped_end_r)) + dist_t'(span_of(len))
        <= dist_t'(ptr_t'(u_line.first_word - u_line.popped_end_r)));
  endfunction

  // RAM words as entry_t of qlb_fh_line_desc packs them, the first word
  // above the length
  always_comb begin
    for (int j = 0; j < DESC_DEPTH; j++) begin
      ram_first[j] = u_line.u_desc.u_desc_ram.mem_r[j][PKT_LEN_W+:PTR_W];
      ram_len[j]   = u_line.u_desc.u_desc_ram.mem_r[j][PKT_LEN_W-1:0];
    end
    for (int j = 0; j < 2; j++) begin
      prefetch_len[j]  = u_line.u_desc.prefetch_r[u_line.u_desc.prefetch_rd_r + 1'(j)].head.len;
      prefetch_end[j]  = u_line.u_desc.prefetch_r[u_line.u_desc.prefetch_rd_r + 1'(j)].last_end;
      prefetch_addr[j] = u_line.u_desc.prefetch_r[u_line.u_desc.prefetch_rd_r + 1'(j)].head.addr;
    end
  end

  assign after_head = u_line.u_desc.head_valid_r ? u_line.u_desc.head_r.last_end
      : u_line.popped_end_r;
  assign after_prefetch = (u_line.u_desc.prefetch_count_r == 2'd2) ? prefetch_end[1]
      : (u_line.u_desc.prefetch_count_r == 2'd1) ? prefetch_end[0] : after_head;
  assign after_inflight = u_line.u_desc.inflight_r
      ? u_line.u_desc.ram_data.first + ptr_t'(span_of(u_line.u_desc.ram_data.len)) : after_prefetch;
  assign after_ram = (ram_used == '0) ? after_inflight
      : ram_first[desc_addr_t'(u_line.u_desc.ram_wr_ptr_r - 1'b1)]
      + ptr_t'(span_of(ram_len[desc_addr_t'(u_line.u_desc.ram_wr_ptr_r - 1'b1)]));
  assign after_push = u_line.u_desc.push_valid_r ? u_line.u_desc.push_entry_r.first
      + ptr_t'(span_of(u_line.u_desc.push_entry_r.len)) : after_ram;

  always_comb begin
    desc_addr_t slot;
    desc_addr_t previous;
    logic       held;

    // Head, prefetch queue, RAM read in flight and push register. The head
    // and the prefetch queue hold a first word in ring bits only, so the
    // full pointer is the end of the place before.
    desc_chain_ok = (!u_line.u_desc.head_valid_r || (fits(u_line.popped_end_r,
        u_line.u_desc.head_r.head.len) && (u_line.u_desc.head_r.last_end == u_line.popped_end_r
        + ptr_t'(span_of(u_line.u_desc.head_r.head.len)))
        && (u_line.u_desc.head_r.head.addr == waddr_t'(u_line.popped_end_r[ADDR_W-1:0]))))
        && ((u_line.u_desc.prefetch_count_r == '0) || (fits(after_head, prefetch_len[0])
        && (prefetch_end[0] == after_head + ptr_t'(span_of(prefetch_len[0])))
        && (prefetch_addr[0] == waddr_t'(after_head[ADDR_W-1:0]))))
        && ((u_line.u_desc.prefetch_count_r != 2'd2) || (fits(prefetch_end[0], prefetch_len[1])
        && (prefetch_end[1] == prefetch_end[0] + ptr_t'(span_of(prefetch_len[1])))
        && (prefetch_addr[1] == waddr_t'(prefetch_end[0][ADDR_W-1:0]))))
        && (!u_line.u_desc.inflight_r || ((u_line.u_desc.ram_data.first == after_prefetch)
        && fits(u_line.u_desc.ram_data.first, u_line.u_desc.ram_data.len)))
        && (!u_line.u_desc.push_valid_r || ((u_line.u_desc.push_entry_r.first == after_ram)
        && fits(u_line.u_desc.push_entry_r.first, u_line.u_desc.push_entry_r.len)))
        && (after_push == u_line.first_word)
        && (32'(u_line.u_desc.count_r) == 32'(u_line.u_desc.head_valid_r)
        + 32'(u_line.u_desc.prefetch_count_r) + 32'(u_line.u_desc.inflight_r) + 32'(ram_used)
        + 32'(u_line.u_desc.push_valid_r))
        && (32'(u_line.u_desc.count_r) <= DESC_DEPTH);

    // RAM words from the read pointer on
    for (int j = 0; j < DESC_DEPTH; j++) begin
      slot     = desc_addr_t'(j);
      previous = slot - 1'b1;
      held     = (desc_ptr_t'(desc_addr_t'(slot - desc_addr_t'(u_line.u_desc.ram_rd_ptr_r)))
          < ram_used) || (ram_used == desc_ptr_t'(DESC_DEPTH));
      if (held) begin
        desc_chain_ok = desc_chain_ok && fits(ram_first[j], ram_len[j]);
        if (slot == desc_addr_t'(u_line.u_desc.ram_rd_ptr_r)) begin
          desc_chain_ok = desc_chain_ok && (ram_first[j] == after_inflight);
        end else begin
          desc_chain_ok = desc_chain_ok
              && (ram_first[j] == ram_first[previous] + ptr_t'(span_of(ram_len[previous])));
        end
      end
    end
  end

  // The owner's place
  always_comb begin
    place_t   place;
    ptr_t     first;
    pkt_len_t len;

    place       = place_t'(u_fv_fh_ring.ahead_r);
    owner_found = 1'b1;
    first       = u_line.popped_end_r;
    len         = u_line.u_desc.head_r.head.len;
    if (place >= place_t'(u_line.u_desc.head_valid_r)) begin
      place = place - place_t'(u_line.u_desc.head_valid_r);
      if (place < place_t'(u_line.u_desc.prefetch_count_r)) begin
        first = place[0] ? prefetch_end[0] : after_head;
        len   = prefetch_len[place[0]];
      end else begin
        place = place - place_t'(u_line.u_desc.prefetch_count_r);
        if (u_line.u_desc.inflight_r && (place == '0)) begin
          first = u_line.u_desc.ram_data.first;
          len   = u_line.u_desc.ram_data.len;
        end else begin
          place = place - place_t'(u_line.u_desc.inflight_r);
          if (place < place_t'(ram_used)) begin
            first = ram_first[desc_addr_t'(u_line.u_desc.ram_rd_ptr_r + desc_ptr_t'(place))];
            len   = ram_len[desc_addr_t'(u_line.u_desc.ram_rd_ptr_r + desc_ptr_t'(place))];
          end else begin
            owner_found = u_line.u_desc.push_valid_r && (place == place_t'(ram_used));
            first       = u_line.u_desc.push_entry_r.first;
            len         = u_line.u_desc.push_entry_r.len;
          end
        end
      end
    end
    owner_entry_ok = (first == owner_ptr_r) && (len == u_fv_fh_ring.owner_len_r);
  end

  // Outstanding takes, oldest first, and the owner among them
  function automatic int ring_index(int index);
    return (index >= OUT_DEPTH) ? index - OUT_DEPTH : index;
  endfunction

  logic out_order_ok;
  logic owner_out_ok;

  always_comb begin
    int   index;
    ptr_t entry;
    dist_t last;
    out_order_ok = (32'(u_line.u_outstanding.count_r) <= OUT_DEPTH)
        && (32'(u_line.u_outstanding.rd_ptr_r) < OUT_DEPTH)
        && (32'(u_line.u_outstanding.wr_ptr_r) < OUT_DEPTH)
        && (32'(u_line.u_outstanding.wr_ptr_r) == ring_index(32'(u_line.u_outstanding.rd_ptr_r)
        + 32'(u_line.u_outstanding.count_r)))
        && (32'(u_line.u_outstanding.count_r) == 32'(unread_r));
    owner_out_ok = 1'b0;
    last = '0;
    for (int k = 0; k < OUT_DEPTH; k++) begin
      index = ring_index(32'(u_line.u_outstanding.rd_ptr_r) + k);
      entry = u_line.u_outstanding.mem_r[index];
      if (k < 32'(u_line.u_outstanding.count_r)) begin
        out_order_ok = out_order_ok && (dist_of(entry) >= last);
        last = dist_of(entry);
        if (k + 1 == 32'(u_fv_fh_ring.dones_r)) begin
          owner_out_ok = (dist_of(entry) <= dist_of(owner_ptr_r));
        end
      end
    end
    out_order_ok = out_order_ok && (last <= dist_of(u_line.popped_end_r));
    owner_out_ok = owner_out_ok && span_ok(u_fv_fh_ring.owner_len_r)
        && (dist_of(owner_ptr_r) + dist_t'(span_of(u_fv_fh_ring.owner_len_r))
        <= dist_of(u_line.popped_end_r));
  end

  // Write side and the owner
  logic line_ok;
  logic desc_ok;
  logic owner_ok;

  assign line_ok = (dist_of(u_line.popped_end_r) <= dist_of(u_line.first_word))
      && (u_line.wr_ptr_r == u_line.first_word + ptr_t'(u_line.u_check.beat_r))
      && (u_line.u_check.beat_r <= 8'(WORDS))
      && (dist_of(u_line.first_word) + dist_t'(u_line.u_check.beat_r) <= dist_t'(WORDS))
      && (!u_line.discard_r || (u_line.u_check.beat_r == '0))
      && (!u_line.u_desc.push_valid_r || (u_line.u_check.beat_r <= 8'd1))
      && (!u_line.u_desc.push_hold || (u_line.u_check.beat_r == '0))
      && (!HAS_READY || !u_line.tready_r || (!u_line.buffer_full && !u_line.desc_full));
  assign desc_ok = (32'(ram_used) <= DESC_DEPTH)
      && (32'(u_line.u_desc.prefetch_count_r) + 32'(u_line.u_desc.inflight_r) <= 2)
      && (u_line.u_desc.prefetch_wr_r == u_line.u_desc.prefetch_rd_r
      + 1'(u_line.u_desc.prefetch_count_r));
  assign owner_ok = (32'(u_fv_fh_ring.stored_r) == 32'(u_line.u_desc.count_r))
      && (u_fv_fh_ring.unread_r == unread_r)
      && (!u_fv_fh_ring.owned_r || ((u_fv_fh_ring.owner_first_r == owner_ptr_r[ADDR_W-1:0])
        && (span_t'(ADDR_W'(u_fv_fh_ring.word - u_fv_fh_ring.owner_first_r))
      < span_of(u_fv_fh_ring.owner_len_r))))
      && (!u_fv_fh_ring.owned_r || !u_fv_fh_ring.queued_r || (owner_found && owner_entry_ok))
      && (!u_fv_fh_ring.owned_r || u_fv_fh_ring.queued_r || owner_out_ok);

  // Immediate, so that they hold in the state they describe and the
  // induction step assumes them from its first state on
  always_comb begin
    if (i_rst_n) begin
      a_line_pointers : assert (line_ok);
      a_desc_state : assert (desc_ok);
      a_desc_chain : assert (desc_chain_ok);
      a_out_order : assert (out_order_ok);
      a_owner_place : assert (owner_ok);
    end
  end
`endif

endmodule
