// Delta-stream checker: allowed values, exact stamps, final values and latency.
module qlb_tb_dlt_check
  import qlb_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input int                    i_segment,     // Z lines executed so far
    input logic                  i_ev_tvalid,
    input logic                  i_ev_tready,
    input logic [     SEQ_W-1:0] i_ev_seq,
    input logic                  i_dlt_tvalid,
    input logic                  i_dlt_tready,
    input logic [DLT_DATA_W-1:0] i_dlt_tdata,
    input logic [DLT_USER_W-1:0] i_dlt_tuser
);

  typedef longint unsigned seq_t;

  typedef struct packed {
    logic [3:0]  book;
    logic [7:0]  gen;
    logic        bank;
    logic [15:0] call;
    logic [15:0] put;
  } value_t;

  typedef struct {
    int   segment;
    seq_t stamp;
    int   strike;
    int   value;    // call of an F line
    int   line;
  } entry_t;

  typedef struct {
    seq_t seq;
    int   first;
    int   last;
    int   line;
  } bound_t;

  // EXPECTED DELTAS
  // Keys are "segment stamp strike", "segment stamp" or "segment strike".
  value_t v_value[string];
  int v_line[string];
  bit m_line[string];
  bit m_seen[string];
  bit exact[string];
  int n_line[string];
  int c_limit[string];  // key "segment stamp"
  int c_line[string];
  int c_count[string];
  real d_error[string];  // key "stamp strike", over all segments
  entry_t m_list[$];
  entry_t f_list[$];
  int v_count;
  int seg_markers;  // RESET markers in the delta file
  string file_name;

  // RECEIVED STATE PER STRIKE
  bit emitted[NUM_STRIKES];
  logic [63:0] last_stamp[NUM_STRIKES];
  logic [15:0] last_call[NUM_STRIKES];

  // LATENCY
  bound_t bounds[$];
  seq_t accept_cycle[seq_t];
  seq_t first_cycle[seq_t];
  seq_t last_cycle[seq_t];

  int segment;
  int received;
  int with_error;
  real max_error;

  function automatic string key3(int seg, seq_t stamp, int strike);
    return $sformatf("%0d %0d %0d", seg, stamp, strike);
  endfunction

  function automatic string key2(int seg, seq_t value);
    return $sformatf("%0d %0d", seg, value);
  endfunction

  // $signed of a struct field picks up the neighbouring fields in this Verilator, so
  // deltas are sign extended through a variable of their own width.
  function automatic int signed16(logic [15:0] bits);
    logic signed [15:0] value;
    value = bits;
    return int'(value);
  endfunction

  function automatic string format_v(seq_t stamp, value_t value, int strike);
    return $sformatf(
        "V %0d %0d %0d %0d %0d %0d %0d",
        stamp,
        value.book,
        value.gen,
        value.bank,
        strike,
        signed16(
            value.call
        ),
        signed16(
            value.put
        )
    );
  endfunction

  // LOAD
  function automatic void load(string path, string err_path);
    int            fd;
    int            line;
    int            count;
    int            seg;
    string         text;
    logic   [63:0] stamp;
    logic   [ 3:0] book;
    logic   [ 7:0] gen;
    logic          bank;
    int            strike;
    int            call;
    logic   [15:0] put;
    real           error;
    value_t        value;
    string         key;

    file_name  = path;
    segment    = 0;
    received   = 0;
    with_error = 0;
    max_error  = 0.0;
    v_count    = 0;
    clear_strikes();
    fd = qlb_tb_pkg::open_read(path);
    if (fd == 0) return;
    line = 0;
    seg  = 0;
    forever begin
      text = qlb_tb_pkg::next_line(fd, line);
      if (text == "") break;
      count  = 0;
      strike = 0;
      case (text[0])
        "R":
        if (text == "RESET") begin
          seg++;
          continue;
        end
        "V": begin
          count =
              $sscanf(text, "V %d %d %d %d %d %d %d", stamp, book, gen, bank, strike, call, put);
          value = {book, gen, bank, 16'(call), put};
          if (count == 7 && qlb_tb_pkg::field_u64(text, 1, stamp) &&
              format_v(stamp, value, strike) == text) begin
            key = key3(seg, stamp, strike);
            if (v_value.exists(key) && v_value[key] != value) begin
              qlb_tb_pkg::fail(
                  $sformatf("%s line %0d: V line conflicts with line %0d", path, line, v_line[key]
                  ));
            end
            v_value[key] = value;
            v_line[key]  = line;
            v_count++;
          end else count = 0;
        end
        "M": begin
          count = $sscanf(text, "M %d %d", stamp, strike);
          if (count == 2 && !qlb_tb_pkg::field_u64(text, 1, stamp)) count = 0;
          // A fold can stamp one book's refresh with the sequence of another book's exact
          // refresh, so a stamp is exact for the book of its M lines only.
          if (count == 2 && !v_value.exists(key3(seg, stamp, strike))) count = 0;
          if (count == 2) begin
            m_line[key3(seg, stamp, strike)] = 1'b1;
            exact[key3(seg, stamp, int'(v_value[key3(seg, stamp, strike)].book))] = 1'b1;
            m_list.push_back('{seg, stamp, strike, 0, line});
          end
        end
        "F": begin
          count = $sscanf(text, "F %d %d", strike, call);
          if (count == 2) f_list.push_back('{seg, 0, strike, call, line});
        end
        "N": begin
          count = $sscanf(text, "N %d", strike);
          if (count == 1) n_line[key2(seg, 64'(strike))] = line;
        end
        "C": begin
          count = $sscanf(text, "C %d %d", stamp, call);
          if (count == 2 && call >= 0 && qlb_tb_pkg::field_u64(text, 1, stamp)) begin
            c_limit[key2(seg, stamp)] = call;
            c_line[key2(seg, stamp)]  = line;
          end else count = 0;
        end
        default: count = 0;
      endcase
      if (count == 0 || strike < 0 || strike >= NUM_STRIKES) begin
        qlb_tb_pkg::fail($sformatf("%s line %0d: cannot read \"%s\"", path, line, text));
      end
    end
    $fclose(fd);
    seg_markers = seg;

    // The error file is needed only when the case allows deltas at all.
    fd = $fopen(err_path, "r");
    if (fd == 0) begin
      if (v_count > 0) qlb_tb_pkg::fail($sformatf("cannot open %s", err_path));
      return;
    end
    line = 0;
    forever begin
      text = qlb_tb_pkg::next_line(fd, line);
      if (text == "") break;
      if ($sscanf(
              text, "D %d %d %f", strike, stamp, error
          ) != 3 || !qlb_tb_pkg::field_u64(
              text, 2, stamp
          )) begin
        qlb_tb_pkg::fail($sformatf("%s line %0d: cannot read \"%s\"", err_path, line, text));
        continue;
      end
      key = key2(strike, stamp);
      if (!d_error.exists(key) || error > d_error[key]) d_error[key] = error;
    end
    $fclose(fd);
  endfunction

  function automatic void add_bound(seq_t seq, int first, int last, int line);
    bounds.push_back('{seq, first, last, line});
  endfunction

  function automatic void clear_strikes();
    for (int strike = 0; strike < NUM_STRIKES; strike++) emitted[strike] = 1'b0;
    accept_cycle.delete();
    first_cycle.delete();
    last_cycle.delete();
  endfunction

  // ONE LANE
  function automatic void take_lane(int lane, logic [43:0] bits, logic [76:0] user);
    seq_t   stamp;
    int     strike;
    value_t value;
    string  key;
    string  seen;
    string  stim;
    bit     is_m;

    stamp  = user[63:0];
    strike = int'(bits[43:32]);
    value  = {user[67:64], user[75:68], user[76], bits[15:0], bits[31:16]};
    key    = key3(segment, stamp, strike);
    seen   = format_v(stamp, value, strike);
    stim   = qlb_tb_pkg::stim_of_seq(stamp);
    is_m   = m_line.exists(key);
    received++;

    if (strike % 2 != lane) begin
      qlb_tb_pkg::mismatch($sformatf("delta in lane %0d", lane), stim, $sformatf(
                           "a strike of parity %0d", lane), seen);
    end
    if (n_line.exists(key2(segment, 64'(strike)))) begin
      qlb_tb_pkg::mismatch(
          $sformatf(
          "delta of a silent strike, %s line %0d", file_name, n_line[key2(segment, 64'(strike))]),
          stim, $sformatf("N %0d", strike), seen);
    end
    if (!v_value.exists(key)) begin
      qlb_tb_pkg::mismatch("delta not allowed", stim, "no V line for this stamp and strike", seen);
    end else if (v_value[key] != value) begin
      qlb_tb_pkg::mismatch($sformatf("delta value, %s line %0d", file_name, v_line[key]), stim,
                           format_v(stamp, v_value[key], strike), seen);
    end
    if (exact.exists(key3(segment, stamp, int'(value.book))) && !is_m) begin
      qlb_tb_pkg::mismatch("delta of an exact stamp without an M line", stim,
                           "only the M lines of this stamp", seen);
    end
    if (c_limit.exists(key2(segment, stamp))) begin
      c_count[key2(segment, stamp)] = c_count.exists(key2(segment, stamp)) ?
          c_count[key2(segment, stamp)] + 1 : 1;
    end
    if (is_m) begin
      if (m_seen.exists(key)) begin
        qlb_tb_pkg::mismatch("delta repeated", stim, $sformatf("M %0d %0d once", stamp, strike),
                             seen);
      end
      m_seen[key] = 1'b1;
    end
    if (emitted[strike] && stamp <= last_stamp[strike]) begin
      qlb_tb_pkg::mismatch("stamp of the strike not increasing", stim, $sformatf(
                           "stamp above %0d", last_stamp[strike]), seen);
    end
    if (emitted[strike] && value.call == last_call[strike] && !is_m) begin
      qlb_tb_pkg::mismatch("delta emitted without a change", stim, $sformatf(
                           "call other than %0d", signed16(last_call[strike])), seen);
    end
    emitted[strike]    = 1'b1;
    last_stamp[strike] = stamp;
    last_call[strike]  = value.call;

    if (d_error.exists(key2(strike, stamp))) begin
      with_error++;
      if (d_error[key2(strike, stamp)] > max_error) max_error = d_error[key2(strike, stamp)];
    end
  endfunction

  // LATENCY FIGURES
  function automatic void check_bounds();
    seq_t first;
    seq_t last;
    foreach (bounds[i]) begin
      if (!accept_cycle.exists(bounds[i].seq)) begin
        qlb_tb_pkg::mismatch("latency", qlb_tb_pkg::stim_line(bounds[i].line), $sformatf(
                             "event beat with sequence %0d accepted", bounds[i].seq),
                             "no such beat accepted", 1'b1);
      end else if (!first_cycle.exists(bounds[i].seq)) begin
        qlb_tb_pkg::mismatch("latency", qlb_tb_pkg::stim_line(bounds[i].line), $sformatf(
                             "deltas with stamp %0d", bounds[i].seq), "nothing", 1'b1);
      end else begin
        first = first_cycle[bounds[i].seq] - accept_cycle[bounds[i].seq];
        last  = last_cycle[bounds[i].seq] - accept_cycle[bounds[i].seq];
        $display("figure first_delta seq=%0d cycles=%0d", bounds[i].seq, first);
        $display("figure chain seq=%0d cycles=%0d", bounds[i].seq, last);
        if (first > seq_t'(bounds[i].first)) begin
          qlb_tb_pkg::mismatch("first delta late", qlb_tb_pkg::stim_line(bounds[i].line), $sformatf(
                               "at most %0d cycles", bounds[i].first), $sformatf("%0d cycles", first
                               ), 1'b1);
        end
        if (last > seq_t'(bounds[i].last)) begin
          qlb_tb_pkg::mismatch("last delta late", qlb_tb_pkg::stim_line(bounds[i].line), $sformatf(
                               "at most %0d cycles", bounds[i].last), $sformatf("%0d cycles", last),
                               1'b1);
        end
      end
    end
    bounds.delete();
  endfunction

  // MONITOR
  function automatic void on_edge();
    if (i_segment != segment) begin
      check_bounds();
      clear_strikes();
      segment = i_segment;
    end

    if (i_rst_n && i_ev_tvalid && i_ev_tready && !accept_cycle.exists(i_ev_seq)) begin
      accept_cycle[i_ev_seq] = qlb_tb_pkg::cycle;
    end

    if (i_rst_n && i_dlt_tvalid && i_dlt_tready) begin
      if (!i_dlt_tdata[44] && !i_dlt_tdata[108]) begin
        qlb_tb_pkg::mismatch("delta beat", qlb_tb_pkg::stim_of_seq(i_dlt_tuser[63:0]),
                             "at least one valid lane", "none");
      end
      if (!first_cycle.exists(i_dlt_tuser[63:0])) begin
        first_cycle[i_dlt_tuser[63:0]] = qlb_tb_pkg::cycle;
      end
      last_cycle[i_dlt_tuser[63:0]] = qlb_tb_pkg::cycle;
      if (i_dlt_tdata[44]) take_lane(0, i_dlt_tdata[43:0], i_dlt_tuser[76:0]);
      if (i_dlt_tdata[108]) take_lane(1, i_dlt_tdata[107:64], i_dlt_tuser[76:0]);
    end
  endfunction

  always @(posedge i_clk) on_edge();

  // END OF CASE
  function automatic void finish(int resets);
    int    missing;
    int    first_line;
    string first;
    string first_seen;
    string seen;

    check_bounds();
    if (seg_markers != resets) begin
      qlb_tb_pkg::fail(
          $sformatf(
          "%s has %0d RESET markers, the stimulus %0d Z lines", file_name, seg_markers, resets),
          1'b1);
    end

    missing = 0;
    foreach (m_list[i]) begin
      if (m_list[i].segment == segment && !m_seen.exists(
              key3(segment, m_list[i].stamp, m_list[i].strike)
          )) begin
        if (missing == 0) begin
          first      = $sformatf("M %0d %0d", m_list[i].stamp, m_list[i].strike);
          first_seen = qlb_tb_pkg::stim_of_seq(m_list[i].stamp);
          first_line = m_list[i].line;
        end
        missing++;
      end
    end
    if (missing > 0) begin
      qlb_tb_pkg::mismatch(
          $sformatf(
          "%0d deltas of exact stamps missing, first at %s line %0d", missing, file_name, first_line
          ), first_seen, first, "nothing", 1'b1);
    end

    missing = 0;
    foreach (f_list[i]) begin
      if (f_list[i].segment != segment) continue;
      if (!emitted[f_list[i].strike]) seen = "nothing";
      else if (signed16(last_call[f_list[i].strike]) != f_list[i].value) begin
        seen = $sformatf("F %0d %0d", f_list[i].strike, signed16(last_call[f_list[i].strike]));
      end else continue;
      if (missing == 0) begin
        first      = $sformatf("F %0d %0d", f_list[i].strike, f_list[i].value);
        first_seen = seen;
        first_line = f_list[i].line;
      end
      missing++;
    end
    if (missing > 0) begin
      qlb_tb_pkg::mismatch(
          $sformatf("%0d final deltas wrong, first at %s line %0d", missing, file_name, first_line),
          "end of case", first, first_seen, 1'b1);
    end

    foreach (c_limit[key]) begin
      if (c_count.exists(key) && c_count[key] > c_limit[key]) begin
        qlb_tb_pkg::mismatch($sformatf("deltas of one stamp, %s line %0d", file_name, c_line[key]),
                             $sformatf("segment and stamp %s", key), $sformatf(
                             "at most %0d", c_limit[key]), $sformatf("%0d", c_count[key]), 1'b1);
      end
    end

    $display("figure deltas received=%0d", received);
    if (received == 0) $display("figure max_delta_error error=none deltas=0");
    else begin
      $display("figure max_delta_error error=%.3e deltas=%0d without_d_line=%0d", max_error,
               received, received - with_error);
    end
  endfunction

  // ASSERTIONS
  a_dlt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dlt_tvalid && !i_dlt_tready |=> i_dlt_tvalid)
  else qlb_tb_pkg::fail("delta stream: tvalid dropped while stalled");

  a_dlt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dlt_tvalid && !i_dlt_tready |=> $stable(
      {i_dlt_tdata, i_dlt_tuser}
  ))
  else qlb_tb_pkg::fail("delta stream: payload changed while stalled");

  a_dlt_known :
  assert property (@(posedge i_clk) disable iff (qlb_tb_pkg::cycle == 0) !$isunknown(
      i_dlt_tvalid
  ) && (i_dlt_tvalid -> !$isunknown(
      {i_dlt_tdata, i_dlt_tuser}
  )))
  else qlb_tb_pkg::fail("delta stream: X on tvalid or on a valid payload");

endmodule
