// Fold engine of one side: entering levels taken from the market outward.
module qlb_ladder_fold
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
#(
    parameter side_e SIDE = SIDE_BID
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_drop,        // slide ended, forget every partial sum
    input  logic                      i_arm,         // a slide becomes active
    input  enter_t                    i_enter,
    input  logic                      i_start,       // walk done and rebuild adds drained
    input  logic                      i_quiet,       // quiet op of the active book in c1
    input  tick_t                     i_quiet_tick,
    input  logic      [NUM_TICKS-1:0] i_touched,     // rebuild levels not yet folded
    input  logic                      i_issue_en,    // the side may take a fold this cycle
    output logic                      o_pick,
    output tick_t                     o_pick_tick,
    output logic                      o_issue,
    output logic      [NUM_TICKS-1:0] o_partial,     // level words holding partial sums
    output frontier_t                 o_frontier,
    output logic                      o_folding
);

  // STATE
  logic                         folding_r;
  logic                         done_r;
  block_index_t                 low_r;
  block_index_t                 rank_r;
  block_index_t                 left_r;  // blocks after the current one
  logic                         any_r;
  pos_t                         pos_r;
  block_index_t                 index_r;  // low_r + rank_r
  block_index_t                 index_next_r;  // the block after it in fold order
  leaf_t                        word_r;  // levels of the current block still to fold
  logic         [NUM_TICKS-1:0] partial_r;

  // PICK
  // The word lags the quiet op in c1 by a cycle, so that op is merged in here.
  logic                         word_any;
  pos_t                         word_pos;
  logic                         quiet_here;
  pos_t                         quiet_pos;
  logic                         pick;
  pos_t                         pick_pos;

  assign quiet_here = i_quiet && (i_quiet_tick[TICK_W-1:LEAF_W] == index_r);
  assign quiet_pos  = i_quiet_tick[LEAF_W-1:0];

  always_comb begin
    word_any = (word_r != '0);
    word_pos = '0;
    if (SIDE == SIDE_BID) begin
      for (int i = 0; i < LEAF_BITS; i++) begin
        if (word_r[i]) begin
          word_pos = pos_t'(i);
        end
      end
    end else begin
      for (int i = LEAF_BITS - 1; i >= 0; i--) begin
        if (word_r[i]) begin
          word_pos = pos_t'(i);
        end
      end
    end
  end

  always_comb begin
    pick_pos = word_pos;
    if (quiet_here && (!word_any || ((SIDE == SIDE_BID) ? (quiet_pos > word_pos)
                                                         : (quiet_pos < word_pos)))) begin
      pick_pos = quiet_pos;
    end
    pick = folding_r && (word_any || quiet_here);
  end

  assign o_pick      = pick;
  assign o_pick_tick = {index_r, pick_pos};
  assign o_issue     = pick && i_issue_en;

  // ADVANCE
  // A block is left only once nothing in it waits, so every level behind the
  // frontier is either folded or was never touched.
  logic         advance;
  logic         finish;
  block_index_t rank_nxt;
  block_index_t index_arm;

  assign advance = folding_r && !pick && (left_r != '0);
  assign finish = folding_r && !pick && (left_r == '0);
  assign rank_nxt = (SIDE == SIDE_BID) ? rank_r - 1'b1 : rank_r + 1'b1;
  assign index_arm = i_enter.low + ((SIDE == SIDE_BID) ? i_enter.blocks - 1'b1 : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      folding_r    <= 1'b0;
      done_r       <= 1'b1;
      low_r        <= '0;
      rank_r       <= '0;
      left_r       <= '0;
      any_r        <= 1'b0;
      pos_r        <= '0;
      index_r      <= '0;
      index_next_r <= (SIDE == SIDE_BID) ? '1 : block_index_t'(1);
    end else if (i_drop) begin
      folding_r <= 1'b0;
      done_r    <= 1'b1;
    end else if (i_arm) begin
      folding_r    <= 1'b0;
      done_r       <= !i_enter.build[SIDE];
      low_r        <= i_enter.low;
      rank_r       <= (SIDE == SIDE_BID) ? i_enter.blocks - 1'b1 : '0;
      left_r       <= i_enter.blocks - 1'b1;
      any_r        <= 1'b0;
      index_r      <= index_arm;
      index_next_r <= (SIDE == SIDE_BID) ? index_arm - 1'b1 : index_arm + 1'b1;
    end else begin
      if (i_start && !done_r) begin
        folding_r <= 1'b1;
      end
      if (o_issue) begin
        any_r <= 1'b1;
        pos_r <= pick_pos;
      end
      if (advance) begin
        rank_r       <= rank_nxt;
        left_r       <= left_r - 1'b1;
        any_r        <= 1'b0;
        index_r      <= index_next_r;
        index_next_r <= (SIDE == SIDE_BID) ? index_next_r - 1'b1 : index_next_r + 1'b1;
      end
      if (finish) begin
        folding_r <= 1'b0;
        done_r    <= 1'b1;
      end
    end
  end

  // PARTIAL SUMS AND THE CURRENT WORD
  // Both candidate words are read from the registers with registered block
  // indexes, and the late pick only chooses between them and clears its own
  // bit. A taken level is always in the current block, and no level is taken
  // in a cycle that advances.
  logic  [NUM_TICKS-1:0] taken;
  logic  [NUM_TICKS-1:0] partial_nxt;
  logic  [NUM_TICKS-1:0] held;
  leaf_t                 held_word;
  leaf_t                 quiet_word;
  leaf_t                 taken_word;
  logic                  quiet_next;

  always_comb begin
    taken = '0;
    if (o_issue) begin
      taken[o_pick_tick] = 1'b1;
    end
    partial_nxt = partial_r;
    if (i_quiet) begin
      partial_nxt[i_quiet_tick] = 1'b1;
    end
    partial_nxt = partial_nxt & ~taken;
    if (i_drop || i_arm) begin
      partial_nxt = '0;
    end
  end

  assign held = partial_r | i_touched;
  assign quiet_next = i_quiet && (i_quiet_tick[TICK_W-1:LEAF_W] == index_next_r);
  assign held_word  = advance ? held[index_next_r*LEAF_BITS+:LEAF_BITS]
                              : held[index_r*LEAF_BITS+:LEAF_BITS];

  always_comb begin
    quiet_word = '0;
    if (advance ? quiet_next : quiet_here) begin
      quiet_word[i_quiet_tick[LEAF_W-1:0]] = 1'b1;
    end
    taken_word = '0;
    if (o_issue) begin
      taken_word[pick_pos] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_r <= '0;
      word_r    <= '0;
    end else begin
      partial_r <= partial_nxt;
      word_r    <= (held_word | quiet_word) & ~taken_word;
    end
  end

  assign o_partial = partial_r;
  assign o_folding = folding_r;

  always_comb begin
    o_frontier.done = done_r;
    o_frontier.rank = rank_r;
    o_frontier.any  = any_r;
    o_frontier.pos  = pos_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  [NUM_TICKS-1:0] touched_left_r;  // touched levels not taken, a cycle ago
  logic  [NUM_TICKS-1:0] waiting_check;
  leaf_t                 word_check;

  always_ff @(posedge i_clk) begin
    touched_left_r <= i_touched & ~taken;
  end

  assign waiting_check = partial_r | touched_left_r;
  assign word_check    = waiting_check[index_r*LEAF_BITS+:LEAF_BITS];

  a_issue_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> folding_r);
  a_quiet_not_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_quiet && folding_r && quiet_here && any_r |->
      ((SIDE == SIDE_BID) ? (quiet_pos < pos_r) : (quiet_pos > pos_r)))
  else $error("qlb_ladder_fold: quiet op behind the fold frontier");
  a_done_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> (partial_r == '0))
  else $error("qlb_ladder_fold: folds finished with partial sums left");
  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) folding_r |-> index_r == low_r + rank_r)
  else $error("qlb_ladder_fold: block index out of step with the rank");
  a_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) folding_r |-> word_r == word_check)
  else $error("qlb_ladder_fold: current word differs from the partial and touched bitmaps");
  a_arm_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arm && i_enter.build[SIDE] |-> i_enter.blocks != '0);
`endif

endmodule
