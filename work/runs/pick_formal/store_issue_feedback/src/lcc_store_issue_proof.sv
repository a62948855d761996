module lcc_store_issue_proof #(
    parameter NUM_CONN     = 8,
    parameter NUM_REQ      = 64,
    // bounds claimed
    parameter PICK_BOUND   = 3,
    parameter MAINT_KEPT   = 2,
    parameter MAINT_CAN    = 4,
    parameter GRANT_LOSSES = 2,
    // claims checked: 1 feedback, 2 grant work, 4 maintenance kept by
    // feedback, 8 command and timeout operation issue, 16 feedback latency
    parameter CLAIMS       = 31,
    // assert the invariants that the unbounded proofs need
    parameter INVARIANTS   = 1
) (
    input wire                        clk,
    input wire                        s_enq_valid,
    input wire [$clog2(NUM_CONN)-1:0] s_enq_conn_in,
    // the arrival was taken before the pending command started, and the
    // intake still holds a request of its connection taken before it
    input wire                        s_enq_earlier,
    input wire                        intake_earlier,
    input wire                        s_axis_fb_valid,
    input wire [$clog2(NUM_CONN)-1:0] s_axis_fb_conn,
    input wire                        s_rel_valid,
    input wire [  $clog2(NUM_CONN):0] s_rel_node,
    input wire                        cmd_start,
    input wire [$clog2(NUM_CONN)-1:0] cmd_conn_in,
    input wire                        tmo_start,
    input wire [$clog2(NUM_CONN)-1:0] tmo_conn_in,
    input wire                        tmo_credit_ok,
    input wire [                 3:0] scrub_start,
    input wire [$clog2(NUM_CONN)-3:0] scrub_addr_in,
    input wire [                 1:0] out_credit_ok,
    input wire [                 1:0] out_credit_two_in,
    input wire [                 6:0] insert_free_in,
    // the tracked feedback record is the one whose s_axis_fb handshake
    // falls in the first cycle with track_now high
    input wire                        track_now
);

  `include "lcc_defs.vh"

  localparam CONN_BITS = $clog2(NUM_CONN);
  localparam NODE_WIDTH = CONN_BITS + 1;
  localparam POOL_WIDTH = $clog2(NUM_REQ);
  localparam NUM_BANKS = 4;
  localparam BANK_WIDTH = 2;
  localparam ADDR_WIDTH = CONN_BITS - BANK_WIDTH;
  localparam INSERT_DEPTH = 64;
  localparam WAIT_WIDTH = 8;
  localparam [WAIT_WIDTH-1:0] WAIT_MAX = {WAIT_WIDTH{1'b1}};

  reg  started_reg = 1'b0;
  wire rst = !started_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  function automatic [WAIT_WIDTH-1:0] count_up(input [WAIT_WIDTH-1:0] count);
    count_up = (count != WAIT_MAX) ? count + 1'b1 : count;
  endfunction

  // clients
  reg init_done_reg;
  reg cmd_pending_reg;
  reg [CONN_BITS-1:0] cmd_conn_reg;
  reg tmo_pending_reg;
  reg [CONN_BITS-1:0] tmo_conn_reg;
  reg [NUM_BANKS-1:0] scrub_valid_reg;
  reg [NUM_BANKS-1:0] scrub_taken_reg;
  reg [NUM_BANKS*ADDR_WIDTH-1:0] scrub_addr_reg;
  reg [6:0] scrub_age_reg[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] scrub_urgent;
  wire [NUM_BANKS-1:0] scrub_pending = scrub_valid_reg & ~scrub_taken_reg;

  always @* begin : l_urgent
    integer b;
    for (b = 0; b < NUM_BANKS; b = b + 1) scrub_urgent[b] = scrub_pending[b] && scrub_age_reg[b][5];
  end

  // room for two records is also room for one
  wire [1:0] out_credit_two = out_credit_two_in & out_credit_ok;
  wire s_enq_ready;
  wire s_fb_ready;
  wire s_rel_ready;
  wire [NUM_BANKS-1:0] s_scrub_ready;
  wire fb_issue;
  wire [BANK_WIDTH-1:0] fb_issue_bank;
  wire [159:0] fb_issue_data;
  wire [15:0] fb_issue_sequence;
  wire enq_issue;
  wire [BANK_WIDTH-1:0] enq_issue_bank;
  wire rel_issue;
  wire [BANK_WIDTH-1:0] rel_issue_bank;
  wire cmd_issue;
  wire tmo_issue;
  wire scrub_issue;
  wire [BANK_WIDTH-1:0] scrub_issue_bank;
  wire [$clog2(
INSERT_DEPTH
):0] insert_free = (insert_free_in > INSERT_DEPTH) ? INSERT_DEPTH[$clog2(
      INSERT_DEPTH
  ):0] : insert_free_in;
  // Feedback reaches the store through the intake skid buffer of lcc_top,
  // and s_fb_behind says that the skid holds a second record. The store
  // stops the handshake in front of the skid with s_fb_hold, as in lcc_top.
  // The top two bits of a record mark the tracked record and the records
  // whose handshake came after its handshake, which the store carries
  // unread.
  localparam TRACKED_BIT = 158;
  localparam LATER_BIT = 159;
  reg t_hs_seen_reg;
  wire track_tag = track_now && !t_hs_seen_reg;
  wire s_fb_valid;
  wire [CONN_BITS+1:0] s_fb_tagged;
  wire s_fb_skid_ready;
  wire s_fb_hold;
  wire s_fb_behind;
  wire s_axis_fb_ready = s_fb_skid_ready && !s_fb_hold;
  wire [159:0] s_fb_data = {
    s_fb_tagged[CONN_BITS+1:CONN_BITS], {(158 - CONN_BITS) {1'b0}}, s_fb_tagged[CONN_BITS-1:0]
  };

  lcc_skid #(
      .WIDTH(CONN_BITS + 2)
  ) u_fb_skid (
      .clk    (clk),
      .rst    (rst),
      .enable (init_done_reg),
      .s_valid(s_axis_fb_valid && !s_fb_hold),
      .s_ready(s_fb_skid_ready),
      .s_data ({t_hs_seen_reg, track_tag, s_axis_fb_conn}),
      .m_valid(s_fb_valid),
      .m_ready(s_fb_ready),
      .m_data (s_fb_tagged),
      .behind (s_fb_behind)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_store_issue #(
      .NUM_CONN    (NUM_CONN),
      .NUM_PATHS   (1),
      .NUM_REQ     (NUM_REQ),
      .INSERT_DEPTH(INSERT_DEPTH)
  ) u_issue (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done_reg),
      .s_enq_valid      (s_enq_valid),
      .s_enq_ready      (s_enq_ready),
      .s_enq_conn       ({{(CONN_FIELD_WIDTH - CONN_BITS) {1'b0}}, s_enq_conn_in}),
      .s_enq_length     ({LENGTH_WIDTH{1'b0}}),
      .s_enq_class      ({CLASS_WIDTH{1'b0}}),
      .s_enq_node       ({POOL_WIDTH{1'b0}}),
      .s_enq_earlier    (s_enq_earlier),
      .intake_earlier   (intake_earlier),
      .s_fb_valid       (s_fb_valid),
      .s_fb_ready       (s_fb_ready),
      .s_fb_data        (s_fb_data),
      .s_fb_behind      (s_fb_behind),
      .s_fb_hold        (s_fb_hold),
      .s_rel_valid      (s_rel_valid),
      .s_rel_ready      (s_rel_ready),
      .s_rel_node       (s_rel_node),
      .cmd_pending      (cmd_pending_reg),
      .cmd_conn         (cmd_conn_reg),
      .tmo_pending      (tmo_pending_reg),
      .tmo_conn         (tmo_conn_reg),
      .tmo_credit_ok    (tmo_credit_ok),
      .s_scrub_valid    (scrub_pending),
      .s_scrub_ready    (s_scrub_ready),
      .s_scrub_urgent   (scrub_urgent),
      .s_scrub_addr     (scrub_addr_reg),
      .out_credit_ok    (out_credit_ok),
      .out_credit_two   (out_credit_two),
      .insert_free      (insert_free),
      .fb_issue         (fb_issue),
      .fb_issue_bank    (fb_issue_bank),
      .fb_issue_data    (fb_issue_data),
      .fb_issue_sequence(fb_issue_sequence),
      .enq_issue        (enq_issue),
      .enq_issue_bank   (enq_issue_bank),
      .enq_issue_entry  (),
      .rel_issue        (rel_issue),
      .rel_issue_bank   (rel_issue_bank),
      .rel_issue_node   (),
      .cmd_issue        (cmd_issue),
      .tmo_issue        (tmo_issue),
      .scrub_issue      (scrub_issue),
      .scrub_issue_bank (scrub_issue_bank),
      .scrub_issue_addr (),
      .bank_rd_en       (),
      .bank_rd_addr     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The bounds are about decisions that the ports do not show: which
  // feedback records could issue, whether the chosen maintenance operation
  // could take its bank from feedback, whether the command and the timeout
  // operation could issue two cycles on, and which banks grant work needs
  // and feedback wants. Whether each of them then issued is read from the
  // issue ports in the next cycle.
  wire [2:0] fb_ok = u_issue.u_pick.fb_ok;
  wire [15:0] fb_sequence0 = u_issue.u_pick.fb_sequence[0];
  wire [15:0] fb_sequence1 = u_issue.u_pick.fb_sequence[1];
  wire [15:0] fb_sequence2 = u_issue.u_pick.fb_sequence[2];
  wire [2:0] fb_tracked = {
    u_issue.u_pick.fb_data[2][TRACKED_BIT],
    u_issue.u_pick.fb_data[1][TRACKED_BIT],
    u_issue.u_pick.fb_data[0][TRACKED_BIT]
  };
  wire m_can_take = u_issue.u_pick.m_ok && u_issue.m_takes_fb;
  wire cmd_can = u_issue.u_maint.cmd_ok;
  wire tmo_can = u_issue.u_maint.tmo_ok;
  reg [NUM_BANKS-1:0] fb_wants;
  wire [NUM_BANKS-1:0] contended = u_issue.u_pick.grant_needs & fb_wants;

  // banks of the records that could issue
  always @* begin : l_wants
    integer c;
    fb_wants = {NUM_BANKS{1'b0}};
    for (c = 0; c < 3; c = c + 1) begin
      if (fb_ok[c]) fb_wants[u_issue.u_pick.fb_data[c][BANK_WIDTH-1:0]] = 1'b1;
    end
  end

  // The intake is one queue, so the requests it held when the command
  // started reach the store before any that it took later.
  reg enq_later_reg;

  always @(posedge clk) begin
    if (rst || !cmd_pending_reg || cmd_issue) enq_later_reg <= 1'b0;
    else if (s_enq_valid && s_enq_ready && !s_enq_earlier) enq_later_reg <= 1'b1;
  end

  always @* begin
    if (!rst) assume (!(s_enq_valid && s_enq_earlier && enq_later_reg));
  end

  // client protocols
  always @(posedge clk) begin : l_clients
    integer b;
    if (rst) begin
      init_done_reg   <= 1'b0;
      cmd_pending_reg <= 1'b0;
      tmo_pending_reg <= 1'b0;
      scrub_valid_reg <= {NUM_BANKS{1'b0}};
      scrub_taken_reg <= {NUM_BANKS{1'b0}};
    end else begin
      init_done_reg <= 1'b1;
      if (!cmd_pending_reg || cmd_issue) begin
        cmd_pending_reg <= cmd_start;
        cmd_conn_reg <= cmd_conn_in;
      end
      if (!tmo_pending_reg || tmo_issue) begin
        tmo_pending_reg <= tmo_start;
        tmo_conn_reg <= tmo_conn_in;
      end
      scrub_taken_reg <= s_scrub_ready;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (!scrub_pending[b] || scrub_age_reg[b] == 7'd63) begin
          scrub_valid_reg[b] <= scrub_start[b];
          scrub_age_reg[b] <= 7'd0;
          scrub_addr_reg[b*ADDR_WIDTH+:ADDR_WIDTH] <= scrub_addr_in;
        end else begin
          scrub_age_reg[b] <= scrub_age_reg[b] + 7'd1;
        end
      end
    end
  end

  // feedback: the tracked record is the oldest one that could issue
  reg t_first;

  always @* begin
    t_first = 1'b0;
    if (fb_ok[0]) t_first = fb_tracked[0];
    else if (fb_ok[1]) t_first = fb_tracked[1];
    else if (fb_ok[2]) t_first = fb_tracked[2];
  end

  // The oldest record that could issue and did not issue in the next cycle
  // lost its bank to grant work or a maintenance operation.
  reg t_first_reg;
  reg t_lost_reg;
  wire t_issues = fb_issue && fb_issue_data[TRACKED_BIT];
  wire t_loses = t_first_reg && !t_issues;

  // maintenance operation that could take its bank and did not issue
  reg m_can_reg;
  reg [WAIT_WIDTH-1:0] m_kept_reg;
  wire m_kept = m_can_reg && !(cmd_issue || tmo_issue || scrub_issue);

  // cycles in a row in which the command, or the timeout operation while
  // no command, could issue
  reg [WAIT_WIDTH-1:0] cmd_run_reg;
  reg [WAIT_WIDTH-1:0] tmo_run_reg;

  // grant work: cycles in a row in which a bank was contended and grant
  // work did not get it
  reg [NUM_BANKS-1:0] contended_reg;
  reg [WAIT_WIDTH-1:0] grant_lost_reg[0:NUM_BANKS-1];
  wire [NUM_BANKS-1:0] grant_gets =
      ({{(NUM_BANKS - 1) {1'b0}}, enq_issue} << enq_issue_bank) |
      ({{(NUM_BANKS - 1) {1'b0}}, rel_issue} << rel_issue_bank);

  // latency: cycles since the tracked record's s_axis_fb handshake, and
  // whether a record no younger than it that was held at issue, and so
  // waited for a command, a timeout operation or insert credit, issued
  // since then or has yet to issue, as the store checker counts the held
  // cases
  reg [WAIT_WIDTH-1:0] t_age_reg;
  reg t_exempt_reg;
  // A held record no younger than the tracked record is marked by the low
  // five bits of its number until it issues. The bits tell records apart
  // while no record waits at issue for 32 younger ones, so the mark is
  // exact in the bounded proof but not beyond it.
  reg [31:0] held_mark_reg;
  wire t_handshake = s_axis_fb_valid && s_axis_fb_ready && track_tag;
  wire [2:0] fb_valid_all = u_issue.u_pick.fb_valid;
  wire [2:0] fb_later = {
    u_issue.u_pick.fb_data[2][LATER_BIT],
    u_issue.u_pick.fb_data[1][LATER_BIT],
    u_issue.u_pick.fb_data[0][LATER_BIT]
  };
  wire held_issue_now = fb_issue && held_mark_reg[fb_issue_sequence[4:0]] && !fb_issue_data[LATER_BIT];
  wire held_waiting = |held_mark_reg;

  always @(posedge clk) begin : l_latency
    if (rst) begin
      t_hs_seen_reg <= 1'b0;
      t_age_reg <= {WAIT_WIDTH{1'b0}};
      t_exempt_reg <= 1'b0;
      held_mark_reg <= 32'd0;
    end else begin
      if (fb_issue) held_mark_reg[fb_issue_sequence[4:0]] <= 1'b0;
      if (fb_valid_all[0] && !fb_ok[0] && !fb_later[0]) held_mark_reg[fb_sequence0[4:0]] <= 1'b1;
      if (fb_valid_all[1] && !fb_ok[1] && !fb_later[1]) held_mark_reg[fb_sequence1[4:0]] <= 1'b1;
      if (fb_valid_all[2] && !fb_ok[2] && !fb_later[2]) held_mark_reg[fb_sequence2[4:0]] <= 1'b1;
      if (t_handshake) begin
        t_hs_seen_reg <= 1'b1;
        t_age_reg <= 1;
        t_exempt_reg <= held_issue_now;
      end else if (t_hs_seen_reg) begin
        t_age_reg <= count_up(t_age_reg);
        if (held_issue_now) t_exempt_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : l_monitor
    integer b;
    if (rst) begin
      t_first_reg <= 1'b0;
      t_lost_reg <= 1'b0;
      m_can_reg <= 1'b0;
      m_kept_reg <= {WAIT_WIDTH{1'b0}};
      cmd_run_reg <= {WAIT_WIDTH{1'b0}};
      tmo_run_reg <= {WAIT_WIDTH{1'b0}};
      contended_reg <= {NUM_BANKS{1'b0}};
      for (b = 0; b < NUM_BANKS; b = b + 1) grant_lost_reg[b] <= {WAIT_WIDTH{1'b0}};
    end else begin
      t_first_reg <= t_first;
      if (t_issues) t_lost_reg <= 1'b0;
      else if (t_loses) t_lost_reg <= 1'b1;
      m_can_reg <= m_can_take;
      m_kept_reg <= m_kept ? count_up(m_kept_reg) : {WAIT_WIDTH{1'b0}};
      cmd_run_reg <= cmd_can ? count_up(cmd_run_reg) : {WAIT_WIDTH{1'b0}};
      tmo_run_reg <= tmo_can && !cmd_can ? count_up(tmo_run_reg) : {WAIT_WIDTH{1'b0}};
      contended_reg <= contended;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (contended_reg[b]) begin
          grant_lost_reg[b] <= grant_gets[b] ? {WAIT_WIDTH{1'b0}} : count_up(grant_lost_reg[b]);
        end else begin
          grant_lost_reg[b] <= {WAIT_WIDTH{1'b0}};
        end
      end
    end
  end

  // the claims, each one expression
  always @* begin : l_claim
    integer b;
    if (started_reg && !rst) begin
      // A record loses its bank once at most.
      if (CLAIMS & 1) assert (!(t_loses && t_lost_reg));
      // Grant work gets a bank contended by feedback in at least one of
      // any GRANT_LOSSES + 1 such cycles in a row.
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (CLAIMS & 2)
          assert (!(contended_reg[b] && !grant_gets[b] && grant_lost_reg[b] >= GRANT_LOSSES));
      end
      // Feedback keeps a maintenance operation from its bank in at most
      // MAINT_KEPT picks in a row.
      if (CLAIMS & 4) assert (!(m_kept && m_kept_reg >= MAINT_KEPT));
      // A command, and a timeout operation while no command can, issues by
      // the MAINT_CAN-th cycle in a row in which it can.
      if (CLAIMS & 8) begin
        assert (!(cmd_can && cmd_run_reg >= MAINT_CAN));
        assert (!(tmo_can && !cmd_can && tmo_run_reg >= MAINT_CAN));
      end
      // A record issues at most PICK_BOUND + 1 cycles after its s_axis_fb
      // handshake, so that its window update comes at most 12 cycles after
      // it, unless a held record no younger than it issues after the
      // handshake.
      if (CLAIMS & 16)
        assert (!(t_issues && t_hs_seen_reg && !t_exempt_reg && !held_issue_now && !held_waiting &&
                  t_age_reg > PICK_BOUND + 1));
    end
  end

  // Invariants of the issue stage. Each holds in every reachable state
  // and is asserted beside the claims, so that the induction step of an
  // unbounded proof may take it as given in the cycles before the one it
  // checks.
  localparam CLIENT_DEPTH = 16;
  localparam CLIENT_INDEX_WIDTH = $clog2(CLIENT_DEPTH);
  localparam CLIENT_COUNT_WIDTH = CLIENT_INDEX_WIDTH + 1;
  localparam CMD_FB_HOLD_WAIT = 64;

  wire [ADDR_WIDTH-1:0] enq_entry_addr[0:NUM_BANKS*CLIENT_DEPTH-1];
  wire [CLIENT_INDEX_WIDTH-1:0] enq_read[0:NUM_BANKS-1];
  wire [CLIENT_COUNT_WIDTH-1:0] enq_count[0:NUM_BANKS-1];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue
    for (genvar index = 0; index < CLIENT_DEPTH; index++) begin : g_entry
      assign enq_entry_addr[bank*CLIENT_DEPTH+index] =
          u_issue.u_queues.enq_queue_reg[bank][index][ADDR_WIDTH-1:0];
    end
    assign enq_read[bank]  = u_issue.u_queues.enq_read_reg[bank];
    assign enq_count[bank] = u_issue.u_queues.enq_count_reg[bank];
    wire [CLIENT_INDEX_WIDTH-1:0] enq_span = u_issue.u_queues.enq_write_reg[bank] - u_issue.u_queues.enq_read_reg[bank];
    wire [CLIENT_COUNT_WIDTH-1:0] rel_count = u_issue.u_queues.rel_count_reg[bank];
    wire [CLIENT_INDEX_WIDTH-1:0] rel_span = u_issue.u_queues.rel_write_reg[bank] - u_issue.u_queues.rel_read_reg[bank];

    always @* begin
      if (started_reg && INVARIANTS) begin
        // queue occupancy within the depth and equal to the pointers' span
        assert (enq_count[bank] <= CLIENT_DEPTH);
        assert (enq_span == enq_count[bank][CLIENT_INDEX_WIDTH-1:0]);
        assert (rel_count <= CLIENT_DEPTH);
        assert (rel_span == rel_count[CLIENT_INDEX_WIDTH-1:0]);
        // ready only with room in every queue
        assert (!u_issue.u_queues.enq_ready_reg || enq_count[bank] < CLIENT_DEPTH);
        assert (!u_issue.u_queues.rel_ready_reg || rel_count < CLIENT_DEPTH);
      end
    end
  end

  // an arrival of the command's connection among the arrivals it waits for
  wire [BANK_WIDTH-1:0] cmd_bank = cmd_conn_reg[BANK_WIDTH-1:0];
  wire [CLIENT_COUNT_WIDTH-1:0] cmd_older = u_issue.u_queues.cmd_enq_older_reg;
  reg cmd_enq_found;

  always @* begin : l_cmd_enq
    integer k;
    reg [CLIENT_INDEX_WIDTH-1:0] index;
    cmd_enq_found = 1'b0;
    for (k = 0; k < CLIENT_DEPTH; k = k + 1) begin
      index = enq_read[cmd_bank] + k[CLIENT_INDEX_WIDTH-1:0];
      if (k < cmd_older && enq_entry_addr[{cmd_bank, index}] == cmd_conn_reg[CONN_BITS-1:BANK_WIDTH])
        cmd_enq_found = 1'b1;
    end
  end

  // the tracked record in the skid and the feedback queue
  wire fb_skid_first_tracked = u_fb_skid.m_valid_reg && u_fb_skid.m_data_reg[CONN_BITS];
  wire fb_skid_second_tracked = u_fb_skid.skid_valid_reg && u_fb_skid.skid_data_reg[CONN_BITS];
  wire [1:0] fb_queue_tracked;
  wire [1:0] fb_queue_lost = u_issue.u_pick.fb_queue_lost_reg;
  wire [1:0] fb_count = u_issue.u_pick.fb_count_reg;
  wire [1:0] fb_queue_age[0:1];
  wire [1:0] fb_port_age = u_issue.u_pick.fb_port_age_reg;
  wire [1:0] fb_skid_age = u_issue.u_pick.fb_skid_age_reg;

  for (genvar entry = 0; entry < 2; entry++) begin : g_fb_entry
    assign fb_queue_tracked[entry] = entry < fb_count && u_issue.u_pick.fb_queue_reg[entry][TRACKED_BIT];
    assign fb_queue_age[entry] = u_issue.u_pick.fb_queue_age_reg[entry];
  end

  wire [2:0] tracked_count = fb_skid_first_tracked + fb_skid_second_tracked + fb_queue_tracked[0] +
      fb_queue_tracked[1];

  always @* begin
    if (started_reg && INVARIANTS) begin
      // intake skid
      assert (!u_fb_skid.skid_valid_reg || u_fb_skid.m_valid_reg);
      assert (!u_fb_skid.s_ready_reg || !u_fb_skid.skid_valid_reg);
      // feedback queue
      assert (fb_count <= 2);
      assert (!u_issue.u_pick.fb_ready_reg || fb_count < 2);
      // the command and timeout operation candidates are the pending ones
      assert (u_issue.u_maint.cmd_valid_reg == u_issue.u_queues.cmd_started_reg);
      assert (!u_issue.u_maint.cmd_valid_reg || (cmd_pending_reg && u_issue.u_maint.cmd_conn_reg == cmd_conn_reg));
      assert (!u_issue.u_maint.tmo_valid_reg || (tmo_pending_reg && u_issue.u_maint.tmo_conn_reg == tmo_conn_reg));
      // the arrivals a command waits for
      assert (!u_issue.u_queues.cmd_enq_before_reg || u_issue.u_queues.cmd_started_reg);
      assert (!u_issue.u_queues.cmd_started_reg || cmd_older <= enq_count[cmd_bank]);
      assert (!u_issue.u_queues.cmd_started_reg || enq_later_reg ||
              cmd_older == enq_count[cmd_bank]);
      assert (!u_issue.u_queues.cmd_started_reg || u_issue.u_queues.cmd_enq_before_reg == cmd_enq_found);
      // waits of the command and the timeout operation
      assert (u_issue.u_maint.cmd_wait_reg <= CMD_FB_HOLD_WAIT);
      assert (u_issue.u_maint.tmo_wait_reg <= CMD_FB_HOLD_WAIT);
      assert (u_issue.u_maint.cmd_valid_reg || u_issue.u_maint.cmd_wait_reg == 0);
      assert (u_issue.u_maint.tmo_valid_reg || u_issue.u_maint.tmo_wait_reg == 0);
      // one tracked record, which is marked lost once it lost its bank
      assert (tracked_count <= 1);
      assert (t_hs_seen_reg || tracked_count == 0);
      assert (!t_lost_reg || t_issues || (fb_queue_tracked & fb_queue_lost) != 2'b00);
      // ages of the waiting records, at least 1 and never rising from the
      // oldest record to the youngest
      assert (fb_count < 1 || fb_queue_age[0] != 0);
      assert (fb_count < 2 || (fb_queue_age[1] != 0 && fb_queue_age[1] <= fb_queue_age[0]));
      assert (!s_fb_valid || fb_port_age != 0);
      assert (!s_fb_valid || fb_count < 1 || fb_port_age <= fb_queue_age[fb_count-1]);
      assert (!s_fb_behind || (fb_skid_age != 0 && fb_skid_age <= fb_port_age));
    end
  end

endmodule
