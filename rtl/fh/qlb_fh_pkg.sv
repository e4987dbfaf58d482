// Sizes, wire format and the records that pass between the feed handler's units.
package qlb_fh_pkg;

  // SIZES
`ifdef QLB_SMALL
  localparam int LINE_WORDS = 64;  // buffer words of A and B
  localparam int REPLAY_WORDS = 16;  // buffer words of R
`elsif QLB_REDUCED
  localparam int LINE_WORDS = 512;
  localparam int REPLAY_WORDS = 512;
`else
  localparam int LINE_WORDS = 8192;
  localparam int REPLAY_WORDS = 2048;
`endif
  localparam int NUM_LINES = 3;
  localparam int NUM_BANKS = 4;  // interleaved buffer banks, one word each
  localparam int HIGH_WATER_RESET = LINE_WORDS * 3 / 4;
  localparam int TAKE_DEPTH = 4;  // reader queue
  localparam int CHUNK_BYTES = 32;  // reader to decoder, four words
  localparam int CHUNK_CREDITS = 8;  // chunks the decoder can take, past the 5-cycle credit loop
`ifdef QLB_REDUCED
  // Layout size. The event FIFO is flops, and a shallower one only adds
  // backpressure on the decoder's walk.
  localparam int EV_FIFO_DEPTH = 4;
`else
  localparam int EV_FIFO_DEPTH = 16;
`endif

  // FIELD WIDTHS
  localparam int SEQ_W = 64;
  localparam int COUNT_W = 16;  // messages in a packet or a request
  localparam int WORD_W = 64;
  localparam int KEEP_W = WORD_W / 8;
  localparam int WADDR_W = $clog2(LINE_WORDS);  // word address, widest line
  localparam int PKT_LEN_W = 11;  // packet bytes
  localparam int MSG_LEN_W = 16;
  localparam int SESSION_W = 64;
  localparam int TIMER_W = 24;
  localparam int RETRY_W = 8;
  localparam int HIGH_WATER_W = 16;
  localparam int CNT_W = 32;
  localparam int FEED_W = 2;
  localparam int INSTR_W = 32;
  localparam int ORDER_ID_W = 64;
  localparam int PRICE_W = 32;
  localparam int QTY_W = 32;

  // WIRE FORMAT
  localparam int HDR_BYTES = 18;
  localparam int MSG_FIRST = HDR_BYTES;  // byte of the first message
  localparam int MIN_BODY_BYTES = 6;
  localparam int MAX_PKT_BYTES = 1472;
  localparam int MAX_PKT_BEATS = MAX_PKT_BYTES / KEEP_W;  // 184

  localparam logic [7:0] MSG_ADD = 8'h41;
  localparam logic [7:0] MSG_MODIFY = 8'h55;
  localparam logic [7:0] MSG_DELETE = 8'h44;
  localparam logic [7:0] MSG_EXECUTE = 8'h45;
  localparam logic [7:0] MSG_CLEAR = 8'h43;
  localparam logic [7:0] MSG_SYSTEM = 8'h53;
  localparam logic [7:0] MSG_TRADE = 8'h50;
  localparam logic [7:0] MSG_STATUS = 8'h48;

  // Body bytes each book type needs
  localparam int BODY_ADD = 22;
  localparam int BODY_MODIFY = 21;
  localparam int BODY_DELETE = 13;
  localparam int BODY_EXECUTE = 17;
  localparam int BODY_CLEAR = 6;

  // Body offsets of the fields
  localparam int OFF_INSTR = 1;
  localparam int OFF_ORDER_ID = 5;
  localparam int OFF_ADD_SIDE = 13;
  localparam int OFF_ADD_PRICE = 14;
  localparam int OFF_ADD_QTY = 18;
  localparam int OFF_MODIFY_PRICE = 13;
  localparam int OFF_MODIFY_QTY = 17;
  localparam int OFF_EXECUTE_QTY = 13;

  // EVENT BEAT
  // Identical to qlb_top's event input
  localparam int EV_DATA_W = 128;
  localparam int EV_USER_W = 100;
  localparam int EV_ID_LSB = 0;
  localparam int EV_PRICE_LSB = 64;
  localparam int EV_QTY_LSB = 96;
  localparam int EV_SEQ_LSB = 0;
  localparam int EV_INSTR_LSB = 64;
  localparam int EV_SIDE_BIT = 96;
  localparam int EV_TYPE_LSB = 97;

  typedef enum logic [2:0] {
    EV_ADD     = 3'd0,
    EV_MODIFY  = 3'd1,
    EV_DELETE  = 3'd2,
    EV_EXECUTE = 3'd3,
    EV_CLEAR   = 3'd4
  } ev_type_e;

  // REQUEST BEAT
  localparam int REQ_DATA_W = 80;

  // HOST PORT
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  // BASIC TYPES
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [KEEP_W-1:0] keep_t;
  typedef logic [WADDR_W-1:0] waddr_t;
  typedef logic [PKT_LEN_W-1:0] pkt_len_t;
  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [RETRY_W-1:0] retry_t;
  typedef logic [HIGH_WATER_W-1:0] high_water_t;
  typedef logic [FEED_W-1:0] feed_t;
  typedef logic [WADDR_W:0] held_t;  // words or descriptors held on a line
  typedef logic [$clog2(CHUNK_BYTES):0] chunk_bytes_t;

  typedef enum logic [1:0] {
    LINE_A = 2'd0,
    LINE_B = 2'd1,
    LINE_R = 2'd2
  } line_e;

  // LINE INPUT BEAT
  typedef struct packed {
    word_t data;
    keep_t keep;
    logic  last;
    logic  user;
  } beat_t;

  // DESCRIPTOR HEAD
  // The end is added as the head is prefetched, so the arbiter compares only
  typedef struct packed {
    seq_t     seq;
    seq_t     seq_end;  // seq + count
    count_t   count;
    waddr_t   addr;     // word of the packet's first byte
    pkt_len_t len;      // packet bytes, header included
  } head_t;

  // READER QUEUE ENTRY
  // A skip carries no packet, and its count is the number of event sequences
  // that the decoder skips
  typedef struct packed {
    logic     skip;
    line_e    line;
    waddr_t   addr;
    pkt_len_t len;
    count_t   first;  // index of the first message to deliver
    count_t   count;
  } take_t;

  // READER TO DECODER
  // Packet bytes in order, byte 0 in bits 7:0. The first chunk of a packet
  // starts at its header.
  typedef struct packed {
    logic [CHUNK_BYTES*8-1:0] data;
    chunk_bytes_t             bytes;  // valid bytes, 1 to 32
    logic                     sop;
    logic                     eop;
    logic                     skip;   // no data, skip count event sequences
    count_t                   first;  // with sop
    count_t                   count;  // with sop or skip
  } chunk_t;

  // LINE COUNTS
  typedef struct packed {
    logic packet;
    logic frame;
    logic runt;
    logic oversize;
    logic session;
    logic malformed;
    logic overflow;
  } line_count_t;

  // LOST RANGE
  typedef struct packed {
    seq_t first;
    seq_t count;
  } lost_t;

endpackage
