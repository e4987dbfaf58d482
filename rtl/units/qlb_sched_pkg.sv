// Records that pass between the parts of the strike scheduler.
package qlb_sched_pkg;
  import qlb_pkg::*;

  // SIZES
  localparam int UNION_W = 16;  // upper bits of ln S kept in block window unions
  localparam int BOUND_W = 12;  // upper bits of ln S kept in block rail bounds
  localparam int BOOK_SLOTS = 2;  // dispatcher slots of each book
  localparam int PRM_GUARD = 4;  // dispatch cycles a parameter write waits behind
  localparam int CREDIT_W = $clog2(DLT_FIFO_DEPTH + 1);
  localparam int LANE_DEPTH = 12;  // younger dispatches a lane can hold when a result returns

  typedef logic [BLOCK_STRIKES-1:0] bmask_t;
  typedef logic signed [UNION_W-1:0] union_t;
  typedef logic signed [BOUND_W-1:0] bound_t;
  typedef logic [NUM_BLOCKS-1:0] block_vec_t;

  localparam bound_t BOUND_MAX = {1'b0, {(BOUND_W - 1) {1'b1}}};
  localparam bound_t BOUND_MIN = {1'b1, {(BOUND_W - 1) {1'b0}}};

  // Every lower bit of a block vector ORed into each position, in log depth
  function automatic block_vec_t lower_any(block_vec_t blocks);
    block_vec_t acc;
    acc = blocks << 1;
    for (int step = 1; step < NUM_BLOCKS; step *= 2) begin
      acc |= acc << step;
    end
    return acc;
  endfunction

  function automatic block_t block_index(block_vec_t onehot);
    block_t index;
    for (int i = 0; i < BLOCK_W; i++) begin
      block_vec_t with_bit;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        with_bit[b] = ((b >> i) & 1) == 1;
      end
      index[i] = |(onehot & with_bit);
    end
    return index;
  endfunction

  // Rail state of a strike, with the rail_e codes and one more for a new strike
  typedef enum logic [1:0] {
    STRIKE_NONE  = 2'd0,
    STRIKE_LOW   = 2'd1,
    STRIKE_HIGH  = 2'd2,
    STRIKE_ADDED = 2'd3   // not dispatched since its add, so its next result is forced out
  } strike_state_e;

  // Chain bits and states of the strikes of one block, read a block at a time
  typedef struct packed {
    bmask_t                            valid;
    strike_state_e [BLOCK_STRIKES-1:0] state;
  } blk_state_t;

  // Add or removal of the strikes of one block, applied in one cycle
  typedef struct packed {
    logic   alive;
    block_t block;
    bmask_t mask;
  } strike_op_t;

  // Scanned block and its dirty strikes
  typedef struct packed {
    book_t  book;
    block_t block;
    bmask_t mask;
    logic   force_all;
  } blk_entry_t;

endpackage
