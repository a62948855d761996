module lcc_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FLOP_LIMIT_BITS = 4096;

`ifdef SYNTHESIS
  localparam MACRO_BUILD = 1;
`elsif LCC_RAM_MACRO
  localparam MACRO_BUILD = 1;
`else
  localparam MACRO_BUILD = 0;
`endif

  localparam USE_MACRO = MACRO_BUILD && (DEPTH * WIDTH > FLOP_LIMIT_BITS);

  reg [WIDTH-1:0] rd_data_reg;

  assign rd_data = rd_data_reg;

  generate
    if (USE_MACRO) begin : g_tiled
      // Macro areas in square nanometres from the platform Liberty. The
      // single macro kind with the least total area is used for the whole
      // array.
      localparam AREA_32X46 = 82413;
      localparam AREA_64X64 = 229324;
      localparam AREA_128X64 = 275188;

      localparam COST_32X46 = ((DEPTH + 31) / 32) * ((WIDTH + 45) / 46) * AREA_32X46;
      localparam COST_64X64 = ((DEPTH + 63) / 64) * ((WIDTH + 63) / 64) * AREA_64X64;
      localparam COST_128X64 = ((DEPTH + 127) / 128) * ((WIDTH + 63) / 64) * AREA_128X64;

      localparam TILE_DEPTH =
          (COST_128X64 <= COST_64X64 && COST_128X64 <= COST_32X46) ? 128 :
          (COST_64X64 <= COST_32X46) ? 64 : 32;
      localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
      localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam LAST_WIDTH = WIDTH - (COLUMNS - 1) * TILE_WIDTH;

      wire    [TILE_ADDR_WIDTH-1:0] tile_rd_addr;
      wire    [TILE_ADDR_WIDTH-1:0] tile_wr_addr;
      wire    [           ROWS-1:0] rd_select;
      wire    [           ROWS-1:0] wr_select;
      wire    [     ROWS*WIDTH-1:0] row_rdata;
      reg     [           ROWS-1:0] rd_select_reg;
      reg     [          WIDTH-1:0] rd_mux;
      integer                       mux_row;

      // row decode
      if (ROWS == 1 && ADDR_WIDTH == TILE_ADDR_WIDTH) begin : g_one_row
        assign tile_rd_addr = rd_addr;
        assign tile_wr_addr = wr_addr;
        assign rd_select    = rd_en;
        assign wr_select    = wr_en;
      end else if (ROWS == 1) begin : g_one_short_row
        assign tile_rd_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
        assign tile_wr_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
        assign rd_select    = rd_en;
        assign wr_select    = wr_en;
      end else begin : g_rows
        wire [ADDR_WIDTH-TILE_ADDR_WIDTH-1:0] rd_row = rd_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
        wire [ADDR_WIDTH-TILE_ADDR_WIDTH-1:0] wr_row = wr_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
        genvar row;
        assign tile_rd_addr = rd_addr[TILE_ADDR_WIDTH-1:0];
        assign tile_wr_addr = wr_addr[TILE_ADDR_WIDTH-1:0];
        for (row = 0; row < ROWS; row = row + 1) begin : g_decode
          assign rd_select[row] = rd_en && (rd_row == row);
          assign wr_select[row] = wr_en && (wr_row == row);
        end
      end

      // tile array
      genvar tile_row;
      genvar tile_column;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_column = 0; tile_column < COLUMNS; tile_column = tile_column + 1) begin : g_column
          localparam USED_WIDTH = (tile_column == COLUMNS - 1) ? LAST_WIDTH : TILE_WIDTH;
          localparam BASE = tile_row * WIDTH + tile_column * TILE_WIDTH;
          lcc_ram_tile #(
              .TILE_DEPTH(TILE_DEPTH),
              .TILE_WIDTH(TILE_WIDTH),
              .USED_WIDTH(USED_WIDTH)
          ) u_tile (
              .clk    (clk),
              .rd_en  (rd_select[tile_row]),
              .rd_addr(tile_rd_addr),
              .rd_data(row_rdata[BASE+:USED_WIDTH]),
              .wr_en  (wr_select[tile_row]),
              .wr_addr(tile_wr_addr),
              .wr_data(wr_data[tile_column*TILE_WIDTH+:USED_WIDTH])
          );
        end
      end

      // output mux
      always @* begin
        rd_mux = {WIDTH{1'b0}};
        for (mux_row = 0; mux_row < ROWS; mux_row = mux_row + 1) begin
          rd_mux = rd_mux | (row_rdata[mux_row*WIDTH+:WIDTH] & {WIDTH{rd_select_reg[mux_row]}});
        end
      end

      always @(posedge clk) begin
        rd_select_reg <= rd_select;
        if (|rd_select_reg) begin
          rd_data_reg <= rd_mux;
        end
      end
    end else begin : g_flops
      reg [WIDTH-1:0] entry_reg            [0:DEPTH-1];
      reg [WIDTH-1:0] read_stage_reg;
      reg             read_stage_valid_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          entry_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          read_stage_reg <= entry_reg[rd_addr];
        end
        read_stage_valid_reg <= rd_en;
        if (read_stage_valid_reg) begin
          rd_data_reg <= read_stage_reg;
        end
      end
    end
  endgenerate

endmodule
