module lcc_issue_pick #(
    parameter NUM_CONN     = 8192,
    parameter NUM_PATHS    = 16,
    parameter NUM_REQ      = 4096,
    parameter INSERT_DEPTH = 64
) (
    clk,
    rst,
    init_done,
    s_fb_valid,
    s_fb_ready,
    s_fb_data,
    s_fb_behind,
    s_fb_hold,
    enq_credit_one,
    enq_credit_two,
    rel_credit_one,
    rel_credit_two,
    tmo_credit_ok,
    insert_free,
    enq_next,
    enq_next_valid,
    enq_next_hold,
    rel_next,
    rel_next_valid,
    rel_next_hold,
    cmd_enq_older,
    intake_earlier,
    cmd_conn,
    tmo_pending,
    tmo_conn,
    cmd_head_behind_tmo,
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
    tmo_holds_fb,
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
    rel_rotate,
    cmd_issue,
    tmo_issue,
    scrub_issue,
    scrub_issue_bank,
    scrub_issue_addr,
    op_valid,
    op_type,
    op_timeout,
    bank_rd_en,
    bank_rd_addr
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"
  `include "lcc_issue_defs.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire s_fb_valid;
  output wire s_fb_ready;
  input wire [159:0] s_fb_data;
  input wire s_fb_behind;
  // stops the s_axis_fb handshake in front of the intake skid for a cycle
  output wire s_fb_hold;
  // Output credits for an op picked now, which reserves in the next cycle:
  // room for one, and for two when the op issuing now reserves as well.
  input wire enq_credit_one;
  input wire enq_credit_two;
  input wire rel_credit_one;
  input wire rel_credit_two;
  input wire tmo_credit_ok;
  // free insert credits after the ops issuing now
  input wire [$clog2(INSERT_DEPTH):0] insert_free;
  // the two front entries of each queue and their holds, for the next cycle
  input wire [2*NUM_BANKS*ENQ_ENTRY_WIDTH-1:0] enq_next;
  input wire [2*NUM_BANKS-1:0] enq_next_valid;
  input wire [2*NUM_BANKS-1:0] enq_next_hold;
  input wire [2*NUM_BANKS*NODE_WIDTH-1:0] rel_next;
  input wire [2*NUM_BANKS-1:0] rel_next_valid;
  input wire [2*NUM_BANKS-1:0] rel_next_hold;
  input wire [CLIENT_COUNT_WIDTH-1:0] cmd_enq_older;
  // a request of the command's connection taken before it is still in the
  // intake
  input wire intake_earlier;
  input wire [CONN_BITS-1:0] cmd_conn;
  input wire tmo_pending;
  input wire [CONN_BITS-1:0] tmo_conn;
  output reg cmd_head_behind_tmo;
  // the maintenance op chosen in the cycle before
  input wire m_valid;
  input wire [1:0] m_kind;
  input wire [BANK_WIDTH-1:0] m_bank;
  input wire [ADDR_WIDTH-1:0] m_addr;
  input wire m_takes_fb;
  input wire cmd_cand_valid;
  input wire [CONN_BITS-1:0] cmd_cand_conn;
  input wire cmd_holds_fb;
  input wire tmo_cand_valid;
  input wire [CONN_BITS-1:0] tmo_cand_conn;
  input wire tmo_holds_fb;
  // the ops issuing in this cycle, from registers
  output reg fb_issue;
  output reg [BANK_WIDTH-1:0] fb_issue_bank;
  output reg [159:0] fb_issue_data;
  output reg [15:0] fb_issue_sequence;
  output reg enq_issue;
  output reg [BANK_WIDTH-1:0] enq_issue_bank;
  output reg [ENQ_ENTRY_WIDTH-1:0] enq_issue_entry;
  output reg rel_issue;
  output reg [BANK_WIDTH-1:0] rel_issue_bank;
  output reg [NODE_WIDTH-1:0] rel_issue_node;
  output reg [NUM_BANKS-1:0] rel_rotate;
  output reg cmd_issue;
  output reg tmo_issue;
  output reg scrub_issue;
  output reg [BANK_WIDTH-1:0] scrub_issue_bank;
  output reg [ADDR_WIDTH-1:0] scrub_issue_addr;
  // per bank, whether the op enters the issue history, its type and whether
  // it is a timeout operation
  output reg [NUM_BANKS-1:0] op_valid;
  output reg [2*NUM_BANKS-1:0] op_type;
  output reg [NUM_BANKS-1:0] op_timeout;
  output reg [NUM_BANKS-1:0] bank_rd_en;
  output reg [NUM_BANKS*ADDR_WIDTH-1:0] bank_rd_addr;

  localparam FB_QUEUE_DEPTH = 2;
  localparam FB_CANDIDATES = FB_QUEUE_DEPTH + 1;
  localparam FB_PICK_WIDTH = $clog2(FB_CANDIDATES);
  localparam INSERT_FB_RESERVE = 12;
  localparam AGE_WIDTH = 2;
  localparam [AGE_WIDTH-1:0] AGE_LAST = {AGE_WIDTH{1'b1}};
  localparam NO_BANK = NUM_BANKS;

  // The excuse and loss rules of the feedback candidates and the queue's
  // write index are written out for two queued records, so any other depth
  // is refused.
  generate
    if (FB_QUEUE_DEPTH != 2) begin : g_fb_queue_depth_refused
      $error("lcc_issue_pick: FB_QUEUE_DEPTH must be 2");
    end
  endgenerate

  // grant candidates: the two front entries of each queue
  reg [ENQ_ENTRY_WIDTH-1:0] enq_cand_reg[0:NUM_BANKS-1][0:1];
  reg [1:0] enq_cand_valid_reg[0:NUM_BANKS-1];
  reg [1:0] enq_cand_hold_reg[0:NUM_BANKS-1];
  reg [NODE_WIDTH-1:0] rel_cand_reg[0:NUM_BANKS-1][0:1];
  reg [1:0] rel_cand_valid_reg[0:NUM_BANKS-1];
  reg [1:0] rel_cand_hold_reg[0:NUM_BANKS-1];

  // feedback queue, oldest first, and whether each record is of the
  // connection of the command or timeout operation candidate
  reg [159:0] fb_queue_reg[0:FB_QUEUE_DEPTH-1];
  reg [15:0] fb_queue_sequence_reg[0:FB_QUEUE_DEPTH-1];
  // Cycles since the s_axis_fb handshake, at most AGE_LAST, of each queued
  // record and of the records on s_fb and in the skid's second entry.
  reg [AGE_WIDTH-1:0] fb_queue_age_reg[0:FB_QUEUE_DEPTH-1];
  reg [AGE_WIDTH-1:0] fb_port_age_reg;
  reg [AGE_WIDTH-1:0] fb_skid_age_reg;
  // records that lost their bank, records held at issue behind a command,
  // a timeout operation or insert credit, and records excused from the
  // latency bound because a held record no younger than them issued after
  // their handshake, or has yet to issue
  reg [FB_QUEUE_DEPTH-1:0] fb_queue_lost_reg;
  reg [FB_QUEUE_DEPTH-1:0] fb_queue_held_reg;
  reg [FB_QUEUE_DEPTH-1:0] fb_queue_excused_reg;
  reg fb_issue_held;
  reg [FB_QUEUE_DEPTH-1:0] fb_queue_cmd_reg;
  reg [FB_QUEUE_DEPTH-1:0] fb_queue_tmo_reg;
  reg [$clog2(FB_QUEUE_DEPTH):0] fb_count_reg;
  reg [15:0] fb_accept_count_reg;
  reg fb_ready_reg;
  reg fb_hold_reg;
  // whether the record on s_fb and the one in the second entry of the
  // intake skid are excused
  reg fb_port_excused_reg;
  reg fb_skid_excused_reg;

  reg [NUM_BANKS-1:0] grant_lost_reg;
  reg rel_first_reg;
  reg [1:0] enq_pointer_reg;
  reg [1:0] rel_pointer_reg;

  assign s_fb_ready = fb_ready_reg;
  assign s_fb_hold  = fb_hold_reg;

  wire fb_accept_in = s_fb_valid && fb_ready_reg;
  wire insert_ok_fb = insert_free >= 3;
  wire insert_ok_grant = insert_free >= 3 + INSERT_FB_RESERVE;
  wire enq_credit = enq_credit_one && (!enq_issue || enq_credit_two);
  wire rel_credit = rel_credit_one && (!rel_issue || rel_credit_two);

  function automatic in_range;
    input [CONN_FIELD_WIDTH-1:0] conn;
    begin
      in_range = {1'b0, conn} < NUM_CONN[CONN_FIELD_WIDTH:0];
    end
  endfunction

  // whether the op issuing now in the bank holds a younger op of the given
  // type and entry that would issue in the next cycle
  function automatic behind_issue;
    input [1:0] younger_type;
    input [BANK_WIDTH-1:0] bank;
    input [ADDR_WIDTH-1:0] addr;
    begin
      behind_issue = op_valid[bank] && bank_rd_addr[bank*ADDR_WIDTH+:ADDR_WIDTH] == addr &&
          hold_limit(younger_type, op_type[2*bank+:2], op_timeout[bank]) != 5'd0;
    end
  endfunction

  // grant candidates of this cycle: the front entry, or the second one when
  // the front one issues or rotates now
  reg [NUM_BANKS-1:0] enq_ok;
  reg [NUM_BANKS-1:0] rel_ok;
  reg [NUM_BANKS-1:0] rel_held;
  reg [NUM_BANKS-1:0] rel_rotate_next;
  reg [ENQ_ENTRY_WIDTH-1:0] enq_head[0:NUM_BANKS-1];
  reg [NODE_WIDTH-1:0] rel_head[0:NUM_BANKS-1];

  always @* begin : l_grant_candidates
    integer b;
    integer c;
    reg skip;
    reg valid;
    reg hold;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      skip = enq_issue && enq_issue_bank == b[BANK_WIDTH-1:0];
      enq_head[b] = enq_cand_reg[b][skip];
      valid = enq_cand_valid_reg[b][skip];
      hold = enq_cand_hold_reg[b][skip] ||
          behind_issue(TYPE_ENQ, b[BANK_WIDTH-1:0], enq_head[b][0+:ADDR_WIDTH]) ||
          // later arrivals wait for a waiting command of their connection
          (cmd_cand_valid && cmd_cand_conn == {enq_head[b][0+:ADDR_WIDTH], b[BANK_WIDTH-1:0]} &&
           {{(CLIENT_COUNT_WIDTH - 1) {1'b0}}, skip} >= cmd_enq_older) ||
          (tmo_cand_valid && tmo_cand_conn == {enq_head[b][0+:ADDR_WIDTH], b[BANK_WIDTH-1:0]});
      enq_ok[b] = init_done && valid && enq_credit && insert_ok_grant && !hold;
      skip = (rel_issue && rel_issue_bank == b[BANK_WIDTH-1:0]) || rel_rotate[b];
      rel_head[b] = rel_cand_reg[b][skip];
      valid = rel_cand_valid_reg[b][skip];
      // Releases wait for a command of their connection only once the
      // intake holds no earlier request of it, since such a request may wait
      // for the pool node that one of them frees.
      rel_held[b] = rel_cand_hold_reg[b][skip] ||
          behind_issue(TYPE_REL, b[BANK_WIDTH-1:0], rel_head[b][BANK_WIDTH+:ADDR_WIDTH]) ||
          (cmd_cand_valid && !intake_earlier && cmd_cand_conn == rel_head[b][CONN_BITS-1:0]) ||
          (tmo_cand_valid && tmo_cand_conn == rel_head[b][CONN_BITS-1:0]);
      // A queued feedback record may have waited past the point from which
      // a release of its connection must see it applied, so the release
      // waits.
      for (c = 0; c < FB_QUEUE_DEPTH; c = c + 1) begin
        if (c < fb_count_reg && fb_queue_reg[c][CONN_BITS-1:0] == rel_head[b][CONN_BITS-1:0]) begin
          rel_held[b] = 1'b1;
        end
      end
      rel_ok[b] = init_done && valid && rel_credit && insert_ok_grant && !rel_held[b];
      // A held head goes to the back so that releases of other connections
      // pass it. Releases need no order between connections.
      rel_rotate_next[b] = init_done && !skip && rel_held[b] && rel_cand_valid_reg[b][1];
    end
  end

  // An earlier ENQ of a command's connection waits behind a timeout
  // operation of its own connection at the head of the bank's queue. This is
  // judged for the command and timeout operation candidates and the queue
  // front of the next cycle.
  wire head_behind_tmo_next = tmo_pending && !tmo_issue &&
      tmo_conn[BANK_WIDTH-1:0] == cmd_conn[BANK_WIDTH-1:0] &&
      enq_next_valid[2*cmd_conn[BANK_WIDTH-1:0]] &&
      enq_next[2*cmd_conn[BANK_WIDTH-1:0]*ENQ_ENTRY_WIDTH+:ADDR_WIDTH] ==
      tmo_conn[CONN_BITS-1:BANK_WIDTH];

  // maintenance op: the one chosen in the cycle before, unless it issues
  // now, an op of its connection issues now in its bank, or it is a timeout
  // operation and a command, whose close flush could start while it is in
  // flight, issues now
  wire m_same = (m_kind == MAINT_CMD && cmd_issue) || (m_kind == MAINT_TMO && tmo_issue) ||
      (m_kind == MAINT_SCRUB && scrub_issue && scrub_issue_bank == m_bank);
  wire m_ok = m_valid && !m_same && !behind_issue(TYPE_CMD, m_bank, m_addr) &&
      (m_kind != MAINT_TMO || (tmo_credit_ok && !cmd_issue));

  // feedback candidates, oldest first: the queue and the record on s_fb
  reg [FB_CANDIDATES-1:0] fb_valid;
  reg [159:0] fb_data[0:FB_CANDIDATES-1];
  reg [15:0] fb_sequence[0:FB_CANDIDATES-1];
  reg [AGE_WIDTH-1:0] fb_age[0:FB_CANDIDATES-1];
  reg [FB_CANDIDATES-1:0] fb_lost;
  reg [FB_CANDIDATES-1:0] fb_held;
  reg [FB_CANDIDATES-1:0] fb_unable;
  reg [FB_CANDIDATES-1:0] fb_excused;
  reg fb_port_excused;
  reg fb_skid_excused;
  reg fb_new_excused;
  reg [FB_CANDIDATES-1:0] fb_cmd;
  reg [FB_CANDIDATES-1:0] fb_tmo;
  reg [FB_CANDIDATES-1:0] fb_ok;
  reg [FB_CANDIDATES-1:0] fb_in_range;
  reg [FB_PICK_WIDTH-1:0] fb_first;
  reg [FB_QUEUE_DEPTH+1:0] fb_late;
  reg fb_arrival_third;
  reg fb_stand_in_found;
  reg [FB_PICK_WIDTH-1:0] fb_stand_in;
  reg fb_cand_ok;
  reg fb_cand_lost;
  reg fb_cand_late;
  reg [FB_CANDIDATES-1:0] fb_others;
  reg [BANK_WIDTH-1:0] fb_cand_bank;
  reg fb_cand_owed;
  reg fb_cand_keeps;
  reg fb_cand_yields;
  reg fb_cand_loses;
  reg m_takes;
  reg m_issue;
  reg fb_issue_next;
  reg [FB_PICK_WIDTH-1:0] fb_pick;
  reg [BANK_WIDTH-1:0] fb_bank_next;
  reg fb_hold_next;
  reg [NUM_BANKS-1:0] grant_free;
  reg [NUM_BANKS-1:0] grant_needs;
  reg [NUM_BANKS-1:0] maint_bank;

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
      if (enq_banks != 0 && rel_banks != 0 && !(enq_banks == rel_banks && one_bank(enq_banks))) begin
        grant_issues = 2'd2;
      end else if ((enq_banks | rel_banks) != 0) begin
        grant_issues = 2'd1;
      end else begin
        grant_issues = 2'd0;
      end
    end
  endfunction

  // whether a record of the given age and place behind older records would
  // miss its last pick after one more cycle without its turn
  function automatic late_after_wait;
    input [AGE_WIDTH-1:0] age;
    input [FB_PICK_WIDTH:0] place;
    begin
      late_after_wait = {1'b0, age} + place >= 3'd4;
    end
  endfunction

  always @* begin : l_feedback
    integer b;
    integer c;
    reg [1:0] grant_best;
    reg [FB_PICK_WIDTH:0] fb_visible;
    for (c = 0; c < FB_QUEUE_DEPTH; c = c + 1) begin
      fb_valid[c] = c < fb_count_reg;
      fb_data[c] = fb_queue_reg[c];
      fb_sequence[c] = fb_queue_sequence_reg[c];
      fb_age[c] = fb_queue_age_reg[c];
      fb_lost[c] = fb_queue_lost_reg[c];
      fb_held[c] = fb_queue_held_reg[c];
      fb_cmd[c] = fb_queue_cmd_reg[c];
      fb_tmo[c] = fb_queue_tmo_reg[c];
    end
    fb_valid[FB_QUEUE_DEPTH] = fb_accept_in;
    fb_data[FB_QUEUE_DEPTH] = s_fb_data;
    fb_sequence[FB_QUEUE_DEPTH] = fb_accept_count_reg;
    fb_age[FB_QUEUE_DEPTH] = fb_port_age_reg;
    fb_lost[FB_QUEUE_DEPTH] = 1'b0;
    fb_held[FB_QUEUE_DEPTH] = 1'b0;
    // A record beyond NUM_CONN shares its low connection bits with an open
    // connection but is dropped at stage 1, so no command or timeout
    // operation holds it, and no operation waits for it.
    fb_cmd[FB_QUEUE_DEPTH] = in_range(s_fb_data[CONN_FIELD_WIDTH-1:0]) &&
        s_fb_data[CONN_BITS-1:0] == cmd_cand_conn;
    fb_tmo[FB_QUEUE_DEPTH] = in_range(s_fb_data[CONN_FIELD_WIDTH-1:0]) &&
        s_fb_data[CONN_BITS-1:0] == tmo_cand_conn;
    fb_first = {FB_PICK_WIDTH{1'b0}};
    for (c = FB_CANDIDATES - 1; c >= 0; c = c - 1) begin
      fb_in_range[c] = in_range(fb_data[c][CONN_FIELD_WIDTH-1:0]);
      fb_ok[c] = fb_valid[c] && insert_ok_fb && !(cmd_holds_fb && fb_cmd[c]) &&
          !(tmo_holds_fb && fb_tmo[c]);
      fb_unable[c] = fb_valid[c] && !fb_ok[c];
      if (fb_ok[c]) fb_first = c[FB_PICK_WIDTH-1:0];
    end
    // A record is excused once a held record no younger than it is queued
    // or issues after its handshake. A record that cannot issue now is held
    // from this cycle on. The record on s_fb, the one in the skid and one
    // whose handshake falls now are younger than the queue.
    fb_excused[0] = fb_queue_excused_reg[0] || fb_held[0] || fb_unable[0] || fb_issue_held;
    fb_excused[1] = fb_queue_excused_reg[1] || fb_held[1] || fb_unable[1] || fb_issue_held ||
        (fb_valid[0] && (fb_held[0] || fb_unable[0]));
    fb_new_excused = fb_issue_held || (fb_valid[0] && (fb_held[0] || fb_unable[0])) ||
        (fb_valid[1] && (fb_held[1] || fb_unable[1])) || fb_unable[FB_QUEUE_DEPTH];
    fb_port_excused = fb_port_excused_reg || fb_new_excused;
    fb_skid_excused = fb_skid_excused_reg || fb_new_excused;
    fb_excused[FB_QUEUE_DEPTH] = fb_port_excused;
    // A record that is not excused is picked at the latest 3 cycles after
    // its handshake. Records wait in handshake order, the queue, s_fb and
    // the skid's second entry, and each waiting cycle without a pick ahead
    // of a record moves its own pick on by a cycle.
    fb_visible = fb_count_reg + s_fb_valid + s_fb_behind;
    fb_late[0] = fb_valid[0] && !fb_excused[0] && late_after_wait(fb_age[0], 3'd1);
    fb_late[1] = fb_valid[1] && !fb_excused[1] && late_after_wait(fb_age[1], 3'd2);
    fb_late[2] = s_fb_valid && !fb_port_excused &&
        late_after_wait(fb_port_age_reg, fb_count_reg + 3'd1);
    fb_late[3] = s_fb_behind && !fb_skid_excused &&
        late_after_wait(fb_skid_age_reg, fb_count_reg + 3'd2);
    // A record whose handshake may fall now must not come third behind two
    // records left at issue, excused or not, since neither of them could
    // then give its bank up in the next two picks.
    fb_arrival_third = !fb_hold_reg && !s_fb_behind && fb_visible >= 3'd2;
    fb_cand_ok = |fb_ok;
    fb_cand_lost = fb_lost[fb_first];
    fb_cand_bank = fb_data[fb_first][BANK_WIDTH-1:0];
    // A command, a timeout operation or an urgent SCRUB takes its bank from
    // grant work, and from feedback unless the candidate keeps it. Another
    // SCRUB takes its bank only when no other client does.
    maint_bank = {{(NUM_BANKS - 1) {1'b0}}, m_ok && m_takes_fb} << m_bank;
    grant_free = ~maint_bank;
    // grant work needs a bank that it cannot issue as many ops without
    grant_best = grant_issues(enq_ok & grant_free, rel_ok & grant_free);
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      grant_needs[b] = grant_issues(enq_ok & grant_free & ~(1 << b),
                                    rel_ok & grant_free & ~(1 << b)) < grant_best;
    end
    // The stand-in is the oldest other record that can issue on a bank that
    // grant work does not need and the maintenance op does not take. It is
    // never of the candidate's bank, which the candidate gives up.
    fb_others = fb_ok & ~({{(FB_CANDIDATES - 1) {1'b0}}, 1'b1} << fb_first);
    fb_stand_in_found = 1'b0;
    fb_stand_in = {FB_PICK_WIDTH{1'b0}};
    for (c = FB_CANDIDATES - 1; c >= 0; c = c - 1) begin
      if (fb_others[c] && !grant_needs[fb_data[c][BANK_WIDTH-1:0]] &&
          !maint_bank[fb_data[c][BANK_WIDTH-1:0]]) begin
        fb_stand_in_found = 1'b1;
        fb_stand_in = c[FB_PICK_WIDTH-1:0];
      end
    end
    // A loss with a stand-in delays the records older than the stand-in,
    // and one without delays every record, which must not be one that has
    // lost a cycle before.
    if (fb_stand_in_found) begin
      fb_cand_late = (fb_late[0] && fb_stand_in != 0) || (fb_late[1] && fb_stand_in == 2);
    end else begin
      fb_cand_late = |fb_late || fb_arrival_third || |(fb_others & fb_lost);
    end
    // The candidate keeps its bank against every client once it has lost a
    // cycle, and when a loss would make a record late. It loses its bank at
    // most once therefore.
    fb_cand_keeps = fb_cand_ok && (fb_cand_lost || fb_cand_late);
    m_takes = m_ok && m_takes_fb && !(fb_cand_keeps && fb_cand_bank == m_bank);
    // The candidate gives a needed bank to grant work when grant work lost
    // the last conflict there, unless it keeps its bank.
    fb_cand_yields = fb_cand_ok && !fb_cand_keeps && grant_needs[fb_cand_bank] &&
        grant_lost_reg[fb_cand_bank];
    fb_cand_loses = fb_cand_yields || (fb_cand_ok && m_takes && fb_cand_bank == m_bank);
    // feedback issues the candidate, or the stand-in when it gives its bank up
    fb_issue_next = fb_cand_ok && (!fb_cand_loses || fb_stand_in_found);
    fb_pick = fb_cand_loses ? fb_stand_in : fb_first;
    fb_bank_next = fb_data[fb_pick][BANK_WIDTH-1:0];
    // A candidate that keeps a bank that grant work or the maintenance op
    // would otherwise have taken stops the s_axis_fb handshake in the next
    // cycle, so that no record behind it keeps that bank in a third pick.
    fb_cand_owed = (grant_needs[fb_cand_bank] && grant_lost_reg[fb_cand_bank]) ||
        maint_bank[fb_cand_bank];
    fb_hold_next = fb_cand_keeps && fb_cand_owed;
  end

  // grant picks on the banks left by the maintenance op and feedback, made
  // for each bank that feedback may take, and the one that matches kept
  localparam PICKS_WIDTH = 2 * BANK_WIDTH + 2;
  reg [PICKS_WIDTH-1:0] grant_picks[0:NUM_BANKS];
  reg enq_pick;
  reg [BANK_WIDTH-1:0] enq_pick_bank;
  reg rel_pick;
  reg [BANK_WIDTH-1:0] rel_pick_bank;

  function automatic [PICKS_WIDTH-1:0] picks_on;
    input [NUM_BANKS-1:0] free;
    integer c;
    integer k;
    reg [NUM_BANKS-1:0] bank_taken;
    reg [NUM_BANKS-1:0] rel_free;
    reg [NUM_BANKS-1:0] enq_free;
    reg [BANK_WIDTH-1:0] pick_bank;
    reg enq_found;
    reg [BANK_WIDTH-1:0] enq_bank;
    reg rel_found;
    reg [BANK_WIDTH-1:0] rel_bank;
    begin
      bank_taken = ~free;
      // The grant client that picks first leaves the other one its only free
      // bank whenever it has another, so that both issue.
      rel_free   = rel_ok & free;
      enq_free   = enq_ok & free;
      if (rel_first_reg && one_bank(enq_free) && (rel_free & ~enq_free) != 0) begin
        rel_free = rel_free & ~enq_free;
      end
      if (!rel_first_reg && one_bank(rel_free) && (enq_free & ~rel_free) != 0) begin
        enq_free = enq_free & ~rel_free;
      end
      enq_found = 1'b0;
      enq_bank = {BANK_WIDTH{1'b0}};
      rel_found = 1'b0;
      rel_bank = {BANK_WIDTH{1'b0}};
      for (k = 0; k < 2; k = k + 1) begin
        if ((k == 0) == rel_first_reg) begin
          for (c = NUM_BANKS - 1; c >= 0; c = c - 1) begin
            pick_bank = c[BANK_WIDTH-1:0] + rel_pointer_reg;
            if (rel_free[pick_bank] && !bank_taken[pick_bank]) begin
              rel_found = 1'b1;
              rel_bank  = pick_bank;
            end
          end
          if (rel_found) bank_taken[rel_bank] = 1'b1;
        end else begin
          for (c = NUM_BANKS - 1; c >= 0; c = c - 1) begin
            pick_bank = c[BANK_WIDTH-1:0] + enq_pointer_reg;
            if (enq_free[pick_bank] && !bank_taken[pick_bank]) begin
              enq_found = 1'b1;
              enq_bank  = pick_bank;
            end
          end
          if (enq_found) bank_taken[enq_bank] = 1'b1;
        end
      end
      picks_on = {enq_found, enq_bank, rel_found, rel_bank};
    end
  endfunction

  always @* begin : l_grant
    integer v;
    for (v = 0; v <= NUM_BANKS; v = v + 1) begin
      grant_picks[v] = picks_on(grant_free & ~((1 << v) & {NUM_BANKS{1'b1}}));
    end
    {enq_pick, enq_pick_bank, rel_pick, rel_pick_bank} =
        grant_picks[fb_issue_next ? {1'b0, fb_bank_next} : NO_BANK[BANK_WIDTH:0]];
    m_issue = m_takes_fb ? m_takes : m_ok && !(fb_issue_next && fb_bank_next == m_bank) &&
        !(enq_pick && enq_pick_bank == m_bank) && !(rel_pick && rel_pick_bank == m_bank);
  end

  // the ops of the next cycle
  always @(posedge clk) begin : l_issue
    integer b;
    fb_issue <= fb_issue_next;
    fb_issue_bank <= fb_bank_next;
    fb_issue_data <= fb_data[fb_pick];
    fb_issue_sequence <= fb_sequence[fb_pick];
    fb_issue_held <= fb_issue_next && fb_held[fb_pick];
    enq_issue <= enq_pick;
    enq_issue_bank <= enq_pick_bank;
    enq_issue_entry <= enq_head[enq_pick_bank];
    rel_issue <= rel_pick;
    rel_issue_bank <= rel_pick_bank;
    rel_issue_node <= rel_head[rel_pick_bank];
    rel_rotate <= rel_rotate_next;
    cmd_issue <= m_issue && m_kind == MAINT_CMD;
    tmo_issue <= m_issue && m_kind == MAINT_TMO;
    scrub_issue <= m_issue && m_kind == MAINT_SCRUB;
    scrub_issue_bank <= m_bank;
    scrub_issue_addr <= m_addr;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      bank_rd_en[b] <= 1'b0;
      op_valid[b] <= 1'b0;
      op_type[2*b+:2] <= TYPE_CMD;
      op_timeout[b] <= 1'b0;
      bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] <= m_addr;
      if (m_issue && m_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] <= 1'b1;
        op_valid[b] <= 1'b1;
        op_timeout[b] <= m_kind == MAINT_TMO;
      end
      if (fb_issue_next && fb_bank_next == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] <= 1'b1;
        op_valid[b] <= fb_in_range[fb_pick];
        op_type[2*b+:2] <= TYPE_FB;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] <= fb_data[fb_pick][BANK_WIDTH+:ADDR_WIDTH];
      end
      if (enq_pick && enq_pick_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] <= 1'b1;
        op_valid[b] <= 1'b1;
        op_type[2*b+:2] <= TYPE_ENQ;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] <= enq_head[b][0+:ADDR_WIDTH];
      end
      if (rel_pick && rel_pick_bank == b[BANK_WIDTH-1:0]) begin
        bank_rd_en[b] <= 1'b1;
        op_valid[b] <= 1'b1;
        op_type[2*b+:2] <= TYPE_REL;
        bank_rd_addr[b*ADDR_WIDTH+:ADDR_WIDTH] <= rel_head[b][BANK_WIDTH+:ADDR_WIDTH];
      end
    end
    if (rst) begin
      fb_issue <= 1'b0;
      fb_issue_held <= 1'b0;
      enq_issue <= 1'b0;
      rel_issue <= 1'b0;
      rel_rotate <= {NUM_BANKS{1'b0}};
      cmd_issue <= 1'b0;
      tmo_issue <= 1'b0;
      scrub_issue <= 1'b0;
      bank_rd_en <= {NUM_BANKS{1'b0}};
      op_valid <= {NUM_BANKS{1'b0}};
    end
  end

  // candidates of the next cycle and arbitration state
  always @(posedge clk) begin : l_state
    integer b;
    integer c;
    reg [$clog2(FB_QUEUE_DEPTH):0] fb_next;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      for (c = 0; c < 2; c = c + 1) begin
        enq_cand_reg[b][c] <= enq_next[(2*b+c)*ENQ_ENTRY_WIDTH+:ENQ_ENTRY_WIDTH];
        rel_cand_reg[b][c] <= rel_next[(2*b+c)*NODE_WIDTH+:NODE_WIDTH];
      end
      enq_cand_valid_reg[b] <= enq_next_valid[2*b+:2];
      enq_cand_hold_reg[b] <= enq_next_hold[2*b+:2];
      rel_cand_valid_reg[b] <= rel_next_valid[2*b+:2];
      rel_cand_hold_reg[b] <= rel_next_hold[2*b+:2];
      if (grant_needs[b] && fb_issue_next && fb_bank_next == b[BANK_WIDTH-1:0]) begin
        grant_lost_reg[b] <= 1'b1;
      end else if (grant_needs[b] && fb_cand_ok && fb_cand_bank == b[BANK_WIDTH-1:0]) begin
        grant_lost_reg[b] <= 1'b0;
      end
    end
    // records that did not issue stay queued, oldest first
    fb_next = 0;
    for (c = 0; c < FB_CANDIDATES; c = c + 1) begin
      if (fb_valid[c] && !(fb_issue_next && fb_pick == c[FB_PICK_WIDTH-1:0])) begin
        fb_queue_reg[fb_next[0]] <= fb_data[c];
        fb_queue_sequence_reg[fb_next[0]] <= fb_sequence[c];
        fb_queue_age_reg[fb_next[0]] <= fb_age[c] == AGE_LAST ? AGE_LAST : fb_age[c] + 1'b1;
        // A record that was held, one that could issue and stays in a cycle
        // without a pick, and the candidate that gives its bank up, have
        // lost a cycle.
        fb_queue_lost_reg[fb_next[0]] <= fb_lost[c] || !fb_ok[c] || !fb_issue_next ||
            (fb_cand_loses && fb_first == c[FB_PICK_WIDTH-1:0]);
        fb_queue_held_reg[fb_next[0]] <= fb_held[c] || !fb_ok[c];
        fb_queue_excused_reg[fb_next[0]] <= fb_excused[c];
        // matched against the candidates of the next cycle
        fb_queue_cmd_reg[fb_next[0]] <= fb_in_range[c] && fb_data[c][CONN_BITS-1:0] == cmd_conn;
        fb_queue_tmo_reg[fb_next[0]] <= fb_in_range[c] && fb_data[c][CONN_BITS-1:0] == tmo_conn;
        fb_next = fb_next + 1'b1;
      end
    end
    fb_count_reg <= fb_next;
    cmd_head_behind_tmo <= head_behind_tmo_next;
    fb_ready_reg <= init_done && fb_next < FB_QUEUE_DEPTH;
    fb_hold_reg <= fb_hold_next;
    if (fb_accept_in) fb_accept_count_reg <= fb_accept_count_reg + 1'b1;
    // The record on s_fb stays while the store does not take it, or is
    // followed by the one in the skid's second entry, or by one whose
    // handshake falls now. A record enters the second entry in its
    // handshake cycle.
    if (s_fb_valid && !fb_ready_reg) begin
      fb_port_excused_reg <= fb_port_excused;
      fb_port_age_reg <= fb_port_age_reg == AGE_LAST ? AGE_LAST : fb_port_age_reg + 1'b1;
    end else if (s_fb_behind) begin
      fb_port_excused_reg <= fb_skid_excused;
      fb_port_age_reg <= fb_skid_age_reg == AGE_LAST ? AGE_LAST : fb_skid_age_reg + 1'b1;
    end else begin
      fb_port_excused_reg <= fb_new_excused;
      fb_port_age_reg <= {{(AGE_WIDTH - 1) {1'b0}}, 1'b1};
    end
    if (s_fb_behind && !fb_accept_in) begin
      fb_skid_excused_reg <= fb_skid_excused;
      fb_skid_age_reg <= fb_skid_age_reg == AGE_LAST ? AGE_LAST : fb_skid_age_reg + 1'b1;
    end else begin
      fb_skid_excused_reg <= fb_new_excused;
      fb_skid_age_reg <= {{(AGE_WIDTH - 1) {1'b0}}, 1'b1};
    end
    if ((enq_pick || rel_pick) && (|(enq_ok & ~(1 << enq_pick_bank))) && (|rel_ok)) begin
      rel_first_reg <= !rel_first_reg;
    end
    if (enq_pick) enq_pointer_reg <= enq_pick_bank + 1'b1;
    if (rel_pick) rel_pointer_reg <= rel_pick_bank + 1'b1;
    if (rst) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        enq_cand_valid_reg[b] <= 2'b00;
        rel_cand_valid_reg[b] <= 2'b00;
      end
      fb_count_reg        <= 0;
      fb_accept_count_reg <= 16'd0;
      fb_ready_reg        <= 1'b0;
      fb_hold_reg         <= 1'b0;
      grant_lost_reg      <= {NUM_BANKS{1'b0}};
      rel_first_reg       <= 1'b1;
      enq_pointer_reg     <= 2'd0;
      rel_pointer_reg     <= 2'd0;
    end
  end

endmodule
