// Every take starts at N and ends above it, N falls only in a new sequence space, and every skip is sent.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_fh_order
  import qlb_fh_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_flush,
    input logic                   i_new_session,
    input logic   [NUM_LINES-1:0] i_head_valid,
    input head_t  [NUM_LINES-1:0] i_head,
    input logic   [NUM_LINES-1:0] i_head_pop,
    input logic   [NUM_LINES-1:0] i_head_take,
    input logic                   i_take_valid,
    input take_t                  i_take,
    input logic                   i_take_ready,
    input logic                   i_based,
    input seq_t                   i_next,
    input logic                   i_lost,
    input logic                   i_floor,        // arbiter's floor_r
    input count_t                 i_skip_waiting  // arbiter's skip_pend_r
);

  // TAKE OF THIS CYCLE
  logic  take;
  line_e take_line;
  head_t take_head;

  assign take = (i_head_take != '0);

  always_comb begin
    take_line = LINE_A;
    if (i_head_take[LINE_B]) begin
      take_line = LINE_B;
    end else if (i_head_take[LINE_R]) begin
      take_line = LINE_R;
    end
  end

  assign take_head = i_head[take_line];

  // HISTORY
  // A sequence space starts at reset and at every SESSION_HI write, and only
  // its first baseline may set N below the N before it.
  logic past_valid_r;
  seq_t next_r;
  logic based_r;
  logic take_r;
  seq_t take_end_r;
  logic fresh_r;  // no baseline yet in this sequence space
  logic delivered_r;  // a take in this sequence space
  seq_t delivered_end_r;  // end of its last take

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
      based_r      <= 1'b0;
      take_r       <= 1'b0;
      fresh_r      <= 1'b1;
      delivered_r  <= 1'b0;
    end else begin
      past_valid_r <= 1'b1;
      based_r      <= i_based;
      take_r       <= take;
      if (i_flush && i_new_session) begin
        fresh_r     <= 1'b1;
        delivered_r <= 1'b0;
      end else begin
        if (i_based) begin
          fresh_r <= 1'b0;
        end
        delivered_r <= (delivered_r && !fresh_r) || take;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    next_r     <= i_next;
    take_end_r <= take_head.seq_end;
    if (take) begin
      delivered_end_r <= take_head.seq_end;
    end
  end

  // RULES
  logic                 take_at_next;
  logic                 take_entry;
  logic                 take_moves;
  logic                 take_rises;
  logic                 next_holds;
  logic                 pops_ok;
  logic [NUM_LINES-1:0] pop_ok;

  assign take_at_next = !take || (i_based && ((i_head_take & (i_head_take - 1'b1)) == '0) &&
      i_head_valid[take_line] && i_head_pop[take_line] &&
      (take_head.seq <= i_next) && (i_next < take_head.seq_end));

  assign take_entry = (take == (i_take_valid && !i_take.skip)) && (!take ||
      ((i_take.line == take_line) && (i_take.addr == take_head.addr) &&
       (i_take.len == take_head.len) && (i_take.count == take_head.count) &&
       (i_take.first == count_t'(i_next - take_head.seq))));

  assign take_moves = !past_valid_r || !take_r || (i_next == take_end_r);

  assign take_rises = !delivered_r || (i_next >= delivered_end_r);

  // Between a resync and its baseline the arbiter must keep the old N as a floor
  logic floor_kept;

  assign floor_kept = i_based || fresh_r || i_floor;

  assign next_holds = !past_valid_r || (i_next >= next_r) || (fresh_r && i_based && !based_r);

  // A head is popped unread only as a duplicate, or on R before the baseline
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_pop
    assign pop_ok[line] = !i_head_pop[line] || i_head_take[line] ||
        (i_based && (i_head[line].seq_end <= i_next)) || (!i_based && (line == LINE_R));
  end

  assign pops_ok = (pop_ok == '1);

  // SKIPS
  // One skip is owed for each loss and for each resync made with a baseline.
  // The loss pulse comes a cycle after its decision, so the baseline flag of
  // the cycle before tells a loss from the lost range of a new baseline.
  // Every skip entry carries all the skips owed, up to the largest count.
  logic   flush_based_r;
  count_t owed_r;  // skips owed before this cycle's loss pulse
  count_t owed;
  logic   skip_made;
  logic   skip_sent;
  logic   skip_entry;
  logic   skip_prompt;
  logic   skip_state;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_based_r <= 1'b0;
      owed_r        <= '0;
    end else begin
      flush_based_r <= i_flush && i_based;
      owed_r        <= skip_sent ? '0 : owed;
    end
  end

  assign skip_made   = (i_lost && based_r) || flush_based_r;
  assign owed        = (skip_made && (owed_r != '1)) ? owed_r + 1'b1 : owed_r;
  assign skip_sent   = i_take_valid && i_take.skip;
  assign skip_entry  = !skip_sent || ((i_take.count == owed) && (owed != '0));
  assign skip_prompt = !i_take_ready || (owed == '0) || skip_sent;
  assign skip_state  = (i_skip_waiting == owed);

  // ASSERTIONS
  a_take_at_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_at_next);
  a_take_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_entry);
  a_take_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_moves);
  a_take_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_rises);
  a_next_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_holds);
  a_floor_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) floor_kept);
  a_pop_dup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pops_ok);
  a_skip_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_entry);
  a_skip_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_prompt);
  a_skip_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_state);

  // COVERS
  logic [NUM_LINES-1:0] dup_pop;

  assign dup_pop = i_head_pop & ~i_head_take & i_head_valid;

  c_take_straddle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      take && (take_head.seq < i_next) && delivered_r);
  c_take_with_dup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && i_based && (dup_pop != '0));
  c_take_r :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_head_take[LINE_R] && delivered_r);
  c_floor_kept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid_r && i_based && !based_r && !fresh_r && (i_next == next_r) && delivered_r);
  c_skips_merged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      skip_sent && (i_take.count > count_t'(1)));
  c_session_falls :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid_r && i_based && !based_r && (i_next < next_r));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
