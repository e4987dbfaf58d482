// Level-stream checker: event beats in order, slide snapshots against the level history.
module qlb_tb_lvl_check
  import qlb_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input int                    i_segment,     // Z lines executed so far
    input logic                  i_ev_tvalid,
    input logic                  i_ev_tready,
    input logic [     SEQ_W-1:0] i_ev_seq,
    input logic [           1:0] i_ev_feed,
    input logic                  i_lvl_tvalid,
    input logic                  i_lvl_tready,
    input logic [LVL_DATA_W-1:0] i_lvl_tdata,
    input logic [LVL_USER_W-1:0] i_lvl_tuser
);

  localparam int BEAT_W = LVL_USER_W + LVL_DATA_W;
  localparam int NUM_FIELDS = 20;
  localparam int USER = LVL_DATA_W;  // TUSER offset in a beat
  localparam int FLAGS = USER + 134;

  typedef logic [BEAT_W-1:0] beat_t;  // {tuser, tdata}
  typedef longint unsigned seq_t;

  typedef struct {
    int segment;
    int feed;
    seq_t seq;
    int book;
    seq_t base;
    seq_t lo;  // entering range [lo, hi)
    seq_t hi;
    bit built[2];
    bit ended;
    seq_t end_seq;  // clear or removal that ended it
    bit done;
    seq_t done_seq;
    seq_t done_cycle;
    int snapshots;
  } slide_t;

  typedef struct {
    int   slide;
    int   side;
    seq_t price;
  } level_t;

  typedef struct {
    int   slide;
    int   side;
    seq_t price;
    seq_t seq;    // event beat that left the record out
    int   line;
  } omitted_t;

  typedef struct {
    int   feed;
    seq_t seq;
    int   limit;
    int   line;
  } bound_t;

  // EXPECTED BEATS
  beat_t expected[$];
  int expected_line[$];  // line in the level file
  int expected_wait[$];  // sides that may report waiting
  int segment_start[$];  // first expected beat after each RESET marker
  int next;  // next expected beat
  int segment;
  int received;
  string file_name;

  // SLIDES
  slide_t slides[$];
  int slide_index[string];  // "segment feed seq"
  level_t levels[$];  // every level with a history, per slide
  int history_first[string];  // "slide side price", into the history arrays
  int history_count[string];
  seq_t history_at[$];
  seq_t history_qty[$];
  int history_cnt[$];
  seq_t snapshot_seq[string];  // "slide side price"
  seq_t live_seq[string];  // first record of a level the folds passed untouched
  omitted_t omitted[$];
  int current[NUM_BOOKS];  // slide of each book, -1 for none
  int armed[NUM_BOOKS];  // slides seen on the book so far
  bound_t bounds[$];
  seq_t accept_cycle[logic [65:0]];  // first acceptance per feed and sequence
  seq_t newest[4];  // highest sequence sent per feed
  bit sent[4];
  int snapshot_total;
  int completions;
  bit trace;  // +lvl_trace prints every beat received
  int waiting_beats;  // beats that showed a side waiting
  int left_out;  // records left out for quiet levels

  // RECORD FORMAT
  function automatic logic [LVL_REC_W-1:0] pack_record(
      logic [3:0] kind, logic side, logic [31:0] price, logic [48:0] qty, logic [16:0] count,
      logic [7:0] tag, logic [3:0] status);
    logic [LVL_REC_W-1:0] record;
    record          = '0;
    record[31:0]    = price;
    record[80:32]   = qty;
    record[97:81]   = count;
    record[98]      = side;
    record[103:100] = kind;
    record[111:104] = tag;
    record[115:112] = status;
    return record;
  endfunction

  // These views read only some fields. Reserved bits are reported by format_beat.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic string stim_of_beat(beat_t beat);
    return qlb_tb_pkg::stim_of_event(beat[USER+133:USER+132], beat[USER+63:USER]);
  endfunction

  function automatic string format_record(logic [LVL_REC_W-1:0] record);
    return $sformatf(
        "%0d %0d %0d %0d %0d %0d %0d",
        record[103:100],
        record[98],
        record[31:0],
        record[80:32],
        record[97:81],
        record[111:104],
        record[115:112]
    );
  endfunction

  function automatic logic [LVL_REC_W-1:0] record_of(beat_t beat, int index);
    return beat[index*LVL_REC_W+:LVL_REC_W];
  endfunction

  function automatic int kind_of(beat_t beat, int index);
    return int'(beat[index*LVL_REC_W+100+:4]);
  endfunction

  function automatic int book_of(beat_t beat);
    return int'(beat[USER+128+:4]);
  endfunction

  function automatic int feed_of(beat_t beat);
    return int'(beat[USER+132+:2]);
  endfunction

  function automatic seq_t seq_of(beat_t beat);
    return beat[USER+:64];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bits outside the named fields are shown after the fields, so a beat that differs
  // only in reserved bits still prints differently.
  function automatic string format_beat(beat_t beat);
    logic  [LVL_DATA_W-1:0] data;
    logic  [         141:0] user;
    beat_t                  reserved;
    string                  text;
    data = beat[LVL_DATA_W-1:0];
    user = beat[USER+141:USER];
    text = $sformatf(
        "%0d %0d %0d %0d %0d %0d %s %s",
        user[63:0],
        user[131:128],
        user[133:132],
        user[141:134],
        user[95:64],
        user[127:96],
        format_record(
            data[127:0]
        ),
        format_record(
            data[255:128]
        )
    );
    reserved = beat & ~{2'b00, {142{1'b1}}, pack_record('1, '1, '1, '1, '1, '1, '1),
                        pack_record('1, '1, '1, '1, '1, '1, '1)};
    if (reserved != '0) text = {text, $sformatf(" reserved bits %0h", reserved)};
    return text;
  endfunction

  // LOAD
  function automatic string slide_key(int seg, int feed, seq_t seq);
    return $sformatf("%0d %0d %0d", seg, feed, seq);
  endfunction

  function automatic string level_key(int slide, int side, seq_t price);
    return $sformatf("%0d %0d %0d", slide, side, price);
  endfunction

  function automatic bit read_slide_line(string text, int seg);
    slide_t slide;
    int     built_bid;
    int     built_ask;
    if ($sscanf(
            text,
            "SLIDE %d %d %d %d %d %d %d %d",
            slide.feed,
            slide.seq,
            slide.book,
            slide.base,
            slide.lo,
            slide.hi,
            built_bid,
            built_ask
        ) != 8 || slide.book < 0 || slide.book >= NUM_BOOKS || slide.feed < 0 ||
            slide.feed > 3 || !qlb_tb_pkg::field_u64(text, 2, slide.seq)) begin
      return 1'b0;
    end
    slide.segment                                      = seg;
    slide.built[0]                                     = built_bid != 0;
    slide.built[1]                                     = built_ask != 0;
    slide.ended                                        = 1'b0;
    slide.done                                         = 1'b0;
    slide.snapshots                                    = 0;
    slide_index[slide_key(seg, slide.feed, slide.seq)] = slides.size();
    slides.push_back(slide);
    return 1'b1;
  endfunction

  function automatic bit read_end_line(string text, int seg);
    int   feed;
    seq_t seq;
    seq_t end_seq;
    if ($sscanf(
            text, "END %d %d %d", feed, seq, end_seq
        ) != 3 || !qlb_tb_pkg::field_u64(text, 2, seq) || !qlb_tb_pkg::field_u64(
            text, 3, end_seq
        ) || !slide_index.exists(
            slide_key(seg, feed, seq)
        )) begin
      return 1'b0;
    end
    slides[slide_index[slide_key(seg, feed, seq)]].ended   = 1'b1;
    slides[slide_index[slide_key(seg, feed, seq)]].end_seq = end_seq;
    return 1'b1;
  endfunction

  // History entries of one level come together and in sequence order.
  function automatic bit read_history_line(string text, int seg);
    int    feed;
    seq_t  seq;
    int    side;
    seq_t  price;
    seq_t  at;
    seq_t  qty;
    int    count;
    int    slide;
    string key;
    if ($sscanf(
            text, "H %d %d %d %d %d %d %d", feed, seq, side, price, at, qty, count
        ) != 7 || !qlb_tb_pkg::field_u64(text, 2, seq) || !qlb_tb_pkg::field_u64(
            text, 5, at
        ) || !slide_index.exists(
            slide_key(seg, feed, seq)
        ) || side < 0 || side > 1) begin
      return 1'b0;
    end
    slide = slide_index[slide_key(seg, feed, seq)];
    key   = level_key(slide, side, price);
    if (!history_first.exists(key)) begin
      history_first[key] = history_at.size();
      history_count[key] = 0;
      levels.push_back('{slide, side, price});
    end else if (history_first[key] + history_count[key] != history_at.size()
                 || history_at[history_at.size()-1] >= at) begin
      return 1'b0;
    end
    history_at.push_back(at);
    history_qty.push_back(qty);
    history_cnt.push_back(count);
    history_count[key]++;
    return 1'b1;
  endfunction

  function automatic void load(string path);
    int           fd;
    int           line;
    int           count;
    int           wait_mask;
    string        text;
    logic  [63:0] f         [NUM_FIELDS];
    beat_t        beat;

    file_name     = path;
    trace         = $test$plusargs("lvl_trace");
    waiting_beats = 0;
    left_out      = 0;
    next          = 0;
    segment       = 0;
    received      = 0;
    wait_mask     = 0;
    segment_start.push_back(0);
    fd = qlb_tb_pkg::open_read(path);
    if (fd == 0) return;
    line = 0;
    forever begin
      text = qlb_tb_pkg::next_line(fd, line);
      if (text == "") break;
      if (text == "RESET") begin
        segment_start.push_back(expected.size());
        continue;
      end
      if (text.len() > 1 && text[0] >= "A" && text[0] <= "Z") begin
        case (text[0])
          "W":
          if ($sscanf(text, "WAIT %d", wait_mask) == 1 && wait_mask >= 0 && wait_mask <= 3)
            continue;
          "S": if (read_slide_line(text, segment_start.size() - 1)) continue;
          "E": if (read_end_line(text, segment_start.size() - 1)) continue;
          "H": if (read_history_line(text, segment_start.size() - 1)) continue;
          default: ;
        endcase
        qlb_tb_pkg::fail($sformatf("%s line %0d: cannot read \"%s\"", path, line, text));
        continue;
      end
      count = $sscanf(
          text,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14],
          f[15],
          f[16],
          f[17],
          f[18],
          f[19]
      );
      if (count == NUM_FIELDS && !qlb_tb_pkg::field_u64(text, 0, f[0])) count = 0;
      beat = {
        2'b00,
        f[3][7:0],
        f[2][1:0],
        f[1][3:0],
        f[5][31:0],
        f[4][31:0],
        f[0],
        pack_record(
            f[13][3:0], f[14][0], f[15][31:0], f[16][48:0], f[17][16:0], f[18][7:0], f[19][3:0]
        ),
        pack_record(f[6][3:0], f[7][0], f[8][31:0], f[9][48:0], f[10][16:0], f[11][7:0], f[12][3:0])
      };
      if (count != NUM_FIELDS || format_beat(beat) != text) begin
        qlb_tb_pkg::fail($sformatf("%s line %0d: cannot read \"%s\"", path, line, text));
        continue;
      end
      expected.push_back(beat);
      expected_line.push_back(line);
      expected_wait.push_back(wait_mask);
      wait_mask = 0;
    end
    $fclose(fd);
    start_segment(0);
  endfunction

  function automatic int segment_end(int index);
    return (index + 1 < segment_start.size()) ? segment_start[index+1] : expected.size();
  endfunction

  function automatic void start_segment(int index);
    check_bounds();
    for (int book = 0; book < NUM_BOOKS; book++) begin
      current[book] = -1;
      armed[book]   = 0;
    end
    omitted.delete();
    accept_cycle.delete();
    for (int feed = 0; feed < 4; feed++) sent[feed] = 1'b0;
    segment = index;
  endfunction

  // SLIDE STATE
  // Records and counts are read a field at a time below.
  /* verilator lint_off UNUSEDSIGNAL */
  // A book's slide becomes current with the first expected beat of the book at or
  // after the slide's sequence, which is its command beat.
  function automatic void arm(int book, int feed, seq_t seq);
    int seen;
    seen = 0;
    foreach (slides[i]) begin
      if (slides[i].segment != segment || slides[i].book != book) continue;
      seen++;
      if (seen > armed[book] && slides[i].feed == feed && slides[i].seq <= seq) begin
        if (current[book] >= 0 && !slides[current[book]].done && !slides[current[book]].ended) begin
          qlb_tb_pkg::fail($sformatf(
                           "book %0d: slide at sequence %0d accepted before the one at %0d completed",
                           book,
                           slides[i].seq,
                           slides[current[book]].seq
                           ));
        end
        current[book] = i;
        armed[book]   = seen;
      end
    end
  endfunction

  // The event beat with sequence seq was made while the slide could hold quiet levels
  // and waiting sides.
  function automatic bit in_slide(int slide, seq_t seq);
    if (slide < 0 || seq < slides[slide].seq) return 1'b0;
    if (slides[slide].ended && seq >= slides[slide].end_seq) return 1'b0;
    if (slides[slide].done && seq > slides[slide].done_seq) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit entering(int slide, int side, seq_t price);
    return slides[slide].built[side] && price >= slides[slide].lo && price < slides[slide].hi;
  endfunction

  function automatic void level_at(int slide, int side, seq_t price, seq_t seq, output seq_t qty,
                                   output int count);
    string key;
    key   = level_key(slide, side, price);
    qty   = 0;
    count = 0;
    if (!history_first.exists(key)) return;
    for (int i = history_first[key]; i < history_first[key] + history_count[key]; i++) begin
      if (history_at[i] > seq) break;
      qty   = history_qty[i];
      count = history_cnt[i];
    end
  endfunction

  // A record may be left out while its level is quiet, which is until the level's
  // snapshot, or for good when the event came before the fold.
  function automatic bit optional_record(int slide, beat_t beat, int index);
    logic  [LVL_REC_W-1:0] record;
    string                 key;
    record = record_of(beat, index);
    if (kind_of(beat, index) != int'(REC_LEVEL) || !in_slide(slide, seq_of(beat))) return 1'b0;
    if (!entering(slide, int'(record[98]), seq_t'(record[31:0]))) return 1'b0;
    key = level_key(slide, int'(record[98]), seq_t'(record[31:0]));
    return !snapshot_seq.exists(key) || seq_of(beat) <= snapshot_seq[key];
  endfunction

  // The expected beat with some sides waiting and some records left out.
  function automatic beat_t candidate(beat_t beat, logic [1:0] waiting, logic [1:0] omit);
    beat_t                 result;
    logic  [LVL_REC_W-1:0] kept   [2];
    int                    number;
    result  = beat;
    number  = 0;
    kept[0] = '0;
    kept[1] = '0;
    for (int index = 0; index < 2; index++) begin
      if (!omit[index] && kind_of(beat, index) != 0) begin
        kept[number] = record_of(beat, index);
        number++;
      end
    end
    result[LVL_REC_W-1:0] = kept[0];
    result[2*LVL_REC_W-1:LVL_REC_W] = kept[1];
    if (waiting[0]) begin
      result[USER+64+:32] = '0;
      result[FLAGS+FLAG_BID_EMPTY] = 1'b1;
      result[FLAGS+FLAG_BID_WINDOW] = 1'b1;
    end
    if (waiting[1]) begin
      result[USER+96+:32] = '0;
      result[FLAGS+FLAG_ASK_EMPTY] = 1'b1;
      result[FLAGS+FLAG_ASK_WINDOW] = 1'b1;
    end
    if (waiting != 2'b00) begin
      result[FLAGS+FLAG_LOCKED]  = 1'b0;
      result[FLAGS+FLAG_CROSSED] = 1'b0;
    end
    return result;
  endfunction

  // Returns 1 when the seen beat is the expected one under the slide's tolerances.
  function automatic bit match_beat(beat_t seen, int index);
    beat_t       beat;
    int          slide;
    logic  [1:0] waiting;
    logic  [1:0] optional;
    logic  [1:0] record_sides;
    beat = expected[index];
    arm(book_of(beat), feed_of(beat), seq_of(beat));
    slide = current[book_of(beat)];
    if (!in_slide(slide, seq_of(beat))) return seen == beat;
    waiting  = 2'(expected_wait[index]);
    optional = {optional_record(slide, beat, 1), optional_record(slide, beat, 0)};
    for (int wait_bits = 0; wait_bits < 4; wait_bits++) begin
      if ((2'(wait_bits) & ~waiting) != 2'b00) continue;
      for (int omit_bits = 0; omit_bits < 4; omit_bits++) begin
        if ((2'(omit_bits) & ~optional) != 2'b00) continue;
        if (candidate(beat, 2'(wait_bits), 2'(omit_bits)) != seen) continue;
        record_sides = 2'(omit_bits);
        if (wait_bits != 0) waiting_beats++;
        for (int r = 0; r < 2; r++) begin
          if (record_sides[r]) note_omitted(slide, beat, r, expected_line[index]);
          else if (optional[r]) note_present(slide, beat, r, expected_line[index]);
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void note_omitted(int slide, beat_t beat, int index, int line);
    logic  [LVL_REC_W-1:0] record;
    string                 key;
    record = record_of(beat, index);
    key    = level_key(slide, int'(record[98]), seq_t'(record[31:0]));
    left_out++;
    if (live_seq.exists(key)) begin
      qlb_tb_pkg::mismatch($sformatf("level record left out, %s line %0d", file_name, line),
                           stim_of_beat(beat), $sformatf(
                           "the record, the level reported from sequence %0d on", live_seq[key]),
                           "no record");
    end else if (!snapshot_seq.exists(key)) begin
      omitted.push_back('{slide, int'(record[98]), seq_t'(record[31:0]), seq_of(beat), line});
    end
  endfunction

  // A level that the folds passed while the build had not touched it reports without a
  // snapshot, and it must have been empty until that first record.
  function automatic void note_present(int slide, beat_t beat, int index, int line);
    logic  [LVL_REC_W-1:0] record;
    string                 key;
    int                    side;
    seq_t                  price;
    seq_t                  qty;
    int                    count;
    record = record_of(beat, index);
    side   = int'(record[98]);
    price  = seq_t'(record[31:0]);
    key    = level_key(slide, side, price);
    if (snapshot_seq.exists(key) || live_seq.exists(key)) return;
    live_seq[key] = seq_of(beat);
    level_at(slide, side, price, seq_of(beat) - 1, qty, count);
    if (count != 0 && seq_of(beat) > slides[slide].seq) begin
      qlb_tb_pkg::mismatch(
          $sformatf("record of a quiet level with orders, %s line %0d", file_name, line),
          stim_of_beat(beat), $sformatf("a snapshot first, the level held %0d orders", count),
          format_beat(beat));
    end
  endfunction

  function automatic string tolerance(int index);
    int slide;
    slide = current[book_of(expected[index])];
    if (!in_slide(slide, seq_of(expected[index]))) return "";
    return $sformatf(
        " (slide at sequence %0d, waiting sides %0d, records that may be absent %0d%0d)",
        slides[slide].seq,
        expected_wait[index],
        optional_record(
            slide, expected[index], 0
        ),
        optional_record(
            slide, expected[index], 1
        )
    );
  endfunction

  // SNAPSHOTS AND COMPLETIONS
  function automatic bit seq_in_range(int slide, seq_t seq);
    int feed;
    feed = slides[slide].feed;
    return seq >= slides[slide].seq && sent[feed] && seq <= newest[feed]
        && !(slides[slide].ended && seq >= slides[slide].end_seq);
  endfunction

  function automatic void take_snapshot(beat_t seen);
    int                    book;
    int                    slide;
    int                    side;
    seq_t                  price;
    seq_t                  seq;
    seq_t                  qty;
    int                    count;
    string                 key;
    logic  [LVL_REC_W-1:0] record;
    beat_t                 shape;
    snapshot_total++;
    book   = book_of(seen);
    slide  = current[book];
    record = record_of(seen, 0);
    side   = int'(record[98]);
    price  = seq_t'(record[31:0]);
    seq    = seq_of(seen);
    if (slide < 0 || slides[slide].done) begin
      qlb_tb_pkg::mismatch("snapshot record", stim_of_beat(seen), $sformatf(
                           "a slide of book %0d in progress", book), format_beat(seen));
      return;
    end
    key = level_key(slide, side, price);
    level_at(slide, side, price, seq, qty, count);
    shape = {
      2'b00,
      8'd0,
      2'(slides[slide].feed),
      4'(book),
      64'd0,
      seq,
      {LVL_REC_W{1'b0}},
      pack_record(REC_SNAPSHOT, side[0], 32'(price), 49'(qty), 17'(count), 8'd0, 4'd0)
    };
    if (!entering(slide, side, price)) begin
      qlb_tb_pkg::mismatch($sformatf(
                           "snapshot outside the entering range %0d to %0d of a built side",
                           slides[slide].lo,
                           slides[slide].hi
                           ), stim_of_beat(seen), "an entering level", format_beat(seen));
    end else if (snapshot_seq.exists(key)) begin
      qlb_tb_pkg::mismatch("snapshot repeated", stim_of_beat(seen), $sformatf(
                           "one snapshot of the level, the first at sequence %0d", snapshot_seq[key]
                           ), format_beat(seen));
    end else if (!seq_in_range(slide, seq)) begin
      qlb_tb_pkg::mismatch($sformatf("snapshot sequence, slide at sequence %0d", slides[slide].seq),
                           stim_of_beat(seen), "a sequence of the slide already sent", format_beat(
                           seen));
    end else if (seen != shape) begin
      qlb_tb_pkg::mismatch($sformatf(
                           "snapshot, level history of the slide at sequence %0d", slides[slide].seq
                           ), stim_of_beat(seen), format_beat(shape), format_beat(seen));
    end
    if (snapshot_seq.exists(key)) return;
    if (live_seq.exists(key)) begin
      qlb_tb_pkg::mismatch("snapshot of a level already reported", stim_of_beat(seen), $sformatf(
                           "no snapshot, the level reported from sequence %0d on", live_seq[key]),
                           format_beat(seen));
    end
    snapshot_seq[key] = seq;
    slides[slide].snapshots++;
    foreach (omitted[i]) begin
      if (omitted[i].slide == slide && omitted[i].side == side && omitted[i].price == price
          && omitted[i].seq > seq) begin
        qlb_tb_pkg::mismatch($sformatf(
                             "level record left out after its level was folded, %s line %0d",
                             file_name,
                             omitted[i].line
                             ), qlb_tb_pkg::stim_of_event(2'(slides[slide].feed), omitted[i].seq),
                             $sformatf("the record, the snapshot came at sequence %0d", seq),
                             "no record");
      end
    end
  endfunction

  function automatic void take_completion(beat_t seen);
    int    book;
    int    slide;
    int    missing;
    seq_t  seq;
    seq_t  qty;
    int    count;
    string first;
    beat_t shape;
    book  = book_of(seen);
    slide = current[book];
    seq   = seq_of(seen);
    completions++;
    if (slide < 0 || slides[slide].done) begin
      qlb_tb_pkg::mismatch("completion record", stim_of_beat(seen), $sformatf(
                           "a slide of book %0d in progress", book), format_beat(seen));
      return;
    end
    shape = {
      2'b00,
      8'd0,
      2'(slides[slide].feed),
      4'(book),
      64'd0,
      seq,
      {LVL_REC_W{1'b0}},
      pack_record(REC_SLIDE, 1'b0, 32'(slides[slide].base), '0, '0, 8'd0, 4'd0)
    };
    if (slides[slide].ended) begin
      qlb_tb_pkg::mismatch($sformatf(
                           "completion of a slide ended at sequence %0d", slides[slide].end_seq),
                           stim_of_beat(seen), "no completion record", format_beat(seen));
    end else if (!seq_in_range(slide, seq)) begin
      qlb_tb_pkg::mismatch($sformatf("completion sequence, slide at sequence %0d", slides[slide].seq
                           ), stim_of_beat(seen), "a sequence of the slide already sent",
                           format_beat(seen));
    end else if (seen != shape) begin
      qlb_tb_pkg::mismatch($sformatf("completion record, slide at sequence %0d", slides[slide].seq),
                           stim_of_beat(seen), format_beat(shape), format_beat(seen));
    end
    slides[slide].done       = 1'b1;
    slides[slide].done_seq   = seq;
    slides[slide].done_cycle = qlb_tb_pkg::cycle;

    // Every entering level that holds orders at completion must have been folded.
    missing                  = 0;
    foreach (levels[i]) begin
      if (levels[i].slide != slide) continue;
      level_at(slide, levels[i].side, levels[i].price, seq, qty, count);
      if (count == 0 || snapshot_seq.exists(
              level_key(slide, levels[i].side, levels[i].price)
          ) || live_seq.exists(
              level_key(slide, levels[i].side, levels[i].price)
          )) begin
        continue;
      end
      if (missing == 0) first = $sformatf("side %0d price %0d", levels[i].side, levels[i].price);
      missing++;
    end
    if (missing > 0) begin
      qlb_tb_pkg::mismatch($sformatf(
                           "%0d snapshots missing at completion of the slide at sequence %0d",
                           missing,
                           slides[slide].seq
                           ), stim_of_beat(seen), $sformatf("a snapshot of %s", first),
                           "none before the completion record", 1'b1);
    end
    foreach (bounds[i]) begin
      if (bounds[i].feed == slides[slide].feed && bounds[i].seq == slides[slide].seq) begin
        report_bound(i);
      end
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // SLIDE LINES
  // A T line can run after its slide has completed, so it is evaluated at once then.
  function automatic void add_bound(int feed, seq_t seq, int limit, int line);
    bounds.push_back('{feed, seq, limit, line});
    if (completed(feed, seq)) report_bound(bounds.size() - 1);
  endfunction

  // T lines belong to their reset segment, so they are judged when it ends
  function automatic void check_bounds();
    foreach (bounds[i]) begin
      if (!completed(bounds[i].feed, bounds[i].seq)) begin
        qlb_tb_pkg::mismatch("slide time", qlb_tb_pkg::stim_line(bounds[i].line),
                             "a completion record", "nothing", 1'b1);
      end
    end
    bounds.delete();
  endfunction

  function automatic bit completed(int feed, seq_t seq);
    string key;
    key = slide_key(segment, feed, seq);
    return slide_index.exists(key) && slides[slide_index[key]].done;
  endfunction

  function automatic void report_bound(int index);
    seq_t   cycles;
    slide_t slide;
    slide = slides[slide_index[slide_key(segment, bounds[index].feed, bounds[index].seq)]];
    if (!accept_cycle.exists({2'(bounds[index].feed), bounds[index].seq})) begin
      qlb_tb_pkg::mismatch("slide time", qlb_tb_pkg::stim_line(bounds[index].line),
                           "the event beat of the slide accepted", "no such beat", 1'b1);
      return;
    end
    cycles = slide.done_cycle - accept_cycle[{2'(bounds[index].feed), bounds[index].seq}];
    $display("figure slide seq=%0d book=%0d snapshots=%0d cycles=%0d", slide.seq, slide.book,
             slide.snapshots, cycles);
    if (cycles > seq_t'(bounds[index].limit)) begin
      qlb_tb_pkg::mismatch("slide late", qlb_tb_pkg::stim_line(bounds[index].line), $sformatf(
                           "completion within %0d cycles", bounds[index].limit), $sformatf(
                           "%0d cycles", cycles), 1'b1);
    end
  endfunction

  // COMPARE
  function automatic void on_edge();
    if (i_segment != segment) begin
      start_segment(i_segment);
      next = (segment < segment_start.size()) ? segment_start[segment] : expected.size();
    end

    if (i_rst_n && i_ev_tvalid && i_ev_tready) begin
      if (!accept_cycle.exists({i_ev_feed, i_ev_seq})) begin
        accept_cycle[{i_ev_feed, i_ev_seq}] = qlb_tb_pkg::cycle;
      end
      if (!sent[i_ev_feed] || i_ev_seq > newest[i_ev_feed]) newest[i_ev_feed] = i_ev_seq;
      sent[i_ev_feed] = 1'b1;
    end

    if (i_rst_n && i_lvl_tvalid && i_lvl_tready) begin
      beat_t seen;
      seen = {i_lvl_tuser, i_lvl_tdata};
      received++;
      if (trace) $display("lvl cycle %0d: %s", qlb_tb_pkg::cycle, format_beat(seen));
      if (kind_of(seen, 0) == int'(REC_SNAPSHOT)) take_snapshot(seen);
      else if (kind_of(seen, 0) == int'(REC_SLIDE)) take_completion(seen);
      else if (segment >= segment_start.size() || next >= segment_end(segment)) begin
        qlb_tb_pkg::mismatch("level beat beyond the expected ones", stim_of_beat(seen), "nothing",
                             format_beat(seen));
      end else begin
        if (!match_beat(seen, next)) begin
          qlb_tb_pkg::mismatch(
              $sformatf("level beat, %s line %0d%s", file_name, expected_line[next], tolerance(next)
              ), stim_of_beat(expected[next]), format_beat(expected[next]), format_beat(seen));
        end
        next++;
      end
    end
  endfunction

  always @(posedge i_clk) on_edge();

  // END OF CASE
  function automatic void finish(int resets);
    int last;
    if (segment_start.size() != resets + 1) begin
      qlb_tb_pkg::fail($sformatf(
                       "%s has %0d RESET markers, the stimulus %0d Z lines",
                       file_name,
                       segment_start.size() - 1,
                       resets
                       ), 1'b1);
    end
    last = segment_end(segment);
    if (segment < segment_start.size() && next < last) begin
      qlb_tb_pkg::mismatch($sformatf(
                           "%0d of %0d level beats missing, first at %s line %0d",
                           last - next,
                           last - segment_start[segment],
                           file_name,
                           expected_line[next]
                           ), stim_of_beat(expected[next]), format_beat(expected[next]), "nothing",
                           1'b1);
    end
    foreach (slides[i]) begin
      if (slides[i].segment == segment && !slides[i].ended && !slides[i].done) begin
        qlb_tb_pkg::mismatch($sformatf(
                             "completion record of the slide of book %0d missing", slides[i].book),
                             qlb_tb_pkg::stim_of_event(2'(slides[i].feed), slides[i].seq),
                             "a completion record", "nothing", 1'b1);
      end
    end
    check_bounds();
    $display("figure level_beats received=%0d snapshots=%0d completions=%0d", received,
             snapshot_total, completions);
    $display("figure slide_tolerance waiting_beats=%0d records_left_out=%0d passed_untouched=%0d",
             waiting_beats, left_out, live_seq.size());
  endfunction

  // ASSERTIONS
  a_lvl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lvl_tvalid && !i_lvl_tready |=> i_lvl_tvalid)
  else qlb_tb_pkg::fail("level stream: tvalid dropped while stalled");

  a_lvl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lvl_tvalid && !i_lvl_tready |=> $stable(
      {i_lvl_tdata, i_lvl_tuser}
  ))
  else qlb_tb_pkg::fail("level stream: payload changed while stalled");

  a_lvl_known :
  assert property (@(posedge i_clk) disable iff (qlb_tb_pkg::cycle == 0) !$isunknown(
      i_lvl_tvalid
  ) && (i_lvl_tvalid -> !$isunknown(
      {i_lvl_tdata, i_lvl_tuser}
  )))
  else qlb_tb_pkg::fail("level stream: X on tvalid or on a valid payload");

endmodule
