module lcc_store_forward #(
    parameter NUM_BANKS     = 4,
    parameter ADDR_WIDTH    = 4,
    parameter WIDTH         = 8,
    parameter WRITE_STAGE   = 10,
    parameter LAST_STAGE    = 19,
    parameter NUM_PUSH      = 4,
    parameter NUM_SEARCH    = 3,
    parameter PUSH_STAGES   = 32'h02020202,
    parameter SEARCH_STAGES = 24'h020202
) (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire [                    NUM_PUSH-1:0] push_valid,
    input  wire [  NUM_PUSH*$clog2(NUM_BANKS)-1:0] push_bank,
    input  wire [         NUM_PUSH*ADDR_WIDTH-1:0] push_addr,
    input  wire [              NUM_PUSH*WIDTH-1:0] push_data,
    input  wire [NUM_SEARCH*$clog2(NUM_BANKS)-1:0] search_bank,
    input  wire [       NUM_SEARCH*ADDR_WIDTH-1:0] search_addr,
    input  wire [            NUM_SEARCH*WIDTH-1:0] search_stored,
    output reg  [                  NUM_SEARCH-1:0] search_hit,
    output reg  [            NUM_SEARCH*WIDTH-1:0] search_data,
    output wire [                   NUM_BANKS-1:0] write_valid,
    output wire [        NUM_BANKS*ADDR_WIDTH-1:0] write_addr,
    output wire [             NUM_BANKS*WIDTH-1:0] write_data
);

  localparam BANK_WIDTH = $clog2(NUM_BANKS);
  localparam NUM_SLOTS = NUM_BANKS * (LAST_STAGE + 1);

  // slot (bank, stage) holds the final value of the op of that bank at that stage
  reg                      slot_valid_reg[0:NUM_SLOTS-1];
  reg     [ADDR_WIDTH-1:0] slot_addr_reg [0:NUM_SLOTS-1];
  reg     [     WIDTH-1:0] slot_data_reg [0:NUM_SLOTS-1];

  integer                  bank;
  integer                  stage;
  integer                  port;
  integer                  index;

  // shift and push
  always @(posedge clk) begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (stage = LAST_STAGE; stage >= 1; stage = stage - 1) begin
        index = bank * (LAST_STAGE + 1) + stage;
        slot_valid_reg[index] <= slot_valid_reg[index-1];
        slot_addr_reg[index]  <= slot_addr_reg[index-1];
        slot_data_reg[index]  <= slot_data_reg[index-1];
        for (port = 0; port < NUM_PUSH; port = port + 1) begin
          if (push_valid[port] && push_bank[port*BANK_WIDTH+:BANK_WIDTH] == bank &&
              PUSH_STAGES[port*8+:8] + 1 == stage) begin
            slot_valid_reg[index] <= 1'b1;
            slot_addr_reg[index]  <= push_addr[port*ADDR_WIDTH+:ADDR_WIDTH];
            slot_data_reg[index]  <= push_data[port*WIDTH+:WIDTH];
          end
        end
      end
      slot_valid_reg[bank*(LAST_STAGE+1)] <= 1'b0;
      slot_addr_reg[bank*(LAST_STAGE+1)]  <= {ADDR_WIDTH{1'b0}};
      slot_data_reg[bank*(LAST_STAGE+1)]  <= {WIDTH{1'b0}};
      if (rst) begin
        for (stage = 0; stage <= LAST_STAGE; stage = stage + 1) begin
          slot_valid_reg[bank*(LAST_STAGE+1)+stage] <= 1'b0;
        end
      end
    end
  end

  // youngest older value for each reader
  integer reader;
  integer search_stage;
  integer search_index;

  always @* begin
    search_hit  = {NUM_SEARCH{1'b0}};
    search_data = search_stored;
    for (reader = 0; reader < NUM_SEARCH; reader = reader + 1) begin
      for (search_stage = LAST_STAGE; search_stage >= 1; search_stage = search_stage - 1) begin
        search_index = search_bank[reader*BANK_WIDTH+:BANK_WIDTH] * (LAST_STAGE + 1) + search_stage;
        if (search_stage > SEARCH_STAGES[reader*8+:8] && search_stage <= SEARCH_STAGES[reader*8+:8] + WRITE_STAGE &&
            slot_valid_reg[search_index] &&
            slot_addr_reg[search_index] == search_addr[reader*ADDR_WIDTH+:ADDR_WIDTH]) begin
          search_hit[reader] = 1'b1;
          search_data[reader*WIDTH+:WIDTH] = slot_data_reg[search_index];
        end
      end
    end
  end

  // array write port
  genvar write_bank;
  generate
    for (write_bank = 0; write_bank < NUM_BANKS; write_bank = write_bank + 1) begin : g_write
      assign write_valid[write_bank] = slot_valid_reg[write_bank*(LAST_STAGE+1)+WRITE_STAGE];
      assign write_addr[write_bank*ADDR_WIDTH+:ADDR_WIDTH] =
          slot_addr_reg[write_bank*(LAST_STAGE+1)+WRITE_STAGE];
      assign write_data[write_bank*WIDTH+:WIDTH] =
          slot_data_reg[write_bank*(LAST_STAGE+1)+WRITE_STAGE];
    end
  endgenerate

endmodule
