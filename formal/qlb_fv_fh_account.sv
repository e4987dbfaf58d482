// Every sequence from the baseline to N is taken once or lost once, and every loss is a jump of N.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_fh_account
  import qlb_fh_pkg::*;
#(
    parameter longint unsigned CHECK_OFFSET = 0  // simulation only, checked sequence above the baseline
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flush,
    input logic                  i_new_session,
    input head_t [NUM_LINES-1:0] i_head,
    input logic  [NUM_LINES-1:0] i_head_take,
    input logic                  i_based,
    input seq_t                  i_next,
    input logic                  i_lost,
    input lost_t                 i_lost_range,
    input logic                  i_floor,        // arbiter's floor_r
    input logic                  i_old_valid     // arbiter's old_valid_r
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

  // SEQUENCE SPACE
  // The space starts at its first baseline. A SESSION_HI write starts a new
  // space, and a loss reported with the first baseline of a space lies in
  // the one before.
  logic past_valid_r;
  seq_t next_r;
  logic based_r;
  logic take_r;
  logic fresh_r;  // no baseline yet in this space
  logic ever_based_r;  // a baseline since reset, so an old N exists
  logic tracking;  // a baseline in this space
  seq_t start_r;
  logic baseline;
  logic space_start;

  assign tracking  = !fresh_r;
  assign baseline    = past_valid_r && i_based && !based_r;
  assign space_start = baseline && fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
      based_r      <= 1'b0;
      take_r       <= 1'b0;
      fresh_r      <= 1'b1;
      ever_based_r <= 1'b0;
    end else begin
      past_valid_r <= 1'b1;
      based_r      <= i_based;
      take_r       <= take;
      if (i_based) begin
        ever_based_r <= 1'b1;
      end
      if (i_flush && i_new_session) begin
        fresh_r <= 1'b1;
      end else if (space_start) begin
        fresh_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    next_r <= i_next;
    if (space_start) begin
      start_r <= i_next;
    end
  end

  // CHECKED SEQUENCE
  seq_t check_seq;

`ifdef FORMAL
  // An unreset flop that holds its value starts from any state, which makes
  // it the symbolic sequence of the proof.
  seq_t any_seq_r;

  always_ff @(posedge i_clk) begin
    any_seq_r <= any_seq_r;
  end

  assign check_seq = any_seq_r;
`else
  // Simulation checks the sequence CHECK_OFFSET above each space's baseline
  assign check_seq = start_r + SEQ_W'(CHECK_OFFSET);
`endif

  // TAKEN AND LOST
  logic taken_r;
  logic lost_r;
  logic take_covers;
  logic loss_covers;
  logic tracked;
  logic covered_before;
  seq_t lost_end;

  assign lost_end = i_lost_range.first + i_lost_range.count;
  assign take_covers = take && (i_next <= check_seq) && (check_seq < take_head.seq_end);
  assign loss_covers    = i_lost && !space_start && (i_lost_range.first <= check_seq) &&
      (check_seq < lost_end);
  assign tracked = tracking && (check_seq >= start_r);
  assign covered_before = taken_r || lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || space_start || (i_flush && i_new_session)) begin
      taken_r <= 1'b0;
      lost_r  <= 1'b0;
    end else begin
      if (take_covers) begin
        taken_r <= 1'b1;
      end
      if (loss_covers) begin
        lost_r <= 1'b1;
      end
    end
  end

  // RULES
  logic once;
  logic behind;
  logic ahead;
  logic above_start;
  logic loss_range;
  logic jump_lost;
  logic rise;

  assign once = !tracked || !((covered_before && (take_covers || loss_covers)) ||
      (take_covers && loss_covers) || (taken_r && lost_r));

  // Behind N, exactly one of the two. At or above N, neither.
  assign behind = !tracked || (check_seq >= i_next) || covered_before || loss_covers;
  assign ahead = !tracked || (check_seq < i_next) || !(covered_before || loss_covers);

  assign above_start = !tracking || (check_seq >= start_r) || !(take_covers || loss_covers);

  // A loss starts at the N before it, ends at the new N and is never empty
  assign loss_range = !past_valid_r || !i_lost ||
      ((i_lost_range.count != '0) && (i_lost_range.first == next_r) && (i_next == lost_end));

  // N rises other than by a take only at a loss, or at the first baseline
  // after reset
  assign rise = past_valid_r && !take_r && (i_next > next_r);
  assign jump_lost = !rise || i_lost || (baseline && !ever_based_r);

  // The arbiter keeps the old N as a floor between a resync and its baseline,
  // and knows that an old N exists exactly when the checker does
  logic arb_state;

  assign arb_state = (!tracking || (ever_based_r && (start_r <= i_next))) &&
      (i_based || ((!tracking || i_floor) && (ever_based_r == i_old_valid)));

  // ASSERTIONS
  a_arb_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arb_state);
  a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) once);
  a_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) behind);
  a_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead);
  a_above_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) above_start);
  a_loss_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loss_range);
  a_jump_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jump_lost);

  // COVERS
  c_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked && take_covers && (take_head.seq < i_next) && (check_seq > i_next));
  c_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked && loss_covers && !baseline && (check_seq > i_lost_range.first));
  c_resync_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tracked && loss_covers && baseline);
  logic space_lost_r;  // a loss in this space

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || space_start || (i_flush && i_new_session)) begin
      space_lost_r <= 1'b0;
    end else if (i_lost) begin
      space_lost_r <= 1'b1;
    end
  end

  c_taken_after_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked && take_covers && space_lost_r && (check_seq > i_next));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
