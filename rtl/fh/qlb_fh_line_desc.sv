// Descriptor FIFO of a line, with the registered head and its end added on prefetch.
module qlb_fh_line_desc
  import qlb_fh_pkg::*;
#(
    parameter  int WORDS = LINE_WORDS,
    localparam int PTR_W = $clog2(WORDS) + 1  // word pointer with its wrap bit
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic                 i_push,
    input  seq_t                 i_push_seq,
    input  count_t               i_push_count,
    input  logic     [PTR_W-1:0] i_push_first,
    input  pkt_len_t             i_push_len,
    output logic                 o_full,
    output held_t                o_count,           // descriptors stored and not popped
    input  logic                 i_pop,
    output logic                 o_head_valid,
    output logic                 o_head_valid_nxt,
    output head_t                o_head,
    output logic     [PTR_W-1:0] o_head_end         // word after the head's packet
);

  localparam int ADDR_W = PTR_W - 1;
  localparam int DEPTH = WORDS / NUM_BANKS;
  localparam int DESC_ADDR_W = $clog2(DEPTH);
  localparam int DESC_PTR_W = DESC_ADDR_W + 1;
  localparam int PREFETCH = 2;  // with the pop-aware read, enough for a pop every cycle
  localparam int PREFETCH_W = $clog2(PREFETCH + 1);
  localparam int WORD_LANE_W = $clog2(KEEP_W);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [DESC_PTR_W-1:0] desc_ptr_t;
  typedef logic [PREFETCH_W-1:0] prefetch_count_t;

  typedef struct packed {
    seq_t     seq;
    count_t   count;
    ptr_t     first;
    pkt_len_t len;
  } entry_t;

  typedef struct packed {
    head_t head;
    ptr_t  last_end;
  } ready_t;

  // PUSH REGISTER
  logic push_hold;
  logic push_valid_r;
  entry_t push_entry_r;
  logic [DESC_PTR_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
      count_r      <= '0;
    end else begin
      push_valid_r <= (i_push || push_hold) && !i_flush;
      if (i_flush) begin
        count_r <= '0;
      end else begin
        count_r <= count_r + DESC_PTR_W'(i_push) - DESC_PTR_W'(i_pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      push_entry_r <= '{
          seq: i_push_seq,
          count: i_push_count,
          first: i_push_first,
          len: i_push_len
      };
    end
  end

  assign o_full  = (count_r == DESC_PTR_W'(DEPTH));
  assign o_count = held_t'(count_r);

  // DESCRIPTOR RAM
  desc_ptr_t       ram_wr_ptr_r;
  desc_ptr_t       ram_rd_ptr_r;
  logic            ram_empty;
  logic            ram_write;
  logic            ram_read;
  logic            inflight_r;  // RAM read data arrives this cycle
  entry_t          ram_data;
  logic            bypass;
  prefetch_count_t prefetch_count_r;
  logic            prefetch_pop;

  assign ram_empty = (ram_wr_ptr_r == ram_rd_ptr_r);

  // A push skips the RAM when nothing older is in it or on its way out of
  // it. Behind the last read of the RAM it waits one cycle for the read to
  // land, because the way through the RAM would take two. Packets are at
  // least three beats long, so no new push meets the wait.
  assign push_hold = push_valid_r && ram_empty && inflight_r;
  assign bypass = push_valid_r && ram_empty && !inflight_r &&
      ((prefetch_count_r != PREFETCH_W'(PREFETCH)) || prefetch_pop);
  assign ram_write = push_valid_r && !bypass && !push_hold && !i_flush;

  // A read is issued only when the prefetch queue will have room for it
  assign ram_read = !ram_empty && !i_flush &&
      (32'(prefetch_count_r) + 32'(inflight_r) < PREFETCH + 32'(prefetch_pop));

  qlb_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_desc_ram (
      .i_clk    (i_clk),
      .i_rd_en  (ram_read),
      .i_rd_addr(ram_rd_ptr_r[DESC_ADDR_W-1:0]),
      .o_rd_data(ram_data),
      .i_wr_en  (ram_write),
      .i_wr_addr(ram_wr_ptr_r[DESC_ADDR_W-1:0]),
      .i_wr_data(push_entry_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wr_ptr_r <= '0;
      ram_rd_ptr_r <= '0;
      inflight_r   <= 1'b0;
    end else begin
      if (i_flush) begin
        ram_rd_ptr_r <= ram_wr_ptr_r;
      end else begin
        if (ram_write) begin
          ram_wr_ptr_r <= ram_wr_ptr_r + 1'b1;
        end
        if (ram_read) begin
          ram_rd_ptr_r <= ram_rd_ptr_r + 1'b1;
        end
      end
      inflight_r <= ram_read;
    end
  end

  // END ADD
  // Only the low 16 bits of the sequence take a full add, and the rest
  // selects a precomputed increment, so the add fits behind the RAM output.
  entry_t                     add_entry;
  logic                       add_valid;
  ready_t                     add_ready;
  logic   [        COUNT_W:0] seq_low_sum;
  logic   [SEQ_W-COUNT_W-1:0] seq_high;

  assign add_entry = inflight_r ? ram_data : push_entry_r;
  assign add_valid = (inflight_r || bypass) && !i_flush;

  always_comb begin
    seq_low_sum = {1'b0, add_entry.seq[COUNT_W-1:0]} + {1'b0, add_entry.count};
    seq_high = add_entry.seq[SEQ_W-1:COUNT_W];
    if (seq_low_sum[COUNT_W]) begin
      seq_high = seq_high + 1'b1;
    end
    add_ready.head.seq = add_entry.seq;
    add_ready.head.seq_end = {seq_high, seq_low_sum[COUNT_W-1:0]};
    add_ready.head.count = add_entry.count;
    add_ready.head.addr = waddr_t'(add_entry.first[ADDR_W-1:0]);
    add_ready.head.len = add_entry.len;
    add_ready.last_end = add_entry.first + ptr_t'(add_entry.len[PKT_LEN_W-1:WORD_LANE_W]) +
        ptr_t'(add_entry.len[WORD_LANE_W-1:0] != '0);
  end

  // PREFETCH QUEUE
  ready_t                        prefetch_r    [PREFETCH];
  logic   [$clog2(PREFETCH)-1:0] prefetch_rd_r;
  logic   [$clog2(PREFETCH)-1:0] prefetch_wr_r;
  logic                          head_valid_r;
  ready_t                        head_r;

  assign prefetch_pop = (!head_valid_r || i_pop) && (prefetch_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefetch_rd_r    <= '0;
      prefetch_wr_r    <= '0;
      prefetch_count_r <= '0;
    end else if (i_flush) begin
      prefetch_rd_r    <= '0;
      prefetch_wr_r    <= '0;
      prefetch_count_r <= '0;
    end else begin
      if (add_valid) begin
        prefetch_wr_r <= prefetch_wr_r + 1'b1;
      end
      if (prefetch_pop) begin
        prefetch_rd_r <= prefetch_rd_r + 1'b1;
      end
      prefetch_count_r <= prefetch_count_r + PREFETCH_W'(add_valid) - PREFETCH_W'(prefetch_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid) begin
      prefetch_r[prefetch_wr_r] <= add_ready;
    end
  end

  // HEAD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= o_head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prefetch_pop) begin
      head_r <= prefetch_r[prefetch_rd_r];
    end
  end

  assign o_head_valid_nxt = !i_flush && (prefetch_pop || (head_valid_r && !i_pop));
  assign o_head_valid = head_valid_r;
  assign o_head = head_r.head;
  assign o_head_end = head_r.last_end;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DESC_PTR_W-1:0] ram_used;

  assign ram_used = ram_wr_ptr_r - ram_rd_ptr_r;

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r)
  else $error("qlb_fh_line_desc: pop without a head");
  a_push_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !push_hold)
  else $error("qlb_fh_line_desc: push while the last one waits");
  a_prefetch_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ram_empty && $past(
      !ram_empty
  ) && !$past(
      i_flush
  ) |-> (32'(prefetch_count_r) + 32'(inflight_r) == PREFETCH))
  else $error("qlb_fh_line_desc: prefetch queue not kept full behind the RAM");
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("qlb_fh_line_desc: push into a full descriptor FIFO");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= DESC_PTR_W'(DEPTH))
  else $error("qlb_fh_line_desc: descriptor count past the FIFO depth");
  a_ram_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ram_used) <= DEPTH)
  else $error("qlb_fh_line_desc: descriptor RAM overflow");
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_valid && (prefetch_count_r == PREFETCH_W'(PREFETCH)) |-> prefetch_pop)
  else $error("qlb_fh_line_desc: prefetch queue overflow");
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r && !i_pop && !i_flush |=> head_valid_r && $stable(
      head_r
  ))
  else $error("qlb_fh_line_desc: head changed before its pop");
  a_count_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) == 32'(ram_used) + 32'(push_valid_r) + 32'(inflight_r) +
      32'(prefetch_count_r) + 32'(head_valid_r))
  else $error("qlb_fh_line_desc: descriptor count lost track of an entry");
`endif

endmodule
