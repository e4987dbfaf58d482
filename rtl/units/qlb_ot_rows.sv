// Row pipeline of the order table, with its RAM halves, CAM and output stage.
module qlb_ot_rows
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  slot_t                       i_slot,
    output logic                        o_init_done,
    // Cycle A of a slot carries o_meta, o_cnt and the first operation, cycle B the second
    output slot_meta_t                  o_meta,
    output lop_t                        o_lop,
    output cnt_evt_t                    o_cnt,
    // SLIDE WALK
    output epoch_t     [ NUM_BOOKS-1:0] o_epoch,
    output book_vec_t                   o_epoch_adv,  // books whose epoch advances this cycle
    output logic                        o_walk,       // the RAM port is free for a walk step
    input  logic                        i_scan,
    input  set_idx_t                    i_scan_idx,
    output ot_row_t    [NUM_HALVES-1:0] o_walk_row,   // newest rows at the resolve stage
    output ot_cam_t                     o_cam,
    input  logic                        i_building,
    input  book_t                       i_walk_book,  // book of the build
    input  set_idx_t                    i_set_start,
    input  set_cnt_t                    i_set_done,
    input  cam_vec_t                    i_cam_walked
);

  localparam int ROW_W = $bits(ot_row_t);
  localparam int FREE_W = $clog2(NUM_WAYS + 1);

  typedef logic [FREE_W-1:0] free_cnt_t;

  // Every cycle after the sweep issues one operation, the slot's event or a
  // walk step. A walk step reads the retire index, or the scan index while a
  // slide is built. An operation reads at cycle r, compares at r+1, resolves at
  // r+2 and writes at r+3. The compare forwards the rows of operations r-2
  // and r-3, and the resolve takes the row of operation r-1, so every
  // operation works on the newest row. Events are never consecutive, so the
  // operation just before an event is a walk step, which only empties entries
  // that an event already treats as free.

  // ---------------------------------------------------------------------------
  // ISSUE STAGE
  // ---------------------------------------------------------------------------
  logic init_done_r;
  set_idx_t sweep_idx_r;
  set_idx_t walk_idx_r;
  logic op_event;
  logic op_walk;
  logic op_valid;
  set_idx_t rd_idx[NUM_HALVES];
  logic [ROW_W-1:0] rd_data[NUM_HALVES];
  logic [NUM_HALVES-1:0] fwd_new_nxt;
  logic [NUM_HALVES-1:0] fwd_old_nxt;

  // Compare stage registers
  logic c_valid_r;
  logic c_event_r;
  slot_t c_slot_r;
  set_idx_t c_idx_r[NUM_HALVES];
  logic [NUM_HALVES-1:0] c_fwd_new_r;  // row of the operation now resolving
  logic [NUM_HALVES-1:0] c_fwd_old_r;  // row being written
  set_idx_t c_offset[NUM_HALVES];  // index from the start of the build's pass

  // Resolve stage registers
  logic x_valid_r;
  logic x_event_r;
  // verilator lint_off UNUSEDSIGNAL
  slot_t x_slot_r;  // its valid bit is x_event_r
  // verilator lint_on UNUSEDSIGNAL
  set_idx_t x_idx_r[NUM_HALVES];
  ot_row_t x_row_r[NUM_HALVES];
  logic [NUM_HALVES-1:0] x_patch_r;
  way_vec_t x_match_r[NUM_HALVES];
  way_vec_t x_live_r[NUM_HALVES];
  way_vec_t x_adv_eq_r[NUM_HALVES];
  ot_qty_cmp_t x_qty_r[NUM_HALVES][NUM_WAYS];
  set_idx_t x_offset_r[NUM_HALVES];
  logic x_qty_zero_r;
  epoch_t x_epoch_r;

  // Write stage registers
  logic wr_valid_r;
  set_idx_t wr_idx_r[NUM_HALVES];
  ot_row_t wr_row_r[NUM_HALVES];
  logic [NUM_HALVES-1:0] wr_en_r;
  way_vec_t wr_mask_r[NUM_HALVES];
  ot_row_t old_row_r[NUM_HALVES];

  // Per-book epochs
  epoch_t epoch_r[NUM_BOOKS];

  assign op_event = i_slot.valid;
  assign op_walk  = init_done_r && !i_slot.valid;
  assign op_valid = op_event || op_walk;

  always_comb begin
    rd_idx[0] = i_scan ? i_scan_idx : walk_idx_r;
    rd_idx[1] = i_scan ? i_scan_idx : walk_idx_r;
    if (op_event) begin
      rd_idx[0] = hash_fold0(i_slot.order_id) [SET_W-1:0];
      rd_idx[1] = hash_fold1(i_slot.order_id) [SET_W-1:0];
    end
    for (int h = 0; h < NUM_HALVES; h++) begin
      fwd_new_nxt[h] = x_valid_r && (x_idx_r[h] == rd_idx[h]);
      fwd_old_nxt[h] = wr_valid_r && (wr_idx_r[h] == rd_idx[h]);
    end
  end

  // Reset sweep, then walk. Each walk cycle steps either the retire index or
  // the scan index, so a set is visited within 2 * HALF_SETS walk cycles
  // (16,384 slots at full load) however long the add queue stalls the scan.
  // One clear a slot advances an epoch 16,384 times in that span, half of what
  // brings it round, and a_epoch_retired checks the margin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_idx_r <= '0;
      walk_idx_r  <= '0;
    end else begin
      if (!init_done_r) begin
        sweep_idx_r <= sweep_idx_r + 1'b1;
        if (sweep_idx_r == set_idx_t'(HALF_SETS - 1)) begin
          init_done_r <= 1'b1;
        end
      end
      if (op_walk && !i_scan) begin
        walk_idx_r <= walk_idx_r + 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;
  assign o_walk = op_walk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_event_r <= 1'b0;
    end else begin
      c_valid_r <= op_valid;
      c_event_r <= op_event;
    end
  end

  always_ff @(posedge i_clk) begin
    c_slot_r    <= i_slot;
    c_idx_r     <= rd_idx;
    c_fwd_new_r <= fwd_new_nxt;
    c_fwd_old_r <= fwd_old_nxt;
  end

  // ---------------------------------------------------------------------------
  // RAM HALVES
  // ---------------------------------------------------------------------------
  logic     [NUM_HALVES-1:0] ram_wr_en;
  set_idx_t                  ram_wr_idx [NUM_HALVES];
  logic     [     ROW_W-1:0] ram_wr_data[NUM_HALVES];

  for (genvar h = 0; h < NUM_HALVES; h++) begin : g_half
    always_comb begin
      if (!init_done_r) begin
        ram_wr_en[h]   = 1'b1;
        ram_wr_idx[h]  = sweep_idx_r;
        ram_wr_data[h] = '0;
      end else begin
        ram_wr_en[h]   = wr_valid_r && wr_en_r[h];
        ram_wr_idx[h]  = wr_idx_r[h];
        ram_wr_data[h] = wr_row_r[h];
      end
    end

    qlb_ram_1r1w #(
        .WIDTH(ROW_W),
        .DEPTH(HALF_SETS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (op_valid),
        .i_rd_addr(rd_idx[h]),
        .o_rd_data(rd_data[h]),
        .i_wr_en  (ram_wr_en[h]),
        .i_wr_addr(ram_wr_idx[h]),
        .i_wr_data(ram_wr_data[h])
    );
  end

  // ---------------------------------------------------------------------------
  // COMPARE STAGE
  // ---------------------------------------------------------------------------
  ot_row_t                      c_row   [NUM_HALVES];
  way_vec_t                     c_match [NUM_HALVES];
  way_vec_t                     c_live  [NUM_HALVES];
  way_vec_t                     c_adv_eq[NUM_HALVES];
  ot_qty_cmp_t                  c_qty   [NUM_HALVES] [NUM_WAYS];
  logic        [NUM_HALVES-1:0] c_patch;

  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      if (c_fwd_new_r[h]) begin
        c_row[h] = wr_row_r[h];
      end else if (c_fwd_old_r[h]) begin
        c_row[h] = old_row_r[h];
      end else begin
        c_row[h] = ot_row_t'(rd_data[h]);
      end
      c_patch[h] = x_valid_r && (x_idx_r[h] == c_idx_r[h]);
      for (int w = 0; w < NUM_WAYS; w++) begin
        c_match[h][w] = c_row[h][w].valid && (c_row[h][w].id == c_slot_r.order_id)
                        && (c_row[h][w].book == c_slot_r.book);
        c_live[h][w] = c_row[h][w].valid && (c_row[h][w].epoch == epoch_r[c_row[h][w].book]);
        c_adv_eq[h][w] = (c_row[h][w].book == c_slot_r.bcmd.book);
        c_qty[h][w].equal = (c_row[h][w].qty == c_slot_r.qty);
        c_qty[h][w].above = (c_slot_r.qty > c_row[h][w].qty);
        c_qty[h][w].left = c_row[h][w].qty - c_slot_r.qty;
      end
      c_offset[h] = c_idx_r[h] - i_set_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
      x_event_r <= 1'b0;
    end else begin
      x_valid_r <= c_valid_r;
      x_event_r <= c_event_r;
    end
  end

  always_ff @(posedge i_clk) begin
    x_slot_r     <= c_slot_r;
    x_idx_r      <= c_idx_r;
    x_row_r      <= c_row;
    x_patch_r    <= c_patch;
    x_match_r    <= c_match;
    x_live_r     <= c_live;
    x_adv_eq_r   <= c_adv_eq;
    x_qty_r      <= c_qty;
    x_qty_zero_r <= (c_slot_r.qty == '0);
    x_offset_r   <= c_offset;
    x_epoch_r    <= epoch_r[c_slot_r.book];
  end

  // ---------------------------------------------------------------------------
  // RESOLVE STAGE
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  ot_cam_entry_t cam_hit_entry;  // key and valid of a hit are known already
  // verilator lint_on UNUSEDSIGNAL

  logic x_walk;
  logic bcmd_adv;
  logic acts;
  logic place_half;
  way_vec_t place_free;
  way_vec_t place_way;
  logic set_free;
  logic table_hit;
  logic found;
  ot_entry_t hit_entry;
  ot_qty_cmp_t hit_qty;
  side_e old_side;
  price_t old_price;
  qty_t old_qty;
  logic old_above;
  logic old_equal;
  logic cam_hit;
  ot_qty_cmp_t cam_hit_qty;
  logic cam_free;
  logic do_place;
  logic do_remove;
  logic do_update;
  logic do_reduce;
  logic do_clear;
  logic err_valid;
  cnt_code_e err_code;
  ot_lop_kind_e lop_kind;
  epoch_t add_epoch;
  ot_entry_t add_entry;
  ot_cam_entry_t add_cam_entry;
  logic cam_walked;
  logic [NUM_HALVES-1:0] set_walked;
  logic walk_own;
  logic loc_walked;
  logic walked;

  way_vec_t live[NUM_HALVES];
  way_vec_t hit[NUM_HALVES];
  free_cnt_t free_cnt[NUM_HALVES];
  way_vec_t place_sel[NUM_HALVES];
  ot_row_t base_row[NUM_HALVES];
  ot_row_t new_row[NUM_HALVES];
  way_vec_t new_mask[NUM_HALVES];

  assign x_walk = x_valid_r && !x_event_r;
  assign bcmd_adv = x_event_r && x_slot_r.bcmd.valid && x_slot_r.bcmd.ok
                    && ((x_slot_r.bcmd.kind == BCMD_ADD_INSTR)
                        || (x_slot_r.bcmd.kind == BCMD_REMOVE_INSTR));
  assign acts = x_event_r && x_slot_r.apply;

  // Liveness after the slot's own book command
  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      live[h]     = x_live_r[h] & ~({NUM_WAYS{bcmd_adv}} & x_adv_eq_r[h]);
      hit[h]      = {NUM_WAYS{acts}} & x_match_r[h] & live[h];
      free_cnt[h] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        free_cnt[h] = free_cnt[h] + free_cnt_t'(!live[h][w]);
      end
    end
  end

  // Old entry of a hit
  always_comb begin
    hit_entry = '0;
    hit_qty   = '0;
    for (int h = 0; h < NUM_HALVES; h++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (hit[h][w]) begin
          hit_entry = hit_entry | x_row_r[h][w];
          hit_qty   = hit_qty | x_qty_r[h][w];
        end
      end
    end
    table_hit = (|hit[0]) || (|hit[1]);
    found     = table_hit || cam_hit;
    if (table_hit) begin
      old_side  = hit_entry.side;
      old_price = hit_entry.price;
      old_qty   = hit_entry.qty;
      old_above = hit_qty.above;
      old_equal = hit_qty.equal;
    end else begin
      old_side  = cam_hit_entry.side;
      old_price = cam_hit_entry.price;
      old_qty   = cam_hit_entry.qty;
      old_above = cam_hit_qty.above;
      old_equal = cam_hit_qty.equal;
    end
  end

  // Placement: the set with more free ways, half 0 on a tie, lowest free way
  always_comb begin
    place_half = (free_cnt[1] > free_cnt[0]);
    set_free   = (free_cnt[0] != '0) || (free_cnt[1] != '0);
    place_free = place_half ? ~live[1] : ~live[0];
    place_way  = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (place_free[w]) begin
        place_way    = '0;
        place_way[w] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      place_sel[h] = (do_place && set_free && (place_half == 1'(h))) ? place_way : '0;
    end
  end

  // Outcome, in the order the checks are listed for each type
  always_comb begin
    do_place  = 1'b0;
    do_remove = 1'b0;
    do_update = 1'b0;
    do_reduce = 1'b0;
    do_clear  = 1'b0;
    err_valid = 1'b0;
    err_code  = CNT_UNKNOWN;
    lop_kind  = LOP_NONE;
    if (acts) begin
      case (x_slot_r.ev_type)
        EV_ADD: begin
          if (found) begin
            err_valid = 1'b1;
            err_code  = CNT_DUP_ADD;
          end else if (x_qty_zero_r) begin
            err_valid = 1'b1;
            err_code  = CNT_QTY;
          end else if (!set_free && !cam_free) begin
            err_valid = 1'b1;
            err_code  = CNT_FULL;
          end else begin
            do_place = 1'b1;
            lop_kind = LOP_ADD;
          end
        end
        EV_MODIFY: begin
          if (!found) begin
            err_valid = 1'b1;
            err_code  = CNT_UNKNOWN;
          end else if (x_qty_zero_r) begin
            err_valid = 1'b1;
            err_code  = CNT_QTY;
          end else begin
            do_update = 1'b1;
            lop_kind  = LOP_MODIFY;
          end
        end
        EV_DELETE: begin
          if (!found) begin
            err_valid = 1'b1;
            err_code  = CNT_UNKNOWN;
          end else begin
            do_remove = 1'b1;
            lop_kind  = LOP_REMOVE;
          end
        end
        EV_EXECUTE: begin
          if (!found) begin
            err_valid = 1'b1;
            err_code  = CNT_UNKNOWN;
          end else if (x_qty_zero_r) begin
            err_valid = 1'b1;
            err_code  = CNT_QTY;
          end else if (old_above || old_equal) begin
            do_remove = 1'b1;
            lop_kind  = LOP_REMOVE;
            err_valid = old_above;
            err_code  = CNT_QTY;
          end else begin
            do_reduce = 1'b1;
            lop_kind  = LOP_REDUCE;
          end
        end
        EV_CLEAR: begin
          do_clear = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // New entry of an add
  always_comb begin
    add_epoch = x_epoch_r + epoch_t'(bcmd_adv && (x_slot_r.bcmd.book == x_slot_r.book));
    add_entry = '{
        valid: 1'b1,
        id: x_slot_r.order_id,
        book: x_slot_r.book,
        epoch: add_epoch,
        side: x_slot_r.side,
        price: x_slot_r.price,
        qty: x_slot_r.qty
    };
    add_cam_entry = '{
        valid: 1'b1,
        id: x_slot_r.order_id,
        book: x_slot_r.book,
        side: x_slot_r.side,
        price: x_slot_r.price,
        qty: x_slot_r.qty
    };
  end

  // New rows on the newest base
  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      base_row[h] = x_patch_r[h] ? wr_row_r[h] : x_row_r[h];
      new_row[h]  = base_row[h];
      new_mask[h] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (place_sel[h][w]) begin
          new_row[h][w]  = add_entry;
          new_mask[h][w] = 1'b1;
        end
        if (hit[h][w] && do_remove) begin
          new_row[h][w]  = '0;
          new_mask[h][w] = 1'b1;
        end
        if (hit[h][w] && do_update) begin
          new_row[h][w].price = x_slot_r.price;
          new_row[h][w].qty   = x_slot_r.qty;
          new_mask[h][w]      = 1'b1;
        end
        if (hit[h][w] && do_reduce) begin
          new_row[h][w].qty = x_qty_r[h][w].left;
          new_mask[h][w]    = 1'b1;
        end
        // A walk step leaves alone the ways that the event just before it wrote
        if (x_walk && x_row_r[h][w].valid && !x_live_r[h][w]
            && !(x_patch_r[h] && wr_mask_r[h][w])) begin
          new_row[h][w]  = '0;
          new_mask[h][w] = 1'b1;
        end
      end
    end
  end

  qlb_ot_cam u_cam (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmp_id      (c_slot_r.order_id),
      .i_cmp_book    (c_slot_r.book),
      .i_cmp_qty     (c_slot_r.qty),
      .i_adv_valid   (bcmd_adv),
      .i_adv_book    (x_slot_r.bcmd.book),
      .o_hit         (cam_hit),
      .o_hit_entry   (cam_hit_entry),
      .o_hit_qty     (cam_hit_qty),
      .o_free        (cam_free),
      .i_add         (do_place && !set_free),
      .i_add_entry   (add_cam_entry),
      .i_remove      (acts && cam_hit && do_remove),
      .i_update      (acts && cam_hit && (do_update || do_reduce)),
      .i_update_price(do_reduce ? cam_hit_entry.price : x_slot_r.price),
      .i_update_qty  (do_reduce ? cam_hit_qty.left : x_slot_r.qty),
      .i_clear_valid (do_clear),
      .i_clear_book  (x_slot_r.book),
      .i_walk_mask   (i_cam_walked),
      .o_walked      (cam_walked),
      .o_entries     (o_cam)
  );

  // ---------------------------------------------------------------------------
  // SLIDE WALK
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      o_epoch[b] = epoch_r[b];
      o_epoch_adv[b] = (bcmd_adv && (x_slot_r.bcmd.book == book_t'(b)))
                       || (do_clear && (x_slot_r.book == book_t'(b)));
    end
    for (int h = 0; h < NUM_HALVES; h++) begin
      o_walk_row[h] = base_row[h];
    end
  end

  // An event's order is walked when the step over its set or CAM entry
  // resolved in an earlier cycle. An order never leaves its set, and an add
  // counts where it is placed.
  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      set_walked[h] = (set_cnt_t'(x_offset_r[h]) < i_set_done);
    end
    walk_own = i_building && (x_slot_r.book == i_walk_book)
               && !(bcmd_adv && (x_slot_r.bcmd.book == i_walk_book));
    if (table_hit) begin
      loc_walked = (hit[0] != '0) ? set_walked[0] : set_walked[1];
    end else if (do_place && set_free) begin
      loc_walked = set_walked[place_half];
    end else begin
      loc_walked = cam_walked;
    end
    walked = walk_own && loc_walked;
  end

  // EPOCHS
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (!i_rst_n) begin
        epoch_r[b] <= '0;
      end else begin
        epoch_r[b] <= epoch_r[b] + epoch_t'(bcmd_adv && (x_slot_r.bcmd.book == book_t'(b)))
                      + epoch_t'(do_clear && (x_slot_r.book == book_t'(b)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE STAGE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= x_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_idx_r  <= x_idx_r;
    wr_row_r  <= new_row;
    wr_mask_r <= new_mask;
    for (int h = 0; h < NUM_HALVES; h++) begin
      wr_en_r[h] <= |new_mask[h];
    end
    old_row_r <= wr_row_r;
  end

  // ---------------------------------------------------------------------------
  // OUTPUT STAGE
  // ---------------------------------------------------------------------------
  slot_meta_t meta;
  book_vec_t  book_bit;

  always_comb begin
    book_bit = '0;
    book_bit[x_slot_r.book] = 1'b1;
    meta.valid = 1'b1;
    meta.feed = x_slot_r.feed;
    meta.seq = x_slot_r.seq;
    meta.seq_ok = x_slot_r.seq_ok;
    meta.beat = x_slot_r.apply;
    meta.book = x_slot_r.book;
    meta.clear = do_clear;
    meta.stale_set = x_slot_r.stale_set | (err_valid ? book_bit : '0);
    meta.stale_clr = do_clear ? book_bit : '0;
    meta.bcmd = x_slot_r.bcmd;
    meta.bcmd.epoch = epoch_r[x_slot_r.bcmd.book] + epoch_t'(bcmd_adv);  // after the command
  end

  qlb_ot_output u_output (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (x_event_r),
      .i_meta     (meta),
      .i_err      (err_valid),
      .i_err_code (err_code),
      .i_kind     (lop_kind),
      .i_side     ((lop_kind == LOP_ADD) ? x_slot_r.side : old_side),
      .i_old_price(old_price),
      .i_old_qty  (old_qty),
      .i_new_price(x_slot_r.price),
      .i_new_qty  (x_slot_r.qty),
      .i_walked   (walked),
      .o_meta     (o_meta),
      .o_lop      (o_lop),
      .o_cnt      (o_cnt)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int WALK_BEHIND = 2 * HALF_SETS;  // walk cycles between two visits of a set

  logic [NUM_HALVES-1:0] row_duplicate;
  logic                  c_row_unknown;

`ifndef FORMAL
  // Walk cycles and epoch advances since the last visit of each set, taken at
  // the compare stage where a walk step reads the epochs. The counts grow
  // without bound, so the proofs leave them out.
  logic walk_visit;
  logic visit_late;
  logic visit_wrapped;
  longint walk_count_r;
  longint visit_walk_r[HALF_SETS];
  longint adv_total_r[NUM_BOOKS];
  longint visit_adv_r[HALF_SETS][NUM_BOOKS];

  always_comb begin
    walk_visit    = c_valid_r && !c_event_r;
    visit_late    = (walk_count_r - visit_walk_r[c_idx_r[0]]) > longint'(WALK_BEHIND);
    visit_wrapped = 1'b0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if ((adv_total_r[b] - visit_adv_r[c_idx_r[0]][b]) >= (longint'(1) << EPOCH_W)) begin
        visit_wrapped = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_count_r <= 0;
      for (int i = 0; i < HALF_SETS; i++) begin
        visit_walk_r[i] <= 0;
        for (int b = 0; b < NUM_BOOKS; b++) begin
          visit_adv_r[i][b] <= 0;
        end
      end
      for (int b = 0; b < NUM_BOOKS; b++) begin
        adv_total_r[b] <= 0;
      end
    end else begin
      for (int b = 0; b < NUM_BOOKS; b++) begin
        adv_total_r[b] <= adv_total_r[b]
            + longint'(bcmd_adv && (x_slot_r.bcmd.book == book_t'(b)))
            + longint'(do_clear && (x_slot_r.book == book_t'(b)));
      end
      if (walk_visit) begin
        walk_count_r <= walk_count_r + 1;
        visit_walk_r[c_idx_r[0]] <= walk_count_r;
        for (int b = 0; b < NUM_BOOKS; b++) begin
          visit_adv_r[c_idx_r[0]][b] <= adv_total_r[b];
        end
      end
    end
  end

  a_walk_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_visit |-> !visit_late)
  else $error("qlb_ot_rows: walk fell more than 2 * HALF_SETS walk cycles behind");
  a_epoch_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_visit |-> !visit_wrapped)
  else $error("qlb_ot_rows: an epoch came round before the walk retired its entries");
`endif

  // Two valid entries of one key and epoch in a row were live together
  always_comb begin
    for (int h = 0; h < NUM_HALVES; h++) begin
      row_duplicate[h] = 1'b0;
      for (int i = 0; i < NUM_WAYS; i++) begin
        for (int j = i + 1; j < NUM_WAYS; j++) begin
          if (new_row[h][i].valid && new_row[h][j].valid
              && (new_row[h][i].id == new_row[h][j].id)
              && (new_row[h][i].book == new_row[h][j].book)
              && (new_row[h][i].epoch == new_row[h][j].epoch)) begin
            row_duplicate[h] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    c_row_unknown = 1'b0;
    for (int h = 0; h < NUM_HALVES; h++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if ($isunknown(c_row[h][w].valid) || $isunknown(c_row[h][w].book)) begin
          c_row_unknown = 1'b1;
        end
      end
    end
  end

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot.valid |=> !i_slot.valid)
  else $error("qlb_ot_rows: slots in consecutive cycles");
  a_slot_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot.valid |-> init_done_r)
  else $error("qlb_ot_rows: slot before the sweep finished");
  a_init_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);
  a_place_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {place_sel[1], place_sel[0], do_place && !set_free}
  ))
  else $error("qlb_ot_rows: add placed twice");
  a_place_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((place_sel[0] & live[0]) == '0) && ((place_sel[1] & live[1]) == '0))
  else $error("qlb_ot_rows: add placed on a live way");
  a_place_when_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   do_place |-> (x_slot_r.ev_type == EV_ADD) && !found)
  else $error("qlb_ot_rows: placement without an add");
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {hit[1], hit[0], cam_hit && acts}
  ))
  else $error("qlb_ot_rows: key live in two places");
  a_row_no_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r |-> (row_duplicate == '0))
  else $error("qlb_ot_rows: two live entries of one key in a set");
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (free_cnt[0] <= free_cnt_t'(NUM_WAYS))
                   && (free_cnt[1] <= free_cnt_t'(NUM_WAYS)));
  a_event_write_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_event_r |-> $onehot0(
      {new_mask[1], new_mask[0]}
  ))
  else $error("qlb_ot_rows: event wrote more than one way");
  a_forward_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> !c_row_unknown)
  else $error("qlb_ot_rows: compare saw an unwritten or colliding RAM read");
  a_forward_new_index0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c_valid_r && c_fwd_new_r[0] |-> wr_valid_r && (wr_idx_r[0] == c_idx_r[0]))
  else $error("qlb_ot_rows: half 0 forwarded the row of another set");
  a_forward_new_index1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   c_valid_r && c_fwd_new_r[1] |-> wr_valid_r && (wr_idx_r[1] == c_idx_r[1]))
  else $error("qlb_ot_rows: half 1 forwarded the row of another set");
  a_patch_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   x_valid_r && (x_patch_r != '0) |-> wr_valid_r
                   && (!x_patch_r[0] || (wr_idx_r[0] == x_idx_r[0]))
                   && (!x_patch_r[1] || (wr_idx_r[1] == x_idx_r[1])))
  else $error("qlb_ot_rows: resolve took the row of another set");
  a_walk_between_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_event_r |-> wr_valid_r)
  else $error("qlb_ot_rows: event resolved without a walk step before it");
`endif

endmodule
