// Window unions, rail bounds and registered scan candidates for a group of strike blocks.
module qlb_sched_union
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
#(
    parameter int BLOCKS = 16
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // OWNER STATE OF THE NEXT CYCLE
    input  union_t [BLOCKS-1:0] i_owner_ln,
    input  logic   [BLOCKS-1:0] i_owner_bank,
    // RAIL FLAGS
    input  logic   [BLOCKS-1:0] i_any_none,
    input  logic   [BLOCKS-1:0] i_any_low,
    input  logic   [BLOCKS-1:0] i_any_high,
    // RAIL BOUNDS
    input  logic   [BLOCKS-1:0] i_set_low,      // a strike may have reached the low rail
    input  logic   [BLOCKS-1:0] i_set_high,
    input  logic   [BLOCKS-1:0] i_moved,        // claimed, or the owner's bank flips
    input  logic   [BLOCKS-1:0] i_read,         // block read by the scan this cycle
    input  logic   [BLOCKS-1:0] i_bound_wr,     // bounds of a block read three cycles ago
    input  bound_t              i_bound_lo,
    input  bound_t              i_bound_hi,
    output logic   [BLOCKS-1:0] o_loose,
    // HOST WINDOW WRITE
    input  logic   [BLOCKS-1:0] i_win_wr,       // block written
    input  logic                i_win_wr_bank,
    input  union_t              i_win_wr_lo,    // upper bits of the window
    input  union_t              i_win_wr_hi,
    output logic   [BLOCKS-1:0] o_cand
);

  localparam union_t UNION_MAX = {1'b0, {(UNION_W - 1) {1'b1}}};
  localparam union_t UNION_MIN = {1'b1, {(UNION_W - 1) {1'b0}}};

  union_t [BLOCKS-1:0][1:0] lo_r;  // packed, so synthesis keeps them in flops
  union_t [BLOCKS-1:0][1:0] hi_r;
  bound_t [BLOCKS-1:0]      low_bound_r;
  bound_t [BLOCKS-1:0]      low_bound_nxt;
  bound_t [BLOCKS-1:0]      high_bound_r;
  bound_t [BLOCKS-1:0]      high_bound_nxt;
  logic   [BLOCKS-1:0]      loose_r;
  logic   [BLOCKS-1:0]      loose_nxt;
  logic   [BLOCKS-1:0]      cand_r;
  logic   [BLOCKS-1:0]      cand_nxt;

  // RAIL BOUNDS
  // The low bound is at or below the window lo of every strike of the block at
  // the low rail, in the owner's active bank, and the high bound at or above
  // the window hi of every strike at the high rail. A rail that may have
  // changed, a claim or a bank flip opens the bound fully and marks the block
  // loose. The scan then reads the block again and writes the exact bounds.
  // Opening wins over a write in the same cycle, and the scan drops a write
  // whose block opened while it was read.
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      low_bound_nxt[b]  = i_bound_wr[b] ? i_bound_lo : low_bound_r[b];
      high_bound_nxt[b] = i_bound_wr[b] ? i_bound_hi : high_bound_r[b];
      if (i_set_low[b] || i_moved[b]) begin
        low_bound_nxt[b] = BOUND_MIN;
      end
      if (i_set_high[b] || i_moved[b]) begin
        high_bound_nxt[b] = BOUND_MAX;
      end
      loose_nxt[b] = (loose_r[b] && !i_read[b]) || i_set_low[b] || i_set_high[b] || i_moved[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_bound_r  <= {BLOCKS{BOUND_MIN}};
      high_bound_r <= {BLOCKS{BOUND_MAX}};
      loose_r      <= '0;
    end else begin
      low_bound_r  <= low_bound_nxt;
      high_bound_r <= high_bound_nxt;
      loose_r      <= loose_nxt;
    end
  end

  assign o_loose = loose_r;

  // CANDIDATES
  // Candidates are registered from the ln S, bank and bounds of the next cycle,
  // so they are in place with the restart that the new ln S brings. Rail flags
  // may lag by a cycle, which only reorders the scan, because a block leaves
  // the todo set only when it is read. A strike at the low rail is dirty only
  // while ln S >= its lo, and one at the high rail only while ln S <= its hi.
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      union_t ln;
      bound_t ln_bound;
      logic   low_dirty;
      logic   high_dirty;
      ln = i_owner_ln[b];
      ln_bound = ln[UNION_W-1-:BOUND_W];
      low_dirty = i_any_low[b] && (ln >= lo_r[b][i_owner_bank[b]])
          && (ln_bound >= low_bound_nxt[b]);
      high_dirty = i_any_high[b] && (ln <= hi_r[b][i_owner_bank[b]])
          && (ln_bound <= high_bound_nxt[b]);
      cand_nxt[b] = i_any_none[b] || low_dirty || high_dirty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r <= '0;
    end else begin
      cand_r <= cand_nxt;
    end
  end

  assign o_cand = cand_r;

  // WINDOW UNIONS
  // A union only widens. Narrowing it would need every window of the block, and a
  // union that is too wide only costs scan cycles. Each block compares the write
  // with its own union, so the group needs no read mux over the blocks.
  for (genvar b = 0; b < BLOCKS; b++) begin : g_union
    logic widen_lo;
    logic widen_hi;

    assign widen_lo = i_win_wr_lo < lo_r[b][i_win_wr_bank];
    assign widen_hi = i_win_wr_hi > hi_r[b][i_win_wr_bank];

    for (genvar k = 0; k < 2; k++) begin : g_bank
      logic here;

      assign here = i_win_wr[b] && (i_win_wr_bank == 1'(k));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          lo_r[b][k] <= UNION_MAX;
          hi_r[b][k] <= UNION_MIN;
        end else begin
          if (here && widen_lo) begin
            lo_r[b][k] <= i_win_wr_lo;
          end
          if (here && widen_hi) begin
            hi_r[b][k] <= i_win_wr_hi;
          end
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_win_wr));

  a_one_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_bound_wr));

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_read));
`endif

endmodule
