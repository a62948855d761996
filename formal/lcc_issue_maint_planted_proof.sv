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

  wire [OUT_WIDTH-1:0] original_out;
  wire [OUT_WIDTH-1:0] planted_out;

  lcc_issue_maint #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(4),
      .NUM_REQ  (64)
  ) u_original (
      .clk                (clk),
      .rst                (rst),
      .cmd_pending        (cmd_pending),
      .cmd_conn           (cmd_conn),
      .cmd_probe_hold     (cmd_probe_hold),
      .tmo_pending        (tmo_pending),
      .tmo_conn           (tmo_conn),
      .tmo_probe_hold     (tmo_probe_hold),
      .tmo_credit_ok      (tmo_credit_ok),
      .s_scrub_valid      (s_scrub_valid),
      .s_scrub_urgent     (s_scrub_urgent),
      .s_scrub_addr       (s_scrub_addr),
      .scrub_probe_hold   (scrub_probe_hold),
      .cmd_enq_before     (cmd_enq_before),
      .arrival_credit_ok  (arrival_credit_ok),
      .cmd_head_behind_tmo(cmd_head_behind_tmo),
      .op_valid           (op_valid),
      .op_addr            (op_addr),
      .cmd_issue          (cmd_issue),
      .tmo_issue          (tmo_issue),
      .scrub_issue        (scrub_issue),
      .scrub_issue_bank   (scrub_issue_bank),
      .m_valid            (original_out[0]),
      .m_kind             (original_out[2:1]),
      .m_bank             (original_out[4:3]),
      .m_addr             (original_out[8:5]),
      .m_takes_fb         (original_out[9]),
      .cmd_cand_valid     (original_out[10]),
      .cmd_cand_conn      (original_out[16:11]),
      .cmd_holds_fb       (original_out[17]),
      .tmo_cand_valid     (original_out[18]),
      .tmo_cand_conn      (original_out[24:19]),
      .tmo_holds_fb       (original_out[25])
  );

  lcc_issue_maint_planted #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(4),
      .NUM_REQ  (64)
  ) u_planted (
      .clk                (clk),
      .rst                (rst),
      .cmd_pending        (cmd_pending),
      .cmd_conn           (cmd_conn),
      .cmd_probe_hold     (cmd_probe_hold),
      .tmo_pending        (tmo_pending),
      .tmo_conn           (tmo_conn),
      .tmo_probe_hold     (tmo_probe_hold),
      .tmo_credit_ok      (tmo_credit_ok),
      .s_scrub_valid      (s_scrub_valid),
      .s_scrub_urgent     (s_scrub_urgent),
      .s_scrub_addr       (s_scrub_addr),
      .scrub_probe_hold   (scrub_probe_hold),
      .cmd_enq_before     (cmd_enq_before),
      .arrival_credit_ok  (arrival_credit_ok),
      .cmd_head_behind_tmo(cmd_head_behind_tmo),
      .op_valid           (op_valid),
      .op_addr            (op_addr),
      .cmd_issue          (cmd_issue),
      .tmo_issue          (tmo_issue),
      .scrub_issue        (scrub_issue),
      .scrub_issue_bank   (scrub_issue_bank),
      .m_valid            (planted_out[0]),
      .m_kind             (planted_out[2:1]),
      .m_bank             (planted_out[4:3]),
      .m_addr             (planted_out[8:5]),
      .m_takes_fb         (planted_out[9]),
      .cmd_cand_valid     (planted_out[10]),
      .cmd_cand_conn      (planted_out[16:11]),
      .cmd_holds_fb       (planted_out[17]),
      .tmo_cand_valid     (planted_out[18]),
      .tmo_cand_conn      (planted_out[24:19]),
      .tmo_holds_fb       (planted_out[25])
  );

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

  integer bank;
  always @* begin
    if (after_reset_reg != 2'd0) begin
      assert (u_original.cmd_wait_reg <= 7'd64);
      assert (u_original.tmo_wait_reg <= 7'd64);
      if (PLANTED_TMO) begin
        assert (u_planted.tmo_wait_reg == down_of(u_original.tmo_wait_reg));
        assert (u_planted.cmd_wait_reg == u_original.cmd_wait_reg);
      end else begin
        assert (u_planted.cmd_wait_reg == down_of(u_original.cmd_wait_reg));
        assert (u_planted.tmo_wait_reg == u_original.tmo_wait_reg);
      end
    end
    // every other register is set from the inputs and those registers
    if (after_reset_reg == 2'd3) begin
      assert (u_planted.cmd_valid_reg == u_original.cmd_valid_reg);
      assert (u_planted.cmd_conn_reg == u_original.cmd_conn_reg);
      assert (u_planted.cmd_hold_reg == u_original.cmd_hold_reg);
      assert (u_planted.tmo_valid_reg == u_original.tmo_valid_reg);
      assert (u_planted.tmo_conn_reg == u_original.tmo_conn_reg);
      assert (u_planted.tmo_hold_reg == u_original.tmo_hold_reg);
      assert (u_planted.scrub_valid_reg == u_original.scrub_valid_reg);
      assert (u_planted.scrub_urgent_reg == u_original.scrub_urgent_reg);
      assert (u_planted.scrub_hold_reg == u_original.scrub_hold_reg);
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1)
        assert (u_planted.scrub_addr_reg[bank] == u_original.scrub_addr_reg[bank]);
      assert (planted_out == original_out);
    end
  end
endmodule
