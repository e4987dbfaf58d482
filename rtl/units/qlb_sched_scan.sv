// Block scan of the strike scheduler: candidates, pick, window RAMs, dirty rule and rail bounds.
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
    input  logic        [NUM_BLOCKS-1:0] i_set_low,        // a result at that rail returns
    input  logic        [NUM_BLOCKS-1:0] i_set_high,
    // HOST WINDOW WRITE
    input  logic                         i_win_busy,       // a window write is held at the port
    input  logic                         i_win_wr_valid,
    input  logic                         i_win_wr_bank,
    input  strike_t                      i_win_wr_strike,
    input  strike_win_t                  i_win_wr,
    // BLOCK SLOTS
    input  book_vec_t                    i_slot_books,     // books that hold a slot
    input  book_vec_t                    i_slot_pairs,     // books that hold two slots
    output logic                         o_push,
    output blk_entry_t                   o_entry
);

  localparam int PART = BLOCK_STRIKES / 4;  // partial bounds kept after the read stage

  function automatic bound_t min4(bound_t a, bound_t b, bound_t c, bound_t d);
    bound_t ab;
    bound_t cd;
    ab = (a < b) ? a : b;
    cd = (c < d) ? c : d;
    return (ab < cd) ? ab : cd;
  endfunction

  function automatic bound_t max4(bound_t a, bound_t b, bound_t c, bound_t d);
    bound_t ab;
    bound_t cd;
    ab = (a > b) ? a : b;
    cd = (c > d) ? c : d;
    return (ab > cd) ? ab : cd;
  endfunction

  logic      [NUM_BLOCKS-1:0] cand;
  logic      [NUM_BLOCKS-1:0] loose;
  logic                       read_go;
  block_t                     read_block;
  book_t                      read_book;
  logic                       bound_valid;
  block_t                     bound_block;
  bound_t                     bound_lo;
  bound_t                     bound_hi;
  logic                       issue;
  book_t                      pick_book;
  block_t                     pick_block;
  logic                       pick_force;
  book_vec_t                  held_pairs;
  book_vec_t                  room;
  block_t                     win_block;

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
      .i_set_low     (i_set_low),
      .i_set_high    (i_set_high),
      .i_read_valid  (read_go),
      .i_read_block  (read_block),
      .i_bound_valid (bound_valid),
      .i_bound_block (bound_block),
      .i_bound_lo    (bound_lo),
      .i_bound_hi    (bound_hi),
      .o_loose       (loose),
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

  // BOUND READS
  // A loose block is read again in a cycle that the pick leaves free, only for
  // its bounds. The choice is registered, and the block chosen last is left out
  // of the next choice so that a block is not read twice in a row.
  block_vec_t rr_loose;
  block_vec_t rr_lower;
  block_vec_t rr_first;
  block_t     rr_block_nxt;
  block_t     rr_block_r;
  logic       rr_any_r;
  logic       rr_go;
  book_t      rr_book;

  always_comb begin
    rr_loose = loose;
    if (rr_any_r) begin
      rr_loose[rr_block_r] = 1'b0;
    end
    rr_lower     = lower_any(rr_loose);
    rr_first     = rr_loose & ~rr_lower;
    rr_block_nxt = block_index(rr_first);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_any_r   <= 1'b0;
      rr_block_r <= '0;
    end else begin
      rr_any_r   <= (rr_loose != '0);
      rr_block_r <= rr_block_nxt;
    end
  end

  assign rr_book    = i_owner[rr_block_r];
  assign rr_go      = rr_any_r && !issue && !i_win_busy;
  assign read_go    = issue || rr_go;
  assign read_block = issue ? pick_block : rr_block_r;
  assign read_book  = issue ? pick_book : rr_book;

  // READ STAGE
  logic   rd_valid_r;
  book_t  rd_book_r;
  block_t rd_block_r;
  logic   rd_force_r;
  ln_t    rd_ln_s_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      rd_book_r  <= read_book;
      rd_block_r <= read_block;
    end
    if (issue) begin
      rd_force_r <= pick_force;
      rd_ln_s_r  <= i_ln_s[pick_book];
    end
  end

  // SLOT ROOM
  // A book takes at most its two slots, and the block in the read stage
  // counts as one of them
  always_comb begin
    held_pairs = i_slot_pairs;
    if (rd_valid_r) begin
      held_pairs[rd_book_r] = i_slot_books[rd_book_r];
    end
    room = ~held_pairs;
  end

  assign win_block = i_win_wr_strike[STRIKE_W-1:BSTRIKE_W];

  // WINDOW RAMS
  // One RAM per strike position reads a whole block in one cycle
  strike_win_t win[BLOCK_STRIKES];

  for (genvar j = 0; j < BLOCK_STRIKES; j++) begin : g_win_ram
    qlb_ram_1r1w #(
        .WIDTH($bits(strike_win_t)),
        .DEPTH(2 * NUM_BLOCKS)
    ) u_win_ram (
        .i_clk    (i_clk),
        .i_rd_en  (read_go),
        .i_rd_addr({i_bank[read_book], read_block}),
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

  // RAIL BOUNDS
  // The bounds of a read block take the read stage and two more. Their write
  // is dropped when the block is claimed, its owner's bank flips or one of its
  // rails may change before the write, because the windows or rails that were
  // read would then be out of date. A rail that returns in the cycle of the
  // read issue is already in the state that the read stage sees.
  logic                       bd_read_r;
  logic                       bd_part_valid_r;
  book_t                      bd_part_book_r;
  block_t                     bd_part_block_r;
  bound_t [         PART-1:0] bd_part_lo_r;
  bound_t [         PART-1:0] bd_part_hi_r;
  logic                       bd_out_valid_r;
  block_t                     bd_out_block_r;
  bound_t                     bd_out_lo_r;
  bound_t                     bd_out_hi_r;
  bound_t [BLOCK_STRIKES-1:0] strike_lo;
  bound_t [BLOCK_STRIKES-1:0] strike_hi;
  bound_t [         PART-1:0] part_lo;
  bound_t [         PART-1:0] part_hi;
  bound_t                     block_lo;
  bound_t                     block_hi;
  logic                       kill_issue;
  logic                       kill_read;
  logic                       kill_part;
  logic   [   NUM_BLOCKS-1:0] set_rail;

  assign set_rail = i_set_low | i_set_high;

  assign kill_issue = i_bank_flip[read_book] || (i_claim_valid && (i_claim_block == read_block));
  assign kill_read = i_bank_flip[rd_book_r] || (i_claim_valid && (i_claim_block == rd_block_r))
      || set_rail[rd_block_r];
  assign kill_part = i_bank_flip[bd_part_book_r]
      || (i_claim_valid && (i_claim_block == bd_part_block_r)) || set_rail[bd_part_block_r];

  always_comb begin
    for (int j = 0; j < BLOCK_STRIKES; j++) begin
      strike_lo[j] = BOUND_MAX;
      strike_hi[j] = BOUND_MIN;
      if (rd_state.valid[j] && (rd_state.state[j] == STRIKE_LOW)) begin
        strike_lo[j] = win[j].lo[LN_W-1-:BOUND_W];
      end
      if (rd_state.valid[j] && (rd_state.state[j] == STRIKE_HIGH)) begin
        strike_hi[j] = win[j].hi[LN_W-1-:BOUND_W];
      end
    end
    for (int p = 0; p < PART; p++) begin
      part_lo[p] = min4(strike_lo[4*p], strike_lo[4*p+1], strike_lo[4*p+2], strike_lo[4*p+3]);
      part_hi[p] = max4(strike_hi[4*p], strike_hi[4*p+1], strike_hi[4*p+2], strike_hi[4*p+3]);
    end
  end

  always_comb begin
    if (PART == 1) begin
      block_lo = bd_part_lo_r[0];
      block_hi = bd_part_hi_r[0];
    end else begin
      block_lo =
          min4(bd_part_lo_r[0], bd_part_lo_r[1%PART], bd_part_lo_r[2%PART], bd_part_lo_r[3%PART]);
      block_hi =
          max4(bd_part_hi_r[0], bd_part_hi_r[1%PART], bd_part_hi_r[2%PART], bd_part_hi_r[3%PART]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bd_read_r       <= 1'b0;
      bd_part_valid_r <= 1'b0;
      bd_out_valid_r  <= 1'b0;
    end else begin
      bd_read_r       <= read_go && !kill_issue;
      bd_part_valid_r <= bd_read_r && !kill_read;
      bd_out_valid_r  <= bd_part_valid_r && !kill_part;
    end
  end

  always_ff @(posedge i_clk) begin
    bd_part_book_r  <= rd_book_r;
    bd_part_block_r <= rd_block_r;
    bd_part_lo_r    <= part_lo;
    bd_part_hi_r    <= part_hi;
    bd_out_block_r  <= bd_part_block_r;
    bd_out_lo_r     <= block_lo;
    bd_out_hi_r     <= block_hi;
  end

  assign bound_valid = bd_out_valid_r;
  assign bound_block = bd_out_block_r;
  assign bound_lo    = bd_out_lo_r;
  assign bound_hi    = bd_out_hi_r;

  assign o_push = rd_valid_r && (dirty != '0);
  assign o_entry = '{book: rd_book_r, block: rd_block_r, mask: dirty, force_all: rd_force_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_go && i_win_wr_valid));

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && rr_go));

  // The room rule counts a book's slots up to two
  if (BOOK_SLOTS != 2) begin : g_slot_check
    $error("qlb_sched_scan: the slot room rule takes two slots a book");
  end

  // The bound trees take a block in groups of four strikes, at most four groups
  if ((BLOCK_STRIKES % 4 != 0) || (BLOCK_STRIKES > 16)) begin : g_size_check
    $error("qlb_sched_scan: bound trees need 4, 8, 12 or 16 strikes a block");
  end

  a_win_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_wr_valid |-> i_win_busy);
`endif

endmodule
