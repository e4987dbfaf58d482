// Multicast line model: sends the A or B packets of a case at their cycles, never stopped.
module qlb_fh_tb_line #(
    parameter int LINE = 0  // 0 A, 1 B
) (
    input  logic          i_clk,
    output logic          o_tvalid,
    output logic   [63:0] o_tdata,
    output logic   [ 7:0] o_tkeep,
    output logic          o_tlast,
    output logic   [ 0:0] o_tuser,
    output logic          o_done,
    output longint        o_last_end,    // cycle of the latest TLAST
    output logic   [63:0] o_last_seq,    // its header sequence
    output logic   [15:0] o_last_count,  // and message count
    output logic          o_last_user
);

  import qlb_fh_tb_pkg::*;

  rng random;

  function automatic logic [63:0] header(packet item, int first, int length);
    logic [63:0] value;
    value = '0;
    for (int i = first; i < first + length && i < item.data.size(); i++) begin
      value = {value[55:0], item.data[i]};
    end
    return value;
  endfunction

  // Bytes past the end of the packet, and TKEEP and TUSER before TLAST, carry random
  // values, because the block must ignore them.
  task automatic drive_idle();
    o_tvalid = 1'b0;
    o_tdata  = random.next();
    o_tkeep  = 8'(random.next());
    o_tlast  = 1'(random.next());
    o_tuser  = 1'(random.next());
  endtask

  task automatic drive_beat(packet item, int beat, int beats);
    int bytes_left;
    bytes_left = item.data.size() - 8 * beat;
    o_tvalid   = 1'b1;
    o_tdata    = random.next();
    for (int i = 0; i < 8 && i < bytes_left; i++) o_tdata[8*i+:8] = item.data[8*beat+i];
    o_tlast = beat == beats - 1;
    if (o_tlast) begin
      o_tkeep = bytes_left >= 8 ? 8'hff : 8'((1 << bytes_left) - 1);
      if (item.has_keep) o_tkeep = item.keep;
      o_tuser = item.user;
    end else begin
      o_tkeep = 8'(random.next());
      o_tuser = 1'(random.next());
    end
  endtask

  initial begin
    packet        item;
    int           index;
    int           beat;
    int           beats;
    bit           ended;
    logic  [63:0] ended_seq;
    logic  [15:0] ended_count;
    logic         ended_user;

    o_done       = 1'b0;
    o_last_end   = -1;
    o_last_seq   = '0;
    o_last_count = '0;
    o_last_user  = 1'b0;
    wait (loaded);
    random = new(knobs["seed"], 10 + LINE);
    drive_idle();
    index = 0;
    item  = null;
    beat  = 0;
    beats = 0;
    ended = 1'b0;

    // Each pass runs just after a rising edge and sets up the beat of the next one.
    forever begin
      @(posedge i_clk);
      if (ended) begin
        o_last_end   = cycle;
        o_last_seq   = ended_seq;
        o_last_count = ended_count;
        o_last_user  = ended_user;
      end
      ended = 1'b0;
      #(DRIVE_DELAY);

      if (item == null && index < line_packets[LINE].size()
          && line_packets[LINE][index].first_cycle <= cycle + 1) begin
        item  = line_packets[LINE][index];
        beat  = 0;
        beats = (item.data.size() + 7) / 8;
        index++;
        if (item.first_cycle < cycle + 1) begin
          fail($sformatf(
               "line %s packet of stimulus line %0d starts at cycle %0d, not %0d",
               LINE == 0 ? "A" : "B",
               item.line,
               cycle + 1,
               item.first_cycle
               ), 1'b1);
        end
      end

      if (item != null) begin
        drive_beat(item, beat, beats);
        beat++;
        if (beat == beats) begin
          ended       = 1'b1;
          ended_seq   = header(item, 8, 8);
          ended_count = 16'(header(item, 16, 2));
          ended_user  = item.user;
          item        = null;
        end
      end else begin
        drive_idle();
        o_done = index == line_packets[LINE].size();
      end
    end
  end

endmodule
