// Error counters, IRQ_STATUS and o_irq of qlb_cfg against the rules of the register map.
// Checkers read only some fields of the records they watch
/* verilator lint_off UNUSEDSIGNAL */
module qlb_fv_cfg_count
  import qlb_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    // AXI4-LITE
    input logic                         i_awvalid,
    input logic                         i_awready,
    input logic       [AXIL_ADDR_W-1:0] i_awaddr,
    input logic                         i_wvalid,
    input logic                         i_wready,
    input logic       [           31:0] i_wdata,
    input logic       [            3:0] i_wstrb,
    input logic                         i_bvalid,
    input logic                         i_bready,
    input logic                         i_arvalid,
    input logic                         i_arready,
    input logic       [AXIL_ADDR_W-1:0] i_araddr,
    input logic                         i_rvalid,
    input logic                         i_rready,
    input logic       [           31:0] i_rdata,
    input logic       [            1:0] i_rresp,
    input logic                         i_irq,
    // COUNT AND IRQ SOURCES
    input cnt_evt_t   [NUM_CNT_SRC-1:0] i_cnt,
    input logic                         i_slide_done,
    input logic                         i_slot_hold,
    input book_vec_t                    i_stale,
    input cmd_done_t                    i_bcmd_done,
    input cmd_done_t                    i_slide_cmd_done,
    input cmd_done_t                    i_scmd_done,
    // REGISTERS OF THE UNIT
    input logic       [           31:0] i_feed_count    [NUM_FEEDS*NUM_FEED_CNT],
    input logic       [           31:0] i_book_count    [NUM_BOOKS*NUM_BOOK_CNT],
    input logic       [           31:0] i_slide_count,
    input logic       [           31:0] i_guard_count,
    input logic       [           31:0] i_irq_status,
    input logic       [           31:0] i_irq_enable,
    // WRITE AND READ STATE
    input logic                         i_write_idle,
    input logic                         i_write_resp,
    input logic                         i_write_unit,     // waiting for a unit's answer
    input logic                         i_aw_held,
    input logic       [AXIL_ADDR_W-3:0] i_aw_addr,
    input logic                         i_w_held,
    input logic       [           31:0] i_w_data,
    input logic       [            3:0] i_w_strb,
    input logic                         i_read_data_state
);

  typedef logic [AXIL_ADDR_W-3:0] word_addr_t;
  typedef logic [31:0] word_t;
  typedef logic [$clog2(NUM_CNT_SRC+1)-1:0] increment_t;

  // REGISTER MAP
  localparam word_addr_t ADDR_CTRL = word_addr_t'('h00C >> 2);
  localparam word_addr_t ADDR_IRQ_STATUS = word_addr_t'('h014 >> 2);
  localparam word_addr_t ADDR_IRQ_ENABLE = word_addr_t'('h018 >> 2);
  localparam word_addr_t ADDR_SLIDE_CNT = word_addr_t'('h034 >> 2);
  localparam word_addr_t ADDR_GUARD_CNT = word_addr_t'('h038 >> 2);
  localparam word_addr_t ADDR_BCMD_PUSH = word_addr_t'('h054 >> 2);
  localparam word_addr_t ADDR_SCMD_PUSH = word_addr_t'('h070 >> 2);
  localparam word_addr_t ADDR_PRM_WRITE = word_addr_t'('h098 >> 2);
  localparam int FEED_CNT_BASE = 'h200;
  localparam int FEED_CNT_STRIDE = 16;
  localparam int BOOK_CNT_BASE = 'h400;
  localparam int BOOK_CNT_STRIDE = 32;
  localparam int MAX_BOOKS = 16;
  localparam int COUNTER_CLEAR_BIT = 8;
  localparam word_t IRQ_BITS = 32'h0000_01FF;
  localparam word_t COUNT_MAX = 32'hFFFF_FFFF;

  // Counter words in address order
  localparam cnt_code_e FEED_CODE[NUM_FEED_CNT] = '{CNT_GAP, CNT_OLD, CNT_UNSUB, CNT_BAD_TYPE};
  localparam cnt_code_e BOOK_CODE[NUM_BOOK_CNT] = '{
      CNT_UNKNOWN, CNT_DUP_ADD, CNT_FULL, CNT_QTY, CNT_CMD_REJ
  };

  // IRQ_STATUS bits
  localparam int IRQ_STALE = 0;
  localparam int IRQ_GAP = 1;
  localparam int IRQ_OLD = 2;
  localparam int IRQ_UNSUB = 3;
  localparam int IRQ_ORDER = 4;
  localparam int IRQ_CMD_REJECT = 5;
  localparam int IRQ_BCMD_DONE = 6;
  localparam int IRQ_SCMD_DONE = 7;
  localparam int IRQ_SLIDE_DONE = 8;

  // The register map gives no latencies, so these are the design's. Count
  // events reach the counters one cycle after the port, and COUNTER_CLEAR one
  // cycle after the first cycle of the CTRL response. Book-command reports
  // reach IRQ_STATUS four cycles late, to stay in slot order with slides.
  localparam int BCMD_REPORT_LAG = 4;

  function automatic word_t saturating_sum(word_t count, increment_t increment);
    if (word_t'(increment) > COUNT_MAX - count) begin
      return COUNT_MAX;
    end
    return count + word_t'(increment);
  endfunction

  function automatic increment_t events_of(cnt_evt_t [NUM_CNT_SRC-1:0] events, cnt_code_e code,
                                           int index);
    increment_t n;
    n = '0;
    for (int s = 0; s < NUM_CNT_SRC; s++) begin
      if (events[s].valid && (events[s].code == code) && (32'(events[s].index) == index)) begin
        n = n + 1'b1;
      end
    end
    return n;
  endfunction

  function automatic logic any_event(cnt_evt_t [NUM_CNT_SRC-1:0] events, cnt_code_e code);
    for (int s = 0; s < NUM_CNT_SRC; s++) begin
      if (events[s].valid && (events[s].code == code)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // HOST WRITES
  // The block takes one write at a time, so the address and data taken last
  // belong to the write whose response starts.
  logic       aw_taken_r;
  logic       w_taken_r;
  word_addr_t write_addr_r;
  word_t      write_data_r;
  logic [3:0] write_strb_r;
  logic       response_open_r;
  logic       response_start;
  word_t      write_strobes;
  word_t      write_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_taken_r      <= 1'b0;
      w_taken_r       <= 1'b0;
      response_open_r <= 1'b0;
    end else begin
      if (i_awvalid && i_awready) begin
        aw_taken_r <= 1'b1;
      end else if (i_bvalid && i_bready) begin
        aw_taken_r <= 1'b0;
      end
      if (i_wvalid && i_wready) begin
        w_taken_r <= 1'b1;
      end else if (i_bvalid && i_bready) begin
        w_taken_r <= 1'b0;
      end
      response_open_r <= i_bvalid && !i_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_awvalid && i_awready) begin
      write_addr_r <= i_awaddr[AXIL_ADDR_W-1:2];
    end
    if (i_wvalid && i_wready) begin
      write_data_r <= i_wdata;
      write_strb_r <= i_wstrb;
    end
  end

  // Write takes effect in the first cycle of its response
  assign response_start = i_bvalid && !response_open_r;
  assign write_strobes = {{8{write_strb_r[3]}}, {8{write_strb_r[2]}}, {8{write_strb_r[1]}},
                          {8{write_strb_r[0]}}};
  assign write_bits = write_data_r & write_strobes;

  logic  counter_clear;
  word_t irq_clear;
  logic  enable_write;

  assign counter_clear = response_start && (write_addr_r == ADDR_CTRL)
      && write_bits[COUNTER_CLEAR_BIT];
  assign irq_clear = (response_start && (write_addr_r == ADDR_IRQ_STATUS)) ?
      (write_bits & IRQ_BITS) : '0;
  assign enable_write = response_start && (write_addr_r == ADDR_IRQ_ENABLE);

  // COUNTER MODEL
  cnt_evt_t [NUM_CNT_SRC-1:0]                       events_r;
  logic                                             counter_clear_r;
  logic                                             slide_done_r;
  logic                                             slot_hold_r;
  increment_t [NUM_FEEDS-1:0][NUM_FEED_CNT-1:0]     feed_increment;
  increment_t [NUM_BOOKS-1:0][NUM_BOOK_CNT-1:0]     book_increment;
  word_t      [NUM_FEEDS-1:0][NUM_FEED_CNT-1:0]     feed_model_r;
  word_t      [NUM_BOOKS-1:0][NUM_BOOK_CNT-1:0]     book_model_r;
  word_t                                            slide_model_r;
  word_t                                            guard_model_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r        <= '0;
      counter_clear_r <= 1'b0;
      slide_done_r    <= 1'b0;
      slot_hold_r     <= 1'b0;
    end else begin
      events_r        <= i_cnt;
      counter_clear_r <= counter_clear;
      slide_done_r    <= i_slide_done;
      slot_hold_r     <= i_slot_hold;
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      for (int k = 0; k < NUM_FEED_CNT; k++) begin
        feed_increment[f][k] = events_of(events_r, FEED_CODE[k], f);
      end
    end
    for (int b = 0; b < NUM_BOOKS; b++) begin
      for (int k = 0; k < NUM_BOOK_CNT; k++) begin
        book_increment[b][k] = events_of(events_r, BOOK_CODE[k], b);
      end
    end
  end

  // A clear wins over the counts of its cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear_r) begin
      feed_model_r  <= '0;
      book_model_r  <= '0;
      slide_model_r <= '0;
      guard_model_r <= '0;
    end else begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        for (int k = 0; k < NUM_FEED_CNT; k++) begin
          feed_model_r[f][k] <= saturating_sum(feed_model_r[f][k], feed_increment[f][k]);
        end
      end
      for (int b = 0; b < NUM_BOOKS; b++) begin
        for (int k = 0; k < NUM_BOOK_CNT; k++) begin
          book_model_r[b][k] <= saturating_sum(book_model_r[b][k], book_increment[b][k]);
        end
      end
      slide_model_r <= saturating_sum(slide_model_r, increment_t'(slide_done_r));
      guard_model_r <= saturating_sum(guard_model_r, increment_t'(slot_hold_r));
    end
  end

  // IRQ MODEL
  // The model is the IRQ_STATUS of the current cycle, built from the state
  // of the cycle before and the clear of a write whose response starts now.
  cmd_done_t [BCMD_REPORT_LAG-1:0] bcmd_done_r;
  book_vec_t                       stale_r;
  word_t                           irq_set;
  word_t                           irq_set_r;
  word_t                           irq_status_r;
  word_t                           irq_enable_r;
  word_t                           irq_status;
  word_t                           irq_enable;
  cmd_done_t                       bcmd_report;

  assign bcmd_report = bcmd_done_r[BCMD_REPORT_LAG-1];

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_STALE]      = |(i_stale & ~stale_r);
    irq_set[IRQ_GAP]        = any_event(events_r, CNT_GAP);
    irq_set[IRQ_OLD]        = any_event(events_r, CNT_OLD);
    irq_set[IRQ_UNSUB]      = any_event(events_r, CNT_UNSUB);
    irq_set[IRQ_ORDER]      = any_event(events_r, CNT_UNKNOWN) || any_event(events_r, CNT_DUP_ADD)
        || any_event(events_r, CNT_FULL) || any_event(events_r, CNT_QTY)
        || any_event(events_r, CNT_BAD_TYPE);
    irq_set[IRQ_CMD_REJECT] = (bcmd_report.valid && (bcmd_report.status != CMD_ST_OK))
        || (i_slide_cmd_done.valid && (i_slide_cmd_done.status != CMD_ST_OK))
        || (i_scmd_done.valid && (i_scmd_done.status != CMD_ST_OK));
    irq_set[IRQ_BCMD_DONE]  = bcmd_report.valid || i_slide_cmd_done.valid;
    irq_set[IRQ_SCMD_DONE]  = i_scmd_done.valid;
    irq_set[IRQ_SLIDE_DONE] = i_slide_done;
  end

  // A source that sets a bit keeps it set against a clear of the same cycle
  assign irq_status = (irq_status_r & ~irq_clear) | irq_set_r;
  assign irq_enable = enable_write ?
      ((irq_enable_r & ~(write_strobes & IRQ_BITS)) | (write_bits & IRQ_BITS)) : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcmd_done_r  <= '0;
      stale_r      <= '0;
      irq_set_r    <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      bcmd_done_r  <= {bcmd_done_r[BCMD_REPORT_LAG-2:0], i_bcmd_done};
      stale_r      <= i_stale;
      irq_set_r    <= irq_set;
      irq_status_r <= irq_status;
      irq_enable_r <= irq_enable;
    end
  end

  // HOST READS
  // A read returns the registers as they are in the cycle after its address
  // is taken. Addresses outside the counters and the IRQ registers are not
  // checked.
  logic       ar_taken_r;
  logic       read_sample_r;
  word_addr_t read_addr_r;
  logic       read_checked;
  word_t      read_expect;
  logic       expect_checked_r;
  word_t      expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_taken_r    <= 1'b0;
      read_sample_r <= 1'b0;
    end else begin
      if (i_arvalid && i_arready) begin
        ar_taken_r <= 1'b1;
      end else if (i_rvalid && i_rready) begin
        ar_taken_r <= 1'b0;
      end
      read_sample_r <= i_arvalid && i_arready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arvalid && i_arready) begin
      read_addr_r <= i_araddr[AXIL_ADDR_W-1:2];
    end
  end

  always_comb begin
    int byte_addr;
    int book;
    int word;

    byte_addr    = 32'(read_addr_r) * 4;
    read_checked = 1'b1;
    read_expect  = '0;
    if (byte_addr >= FEED_CNT_BASE && byte_addr < FEED_CNT_BASE + NUM_FEEDS * FEED_CNT_STRIDE) begin
      read_expect = feed_model_r[(byte_addr - FEED_CNT_BASE) / FEED_CNT_STRIDE]
          [((byte_addr - FEED_CNT_BASE) % FEED_CNT_STRIDE) / 4];
    end else if (byte_addr >= BOOK_CNT_BASE
        && byte_addr < BOOK_CNT_BASE + MAX_BOOKS * BOOK_CNT_STRIDE) begin
      // Books past the build and words past CMD_REJ read as 0
      book = (byte_addr - BOOK_CNT_BASE) / BOOK_CNT_STRIDE;
      word = ((byte_addr - BOOK_CNT_BASE) % BOOK_CNT_STRIDE) / 4;
      for (int b = 0; b < NUM_BOOKS; b++) begin
        for (int k = 0; k < NUM_BOOK_CNT; k++) begin
          if (book == b && word == k) begin
            read_expect = book_model_r[b][k];
          end
        end
      end
    end else begin
      case (read_addr_r)
        ADDR_IRQ_STATUS: read_expect = irq_status;
        ADDR_IRQ_ENABLE: read_expect = irq_enable;
        ADDR_SLIDE_CNT:  read_expect = slide_model_r;
        ADDR_GUARD_CNT:  read_expect = guard_model_r;
        default:         read_checked = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_checked_r <= 1'b0;
    end else if (read_sample_r) begin
      expect_checked_r <= read_checked;
      expect_r         <= read_expect;
    end
  end

  // CHECKS
  localparam int FEED_CHECKED = 4;  // GAP of feed 1
  localparam int BOOK_CHECKED = 9;  // CMD_REJ of book 1
  localparam int FEED_MAX_CHECKED = 15;  // BAD_TYPE of feed 3

  logic [NUM_FEEDS*NUM_FEED_CNT-1:0] feed_ok;
  logic [NUM_BOOKS*NUM_BOOK_CNT-1:0] book_ok;
  logic                              counts_ok;
  logic                              irq_ok;
  logic                              read_ok;
  logic                              handshakes_ok;
  logic                              write_state_ok;

  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      for (int k = 0; k < NUM_FEED_CNT; k++) begin
        feed_ok[f*NUM_FEED_CNT+k] = i_feed_count[f*NUM_FEED_CNT+k] == feed_model_r[f][k];
      end
    end
    for (int b = 0; b < NUM_BOOKS; b++) begin
      for (int k = 0; k < NUM_BOOK_CNT; k++) begin
        book_ok[b*NUM_BOOK_CNT+k] = i_book_count[b*NUM_BOOK_CNT+k] == book_model_r[b][k];
      end
    end
  end

  assign counts_ok = (&feed_ok) && (&book_ok) && (i_slide_count == slide_model_r)
      && (i_guard_count == guard_model_r);
  assign irq_ok = (i_irq_status == irq_status) && (i_irq_enable == irq_enable)
      && (i_irq == |(irq_status & irq_enable));
  assign read_ok = (!(i_rvalid && expect_checked_r) || (i_rdata == expect_r))
      && (!i_rvalid || (i_rresp == 2'b00));
  assign handshakes_ok = !(aw_taken_r && i_awready) && !(w_taken_r && i_wready)
      && (!i_bvalid || (aw_taken_r && w_taken_r)) && !(ar_taken_r && i_arready)
      && (!i_rvalid || ar_taken_r);

  // Without these the induction starts from a held address or data word that
  // the model never saw, or from a unit wait that ends in an IRQ_STATUS clear.
  assign write_state_ok = (i_aw_held == aw_taken_r)
      && (!i_aw_held || (i_aw_addr == write_addr_r)) && (i_w_held == w_taken_r)
      && (!i_w_held || ((i_w_data == write_data_r) && (i_w_strb == write_strb_r)))
      && (i_write_idle || (i_aw_held && i_w_held)) && (i_bvalid == i_write_resp)
      && (!i_write_unit || (write_addr_r inside {ADDR_BCMD_PUSH, ADDR_SCMD_PUSH, ADDR_PRM_WRITE}))
      && (i_rvalid == i_read_data_state);

  // ASSERTIONS
  // Left unguarded because Yosys reads with SYNTHESIS defined, and a checker
  // is never synthesized.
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
      started_r || (counts_ok && irq_ok && read_ok && handshakes_ok && write_state_ok));
`else
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif
`endif

  for (genvar i = 0; i < NUM_FEEDS * NUM_FEED_CNT; i++) begin : g_feed
    a_feed_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_ok[i]);
  end

  for (genvar i = 0; i < NUM_BOOKS * NUM_BOOK_CNT; i++) begin : g_book
    a_book_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) book_ok[i]);
  end

  a_slide_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slide_count == slide_model_r);
  a_guard_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_guard_count == guard_model_r);

  // Interrupts
  a_irq_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_status == irq_status);
  a_irq_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_enable == irq_enable);
  a_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq == |(irq_status & irq_enable));

  // Host port
  a_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ok);
  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handshakes_ok);
  a_write_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_state_ok);

  // COVERS
  logic feed_clear_meets_count;
  logic book_clear_meets_count;
  logic feed_clear_met_r = 1'b0;
  logic book_clear_met_r = 1'b0;

  assign feed_clear_meets_count = counter_clear_r && (feed_increment[1][0] != '0)
      && (feed_model_r[1][0] != '0);
  assign book_clear_meets_count = counter_clear_r && (book_increment[1][4] != '0)
      && (book_model_r[1][4] != '0);

  always_ff @(posedge i_clk) begin
    feed_clear_met_r <= i_rst_n && feed_clear_meets_count;
    book_clear_met_r <= i_rst_n && book_clear_meets_count;
  end

  c_feed_clear_meets_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      feed_clear_met_r && (i_feed_count[FEED_CHECKED] == '0));
  c_book_clear_meets_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      book_clear_met_r && (i_book_count[BOOK_CHECKED] == '0));
  c_read_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rvalid && expect_checked_r && (i_rdata == 32'd2) && (read_addr_r == word_addr_t'(
      (BOOK_CNT_BASE + BOOK_CNT_STRIDE + 4 * 4) >> 2)));
  c_irq_clear_meets_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_clear[IRQ_GAP] && irq_set_r[IRQ_GAP] && irq_status_r[IRQ_GAP]);
  c_irq_cleared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      irq_clear[IRQ_SLIDE_DONE] && irq_status_r[IRQ_SLIDE_DONE] && !irq_set_r[IRQ_SLIDE_DONE]);
  c_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq && (irq_enable_r != '0));

`ifdef FV_ANY_COUNT
  // The events and the read address of the first state are not tied to the
  // model, so these covers start one cycle in
  logic saturating_r = 1'b0;
  logic held_r = 1'b0;
  logic read_in_trace_r = 1'b0;

  always_ff @(posedge i_clk) begin
    saturating_r <= started_r && !counter_clear_r && (feed_model_r[3][3] != COUNT_MAX)
        && (feed_model_r[3][3] > COUNT_MAX - word_t'(feed_increment[3][3]));
    held_r <= started_r && !counter_clear_r && (feed_model_r[3][3] == COUNT_MAX)
        && (feed_increment[3][3] != '0);
    if (i_arvalid && i_arready) begin
      read_in_trace_r <= 1'b1;
    end
  end

  c_feed_saturates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      saturating_r && (i_feed_count[FEED_MAX_CHECKED] == COUNT_MAX));
  c_feed_held_at_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r && (i_feed_count[FEED_MAX_CHECKED] == COUNT_MAX));
  c_read_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      read_in_trace_r && i_rvalid && expect_checked_r && (i_rdata == COUNT_MAX)
      && (read_addr_r == word_addr_t'((FEED_CNT_BASE + 3 * FEED_CNT_STRIDE + 3 * 4) >> 2)));
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL
bind qlb_cfg qlb_fv_cfg_count u_fv_cfg_count (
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
    .i_rresp          (o_axil_rresp),
    .i_irq            (o_irq),
    .i_cnt            (i_cnt),
    .i_slide_done     (i_slide_done),
    .i_slot_hold      (i_slot_hold),
    .i_stale          (i_stale),
    .i_bcmd_done      (i_bcmd_done),
    .i_slide_cmd_done (i_slide_cmd_done),
    .i_scmd_done      (i_scmd_done),
    .i_feed_count     (feed_count_r),
    .i_book_count     (book_count_r),
    .i_slide_count    (slide_count_r),
    .i_guard_count    (guard_count_r),
    .i_irq_status     (irq_status_r),
    .i_irq_enable     (irq_enable_r),
    .i_write_idle     (write_state_r == W_IDLE),
    .i_write_resp     (write_state_r == W_RESP),
    .i_write_unit     (write_state_r inside {W_BCMD, W_SCMD, W_PRM}),
    .i_aw_held        (aw_held_r),
    .i_aw_addr        (aw_addr_r),
    .i_w_held         (w_held_r),
    .i_w_data         (w_data_r),
    .i_w_strb         (w_strb_r),
    .i_read_data_state(read_state_r == R_DATA)
);
`endif
