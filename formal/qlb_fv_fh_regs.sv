// Feed handler 64-bit pair reads and saturating counters against the register rules.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_fh_regs
  import qlb_fh_pkg::*;
#(
    localparam int WORD_ADDR_W   = AXIL_ADDR_W - 2,
    localparam int NUM_LINE_CNT  = 8,
    localparam int NUM_BLOCK_CNT = 8,
    localparam int NUM_WIDE      = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    // AXI4-LITE
    input logic i_awvalid,
    input logic i_awready,
    input logic [AXIL_ADDR_W-1:0] i_awaddr,
    input logic i_wvalid,
    input logic i_wready,
    input logic [AXIL_DATA_W-1:0] i_wdata,
    input logic [3:0] i_wstrb,
    input logic i_bvalid,
    input logic i_bready,
    input logic i_arvalid,
    input logic i_arready,
    input logic [AXIL_ADDR_W-1:0] i_araddr,
    input logic i_rvalid,
    input logic i_rready,
    input logic [AXIL_DATA_W-1:0] i_rdata,
    // COUNT SOURCES
    input line_count_t [NUM_LINES-1:0] i_line_count,
    input logic [NUM_LINES-1:0] i_dup,
    input logic i_count_event,
    input logic i_count_skipped,
    input logic i_count_unknown,
    input logic i_count_request,
    input logic i_count_retry,
    input logic i_count_recovered,
    input logic i_lost,
    input lost_t i_lost_range,
    input logic i_flush,
    // LIVE 64-BIT VALUES
    input logic [SESSION_W-1:0] i_session,
    input seq_t i_event_base,
    input seq_t i_next,
    input seq_t i_event_seq,
    // STATE OF THE UNIT
    input logic [31:0] i_line_cnt[NUM_LINES][NUM_LINE_CNT],
    input logic [31:0] i_block_cnt[NUM_BLOCK_CNT],
    input logic [31:0] i_msgs_lost,
    input logic [31:0] i_lost_count,
    input logic i_counter_clear,
    input logic [63:0] i_lost_first,
    input logic [NUM_WIDE-1:0] i_wide_held,
    input logic [31:0] i_wide_hold[NUM_WIDE],
    input logic [WORD_ADDR_W-1:0] i_aw_addr,
    input logic [31:0] i_w_data,
    input logic [3:0] i_w_strb,
    input logic [WORD_ADDR_W-1:0] i_read_addr,
    input logic i_read_idle,  // read state R_IDLE
    input logic i_read_sel,  // read state R_SEL
    input logic i_read_data,  // read state R_DATA
    input logic i_read_out,  // read state R_OUT
    input logic [31:0] i_read_word  // word of the R_OUT stage
);

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [31:0] word_t;

  localparam int NUM_CNT = NUM_LINES * NUM_LINE_CNT + NUM_BLOCK_CNT;
  localparam word_t COUNT_MAX = 32'hFFFF_FFFF;

  // REGISTER MAP
  localparam word_addr_t ADDR_CTRL = word_addr_t'('h008 >> 2);
  localparam word_addr_t ADDR_LOST_COUNT = word_addr_t'('h058 >> 2);
  localparam word_addr_t ADDR_MSGS_LOST = word_addr_t'('h19C >> 2);
  localparam word_addr_t ADDR_LINE_BASE = word_addr_t'('h100 >> 2);
  localparam word_addr_t ADDR_LINE_END = word_addr_t'('h180 >> 2);
  localparam int COUNTER_CLEAR_BIT = 3;

  // Low-word addresses of SESSION, EVENT_BASE, NEXT_SEQ, EVENT_SEQ and LOST_FIRST
  localparam word_addr_t WIDE_LO[NUM_WIDE] = '{
      word_addr_t'('h010 >> 2),
      word_addr_t'('h020 >> 2),
      word_addr_t'('h028 >> 2),
      word_addr_t'('h030 >> 2),
      word_addr_t'('h050 >> 2)
  };
  localparam int WIDE_NEXT_SEQ = 2;

  // Block counters from EVENTS, one word each, with MSGS_LOST in the slot of
  // index 7 and RESYNCS after it
  function automatic logic block_index(word_addr_t addr, output int index);
    int offset;
    offset = int'(addr) - ('h180 >> 2);
    index  = (offset == 8) ? 7 : offset;
    return (offset >= 0) && (offset <= 8) && (offset != 7);
  endfunction

  function automatic word_t sat_add(word_t value, logic [63:0] amount);
    logic [64:0] sum;
    sum = 65'(value) + 65'(amount);
    return (sum[64:32] != '0) ? COUNT_MAX : sum[31:0];
  endfunction

  // WRITES
  // A write takes effect as its response is raised. Address and data are
  // taken from the handshakes, whatever their order.
  word_addr_t       write_addr_r;
  word_t            write_data_r;
  logic       [3:0] write_strb_r;
  logic             bvalid_last_r;
  logic             write_point;
  logic             counter_clear;

  always_ff @(posedge i_clk) begin
    if (i_awvalid && i_awready) begin
      write_addr_r <= i_awaddr[AXIL_ADDR_W-1:2];
    end
    if (i_wvalid && i_wready) begin
      write_data_r <= i_wdata;
      write_strb_r <= i_wstrb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_last_r <= 1'b0;
    end else begin
      bvalid_last_r <= i_bvalid;
    end
  end

  assign write_point = i_bvalid && !bvalid_last_r;
  assign counter_clear = write_point && (write_addr_r == ADDR_CTRL)
      && write_strb_r[0] && write_data_r[COUNTER_CLEAR_BIT];

  // COUNTER MODEL
  // Every count pulse is taken one cycle after it is raised, and a clear
  // wins over the counts of its cycle.
  logic  [NUM_CNT-1:0] hits_r;
  logic                lost_r;
  logic  [       63:0] lost_amount_r;
  logic  [       63:0] lost_first_pend_r;
  word_t [NUM_CNT-1:0] model_r;
  word_t               msgs_lost_r;
  word_t               lost_count_r;
  logic  [       63:0] lost_first_r;
  logic  [NUM_CNT-1:0] hits;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      hits[line*NUM_LINE_CNT+0] = i_line_count[line].packet;
      hits[line*NUM_LINE_CNT+1] = i_dup[line];
      hits[line*NUM_LINE_CNT+2] = i_line_count[line].frame;
      hits[line*NUM_LINE_CNT+3] = i_line_count[line].runt;
      hits[line*NUM_LINE_CNT+4] = i_line_count[line].oversize;
      hits[line*NUM_LINE_CNT+5] = i_line_count[line].session;
      hits[line*NUM_LINE_CNT+6] = i_line_count[line].malformed;
      hits[line*NUM_LINE_CNT+7] = i_line_count[line].overflow;
    end
    hits[NUM_LINES*NUM_LINE_CNT+0] = i_count_event;
    hits[NUM_LINES*NUM_LINE_CNT+1] = i_count_skipped;
    hits[NUM_LINES*NUM_LINE_CNT+2] = i_count_unknown;
    hits[NUM_LINES*NUM_LINE_CNT+3] = i_count_request;
    hits[NUM_LINES*NUM_LINE_CNT+4] = i_count_retry;
    hits[NUM_LINES*NUM_LINE_CNT+5] = i_count_recovered;
    hits[NUM_LINES*NUM_LINE_CNT+6] = i_lost;
    hits[NUM_LINES*NUM_LINE_CNT+7] = i_flush;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r <= '0;
      lost_r <= 1'b0;
    end else begin
      hits_r <= hits;
      lost_r <= i_lost;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lost) begin
      lost_amount_r     <= i_lost_range.count;
      lost_first_pend_r <= i_lost_range.first;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_CNT; k++) begin
      if (!i_rst_n || counter_clear) begin
        model_r[k] <= '0;
      end else begin
        model_r[k] <= sat_add(model_r[k], 64'(hits_r[k]));
      end
    end
    if (!i_rst_n || counter_clear) begin
      msgs_lost_r <= '0;
    end else if (lost_r) begin
      msgs_lost_r <= sat_add(msgs_lost_r, lost_amount_r);
    end
    if (!i_rst_n) begin
      lost_count_r <= '0;
      lost_first_r <= '0;
    end else if (lost_r) begin
      lost_count_r <= sat_add('0, lost_amount_r);
      lost_first_r <= lost_first_pend_r;
    end
  end

  // PAIR READ MODEL
  // A read returns the registers as they are in the cycle after its address
  // is taken. A low-word read holds its high word for the next high-word read.
  logic [NUM_WIDE-1:0][63:0] wide_live;
  word_addr_t read_addr_r;
  logic ar_taken_r;
  logic sample_r;
  logic checked;
  word_t expect_word;
  logic checked_r;
  word_t expect_r;
  logic [NUM_WIDE-1:0] held_r;
  word_t [NUM_WIDE-1:0] hold_r;
  logic [NUM_WIDE-1:0][63:0] pair_value_r;  // value at the last low-word read
  word_t [NUM_WIDE-1:0] low_data_r;  // data that read returned
  logic [NUM_WIDE-1:0] low_read;
  logic [NUM_WIDE-1:0] high_read;
  logic [NUM_WIDE-1:0] low_pending_r;  // low-word read sampled, data not yet taken
  logic [NUM_WIDE-1:0] high_read_r;
  logic [NUM_WIDE-1:0] pair_read_r;  // high read that returns a held word
  logic [NUM_WIDE-1:0] pair_moved_r;  // the live value moved in both words since the low read

  assign wide_live[0] = i_session;
  assign wide_live[1] = i_event_base;
  assign wide_live[2] = i_next;
  assign wide_live[3] = i_event_seq;
  assign wide_live[4] = lost_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_taken_r <= 1'b0;
      sample_r   <= 1'b0;
    end else begin
      if (i_arvalid && i_arready) begin
        ar_taken_r <= 1'b1;
      end else if (i_rvalid && i_rready) begin
        ar_taken_r <= 1'b0;
      end
      sample_r <= i_arvalid && i_arready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arvalid && i_arready) begin
      read_addr_r <= i_araddr[AXIL_ADDR_W-1:2];
    end
  end

  always_comb begin
    int line;
    int counter;
    int block;

    for (int w = 0; w < NUM_WIDE; w++) begin
      low_read[w]  = sample_r && (read_addr_r == WIDE_LO[w]);
      high_read[w] = sample_r && (read_addr_r == WIDE_LO[w] + 1'b1);
    end

    checked     = 1'b1;
    expect_word = '0;
    block       = 0;
    line        = int'(read_addr_r[4:3]);
    counter     = int'(read_addr_r[2:0]);
    if ((read_addr_r >= ADDR_LINE_BASE) && (read_addr_r < ADDR_LINE_END)) begin
      // The slot after the last line reads 0
      if (line < NUM_LINES) begin
        expect_word = model_r[line*NUM_LINE_CNT+counter];
      end
    end else if (block_index(read_addr_r, block)) begin
      expect_word = model_r[NUM_LINES*NUM_LINE_CNT+block];
    end else if (read_addr_r == ADDR_MSGS_LOST) begin
      expect_word = msgs_lost_r;
    end else if (read_addr_r == ADDR_LOST_COUNT) begin
      expect_word = lost_count_r;
    end else if (|low_read) begin
      for (int w = 0; w < NUM_WIDE; w++) begin
        if (low_read[w]) begin
          expect_word = wide_live[w][31:0];
        end
      end
    end else if (|high_read) begin
      for (int w = 0; w < NUM_WIDE; w++) begin
        if (high_read[w]) begin
          expect_word = held_r[w] ? hold_r[w] : wide_live[w][63:32];
        end
      end
    end else begin
      checked = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r     <= 1'b0;
      held_r        <= '0;
      low_pending_r <= '0;
      high_read_r   <= '0;
      pair_read_r   <= '0;
      pair_moved_r  <= '0;
    end else begin
      if (sample_r) begin
        low_pending_r <= low_read;
        pair_read_r   <= high_read & held_r;
      end else if (i_rvalid && i_rready) begin
        low_pending_r <= '0;
        pair_read_r   <= '0;
      end
      if (sample_r) begin
        checked_r   <= checked;
        high_read_r <= high_read;
        held_r      <= (held_r & ~high_read) | low_read;
        for (int w = 0; w < NUM_WIDE; w++) begin
          pair_moved_r[w] <= (wide_live[w][31:0] != pair_value_r[w][31:0])
              && (wide_live[w][63:32] != pair_value_r[w][63:32]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_r) begin
      expect_r <= expect_word;
    end
    for (int w = 0; w < NUM_WIDE; w++) begin
      if (low_read[w]) begin
        hold_r[w]       <= wide_live[w][63:32];
        pair_value_r[w] <= wide_live[w];
      end
      if (i_rvalid && i_rready && low_pending_r[w]) begin
        low_data_r[w] <= i_rdata;
      end
    end
  end

  // CHECKS
  logic [NUM_CNT-1:0] count_ok;
  logic               lost_ok;
  logic               read_ok;
  logic               pair_ok;
  logic               state_ok;
  logic               hold_ok;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int k = 0; k < NUM_LINE_CNT; k++) begin
        count_ok[line*NUM_LINE_CNT+k] = (i_line_cnt[line][k] == model_r[line*NUM_LINE_CNT+k]);
      end
    end
    for (int k = 0; k < NUM_BLOCK_CNT; k++) begin
      count_ok[NUM_LINES*NUM_LINE_CNT+k] = (i_block_cnt[k] == model_r[NUM_LINES*NUM_LINE_CNT+k]);
    end
    pair_ok = 1'b1;
    hold_ok = (i_wide_held == held_r) && ((low_pending_r & (low_pending_r - 1'b1)) == '0)
        && ((pair_read_r & (pair_read_r - 1'b1)) == '0)
        && (((low_pending_r | pair_read_r) == '0) || (ar_taken_r && !sample_r));
    for (int w = 0; w < NUM_WIDE; w++) begin
      if (i_rvalid && pair_read_r[w]) begin
        pair_ok = pair_ok && ({i_rdata, low_data_r[w]} == pair_value_r[w]);
      end
      if (held_r[w]) begin
        hold_ok = hold_ok && (i_wide_hold[w] == hold_r[w]) && (hold_r[w] == pair_value_r[w][63:32]);
      end
      if (low_pending_r[w]) begin
        hold_ok = hold_ok && (read_addr_r == WIDE_LO[w]) && held_r[w] && checked_r
            && (expect_r == pair_value_r[w][31:0]);
      end
      if (pair_read_r[w] && ar_taken_r) begin
        hold_ok = hold_ok && (read_addr_r == WIDE_LO[w] + 1'b1) && checked_r
            && (expect_r == pair_value_r[w][63:32]);
      end
      if ((held_r[w] || pair_read_r[w]) && !low_pending_r[w]) begin
        hold_ok = hold_ok && (low_data_r[w] == pair_value_r[w][31:0]);
      end
    end
  end

  assign lost_ok = (i_msgs_lost == msgs_lost_r) && (i_lost_count == lost_count_r)
      && (i_lost_first == lost_first_r);
  assign read_ok = !(i_rvalid && checked_r) || (i_rdata == expect_r);

  // Without these the induction starts from a held address, data word or
  // read stage that the model never saw
  logic write_state_ok;
  logic read_state_ok;

  assign write_state_ok = (i_awready || (i_aw_addr == write_addr_r))
      && (i_wready || ((i_w_data == write_data_r) && (i_w_strb == write_strb_r)))
      && (i_counter_clear == counter_clear);
  assign read_state_ok = (i_arready != ar_taken_r) && (!ar_taken_r || (i_read_addr == read_addr_r))
      && (i_read_idle == i_arready) && (i_read_data == i_rvalid)
      && (i_read_sel == sample_r) && (!i_read_out || !checked_r || (i_read_word == expect_r));
  assign state_ok = write_state_ok && read_state_ok && hold_ok;

  // ASSUMPTIONS
  // AXI4-Lite: a valid is held with its content until its ready
  logic aw_wait_r;
  logic w_wait_r;
  logic ar_wait_r;
  word_addr_t aw_wait_addr_r;
  word_t w_wait_data_r;
  logic [3:0] w_wait_strb_r;
  word_addr_t ar_wait_addr_r;
  logic env_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
      ar_wait_r <= 1'b0;
    end else begin
      aw_wait_r <= i_awvalid && !i_awready;
      w_wait_r  <= i_wvalid && !i_wready;
      ar_wait_r <= i_arvalid && !i_arready;
    end
    aw_wait_addr_r <= i_awaddr[AXIL_ADDR_W-1:2];
    w_wait_data_r  <= i_wdata;
    w_wait_strb_r  <= i_wstrb;
    ar_wait_addr_r <= i_araddr[AXIL_ADDR_W-1:2];
  end

  assign env_hold = (!aw_wait_r || (i_awvalid && (i_awaddr[AXIL_ADDR_W-1:2] == aw_wait_addr_r)))
      && (!w_wait_r || (i_wvalid && (i_wdata == w_wait_data_r) && (i_wstrb == w_wait_strb_r)))
      && (!ar_wait_r || (i_arvalid && (i_araddr[AXIL_ADDR_W-1:2] == ar_wait_addr_r)));

  m_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) env_hold);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FV_ANY_COUNT
  // Cover task without reset. The first state is free but must pass every
  // check, so a counter can start just below 0xFFFFFFFF.
  m_no_reset :
  assume property (@(posedge i_clk) i_rst_n);
  m_start :
  assume property (@(posedge i_clk)
      started_r || ((&count_ok) && lost_ok && read_ok && state_ok && !aw_wait_r && !w_wait_r
      && !ar_wait_r && !i_rvalid && !i_bvalid));
`else
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif
`endif

  // ASSERTIONS
  for (genvar k = 0; k < NUM_CNT; k++) begin : g_count
    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok[k]);
  end

  a_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_ok);
  a_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ok);
  a_pair_one_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_ok);
  a_write_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_state_ok);
  a_read_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_state_ok);
  a_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_ok);

  // COVERS
  logic pair_moved;

  assign pair_moved = i_rvalid && i_rready && pair_read_r[WIDE_NEXT_SEQ]
      && pair_moved_r[WIDE_NEXT_SEQ];

  c_pair_moved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_moved);
  c_live_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rvalid && i_rready && high_read_r[WIDE_NEXT_SEQ] && !pair_read_r[WIDE_NEXT_SEQ]);
  c_clear_meets_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      counter_clear && hits_r[NUM_LINES*NUM_LINE_CNT] && (model_r[NUM_LINES*NUM_LINE_CNT] != '0));

`ifdef FV_ANY_COUNT
  // The first state is not tied to the pulses before it, so these covers
  // start one cycle in
  logic  saturating_r = 1'b0;
  logic  held_max_r = 1'b0;
  logic  lost_saturating_r = 1'b0;
  logic  read_in_trace_r = 1'b0;
  word_t lost_sum;

  assign lost_sum = sat_add(msgs_lost_r, lost_amount_r);

  always_ff @(posedge i_clk) begin
    saturating_r <= started_r && !counter_clear && hits_r[NUM_LINE_CNT+7]
        && (model_r[NUM_LINE_CNT+7] == COUNT_MAX - 1'b1);
    held_max_r <= started_r && !counter_clear && hits_r[NUM_LINE_CNT+7]
        && (model_r[NUM_LINE_CNT+7] == COUNT_MAX);
    lost_saturating_r <= started_r && !counter_clear && lost_r && (msgs_lost_r != COUNT_MAX)
        && (lost_sum == COUNT_MAX);
    if (i_arvalid && i_arready) begin
      read_in_trace_r <= 1'b1;
    end
  end

  logic overflow_max;

  assign overflow_max = (i_line_cnt[1][7] == COUNT_MAX);

  c_count_saturates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) saturating_r && overflow_max);
  c_count_held_at_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_max_r && overflow_max);
  c_msgs_lost_saturates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      lost_saturating_r && (i_msgs_lost == COUNT_MAX));
  c_read_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_in_trace_r && i_rvalid && checked_r && (i_rdata == COUNT_MAX)
      && (read_addr_r == word_addr_t'(('h100 + 32 + 28) >> 2)));
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL
bind qlb_fh_cfg qlb_fv_fh_regs u_fv_fh_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_awvalid        (i_axil_awvalid),
    .i_awready        (o_axil_awready),
    .i_awaddr         (i_axil_awaddr),
    .i_wvalid         (i_axil_wvalid),
    .i_wready         (o_axil_wready),
    .i_wdata          (i_axil_wdata),
    .i_wstrb          (i_axil_wstrb),
    .i_bvalid         (o_axil_bvalid),
    .i_bready         (i_axil_bready),
    .i_arvalid        (i_axil_arvalid),
    .i_arready        (o_axil_arready),
    .i_araddr         (i_axil_araddr),
    .i_rvalid         (o_axil_rvalid),
    .i_rready         (i_axil_rready),
    .i_rdata          (o_axil_rdata),
    .i_line_count     (i_line_count),
    .i_dup            (i_dup),
    .i_count_event    (i_count_event),
    .i_count_skipped  (i_count_skipped),
    .i_count_unknown  (i_count_unknown),
    .i_count_request  (i_count_request),
    .i_count_retry    (i_count_retry),
    .i_count_recovered(i_count_recovered),
    .i_lost           (i_lost),
    .i_lost_range     (i_lost_range),
    .i_flush          (o_flush),
    .i_session        (o_session),
    .i_event_base     (o_event_base),
    .i_next           (i_next),
    .i_event_seq      (i_event_seq),
    .i_line_cnt       (line_count_r),
    .i_block_cnt      (block_count_r),
    .i_msgs_lost      (msgs_lost_r),
    .i_lost_count     (lost_count_r),
    .i_counter_clear  (counter_clear_r),
    .i_lost_first     (lost_first_r),
    .i_wide_held      (wide_held_r),
    .i_wide_hold      (wide_hold_r),
    .i_aw_addr        (aw_addr_r),
    .i_w_data         (w_data_r),
    .i_w_strb         (w_strb_r),
    .i_read_addr      (read_addr_r),
    .i_read_idle      (read_state_r == R_IDLE),
    .i_read_sel       (read_state_r == R_SEL),
    .i_read_data      (read_state_r == R_DATA),
    .i_read_out       (read_state_r == R_OUT),
    .i_read_word      (is_line_count_r ? line_count_sel_r : misc_word_r)
);
`endif
