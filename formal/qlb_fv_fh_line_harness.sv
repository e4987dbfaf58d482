// Feed handler line buffer with free beats, pops, takes and read-done pulses, for the ownership proof.
module qlb_fv_fh_line_harness
  import qlb_fh_pkg::*;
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

endmodule
