module lcc_out #(
    parameter DEPTH = 16
) (
    input  wire         clk,
    input  wire         rst,
    // source 0, intake rejects
    input  wire         s0_valid,
    output wire         s0_ready,
    input  wire [ 63:0] s0_data,
    // sources 1 to 3, operations of the store
    input  wire [  2:0] reserve,
    input  wire [  2:0] cancel,
    input  wire [  2:0] push,
    input  wire [191:0] push_data,
    output wire [  3:0] credit_ok,
    // room for two more reserves of sources 1 and 2
    output wire [  1:0] credit_two,
    // merged records
    output wire         m_valid,
    input  wire         m_ready,
    output wire [ 63:0] m_data
);

  `include "lcc_defs.vh"

  localparam NUM_SOURCES = 4;
  localparam SOURCE_WIDTH = 2;
  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam USED_WIDTH = $clog2(DEPTH + 1);
  localparam [USED_WIDTH-1:0] USED_ONE = 1;
  localparam [USED_WIDTH-1:0] USED_FULL = DEPTH;
  localparam [ADDR_WIDTH-1:0] ADDR_ONE = 1;
  localparam [SOURCE_WIDTH-1:0] LAST_SOURCE = {SOURCE_WIDTH{1'b1}};

  reg [TXGNT_WIDTH-1:0] entry_reg[0:NUM_SOURCES*DEPTH-1];
  reg [ADDR_WIDTH-1:0] write_ptr_reg[0:NUM_SOURCES-1];
  reg [ADDR_WIDTH-1:0] read_ptr_reg[0:NUM_SOURCES-1];
  reg [USED_WIDTH-1:0] held_reg[0:NUM_SOURCES-1];
  reg [USED_WIDTH-1:0] kept_reg[0:NUM_SOURCES-1];
  reg [USED_WIDTH-1:0] used_kept[0:NUM_SOURCES-1];
  reg [NUM_SOURCES-1:0] reserved_reg;
  reg [NUM_SOURCES-1:0] room_one_reg;
  reg [NUM_SOURCES-1:0] room_two_reg;
  reg [2:1] room_three_reg;
  wire [NUM_SOURCES-1:0] credit_ok_now;
  reg [SOURCE_WIDTH-1:0] last_reg;
  reg m_valid_reg;
  reg [TXGNT_WIDTH-1:0] m_data_reg;

  reg [NUM_SOURCES-1:0] nonempty;
  reg [SOURCE_WIDTH-1:0] selected;
  reg found;
  reg [SOURCE_WIDTH-1:0] candidate;
  reg [NUM_SOURCES-1:0] pop;

  // Source 0 is a plain valid/ready input: its credit is its ready, and a
  // transfer reserves and pushes in the same cycle.
  wire s0_push = s0_valid && credit_ok_now[0];
  wire [NUM_SOURCES-1:0] source_reserve = {reserve, s0_push};
  wire [NUM_SOURCES-1:0] source_cancel = {cancel, 1'b0};
  wire [NUM_SOURCES-1:0] source_push = {push, s0_push};
  wire [NUM_SOURCES*TXGNT_WIDTH-1:0] source_data = {push_data, s0_data};
  wire load = !m_valid_reg || m_ready;

  assign s0_ready  = credit_ok_now[0];
  assign credit_ok = credit_ok_now;
  assign m_valid   = m_valid_reg;
  assign m_data    = m_data_reg;

  // round robin over nonempty sources
  always @* begin : arbitrate
    integer source;
    integer step;
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      nonempty[source] = held_reg[source] != {USED_WIDTH{1'b0}};
    end
    selected = last_reg;
    found    = 1'b0;
    for (step = 1; step <= NUM_SOURCES; step = step + 1) begin
      candidate = last_reg + step[SOURCE_WIDTH-1:0];
      if (!found && nonempty[candidate]) begin
        selected = candidate;
        found    = 1'b1;
      end
    end
    pop = {NUM_SOURCES{1'b0}};
    pop[selected] = load && found;
  end

  // credits, occupancy included
  // A store reserve comes late in the cycle from the store's issue logic, so
  // it is counted a cycle later. The kept count leaves out the last cycle's
  // reserve, room for one and for two places is compared ahead, and the
  // registered reserve picks the credit.
  always @* begin : count
    integer source;
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      used_kept[source] = kept_reg[source] + {{(USED_WIDTH - 1) {1'b0}}, reserved_reg[source]}
          - {{(USED_WIDTH - 1) {1'b0}}, source_cancel[source]}
          - {{(USED_WIDTH - 1) {1'b0}}, pop[source]};
    end
  end

  assign credit_ok_now = (reserved_reg & room_two_reg) | (~reserved_reg & room_one_reg);
  // The store picks its ops a cycle before they reserve, so an op picked
  // beside one that reserves now needs room for two.
  assign credit_two = (reserved_reg[2:1] & room_three_reg) | (~reserved_reg[2:1] & room_two_reg[2:1]);

  // control state
  always @(posedge clk) begin : control
    integer source;
    if (rst) begin
      for (source = 0; source < NUM_SOURCES; source = source + 1) begin
        write_ptr_reg[source] <= {ADDR_WIDTH{1'b0}};
        read_ptr_reg[source]  <= {ADDR_WIDTH{1'b0}};
        held_reg[source]      <= {USED_WIDTH{1'b0}};
        kept_reg[source]      <= {USED_WIDTH{1'b0}};
      end
      reserved_reg <= {NUM_SOURCES{1'b0}};
      room_one_reg <= {NUM_SOURCES{1'b0}};
      room_two_reg <= {NUM_SOURCES{1'b0}};
      room_three_reg <= 2'b00;
      last_reg     <= LAST_SOURCE;
      m_valid_reg  <= 1'b0;
    end else begin
      for (source = 0; source < NUM_SOURCES; source = source + 1) begin
        if (source_push[source]) begin
          write_ptr_reg[source] <= write_ptr_reg[source] + ADDR_ONE;
        end
        if (pop[source]) begin
          read_ptr_reg[source] <= read_ptr_reg[source] + ADDR_ONE;
        end
        if (source_push[source] && !pop[source]) begin
          held_reg[source] <= held_reg[source] + USED_ONE;
        end else if (pop[source] && !source_push[source]) begin
          held_reg[source] <= held_reg[source] - USED_ONE;
        end
        kept_reg[source]     <= used_kept[source];
        room_one_reg[source] <= used_kept[source] < USED_FULL;
        room_two_reg[source] <= used_kept[source] < USED_FULL - USED_ONE;
      end
      room_three_reg[1] <= used_kept[1] < USED_FULL - USED_ONE - USED_ONE;
      room_three_reg[2] <= used_kept[2] < USED_FULL - USED_ONE - USED_ONE;
      reserved_reg <= source_reserve;
      if (load) begin
        m_valid_reg <= found;
      end
      if (load && found) begin
        last_reg <= selected;
      end
    end
  end

  // record storage
  always @(posedge clk) begin : store
    integer source;
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      if (source_push[source]) begin
        entry_reg[{
          source[SOURCE_WIDTH-1:0], write_ptr_reg[source]
        }] <= source_data[source*TXGNT_WIDTH+:TXGNT_WIDTH];
      end
    end
    if (load && found) begin
      m_data_reg <= entry_reg[{selected, read_ptr_reg[selected]}];
    end
  end

endmodule
