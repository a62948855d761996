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
    output reg  [            NUM_SEARCH*WIDTH-1:0] search_data,
    output wire [                   NUM_BANKS-1:0] write_valid,
    output wire [        NUM_BANKS*ADDR_WIDTH-1:0] write_addr,
    output wire [             NUM_BANKS*WIDTH-1:0] write_data
);

  localparam BANK_WIDTH = $clog2(NUM_BANKS);
  localparam STAGE_WIDTH = 8;

  // slot (bank, stage) holds the final value of the op of that bank at that stage
  reg                  slot_valid_reg[0:NUM_BANKS-1][0:LAST_STAGE];
  reg [ADDR_WIDTH-1:0] slot_addr_reg [0:NUM_BANKS-1][0:LAST_STAGE];
  reg [     WIDTH-1:0] slot_data_reg [0:NUM_BANKS-1][0:LAST_STAGE];

  // shift and push
  always @(posedge clk) begin : l_shift
    integer bank;
    integer stage;
    integer port;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      for (stage = LAST_STAGE; stage >= 1; stage = stage - 1) begin
        slot_valid_reg[bank][stage] <= slot_valid_reg[bank][stage-1];
        slot_addr_reg[bank][stage]  <= slot_addr_reg[bank][stage-1];
        slot_data_reg[bank][stage]  <= slot_data_reg[bank][stage-1];
        for (port = 0; port < NUM_PUSH; port = port + 1) begin
          if (push_valid[port] && push_bank[port*BANK_WIDTH+:BANK_WIDTH] == bank[BANK_WIDTH-1:0] &&
              PUSH_STAGES[port*STAGE_WIDTH+:STAGE_WIDTH] + 1'b1 == stage[STAGE_WIDTH-1:0]) begin
            slot_valid_reg[bank][stage] <= 1'b1;
            slot_addr_reg[bank][stage]  <= push_addr[port*ADDR_WIDTH+:ADDR_WIDTH];
            slot_data_reg[bank][stage]  <= push_data[port*WIDTH+:WIDTH];
          end
        end
      end
      slot_valid_reg[bank][0] <= 1'b0;
      slot_addr_reg[bank][0]  <= {ADDR_WIDTH{1'b0}};
      slot_data_reg[bank][0]  <= {WIDTH{1'b0}};
      if (rst) begin
        for (stage = 0; stage <= LAST_STAGE; stage = stage + 1) begin
          slot_valid_reg[bank][stage] <= 1'b0;
        end
      end
    end
  end

  // youngest older value for each reader
  always @* begin : l_search
    integer reader;
    integer stage;
    reg [STAGE_WIDTH-1:0] first;
    reg [BANK_WIDTH-1:0] bank;
    search_data = search_stored;
    for (reader = 0; reader < NUM_SEARCH; reader = reader + 1) begin
      first = SEARCH_STAGES[reader*STAGE_WIDTH+:STAGE_WIDTH];
      bank  = search_bank[reader*BANK_WIDTH+:BANK_WIDTH];
      for (stage = LAST_STAGE; stage >= 1; stage = stage - 1) begin
        if (stage[STAGE_WIDTH-1:0] > first && stage[STAGE_WIDTH-1:0] <= first + WRITE_STAGE[STAGE_WIDTH-1:0] &&
            slot_valid_reg[bank][stage] &&
            slot_addr_reg[bank][stage] == search_addr[reader*ADDR_WIDTH+:ADDR_WIDTH]) begin
          search_data[reader*WIDTH+:WIDTH] = slot_data_reg[bank][stage];
        end
      end
    end
  end

  // array write port
  genvar write_bank;
  generate
    for (write_bank = 0; write_bank < NUM_BANKS; write_bank = write_bank + 1) begin : g_write
      assign write_valid[write_bank] = slot_valid_reg[write_bank][WRITE_STAGE];
      assign write_addr[write_bank*ADDR_WIDTH+:ADDR_WIDTH] = slot_addr_reg[write_bank][WRITE_STAGE];
      assign write_data[write_bank*WIDTH+:WIDTH] = slot_data_reg[write_bank][WRITE_STAGE];
    end
  endgenerate

endmodule
