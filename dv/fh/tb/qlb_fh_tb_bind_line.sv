// Line ownership, event sequence and register checkers of formal/ bound into the full-size feed handler.
module qlb_fh_tb_bind_line
  import qlb_fh_pkg::*;
#(
    parameter  int WORDS  = LINE_WORDS,
    localparam int ADDR_W = $clog2(WORDS),
    localparam int PTR_W  = ADDR_W + 1,
    localparam int BANK_W = $clog2(NUM_BANKS),
    localparam int ROW_W  = ADDR_W - BANK_W
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_flush,
    input logic     [NUM_BANKS-1:0] i_wr_en,
    input logic     [    ROW_W-1:0] i_wr_row,
    input logic                     i_store,
    input logic     [    PTR_W-1:0] i_store_first,
    input pkt_len_t                 i_store_len,
    input logic                     i_head_valid,
    input head_t                    i_head,
    input logic                     i_head_pop,
    input logic                     i_head_take,
    input logic                     i_read_done,
    input logic                     i_line_drop
);

  // CHECKED WORDS
  // One word in each bank at the start of the ring, one in the middle and
  // the last, so every case wraps over some of them
  localparam int NUM_CHECKED = 6;
  localparam int CHECKED[NUM_CHECKED] = '{0, 1, 2, 3, WORDS / 2 + 5, WORDS - 1};

  for (genvar k = 0; k < NUM_CHECKED; k++) begin : g_word
    qlb_fv_fh_ring #(
        .WORDS     (WORDS),
        .CHECK_WORD(CHECKED[k])
    ) u_fv_fh_ring (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_wr_en      (i_wr_en),
        .i_wr_row     (i_wr_row),
        .i_store      (i_store),
        .i_store_first(i_store_first),
        .i_store_len  (i_store_len),
        .i_head_valid (i_head_valid),
        .i_head       (i_head),
        .i_head_pop   (i_head_pop),
        .i_head_take  (i_head_take),
        .i_read_done  (i_read_done),
        .i_line_drop  (i_line_drop)
    );
  end

endmodule

// BINDS
bind qlb_fh_line qlb_fh_tb_bind_line #(
    .WORDS(WORDS)
) u_tb_line_checks (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_flush      (i_flush),
    .i_wr_en      (bank_wr_en),
    .i_wr_row     (wr_ptr_r[ADDR_W-1:BANK_W]),
    .i_store      (store),
    .i_store_first(first_word),
    .i_store_len  (desc_len),
    .i_head_valid (o_head_valid),
    .i_head       (o_head),
    .i_head_pop   (i_head_pop),
    .i_head_take  (i_head_take),
    .i_read_done  (i_read_done),
    .i_line_drop  ((o_count != '0) && !o_count.packet)
);

bind qlb_fh_decode qlb_fv_fh_evseq u_tb_evseq_checks (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_chunk_valid  (i_chunk_valid),
    .i_chunk        (i_chunk),
    .i_event_base   (i_event_base),
    .i_event_seq    (o_event_seq),
    .i_ev_tvalid    (o_ev_tvalid),
    .i_ev_tready    (i_ev_tready),
    .i_ev_tuser     (o_ev_tuser),
    .i_walk_start   (starting && (go || !has_message)),
    .i_in_packet    (in_packet_r),
    .i_event_made   (is_event),
    .i_skip_done    (skip_chunk),
    .i_fifo_full    (fifo_full),
    .i_message_waits(has_message && data_ready && deliver && book && long_enough && !room)
);

bind qlb_fh_cfg qlb_fv_fh_regs u_tb_regs_checks (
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
