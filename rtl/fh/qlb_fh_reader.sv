// Reader queue and four-word packet reads from the line buffers into chunks.
module qlb_fh_reader
  import qlb_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TAKES
    input  logic  i_take_valid,
    input  take_t i_take,
    output logic  o_take_ready,

    // LINE READS
    output logic   [NUM_LINES-1:0]                o_rd_en,
    output waddr_t [NUM_LINES-1:0]                o_rd_addr,
    input  word_t  [NUM_LINES-1:0][NUM_BANKS-1:0] i_rd_data,
    output logic   [NUM_LINES-1:0]                o_read_done,

    // CHUNKS
    output logic   o_chunk_valid,
    output chunk_t o_chunk,        // data passes from i_rd_data through the line select
    input  logic   i_chunk_credit
);

  localparam int QUEUE_CNT_W = $clog2(TAKE_DEPTH + 1);
  localparam int CREDIT_W = $clog2(CHUNK_CREDITS + 1);
  localparam int CHUNK_SHIFT = $clog2(CHUNK_BYTES);
  localparam int WORD_SHIFT = $clog2(NUM_BANKS);
  localparam int CHUNK_IDX_W = PKT_LEN_W - CHUNK_SHIFT;
  localparam int READ_LATENCY = 2;  // i_rd_en to i_rd_data

  typedef logic [CHUNK_IDX_W-1:0] chunk_idx_t;

  // Chunk fields that travel beside a read
  typedef struct packed {
    logic         valid;
    logic         skip;
    line_e        line;
    logic         sop;
    logic         eop;
    chunk_bytes_t bytes;
    count_t       first;
    count_t       count;
  } meta_t;

  // READER QUEUE
  logic                    queue_push;
  logic                    queue_pop;
  take_t                   front;
  logic                    queue_empty;
  logic                    queue_full_unused;
  logic  [QUEUE_CNT_W-1:0] queue_count;
  logic  [QUEUE_CNT_W-1:0] queue_count_nxt;
  logic                    take_ready_r;

  assign queue_push = i_take_valid && take_ready_r;

  qlb_fifo #(
      .WIDTH($bits(take_t)),
      .DEPTH(TAKE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (i_take),
      .i_pop  (queue_pop),
      .o_data (front),
      .o_empty(queue_empty),
      .o_full (queue_full_unused),
      .o_count(queue_count)
  );

  assign queue_count_nxt = queue_count + QUEUE_CNT_W'(queue_push) - QUEUE_CNT_W'(queue_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_ready_r <= 1'b1;
    end else begin
      take_ready_r <= (queue_count_nxt != QUEUE_CNT_W'(TAKE_DEPTH));
    end
  end

  assign o_take_ready = take_ready_r;

  // CREDITS
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;
  logic                credit_ok;
  logic                issue;

  // A credit returned in this cycle can be spent at once
  assign credit_ok = (credit_r != '0) || i_chunk_credit;
  assign issue = !queue_empty && credit_ok;
  assign credit_nxt = credit_r + CREDIT_W'(i_chunk_credit) - CREDIT_W'(issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(CHUNK_CREDITS);
    end else begin
      credit_r <= credit_nxt;
    end
  end

  // READ ISSUE
  chunk_idx_t chunk_idx_r;
  chunk_idx_t chunk_idx_nxt;
  chunk_idx_t last_idx;
  pkt_len_t   len_less_one;
  logic       last_chunk;
  waddr_t     issue_addr;
  meta_t      issue_meta;

  assign len_less_one = front.len - 1'b1;
  assign last_idx = len_less_one[PKT_LEN_W-1:CHUNK_SHIFT];
  assign last_chunk = front.skip || (chunk_idx_r == last_idx);
  assign issue_addr = front.addr + waddr_t'({chunk_idx_r, WORD_SHIFT'(0)});
  assign queue_pop = issue && last_chunk;
  assign chunk_idx_nxt = !issue ? chunk_idx_r : last_chunk ? '0 : chunk_idx_r + 1'b1;

  always_comb begin
    issue_meta       = '0;
    issue_meta.valid = issue;
    issue_meta.skip  = front.skip;
    issue_meta.line  = front.line;
    issue_meta.first = front.first;
    issue_meta.count = front.count;
    if (!front.skip) begin
      issue_meta.sop = (chunk_idx_r == '0);
      issue_meta.eop = last_chunk;
      if (last_chunk) begin
        issue_meta.bytes = chunk_bytes_t'(len_less_one[CHUNK_SHIFT-1:0]) + 1'b1;
      end else begin
        issue_meta.bytes = chunk_bytes_t'(CHUNK_BYTES);
      end
    end
  end

  logic   [NUM_LINES-1:0] rd_en_r;
  logic   [NUM_LINES-1:0] read_done_r;
  waddr_t                 rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_idx_r <= '0;
      rd_en_r     <= '0;
      read_done_r <= '0;
      rd_addr_r   <= '0;
    end else begin
      chunk_idx_r <= chunk_idx_nxt;
      for (int line = 0; line < NUM_LINES; line++) begin
        rd_en_r[line]     <= issue && !front.skip && (front.line == line_e'(line));
        read_done_r[line] <= queue_pop && !front.skip && (front.line == line_e'(line));
      end
      if (issue && !front.skip) begin
        rd_addr_r <= issue_addr;
      end
    end
  end

  assign o_rd_en     = rd_en_r;
  assign o_read_done = read_done_r;
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_rd_addr
    assign o_rd_addr[line] = rd_addr_r;
  end

  // CHUNK ASSEMBLY
  meta_t [READ_LATENCY:0] meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
    end else begin
      meta_r[0] <= issue_meta;
      for (int stage = 1; stage <= READ_LATENCY; stage++) begin
        meta_r[stage] <= meta_r[stage-1];
      end
    end
  end

  meta_t chunk_meta;

  assign chunk_meta    = meta_r[READ_LATENCY];
  assign o_chunk_valid = chunk_meta.valid;

  always_comb begin
    o_chunk       = '0;
    o_chunk.bytes = chunk_meta.bytes;
    o_chunk.sop   = chunk_meta.sop;
    o_chunk.eop   = chunk_meta.eop;
    o_chunk.skip  = chunk_meta.skip;
    o_chunk.first = chunk_meta.first;
    o_chunk.count = chunk_meta.count;
    if (!chunk_meta.skip) begin
      o_chunk.data = i_rd_data[chunk_meta.line];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(CHUNK_CREDITS))
  else $error("qlb_fh_reader: more credits than the decoder has room for");
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_credit |-> (credit_r != CREDIT_W'(CHUNK_CREDITS)) || issue)
  else $error("qlb_fh_reader: credit returned with every credit held");
  a_issue_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> credit_ok)
  else $error("qlb_fh_reader: chunk issued without a credit");
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_ready_r == (queue_count != QUEUE_CNT_W'(TAKE_DEPTH)))
  else $error("qlb_fh_reader: take ready does not match the queue");
  a_take_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && !i_take.skip |-> (i_take.line != line_e'(NUM_LINES)))
  else $error("qlb_fh_reader: take names no line");
  a_take_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && !i_take.skip |-> (i_take.len >= pkt_len_t'(HDR_BYTES)))
  else $error("qlb_fh_reader: take shorter than a header");
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_en_r))
  else $error("qlb_fh_reader: reads on two lines at once");
  a_done_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (read_done_r & ~rd_en_r) == '0)
  else $error("qlb_fh_reader: read done without its last read");
  a_chunk_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_valid |-> o_chunk.skip ? !o_chunk.sop && !o_chunk.eop : o_chunk.bytes != '0)
  else $error("qlb_fh_reader: chunk flags inconsistent");
  a_chunk_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_valid && !o_chunk.skip |-> !$isunknown(
      o_chunk.data[7:0]
  ))
  else $error("qlb_fh_reader: first byte of a chunk unknown");
`endif

endmodule
