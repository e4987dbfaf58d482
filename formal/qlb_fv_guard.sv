// Fold guard holds against the GUARD rule, where a setting of 0 stands for 256 slots.
module qlb_fv_guard
  import qlb_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_slot,
    input logic [                       1:0] i_side_free,
    input logic [                       1:0] i_folding,
    input logic [               GUARD_W-1:0] i_guard_slots,
    input logic                              i_slot_hold,
    // STATE OF THE UNIT
    input logic [                       1:0] i_free_seen,
    input logic [1:0][GUARD_W:0]             i_busy_slots
);

  localparam int RUN_W = GUARD_W + 2;
  localparam int GUARD_ZERO_SLOTS = 256;

  typedef logic [RUN_W-1:0] run_t;

  // GUARD MODEL
  // A side runs up a busy slot when a slot ends without a free cycle for it
  // and it still has folds left as the next slot starts. The slot after the
  // run reaches GUARD is left empty, and every run starts again.
  run_t                   guard_slots;
  logic [1:0]             free_in_slot_r;
  run_t [1:0]             run_r;
  logic [1:0]             busy_slot;
  run_t [1:0]             run_next;
  logic                   hold;
  logic                   hold_r;

  assign guard_slots = (i_guard_slots == '0) ? run_t'(GUARD_ZERO_SLOTS) : run_t'(i_guard_slots);

  always_comb begin
    hold = 1'b0;
    for (int s = 0; s < 2; s++) begin
      busy_slot[s] = i_slot && !free_in_slot_r[s] && i_folding[s];
      run_next[s]  = busy_slot[s] ? run_r[s] + 1'b1 : '0;
      if (busy_slot[s] && (run_next[s] >= guard_slots)) begin
        hold = 1'b1;
      end
    end
  end

  // The first slot after reset has no slot before it, so it counts as free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_in_slot_r <= '1;
      run_r          <= '0;
      hold_r         <= 1'b0;
    end else begin
      hold_r <= hold;
      for (int s = 0; s < 2; s++) begin
        if (i_slot) begin
          free_in_slot_r[s] <= i_side_free[s];
          run_r[s]          <= hold ? '0 : run_next[s];
        end else begin
          free_in_slot_r[s] <= free_in_slot_r[s] || i_side_free[s];
        end
      end
    end
  end

  // Induction invariant, because a run lasts up to 256 slots. A run that
  // reaches 256 always holds, so a stored run stays below it.
  logic state_ok;

  assign state_ok = (i_free_seen == free_in_slot_r) && (run_t'(i_busy_slots[0]) == run_r[0])
      && (run_t'(i_busy_slots[1]) == run_r[1]) && (i_slot_hold == hold_r)
      && (run_r[0] < run_t'(GUARD_ZERO_SLOTS)) && (run_r[1] < run_t'(GUARD_ZERO_SLOTS));

  // ASSERTIONS
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FV_ANY_RUN
  // Cover task without reset. The first state is free but must pass every
  // check, so a run can start close to 256 slots.
  m_no_reset :
  assume property (@(posedge i_clk) i_rst_n);
  m_start :
  assume property (@(posedge i_clk) started_r || state_ok);
`else
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif
`endif

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_hold == hold_r);
  a_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_ok);

  // COVERS
  logic [2:0] hold_at_r = 3'b000;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_at_r <= '0;
    end else begin
      hold_at_r[0] <= hold && (i_guard_slots == GUARD_W'(2));
      hold_at_r[1] <= hold && (i_guard_slots == '0) && (run_next[1] == run_t'(GUARD_ZERO_SLOTS));
      hold_at_r[2] <= !hold && busy_slot[1] && (i_guard_slots == '0)
          && (run_next[1] == run_t'(GUARD_ZERO_SLOTS - 1));
    end
  end

  c_hold_after_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold_at_r[0] && i_slot_hold);

`ifdef FV_ANY_RUN
  c_no_hold_at_255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold_at_r[2] && !i_slot_hold);
  c_hold_after_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold_at_r[1] && i_slot_hold);
`endif

endmodule

`ifdef FORMAL
bind qlb_ladder_guard qlb_fv_guard u_fv_guard (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot       (i_slot),
    .i_side_free  (i_side_free),
    .i_folding    (i_folding),
    .i_guard_slots(i_guard_slots),
    .i_slot_hold  (o_slot_hold),
    .i_free_seen  (free_seen_r),
    .i_busy_slots (busy_slots_r)
);
`endif
