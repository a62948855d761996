module lcc_ram_tile #(
    parameter TILE_DEPTH = 128,
    parameter TILE_WIDTH = 64,
    parameter USED_WIDTH = 64
) (
    input  wire                          clk,
    input  wire                          rd_en,
    input  wire [$clog2(TILE_DEPTH)-1:0] rd_addr,
    output wire [        USED_WIDTH-1:0] rd_data,
    input  wire                          wr_en,
    input  wire [$clog2(TILE_DEPTH)-1:0] wr_addr,
    input  wire [        USED_WIDTH-1:0] wr_data,
    input  wire [        USED_WIDTH-1:0] wr_mask
);

  localparam PAD_WIDTH = TILE_WIDTH - USED_WIDTH;

  wire [TILE_WIDTH-1:0] macro_rdata;
  wire [TILE_WIDTH-1:0] macro_wdata;
  wire [TILE_WIDTH-1:0] macro_wmask;

  assign rd_data = macro_rdata[USED_WIDTH-1:0];

  // pad the last column of a tiled array
  generate
    if (PAD_WIDTH > 0) begin : g_pad
      assign macro_wdata = {{PAD_WIDTH{1'b0}}, wr_data};
      assign macro_wmask = {{PAD_WIDTH{1'b0}}, wr_mask};
    end else begin : g_full
      assign macro_wdata = wr_data;
      assign macro_wmask = wr_mask;
    end
  endgenerate

  // platform register file macro
  generate
    if (TILE_DEPTH == 32 && TILE_WIDTH == 46) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(macro_rdata),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (macro_wdata),
          .wmask_in (macro_wmask)
      );
    end else if (TILE_DEPTH == 64 && TILE_WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(macro_rdata),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (macro_wdata),
          .wmask_in (macro_wmask)
      );
    end else if (TILE_DEPTH == 128 && TILE_WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(macro_rdata),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (macro_wdata),
          .wmask_in (macro_wmask)
      );
    end
  endgenerate

endmodule
