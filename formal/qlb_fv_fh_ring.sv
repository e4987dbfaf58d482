// Line buffer ownership of one ring word against the release rules of the feed handler.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_fh_ring
  import qlb_fh_pkg::*;
  import qlb_fv_fh_ring_pkg::*;
#(
    parameter  int WORDS      = LINE_WORDS,
    parameter  int CHECK_WORD = 0,                  // word checked in simulation
    localparam int ADDR_W     = $clog2(WORDS),
    localparam int PTR_W      = ADDR_W + 1,
    localparam int BANK_W     = $clog2(NUM_BANKS),
    localparam int ROW_W      = ADDR_W - BANK_W
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_flush,
    // BUFFER WRITES
    input logic     [NUM_BANKS-1:0] i_wr_en,
    input logic     [    ROW_W-1:0] i_wr_row,
    // DESCRIPTOR PUSH
    input logic                     i_store,
    input logic     [    PTR_W-1:0] i_store_first,
    input pkt_len_t                 i_store_len,
    // HEAD AND READER
    input logic                     i_head_valid,
    input head_t                    i_head,
    input logic                     i_head_pop,
    input logic                     i_head_take,
    input logic                     i_read_done,
    input logic                     i_line_drop     // a drop reason counted
);

  localparam int DESC_DEPTH = WORDS / NUM_BANKS;
  localparam int DESC_W = $clog2(DESC_DEPTH) + 2;
  localparam int TAKE_W = 4;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DESC_W-1:0] desc_count_t;
  typedef logic [TAKE_W-1:0] take_count_t;

  // Whether a packet of len bytes from word first holds the checked word
  function automatic logic holds(addr_t word, addr_t first, pkt_len_t len);
    addr_t offset;
    offset = word - first;
    return 32'(offset) < 32'(span_of(len));
  endfunction

  // CHECKED WORD
  addr_t word;

`ifdef FORMAL
  // An unreset flop that holds its value starts from any state, so it names
  // the symbolic word of the proof
  addr_t any_word_r;

  always_ff @(posedge i_clk) begin
    any_word_r <= any_word_r;
  end

  assign word = any_word_r;
`else
  assign word = addr_t'(CHECK_WORD);
`endif

  logic word_write;

  assign word_write = i_wr_en[word[BANK_W-1:0]] && (i_wr_row == word[ADDR_W-1:BANK_W]);

  // LINE MODEL
  // Descriptors stored and not popped, and takes popped and not yet read
  desc_count_t stored_r;
  take_count_t unread_r;
  take_count_t unread_after_pop;

  assign unread_after_pop = unread_r + take_count_t'(i_head_pop && i_head_take)
      - take_count_t'(i_read_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
      unread_r <= '0;
    end else begin
      if (i_flush) begin
        stored_r <= '0;
      end else begin
        stored_r <= stored_r + desc_count_t'(i_store) - desc_count_t'(i_head_pop);
      end
      unread_r <= unread_after_pop;
    end
  end

  // OWNER OF THE WORD
  // The packet holding the word is queued until its descriptor is popped,
  // then waits for the reads of every take popped up to and including it.
  // A flush drops a queued packet at once.
  logic        owned_r;
  logic        queued_r;
  logic        taken_r;
  desc_count_t ahead_r;  // descriptors in front of the owner's
  take_count_t dones_r;  // read-done pulses still owed
  addr_t       owner_first_r;
  pkt_len_t    owner_len_r;
  logic        owner_pop;
  logic        head_ok;
  take_count_t dones_at_pop;

  assign owner_pop = owned_r && queued_r && (ahead_r == '0) && i_head_pop;
  assign head_ok      = !owner_pop || (i_head_valid && (i_head.addr[ADDR_W-1:0] == owner_first_r)
      && (i_head.len == owner_len_r));
  assign dones_at_pop = unread_after_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r  <= 1'b0;
      queued_r <= 1'b0;
      taken_r  <= 1'b0;
    end else if (i_store && holds(word, addr_t'(i_store_first), i_store_len)) begin
      owned_r       <= 1'b1;
      queued_r      <= 1'b1;
      taken_r       <= 1'b0;
      ahead_r       <= stored_r - desc_count_t'(i_head_pop);
      owner_first_r <= addr_t'(i_store_first);
      owner_len_r   <= i_store_len;
    end else if (owned_r && queued_r) begin
      if (owner_pop) begin
        queued_r <= 1'b0;
        taken_r  <= i_head_take;
        dones_r  <= dones_at_pop;
        owned_r  <= (dones_at_pop != '0);
      end else if (i_flush) begin
        owned_r  <= 1'b0;
        queued_r <= 1'b0;
      end else if (i_head_pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end else if (owned_r && i_read_done) begin
      dones_r <= dones_r - 1'b1;
      owned_r <= (dones_r != take_count_t'(1));
    end
  end

  // CHECKS
  logic write_ok;
  logic model_ok;

  assign write_ok = !(owned_r && word_write);
  assign model_ok = head_ok && (!i_head_pop || (stored_r != '0))
      && (!owned_r || !queued_r || (ahead_r < stored_r))
      && (!owned_r || queued_r || ((dones_r != '0) && (dones_r <= unread_r)));

  a_owned_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_ok);
  a_owner_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_ok);

  // COVERS
  // The word before the owner's first is written only after the writer has
  // gone once round the ring
  logic  behind_write;
  logic  written_r;  // the word holds a beat of a packet still arriving
  logic  dropped_r;  // that packet was dropped at the line
  addr_t word_before;

  assign word_before = word - 1'b1;
  assign behind_write = i_wr_en[word_before[BANK_W-1:0]]
      && (i_wr_row == word_before[ADDR_W-1:BANK_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
      dropped_r <= 1'b0;
    end else if (i_store) begin
      written_r <= 1'b0;
    end else if (word_write) begin
      written_r <= 1'b1;
    end else if (written_r && i_line_drop) begin
      written_r <= 1'b0;
      dropped_r <= 1'b1;
    end
  end

  c_dup_behind_take :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      owned_r && !queued_r && !taken_r && i_read_done && (dones_r == take_count_t'(1)));
  c_flush_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owned_r && queued_r && i_flush);
  c_drop_reused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dropped_r && word_write);

  // Both need the writer to go round the ring, which a 64-word ring of A or B
  // does beyond the depth of its bounded cover task
`ifndef FV_NO_WRAP
  // A word written again in the second or third cycle after the read-done
  // that released it, the earliest that the late free pointer allows
  logic [2:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
    end else begin
      released_r <= {released_r[1:0], owned_r && !queued_r && taken_r && i_read_done
          && (dones_r == take_count_t'(1))};
    end
  end

  c_reuse_after_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (|released_r[2:1]) && word_write);

  c_wrap_unread :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      owned_r && !queued_r && taken_r && (owner_first_r == word) && behind_write);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
