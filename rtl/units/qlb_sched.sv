// Strike refresh scheduler: dirty marking, block scan and lane dispatch.
module qlb_sched
  import qlb_pkg::*;
  import qlb_sched_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  mid_token_t                   i_token,
    // HOST COMMANDS AND WRITES
    input  logic                         i_scmd_valid,
    input  scmd_t                        i_scmd,
    output logic                         o_scmd_accept,   // same cycle as i_scmd_valid
    output logic         [NUM_FEEDS-1:0] o_scmd_empty,
    output cmd_done_t                    o_scmd_done,
    output cnt_evt_t                     o_cnt,
    input  prm_wr_t                      i_prm_wr,        // held until o_prm_wr_done
    output logic                         o_prm_wr_done,
    output logic                         o_prm_wr_ok,
    input  strike_t                      i_state_strike,
    output logic         [         31:0] o_state,         // PRM_STATE fields
    output gen_t         [NUM_BOOKS-1:0] o_gen,
    output book_vec_t                    o_active_bank,
    // LANES
    output prm_wr_t                      o_prm_wr,        // accepted parameter writes
    output strike_evt_t                  o_strike_evt,
    output dispatch_t                    o_dispatch,
    input  logic         [          1:0] i_dlt_credit,
    input  lane_result_t [NUM_LANES-1:0] i_result
);

  // BOOK STATE
  ln_t         [  NUM_BOOKS-1:0] ln_s_r;
  ln_t         [  NUM_BOOKS-1:0] ln_s_nxt;
  seq_t        [  NUM_BOOKS-1:0] stamp_r;
  seq_t        [  NUM_BOOKS-1:0] stamp_nxt;
  book_vec_t                     has_mid_r;
  book_vec_t                     has_mid_nxt;
  book_vec_t                     stale_r;
  book_vec_t                     stale_nxt;
  book_vec_t                     bank_r;
  book_vec_t                     bank_nxt;
  gen_t        [  NUM_BOOKS-1:0] gen_r;
  gen_t        [  NUM_BOOKS-1:0] gen_nxt;
  book_vec_t                     ready;
  book_vec_t                     restart;
  book_vec_t                     force_books;
  book_vec_t                     ln_load;
  book_vec_t                     bank_flip;
  logic                          claim_valid;

  // BLOCK OWNERS
  logic        [ NUM_BLOCKS-1:0] owner_valid_r;
  logic        [ NUM_BLOCKS-1:0] owner_valid_nxt;
  book_t       [ NUM_BLOCKS-1:0] owner_r;
  book_t       [ NUM_BLOCKS-1:0] owner_nxt;

  // COMMANDS
  logic                          apply_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Sequence, feed and immediate flag of a command are used up by the FIFO pick
  scmd_t                         apply;
  // verilator lint_on UNUSEDSIGNAL
  block_t                        apply_block;
  cmd_status_e                   apply_status;
  // verilator lint_off UNUSEDSIGNAL
  // The bests-only mark is used up by the command pick
  mid_token_t                    token_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                          op_valid;
  strike_op_t                    op;
  cmd_done_t                     done_r;
  cnt_evt_t                      cnt_r;

  // STRIKE STATE
  blk_state_t  [ NUM_BLOCKS-1:0] block_state;
  logic        [NUM_STRIKES-1:0] strike_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Flat rail view for the unit testbench and the dispatch-bound proof
  rail_e       [NUM_STRIKES-1:0] strike_rail;
  // verilator lint_on UNUSEDSIGNAL
  logic        [ NUM_BLOCKS-1:0] any_none;
  logic        [ NUM_BLOCKS-1:0] any_low;
  logic        [ NUM_BLOCKS-1:0] any_high;
  logic        [ NUM_BLOCKS-1:0] set_low;
  logic        [ NUM_BLOCKS-1:0] set_high;
  logic                          add_valid;
  block_t                        add_block;

  // SCAN AND DISPATCH
  logic                          blk_push;
  blk_entry_t                    blk_entry;
  book_vec_t                     slot_books;
  book_vec_t                     slot_pairs;
  logic                          rearm_valid;
  block_t                        rearm_block;
  logic                          rearm_force;
  dispatch_t                     dispatch_nxt;
  logic                          win_wr;

  mid_token_t                    cmd_token;  // a bests update applies no command

  assign cmd_token = i_token.bests_only ? '0 : i_token;

  qlb_sched_cmd u_cmd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_scmd_valid (i_scmd_valid),
      .i_scmd       (i_scmd),
      .o_scmd_accept(o_scmd_accept),
      .o_empty      (o_scmd_empty),
      .i_token      (cmd_token),
      .o_apply_valid(apply_valid),
      .o_apply      (apply)
  );

  // TOKEN STAGE
  // The token waits one cycle for the due compare of its command, so that the
  // token and its command are applied in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r.valid <= 1'b0;
    end else begin
      token_r.valid <= i_token.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_token.valid) begin
      token_r.feed        <= i_token.feed;
      token_r.seq         <= i_token.seq;
      token_r.seq_ok      <= i_token.seq_ok;
      token_r.book_valid  <= i_token.book_valid;
      token_r.book        <= i_token.book;
      token_r.has_mid     <= i_token.has_mid;
      token_r.mid_changed <= i_token.mid_changed;
      token_r.ln_s        <= i_token.ln_s;
      token_r.clr_valid   <= i_token.clr_valid;
      token_r.clr_book    <= i_token.clr_book;
      token_r.stale       <= i_token.stale;
    end
  end

  // Books that the token leaves stale or without a mid, registered with it, so
  // that dispatch holds them in the cycle the token is applied
  book_vec_t token_hold_nxt;
  book_vec_t token_hold_r;

  always_comb begin
    token_hold_nxt = i_token.stale;
    if (i_token.clr_valid) begin
      token_hold_nxt[i_token.clr_book] = 1'b1;
    end
    if (i_token.book_valid && i_token.seq_ok) begin
      token_hold_nxt[i_token.book] = i_token.stale[i_token.book] || !i_token.has_mid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_hold_r <= '0;
    end else begin
      token_hold_r <= i_token.valid ? token_hold_nxt : '0;
    end
  end

  // TOKEN AND COMMAND
  // A stale clear, a new ln S and the command of one token all take the token's
  // sequence as stamp, so they are served as one refresh. A command stamps its
  // book even when the mid did not move.
  always_comb begin
    ln_s_nxt        = ln_s_r;
    stamp_nxt       = stamp_r;
    has_mid_nxt     = has_mid_r;
    stale_nxt       = stale_r;
    bank_nxt        = bank_r;
    gen_nxt         = gen_r;
    owner_valid_nxt = owner_valid_r;
    owner_nxt       = owner_r;
    restart         = '0;
    force_books     = '0;
    ln_load         = '0;
    bank_flip       = '0;
    claim_valid     = 1'b0;
    op_valid        = 1'b0;
    op              = '0;
    apply_status    = CMD_ST_OK;
    apply_block     = apply.strike[STRIKE_W-1:BSTRIKE_W];

    if (token_r.valid) begin
      stale_nxt = token_r.stale;
      for (int u = 0; u < NUM_BOOKS; u++) begin
        if (stale_r[u] && !token_r.stale[u]) begin
          restart[u]     = 1'b1;
          force_books[u] = 1'b1;
          stamp_nxt[u]   = token_r.seq;
        end
      end
      if (token_r.clr_valid) begin
        has_mid_nxt[token_r.clr_book] = 1'b0;
      end
      // A mid that returns after a loss restarts the refresh even at an old value.
      // A dropped event gives no stamp.
      if (token_r.book_valid && token_r.seq_ok) begin
        if (token_r.has_mid && (token_r.mid_changed || !has_mid_nxt[token_r.book])) begin
          ln_s_nxt[token_r.book]  = token_r.ln_s;
          ln_load[token_r.book]   = 1'b1;
          stamp_nxt[token_r.book] = token_r.seq;
          restart[token_r.book]   = 1'b1;
        end
        has_mid_nxt[token_r.book] = token_r.has_mid;
      end
    end

    if (apply_valid) begin
      case (apply.kind)
        SCMD_BANK_SWAP: begin
          bank_nxt[apply.book]    = !bank_r[apply.book];
          bank_flip[apply.book]   = 1'b1;
          gen_nxt[apply.book]     = gen_r[apply.book] + 1'b1;
          restart[apply.book]     = 1'b1;
          force_books[apply.book] = 1'b1;
          stamp_nxt[apply.book]   = token_r.seq;
        end
        SCMD_ADD_STRIKE, SCMD_ADD_BLOCK: begin
          if (owner_valid_r[apply_block] && (owner_r[apply_block] != apply.book)) begin
            apply_status = CMD_ST_OWNER;
          end else begin
            owner_valid_nxt[apply_block] = 1'b1;
            owner_nxt[apply_block] = apply.book;
            claim_valid = 1'b1;
            stamp_nxt[apply.book] = token_r.seq;
            op_valid = 1'b1;
            op.alive = 1'b1;
            op.block = apply_block;
            op.mask = (apply.kind == SCMD_ADD_BLOCK) ? apply.mask
                : bmask_t'(1) << apply.strike[BSTRIKE_W-1:0];
          end
        end
        SCMD_REMOVE_STRIKE: begin
          op_valid = 1'b1;
          op.alive = 1'b0;
          op.block = apply_block;
          op.mask  = bmask_t'(1) << apply.strike[BSTRIKE_W-1:0];
        end
        SCMD_REMOVE_BLOCK: begin
          owner_valid_nxt[apply_block] = 1'b0;
          op_valid                     = 1'b1;
          op.alive                     = 1'b0;
          op.block                     = apply_block;
          op.mask                      = '1;
        end
        default: begin
        end
      endcase
    end
  end

  assign ready = has_mid_r & ~stale_r & ~token_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ln_s_r        <= '0;
      stamp_r       <= '0;
      has_mid_r     <= '0;
      stale_r       <= '0;
      bank_r        <= '0;
      gen_r         <= '0;
      owner_valid_r <= '0;
      owner_r       <= '0;
      done_r        <= '0;
      cnt_r         <= '0;
    end else begin
      ln_s_r        <= ln_s_nxt;
      stamp_r       <= stamp_nxt;
      has_mid_r     <= has_mid_nxt;
      stale_r       <= stale_nxt;
      bank_r        <= bank_nxt;
      gen_r         <= gen_nxt;
      owner_valid_r <= owner_valid_nxt;
      owner_r       <= owner_nxt;
      done_r.valid  <= apply_valid;
      done_r.tag    <= apply.tag;
      done_r.status <= apply_status;
      cnt_r.valid   <= apply_valid && (apply_status != CMD_ST_OK);
      cnt_r.code    <= CNT_CMD_REJ;
      cnt_r.index   <= 4'(apply.book);
    end
  end

  // STRIKES
  qlb_sched_strike u_strike (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_op_valid  (op_valid),
      .i_op        (op),
      .o_add_valid (add_valid),
      .o_add_block (add_block),
      .o_strike_evt(o_strike_evt),
      .i_dispatch  (dispatch_nxt),
      .i_result    (i_result),
      .o_block     (block_state),
      .o_valid     (strike_valid),
      .o_rail      (strike_rail),
      .o_any_none  (any_none),
      .o_any_low   (any_low),
      .o_any_high  (any_high),
      .o_set_low   (set_low),
      .o_set_high  (set_high)
  );

  // HOST WRITES
  // A write waits for dispatches of the same strike and bank in the last
  // PRM_GUARD cycles, so the lanes never see it in the middle of a read. A
  // dispatch of the write's own cycle is not checked, because its lane reads
  // the parameters in the next cycle and sees no write from that cycle.
  // verilator lint_off UNUSEDSIGNAL
  // Only strikes and bank of a past dispatch matter to a write
  dispatch_t [PRM_GUARD-1:0] history_r;
  // verilator lint_on UNUSEDSIGNAL
  block_t                    prm_block;
  logic                      prm_refuse;
  logic                      prm_wait;
  logic                      prm_go;
  logic                      win_busy;
  logic                      prm_done_r;
  logic                      prm_ok_r;
  prm_wr_t                   prm_out_r;

  always_comb begin
    prm_block = i_prm_wr.strike[STRIKE_W-1:BSTRIKE_W];
    prm_refuse = strike_valid[i_prm_wr.strike] && owner_valid_r[prm_block]
        && (bank_r[owner_r[prm_block]] == i_prm_wr.bank);
    prm_wait = 1'b0;
    for (int h = 0; h < PRM_GUARD; h++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (history_r[h].lane[l].valid && (history_r[h].lane[l].strike == i_prm_wr.strike)
            && (history_r[h].bank == i_prm_wr.bank)) begin
          prm_wait = 1'b1;
        end
      end
    end
    prm_go   = i_prm_wr.valid && !prm_done_r && !prm_wait;
    win_wr   = prm_go && !prm_refuse && i_prm_wr.write_win;

    // The scan stalls for the whole time a window write is held, which keeps the
    // refusal and wait compares out of the pick path
    win_busy = i_prm_wr.valid && i_prm_wr.write_win;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r  <= '0;
      prm_done_r <= 1'b0;
      prm_ok_r   <= 1'b0;
      prm_out_r  <= '0;
    end else begin
      history_r       <= {history_r[PRM_GUARD-2:0], dispatch_nxt};
      prm_done_r      <= prm_go;
      prm_ok_r        <= prm_go && !prm_refuse;
      prm_out_r       <= i_prm_wr;
      prm_out_r.valid <= prm_go && !prm_refuse && i_prm_wr.write_prm;
    end
  end

  // SCAN
  qlb_sched_scan u_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_owner_valid  (owner_valid_r),
      .i_owner        (owner_r),
      .i_ready        (ready),
      .i_ln_s         (ln_s_r),
      .i_bank         (bank_r),
      .i_ln_load      (ln_load),
      .i_ln_new       (token_r.ln_s[LN_W-1-:UNION_W]),
      .i_bank_flip    (bank_flip),
      .i_claim_valid  (claim_valid),
      .i_claim_block  (apply_block),
      .i_claim_ln     (ln_s_nxt[apply.book][LN_W-1-:UNION_W]),
      .i_claim_bank   (bank_nxt[apply.book]),
      .i_restart      (restart),
      .i_force        (force_books),
      .i_add_valid    (add_valid),
      .i_add_block    (add_block),
      .i_rearm_valid  (rearm_valid),
      .i_rearm_block  (rearm_block),
      .i_rearm_force  (rearm_force),
      .i_block        (block_state),
      .i_any_none     (any_none),
      .i_any_low      (any_low),
      .i_any_high     (any_high),
      .i_set_low      (set_low),
      .i_set_high     (set_high),
      .i_win_busy     (win_busy),
      .i_win_wr_valid (win_wr),
      .i_win_wr_bank  (i_prm_wr.bank),
      .i_win_wr_strike(i_prm_wr.strike),
      .i_win_wr       (i_prm_wr.win),
      .i_slot_books   (slot_books),
      .i_slot_pairs   (slot_pairs),
      .o_push         (blk_push),
      .o_entry        (blk_entry)
  );

  // DISPATCH
  qlb_sched_disp u_disp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (blk_push),
      .i_entry       (blk_entry),
      .o_slot_books  (slot_books),
      .o_slot_pairs  (slot_pairs),
      .i_block       (block_state),
      .i_owner_valid (owner_valid_r),
      .i_owner       (owner_r),
      .i_ready       (ready),
      .i_ln_s        (ln_s_r),
      .i_stamp       (stamp_r),
      .i_bank        (bank_r),
      .i_gen         (gen_r),
      .i_restart     (restart),
      .i_hold_valid  (op_valid),
      .i_hold_block  (op.block),
      .o_rearm_valid (rearm_valid),
      .o_rearm_block (rearm_block),
      .o_rearm_force (rearm_force),
      .i_dlt_credit  (i_dlt_credit),
      .o_dispatch_nxt(dispatch_nxt),
      .o_dispatch    (o_dispatch)
  );

  // REGISTER VIEWS
  logic [31:0] state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else begin
      state_r      <= '0;
      state_r[0]   <= strike_valid[i_state_strike];
      state_r[1]   <= owner_valid_r[i_state_strike[STRIKE_W-1:BSTRIKE_W]];
      state_r[7:4] <= 4'(owner_r[i_state_strike[STRIKE_W-1:BSTRIKE_W]]);
      state_r[8]   <= bank_r[owner_r[i_state_strike[STRIKE_W-1:BSTRIKE_W]]];
    end
  end

  assign o_state       = state_r;
  assign o_gen         = gen_r;
  assign o_active_bank = bank_r;
  assign o_scmd_done   = done_r;
  assign o_cnt         = cnt_r;
  assign o_prm_wr_done = prm_done_r;
  assign o_prm_wr_ok   = prm_ok_r;
  assign o_prm_wr      = prm_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dispatch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch_nxt.valid |-> ready[dispatch_nxt.book])
  else $error("qlb_sched: dispatch for a stale or mid-less book");

  a_token_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (has_mid_r & ~stale_r & ~token_hold_r) == (has_mid_r & ~stale_r & has_mid_nxt & ~stale_nxt))
  else $error("qlb_sched: token hold differs from the next book state");

  a_dispatch_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dispatch_nxt.valid |-> owner_valid_r[dispatch_nxt.lane[0].valid
      ? dispatch_nxt.lane[0].strike[STRIKE_W-1:BSTRIKE_W]
      : dispatch_nxt.lane[1].strike[STRIKE_W-1:BSTRIKE_W]]);

  a_apply_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apply_valid |-> token_r.valid && token_r.seq_ok && (token_r.feed == apply.feed));

  // A dropped event acts on no book, so its token cannot clear a stale flag
  a_dropped_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_r.valid && !token_r.seq_ok
      |-> !token_r.book_valid && !token_r.clr_valid && ((stale_r & ~token_r.stale) == '0))
  else $error("qlb_sched: token of a dropped event changes a book");

  a_prm_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prm_wr_done |=> !o_prm_wr_done);

  // Checked on the next-state values, so no sample from before reset is used
  for (genvar u = 0; u < NUM_BOOKS; u++) begin : g_book_check
    a_gen_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_nxt[u] != bank_r[u]) |-> (gen_nxt[u] == gen_r[u] + 1'b1));
  end
`endif

endmodule
