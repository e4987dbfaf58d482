// Level-stream checker: every beat in order against the expected level file.
module qlb_tb_lvl_check
  import qlb_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input int                    i_segment,     // Z lines executed so far
    input logic                  i_lvl_tvalid,
    input logic                  i_lvl_tready,
    input logic [LVL_DATA_W-1:0] i_lvl_tdata,
    input logic [LVL_USER_W-1:0] i_lvl_tuser
);

  localparam int BEAT_W = LVL_USER_W + LVL_DATA_W;
  localparam int NUM_FIELDS = 20;

  typedef logic [BEAT_W-1:0] beat_t;  // {tuser, tdata}

  beat_t expected[$];
  int    expected_line[$];  // line in the level file
  int    segment_start[$];  // first expected beat after each RESET marker
  int    next;  // next expected beat
  int    segment;
  int    received;
  string file_name;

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
    return qlb_tb_pkg::stim_of_event(beat[LVL_DATA_W+133:LVL_DATA_W+132],
                                     beat[LVL_DATA_W+63:LVL_DATA_W]);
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
  /* verilator lint_on UNUSEDSIGNAL */

  // Bits outside the named fields are shown after the fields, so a beat that differs
  // only in reserved bits still prints differently.
  function automatic string format_beat(beat_t beat);
    logic  [LVL_DATA_W-1:0] data;
    logic  [         141:0] user;
    beat_t                  reserved;
    string                  text;
    data = beat[LVL_DATA_W-1:0];
    user = beat[LVL_DATA_W+141:LVL_DATA_W];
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
  function automatic void load(string path);
    int           fd;
    int           line;
    int           count;
    string        text;
    logic  [63:0] f     [NUM_FIELDS];
    beat_t        beat;

    file_name = path;
    next      = 0;
    segment   = 0;
    received  = 0;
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
    end
    $fclose(fd);
  endfunction

  function automatic int segment_end(int index);
    return (index + 1 < segment_start.size()) ? segment_start[index+1] : expected.size();
  endfunction

  // COMPARE
  function automatic void on_edge();
    if (i_segment != segment) begin
      segment = i_segment;
      next = (segment < segment_start.size()) ? segment_start[segment] : expected.size();
    end

    if (i_rst_n && i_lvl_tvalid && i_lvl_tready) begin
      beat_t seen;
      seen = {i_lvl_tuser, i_lvl_tdata};
      received++;
      if (segment >= segment_start.size() || next >= segment_end(segment)) begin
        qlb_tb_pkg::mismatch("level beat beyond the expected ones", stim_of_beat(seen), "nothing",
                             format_beat(seen));
      end else begin
        if (seen != expected[next]) begin
          qlb_tb_pkg::mismatch($sformatf("level beat, %s line %0d", file_name, expected_line[next]),
                               stim_of_beat(expected[next]), format_beat(expected[next]),
                               format_beat(seen));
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
    $display("figure level_beats received=%0d", received);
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
