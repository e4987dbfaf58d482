// Shared state and failure reporting of the top-level testbench.
package qlb_tb_pkg;

  localparam int MAX_PRINTED = 20;  // failures printed in full

  // Models drive with blocking assignments this long after the rising edge. Two
  // nonblocking assignments to one signal in one step (drop valid, then raise it for
  // the next beat) are not kept in order by this Verilator.
  localparam realtime DRIVE_DELAY = 0.1ns;

  int unsigned errors;
  bit muted;  // further beat failures are only counted
  longint unsigned cycle;  // completed clock cycles
  string stim_text[$];  // stimulus lines, line n at index n - 1
  int stim_line_of_seq[longint unsigned];  // latest E line per sequence
  int stim_line_of_event[logic [65:0]];  // latest E line per feed and sequence
  int current_line;  // stimulus line being executed

  // FAILURES
  // End-of-case summaries pass always_print, so a flood of beat mismatches cannot
  // hide them.
  function automatic void fail(string message, bit always_print = 1'b0);
    errors++;
    if (always_print || errors <= MAX_PRINTED) begin
      $display("FAIL cycle %0d: %s", cycle, message);
    end else if (!muted) begin
      muted = 1'b1;
      $display("FAIL further beat failures are counted but not printed");
    end
  endfunction

  function automatic void mismatch(string what, string stim, string expected, string seen,
                                   bit always_print = 1'b0);
    fail($sformatf("%s, %s\n  expected %s\n  seen     %s", what, stim, expected, seen),
         always_print);
  endfunction

  // STIMULUS REFERENCES
  function automatic string stim_line(int line);
    if (line < 1) return "before the first stim line";
    if (line > stim_text.size()) return "stim line unknown";
    return $sformatf("stim line %0d: %s", line, stim_text[line-1]);
  endfunction

  function automatic string stim_of_seq(longint unsigned seq);
    if (!stim_line_of_seq.exists(seq)) return $sformatf("no stim line sends sequence %0d", seq);
    return stim_line(stim_line_of_seq[seq]);
  endfunction

  function automatic string stim_of_event(logic [1:0] feed, logic [63:0] seq);
    if (!stim_line_of_event.exists({feed, seq})) begin
      return $sformatf("no stim line sends sequence %0d on feed %0d", seq, feed);
    end
    return stim_line(stim_line_of_event[{feed, seq}]);
  endfunction

  // FILES
  function automatic int open_read(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    return fd;
  endfunction

  function automatic string strip(string text);
    string result;
    result = text;
    while (result.len() > 0 && (result[result.len()-1] == "\n" || result[result.len()-1] == 8'd13
           || result[result.len()-1] == " ")) begin
      result = result.substr(0, result.len() - 2);
    end
    return result;
  endfunction

  // Field index (from 0) of a line, as an unsigned decimal of up to 64 bits.
  // The %d of $sscanf saturates at 2^63 - 1 here, so every sequence is read again with this.
  function automatic bit field_u64(string text, int index, output logic [63:0] value);
    logic [67:0] total;
    int          field;
    int          digits;
    bit          in_field;
    total    = '0;
    field    = -1;
    digits   = 0;
    in_field = 1'b0;
    value    = '0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " ") begin
        in_field = 1'b0;
        if (field == index) break;
        continue;
      end
      if (!in_field) begin
        in_field = 1'b1;
        field++;
      end
      if (field != index) continue;
      if (text[i] < "0" || text[i] > "9") return 1'b0;
      total = total * 10 + 68'(text[i] - "0");
      digits++;
      if (total[67:64] != '0) return 1'b0;
    end
    value = total[63:0];
    return field >= index && digits > 0;
  endfunction

  // Returns the next line that is neither blank nor a comment, or "" at the end.
  function automatic string next_line(int fd, ref int line);
    string text;
    while (!$feof(
        fd
    )) begin
      text = "";
      if ($fgets(text, fd) == 0) break;
      line++;
      text = strip(text);
      if (text.len() > 0 && text[0] != "#") return text;
    end
    return "";
  endfunction

endpackage
