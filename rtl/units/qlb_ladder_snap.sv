// Snapshot channel of the ladder's fold records, with its credits and feed sequences.
module qlb_ladder_snap
  import qlb_pkg::*;
  import qlb_ladder_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_meta_t       i_meta,         // feed and sequence only
    /* verilator lint_on UNUSEDSIGNAL */
    input  book_t            i_active_book,
    input  feed_t            i_active_feed,
    input  base_t            i_active_base,
    input  logic             i_drop,
    input  logic       [1:0] i_issue,        // fold issued per side
    input  logic             i_completion,   // completion record of the active slide
    input  logic             i_fold_credit,
    input  lvl_upd_t   [1:0] i_fold,         // side levels, NUM_STAGES after the issue
    output logic             o_have_credit,
    output snap_t            o_snap
);

  localparam int CREDIT_W = $clog2(FOLD_CREDITS + 1) + 1;

  typedef struct packed {
    logic  valid;
    logic  done;
    side_e side;
    seq_t  seq;
  } channel_t;

  // NEWEST SEQUENCE PER FEED
  // A slot's ops on a side are all in once its second cycle starts, so a fold
  // in that cycle already carries the slot's sequence.
  logic                  meta_d1_valid_r;
  feed_t                 meta_d1_feed_r;
  seq_t                  meta_d1_seq_r;
  seq_t  [NUM_FEEDS-1:0] feed_seq_r;
  seq_t                  fold_seq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_d1_valid_r <= 1'b0;
      feed_seq_r      <= '0;
    end else begin
      meta_d1_valid_r <= i_meta.valid && i_meta.seq_ok;
      if (meta_d1_valid_r) begin
        feed_seq_r[meta_d1_feed_r] <= meta_d1_seq_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    meta_d1_feed_r <= i_meta.feed;
    meta_d1_seq_r  <= i_meta.seq;
  end

  assign fold_seq = (meta_d1_valid_r && (meta_d1_feed_r == i_active_feed)) ? meta_d1_seq_r
                                                                          : feed_seq_r[i_active_feed];

  // CHANNEL AND CREDITS
  // A dropped slide takes its snapshots still in the pipeline with it and
  // gives their credits back. The one leaving in the drop cycle still goes,
  // and so does a completion record, which belongs to the slide before.
  channel_t [NUM_STAGES-1:0] channel_r;
  channel_t                  channel_in;
  logic     [  CREDIT_W-1:0] credit_r;
  logic     [  CREDIT_W-1:0] killed;

  always_comb begin
    channel_in       = '0;
    channel_in.valid = (i_issue != '0) || i_completion;
    channel_in.done  = i_completion;
    channel_in.side  = i_issue[SIDE_ASK] ? SIDE_ASK : SIDE_BID;
    channel_in.seq   = fold_seq;
    killed           = '0;
    if (i_drop) begin
      for (int i = 0; i < NUM_STAGES - 1; i++) begin
        killed = killed + CREDIT_W'(channel_r[i].valid && !channel_r[i].done);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_r <= '0;
      credit_r  <= CREDIT_W'(FOLD_CREDITS);
    end else begin
      channel_r <= {channel_r[NUM_STAGES-2:0], channel_in};
      if (i_drop) begin
        for (int i = 0; i < NUM_STAGES - 1; i++) begin
          channel_r[i+1].valid <= channel_r[i].valid && channel_r[i].done;
        end
      end
      credit_r <= credit_r + CREDIT_W'(i_fold_credit) + killed - CREDIT_W'(channel_in.valid);
    end
  end

  assign o_have_credit = (credit_r != '0);

  // SNAPSHOT RECORD
  // Book, feed and base stay fixed while a slide has records in the channel
  book_t    snap_book_r;
  feed_t    snap_feed_r;
  price_t   snap_base_r;
  /* verilator lint_off UNUSEDSIGNAL */
  lvl_upd_t snap_fold;  // book and side come from the channel
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (channel_in.valid) begin
      snap_book_r <= i_active_book;
      snap_feed_r <= i_active_feed;
      snap_base_r <= {i_active_base, LEAF_W'(0)};
    end
  end

  assign snap_fold = i_fold[channel_r[NUM_STAGES-1].side];

  always_comb begin
    o_snap       = '0;
    o_snap.valid = channel_r[NUM_STAGES-1].valid;
    o_snap.done  = channel_r[NUM_STAGES-1].done;
    o_snap.book  = snap_book_r;
    o_snap.feed  = snap_feed_r;
    o_snap.seq   = channel_r[NUM_STAGES-1].seq;
    if (channel_r[NUM_STAGES-1].done) begin
      o_snap.price = snap_base_r;
    end else begin
      o_snap.side  = channel_r[NUM_STAGES-1].side;
      o_snap.price = snap_fold.price;
      o_snap.qty   = snap_fold.qty;
      o_snap.count = snap_fold.count;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((i_issue == 2'b11) || ((i_issue != '0) && i_completion)))
  else $error("qlb_ladder_snap: two records in one cycle");
  a_snap_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snap.valid && !o_snap.done |-> snap_fold.valid)
  else $error("qlb_ladder_snap: snapshot without its fold");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(FOLD_CREDITS))
  else $error("qlb_ladder_snap: more fold credits than FOLD_CREDITS");
  a_record_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) channel_in.valid |-> o_have_credit)
  else $error("qlb_ladder_snap: record sent without a credit");
`endif

endmodule
