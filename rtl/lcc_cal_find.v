module lcc_cal_find #(
    parameter SLOTS      = 4096,
    parameter BASE_WIDTH = 60
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [     SLOTS-1:0] occupied,
    input  wire [BASE_WIDTH-1:0] base,
    output wire                  found,
    output wire [BASE_WIDTH-1:0] first
);

  // The slots split into groups of about the square root of their number.
  localparam POSITION_WIDTH = $clog2(SLOTS);
  localparam BIT_WIDTH = POSITION_WIDTH / 2;
  localparam GROUP_WIDTH = POSITION_WIDTH - BIT_WIDTH;
  localparam GROUP_SIZE = 1 << BIT_WIDTH;
  localparam GROUPS = 1 << GROUP_WIDTH;
  localparam DELTA_WIDTH = POSITION_WIDTH + 1;
  localparam [DELTA_WIDTH-1:0] SPAN = SLOTS[DELTA_WIDTH-1:0];
  localparam [BIT_WIDTH:0] GROUP_SPAN = GROUP_SIZE;
  localparam [GROUP_WIDTH:0] ONE_GROUP = 1;
  localparam [GROUPS-1:0] ALL_BUT_START = {1'b0, {(GROUPS - 1) {1'b1}}};

  function [BIT_WIDTH-1:0] lowest_bit;
    input [GROUP_SIZE-1:0] word;
    integer bit_index;
    begin
      lowest_bit = {BIT_WIDTH{1'b0}};
      for (bit_index = GROUP_SIZE - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (word[bit_index]) lowest_bit = bit_index[BIT_WIDTH-1:0];
      end
    end
  endfunction

  function [GROUP_WIDTH-1:0] lowest_group;
    input [GROUPS-1:0] word;
    integer group_index;
    begin
      lowest_group = {GROUP_WIDTH{1'b0}};
      for (group_index = GROUPS - 1; group_index >= 0; group_index = group_index - 1) begin
        if (word[group_index]) lowest_group = group_index[GROUP_WIDTH-1:0];
      end
    end
  endfunction

  // group summary
  reg     [    GROUPS-1:0] summary_reg;
  reg     [BASE_WIDTH-1:0] base_summary_reg;
  reg     [   BIT_WIDTH:0] to_next_group_reg;
  integer                  group;

  always @(posedge clk) begin
    if (rst) begin
      summary_reg <= {GROUPS{1'b0}};
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        summary_reg[group] <= |occupied[group*GROUP_SIZE+:GROUP_SIZE];
      end
    end
    base_summary_reg  <= base;
    to_next_group_reg <= GROUP_SPAN - {1'b0, base[BIT_WIDTH-1:0]};
  end

  // start group and the next occupied group after it
  wire [GROUP_WIDTH-1:0] start_group = base_summary_reg[POSITION_WIDTH-1:BIT_WIDTH];
  wire [BIT_WIDTH-1:0] start_bit = base_summary_reg[BIT_WIDTH-1:0];
  wire [GROUP_SIZE-1:0] start_word = occupied[{start_group, {BIT_WIDTH{1'b0}}}+:GROUP_SIZE];
  wire [GROUP_SIZE-1:0] at_or_above = {GROUP_SIZE{1'b1}} << start_bit;
  wire [2*GROUPS-1:0] summary_twice = {summary_reg, summary_reg};
  wire [GROUPS-1:0] after_start = summary_twice[{1'b0, start_group}+ONE_GROUP+:GROUPS] & ALL_BUT_START;
  wire [GROUP_WIDTH-1:0] after_index = lowest_group(after_start);
  wire [DELTA_WIDTH-1:0] after_offset =
      {1'b0, after_index, {BIT_WIDTH{1'b0}}} + {{(DELTA_WIDTH - BIT_WIDTH - 1) {1'b0}}, to_next_group_reg};
  wire [DELTA_WIDTH-1:0] wrap_offset = SPAN - {{(DELTA_WIDTH - BIT_WIDTH) {1'b0}}, start_bit};

  reg [GROUP_SIZE-1:0] upper_word_reg;
  reg [GROUP_SIZE-1:0] lower_word_reg;
  reg later_any_reg;
  reg [GROUP_WIDTH-1:0] later_group_reg;
  reg [DELTA_WIDTH-1:0] later_offset_reg;
  reg [DELTA_WIDTH-1:0] wrap_offset_reg;
  reg [BIT_WIDTH-1:0] start_bit_reg;
  reg [BASE_WIDTH-1:0] base_group_reg;

  always @(posedge clk) begin
    if (rst) begin
      upper_word_reg <= {GROUP_SIZE{1'b0}};
      lower_word_reg <= {GROUP_SIZE{1'b0}};
      later_any_reg  <= 1'b0;
    end else begin
      upper_word_reg <= start_word & at_or_above;
      lower_word_reg <= start_word & ~at_or_above;
      later_any_reg  <= |after_start;
    end
    later_group_reg  <= start_group + ONE_GROUP[GROUP_WIDTH-1:0] + after_index;
    later_offset_reg <= after_offset;
    wrap_offset_reg  <= wrap_offset;
    start_bit_reg    <= start_bit;
    base_group_reg   <= base_summary_reg;
  end

  // The later group is read again from the current bits. A group emptied
  // since the summary gives its first slot, which is still a safe stop.
  wire [GROUP_SIZE-1:0] later_word = occupied[{later_group_reg, {BIT_WIDTH{1'b0}}}+:GROUP_SIZE];
  wire [DELTA_WIDTH-1:0] start_bit_wide = {{(DELTA_WIDTH - BIT_WIDTH) {1'b0}}, start_bit_reg};
  wire [DELTA_WIDTH-1:0] upper_bit = {
    {(DELTA_WIDTH - BIT_WIDTH) {1'b0}}, lowest_bit(upper_word_reg)
  };
  wire [DELTA_WIDTH-1:0] later_bit = {{(DELTA_WIDTH - BIT_WIDTH) {1'b0}}, lowest_bit(later_word)};
  wire [DELTA_WIDTH-1:0] lower_bit = {
    {(DELTA_WIDTH - BIT_WIDTH) {1'b0}}, lowest_bit(lower_word_reg)
  };
  reg [DELTA_WIDTH-1:0] delta;
  reg delta_found;

  always @* begin
    delta_found = 1'b1;
    if (|upper_word_reg) begin
      delta = upper_bit - start_bit_wide;
    end else if (later_any_reg) begin
      delta = later_offset_reg + later_bit;
    end else if (|lower_word_reg) begin
      delta = wrap_offset_reg + lower_bit;
    end else begin
      delta       = SPAN;
      delta_found = 1'b0;
    end
  end

  reg [DELTA_WIDTH-1:0] delta_reg;
  reg delta_found_reg;
  reg [BASE_WIDTH-1:0] base_delta_reg;

  always @(posedge clk) begin
    if (rst) begin
      delta_found_reg <= 1'b0;
    end else begin
      delta_found_reg <= delta_found;
    end
    delta_reg      <= delta;
    base_delta_reg <= base_group_reg;
  end

  // absolute position
  reg found_reg;
  reg [BASE_WIDTH-1:0] first_reg;

  always @(posedge clk) begin
    if (rst) begin
      found_reg <= 1'b0;
    end else begin
      found_reg <= delta_found_reg;
    end
    first_reg <= base_delta_reg + {{(BASE_WIDTH - DELTA_WIDTH) {1'b0}}, delta_reg};
  end

  assign found = found_reg;
  assign first = first_reg;

endmodule
