// Retransmission server model: takes requests and answers them on line R from its message copies.
module qlb_fh_tb_replay (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_req_tvalid,
    output logic        o_req_tready,
    input  logic [79:0] i_req_tdata,
    output logic        o_r_tvalid,
    input  logic        i_r_tready,
    output logic [63:0] o_r_tdata,
    output logic [ 7:0] o_r_tkeep,
    output logic        o_r_tlast,
    output logic [ 0:0] o_r_tuser,
    output logic        o_done
);

  import qlb_fh_tb_pkg::*;

  rng    ready_random;
  rng    valid_random;
  rng    data_random;
  packet pending      [$];  // in the order they may be sent, each no earlier than its cycle
  int    requests;
  packet item;
  int    beat;
  int    beats;
  bit    moved;

  // ANSWER OF ONE REQUEST
  function automatic packet new_packet(longint ready_cycle, logic [63:0] seq, int count);
    packet        result;
    logic  [63:0] session;
    result             = new();
    result.first_cycle = ready_cycle;
    result.user        = 1'b0;
    result.line        = 0;
    session            = knobs["session"];
    for (int i = 7; i >= 0; i--) result.data.push_back(session[8*i+:8]);
    for (int i = 7; i >= 0; i--) result.data.push_back(seq[8*i+:8]);
    result.data.push_back(8'(count >> 8));
    result.data.push_back(8'(count));
    return result;
  endfunction

  function automatic void add_answer(longint ready_cycle, logic [63:0] seq, int count);
    packet  current;
    int     messages;
    packet  built    [$];
    message copy;
    current  = null;
    messages = 0;
    for (int i = 0; i < count; i++) begin
      if (!copies.exists(seq + 64'(i))) break;
      copy = copies[seq+64'(i)];
      if (current != null && (messages == int'(knobs["replay_msgs"])
          || current.data.size() + copy.data.size() > MAX_REPLAY_BYTES)) begin
        current.data[16] = 8'(messages >> 8);
        current.data[17] = 8'(messages);
        built.push_back(current);
        current = null;
      end
      if (current == null) begin
        current  = new_packet(ready_cycle, seq + 64'(i), 0);
        messages = 0;
      end
      foreach (copy.data[j]) current.data.push_back(copy.data[j]);
      messages++;
    end
    if (current != null) begin
      current.data[16] = 8'(messages >> 8);
      current.data[17] = 8'(messages);
      built.push_back(current);
    end
    foreach (built[i]) pending.push_back(built[i]);
  endfunction

  function automatic void take_request(logic [63:0] seq, int count, longint moved_cycle);
    answer reply;
    if (answers.exists(requests)) reply = answers[requests];
    else begin
      reply       = new();
      reply.mode  = "full";
      reply.delay = 40;
      reply.count = 0;
    end
    case (reply.mode)
      "full": add_answer(moved_cycle + reply.delay, seq, count);
      "part": add_answer(moved_cycle + reply.delay, seq, reply.count < count ? reply.count : count);
      "twice": begin
        add_answer(moved_cycle + reply.delay, seq, count);
        add_answer(moved_cycle + reply.delay, seq, count);
      end
      default: ;
    endcase
    requests++;
  endfunction

  // Unasked packets join the queue at their cycle, so answers already waiting go first.
  function automatic packet next_packet(longint target);
    int best;
    best = -1;
    foreach (pending[i]) begin
      if (pending[i].first_cycle <= target
          && (best < 0 || pending[i].first_cycle < pending[best].first_cycle)) begin
        best = i;
      end
    end
    if (best < 0) return null;
    next_packet = pending[best];
    pending.delete(best);
  endfunction

  task automatic drive_idle();
    o_r_tvalid = 1'b0;
    o_r_tdata  = data_random.next();
    o_r_tkeep  = 8'(data_random.next());
    o_r_tlast  = 1'(data_random.next());
    o_r_tuser  = 1'(data_random.next());
  endtask

  task automatic drive_beat();
    int bytes_left;
    bytes_left = item.data.size() - 8 * beat;
    o_r_tvalid = 1'b1;
    o_r_tdata  = data_random.next();
    for (int i = 0; i < 8 && i < bytes_left; i++) o_r_tdata[8*i+:8] = item.data[8*beat+i];
    o_r_tlast = beat == beats - 1;
    if (o_r_tlast) begin
      o_r_tkeep = bytes_left >= 8 ? 8'hff : 8'((1 << bytes_left) - 1);
      o_r_tuser = item.user;
    end else begin
      o_r_tkeep = 8'(data_random.next());
      o_r_tuser = 1'(data_random.next());
    end
  endtask

  // REQUEST PORT
  initial begin
    o_req_tready = 1'b0;
    requests     = 0;
    wait (loaded);
    ready_random = new(knobs["seed"], 20);
    forever begin
      @(negedge i_clk);
      if (i_rst_n && i_req_tvalid && o_req_tready) begin
        take_request(i_req_tdata[63:0], int'(i_req_tdata[79:64]), cycle);
      end
      @(posedge i_clk);
      #(DRIVE_DELAY);
      o_req_tready = ready_random.percent(int'(knobs["req_ready"]));
    end
  end

  // REPLAY LINE
  initial begin
    o_done = 1'b0;
    item   = null;
    moved  = 1'b0;
    wait (loaded);
    valid_random = new(knobs["seed"], 21);
    data_random  = new(knobs["seed"], 22);
    foreach (unasked[i]) pending.push_back(unasked[i]);
    drive_idle();
    forever begin
      @(negedge i_clk);
      moved = o_r_tvalid && i_r_tready;
      @(posedge i_clk);
      #(DRIVE_DELAY);
      if (moved) begin
        beat++;
        if (beat == beats) item = null;
      end
      if (item == null) begin
        item  = next_packet(cycle + 1);
        beat  = 0;
        beats = item == null ? 0 : (item.data.size() + 7) / 8;
      end
      if (!o_r_tvalid || moved) begin
        if (item != null && valid_random.percent(int'(knobs["r_valid"]))) drive_beat();
        else drive_idle();
      end
      o_done = item == null && pending.size() == 0;
    end
  end

  // ASSERTIONS
  // What the driver offers on line R
  a_r_held :
  assert property (@(posedge i_clk) o_r_tvalid && !i_r_tready |=> o_r_tvalid && $stable(
      {o_r_tdata, o_r_tkeep, o_r_tlast, o_r_tuser}
  ))
  else fail("line R: the server dropped or changed a stalled beat");

  a_r_ready_known :
  assert property (@(posedge i_clk) disable iff (cycle < 64'(2 - RESET_CYCLES)) !$isunknown(
      i_r_tready
  ))
  else fail("line R: X on o_r_tready");

endmodule
