module lcc_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [COUNT_WIDTH-1:0] COUNT_DEPTH = DEPTH[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_LAST = COUNT_DEPTH - COUNT_ONE;
  localparam [ADDR_WIDTH-1:0] ADDR_ONE = 1;
  localparam [ADDR_WIDTH-1:0] ADDR_LAST = COUNT_LAST[ADDR_WIDTH-1:0];

  reg  [      WIDTH-1:0] entry_reg                     [0:DEPTH-1];
  reg  [ ADDR_WIDTH-1:0] write_ptr_reg;
  reg  [ ADDR_WIDTH-1:0] read_ptr_reg;
  reg  [COUNT_WIDTH-1:0] count_reg;
  reg  [COUNT_WIDTH-1:0] count_next;
  reg                    s_ready_reg;
  reg                    full_reg;
  reg                    full_next;
  reg                    empty_reg;
  reg                    empty_next;

  wire                   push = s_valid && s_ready_reg;
  wire                   pop = m_ready && !empty_reg;

  assign s_ready = s_ready_reg;
  assign m_valid = !empty_reg;
  assign m_data  = entry_reg[read_ptr_reg];
  assign count   = count_reg;

  // occupancy and flags
  always @* begin
    count_next = count_reg;
    full_next  = full_reg;
    empty_next = empty_reg;
    if (push && !pop) begin
      count_next = count_reg + COUNT_ONE;
      full_next  = count_reg == COUNT_LAST;
      empty_next = 1'b0;
    end else if (pop && !push) begin
      count_next = count_reg - COUNT_ONE;
      full_next  = 1'b0;
      empty_next = count_reg == COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {ADDR_WIDTH{1'b0}};
      read_ptr_reg  <= {ADDR_WIDTH{1'b0}};
      count_reg     <= {COUNT_WIDTH{1'b0}};
      s_ready_reg   <= 1'b0;
      full_reg      <= 1'b0;
      empty_reg     <= 1'b1;
    end else begin
      // pointers wrap at the last entry, so any depth works
      if (push) begin
        write_ptr_reg <= write_ptr_reg == ADDR_LAST ? {ADDR_WIDTH{1'b0}} : write_ptr_reg + ADDR_ONE;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg == ADDR_LAST ? {ADDR_WIDTH{1'b0}} : read_ptr_reg + ADDR_ONE;
      end
      count_reg   <= count_next;
      s_ready_reg <= !full_next;
      full_reg    <= full_next;
      empty_reg   <= empty_next;
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= s_data;
    end
  end

endmodule
