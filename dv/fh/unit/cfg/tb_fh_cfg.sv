module tb_fh_cfg;
  import qlb_fh_pkg::*;

  localparam int HANDSHAKE_LIMIT = 1000;  // cycles a channel may wait before the watchdog
  localparam int SETTLE = 8;  // cycles from a unit pulse to its register

  // Register map of the interface note
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] SESSION_LO = 12'h010;
  localparam logic [11:0] SESSION_HI = 12'h014;
  localparam logic [11:0] FEED = 12'h018;
  localparam logic [11:0] EVENT_BASE_LO = 12'h020;
  localparam logic [11:0] EVENT_BASE_HI = 12'h024;
  localparam logic [11:0] NEXT_SEQ_LO = 12'h028;
  localparam logic [11:0] EVENT_SEQ_LO = 12'h030;
  localparam logic [11:0] ARB_WAIT = 12'h038;
  localparam logic [11:0] REQ_TIMEOUT = 12'h03C;
  localparam logic [11:0] REQ_RETRIES = 12'h040;
  localparam logic [11:0] REQ_MAX = 12'h044;
  localparam logic [11:0] HIGH_WATER = 12'h048;
  localparam logic [11:0] LOST_FIRST_LO = 12'h050;
  localparam logic [11:0] LOST_COUNT = 12'h058;
  localparam logic [11:0] IRQ_STATUS = 12'h060;
  localparam logic [11:0] IRQ_ENABLE = 12'h064;
  localparam logic [11:0] LINE_CNT = 12'h100;
  localparam logic [11:0] EVENTS = 12'h180;
  localparam logic [11:0] GAPS_LOST = 12'h198;
  localparam logic [11:0] MSGS_LOST = 12'h19C;
  localparam logic [11:0] RESYNCS = 12'h1A0;

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_RECOVER = 32'h2;
  localparam logic [31:0] CTRL_RESYNC = 32'h4;
  localparam logic [31:0] CTRL_CLEAR = 32'h8;

  // The 64-bit registers, low word offsets
  localparam int NUM_WIDE = 5;
  localparam logic [11:0] WIDE_LO[NUM_WIDE] = '{
      SESSION_LO,
      EVENT_BASE_LO,
      NEXT_SEQ_LO,
      EVENT_SEQ_LO,
      LOST_FIRST_LO
  };

  // Counters of a line, of which DUP has a pulse of its own
  localparam int NUM_LINE_CNT = 8;
  localparam int LCNT_DUP = 1;

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT
  logic                          awvalid;
  logic                          awready;
  logic        [AXIL_ADDR_W-1:0] awaddr;
  logic                          wvalid;
  logic                          wready;
  logic        [AXIL_DATA_W-1:0] wdata;
  logic        [            3:0] wstrb;
  logic                          bvalid;
  logic                          bready;
  logic        [            1:0] bresp;
  logic                          arvalid;
  logic                          arready;
  logic        [AXIL_ADDR_W-1:0] araddr;
  logic                          rvalid;
  logic                          rready;
  logic        [AXIL_DATA_W-1:0] rdata;
  logic        [            1:0] rresp;
  logic                          irq;
  logic                          enable;
  logic                          recover_en;
  logic                          flush;
  logic                          new_session;
  logic        [  SESSION_W-1:0] session;
  feed_t                         feed;
  seq_t                          event_base;
  timer_t                        arb_wait;
  timer_t                        req_timeout;
  retry_t                        req_retries;
  count_t                        req_max;
  high_water_t                   high_water;
  line_count_t [  NUM_LINES-1:0] line_count;
  logic        [  NUM_LINES-1:0] dup;
  logic                          based;
  seq_t                          next_seq;
  seq_t                          event_seq;
  logic                          gap_open;
  logic                          gap_confirmed;
  logic                          lost;
  lost_t                         lost_range;
  logic                          count_request;
  logic                          count_retry;
  logic                          count_recovered;
  logic                          count_event;
  logic                          count_skipped;
  logic                          count_unknown;

  qlb_fh_cfg u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awvalid   (awvalid),
      .o_axil_awready   (awready),
      .i_axil_awaddr    (awaddr),
      .i_axil_wvalid    (wvalid),
      .o_axil_wready    (wready),
      .i_axil_wdata     (wdata),
      .i_axil_wstrb     (wstrb),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (bready),
      .o_axil_bresp     (bresp),
      .i_axil_arvalid   (arvalid),
      .o_axil_arready   (arready),
      .i_axil_araddr    (araddr),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (rready),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .o_irq            (irq),
      .o_enable         (enable),
      .o_recover_en     (recover_en),
      .o_flush          (flush),
      .o_new_session    (new_session),
      .o_session        (session),
      .o_feed           (feed),
      .o_event_base     (event_base),
      .o_arb_wait       (arb_wait),
      .o_req_timeout    (req_timeout),
      .o_req_retries    (req_retries),
      .o_req_max        (req_max),
      .o_high_water     (high_water),
      .i_line_count     (line_count),
      .i_dup            (dup),
      .i_based          (based),
      .i_next           (next_seq),
      .i_event_seq      (event_seq),
      .i_gap_open       (gap_open),
      .i_gap_confirmed  (gap_confirmed),
      .i_lost           (lost),
      .i_lost_range     (lost_range),
      .i_count_request  (count_request),
      .i_count_retry    (count_retry),
      .i_count_recovered(count_recovered),
      .i_count_event    (count_event),
      .i_count_skipped  (count_skipped),
      .i_count_unknown  (count_unknown)
  );

  // FAILURES
  int errors = 0;
  int cycle;
  bit stopped = 1'b0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("- ERROR cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // A channel that never completes ends the case through the watchdog
  task automatic watchdog(int waited, string channel);
    if (waited >= HANDSHAKE_LIMIT && !stopped) begin
      fail($sformatf("watchdog: %s waited %0d cycles", channel, waited));
      stopped = 1'b1;
    end
  endtask

  // AXI4-LITE MASTER
  // Every input changes at the falling edge, and a ready or valid seen in the
  // low phase completes its handshake at the next rising edge.
  task automatic pause();
    repeat ($urandom_range(3)) @(negedge clk);
  endtask

  task automatic send_address(logic [11:0] addr);
    int waited = 0;
    bit ready_now;
    pause();
    awvalid <= 1'b1;
    awaddr  <= addr | 12'($urandom_range(3));
    do begin
      ready_now = awready;
      @(negedge clk);
      watchdog(++waited, "write address");
    end while (!ready_now && !stopped);
    awvalid <= 1'b0;
    awaddr  <= 12'($urandom);
  endtask

  task automatic send_data(logic [31:0] data, logic [3:0] strb);
    int waited = 0;
    bit ready_now;
    pause();
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    do begin
      ready_now = wready;
      @(negedge clk);
      watchdog(++waited, "write data");
    end while (!ready_now && !stopped);
    wvalid <= 1'b0;
    wdata  <= $urandom;
  endtask

  task automatic bus_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int waited = 0;
    bit valid_now;
    bit ready_now;
    logic [1:0] resp;
    if (stopped) return;
    fork
      send_address(addr);
      send_data(data, strb);
    join
    do begin
      ready_now = 1'($urandom_range(1));
      bready <= ready_now;
      valid_now = bvalid;
      resp = bresp;
      @(negedge clk);
      watchdog(++waited, "write response");
    end while (!(valid_now && ready_now) && !stopped);
    bready <= 1'b0;
    if (!stopped && resp != 2'b00) fail($sformatf("write of %03x: response %0d", addr, resp));
  endtask

  task automatic bus_read(logic [11:0] addr, output logic [31:0] data);
    int waited = 0;
    bit valid_now;
    bit ready_now;
    logic [1:0] resp;
    data = '0;
    if (stopped) return;
    pause();
    arvalid <= 1'b1;
    araddr  <= addr | 12'($urandom_range(3));
    do begin
      ready_now = arready;
      @(negedge clk);
      watchdog(++waited, "read address");
    end while (!ready_now && !stopped);
    arvalid <= 1'b0;
    araddr  <= 12'($urandom);
    waited = 0;
    do begin
      ready_now = 1'($urandom_range(1));
      rready <= ready_now;
      valid_now = rvalid;
      data = rdata;
      resp = rresp;
      @(negedge clk);
      watchdog(++waited, "read data");
    end while (!(valid_now && ready_now) && !stopped);
    rready <= 1'b0;
    if (!stopped && resp != 2'b00) fail($sformatf("read of %03x: response %0d", addr, resp));
  endtask

  // Every access goes through one bus process, so that the channel code is
  // built once and not at each of the many call sites.
  typedef struct {
    bit          is_write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    string       what;
  } access_t;

  access_t accesses   [$];
  int      issued = 0;
  int      completed;

  initial begin
    completed = 0;
    forever begin
      access_t access;
      logic [31:0] value;
      wait (accesses.size() != 0);
      access = accesses.pop_front();
      if (access.is_write) bus_write(access.addr, access.data, access.strb);
      else begin
        bus_read(access.addr, value);
        if (!stopped && value !== access.data)
          fail(
              $sformatf(
              "%s: read %03x gave %08x, expected %08x", access.what, access.addr, value, access.data
              ));
      end
      completed++;
    end
  end

  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    accesses.push_back('{1'b1, addr, data, strb, ""});
    issued++;
    wait (completed == issued);
  endtask

  task automatic check(logic [11:0] addr, logic [31:0] expected, string what);
    accesses.push_back('{1'b0, addr, expected, 4'h0, what});
    issued++;
    wait (completed == issued);
  endtask

  // UNIT PULSES
  // Each pulse is one cycle, with one bit set in a line count
  task automatic pulse_line(int line, int index);
    line_count_t count = '0;
    case (index)
      0: count.packet = 1'b1;
      2: count.frame = 1'b1;
      3: count.runt = 1'b1;
      4: count.oversize = 1'b1;
      5: count.session = 1'b1;
      6: count.malformed = 1'b1;
      7: count.overflow = 1'b1;
      default: ;
    endcase
    @(negedge clk);
    if (index == LCNT_DUP) dup[line] <= 1'b1;
    else line_count[line] <= count;
    @(negedge clk);
    dup <= '0;
    line_count <= '0;
  endtask

  task automatic pulse_loss(seq_t first, seq_t count);
    @(negedge clk);
    lost <= 1'b1;
    lost_range <= '{first: first, count: count};
    @(negedge clk);
    lost <= 1'b0;
    lost_range <= '{first: {$urandom, $urandom}, count: {$urandom, $urandom}};
    repeat (SETTLE) @(negedge clk);
  endtask

  // FLUSH MONITOR
  int flushes;
  int session_flushes;
  always @(posedge clk) begin
    if (!rst_n) begin
      flushes <= 0;
      session_flushes <= 0;
    end else if (flush) begin
      flushes <= flushes + 1;
      session_flushes <= session_flushes + int'(new_session);
    end
  end

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush)
  else fail("o_flush held for two cycles");

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else fail("o_irq unknown");

  // TESTS
  task automatic reset_values();
    check(ID, 32'h514C4648, "ID");
    check(VERSION, 32'h00010000, "VERSION");
    check(CTRL, 32'h2, "CTRL reset");
    check(STATUS, 32'h0, "STATUS reset");
    check(SESSION_LO, 32'h0, "SESSION reset");
    check(SESSION_HI, 32'h0, "SESSION reset");
    check(FEED, 32'h0, "FEED reset");
    check(EVENT_BASE_LO, 32'h1, "EVENT_BASE reset");
    check(EVENT_BASE_HI, 32'h0, "EVENT_BASE reset");
    check(ARB_WAIT, 32'h1000, "ARB_WAIT reset");
    check(REQ_TIMEOUT, 32'h10000, "REQ_TIMEOUT reset");
    check(REQ_RETRIES, 32'h3, "REQ_RETRIES reset");
    check(REQ_MAX, 32'h100, "REQ_MAX reset");
    check(HIGH_WATER, 32'h1800, "HIGH_WATER reset");
    check(LOST_FIRST_LO, 32'h0, "LOST_FIRST reset");
    check(LOST_FIRST_LO + 12'h4, 32'h0, "LOST_FIRST reset");
    check(LOST_COUNT, 32'h0, "LOST_COUNT reset");
    check(IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    check(IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
    for (int offset = 'h100; offset < 'h1A4; offset += 4)
      check(12'(offset), 32'h0, "counter reset");
    if (!stopped && (enable || !recover_en || session != '0 || feed != '0 || event_base != 64'd1))
      fail("configuration outputs differ from the register reset values");
  endtask

  task automatic fields();
    check(CTRL, 32'h2, "CTRL");
    write(CTRL, 32'hFFFF_FFF3);
    check(CTRL, 32'h3, "CTRL bits");
    write(ARB_WAIT, 32'hFFFF_FFFF);
    write(REQ_TIMEOUT, 32'h1234_5678);
    write(REQ_RETRIES, 32'h0000_01FF);
    write(REQ_MAX, 32'h0);
    write(HIGH_WATER, 32'h0001_2345);
    write(FEED, 32'hFFFF_FFFF);
    check(ARB_WAIT, 32'h00FF_FFFF, "ARB_WAIT field");
    check(REQ_TIMEOUT, 32'h0034_5678, "REQ_TIMEOUT field");
    check(REQ_RETRIES, 32'hFF, "REQ_RETRIES field");
    check(REQ_MAX, 32'h1, "a REQ_MAX write of 0");
    check(HIGH_WATER, 32'h2345, "HIGH_WATER field");
    check(FEED, 32'h3, "FEED field");
    if (!stopped && (!enable || !recover_en || arb_wait != 24'hFF_FFFF || req_timeout != 24'h34_5678
        || req_retries != 8'hFF || req_max != 16'h1 || high_water != 16'h2345 || feed != 2'h3))
      fail("configuration outputs differ from the registers");

    // Strobes, read-only and unmapped writes
    write(ARB_WAIT, 32'hAABB_CCDD, 4'b0010);
    check(ARB_WAIT, 32'h00FF_CCFF, "ARB_WAIT with one strobe");
    write(REQ_MAX, 32'h000A_BCDE);
    check(REQ_MAX, 32'hBCDE, "REQ_MAX field");
    write(FEED, 32'h0, 4'b0000);
    check(FEED, 32'h3, "FEED with no strobe");
    write(ID, 32'h0);
    write(EVENTS, 32'h5);
    write(12'h01C, 32'hFFFF_FFFF);
    write(12'h1A4, 32'hFFFF_FFFF);
    check(ID, 32'h514C4648, "ID after a write");
    check(EVENTS, 32'h0, "EVENTS after a write");
    check(12'h01C, 32'h0, "unmapped");
    check(12'h1A4, 32'h0, "unmapped");
    check(12'hFFC, 32'h0, "unmapped");
    write(REQ_TIMEOUT, 32'h0000_4000);
    if (!stopped && req_timeout != 24'h4000) fail("o_req_timeout differs from REQ_TIMEOUT");
    if (!stopped && arb_wait != 24'hFF_CCFF) fail("o_arb_wait differs from ARB_WAIT");
  endtask

  // A low word takes effect with the next high word write
  task automatic wide_writes();
    int flushes_before;
    write(EVENT_BASE_LO, 32'h1111_1111);
    check(EVENT_BASE_LO, 32'h1, "EVENT_BASE_LO before its high word");
    if (!stopped && event_base != 64'd1) fail("EVENT_BASE moved on its low word");
    write(EVENT_BASE_HI, 32'h2222_2222);
    check(EVENT_BASE_LO, 32'h1111_1111, "EVENT_BASE_LO");
    check(EVENT_BASE_HI, 32'h2222_2222, "EVENT_BASE_HI");
    write(EVENT_BASE_HI, 32'h3333_3333);
    check(EVENT_BASE_LO, 32'h1111_1111, "EVENT_BASE_LO kept");
    check(EVENT_BASE_HI, 32'h3333_3333, "EVENT_BASE_HI");
    if (!stopped && event_base != 64'h3333_3333_1111_1111)
      fail("o_event_base differs from EVENT_BASE");

    // Strobes of a held low word and of a high word
    write(EVENT_BASE_LO, 32'hAAAA_AAAA, 4'b0101);
    write(EVENT_BASE_HI, 32'h4444_4444, 4'b1000);
    check(EVENT_BASE_LO, 32'h11AA_11AA, "EVENT_BASE_LO with two strobes");
    check(EVENT_BASE_HI, 32'h4433_3333, "EVENT_BASE_HI with one strobe");
    if (!stopped && event_base != 64'h4433_3333_11AA_11AA)
      fail("o_event_base differs from EVENT_BASE after strobed writes");

    flushes_before = flushes;
    write(SESSION_LO, 32'h00C0_FFEE);
    repeat (SETTLE) @(negedge clk);
    if (!stopped && flushes != flushes_before) fail("a SESSION_LO write resynced");
    check(SESSION_LO, 32'h0, "SESSION_LO before its high word");
    write(SESSION_HI, 32'h51F0_0000, 4'b0001);
    repeat (SETTLE) @(negedge clk);
    if (!stopped && (flushes != flushes_before + 1 || session_flushes != 1))
      fail("a SESSION_HI write gave no flush with o_new_session");
    check(SESSION_LO, 32'h00C0_FFEE, "SESSION_LO");
    check(SESSION_HI, 32'h0000_0000, "SESSION_HI with one strobe");
    write(SESSION_HI, 32'h51F0_0000);
    write(CTRL, CTRL_ENABLE | CTRL_RECOVER | CTRL_RESYNC);
    repeat (SETTLE) @(negedge clk);
    if (!stopped && (flushes != flushes_before + 3 || session_flushes != 2))
      fail("CTRL.RESYNC gave no flush, or one with o_new_session");
    if (!stopped && session != 64'h51F0_0000_00C0_FFEE) fail("o_session differs from SESSION");
    check(CTRL, 32'h3, "CTRL after RESYNC");
    check(RESYNCS, 32'h3, "RESYNCS");
  endtask

  // Values of the wide registers, set by the host or by the unit inputs
  seq_t wide_value[NUM_WIDE];

  task automatic set_wide(int index, seq_t value);
    case (index)
      0: begin
        write(WIDE_LO[0], value[31:0]);
        write(WIDE_LO[0] + 12'h4, value[63:32]);
      end
      1: begin
        write(WIDE_LO[1], value[31:0]);
        write(WIDE_LO[1] + 12'h4, value[63:32]);
      end
      2: begin
        @(negedge clk);
        next_seq <= value;
        @(negedge clk);
      end
      3: begin
        @(negedge clk);
        event_seq <= value;
        @(negedge clk);
      end
      default: begin
        pulse_loss(value, 64'd1);
      end
    endcase
  endtask

  // The high word of a low-word read is held for exactly one high-word read,
  // and a read of another register's high word does not release it.
  task automatic wide_reads();
    for (int index = 0; index < NUM_WIDE; index++) begin
      seq_t first = {$urandom, $urandom};
      seq_t second = {~first[63:32], $urandom};
      seq_t third = {~first[63:32] ^ 32'h5A5A_0000, $urandom};
      logic [2:0] other = 3'((index + NUM_WIDE - 1) % NUM_WIDE);
      logic [11:0] lo = WIDE_LO[index];
      set_wide(index, first);
      check(lo + 12'h4, first[63:32], $sformatf("high word %03x with no low-word read", lo + 12'h4
            ));
      check(lo, first[31:0], $sformatf("low word %03x", lo));
      set_wide(index, second);
      check(WIDE_LO[other] + 12'h4, wide_value[other][63:32], "high word of another register");
      check(lo + 12'h4, first[63:32], $sformatf(
            "high word %03x held by its low-word read", lo + 12'h4));
      check(lo + 12'h4, second[63:32], $sformatf("high word %03x after its held read", lo + 12'h4));
      check(lo, second[31:0], $sformatf("low word %03x", lo));
      check(lo + 12'h4, second[63:32], $sformatf("high word %03x", lo + 12'h4));
      set_wide(index, third);
      check(lo + 12'h4, third[63:32], $sformatf("high word %03x live", lo + 12'h4));
      wide_value[index] = third;
    end
  endtask

  // Losses, saturation and what a counter clear keeps
  task automatic losses();
    write(CTRL, CTRL_ENABLE | CTRL_RECOVER | CTRL_CLEAR);
    check(GAPS_LOST, 32'h0, "GAPS_LOST after COUNTER_CLEAR");
    check(MSGS_LOST, 32'h0, "MSGS_LOST after COUNTER_CLEAR");
    check(LOST_COUNT, 32'h1, "LOST_COUNT kept by COUNTER_CLEAR");
    check(LOST_FIRST_LO, wide_value[4][31:0], "LOST_FIRST kept by COUNTER_CLEAR");
    pulse_loss(64'h0000_0007_0000_0100, 64'd5);
    check(MSGS_LOST, 32'd5, "MSGS_LOST");
    check(LOST_COUNT, 32'd5, "LOST_COUNT");
    pulse_loss(64'h0000_0007_0000_0105, (64'd1 << 33) + 64'd3);
    check(MSGS_LOST, 32'hFFFF_FFFF, "MSGS_LOST saturated by a loss of 2^33 + 3");
    check(LOST_COUNT, 32'hFFFF_FFFF, "LOST_COUNT of 2^33 + 3");
    check(LOST_FIRST_LO, 32'h0000_0105, "LOST_FIRST");
    check(LOST_FIRST_LO + 12'h4, 32'h0000_0007, "LOST_FIRST");
    write(CTRL, CTRL_ENABLE | CTRL_RECOVER | CTRL_CLEAR);
    check(MSGS_LOST, 32'h0, "MSGS_LOST after COUNTER_CLEAR");
    check(LOST_COUNT, 32'hFFFF_FFFF, "LOST_COUNT kept by COUNTER_CLEAR");
    pulse_loss(64'h10, (64'd1 << 32) + 64'd9);
    check(MSGS_LOST, 32'hFFFF_FFFF, "MSGS_LOST saturated by one loss of 2^32 + 9");
    write(CTRL, CTRL_ENABLE | CTRL_RECOVER | CTRL_CLEAR);
    pulse_loss(64'h20, 64'hFFFF_FFF0);
    check(MSGS_LOST, 32'hFFFF_FFF0, "MSGS_LOST");
    pulse_loss(64'h30, 64'h20);
    check(MSGS_LOST, 32'hFFFF_FFFF, "MSGS_LOST saturated by a sum");
    check(LOST_COUNT, 32'h20, "LOST_COUNT");
    check(GAPS_LOST, 32'd2, "GAPS_LOST");
  endtask

  // Every counter gets its own count, so a read of the wrong slot shows
  task automatic counters();
    int block_pulses[6];
    write(CTRL, CTRL_ENABLE | CTRL_RECOVER | CTRL_CLEAR);
    for (int line = 0; line < NUM_LINES; line++)
      for (int index = 0; index < NUM_LINE_CNT; index++)
        repeat (1 + line * NUM_LINE_CNT + index) pulse_line(line, index);
    foreach (block_pulses[i]) block_pulses[i] = 3 + i;
    for (int i = 0; i < 6; i++) begin
      repeat (block_pulses[i]) begin
        @(negedge clk);
        {count_recovered, count_retry, count_request, count_unknown, count_skipped, count_event} <=
            6'(1 << i);
        @(negedge clk);
        {count_recovered, count_retry, count_request, count_unknown, count_skipped, count_event} <=
            '0;
      end
    end
    repeat (SETTLE) @(negedge clk);
    for (int line = 0; line < NUM_LINES; line++)
      for (int index = 0; index < NUM_LINE_CNT; index++)
        check(LINE_CNT + 12'(32 * line + 4 * index), 32'(1 + line * NUM_LINE_CNT + index),
              $sformatf("line %0d counter %0d", line, index));
    for (int index = 0; index < NUM_LINE_CNT; index++)
      check(LINE_CNT + 12'(32 * NUM_LINES + 4 * index), 32'h0, "unmapped slot after line R");
    for (int i = 0; i < 6; i++) check(EVENTS + 12'(4 * i), 32'(block_pulses[i]), "block counter");
    check(GAPS_LOST, 32'h0, "GAPS_LOST after COUNTER_CLEAR");
  endtask

  // Status bits, the enable mask and write-one-to-clear
  task automatic interrupts();
    write(IRQ_ENABLE, 32'h0);
    check(IRQ_STATUS, 32'h7, "IRQ_STATUS after losses, drops and overflows");
    if (!stopped && irq) fail("o_irq with IRQ_ENABLE 0");
    write(IRQ_ENABLE, 32'hFFFF_FFFC);
    check(IRQ_ENABLE, 32'h4, "IRQ_ENABLE field");
    repeat (2) @(negedge clk);
    if (!stopped && !irq) fail("o_irq low with OVERFLOW set and enabled");
    write(IRQ_STATUS, 32'h4);
    check(IRQ_STATUS, 32'h3, "IRQ_STATUS after clearing OVERFLOW");
    repeat (2) @(negedge clk);
    if (!stopped && irq) fail("o_irq high with only disabled bits set");
    write(IRQ_STATUS, 32'hFFFF_FFFF);
    check(IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing every bit");
    pulse_line(2, 7);
    repeat (SETTLE) @(negedge clk);
    check(IRQ_STATUS, 32'h4, "IRQ_STATUS after an overflow");
    write(IRQ_STATUS, 32'h4);
    pulse_line(1, 6);
    repeat (SETTLE) @(negedge clk);
    check(IRQ_STATUS, 32'h2, "IRQ_STATUS after a malformed packet");
    write(IRQ_STATUS, 32'h2);
    pulse_loss(64'h40, 64'h1);
    check(IRQ_STATUS, 32'h1, "IRQ_STATUS after a loss");
    write(IRQ_ENABLE, 32'h1);
    check(IRQ_ENABLE, 32'h1, "IRQ_ENABLE");
    repeat (2) @(negedge clk);
    if (!stopped && !irq) fail("o_irq low with LOST set and enabled");
    check(STATUS, 32'h0, "STATUS");
    @(negedge clk);
    {gap_confirmed, gap_open, based} <= 3'b111;
    repeat (4) @(negedge clk);
    check(STATUS, 32'h7, "STATUS with a confirmed gap");
  endtask

  // MAIN
  initial begin
    cycle = 0;
    {awvalid, wvalid, bready, arvalid, rready} = '0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    line_count = '0;
    dup = '0;
    {based, gap_open, gap_confirmed, lost} = '0;
    {count_request, count_retry, count_recovered, count_event, count_skipped, count_unknown} = '0;
    lost_range = '0;
    next_seq = {$urandom, $urandom};
    event_seq = {$urandom, $urandom};
    wide_value[0] = '0;
    wide_value[1] = 64'd1;
    wide_value[2] = next_seq;
    wide_value[3] = event_seq;
    wide_value[4] = '0;
    repeat (8) @(negedge clk);
    rst_n <= 1'b1;
    repeat (4) @(negedge clk);

    reset_values();
    check(NEXT_SEQ_LO, next_seq[31:0], "NEXT_SEQ_LO");
    check(NEXT_SEQ_LO + 12'h4, next_seq[63:32], "NEXT_SEQ_HI");
    check(EVENT_SEQ_LO, event_seq[31:0], "EVENT_SEQ_LO");
    check(EVENT_SEQ_LO + 12'h4, event_seq[63:32], "EVENT_SEQ_HI");
    fields();
    wide_writes();
    wide_value[0] = 64'h51F0_0000_00C0_FFEE;
    wide_value[1] = 64'h3333_3333_1111_1111;
    wide_reads();
    losses();
    counters();
    interrupts();

    repeat (16) @(negedge clk);
    $display("RESULT %s errors %0d cycles %0d", errors == 0 ? "pass" : "fail", errors, cycle);
    $finish;
  end

endmodule
