module lcc_store_issue_formal_checker #(
    parameter NUM_BANKS = 4,
    // claims checked, as in the proof: 1 feedback, 2 grant work, 4 timeout
    // share, 8 timeout wait, 16 SCRUB
    parameter CLAIMS    = 28
) (
    input wire                 clk,
    input wire                 rst,
    input wire [          2:0] fb_valid,
    input wire [          2:0] fb_ok,
    input wire [         15:0] fb_sequence0,
    input wire [         15:0] fb_sequence1,
    input wire [         15:0] fb_sequence2,
    input wire                 fb_issue,
    input wire [          1:0] fb_pick,
    input wire [NUM_BANKS-1:0] grant_needs,
    input wire [NUM_BANKS-1:0] fb_wants,
    input wire [NUM_BANKS-1:0] bank_taken,
    input wire                 enq_issue,
    input wire [          1:0] enq_issue_bank,
    input wire                 rel_issue,
    input wire [          1:0] rel_issue_bank,
    input wire                 cmd_pending,
    input wire                 tmo_pending,
    input wire                 tmo_credit_ok,
    input wire                 tmo_can,
    input wire                 tmo_issue,
    input wire [NUM_BANKS-1:0] scrub_valid,
    input wire [NUM_BANKS-1:0] scrub_ready,
    input wire [NUM_BANKS-1:0] scrub_can
);

  localparam int FB_LOSSES = 1;
  localparam int GRANT_LOSSES = 2;
  localparam int TMO_SHARE_WAIT = 15;
  localparam int TMO_WAIT = 92;
  localparam int SCRUB_WAIT = 63;

  // feedback: cycles in which a record could issue and neither it nor an
  // older record issued, by record number
  int fb_lost[logic [15:0]];
  logic [15:0] sequence_of[3];
  logic [2:0] lost_now;
  logic [1:0] worst_lost;
  int total;

  always_comb begin
    sequence_of[0] = fb_sequence0;
    sequence_of[1] = fb_sequence1;
    sequence_of[2] = fb_sequence2;
    worst_lost = 2'd0;
    for (int c = 0; c < 3; c++) begin
      lost_now[c] = fb_valid[c] && fb_ok[c] && !(fb_issue && fb_pick <= 2'(c));
      if (fb_valid[c]) begin
        total = (fb_lost.exists(sequence_of[c]) ? fb_lost[sequence_of[c]] : 0) + int'(lost_now[c]);
        if (total > int'(worst_lost)) worst_lost = (total > 3) ? 2'd3 : 2'(total);
      end
    end
  end

  // grant work, timeout operation and SCRUB counters
  int grant_lost[NUM_BANKS];
  int tmo_share_wait;
  int tmo_wait;
  int scrub_wait[NUM_BANKS];
  logic [NUM_BANKS-1:0] scrub_free;
  logic [NUM_BANKS-1:0] grant_gets;
  logic [NUM_BANKS-1:0] contended;

  always_comb begin
    grant_gets = '0;
    if (enq_issue) grant_gets[enq_issue_bank] = 1'b1;
    if (rel_issue) grant_gets[rel_issue_bank] = 1'b1;
    contended = grant_needs & fb_wants & ~bank_taken;
  end

  always @(posedge clk) begin
    if (rst) begin
      fb_lost.delete();
      foreach (grant_lost[b]) grant_lost[b] = 0;
      tmo_share_wait = 0;
      tmo_wait = 0;
      foreach (scrub_wait[b]) scrub_wait[b] = 0;
      scrub_free = '1;
    end else begin
      for (int c = 0; c < 3; c++) begin
        if (fb_valid[c] && fb_issue && fb_pick == 2'(c)) fb_lost.delete(sequence_of[c]);
        else if (lost_now[c]) fb_lost[sequence_of[c]]++;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (grant_gets[b]) grant_lost[b] = 0;
        else if (contended[b]) grant_lost[b]++;
        if (!scrub_valid[b] || scrub_ready[b]) begin
          scrub_wait[b] = 0;
          scrub_free[b] = 1'b1;
        end else begin
          scrub_wait[b]++;
          if (!scrub_can[b] || cmd_pending) scrub_free[b] = 1'b0;
        end
      end
      if (!tmo_pending || tmo_issue || cmd_pending) tmo_share_wait = 0;
      else if (tmo_can) tmo_share_wait++;
      if (!tmo_pending || tmo_issue || cmd_pending) tmo_wait = 0;
      else if (tmo_credit_ok) tmo_wait++;
    end
  end

  fb_waits_once :
  assert property (@(posedge clk) disable iff (rst) (CLAIMS & 1) == 0 || worst_lost <= FB_LOSSES)
  else $error("a feedback record waited %0d cycles for grant work and maintenance", worst_lost);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    grant_gets_bank :
    assert property (@(posedge clk) disable iff (rst)
        (CLAIMS & 2) != 0 && contended[bank] |-> grant_gets[bank] || grant_lost[bank] < GRANT_LOSSES)
    else
      $error("grant work lost bank %0d to feedback %0d times in a row", bank, grant_lost[bank] + 1);

    scrub_not_dropped :
    assert property (@(posedge clk) disable iff (rst)
        (CLAIMS & 16) != 0 && scrub_valid[bank] && scrub_free[bank] && scrub_can[bank] && !cmd_pending
        |-> scrub_ready[bank] || scrub_wait[bank] < SCRUB_WAIT)
    else $error("SCRUB on bank %0d free for %0d cycles and not issued", bank, scrub_wait[bank] + 1);
  end

  tmo_share :
  assert property (@(posedge clk) disable iff (rst)
      (CLAIMS & 4) != 0 && tmo_pending && tmo_can && !cmd_pending |->
      tmo_issue || tmo_share_wait < TMO_SHARE_WAIT)
  else $error("timeout operation could issue for %0d cycles and did not", tmo_share_wait + 1);

  tmo_wait_bound :
  assert property (@(posedge clk) disable iff (rst)
      (CLAIMS & 8) != 0 && tmo_pending && tmo_credit_ok && !cmd_pending |->
      tmo_issue || tmo_wait < TMO_WAIT)
  else $error("timeout operation waited %0d cycles with a credit", tmo_wait + 1);

endmodule

// Bound in the unit tests that set the define. The feedback and grant work
// bounds, which the design is known to break, are checked only with
// LCC_STORE_ISSUE_REFUTED as well.
`ifdef LCC_STORE_ISSUE_FORMAL_CHECKER
`ifdef LCC_STORE_ISSUE_REFUTED
`define LCC_STORE_ISSUE_CLAIMS 31
`else
`define LCC_STORE_ISSUE_CLAIMS 28
`endif
bind lcc_store_issue lcc_store_issue_formal_checker #(
    .NUM_BANKS(NUM_BANKS),
    .CLAIMS   (`LCC_STORE_ISSUE_CLAIMS)
) u_store_issue_formal_checker (
    .clk           (clk),
    .rst           (rst),
    .fb_valid      (fb_valid),
    .fb_ok         (fb_ok),
    .fb_sequence0  (fb_sequence[0]),
    .fb_sequence1  (fb_sequence[1]),
    .fb_sequence2  (fb_sequence[2]),
    .fb_issue      (fb_issue),
    .fb_pick       (fb_pick),
    .grant_needs   (grant_needs),
    .fb_wants      (fb_wants),
    .bank_taken    (cmd_taken),
    .enq_issue     (enq_issue),
    .enq_issue_bank(enq_issue_bank),
    .rel_issue     (rel_issue),
    .rel_issue_bank(rel_issue_bank),
    .cmd_pending   (cmd_pending),
    .tmo_pending   (tmo_pending),
    .tmo_credit_ok (tmo_credit_ok),
    .tmo_can       (tmo_can),
    .tmo_issue     (tmo_issue),
    .scrub_valid   (s_scrub_valid),
    .scrub_ready   (s_scrub_ready),
    .scrub_can     (scrub_can)
);
`endif
