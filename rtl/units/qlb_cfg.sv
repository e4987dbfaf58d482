// AXI4-Lite register file, counters, interrupts and command staging.
//
// Writes: AW and W are taken in either order and held; the write acts when
// both are held, and the next write is taken after its response. Pushes wait
// one cycle for the unit's answer, PRM_WRITE waits for i_prm_wr_done.
// Reads: address registered, then two select stages; rvalid comes 3 cycles
// after the address handshake.
// Counts: i_cnt and COUNTER_CLEAR are registered together, so a clear and a
// count of one cycle leave the counter at 0.
module qlb_cfg
  import qlb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // AXI4-LITE
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [1:0]             s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0]             s_axil_rresp,
    output logic                   o_irq,
    // INGRESS
    output logic [NUM_FEEDS-1:0]   o_resync,
    output logic                   o_bcmd_valid,
    output bcmd_t                  o_bcmd,
    input  logic                   i_bcmd_accept,
    input  logic [NUM_FEEDS-1:0]   i_bcmd_empty,
    input  cmd_done_t              i_bcmd_done,
    input  book_vec_t              i_bound,
    input  feed_t [NUM_BOOKS-1:0]  i_book_feed,
    input  logic                   i_init_done,
    // SCHED
    output logic                   o_scmd_valid,
    output scmd_t                  o_scmd,
    input  logic                   i_scmd_accept,
    input  logic [NUM_FEEDS-1:0]   i_scmd_empty,
    input  cmd_done_t              i_scmd_done,
    output prm_wr_t                o_prm_wr,
    input  logic                   i_prm_wr_done,
    input  logic                   i_prm_wr_ok,
    output strike_t                o_state_strike,
    input  logic [31:0]            i_state,
    input  gen_t [NUM_BOOKS-1:0]   i_gen,
    input  book_vec_t              i_active_bank,
    // STATUS AND COUNTS
    input  book_vec_t              i_stale,
    input  cnt_evt_t [NUM_CNT_SRC-1:0] i_cnt
);

  // REGISTER MAP (word index = byte offset / 4)
  localparam int WA_W = AXIL_ADDR_W - 2;
  typedef logic [WA_W-1:0] waddr_t;

  localparam waddr_t A_ID          = waddr_t'('h000 >> 2);
  localparam waddr_t A_SIZE0       = waddr_t'('h004 >> 2);
  localparam waddr_t A_SIZE1       = waddr_t'('h008 >> 2);
  localparam waddr_t A_CTRL        = waddr_t'('h00C >> 2);
  localparam waddr_t A_STATUS      = waddr_t'('h010 >> 2);
  localparam waddr_t A_IRQ_STATUS  = waddr_t'('h014 >> 2);
  localparam waddr_t A_IRQ_ENABLE  = waddr_t'('h018 >> 2);
  localparam waddr_t A_STALE       = waddr_t'('h01C >> 2);
  localparam waddr_t A_BOUND       = waddr_t'('h020 >> 2);
  localparam waddr_t A_BCMD_DONE   = waddr_t'('h024 >> 2);
  localparam waddr_t A_SCMD_DONE   = waddr_t'('h028 >> 2);
  localparam waddr_t A_BCMD_SEQ_LO = waddr_t'('h040 >> 2);
  localparam waddr_t A_BCMD_SEQ_HI = waddr_t'('h044 >> 2);
  localparam waddr_t A_BCMD_INSTR  = waddr_t'('h048 >> 2);
  localparam waddr_t A_BCMD_BASE   = waddr_t'('h04C >> 2);
  localparam waddr_t A_BCMD_SHIFT  = waddr_t'('h050 >> 2);
  localparam waddr_t A_BCMD_PUSH   = waddr_t'('h054 >> 2);
  localparam waddr_t A_SCMD_SEQ_LO = waddr_t'('h060 >> 2);
  localparam waddr_t A_SCMD_SEQ_HI = waddr_t'('h064 >> 2);
  localparam waddr_t A_SCMD_TARGET = waddr_t'('h068 >> 2);
  localparam waddr_t A_SCMD_MASK   = waddr_t'('h06C >> 2);
  localparam waddr_t A_SCMD_PUSH   = waddr_t'('h070 >> 2);
  localparam waddr_t A_PRM_STRIKE  = waddr_t'('h080 >> 2);
  localparam waddr_t A_PRM_LNK     = waddr_t'('h084 >> 2);
  localparam waddr_t A_PRM_INV     = waddr_t'('h088 >> 2);
  localparam waddr_t A_PRM_C       = waddr_t'('h08C >> 2);
  localparam waddr_t A_PRM_WLO     = waddr_t'('h090 >> 2);
  localparam waddr_t A_PRM_WHI     = waddr_t'('h094 >> 2);
  localparam waddr_t A_PRM_WRITE   = waddr_t'('h098 >> 2);
  localparam waddr_t A_PRM_STATE   = waddr_t'('h09C >> 2);
  // BOOK_STATE 0x100 + 4b, FEED_CNT 0x200 + 16f, BOOK_CNT 0x400 + 32b

  // Writable bits of the RW registers
  localparam logic [31:0] M_IRQ        = 32'h0000_00FF;
  localparam logic [31:0] M_BCMD_SHIFT = 32'h0000_1FFF;
  localparam logic [31:0] M_SCMD_TGT   = 32'h0000_0FFF;
  localparam logic [31:0] M_SCMD_MASK  = 32'h0000_FFFF;
  localparam logic [31:0] M_PRM_STRIKE = 32'h0001_0FFF;
  localparam logic [31:0] M_PRM_INV    = 32'h3F03_FFFF;

  localparam logic [31:0] ID_VALUE = 32'h514C_4231;
  localparam logic [31:0] SIZE0_VALUE = {8'd0, 8'(NUM_LANES), 8'(NUM_FEEDS), 8'(NUM_BOOKS)};
  localparam logic [31:0] SIZE1_VALUE = {16'(NUM_TICKS), 16'(NUM_STRIKES)};

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int NUM_IRQ = 8;
  localparam int IRQ_STALE = 0;
  localparam int IRQ_GAP = 1;
  localparam int IRQ_OLD = 2;
  localparam int IRQ_UNSUB = 3;
  localparam int IRQ_ORDER = 4;
  localparam int IRQ_CMD_REJECT = 5;
  localparam int IRQ_BCMD_DONE = 6;
  localparam int IRQ_SCMD_DONE = 7;

  localparam int NUM_FCNT = NUM_FEEDS * NUM_FEED_CNT;
  localparam int NUM_BCNT = NUM_BOOKS * NUM_BOOK_CNT;
  localparam int INC_W = $clog2(NUM_CNT_SRC + 1);

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // STAGING AND CONTROL REGISTERS
  // ---------------------------------------------------------------------------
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
  logic [31:0] bcmd_done_r;
  logic [31:0] scmd_done_r;

  // ---------------------------------------------------------------------------
  // WRITE CHANNEL
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    W_IDLE,
    W_BCMD,
    W_SCMD,
    W_PRM,
    W_RESP
  } wstate_e;

  wstate_e     wstate_r;
  logic        aw_full_r;
  waddr_t      aw_addr_r;
  logic        w_full_r;
  logic [31:0] w_data_r;
  logic [3:0]  w_strb_r;
  logic        bvalid_r;
  logic [1:0]  bresp_r;
  logic        wr_go;
  logic [31:0] wmask;
  logic [31:0] irq_w1c;
  logic        cnt_clear_r;
  logic        bcmd_valid_r;
  logic        scmd_valid_r;
  logic        prm_valid_r;
  logic        prm_wp_r;
  logic        prm_ww_r;
  logic [NUM_FEEDS-1:0] resync_r;
  bcmd_kind_e  bp_kind_r;
  logic        bp_imm_r;
  feed_t       bp_feed_r;
  book_t       bp_book_r;
  tag_t        bp_tag_r;
  logic [2:0]  sp_kind_r;
  logic        sp_imm_r;
  feed_t       sp_feed_r;
  book_t       sp_book_r;
  tag_t        sp_tag_r;
  logic        unused_addr;

  // Registers are words: the byte address bits are ignored
  assign unused_addr = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  assign s_axil_awready = !aw_full_r;
  assign s_axil_wready  = !w_full_r;
  assign s_axil_bvalid  = bvalid_r;
  assign s_axil_bresp   = bresp_r;

  assign wr_go   = (wstate_r == W_IDLE) && aw_full_r && w_full_r;
  assign wmask   = strb_mask(w_strb_r);
  assign irq_w1c = (wr_go && (aw_addr_r == A_IRQ_STATUS)) ? (w_data_r & wmask & M_IRQ) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wstate_r      <= W_IDLE;
      aw_full_r     <= 1'b0;
      aw_addr_r     <= '0;
      w_full_r      <= 1'b0;
      w_data_r      <= '0;
      w_strb_r      <= '0;
      bvalid_r      <= 1'b0;
      bresp_r       <= RESP_OKAY;
      cnt_clear_r   <= 1'b0;
      resync_r      <= '0;
      bcmd_valid_r  <= 1'b0;
      scmd_valid_r  <= 1'b0;
      prm_valid_r   <= 1'b0;
      prm_wp_r      <= 1'b0;
      prm_ww_r      <= 1'b0;
      bp_kind_r     <= BCMD_ADD_INSTR;
      bp_imm_r      <= 1'b0;
      bp_feed_r     <= '0;
      bp_book_r     <= '0;
      bp_tag_r      <= '0;
      sp_kind_r     <= '0;
      sp_imm_r      <= 1'b0;
      sp_feed_r     <= '0;
      sp_book_r     <= '0;
      sp_tag_r      <= '0;
      bcmd_seq_lo_r <= '0;
      bcmd_seq_hi_r <= '0;
      bcmd_instr_r  <= '0;
      bcmd_base_r   <= '0;
      bcmd_shift_r  <= '0;
      scmd_seq_lo_r <= '0;
      scmd_seq_hi_r <= '0;
      scmd_target_r <= '0;
      scmd_mask_r   <= '0;
      prm_strike_r  <= '0;
      prm_lnk_r     <= '0;
      prm_inv_r     <= '0;
      prm_c_r       <= '0;
      prm_wlo_r     <= '0;
      prm_whi_r     <= '0;
      irq_enable_r  <= '0;
    end else begin
      cnt_clear_r  <= 1'b0;
      resync_r     <= '0;
      bcmd_valid_r <= 1'b0;
      scmd_valid_r <= 1'b0;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_r <= 1'b1;
        aw_addr_r <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_r <= 1'b1;
        w_data_r <= s_axil_wdata;
        w_strb_r <= s_axil_wstrb;
      end
      case (wstate_r)
        W_IDLE: begin
          if (wr_go) begin
            wstate_r <= W_RESP;
            bvalid_r <= 1'b1;
            bresp_r  <= RESP_OKAY;
            case (aw_addr_r)
              A_CTRL: begin
                resync_r    <= w_data_r[NUM_FEEDS-1:0];
                cnt_clear_r <= w_data_r[8];
              end
              A_IRQ_ENABLE:  irq_enable_r  <= merge(irq_enable_r, w_data_r, wmask & M_IRQ);
              A_BCMD_SEQ_LO: bcmd_seq_lo_r <= merge(bcmd_seq_lo_r, w_data_r, wmask);
              A_BCMD_SEQ_HI: bcmd_seq_hi_r <= merge(bcmd_seq_hi_r, w_data_r, wmask);
              A_BCMD_INSTR:  bcmd_instr_r  <= merge(bcmd_instr_r, w_data_r, wmask);
              A_BCMD_BASE:   bcmd_base_r   <= merge(bcmd_base_r, w_data_r, wmask);
              A_BCMD_SHIFT:  bcmd_shift_r  <= merge(bcmd_shift_r, w_data_r, wmask & M_BCMD_SHIFT);
              A_SCMD_SEQ_LO: scmd_seq_lo_r <= merge(scmd_seq_lo_r, w_data_r, wmask);
              A_SCMD_SEQ_HI: scmd_seq_hi_r <= merge(scmd_seq_hi_r, w_data_r, wmask);
              A_SCMD_TARGET: scmd_target_r <= merge(scmd_target_r, w_data_r, wmask & M_SCMD_TGT);
              A_SCMD_MASK:   scmd_mask_r   <= merge(scmd_mask_r, w_data_r, wmask & M_SCMD_MASK);
              A_PRM_STRIKE:  prm_strike_r  <= merge(prm_strike_r, w_data_r, wmask & M_PRM_STRIKE);
              A_PRM_LNK:     prm_lnk_r     <= merge(prm_lnk_r, w_data_r, wmask);
              A_PRM_INV:     prm_inv_r     <= merge(prm_inv_r, w_data_r, wmask & M_PRM_INV);
              A_PRM_C:       prm_c_r       <= merge(prm_c_r, w_data_r, wmask);
              A_PRM_WLO:     prm_wlo_r     <= merge(prm_wlo_r, w_data_r, wmask);
              A_PRM_WHI:     prm_whi_r     <= merge(prm_whi_r, w_data_r, wmask);
              A_BCMD_PUSH: begin
                bcmd_valid_r <= 1'b1;
                bp_kind_r    <= bcmd_kind_e'(w_data_r[1:0]);
                bp_imm_r     <= w_data_r[2];
                bp_feed_r    <= feed_t'(w_data_r[5:4]);
                bp_book_r    <= book_t'(w_data_r[11:8]);
                bp_tag_r     <= w_data_r[23:16];
                wstate_r     <= W_BCMD;
                bvalid_r     <= 1'b0;
              end
              A_SCMD_PUSH: begin
                scmd_valid_r <= 1'b1;
                sp_kind_r    <= w_data_r[2:0];
                sp_imm_r     <= w_data_r[3];
                sp_feed_r    <= feed_t'(w_data_r[5:4]);
                sp_book_r    <= book_t'(w_data_r[11:8]);
                sp_tag_r     <= w_data_r[23:16];
                wstate_r     <= W_SCMD;
                bvalid_r     <= 1'b0;
              end
              A_PRM_WRITE: begin
                // Sent even with neither bit set: sched still answers (refusal)
                prm_valid_r <= 1'b1;
                prm_wp_r    <= w_data_r[0];
                prm_ww_r    <= w_data_r[1];
                wstate_r    <= W_PRM;
                bvalid_r    <= 1'b0;
              end
              default: ;  // read-only, unmapped or IRQ_STATUS (below)
            endcase
          end
        end
        W_BCMD: begin
          wstate_r <= W_RESP;
          bvalid_r <= 1'b1;
          bresp_r  <= i_bcmd_accept ? RESP_OKAY : RESP_SLVERR;
        end
        W_SCMD: begin
          wstate_r <= W_RESP;
          bvalid_r <= 1'b1;
          bresp_r  <= i_scmd_accept ? RESP_OKAY : RESP_SLVERR;
        end
        W_PRM: begin
          if (i_prm_wr_done) begin
            prm_valid_r <= 1'b0;
            wstate_r    <= W_RESP;
            bvalid_r    <= 1'b1;
            bresp_r     <= i_prm_wr_ok ? RESP_OKAY : RESP_SLVERR;
          end
        end
        W_RESP: begin
          if (s_axil_bready) begin
            bvalid_r  <= 1'b0;
            aw_full_r <= 1'b0;
            w_full_r  <= 1'b0;
            wstate_r  <= W_IDLE;
          end
        end
        default: wstate_r <= W_IDLE;
      endcase
    end
  end

  // COMMAND AND PARAMETER OUTPUTS
  // The staging registers cannot change while a push or parameter write is in
  // flight, since the next write waits for this one's response.
  assign o_resync     = resync_r;
  assign o_bcmd_valid = bcmd_valid_r;
  assign o_scmd_valid = scmd_valid_r;

  always_comb begin
    o_bcmd.kind      = bp_kind_r;
    o_bcmd.immediate = bp_imm_r;
    o_bcmd.seq       = {bcmd_seq_hi_r, bcmd_seq_lo_r};
    o_bcmd.feed      = bp_feed_r;
    o_bcmd.book      = bp_book_r;
    o_bcmd.instr     = bcmd_instr_r;
    o_bcmd.base      = bcmd_base_r;
    o_bcmd.shift     = bcmd_shift_r[SHIFT_W-1:0];
    o_bcmd.tag       = bp_tag_r;

    o_scmd.kind      = scmd_kind_e'(sp_kind_r);
    o_scmd.immediate = sp_imm_r;
    o_scmd.seq       = {scmd_seq_hi_r, scmd_seq_lo_r};
    o_scmd.feed      = sp_feed_r;
    o_scmd.book      = sp_book_r;
    // Block kinds carry the block in the upper bits of the strike
    if ((sp_kind_r == 3'(SCMD_ADD_BLOCK)) || (sp_kind_r == 3'(SCMD_REMOVE_BLOCK))) begin
      o_scmd.strike = strike_t'({scmd_target_r[11:0], BSTRIKE_W'(0)});
    end else begin
      o_scmd.strike = strike_t'(scmd_target_r[11:0]);
    end
    o_scmd.mask      = scmd_mask_r[BLOCK_STRIKES-1:0];
    o_scmd.tag       = sp_tag_r;

    o_prm_wr.valid      = prm_valid_r;
    o_prm_wr.write_prm  = prm_wp_r;
    o_prm_wr.write_win  = prm_ww_r;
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

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  cnt_evt_t [NUM_CNT_SRC-1:0] cnt_in_r;
  logic                       clear_d_r;
  logic [31:0]                fcnt_r[NUM_FCNT];
  logic [31:0]                bcnt_r[NUM_BCNT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_in_r  <= '0;
      clear_d_r <= 1'b0;
    end else begin
      cnt_in_r  <= i_cnt;
      clear_d_r <= cnt_clear_r;
    end
  end

  function automatic logic [INC_W-1:0] hits(cnt_evt_t [NUM_CNT_SRC-1:0] evts, cnt_code_e code,
                                            logic [3:0] index);
    logic [INC_W-1:0] n;
    n = '0;
    for (int s = 0; s < NUM_CNT_SRC; s++) begin
      if (evts[s].valid && (evts[s].code == code) && (evts[s].index == index)) begin
        n = n + 1'b1;
      end
    end
    return n;
  endfunction

  function automatic logic [31:0] sat_add(logic [31:0] value, logic [INC_W-1:0] inc);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(inc);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_fcnt
    for (genvar k = 0; k < NUM_FEED_CNT; k++) begin : g_k
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || clear_d_r) begin
          fcnt_r[f*NUM_FEED_CNT+k] <= '0;
        end else begin
          fcnt_r[f*NUM_FEED_CNT+k] <= sat_add(fcnt_r[f*NUM_FEED_CNT+k],
                                              hits(cnt_in_r, cnt_code_e'(32'(CNT_GAP) + k), 4'(f)));
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BOOKS; b++) begin : g_bcnt
    for (genvar k = 0; k < NUM_BOOK_CNT; k++) begin : g_k
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || clear_d_r) begin
          bcnt_r[b*NUM_BOOK_CNT+k] <= '0;
        end else begin
          bcnt_r[b*NUM_BOOK_CNT+k] <= sat_add(bcnt_r[b*NUM_BOOK_CNT+k],
                                              hits(cnt_in_r, cnt_code_e'(32'(CNT_UNKNOWN) + k), 4'(b)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INTERRUPTS AND DONE REGISTERS
  // ---------------------------------------------------------------------------
  book_vec_t          stale_prev_r;
  logic [NUM_IRQ-1:0] irq_set;
  logic [31:0]        irq_status_nxt;
  logic [31:0]        irq_enable_nxt;
  logic               irq_r;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_STALE] = |(i_stale & ~stale_prev_r);
    for (int s = 0; s < NUM_CNT_SRC; s++) begin
      if (cnt_in_r[s].valid) begin
        case (cnt_in_r[s].code)
          CNT_GAP:   irq_set[IRQ_GAP] = 1'b1;
          CNT_OLD:   irq_set[IRQ_OLD] = 1'b1;
          CNT_UNSUB: irq_set[IRQ_UNSUB] = 1'b1;
          CNT_BAD_TYPE, CNT_UNKNOWN, CNT_DUP_ADD, CNT_FULL, CNT_QTY:
                     irq_set[IRQ_ORDER] = 1'b1;
          default: ;
        endcase
      end
    end
    irq_set[IRQ_CMD_REJECT] = (i_bcmd_done.valid && (i_bcmd_done.status != CMD_ST_OK))
                           || (i_scmd_done.valid && (i_scmd_done.status != CMD_ST_OK));
    irq_set[IRQ_BCMD_DONE] = i_bcmd_done.valid;
    irq_set[IRQ_SCMD_DONE] = i_scmd_done.valid;
    // A source that sets a bit as the host clears it leaves the bit set
    irq_status_nxt = (irq_status_r & ~irq_w1c) | 32'(irq_set);
    irq_enable_nxt = (wr_go && (aw_addr_r == A_IRQ_ENABLE))
                   ? merge(irq_enable_r, w_data_r, wmask & M_IRQ) : irq_enable_r;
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
      if (i_bcmd_done.valid) begin
        bcmd_done_r <= {1'b1, 19'd0, 4'(i_bcmd_done.status), i_bcmd_done.tag};
      end
      if (i_scmd_done.valid) begin
        scmd_done_r <= {1'b1, 19'd0, 4'(i_scmd_done.status), i_scmd_done.tag};
      end
    end
  end

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // READ CHANNEL
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    R_IDLE,
    R_SEL,
    R_OUT,
    R_DATA
  } rstate_e;

  rstate_e     rstate_r;
  waddr_t      raddr_r;
  logic [31:0] rdata_r;
  logic        rvalid_r;

  // Select stage
  logic [31:0] misc_word;
  logic [31:0] book_state;
  logic        is_fcnt;
  logic        is_bcnt;
  logic [3:0]  sel_book;
  logic [31:0] misc_r;
  logic [31:0] fcnt_sel_r;
  logic [31:0] bcnt_sel_r[NUM_BOOK_CNT];
  logic [2:0]  bcnt_off_r;
  logic        is_fcnt_r;
  logic        is_bcnt_r;

  assign s_axil_arready = (rstate_r == R_IDLE);
  assign s_axil_rvalid  = rvalid_r;
  assign s_axil_rdata   = rdata_r;
  assign s_axil_rresp   = RESP_OKAY;

  // Word address fields: BOOK_STATE [13:4] == 0x4, book [3:0]
  //                      FEED_CNT   [13:4] == 0x8, feed [3:2], counter [1:0]
  //                      BOOK_CNT   [13:7] == 0x2, book [6:3], counter [2:0]
  assign sel_book = raddr_r[6:3];
  assign is_fcnt  = (raddr_r[WA_W-1:4] == 10'h008);
  assign is_bcnt  = (raddr_r[WA_W-1:7] == 7'h02) && (32'(raddr_r[2:0]) < NUM_BOOK_CNT)
                 && (32'(sel_book) < NUM_BOOKS);

  always_comb begin
    book_state = '0;
    for (int b = 0; b < NUM_BOOKS; b++) begin
      if (raddr_r[3:0] == 4'(b)) begin
        book_state = {18'd0, 2'(i_book_feed[b]), 1'b0, i_stale[b], i_bound[b], i_active_bank[b],
                      i_gen[b]};
      end
    end
    misc_word = '0;
    if (raddr_r[WA_W-1:4] == 10'h004) begin
      misc_word = book_state;
    end else begin
      case (raddr_r)
        A_ID:          misc_word = ID_VALUE;
        A_SIZE0:       misc_word = SIZE0_VALUE;
        A_SIZE1:       misc_word = SIZE1_VALUE;
        A_STATUS:      misc_word = {20'd0, i_scmd_empty, i_bcmd_empty, 3'd0, i_init_done};
        A_IRQ_STATUS:  misc_word = irq_status_r;
        A_IRQ_ENABLE:  misc_word = irq_enable_r;
        A_STALE:       misc_word = 32'(i_stale);
        A_BOUND:       misc_word = 32'(i_bound);
        A_BCMD_DONE:   misc_word = bcmd_done_r;
        A_SCMD_DONE:   misc_word = scmd_done_r;
        A_BCMD_SEQ_LO: misc_word = bcmd_seq_lo_r;
        A_BCMD_SEQ_HI: misc_word = bcmd_seq_hi_r;
        A_BCMD_INSTR:  misc_word = bcmd_instr_r;
        A_BCMD_BASE:   misc_word = bcmd_base_r;
        A_BCMD_SHIFT:  misc_word = bcmd_shift_r;
        A_SCMD_SEQ_LO: misc_word = scmd_seq_lo_r;
        A_SCMD_SEQ_HI: misc_word = scmd_seq_hi_r;
        A_SCMD_TARGET: misc_word = scmd_target_r;
        A_SCMD_MASK:   misc_word = scmd_mask_r;
        A_PRM_STRIKE:  misc_word = prm_strike_r;
        A_PRM_LNK:     misc_word = prm_lnk_r;
        A_PRM_INV:     misc_word = prm_inv_r;
        A_PRM_C:       misc_word = prm_c_r;
        A_PRM_WLO:     misc_word = prm_wlo_r;
        A_PRM_WHI:     misc_word = prm_whi_r;
        A_PRM_STATE:   misc_word = i_state;
        default:       misc_word = '0;  // write-only and unmapped
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rstate_r <= R_IDLE;
      raddr_r  <= '0;
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
    end else begin
      case (rstate_r)
        R_IDLE: begin
          if (s_axil_arvalid) begin
            raddr_r  <= s_axil_araddr[AXIL_ADDR_W-1:2];
            rstate_r <= R_SEL;
          end
        end
        R_SEL: rstate_r <= R_OUT;
        R_OUT: begin
          rstate_r <= R_DATA;
          rvalid_r <= 1'b1;
          if (is_fcnt_r) begin
            rdata_r <= fcnt_sel_r;
          end else if (is_bcnt_r) begin
            rdata_r <= '0;
            for (int k = 0; k < NUM_BOOK_CNT; k++) begin
              if (bcnt_off_r == 3'(k)) begin
                rdata_r <= bcnt_sel_r[k];
              end
            end
          end else begin
            rdata_r <= misc_r;
          end
        end
        R_DATA: begin
          if (s_axil_rready) begin
            rvalid_r <= 1'b0;
            rstate_r <= R_IDLE;
          end
        end
        default: rstate_r <= R_IDLE;
      endcase
    end
  end

  // Select stage registers: data only
  always_ff @(posedge i_clk) begin
    if (rstate_r == R_SEL) begin
      misc_r     <= misc_word;
      fcnt_sel_r <= fcnt_r[raddr_r[3:0]];
      for (int k = 0; k < NUM_BOOK_CNT; k++) begin
        bcnt_sel_r[k] <= '0;
        for (int b = 0; b < NUM_BOOKS; b++) begin
          if (sel_book == 4'(b)) begin
            bcnt_sel_r[k] <= bcnt_r[b*NUM_BOOK_CNT+k];
          end
        end
      end
      bcnt_off_r <= raddr_r[2:0];
      is_fcnt_r  <= is_fcnt;
      is_bcnt_r  <= is_bcnt;
    end
  end

endmodule
