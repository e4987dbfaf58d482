// Line buffer: packet checks, four-bank ring, descriptor FIFO and ordered release.
module qlb_fh_line
  import qlb_fh_pkg::*;
#(
    parameter int WORDS     = LINE_WORDS,
    parameter bit HAS_READY = 1'b0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // CONFIGURATION
    input  logic                        i_enable,
    input  logic        [SESSION_W-1:0] i_session,
    input  logic                        i_flush,
    // LINE INPUT
    input  logic                        i_tvalid,
    output logic                        o_tready,
    input  beat_t                       i_beat,
    // HEAD
    output logic                        o_head_valid,
    output head_t                       o_head,
    input  logic                        i_head_pop,
    input  logic                        i_head_take,
    // READER
    input  logic                        i_rd_en,
    input  waddr_t                      i_rd_addr,
    output word_t       [NUM_BANKS-1:0] o_rd_data,
    input  logic                        i_read_done,
    // STATUS
    output held_t                       o_held_words,
    output held_t                       o_held_desc,
    output line_count_t                 o_count
);

  localparam int ADDR_W = $clog2(WORDS);
  localparam int PTR_W = ADDR_W + 1;  // word pointer with its wrap bit
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ROW_W = ADDR_W - BANK_W;
  localparam int BANK_WORDS = WORDS / NUM_BANKS;
  localparam int DESC_DEPTH = WORDS / NUM_BANKS;
  localparam int OUT_DEPTH = TAKE_DEPTH + 2;  // reader queue, a late read done and one spare

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;

  // POINTERS
  // A word is free from the write pointer up to one buffer past the free
  // pointer. The free pointer is the first word of the oldest take still to
  // be read, or the end of the last popped packet when none is outstanding.
  ptr_t wr_ptr_r;
  ptr_t wr_ptr_nxt;
  ptr_t start_r;  // first word of the packet in progress
  ptr_t start_nxt;
  ptr_t free_ptr_r;  // one cycle late, which only hides space
  ptr_t popped_end_r;
  ptr_t popped_end_nxt;
  logic buffer_full;
  logic discard_r;
  logic discard_nxt;

  assign buffer_full = (wr_ptr_r[ADDR_W-1:0] == free_ptr_r[ADDR_W-1:0]) &&
      (wr_ptr_r[ADDR_W] != free_ptr_r[ADDR_W]);

  // BEAT INTAKE
  // A flush or a low enable discards the beat of its own cycle as well.
  logic        tready_r;
  logic        accept;
  logic        check_valid;
  logic        restart;
  logic        first;
  logic        drop;
  logic        store;
  line_count_t reason;
  seq_t        desc_seq;
  count_t      desc_count;
  pkt_len_t    desc_len;
  logic        desc_full;
  ptr_t        first_word;

  assign o_tready    = HAS_READY ? tready_r : 1'b1;
  assign accept      = i_tvalid && o_tready;
  assign restart     = i_flush || !i_enable;
  assign check_valid = accept && !discard_r && !restart;
  assign first_word  = first ? wr_ptr_r : start_r;

  qlb_fh_line_check #(
      .HAS_READY(HAS_READY)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_restart    (restart),
      .i_valid      (check_valid),
      .i_beat       (i_beat),
      .i_session    (i_session),
      .i_buffer_full(buffer_full),
      .i_desc_full  (desc_full),
      .o_first      (first),
      .o_drop       (drop),
      .o_store      (store),
      .o_reason     (reason),
      .o_seq        (desc_seq),
      .o_count      (desc_count),
      .o_len        (desc_len)
  );

  always_comb begin
    wr_ptr_nxt  = wr_ptr_r;
    start_nxt   = start_r;
    discard_nxt = discard_r;
    if (i_flush) begin
      wr_ptr_nxt  = popped_end_nxt;
      discard_nxt = !(accept && i_beat.last) || !i_enable;
    end else if (!i_enable) begin
      wr_ptr_nxt  = first_word;
      discard_nxt = 1'b1;
    end else if (accept && discard_r) begin
      discard_nxt = !i_beat.last;
    end else if (check_valid) begin
      start_nxt = first_word;
      if (drop) begin
        wr_ptr_nxt  = first_word;
        discard_nxt = !i_beat.last;
      end else begin
        wr_ptr_nxt = wr_ptr_r + 1'b1;
      end
    end
  end

  line_count_t count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      start_r   <= '0;
      discard_r <= 1'b1;
      count_r   <= '0;
    end else begin
      wr_ptr_r  <= wr_ptr_nxt;
      start_r   <= start_nxt;
      discard_r <= discard_nxt;
      count_r   <= reason;
    end
  end

  assign o_count = count_r;

  // BUFFER BANKS
  logic  [NUM_BANKS-1:0] bank_wr_en;
  row_t                  bank_rd_row  [NUM_BANKS];
  word_t [NUM_BANKS-1:0] bank_rd_data;
  bank_t                 rd_rotate_r;
  row_t                  rd_row;
  bank_t                 rd_bank;

  assign rd_row  = i_rd_addr[ADDR_W-1:BANK_W];
  assign rd_bank = i_rd_addr[BANK_W-1:0];

  // Address bits above a smaller ring are ignored, so reads wrap in it
  if (ADDR_W < WADDR_W) begin : g_rd_addr_high
    logic rd_addr_high_unused;
    assign rd_addr_high_unused = |i_rd_addr[WADDR_W-1:ADDR_W];
  end

  // Banks below the first word's bank hold the words of the next row
  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      bank_wr_en[k]  = check_valid && !buffer_full && (wr_ptr_r[BANK_W-1:0] == bank_t'(k));
      bank_rd_row[k] = (bank_t'(k) < rd_bank) ? rd_row + 1'b1 : rd_row;
    end
  end

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    qlb_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_bank (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(bank_rd_row[k]),
        .o_rd_data(bank_rd_data[k]),
        .i_wr_en  (bank_wr_en[k]),
        .i_wr_addr(wr_ptr_r[ADDR_W-1:BANK_W]),
        .i_wr_data(i_beat.data)
    );
  end

  // READ ROTATION
  logic                  rd_valid_r;
  word_t [NUM_BANKS-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_rotate_r <= rd_bank;
    end
    if (rd_valid_r) begin
      for (int j = 0; j < NUM_BANKS; j++) begin
        rd_data_r[j] <= bank_rd_data[bank_t'(j)+rd_rotate_r];
      end
    end
  end

  assign o_rd_data = rd_data_r;

  // DESCRIPTOR FIFO
  logic head_valid_nxt;
  ptr_t head_end;

  qlb_fh_line_desc #(
      .WORDS(WORDS)
  ) u_desc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_push          (store),
      .i_push_seq      (desc_seq),
      .i_push_count    (desc_count),
      .i_push_first    (first_word),
      .i_push_len      (desc_len),
      .o_full          (desc_full),
      .o_count         (o_held_desc),
      .i_pop           (i_head_pop),
      .o_head_valid    (o_head_valid),
      .o_head_valid_nxt(head_valid_nxt),
      .o_head          (o_head),
      .o_head_end      (head_end)
  );

  // RELEASE
  // Takes wait in a FIFO until their read is done, and a duplicate popped
  // behind a take is released together with the take in front of it.
  logic out_push;
  logic out_empty;
  logic out_full;
  ptr_t out_first;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count_unused;

  assign out_push       = i_head_pop && i_head_take;
  assign popped_end_nxt = i_head_pop ? head_end : popped_end_r;

  qlb_fifo #(
      .WIDTH(PTR_W),
      .DEPTH(OUT_DEPTH)
  ) u_outstanding (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (popped_end_r),
      .i_pop  (i_read_done),
      .o_data (out_first),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count_unused)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_end_r <= '0;
      free_ptr_r   <= '0;
    end else begin
      popped_end_r <= popped_end_nxt;
      free_ptr_r   <= out_empty ? popped_end_r : out_first;
    end
  end

  // READY AND HELD COUNTS
  // The write pointer of this cycle stands in for the next one, so the held
  // words trail a beat by one cycle.
  logic  desc_full_nxt;
  logic  buffer_full_nxt;
  ptr_t  held_words;
  held_t held_words_r;

  assign buffer_full_nxt = (wr_ptr_nxt[ADDR_W-1:0] == free_ptr_r[ADDR_W-1:0]) &&
      (wr_ptr_nxt[ADDR_W] != free_ptr_r[ADDR_W]);
  assign desc_full_nxt = desc_full ||
      (store && (o_held_desc == held_t'(DESC_DEPTH - 1)) && !i_head_pop);
  assign held_words = head_valid_nxt ? (wr_ptr_r - popped_end_nxt) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r     <= 1'b1;
      held_words_r <= '0;
    end else begin
      tready_r     <= !buffer_full_nxt && !desc_full_nxt;
      held_words_r <= held_t'(held_words);
    end
  end

  assign o_held_words = held_words_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  ptr_t              take_end_r;  // end of the newest take
  logic [ADDR_W-1:0] rd_distance;
  ptr_t              take_span;
  ptr_t              used_words;  // from the true free pointer

  always_ff @(posedge i_clk) begin
    if (out_push) begin
      take_end_r <= head_end;
    end
  end

  assign rd_distance = i_rd_addr[ADDR_W-1:0] - out_first[ADDR_W-1:0];
  assign take_span   = take_end_r - out_first;
  assign used_words  = wr_ptr_r - (out_empty ? popped_end_r : out_first);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid)
  else $error("qlb_fh_line: head popped while none is valid");
  a_done_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_done |-> !out_empty)
  else $error("qlb_fh_line: read done without an outstanding take");
  a_outstanding_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full || i_read_done)
  else $error("qlb_fh_line: outstanding take FIFO overflow");
  a_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|bank_wr_en) |-> (used_words < ptr_t'(WORDS)))
  else $error("qlb_fh_line: write into a word that is not free");
  a_read_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> !out_empty && (ptr_t'(rd_distance) < take_span))
  else $error("qlb_fh_line: read outside the outstanding takes");
  a_head_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid |-> (o_head.addr == waddr_t'(popped_end_r[ADDR_W-1:0])))
  else $error("qlb_fh_line: head does not start at the end of the last popped packet");
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid && !i_head_pop && !i_flush |=> o_head_valid && $stable(
      o_head
  ))
  else $error("qlb_fh_line: head changed before its pop");
  if (HAS_READY) begin : g_ready_assert
    a_ready_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        check_valid |-> !buffer_full && !(i_beat.last && desc_full))
    else $error("qlb_fh_line: beat accepted on a line with TREADY and no room");
  end
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> !desc_full)
  else $error("qlb_fh_line: packet stored into a full descriptor FIFO");
`endif

endmodule
