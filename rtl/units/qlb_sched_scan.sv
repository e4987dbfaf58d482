// Block scan of the strike scheduler: candidates, pick, window RAMs and the dirty rule.
module qlb_sched_scan
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // CHAIN AND BOOK STATE
    input  logic        [NUM_BLOCKS-1:0] i_owner_valid,
    input  book_t       [NUM_BLOCKS-1:0] i_owner,
    input  book_vec_t                    i_ready,          // has a mid and not stale
    input  ln_t         [ NUM_BOOKS-1:0] i_ln_s,
    input  book_vec_t                    i_bank,
    // BOOK CHANGES APPLIED THIS CYCLE
    input  book_vec_t                    i_ln_load,        // books that take i_ln_new
    input  union_t                       i_ln_new,         // upper bits of the new ln S
    input  book_vec_t                    i_bank_flip,
    input  logic                         i_claim_valid,    // block taken by a book
    input  block_t                       i_claim_block,
    input  union_t                       i_claim_ln,       // next ln S and bank of that book
    input  logic                         i_claim_bank,
    // MARKS
    input  book_vec_t                    i_restart,        // whole chain to scan
    input  book_vec_t                    i_force,          // whole chain dirty
    input  logic                         i_add_valid,
    input  block_t                       i_add_block,
    input  logic                         i_rearm_valid,
    input  block_t                       i_rearm_block,
    input  logic                         i_rearm_force,
    // STRIKE STATE
    input  blk_state_t  [NUM_BLOCKS-1:0] i_block,
    input  logic        [NUM_BLOCKS-1:0] i_any_none,
    input  logic        [NUM_BLOCKS-1:0] i_any_low,
    input  logic        [NUM_BLOCKS-1:0] i_any_high,
    // HOST WINDOW WRITE
    input  logic                         i_win_busy,       // a window write is held at the port
    input  logic                         i_win_wr_valid,
    input  logic                         i_win_wr_bank,
    input  strike_t                      i_win_wr_strike,
    input  strike_win_t                  i_win_wr,
    // BLOCK QUEUE
    input  logic                         i_pop,
    output logic                         o_push,
    output blk_entry_t                   o_entry
);

  localparam int RES_W = $clog2(BLKQ_DEPTH + 1);

  logic   [NUM_BLOCKS-1:0] cand;
  logic                    issue;
  book_t                   pick_book;
  block_t                  pick_block;
  logic                    pick_force;
  logic   [     RES_W-1:0] res_r;
  logic                    room;
  logic                    drop;
  block_t                  win_block;

  assign room      = res_r < RES_W'(BLKQ_DEPTH);
  assign win_block = i_win_wr_strike[STRIKE_W-1:BSTRIKE_W];

  // CANDIDATES
  qlb_sched_cand u_cand (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_owner       (i_owner),
      .i_ln_s        (i_ln_s),
      .i_bank        (i_bank),
      .i_ln_load     (i_ln_load),
      .i_ln_new      (i_ln_new),
      .i_bank_flip   (i_bank_flip),
      .i_claim_valid (i_claim_valid),
      .i_claim_block (i_claim_block),
      .i_claim_ln    (i_claim_ln),
      .i_claim_bank  (i_claim_bank),
      .i_any_none    (i_any_none),
      .i_any_low     (i_any_low),
      .i_any_high    (i_any_high),
      .i_win_wr_valid(i_win_wr_valid),
      .i_win_wr_bank (i_win_wr_bank),
      .i_win_wr_block(win_block),
      .i_win_wr_lo   (i_win_wr.lo[LN_W-1-:UNION_W]),
      .i_win_wr_hi   (i_win_wr.hi[LN_W-1-:UNION_W]),
      .o_cand        (cand)
  );

  // PICK
  // Host writes stall the pick, so a window read never meets a write
  qlb_sched_pick u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_owner_valid(i_owner_valid),
      .i_owner      (i_owner),
      .i_ready      (i_ready),
      .i_cand       (cand),
      .i_restart    (i_restart),
      .i_force      (i_force),
      .i_add_valid  (i_add_valid),
      .i_add_block  (i_add_block),
      .i_rearm_valid(i_rearm_valid),
      .i_rearm_block(i_rearm_block),
      .i_rearm_force(i_rearm_force),
      .i_claim_valid(i_claim_valid),
      .i_claim_block(i_claim_block),
      .i_room       (room),
      .i_stall      (i_win_busy),
      .o_issue      (issue),
      .o_book       (pick_book),
      .o_block      (pick_block),
      .o_force      (pick_force)
  );

  // READ STAGE
  logic   rd_valid_r;
  book_t  rd_book_r;
  block_t rd_block_r;
  logic   rd_force_r;
  ln_t    rd_ln_s_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r      <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= issue;
      res_r      <= res_r + RES_W'(issue) - RES_W'(drop) - RES_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_book_r  <= pick_book;
      rd_block_r <= pick_block;
      rd_force_r <= pick_force;
      rd_ln_s_r  <= i_ln_s[pick_book];
    end
  end

  // WINDOW RAMS
  // One RAM per strike position reads a whole block in one cycle
  strike_win_t win[BLOCK_STRIKES];

  for (genvar j = 0; j < BLOCK_STRIKES; j++) begin : g_win_ram
    qlb_ram_1r1w #(
        .WIDTH($bits(strike_win_t)),
        .DEPTH(2 * NUM_BLOCKS)
    ) u_win_ram (
        .i_clk    (i_clk),
        .i_rd_en  (issue),
        .i_rd_addr({i_bank[pick_book], pick_block}),
        .o_rd_data(win[j]),
        .i_wr_en  (i_win_wr_valid && (i_win_wr_strike[BSTRIKE_W-1:0] == BSTRIKE_W'(j))),
        .i_wr_addr({i_win_wr_bank, win_block}),
        .i_wr_data(i_win_wr)
    );
  end

  // DIRTY RULE
  // The strike state of the read block is one block-wide mux, not a read per strike
  blk_state_t rd_state;
  bmask_t     dirty;

  assign rd_state = i_block[rd_block_r];

  always_comb begin
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      logic above;
      logic below;
      logic none;
      above = rd_ln_s_r > win[j].hi;
      below = rd_ln_s_r < win[j].lo;
      none = (rd_state.state[j] == STRIKE_NONE) || (rd_state.state[j] == STRIKE_ADDED);
      dirty[j] = rd_state.valid[j] && (rd_force_r || (!above && !below) || none
          || ((rd_state.state[j] == STRIKE_LOW) && above)
          || ((rd_state.state[j] == STRIKE_HIGH) && below));
    end
  end

  assign o_push = rd_valid_r && (dirty != '0);
  assign drop = rd_valid_r && (dirty == '0);
  assign o_entry = '{book: rd_book_r, block: rd_block_r, mask: dirty, force_all: rd_force_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_res_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_r <= RES_W'(BLKQ_DEPTH));

  a_pop_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (res_r != '0));

  a_no_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && i_win_wr_valid));

  a_win_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_wr_valid |-> i_win_busy);
`endif

endmodule
