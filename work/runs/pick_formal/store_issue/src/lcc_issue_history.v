module lcc_issue_history #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    op_valid,
    op_type,
    op_addr,
    op_timeout,
    enq_probe_addr,
    enq_probe_hold,
    rel_probe_addr,
    rel_probe_hold,
    cmd_probe,
    cmd_probe_hold,
    tmo_probe,
    tmo_probe_hold,
    scrub_probe_addr,
    scrub_probe_hold
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"
  `include "lcc_issue_defs.vh"

  input wire clk;
  input wire rst;
  // the op that issues in this cycle in each bank, as it enters the history
  input wire [NUM_BANKS-1:0] op_valid;
  input wire [2*NUM_BANKS-1:0] op_type;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] op_addr;
  input wire [NUM_BANKS-1:0] op_timeout;
  // the two front entries of each bank's ENQ and REL queue in the next
  // cycle, entry k of bank b at index 2 * b + k
  input wire [2*NUM_BANKS*ADDR_WIDTH-1:0] enq_probe_addr;
  output reg [2*NUM_BANKS-1:0] enq_probe_hold;
  input wire [2*NUM_BANKS*ADDR_WIDTH-1:0] rel_probe_addr;
  output reg [2*NUM_BANKS-1:0] rel_probe_hold;
  // the maintenance candidates offered in this cycle
  input wire [CONN_BITS-1:0] cmd_probe;
  output wire cmd_probe_hold;
  input wire [CONN_BITS-1:0] tmo_probe;
  output wire tmo_probe_hold;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] scrub_probe_addr;
  output reg [NUM_BANKS-1:0] scrub_probe_hold;

  // ops issued 1 to HISTORY_DEPTH cycles ago in each bank
  reg                  history_valid_reg  [0:NUM_BANKS-1][1:HISTORY_DEPTH];
  reg [           1:0] history_type_reg   [0:NUM_BANKS-1][1:HISTORY_DEPTH];
  reg [ADDR_WIDTH-1:0] history_addr_reg   [0:NUM_BANKS-1][1:HISTORY_DEPTH];
  reg                  history_timeout_reg[0:NUM_BANKS-1][1:HISTORY_DEPTH];

  // Whether an op of the given type and entry must wait behind an older op
  // of its connection when it issues first_age cycles after the op issuing
  // now. History entry k is then first_age + k cycles older.
  function automatic hold_at;
    input [1:0] probe_type;
    input [BANK_WIDTH-1:0] bank;
    input [ADDR_WIDTH-1:0] addr;
    input [4:0] first_age;
    integer k;
    reg [4:0] age;
    begin
      hold_at = op_valid[bank] && op_addr[bank*ADDR_WIDTH+:ADDR_WIDTH] == addr &&
          hold_limit(probe_type, op_type[2*bank+:2], op_timeout[bank]) >= first_age;
      for (k = 1; k <= HISTORY_DEPTH; k = k + 1) begin
        age = first_age + k[4:0];
        if (history_valid_reg[bank][k] && history_addr_reg[bank][k] == addr &&
            hold_limit(probe_type, history_type_reg[bank][k], history_timeout_reg[bank][k]) >=
            age) begin
          hold_at = 1'b1;
        end
      end
    end
  endfunction

  always @* begin : l_probe
    integer b;
    integer k;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        enq_probe_hold[2*b+k] = hold_at(
            TYPE_ENQ,
            b[BANK_WIDTH-1:0],
            enq_probe_addr[(2*b+k)*ADDR_WIDTH+:ADDR_WIDTH],
            GRANT_PROBE_AGE[4:0]
        );
        rel_probe_hold[2*b+k] = hold_at(
            TYPE_REL,
            b[BANK_WIDTH-1:0],
            rel_probe_addr[(2*b+k)*ADDR_WIDTH+:ADDR_WIDTH],
            GRANT_PROBE_AGE[4:0]
        );
      end
      scrub_probe_hold[b] = hold_at(
          TYPE_CMD, b[BANK_WIDTH-1:0], scrub_probe_addr[b*ADDR_WIDTH+:ADDR_WIDTH], MAINT_PROBE_AGE[4:0]
      );
    end
  end

  assign cmd_probe_hold = hold_at(
      TYPE_CMD, cmd_probe[BANK_WIDTH-1:0], cmd_probe[CONN_BITS-1:BANK_WIDTH], MAINT_PROBE_AGE[4:0]
  );
  assign tmo_probe_hold = hold_at(
      TYPE_CMD, tmo_probe[BANK_WIDTH-1:0], tmo_probe[CONN_BITS-1:BANK_WIDTH], MAINT_PROBE_AGE[4:0]
  );

  always @(posedge clk) begin : l_history
    integer b;
    integer s;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      for (s = HISTORY_DEPTH; s >= 2; s = s - 1) begin
        history_valid_reg[b][s] <= history_valid_reg[b][s-1];
        history_type_reg[b][s] <= history_type_reg[b][s-1];
        history_addr_reg[b][s] <= history_addr_reg[b][s-1];
        history_timeout_reg[b][s] <= history_timeout_reg[b][s-1];
      end
      history_valid_reg[b][1] <= op_valid[b];
      history_type_reg[b][1] <= op_type[2*b+:2];
      history_addr_reg[b][1] <= op_addr[b*ADDR_WIDTH+:ADDR_WIDTH];
      history_timeout_reg[b][1] <= op_timeout[b];
      if (rst) begin
        for (s = 1; s <= HISTORY_DEPTH; s = s + 1) begin
          history_valid_reg[b][s] <= 1'b0;
        end
      end
    end
  end

endmodule
