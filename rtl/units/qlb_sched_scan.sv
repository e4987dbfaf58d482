// Block candidates, round-robin block scan and the window RAMs of the strike scheduler.
module qlb_sched_scan
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // CHAIN AND BOOK STATE
    input  logic        [ NUM_BLOCKS-1:0] i_owner_valid,
    input  book_t       [ NUM_BLOCKS-1:0] i_owner,
    input  book_vec_t                     i_ready,          // has a mid and not stale
    input  ln_t         [  NUM_BOOKS-1:0] i_ln_s,
    input  book_vec_t                     i_bank,
    input  ln_t         [  NUM_BOOKS-1:0] i_ln_s_nxt,       // ln S and bank of the next cycle
    input  book_vec_t                     i_bank_nxt,
    // MARKS
    input  book_vec_t                     i_restart,        // whole chain to scan
    input  book_vec_t                     i_force,          // whole chain dirty
    input  logic                          i_add_valid,
    input  block_t                        i_add_block,
    input  logic                          i_rearm_valid,
    input  block_t                        i_rearm_block,
    input  logic                          i_rearm_force,
    // STRIKE STATE
    input  logic        [NUM_STRIKES-1:0] i_valid,
    input  rail_e       [NUM_STRIKES-1:0] i_rail,
    input  logic        [ NUM_BLOCKS-1:0] i_any_none,
    input  logic        [ NUM_BLOCKS-1:0] i_any_low,
    input  logic        [ NUM_BLOCKS-1:0] i_any_high,
    // HOST WINDOW WRITE
    input  logic                          i_win_wr_valid,
    input  logic                          i_win_wr_bank,
    input  strike_t                       i_win_wr_strike,
    input  strike_win_t                   i_win_wr,
    // BLOCK QUEUE
    input  logic                          i_pop,
    output logic                          o_push,
    output blk_entry_t                    o_entry
);

  localparam int RES_W = $clog2(BLKQ_DEPTH + 1);
  localparam union_t UNION_MAX = {1'b0, {(UNION_W - 1) {1'b1}}};
  localparam union_t UNION_MIN = {1'b1, {(UNION_W - 1) {1'b0}}};

  // BLOCK STATE
  logic [NUM_BLOCKS-1:0] todo_r;
  logic [NUM_BLOCKS-1:0] todo_nxt;
  logic [NUM_BLOCKS-1:0] force_r;
  logic [NUM_BLOCKS-1:0] force_nxt;
  logic [NUM_BLOCKS-1:0] cand_r;
  logic [NUM_BLOCKS-1:0] cand_nxt;
  union_t [NUM_BLOCKS-1:0][1:0] union_lo_r;  // packed, so synthesis keeps them in flops
  union_t [NUM_BLOCKS-1:0][1:0] union_hi_r;

  // Candidates are registered from the ln S and bank of the next cycle, so they
  // are in place with the restart that the new ln S brings. Rail flags may lag
  // by a cycle, which only reorders the scan, because a block leaves the todo
  // set only when it is read.
  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      union_t ln_upper;
      union_t lo;
      union_t hi;
      logic   in_window;
      logic   above;
      logic   below;
      ln_upper = i_ln_s_nxt[i_owner[b]][LN_W-1-:UNION_W];
      lo = union_lo_r[b][i_bank_nxt[i_owner[b]]];
      hi = union_hi_r[b][i_bank_nxt[i_owner[b]]];
      in_window = (ln_upper >= lo) && (ln_upper <= hi);
      above = ln_upper > hi;
      below = ln_upper < lo;
      cand_nxt[b] = i_any_none[b] || in_window || (above && i_any_low[b])
          || (below && i_any_high[b]);
    end
  end

  // BOOK ARBITER
  logic      [NUM_BLOCKS-1:0] eligible;
  book_vec_t                  book_has;
  book_t                      grant;
  logic                       grant_valid;
  logic                       sel_valid_r;
  book_t                      sel_book_r;

  always_comb begin
    eligible = todo_r & (cand_r | force_r) & i_owner_valid;
    book_has = '0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (eligible[b]) begin
        book_has[i_owner[b]] = 1'b1;
      end
    end
    book_has &= i_ready;

    // The last selected book has the lowest priority
    grant_valid = 1'b0;
    grant = sel_book_r;
    for (int i = NUM_BOOKS; i >= 1; i--) begin
      if (book_has[book_t'(32'(sel_book_r)+i)]) begin
        grant_valid = 1'b1;
        grant = book_t'(32'(sel_book_r) + i);
      end
    end
  end

  // BLOCK PICK
  logic   [NUM_BLOCKS-1:0] pick_set;
  logic   [NUM_BLOCKS-1:0] pick_upper;
  block_t                  pos_r      [NUM_BOOKS];
  block_t                  pick_block;
  logic                    pick_found;
  logic                    issue;
  logic                    hold;
  logic   [     RES_W-1:0] res_r;
  logic                    drop;

  // Next eligible block of the granted book at or after its position, wrapping
  always_comb begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      pick_set[b]   = eligible[b] && (i_owner[b] == sel_book_r);
      pick_upper[b] = pick_set[b] && (b >= 32'(pos_r[sel_book_r]));
    end
    pick_found = (pick_set != '0);
    pick_block = '0;
    for (int b = NUM_BLOCKS - 1; b >= 0; b--) begin
      if (pick_set[b]) begin
        pick_block = block_t'(b);
      end
    end
    if (pick_upper != '0) begin
      for (int b = NUM_BLOCKS - 1; b >= 0; b--) begin
        if (pick_upper[b]) begin
          pick_block = block_t'(b);
        end
      end
    end
    issue = sel_valid_r && i_ready[sel_book_r] && pick_found && (res_r < RES_W'(BLKQ_DEPTH))
        && !i_win_wr_valid;

    // A selection that waits for queue room keeps its turn, so books alternate
    hold = sel_valid_r && i_ready[sel_book_r] && pick_found && !issue;
  end

  // MARKS
  always_comb begin
    todo_nxt  = todo_r;
    force_nxt = force_r;
    if (issue) begin
      todo_nxt[pick_block]  = 1'b0;
      force_nxt[pick_block] = 1'b0;
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (i_owner_valid[b] && i_restart[i_owner[b]]) begin
        todo_nxt[b] = 1'b1;
      end
      if (i_owner_valid[b] && i_force[i_owner[b]]) begin
        force_nxt[b] = 1'b1;
      end
    end
    if (i_add_valid) begin
      todo_nxt[i_add_block] = 1'b1;
    end
    if (i_rearm_valid) begin
      todo_nxt[i_rearm_block]  = 1'b1;
      force_nxt[i_rearm_block] = force_nxt[i_rearm_block] || i_rearm_force;
    end
  end

  // READ STAGE
  logic   rd_valid_r;
  book_t  rd_book_r;
  block_t rd_block_r;
  logic   rd_force_r;
  ln_t    rd_ln_s_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      todo_r      <= '0;
      force_r     <= '0;
      cand_r      <= '0;
      sel_valid_r <= 1'b0;
      sel_book_r  <= '0;
      res_r       <= '0;
      rd_valid_r  <= 1'b0;
      for (int u = 0; u < NUM_BOOKS; u++) begin
        pos_r[u] <= '0;
      end
    end else begin
      todo_r     <= todo_nxt;
      force_r    <= force_nxt;
      cand_r     <= cand_nxt;
      rd_valid_r <= issue;
      res_r      <= res_r + RES_W'(issue) - RES_W'(drop) - RES_W'(i_pop);
      if (!hold) begin
        sel_valid_r <= grant_valid;
        sel_book_r  <= grant;
      end
      if (issue) begin
        pos_r[sel_book_r] <= pick_block + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_book_r  <= sel_book_r;
      rd_block_r <= pick_block;
      rd_force_r <= force_r[pick_block];
      rd_ln_s_r  <= i_ln_s[sel_book_r];
    end
  end

  // WINDOW UNIONS
  // A union only widens. Narrowing it would need every window of the block, and a
  // union that is too wide only costs scan cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int k = 0; k < 2; k++) begin
          union_lo_r[b][k] <= UNION_MAX;
          union_hi_r[b][k] <= UNION_MIN;
        end
      end
    end else if (i_win_wr_valid) begin
      if ($signed(
              i_win_wr.lo[LN_W-1-:UNION_W]
          ) < union_lo_r[i_win_wr_strike[STRIKE_W-1:BSTRIKE_W]][i_win_wr_bank]) begin
        union_lo_r[i_win_wr_strike[STRIKE_W-1:BSTRIKE_W]][i_win_wr_bank] <=
            i_win_wr.lo[LN_W-1-:UNION_W];
      end
      if ($signed(
              i_win_wr.hi[LN_W-1-:UNION_W]
          ) > union_hi_r[i_win_wr_strike[STRIKE_W-1:BSTRIKE_W]][i_win_wr_bank]) begin
        union_hi_r[i_win_wr_strike[STRIKE_W-1:BSTRIKE_W]][i_win_wr_bank] <=
            i_win_wr.hi[LN_W-1-:UNION_W];
      end
    end
  end

  // WINDOW RAMS
  // One RAM per strike position reads a whole block in one cycle. Host writes
  // stall the pick, so a read never meets a write.
  strike_win_t win[BLOCK_STRIKES];

  for (genvar j = 0; j < BLOCK_STRIKES; j++) begin : g_win_ram
    qlb_ram_1r1w #(
        .WIDTH($bits(strike_win_t)),
        .DEPTH(2 * NUM_BLOCKS)
    ) u_win_ram (
        .i_clk    (i_clk),
        .i_rd_en  (issue),
        .i_rd_addr({i_bank[sel_book_r], pick_block}),
        .o_rd_data(win[j]),
        .i_wr_en  (i_win_wr_valid && (i_win_wr_strike[BSTRIKE_W-1:0] == BSTRIKE_W'(j))),
        .i_wr_addr({i_win_wr_bank, i_win_wr_strike[STRIKE_W-1:BSTRIKE_W]}),
        .i_wr_data(i_win_wr)
    );
  end

  // DIRTY RULE
  bmask_t dirty;

  always_comb begin
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      strike_t s;
      logic    in_window;
      s = {rd_block_r, BSTRIKE_W'(j)};
      in_window = (rd_ln_s_r >= win[j].lo) && (rd_ln_s_r <= win[j].hi);
      dirty[j] = i_valid[s] && (rd_force_r || in_window || (i_rail[s] == RAIL_NONE)
          || ((i_rail[s] == RAIL_LOW) && (rd_ln_s_r > win[j].hi))
          || ((i_rail[s] == RAIL_HIGH) && (rd_ln_s_r < win[j].lo)));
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

  a_issue_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> i_owner_valid[pick_block] && (i_owner[pick_block] == sel_book_r));

  a_no_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && i_win_wr_valid));
`endif

endmodule
