module lcc_store_issue #(
    parameter NUM_CONN     = 8192,
    parameter NUM_PATHS    = 16,
    parameter NUM_REQ      = 4096,
    parameter INSERT_DEPTH = 64
) (
    clk,
    rst,
    init_done,
    s_enq_valid,
    s_enq_ready,
    s_enq_conn,
    s_enq_length,
    s_enq_class,
    s_enq_node,
    s_fb_valid,
    s_fb_ready,
    s_fb_data,
    s_fb_behind,
    s_rel_valid,
    s_rel_ready,
    s_rel_node,
    cmd_pending,
    cmd_conn,
    tmo_pending,
    tmo_conn,
    tmo_credit_ok,
    s_scrub_valid,
    s_scrub_ready,
    s_scrub_urgent,
    s_scrub_addr,
    out_credit_ok,
    insert_free,
    fb_issue,
    fb_issue_bank,
    fb_issue_data,
    fb_issue_sequence,
    enq_issue,
    enq_issue_bank,
    enq_issue_entry,
    rel_issue,
    rel_issue_bank,
    rel_issue_node,
    cmd_issue,
    tmo_issue,
    scrub_issue,
    scrub_issue_bank,
    scrub_issue_addr,
    bank_rd_en,
    bank_rd_addr
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire s_enq_valid;
  output wire s_enq_ready;
  input wire [CONN_FIELD_WIDTH-1:0] s_enq_conn;
  input wire [LENGTH_WIDTH-1:0] s_enq_length;
  input wire [CLASS_WIDTH-1:0] s_enq_class;
  input wire [POOL_WIDTH-1:0] s_enq_node;
  input wire s_fb_valid;
  output wire s_fb_ready;
  input wire [159:0] s_fb_data;
  input wire s_fb_behind;
  input wire s_rel_valid;
  output wire s_rel_ready;
  input wire [NODE_WIDTH-1:0] s_rel_node;
  input wire cmd_pending;
  input wire [CONN_BITS-1:0] cmd_conn;
  input wire tmo_pending;
  input wire [CONN_BITS-1:0] tmo_conn;
  input wire tmo_credit_ok;
  input wire [NUM_BANKS-1:0] s_scrub_valid;
  output wire [NUM_BANKS-1:0] s_scrub_ready;
  input wire [NUM_BANKS-1:0] s_scrub_urgent;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] s_scrub_addr;
  input wire [1:0] out_credit_ok;
  input wire [$clog2(INSERT_DEPTH):0] insert_free;
  output reg fb_issue;
  output reg [BANK_WIDTH-1:0] fb_issue_bank;
  output wire [159:0] fb_issue_data;
  output wire [15:0] fb_issue_sequence;
  output reg enq_issue;
  output reg [BANK_WIDTH-1:0] enq_issue_bank;
  output wire [ENQ_ENTRY_WIDTH-1:0] enq_issue_entry;
  output reg rel_issue;
  output reg [BANK_WIDTH-1:0] rel_issue_bank;
  output wire [NODE_WIDTH-1:0] rel_issue_node;
  output reg cmd_issue;
  output reg tmo_issue;
  output reg scrub_issue;
  output reg [BANK_WIDTH-1:0] scrub_issue_bank;
  output wire [ADDR_WIDTH-1:0] scrub_issue_addr;
  output reg [NUM_BANKS-1:0] bank_rd_en;
  output reg [NUM_BANKS*ADDR_WIDTH-1:0] bank_rd_addr;

  // issue holds: stages within which a younger op of the same connection waits
  localparam HOLD_ENQ_BEHIND_REL = APPLY_STAGE - DATA_STAGE;
  localparam HOLD_REL_BEHIND_REL = APPLY_STAGE - DATA_STAGE;
  localparam HOLD_REL_BEHIND_FB = FB_PACE_STAGE - REL_PACE_STAGE;
  localparam HOLD_CMD = PACING_WRITE_STAGE;
  // A timeout operation writes the record at stage 6, so younger arrivals and
  // releases of its connection wait until it is past stage 4 and read its
  // values. Feedback reads every group that the operation changes late
  // enough to issue in the next cycle.
  localparam HOLD_BEHIND_MAINT = TIMEOUT_STAGE - DATA_STAGE;
  // the longest hold
  localparam HISTORY_DEPTH = HOLD_CMD;

  localparam CLIENT_DEPTH = 8;
  localparam CLIENT_INDEX_WIDTH = $clog2(CLIENT_DEPTH);
  localparam FB_QUEUE_DEPTH = 2;
  localparam FB_CANDIDATES = FB_QUEUE_DEPTH + 1;
  localparam FB_PICK_WIDTH = $clog2(FB_CANDIDATES);
  localparam INSERT_FB_RESERVE = 12;
  localparam CMD_SHARE_PERIOD = 16;
  localparam CMD_SHARE_LAST = CMD_SHARE_PERIOD - 1;
  localparam CMD_FB_HOLD_WAIT = 64;
  // A SCRUB's turn and a feedback record that keeps its bank can each delay a
  // timeout operation's take by a cycle, so it takes its bank after 13 cycles
  // to issue within 16.
  localparam TMO_SHARE_LAST = CMD_SHARE_PERIOD - 3;

  // issue history per bank
  reg                  history_valid_reg  [0:NUM_BANKS-1][1:HISTORY_DEPTH];
  reg [           1:0] history_type_reg   [0:NUM_BANKS-1][1:HISTORY_DEPTH];
  reg [ADDR_WIDTH-1:0] history_addr_reg   [0:NUM_BANKS-1][1:HISTORY_DEPTH];
  reg                  history_timeout_reg[0:NUM_BANKS-1][1:HISTORY_DEPTH];

  function automatic hold_needed;
    input [1:0] op_type;
    input [BANK_WIDTH-1:0] op_bank;
    input [ADDR_WIDTH-1:0] op_addr;
    integer age;
    integer limit;
    begin
      hold_needed = 1'b0;
      for (age = 1; age <= HISTORY_DEPTH; age = age + 1) begin
        limit = 0;
        if (op_type == TYPE_CMD) limit = HOLD_CMD;
        else if (op_type == TYPE_ENQ && history_type_reg[op_bank][age] == TYPE_REL)
          limit = HOLD_ENQ_BEHIND_REL;
        else if (op_type == TYPE_REL && history_type_reg[op_bank][age] == TYPE_REL)
          limit = HOLD_REL_BEHIND_REL;
        else if (op_type == TYPE_REL && history_type_reg[op_bank][age] == TYPE_FB)
          limit = HOLD_REL_BEHIND_FB;
        else if (history_timeout_reg[op_bank][age] && op_type != TYPE_FB) limit = HOLD_BEHIND_MAINT;
        if (history_valid_reg[op_bank][age] && history_addr_reg[op_bank][age] == op_addr && age <= limit) begin
          hold_needed = 1'b1;
        end
      end
    end
  endfunction

  // client queues
  reg [ENQ_ENTRY_WIDTH-1:0] enq_queue_reg[0:NUM_BANKS-1][0:CLIENT_DEPTH-1];
  reg [$clog2(CLIENT_DEPTH):0] enq_count_reg[0:NUM_BANKS-1];
  reg [$clog2(CLIENT_DEPTH)-1:0] enq_read_reg[0:NUM_BANKS-1];
  reg [$clog2(CLIENT_DEPTH)-1:0] enq_write_reg[0:NUM_BANKS-1];
  reg [NODE_WIDTH-1:0] rel_queue_reg[0:NUM_BANKS-1][0:CLIENT_DEPTH-1];
  reg [$clog2(CLIENT_DEPTH):0] rel_count_reg[0:NUM_BANKS-1];
  reg [$clog2(CLIENT_DEPTH)-1:0] rel_read_reg[0:NUM_BANKS-1];
  reg [$clog2(CLIENT_DEPTH)-1:0] rel_write_reg[0:NUM_BANKS-1];
  reg [159:0] fb_queue_reg[0:FB_QUEUE_DEPTH-1];
  reg [15:0] fb_queue_sequence_reg[0:FB_QUEUE_DEPTH-1];
  reg [FB_QUEUE_DEPTH-1:0] fb_queue_lost_reg;
  reg [$clog2(FB_QUEUE_DEPTH):0] fb_count_reg;
  reg [15:0] fb_accept_count_reg;
  reg enq_ready_reg;
  reg rel_ready_reg;
  reg fb_ready_reg;

  assign s_enq_ready = enq_ready_reg;
  assign s_rel_ready = rel_ready_reg;
  assign s_fb_ready  = fb_ready_reg;

  wire enq_accept_in = s_enq_valid && enq_ready_reg;
  wire rel_accept_in = s_rel_valid && rel_ready_reg;
  wire fb_accept_in = s_fb_valid && fb_ready_reg;
  wire fb_waits_behind = (s_fb_valid && !fb_ready_reg) || s_fb_behind;

  // credits
  wire insert_ok_fb = insert_free >= 3;
  wire insert_ok_grant = insert_free >= 3 + INSERT_FB_RESERVE;

  // candidates
  reg [NUM_BANKS-1:0] enq_can;
  reg [NUM_BANKS-1:0] rel_can;
  reg [NUM_BANKS-1:0] rel_held;
  reg [NUM_BANKS-1:0] rel_rotate;
  reg [FB_CANDIDATES-1:0] fb_valid;
  reg [159:0] fb_data[0:FB_CANDIDATES-1];
  reg [15:0] fb_sequence[0:FB_CANDIDATES-1];
  reg [FB_CANDIDATES-1:0] fb_lost;
  reg [FB_CANDIDATES-1:0] fb_ok;
  reg [FB_CANDIDATES-1:0] fb_in_range;
  reg [FB_PICK_WIDTH-1:0] fb_first;
  reg [FB_PICK_WIDTH-1:0] fb_pick;
  reg fb_pick_found;
  reg fb_cand_ok;
  reg fb_cand_lost;
  reg [BANK_WIDTH-1:0] fb_cand_bank;
  reg fb_cand_same_grant;
  reg fb_cand_yields;
  reg fb_cand_loses;
  reg [NUM_BANKS-1:0] fb_keeps;
  reg [NUM_BANKS-1:0] fb_wants;
  reg [NUM_BANKS-1:0] grant_needs;
  reg [NUM_BANKS-1:0] grant_lost_reg;
  reg [NUM_BANKS-1:0] cmd_taken;
  reg rel_first_reg;
  reg [1:0] enq_pointer_reg;
  reg [1:0] rel_pointer_reg;
  reg [3:0] cmd_share_reg;
  reg [3:0] tmo_share_reg;
  reg [6:0] tmo_wait_reg;
  wire [BANK_WIDTH-1:0] cmd_bank = cmd_conn[BANK_WIDTH-1:0];
  wire [BANK_WIDTH-1:0] tmo_bank = tmo_conn[BANK_WIDTH-1:0];
  wire tmo_can = tmo_pending && tmo_credit_ok && !hold_needed(
      TYPE_CMD, tmo_bank, tmo_conn[CONN_BITS-1:BANK_WIDTH]
  );

  // A command waits for the arrivals of its connection that were queued in
  // its bank when it came, since they may be older than the CMD_CTRL write by
  // more than the reordering window. Later arrivals wait for the command.
  reg [CLIENT_INDEX_WIDTH:0] cmd_enq_older_reg;
  reg cmd_started_reg;
  reg [6:0] cmd_wait_reg;
  wire cmd_fresh = cmd_pending && !cmd_started_reg;
  wire [CLIENT_INDEX_WIDTH:0] cmd_enq_older = cmd_fresh ? enq_count_reg[cmd_bank] : cmd_enq_older_reg;
  reg cmd_enq_before;
  always @* begin : l_cmd_enq_before
    integer k;
    reg [CLIENT_INDEX_WIDTH-1:0] index;
    cmd_enq_before = 1'b0;
    for (k = 0; k < CLIENT_DEPTH; k = k + 1) begin
      index = enq_read_reg[cmd_bank] + k[CLIENT_INDEX_WIDTH-1:0];
      if (k < cmd_enq_older &&
          enq_queue_reg[cmd_bank][index][0+:ADDR_WIDTH] == cmd_conn[CONN_BITS-1:BANK_WIDTH]) begin
        cmd_enq_before = 1'b1;
      end
    end
  end

  // An older arrival can be held back by the output, or behind a timeout
  // operation of the connection at the head of its bank queue.
  wire cmd_head_behind_tmo = tmo_pending && tmo_bank == cmd_bank &&
      enq_queue_reg[cmd_bank][enq_read_reg[cmd_bank]][0+:ADDR_WIDTH] ==
      tmo_conn[CONN_BITS-1:BANK_WIDTH];
  wire cmd_arrival_held = cmd_enq_before && (!out_credit_ok[0] || cmd_head_behind_tmo);

  // Feedback of the connection of a command that has waited CMD_FB_HOLD_WAIT
  // counted cycles stays at issue, and the command then takes its bank once
  // its older ops are done, so that the command start is bounded. Cycles in which
  // an older arrival is held back neither count nor hold feedback, since the
  // feedback cannot free an output place or speed a timeout operation, and a
  // hold through a stalled output would back up s_axis_fb for every
  // connection.
  wire cmd_holds_fb = cmd_pending && cmd_wait_reg == CMD_FB_HOLD_WAIT[6:0] && !cmd_arrival_held;

  wire cmd_can = cmd_pending && !cmd_enq_before && !hold_needed(
      TYPE_CMD, cmd_bank, cmd_conn[CONN_BITS-1:BANK_WIDTH]
  );

  // A queued record that has lost its bank once keeps it, so a forced take of
  // that bank waits for the cycle after the record issues.
  wire cmd_force = cmd_can && (cmd_share_reg == CMD_SHARE_LAST[3:0] || cmd_holds_fb) &&
      !fb_keeps[cmd_bank];
  wire tmo_holds_fb = tmo_pending && tmo_wait_reg == CMD_FB_HOLD_WAIT[6:0];
  // A timeout operation takes its bank only when no command takes one.
  wire tmo_due = tmo_can && !cmd_force && (tmo_share_reg == TMO_SHARE_LAST[3:0] || tmo_holds_fb);
  wire tmo_force = tmo_due && !fb_keeps[tmo_bank];

  // Grant work of the connection of a waiting command stays at issue, since
  // arrivals every few cycles would otherwise keep the command held forever.
  wire [NUM_BANKS-1:0] cmd_waits_in = {{(NUM_BANKS - 1) {1'b0}}, cmd_pending} << cmd_bank;
  wire [NUM_BANKS-1:0] tmo_waits_in = {{(NUM_BANKS - 1) {1'b0}}, tmo_pending} << tmo_bank;

  // A SCRUB waits like a command but holds nothing. One that has waited
  // half its window takes its bank, unless a command can issue.
  reg [NUM_BANKS-1:0] scrub_can;
  reg scrub_force;
  reg [BANK_WIDTH-1:0] scrub_force_bank;

  always @* begin : l_scrub_can
    integer b;
    scrub_force = 1'b0;
    scrub_force_bank = {BANK_WIDTH{1'b0}};
    for (b = NUM_BANKS - 1; b >= 0; b = b - 1) begin
      scrub_can[b] = s_scrub_valid[b] &&
          !hold_needed(TYPE_CMD, b[BANK_WIDTH-1:0], s_scrub_addr[b*ADDR_WIDTH+:ADDR_WIDTH]);
      if (scrub_can[b] && s_scrub_urgent[b] && !cmd_can && !fb_keeps[b]) begin
        scrub_force = 1'b1;
        scrub_force_bank = b[BANK_WIDTH-1:0];
      end
    end
  end

  // feedback candidates, oldest first
  always @* begin : l_fb_candidates
    integer c;
    for (c = 0; c < FB_QUEUE_DEPTH; c = c + 1) begin
      fb_valid[c] = c < fb_count_reg;
      fb_data[c] = fb_queue_reg[c];
      fb_sequence[c] = fb_queue_sequence_reg[c];
      fb_lost[c] = fb_queue_lost_reg[c];
    end
    fb_valid[FB_QUEUE_DEPTH] = fb_accept_in;
    fb_data[FB_QUEUE_DEPTH] = s_fb_data;
    fb_sequence[FB_QUEUE_DEPTH] = fb_accept_count_reg;
    fb_lost[FB_QUEUE_DEPTH] = 1'b0;
    fb_keeps = {NUM_BANKS{1'b0}};
    for (c = 0; c < FB_CANDIDATES; c = c + 1) begin
      // A record beyond NUM_CONN shares its low connection bits with an open
      // connection but is dropped at stage 1, so no command or timeout
      // operation holds it, and no operation waits for it.
      fb_in_range[c] = {1'b0, fb_data[c][CONN_FIELD_WIDTH-1:0]} < NUM_CONN[CONN_FIELD_WIDTH:0];
      fb_ok[c] = fb_valid[c] && insert_ok_fb &&
          !hold_needed(TYPE_FB, fb_data[c][BANK_WIDTH-1:0], fb_data[c][BANK_WIDTH+:ADDR_WIDTH]) &&
          !(cmd_holds_fb && fb_in_range[c] && fb_data[c][CONN_BITS-1:0] == cmd_conn) &&
          !(tmo_holds_fb && fb_in_range[c] && fb_data[c][CONN_BITS-1:0] == tmo_conn);
      if (fb_ok[c] && fb_lost[c]) fb_keeps[fb_data[c][BANK_WIDTH-1:0]] = 1'b1;
    end
  end

  // When a timeout operation and a SCRUB have both waited long enough to
  // take a bank, only the one whose turn it is takes one. One that took its
  // bank goes ahead of the other, so that no taken bank is left idle. A
  // timeout operation due to take a bank that a record keeps contends as if
  // it lost, so that a SCRUB going in its place hands the turn to it.
  reg  scrub_first_reg;
  reg  maint_contest;
  wire tmo_takes = tmo_force && !(scrub_force && scrub_first_reg);
  wire scrub_takes = scrub_force && !(tmo_force && !scrub_first_reg);

  function automatic one_bank;
    input [NUM_BANKS-1:0] banks;
    begin
      one_bank = banks != {NUM_BANKS{1'b0}} && (banks & (banks - 1'b1)) == {NUM_BANKS{1'b0}};
    end
  endfunction

  // grant ops that can issue together on the given free banks
  function automatic [1:0] grant_issues;
    input [NUM_BANKS-1:0] enq_banks;
    input [NUM_BANKS-1:0] rel_banks;
    begin
      if (enq_banks != 0 && rel_banks != 0 && !(enq_banks == rel_banks && one_bank(
              enq_banks
          ))) begin
        grant_issues = 2'd2;
      end else if ((enq_banks | rel_banks) != 0) begin
        grant_issues = 2'd1;
      end else begin
        grant_issues = 2'd0;
      end
    end
  endfunction

  reg [ENQ_ENTRY_WIDTH-1:0] enq_head[0:NUM_BANKS-1];
  reg [NODE_WIDTH-1:0] rel_head[0:NUM_BANKS-1];

  // grant ops and the maintenance op on the banks left by feedback and the
  // forced maintenance op
  localparam PICKS_WIDTH = 3 * BANK_WIDTH + 6;
  reg [PICKS_WIDTH-1:0] picks;
  reg [PICKS_WIDTH-1:0] picks_without_feedback;
  reg [PICKS_WIDTH-1:0] picks_with_feedback[0:NUM_BANKS-1];

  function automatic [PICKS_WIDTH-1:0] grant_and_maint_picks;
    input [NUM_BANKS-1:0] taken;
    integer b;
    integer c;
    integer k;
    reg [NUM_BANKS-1:0] bank_taken;
    reg [NUM_BANKS-1:0] rel_free;
    reg [NUM_BANKS-1:0] enq_free;
    reg [BANK_WIDTH-1:0] pick_bank;
    reg enq_pick;
    reg [BANK_WIDTH-1:0] enq_pick_bank;
    reg rel_pick;
    reg [BANK_WIDTH-1:0] rel_pick_bank;
    reg cmd_pick;
    reg tmo_want;
    reg scrub_want;
    reg [BANK_WIDTH-1:0] scrub_pick_bank;
    reg contest;
    reg tmo_pick;
    reg scrub_pick;
    begin
      bank_taken = taken;
      // The grant client that picks first leaves the other one its only free
      // bank whenever it has another, so that both issue.
      rel_free   = rel_can & ~bank_taken;
      enq_free   = enq_can & ~bank_taken;
      if (rel_first_reg && one_bank(enq_free) && (rel_free & ~enq_free) != 0) begin
        rel_free = rel_free & ~enq_free;
      end
      if (!rel_first_reg && one_bank(rel_free) && (enq_free & ~rel_free) != 0) begin
        enq_free = enq_free & ~rel_free;
      end
      enq_pick = 1'b0;
      enq_pick_bank = {BANK_WIDTH{1'b0}};
      rel_pick = 1'b0;
      rel_pick_bank = {BANK_WIDTH{1'b0}};
      for (k = 0; k < 2; k = k + 1) begin
        if ((k == 0) == rel_first_reg) begin
          for (c = NUM_BANKS - 1; c >= 0; c = c - 1) begin
            pick_bank = c[BANK_WIDTH-1:0] + rel_pointer_reg;
            if (rel_free[pick_bank] && !bank_taken[pick_bank]) begin
              rel_pick = 1'b1;
              rel_pick_bank = pick_bank;
            end
          end
          if (rel_pick) bank_taken[rel_pick_bank] = 1'b1;
        end else begin
          for (c = NUM_BANKS - 1; c >= 0; c = c - 1) begin
            pick_bank = c[BANK_WIDTH-1:0] + enq_pointer_reg;
            if (enq_free[pick_bank] && !bank_taken[pick_bank]) begin
              enq_pick = 1'b1;
              enq_pick_bank = pick_bank;
            end
          end
          if (enq_pick) bank_taken[enq_pick_bank] = 1'b1;
        end
      end
      cmd_pick = cmd_can && (cmd_force || !bank_taken[cmd_bank]);
      // one maintenance op a cycle, a command first
      tmo_want = tmo_can && (tmo_takes || !bank_taken[tmo_bank]);
      scrub_want = scrub_takes;
      scrub_pick_bank = scrub_force_bank;
      for (b = NUM_BANKS - 1; b >= 0; b = b - 1) begin
        if (!scrub_takes && scrub_can[b] && !bank_taken[b]) begin
          scrub_want = 1'b1;
          scrub_pick_bank = b[BANK_WIDTH-1:0];
        end
      end
      contest = !cmd_pick && (tmo_want || tmo_due) && (scrub_want || scrub_force);
      tmo_pick = !cmd_pick && tmo_want &&
          !(scrub_want && (scrub_takes || (!tmo_takes && scrub_first_reg)));
      scrub_pick = !cmd_pick && scrub_want && !tmo_pick;
      grant_and_maint_picks = {
        enq_pick,
        enq_pick_bank,
        rel_pick,
        rel_pick_bank,
        cmd_pick,
        scrub_pick_bank,
        contest,
        tmo_pick,
        scrub_pick
      };
    end
  endfunction

  always @* begin : l_issue
    integer b;
    integer c;
    reg [1:0] grant_best;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      enq_head[b] = enq_queue_reg[b][enq_read_reg[b]];
      rel_head[b] = rel_queue_reg[b][rel_read_reg[b]];
      enq_can[b] = init_done && enq_count_reg[b] != 0 && out_credit_ok[0] && insert_ok_grant &&
          !hold_needed(TYPE_ENQ, b[BANK_WIDTH-1:0], enq_head[b][0+:ADDR_WIDTH]) &&
          !(cmd_waits_in[b] && cmd_enq_older == 0 &&
            enq_head[b][0+:ADDR_WIDTH] == cmd_conn[CONN_BITS-1:BANK_WIDTH]) &&
          !(tmo_waits_in[b] && enq_head[b][0+:ADDR_WIDTH] == tmo_conn[CONN_BITS-1:BANK_WIDTH]);
      rel_held[b] = hold_needed(TYPE_REL, b[BANK_WIDTH-1:0], rel_head[b][BANK_WIDTH+:ADDR_WIDTH]) ||
          (cmd_waits_in[b] && rel_head[b][BANK_WIDTH+:ADDR_WIDTH] == cmd_conn[
           CONN_BITS-1:BANK_WIDTH]) || (tmo_waits_in[b] && rel_head[b][BANK_WIDTH+:ADDR_WIDTH] ==
                                        tmo_conn[CONN_BITS-1:BANK_WIDTH]);
      // A queued feedback record may have waited past the point from which a
      // release of its connection must see it applied, so the release waits.
      for (c = 0; c < FB_QUEUE_DEPTH; c = c + 1) begin
        if (c < fb_count_reg && fb_queue_reg[c][BANK_WIDTH-1:0] == b[BANK_WIDTH-1:0] &&
            fb_queue_reg[c][BANK_WIDTH+:ADDR_WIDTH] == rel_head[b][BANK_WIDTH+:ADDR_WIDTH]) begin
          rel_held[b] = 1'b1;
        end
      end
      rel_can[b] = init_done && rel_count_reg[b] != 0 && out_credit_ok[1] && insert_ok_grant &&
          !rel_held[b];
      // A held head goes to the back so that releases of other connections
      // pass it. Releases need no order between connections.
      rel_rotate[b] = init_done && rel_count_reg[b] > 1 && rel_held[b];
    end
    // banks taken by a forced maintenance op
    cmd_taken = ({{(NUM_BANKS - 1) {1'b0}}, cmd_force} << cmd_bank) |
        ({{(NUM_BANKS - 1) {1'b0}}, tmo_takes} << tmo_bank) |
        ({{(NUM_BANKS - 1) {1'b0}}, scrub_takes} << scrub_force_bank);
    // grant work needs a bank that it cannot issue as many ops without
    grant_best = grant_issues(enq_can & ~cmd_taken, rel_can & ~cmd_taken);
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      grant_needs[b] = grant_issues(enq_can & ~cmd_taken & ~(1 << b),
                                    rel_can & ~cmd_taken & ~(1 << b)) < grant_best;
    end
    fb_wants = {NUM_BANKS{1'b0}};
    fb_first = {FB_PICK_WIDTH{1'b0}};
    fb_pick = {FB_PICK_WIDTH{1'b0}};
    fb_pick_found = 1'b0;
    for (c = FB_CANDIDATES - 1; c >= 0; c = c - 1) begin
      if (fb_ok[c]) begin
        fb_wants[fb_data[c][BANK_WIDTH-1:0]] = 1'b1;
        fb_first = c[FB_PICK_WIDTH-1:0];
      end
      if (fb_ok[c] && !cmd_taken[fb_data[c][BANK_WIDTH-1:0]]) begin
        fb_pick = c[FB_PICK_WIDTH-1:0];
        fb_pick_found = 1'b1;
      end
    end
    // A held record lets records of other connections pass. Only the oldest
    // record that could issue gives a needed bank to grant work, when grant
    // work lost the last conflict there, and no feedback issues in that
    // cycle, so that the bank stays free for grant work. A record with
    // another one behind it never gives up its bank, so that the wait does
    // not pass on to the record behind. That includes a record held on s_fb
    // while the port is stopped and a second one in the intake skid, since
    // both have passed the s_axis_fb handshake. A record loses its bank once
    // at most, to grant work or to a forced maintenance op, and keeps it
    // against every client after that.
    fb_cand_ok = |fb_ok;
    fb_cand_lost = fb_lost[fb_first];
    fb_cand_bank = fb_data[fb_first][BANK_WIDTH-1:0];
    fb_cand_same_grant =
        enq_head[fb_cand_bank][0+:ADDR_WIDTH] == fb_data[fb_first][BANK_WIDTH+:ADDR_WIDTH] ||
        rel_head[fb_cand_bank][BANK_WIDTH+:ADDR_WIDTH] == fb_data[fb_first][BANK_WIDTH+:ADDR_WIDTH];
    fb_cand_yields = fb_cand_ok && !fb_cand_lost && !fb_cand_same_grant &&
        (fb_valid & ~({{(FB_CANDIDATES - 1) {1'b0}}, 1'b1} << fb_first)) == {FB_CANDIDATES{1'b0}} &&
        !fb_waits_behind && grant_needs[fb_cand_bank] && grant_lost_reg[fb_cand_bank];
    fb_cand_loses = fb_cand_yields || (fb_cand_ok && cmd_taken[fb_cand_bank]);
    fb_issue = fb_pick_found && !fb_cand_yields;
    fb_issue_bank = fb_data[fb_pick][BANK_WIDTH-1:0];
    // The grant and maintenance picks are made for each bank that feedback
    // may take, beside the feedback decision, and the one that matches it
    // is kept.
    picks_without_feedback = grant_and_maint_picks(cmd_taken);
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      picks_with_feedback[b] = grant_and_maint_picks(cmd_taken | (1 << b));
    end
    picks = fb_issue ? picks_with_feedback[fb_issue_bank] : picks_without_feedback;
    {enq_issue, enq_issue_bank, rel_issue, rel_issue_bank, cmd_issue,
     scrub_issue_bank, maint_contest, tmo_issue, scrub_issue} = picks;
  end

  assign scrub_issue_addr = s_scrub_addr[scrub_issue_bank*ADDR_WIDTH+:ADDR_WIDTH];
  assign s_scrub_ready = {{(NUM_BANKS - 1) {1'b0}}, scrub_issue} << scrub_issue_bank;

  // issued ops
  assign enq_issue_entry = enq_head[enq_issue_bank];
  assign rel_issue_node = rel_head[rel_issue_bank];
  assign fb_issue_data = fb_data[fb_pick];
  assign fb_issue_sequence = fb_sequence[fb_pick];

  // client queue and arbitration state
  always @(posedge clk) begin : l_client
    integer b;
    if (rst) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        enq_count_reg[b] <= 0;
        enq_read_reg[b]  <= 0;
        enq_write_reg[b] <= 0;
        rel_count_reg[b] <= 0;
        rel_read_reg[b]  <= 0;
        rel_write_reg[b] <= 0;
      end
      fb_count_reg        <= 0;
      fb_accept_count_reg <= 16'd0;
      enq_ready_reg       <= 1'b0;
      rel_ready_reg       <= 1'b0;
      fb_ready_reg        <= 1'b0;
      grant_lost_reg      <= {NUM_BANKS{1'b0}};
      rel_first_reg       <= 1'b1;
      enq_pointer_reg     <= 2'd0;
      rel_pointer_reg     <= 2'd0;
      cmd_share_reg       <= 4'd0;
      cmd_wait_reg        <= 7'd0;
      cmd_started_reg     <= 1'b0;
      cmd_enq_older_reg   <= 0;
      tmo_share_reg       <= 4'd0;
      tmo_wait_reg        <= 7'd0;
      scrub_first_reg     <= 1'b0;
    end else begin : l_queues
      reg [$clog2(CLIENT_DEPTH):0] count_next;
      reg all_enq_room;
      reg all_rel_room;
      reg [$clog2(CLIENT_DEPTH)-1:0] rel_write_index;
      reg [$clog2(FB_QUEUE_DEPTH):0] fb_next;
      reg fb_kept_ok;
      all_enq_room = 1'b1;
      all_rel_room = 1'b1;
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        count_next = enq_count_reg[b];
        if (enq_accept_in && s_enq_conn[BANK_WIDTH-1:0] == b[BANK_WIDTH-1:0]) begin
          enq_queue_reg[b][enq_write_reg[b]] <= {
            s_enq_node, s_enq_class, s_enq_length, s_enq_conn[CONN_BITS-1:BANK_WIDTH]
          };
          enq_write_reg[b] <= enq_write_reg[b] + 1'b1;
          count_next = count_next + 1'b1;
        end
        if (enq_issue && enq_issue_bank == b[BANK_WIDTH-1:0]) begin
          enq_read_reg[b] <= enq_read_reg[b] + 1'b1;
          count_next = count_next - 1'b1;
        end
        enq_count_reg[b] <= count_next;
        if (count_next >= CLIENT_DEPTH) all_enq_room = 1'b0;
        count_next = rel_count_reg[b];
        rel_write_index = rel_write_reg[b];
        if (rel_accept_in && s_rel_node[BANK_WIDTH-1:0] == b[BANK_WIDTH-1:0]) begin
          rel_queue_reg[b][rel_write_index] <= s_rel_node;
          rel_write_index = rel_write_index + 1'b1;
          count_next = count_next + 1'b1;
        end
        if (rel_rotate[b]) begin
          rel_queue_reg[b][rel_write_index] <= rel_head[b];
          rel_write_index = rel_write_index + 1'b1;
          rel_read_reg[b] <= rel_read_reg[b] + 1'b1;
        end
        rel_write_reg[b] <= rel_write_index;
        if (rel_issue && rel_issue_bank == b[BANK_WIDTH-1:0]) begin
          rel_read_reg[b] <= rel_read_reg[b] + 1'b1;
          count_next = count_next - 1'b1;
        end
        rel_count_reg[b] <= count_next;
        if (count_next >= CLIENT_DEPTH) all_rel_room = 1'b0;
        if (grant_needs[b] && fb_issue && fb_issue_bank == b[BANK_WIDTH-1:0]) begin
          grant_lost_reg[b] <= 1'b1;
        end else if (grant_needs[b] && fb_wants[b]) begin
          grant_lost_reg[b] <= 1'b0;
        end
      end
      enq_ready_reg <= init_done && all_enq_room;
      rel_ready_reg <= init_done && all_rel_room;
      // records that did not issue stay queued, oldest first
      fb_next = 0;
      fb_kept_ok = 1'b0;
      for (b = 0; b < FB_CANDIDATES; b = b + 1) begin
        if (fb_valid[b] && !(fb_issue && fb_pick == b[FB_PICK_WIDTH-1:0])) begin
          fb_queue_reg[fb_next[0]] <= fb_data[b];
          fb_queue_sequence_reg[fb_next[0]] <= fb_sequence[b];
          fb_queue_lost_reg[fb_next[0]] <=
              fb_lost[b] || (fb_cand_loses && fb_first == b[FB_PICK_WIDTH-1:0]);
          fb_next = fb_next + 1'b1;
          if (fb_ok[b]) fb_kept_ok = 1'b1;
        end
      end
      fb_count_reg <= fb_next;
      // A record that lost its bank for a cycle stops s_fb, so that the wait
      // stays ahead of the s_axis_fb handshake. Only records held behind a
      // command, a timeout operation or insert credit let another one in.
      fb_ready_reg <= init_done && fb_next < FB_QUEUE_DEPTH && !fb_kept_ok;
      if (fb_accept_in) fb_accept_count_reg <= fb_accept_count_reg + 1'b1;
      if ((enq_issue || rel_issue) && (|(enq_can & ~(1 << enq_issue_bank))) && (|rel_can)) begin
        rel_first_reg <= !rel_first_reg;
      end
      if (enq_issue) enq_pointer_reg <= enq_issue_bank + 1'b1;
      if (rel_issue) rel_pointer_reg <= rel_issue_bank + 1'b1;
      if (cmd_issue || !cmd_pending) cmd_share_reg <= 4'd0;
      else if (cmd_can && cmd_share_reg != CMD_SHARE_LAST[3:0])
        cmd_share_reg <= cmd_share_reg + 1'b1;
      cmd_enq_older_reg <= cmd_enq_older -
          {{CLIENT_INDEX_WIDTH{1'b0}}, enq_issue && enq_issue_bank == cmd_bank && cmd_enq_older != 0};
      cmd_started_reg <= cmd_pending && !cmd_issue;
      if (cmd_issue || !cmd_pending) cmd_wait_reg <= 7'd0;
      else if (cmd_wait_reg != CMD_FB_HOLD_WAIT[6:0] && !cmd_arrival_held)
        cmd_wait_reg <= cmd_wait_reg + 1'b1;
      if (tmo_issue || !tmo_pending) tmo_share_reg <= 4'd0;
      else if (tmo_can && tmo_share_reg != TMO_SHARE_LAST[3:0])
        tmo_share_reg <= tmo_share_reg + 1'b1;
      // Only waits behind ops of its connection count towards holding its
      // feedback. A timeout operation short of credits holds nothing.
      if (tmo_issue || !tmo_pending) tmo_wait_reg <= 7'd0;
      else if (!tmo_holds_fb && tmo_credit_ok) tmo_wait_reg <= tmo_wait_reg + 1'b1;
      if (maint_contest) scrub_first_reg <= tmo_issue;
    end
  end

  // history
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
      history_valid_reg[b][1]   <= 1'b0;
      history_timeout_reg[b][1] <= tmo_issue && tmo_bank == b[BANK_WIDTH-1:0];
      if (fb_issue && fb_issue_bank == b[BANK_WIDTH-1:0]) begin
        history_valid_reg[b][1] <= fb_in_range[fb_pick];
        history_type_reg[b][1]  <= TYPE_FB;
        history_addr_reg[b][1]  <= fb_issue_data[BANK_WIDTH+:ADDR_WIDTH];
      end
      if (enq_issue && enq_issue_bank == b[BANK_WIDTH-1:0]) begin
        history_valid_reg[b][1] <= 1'b1;
        history_type_reg[b][1]  <= TYPE_ENQ;
        history_addr_reg[b][1]  <= enq_issue_entry[0+:ADDR_WIDTH];
      end
      if (rel_issue && rel_issue_bank == b[BANK_WIDTH-1:0]) begin
        history_valid_reg[b][1] <= 1'b1;
        history_type_reg[b][1]  <= TYPE_REL;
        history_addr_reg[b][1]  <= rel_issue_node[BANK_WIDTH+:ADDR_WIDTH];
      end
      if (cmd_issue && cmd_bank == b[BANK_WIDTH-1:0]) begin
        history_valid_reg[b][1] <= 1'b1;
        history_type_reg[b][1]  <= TYPE_CMD;
        history_addr_reg[b][1]  <= cmd_conn[CONN_BITS-1:BANK_WIDTH];
      end
      if (scrub_issue && scrub_issue_bank == b[BANK_WIDTH-1:0]) begin
        history_valid_reg[b][1] <= 1'b1;
        history_type_reg[b][1]  <= TYPE_CMD;
        history_addr_reg[b][1]  <= scrub_issue_addr;
      end
      if (tmo_issue && tmo_bank == b[BANK_WIDTH-1:0]) begin
        history_valid_reg[b][1] <= 1'b1;
        history_type_reg[b][1]  <= TYPE_CMD;
        history_addr_reg[b][1]  <= tmo_conn[CONN_BITS-1:BANK_WIDTH];
      end
      if (rst) begin
        for (s = 1; s <= HISTORY_DEPTH; s = s + 1) begin
          history_valid_reg[b][s] <= 1'b0;
        end
      end
    end
  end

  // bank read port
  always @* begin : l_bank_read
    integer b;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      bank_rd_en[b] = 1'b0;
      bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] = {ADDR_WIDTH{1'b0}};
      if (fb_issue && fb_issue_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] = 1'b1;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] = fb_issue_data[BANK_WIDTH+:ADDR_WIDTH];
      end
      if (enq_issue && enq_issue_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] = 1'b1;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] = enq_issue_entry[0+:ADDR_WIDTH];
      end
      if (rel_issue && rel_issue_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] = 1'b1;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] = rel_issue_node[BANK_WIDTH+:ADDR_WIDTH];
      end
      if (cmd_issue && cmd_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] = 1'b1;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] = cmd_conn[CONN_BITS-1:BANK_WIDTH];
      end
      if (scrub_issue && scrub_issue_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] = 1'b1;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] = scrub_issue_addr;
      end
      if (tmo_issue && tmo_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] = 1'b1;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] = tmo_conn[CONN_BITS-1:BANK_WIDTH];
      end
    end
  end

endmodule
