// Directed unit test of qlb_ingress and qlb_cfg.
`timescale 1ns / 1ps
module tb_ingress_cfg;
  import qlb_pkg::*;

  // REGISTER OFFSETS
  localparam logic [15:0] R_ID = 16'h000, R_SIZE0 = 16'h004, R_SIZE1 = 16'h008;
  localparam logic [15:0] R_CTRL = 16'h00C, R_STATUS = 16'h010, R_IRQ_STATUS = 16'h014;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h018, R_STALE = 16'h01C, R_BOUND = 16'h020;
  localparam logic [15:0] R_BCMD_DONE = 16'h024, R_SCMD_DONE = 16'h028;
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
  logic      irq;

  logic      scmd_valid;
  scmd_t     scmd;
  logic      scmd_accept = 1'b1;
  cmd_done_t scmd_done = '0;
  prm_wr_t   prm_wr;
  logic      prm_wr_done = 1'b0;
  logic      prm_wr_ok = 1'b1;
  strike_t   state_strike;
  book_vec_t stale = '0;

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
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .o_irq         (irq),
      .o_resync      (resync),
      .o_bcmd_valid  (bcmd_valid),
      .o_bcmd        (bcmd),
      .i_bcmd_accept (bcmd_accept),
      .i_bcmd_empty  (bcmd_empty),
      .i_bcmd_done   (bcmd_done),
      .i_bound       (bound),
      .i_book_feed   (book_feed),
      .i_init_done   (init_done),
      .o_scmd_valid  (scmd_valid),
      .o_scmd        (scmd),
      .i_scmd_accept (scmd_accept),
      .i_scmd_empty  (4'b1111),
      .i_scmd_done   (scmd_done),
      .o_prm_wr      (prm_wr),
      .i_prm_wr_done (prm_wr_done),
      .i_prm_wr_ok   (prm_wr_ok),
      .o_state_strike(state_strike),
      .i_state       ({20'h0ABC0, 12'(state_strike)}),
      .i_gen         ('0),
      .i_active_bank ('0),
      .i_stale       (stale),
      .i_cnt         (cnt)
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
                             logic [31:0] bc_base = '0);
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

    // SEQUENCE AND SUBSCRIPTION
    send_ev(0, 0, INSTR_A, 64'd100);  // baseline, unbound
    expect_slot("baseline unbound", 0, 64'd100, 1, 0, 0, '0);
    push_bcmd(0, 1, 0, BK, 8'h55, 64'd0, INSTR_A, 32'h0001_2345, OKAY);
    rd(R_STATUS, 32'h0000_0FE1);  // feed 0 book FIFO not empty
    send_ev(0, 0, INSTR_A, 64'd101);  // add applied first, then the event acts
    expect_slot("add then event", 0, 64'd101, 1, 1, BK, '0, 1, 1, 0, 0, BK, 8'h55,
                32'h0001_2345 & BASE_MASK);
    rd(R_BCMD_DONE, 32'h8000_0055);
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
    rd(R_BCMD_DONE, 32'h8000_0166);
    send_ev(0, 0, INSTR_A, 64'd251);  // immediate stale clear, book bound to feed 0
    expect_slot("stale clear", 0, 64'd251, 1, 1, BK, '0, 1, 1, 0, 3, BK, 8'h69);
    rd(book_cnt(BK, BC_REJ), 32'd1);
    rd(R_IRQ_STATUS, 32'h0000_0020, 32'h0000_0020);  // CMD_REJECT
    push_bcmd(1, 1, 1, BK, 8'h70, 64'd0, INSTR_A, 32'd0, OKAY);  // remove on the wrong feed
    send_ev(1, 0, INSTR_A, 64'd4);  // old on feed 1: not accepted, command waits
    expect_slot("old keeps command", 1, 64'd4, 0, 0, 0, '0);
    send_ev(1, 0, INSTR_A, 64'd6);
    expect_slot("remove wrong feed", 1, 64'd6, 1, 0, 0, '0, 1, 0, 2, 1, BK, 8'h70);
    push_bcmd(2, 1, 0, BK, 8'h71, 64'd0, INSTR_A, 32'd0, OKAY);  // slide: not built
    push_bcmd(1, 1, 0, BK, 8'h72, 64'd0, INSTR_A, 32'd0, OKAY);  // remove
    send_ev(0, 0, INSTR_A, 64'd252);
    expect_slot("slide refused", 0, 64'd252, 1, 1, BK, '0, 1, 0, 5, 2, BK, 8'h71);
    send_ev(0, 0, INSTR_A, 64'd253);  // removed before the event is matched
    expect_slot("remove then unbound", 0, 64'd253, 1, 0, 0, '0, 1, 1, 0, 1, BK, 8'h72);
    rd(R_BOUND, 32'h0);
    rd(book_cnt(BK, BC_REJ), 32'd3);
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

    // SLOT HOLD
    // A command pushed while a beat of its feed waits applies to the next beat.
    slot_q.delete();
    slot_cyc_q.delete();
    step(20);
    @(negedge clk);
    slot_hold = 1'b1;
    send_ev(3, 0, INSTR_A, 64'd2);
    push_bcmd(3, 1, 3, BK, 8'h91, 64'd0, INSTR_A, 32'h0, OKAY);
    step(10);
    check("no slot while held", 64'(slot_q.size()), 64'd0);
    slot_hold = 1'b0;
    expect_slot("beat before push", 3, 64'd2, 1, 0, 0, '0);
    send_ev(3, 0, INSTR_A, 64'd3);
    expect_slot("beat after push", 3, 64'd3, 1, 0, 0, '0, 1, 0, 2, 3, BK, 8'h91);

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

endmodule
