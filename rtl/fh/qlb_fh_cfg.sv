// Feed handler AXI4-Lite registers, counters and interrupt.
module qlb_fh_cfg
  import qlb_fh_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // AXI4-LITE
    input  logic                          i_axil_awvalid,
    output logic                          o_axil_awready,
    input  logic        [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                          i_axil_wvalid,
    output logic                          o_axil_wready,
    input  logic        [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic        [            3:0] i_axil_wstrb,
    output logic                          o_axil_bvalid,
    input  logic                          i_axil_bready,
    output logic        [            1:0] o_axil_bresp,
    input  logic                          i_axil_arvalid,
    output logic                          o_axil_arready,
    input  logic        [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                          o_axil_rvalid,
    input  logic                          i_axil_rready,
    output logic        [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic        [            1:0] o_axil_rresp,
    output logic                          o_irq,
    // CONFIGURATION
    output logic                          o_enable,
    output logic                          o_recover_en,
    output logic                          o_flush,
    output logic                          o_new_session,
    output logic        [  SESSION_W-1:0] o_session,
    output feed_t                         o_feed,
    output seq_t                          o_event_base,
    output timer_t                        o_arb_wait,
    output timer_t                        o_req_timeout,
    output retry_t                        o_req_retries,
    output count_t                        o_req_max,
    output high_water_t                   o_high_water,
    // STATUS AND COUNTS
    input  line_count_t [  NUM_LINES-1:0] i_line_count,
    input  logic        [  NUM_LINES-1:0] i_dup,
    input  logic                          i_based,
    input  seq_t                          i_next,
    input  seq_t                          i_event_seq,
    input  logic                          i_gap_open,
    input  logic                          i_gap_confirmed,
    input  logic                          i_lost,
    input  lost_t                         i_lost_range,
    input  logic                          i_count_request,
    input  logic                          i_count_retry,
    input  logic                          i_count_recovered,
    input  logic                          i_count_event,
    input  logic                          i_count_skipped,
    input  logic                          i_count_unknown
);

  // REGISTER MAP
  localparam int WORD_ADDR_W = AXIL_ADDR_W - 2;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam word_addr_t ADDR_ID = word_addr_t'('h000 >> 2);
  localparam word_addr_t ADDR_VERSION = word_addr_t'('h004 >> 2);
  localparam word_addr_t ADDR_CTRL = word_addr_t'('h008 >> 2);
  localparam word_addr_t ADDR_STATUS = word_addr_t'('h00C >> 2);
  localparam word_addr_t ADDR_SESSION_LO = word_addr_t'('h010 >> 2);
  localparam word_addr_t ADDR_SESSION_HI = word_addr_t'('h014 >> 2);
  localparam word_addr_t ADDR_FEED = word_addr_t'('h018 >> 2);
  localparam word_addr_t ADDR_EVENT_BASE_LO = word_addr_t'('h020 >> 2);
  localparam word_addr_t ADDR_EVENT_BASE_HI = word_addr_t'('h024 >> 2);
  localparam word_addr_t ADDR_NEXT_SEQ_LO = word_addr_t'('h028 >> 2);
  localparam word_addr_t ADDR_NEXT_SEQ_HI = word_addr_t'('h02C >> 2);
  localparam word_addr_t ADDR_EVENT_SEQ_LO = word_addr_t'('h030 >> 2);
  localparam word_addr_t ADDR_EVENT_SEQ_HI = word_addr_t'('h034 >> 2);
  localparam word_addr_t ADDR_ARB_WAIT = word_addr_t'('h038 >> 2);
  localparam word_addr_t ADDR_REQ_TIMEOUT = word_addr_t'('h03C >> 2);
  localparam word_addr_t ADDR_REQ_RETRIES = word_addr_t'('h040 >> 2);
  localparam word_addr_t ADDR_REQ_MAX = word_addr_t'('h044 >> 2);
  localparam word_addr_t ADDR_HIGH_WATER = word_addr_t'('h048 >> 2);
  localparam word_addr_t ADDR_LOST_FIRST_LO = word_addr_t'('h050 >> 2);
  localparam word_addr_t ADDR_LOST_FIRST_HI = word_addr_t'('h054 >> 2);
  localparam word_addr_t ADDR_LOST_COUNT = word_addr_t'('h058 >> 2);
  localparam word_addr_t ADDR_IRQ_STATUS = word_addr_t'('h060 >> 2);
  localparam word_addr_t ADDR_IRQ_ENABLE = word_addr_t'('h064 >> 2);
  localparam word_addr_t ADDR_EVENTS = word_addr_t'('h180 >> 2);
  localparam word_addr_t ADDR_SKIPPED = word_addr_t'('h184 >> 2);
  localparam word_addr_t ADDR_UNKNOWN = word_addr_t'('h188 >> 2);
  localparam word_addr_t ADDR_REQUESTS = word_addr_t'('h18C >> 2);
  localparam word_addr_t ADDR_RETRIES = word_addr_t'('h190 >> 2);
  localparam word_addr_t ADDR_RECOVERED = word_addr_t'('h194 >> 2);
  localparam word_addr_t ADDR_GAPS_LOST = word_addr_t'('h198 >> 2);
  localparam word_addr_t ADDR_MSGS_LOST = word_addr_t'('h19C >> 2);
  localparam word_addr_t ADDR_RESYNCS = word_addr_t'('h1A0 >> 2);

  // Line counters at 0x100 + 32 * line, one word per counter
  localparam int LINE_BLOCK_LSB = 3;
  localparam int LINE_ARRAY_LSB = 5;

  localparam logic [31:0] ID_VALUE = 32'h514C_4648;
  // Release 1.0.0: [31:16] major, [15:8] minor, [7:0] patch
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_RECOVER = 1;
  localparam int CTRL_RESYNC = 2;
  localparam int CTRL_COUNTER_CLEAR = 3;

  // Reset values
  localparam logic [63:0] EVENT_BASE_RESET = 64'd1;
  localparam timer_t ARB_WAIT_RESET = timer_t'('h1000);
  localparam timer_t REQ_TIMEOUT_RESET = timer_t'('h10000);
  localparam retry_t REQ_RETRIES_RESET = retry_t'(3);
  localparam count_t REQ_MAX_RESET = count_t'('h100);

  // Interrupt sources
  localparam int NUM_IRQ = 3;
  localparam int IRQ_LOST = 0;
  localparam int IRQ_DROP = 1;
  localparam int IRQ_OVERFLOW = 2;

  // Counters of a line, in register order
  localparam int NUM_LINE_CNT = 8;
  localparam int LCNT_PACKETS = 0;
  localparam int LCNT_DUP = 1;
  localparam int LCNT_FRAME = 2;
  localparam int LCNT_RUNT = 3;
  localparam int LCNT_OVERSIZE = 4;
  localparam int LCNT_SESSION = 5;
  localparam int LCNT_MALFORMED = 6;
  localparam int LCNT_OVERFLOW = 7;

  // Block counters with a one-bit count, in register order from EVENTS
  localparam int NUM_BLOCK_CNT = 8;
  localparam int BCNT_EVENTS = 0;
  localparam int BCNT_SKIPPED = 1;
  localparam int BCNT_UNKNOWN = 2;
  localparam int BCNT_REQUESTS = 3;
  localparam int BCNT_RETRIES = 4;
  localparam int BCNT_RECOVERED = 5;
  localparam int BCNT_GAPS_LOST = 6;
  localparam int BCNT_RESYNCS = 7;

  // 64-bit registers with a read hold of the high word
  localparam int NUM_WIDE = 5;
  localparam int WIDE_SESSION = 0;
  localparam int WIDE_EVENT_BASE = 1;
  localparam int WIDE_NEXT_SEQ = 2;
  localparam int WIDE_EVENT_SEQ = 3;
  localparam int WIDE_LOST_FIRST = 4;

  typedef logic [31:0] reg_word_t;

  function automatic reg_word_t strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic reg_word_t merge(reg_word_t old, reg_word_t data, reg_word_t mask);
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic reg_word_t sat_inc(reg_word_t value, logic inc);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // WRITE CHANNEL
  logic             awready_r;
  logic             wready_r;
  logic             bvalid_r;
  word_addr_t       aw_addr_r;
  reg_word_t        w_data_r;
  logic       [3:0] w_strb_r;
  logic             write_go;
  reg_word_t        write_mask;
  reg_word_t        write_data;
  logic             unused_addr;

  assign unused_addr = ^{i_axil_awaddr[1:0], i_axil_araddr[1:0]};

  assign o_axil_awready = awready_r;
  assign o_axil_wready = wready_r;
  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = RESP_OKAY;

  // Both halves held and the previous response taken
  assign write_go = !awready_r && !wready_r && !bvalid_r;
  assign write_mask = strb_mask(w_strb_r);
  assign write_data = w_data_r & write_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b1;
      wready_r  <= 1'b1;
      bvalid_r  <= 1'b0;
    end else begin
      if (i_axil_awvalid && awready_r) begin
        awready_r <= 1'b0;
      end
      if (i_axil_wvalid && wready_r) begin
        wready_r <= 1'b0;
      end
      if (write_go) begin
        bvalid_r <= 1'b1;
      end
      if (bvalid_r && i_axil_bready) begin
        bvalid_r  <= 1'b0;
        awready_r <= 1'b1;
        wready_r  <= 1'b1;
      end
    end
  end

  // Address and data hold
  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && awready_r) begin
      aw_addr_r <= i_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (i_axil_wvalid && wready_r) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // CONTROL REGISTERS
  logic                      enable_r;
  logic                      recover_r;
  logic                      flush_r;
  logic                      new_session_r;  // with flush_r, a SESSION_HI write
  logic                      counter_clear_r;
  logic        [       63:0] session_r;
  reg_word_t                 session_lo_r;  // low word waiting for SESSION_HI
  logic        [       63:0] event_base_r;
  reg_word_t                 event_base_lo_r;  // low word waiting for EVENT_BASE_HI
  feed_t                     feed_r;
  timer_t                    arb_wait_r;
  timer_t                    req_timeout_r;
  retry_t                    req_retries_r;
  count_t                    req_max_r;
  high_water_t               high_water_r;
  logic        [NUM_IRQ-1:0] irq_enable_r;
  logic        [NUM_IRQ-1:0] irq_enable_nxt;
  count_t                    req_max_write;
  logic                      write_resync;

  assign req_max_write = count_t'(merge(32'(req_max_r), w_data_r, write_mask));
  assign write_resync = write_go && (((aw_addr_r == ADDR_CTRL) && write_data[CTRL_RESYNC])
                                  || (aw_addr_r == ADDR_SESSION_HI));

  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (write_go && (aw_addr_r == ADDR_IRQ_ENABLE)) begin
      irq_enable_nxt = NUM_IRQ'(merge(32'(irq_enable_r), w_data_r, write_mask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r        <= 1'b0;
      recover_r       <= 1'b1;
      flush_r         <= 1'b0;
      new_session_r   <= 1'b0;
      counter_clear_r <= 1'b0;
      session_r       <= '0;
      session_lo_r    <= '0;
      event_base_r    <= EVENT_BASE_RESET;
      event_base_lo_r <= EVENT_BASE_RESET[31:0];
      feed_r          <= '0;
      arb_wait_r      <= ARB_WAIT_RESET;
      req_timeout_r   <= REQ_TIMEOUT_RESET;
      req_retries_r   <= REQ_RETRIES_RESET;
      req_max_r       <= REQ_MAX_RESET;
      high_water_r    <= high_water_t'(HIGH_WATER_RESET);
      irq_enable_r    <= '0;
    end else begin
      flush_r         <= write_resync;
      new_session_r   <= write_go && (aw_addr_r == ADDR_SESSION_HI);
      counter_clear_r <= write_go && (aw_addr_r == ADDR_CTRL) && write_data[CTRL_COUNTER_CLEAR];
      irq_enable_r    <= irq_enable_nxt;
      if (write_go) begin
        case (aw_addr_r)
          ADDR_CTRL: begin
            if (write_mask[CTRL_ENABLE]) begin
              enable_r <= w_data_r[CTRL_ENABLE];
            end
            if (write_mask[CTRL_RECOVER]) begin
              recover_r <= w_data_r[CTRL_RECOVER];
            end
          end
          ADDR_SESSION_LO: session_lo_r <= merge(session_lo_r, w_data_r, write_mask);
          ADDR_SESSION_HI: begin
            session_r <= {merge(session_r[63:32], w_data_r, write_mask), session_lo_r};
          end
          ADDR_FEED: feed_r <= feed_t'(merge(32'(feed_r), w_data_r, write_mask));
          ADDR_EVENT_BASE_LO: event_base_lo_r <= merge(event_base_lo_r, w_data_r, write_mask);
          ADDR_EVENT_BASE_HI: begin
            event_base_r <= {merge(event_base_r[63:32], w_data_r, write_mask), event_base_lo_r};
          end
          ADDR_ARB_WAIT: arb_wait_r <= timer_t'(merge(32'(arb_wait_r), w_data_r, write_mask));
          ADDR_REQ_TIMEOUT: begin
            req_timeout_r <= timer_t'(merge(32'(req_timeout_r), w_data_r, write_mask));
          end
          ADDR_REQ_RETRIES: begin
            req_retries_r <= retry_t'(merge(32'(req_retries_r), w_data_r, write_mask));
          end
          ADDR_REQ_MAX: req_max_r <= (req_max_write == '0) ? count_t'(1) : req_max_write;
          ADDR_HIGH_WATER: begin
            high_water_r <= high_water_t'(merge(32'(high_water_r), w_data_r, write_mask));
          end
          default: ;
        endcase
      end
    end
  end

  assign o_enable      = enable_r;
  assign o_recover_en  = recover_r;
  assign o_flush       = flush_r;
  assign o_new_session = new_session_r;
  assign o_session     = session_r;
  assign o_feed        = feed_r;
  assign o_event_base  = event_base_r;
  assign o_arb_wait    = arb_wait_r;
  assign o_req_timeout = req_timeout_r;
  assign o_req_retries = req_retries_r;
  assign o_req_max     = req_max_r;
  assign o_high_water  = high_water_r;

  // COUNT INPUTS
  // Counts and COUNTER_CLEAR are both registered once, so a clear and a count
  // in the same cycle leave the counter at 0.
  line_count_t [    NUM_LINES-1:0] line_count_in_r;
  logic        [    NUM_LINES-1:0] dup_in_r;
  logic        [NUM_BLOCK_CNT-1:0] block_in_r;
  logic                            lost_in_r;
  seq_t                            lost_first_in_r;
  reg_word_t                       lost_count_in_r;
  logic                            lost_count_big_r;  // count of 2^32 or more

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_count_in_r <= '0;
      dup_in_r        <= '0;
      block_in_r      <= '0;
      lost_in_r       <= 1'b0;
    end else begin
      line_count_in_r            <= i_line_count;
      dup_in_r                   <= i_dup;
      block_in_r[BCNT_EVENTS]    <= i_count_event;
      block_in_r[BCNT_SKIPPED]   <= i_count_skipped;
      block_in_r[BCNT_UNKNOWN]   <= i_count_unknown;
      block_in_r[BCNT_REQUESTS]  <= i_count_request;
      block_in_r[BCNT_RETRIES]   <= i_count_retry;
      block_in_r[BCNT_RECOVERED] <= i_count_recovered;
      block_in_r[BCNT_GAPS_LOST] <= i_lost;
      block_in_r[BCNT_RESYNCS]   <= flush_r;
      lost_in_r                  <= i_lost;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lost) begin
      lost_first_in_r  <= i_lost_range.first;
      lost_count_in_r  <= i_lost_range.count[31:0];
      lost_count_big_r <= |i_lost_range.count[63:32];
    end
  end

  // COUNTERS
  reg_word_t        line_count_r  [    NUM_LINES] [NUM_LINE_CNT];
  reg_word_t        block_count_r [NUM_BLOCK_CNT];
  reg_word_t        msgs_lost_r;
  logic      [32:0] msgs_lost_sum;
  logic      [63:0] lost_first_r;
  reg_word_t        lost_count_r;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_count
    logic [NUM_LINE_CNT-1:0] hits;

    assign hits[LCNT_PACKETS]   = line_count_in_r[line].packet;
    assign hits[LCNT_DUP]       = dup_in_r[line];
    assign hits[LCNT_FRAME]     = line_count_in_r[line].frame;
    assign hits[LCNT_RUNT]      = line_count_in_r[line].runt;
    assign hits[LCNT_OVERSIZE]  = line_count_in_r[line].oversize;
    assign hits[LCNT_SESSION]   = line_count_in_r[line].session;
    assign hits[LCNT_MALFORMED] = line_count_in_r[line].malformed;
    assign hits[LCNT_OVERFLOW]  = line_count_in_r[line].overflow;

    for (genvar k = 0; k < NUM_LINE_CNT; k++) begin : g_k
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || counter_clear_r) begin
          line_count_r[line][k] <= '0;
        end else begin
          line_count_r[line][k] <= sat_inc(line_count_r[line][k], hits[k]);
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_BLOCK_CNT; k++) begin : g_block_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || counter_clear_r) begin
        block_count_r[k] <= '0;
      end else begin
        block_count_r[k] <= sat_inc(block_count_r[k], block_in_r[k]);
      end
    end
  end

  // A loss of 2^32 or more messages saturates without a 64-bit add
  assign msgs_lost_sum = {1'b0, msgs_lost_r} + {1'b0, lost_count_in_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear_r) begin
      msgs_lost_r <= '0;
    end else if (lost_in_r) begin
      msgs_lost_r <= (msgs_lost_sum[32] || lost_count_big_r) ? '1 : msgs_lost_sum[31:0];
    end
  end

  // Last loss, kept across COUNTER_CLEAR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_first_r <= '0;
      lost_count_r <= '0;
    end else if (lost_in_r) begin
      lost_first_r <= lost_first_in_r;
      lost_count_r <= lost_count_big_r ? '1 : lost_count_in_r;
    end
  end

  // INTERRUPTS
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic               irq_r;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_LOST] = lost_in_r;
    for (int line = 0; line < NUM_LINES; line++) begin
      if (line_count_in_r[line].frame || line_count_in_r[line].runt
          || line_count_in_r[line].oversize || line_count_in_r[line].session
          || line_count_in_r[line].malformed) begin
        irq_set[IRQ_DROP] = 1'b1;
      end
      if (line_count_in_r[line].overflow) begin
        irq_set[IRQ_OVERFLOW] = 1'b1;
      end
    end
    irq_clear = '0;
    if (write_go && (aw_addr_r == ADDR_IRQ_STATUS)) begin
      irq_clear = write_data[NUM_IRQ-1:0];
    end
    // Set wins over clear
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // READ CHANNEL
  typedef enum logic [1:0] {
    R_IDLE,
    R_SEL,
    R_OUT,
    R_DATA
  } read_state_e;

  read_state_e                read_state_r;
  logic                       arready_r;
  logic                       rvalid_r;
  reg_word_t                  rdata_r;
  word_addr_t                 read_addr_r;

  // Select stage
  reg_word_t                  misc_word;
  reg_word_t                  misc_word_r;
  reg_word_t                  line_count_sel_r;
  logic                       is_line_count;
  logic                       is_line_count_r;
  logic        [         1:0] sel_line;
  logic        [         2:0] sel_counter;
  logic        [NUM_WIDE-1:0] wide_lo_read;
  logic        [NUM_WIDE-1:0] wide_hi_read;
  reg_word_t                  wide_hi          [NUM_WIDE];
  reg_word_t                  wide_hold_r      [NUM_WIDE];
  logic        [NUM_WIDE-1:0] wide_held_r;
  reg_word_t                  wide_hi_word     [NUM_WIDE];

  assign o_axil_arready = arready_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = RESP_OKAY;

  // Array decode
  assign sel_line = read_addr_r[LINE_ARRAY_LSB-1:LINE_BLOCK_LSB];
  assign sel_counter = read_addr_r[LINE_BLOCK_LSB-1:0];
  assign is_line_count = (read_addr_r[WORD_ADDR_W-1:5] == 5'h02);

  assign wide_hi[WIDE_SESSION] = session_r[63:32];
  assign wide_hi[WIDE_EVENT_BASE] = event_base_r[63:32];
  assign wide_hi[WIDE_NEXT_SEQ] = i_next[63:32];
  assign wide_hi[WIDE_EVENT_SEQ] = i_event_seq[63:32];
  assign wide_hi[WIDE_LOST_FIRST] = lost_first_r[63:32];

  assign wide_lo_read[WIDE_SESSION] = (read_addr_r == ADDR_SESSION_LO);
  assign wide_lo_read[WIDE_EVENT_BASE] = (read_addr_r == ADDR_EVENT_BASE_LO);
  assign wide_lo_read[WIDE_NEXT_SEQ] = (read_addr_r == ADDR_NEXT_SEQ_LO);
  assign wide_lo_read[WIDE_EVENT_SEQ] = (read_addr_r == ADDR_EVENT_SEQ_LO);
  assign wide_lo_read[WIDE_LOST_FIRST] = (read_addr_r == ADDR_LOST_FIRST_LO);

  assign wide_hi_read[WIDE_SESSION] = (read_addr_r == ADDR_SESSION_HI);
  assign wide_hi_read[WIDE_EVENT_BASE] = (read_addr_r == ADDR_EVENT_BASE_HI);
  assign wide_hi_read[WIDE_NEXT_SEQ] = (read_addr_r == ADDR_NEXT_SEQ_HI);
  assign wide_hi_read[WIDE_EVENT_SEQ] = (read_addr_r == ADDR_EVENT_SEQ_HI);
  assign wide_hi_read[WIDE_LOST_FIRST] = (read_addr_r == ADDR_LOST_FIRST_HI);

  // A high word read after its low word returns the word held at that read,
  // and the live word otherwise.
  for (genvar w = 0; w < NUM_WIDE; w++) begin : g_wide
    assign wide_hi_word[w] = wide_held_r[w] ? wide_hold_r[w] : wide_hi[w];
  end

  always_comb begin
    case (read_addr_r)
      ADDR_ID:            misc_word = ID_VALUE;
      ADDR_VERSION:       misc_word = VERSION_VALUE;
      ADDR_CTRL:          misc_word = 32'({recover_r, enable_r});
      ADDR_STATUS:        misc_word = 32'({i_gap_confirmed, i_gap_open, i_based});
      ADDR_SESSION_LO:    misc_word = session_r[31:0];
      ADDR_SESSION_HI:    misc_word = wide_hi_word[WIDE_SESSION];
      ADDR_FEED:          misc_word = 32'(feed_r);
      ADDR_EVENT_BASE_LO: misc_word = event_base_r[31:0];
      ADDR_EVENT_BASE_HI: misc_word = wide_hi_word[WIDE_EVENT_BASE];
      ADDR_NEXT_SEQ_LO:   misc_word = i_next[31:0];
      ADDR_NEXT_SEQ_HI:   misc_word = wide_hi_word[WIDE_NEXT_SEQ];
      ADDR_EVENT_SEQ_LO:  misc_word = i_event_seq[31:0];
      ADDR_EVENT_SEQ_HI:  misc_word = wide_hi_word[WIDE_EVENT_SEQ];
      ADDR_ARB_WAIT:      misc_word = 32'(arb_wait_r);
      ADDR_REQ_TIMEOUT:   misc_word = 32'(req_timeout_r);
      ADDR_REQ_RETRIES:   misc_word = 32'(req_retries_r);
      ADDR_REQ_MAX:       misc_word = 32'(req_max_r);
      ADDR_HIGH_WATER:    misc_word = 32'(high_water_r);
      ADDR_LOST_FIRST_LO: misc_word = lost_first_r[31:0];
      ADDR_LOST_FIRST_HI: misc_word = wide_hi_word[WIDE_LOST_FIRST];
      ADDR_LOST_COUNT:    misc_word = lost_count_r;
      ADDR_IRQ_STATUS:    misc_word = 32'(irq_status_r);
      ADDR_IRQ_ENABLE:    misc_word = 32'(irq_enable_r);
      ADDR_EVENTS:        misc_word = block_count_r[BCNT_EVENTS];
      ADDR_SKIPPED:       misc_word = block_count_r[BCNT_SKIPPED];
      ADDR_UNKNOWN:       misc_word = block_count_r[BCNT_UNKNOWN];
      ADDR_REQUESTS:      misc_word = block_count_r[BCNT_REQUESTS];
      ADDR_RETRIES:       misc_word = block_count_r[BCNT_RETRIES];
      ADDR_RECOVERED:     misc_word = block_count_r[BCNT_RECOVERED];
      ADDR_GAPS_LOST:     misc_word = block_count_r[BCNT_GAPS_LOST];
      ADDR_MSGS_LOST:     misc_word = msgs_lost_r;
      ADDR_RESYNCS:       misc_word = block_count_r[BCNT_RESYNCS];
      default:            misc_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= R_IDLE;
      arready_r    <= 1'b1;
      rvalid_r     <= 1'b0;
      rdata_r      <= '0;
      wide_held_r  <= '0;
    end else begin
      case (read_state_r)
        R_IDLE: begin
          if (i_axil_arvalid) begin
            arready_r    <= 1'b0;
            read_state_r <= R_SEL;
          end
        end
        R_SEL: begin
          read_state_r <= R_OUT;
          wide_held_r  <= (wide_held_r & ~wide_hi_read) | wide_lo_read;
        end
        R_OUT: begin
          read_state_r <= R_DATA;
          rvalid_r     <= 1'b1;
          rdata_r      <= is_line_count_r ? line_count_sel_r : misc_word_r;
        end
        R_DATA: begin
          if (i_axil_rready) begin
            read_state_r <= R_IDLE;
            rvalid_r     <= 1'b0;
            arready_r    <= 1'b1;
          end
        end
        default: read_state_r <= R_IDLE;
      endcase
    end
  end

  // Read address, select and data registers
  always_ff @(posedge i_clk) begin
    if (i_axil_arvalid && arready_r) begin
      read_addr_r <= i_axil_araddr[AXIL_ADDR_W-1:2];
    end
    if (read_state_r == R_SEL) begin
      misc_word_r      <= misc_word;
      is_line_count_r  <= is_line_count;
      // The slot after the last line matches no line and reads 0
      line_count_sel_r <= '0;
      for (int line = 0; line < NUM_LINES; line++) begin
        if (sel_line == 2'(line)) begin
          line_count_sel_r <= line_count_r[line][sel_counter];
        end
      end
      for (int w = 0; w < NUM_WIDE; w++) begin
        if (wide_lo_read[w]) begin
          wide_hold_r[w] <= wide_hi[w];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic aw_stall;
  logic w_stall;
  logic ar_stall;
  logic write_stall;
  logic read_stall;

  assign aw_stall    = i_axil_awvalid && !o_axil_awready;
  assign w_stall     = i_axil_wvalid && !o_axil_wready;
  assign ar_stall    = i_axil_arvalid && !o_axil_arready;
  assign write_stall = o_axil_bvalid && !i_axil_bready;
  assign read_stall  = o_axil_rvalid && !i_axil_rready;

  // Host side
  a_awvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_stall |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ))
  else $error("qlb_fh_cfg: write address dropped or changed before it was taken");
  a_wvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_stall |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ) && $stable(
      i_axil_wstrb
  ))
  else $error("qlb_fh_cfg: write data dropped or changed before it was taken");
  a_arvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_stall |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ))
  else $error("qlb_fh_cfg: read address dropped or changed before it was taken");

  // Block side
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_stall |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ))
  else $error("qlb_fh_cfg: write response dropped or changed before it was taken");
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_stall |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ))
  else $error("qlb_fh_cfg: read data dropped or changed before it was taken");
  a_bvalid_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid |-> !o_axil_awready && !o_axil_wready)
  else $error("qlb_fh_cfg: write response without a held address and data");
  a_rvalid_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |-> !o_axil_arready)
  else $error("qlb_fh_cfg: read address taken while read data is pending");
  a_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axil_bresp == RESP_OKAY) && (o_axil_rresp == RESP_OKAY))
  else $error("qlb_fh_cfg: response other than OKAY");
  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |=> !o_flush)
  else $error("qlb_fh_cfg: flush longer than one cycle");
  a_new_session_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_session |-> o_flush)
  else $error("qlb_fh_cfg: new session without a flush");
  a_req_max_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_max != '0)
  else $error("qlb_fh_cfg: REQ_MAX is 0");

  // Counters never decrease except on a clear
  // The previous values are kept in flops here, because Verilator gives every
  // generated $past of a same-named signal one shared history.
  logic clear_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_last_r <= 1'b1;
    end else begin
      clear_last_r <= counter_clear_r;
    end
  end

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_mono
    for (genvar k = 0; k < NUM_LINE_CNT; k++) begin : g_k
      reg_word_t value_last_r;

      always_ff @(posedge i_clk) begin
        value_last_r <= line_count_r[line][k];
      end

      a_line_count_up :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          clear_last_r || (line_count_r[line][k] >= value_last_r))
      else $error("qlb_fh_cfg: line %0d counter %0d decreased", line, k);
    end
  end

  for (genvar k = 0; k < NUM_BLOCK_CNT; k++) begin : g_block_mono
    reg_word_t value_last_r;

    always_ff @(posedge i_clk) begin
      value_last_r <= block_count_r[k];
    end

    a_block_count_up :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        clear_last_r || (block_count_r[k] >= value_last_r))
    else $error("qlb_fh_cfg: block counter %0d decreased", k);
  end

  a_msgs_lost_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !counter_clear_r |=> msgs_lost_r >= $past(
      msgs_lost_r
  ))
  else $error("qlb_fh_cfg: MSGS_LOST decreased");
`endif

endmodule
