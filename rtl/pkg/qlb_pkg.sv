// Sizes, port formats and the records that pass between the units.
package qlb_pkg;

  // SIZES
`ifdef QLB_SMALL
  localparam int NUM_BOOKS = 2;
  localparam int LEAF_BITS = 8;  // ticks in one leaf word
  localparam int SUMMARY_BITS = 8;  // leaf words per book and side
  localparam int HALF_SETS = 2;  // sets in each order-table half
  localparam int CAM_DEPTH = 4;
  localparam int NUM_STRIKES = 8;
  localparam int BLOCK_STRIKES = 4;  // strikes scanned a cycle
`elsif QLB_REDUCED
  // Layout size. Every RAM kind still maps to register-file tiles, and the
  // smallest (ladder and best leaves, last deltas) hold 512 bits.
  localparam int NUM_BOOKS = 2;
  localparam int LEAF_BITS = 16;
  localparam int SUMMARY_BITS = 16;
  localparam int HALF_SETS = 8;
  localparam int CAM_DEPTH = 4;
  localparam int NUM_STRIKES = 64;
  localparam int BLOCK_STRIKES = 4;
`else
  localparam int NUM_BOOKS = 16;
  localparam int LEAF_BITS = 64;
  localparam int SUMMARY_BITS = 64;
  localparam int HALF_SETS = 8192;
  localparam int CAM_DEPTH = 32;
  localparam int NUM_STRIKES = 4096;
  localparam int BLOCK_STRIKES = 16;
`endif
  localparam int NUM_FEEDS = 4;
  localparam int NUM_WAYS = 4;
  localparam int NUM_LANES = 2;
  localparam int NUM_TICKS = LEAF_BITS * SUMMARY_BITS;
  localparam int NUM_SETS = 2 * HALF_SETS;
  localparam int NUM_BLOCKS = NUM_STRIKES / BLOCK_STRIKES;
  localparam int LANE_STRIKES = NUM_STRIKES / NUM_LANES;

  // INDEX WIDTHS
  localparam int BOOK_W = (NUM_BOOKS > 1) ? $clog2(NUM_BOOKS) : 1;
  localparam int FEED_W = $clog2(NUM_FEEDS);
  localparam int TICK_W = $clog2(NUM_TICKS);
  localparam int LEAF_W = $clog2(LEAF_BITS);
  localparam int SUMMARY_W = $clog2(SUMMARY_BITS);
  localparam int SET_W = (HALF_SETS > 1) ? $clog2(HALF_SETS) : 1;
  localparam int WAY_W = $clog2(NUM_WAYS);
  localparam int CAM_W = $clog2(CAM_DEPTH);
  localparam int STRIKE_W = $clog2(NUM_STRIKES);
  localparam int BLOCK_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam int BSTRIKE_W = $clog2(BLOCK_STRIKES);
  localparam int LSTRIKE_W = $clog2(LANE_STRIKES);

  // FIELD WIDTHS
  localparam int ORDER_ID_W = 64;
  localparam int PRICE_W = 32;
  localparam int QTY_W = 32;
  localparam int SEQ_W = 64;
  localparam int INSTR_W = 32;
  localparam int EPOCH_W = 15;
  localparam int QSUM_W = 49;  // live quantity of a level, table and CAM full
  localparam int COUNT_W = 17;  // live orders of a level, table and CAM full
  localparam int GEN_W = 8;
  localparam int TAG_W = 8;
  localparam int SHIFT_W = 13;  // signed slide shift in ticks

  // FIXED POINT
  localparam int LN_W = 32;  // ln S, ln K and window bounds, signed Q5.26
  localparam int LN_FRAC = 26;
  localparam int INV_M_W = 18;  // 1/(sigma*sqrt(T)) mantissa, unsigned
  localparam int INV_SH_W = 6;
  localparam int D1_W = 32;  // d1 in CDF segments, signed Q10.21
  localparam int D1_FRAC = 21;
  localparam int DELTA_W = 16;  // signed Q1.15
  localparam int MID_W = PRICE_W + 1;  // mid in half ticks
  localparam int LNTAB_SEGS = 1024;
  localparam int CDF_SEGS = 256;
  localparam int CDF_FRAC = 20;  // CDF table entries, unsigned Q0.20

  // PORT FORMATS
  localparam int EV_DATA_W = 128;
  localparam int EV_USER_W = 100;
  localparam int LVL_DATA_W = 256;
  localparam int LVL_USER_W = 144;
  localparam int LVL_REC_W = 128;
  localparam int DLT_DATA_W = 128;
  localparam int DLT_USER_W = 80;
  localparam int DLT_LANE_W = 64;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;

  // FIFO AND CREDIT DEPTHS
`ifdef QLB_REDUCED
  // The stream FIFOs are flops and would be most of the reduced layout at full
  // depth. Smaller ones only add backpressure, and the command FIFOs keep the
  // depths that the host sees.
  localparam int EV_FIFO_DEPTH = 4;
  localparam int LVL_FIFO_DEPTH = 4;
  localparam int DLT_FIFO_DEPTH = 8;
`else
  localparam int EV_FIFO_DEPTH = 16;
  localparam int LVL_FIFO_DEPTH = 16;
  localparam int DLT_FIFO_DEPTH = 32;
`endif
  localparam int BCMD_FIFO_DEPTH = 4;  // per feed
  localparam int SCMD_FIFO_DEPTH = 8;

  // BASIC TYPES
  typedef logic [BOOK_W-1:0] book_t;
  typedef logic [FEED_W-1:0] feed_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [QTY_W-1:0] qty_t;
  typedef logic [ORDER_ID_W-1:0] order_id_t;
  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [QSUM_W-1:0] qsum_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STRIKE_W-1:0] strike_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic signed [LN_W-1:0] ln_t;
  typedef logic signed [D1_W-1:0] d1_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [NUM_BOOKS-1:0] book_vec_t;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } side_e;

  typedef enum logic [2:0] {
    EV_ADD     = 3'd0,
    EV_MODIFY  = 3'd1,
    EV_DELETE  = 3'd2,
    EV_EXECUTE = 3'd3,
    EV_CLEAR   = 3'd4
  } ev_type_e;

  // EVENT BEAT FIELDS
  localparam int EV_ID_LSB = 0;
  localparam int EV_PRICE_LSB = 64;
  localparam int EV_QTY_LSB = 96;
  localparam int EV_SEQ_LSB = 0;
  localparam int EV_INSTR_LSB = 64;
  localparam int EV_SIDE_BIT = 96;
  localparam int EV_TYPE_LSB = 97;

  // LEVEL RECORDS
  typedef enum logic [3:0] {
    REC_NONE     = 4'd0,
    REC_LEVEL    = 4'd1,
    REC_CLEAR    = 4'd2,
    REC_CMD      = 4'd3,
    REC_SNAPSHOT = 4'd4,
    REC_SLIDE    = 4'd5
  } rec_kind_e;

  typedef enum logic [3:0] {
    CMD_ST_OK         = 4'd0,
    CMD_ST_BOUND      = 4'd1,  // add: book or (feed, instrument) already bound
    CMD_ST_UNBOUND    = 4'd2,  // book not bound to the command's feed
    CMD_ST_SLIDE_BEST = 4'd3,  // slide would push a best out of the window
    CMD_ST_SLIDE_BUSY = 4'd4,  // slide already pending
    CMD_ST_SLIDE_ARG  = 4'd5,  // shift not a multiple of a leaf or too large
    CMD_ST_OWNER      = 4'd6   // strike block owned by another book
  } cmd_status_e;

  typedef struct packed {
    logic [11:0] reserved;
    logic [3:0]  status;
    tag_t        tag;
    rec_kind_e   kind;
    logic        reserved_bit;
    side_e       side;
    count_t      count;
    qsum_t       qty;
    price_t      price;
  } lvl_rec_t;

  // Book flags of the level beat
  localparam int FLAG_STALE = 0;
  localparam int FLAG_BID_EMPTY = 1;
  localparam int FLAG_ASK_EMPTY = 2;
  localparam int FLAG_LOCKED = 3;
  localparam int FLAG_CROSSED = 4;
  localparam int FLAG_BID_WINDOW = 5;
  localparam int FLAG_ASK_WINDOW = 6;
  localparam int NUM_FLAGS = 8;

  typedef struct packed {
    logic [1:0]           reserved;
    logic [NUM_FLAGS-1:0] flags;
    logic [1:0]           feed;
    logic [3:0]           book;
    price_t               best_ask;
    price_t               best_bid;
    seq_t                 seq;
  } lvl_user_t;

  // DELTA BEAT
  typedef struct packed {
    logic [18:0] reserved;
    logic        valid;
    logic [11:0] strike;
    delta_t      put;
    delta_t      call;
  } dlt_lane_t;

  typedef struct packed {
    logic [2:0] reserved;
    logic       bank;
    gen_t       gen;
    logic [3:0] book;
    seq_t       seq;
  } dlt_user_t;

  // BOOK COMMANDS
  typedef enum logic [1:0] {
    BCMD_ADD_INSTR    = 2'd0,
    BCMD_REMOVE_INSTR = 2'd1,
    BCMD_SLIDE        = 2'd2,
    BCMD_STALE_CLEAR  = 2'd3
  } bcmd_kind_e;

  typedef struct packed {
    bcmd_kind_e                kind;
    logic                      immediate;
    seq_t                      seq;
    feed_t                     feed;
    book_t                     book;
    logic [INSTR_W-1:0]        instr;
    price_t                    base;       // window base of an added book
    logic signed [SHIFT_W-1:0] shift;
    tag_t                      tag;
  } bcmd_t;

  // Book command as applied in a slot
  typedef struct packed {
    logic                      valid;
    logic                      ok;
    cmd_status_e               status;
    bcmd_kind_e                kind;
    book_t                     book;
    price_t                    base;
    logic signed [SHIFT_W-1:0] shift;
    tag_t                      tag;
    epoch_t                    epoch;   // book epoch before the slot, set by the order table
  } bcmd_apply_t;

  // SCHED COMMANDS
  typedef enum logic [2:0] {
    SCMD_BANK_SWAP     = 3'd0,
    SCMD_ADD_STRIKE    = 3'd1,
    SCMD_REMOVE_STRIKE = 3'd2,
    SCMD_ADD_BLOCK     = 3'd3,
    SCMD_REMOVE_BLOCK  = 3'd4
  } scmd_kind_e;

  typedef struct packed {
    scmd_kind_e               kind;
    logic                     immediate;
    seq_t                     seq;
    feed_t                    feed;
    book_t                    book;
    strike_t                  strike;     // strike, or block in the upper bits
    logic [BLOCK_STRIKES-1:0] mask;       // strikes of an added block
    tag_t                     tag;
  } scmd_t;

  typedef struct packed {
    logic        valid;
    tag_t        tag;
    cmd_status_e status;
  } cmd_done_t;

  // SLOT: INGRESS TO ORDER TABLE
  typedef struct packed {
    logic        valid;
    feed_t       feed;
    seq_t        seq;
    logic        seq_ok;     // in order, baseline or gap; false for an old sequence
    logic        apply;      // subscribed, good type and sequence: the book acts on it
    book_t       book;
    ev_type_e    ev_type;
    order_id_t   order_id;
    side_e       side;
    price_t      price;
    qty_t        qty;
    book_vec_t   stale_set;  // books marked stale by this slot
    bcmd_apply_t bcmd;
  } slot_t;

  // LADDER OPERATION: ORDER TABLE TO LADDER
  typedef struct packed {
    logic                  valid;
    book_t                 book;
    side_e                 side;
    price_t                price;
    logic signed [QTY_W:0] qty_delta;
    logic signed [1:0]     count_delta;
    logic                  walked;       // the active slide walk has passed this order
  } lop_t;

  // Slot as it leaves the order table, after its ladder operations
  typedef struct packed {
    logic        valid;
    feed_t       feed;
    seq_t        seq;
    logic        seq_ok;
    logic        beat;       // the slot emits an event beat for its book
    book_t       book;
    logic        clear;      // the event clears its book
    book_vec_t   stale_set;
    book_vec_t   stale_clr;
    bcmd_apply_t bcmd;
  } slot_meta_t;

  // LADDER TO BEST
  typedef struct packed {
    logic   valid;
    book_t  book;
    side_e  side;
    price_t price;
    qsum_t  qty;
    count_t count;
  } lvl_upd_t;

  typedef struct packed {
    logic                    valid;
    book_t                   book;
    side_e                   side;
    logic [SUMMARY_W-1:0]    leaf_index;
    logic [LEAF_BITS-1:0]    leaf;
    logic [SUMMARY_BITS-1:0] summary;
  } occ_upd_t;

  // SLOT TOKEN: BEST TO MID LOG
  typedef struct packed {
    logic      valid;
    feed_t     feed;
    seq_t      seq;
    logic      seq_ok;
    logic      book_valid;
    book_t     book;
    logic      bid_valid;
    price_t    bid;
    logic      ask_valid;
    price_t    ask;
    logic      clr_valid;   // clr_book has no mid after the slot, emptied or waiting
    book_t     clr_book;
    book_vec_t stale;
    logic      bests_only;  // bests update outside a slot, applies no command
  } book_token_t;

  // SLOT TOKEN: MID LOG TO SCHED
  typedef struct packed {
    logic      valid;
    feed_t     feed;
    seq_t      seq;
    logic      seq_ok;
    logic      book_valid;
    book_t     book;
    logic      has_mid;
    logic      mid_changed;
    ln_t       ln_s;
    logic      clr_valid;
    book_t     clr_book;
    book_vec_t stale;
    logic      bests_only;
  } mid_token_t;

  // DISPATCH: SCHED TO DELTA
  typedef struct packed {
    logic    valid;
    strike_t strike;
    logic    force_emit;  // first result since the strike was added
  } lane_req_t;

  typedef struct packed {
    logic                      valid;
    book_t                     book;
    logic                      bank;
    gen_t                      gen;
    ln_t                       ln_s;
    seq_t                      stamp;
    lane_req_t [NUM_LANES-1:0] lane;
  } dispatch_t;

  // Rail state of a strike's last result
  typedef enum logic [1:0] {
    RAIL_NONE = 2'd0,
    RAIL_LOW  = 2'd1,
    RAIL_HIGH = 2'd2
  } rail_e;

  typedef struct packed {
    logic    valid;
    strike_t strike;
    rail_e   rail;
  } lane_result_t;

  // Strike adds or removals of one block, which drop the lanes' results in flight
  typedef struct packed {
    logic                     valid;
    block_t                   block;
    logic [BLOCK_STRIKES-1:0] mask;   // strikes of the block that change
    logic                     alive;  // added, or removed when clear
  } strike_evt_t;

  // HOST PARAMETER WRITES
  typedef struct packed {
    ln_t                 ln_k;
    logic [INV_M_W-1:0]  inv_m;
    logic [INV_SH_W-1:0] inv_sh;
    d1_t                 c;
  } strike_prm_t;

  typedef struct packed {
    ln_t lo;
    ln_t hi;
  } strike_win_t;

  typedef struct packed {
    logic        valid;
    logic        write_prm;
    logic        write_win;
    logic        bank;
    strike_t     strike;
    strike_prm_t prm;
    strike_win_t win;
  } prm_wr_t;

  // ERROR AND EVENT COUNTS
  typedef enum logic [3:0] {
    CNT_GAP      = 4'd0,  // per feed
    CNT_OLD      = 4'd1,  // per feed
    CNT_UNSUB    = 4'd2,  // per feed
    CNT_BAD_TYPE = 4'd3,  // per feed
    CNT_UNKNOWN  = 4'd4,  // per book
    CNT_DUP_ADD  = 4'd5,  // per book
    CNT_FULL     = 4'd6,  // per book
    CNT_QTY      = 4'd7,  // per book
    CNT_CMD_REJ  = 4'd8   // per book
  } cnt_code_e;

  typedef struct packed {
    logic       valid;
    cnt_code_e  code;
    logic [3:0] index;
  } cnt_evt_t;

  localparam int NUM_FEED_CNT = 4;
  localparam int NUM_BOOK_CNT = 5;
  localparam int NUM_CNT_SRC = 5;  // ingress feed, ingress command, order table, ladder, sched

  // WINDOW SLIDES
  localparam int FOLD_CREDITS = 4;  // level FIFO entries kept for fold beats
  localparam int GUARD_W = 8;  // slots without a free ladder cycle before the guard
  // Slide accepted by the ladder, queued for the order table's walk
  typedef struct packed {
    logic       valid;
    book_t      book;
    epoch_t     epoch;     // book epoch at the slide's slot
    price_t     base;      // new window base
    price_t     enter_lo;  // entering range [enter_lo, enter_hi), leaf aligned
    price_t     enter_hi;
    logic [1:0] build;     // per side: entering orders go to the rebuild RAM
  } slide_req_t;
  // Live order of the walked book, from the walk to the ladder
  typedef struct packed {
    logic   valid;
    book_t  book;
    side_e  side;
    logic   beyond;  // outside the new window on the market side: count only
    price_t price;
    qty_t   qty;
  } rb_add_t;
  typedef struct packed {
    logic  valid;
    book_t book;
  } walk_done_t;
  // Fold snapshot or slide completion, from the ladder to best
  typedef struct packed {
    logic   valid;
    logic   done;   // completion record; price is the new base
    book_t  book;
    feed_t  feed;
    seq_t   seq;    // newest accepted sequence of the book's feed before the fold
    side_e  side;
    price_t price;
    qsum_t  qty;
    count_t count;
  } snap_t;
  // Slide state for the registers
  typedef struct packed {
    book_vec_t pending;    // accepted and not complete
    logic      walking;
    book_t     walk_book;
  } slide_stat_t;

  // ORDER-ID HASH FOLDS
  function automatic logic [12:0] rotl13(logic [12:0] value, int amount);
    return (value << amount) | (value >> (13 - amount));
  endfunction

  function automatic logic [12:0] hash_fold0(order_id_t id);
    return id[12:0] ^ id[25:13] ^ id[38:26] ^ id[51:39] ^ {1'b0, id[63:52]};
  endfunction

  function automatic logic [12:0] hash_fold1(order_id_t id);
    return rotl13(id[12:0], 7) ^ rotl13(id[25:13], 2) ^ rotl13(id[38:26], 11) ^
        rotl13(id[51:39], 5) ^ rotl13({1'b0, id[63:52]}, 9);
  endfunction

endpackage
