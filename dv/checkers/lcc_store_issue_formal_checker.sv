`include "dv/checkers/lcc_store_issue_latency.svh"

module lcc_store_issue_formal_checker #(
    parameter NUM_BANKS = 4,
    // claims checked, as in the proof: 1 feedback, 2 grant work, 4
    // maintenance kept by feedback, 8 command and timeout operation issue
    parameter CLAIMS    = 1
) (
    input wire                 clk,
    input wire                 rst,
    input wire [          2:0] fb_valid,
    input wire [          2:0] fb_ok,
    input wire [         15:0] fb_sequence0,
    input wire [         15:0] fb_sequence1,
    input wire [         15:0] fb_sequence2,
    input wire                 s_fb_valid,
    input wire                 s_fb_ready,
    input wire                 s_fb_behind,
    input wire [         15:0] fb_accept_sequence,
    input wire                 fb_issue,
    input wire [         15:0] fb_issue_sequence,
    input wire                 m_can_take,
    input wire                 cmd_can,
    input wire                 tmo_can,
    input wire [NUM_BANKS-1:0] contended,
    input wire                 enq_issue,
    input wire [          1:0] enq_issue_bank,
    input wire                 rel_issue,
    input wire [          1:0] rel_issue_bank,
    input wire                 cmd_issue,
    input wire                 tmo_issue,
    input wire                 scrub_issue
);

  // nothing is checked before the first reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

  localparam int PICK_BOUND = 3;
  localparam int MAINT_KEPT = 2;
  localparam int MAINT_CAN = 4;
  localparam int GRANT_LOSSES = 2;

  // feedback: the oldest record that could issue
  logic first_valid;
  logic [15:0] first_sequence;

  always_comb begin
    first_valid = 1'b1;
    if (fb_ok[0]) first_sequence = fb_sequence0;
    else if (fb_ok[1]) first_sequence = fb_sequence1;
    else if (fb_ok[2]) first_sequence = fb_sequence2;
    else begin
      first_valid = 1'b0;
      first_sequence = 16'd0;
    end
  end

  // The records that lost their bank are kept by number. The loss of the
  // oldest record that could issue is judged in the cycle after its pick,
  // and reported in the cycle after that.
  bit lost[logic [15:0]];
  logic first_valid_reg;
  logic [15:0] first_sequence_reg;
  logic lost_twice_reg;

  always @(posedge clk) begin : l_feedback
    logic loses;
    if (rst) begin
      lost.delete();
      first_valid_reg <= 1'b0;
      lost_twice_reg <= 1'b0;
    end else begin
      loses = first_valid_reg && !(fb_issue && fb_issue_sequence == first_sequence_reg);
      lost_twice_reg <= loses && lost.exists(first_sequence_reg);
      if (loses) lost[first_sequence_reg] = 1'b1;
      if (fb_issue) lost.delete(fb_issue_sequence);
      first_valid_reg <= first_valid;
      first_sequence_reg <= first_sequence;
    end
  end

  // feedback latency
  logic late_reg;

  lcc_store_issue_latency #(
      .PICK_BOUND(PICK_BOUND)
  ) u_latency (
      .clk               (clk),
      .rst               (rst),
      .fb_valid          (fb_valid),
      .fb_ok             (fb_ok),
      .fb_sequence0      (fb_sequence0),
      .fb_sequence1      (fb_sequence1),
      .fb_sequence2      (fb_sequence2),
      .s_fb_valid        (s_fb_valid),
      .s_fb_ready        (s_fb_ready),
      .s_fb_behind       (s_fb_behind),
      .fb_accept_sequence(fb_accept_sequence),
      .fb_issue          (fb_issue),
      .fb_issue_sequence (fb_issue_sequence),
      .late              (late_reg),
      .late_sequence     (),
      .latency           ()
  );

  // maintenance, command, timeout operation and grant work counters
  logic m_can_reg;
  logic m_kept;
  int m_kept_count;
  int cmd_run;
  int tmo_run;
  logic [NUM_BANKS-1:0] contended_reg;
  logic [NUM_BANKS-1:0] grant_gets;
  int grant_lost[NUM_BANKS];

  always_comb begin
    m_kept = m_can_reg && !(cmd_issue || tmo_issue || scrub_issue);
    grant_gets = '0;
    if (enq_issue) grant_gets[enq_issue_bank] = 1'b1;
    if (rel_issue) grant_gets[rel_issue_bank] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      m_can_reg <= 1'b0;
      m_kept_count <= 0;
      cmd_run <= 0;
      tmo_run <= 0;
      contended_reg <= '0;
      foreach (grant_lost[b]) grant_lost[b] <= 0;
    end else begin
      m_can_reg <= m_can_take;
      m_kept_count <= m_kept ? m_kept_count + 1 : 0;
      cmd_run <= cmd_can ? cmd_run + 1 : 0;
      tmo_run <= tmo_can && !cmd_can ? tmo_run + 1 : 0;
      contended_reg <= contended;
      for (int b = 0; b < NUM_BANKS; b++) begin
        grant_lost[b] <= contended_reg[b] && !grant_gets[b] ? grant_lost[b] + 1 : 0;
      end
    end
  end

  fb_loses_once :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (CLAIMS & 1) == 0 || !lost_twice_reg)
  else $error("a feedback record lost its bank a second time");

  fb_in_time :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (CLAIMS & 1) == 0 || !late_reg)
  else $error("a feedback record issued more than %0d cycles after its handshake", PICK_BOUND + 1);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    grant_share :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        (CLAIMS & 2) == 0 ||
        !(contended_reg[bank] && !grant_gets[bank] && grant_lost[bank] >= GRANT_LOSSES))
    else $error("grant work lost bank %0d to feedback %0d times in a row", bank, grant_lost[bank] + 1);
  end

  maint_kept :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (CLAIMS & 4) == 0 || !(m_kept && m_kept_count >= MAINT_KEPT))
  else $error("feedback kept a maintenance operation from its bank %0d picks in a row", m_kept_count + 1);

  cmd_issues :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (CLAIMS & 8) == 0 || !(cmd_can && cmd_run >= MAINT_CAN))
  else $error("command could issue for %0d cycles in a row", cmd_run + 1);

  tmo_issues :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (CLAIMS & 8) == 0 || !(tmo_can && !cmd_can && tmo_run >= MAINT_CAN))
  else $error("timeout operation could issue for %0d cycles in a row", tmo_run + 1);

endmodule

// Bound in the unit tests that set the define: with LCC_STORE_ISSUE_BOUNDS
// the maintenance, command and grant work bounds, and the feedback bound
// otherwise, as the proofs divide them.
`ifdef LCC_STORE_ISSUE_FORMAL_CHECKER
`ifdef LCC_STORE_ISSUE_BOUNDS
`define LCC_STORE_ISSUE_CLAIMS 14
`else
`define LCC_STORE_ISSUE_CLAIMS 1
`endif
bind lcc_store_issue lcc_store_issue_formal_checker #(
    .NUM_BANKS(NUM_BANKS),
    .CLAIMS   (`LCC_STORE_ISSUE_CLAIMS)
) u_store_issue_formal_checker (
    .clk              (clk),
    .rst              (rst),
    .fb_valid         (u_pick.fb_valid),
    .fb_ok            (u_pick.fb_ok),
    .fb_sequence0     (u_pick.fb_sequence[0]),
    .fb_sequence1     (u_pick.fb_sequence[1]),
    .fb_sequence2     (u_pick.fb_sequence[2]),
    .s_fb_valid       (s_fb_valid),
    .s_fb_ready       (s_fb_ready),
    .s_fb_behind      (s_fb_behind),
    .fb_accept_sequence(u_pick.fb_accept_count_reg),
    .fb_issue         (fb_issue),
    .fb_issue_sequence(fb_issue_sequence),
    .m_can_take       (u_pick.m_ok && m_takes_fb),
    .cmd_can          (u_maint.cmd_ok),
    .tmo_can          (u_maint.tmo_ok),
    .contended        (u_pick.grant_needs & u_store_issue_checker.fb_wants),
    .enq_issue        (enq_issue),
    .enq_issue_bank   (enq_issue_bank),
    .rel_issue        (rel_issue),
    .rel_issue_bank   (rel_issue_bank),
    .cmd_issue        (cmd_issue),
    .tmo_issue        (tmo_issue),
    .scrub_issue      (scrub_issue)
);
`endif
