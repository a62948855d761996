module lcc_scrub_walk #(
    parameter NUM_CONN   = 8192,
    parameter NUM_BANKS  = 4,
    parameter ADDR_WIDTH = $clog2(NUM_CONN / NUM_BANKS)
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            enable,
    output wire [           NUM_BANKS-1:0] m_scrub_valid,
    input  wire [           NUM_BANKS-1:0] m_scrub_ready,
    output wire [           NUM_BANKS-1:0] m_scrub_urgent,
    output wire [NUM_BANKS*ADDR_WIDTH-1:0] m_scrub_addr,
    output wire                            count_skipped
);

  localparam BANK_WIDTH = $clog2(NUM_BANKS);
  localparam CONN_BITS = ADDR_WIDTH + BANK_WIDTH;
  localparam PHASE_WIDTH = 4;
  localparam AGE_WIDTH = 6;
  localparam [PHASE_WIDTH-1:0] PHASE_LAST = {PHASE_WIDTH{1'b1}};
  // The store takes a SCRUB three cycles after it last saw it offered, so
  // the offer ends three cycles before the bank's next SCRUB starts.
  localparam [AGE_WIDTH-1:0] OFFER_LAST = ~{{(AGE_WIDTH - 2) {1'b0}}, 2'b11};

  reg [PHASE_WIDTH-1:0] phase_reg;
  reg [CONN_BITS-1:0] conn_reg;
  reg [NUM_BANKS-1:0] offered_reg;
  reg [NUM_BANKS-1:0] taken_reg;
  reg [NUM_BANKS-1:0] started_reg;
  reg [NUM_BANKS-1:0] restarted_reg;
  reg [ADDR_WIDTH-1:0] addr_reg[0:NUM_BANKS-1];
  reg [AGE_WIDTH-1:0] age_reg[0:NUM_BANKS-1];

  wire start = enable && phase_reg == {PHASE_WIDTH{1'b0}};
  wire [BANK_WIDTH-1:0] start_bank = conn_reg[BANK_WIDTH-1:0];
  wire [ADDR_WIDTH-1:0] start_addr = conn_reg[CONN_BITS-1:BANK_WIDTH];
  wire [NUM_BANKS-1:0] start_mask = {{(NUM_BANKS - 1) {1'b0}}, start} << start_bank;

  // The ready input is registered, and a SCRUB taken in the last cycle is
  // masked from the pending ones until its bit clears. A take in the cycle
  // that started the bank's next SCRUB was of the one before.
  wire [NUM_BANKS-1:0] cleared = taken_reg & ~started_reg;
  wire [NUM_BANKS-1:0] pending = offered_reg & ~cleared;

  // A SCRUB still pending when its bank's next one starts has had its 64
  // cycles and is dropped. It is counted from the start and the registered
  // ready of that cycle.
  wire [NUM_BANKS-1:0] dropped = restarted_reg & ~taken_reg;

  // walk position
  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= {PHASE_WIDTH{1'b0}};
      conn_reg  <= {CONN_BITS{1'b0}};
    end else if (enable) begin
      phase_reg <= phase_reg + 1'b1;
      if (phase_reg == PHASE_LAST) conn_reg <= conn_reg + 1'b1;
    end
  end

  // pending SCRUB of each bank
  always @(posedge clk) begin : l_pending
    integer b;
    if (rst) begin
      offered_reg   <= {NUM_BANKS{1'b0}};
      taken_reg     <= {NUM_BANKS{1'b0}};
      started_reg   <= {NUM_BANKS{1'b0}};
      restarted_reg <= {NUM_BANKS{1'b0}};
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        age_reg[b] <= {AGE_WIDTH{1'b0}};
      end
    end else begin
      taken_reg     <= m_scrub_ready;
      started_reg   <= start_mask;
      restarted_reg <= start_mask & pending;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (start_mask[b]) begin
          offered_reg[b] <= 1'b1;
        end else if (cleared[b]) begin
          offered_reg[b] <= 1'b0;
        end
        // The age is read only while the SCRUB is pending, so it counts on
        // in the cycle its SCRUB is taken and does not wait for the late
        // ready input.
        if (start_mask[b]) begin
          age_reg[b] <= {AGE_WIDTH{1'b0}};
        end else if (offered_reg[b]) begin
          age_reg[b] <= age_reg[b] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : l_addr
    integer b;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (start_mask[b]) addr_reg[b] <= start_addr;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank
      assign m_scrub_addr[g*ADDR_WIDTH+:ADDR_WIDTH] = addr_reg[g];
      assign m_scrub_valid[g] = pending[g] && age_reg[g] <= OFFER_LAST;
      assign m_scrub_urgent[g] = m_scrub_valid[g] && age_reg[g][AGE_WIDTH-1];
    end
  endgenerate

  assign count_skipped = |dropped;

endmodule
