// Ladder operations and slot outputs of the order table.
module qlb_ot_output
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // RESOLVED EVENT
    input  logic         i_valid,
    input  slot_meta_t   i_meta,
    input  logic         i_err,
    input  cnt_code_e    i_err_code,
    input  ot_lop_kind_e i_kind,
    input  side_e        i_side,
    input  price_t       i_old_price,
    input  qty_t         i_old_qty,
    input  price_t       i_new_price,
    input  qty_t         i_new_qty,
    input  logic         i_walked,     // the slide walk has passed the order
    // SLOT OUTPUTS
    output slot_meta_t   o_meta,
    output lop_t         o_lop,
    output cnt_evt_t     o_cnt
);

  typedef logic signed [QTY_W:0] qty_delta_t;

  logic         y_valid_r;
  slot_meta_t   y_meta_r;
  logic         y_err_r;
  cnt_code_e    y_err_code_r;
  ot_lop_kind_e y_kind_r;
  side_e        y_side_r;
  price_t       y_old_price_r;
  qty_t         y_old_qty_r;
  price_t       y_new_price_r;
  qty_t         y_new_qty_r;
  logic         y_walked_r;
  lop_t         lop0;
  lop_t         lop1;
  lop_t         lop1_r;
  qty_delta_t   old_qty_wide;
  qty_delta_t   new_qty_wide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_valid_r <= 1'b0;
    end else begin
      y_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    y_meta_r      <= i_meta;
    y_err_r       <= i_err;
    y_err_code_r  <= i_err_code;
    y_kind_r      <= i_kind;
    y_side_r      <= i_side;
    y_old_price_r <= i_old_price;
    y_old_qty_r   <= i_old_qty;
    y_new_price_r <= i_new_price;
    y_new_qty_r   <= i_new_qty;
    y_walked_r    <= i_walked;
  end

  // Ladder operations
  always_comb begin
    old_qty_wide = qty_delta_t'({1'b0, y_old_qty_r});
    new_qty_wide = qty_delta_t'({1'b0, y_new_qty_r});
    lop0         = '0;
    lop1         = '0;
    lop0.book    = y_meta_r.book;
    lop0.side    = y_side_r;
    lop1.book    = y_meta_r.book;
    lop1.side    = y_side_r;
    case (y_kind_r)
      LOP_ADD: begin
        lop0.valid       = 1'b1;
        lop0.price       = y_new_price_r;
        lop0.qty_delta   = new_qty_wide;
        lop0.count_delta = 2'sd1;
      end
      LOP_REMOVE: begin
        lop0.valid       = 1'b1;
        lop0.price       = y_old_price_r;
        lop0.qty_delta   = -old_qty_wide;
        lop0.count_delta = -2'sd1;
      end
      LOP_REDUCE: begin
        lop0.valid       = 1'b1;
        lop0.price       = y_old_price_r;
        lop0.qty_delta   = -new_qty_wide;
        lop0.count_delta = 2'sd0;
      end
      LOP_MODIFY: begin
        lop0.valid = 1'b1;
        lop0.price = y_old_price_r;
        if (y_new_price_r == y_old_price_r) begin
          lop0.qty_delta   = new_qty_wide - old_qty_wide;
          lop0.count_delta = 2'sd0;
        end else begin
          lop0.qty_delta   = -old_qty_wide;
          lop0.count_delta = -2'sd1;
          lop1.valid       = 1'b1;
          lop1.price       = y_new_price_r;
          lop1.qty_delta   = new_qty_wide;
          lop1.count_delta = 2'sd1;
        end
      end
      default: begin
      end
    endcase
    lop0.walked = lop0.valid && y_walked_r;
    lop1.walked = lop1.valid && y_walked_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_meta <= '0;
      o_lop  <= '0;
      o_cnt  <= '0;
      lop1_r <= '0;
    end else if (y_valid_r) begin
      o_meta <= y_meta_r;
      o_lop  <= lop0;
      lop1_r <= lop1;
      o_cnt  <= '{valid: y_err_r, code: y_err_code_r, index: 4'(y_meta_r.book)};
    end else begin
      o_meta <= '0;
      o_lop  <= lop1_r;
      lop1_r <= '0;
      o_cnt  <= '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("qlb_ot_output: events in consecutive cycles");
  a_lop_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lop.valid |-> o_meta.valid || $past(
      o_meta.valid
  ))
  else $error("qlb_ot_output: ladder operation outside its slot");
  a_count_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cnt.valid |-> o_meta.valid)
  else $error("qlb_ot_output: count outside cycle A of a slot");
`endif

endmodule
