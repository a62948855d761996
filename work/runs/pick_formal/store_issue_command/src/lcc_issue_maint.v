module lcc_issue_maint #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    cmd_pending,
    cmd_conn,
    cmd_probe_hold,
    tmo_pending,
    tmo_conn,
    tmo_probe_hold,
    tmo_credit_ok,
    s_scrub_valid,
    s_scrub_urgent,
    s_scrub_addr,
    scrub_probe_hold,
    cmd_enq_before,
    intake_earlier,
    arrival_credit_ok,
    cmd_head_behind_tmo,
    op_valid,
    op_addr,
    cmd_issue,
    tmo_issue,
    scrub_issue,
    scrub_issue_bank,
    m_valid,
    m_kind,
    m_bank,
    m_addr,
    m_takes_fb,
    cmd_cand_valid,
    cmd_cand_conn,
    cmd_holds_fb,
    tmo_cand_valid,
    tmo_cand_conn,
    tmo_holds_fb
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"
  `include "lcc_issue_defs.vh"

  input wire clk;
  input wire rst;
  input wire cmd_pending;
  input wire [CONN_BITS-1:0] cmd_conn;
  input wire cmd_probe_hold;
  input wire tmo_pending;
  input wire [CONN_BITS-1:0] tmo_conn;
  input wire tmo_probe_hold;
  // output and insert credits, and no close flush near
  input wire tmo_credit_ok;
  input wire [NUM_BANKS-1:0] s_scrub_valid;
  input wire [NUM_BANKS-1:0] s_scrub_urgent;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] s_scrub_addr;
  input wire [NUM_BANKS-1:0] scrub_probe_hold;
  input wire cmd_enq_before;
  // a request of the command's connection taken before it is still in the
  // intake
  input wire intake_earlier;
  input wire arrival_credit_ok;
  input wire cmd_head_behind_tmo;
  // the ops issuing in this cycle
  input wire [NUM_BANKS-1:0] op_valid;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] op_addr;
  input wire cmd_issue;
  input wire tmo_issue;
  input wire scrub_issue;
  input wire [BANK_WIDTH-1:0] scrub_issue_bank;
  // the maintenance op chosen for the next cycle's pick
  output reg m_valid;
  output reg [1:0] m_kind;
  output reg [BANK_WIDTH-1:0] m_bank;
  output reg [ADDR_WIDTH-1:0] m_addr;
  // the op takes its bank from feedback too: a command, a timeout
  // operation, or a SCRUB that is urgent
  output reg m_takes_fb;
  output wire cmd_cand_valid;
  output wire [CONN_BITS-1:0] cmd_cand_conn;
  output wire cmd_holds_fb;
  output wire tmo_cand_valid;
  output wire [CONN_BITS-1:0] tmo_cand_conn;
  output wire tmo_holds_fb;

  localparam CMD_FB_HOLD_WAIT = 64;

  // candidates, registered from the offers of the cycle before; an op
  // issuing in that cycle was still offered in it
  reg cmd_valid_reg;
  reg [CONN_BITS-1:0] cmd_conn_reg;
  reg cmd_hold_reg;
  reg tmo_valid_reg;
  reg [CONN_BITS-1:0] tmo_conn_reg;
  reg tmo_hold_reg;
  reg [NUM_BANKS-1:0] scrub_valid_reg;
  reg [NUM_BANKS-1:0] scrub_urgent_reg;
  reg [ADDR_WIDTH-1:0] scrub_addr_reg[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] scrub_hold_reg;
  reg [6:0] cmd_wait_reg;
  reg [6:0] tmo_wait_reg;

  wire [BANK_WIDTH-1:0] cmd_bank = cmd_conn_reg[BANK_WIDTH-1:0];
  wire [ADDR_WIDTH-1:0] cmd_addr = cmd_conn_reg[CONN_BITS-1:BANK_WIDTH];
  wire [BANK_WIDTH-1:0] tmo_bank = tmo_conn_reg[BANK_WIDTH-1:0];
  wire [ADDR_WIDTH-1:0] tmo_addr = tmo_conn_reg[CONN_BITS-1:BANK_WIDTH];

  assign cmd_cand_valid = cmd_valid_reg;
  assign cmd_cand_conn = cmd_conn_reg;
  assign tmo_cand_valid = tmo_valid_reg;
  assign tmo_cand_conn = tmo_conn_reg;

  // an op issuing in this cycle in the candidate's bank of its connection
  function automatic behind_issue;
    input [BANK_WIDTH-1:0] bank;
    input [ADDR_WIDTH-1:0] addr;
    begin
      behind_issue = op_valid[bank] && op_addr[bank*ADDR_WIDTH+:ADDR_WIDTH] == addr;
    end
  endfunction

  // Cycles in which an earlier ENQ of the command's connection is held back
  // by the output or behind a timeout operation neither count towards the
  // command's wait nor hold its feedback. Nor do the cycles in which the
  // intake still holds a request of its connection taken before it, which a
  // stalled output or an empty request pool can keep there.
  wire cmd_arrival_held = (cmd_enq_before && (!arrival_credit_ok || cmd_head_behind_tmo)) ||
      intake_earlier;
  assign cmd_holds_fb = cmd_valid_reg && !cmd_issue && cmd_wait_reg == CMD_FB_HOLD_WAIT[6:0] &&
      !cmd_arrival_held;
  assign tmo_holds_fb = tmo_valid_reg && !tmo_issue && tmo_wait_reg == CMD_FB_HOLD_WAIT[6:0];

  // ops that could issue two cycles on
  wire cmd_ok = cmd_valid_reg && !cmd_issue && !cmd_hold_reg && !cmd_enq_before &&
      !intake_earlier && !behind_issue(cmd_bank, cmd_addr);
  // A timeout operation never issues two cycles after a command, whose
  // close flush could then start while it is in flight.
  wire tmo_ok = tmo_valid_reg && !tmo_issue && !cmd_issue && !tmo_hold_reg && tmo_credit_ok &&
      !behind_issue(tmo_bank, tmo_addr);
  reg [NUM_BANKS-1:0] scrub_ok;
  reg scrub_found;
  reg scrub_found_urgent;
  reg [BANK_WIDTH-1:0] scrub_bank;

  // one maintenance op a cycle: a command, then a timeout operation, then
  // a SCRUB, urgent ones first and then the lowest bank
  always @* begin : l_choice
    integer b;
    scrub_found = 1'b0;
    scrub_found_urgent = 1'b0;
    scrub_bank = {BANK_WIDTH{1'b0}};
    for (b = NUM_BANKS - 1; b >= 0; b = b - 1) begin
      scrub_ok[b] = scrub_valid_reg[b] && !scrub_hold_reg[b] &&
          !(scrub_issue && scrub_issue_bank == b[BANK_WIDTH-1:0]) &&
          !behind_issue(b[BANK_WIDTH-1:0], scrub_addr_reg[b]);
      if (scrub_ok[b] && (scrub_urgent_reg[b] || !scrub_found_urgent)) begin
        scrub_found = 1'b1;
        scrub_found_urgent = scrub_urgent_reg[b];
        scrub_bank = b[BANK_WIDTH-1:0];
      end
    end
  end

  always @(posedge clk) begin : l_maint
    integer b;
    // candidates
    cmd_valid_reg <= cmd_pending && !cmd_issue;
    cmd_conn_reg <= cmd_conn;
    cmd_hold_reg <= cmd_probe_hold;
    tmo_valid_reg <= tmo_pending && !tmo_issue;
    tmo_conn_reg <= tmo_conn;
    tmo_hold_reg <= tmo_probe_hold;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      scrub_valid_reg[b] <= s_scrub_valid[b] &&
          !(scrub_issue && scrub_issue_bank == b[BANK_WIDTH-1:0]);
      scrub_addr_reg[b] <= s_scrub_addr[b*ADDR_WIDTH+:ADDR_WIDTH];
    end
    scrub_urgent_reg <= s_scrub_urgent;
    scrub_hold_reg <= scrub_probe_hold;
    // choice
    m_valid <= cmd_ok || tmo_ok || scrub_found;
    if (cmd_ok) begin
      m_kind <= MAINT_CMD;
      m_bank <= cmd_bank;
      m_addr <= cmd_addr;
      m_takes_fb <= 1'b1;
    end else if (tmo_ok) begin
      m_kind <= MAINT_TMO;
      m_bank <= tmo_bank;
      m_addr <= tmo_addr;
      m_takes_fb <= 1'b1;
    end else begin
      m_kind <= MAINT_SCRUB;
      m_bank <= scrub_bank;
      m_addr <= scrub_addr_reg[scrub_bank];
      m_takes_fb <= scrub_found_urgent;
    end
    // waits
    if (!cmd_valid_reg || cmd_issue) cmd_wait_reg <= 7'd0;
    else if (cmd_wait_reg != CMD_FB_HOLD_WAIT[6:0] && !cmd_arrival_held)
      cmd_wait_reg <= cmd_wait_reg + 1'b1;
    // Only waits behind ops of its connection count towards holding its
    // feedback. A timeout operation short of credits holds nothing.
    if (!tmo_valid_reg || tmo_issue) tmo_wait_reg <= 7'd0;
    else if (tmo_wait_reg != CMD_FB_HOLD_WAIT[6:0] && tmo_credit_ok)
      tmo_wait_reg <= tmo_wait_reg + 1'b1;
    if (rst) begin
      cmd_valid_reg <= 1'b0;
      tmo_valid_reg <= 1'b0;
      scrub_valid_reg <= {NUM_BANKS{1'b0}};
      m_valid <= 1'b0;
      cmd_wait_reg <= 7'd0;
      tmo_wait_reg <= 7'd0;
    end
  end

endmodule
