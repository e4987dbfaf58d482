// Phases of the active window slide, from its walk to the completion record.
module qlb_ladder_phase
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_meta_t                   i_meta,           // clears and book commands only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_next_valid,     // oldest slide not started
    input  book_t                        i_next_book,
    input  book_vec_t                    i_end,            // slides ended by a clear, checks only
    input  enter_t       [NUM_BOOKS-1:0] i_enter,
    input  walk_done_t                   i_walk_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rb_add_t                      i_rb_add,         // book, side and kind only
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [          1:0] i_rebuild_busy,
    input  logic         [          1:0] i_side_done,      // fold frontier done per side
    input  logic                         i_have_credit,
    input  logic                         i_channel_busy,   // a record of another kind goes
    output logic                         o_active,
    output book_t                        o_active_book,
    output slide_phase_e                 o_phase,
    output logic                         o_building,
    output logic                         o_drop,           // the active slide ends now
    output logic                         o_arm,            // a slide becomes active
    output logic                         o_start,          // folds may begin
    output logic                         o_complete,       // completion record goes
    output logic         [          1:0] o_rb_add,
    output logic                         o_rb_beyond,
    output logic         [          1:0] o_side_done_late  // last fold is in the summary
);

  localparam int DONE_DELAY = NUM_STAGES + 1;

  logic         active_r;
  book_t        active_book_r;
  slide_phase_e phase_r;

  // DROP AND ARM
  // The active book and the oldest waiting one are always pending, so both
  // compare the slot's books with them instead of selecting from the slide-end
  // vector, which keeps the command decode short.
  logic         instr_cmd;
  logic         active_emptied;
  logic         next_emptied;

  assign instr_cmd = i_meta.valid && i_meta.bcmd.valid && i_meta.bcmd.ok
      && ((i_meta.bcmd.kind == BCMD_ADD_INSTR) || (i_meta.bcmd.kind == BCMD_REMOVE_INSTR));
  assign active_emptied = (instr_cmd && (i_meta.bcmd.book == active_book_r))
      || (i_meta.valid && i_meta.clear && (i_meta.book == active_book_r));
  assign next_emptied = (instr_cmd && (i_meta.bcmd.book == i_next_book))
      || (i_meta.valid && i_meta.clear && (i_meta.book == i_next_book));
  assign o_drop = active_r && active_emptied;
  assign o_arm = !active_r && i_next_valid && !next_emptied;

  // STROBES
  logic walk_done;
  logic drained;

  assign o_building = active_r && (phase_r == PHASE_BUILD);
  assign walk_done = o_building && i_walk_done.valid && (i_walk_done.book == active_book_r);
  assign drained = (phase_r == PHASE_DRAIN) && (i_rebuild_busy == '0);
  assign o_start = drained && !o_drop;
  assign o_complete = active_r && (phase_r == PHASE_COMPLETE) && i_have_credit && !o_drop
      && !i_channel_busy;

  // An add or a beyond count in a drop cycle is left to the rebuild RAM and
  // the beyond counters, which both forget the book in that cycle. Gating it
  // here would put the command decode in front of the RAM read.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      o_rb_add[s] = i_rb_add.valid && !i_rb_add.beyond && o_building
          && (i_rb_add.book == active_book_r) && (i_rb_add.side == side_e'(s))
          && i_enter[active_book_r].build[s];
    end
  end

  assign o_rb_beyond = i_rb_add.valid && i_rb_add.beyond && o_building
      && (i_rb_add.book == active_book_r);

  // PHASE REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      active_book_r <= '0;
      phase_r       <= PHASE_IDLE;
    end else if (o_drop || o_complete) begin
      active_r <= 1'b0;
      phase_r  <= PHASE_IDLE;
    end else if (o_arm) begin
      active_r      <= 1'b1;
      active_book_r <= i_next_book;
      phase_r       <= PHASE_BUILD;
    end else begin
      case (phase_r)
        PHASE_BUILD: begin
          if (walk_done) begin
            phase_r <= PHASE_DRAIN;
          end
        end
        PHASE_DRAIN: begin
          if (drained) begin
            phase_r <= PHASE_FOLD;
          end
        end
        PHASE_FOLD: begin
          if (i_side_done == 2'b11) begin
            phase_r <= PHASE_COMPLETE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign o_active      = active_r;
  assign o_active_book = active_book_r;
  assign o_phase       = phase_r;

  // FOLDS IN THE SUMMARY
  // The window flag of a side may drop only once its last fold has reached
  // the summary flops, DONE_DELAY cycles after the frontier finished.
  logic [DONE_DELAY-1:0][1:0] done_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_delay_r <= '0;
    end else begin
      done_delay_r <= {done_delay_r[DONE_DELAY-2:0], i_side_done & {2{active_r && !o_arm}}};
    end
  end

  assign o_side_done_late = done_delay_r[DONE_DELAY-1] & i_side_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_drop_matches_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop == (active_r && i_end[active_book_r]))
  else $error("qlb_ladder_phase: drop differs from the slide end of the active book");
  a_arm_matches_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arm == (!active_r && i_next_valid && !i_end[i_next_book]))
  else $error("qlb_ladder_phase: arm differs from the slide end of the next book");
  a_walk_done_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_done.valid |-> o_building && (i_walk_done.book == active_book_r))
  else $error("qlb_ladder_phase: walk done for a book that is not being built");
  a_rb_add_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rb_add.valid && active_r && (phase_r != PHASE_BUILD) |-> i_rb_add.book != active_book_r)
  else $error("qlb_ladder_phase: rebuild add after the walk finished");
`endif

endmodule
