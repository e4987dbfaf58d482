// Rebuild RAM of one side: entering orders summed at one add a cycle.
module qlb_ladder_rebuild
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_drop,      // forget every level and the adds in flight
    input  logic                   i_adding,    // adds may come, the add port owns the read
    input  logic                   i_folding,   // fold reads may come
    input  logic                   i_add,       // dropped here if i_drop is set
    input  tick_t                  i_add_tick,
    input  qty_t                   i_add_qty,
    input  logic                   i_rd,        // fold read, only while no add is in flight
    input  tick_t                  i_rd_tick,   // and the level leaves the touched set
    output level_t                 o_rd_level,  // one cycle after i_rd, zero if never added
    output logic                   o_busy,
    output logic   [NUM_TICKS-1:0] o_touched
);

  localparam int NUM_FWD = 2;  // adds between a read and the write it must see

  typedef struct packed {
    logic  valid;
    tick_t tick;
    qty_t  qty;
  } add_t;

  // STAGES
  add_t                   r1_add_r;
  logic   [  NUM_FWD-1:0] r1_hit_r;
  logic                   r1_touched_r;
  logic                   r2_valid_r;
  tick_t                  r2_tick_r;
  level_t                 r2_level_r;
  level_t                 r3_level_r;
  logic   [NUM_TICKS-1:0] touched_r;
  level_t                 ram_rd;
  logic                   rd_touched_r;

  // READ AND HIT DETECT
  logic   [  NUM_FWD-1:0] hit;

  assign hit[0] = i_add && r1_add_r.valid && (r1_add_r.tick == i_add_tick);
  assign hit[1] = i_add && r2_valid_r && (r2_tick_r == i_add_tick);

  always_ff @(posedge i_clk) begin
    r1_add_r.valid <= i_add && !i_drop;
    r1_add_r.tick  <= i_add_tick;
    r1_add_r.qty   <= i_add_qty;
    r1_hit_r       <= hit;
    r1_touched_r   <= touched_r[i_add_tick];
    rd_touched_r   <= touched_r[i_rd_tick];
    if (!i_rst_n) begin
      r1_add_r.valid <= 1'b0;
    end
  end

  // SUM
  level_t old_level;
  level_t new_level;

  always_comb begin
    if (r1_hit_r[0]) begin
      old_level = r2_level_r;
    end else if (r1_hit_r[1]) begin
      old_level = r3_level_r;
    end else if (r1_touched_r) begin
      old_level = ram_rd;
    end else begin
      old_level = '0;
    end
    new_level.qty   = old_level.qty + QSUM_W'(r1_add_r.qty);
    new_level.count = old_level.count + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_add_r.valid && !i_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_tick_r  <= r1_add_r.tick;
    r2_level_r <= new_level;
    r3_level_r <= r2_level_r;
  end

  // TOUCHED BITMAP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_drop) begin
      touched_r <= '0;
    end else begin
      if (i_rd) begin
        touched_r[i_rd_tick] <= 1'b0;
      end
      if (r2_valid_r) begin
        touched_r[r2_tick_r] <= 1'b1;
      end
    end
  end

  // The read port follows the phase flags, not the add and read strobes, so
  // the address and slice registers see no decode. A read nobody asked for
  // is never used. A write in a drop cycle goes ahead, because its touched bit
  // is cleared in that cycle and the word is never read back.
  qlb_ram_1r1w #(
      .WIDTH($bits(level_t)),
      .DEPTH(NUM_TICKS)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_adding || i_folding),
      .i_rd_addr(i_adding ? i_add_tick : i_rd_tick),
      .o_rd_data(ram_rd),
      .i_wr_en  (r2_valid_r),
      .i_wr_addr(r2_tick_r),
      .i_wr_data(r2_level_r)
  );

  assign o_rd_level = rd_touched_r ? ram_rd : '0;
  assign o_busy     = r1_add_r.valid || r2_valid_r;
  assign o_touched  = touched_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> !i_add && !o_busy)
  else $error("qlb_ladder_rebuild: fold read while adds are in flight");
  a_add_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add |-> i_adding)
  else $error("qlb_ladder_rebuild: add outside the add phase");
  a_read_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> i_folding && !i_adding)
  else $error("qlb_ladder_rebuild: fold read outside the fold phase");
  a_add_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add |-> !$isunknown(
      {i_add_tick, i_add_qty}
  ));
  a_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r1_add_r.valid |-> old_level.count != '1)
  else $error("qlb_ladder_rebuild: order count overflow");
  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rd
  ) && rd_touched_r |-> !$isunknown(
      ram_rd
  ))
  else $error("qlb_ladder_rebuild: touched level read back unknown");
`endif

endmodule
