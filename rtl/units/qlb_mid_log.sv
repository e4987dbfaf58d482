// Mid in half ticks and its natural log.
module qlb_mid_log
  import qlb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  book_token_t i_token,
    output mid_token_t  o_token
);

  localparam int ENTRY_W = 26;  // table end points, Q26
  localparam int SLOPE_W = 16;  // widest segment rise is 65,504
  localparam int FRAC_W = 22;  // mantissa bits below the segment index
  localparam int SEG_W = 10;
  localparam int EXP_W = 6;  // leading-one position, 0 to 32
  localparam int PRODUCT_W = SLOPE_W + FRAC_W;
  localparam logic [LN_W-1:0] LN2_Q26 = 46516320;  // L[1024] of the table

  typedef logic [MID_W-1:0] mid_t;

  // Bests are consumed by stage 1 and not passed on
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mid_token_t pass_token(book_token_t token);
    mid_token_t result;
    result            = '0;
    result.valid      = token.valid;
    result.feed       = token.feed;
    result.seq        = token.seq;
    result.seq_ok     = token.seq_ok;
    result.book_valid = token.book_valid;
    result.book       = token.book;
    result.clr_valid  = token.clr_valid;
    result.clr_book   = token.clr_book;
    result.stale      = token.stale;
    result.bests_only = token.bests_only;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE 1: SUM AND CROSS CHECK
  mid_token_t sum_token_r;
  logic       sum_sides_r;  // both sides present
  logic       sum_crossed_r;
  mid_t       sum_mid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_token_r   <= '0;
      sum_sides_r   <= 1'b0;
      sum_crossed_r <= 1'b0;
      sum_mid_r     <= '0;
    end else begin
      sum_token_r   <= pass_token(i_token);
      sum_sides_r   <= i_token.book_valid && i_token.bid_valid && i_token.ask_valid;
      sum_crossed_r <= (i_token.bid > i_token.ask);
      sum_mid_r     <= MID_W'(i_token.bid) + MID_W'(i_token.ask);
    end
  end

  // STAGE 2: LAST MID READ AND NORMALIZATION
  logic       [NUM_BOOKS-1:0] last_valid_r;
  mid_t       [NUM_BOOKS-1:0] last_mid_r;
  logic       [NUM_BOOKS-1:0] last_valid_nxt;
  mid_t       [NUM_BOOKS-1:0] last_mid_nxt;

  logic                       lead_any;
  logic       [    EXP_W-1:0] lead_index;
  mid_t                       normal;

  mid_token_t                 norm_token_r;
  mid_t                       norm_mid_r;
  logic                       norm_prev_valid_r;
  mid_t                       norm_prev_mid_r;
  logic       [    EXP_W-1:0] norm_exp_r;
  mid_t                       norm_value_r;

  qlb_best_msb #(
      .WIDTH(64)
  ) u_lead (
      .i_word ({(64 - MID_W)'(0), sum_mid_r}),
      .o_any  (lead_any),
      .o_index(lead_index)
  );

  assign normal = sum_mid_r << (EXP_W'(MID_W - 1) - lead_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_token_r      <= '0;
      norm_mid_r        <= '0;
      norm_prev_valid_r <= 1'b0;
      norm_prev_mid_r   <= '0;
      norm_exp_r        <= '0;
      norm_value_r      <= '0;
    end else begin
      norm_token_r         <= sum_token_r;
      norm_token_r.has_mid <= sum_sides_r && !sum_crossed_r && lead_any;
      norm_mid_r           <= sum_mid_r;
      norm_prev_valid_r    <= last_valid_r[sum_token_r.book];
      norm_prev_mid_r      <= last_mid_r[sum_token_r.book];
      norm_exp_r           <= lead_index;
      norm_value_r         <= normal;
    end
  end

  // STAGE 3: CHANGE CHECK AND TABLE ADDRESS
  // Tokens can come in back-to-back cycles, but never two of one book, so a
  // token reads the last mid of its book one cycle after this stage wrote it.
  logic             forget_prev;
  logic             changed;
  logic [SEG_W-1:0] segment;
  logic [      9:0] even_addr;
  logic [      8:0] odd_addr;

  assign forget_prev = norm_token_r.clr_valid && (norm_token_r.clr_book == norm_token_r.book);
  assign changed     = norm_token_r.has_mid &&
      (!norm_prev_valid_r || forget_prev || (norm_prev_mid_r != norm_mid_r));
  assign segment = norm_value_r[MID_W-2-:SEG_W];
  assign even_addr = 10'(segment[SEG_W-1:1]) + 10'(segment[0]);
  assign odd_addr = segment[SEG_W-1:1];

  always_comb begin
    last_valid_nxt = last_valid_r;
    last_mid_nxt   = last_mid_r;
    if (norm_token_r.valid) begin
      if (norm_token_r.clr_valid) begin
        last_valid_nxt[norm_token_r.clr_book] = 1'b0;
      end
      if (norm_token_r.book_valid) begin
        last_valid_nxt[norm_token_r.book] = norm_token_r.has_mid;
        last_mid_nxt[norm_token_r.book]   = norm_mid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= '0;
      last_mid_r   <= '0;
    end else begin
      last_valid_r <= last_valid_nxt;
      last_mid_r   <= last_mid_nxt;
    end
  end

  logic [ENTRY_W-1:0] even_point;
  logic [ENTRY_W-1:0] odd_point;

  qlb_ln_table u_table (
      .i_clk      (i_clk),
      .i_rd_en    (norm_token_r.valid),
      .i_even_addr(even_addr),
      .i_odd_addr (odd_addr),
      .o_even     (even_point),
      .o_odd      (odd_point)
  );

  mid_token_t              table_token_r;
  logic                    table_odd_r;
  logic       [FRAC_W-1:0] table_frac_r;
  logic       [  LN_W-1:0] table_exp_ln_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_token_r  <= '0;
      table_odd_r    <= 1'b0;
      table_frac_r   <= '0;
      table_exp_ln_r <= '0;
    end else begin
      table_token_r             <= norm_token_r;
      table_token_r.mid_changed <= changed;
      table_odd_r               <= segment[0];
      table_frac_r              <= norm_value_r[FRAC_W-1:0];
      table_exp_ln_r            <= LN_W'(norm_exp_r) * LN2_Q26;
    end
  end

  // STAGE 4: SLOPE AND SEGMENT BASE
  logic [ENTRY_W-1:0] seg_low;
  logic [ENTRY_W-1:0] seg_high;
  logic [ENTRY_W-1:0] rise;

  assign seg_low  = table_odd_r ? odd_point : even_point;
  assign seg_high = table_odd_r ? even_point : odd_point;
  assign rise     = seg_high - seg_low;

  mid_token_t               slope_token_r;
  logic       [SLOPE_W-1:0] slope_r;
  logic       [ FRAC_W-1:0] slope_frac_r;
  logic       [   LN_W-1:0] slope_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slope_token_r <= '0;
      slope_r       <= '0;
      slope_frac_r  <= '0;
      slope_base_r  <= '0;
    end else begin
      slope_token_r <= table_token_r;
      slope_r       <= rise[SLOPE_W-1:0];
      slope_frac_r  <= table_frac_r;
      slope_base_r  <= table_exp_ln_r + LN_W'(seg_low);
    end
  end

  // STAGE 5: INTERPOLATION MULTIPLY
  mid_token_t                 mult_token_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [PRODUCT_W-1:0] mult_product_r;  // the floor by 2^22 drops the low bits
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     LN_W-1:0] mult_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mult_token_r   <= '0;
      mult_product_r <= '0;
      mult_base_r    <= '0;
    end else begin
      mult_token_r   <= slope_token_r;
      mult_product_r <= PRODUCT_W'(slope_r) * PRODUCT_W'(slope_frac_r);
      mult_base_r    <= slope_base_r;
    end
  end

  // STAGE 6: FINAL ADD
  mid_token_t out_token_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_token_r <= '0;
    end else begin
      out_token_r <= mult_token_r;
      out_token_r.ln_s <= mult_token_r.has_mid ?
          ln_t'(mult_base_r + LN_W'(mult_product_r[PRODUCT_W-1:FRAC_W])) : '0;
    end
  end

  assign o_token = out_token_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  last_book_valid_r;  // valid token with a book in the last cycle
  logic  last_clr_valid_r;
  book_t last_book_r;
  book_t last_clr_book_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_book_valid_r <= 1'b0;
      last_clr_valid_r  <= 1'b0;
    end else begin
      last_book_valid_r <= i_token.valid && i_token.book_valid;
      last_clr_valid_r  <= i_token.valid && i_token.clr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    last_book_r     <= i_token.book;
    last_clr_book_r <= i_token.clr_book;
  end

  a_token_books :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token.valid && i_token.book_valid |->
      !(last_book_valid_r && (last_book_r == i_token.book)) &&
      !(last_clr_valid_r && (last_clr_book_r == i_token.book)))
  else $error("qlb_mid_log: back-to-back tokens of one book");
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token.valid && !i_token.bests_only |=> !(i_token.valid && !i_token.bests_only))
  else $error("qlb_mid_log: slot tokens closer than two cycles");
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      norm_token_r.valid && norm_token_r.has_mid |-> norm_value_r[MID_W-1])
  else $error("qlb_mid_log: mantissa not normalized");
  a_rise_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      table_token_r.valid && table_token_r.has_mid |-> (rise < ENTRY_W'(1 << SLOPE_W)))
  else $error("qlb_mid_log: segment rise wider than the slope");
  a_changed_has_mid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token.valid && o_token.mid_changed |-> o_token.has_mid)
  else $error("qlb_mid_log: change reported without a mid");
  a_ln_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token.valid |-> !o_token.ln_s[LN_W-1])
  else $error("qlb_mid_log: ln S negative");
`endif

endmodule
