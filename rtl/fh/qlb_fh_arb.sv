// Two-cycle compare and decide of the three line heads against the next sequence.
module qlb_fh_arb
  import qlb_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RESYNC
    input logic i_flush,
    input logic i_new_session,

    // HEADS
    input  logic  [NUM_LINES-1:0] i_head_valid,
    input  head_t [NUM_LINES-1:0] i_head,
    output logic  [NUM_LINES-1:0] o_head_pop,    // combinational from the decision flops
    output logic  [NUM_LINES-1:0] o_head_take,   // combinational from the decision flops

    // READER QUEUE
    output logic  o_take_valid,  // combinational, only while i_take_ready
    output take_t o_take,
    input  logic  i_take_ready,

    // STATE
    output logic [NUM_LINES-1:0] o_dup,
    output logic                 o_based,
    output seq_t                 o_next,
    output logic                 o_moved,
    output logic                 o_stuck,
    output logic                 o_both_ahead,
    output seq_t                 o_gap_end,

    // LOSSES
    input  logic  i_lose,
    output logic  o_lost,
    output lost_t o_lost_range
);

  // STATE
  seq_t                   next_r;
  seq_t                   next_nxt;
  logic                   based_r;
  logic                   based_nxt;
  logic                   old_valid_r;  // a baseline was made since reset
  logic                   floor_r;  // the old N is a floor for the next baseline
  count_t                 skip_pend_r;  // skips waiting for the reader queue, saturating
  count_t                 skip_pend_nxt;

  // COMPARE
  logic                   cmp_valid_r;
  logic   [NUM_LINES-1:0] end_le;
  logic   [NUM_LINES-1:0] seq_gt;
  logic   [NUM_LINES-1:0] is_dup;
  logic   [NUM_LINES-1:0] is_take;
  logic                   ahead_a;
  logic                   ahead_b;
  count_t [NUM_LINES-1:0] first;
  seq_t                   diff_a;
  seq_t                   diff_b;
  logic                   a_below_b;
  logic                   a_lowest;
  logic                   cand_a;
  logic                   cand_b;
  logic                   cand_ahead;
  seq_t                   jump;
  seq_t                   jump_count;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_compare
    assign end_le[line]  = (i_head[line].seq_end <= next_r);
    assign seq_gt[line]  = (i_head[line].seq > next_r);
    assign is_dup[line]  = i_head_valid[line] && end_le[line];
    assign is_take[line] = i_head_valid[line] && !end_le[line] && !seq_gt[line];
    assign first[line]   = next_r[COUNT_W-1:0] - i_head[line].seq[COUNT_W-1:0];
  end

  assign diff_a    = i_head[LINE_A].seq - next_r;
  assign diff_b    = i_head[LINE_B].seq - next_r;
  assign a_below_b = (i_head[LINE_A].seq < i_head[LINE_B].seq);

  // Gap end G and G - N
  assign ahead_a   = i_head_valid[LINE_A] && seq_gt[LINE_A];
  assign ahead_b   = i_head_valid[LINE_B] && seq_gt[LINE_B];
  assign a_lowest  = ahead_a && (!ahead_b || a_below_b);

  // Baseline from the A head, or else the B head
  assign cand_a    = i_head_valid[LINE_A];
  assign cand_b    = !cand_a && i_head_valid[LINE_B];
  assign cand_ahead = cand_a ? seq_gt[LINE_A] : seq_gt[LINE_B];

  // N after a loss or a baseline, and the range that it skips
  always_comb begin
    if (based_r) begin
      jump       = a_lowest ? i_head[LINE_A].seq : i_head[LINE_B].seq;
      jump_count = a_lowest ? diff_a : diff_b;
    end else begin
      jump       = cand_a ? i_head[LINE_A].seq : i_head[LINE_B].seq;
      jump_count = cand_a ? diff_a : diff_b;
    end
  end

  logic   [NUM_LINES-1:0] cmp_dup_r;
  logic   [NUM_LINES-1:0] cmp_take_r;
  logic                   cmp_ahead_a_r;
  logic                   cmp_ahead_b_r;
  count_t [NUM_LINES-1:0] cmp_first_r;
  logic                   cmp_base_r;  // a baseline head was found
  logic                   cmp_base_lost_r;  // and it lies above the old N
  logic                   cmp_base_keep_r;  // or it starts at or below the floor, which stays N
  seq_t                   cmp_jump_r;
  seq_t                   cmp_jump_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r     <= 1'b0;
      cmp_dup_r       <= '0;
      cmp_take_r      <= '0;
      cmp_ahead_a_r   <= 1'b0;
      cmp_ahead_b_r   <= 1'b0;
      cmp_base_r      <= 1'b0;
      cmp_base_lost_r <= 1'b0;
      cmp_base_keep_r <= 1'b0;
    end else begin
      cmp_valid_r <= !cmp_valid_r && !i_flush;
      if (based_r) begin
        cmp_dup_r       <= is_dup;
        cmp_take_r      <= is_take;
        cmp_ahead_a_r   <= ahead_a;
        cmp_ahead_b_r   <= ahead_b;
        cmp_base_r      <= 1'b0;
        cmp_base_lost_r <= 1'b0;
        cmp_base_keep_r <= 1'b0;
      end else begin
        // Before a baseline only R is popped
        cmp_dup_r         <= '0;
        cmp_dup_r[LINE_R] <= i_head_valid[LINE_R];
        cmp_take_r        <= '0;
        cmp_ahead_a_r     <= 1'b0;
        cmp_ahead_b_r     <= 1'b0;
        cmp_base_r        <= cand_a || cand_b;
        cmp_base_lost_r   <= (cand_a || cand_b) && old_valid_r && cand_ahead;
        cmp_base_keep_r   <= floor_r && !cand_ahead;
      end
    end
  end

  // Data of the compare needs no reset
  always_ff @(posedge i_clk) begin
    cmp_first_r      <= first;
    cmp_jump_r       <= jump;
    cmp_jump_count_r <= jump_count;
  end

  // DECIDE
  logic                 decide;
  logic                 any_take;
  logic                 any_ahead;
  logic                 skip_wait;
  logic [NUM_LINES-1:0] chosen;
  logic                 take_push;
  logic                 skip_push;
  logic                 loss;
  logic                 baseline;
  logic                 base_lost;

  assign decide    = cmp_valid_r && !i_flush;
  assign any_take  = |cmp_take_r;
  assign any_ahead = cmp_ahead_a_r || cmp_ahead_b_r;
  assign skip_wait = (skip_pend_r != '0);

  // A before B before R, and a waiting skip goes first
  always_comb begin
    chosen = '0;
    if (decide && i_take_ready && !skip_wait) begin
      if (cmp_take_r[LINE_A]) begin
        chosen[LINE_A] = 1'b1;
      end else if (cmp_take_r[LINE_B]) begin
        chosen[LINE_B] = 1'b1;
      end else if (cmp_take_r[LINE_R]) begin
        chosen[LINE_R] = 1'b1;
      end
    end
  end

  assign take_push   = |chosen;

  // G is the lowest head ahead, so an ahead head on A or B is the G > N flag
  assign loss        = decide && based_r && !any_take && any_ahead && i_lose;
  assign baseline    = decide && !based_r && cmp_base_r;
  assign base_lost   = baseline && cmp_base_lost_r;
  assign skip_push   = skip_wait && i_take_ready;

  assign o_head_pop  = decide ? (cmp_dup_r | chosen) : '0;
  assign o_head_take = chosen;

  // READER QUEUE ENTRY
  line_e take_line;
  head_t take_head;

  always_comb begin
    take_line = LINE_A;
    if (chosen[LINE_B]) begin
      take_line = LINE_B;
    end else if (chosen[LINE_R]) begin
      take_line = LINE_R;
    end
  end

  assign take_head    = i_head[take_line];
  assign o_take_valid = take_push || skip_push;

  always_comb begin
    o_take = '0;
    if (skip_push) begin
      o_take.skip  = 1'b1;
      o_take.count = skip_pend_r;
    end else begin
      o_take.line  = take_line;
      o_take.addr  = take_head.addr;
      o_take.len   = take_head.len;
      o_take.first = cmp_first_r[take_line];
      o_take.count = take_head.count;
    end
  end

  // NEXT SEQUENCE
  always_comb begin
    next_nxt = next_r;
    if (take_push) begin
      next_nxt = take_head.seq_end;
    end else if (loss || (baseline && !cmp_base_keep_r)) begin
      next_nxt = cmp_jump_r;
    end
  end

  assign based_nxt = i_flush ? 1'b0 : (based_r || baseline);

  // WAITING SKIPS
  // Every waiting skip leaves in one entry, so the count needs no subtract.
  // It saturates only after 65,535 skips behind a full reader queue.
  logic   skip_add;
  count_t skip_kept;

  assign skip_add      = loss || (i_flush && based_r);
  assign skip_kept     = skip_push ? '0 : skip_pend_r;
  assign skip_pend_nxt = (skip_add && (skip_kept != '1)) ? skip_kept + 1'b1 : skip_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r      <= '0;
      based_r     <= 1'b0;
      old_valid_r <= 1'b0;
      floor_r     <= 1'b0;
      skip_pend_r <= '0;
    end else begin
      next_r      <= next_nxt;
      based_r     <= based_nxt;
      skip_pend_r <= skip_pend_nxt;
      if (i_flush) begin
        old_valid_r <= old_valid_r || based_r;
        floor_r     <= (based_r || floor_r) && !i_new_session;
      end
    end
  end

  // DECISION OUTPUTS
  logic  [NUM_LINES-1:0] dup_r;
  logic                  moved_r;
  logic                  stuck_r;
  logic                  both_ahead_r;
  seq_t                  gap_end_r;
  logic                  lost_r;
  lost_t                 lost_range_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dup_r        <= '0;
      moved_r      <= 1'b0;
      stuck_r      <= 1'b0;
      both_ahead_r <= 1'b0;
      gap_end_r    <= '0;
      lost_r       <= 1'b0;
      lost_range_r <= '0;
    end else begin
      dup_r   <= o_head_pop & ~o_head_take;
      moved_r <= take_push || loss;
      lost_r  <= loss || base_lost;
      if (i_flush) begin
        stuck_r      <= 1'b0;
        both_ahead_r <= 1'b0;
      end else if (decide) begin
        stuck_r      <= based_r && !any_take && any_ahead && !loss;
        both_ahead_r <= based_r && cmp_ahead_a_r && cmp_ahead_b_r;
        if (based_r && any_ahead) begin
          gap_end_r <= cmp_jump_r;
        end
      end
      if (loss || base_lost) begin
        lost_range_r <= '{first: next_r, count: cmp_jump_count_r};
      end
    end
  end

  assign o_dup        = dup_r;
  assign o_based      = based_r;
  assign o_next       = next_r;
  assign o_moved      = moved_r;
  assign o_stuck      = stuck_r;
  assign o_both_ahead = both_ahead_r;
  assign o_gap_end    = gap_end_r;
  assign o_lost       = lost_r;
  assign o_lost_range = lost_range_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  seq_t skip_made_r;  // skips made since reset
  seq_t skip_sent_r;  // skips carried by the entries pushed

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_made_r <= '0;
      skip_sent_r <= '0;
    end else begin
      skip_made_r <= skip_made_r + seq_t'(skip_add);
      if (skip_push) begin
        skip_sent_r <= skip_sent_r + seq_t'(o_take.count);
      end
    end
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_head_pop & ~i_head_valid) == '0)
  else $error("qlb_fh_arb: pop of a line with no head");
  a_take_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_head_take & ~o_head_pop) == '0)
  else $error("qlb_fh_arb: take without a pop");
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_head_take))
  else $error("qlb_fh_arb: two takes in one decision");
  a_take_covers_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_push |-> (take_head.seq <= next_r) && (next_r < take_head.seq_end))
  else $error("qlb_fh_arb: take does not hold the next sequence");
  a_next_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) based_r && !i_flush |=> next_r >= $past(
      next_r
  ))
  else $error("qlb_fh_arb: N went down without a flush");
  a_floor_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !based_r && floor_r && !i_flush |=> next_r >= $past(
      next_r
  ))
  else $error("qlb_fh_arb: baseline below the floor");
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take_valid |-> i_take_ready)
  else $error("qlb_fh_arb: reader queue push while not ready");
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_push && skip_push))
  else $error("qlb_fh_arb: skip and take pushed together");
  a_skip_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_t'(skip_pend_r) == skip_made_r - skip_sent_r)
  else $error("qlb_fh_arb: waiting skips differ from those made less those sent");
  a_loss_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost |-> o_lost_range.count != '0)
  else $error("qlb_fh_arb: loss of an empty range");
  a_loss_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loss |-> i_lose && !any_take)
  else $error("qlb_fh_arb: loss without a request or beside a takeable head");
  a_lost_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost |=> !o_lost)
  else $error("qlb_fh_arb: loss reported in two cycles running");
  a_loss_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lost && o_based |-> o_next == o_lost_range.first + o_lost_range.count)
  else $error("qlb_fh_arb: N does not end the lost range");
  a_stuck_not_moved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stuck |-> o_gap_end > o_next)
  else $error("qlb_fh_arb: gap reported at or below N");
`endif

endmodule
