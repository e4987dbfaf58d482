// Overflow CAM of the order table, in flops.
module qlb_ot_cam
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    // COMPARE STAGE
    input  order_id_t     i_cmp_id,
    input  book_t         i_cmp_book,
    input  qty_t          i_cmp_qty,
    // RESOLVE STAGE, the cycle after the compare
    input  logic          i_adv_valid,     // epoch advance applied before the event
    input  book_t         i_adv_book,
    output logic          o_hit,
    output ot_cam_entry_t o_hit_entry,
    output ot_qty_cmp_t   o_hit_qty,
    output logic          o_free,
    input  logic          i_add,
    input  ot_cam_entry_t i_add_entry,
    input  logic          i_remove,        // hit entry removed
    input  logic          i_update,        // hit entry takes a new price and quantity
    input  price_t        i_update_price,
    input  qty_t          i_update_qty,
    input  logic          i_clear_valid,   // epoch advance applied after the event
    input  book_t         i_clear_book,
    // SLIDE WALK
    input  cam_vec_t      i_walk_mask,     // entries the walk has passed
    output logic          o_walked,        // the hit or added entry is passed
    output ot_cam_t       o_entries
);

  ot_cam_entry_t [CAM_DEPTH-1:0] cam_r;  // packed, so synthesis keeps it in flops
  ot_cam_entry_t [CAM_DEPTH-1:0] cam_nxt;
  cam_vec_t                      match_r;
  ot_qty_cmp_t   [CAM_DEPTH-1:0] qty_cmp_r;
  cam_vec_t                      live;
  cam_vec_t                      hit;
  cam_vec_t                      add_sel;
  cam_vec_t                      taken;

  // COMPARE
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CAM_DEPTH; i++) begin
      match_r[i] <= cam_r[i].valid && (cam_r[i].id == i_cmp_id) && (cam_r[i].book == i_cmp_book);
      qty_cmp_r[i].equal <= (cam_r[i].qty == i_cmp_qty);
      qty_cmp_r[i].above <= (i_cmp_qty > cam_r[i].qty);
      qty_cmp_r[i].left <= cam_r[i].qty - i_cmp_qty;
    end
  end

  // RESOLVE
  always_comb begin
    o_hit_entry = '0;
    o_hit_qty   = '0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      live[i] = cam_r[i].valid && !(i_adv_valid && (cam_r[i].book == i_adv_book));
      hit[i]  = match_r[i] && live[i];
      if (hit[i]) begin
        o_hit_entry = o_hit_entry | cam_r[i];
        o_hit_qty   = o_hit_qty | qty_cmp_r[i];
      end
    end
    o_hit  = |hit;
    o_free = !(&live);
  end

  // Lowest free entry
  always_comb begin
    taken = '0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      add_sel[i] = i_add && !live[i] && !(|taken);
      taken[i]   = !live[i];
    end
  end

  assign o_walked  = ((hit | add_sel) & i_walk_mask) != '0;
  assign o_entries = cam_r;

  // UPDATE
  always_comb begin
    for (int i = 0; i < CAM_DEPTH; i++) begin
      cam_nxt[i]       = cam_r[i];
      cam_nxt[i].valid = live[i];
      if (hit[i] && i_remove) begin
        cam_nxt[i].valid = 1'b0;
      end
      if (hit[i] && i_update) begin
        cam_nxt[i].price = i_update_price;
        cam_nxt[i].qty   = i_update_qty;
      end
      if (add_sel[i]) begin
        cam_nxt[i] = i_add_entry;
      end
      if (i_clear_valid && (cam_nxt[i].book == i_clear_book)) begin
        cam_nxt[i].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CAM_DEPTH; i++) begin
      if (!i_rst_n) begin
        cam_r[i].valid <= 1'b0;
      end else begin
        cam_r[i].valid <= cam_nxt[i].valid;
      end
      cam_r[i].id    <= cam_nxt[i].id;
      cam_r[i].book  <= cam_nxt[i].book;
      cam_r[i].side  <= cam_nxt[i].side;
      cam_r[i].price <= cam_nxt[i].price;
      cam_r[i].qty   <= cam_nxt[i].qty;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      for (int j = i + 1; j < CAM_DEPTH; j++) begin
        if (cam_r[i].valid && cam_r[j].valid && (cam_r[i].id == cam_r[j].id)
            && (cam_r[i].book == cam_r[j].book)) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit))
  else $error("qlb_ot_cam: key live in two entries");
  a_no_duplicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate)
  else $error("qlb_ot_cam: two valid entries with one key");
  a_add_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add |-> o_free && $onehot(add_sel))
  else $error("qlb_ot_cam: add without a free entry");
  a_hit_ops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_remove || i_update) |-> o_hit)
  else $error("qlb_ot_cam: remove or update without a hit");
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_add, i_remove, i_update}))
  else $error("qlb_ot_cam: two operations in one cycle");
`endif

endmodule
