// AXI4-Lite register file, counters, interrupts and command staging.
module qlb_cfg
  import qlb_pkg::*;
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
    // INGRESS
    output logic        [  NUM_FEEDS-1:0] o_resync,
    output logic                          o_bcmd_valid,
    output bcmd_t                         o_bcmd,
    input  logic                          i_bcmd_accept,
    input  logic        [  NUM_FEEDS-1:0] i_bcmd_empty,
    input  cmd_done_t                     i_bcmd_done,
    input  book_vec_t                     i_bound,
    input  feed_t       [  NUM_BOOKS-1:0] i_book_feed,
    input  logic                          i_init_done,
    // SCHED
    output logic                          o_scmd_valid,
    output scmd_t                         o_scmd,
    input  logic                          i_scmd_accept,
    input  logic        [  NUM_FEEDS-1:0] i_scmd_empty,
    input  cmd_done_t                     i_scmd_done,
    output prm_wr_t                       o_prm_wr,
    input  logic                          i_prm_wr_done,
    input  logic                          i_prm_wr_ok,
    output strike_t                       o_state_strike,
    input  logic        [           31:0] i_state,
    input  gen_t        [  NUM_BOOKS-1:0] i_gen,
    input  book_vec_t                     i_active_bank,
    // WINDOW SLIDES
    output logic        [    GUARD_W-1:0] o_guard_slots,
    input  slide_stat_t                   i_slide_stat,
    input  logic                          i_slide_done,
    input  logic                          i_slot_hold,
    input  cmd_done_t                     i_slide_cmd_done,
    // STATUS AND COUNTS
    input  book_vec_t                     i_stale,
    input  cnt_evt_t    [NUM_CNT_SRC-1:0] i_cnt
);

  // REGISTER MAP
  localparam int WORD_ADDR_W = AXIL_ADDR_W - 2;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam word_addr_t ADDR_ID = word_addr_t'('h000 >> 2);
  localparam word_addr_t ADDR_SIZE0 = word_addr_t'('h004 >> 2);
  localparam word_addr_t ADDR_SIZE1 = word_addr_t'('h008 >> 2);
  localparam word_addr_t ADDR_CTRL = word_addr_t'('h00C >> 2);
  localparam word_addr_t ADDR_STATUS = word_addr_t'('h010 >> 2);
  localparam word_addr_t ADDR_IRQ_STATUS = word_addr_t'('h014 >> 2);
  localparam word_addr_t ADDR_IRQ_ENABLE = word_addr_t'('h018 >> 2);
  localparam word_addr_t ADDR_STALE = word_addr_t'('h01C >> 2);
  localparam word_addr_t ADDR_BOUND = word_addr_t'('h020 >> 2);
  localparam word_addr_t ADDR_BCMD_DONE = word_addr_t'('h024 >> 2);
  localparam word_addr_t ADDR_SCMD_DONE = word_addr_t'('h028 >> 2);
  localparam word_addr_t ADDR_SLIDE_STATUS = word_addr_t'('h02C >> 2);
  localparam word_addr_t ADDR_GUARD = word_addr_t'('h030 >> 2);
  localparam word_addr_t ADDR_SLIDE_CNT = word_addr_t'('h034 >> 2);
  localparam word_addr_t ADDR_GUARD_CNT = word_addr_t'('h038 >> 2);
  localparam word_addr_t ADDR_VERSION = word_addr_t'('h03C >> 2);
  localparam word_addr_t ADDR_BCMD_SEQ_LO = word_addr_t'('h040 >> 2);
  localparam word_addr_t ADDR_BCMD_SEQ_HI = word_addr_t'('h044 >> 2);
  localparam word_addr_t ADDR_BCMD_INSTR = word_addr_t'('h048 >> 2);
  localparam word_addr_t ADDR_BCMD_BASE = word_addr_t'('h04C >> 2);
  localparam word_addr_t ADDR_BCMD_SHIFT = word_addr_t'('h050 >> 2);
  localparam word_addr_t ADDR_BCMD_PUSH = word_addr_t'('h054 >> 2);
  localparam word_addr_t ADDR_SCMD_SEQ_LO = word_addr_t'('h060 >> 2);
  localparam word_addr_t ADDR_SCMD_SEQ_HI = word_addr_t'('h064 >> 2);
  localparam word_addr_t ADDR_SCMD_TARGET = word_addr_t'('h068 >> 2);
  localparam word_addr_t ADDR_SCMD_MASK = word_addr_t'('h06C >> 2);
  localparam word_addr_t ADDR_SCMD_PUSH = word_addr_t'('h070 >> 2);
  localparam word_addr_t ADDR_PRM_STRIKE = word_addr_t'('h080 >> 2);
  localparam word_addr_t ADDR_PRM_LNK = word_addr_t'('h084 >> 2);
  localparam word_addr_t ADDR_PRM_INV = word_addr_t'('h088 >> 2);
  localparam word_addr_t ADDR_PRM_C = word_addr_t'('h08C >> 2);
  localparam word_addr_t ADDR_PRM_WLO = word_addr_t'('h090 >> 2);
  localparam word_addr_t ADDR_PRM_WHI = word_addr_t'('h094 >> 2);
  localparam word_addr_t ADDR_PRM_WRITE = word_addr_t'('h098 >> 2);
  localparam word_addr_t ADDR_PRM_STATE = word_addr_t'('h09C >> 2);

  // Writable bits
  localparam logic [31:0] MASK_IRQ = 32'h0000_01FF;
  localparam logic [31:0] MASK_GUARD = 32'h0000_00FF;
  localparam logic [31:0] MASK_BCMD_SHIFT = 32'h0000_1FFF;
  localparam logic [31:0] MASK_SCMD_TARGET = 32'h0000_0FFF;
  localparam logic [31:0] MASK_SCMD_MASK = 32'h0000_FFFF;
  localparam logic [31:0] MASK_PRM_STRIKE = 32'h0001_0FFF;
  localparam logic [31:0] MASK_PRM_INV = 32'h3F03_FFFF;

  localparam logic [31:0] ID_VALUE = 32'h514C_4231;
  // Release 1.0.0: [31:16] major, [15:8] minor, [7:0] patch
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] SIZE0_VALUE = {8'd0, 8'(NUM_LANES), 8'(NUM_FEEDS), 8'(NUM_BOOKS)};
  localparam logic [31:0] SIZE1_VALUE = {16'(NUM_TICKS), 16'(NUM_STRIKES)};
  localparam logic [31:0] GUARD_RESET = 32'd16;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int NUM_IRQ = 9;
  localparam int IRQ_STALE = 0;
  localparam int IRQ_GAP = 1;
  localparam int IRQ_OLD = 2;
  localparam int IRQ_UNSUB = 3;
  localparam int IRQ_ORDER = 4;
  localparam int IRQ_CMD_REJECT = 5;
  localparam int IRQ_BCMD_DONE = 6;
  localparam int IRQ_SCMD_DONE = 7;
  localparam int IRQ_SLIDE_DONE = 8;

  localparam int NUM_FEED_COUNTERS = NUM_FEEDS * NUM_FEED_CNT;
  localparam int NUM_BOOK_COUNTERS = NUM_BOOKS * NUM_BOOK_CNT;
  localparam int INCREMENT_W = $clog2(NUM_CNT_SRC + 1);

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // STAGING AND CONTROL REGISTERS
  logic [31:0] bcmd_seq_lo_r;
  logic [31:0] bcmd_seq_hi_r;
  logic [31:0] bcmd_instr_r;
  logic [31:0] bcmd_base_r;
  logic [31:0] bcmd_shift_r;
  logic [31:0] scmd_seq_lo_r;
  logic [31:0] scmd_seq_hi_r;
  logic [31:0] scmd_target_r;
  logic [31:0] scmd_mask_r;
  logic [31:0] prm_strike_r;
  logic [31:0] prm_lnk_r;
  logic [31:0] prm_inv_r;
  logic [31:0] prm_c_r;
  logic [31:0] prm_wlo_r;
  logic [31:0] prm_whi_r;
  logic [31:0] irq_enable_r;
  logic [31:0] irq_status_r;
  logic [31:0] guard_r;
  logic [31:0] bcmd_done_r;
  logic [31:0] scmd_done_r;

  // WRITE CHANNEL
  typedef enum logic [2:0] {
    W_IDLE,
    W_BCMD,
    W_SCMD,
    W_PRM,
    W_RESP
  } write_state_e;

  write_state_e                 write_state_r;
  logic                         aw_held_r;
  word_addr_t                   aw_addr_r;
  logic                         w_held_r;
  logic         [         31:0] w_data_r;
  logic         [          3:0] w_strb_r;
  logic                         bvalid_r;
  logic         [          1:0] bresp_r;
  logic                         write_go;
  logic         [         31:0] write_mask;
  logic         [         31:0] write_data;
  logic         [         31:0] irq_clear;
  logic                         counter_clear_r;
  logic                         bcmd_valid_r;
  logic                         scmd_valid_r;
  logic                         prm_valid_r;
  logic                         prm_write_prm_r;
  logic                         prm_write_win_r;
  logic         [NUM_FEEDS-1:0] resync_r;
  bcmd_kind_e                   bcmd_kind_r;
  logic                         bcmd_immediate_r;
  feed_t                        bcmd_feed_r;
  book_t                        bcmd_book_r;
  tag_t                         bcmd_tag_r;
  logic         [          2:0] scmd_kind_r;
  logic                         scmd_immediate_r;
  feed_t                        scmd_feed_r;
  book_t                        scmd_book_r;
  tag_t                         scmd_tag_r;
  logic                         unused_addr;

  assign unused_addr = ^{i_axil_awaddr[1:0], i_axil_araddr[1:0]};

  assign o_axil_awready = !aw_held_r;
  assign o_axil_wready = !w_held_r;
  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = bresp_r;

  assign write_go = (write_state_r == W_IDLE) && aw_held_r && w_held_r;
  assign write_mask = strb_mask(w_strb_r);
  assign write_data = w_data_r & write_mask;
  assign irq_clear = (write_go && (aw_addr_r == ADDR_IRQ_STATUS)) ? (write_data & MASK_IRQ) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_state_r    <= W_IDLE;
      aw_held_r        <= 1'b0;
      aw_addr_r        <= '0;
      w_held_r         <= 1'b0;
      w_data_r         <= '0;
      w_strb_r         <= '0;
      bvalid_r         <= 1'b0;
      bresp_r          <= RESP_OKAY;
      counter_clear_r  <= 1'b0;
      resync_r         <= '0;
      bcmd_valid_r     <= 1'b0;
      scmd_valid_r     <= 1'b0;
      prm_valid_r      <= 1'b0;
      prm_write_prm_r  <= 1'b0;
      prm_write_win_r  <= 1'b0;
      bcmd_kind_r      <= BCMD_ADD_INSTR;
      bcmd_immediate_r <= 1'b0;
      bcmd_feed_r      <= '0;
      bcmd_book_r      <= '0;
      bcmd_tag_r       <= '0;
      scmd_kind_r      <= '0;
      scmd_immediate_r <= 1'b0;
      scmd_feed_r      <= '0;
      scmd_book_r      <= '0;
      scmd_tag_r       <= '0;
      bcmd_seq_lo_r    <= '0;
      bcmd_seq_hi_r    <= '0;
      bcmd_instr_r     <= '0;
      bcmd_base_r      <= '0;
      bcmd_shift_r     <= '0;
      scmd_seq_lo_r    <= '0;
      scmd_seq_hi_r    <= '0;
      scmd_target_r    <= '0;
      scmd_mask_r      <= '0;
      prm_strike_r     <= '0;
      prm_lnk_r        <= '0;
      prm_inv_r        <= '0;
      prm_c_r          <= '0;
      prm_wlo_r        <= '0;
      prm_whi_r        <= '0;
      irq_enable_r     <= '0;
      guard_r          <= GUARD_RESET;
    end else begin
      counter_clear_r <= 1'b0;
      resync_r        <= '0;
      bcmd_valid_r    <= 1'b0;
      scmd_valid_r    <= 1'b0;
      if (i_axil_awvalid && o_axil_awready) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= i_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_held_r <= 1'b1;
        w_data_r <= i_axil_wdata;
        w_strb_r <= i_axil_wstrb;
      end
      case (write_state_r)
        W_IDLE: begin
          if (write_go) begin
            write_state_r <= W_RESP;
            bvalid_r <= 1'b1;
            bresp_r <= RESP_OKAY;
            case (aw_addr_r)
              ADDR_CTRL: begin
                resync_r    <= write_data[NUM_FEEDS-1:0];
                counter_clear_r <= write_data[8];
              end
              ADDR_IRQ_ENABLE: irq_enable_r <= merge(irq_enable_r, w_data_r, write_mask & MASK_IRQ);
              ADDR_GUARD: guard_r <= merge(guard_r, w_data_r, write_mask & MASK_GUARD);
              ADDR_BCMD_SEQ_LO: bcmd_seq_lo_r <= merge(bcmd_seq_lo_r, w_data_r, write_mask);
              ADDR_BCMD_SEQ_HI: bcmd_seq_hi_r <= merge(bcmd_seq_hi_r, w_data_r, write_mask);
              ADDR_BCMD_INSTR: bcmd_instr_r <= merge(bcmd_instr_r, w_data_r, write_mask);
              ADDR_BCMD_BASE: bcmd_base_r <= merge(bcmd_base_r, w_data_r, write_mask);
              ADDR_BCMD_SHIFT: begin
                bcmd_shift_r <= merge(bcmd_shift_r, w_data_r, write_mask & MASK_BCMD_SHIFT);
              end
              ADDR_SCMD_SEQ_LO: scmd_seq_lo_r <= merge(scmd_seq_lo_r, w_data_r, write_mask);
              ADDR_SCMD_SEQ_HI: scmd_seq_hi_r <= merge(scmd_seq_hi_r, w_data_r, write_mask);
              ADDR_SCMD_TARGET: begin
                scmd_target_r <= merge(scmd_target_r, w_data_r, write_mask & MASK_SCMD_TARGET);
              end
              ADDR_SCMD_MASK: begin
                scmd_mask_r <= merge(scmd_mask_r, w_data_r, write_mask & MASK_SCMD_MASK);
              end
              ADDR_PRM_STRIKE: begin
                prm_strike_r <= merge(prm_strike_r, w_data_r, write_mask & MASK_PRM_STRIKE);
              end
              ADDR_PRM_LNK: prm_lnk_r <= merge(prm_lnk_r, w_data_r, write_mask);
              ADDR_PRM_INV: prm_inv_r <= merge(prm_inv_r, w_data_r, write_mask & MASK_PRM_INV);
              ADDR_PRM_C: prm_c_r <= merge(prm_c_r, w_data_r, write_mask);
              ADDR_PRM_WLO: prm_wlo_r <= merge(prm_wlo_r, w_data_r, write_mask);
              ADDR_PRM_WHI: prm_whi_r <= merge(prm_whi_r, w_data_r, write_mask);
              ADDR_BCMD_PUSH: begin
                bcmd_valid_r     <= 1'b1;
                bcmd_kind_r      <= bcmd_kind_e'(write_data[1:0]);
                bcmd_immediate_r <= write_data[2];
                bcmd_feed_r      <= feed_t'(write_data[5:4]);
                bcmd_book_r      <= book_t'(write_data[11:8]);
                bcmd_tag_r       <= write_data[23:16];
                write_state_r    <= W_BCMD;
                bvalid_r         <= 1'b0;
              end
              ADDR_SCMD_PUSH: begin
                scmd_valid_r     <= 1'b1;
                scmd_kind_r      <= write_data[2:0];
                scmd_immediate_r <= write_data[3];
                scmd_feed_r      <= feed_t'(write_data[5:4]);
                scmd_book_r      <= book_t'(write_data[11:8]);
                scmd_tag_r       <= write_data[23:16];
                write_state_r    <= W_SCMD;
                bvalid_r         <= 1'b0;
              end
              ADDR_PRM_WRITE: begin
                // Sent even with neither bit set, because sched gives the response
                prm_valid_r <= 1'b1;
                prm_write_prm_r    <= write_data[0];
                prm_write_win_r    <= write_data[1];
                write_state_r    <= W_PRM;
                bvalid_r    <= 1'b0;
              end
              default: ;
            endcase
          end
        end
        W_BCMD: begin
          write_state_r <= W_RESP;
          bvalid_r <= 1'b1;
          bresp_r <= i_bcmd_accept ? RESP_OKAY : RESP_SLVERR;
        end
        W_SCMD: begin
          write_state_r <= W_RESP;
          bvalid_r <= 1'b1;
          bresp_r <= i_scmd_accept ? RESP_OKAY : RESP_SLVERR;
        end
        W_PRM: begin
          if (i_prm_wr_done) begin
            prm_valid_r   <= 1'b0;
            write_state_r <= W_RESP;
            bvalid_r      <= 1'b1;
            bresp_r       <= i_prm_wr_ok ? RESP_OKAY : RESP_SLVERR;
          end
        end
        W_RESP: begin
          if (i_axil_bready) begin
            bvalid_r <= 1'b0;
            aw_held_r <= 1'b0;
            w_held_r <= 1'b0;
            write_state_r <= W_IDLE;
          end
        end
        default: write_state_r <= W_IDLE;
      endcase
    end
  end

  // COMMAND AND PARAMETER OUTPUTS
  assign o_resync     = resync_r;
  assign o_bcmd_valid = bcmd_valid_r;
  assign o_scmd_valid = scmd_valid_r;

  always_comb begin
    o_bcmd.kind      = bcmd_kind_r;
    o_bcmd.immediate = bcmd_immediate_r;
    o_bcmd.seq       = {bcmd_seq_hi_r, bcmd_seq_lo_r};
    o_bcmd.feed      = bcmd_feed_r;
    o_bcmd.book      = bcmd_book_r;
    o_bcmd.instr     = bcmd_instr_r;
    o_bcmd.base      = bcmd_base_r;
    o_bcmd.shift     = bcmd_shift_r[SHIFT_W-1:0];
    o_bcmd.tag       = bcmd_tag_r;

    o_scmd.kind      = scmd_kind_e'(scmd_kind_r);
    o_scmd.immediate = scmd_immediate_r;
    o_scmd.seq       = {scmd_seq_hi_r, scmd_seq_lo_r};
    o_scmd.feed      = scmd_feed_r;
    o_scmd.book      = scmd_book_r;
    // Block in the upper strike bits
    if ((scmd_kind_r == 3'(SCMD_ADD_BLOCK)) || (scmd_kind_r == 3'(SCMD_REMOVE_BLOCK))) begin
      o_scmd.strike = strike_t'({scmd_target_r[11:0], BSTRIKE_W'(0)});
    end else begin
      o_scmd.strike = strike_t'(scmd_target_r[11:0]);
    end
    o_scmd.mask         = scmd_mask_r[BLOCK_STRIKES-1:0];
    o_scmd.tag          = scmd_tag_r;

    o_prm_wr.valid      = prm_valid_r;
    o_prm_wr.write_prm  = prm_write_prm_r;
    o_prm_wr.write_win  = prm_write_win_r;
    o_prm_wr.bank       = prm_strike_r[16];
    o_prm_wr.strike     = strike_t'(prm_strike_r[11:0]);
    o_prm_wr.prm.ln_k   = prm_lnk_r;
    o_prm_wr.prm.inv_m  = prm_inv_r[INV_M_W-1:0];
    o_prm_wr.prm.inv_sh = prm_inv_r[24+:INV_SH_W];
    o_prm_wr.prm.c      = prm_c_r;
    o_prm_wr.win.lo     = prm_wlo_r;
    o_prm_wr.win.hi     = prm_whi_r;
  end

  assign o_state_strike = strike_t'(prm_strike_r[11:0]);
  assign o_guard_slots  = guard_r[GUARD_W-1:0];

  // COUNTERS
  // The counts and COUNTER_CLEAR are registered together, so a clear and a
  // count of one cycle leave the counter at 0.
  cnt_evt_t [NUM_CNT_SRC-1:0] count_in_r;
  logic                       counter_clear_delay_r;
  logic     [           31:0] feed_count_r          [NUM_FEED_COUNTERS];
  logic     [           31:0] book_count_r          [NUM_BOOK_COUNTERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_in_r <= '0;
      counter_clear_delay_r <= 1'b0;
    end else begin
      count_in_r <= i_cnt;
      counter_clear_delay_r <= counter_clear_r;
    end
  end

  function automatic logic [INCREMENT_W-1:0] count_hits(cnt_evt_t [NUM_CNT_SRC-1:0] events,
                                                        cnt_code_e code, logic [3:0] index);
    logic [INCREMENT_W-1:0] n;
    n = '0;
    for (int s = 0; s < NUM_CNT_SRC; s++) begin
      if (events[s].valid && (events[s].code == code) && (events[s].index == index)) begin
        n = n + 1'b1;
      end
    end
    return n;
  endfunction

  function automatic logic [31:0] sat_add(logic [31:0] value, logic [INCREMENT_W-1:0] inc);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed_count
    for (genvar k = 0; k < NUM_FEED_CNT; k++) begin : g_k
      logic [INCREMENT_W-1:0] hits;

      assign hits = count_hits(count_in_r, cnt_code_e'(32'(CNT_GAP) + k), 4'(f));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || counter_clear_delay_r) begin
          feed_count_r[f*NUM_FEED_CNT+k] <= '0;
        end else begin
          feed_count_r[f*NUM_FEED_CNT+k] <= sat_add(feed_count_r[f*NUM_FEED_CNT+k], hits);
        end
      end
    end
  end

  // Slide and guard counts
  logic        slide_done_r;
  logic        slot_hold_r;
  logic [31:0] slide_count_r;
  logic [31:0] guard_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slide_done_r <= 1'b0;
      slot_hold_r  <= 1'b0;
    end else begin
      slide_done_r <= i_slide_done;
      slot_hold_r  <= i_slot_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear_delay_r) begin
      slide_count_r <= '0;
      guard_count_r <= '0;
    end else begin
      slide_count_r <= sat_add(slide_count_r, INCREMENT_W'(slide_done_r));
      guard_count_r <= sat_add(guard_count_r, INCREMENT_W'(slot_hold_r));
    end
  end

  for (genvar b = 0; b < NUM_BOOKS; b++) begin : g_book_count
    for (genvar k = 0; k < NUM_BOOK_CNT; k++) begin : g_k
      logic [INCREMENT_W-1:0] hits;

      assign hits = count_hits(count_in_r, cnt_code_e'(32'(CNT_UNKNOWN) + k), 4'(b));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || counter_clear_delay_r) begin
          book_count_r[b*NUM_BOOK_CNT+k] <= '0;
        end else begin
          book_count_r[b*NUM_BOOK_CNT+k] <= sat_add(book_count_r[b*NUM_BOOK_CNT+k], hits);
        end
      end
    end
  end

  // BOOK-COMMAND REPORTS
  // Ingress reports a command one cycle after its slot enters the order table.
  // The ladder decides a slide as the slot leaves the order table, which is
  // BCMD_REPORT_LAG cycles later. Ingress reports are delayed to match, so both
  // sources report in slot order and BCMD_DONE holds the latest command.
  localparam int BCMD_REPORT_LAG = 4;

  cmd_done_t [BCMD_REPORT_LAG-1:0] bcmd_report_r;
  cmd_done_t                       bcmd_report;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcmd_report_r <= '0;
    end else begin
      bcmd_report_r <= {bcmd_report_r[BCMD_REPORT_LAG-2:0], i_bcmd_done};
    end
  end

  assign bcmd_report = bcmd_report_r[BCMD_REPORT_LAG-1];

  // INTERRUPTS AND DONE REGISTERS
  book_vec_t               stale_prev_r;
  logic      [NUM_IRQ-1:0] irq_set;
  logic      [       31:0] irq_status_nxt;
  logic      [       31:0] irq_enable_nxt;
  logic                    irq_r;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_STALE] = |(i_stale & ~stale_prev_r);
    for (int s = 0; s < NUM_CNT_SRC; s++) begin
      if (count_in_r[s].valid) begin
        case (count_in_r[s].code)
          CNT_GAP: irq_set[IRQ_GAP] = 1'b1;
          CNT_OLD: irq_set[IRQ_OLD] = 1'b1;
          CNT_UNSUB: irq_set[IRQ_UNSUB] = 1'b1;
          CNT_BAD_TYPE, CNT_UNKNOWN, CNT_DUP_ADD, CNT_FULL, CNT_QTY: irq_set[IRQ_ORDER] = 1'b1;
          default: ;
        endcase
      end
    end
    irq_set[IRQ_CMD_REJECT] = (bcmd_report.valid && (bcmd_report.status != CMD_ST_OK))
                           || (i_slide_cmd_done.valid && (i_slide_cmd_done.status != CMD_ST_OK))
                           || (i_scmd_done.valid && (i_scmd_done.status != CMD_ST_OK));
    irq_set[IRQ_BCMD_DONE] = bcmd_report.valid || i_slide_cmd_done.valid;
    irq_set[IRQ_SCMD_DONE] = i_scmd_done.valid;
    irq_set[IRQ_SLIDE_DONE] = i_slide_done;
    // Set wins over clear
    irq_status_nxt = (irq_status_r & ~irq_clear) | 32'(irq_set);
    irq_enable_nxt = (write_go && (aw_addr_r == ADDR_IRQ_ENABLE)) ?
        merge(irq_enable_r, w_data_r, write_mask & MASK_IRQ) : irq_enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_prev_r <= '0;
      irq_status_r <= '0;
      irq_r        <= 1'b0;
      bcmd_done_r  <= '0;
      scmd_done_r  <= '0;
    end else begin
      stale_prev_r <= i_stale;
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
      // Only one book command rides a slot, so the two reports never meet
      // while the lag matches. Ingress wins otherwise, because its report is
      // the later command.
      if (bcmd_report.valid) begin
        bcmd_done_r <= {1'b1, 19'd0, 4'(bcmd_report.status), bcmd_report.tag};
      end else if (i_slide_cmd_done.valid) begin
        bcmd_done_r <= {1'b1, 19'd0, 4'(i_slide_cmd_done.status), i_slide_cmd_done.tag};
      end
      if (i_scmd_done.valid) begin
        scmd_done_r <= {1'b1, 19'd0, 4'(i_scmd_done.status), i_scmd_done.tag};
      end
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

  read_state_e        read_state_r;
  word_addr_t         read_addr_r;
  logic        [31:0] read_data_r;
  logic               read_valid_r;

  // Select stage
  logic        [31:0] misc_word;
  logic        [31:0] book_state;
  logic               is_feed_count;
  logic               is_book_count;
  logic        [ 3:0] sel_book;
  logic        [31:0] misc_word_r;
  logic        [31:0] feed_count_sel_r;
  logic        [31:0] book_count_sel_r   [NUM_BOOK_CNT];
  logic        [ 2:0] book_count_index_r;
  logic               is_feed_count_r;
  logic               is_book_count_r;

  assign o_axil_arready = (read_state_r == R_IDLE);
  assign o_axil_rvalid = read_valid_r;
  assign o_axil_rdata = read_data_r;
  assign o_axil_rresp = RESP_OKAY;

  // Array decode
  assign sel_book = read_addr_r[6:3];
  assign is_feed_count = (read_addr_r[WORD_ADDR_W-1:4] == 10'h008);
  assign is_book_count = (read_addr_r[WORD_ADDR_W-1:7] == 7'h02)
      && (32'(read_addr_r[2:0]) < NUM_BOOK_CNT) && (32'(sel_book) < NUM_BOOKS);

  always_comb begin
    book_state = '0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (read_addr_r[3:0] == 4'(b)) begin
        book_state = {
          18'd0, 2'(i_book_feed[b]), 1'b0, i_stale[b], i_bound[b], i_active_bank[b], i_gen[b]
        };
      end
    end
    misc_word = '0;
    if (read_addr_r[WORD_ADDR_W-1:4] == 10'h004) begin
      misc_word = book_state;
    end else begin
      case (read_addr_r)
        ADDR_ID:          misc_word = ID_VALUE;
        ADDR_SIZE0:       misc_word = SIZE0_VALUE;
        ADDR_SIZE1:       misc_word = SIZE1_VALUE;
        ADDR_STATUS:      misc_word = {20'd0, i_scmd_empty, i_bcmd_empty, 3'd0, i_init_done};
        ADDR_IRQ_STATUS:  misc_word = irq_status_r;
        ADDR_IRQ_ENABLE:  misc_word = irq_enable_r;
        ADDR_STALE:       misc_word = 32'(i_stale);
        ADDR_BOUND:       misc_word = 32'(i_bound);
        ADDR_BCMD_DONE:   misc_word = bcmd_done_r;
        ADDR_SCMD_DONE:   misc_word = scmd_done_r;
        ADDR_SLIDE_STATUS: begin
          misc_word = {
            8'd0, 4'(i_slide_stat.walk_book), 3'd0, i_slide_stat.walking, 16'(i_slide_stat.pending)
          };
        end
        ADDR_GUARD:       misc_word = guard_r;
        ADDR_SLIDE_CNT:   misc_word = slide_count_r;
        ADDR_GUARD_CNT:   misc_word = guard_count_r;
        ADDR_VERSION:     misc_word = VERSION_VALUE;
        ADDR_BCMD_SEQ_LO: misc_word = bcmd_seq_lo_r;
        ADDR_BCMD_SEQ_HI: misc_word = bcmd_seq_hi_r;
        ADDR_BCMD_INSTR:  misc_word = bcmd_instr_r;
        ADDR_BCMD_BASE:   misc_word = bcmd_base_r;
        ADDR_BCMD_SHIFT:  misc_word = bcmd_shift_r;
        ADDR_SCMD_SEQ_LO: misc_word = scmd_seq_lo_r;
        ADDR_SCMD_SEQ_HI: misc_word = scmd_seq_hi_r;
        ADDR_SCMD_TARGET: misc_word = scmd_target_r;
        ADDR_SCMD_MASK:   misc_word = scmd_mask_r;
        ADDR_PRM_STRIKE:  misc_word = prm_strike_r;
        ADDR_PRM_LNK:     misc_word = prm_lnk_r;
        ADDR_PRM_INV:     misc_word = prm_inv_r;
        ADDR_PRM_C:       misc_word = prm_c_r;
        ADDR_PRM_WLO:     misc_word = prm_wlo_r;
        ADDR_PRM_WHI:     misc_word = prm_whi_r;
        ADDR_PRM_STATE:   misc_word = i_state;
        default:          misc_word = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= R_IDLE;
      read_addr_r  <= '0;
      read_valid_r <= 1'b0;
      read_data_r  <= '0;
    end else begin
      case (read_state_r)
        R_IDLE: begin
          if (i_axil_arvalid) begin
            read_addr_r  <= i_axil_araddr[AXIL_ADDR_W-1:2];
            read_state_r <= R_SEL;
          end
        end
        R_SEL:   read_state_r <= R_OUT;
        R_OUT: begin
          read_state_r <= R_DATA;
          read_valid_r <= 1'b1;
          if (is_feed_count_r) begin
            read_data_r <= feed_count_sel_r;
          end else if (is_book_count_r) begin
            read_data_r <= '0;
            for (int k = 0; k < NUM_BOOK_CNT; k++) begin
              if (book_count_index_r == 3'(k)) begin
                read_data_r <= book_count_sel_r[k];
              end
            end
          end else begin
            read_data_r <= misc_word_r;
          end
        end
        R_DATA: begin
          if (i_axil_rready) begin
            read_valid_r <= 1'b0;
            read_state_r <= R_IDLE;
          end
        end
        default: read_state_r <= R_IDLE;
      endcase
    end
  end

  // Select stage registers
  always_ff @(posedge i_clk) begin
    if (read_state_r == R_SEL) begin
      misc_word_r      <= misc_word;
      feed_count_sel_r <= feed_count_r[read_addr_r[3:0]];
      for (int k = 0; k < NUM_BOOK_CNT; k++) begin
        book_count_sel_r[k] <= '0;
        for (int b = 0; b < NUM_BOOKS; b++) begin
          if (sel_book == 4'(b)) begin
            book_count_sel_r[k] <= book_count_r[b*NUM_BOOK_CNT+k];
          end
        end
      end
      book_count_index_r <= read_addr_r[2:0];
      is_feed_count_r <= is_feed_count;
      is_book_count_r <= is_book_count;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic       write_stall;
  logic       read_stall;
  logic [2:0] unit_requests;

  assign write_stall   = o_axil_bvalid && !i_axil_bready;
  assign read_stall    = o_axil_rvalid && !i_axil_rready;
  assign unit_requests = {o_bcmd_valid, o_scmd_valid, o_prm_wr.valid};

  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_stall |=> o_axil_bvalid)
  else $error("qlb_cfg: write response dropped before it was taken");
  a_bresp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_stall |=> $stable(o_axil_bresp))
  else $error("qlb_cfg: write response changed before it was taken");
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_stall |=> o_axil_rvalid)
  else $error("qlb_cfg: read data dropped before it was taken");
  a_rdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_stall |=> $stable(o_axil_rdata))
  else $error("qlb_cfg: read data changed before it was taken");
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(unit_requests))
  else $error("qlb_cfg: more than one unit request at a time");
  a_reports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bcmd_report.valid && i_slide_cmd_done.valid))
  else $error("qlb_cfg: slide report and book-command report in one cycle");
`endif

endmodule
