module lcc_store_forward #(
    parameter NUM_BANKS      = 4,
    parameter ADDR_WIDTH     = 4,
    parameter WIDTH          = 8,
    parameter WRITE_STAGE    = 10,
    parameter LAST_STAGE     = 19,
    parameter NUM_PUSH       = 4,
    parameter NUM_SEARCH     = 3,
    parameter PUSH_STAGES    = 32'h02020202,
    parameter SEARCH_STAGES  = 24'h020202,
    // A group with VIEW_WIDTH above 0 also gives each reader the field at
    // VIEW_LSB bounded by the reader's own low and high bound, which the
    // reader passes above its stored value. With VIEW_KEEP_ZERO a zero field
    // stays zero.
    parameter VIEW_LSB       = 0,
    parameter VIEW_WIDTH     = 0,
    parameter VIEW_KEEP_ZERO = 0
) (
    input  wire                                       clk,
    input  wire                                       rst,
    input  wire [                       NUM_PUSH-1:0] push_valid,
    input  wire [     NUM_PUSH*$clog2(NUM_BANKS)-1:0] push_bank,
    input  wire [            NUM_PUSH*ADDR_WIDTH-1:0] push_addr,
    input  wire [                 NUM_PUSH*WIDTH-1:0] push_data,
    input  wire [   NUM_SEARCH*$clog2(NUM_BANKS)-1:0] search_bank,
    input  wire [          NUM_SEARCH*ADDR_WIDTH-1:0] search_addr,
    input  wire [NUM_SEARCH*(WIDTH+2*VIEW_WIDTH)-1:0] search_stored,
    output wire [  NUM_SEARCH*(WIDTH+VIEW_WIDTH)-1:0] search_data,
    output wire [                      NUM_BANKS-1:0] write_valid,
    output wire [           NUM_BANKS*ADDR_WIDTH-1:0] write_addr,
    output wire [                NUM_BANKS*WIDTH-1:0] write_data
);

  localparam BANK_WIDTH = $clog2(NUM_BANKS);
  localparam STAGE_WIDTH = 8;
  localparam STORED_WIDTH = WIDTH + 2 * VIEW_WIDTH;
  localparam DATA_WIDTH = WIDTH + VIEW_WIDTH;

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
  // Each bank's slots are searched on their own and the reader's bank picks
  // among the results only at the end, so that the bank, which comes from a
  // register with a wide load, does not start the address compares. The
  // stored value joins at the last select, because a stage-2 reader's stored
  // value comes straight from the macros late in the cycle.
  reg hit[0:NUM_SEARCH-1][0:NUM_BANKS-1][1:LAST_STAGE];
  reg bank_found[0:NUM_SEARCH-1][0:NUM_BANKS-1];
  reg [WIDTH-1:0] bank_value[0:NUM_SEARCH-1][0:NUM_BANKS-1];
  reg found[0:NUM_SEARCH-1];
  reg [WIDTH-1:0] value[0:NUM_SEARCH-1];

  always @* begin : l_search
    integer index;
    integer stage;
    integer slot_bank;
    reg [STAGE_WIDTH-1:0] first;
    reg [BANK_WIDTH-1:0] bank;
    for (index = 0; index < NUM_SEARCH; index = index + 1) begin
      first = SEARCH_STAGES[index*STAGE_WIDTH+:STAGE_WIDTH];
      bank = search_bank[index*BANK_WIDTH+:BANK_WIDTH];
      for (slot_bank = 0; slot_bank < NUM_BANKS; slot_bank = slot_bank + 1) begin
        bank_found[index][slot_bank] = 1'b0;
        bank_value[index][slot_bank] = {WIDTH{1'b0}};
        for (stage = 1; stage <= LAST_STAGE; stage = stage + 1) begin
          hit[index][slot_bank][stage] = stage[STAGE_WIDTH-1:0] > first &&
              stage[STAGE_WIDTH-1:0] <= first + WRITE_STAGE[STAGE_WIDTH-1:0] &&
              slot_valid_reg[slot_bank][stage] &&
              slot_addr_reg[slot_bank][stage] == search_addr[index*ADDR_WIDTH+:ADDR_WIDTH];
          if (hit[index][slot_bank][stage] && !bank_found[index][slot_bank]) begin
            bank_value[index][slot_bank] = slot_data_reg[slot_bank][stage];
          end
          bank_found[index][slot_bank] = bank_found[index][slot_bank] ||
              hit[index][slot_bank][stage];
        end
      end
      found[index] = bank_found[index][bank];
      value[index] = found[index] ? bank_value[index][bank] :
          search_stored[index*STORED_WIDTH+:WIDTH];
    end
  end

  genvar reader;
  generate
    if (VIEW_WIDTH > 0) begin : g_view
      function automatic [VIEW_WIDTH-1:0] bounded;
        input [VIEW_WIDTH-1:0] field;
        input [VIEW_WIDTH-1:0] low;
        input [VIEW_WIDTH-1:0] high;
        begin
          bounded = field;
          if (VIEW_KEEP_ZERO == 0 || field != {VIEW_WIDTH{1'b0}}) begin
            if (bounded < low) bounded = low;
            if (bounded > high) bounded = high;
          end
        end
      endfunction

      // Every candidate is bounded before the pick, so that the bound adds
      // no step after the forwarding multiplexer.
      reg [VIEW_WIDTH-1:0] bank_view[0:NUM_SEARCH-1][0:NUM_BANKS-1];
      reg [VIEW_WIDTH-1:0] view[0:NUM_SEARCH-1];

      always @* begin : l_view
        integer index;
        integer stage;
        integer slot_bank;
        reg [BANK_WIDTH-1:0] bank;
        reg [VIEW_WIDTH-1:0] low;
        reg [VIEW_WIDTH-1:0] high;
        for (index = 0; index < NUM_SEARCH; index = index + 1) begin
          bank = search_bank[index*BANK_WIDTH+:BANK_WIDTH];
          low = search_stored[index*STORED_WIDTH+WIDTH+:VIEW_WIDTH];
          high = search_stored[index*STORED_WIDTH+WIDTH+VIEW_WIDTH+:VIEW_WIDTH];
          for (slot_bank = 0; slot_bank < NUM_BANKS; slot_bank = slot_bank + 1) begin
            bank_view[index][slot_bank] = {VIEW_WIDTH{1'b0}};
            for (stage = LAST_STAGE; stage >= 1; stage = stage - 1) begin
              if (hit[index][slot_bank][stage]) begin
                bank_view[index][slot_bank] =
                    bounded(slot_data_reg[slot_bank][stage][VIEW_LSB+:VIEW_WIDTH], low, high);
              end
            end
          end
          view[index] = found[index] ? bank_view[index][bank] :
              bounded(search_stored[index*STORED_WIDTH+VIEW_LSB+:VIEW_WIDTH], low, high);
        end
      end

      for (reader = 0; reader < NUM_SEARCH; reader = reader + 1) begin : g_reader
        assign search_data[reader*DATA_WIDTH+:DATA_WIDTH] = {view[reader], value[reader]};
      end
    end else begin : g_plain
      for (reader = 0; reader < NUM_SEARCH; reader = reader + 1) begin : g_reader
        assign search_data[reader*DATA_WIDTH+:DATA_WIDTH] = value[reader];
      end
    end
  endgenerate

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
