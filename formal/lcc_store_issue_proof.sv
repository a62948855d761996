module lcc_store_issue_proof #(
    parameter NUM_CONN       = 8,
    parameter NUM_REQ        = 64,
    // bounds claimed, in cycles
    parameter FB_LOSSES      = 1,
    parameter GRANT_LOSSES   = 2,
    parameter TMO_SHARE_WAIT = 15,
    parameter TMO_WAIT       = 92,
    parameter SCRUB_WAIT     = 63,
    // With NO_CMD set no command is ever pending.
    parameter NO_CMD         = 0,
    // claims checked: 1 feedback, 2 grant work, 4 timeout share, 8 timeout
    // wait, 16 SCRUB
    parameter CLAIMS         = 31
) (
    input wire                        clk,
    input wire                        s_enq_valid,
    input wire [$clog2(NUM_CONN)-1:0] s_enq_conn_in,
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
    input wire [                 6:0] insert_free_in,
    // the tracked feedback record, by its number in handshake order
    input wire [                15:0] track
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

  reg started_reg = 1'b0;
  wire rst = !started_reg;
  reg [15:0] track_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    track_reg   <= track;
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
  // and s_fb_behind says that the skid holds a second record.
  wire s_fb_valid;
  wire [CONN_BITS-1:0] s_fb_conn;
  wire s_axis_fb_ready;
  wire [159:0] s_fb_data = {{(160 - CONN_BITS) {1'b0}}, s_fb_conn};
  wire s_fb_behind = s_fb_valid && !s_axis_fb_ready;

  lcc_skid #(
      .WIDTH(CONN_BITS)
  ) u_fb_skid (
      .clk    (clk),
      .rst    (rst),
      .enable (init_done_reg),
      .s_valid(s_axis_fb_valid),
      .s_ready(s_axis_fb_ready),
      .s_data (s_axis_fb_conn),
      .m_valid(s_fb_valid),
      .m_ready(s_fb_ready),
      .m_data (s_fb_conn)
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
      .s_fb_valid       (s_fb_valid),
      .s_fb_ready       (s_fb_ready),
      .s_fb_data        (s_fb_data),
      .s_fb_behind      (s_fb_behind),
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

  // The decisions that the bounds are about are taken from inside the
  // module, since its ports show only the issues: whether each feedback
  // candidate could issue and its number, whether grant work needs a bank,
  // and whether the timeout operation and each SCRUB could issue, which
  // leaves out the waits behind operations of their own connection.
  wire [2:0] fb_ok = u_issue.fb_ok;
  wire [15:0] fb_sequence0 = u_issue.fb_sequence[0];
  wire [15:0] fb_sequence1 = u_issue.fb_sequence[1];
  wire [15:0] fb_sequence2 = u_issue.fb_sequence[2];
  wire [1:0] fb_pick = u_issue.fb_pick;
  wire [NUM_BANKS-1:0] grant_needs = u_issue.grant_needs;
  wire [NUM_BANKS-1:0] fb_wants = u_issue.fb_wants;
  wire [NUM_BANKS-1:0] bank_taken = u_issue.cmd_taken;
  wire tmo_can = u_issue.tmo_can;
  wire [NUM_BANKS-1:0] scrub_can = u_issue.scrub_can;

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
        cmd_pending_reg <= cmd_start && NO_CMD == 0;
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

  // feedback: the tracked record waits for grant work or a maintenance
  // operation in a cycle in which it could issue and neither it nor an
  // older record issues
  reg [15:0] fb_accepts_reg;
  reg [WAIT_WIDTH-1:0] fb_lost_reg;
  reg t_at_issue;
  reg t_ok;
  reg [1:0] t_index;

  always @* begin
    t_at_issue = 1'b0;
    t_ok = 1'b0;
    t_index = 2'd0;
    if (u_issue.fb_valid[0] && fb_sequence0 == track) begin
      t_at_issue = 1'b1;
      t_ok = fb_ok[0];
      t_index = 2'd0;
    end else if (u_issue.fb_valid[1] && fb_sequence1 == track) begin
      t_at_issue = 1'b1;
      t_ok = fb_ok[1];
      t_index = 2'd1;
    end else if (u_issue.fb_valid[2] && fb_sequence2 == track) begin
      t_at_issue = 1'b1;
      t_ok = fb_ok[2];
      t_index = 2'd2;
    end
  end

  wire t_lost = t_ok && !(fb_issue && fb_pick <= t_index);

  // grant work: cycles in which it needs a bank that feedback wants and no
  // maintenance operation takes, and does not get it, since it last did
  reg [WAIT_WIDTH-1:0] grant_lost_reg[0:NUM_BANKS-1];
  wire [NUM_BANKS-1:0] grant_gets =
      ({{(NUM_BANKS - 1) {1'b0}}, enq_issue} << enq_issue_bank) |
      ({{(NUM_BANKS - 1) {1'b0}}, rel_issue} << rel_issue_bank);
  wire [NUM_BANKS-1:0] contended = grant_needs & fb_wants & ~bank_taken;

  // timeout operation: cycles in which it could issue with no command
  // pending, and cycles with a credit and no command pending, since it
  // became pending
  reg [WAIT_WIDTH-1:0] tmo_share_wait_reg;
  reg [WAIT_WIDTH-1:0] tmo_wait_reg;

  always @(posedge clk) begin : l_monitor
    integer b;
    if (rst) begin
      fb_accepts_reg <= 16'd0;
      fb_lost_reg <= {WAIT_WIDTH{1'b0}};
      tmo_share_wait_reg <= {WAIT_WIDTH{1'b0}};
      tmo_wait_reg <= {WAIT_WIDTH{1'b0}};
      for (b = 0; b < NUM_BANKS; b = b + 1) grant_lost_reg[b] <= {WAIT_WIDTH{1'b0}};
    end else begin
      if (s_fb_valid && s_fb_ready) fb_accepts_reg <= fb_accepts_reg + 16'd1;
      if (t_lost) fb_lost_reg <= count_up(fb_lost_reg);
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (grant_gets[b]) grant_lost_reg[b] <= {WAIT_WIDTH{1'b0}};
        else if (contended[b]) grant_lost_reg[b] <= count_up(grant_lost_reg[b]);
      end
      if (!tmo_pending_reg || tmo_issue || cmd_pending_reg)
        tmo_share_wait_reg <= {WAIT_WIDTH{1'b0}};
      else if (tmo_can) tmo_share_wait_reg <= count_up(tmo_share_wait_reg);
      if (!tmo_pending_reg || tmo_issue || cmd_pending_reg) tmo_wait_reg <= {WAIT_WIDTH{1'b0}};
      else if (tmo_credit_ok) tmo_wait_reg <= count_up(tmo_wait_reg);
    end
  end

  // SCRUB: cycles of each pending SCRUB that could issue with no command
  // pending, counted only while it could issue in every cycle since it
  // became pending
  reg [WAIT_WIDTH-1:0] scrub_wait_reg [0:NUM_BANKS-1];
  reg [ NUM_BANKS-1:0] scrub_free_reg;

  always @(posedge clk) begin : l_scrub_monitor
    integer b;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (rst || !scrub_pending[b] || s_scrub_ready[b]) begin
        scrub_wait_reg[b] <= {WAIT_WIDTH{1'b0}};
        scrub_free_reg[b] <= 1'b1;
      end else begin
        scrub_wait_reg[b] <= count_up(scrub_wait_reg[b]);
        if (!scrub_can[b] || cmd_pending_reg) scrub_free_reg[b] <= 1'b0;
      end
    end
  end

  // the claims, each one expression
  always @* begin : l_claim
    integer b;
    if (started_reg && !rst) begin
      // A feedback record waits at most FB_LOSSES cycles for grant work and
      // maintenance operations together.
      if ((CLAIMS & 1) && t_at_issue) assert (fb_lost_reg + (t_lost ? 1'b1 : 1'b0) <= FB_LOSSES);
      // Grant work gets a bank contended by feedback at least once in
      // GRANT_LOSSES + 1 such cycles.
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if ((CLAIMS & 2) && contended[b])
          assert (grant_gets[b] || grant_lost_reg[b] < GRANT_LOSSES);
      end
      // A timeout operation issues within TMO_SHARE_WAIT + 1 cycles in which
      // it could, while no command is pending.
      if ((CLAIMS & 4) && tmo_pending_reg && tmo_can && !cmd_pending_reg)
        assert (tmo_issue || tmo_share_wait_reg < TMO_SHARE_WAIT);
      // A timeout operation issues within TMO_WAIT + 1 cycles with a
      // credit while no command is pending.
      if ((CLAIMS & 8) && tmo_pending_reg && tmo_credit_ok && !cmd_pending_reg)
        assert (tmo_issue || tmo_wait_reg < TMO_WAIT);
      // A SCRUB that could issue in every cycle since it became pending
      // issues before it is dropped.
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if ((CLAIMS & 16) && scrub_pending[b] && scrub_free_reg[b] && scrub_can[b] && !cmd_pending_reg)
          assert (s_scrub_ready[b] || scrub_wait_reg[b] < SCRUB_WAIT);
      end
    end
  end

  // the tracked record is a real one
  always @* begin
    if (started_reg) assume (track == track_reg);
  end

  always @* begin
    if (started_reg && !rst) begin
      cover (t_at_issue && fb_lost_reg == FB_LOSSES);
      cover (tmo_issue && tmo_share_wait_reg == TMO_SHARE_WAIT);
      cover (tmo_issue && tmo_wait_reg >= 64);
    end
  end

endmodule
