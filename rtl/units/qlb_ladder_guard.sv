// Fold guard: asks ingress for an empty slot when a fold side finds no free ladder cycle.
module qlb_ladder_guard
  import qlb_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_slot,         // first cycle of a slot
    input  logic [        1:0] i_side_free,    // no event op enters the side
    input  logic [        1:0] i_folding,
    input  logic [GUARD_W-1:0] i_guard_slots,  // 0 stands for 2^GUARD_W
    output logic               o_slot_hold
);

  localparam int GUARD_CNT_W = GUARD_W + 1;

  // BUSY SLOT COUNT
  // A side with folds left that saw no free cycle for the set number of slots
  // holds the next one.
  logic [            1:0]                  free_seen_r;
  logic [            1:0][GUARD_CNT_W-1:0] busy_slots_r;
  logic [GUARD_CNT_W-1:0]                  guard_limit;
  logic                                    hold;

  assign guard_limit = (i_guard_slots == '0) ? GUARD_CNT_W'(1 << GUARD_W) : GUARD_CNT_W'(i_guard_slots);

  always_comb begin
    hold = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (i_slot && !free_seen_r[s] && i_folding[s] && (busy_slots_r[s] + 1'b1 >= guard_limit)) begin
        hold = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_seen_r  <= '1;
      busy_slots_r <= '0;
      o_slot_hold  <= 1'b0;
    end else begin
      o_slot_hold <= hold;
      for (int s = 0; s < 2; s++) begin
        if (i_slot) begin
          free_seen_r[s] <= i_side_free[s];
          if (free_seen_r[s] || !i_folding[s] || hold) begin
            busy_slots_r[s] <= '0;
          end else begin
            busy_slots_r[s] <= busy_slots_r[s] + 1'b1;
          end
        end else if (i_side_free[s]) begin
          free_seen_r[s] <= 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_slots_r[0] <= GUARD_CNT_W'(1 << GUARD_W) && busy_slots_r[1] <= GUARD_CNT_W'(1 << GUARD_W))
  else $error("qlb_ladder_guard: busy slot count past its limit");
`endif

endmodule
