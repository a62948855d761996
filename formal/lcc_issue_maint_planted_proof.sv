module lcc_issue_maint_planted_proof #(
    parameter PLANTED_TMO = 1
) (
    input wire        clk,
    input wire        rst,
    input wire        cmd_pending,
    input wire [ 5:0] cmd_conn,
    input wire        cmd_probe_hold,
    input wire        tmo_pending,
    input wire [ 5:0] tmo_conn,
    input wire        tmo_probe_hold,
    input wire        tmo_credit_ok,
    input wire [ 3:0] s_scrub_valid,
    input wire [ 3:0] s_scrub_urgent,
    input wire [15:0] s_scrub_addr,
    input wire [ 3:0] scrub_probe_hold,
    input wire        cmd_enq_before,
    input wire        intake_earlier,
    input wire        arrival_credit_ok,
    input wire        cmd_head_behind_tmo,
    input wire [ 3:0] op_valid,
    input wire [15:0] op_addr,
    input wire        cmd_issue,
    input wire        tmo_issue,
    input wire        scrub_issue,
    input wire [ 1:0] scrub_issue_bank
);

  localparam NUM_CONN = 64;
  localparam NUM_BANKS = 4;
  localparam OUT_WIDTH = 1 + 2 + 2 + 4 + 1 + 1 + 6 + 1 + 1 + 6 + 1;
  localparam STATE_WIDTH = 1 + 6 + 1 + 1 + 6 + 1 + 3 * NUM_BANKS + 4 * NUM_BANKS;

  // The two copies differ only in the module, so each one is a branch of
  // one loop body and takes its inputs by name.
  wire [OUT_WIDTH-1:0] copy_out[0:1];

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    wire m_valid;
    wire [1:0] m_kind;
    wire [1:0] m_bank;
    wire [3:0] m_addr;
    wire m_takes_fb;
    wire cmd_cand_valid;
    wire [5:0] cmd_cand_conn;
    wire cmd_holds_fb;
    wire tmo_cand_valid;
    wire [5:0] tmo_cand_conn;
    wire tmo_holds_fb;

    if (copy == 0) begin : g_module
      lcc_issue_maint #(
          .NUM_CONN (NUM_CONN),
          .NUM_PATHS(4),
          .NUM_REQ  (64)
      ) u_maint (
          .*
      );
    end else begin : g_module
      lcc_issue_maint_planted #(
          .NUM_CONN (NUM_CONN),
          .NUM_PATHS(4),
          .NUM_REQ  (64)
      ) u_maint (
          .*
      );
    end

    // registers of the copy that the miter compares
    wire [6:0] cmd_wait = g_module.u_maint.cmd_wait_reg;
    wire [6:0] tmo_wait = g_module.u_maint.tmo_wait_reg;
    wire [STATE_WIDTH-1:0] state = {
      g_module.u_maint.cmd_valid_reg,
      g_module.u_maint.cmd_conn_reg,
      g_module.u_maint.cmd_hold_reg,
      g_module.u_maint.tmo_valid_reg,
      g_module.u_maint.tmo_conn_reg,
      g_module.u_maint.tmo_hold_reg,
      g_module.u_maint.scrub_valid_reg,
      g_module.u_maint.scrub_urgent_reg,
      g_module.u_maint.scrub_hold_reg,
      g_module.u_maint.scrub_addr_reg[0],
      g_module.u_maint.scrub_addr_reg[1],
      g_module.u_maint.scrub_addr_reg[2],
      g_module.u_maint.scrub_addr_reg[3]
    };

    assign copy_out[copy] = {
      tmo_holds_fb,
      tmo_cand_conn,
      tmo_cand_valid,
      cmd_holds_fb,
      cmd_cand_conn,
      cmd_cand_valid,
      m_takes_fb,
      m_addr,
      m_bank,
      m_kind,
      m_valid
    };
  end

  // cycles since the first reset, saturating
  reg [1:0] after_reset_reg = 2'd0;
  reg       first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (rst) after_reset_reg <= 2'd1;
    else if (after_reset_reg != 2'd0 && after_reset_reg != 2'd3)
      after_reset_reg <= after_reset_reg + 2'd1;
  end

  always @* begin
    if (first_reg) assume (rst);
  end

  // The planted wait counts down from 0 in seven bits, so it reads
  // 128 - w where the original reads w, and both stop at 64.
  function automatic [6:0] down_of;
    input [6:0] wait_count;
    begin
      down_of = wait_count == 7'd0 ? 7'd0 : 7'd0 - wait_count;
    end
  endfunction

  always @* begin
    if (after_reset_reg != 2'd0) begin
      assert (g_copy[0].cmd_wait <= 7'd64);
      assert (g_copy[0].tmo_wait <= 7'd64);
      if (PLANTED_TMO) begin
        assert (g_copy[1].tmo_wait == down_of(g_copy[0].tmo_wait));
        assert (g_copy[1].cmd_wait == g_copy[0].cmd_wait);
      end else begin
        assert (g_copy[1].cmd_wait == down_of(g_copy[0].cmd_wait));
        assert (g_copy[1].tmo_wait == g_copy[0].tmo_wait);
      end
    end
    // every other register is set from the inputs and those registers
    if (after_reset_reg == 2'd3) begin
      assert (g_copy[1].state == g_copy[0].state);
      assert (copy_out[1] == copy_out[0]);
    end
  end
endmodule
