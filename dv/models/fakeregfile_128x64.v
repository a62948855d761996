module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  // One model class serves every instance, which keeps large tiled builds
  // quick to compile.
  /* verilator no_inline_module */

  localparam WORDS = 128;
  localparam BITS = 64;

  reg [BITS-1:0] word_reg[0:WORDS-1];

  // Both ports sample on their rising edge, so a read and a write of one
  // word on the same edge return the old word.
  always @(posedge wclk) begin
    if (wen_in) begin
      word_reg[waddr_in] <= (wdata_in & wmask_in) | (word_reg[waddr_in] & ~wmask_in);
    end
  end

  // The Liberty gives no output function with ren_in low, so the output
  // goes unknown to expose any use of data that was not read.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= word_reg[raddr_in];
    end else begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule
