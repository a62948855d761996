module lcc_store_release #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1
) (
    clk,
    rst,
    now_ns,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    enq_issue,
    enq_issue_bank,
    enq_issue_entry,
    rel_issue,
    rel_issue_bank,
    rel_issue_node,
    enq_stage_valid,
    enq_stage_accept,
    enq_stage_bank,
    enq_stage_addr,
    rel_stage_valid,
    rel_stage_stale,
    rel_stage_bank,
    rel_stage_addr,
    enq_profile_5,
    enq_profile_8,
    rel_profile_3,
    rel_profile_5,
    rel_profile_8,
    enq_ident,
    enq_head_now,
    enq_tail_now,
    enq_pending_now,
    enq_window_in,
    enq_sched_in,
    enq_live_in,
    enq_release_in,
    rel_ident,
    rel_head_now,
    rel_pending_in,
    rel_window_in,
    rel_sched_in,
    rel_live_in,
    rel_pace_in,
    rel_release_in,
    rel_row_in,
    enq_head_new,
    enq_tail_new,
    enq_pending_new,
    enq_linked_new,
    enq_state_new,
    rel_window_new,
    rel_linked_new,
    rel_state_new,
    rel_live_new,
    rel_head_new,
    rel_pending_new,
    rel_release_new,
    walk_read,
    walk_node,
    link_rd_data,
    out_cancel,
    out_push,
    out_push_data,
    free_valid,
    free_node,
    insert_push,
    insert_cancel,
    insert_data,
    count_increment
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  localparam REL_PRODUCT_STAGE = REL_PACE_STAGE + 1;

  input wire clk;
  input wire rst;
  input wire [31:0] now_ns;
  input wire [NUM_CLASSES-1:0] profile_select;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  input wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  input wire enq_issue;
  input wire [BANK_WIDTH-1:0] enq_issue_bank;
  input wire [ENQ_ENTRY_WIDTH-1:0] enq_issue_entry;
  input wire rel_issue;
  input wire [BANK_WIDTH-1:0] rel_issue_bank;
  input wire [NODE_WIDTH-1:0] rel_issue_node;
  output wire [LAST_STAGE-1:0] enq_stage_valid;
  output wire [LAST_STAGE-2:0] enq_stage_accept;
  output wire [LAST_STAGE*BANK_WIDTH-1:0] enq_stage_bank;
  output wire [LAST_STAGE*ADDR_WIDTH-1:0] enq_stage_addr;
  output wire [LAST_STAGE-1:0] rel_stage_valid;
  output wire [LAST_STAGE-2:0] rel_stage_stale;
  output wire [LAST_STAGE*BANK_WIDTH-1:0] rel_stage_bank;
  output wire [LAST_STAGE*ADDR_WIDTH-1:0] rel_stage_addr;
  output wire [PW-1:0] enq_profile_5;
  output wire [PW-1:0] enq_profile_8;
  output wire [PW-1:0] rel_profile_3;
  output wire [PW-1:0] rel_profile_5;
  output wire [PW-1:0] rel_profile_8;
  input wire [IDENT_WIDTH-1:0] enq_ident;
  input wire [HEAD_WIDTH-1:0] enq_head_now;
  input wire [POOL_WIDTH-1:0] enq_tail_now;
  input wire [COUNT_WIDTH-1:0] enq_pending_now;
  input wire [87:0] enq_window_in;
  input wire [SCHED_WIDTH-1:0] enq_sched_in;
  input wire [TIMER_LIVE_WIDTH-1:0] enq_live_in;
  input wire [31:0] enq_release_in;
  input wire [IDENT_WIDTH-1:0] rel_ident;
  input wire [HEAD_WIDTH-1:0] rel_head_now;
  input wire [COUNT_WIDTH-1:0] rel_pending_in;
  input wire [87:0] rel_window_in;
  input wire [SCHED_WIDTH-1:0] rel_sched_in;
  input wire [TIMER_LIVE_WIDTH-1:0] rel_live_in;
  input wire [63:0] rel_pace_in;
  input wire [31:0] rel_release_in;
  input wire [ROW_WIDTH-1:0] rel_row_in;
  output wire [HEAD_WIDTH-1:0] enq_head_new;
  output wire [POOL_WIDTH-1:0] enq_tail_new;
  output wire [COUNT_WIDTH-1:0] enq_pending_new;
  output wire [1:0] enq_linked_new;
  output wire [1:0] enq_state_new;
  output wire [WINDOW_WIDTH-1:0] rel_window_new;
  output wire [1:0] rel_linked_new;
  output wire [1:0] rel_state_new;
  output reg [TIMER_LIVE_WIDTH-1:0] rel_live_new;
  output wire [HEAD_WIDTH-1:0] rel_head_new;
  output wire [COUNT_WIDTH-1:0] rel_pending_new;
  output wire [31:0] rel_release_new;
  input wire walk_read;
  input wire [POOL_WIDTH-1:0] walk_node;
  output wire [LINK_WIDTH-1:0] link_rd_data;
  output wire [1:0] out_cancel;
  output wire [1:0] out_push;
  output wire [127:0] out_push_data;
  output wire [1:0] free_valid;
  output wire [2*POOL_WIDTH-1:0] free_node;
  output wire [1:0] insert_push;
  output wire [1:0] insert_cancel;
  output wire [2*INSERT_ENTRY_WIDTH-1:0] insert_data;
  output wire [NUM_COUNTERS-1:0] count_increment;

  // pipeline stage registers
  reg enq_valid_reg[1:LAST_STAGE];
  reg [BANK_WIDTH-1:0] enq_bank_reg[1:LAST_STAGE];
  reg [ADDR_WIDTH-1:0] enq_addr_reg[1:LAST_STAGE];
  reg [LENGTH_WIDTH-1:0] enq_length_reg[1:LAST_STAGE];
  reg [2:0] enq_class_reg[1:LAST_STAGE];
  reg [POOL_WIDTH-1:0] enq_node_reg[1:LAST_STAGE];
  reg [31:0] enq_time_reg[1:LAST_STAGE];
  reg [7:0] enq_select_reg[1:LAST_STAGE];
  reg enq_accept_reg[3:LAST_STAGE];
  reg [7:0] enq_reason_reg[3:LAST_STAGE];
  reg enq_incarnation_reg[3:LAST_STAGE];
  reg [21:0] enq_cwnd_eff_reg[9:LAST_STAGE];
  reg [21:0] enq_inflight_reg[9:LAST_STAGE];
  reg enq_insert_reg[10:LAST_STAGE];
  reg [31:0] enq_next_release_reg[10:LAST_STAGE];

  reg rel_valid_reg[1:LAST_STAGE];
  reg [BANK_WIDTH-1:0] rel_bank_reg[1:LAST_STAGE];
  reg [ADDR_WIDTH-1:0] rel_addr_reg[1:LAST_STAGE];
  reg rel_node_incarnation_reg[1:LAST_STAGE];
  reg [31:0] rel_time_reg[1:LAST_STAGE];
  reg [7:0] rel_select_reg[1:LAST_STAGE];
  reg rel_stale_reg[3:LAST_STAGE];
  reg [2:0] rel_class_reg[3:LAST_STAGE];
  reg [HEAD_WIDTH-1:0] rel_head_reg[3:LAST_STAGE];
  reg [LINK_WIDTH-1:0] rel_link_reg[5:LAST_STAGE];
  reg [31:0] rel_pace_reg;
  reg [29:0] rel_product_reg[7:LAST_STAGE];
  reg [15:0] rel_entropy_reg[8:LAST_STAGE];
  reg rel_grant_reg[9:LAST_STAGE];
  reg rel_reject_reg[9:LAST_STAGE];
  reg rel_pop_reg[9:LAST_STAGE];
  reg rel_insert_reg[9:LAST_STAGE];
  reg [1:0] rel_state_reg[9:LAST_STAGE];
  reg [31:0] rel_release_reg[10:LAST_STAGE];
  reg [31:0] rel_next_release_reg[10:LAST_STAGE];

  reg [CWND_WIDTH-1:0] enq_old_9_reg;
  reg [SLOT_MASK_WIDTH-1:0] rel_carried_8_reg;
  wire [PATH_FIELD_WIDTH-1:0] rel_select_slot;

  // class profiles a stage ahead
  // A REL's class comes from its stored record in stage 2.
  localparam NUM_PROFILES = 7;
  wire [NUM_PROFILES*PW-1:0] profiles;

  lcc_store_profiles #(
      .NUM_CONN  (NUM_CONN),
      .NUM_PATHS (NUM_PATHS),
      .NUM_REQ   (NUM_REQ),
      .NUM_LOOKUP(NUM_PROFILES)
  ) u_profiles (
      .clk            (clk),
      .profile_buffer0(profile_buffer0),
      .profile_buffer1(profile_buffer1),
      .lookup_class   ({
        rel_class_reg[7],
        rel_class_reg[4],
        rel_class_reg[3],
        rel_ident[9+:3],
        enq_class_reg[7],
        enq_class_reg[4],
        enq_class_reg[1]
      }),
      .lookup_select  ({
        rel_select_reg[7],
        rel_select_reg[4],
        rel_select_reg[3],
        rel_select_reg[2],
        enq_select_reg[7],
        enq_select_reg[4],
        enq_select_reg[1]
      }),
      .lookup_profile (profiles)
  );

  wire [PW-1:0] enq_profile_2 = profiles[0*PW+:PW];
  assign enq_profile_5 = profiles[1*PW+:PW];
  assign enq_profile_8 = profiles[2*PW+:PW];
  assign rel_profile_3 = profiles[3*PW+:PW];
  wire [PW-1:0] rel_profile_4 = profiles[4*PW+:PW];
  assign rel_profile_5 = profiles[5*PW+:PW];
  assign rel_profile_8 = profiles[6*PW+:PW];

  // scheduling steps for ENQ and REL
  wire enq_accept;
  wire [7:0] enq_reason;
  wire enq_insert;
  wire rel_grant;
  wire rel_reject_window;
  wire rel_pop;
  wire [21:0] rel_inflight_out;
  wire [1:0] rel_state_out;
  wire rel_insert;
  wire rel_park;

  // A REL that is not live schedules a head of length zero, so that its
  // inflight passes through the schedule step unchanged and the window it
  // pushes needs no select after the grant decision.
  wire rel_live_8 = rel_valid_reg[8] && !rel_stale_reg[8];
  wire [LENGTH_WIDTH-1:0] rel_live_length_8 =
      {LENGTH_WIDTH{rel_live_8}} & rel_head_reg[8][POOL_WIDTH+:LENGTH_WIDTH];

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_sched u_sched (
      .enq_active        (enq_ident[0]),
      .enq_conn_class    (enq_ident[9+:3]),
      .enq_class         (enq_class_reg[2]),
      .enq_length        (enq_length_reg[2]),
      .enq_cwnd_min      (enq_profile_2[PROFILE_CWND_MIN_LSB+:CWND_WIDTH]),
      .enq_pending       (enq_pending_now),
      .enq_pending_limit (enq_profile_2[PROFILE_PENDING_LIMIT_LSB+:COUNT_WIDTH]),
      .enq_accept        (enq_accept),
      .enq_reason        (enq_reason),
      .sched_state_in    (enq_sched_in[0+:2]),
      .sched_inflight    (enq_inflight_reg[9]),
      .sched_inflight_old(enq_old_9_reg),
      .sched_cwnd        (enq_cwnd_eff_reg[9]),
      .sched_length      (enq_length_reg[9]),
      .sched_state_out   (enq_state_new),
      .sched_insert      (enq_insert),
      .rel_inflight_in   (rel_window_in[22+:22]),
      .rel_inflight_old  (rel_live_in[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH]),
      .rel_cwnd          (rel_window_in[66+:22]),
      .rel_head_length   (rel_live_length_8),
      .rel_pending_in    (rel_pending_in),
      .rel_next_length   (rel_link_reg[8][POOL_WIDTH+:LENGTH_WIDTH]),
      .rel_grant         (rel_grant),
      .rel_reject_window (rel_reject_window),
      .rel_park          (rel_park),
      .rel_pop           (rel_pop),
      .rel_inflight_out  (rel_inflight_out),
      .rel_pending_out   (rel_pending_new),
      .rel_state_out     (rel_state_out),
      .rel_insert        (rel_insert),
      .wake_state_in     (2'd0),
      .wake_pending      (12'd0),
      .wake_inflight     (22'd0),
      .wake_inflight_old (22'd0),
      .wake_cwnd         (22'd0),
      .wake_head_length  (14'd0),
      .wake_state_out    (),
      .wake_insert       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // REL: release product, path selection, release time
  wire rel_stale_2 = !rel_ident[0] || rel_ident[12] != rel_node_incarnation_reg[2];
  wire [29:0] rel_product;
  wire [15:0] rel_select_entropy;
  wire [31:0] rel_release_time;
  wire [31:0] rel_next_release_out;

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_release_product u_release_product (
      .clk      (clk),
      .rst      (rst),
      .in_valid (rel_valid_reg[REL_PRODUCT_STAGE]),
      .length   (rel_head_reg[REL_PRODUCT_STAGE][POOL_WIDTH+:LENGTH_WIDTH]),
      .pace     (rel_pace_reg),
      .out_valid(),
      .product  (rel_product)
  );

  lcc_path_sel #(
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN)
  ) u_rel_path (
      .clk(clk),
      .rst(rst),
      .in_valid(rel_valid_reg[REL_PATH_STAGE]),
      .in_row(rel_row_in),
      .in_path_count(rel_profile_4[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH]),
      .in_conn({
        {(13 - CONN_BITS) {1'b0}}, rel_addr_reg[REL_PATH_STAGE], rel_bank_reg[REL_PATH_STAGE]
      }),
      .out_valid(),
      .out_slot(rel_select_slot),
      .out_entropy(rel_select_entropy),
      .update_valid(1'b0),
      .update_slot_in(16'd0),
      .update_type(3'd0),
      .update_marked(1'b0),
      .update_probe_echo(1'b0),
      .update_last_live(1'b0),
      .ack_step(4'd0),
      .ecn_penalty(4'd0),
      .trim_penalty(4'd0),
      .bad_limit(3'd0),
      .score_init(4'd0),
      .update_slot_out(),
      .update_recycled(),
      .entropy_conn(13'd0),
      .entropy_slot(4'd0),
      .entropy_epoch(4'd0),
      .entropy_value()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  lcc_release_time u_release_time (
      .clk             (clk),
      .early_now32     (rel_time_reg[SCHED_STAGE-1]),
      .early_product   (rel_product_reg[SCHED_STAGE-1]),
      .next_release_in (rel_release_in),
      .release_time    (rel_release_time),
      .next_release_out(rel_next_release_out)
  );

  // pool link array
  wire link_wr_en = enq_valid_reg[2] && enq_accept && enq_pending_now != 0;
  wire link_rd_en = (rel_valid_reg[2] && !rel_stale_2) || walk_read;
  wire [POOL_WIDTH-1:0] link_rd_addr = rel_valid_reg[2] ? rel_head_now[0+:POOL_WIDTH] : walk_node;

  lcc_ram_1r1w #(
      .DEPTH(NUM_REQ),
      .WIDTH(LINK_WIDTH)
  ) u_link (
      .clk    (clk),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data),
      .wr_en  (link_wr_en),
      .wr_addr(enq_tail_now),
      .wr_data({enq_length_reg[2], enq_node_reg[2]})
  );

  // final values pushed by each op
  wire rel_stale_9 = rel_stale_reg[9];
  wire [1:0] rel_linked_cleared = rel_sched_in[2+:2] & ~(2'b01 << rel_node_incarnation_reg[9]);

  assign enq_linked_new = enq_sched_in[2+:2] | ({1'b0, enq_insert} << enq_incarnation_reg[9]);
  assign rel_linked_new = rel_linked_cleared |
      ({1'b0, rel_insert_reg[9] && !rel_stale_9} << rel_node_incarnation_reg[9]);
  assign rel_state_new = rel_stale_9 ? rel_sched_in[0+:2] : rel_state_reg[9];
  assign enq_head_new = enq_pending_now == 0 ? {enq_length_reg[2], enq_node_reg[2]} : enq_head_now;
  assign enq_tail_new = enq_node_reg[2];
  assign enq_pending_new = enq_pending_now + 1'b1;
  assign rel_window_new = {rel_window_in[44+:22], rel_inflight_out, rel_window_in[0+:22]};

  // Pop and park are complements. Each selects one of the two heads, so
  // that neither carries the fanout of the whole head.
  assign rel_head_new = ({HEAD_WIDTH{rel_pop}} & rel_link_reg[8])
      | ({HEAD_WIDTH{rel_park}} & rel_head_reg[8]);
  assign rel_release_new = rel_grant_reg[9] ? rel_next_release_out : rel_release_in;

  // timer marks
  wire rel_from_idle = rel_window_in[22+:22] == {CWND_WIDTH{1'b0}}
      && rel_live_in[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH] == {CWND_WIDTH{1'b0}};

  // The carried mark of the selected slot is decoded a stage early, so
  // that the grant decision meets a single gate on its way to the marks.
  always @* begin
    rel_live_new = rel_live_in;
    rel_live_new[TIMER_CARRIED_LSB+:SLOT_MASK_WIDTH] =
        rel_live_in[TIMER_CARRIED_LSB+:SLOT_MASK_WIDTH]
        | ({SLOT_MASK_WIDTH{rel_grant}} & rel_carried_8_reg);
    rel_live_new[TIMER_PROGRESS_BIT] =
        rel_live_in[TIMER_PROGRESS_BIT] | (rel_grant && rel_live_8 && rel_from_idle);
  end

  always @(posedge clk) begin
    enq_old_9_reg <= enq_live_in[TIMER_INFLIGHT_OLD_LSB+:CWND_WIDTH];
    rel_carried_8_reg <= {SLOT_MASK_WIDTH{rel_valid_reg[7] && !rel_stale_reg[7]}}
        & ({{(SLOT_MASK_WIDTH - 1) {1'b0}}, 1'b1} << rel_select_slot);
  end

  // The bounded pace is registered before the product, because its bound
  // and forwarding pick take most of stage 3.
  always @(posedge clk) begin
    rel_pace_reg <= rel_pace_in[32+:32];
  end

  // stage positions seen by the field groups
  genvar g;
  generate
    for (g = 1; g <= LAST_STAGE; g = g + 1) begin : g_stage
      assign enq_stage_valid[g-1] = enq_valid_reg[g];
      assign enq_stage_bank[(g-1)*BANK_WIDTH+:BANK_WIDTH] = enq_bank_reg[g];
      assign enq_stage_addr[(g-1)*ADDR_WIDTH+:ADDR_WIDTH] = enq_addr_reg[g];
      assign rel_stage_valid[g-1] = rel_valid_reg[g];
      assign rel_stage_bank[(g-1)*BANK_WIDTH+:BANK_WIDTH] = rel_bank_reg[g];
      assign rel_stage_addr[(g-1)*ADDR_WIDTH+:ADDR_WIDTH] = rel_addr_reg[g];
    end
    for (g = 3; g <= LAST_STAGE; g = g + 1) begin : g_decision
      assign enq_stage_accept[g-2] = enq_accept_reg[g];
      assign rel_stage_stale[g-2]  = rel_stale_reg[g];
    end
  endgenerate
  assign enq_stage_accept[0] = enq_accept;
  assign rel_stage_stale[0]  = rel_stale_2;

  // pipeline registers
  always @(posedge clk) begin : l_pipeline
    integer s;
    for (s = LAST_STAGE; s >= 2; s = s - 1) begin
      enq_valid_reg[s]            <= enq_valid_reg[s-1];
      enq_bank_reg[s]             <= enq_bank_reg[s-1];
      enq_addr_reg[s]             <= enq_addr_reg[s-1];
      enq_length_reg[s]           <= enq_length_reg[s-1];
      enq_class_reg[s]            <= enq_class_reg[s-1];
      enq_node_reg[s]             <= enq_node_reg[s-1];
      enq_time_reg[s]             <= enq_time_reg[s-1];
      enq_select_reg[s]           <= enq_select_reg[s-1];
      rel_valid_reg[s]            <= rel_valid_reg[s-1];
      rel_bank_reg[s]             <= rel_bank_reg[s-1];
      rel_addr_reg[s]             <= rel_addr_reg[s-1];
      rel_node_incarnation_reg[s] <= rel_node_incarnation_reg[s-1];
      rel_time_reg[s]             <= rel_time_reg[s-1];
      rel_select_reg[s]           <= rel_select_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 4; s = s - 1) begin
      enq_accept_reg[s]      <= enq_accept_reg[s-1];
      enq_reason_reg[s]      <= enq_reason_reg[s-1];
      enq_incarnation_reg[s] <= enq_incarnation_reg[s-1];
      rel_stale_reg[s]       <= rel_stale_reg[s-1];
      rel_class_reg[s]       <= rel_class_reg[s-1];
      rel_head_reg[s]        <= rel_head_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 6; s = s - 1) begin
      rel_link_reg[s] <= rel_link_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 8; s = s - 1) begin
      rel_product_reg[s] <= rel_product_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 9; s = s - 1) begin
      rel_entropy_reg[s] <= rel_entropy_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 10; s = s - 1) begin
      enq_cwnd_eff_reg[s] <= enq_cwnd_eff_reg[s-1];
      enq_inflight_reg[s] <= enq_inflight_reg[s-1];
      rel_grant_reg[s]    <= rel_grant_reg[s-1];
      rel_reject_reg[s]   <= rel_reject_reg[s-1];
      rel_pop_reg[s]      <= rel_pop_reg[s-1];
      rel_insert_reg[s]   <= rel_insert_reg[s-1];
      rel_state_reg[s]    <= rel_state_reg[s-1];
    end
    for (s = LAST_STAGE; s >= 11; s = s - 1) begin
      enq_insert_reg[s]       <= enq_insert_reg[s-1];
      enq_next_release_reg[s] <= enq_next_release_reg[s-1];
      rel_release_reg[s]      <= rel_release_reg[s-1];
      rel_next_release_reg[s] <= rel_next_release_reg[s-1];
    end

    // stage 1
    enq_valid_reg[1]            <= enq_issue;
    enq_bank_reg[1]             <= enq_issue_bank;
    enq_addr_reg[1]             <= enq_issue_entry[0+:ADDR_WIDTH];
    enq_length_reg[1]           <= enq_issue_entry[ADDR_WIDTH+:LENGTH_WIDTH];
    enq_class_reg[1]            <= enq_issue_entry[ADDR_WIDTH+LENGTH_WIDTH+:CLASS_WIDTH];
    enq_node_reg[1]             <= enq_issue_entry[ADDR_WIDTH+LENGTH_WIDTH+CLASS_WIDTH+:POOL_WIDTH];
    enq_time_reg[1]             <= now_ns;
    enq_select_reg[1]           <= profile_select;
    rel_valid_reg[1]            <= rel_issue;
    rel_bank_reg[1]             <= rel_issue_bank;
    rel_addr_reg[1]             <= rel_issue_node[BANK_WIDTH+:ADDR_WIDTH];
    rel_node_incarnation_reg[1] <= rel_issue_node[CONN_BITS];
    rel_time_reg[1]             <= now_ns;
    rel_select_reg[1]           <= profile_select;

    // stage 2 results
    enq_accept_reg[3]           <= enq_accept;
    enq_reason_reg[3]           <= enq_reason;
    enq_incarnation_reg[3]      <= enq_ident[12];
    rel_stale_reg[3]            <= rel_stale_2;
    rel_class_reg[3]            <= rel_ident[9+:3];
    rel_head_reg[3]             <= rel_head_now;

    rel_link_reg[5]             <= link_rd_data;
    rel_product_reg[7]          <= rel_product;
    rel_entropy_reg[8]          <= rel_select_entropy;
    enq_cwnd_eff_reg[9]         <= enq_window_in[66+:22];
    enq_inflight_reg[9]         <= enq_window_in[22+:22];
    rel_grant_reg[9]            <= rel_live_8 && rel_grant;
    rel_reject_reg[9]           <= rel_live_8 && rel_reject_window;
    rel_pop_reg[9]              <= rel_live_8 && rel_pop;
    rel_insert_reg[9]           <= rel_live_8 && rel_insert;
    rel_state_reg[9]            <= rel_state_out;
    enq_insert_reg[10]          <= enq_accept_reg[9] && enq_insert;
    enq_next_release_reg[10]    <= enq_release_in;
    rel_release_reg[10]         <= rel_release_time;
    rel_next_release_reg[10]    <= rel_release_new;

    if (rst) begin
      for (s = 1; s <= LAST_STAGE; s = s + 1) begin
        enq_valid_reg[s] <= 1'b0;
        rel_valid_reg[s] <= 1'b0;
      end
    end
  end

  // records, freed nodes, counters and wheel inserts
  lcc_store_release_records #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_records (
      .enq_valid_3        (enq_valid_reg[ENQ_RECORD_STAGE]),
      .enq_accept_3       (enq_accept_reg[ENQ_RECORD_STAGE]),
      .enq_bank_3         (enq_bank_reg[ENQ_RECORD_STAGE]),
      .enq_addr_3         (enq_addr_reg[ENQ_RECORD_STAGE]),
      .enq_reason_3       (enq_reason_reg[ENQ_RECORD_STAGE]),
      .enq_length_3       (enq_length_reg[ENQ_RECORD_STAGE]),
      .enq_node_3         (enq_node_reg[ENQ_RECORD_STAGE]),
      .enq_valid_10       (enq_valid_reg[INSERT_STAGE]),
      .enq_insert_10      (enq_insert_reg[INSERT_STAGE]),
      .enq_class_10       (enq_class_reg[INSERT_STAGE]),
      .enq_next_release_10(enq_next_release_reg[INSERT_STAGE]),
      .enq_time_10        (enq_time_reg[INSERT_STAGE]),
      .enq_incarnation_10 (enq_incarnation_reg[INSERT_STAGE]),
      .enq_bank_10        (enq_bank_reg[INSERT_STAGE]),
      .enq_addr_10        (enq_addr_reg[INSERT_STAGE]),
      .rel_valid_10       (rel_valid_reg[INSERT_STAGE]),
      .rel_grant_10       (rel_grant_reg[INSERT_STAGE]),
      .rel_reject_10      (rel_reject_reg[INSERT_STAGE]),
      .rel_pop_10         (rel_pop_reg[INSERT_STAGE]),
      .rel_insert_10      (rel_insert_reg[INSERT_STAGE]),
      .rel_stale_10       (rel_stale_reg[INSERT_STAGE]),
      .rel_class_10       (rel_class_reg[INSERT_STAGE]),
      .rel_bank_10        (rel_bank_reg[INSERT_STAGE]),
      .rel_addr_10        (rel_addr_reg[INSERT_STAGE]),
      .rel_incarnation_10 (rel_node_incarnation_reg[INSERT_STAGE]),
      .rel_head_10        (rel_head_reg[INSERT_STAGE]),
      .rel_entropy_10     (rel_entropy_reg[INSERT_STAGE]),
      .rel_release_10     (rel_release_reg[INSERT_STAGE][18:0]),
      .rel_next_release_10(rel_next_release_reg[INSERT_STAGE]),
      .out_cancel         (out_cancel),
      .out_push           (out_push),
      .out_push_data      (out_push_data),
      .free_valid         (free_valid),
      .free_node          (free_node),
      .insert_push        (insert_push),
      .insert_cancel      (insert_cancel),
      .insert_data        (insert_data),
      .count_increment    (count_increment)
  );

endmodule
