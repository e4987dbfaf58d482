// Case records, failure reporting and the random source of the feed handler testbench.
package qlb_fh_tb_pkg;

  localparam int MAX_PRINTED = 20;  // failures printed in full
  localparam int RESET_CYCLES = 8;

  // Models drive with blocking assignments this long after the rising edge and
  // sample on the falling edge. Two nonblocking assignments to one signal in one
  // step are not kept in order by this Verilator, and back to back beats need that.
  localparam realtime DRIVE_DELAY = 0.1ns;

  localparam int MAX_REPLAY_BYTES = 1472;

  // REGISTERS
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_SESSION_HI = 12'h014;
  localparam logic [11:0] REG_EVENT_SEQ_LO = 12'h030;
  localparam logic [11:0] REG_EVENT_SEQ_HI = 12'h034;
  localparam logic [11:0] REG_ARB_WAIT = 12'h038;
  localparam logic [11:0] REG_REQ_TIMEOUT = 12'h03C;
  localparam logic [11:0] REG_REQ_RETRIES = 12'h040;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] REG_LINE_CNT = 12'h100;
  localparam logic [11:0] REG_MSGS_LOST = 12'h19C;

  // FAILURES
  int unsigned errors;
  bit muted;
  longint cycle;  // rising edge index, 0 is the first edge with reset released
  bit loaded;  // case read, the models may start

  function automatic void fail(string message, bit always_print = 1'b0);
    errors++;
    if (always_print || errors <= MAX_PRINTED) begin
      $display("FAIL cycle %0d: %s", cycle, message);
    end else if (!muted) begin
      muted = 1'b1;
      $display("FAIL further failures are counted but not printed");
    end
  endfunction

  // RANDOM SOURCE
  // Each model draws from its own stream of the seed knob, so a change in one
  // model's draws leaves the others alone.
  class rng;
    logic [63:0] state;

    function new(longint unsigned seed, int stream);
      state = 64'(seed) * 64'h9E3779B97F4A7C15 + 64'(stream) * 64'hBF58476D1CE4E5B9 + 64'd1;
      if (state == 0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function logic [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return 32'(next() % 64'(limit));
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  // CASE RECORDS
  class packet;
    longint       first_cycle;
    bit           user;
    bit           has_keep;  // TKEEP of the last beat given by the case
    logic   [7:0] keep;
    logic   [7:0] data                                                  [$];
    int           line;  // record line in the stimulus
  endclass

  class message;
    logic [7:0] data[$];
  endclass

  class answer;
    string  mode;
    longint delay;
    int     count;
  endclass

  typedef struct {
    longint      cycle;
    logic [11:0] addr;
    logic [31:0] data;
    int          line;
    logic [3:0]  strb;
    bit          read;    // a T record, a read in the order of the writes
    bit          check;   // the read must return data
    bit          either;  // or return other
    logic [31:0] other;
    bit          paired;  // a C record, a write with a read of the same register
    int          offset;  // cycles from the write to the paired read
    logic [31:0] value;   // what the paired read must return
  } write_t;

  typedef struct {
    longint cycle;
    longint length;
  } reset_t;

  typedef struct {
    logic [127:0] tdata;
    logic [99:0]  tuser;
    logic [1:0]   tid;
    bit           either;   // a FEED change meets the event, so tid or new_tid
    logic [1:0]   new_tid;
    int           line;
  } event_t;

  typedef struct {
    logic [63:0] seq;
    logic [15:0] count;
    int          line;
  } request_t;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    int          line;
  } read_t;

  // Stimulus
  packet line_packets[2][$];  // A and B
  packet unasked[$];
  message copies[logic [63:0]];
  answer answers[int];
  write_t writes[$];
  reset_t resets[$];
  longint end_cycle;
  longint unsigned knobs[string];

  // Expected
  event_t events_before[$];  // before G, the segment before the last reset
  event_t events_after[$];
  request_t requests_before[$];
  request_t requests_after[$];
  read_t reads[$];
  bit after;  // G read
  int loose_from;  // index of events_after where the loose rules start, -1 for none
  bit has_segment;

  // PARSING
  function automatic void split(string text, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " " || text[i] == "\t") begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit decimal(string word, output logic [63:0] value);
    logic [67:0] total;
    total = '0;
    value = '0;
    if (word.len() == 0) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      if (word[i] < "0" || word[i] > "9") return 1'b0;
      total = total * 10 + 68'(word[i] - "0");
      if (total[67:64] != '0) return 1'b0;
    end
    value = total[63:0];
    return 1'b1;
  endfunction

  function automatic int digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
    return -1;
  endfunction

  // A hex field wider than its record allows is refused, not cut.
  function automatic bit hex(string word, int width, output logic [127:0] value);
    int bits;
    value = '0;
    bits  = 0;
    if (word.len() == 0) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      if (digit(word[i]) < 0) return 1'b0;
      value = {value[123:0], 4'(digit(word[i]))};
      if (bits > 0 || digit(word[i]) != 0) bits += 4;
    end
    if (width < 128 && (value >> width) != 0) return 1'b0;
    return bits <= 128;
  endfunction

  function automatic bit bytes(string word, ref logic [7:0] data[$]);
    data.delete();
    if (word.len() == 0 || word.len() % 2 != 0) return 1'b0;
    for (int i = 0; i < word.len(); i += 2) begin
      if (digit(word[i]) < 0 || digit(word[i+1]) < 0) return 1'b0;
      data.push_back(8'(digit(word[i]) * 16 + digit(word[i+1])));
    end
    return 1'b1;
  endfunction

  function automatic string read_line(int fd);
    string text;
    text = "";
    if ($fgets(text, fd) == 0) return "";
    while (text.len() > 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == 8'd13)) begin
      text = text.substr(0, text.len() - 2);
    end
    return text;
  endfunction

  function automatic void bad(string file, int line, string text, string why);
    fail($sformatf("%s line %0d, %s: %s", file, line, why, text), 1'b1);
  endfunction

  // One hex value, or two as a|b
  function automatic bit hex_pair(string word, int width, output logic [127:0] value,
                                  output bit either, output logic [127:0] other);
    int split_at;
    value    = '0;
    other    = '0;
    split_at = -1;
    for (int i = 0; i < word.len(); i++) begin
      if (word[i] == "|") split_at = i;
    end
    either = split_at >= 0;
    if (!either) return hex(word, width, value);
    if (!hex(word.substr(0, split_at - 1), width, value)) return 1'b0;
    return hex(word.substr(split_at + 1, word.len() - 1), width, other);
  endfunction

  // A read's expected value: hex, two hex values as a|b, or - to only complete
  function automatic bit read_value(string word, output bit check, output logic [31:0] value,
                                    output bit either, output logic [31:0] other);
    logic [127:0] first;
    logic [127:0] second;
    bit           ok;
    check  = word != "-";
    either = 1'b0;
    value  = '0;
    other  = '0;
    if (!check) return 1'b1;
    ok    = hex_pair(word, 32, first, either, second);
    value = first[31:0];
    other = second[31:0];
    return ok;
  endfunction

  // STIMULUS FILE
  function automatic void knob_defaults();
    knobs["ev_ready"]        = 100;
    knobs["ev_stall"]        = 0;
    knobs["ev_every"]        = 0;
    knobs["req_ready"]       = 100;
    knobs["r_valid"]         = 100;
    knobs["session"]         = 0;
    knobs["replay_msgs"]     = 8;
    knobs["seed"]            = 1;
    knobs["max_cycles"]      = 200000;
    knobs["measure_latency"] = 0;
    knobs["measure_rate"]    = 0;
    knobs["measure_drops"]   = 0;
    knobs["measure_gap"]     = 0;
  endfunction

  function automatic void stim_record(string file, int line, string text);
    string          words [$];
    logic   [ 63:0] number[4];
    logic   [127:0] wide;
    packet          item;
    message         copy;
    answer          reply;
    write_t         write;
    reset_t         reset;
    bit             ok;

    split(text, words);
    ok = 1'b1;
    case (words[0])
      "K": begin
        if (words.size() != 3 || !knobs.exists(words[1])) ok = 1'b0;
        else if (words[1] == "session") begin
          ok = hex(words[2], 64, wide);
          knobs["session"] = wide[63:0];
        end else begin
          ok = decimal(words[2], number[0]);
          knobs[words[1]] = number[0];
        end
      end

      "W": begin
        ok = (words.size() == 4 || words.size() == 5) && decimal(words[1], number[0]);
        ok = ok && hex(words[2], 12, wide);
        write.addr = wide[11:0];
        ok = ok && hex(words[3], 32, wide);
        write.data = wide[31:0];
        write.strb = 4'hf;
        if (ok && words.size() == 5) begin
          ok = hex(words[4], 4, wide);
          write.strb = wide[3:0];
        end
        write.cycle  = longint'(number[0]);
        write.line   = line;
        write.read   = 1'b0;
        write.check  = 1'b0;
        write.either = 1'b0;
        write.paired = 1'b0;
        if (ok) writes.push_back(write);
      end

      "T": begin
        ok = words.size() == 4 && decimal(words[1], number[0]);
        ok = ok && hex(words[2], 12, wide);
        write.addr = wide[11:0];
        ok = ok && read_value(words[3], write.check, write.data, write.either, write.other);
        write.cycle = longint'(number[0]);
        write.line = line;
        write.strb = 4'h0;
        write.read = 1'b1;
        write.paired = 1'b0;
        if (ok) writes.push_back(write);
      end

      "C": begin
        ok = words.size() == 6 && decimal(words[1], number[0]);
        ok = ok && hex(words[2], 12, wide);
        write.addr = wide[11:0];
        ok = ok && hex(words[3], 32, wide);
        write.data = wide[31:0];
        // The offset may be negative, so it is read without decimal()
        write.offset = words[4].atoi();
        ok = ok && $sformatf("%0d", write.offset) == words[4];
        ok = ok && write.offset >= -8 && write.offset <= 8;
        ok = ok && read_value(words[5], write.check, write.value, write.either, write.other);
        write.cycle = longint'(number[0]);
        write.line = line;
        write.strb = 4'hf;
        write.read = 1'b0;
        write.paired = 1'b1;
        if (ok) writes.push_back(write);
      end

      "A", "B", "P": begin
        item = new();
        ok   = (words.size() == 4 || (words.size() == 5 && words[0] != "P"));
        ok   = ok && decimal(words[1], number[0]) && decimal(words[2], number[1]);
        ok   = ok && number[1] <= 1 && bytes(words[3], item.data);
        if (ok && words.size() == 5) begin
          ok = hex(words[4], 8, wide);
          item.has_keep = 1'b1;
          item.keep = wide[7:0];
        end
        item.first_cycle = longint'(number[0]);
        item.user = number[1][0];
        item.line = line;
        if (ok) begin
          if (words[0] == "A") line_packets[0].push_back(item);
          else if (words[0] == "B") line_packets[1].push_back(item);
          else unasked.push_back(item);
        end
      end

      "M": begin
        copy = new();
        ok   = words.size() == 3 && decimal(words[1], number[0]) && bytes(words[2], copy.data);
        if (ok && copies.exists(number[0])) ok = 1'b0;
        if (ok) copies[number[0]] = copy;
      end

      "S": begin
        reply = new();
        ok = words.size() == 5 && decimal(words[1], number[0]) && decimal(words[3], number[1]);
        ok = ok && decimal(words[4], number[2]);
        ok = ok && (words[2] == "full" || words[2] == "part" || words[2] == "twice"
                    || words[2] == "none");
        reply.mode = words[2];
        reply.delay = longint'(number[1]);
        reply.count = int'(number[2]);
        if (ok && answers.exists(int'(number[0]))) ok = 1'b0;
        if (ok) answers[int'(number[0])] = reply;
      end

      "X": begin
        ok = words.size() == 3 && decimal(words[1], number[0]) && decimal(words[2], number[1]);
        ok = ok && number[1] > 0;
        reset.cycle = longint'(number[0]);
        reset.length = longint'(number[1]);
        if (ok) resets.push_back(reset);
      end

      "E": begin
        ok = words.size() == 2 && decimal(words[1], number[0]) && end_cycle < 0;
        end_cycle = longint'(number[0]);
      end

      default: ok = 1'b0;
    endcase
    if (!ok) bad(file, line, text, "unreadable stimulus record");
  endfunction

  // EXPECTED FILE
  function automatic void exp_record(string file, int line, string text);
    string            words   [$];
    logic     [ 63:0] number;
    logic     [127:0] wide;
    event_t           beat;
    request_t         request;
    read_t            read;
    logic     [127:0] other;
    bit               ok;

    split(text, words);
    ok = 1'b1;
    case (words[0])
      "V": begin
        ok           = words.size() == 4 && hex(words[1], 128, wide);
        beat.tdata   = wide;
        ok           = ok && hex(words[2], 100, wide);
        beat.tuser   = wide[99:0];
        ok           = ok && hex_pair(words[3], 2, wide, beat.either, other);
        beat.tid     = wide[1:0];
        beat.new_tid = other[1:0];
        beat.line    = line;
        if (ok && after) events_after.push_back(beat);
        else if (ok) events_before.push_back(beat);
      end

      "Q": begin
        ok = words.size() == 3 && decimal(words[1], number);
        request.seq = number;
        ok = ok && decimal(words[2], number) && number < 65536;
        request.count = number[15:0];
        request.line = line;
        if (ok && after) requests_after.push_back(request);
        else if (ok) requests_before.push_back(request);
      end

      "R": begin
        ok = words.size() == 3 && hex(words[1], 12, wide);
        read.addr = wide[11:0];
        ok = ok && hex(words[2], 32, wide);
        read.value = wide[31:0];
        read.line = line;
        if (ok) reads.push_back(read);
      end

      "L": begin
        ok = words.size() == 1 && loose_from < 0;
        loose_from = after ? events_after.size() : events_before.size();
      end

      "G": begin
        ok = words.size() == 1 && !after;
        after = 1'b1;
        has_segment = 1'b1;
      end

      default: ok = 1'b0;
    endcase
    if (!ok) bad(file, line, text, "unreadable expected record");
  endfunction

  function automatic void read_file(string path, bit expected);
    int    fd;
    int    line;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path), 1'b1);
      return;
    end
    line  = 0;
    after = 1'b0;
    while (!$feof(
        fd
    )) begin
      text = read_line(fd);
      line++;
      if (text.len() == 0 && $feof(fd)) break;
      if (text.len() == 0 || text[0] == "#") continue;
      if (expected) exp_record(path, line, text);
      else stim_record(path, line, text);
    end
    $fclose(fd);
  endfunction

  // Records that read well one by one but not together
  function automatic void check_case();
    if (end_cycle < 0) fail("the stimulus has no E record", 1'b1);
    if (resets.size() > 0 && !has_segment) fail("an X record without a G record", 1'b1);
    if (resets.size() == 0 && has_segment) fail("a G record without an X record", 1'b1);
    if (has_segment && loose_from >= 0) begin
      fail("a loose case with a reset under traffic is not supported", 1'b1);
    end
    if (knobs["replay_msgs"] == 0) fail("knob replay_msgs is 0", 1'b1);
    foreach (knobs[name]) begin
      if ((name == "ev_ready" || name == "req_ready" || name == "r_valid") && knobs[name] > 100) begin
        fail($sformatf("knob %s above 100", name), 1'b1);
      end
    end
    if (knobs["ev_stall"] > 1000) fail("knob ev_stall above 1000", 1'b1);
    for (int i = 1; i < resets.size(); i++) begin
      if (resets[i].cycle < resets[i-1].cycle + resets[i-1].length) begin
        fail("X records out of order or overlapping", 1'b1);
      end
    end
  endfunction

  function automatic void load_case(string base);
    end_cycle   = -1;
    loose_from  = -1;
    has_segment = 1'b0;
    knob_defaults();
    read_file({base, ".fh"}, 1'b0);
    read_file({base, ".exp"}, 1'b1);

    // Without a reset every record is of the one segment
    if (!has_segment) begin
      events_after    = events_before;
      requests_after  = requests_before;
      events_before   = {};
      requests_before = {};
    end
    check_case();
  endfunction

  // Cycle of the last reset, events at or after it belong to the segment after G
  function automatic longint last_reset();
    if (resets.size() == 0) return -1;
    return resets[resets.size()-1].cycle;
  endfunction

  // Value of the last write to a register, or its reset value
  function automatic longint unsigned written(logic [11:0] addr, longint unsigned reset_value,
                                              logic [31:0] mask);
    longint unsigned value;
    value = reset_value;
    foreach (writes[i]) begin
      if (!writes[i].read && writes[i].addr[11:2] == addr[11:2]) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (writes[i].strb[lane]) value[8*lane+:8] = writes[i].data[8*lane+:8] & mask[8*lane+:8];
        end
      end
    end
    return value;
  endfunction

endpackage
