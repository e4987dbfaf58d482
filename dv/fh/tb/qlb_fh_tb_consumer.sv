// Event consumer model: random or periodic tready with a full stall once every 1,000 cycles.
module qlb_fh_tb_consumer (
    input  logic i_clk,
    output logic o_ready
);

  import qlb_fh_tb_pkg::*;

  localparam longint STALL_PERIOD = 1000;

  rng random;

  initial begin
    o_ready = 1'b0;
    wait (loaded);
    random = new(knobs["seed"], 40);
    forever begin
      @(posedge i_clk);
      #(DRIVE_DELAY);
      if (cycle + 1 >= 0 && (cycle + 1) % STALL_PERIOD >= STALL_PERIOD - longint'(knobs["ev_stall"])) begin
        o_ready = 1'b0;
      end else if (knobs["ev_every"] != 0) begin
        o_ready = (cycle + 1) % longint'(knobs["ev_every"]) == 0;
      end else begin
        o_ready = random.percent(int'(knobs["ev_ready"]));
      end
    end
  end

endmodule
