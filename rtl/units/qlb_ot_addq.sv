// Rebuild add queue of the slide walk, up to one step in and one add out a cycle.
module qlb_ot_addq
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  step_vec_t                    i_push,
    input  ot_rb_entry_t [STEP_ADDS-1:0] i_entry,
    input  epoch_t       [NUM_BOOKS-1:0] i_epoch,
    output logic         [ADD_QUEUE_W:0] o_count,
    output logic                         o_busy,   // an add is past the queue
    output rb_add_t                      o_rb_add
);

  // One bank for each add of a step, so the adds of a step always land in
  // different banks and every word has a single write source.
  localparam int BANKS = STEP_ADDS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int WORDS = ADD_QUEUE_DEPTH / BANKS;
  localparam int WORD_W = ADD_QUEUE_W - BANK_W;
  localparam int RANK_W = $clog2(STEP_ADDS + 1);

  typedef logic [ADD_QUEUE_W-1:0] ptr_t;
  typedef logic [ADD_QUEUE_W:0] count_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [WORD_W-1:0] word_t;

  ot_rb_entry_t [BANKS-1:0][WORDS-1:0] bank_r;  // packed, so synthesis keeps it in flops
  ptr_t wr_ptr_r;
  ptr_t rd_ptr_r;
  count_t count_r;
  ptr_t position[STEP_ADDS];
  rank_t push_cnt;
  step_vec_t lane_sel[BANKS];  // one-hot, the lane of each bank
  logic [BANKS-1:0] bank_we;
  word_t bank_word[BANKS];
  ot_rb_entry_t bank_data[BANKS];
  logic pop;
  logic head_valid_r;
  ot_rb_entry_t head_r;
  ot_rb_entry_t head_nxt;

  // PUSH
  always_comb begin
    push_cnt = '0;
    for (int i = 0; i < STEP_ADDS; i++) begin
      position[i] = wr_ptr_r + ptr_t'(push_cnt);
      push_cnt    = push_cnt + rank_t'(i_push[i]);
    end
  end

  // COMPACTION AND ROTATION
  // The pushed adds fill the banks in order from the write pointer's bank, so
  // bank b takes the add whose position has low bits b. Its word is the
  // pointer's word, or the next one for a bank below the pointer's bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < STEP_ADDS; i++) begin
        lane_sel[b][i] = i_push[i] && (position[i][BANK_W-1:0] == bank_t'(b));
      end
      bank_we[b]   = |lane_sel[b];
      bank_word[b] = wr_ptr_r[ADD_QUEUE_W-1:BANK_W] + word_t'(bank_t'(b) < wr_ptr_r[BANK_W-1:0]);
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_data[b] = '0;
      for (int i = 0; i < STEP_ADDS; i++) begin
        bank_data[b] = bank_data[b] | (i_entry[i] & {$bits(ot_rb_entry_t) {lane_sel[b][i]}});
      end
    end
  end

  // BANKS
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < WORDS; w++) begin
        if (bank_we[b] && (bank_word[b] == word_t'(w))) begin
          bank_r[b][w] <= bank_data[b];
        end
      end
    end
  end

  // POP
  assign pop = (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      head_valid_r <= 1'b0;
    end else begin
      wr_ptr_r     <= wr_ptr_r + ptr_t'(push_cnt);
      rd_ptr_r     <= rd_ptr_r + ptr_t'(pop);
      count_r      <= count_r + count_t'(push_cnt) - count_t'(pop);
      head_valid_r <= pop;
    end
  end

  // HEAD READ
  // Read the head as an AND-OR over the decoded read pointer, because it maps
  // to fewer cells than the mux tree of an indexed read.
  always_comb begin
    head_nxt = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < WORDS; w++) begin
        head_nxt = head_nxt |
            (bank_r[b][w] & {$bits(ot_rb_entry_t) {rd_ptr_r == {word_t'(w), bank_t'(b)}}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  // An add whose book has been cleared, removed or added since its walk step
  // is dropped here, the last point before the ladder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_add <= '0;
    end else begin
      o_rb_add.valid  <= head_valid_r && (head_r.epoch == i_epoch[head_r.book]);
      o_rb_add.book   <= head_r.book;
      o_rb_add.side   <= head_r.side;
      o_rb_add.beyond <= head_r.beyond;
      o_rb_add.price  <= head_r.price;
      o_rb_add.qty    <= head_r.qty;
    end
  end

  assign o_count = count_r;
  assign o_busy  = head_valid_r;

  // ASSERTIONS
  // The bank and word fields of a position need a power-of-two bank count
  // with at least two words a bank.
  if ((BANKS != (1 << BANK_W)) || (ADD_QUEUE_DEPTH != BANKS * WORDS) || (WORDS < 2)) begin : g_size_check
    $error("qlb_ot_addq: %0d adds a step do not split a queue of %0d", STEP_ADDS, ADD_QUEUE_DEPTH);
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (32'(count_r) + 32'(push_cnt)) <= ADD_QUEUE_DEPTH)
  else $error("qlb_ot_addq: step pushed into a full queue");
  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> !$isunknown(
      {head_r.book, head_r.epoch}
  ))
  else $error("qlb_ot_addq: head read an unwritten entry");

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    bank_t offset;  // rank of the add for this bank
    assign offset = bank_t'(b) - wr_ptr_r[BANK_W-1:0];

    a_bank_one_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_sel[b]))
    else $error("qlb_ot_addq: bank %0d written by two lanes", b);
    a_bank_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_we[b] == (rank_t'(offset) < push_cnt))
    else $error("qlb_ot_addq: bank %0d written out of order from the write pointer", b);
  end

  for (genvar i = 0; i < STEP_ADDS; i++) begin : g_lane_check
    logic [BANKS-1:0] lane_bank;
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      assign lane_bank[b] = lane_sel[b][i];

      a_lane_word :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          lane_sel[b][i] |-> (position[i] == {bank_word[b], bank_t'(b)}))
      else $error("qlb_ot_addq: lane %0d written to the wrong word of bank %0d", i, b);
    end

    a_lane_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[i] ? $onehot(
        lane_bank
    ) : (lane_bank == '0))
    else $error("qlb_ot_addq: lane %0d written to other than one bank", i);
  end
`endif

endmodule
