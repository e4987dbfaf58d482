// ASAP7 mapping of the 1R1W RAM onto tiles of the platform's register-file macro.
module qlb_ram_asap7 #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // Every tile is a fakeregfile_128x64. Of the platform's 1R1W register files it
  // holds the most bits per area (29.8 per square micron against 17.9 for the
  // 64x64 and 32x46), and the one-port fakeram macros cannot take a read and a
  // write in the same cycle.

  // TILE GEOMETRY
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 7;
`ifdef QLB_REDUCED
  // The reduced build keeps arrays of up to 256 bits in flops instead of 4,096.
  // Its smallest RAMs hold 512 bits, so every RAM kind still maps to tiles as
  // it does at full size and the layout times the same macro paths.
  localparam int FLOP_BITS = 256;
`else
  localparam int FLOP_BITS = 4096;  // the flow keeps arrays up to this size in flops
`endif

  // Bits past the last full column are packed several words to a tile word with
  // the write mask, so a 66-bit level takes one column and a 2-bit packed column
  // instead of two full columns.
  function automatic int pack_log2(int rem_width, int addr_width);
    int shift;
    shift = 0;
    while ((rem_width > 0) && ((rem_width << (shift + 1)) <= TILE_WIDTH) &&
           ((shift + 1) < addr_width)) begin
      shift++;
    end
    return shift;
  endfunction

  localparam int FULL_COLS = WIDTH / TILE_WIDTH;
  localparam int REM_W = WIDTH - FULL_COLS * TILE_WIDTH;
  localparam int PACK_W = pack_log2(REM_W, ADDR_W);
  localparam int PACK = 1 << PACK_W;
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int REM_ADDR_W = ADDR_W - PACK_W;
  localparam int REM_DEPTH = (DEPTH + PACK - 1) / PACK;
  localparam int REM_ROWS = (REM_DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int REM_ROW_W = (REM_ROWS > 1) ? $clog2(REM_ROWS) : 1;

  if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
    end
  end else begin : g_tiles

    // FULL COLUMNS
    if (FULL_COLS > 0) begin : g_full
      logic [       ROWS-1:0][FULL_COLS*TILE_WIDTH-1:0] row_data;
      logic [      ROW_W-1:0]                           rd_row;
      logic [      ROW_W-1:0]                           rd_row_r;
      logic [      ROW_W-1:0]                           wr_row;
      logic [TILE_ADDR_W-1:0]                           rd_word;
      logic [TILE_ADDR_W-1:0]                           wr_word;

      if (ROWS > 1) begin : g_rows
        assign rd_row = i_rd_addr[ADDR_W-1:TILE_ADDR_W];
        assign wr_row = i_wr_addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign rd_row = '0;
        assign wr_row = '0;
      end
      if (ADDR_W >= TILE_ADDR_W) begin : g_word
        assign rd_word = i_rd_addr[TILE_ADDR_W-1:0];
        assign wr_word = i_wr_addr[TILE_ADDR_W-1:0];
      end else begin : g_short_word
        assign rd_word = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, i_rd_addr};
        assign wr_word = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, i_wr_addr};
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        for (genvar col = 0; col < FULL_COLS; col++) begin : g_col
          fakeregfile_128x64 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
              .raddr_in (rd_word),
              .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
              .waddr_in (wr_word),
              .wdata_in (i_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end

      assign o_rd_data[FULL_COLS*TILE_WIDTH-1:0] = row_data[rd_row_r];
    end

    // PACKED REMAINDER
    // A write to one word of a tile word leaves its other words masked off, so a
    // read of a neighbour in the same cycle relies on masked bits reading their
    // stored value. Only the written word itself reads back undefined.
    if (REM_W > 0) begin : g_rem
      logic [   REM_ROWS-1:0][TILE_WIDTH-1:0] row_data;
      logic [ REM_ADDR_W-1:0]                 rd_addr;
      logic [ REM_ADDR_W-1:0]                 wr_addr;
      logic [  REM_ROW_W-1:0]                 rd_row;
      logic [  REM_ROW_W-1:0]                 rd_row_r;
      logic [  REM_ROW_W-1:0]                 wr_row;
      logic [TILE_ADDR_W-1:0]                 rd_word;
      logic [TILE_ADDR_W-1:0]                 wr_word;
      logic [ TILE_WIDTH-1:0]                 wr_data;
      logic [ TILE_WIDTH-1:0]                 wr_mask;
      // Tile bits above the packed words are never written or read
      // verilator lint_off UNUSEDSIGNAL
      logic [ TILE_WIDTH-1:0]                 rd_word_data;
      // verilator lint_on UNUSEDSIGNAL
      logic [      REM_W-1:0]                 wr_part;

      assign rd_addr = i_rd_addr[ADDR_W-1:PACK_W];
      assign wr_addr = i_wr_addr[ADDR_W-1:PACK_W];
      assign wr_part = i_wr_data[WIDTH-1:FULL_COLS*TILE_WIDTH];

      if (REM_ROWS > 1) begin : g_rows
        assign rd_row = rd_addr[REM_ADDR_W-1:TILE_ADDR_W];
        assign wr_row = wr_addr[REM_ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign rd_row = '0;
        assign wr_row = '0;
      end
      if (REM_ADDR_W >= TILE_ADDR_W) begin : g_word
        assign rd_word = rd_addr[TILE_ADDR_W-1:0];
        assign wr_word = wr_addr[TILE_ADDR_W-1:0];
      end else begin : g_short_word
        assign rd_word = {{(TILE_ADDR_W - REM_ADDR_W) {1'b0}}, rd_addr};
        assign wr_word = {{(TILE_ADDR_W - REM_ADDR_W) {1'b0}}, wr_addr};
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      // Slice select
      if (PACK > 1) begin : g_packed
        logic [PACK_W-1:0] rd_slice_r;
        logic [PACK_W-1:0] wr_slice;

        assign wr_slice = i_wr_addr[PACK_W-1:0];

        always_ff @(posedge i_clk) begin
          if (i_rd_en) begin
            rd_slice_r <= i_rd_addr[PACK_W-1:0];
          end
        end

        always_comb begin
          wr_data = '0;
          wr_mask = '0;
          for (int slice = 0; slice < PACK; slice++) begin
            wr_data[slice*REM_W+:REM_W] = wr_part;
            wr_mask[slice*REM_W+:REM_W] = {REM_W{wr_slice == PACK_W'(slice)}};
          end
        end

        assign o_rd_data[WIDTH-1:FULL_COLS*TILE_WIDTH] = rd_word_data[rd_slice_r*REM_W+:REM_W];
      end else begin : g_unpacked
        assign wr_data = TILE_WIDTH'(wr_part);
        assign wr_mask = {TILE_WIDTH{1'b1}};
        assign o_rd_data[WIDTH-1:FULL_COLS*TILE_WIDTH] = rd_word_data[REM_W-1:0];
      end

      for (genvar row = 0; row < REM_ROWS; row++) begin : g_row
        fakeregfile_128x64 u_tile (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en && (rd_row == REM_ROW_W'(row))),
            .raddr_in (rd_word),
            .rdata_out(row_data[row]),
            .wen_in   (i_wr_en && (wr_row == REM_ROW_W'(row))),
            .waddr_in (wr_word),
            .wdata_in (wr_data),
            .wmask_in (wr_mask)
        );
      end

      assign rd_word_data = row_data[rd_row_r];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));
`endif

endmodule
