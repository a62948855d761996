module lcc_store_forward_proof #(
    parameter NUM_BANKS      = 2,
    parameter ADDR_WIDTH     = 1,
    parameter WIDTH          = 2,
    parameter WRITE_STAGE    = 4,
    parameter NUM_TYPES      = 4,
    // Stage 0 in either list means that the operation type does not read or
    // does not write the group.
    parameter READ_STAGES    = 32'h02_01_01_00,
    parameter PUSH_STAGES    = 32'h02_01_03_01,
    parameter VIEW_KEEP_ZERO = 0
) (
    input wire                                   clk,
    input wire                                   rst,
    input wire [                  NUM_TYPES-1:0] issue_valid,
    input wire [                  NUM_TYPES-1:0] issue_write,
    input wire [NUM_TYPES*$clog2(NUM_BANKS)-1:0] issue_bank,
    input wire [       NUM_TYPES*ADDR_WIDTH-1:0] issue_addr,
    input wire [            NUM_TYPES*WIDTH-1:0] issue_data,
    input wire [            NUM_TYPES*WIDTH-1:0] issue_low,
    input wire [            NUM_TYPES*WIDTH-1:0] issue_high
);

  localparam BANK_WIDTH = $clog2(NUM_BANKS);
  localparam CONN_WIDTH = BANK_WIDTH + ADDR_WIDTH;
  localparam NUM_CONN = 1 << CONN_WIDTH;
  localparam STAGE_WIDTH = 8;

  function automatic integer read_stage(input integer kind);
    read_stage = READ_STAGES[kind*STAGE_WIDTH+:STAGE_WIDTH];
  endfunction

  function automatic integer push_stage(input integer kind);
    push_stage = PUSH_STAGES[kind*STAGE_WIDTH+:STAGE_WIDTH];
  endfunction

  // a type that does not read or write still drives its ports from stage 1
  function automatic integer read_slot(input integer kind);
    read_slot = read_stage(kind) != 0 ? read_stage(kind) : 1;
  endfunction

  function automatic integer push_slot(input integer kind);
    push_slot = push_stage(kind) != 0 ? push_stage(kind) : 1;
  endfunction

  function automatic integer max_stage(input integer unused);
    integer kind;
    max_stage = 1;
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      if (read_stage(kind) > max_stage) max_stage = read_stage(kind);
      if (push_stage(kind) > max_stage) max_stage = push_stage(kind);
    end
  endfunction

  function automatic integer max_read(input integer unused);
    integer kind;
    max_read = 0;
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      if (read_stage(kind) > max_read) max_read = read_stage(kind);
    end
  endfunction

  localparam DEPTH = max_stage(0) + 1;
  localparam LAST_STAGE = max_read(0) + WRITE_STAGE;

  // operations in flight, one per type and stage
  reg                             op_valid_reg       [0:NUM_TYPES-1] [1:DEPTH-1];
  reg                             op_write_reg       [0:NUM_TYPES-1] [1:DEPTH-1];
  reg  [          BANK_WIDTH-1:0] op_bank_reg        [0:NUM_TYPES-1] [1:DEPTH-1];
  reg  [          ADDR_WIDTH-1:0] op_addr_reg        [0:NUM_TYPES-1] [1:DEPTH-1];
  reg  [               WIDTH-1:0] op_data_reg        [0:NUM_TYPES-1] [1:DEPTH-1];
  reg  [               WIDTH-1:0] op_expect_reg      [0:NUM_TYPES-1] [1:DEPTH-1];
  reg  [               WIDTH-1:0] op_stored_reg      [0:NUM_TYPES-1] [1:DEPTH-1];
  reg  [               WIDTH-1:0] op_low_reg         [0:NUM_TYPES-1] [1:DEPTH-1];
  reg  [               WIDTH-1:0] op_high_reg        [0:NUM_TYPES-1] [1:DEPTH-1];

  // issue-order reference and the bank arrays
  reg  [               WIDTH-1:0] reference_reg      [ 0:NUM_CONN-1];
  reg  [               WIDTH-1:0] ram_reg            [ 0:NUM_CONN-1];

  reg                             started_reg = 1'b0;

  wire [   NUM_TYPES*2*WIDTH-1:0] search_data;
  wire [           NUM_BANKS-1:0] write_valid;
  wire [NUM_BANKS*ADDR_WIDTH-1:0] write_addr;
  wire [     NUM_BANKS*WIDTH-1:0] write_data;

  reg  [           NUM_TYPES-1:0] push_valid;
  reg  [NUM_TYPES*BANK_WIDTH-1:0] push_bank;
  reg  [NUM_TYPES*ADDR_WIDTH-1:0] push_addr;
  reg  [     NUM_TYPES*WIDTH-1:0] push_data;
  reg  [NUM_TYPES*BANK_WIDTH-1:0] search_bank;
  reg  [NUM_TYPES*ADDR_WIDTH-1:0] search_addr;
  reg  [   NUM_TYPES*3*WIDTH-1:0] search_stored;

  // the field as a reader with these bounds sees it
  function automatic [WIDTH-1:0] bounded(input [WIDTH-1:0] field, input [WIDTH-1:0] low,
                                         input [WIDTH-1:0] high);
    bounded = field;
    if (VIEW_KEEP_ZERO == 0 || field != {WIDTH{1'b0}}) begin
      if (bounded < low) bounded = low;
      if (bounded > high) bounded = high;
    end
  endfunction

  function automatic [CONN_WIDTH-1:0] conn(input [BANK_WIDTH-1:0] bank,
                                           input [ADDR_WIDTH-1:0] addr);
    conn = {addr, bank};
  endfunction

  // ports of the module under proof
  always @* begin : l_ports
    integer kind;
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      push_valid[kind] = push_stage(kind) != 0 && op_valid_reg[kind][push_slot(kind)] &&
          op_write_reg[kind][push_slot(kind)];
      push_bank[kind*BANK_WIDTH+:BANK_WIDTH] = op_bank_reg[kind][push_slot(kind)];
      push_addr[kind*ADDR_WIDTH+:ADDR_WIDTH] = op_addr_reg[kind][push_slot(kind)];
      push_data[kind*WIDTH+:WIDTH] = op_data_reg[kind][push_slot(kind)];
      search_bank[kind*BANK_WIDTH+:BANK_WIDTH] = op_bank_reg[kind][read_slot(kind)];
      search_addr[kind*ADDR_WIDTH+:ADDR_WIDTH] = op_addr_reg[kind][read_slot(kind)];
      search_stored[kind*3*WIDTH+:3*WIDTH] = {
        op_high_reg[kind][read_slot(kind)],
        op_low_reg[kind][read_slot(kind)],
        op_stored_reg[kind][read_slot(kind)]
      };
    end
  end

  lcc_store_forward #(
      .NUM_BANKS(NUM_BANKS),
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(WIDTH),
      .WRITE_STAGE(WRITE_STAGE),
      .LAST_STAGE(LAST_STAGE),
      .NUM_PUSH(NUM_TYPES),
      .NUM_SEARCH(NUM_TYPES),
      .PUSH_STAGES(PUSH_STAGES),
      .SEARCH_STAGES(READ_STAGES),
      .VIEW_WIDTH(WIDTH),
      .VIEW_KEEP_ZERO(VIEW_KEEP_ZERO)
  ) u_forward (
      .clk(clk),
      .rst(rst),
      .push_valid(push_valid),
      .push_bank(push_bank),
      .push_addr(push_addr),
      .push_data(push_data),
      .search_bank(search_bank),
      .search_addr(search_addr),
      .search_stored(search_stored),
      .search_data(search_data),
      .write_valid(write_valid),
      .write_addr(write_addr),
      .write_data(write_data)
  );

  // issue stage, the input operations of this cycle
  reg                  issue_live   [0:NUM_TYPES-1];
  reg                  issue_writes [0:NUM_TYPES-1];
  reg [BANK_WIDTH-1:0] issue_bank_of[0:NUM_TYPES-1];
  reg [ADDR_WIDTH-1:0] issue_addr_of[0:NUM_TYPES-1];
  reg [     WIDTH-1:0] issue_data_of[0:NUM_TYPES-1];
  reg [     WIDTH-1:0] issue_low_of [0:NUM_TYPES-1];
  reg [     WIDTH-1:0] issue_high_of[0:NUM_TYPES-1];

  always @* begin : l_issue
    integer kind;
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      issue_live[kind]    = issue_valid[kind] && !rst;
      issue_writes[kind]  = issue_write[kind] && push_stage(kind) != 0;
      issue_bank_of[kind] = issue_bank[kind*BANK_WIDTH+:BANK_WIDTH];
      issue_addr_of[kind] = issue_addr[kind*ADDR_WIDTH+:ADDR_WIDTH];
      issue_data_of[kind] = issue_data[kind*WIDTH+:WIDTH];
      issue_low_of[kind]  = issue_low[kind*WIDTH+:WIDTH];
      issue_high_of[kind] = issue_high[kind*WIDTH+:WIDTH];
    end
  end

  // issue rules of the store
  always @* begin : l_rules
    integer kind;
    integer other;
    integer older;
    integer stage;
    if (!started_reg) assume (rst);
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      for (other = kind + 1; other < NUM_TYPES; other = other + 1) begin
        assume (!(issue_valid[kind] && issue_valid[other] &&
                  issue_bank[kind*BANK_WIDTH+:BANK_WIDTH] ==
                  issue_bank[other*BANK_WIDTH+:BANK_WIDTH]));
      end
      // An operation waits while an older writer of its connection would
      // push after the newer one reads.
      if (read_stage(kind) != 0) begin
        for (older = 0; older < NUM_TYPES; older = older + 1) begin
          for (stage = 1; stage < DEPTH; stage = stage + 1) begin
            if (push_stage(older) != 0 && stage + read_stage(kind) <= push_stage(older)) begin
              assume (!(issue_valid[kind] && op_valid_reg[older][stage] &&
                        op_bank_reg[older][stage] == issue_bank[kind*BANK_WIDTH+:BANK_WIDTH] &&
                        op_addr_reg[older][stage] == issue_addr[kind*ADDR_WIDTH+:ADDR_WIDTH]));
            end
          end
        end
      end
    end
  end

  // the claim
  always @* begin : l_claim
    integer kind;
    integer slot;
    reg [WIDTH-1:0] expect_view;
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      slot = read_slot(kind);
      expect_view =
          bounded(op_expect_reg[kind][slot], op_low_reg[kind][slot], op_high_reg[kind][slot]);
      if (started_reg && !rst && read_stage(kind) != 0 && op_valid_reg[kind][slot]) begin
        assert (search_data[kind*2*WIDTH+:WIDTH] == op_expect_reg[kind][slot]);
        assert (search_data[kind*2*WIDTH+WIDTH+:WIDTH] == expect_view);
      end
    end
  end

  always @(posedge clk) begin : l_advance
    integer kind;
    integer stage;
    integer bank;
    started_reg <= 1'b1;
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      op_valid_reg[kind][1]  <= issue_live[kind];
      op_write_reg[kind][1]  <= issue_writes[kind];
      op_bank_reg[kind][1]   <= issue_bank_of[kind];
      op_addr_reg[kind][1]   <= issue_addr_of[kind];
      op_data_reg[kind][1]   <= issue_data_of[kind];
      op_expect_reg[kind][1] <= reference_reg[conn(issue_bank_of[kind], issue_addr_of[kind])];
      op_stored_reg[kind][1] <= ram_reg[conn(issue_bank_of[kind], issue_addr_of[kind])];
      op_low_reg[kind][1]    <= issue_low_of[kind];
      op_high_reg[kind][1]   <= issue_high_of[kind];
      for (stage = 2; stage < DEPTH; stage = stage + 1) begin
        op_valid_reg[kind][stage]  <= op_valid_reg[kind][stage-1] && !rst;
        op_write_reg[kind][stage]  <= op_write_reg[kind][stage-1];
        op_bank_reg[kind][stage]   <= op_bank_reg[kind][stage-1];
        op_addr_reg[kind][stage]   <= op_addr_reg[kind][stage-1];
        op_data_reg[kind][stage]   <= op_data_reg[kind][stage-1];
        op_expect_reg[kind][stage] <= op_expect_reg[kind][stage-1];
        op_stored_reg[kind][stage] <= op_stored_reg[kind][stage-1];
        op_low_reg[kind][stage]    <= op_low_reg[kind][stage-1];
        op_high_reg[kind][stage]   <= op_high_reg[kind][stage-1];
      end
    end
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (write_valid[bank]) begin
        ram_reg[conn(bank[BANK_WIDTH-1:0], write_addr[bank*ADDR_WIDTH+:ADDR_WIDTH])] <=
            write_data[bank*WIDTH+:WIDTH];
      end
    end
    for (kind = 0; kind < NUM_TYPES; kind = kind + 1) begin
      if (issue_live[kind] && issue_writes[kind]) begin
        reference_reg[conn(issue_bank_of[kind], issue_addr_of[kind])] <= issue_data_of[kind];
      end
    end
    if (rst) begin
      for (stage = 0; stage < NUM_CONN; stage = stage + 1) begin
        reference_reg[stage] <= {WIDTH{1'b0}};
        ram_reg[stage] <= {WIDTH{1'b0}};
      end
    end
  end

endmodule
