// Directed unit test of qlb_ingress and qlb_cfg.
`timescale 1ns / 1ps
module tb_ingress_cfg;
  import qlb_pkg::*;

  // REGISTER OFFSETS
  localparam logic [15:0] R_ID = 16'h000, R_SIZE0 = 16'h004, R_SIZE1 = 16'h008;
  localparam logic [15:0] R_CTRL = 16'h00C, R_STATUS = 16'h010, R_IRQ_STATUS = 16'h014;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h018, R_STALE = 16'h01C, R_BOUND = 16'h020;
  localparam logic [15:0] R_BCMD_DONE = 16'h024, R_SCMD_DONE = 16'h028;
  localparam logic [15:0] R_SLIDE_STATUS = 16'h02C, R_GUARD = 16'h030;
  localparam logic [15:0] R_SLIDE_CNT = 16'h034, R_GUARD_CNT = 16'h038;
  localparam logic [15:0] R_BCMD_SEQ_LO = 16'h040, R_BCMD_SEQ_HI = 16'h044;
  localparam logic [15:0] R_BCMD_INSTR = 16'h048, R_BCMD_BASE = 16'h04C;
  localparam logic [15:0] R_BCMD_SHIFT = 16'h050, R_BCMD_PUSH = 16'h054;
  localparam logic [15:0] R_SCMD_SEQ_LO = 16'h060, R_SCMD_TARGET = 16'h068;
  localparam logic [15:0] R_SCMD_MASK = 16'h06C, R_SCMD_PUSH = 16'h070;
  localparam logic [15:0] R_PRM_STRIKE = 16'h080, R_PRM_LNK = 16'h084, R_PRM_INV = 16'h088;
  localparam logic [15:0] R_PRM_WHI = 16'h094, R_PRM_WRITE = 16'h098, R_PRM_STATE = 16'h09C;

  function automatic logic [15:0] feed_cnt(int f, int k);
    return 16'(16'h200 + 16 * f + 4 * k);
  endfunction
  function automatic logic [15:0] book_cnt(int b, int k);
    return 16'(16'h400 + 32 * b + 4 * k);
  endfunction
  localparam int FC_GAP = 0, FC_OLD = 1, FC_UNSUB = 2, FC_BAD = 3;
  localparam int BC_UNKNOWN = 0, BC_DUP = 1, BC_FULL = 2, BC_QTY = 3, BC_REJ = 4;

  localparam logic [1:0] OKAY = 2'b00, SLVERR = 2'b10;

`ifdef QLB_SMALL
  localparam logic [31:0] EXP_SIZE0 = 32'h0002_0402;
  localparam logic [31:0] EXP_SIZE1 = 32'h0040_0008;
  localparam logic [31:0] BASE_MASK = 32'hFFFF_FFF8;
`else
  localparam logic [31:0] EXP_SIZE0 = 32'h0002_0410;
  localparam logic [31:0] EXP_SIZE1 = 32'h1000_1000;
  localparam logic [31:0] BASE_MASK = 32'hFFFF_FFC0;
`endif

  // DUT
  // The testbench stands in for the order table, best and sched, and drives the
  // other count sources.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                        ev_tvalid = 1'b0;
  logic                        ev_tready;
  logic      [  EV_DATA_W-1:0] ev_tdata = '0;
  logic      [  EV_USER_W-1:0] ev_tuser = '0;
  logic      [            1:0] ev_tid = '0;
  logic                        init_done = 1'b0;
  logic      [            1:0] lvl_credit = '0;
  logic                        slot_hold = 1'b0;
  slot_t                       slot;
  logic      [  NUM_FEEDS-1:0] resync;
  logic                        bcmd_valid;
  bcmd_t                       bcmd;
  logic                        bcmd_accept;
  logic      [  NUM_FEEDS-1:0] bcmd_empty;
  cmd_done_t                   bcmd_done;
  book_vec_t                   bound;
  feed_t     [  NUM_BOOKS-1:0] book_feed;
  cnt_evt_t  [NUM_CNT_SRC-1:0] cnt;
  cnt_evt_t                    tb_cnt           [3];

  logic awvalid = 1'b0, wvalid = 1'b0, bready = 1'b0;
  logic arvalid = 1'b0, rready = 1'b0;
  logic awready, wready, bvalid, arready, rvalid;
  logic [15:0] awaddr = '0, araddr = '0;
  logic [31:0] wdata = '0, rdata;
  logic [3:0] wstrb = '0;
  logic [1:0] bresp, rresp;
  logic                      irq;

  logic                      scmd_valid;
  scmd_t                     scmd;
  logic                      scmd_accept = 1'b1;
  cmd_done_t                 scmd_done = '0;
  prm_wr_t                   prm_wr;
  logic                      prm_wr_done = 1'b0;
  logic                      prm_wr_ok = 1'b1;
  strike_t                   state_strike;
  book_vec_t                 stale = '0;

  logic        [GUARD_W-1:0] guard_slots;
  slide_stat_t               slide_stat = '0;
  logic                      slide_done = 1'b0;
  cmd_done_t                 slide_cmd_done = '0;

  assign cnt[2] = tb_cnt[0];
  assign cnt[3] = tb_cnt[1];
  assign cnt[4] = tb_cnt[2];

  qlb_ingress u_ingress (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ev_tvalid  (ev_tvalid),
      .o_ev_tready  (ev_tready),
      .i_ev_tdata   (ev_tdata),
      .i_ev_tuser   (ev_tuser),
      .i_ev_tid     (ev_tid),
      .i_init_done  (init_done),
      .i_lvl_credit (lvl_credit),
      .i_slot_hold  (slot_hold),
      .o_slot       (slot),
      .i_resync     (resync),
      .i_bcmd_valid (bcmd_valid),
      .i_bcmd       (bcmd),
      .o_bcmd_accept(bcmd_accept),
      .o_bcmd_empty (bcmd_empty),
      .o_bcmd_done  (bcmd_done),
      .o_bound      (bound),
      .o_book_feed  (book_feed),
      .o_cnt_feed   (cnt[0]),
      .o_cnt_cmd    (cnt[1])
  );

  qlb_cfg u_cfg (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axil_awvalid  (awvalid),
      .o_axil_awready  (awready),
      .i_axil_awaddr   (awaddr),
      .i_axil_wvalid   (wvalid),
      .o_axil_wready   (wready),
      .i_axil_wdata    (wdata),
      .i_axil_wstrb    (wstrb),
      .o_axil_bvalid   (bvalid),
      .i_axil_bready   (bready),
      .o_axil_bresp    (bresp),
      .i_axil_arvalid  (arvalid),
      .o_axil_arready  (arready),
      .i_axil_araddr   (araddr),
      .o_axil_rvalid   (rvalid),
      .i_axil_rready   (rready),
      .o_axil_rdata    (rdata),
      .o_axil_rresp    (rresp),
      .o_irq           (irq),
      .o_resync        (resync),
      .o_bcmd_valid    (bcmd_valid),
      .o_bcmd          (bcmd),
      .i_bcmd_accept   (bcmd_accept),
      .i_bcmd_empty    (bcmd_empty),
      .i_bcmd_done     (bcmd_done),
      .i_bound         (bound),
      .i_book_feed     (book_feed),
      .i_init_done     (init_done),
      .o_scmd_valid    (scmd_valid),
      .o_scmd          (scmd),
      .i_scmd_accept   (scmd_accept),
      .i_scmd_empty    (4'b1111),
      .i_scmd_done     (scmd_done),
      .o_prm_wr        (prm_wr),
      .i_prm_wr_done   (prm_wr_done),
      .i_prm_wr_ok     (prm_wr_ok),
      .o_state_strike  (state_strike),
      .i_state         ({20'h0ABC0, 12'(state_strike)}),
      .i_gen           ('0),
      .i_active_bank   ('0),
      .o_guard_slots   (guard_slots),
      .i_slide_stat    (slide_stat),
      .i_slide_done    (slide_done),
      .i_slot_hold     (slot_hold),
      .i_slide_cmd_done(slide_cmd_done),
      .i_stale         (stale),
      .i_cnt           (cnt)
  );

  // CHECKS
  int n_pass = 0;
  int n_fail = 0;

  task automatic check(string what, logic [63:0] got, logic [63:0] exp);
    if (got === exp) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL %s: got %0h expected %0h (t=%0t)", what, got, exp, $time);
    end
  endtask

  // MONITORS
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  slot_t  slot_q              [$];
  longint slot_cyc_q          [$];
  longint acc_cyc_q           [$];
  longint last_slot_cyc = -10;
  int     consec_slots = 0;
  bit     hold_credits = 1'b0;
  int     credit_due          [longint];
  int     slots_in_hold = 0;

  always @(posedge clk) begin
    if (rst_n && ev_tvalid && ev_tready) begin
      acc_cyc_q.push_back(cycle);
    end
    if (rst_n && slot.valid) begin
      slot_q.push_back(slot);
      slot_cyc_q.push_back(cycle);
      if (cycle == last_slot_cyc + 1) consec_slots++;
      last_slot_cyc = cycle;
      if (slot_hold) slots_in_hold++;
      credit_due[cycle+6] = 1 + int'(slot.bcmd.valid);
    end
  end

  // Accepted beats, for the reference model
  typedef struct packed {
    logic [1:0]           feed;
    logic [EV_USER_W-1:0] user;
    logic [EV_DATA_W-1:0] data;
  } beat_t;

  beat_t beat_q[$];
  int    done_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && ev_tvalid && ev_tready) begin
      beat_q.push_back('{feed: ev_tid, user: ev_tuser, data: ev_tdata});
    end
    if (rst_n && bcmd_done.valid) begin
      done_pulses++;
    end
  end

  // Port occupancy
  // Beats accepted and not yet issued sit in the issue register and the FIFO.
  // The port must be ready exactly when that leaves room in the FIFO.
  longint n_accepted = 0;
  longint n_issued = 0;
  bit     port_live = 1'b0;
  int     ready_low_cycles = 0;
  int     occupancy_checks = 0;

  always @(posedge clk) begin
    longint held;
    if (rst_n) begin
      held = n_accepted - (n_issued + longint'(slot.valid));
      if (port_live) begin
        occupancy_checks++;
        if (ev_tready !== (held != EV_FIFO_DEPTH + 1)) begin
          check($sformatf("tready with %0d beats held", held), 64'(ev_tready),
                64'(held != EV_FIFO_DEPTH + 1));
        end
        if (!ev_tready) ready_low_cycles++;
      end
      if (ev_tready) port_live = 1'b1;
      n_accepted += longint'(ev_tvalid && ev_tready);
      n_issued += longint'(slot.valid);
    end
  end

  // Slot-hold windows
  // A pulse in cycle t leaves the two cycles from max(t, p + 2) without an
  // issue, where p is the last issue before t. With a backlog the next issue
  // follows the window at once.
  longint last_issue = -100;
  longint window_start = -100;
  bit     window_open = 1'b0;
  bit     hold_strict = 1'b0;
  int     windows_seen = 0;

  always @(posedge clk) begin
    longint issued_at;
    if (rst_n) begin
      if (slot.valid) begin
        issued_at = cycle - 1;
        if (window_start >= 0 && issued_at >= window_start && issued_at <= window_start + 1) begin
          check($sformatf("no issue in the held slot from %0d", window_start), 64'(issued_at),
                64'(-1));
        end
        if (window_open && hold_strict && issued_at > window_start + 1) begin
          check("backlog issues right after the held slot", 64'(issued_at), 64'(window_start + 2));
        end
        if (issued_at > window_start + 1) window_open = 1'b0;
        last_issue = issued_at;
      end
      if (slot_hold) begin
        window_start = (cycle > last_issue + 2) ? cycle : last_issue + 2;
        window_open  = 1'b1;
        windows_seen++;
      end
    end
  end

  // No path from the event inputs to the outputs
  // In the middle of a cycle every event input is inverted and the outputs are
  // compared, then the inputs are put back before the clock edge.
  bit probe_on = 1'b0;
  int probes = 0;

  always @(negedge clk) begin
    logic                  ready_before;
    slot_t                 slot_before;
    logic                  valid_keep;
    logic  [EV_DATA_W-1:0] data_keep;
    logic  [EV_USER_W-1:0] user_keep;
    logic  [          1:0] tid_keep;
    if (probe_on) begin
      #0.2;
      ready_before = ev_tready;
      slot_before = slot;
      valid_keep = ev_tvalid;
      data_keep = ev_tdata;
      user_keep = ev_tuser;
      tid_keep = ev_tid;
      ev_tvalid = !valid_keep;
      ev_tdata = ~data_keep;
      ev_tuser = ~user_keep;
      ev_tid = ~tid_keep;
      #0.2;
      probes++;
      check("tready independent of the inputs", 64'(ev_tready !== ready_before), 64'd0);
      check("slot independent of the inputs", 64'(slot !== slot_before), 64'd0);
      ev_tvalid = valid_keep;
      ev_tdata = data_keep;
      ev_tuser = user_keep;
      ev_tid = tid_keep;
    end
  end

  // Credit return
  int owed = 0;
  always @(negedge clk) begin
    int give;
    if (credit_due.exists(cycle)) begin
      owed += credit_due[cycle];
      credit_due.delete(cycle);
    end
    give = hold_credits ? 0 : ((owed > 2) ? 2 : owed);
    owed -= give;
    lvl_credit <= 2'(give);
  end

  // DRIVERS
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic axi_write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp,
                           input logic [3:0] strb = 4'hF, input int w_first = 0);
    bit aw_done, w_done;
    @(negedge clk);
    aw_done = 0;
    w_done  = 0;
    if (w_first != 0) begin
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strb;
      repeat (w_first) begin
        @(posedge clk);
        if (wready) w_done = 1;
        @(negedge clk);
        if (w_done) wvalid = 1'b0;
      end
    end
    awvalid = 1'b1;
    awaddr  = addr;
    if (!w_done) begin
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strb;
    end
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
    end
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [1:0] exp_resp = OKAY,
                    logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axi_write(addr, data, resp, strb);
    check($sformatf("bresp of write %0h", addr), 64'(resp), 64'(exp_resp));
  endtask

  task automatic axi_read(logic [15:0] addr, output logic [31:0] data, output int lat);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready = 1'b1;
    lat = 0;
    do begin
      @(posedge clk);
      lat++;
    end while (!rvalid);
    data = rdata;
    check($sformatf("rresp of read %0h", addr), 64'(rresp), 64'(OKAY));
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic rd(logic [15:0] addr, logic [31:0] exp, logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    int lat;
    axi_read(addr, data, lat);
    check($sformatf("read %0h", addr), 64'(data & mask), 64'(exp & mask));
  endtask

  // Book-command reports reach BCMD_DONE a few cycles after the slot
  task automatic rd_bcmd_done(logic [31:0] exp);
    step(8);
    rd(R_BCMD_DONE, exp);
  endtask

  task automatic ev_set(int feed, int typ, int side, logic [31:0] instr, logic [63:0] seq,
                        logic [63:0] id = 64'h1234, logic [31:0] price = 32'd1000,
                        logic [31:0] qty = 32'd10);
    ev_tid   = 2'(feed);
    ev_tuser = {3'(typ), 1'(side), instr, seq};
    ev_tdata = {qty, price, id};
  endtask

  // One beat
  task automatic send_ev(int feed, int typ, logic [31:0] instr, logic [63:0] seq, int side = 0);
    @(negedge clk);
    ev_set(feed, typ, side, instr, seq);
    ev_tvalid = 1'b1;
    do @(posedge clk); while (!ev_tready);
    @(negedge clk);
    ev_tvalid = 1'b0;
  endtask

  task automatic wait_slots(int n, string name = "");
    int guard = 0;
    while (slot_q.size() < n && guard < 2000) begin
      step();
      guard++;
    end
    if (slot_q.size() < n) $display("waiting for %0d slots (%s), have %0d", n, name, slot_q.size());
    check("slot arrived", 64'(slot_q.size() >= n), 64'd1);
  endtask

  task automatic expect_slot(string name, int feed, logic [63:0] seq, bit seq_ok, bit apply,
                             int book, book_vec_t stale_set, bit bc_valid = 0, bit bc_ok = 0,
                             int bc_status = 0, int bc_kind = 0, int bc_book = 0, int bc_tag = 0,
                             logic [31:0] bc_base = '0, logic [SHIFT_W-1:0] bc_shift = '0);
    slot_t s;
    wait_slots(1, name);
    if (slot_q.size() == 0) return;
    s = slot_q.pop_front();
    void'(slot_cyc_q.pop_front());
    check({name, " feed"}, 64'(s.feed), 64'(feed));
    check({name, " seq"}, s.seq, seq);
    check({name, " seq_ok"}, 64'(s.seq_ok), 64'(seq_ok));
    check({name, " apply"}, 64'(s.apply), 64'(apply));
    if (apply) check({name, " book"}, 64'(s.book), 64'(book));
    check({name, " stale_set"}, 64'(s.stale_set), 64'(stale_set));
    check({name, " bcmd.valid"}, 64'(s.bcmd.valid), 64'(bc_valid));
    if (bc_valid) begin
      check({name, " bcmd.ok"}, 64'(s.bcmd.ok), 64'(bc_ok));
      check({name, " bcmd.status"}, 64'(s.bcmd.status), 64'(bc_status));
      check({name, " bcmd.kind"}, 64'(s.bcmd.kind), 64'(bc_kind));
      check({name, " bcmd.book"}, 64'(s.bcmd.book), 64'(bc_book));
      check({name, " bcmd.tag"}, 64'(s.bcmd.tag), 64'(bc_tag));
      if (bc_kind == 0) check({name, " bcmd.base"}, 64'(s.bcmd.base), 64'(bc_base));
      if (bc_kind == 2) check({name, " bcmd.shift"}, 64'($unsigned(s.bcmd.shift)), 64'(bc_shift));
    end
  endtask

  // Book-command push
  task automatic push_bcmd(int kind, bit imm, int feed, int book, int tag, logic [63:0] seq,
                           logic [31:0] instr, logic [31:0] base, logic [1:0] exp_resp);
    wr(R_BCMD_SEQ_LO, seq[31:0]);
    wr(R_BCMD_SEQ_HI, seq[63:32]);
    wr(R_BCMD_INSTR, instr);
    wr(R_BCMD_BASE, base);
    wr(R_BCMD_PUSH, {8'd0, 8'(tag), 4'd0, 4'(book), 2'd0, 2'(feed), 1'b0, imm, 2'(kind)}, exp_resp);
  endtask

  // TEST
  localparam logic [31:0] INSTR_A = 32'h0000_ABCD;
  localparam logic [31:0] INSTR_B = 32'h0000_9999;
  localparam int BK = 1;  // book used throughout (exists in both builds)
  localparam book_vec_t BKV = book_vec_t'(1 << BK);

  initial begin
    logic [1:0] resp;
    logic [31:0] data;
    int lat;
    tb_cnt[0] = '0;
    tb_cnt[1] = '0;
    tb_cnt[2] = '0;

    // RESET AND INIT
    step(5);
    rst_n = 1'b1;
    ev_set(0, 0, 0, INSTR_A, 64'd1);
    ev_tvalid = 1'b1;
    step(20);
    check("tready low before init", 64'(ev_tready), 64'd0);
    check("no slot before init", 64'(slot_q.size()), 64'd0);
    ev_tvalid = 1'b0;
    rd(R_STATUS, 32'h0000_0FF0);  // FIFOs empty, INIT_DONE 0
    init_done = 1'b1;
    step(3);
    check("tready high after init", 64'(ev_tready), 64'd1);
    rd(R_STATUS, 32'h0000_0FF1);

    // IDENTIFICATION, STAGING READ BACK, STROBES, UNMAPPED
    axi_read(R_ID, data, lat);
    check("ID", 64'(data), 64'h514C_4231);
    check("read latency at least 1", 64'(lat >= 1), 64'd1);
    rd(R_SIZE0, EXP_SIZE0);
    rd(R_SIZE1, EXP_SIZE1);
    wr(R_BCMD_SEQ_LO, 32'hAABB_CCDD);
    wr(R_BCMD_SEQ_LO, 32'h1122_3344, OKAY, 4'b0101);
    rd(R_BCMD_SEQ_LO, 32'hAA22_CC44);
    wr(R_BCMD_SHIFT, 32'hFFFF_FFFF);
    rd(R_BCMD_SHIFT, 32'h0000_1FFF);
    wr(R_SCMD_MASK, 32'hFFFF_FFFF, OKAY, 4'b0010);
    rd(R_SCMD_MASK, 32'h0000_FF00);
    wr(R_PRM_INV, 32'hFFFF_FFFF);
    rd(R_PRM_INV, 32'h3F03_FFFF);
    wr(R_PRM_STRIKE, 32'hFFFF_FFFF);
    rd(R_PRM_STRIKE, 32'h0001_0FFF);
    // W before AW
    axi_write(R_PRM_LNK, 32'hDEAD_BEEF, resp, 4'hF, 3);
    check("W-first bresp", 64'(resp), 64'(OKAY));
    rd(R_PRM_LNK, 32'hDEAD_BEEF);
    wr(16'h0F0, 32'h1234_5678);  // unmapped: ignored, OKAY
    rd(16'h0F0, 32'h0);
    rd(R_CTRL, 32'h0);
    rd(R_BCMD_PUSH, 32'h0);
    rd(16'h600, 32'h0);
    rd(16'h414, 32'h0);  // book 0, offset 20: unmapped
    rd(R_PRM_STATE, {20'h0ABC0, 12'hFFF & 12'((1 << STRIKE_W) - 1)});

    // SLIDE REGISTERS
    rd(R_GUARD, 32'd16);
    check("guard slots after reset", 64'(guard_slots), 64'd16);
    wr(R_GUARD, 32'hFFFF_FF25);
    rd(R_GUARD, 32'h0000_0025);
    check("guard slots written", 64'(guard_slots), 64'h25);
    wr(R_GUARD, 32'h0000_0000, OKAY, 4'b1110);  // byte 0 not strobed
    rd(R_GUARD, 32'h0000_0025);
    wr(R_GUARD, 32'h0000_0000);
    check("guard 0 passed on as 0", 64'(guard_slots), 64'd0);
    wr(R_GUARD, 32'h0000_0010);
    wr(R_SLIDE_STATUS, 32'hFFFF_FFFF);  // read only
    slide_stat = '{pending: book_vec_t'(2), walking: 1'b1, walk_book: book_t'(1)};
    rd(R_SLIDE_STATUS, 32'h0011_0002);
    slide_stat = '{pending: '1, walking: 1'b0, walk_book: book_t'(0)};
    rd(R_SLIDE_STATUS, 32'((1 << NUM_BOOKS) - 1));
    slide_stat = '0;
    rd(R_SLIDE_STATUS, 32'h0);
    rd(R_SLIDE_CNT, 32'h0);
    rd(R_GUARD_CNT, 32'h0);

    // SEQUENCE AND SUBSCRIPTION
    send_ev(0, 0, INSTR_A, 64'd100);  // baseline, unbound
    expect_slot("baseline unbound", 0, 64'd100, 1, 0, 0, '0);
    push_bcmd(0, 1, 0, BK, 8'h55, 64'd0, INSTR_A, 32'h0001_2345, OKAY);
    rd(R_STATUS, 32'h0000_0FE1);  // feed 0 book FIFO not empty
    send_ev(0, 0, INSTR_A, 64'd101);  // add applied first, then the event acts
    expect_slot("add then event", 0, 64'd101, 1, 1, BK, '0, 1, 1, 0, 0, BK, 8'h55,
                32'h0001_2345 & BASE_MASK);
    rd_bcmd_done(32'h8000_0055);
    rd(R_BOUND, 32'(BKV));
    rd(16'(16'h100 + 4 * BK), 32'h0000_0200);  // bound, feed 0
    send_ev(0, 1, INSTR_A, 64'd102);
    expect_slot("in order", 0, 64'd102, 1, 1, BK, '0);
    send_ev(0, 2, INSTR_A, 64'd105);  // gap: counted, book stale, accepted
    expect_slot("gap", 0, 64'd105, 1, 1, BK, BKV);
    send_ev(0, 3, INSTR_A, 64'd103);  // old
    expect_slot("old", 0, 64'd103, 0, 0, 0, '0);
    send_ev(0, 3, INSTR_A, 64'd105);  // duplicate
    expect_slot("duplicate", 0, 64'd105, 0, 0, 0, '0);
    send_ev(0, 5, INSTR_A, 64'd106);  // bad type: accepted sequence, dropped
    expect_slot("bad type", 0, 64'd106, 1, 0, 0, '0);
    send_ev(0, 4, INSTR_A, 64'd107);  // clear-book, in order again
    expect_slot("after bad type", 0, 64'd107, 1, 1, BK, '0);
    send_ev(0, 0, INSTR_B, 64'd110);  // gap and unbound: two counts
    expect_slot("gap unbound", 0, 64'd110, 1, 0, 0, BKV);
    send_ev(1, 0, INSTR_A, 64'd5);  // feed 1: own baseline, pair bound on feed 0 only
    expect_slot("feed 1 unbound", 1, 64'd5, 1, 0, 0, '0);
    step(4);
    rd(feed_cnt(0, FC_GAP), 32'd2);
    rd(feed_cnt(0, FC_OLD), 32'd2);
    rd(feed_cnt(0, FC_UNSUB), 32'd2);
    rd(feed_cnt(0, FC_BAD), 32'd1);
    rd(feed_cnt(1, FC_UNSUB), 32'd1);
    rd(feed_cnt(1, FC_GAP), 32'd0);
    rd(R_IRQ_STATUS, 32'h0000_005E);  // GAP OLD UNSUB ORDER(bad type) BCMD_DONE

    // NAMED COMMANDS AND PUSH REFUSALS
    push_bcmd(0, 0, 0, BK, 8'h66, 64'd200, INSTR_A, 32'd0, OKAY);  // add again: BOUND later
    push_bcmd(0, 0, 0, BK, 8'h67, 64'd150, INSTR_A, 32'd0, SLVERR);  // not above 200
    push_bcmd(0, 0, 0, BK, 8'h68, 64'd200, INSTR_A, 32'd0, SLVERR);  // equal
    push_bcmd(3, 1, 0, BK, 8'h69, 64'd0, INSTR_A, 32'd0, OKAY);  // immediate: no order rule
    send_ev(0, 0, INSTR_A, 64'd111);  // below 200: head waits, nothing applied
    expect_slot("named not due", 0, 64'd111, 1, 1, BK, '0);
    send_ev(0, 0, INSTR_A, 64'd250);  // gap, due: refused add, then gap marks book
    expect_slot("named refused", 0, 64'd250, 1, 1, BK, BKV, 1, 0, 1, 0, BK, 8'h66);
    rd_bcmd_done(32'h8000_0166);
    send_ev(0, 0, INSTR_A, 64'd251);  // immediate stale clear, book bound to feed 0
    expect_slot("stale clear", 0, 64'd251, 1, 1, BK, '0, 1, 1, 0, 3, BK, 8'h69);
    rd(book_cnt(BK, BC_REJ), 32'd1);
    rd(R_IRQ_STATUS, 32'h0000_0020, 32'h0000_0020);  // CMD_REJECT
    push_bcmd(1, 1, 1, BK, 8'h70, 64'd0, INSTR_A, 32'd0, OKAY);  // remove on the wrong feed
    send_ev(1, 0, INSTR_A, 64'd4);  // old on feed 1: not accepted, command waits
    expect_slot("old keeps command", 1, 64'd4, 0, 0, 0, '0);
    send_ev(1, 0, INSTR_A, 64'd6);
    expect_slot("remove wrong feed", 1, 64'd6, 1, 0, 0, '0, 1, 0, 2, 1, BK, 8'h70);
    // A slide of a bound book passes with OK and the ladder reports it
    wr(R_BCMD_SHIFT, 32'h0000_1FC0);
    push_bcmd(2, 1, 0, BK, 8'h71, 64'd0, INSTR_A, 32'd0, OKAY);
    push_bcmd(1, 1, 0, BK, 8'h72, 64'd0, INSTR_A, 32'd0, OKAY);  // remove
    begin
      automatic int pulses_before = done_pulses;
      send_ev(0, 0, INSTR_A, 64'd252);
      expect_slot("slide passes", 0, 64'd252, 1, 1, BK, '0, 1, 1, 0, 2, BK, 8'h71, '0, 13'h1FC0);
      step(4);
      check("no done pulse for a passed slide", 64'(done_pulses - pulses_before), 64'd0);
      rd_bcmd_done(32'h8000_0270);  // still the remove on the wrong feed
    end
    send_ev(0, 0, INSTR_A, 64'd253);  // removed before the event is matched
    expect_slot("remove then unbound", 0, 64'd253, 1, 0, 0, '0, 1, 1, 0, 1, BK, 8'h72);
    rd_bcmd_done(32'h8000_0072);
    rd(R_BOUND, 32'h0);
    rd(book_cnt(BK, BC_REJ), 32'd2);
    // Add, then a gap in the same slot
    push_bcmd(0, 1, 0, 0, 8'h73, 64'd0, INSTR_B, 32'h0000_0040, OKAY);
    send_ev(0, 0, INSTR_B, 64'd260);
    expect_slot("add then gap", 0, 64'd260, 1, 1, 0, book_vec_t'(1), 1, 1, 0, 0, 0, 8'h73,
                32'h0000_0040);
    // Pair bound elsewhere
    push_bcmd(0, 1, 0, BK, 8'h74, 64'd0, INSTR_B, 32'h0, OKAY);
    send_ev(0, 0, INSTR_B, 64'd261);
    expect_slot("pair bound", 0, 64'd261, 1, 1, 0, '0, 1, 0, 1, 0, BK, 8'h74);
    // Full book-command FIFO
    for (int i = 0; i < 4; i++) begin
      push_bcmd(3, 0, 2, BK, 8'h80 + i, 64'(1000 + i), INSTR_A, 32'h0, OKAY);
    end
    push_bcmd(3, 1, 2, BK, 8'h84, 64'd0, INSTR_A, 32'h0, SLVERR);
    rd(R_STATUS, 32'h0000_0FB1);

    // A command applies only to beats accepted after its push
    push_bcmd(3, 1, 3, BK, 8'h90, 64'd0, INSTR_A, 32'h0, OKAY);
    send_ev(3, 0, INSTR_A, 64'd1);
    expect_slot("feed 3 stale clear unbound", 3, 64'd1, 1, 0, 0, '0, 1, 0, 2, 3, BK, 8'h90);

    // RESYNC
    wr(R_CTRL, 32'h0000_0001);
    send_ev(0, 0, INSTR_B, 64'd7);
    expect_slot("resync baseline", 0, 64'd7, 1, 1, 0, '0);
    send_ev(0, 0, INSTR_B, 64'd6);
    expect_slot("old after resync", 0, 64'd6, 0, 0, 0, '0);
    // Byte strobes on CTRL
    wr(R_CTRL, 32'h0101_0101, OKAY, 4'b0010);
    send_ev(0, 0, INSTR_B, 64'd5);
    expect_slot("CTRL byte strobe", 0, 64'd5, 0, 0, 0, '0);
    step(4);
    rd(feed_cnt(0, FC_OLD), 32'd1);

    // COUNTERS
    @(negedge clk);
    tb_cnt[0] = '{valid: 1'b1, code: CNT_UNKNOWN, index: 4'(BK)};
    tb_cnt[1] = '{valid: 1'b1, code: CNT_UNKNOWN, index: 4'(BK)};
    tb_cnt[2] = '{valid: 1'b1, code: CNT_QTY, index: 4'(BK)};
    @(negedge clk);
    tb_cnt[0] = '0;
    tb_cnt[1] = '0;
    tb_cnt[2] = '{valid: 1'b1, code: CNT_UNKNOWN, index: 4'(BK)};
    @(negedge clk);
    tb_cnt[0] = '0;
    tb_cnt[1] = '0;
    tb_cnt[2] = '0;
    rd(book_cnt(BK, BC_UNKNOWN), 32'd3);
    rd(book_cnt(BK, BC_QTY), 32'd1);
    rd(book_cnt(0, BC_UNKNOWN), 32'd0);
    wr(R_CTRL, 32'h0000_0100);
    rd(book_cnt(BK, BC_UNKNOWN), 32'd0);
    rd(feed_cnt(0, FC_GAP), 32'd0);
    // Count in the cycle of the clear pulse
    fork
      begin
        wr(R_CTRL, 32'h0000_0100);
      end
      begin
        @(negedge clk);
        while (!(u_cfg.write_go && (u_cfg.aw_addr_r == 14'(R_CTRL >> 2)))) @(negedge clk);
        @(negedge clk);  // cycle in which the pulse is high
        check("clear pulse cycle", 64'(u_cfg.counter_clear_r), 64'd1);
        tb_cnt[0] = '{valid: 1'b1, code: CNT_FULL, index: 4'(BK)};
        @(negedge clk);
        tb_cnt[0] = '{valid: 1'b1, code: CNT_DUP_ADD, index: 4'(BK)};
        @(negedge clk);
        tb_cnt[0] = '0;
      end
    join
    rd(book_cnt(BK, BC_FULL), 32'd0);  // count with clear: 0
    rd(book_cnt(BK, BC_DUP), 32'd1);  // count after the clear: kept

    // INTERRUPTS
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    rd(R_IRQ_STATUS, 32'h0);
    check("irq low", 64'(irq), 64'd0);
    wr(R_IRQ_ENABLE, 32'h0000_0001);
    rd(R_IRQ_ENABLE, 32'h0000_0001);
    @(negedge clk);
    stale = book_vec_t'(1);
    step(3);
    check("irq on stale", 64'(irq), 64'd1);
    rd(R_STALE, 32'h1);
    rd(R_IRQ_STATUS, 32'h0000_0001);
    wr(R_IRQ_STATUS, 32'h0000_0001, OKAY, 4'b0010);  // byte 0 not strobed: no clear
    rd(R_IRQ_STATUS, 32'h0000_0001);
    wr(R_IRQ_STATUS, 32'h0000_0001);
    step(2);
    check("irq cleared", 64'(irq), 64'd0);
    stale = '0;

    // SCHED PUSH AND PARAMETER WRITE
    wr(R_SCMD_TARGET, 32'h0000_0001);
    scmd_accept = 1'b0;
    wr(R_SCMD_PUSH, 32'h0000_0003, SLVERR);  // add block refused by the unit
    scmd_accept = 1'b1;
    check("scmd block in upper bits", 64'(scmd.strike), 64'(strike_t'(1 << BSTRIKE_W)));
    wr(R_SCMD_TARGET, 32'h0000_0002);
    wr(R_SCMD_PUSH, 32'h0042_0131, OKAY);  // add strike, feed 3, book 1, tag 0x42
    check("scmd kind", 64'(scmd.kind), 64'd1);
    check("scmd feed", 64'(scmd.feed), 64'd3);
    check("scmd book", 64'(scmd.book), 64'd1);
    check("scmd tag", 64'(scmd.tag), 64'h42);
    check("scmd strike", 64'(scmd.strike), 64'(strike_t'(2)));
    wr(R_PRM_WHI, 32'h1357_9BDF);
    fork
      wr(R_PRM_WRITE, 32'h0000_0003, SLVERR);
      begin
        while (!prm_wr.valid) @(negedge clk);
        check("prm valid", 64'(prm_wr.valid), 64'd1);
        check("prm write_prm", 64'(prm_wr.write_prm), 64'd1);
        check("prm write_win", 64'(prm_wr.write_win), 64'd1);
        check("prm win.hi", 64'(prm_wr.win.hi), 64'h1357_9BDF);
        check("prm ln_k", 64'($unsigned(prm_wr.prm.ln_k)), 64'hDEAD_BEEF);
        step(10);
        check("prm held", 64'(prm_wr.valid), 64'd1);
        prm_wr_ok   = 1'b0;
        prm_wr_done = 1'b1;
        step();
        prm_wr_done = 1'b0;
        prm_wr_ok   = 1'b1;
      end
    join
    check("prm released", 64'(prm_wr.valid), 64'd0);
    @(negedge clk);
    scmd_done = '{valid: 1'b1, tag: 8'h42, status: CMD_ST_OWNER};
    @(negedge clk);
    scmd_done = '0;
    rd(R_SCMD_DONE, 32'h8000_0642);
    rd(R_IRQ_STATUS, 32'h0000_00A0, 32'h0000_00A0);  // CMD_REJECT, SCMD_DONE

    // THROUGHPUT AND LATENCY
    slot_q.delete();
    slot_cyc_q.delete();
    acc_cyc_q.delete();
    wr(R_CTRL, 32'h0000_0004);  // resync feed 2
    begin
      bit fell = 0;
      consec_slots = 0;
      for (int i = 0; i < 60; i++) begin
        @(negedge clk);
        ev_set(2, 0, 0, INSTR_A, 64'(5000 + i));
        ev_tvalid = 1'b1;
        @(posedge clk);
        if (!ev_tready) fell = 1;
        @(negedge clk);
        ev_tvalid = 1'b0;
        @(posedge clk);
        if (!ev_tready) fell = 1;
      end
      check("tready never fell at 1/2", 64'(fell), 64'd0);
      wait_slots(60);
      check("slot count at 1/2", 64'(slot_q.size()), 64'd60);
      for (int i = 0; i < 60 && i < slot_q.size(); i++) begin
        check("latency 2", 64'(slot_cyc_q[i] - acc_cyc_q[i]), 64'd2);
        check("1/2 seq", slot_q[i].seq, 64'(5000 + i));
        check("1/2 seq_ok", 64'(slot_q[i].seq_ok), 64'd1);
      end
      check("no consecutive slots", 64'(consec_slots), 64'd0);
    end

    // BURST OF 16
    slot_q.delete();
    slot_cyc_q.delete();
    acc_cyc_q.delete();
    begin
      int lowc = 0;
      for (int i = 0; i < 16; i++) begin
        @(negedge clk);
        ev_set(2, 0, 0, INSTR_A, 64'(6000 + i));
        ev_tvalid = 1'b1;
        @(posedge clk);
        if (!ev_tready) lowc++;
      end
      @(negedge clk);
      ev_tvalid = 1'b0;
      check("burst of 16 absorbed", 64'(lowc), 64'd0);
      wait_slots(16);
      step(4);
      check("burst slots", 64'(slot_q.size()), 64'd16);
      for (int i = 1; i < slot_q.size(); i++) begin
        check("burst spacing", 64'(slot_cyc_q[i] - slot_cyc_q[i-1]), 64'd2);
        check("burst order", slot_q[i].seq, 64'(6000 + i));
      end
    end

    // LEVEL CREDITS
    // With no credits returned the gate stops after LVL_FIFO_DEPTH slots, and
    // tready falls once the FIFO and the skid buffer are full.
    slot_q.delete();
    slot_cyc_q.delete();
    acc_cyc_q.delete();
    step(20);
    hold_credits = 1'b1;
    begin
      int sent = 0;
      fork
        begin
          for (int i = 0; i < 40; i++) begin
            send_ev(2, 0, INSTR_A, 64'(7000 + i));
            sent++;
          end
        end
        begin
          step(150);
        end
      join_any
      check("slots stop at credit depth", 64'(slot_q.size()), 64'(LVL_FIFO_DEPTH));
      check("tready low when full", 64'(ev_tready), 64'd0);
      check("beats taken: slots + FIFO + skid", 64'(acc_cyc_q.size()),
            64'(LVL_FIFO_DEPTH + EV_FIFO_DEPTH + 1));
      hold_credits = 1'b0;
      wait fork;
      wait_slots(40);
      step(10);
      check("all slots after release", 64'(slot_q.size()), 64'd40);
      for (int i = 0; i < slot_q.size(); i++) begin
        check("credit order", slot_q[i].seq, 64'(7000 + i));
      end
    end

    // COMMAND PUSHED WHILE A BEAT WAITS
    // The beat waits for a level credit, and the command applies to the next
    // beat of its feed.
    slot_q.delete();
    slot_cyc_q.delete();
    step(20);
    hold_credits = 1'b1;
    for (int i = 0; i < LVL_FIFO_DEPTH; i++) begin
      send_ev(2, 0, INSTR_A, 64'(7040 + i));
    end
    wait_slots(LVL_FIFO_DEPTH, "credits used up");
    send_ev(3, 0, INSTR_A, 64'd2);
    push_bcmd(3, 1, 3, BK, 8'h91, 64'd0, INSTR_A, 32'h0, OKAY);
    step(10);
    check("no slot without credits", 64'(slot_q.size()), 64'(LVL_FIFO_DEPTH));
    hold_credits = 1'b0;
    repeat (LVL_FIFO_DEPTH) begin
      void'(slot_q.pop_front());
      void'(slot_cyc_q.pop_front());
    end
    expect_slot("beat before push", 3, 64'd2, 1, 0, 0, '0);
    send_ev(3, 0, INSTR_A, 64'd3);
    expect_slot("beat after push", 3, 64'd3, 1, 0, 0, '0, 1, 0, 2, 3, BK, 8'h91);

    // A GAP MARKS EVERY BOOK OF THE FEED
    // Books 0 and 1 are bound to feed 0. A gap on an event for book 0, or for
    // an unbound instrument, marks both in the slot.
    step(10);
    slot_q.delete();
    slot_cyc_q.delete();
    push_bcmd(0, 1, 0, BK, 8'hA0, 64'd0, INSTR_A, 32'h0, OKAY);
    wr(R_CTRL, 32'h0000_000F);
    send_ev(0, 0, INSTR_B, 64'd100);
    expect_slot("bind book 1", 0, 64'd100, 1, 1, 0, '0, 1, 1, 0, 0, BK, 8'hA0, 32'h0);
    rd(R_BOUND, 32'h3);
    send_ev(0, 1, INSTR_B, 64'd105);
    expect_slot("gap on book 0", 0, 64'd105, 1, 1, 0, book_vec_t'(3));
    send_ev(0, 1, INSTR_A, 64'd106);
    expect_slot("in order on book 1", 0, 64'd106, 1, 1, BK, '0);
    send_ev(0, 0, 32'h0000_7777, 64'd110);
    expect_slot("gap on unbound instrument", 0, 64'd110, 1, 0, 0, book_vec_t'(3));
    send_ev(0, 6, INSTR_A, 64'd120);
    expect_slot("gap on bad type", 0, 64'd120, 1, 0, 0, book_vec_t'(3));
    send_ev(1, 0, INSTR_A, 64'd40);
    expect_slot("feed 1 baseline", 1, 64'd40, 1, 0, 0, '0);
    send_ev(1, 0, INSTR_A, 64'd45);
    expect_slot("gap on a feed without books", 1, 64'd45, 1, 0, 0, '0);

    // A DROPPED SEQUENCE CARRIES NO COMMAND
    push_bcmd(3, 1, 0, BK, 8'hA1, 64'd0, INSTR_A, 32'h0, OKAY);
    send_ev(0, 1, INSTR_A, 64'd120);
    expect_slot("duplicate", 0, 64'd120, 0, 0, 0, '0);
    send_ev(0, 1, INSTR_B, 64'd101);
    expect_slot("old", 0, 64'd101, 0, 0, 0, '0);
    rd(R_STATUS, 32'h0, 32'h0000_0010);  // command still queued
    send_ev(0, 1, INSTR_A, 64'd121);
    expect_slot("command after the drops", 0, 64'd121, 1, 1, BK, '0, 1, 1, 0, 3, BK, 8'hA1);
    rd_bcmd_done(32'h8000_00A1);

    // SLIDES
    // A slide of a book bound to the feed leaves with OK and no report, an
    // unbound one is refused and reported here. Both take the credit of a
    // command beat.
    begin
      int pulses_before;
      int refused_before;
      logic [31:0] data_unused;
      int lat_unused;
      axi_read(book_cnt(BK, BC_REJ), data_unused, lat_unused);
      refused_before = int'(data_unused);
      pulses_before  = done_pulses;
      wr(R_BCMD_SHIFT, 32'h0000_0080);
      push_bcmd(2, 1, 0, BK, 8'hB0, 64'd0, INSTR_A, 32'h0, OKAY);
      send_ev(0, 0, INSTR_A, 64'd122);
      expect_slot("bound slide", 0, 64'd122, 1, 1, BK, '0, 1, 1, 0, 2, BK, 8'hB0, '0, 13'h0080);
      step(4);
      check("bound slide not reported", 64'(done_pulses - pulses_before), 64'd0);
      rd_bcmd_done(32'h8000_00A1);
      rd(book_cnt(BK, BC_REJ), 32'(refused_before));
      push_bcmd(2, 1, 1, BK, 8'hB1, 64'd0, INSTR_A, 32'h0, OKAY);
      send_ev(1, 0, INSTR_A, 64'd46);
      expect_slot("unbound slide", 1, 64'd46, 1, 0, 0, '0, 1, 0, 2, 2, BK, 8'hB1, '0, 13'h0080);
      step(4);
      check("unbound slide reported", 64'(done_pulses - pulses_before), 64'd1);
      rd_bcmd_done(32'h8000_02B1);
      rd(book_cnt(BK, BC_REJ), 32'(refused_before + 1));
    end

    // Credits with slides queued. The gate needs two credits while its feed
    // has a command waiting and takes two for a slot that carries one.
    slot_q.delete();
    slot_cyc_q.delete();
    step(20);
    hold_credits = 1'b1;
    begin
      int credits = LVL_FIFO_DEPTH;
      int queued = BCMD_FIFO_DEPTH;
      int expect_slots = 0;
      while (credits >= ((queued > 0) ? 2 : 1)) begin
        credits -= (queued > 0) ? 2 : 1;
        if (queued > 0) queued--;
        expect_slots++;
      end
      for (int i = 0; i < BCMD_FIFO_DEPTH; i++) begin
        push_bcmd(2, 1, 0, BK, 8'hC0 + i, 64'd0, INSTR_A, 32'h0, OKAY);
      end
      for (int i = 0; i < 20; i++) begin
        send_ev(0, 1, INSTR_A, 64'(123 + i));
      end
      step(40);
      check("slots with slides queued, credits held", 64'(slot_q.size()), 64'(expect_slots));
      for (int i = 0; i < slot_q.size(); i++) begin
        check("slide rides its slot", 64'(slot_q[i].bcmd.valid), 64'(i < BCMD_FIFO_DEPTH));
        if (i < BCMD_FIFO_DEPTH) begin
          check("queued slide tag", 64'(slot_q[i].bcmd.tag), 64'(8'hC0 + i));
          check("queued slide ok", 64'(slot_q[i].bcmd.ok), 64'd1);
        end
      end
      hold_credits = 1'b0;
      wait_slots(20, "after the credits return");
      step(10);
      check("all slots after the credits return", 64'(slot_q.size()), 64'd20);
    end

    // SLOT HOLD
    // Idle pipeline: a beat in the issue register when the pulse comes waits
    // one slot.
    slot_q.delete();
    slot_cyc_q.delete();
    acc_cyc_q.delete();
    step(20);
    @(negedge clk);
    ev_set(2, 0, 0, INSTR_A, 64'd7100);
    ev_tvalid = 1'b1;
    @(negedge clk);
    check("beat taken", 64'(acc_cyc_q.size()), 64'd1);
    ev_tvalid = 1'b0;
    slot_hold = 1'b1;
    @(negedge clk);
    slot_hold = 1'b0;
    wait_slots(1, "held beat");
    check("held beat waits one slot", 64'(slot_cyc_q[0] - acc_cyc_q[0]), 64'd4);
    // A pulse with nothing waiting leaves no trace
    slot_q.delete();
    slot_cyc_q.delete();
    acc_cyc_q.delete();
    @(negedge clk);
    slot_hold = 1'b1;
    @(negedge clk);
    slot_hold = 1'b0;
    step(4);
    send_ev(2, 0, INSTR_A, 64'd7101);
    wait_slots(1, "beat after an idle hold");
    check("latency after an idle hold", 64'(slot_cyc_q[0] - acc_cyc_q[0]), 64'd2);
    // Backlog: each pulse stretches one gap between slots from 2 to 4 cycles
    slot_q.delete();
    slot_cyc_q.delete();
    acc_cyc_q.delete();
    step(10);
    hold_strict = 1'b1;
    begin
      int long_gaps = 0;
      int bad_gaps = 0;
      automatic int windows_before = windows_seen;
      fork
        begin
          for (int i = 0; i < 24; i++) begin
            @(negedge clk);
            ev_set(2, 0, 0, INSTR_A, 64'(7102 + i));
            ev_tvalid = 1'b1;
            @(posedge clk);
          end
          @(negedge clk);
          ev_tvalid = 1'b0;
        end
        begin
          step(9);
          repeat (3) begin
            @(negedge clk);
            slot_hold = 1'b1;
            @(negedge clk);
            slot_hold = 1'b0;
            step(5);
          end
        end
      join
      wait_slots(24, "backlog");
      step(4);
      for (int i = 1; i < slot_cyc_q.size(); i++) begin
        if (slot_cyc_q[i] - slot_cyc_q[i-1] == 4) long_gaps++;
        else if (slot_cyc_q[i] - slot_cyc_q[i-1] != 2) bad_gaps++;
      end
      check("held slots in the backlog", 64'(long_gaps), 64'd3);
      check("other gaps in the backlog", 64'(bad_gaps), 64'd0);
      check("pulses seen", 64'(windows_seen - windows_before), 64'd3);
      for (int i = 0; i < slot_q.size(); i++) begin
        check("backlog order", slot_q[i].seq, 64'(7102 + i));
      end
    end
    hold_strict = 1'b0;
    rd(R_GUARD_CNT, 32'd5);

    // RANDOM PORT TRAFFIC
    // Beats with bubbles and back-to-back runs on every feed, checked against
    // a model of the sequence check and the subscriptions. Bursts fill the
    // FIFO, slot-hold pulses come at random, and the port is probed for paths
    // from the inputs to the outputs in every cycle.
    step(20);
    slot_q.delete();
    slot_cyc_q.delete();
    acc_cyc_q.delete();
    beat_q.delete();
    wr(R_CTRL, 32'h0000_000F);
    begin
      localparam int NUM_BEATS = 1500;
      logic         [63:0] last_seq                      [NUM_FEEDS];
      logic         [63:0] model_expected                [NUM_FEEDS];
      bit                  model_baseline                [NUM_FEEDS];
      logic         [31:0] instr_pool                    [        3];
      int                  sent = 0;
      automatic int        low_before = ready_low_cycles;
      automatic int        windows_before = windows_seen;
      int                  gaps = 0;
      int                  drops = 0;
      int                  applied = 0;
      bit                  done = 1'b0;
      instr_pool[0] = INSTR_A;
      instr_pool[1] = INSTR_B;
      instr_pool[2] = 32'h0000_5555;
      for (int f = 0; f < NUM_FEEDS; f++) begin
        last_seq[f] = {32'(f + 1), 32'hFFFF_FFF0};
        model_baseline[f] = 1'b1;
        model_expected[f] = '0;
      end
      probe_on = 1'b1;
      fork
        begin
          bit accepted = 1'b1;
          int rate = 100;
          for (int c = 0; sent < NUM_BEATS; c++) begin
            @(negedge clk);
            if (c % 64 == 0) rate = (rate == 100) ? 35 : 100;
            if (accepted || !ev_tvalid) begin
              if ($urandom_range(99) < rate) begin
                automatic int f = $urandom_range(NUM_FEEDS - 1);
                automatic int r = $urandom_range(99);
                automatic logic [63:0] seq;
                if (r < 70) seq = last_seq[f] + 1;
                else if (r < 82) seq = last_seq[f] + 64'($urandom_range(5, 2));
                else seq = last_seq[f] - 64'($urandom_range(2));
                if (seq > last_seq[f]) last_seq[f] = seq;
                ev_tid = 2'(f);
                ev_tuser = {
                  3'(($urandom_range(99) < 85) ? $urandom_range(4) : $urandom_range(7, 5)),
                  1'($urandom_range(1)),
                  instr_pool[$urandom_range(2)],
                  seq
                };
                ev_tdata = {$urandom, $urandom, $urandom, $urandom};
                ev_tvalid = 1'b1;
              end else begin
                ev_tvalid = 1'b0;
              end
            end
            @(posedge clk);
            accepted = ev_tvalid && ev_tready;
            if (accepted) sent++;
          end
          @(negedge clk);
          ev_tvalid = 1'b0;
          done = 1'b1;
        end
        begin
          while (!done) begin
            step($urandom_range(24, 3));
            if (!done) begin
              slot_hold = 1'b1;
              @(negedge clk);
              slot_hold = 1'b0;
            end
          end
        end
      join
      probe_on = 1'b0;
      wait_slots(NUM_BEATS, "random traffic");
      step(10);
      check("random slots", 64'(slot_q.size()), 64'(NUM_BEATS));
      check("random beats seen", 64'(beat_q.size()), 64'(NUM_BEATS));
      for (int i = 0; i < NUM_BEATS && i < slot_q.size() && i < beat_q.size(); i++) begin
        automatic beat_t b = beat_q[i];
        automatic slot_t s = slot_q[i];
        automatic int f = int'(b.feed);
        automatic logic [63:0] seq = b.user[63:0];
        automatic logic [31:0] instr = b.user[95:64];
        automatic int typ = int'(b.user[99:97]);
        automatic bit ok;
        automatic bit gap;
        automatic bit bound;
        automatic int book;
        automatic book_vec_t stale_exp;
        ok = model_baseline[f] || (seq >= model_expected[f]);
        gap = !model_baseline[f] && (seq > model_expected[f]);
        model_baseline[f] = 1'b0;
        if (ok) model_expected[f] = seq + 1;
        bound = (f == 0) && ((instr == INSTR_A) || (instr == INSTR_B));
        book = (instr == INSTR_A) ? BK : 0;
        stale_exp = gap ? book_vec_t'(3) : '0;
        if (f != 0) stale_exp = '0;
        gaps += int'(gap);
        drops += int'(!ok);
        applied += int'(ok && bound && typ <= 4);
        check($sformatf("random %0d feed", i), 64'(s.feed), 64'(f));
        check($sformatf("random %0d seq", i), s.seq, seq);
        check($sformatf("random %0d seq_ok", i), 64'(s.seq_ok), 64'(ok));
        check($sformatf("random %0d apply", i), 64'(s.apply), 64'(ok && bound && typ <= 4));
        if (s.apply) check($sformatf("random %0d book", i), 64'(s.book), 64'(book));
        check($sformatf("random %0d stale_set", i), 64'(s.stale_set), 64'(stale_exp));
        check($sformatf("random %0d type", i), 64'(s.ev_type), 64'(typ));
        check($sformatf("random %0d side", i), 64'(s.side), 64'(b.user[96]));
        check($sformatf("random %0d order ID", i), s.order_id, b.data[63:0]);
        check($sformatf("random %0d price", i), 64'(s.price), 64'(b.data[95:64]));
        check($sformatf("random %0d quantity", i), 64'(s.qty), 64'(b.data[127:96]));
        check($sformatf("random %0d no command", i), 64'(s.bcmd.valid), 64'd0);
      end
      for (int i = 1; i < slot_cyc_q.size(); i++) begin
        if (slot_cyc_q[i] - slot_cyc_q[i-1] < 2) begin
          check("random slot spacing", 64'(slot_cyc_q[i] - slot_cyc_q[i-1]), 64'd2);
        end
      end
      check("random traffic filled the FIFO", 64'(ready_low_cycles > low_before), 64'd1);
      check("random traffic saw pulses", 64'(windows_seen > windows_before), 64'd1);
      check("random traffic probed", 64'(probes > NUM_BEATS), 64'd1);
      $display("random: %0d beats, %0d gaps, %0d dropped, %0d applied", NUM_BEATS, gaps, drops,
               applied);
      $display("random: %0d pulses, %0d cycles not ready, %0d probes",
               windows_seen - windows_before, ready_low_cycles - low_before, probes);
    end
    check("occupancy checked", 64'(occupancy_checks > 1000), 64'd1);

    // SLIDE COUNTS AND REPORTS FROM THE LADDER
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    rd(R_IRQ_ENABLE, 32'h0000_01FF);
    wr(R_IRQ_ENABLE, 32'h0000_0100);
    rd(R_IRQ_STATUS, 32'h0);
    repeat (3) begin
      @(negedge clk);
      slide_done = 1'b1;
      @(negedge clk);
      slide_done = 1'b0;
      step(2);
    end
    rd(R_SLIDE_CNT, 32'd3);
    rd(R_IRQ_STATUS, 32'h0000_0100);
    check("irq on slide done", 64'(irq), 64'd1);
    wr(R_IRQ_STATUS, 32'h0000_0100);
    step(2);
    check("irq cleared", 64'(irq), 64'd0);
    wr(R_IRQ_ENABLE, 32'h0);
    wr(R_CTRL, 32'h0000_0100);
    rd(R_SLIDE_CNT, 32'd0);
    rd(R_GUARD_CNT, 32'd0);
    // Counts in the cycle of the clear pulse are lost, later ones kept
    fork
      begin
        wr(R_CTRL, 32'h0000_0100);
      end
      begin
        @(negedge clk);
        while (!(u_cfg.write_go && (u_cfg.aw_addr_r == 14'(R_CTRL >> 2)))) @(negedge clk);
        @(negedge clk);
        check("clear pulse cycle", 64'(u_cfg.counter_clear_r), 64'd1);
        slide_done = 1'b1;
        slot_hold  = 1'b1;
        @(negedge clk);
        slide_done = 1'b0;
        slot_hold  = 1'b0;
        @(negedge clk);
        slide_done = 1'b1;
        @(negedge clk);
        slide_done = 1'b0;
      end
    join
    rd(R_SLIDE_CNT, 32'd1);
    rd(R_GUARD_CNT, 32'd0);

    // Slide reports alone
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    @(negedge clk);
    slide_cmd_done = '{valid: 1'b1, tag: 8'hD0, status: CMD_ST_OK};
    @(negedge clk);
    slide_cmd_done = '0;
    rd_bcmd_done(32'h8000_00D0);
    rd(R_IRQ_STATUS, 32'h0000_0040);
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    @(negedge clk);
    slide_cmd_done = '{valid: 1'b1, tag: 8'hD1, status: CMD_ST_SLIDE_BEST};
    @(negedge clk);
    slide_cmd_done = '0;
    rd_bcmd_done(32'h8000_03D1);
    rd(R_IRQ_STATUS, 32'h0000_0060);
    // Slot order. The testbench reports a passed slide as the ladder does,
    // five cycles after its slot enters the order table. A stale clear in the
    // next slot is the later command and BCMD_DONE must show it.
    wr(R_CTRL, 32'h0000_0001);
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    push_bcmd(2, 1, 0, BK, 8'hD2, 64'd0, INSTR_A, 32'h0, OKAY);
    push_bcmd(3, 1, 0, BK, 8'hD3, 64'd0, INSTR_A, 32'h0, OKAY);
    fork
      begin
        send_ev(0, 1, INSTR_A, 64'd500);
        send_ev(0, 1, INSTR_A, 64'd501);
      end
      begin
        do @(posedge clk); while (!(slot.valid && slot.bcmd.valid && slot.bcmd.kind == BCMD_SLIDE));
        check("slide passed for the ladder", 64'(slot.bcmd.ok), 64'd1);
        repeat (4) @(posedge clk);
        #0.1;
        slide_cmd_done = '{valid: 1'b1, tag: 8'hD2, status: CMD_ST_SLIDE_BUSY};
        @(posedge clk);
        #0.1;
        slide_cmd_done = '0;
      end
    join
    step(10);
    rd_bcmd_done(32'h8000_00D3);
    rd(R_IRQ_STATUS, 32'h0000_0060, 32'h0000_0060);  // BCMD_DONE, and CMD_REJECT from the slide

    irq_clear_meets_set();
    stale_read_back();

    step(20);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  initial begin
    #200000;
    $display("TIMEOUT");
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

  // IRQ CLEAR MEETS A SET
  // The set is timed on the register file's write strobe, because the ports
  // do not show in which cycle an AXI4-Lite write takes effect.
  localparam int SOURCE_SLIDE = 0, SOURCE_SCMD = 1;

  task automatic pulse_irq_source(int source);
    if (source == SOURCE_SLIDE) slide_done = 1'b1;
    else scmd_done = '{valid: 1'b1, tag: 8'h5A, status: CMD_ST_OK};
    @(negedge clk);
    slide_done = 1'b0;
    scmd_done  = '0;
  endtask

  task automatic clear_against_set(logic [31:0] clear, int source, int delay);
    fork
      wr(R_IRQ_STATUS, clear);
      begin
        @(negedge clk);
        while (!(u_cfg.write_go && (u_cfg.aw_addr_r == 14'(R_IRQ_STATUS >> 2)))) @(negedge clk);
        repeat (delay) @(negedge clk);
        pulse_irq_source(source);
      end
    join
    step(2);
  endtask

  task automatic irq_clear_meets_set();
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(R_IRQ_ENABLE, 32'h0000_0180);
    rd(R_IRQ_STATUS, 32'h0);
    check("irq low before the collisions", 64'(irq), 64'd0);

    clear_against_set(32'h0000_0100, SOURCE_SLIDE, 0);
    rd(R_IRQ_STATUS, 32'h0000_0100);
    check("irq kept by a set in the clear cycle", 64'(irq), 64'd1);
    wr(R_IRQ_STATUS, 32'h0000_0100);
    step(2);
    rd(R_IRQ_STATUS, 32'h0);
    check("irq low after a clear alone", 64'(irq), 64'd0);

    clear_against_set(32'h0000_01FF, SOURCE_SCMD, 0);
    rd(R_IRQ_STATUS, 32'h0000_0080);
    check("irq kept by SCMD_DONE in the clear cycle", 64'(irq), 64'd1);
    wr(R_IRQ_STATUS, 32'h0000_01FF);

    clear_against_set(32'h0000_01FF, SOURCE_SLIDE, 1);
    rd(R_IRQ_STATUS, 32'h0000_0100);
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(R_IRQ_ENABLE, 32'h0);
  endtask

  // STALE READ BACK
  // Both patterns are read, so STALE is seen to differ from BOUND at least once
  task automatic stale_read_back();
    book_vec_t pattern[2];
    pattern[0] = '1;
    pattern[1] = book_vec_t'(32'h0000_5A5A);
    foreach (pattern[i]) begin
      @(negedge clk);
      stale = pattern[i];
      step(2);
      rd(R_STALE, 32'(pattern[i]));
    end
    @(negedge clk);
    stale = '0;
    step(2);
    rd(R_STALE, 32'h0);
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

endmodule
