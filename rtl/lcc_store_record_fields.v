module lcc_store_record_fields #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    fb_stage_event,
    fb_stage_bank,
    fb_stage_addr,
    enq_stage_valid,
    enq_stage_accept,
    enq_stage_bank,
    enq_stage_addr,
    rel_stage_valid,
    rel_stage_bank,
    rel_stage_addr,
    fb_profile_4,
    fb_profile_7,
    enq_profile_5,
    enq_profile_8,
    rel_profile_5,
    rel_profile_8,
    record_rd_data,
    fb_min_rtt_new,
    fb_min_start_new,
    fb_srtt_raw_new,
    fb_fraction_new,
    fb_last_decrease_new,
    fb_cwnd_new,
    fb_ai_new,
    fb_inflight_new,
    fb_live_new,
    fb_linked_new,
    fb_state_new,
    enq_linked_new,
    enq_state_new,
    rel_window_new,
    rel_linked_new,
    rel_state_new,
    rel_live_new,
    cmd_write,
    cmd_bank,
    cmd_addr,
    cmd_ident_new,
    cmd_min_new,
    cmd_delay_new,
    cmd_decrease_new,
    cmd_window_new,
    cmd_sched_new,
    cmd_timer_new,
    tmo_write,
    tmo_bank,
    tmo_addr,
    tmo_ident_new,
    tmo_min_new,
    tmo_delay_new,
    tmo_decrease_new,
    tmo_window_new,
    tmo_sched_new,
    tmo_timer_new,
    tmo_marks_push,
    tmo_marks_bank,
    tmo_marks_addr,
    tmo_marks_new,
    ident_value,
    fb_min_value,
    fb_delay_value,
    fb_decrease_value,
    window_value,
    sched_value,
    timer_live_value,
    timer_marks_value,
    record_wr_valid,
    record_wr_addr,
    record_wr_data
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  input wire [LAST_STAGE-2:0] fb_stage_event;
  input wire [LAST_STAGE*BANK_WIDTH-1:0] fb_stage_bank;
  input wire [LAST_STAGE*ADDR_WIDTH-1:0] fb_stage_addr;
  input wire [LAST_STAGE-1:0] enq_stage_valid;
  input wire [LAST_STAGE-2:0] enq_stage_accept;
  input wire [LAST_STAGE*BANK_WIDTH-1:0] enq_stage_bank;
  input wire [LAST_STAGE*ADDR_WIDTH-1:0] enq_stage_addr;
  input wire [LAST_STAGE-1:0] rel_stage_valid;
  input wire [LAST_STAGE*BANK_WIDTH-1:0] rel_stage_bank;
  input wire [LAST_STAGE*ADDR_WIDTH-1:0] rel_stage_addr;
  input wire [PW-1:0] fb_profile_4;
  input wire [PW-1:0] fb_profile_7;
  input wire [PW-1:0] enq_profile_5;
  input wire [PW-1:0] enq_profile_8;
  input wire [PW-1:0] rel_profile_5;
  input wire [PW-1:0] rel_profile_8;
  input wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  input wire [19:0] fb_min_rtt_new;
  input wire [15:0] fb_min_start_new;
  input wire [23:0] fb_srtt_raw_new;
  input wire [15:0] fb_fraction_new;
  input wire [DECREASE_WIDTH-1:0] fb_last_decrease_new;
  input wire [21:0] fb_cwnd_new;
  input wire [21:0] fb_ai_new;
  input wire [CWND_WIDTH-1:0] fb_inflight_new;
  input wire [TIMER_LIVE_WIDTH-1:0] fb_live_new;
  input wire [1:0] fb_linked_new;
  input wire [1:0] fb_state_new;
  input wire [1:0] enq_linked_new;
  input wire [1:0] enq_state_new;
  input wire [WINDOW_WIDTH-1:0] rel_window_new;
  input wire [1:0] rel_linked_new;
  input wire [1:0] rel_state_new;
  input wire [TIMER_LIVE_WIDTH-1:0] rel_live_new;
  input wire cmd_write;
  input wire [BANK_WIDTH-1:0] cmd_bank;
  input wire [ADDR_WIDTH-1:0] cmd_addr;
  input wire [IDENT_WIDTH-1:0] cmd_ident_new;
  input wire [MIN_WIDTH-1:0] cmd_min_new;
  input wire [DELAY_WIDTH-1:0] cmd_delay_new;
  input wire [DECREASE_WIDTH-1:0] cmd_decrease_new;
  input wire [WINDOW_WIDTH-1:0] cmd_window_new;
  input wire [SCHED_WIDTH-1:0] cmd_sched_new;
  input wire [TIMER_WIDTH-1:0] cmd_timer_new;
  input wire tmo_write;
  input wire [BANK_WIDTH-1:0] tmo_bank;
  input wire [ADDR_WIDTH-1:0] tmo_addr;
  input wire [IDENT_WIDTH-1:0] tmo_ident_new;
  input wire [MIN_WIDTH-1:0] tmo_min_new;
  input wire [DELAY_WIDTH-1:0] tmo_delay_new;
  input wire [DECREASE_WIDTH-1:0] tmo_decrease_new;
  input wire [WINDOW_WIDTH-1:0] tmo_window_new;
  input wire [SCHED_WIDTH-1:0] tmo_sched_new;
  input wire [TIMER_WIDTH-1:0] tmo_timer_new;
  input wire tmo_marks_push;
  input wire [BANK_WIDTH-1:0] tmo_marks_bank;
  input wire [ADDR_WIDTH-1:0] tmo_marks_addr;
  input wire [TIMER_MARKS_WIDTH-1:0] tmo_marks_new;
  output wire [3*IDENT_WIDTH-1:0] ident_value;
  output wire [MIN_WIDTH-1:0] fb_min_value;
  output wire [63:0] fb_delay_value;
  output wire [DECREASE_WIDTH-1:0] fb_decrease_value;
  output wire [3*88-1:0] window_value;
  output wire [3*SCHED_WIDTH-1:0] sched_value;
  output wire [3*TIMER_LIVE_WIDTH-1:0] timer_live_value;
  output wire [TIMER_MARKS_WIDTH-1:0] timer_marks_value;
  output wire [NUM_BANKS-1:0] record_wr_valid;
  output wire [NUM_BANKS*ADDR_WIDTH-1:0] record_wr_addr;
  output wire [NUM_BANKS*RECORD_WIDTH-1:0] record_wr_data;

  // stage positions
  wire fb_event[2:LAST_STAGE];
  wire [BANK_WIDTH-1:0] fb_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] fb_addr[1:LAST_STAGE];
  wire enq_valid[1:LAST_STAGE];
  wire enq_accept[2:LAST_STAGE];
  wire [BANK_WIDTH-1:0] enq_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] enq_addr[1:LAST_STAGE];
  wire rel_valid[1:LAST_STAGE];
  wire [BANK_WIDTH-1:0] rel_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] rel_addr[1:LAST_STAGE];

  genvar stage;
  generate
    for (stage = 1; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage
      assign fb_bank[stage]   = fb_stage_bank[(stage-1)*BANK_WIDTH+:BANK_WIDTH];
      assign fb_addr[stage]   = fb_stage_addr[(stage-1)*ADDR_WIDTH+:ADDR_WIDTH];
      assign enq_valid[stage] = enq_stage_valid[stage-1];
      assign enq_bank[stage]  = enq_stage_bank[(stage-1)*BANK_WIDTH+:BANK_WIDTH];
      assign enq_addr[stage]  = enq_stage_addr[(stage-1)*ADDR_WIDTH+:ADDR_WIDTH];
      assign rel_valid[stage] = rel_stage_valid[stage-1];
      assign rel_bank[stage]  = rel_stage_bank[(stage-1)*BANK_WIDTH+:BANK_WIDTH];
      assign rel_addr[stage]  = rel_stage_addr[(stage-1)*ADDR_WIDTH+:ADDR_WIDTH];
    end
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1) begin : g_decision
      assign fb_event[stage]   = fb_stage_event[stage-2];
      assign enq_accept[stage] = enq_stage_accept[stage-2];
    end
  endgenerate

  wire enq_push_2 = enq_valid[2] && enq_accept[2];

  // bounds of the values each reader sees, from its own profile
  function automatic [2*SRTT_WIDTH-1:0] srtt_bounds;
    input [PW-1:0] profile;
    reg [RTT_WIDTH-1:0] floor_value;
    begin
      floor_value = profile[PROFILE_RTT_FLOOR_LSB+:RTT_WIDTH];
      if (floor_value == {RTT_WIDTH{1'b0}}) floor_value = {{(RTT_WIDTH - 1) {1'b0}}, 1'b1};
      srtt_bounds = {{SRTT_WIDTH{1'b1}}, floor_value, {SRTT_FRACTION_BITS{1'b0}}};
    end
  endfunction

  function automatic [2*CWND_WIDTH-1:0] cwnd_bounds;
    input [PW-1:0] profile;
    begin
      cwnd_bounds = {
        profile[PROFILE_CWND_MAX_LSB+:CWND_WIDTH], profile[PROFILE_CWND_MIN_LSB+:CWND_WIDTH]
      };
    end
  endfunction

  // stored values by reader stage
  wire [RECORD_WIDTH-1:0] fb_rd_record = record_rd_data[fb_bank[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [RECORD_WIDTH-1:0] enq_rd_record = record_rd_data[enq_bank[2]*RECORD_WIDTH+:RECORD_WIDTH];
  wire [RECORD_WIDTH-1:0] rel_rd_record = record_rd_data[rel_bank[2]*RECORD_WIDTH+:RECORD_WIDTH];
  reg [RECORD_WIDTH-1:0] fb_raw_record_reg[3:SCHED_STAGE];
  reg [RECORD_WIDTH-1:0] enq_raw_record_reg[3:SCHED_STAGE];
  reg [RECORD_WIDTH-1:0] rel_raw_record_reg[3:SCHED_STAGE];

  always @(posedge clk) begin : l_stored
    integer s;
    for (s = SCHED_STAGE; s >= 4; s = s - 1) begin
      fb_raw_record_reg[s]  <= fb_raw_record_reg[s-1];
      enq_raw_record_reg[s] <= enq_raw_record_reg[s-1];
      rel_raw_record_reg[s] <= rel_raw_record_reg[s-1];
    end
    fb_raw_record_reg[3]  <= fb_rd_record;
    enq_raw_record_reg[3] <= enq_rd_record;
    rel_raw_record_reg[3] <= rel_rd_record;
  end

  localparam [31:0] STAGES_2222 = {8'd2, 8'd2, 8'd2, 8'd2};
  localparam [31:0] STAGES_3332 = {8'd2, 8'd3, 8'd3, 8'd3};
  localparam [31:0] STAGES_5552 = {8'd2, 8'd5, 8'd5, 8'd5};
  localparam [31:0] STAGES_7772 = {8'd2, 8'd7, 8'd7, 8'd7};
  localparam [31:0] STAGES_8882 = {8'd2, 8'd8, 8'd8, 8'd8};
  localparam [31:0] STAGES_9992 = {8'd2, 8'd9, 8'd9, 8'd9};
  // Feedback searches the window and live timer groups at stage 7 and takes
  // the value of the operation one stage ahead from that operation itself.
  localparam [23:0] SEARCH_887 = {8'd8, 8'd8, 8'd7};
  // It searches the decrease group at stage 6 and the delay group at stage 4
  // in the same way.
  localparam [23:0] SEARCH_776 = {8'd7, 8'd7, 8'd6};
  localparam [23:0] SEARCH_554 = {8'd5, 8'd5, 8'd4};

  wire [3*MIN_WIDTH-1:0] min_value;
  wire [3*64-1:0] delay_value;
  wire [3*DECREASE_WIDTH-1:0] decrease_value;
  wire [3*TIMER_FIXED_WIDTH-1:0] timer_fixed_value;

  assign fb_min_value = min_value[0+:MIN_WIDTH];
  assign fb_delay_value = delay_value[0+:64];
  assign fb_decrease_value = decrease_value[0+:DECREASE_WIDTH];

  wire [IDENT_WIDTH-1:0] enq_ident = ident_value[IDENT_WIDTH+:IDENT_WIDTH];
  wire [IDENT_WIDTH-1:0] rel_ident = ident_value[2*IDENT_WIDTH+:IDENT_WIDTH];

  wire [NUM_BANKS*IDENT_WIDTH-1:0] ident_write;
  wire [NUM_BANKS*MIN_WIDTH-1:0] min_write;
  wire [NUM_BANKS*DELAY_WIDTH-1:0] delay_write;
  wire [NUM_BANKS*DECREASE_WIDTH-1:0] decrease_write;
  wire [NUM_BANKS*WINDOW_WIDTH-1:0] window_write;
  wire [NUM_BANKS*SCHED_WIDTH-1:0] sched_write;
  wire [NUM_BANKS*TIMER_LIVE_WIDTH-1:0] timer_live_write;
  wire [NUM_BANKS*TIMER_FIXED_WIDTH-1:0] timer_fixed_write;
  wire [5*NUM_BANKS-1:0] aux_write_valid;
  wire [5*NUM_BANKS*ADDR_WIDTH-1:0] aux_write_addr;
  wire [2*NUM_BANKS-1:0] timer_aux_write_valid;
  wire [2*NUM_BANKS*ADDR_WIDTH-1:0] timer_aux_write_addr;

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(IDENT_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(2 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_2222}),
      .SEARCH_STAGES(STAGES_2222[23:0])
  ) u_ident (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[2], enq_push_2, fb_event[2]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[2], enq_bank[2], fb_bank[2]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[2], enq_addr[2], fb_addr[2]}),
      .push_data({tmo_ident_new, cmd_ident_new, rel_ident, enq_ident, ident_value[0+:IDENT_WIDTH]}),
      .search_bank({rel_bank[2], enq_bank[2], fb_bank[2]}),
      .search_addr({rel_addr[2], enq_addr[2], fb_addr[2]}),
      .search_stored({
        rel_rd_record[0+:IDENT_WIDTH], enq_rd_record[0+:IDENT_WIDTH], fb_rd_record[0+:IDENT_WIDTH]
      }),
      .search_data(ident_value),
      .write_valid(record_wr_valid),
      .write_addr(record_wr_addr),
      .write_data(ident_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(MIN_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(3 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_3332}),
      .SEARCH_STAGES(STAGES_3332[23:0])
  ) u_min (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[3], enq_valid[3] && enq_accept[3], fb_event[3]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[3], enq_bank[3], fb_bank[3]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[3], enq_addr[3], fb_addr[3]}),
      .push_data({
        tmo_min_new,
        cmd_min_new,
        min_value[2*MIN_WIDTH+:MIN_WIDTH],
        min_value[MIN_WIDTH+:MIN_WIDTH],
        fb_min_start_new,
        fb_min_rtt_new
      }),
      .search_bank({rel_bank[3], enq_bank[3], fb_bank[3]}),
      .search_addr({rel_addr[3], enq_addr[3], fb_addr[3]}),
      .search_stored({
        rel_raw_record_reg[3][MIN_LSB+:MIN_WIDTH],
        enq_raw_record_reg[3][MIN_LSB+:MIN_WIDTH],
        fb_raw_record_reg[3][MIN_LSB+:MIN_WIDTH]
      }),
      .search_data(min_value),
      .write_valid(aux_write_valid[0+:4]),
      .write_addr(aux_write_addr[0+:4*ADDR_WIDTH]),
      .write_data(min_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(DELAY_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(5 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_5552}),
      .SEARCH_STAGES(SEARCH_554),
      .VIEW_WIDTH(SRTT_WIDTH),
      .VIEW_KEEP_ZERO(1)
  ) u_delay (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[5], enq_valid[5] && enq_accept[5], fb_event[5]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[5], enq_bank[5], fb_bank[5]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[5], enq_addr[5], fb_addr[5]}),
      .push_data({
        tmo_delay_new,
        cmd_delay_new,
        delay_value[2*64+:DELAY_WIDTH],
        delay_value[64+:DELAY_WIDTH],
        fb_fraction_new,
        fb_srtt_raw_new
      }),
      .search_bank({rel_bank[5], enq_bank[5], fb_bank[4]}),
      .search_addr({rel_addr[5], enq_addr[5], fb_addr[4]}),
      .search_stored({
        srtt_bounds(rel_profile_5),
        rel_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH],
        srtt_bounds(enq_profile_5),
        enq_raw_record_reg[5][DELAY_LSB+:DELAY_WIDTH],
        srtt_bounds(fb_profile_4),
        fb_raw_record_reg[4][DELAY_LSB+:DELAY_WIDTH]
      }),
      .search_data(delay_value),
      .write_valid(aux_write_valid[4+:4]),
      .write_addr(aux_write_addr[4*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(delay_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(DECREASE_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(7 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_7772}),
      .SEARCH_STAGES(SEARCH_776)
  ) u_decrease (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[7], enq_valid[7] && enq_accept[7], fb_event[7]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[7], enq_bank[7], fb_bank[7]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[7], enq_addr[7], fb_addr[7]}),
      .push_data({
        tmo_decrease_new,
        cmd_decrease_new,
        decrease_value[2*DECREASE_WIDTH+:DECREASE_WIDTH],
        decrease_value[DECREASE_WIDTH+:DECREASE_WIDTH],
        fb_last_decrease_new
      }),
      .search_bank({rel_bank[7], enq_bank[7], fb_bank[6]}),
      .search_addr({rel_addr[7], enq_addr[7], fb_addr[6]}),
      .search_stored({
        rel_raw_record_reg[7][DECREASE_LSB+:DECREASE_WIDTH],
        enq_raw_record_reg[7][DECREASE_LSB+:DECREASE_WIDTH],
        fb_raw_record_reg[6][DECREASE_LSB+:DECREASE_WIDTH]
      }),
      .search_data(decrease_value),
      .write_valid(aux_write_valid[8+:4]),
      .write_addr(aux_write_addr[8*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(decrease_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(WINDOW_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(8 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_8882}),
      .SEARCH_STAGES(SEARCH_887),
      .VIEW_WIDTH(CWND_WIDTH)
  ) u_window (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[8], enq_valid[8] && enq_accept[8], fb_event[8]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[8], enq_bank[8], fb_bank[8]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[8], enq_addr[8], fb_addr[8]}),
      .push_data({
        tmo_window_new,
        cmd_window_new,
        rel_window_new,
        window_value[88+:WINDOW_WIDTH],
        fb_ai_new,
        fb_inflight_new,
        fb_cwnd_new
      }),
      .search_bank({rel_bank[8], enq_bank[8], fb_bank[7]}),
      .search_addr({rel_addr[8], enq_addr[8], fb_addr[7]}),
      .search_stored({
        cwnd_bounds(rel_profile_8),
        rel_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH],
        cwnd_bounds(enq_profile_8),
        enq_raw_record_reg[8][WINDOW_LSB+:WINDOW_WIDTH],
        cwnd_bounds(fb_profile_7),
        fb_raw_record_reg[7][WINDOW_LSB+:WINDOW_WIDTH]
      }),
      .search_data(window_value),
      .write_valid(aux_write_valid[12+:4]),
      .write_addr(aux_write_addr[12*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(window_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(SCHED_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(9 + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_9992}),
      .SEARCH_STAGES(STAGES_9992[23:0])
  ) u_sched_state (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[9], enq_valid[9] && enq_accept[9], fb_event[9]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[9], enq_bank[9], fb_bank[9]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[9], enq_addr[9], fb_addr[9]}),
      .push_data({
        tmo_sched_new,
        cmd_sched_new,
        rel_linked_new,
        rel_state_new,
        enq_linked_new,
        enq_state_new,
        fb_linked_new,
        fb_state_new
      }),
      .search_bank({rel_bank[9], enq_bank[9], fb_bank[9]}),
      .search_addr({rel_addr[9], enq_addr[9], fb_addr[9]}),
      .search_stored({
        rel_raw_record_reg[9][SCHED_LSB+:SCHED_WIDTH],
        enq_raw_record_reg[9][SCHED_LSB+:SCHED_WIDTH],
        fb_raw_record_reg[9][SCHED_LSB+:SCHED_WIDTH]
      }),
      .search_data(sched_value),
      .write_valid(aux_write_valid[16+:4]),
      .write_addr(aux_write_addr[16*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(sched_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(TIMER_LIVE_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(APPLY_STAGE + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_8882}),
      .SEARCH_STAGES(SEARCH_887)
  ) u_timer_live (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[8], enq_valid[8] && enq_accept[8], fb_event[8]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[8], enq_bank[8], fb_bank[8]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[8], enq_addr[8], fb_addr[8]}),
      .push_data({
        tmo_timer_new[0+:TIMER_LIVE_WIDTH],
        cmd_timer_new[0+:TIMER_LIVE_WIDTH],
        rel_live_new,
        timer_live_value[TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH],
        fb_live_new
      }),
      .search_bank({rel_bank[8], enq_bank[8], fb_bank[7]}),
      .search_addr({rel_addr[8], enq_addr[8], fb_addr[7]}),
      .search_stored({
        rel_raw_record_reg[8][TIMER_LIVE_LSB+:TIMER_LIVE_WIDTH],
        enq_raw_record_reg[8][TIMER_LIVE_LSB+:TIMER_LIVE_WIDTH],
        fb_raw_record_reg[7][TIMER_LIVE_LSB+:TIMER_LIVE_WIDTH]
      }),
      .search_data(timer_live_value),
      .write_valid(timer_aux_write_valid[0+:NUM_BANKS]),
      .write_addr(timer_aux_write_addr[0+:NUM_BANKS*ADDR_WIDTH]),
      .write_data(timer_live_write)
  );

  // Feedback reads the fixed timer group where a timeout operation issued a
  // cycle before it has pushed it, so that feedback never writes back a copy
  // older than that operation's.
  localparam FB_FIXED_STAGE = TIMEOUT_STAGE;
  localparam MARKS_FIXED_LSB = TIMER_BOUNDARY_LSB - TIMER_LIVE_WIDTH;

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(TIMER_FIXED_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(FB_FIXED_STAGE + RECORD_WRITE_STAGE),
      .NUM_PUSH(5),
      .NUM_SEARCH(3),
      .PUSH_STAGES({TIMEOUT_STAGE[7:0], STAGES_2222[31:8], FB_FIXED_STAGE[7:0]}),
      .SEARCH_STAGES({STAGES_2222[23:8], FB_FIXED_STAGE[7:0]})
  ) u_timer_fixed (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_write, cmd_write, rel_valid[2], enq_push_2, fb_event[FB_FIXED_STAGE]}),
      .push_bank({tmo_bank, cmd_bank, rel_bank[2], enq_bank[2], fb_bank[FB_FIXED_STAGE]}),
      .push_addr({tmo_addr, cmd_addr, rel_addr[2], enq_addr[2], fb_addr[FB_FIXED_STAGE]}),
      .push_data({
        tmo_timer_new[TIMER_LIVE_WIDTH+:TIMER_FIXED_WIDTH],
        cmd_timer_new[TIMER_LIVE_WIDTH+:TIMER_FIXED_WIDTH],
        timer_fixed_value
      }),
      .search_bank({rel_bank[2], enq_bank[2], fb_bank[FB_FIXED_STAGE]}),
      .search_addr({rel_addr[2], enq_addr[2], fb_addr[FB_FIXED_STAGE]}),
      .search_stored({
        rel_rd_record[TIMER_FIXED_LSB+:TIMER_FIXED_WIDTH],
        enq_rd_record[TIMER_FIXED_LSB+:TIMER_FIXED_WIDTH],
        fb_raw_record_reg[FB_FIXED_STAGE][TIMER_FIXED_LSB+:TIMER_FIXED_WIDTH]
      }),
      .search_data(timer_fixed_value),
      .write_valid(timer_aux_write_valid[NUM_BANKS+:NUM_BANKS]),
      .write_addr(timer_aux_write_addr[NUM_BANKS*ADDR_WIDTH+:NUM_BANKS*ADDR_WIDTH]),
      .write_data(timer_fixed_write)
  );

  // Feedback reads boundary, boundary_old and fire_count at stage 2 for the
  // probe echo. A timeout operation pushes them at its stage 2 and a command
  // at its own, so this group only forwards them. The arrays take the values
  // from the fixed timer group, so its write port is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(TIMER_MARKS_WIDTH),
      .WRITE_STAGE(RECORD_WRITE_STAGE),
      .LAST_STAGE(DATA_STAGE + RECORD_WRITE_STAGE),
      .NUM_PUSH(2),
      .NUM_SEARCH(1),
      .PUSH_STAGES({16'd0, DATA_STAGE[7:0], STAGES_2222[7:0]}),
      .SEARCH_STAGES({16'd0, DATA_STAGE[7:0]})
  ) u_timer_marks (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_marks_push, cmd_write}),
      .push_bank({tmo_marks_bank, cmd_bank}),
      .push_addr({tmo_marks_addr, cmd_addr}),
      .push_data({tmo_marks_new, cmd_timer_new[TIMER_BOUNDARY_LSB+:TIMER_MARKS_WIDTH]}),
      .search_bank(fb_bank[2]),
      .search_addr(fb_addr[2]),
      .search_stored(fb_rd_record[TIMER_FIXED_LSB+MARKS_FIXED_LSB+:TIMER_MARKS_WIDTH]),
      .search_data(timer_marks_value),
      .write_valid(),
      .write_addr(),
      .write_data()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // record write data
  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_gather
      assign record_wr_data[g*RECORD_WIDTH+:RECORD_WIDTH] = {
        timer_fixed_write[g*TIMER_FIXED_WIDTH+:TIMER_FIXED_WIDTH],
        timer_live_write[g*TIMER_LIVE_WIDTH+:TIMER_LIVE_WIDTH],
        sched_write[g*SCHED_WIDTH+:SCHED_WIDTH],
        window_write[g*WINDOW_WIDTH+:WINDOW_WIDTH],
        decrease_write[g*DECREASE_WIDTH+:DECREASE_WIDTH],
        delay_write[g*DELAY_WIDTH+:DELAY_WIDTH],
        min_write[g*MIN_WIDTH+:MIN_WIDTH],
        ident_write[g*IDENT_WIDTH+:IDENT_WIDTH]
      };
    end
  endgenerate

endmodule
