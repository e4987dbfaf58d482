// Window unions and registered scan candidates for a group of strike blocks.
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
  logic   [BLOCKS-1:0]      cand_r;
  logic   [BLOCKS-1:0]      cand_nxt;

  // CANDIDATES
  // Candidates are registered from the ln S and bank of the next cycle, so they
  // are in place with the restart that the new ln S brings. Rail flags may lag
  // by a cycle, which only reorders the scan, because a block leaves the todo
  // set only when it is read.
  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      union_t lo;
      union_t hi;
      logic   above;
      logic   below;
      lo = lo_r[b][i_owner_bank[b]];
      hi = hi_r[b][i_owner_bank[b]];
      above = i_owner_ln[b] > hi;
      below = i_owner_ln[b] < lo;
      cand_nxt[b] = i_any_none[b] || (!above && !below) || (above && i_any_low[b])
          || (below && i_any_high[b]);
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
`endif

endmodule
