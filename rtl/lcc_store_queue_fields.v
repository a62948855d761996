module lcc_store_queue_fields #(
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
    rel_stage_stale,
    rel_stage_bank,
    rel_stage_addr,
    rel_profile_3,
    queue_rd_data,
    pacing_rd_data,
    path_rd_data,
    fb_pace_valid,
    fb_pace_new,
    fb_row_new,
    enq_head_new,
    enq_tail_new,
    enq_pending_new,
    rel_head_new,
    rel_pending_new,
    rel_release_new,
    cmd_write_queue,
    cmd_write_pacing,
    cmd_write_row,
    cmd_bank,
    cmd_addr,
    cmd_head_new,
    cmd_tail_new,
    cmd_pace_new,
    cmd_release_new,
    cmd_row_new,
    tmo_row_push,
    tmo_row_bank,
    tmo_row_addr,
    tmo_row_new,
    head_value,
    enq_tail_value,
    pending_value,
    pace_value,
    release_value,
    path_value,
    queue_wr_valid,
    queue_wr_addr,
    queue_wr_data,
    pacing_wr_valid,
    pacing_wr_addr,
    pacing_wr_data,
    path_wr_valid,
    path_wr_addr,
    path_wr_data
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
  input wire [LAST_STAGE-2:0] rel_stage_stale;
  input wire [LAST_STAGE*BANK_WIDTH-1:0] rel_stage_bank;
  input wire [LAST_STAGE*ADDR_WIDTH-1:0] rel_stage_addr;
  input wire [PW-1:0] rel_profile_3;
  input wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  input wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  input wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;
  input wire fb_pace_valid;
  input wire [PACE_WIDTH-1:0] fb_pace_new;
  input wire [ROW_WIDTH-1:0] fb_row_new;
  input wire [HEAD_WIDTH-1:0] enq_head_new;
  input wire [POOL_WIDTH-1:0] enq_tail_new;
  input wire [COUNT_WIDTH-1:0] enq_pending_new;
  input wire [HEAD_WIDTH-1:0] rel_head_new;
  input wire [COUNT_WIDTH-1:0] rel_pending_new;
  input wire [31:0] rel_release_new;
  input wire cmd_write_queue;
  input wire cmd_write_pacing;
  input wire cmd_write_row;
  input wire [BANK_WIDTH-1:0] cmd_bank;
  input wire [ADDR_WIDTH-1:0] cmd_addr;
  input wire [HEAD_WIDTH-1:0] cmd_head_new;
  input wire [POOL_WIDTH-1:0] cmd_tail_new;
  input wire [PACE_WIDTH-1:0] cmd_pace_new;
  input wire [31:0] cmd_release_new;
  input wire [ROW_WIDTH-1:0] cmd_row_new;
  input wire tmo_row_push;
  input wire [BANK_WIDTH-1:0] tmo_row_bank;
  input wire [ADDR_WIDTH-1:0] tmo_row_addr;
  input wire [ROW_WIDTH-1:0] tmo_row_new;
  output wire [3*HEAD_WIDTH-1:0] head_value;
  output wire [POOL_WIDTH-1:0] enq_tail_value;
  output wire [3*COUNT_WIDTH-1:0] pending_value;
  output wire [2*PACE_WIDTH-1:0] pace_value;
  output wire [3*32-1:0] release_value;
  output wire [2*ROW_WIDTH-1:0] path_value;
  output wire [NUM_BANKS-1:0] queue_wr_valid;
  output wire [NUM_BANKS*ADDR_WIDTH-1:0] queue_wr_addr;
  output wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_wr_data;
  output wire [NUM_BANKS-1:0] pacing_wr_valid;
  output wire [NUM_BANKS*ADDR_WIDTH-1:0] pacing_wr_addr;
  output wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_wr_data;
  output wire [NUM_BANKS-1:0] path_wr_valid;
  output wire [NUM_BANKS*ADDR_WIDTH-1:0] path_wr_addr;
  output wire [NUM_BANKS*ROW_WIDTH-1:0] path_wr_data;

  // stage positions
  wire fb_event[2:LAST_STAGE];
  wire [BANK_WIDTH-1:0] fb_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] fb_addr[1:LAST_STAGE];
  wire enq_valid[1:LAST_STAGE];
  wire enq_accept[2:LAST_STAGE];
  wire [BANK_WIDTH-1:0] enq_bank[1:LAST_STAGE];
  wire [ADDR_WIDTH-1:0] enq_addr[1:LAST_STAGE];
  wire rel_valid[1:LAST_STAGE];
  wire rel_stale[2:LAST_STAGE];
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
      assign rel_stale[stage]  = rel_stage_stale[stage-2];
    end
  endgenerate

  wire enq_push_2 = enq_valid[2] && enq_accept[2];
  wire rel_live_8 = rel_valid[8] && !rel_stale[8];

  function automatic [2*PACE_WIDTH-1:0] pace_bounds;
    input [PW-1:0] profile;
    begin
      pace_bounds = {
        profile[PROFILE_PACE_MAX_LSB+:PACE_WIDTH], profile[PROFILE_PACE_MIN_LSB+:PACE_WIDTH]
      };
    end
  endfunction

  // stored values by reader stage
  wire [QUEUE_WIDTH-1:0] fb_rd_queue = queue_rd_data[fb_bank[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] fb_rd_pacing = pacing_rd_data[fb_bank[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [ROW_WIDTH-1:0] fb_rd_path = path_rd_data[fb_bank[2]*ROW_WIDTH+:ROW_WIDTH];
  wire [QUEUE_WIDTH-1:0] enq_rd_queue = queue_rd_data[enq_bank[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] enq_rd_pacing = pacing_rd_data[enq_bank[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [QUEUE_WIDTH-1:0] rel_rd_queue = queue_rd_data[rel_bank[2]*QUEUE_WIDTH+:QUEUE_WIDTH];
  wire [PACING_WIDTH-1:0] rel_rd_pacing = pacing_rd_data[rel_bank[2]*PACING_WIDTH+:PACING_WIDTH];
  wire [ROW_WIDTH-1:0] rel_rd_path = path_rd_data[rel_bank[2]*ROW_WIDTH+:ROW_WIDTH];
  reg [QUEUE_WIDTH-1:0] fb_raw_queue_reg[3:SCHED_STAGE];
  reg [PACING_WIDTH-1:0] fb_raw_pacing_reg[3:SCHED_STAGE];
  reg [ROW_WIDTH-1:0] fb_raw_path_reg[3:REL_PATH_STAGE];
  reg [PACING_WIDTH-1:0] enq_raw_pacing_reg[3:SCHED_STAGE];
  reg [QUEUE_WIDTH-1:0] rel_raw_queue_reg[3:SCHED_STAGE];
  reg [PACING_WIDTH-1:0] rel_raw_pacing_reg[3:SCHED_STAGE];
  reg [ROW_WIDTH-1:0] rel_raw_path_reg[3:REL_PATH_STAGE];

  always @(posedge clk) begin : l_stored
    integer s;
    for (s = SCHED_STAGE; s >= 4; s = s - 1) begin
      fb_raw_queue_reg[s]   <= fb_raw_queue_reg[s-1];
      fb_raw_pacing_reg[s]  <= fb_raw_pacing_reg[s-1];
      enq_raw_pacing_reg[s] <= enq_raw_pacing_reg[s-1];
      rel_raw_queue_reg[s]  <= rel_raw_queue_reg[s-1];
      rel_raw_pacing_reg[s] <= rel_raw_pacing_reg[s-1];
    end
    fb_raw_path_reg[4]    <= fb_raw_path_reg[3];
    rel_raw_path_reg[4]   <= rel_raw_path_reg[3];
    fb_raw_queue_reg[3]   <= fb_rd_queue;
    fb_raw_pacing_reg[3]  <= fb_rd_pacing;
    fb_raw_path_reg[3]    <= fb_rd_path;
    enq_raw_pacing_reg[3] <= enq_rd_pacing;
    rel_raw_queue_reg[3]  <= rel_rd_queue;
    rel_raw_pacing_reg[3] <= rel_rd_pacing;
    rel_raw_path_reg[3]   <= rel_rd_path;
  end

  wire [2*POOL_WIDTH-1:0] tail_value;

  assign enq_tail_value = tail_value[0+:POOL_WIDTH];

  wire [NUM_BANKS*HEAD_WIDTH-1:0] head_write;
  wire [NUM_BANKS*POOL_WIDTH-1:0] tail_write;
  wire [NUM_BANKS*COUNT_WIDTH-1:0] pending_write;
  wire [NUM_BANKS*PACE_WIDTH-1:0] pace_write;
  wire [NUM_BANKS*32-1:0] release_write;
  wire [2*NUM_BANKS-1:0] aux_write_valid;
  wire [2*NUM_BANKS*ADDR_WIDTH-1:0] aux_write_addr;
  wire [NUM_BANKS-1:0] pacing_aux_valid;
  wire [NUM_BANKS*ADDR_WIDTH-1:0] pacing_aux_addr;

  // queue groups, ports ENQ, REL, CMD
  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(HEAD_WIDTH),
      .WRITE_STAGE(QUEUE_WRITE_STAGE),
      .LAST_STAGE(9 + QUEUE_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(3),
      .PUSH_STAGES({8'd2, 8'd8, 8'd2}),
      .SEARCH_STAGES({8'd9, 8'd2, 8'd2})
  ) u_head (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_queue, rel_live_8, enq_push_2}),
      .push_bank({cmd_bank, rel_bank[8], enq_bank[2]}),
      .push_addr({cmd_addr, rel_addr[8], enq_addr[2]}),
      .push_data({cmd_head_new, rel_head_new, enq_head_new}),
      .search_bank({fb_bank[9], rel_bank[2], enq_bank[2]}),
      .search_addr({fb_addr[9], rel_addr[2], enq_addr[2]}),
      .search_stored({
        fb_raw_queue_reg[9][0+:HEAD_WIDTH], rel_rd_queue[0+:HEAD_WIDTH], enq_rd_queue[0+:HEAD_WIDTH]
      }),
      .search_data(head_value),
      .write_valid(queue_wr_valid),
      .write_addr(queue_wr_addr),
      .write_data(head_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(POOL_WIDTH),
      .WRITE_STAGE(QUEUE_WRITE_STAGE),
      .LAST_STAGE(8 + QUEUE_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(2),
      .PUSH_STAGES({8'd2, 8'd8, 8'd2}),
      .SEARCH_STAGES({8'd8, 8'd2})
  ) u_tail (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_queue, rel_live_8, enq_push_2}),
      .push_bank({cmd_bank, rel_bank[8], enq_bank[2]}),
      .push_addr({cmd_addr, rel_addr[8], enq_addr[2]}),
      .push_data({cmd_tail_new, tail_value[POOL_WIDTH+:POOL_WIDTH], enq_tail_new}),
      .search_bank({rel_bank[8], enq_bank[2]}),
      .search_addr({rel_addr[8], enq_addr[2]}),
      .search_stored({
        rel_raw_queue_reg[8][HEAD_WIDTH+:POOL_WIDTH], enq_rd_queue[HEAD_WIDTH+:POOL_WIDTH]
      }),
      .search_data(tail_value),
      .write_valid(aux_write_valid[0+:4]),
      .write_addr(aux_write_addr[0+:4*ADDR_WIDTH]),
      .write_data(tail_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(COUNT_WIDTH),
      .WRITE_STAGE(QUEUE_WRITE_STAGE),
      .LAST_STAGE(9 + QUEUE_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(3),
      .PUSH_STAGES({8'd2, 8'd8, 8'd2}),
      .SEARCH_STAGES({8'd9, 8'd8, 8'd2})
  ) u_pending (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_queue, rel_live_8, enq_push_2}),
      .push_bank({cmd_bank, rel_bank[8], enq_bank[2]}),
      .push_addr({cmd_addr, rel_addr[8], enq_addr[2]}),
      .push_data({{COUNT_WIDTH{1'b0}}, rel_pending_new, enq_pending_new}),
      .search_bank({fb_bank[9], rel_bank[8], enq_bank[2]}),
      .search_addr({fb_addr[9], rel_addr[8], enq_addr[2]}),
      .search_stored({
        fb_raw_queue_reg[9][HEAD_WIDTH+POOL_WIDTH+:COUNT_WIDTH],
        rel_raw_queue_reg[8][HEAD_WIDTH+POOL_WIDTH+:COUNT_WIDTH],
        enq_rd_queue[HEAD_WIDTH+POOL_WIDTH+:COUNT_WIDTH]
      }),
      .search_data(pending_value),
      .write_valid(aux_write_valid[4+:4]),
      .write_addr(aux_write_addr[4*ADDR_WIDTH+:4*ADDR_WIDTH]),
      .write_data(pending_write)
  );

  // pacing groups, ports FB, REL, CMD
  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(PACE_WIDTH),
      .WRITE_STAGE(PACING_WRITE_STAGE),
      .LAST_STAGE(REL_PACE_STAGE + PACING_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(1),
      .PUSH_STAGES({8'd2, 8'd3, FB_PACE_STAGE[7:0]}),
      .SEARCH_STAGES(8'd3),
      .VIEW_WIDTH(PACE_WIDTH)
  ) u_pace_value (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_pacing, rel_valid[3] && !rel_stale[3], fb_pace_valid}),
      .push_bank({cmd_bank, rel_bank[3], fb_bank[FB_PACE_STAGE]}),
      .push_addr({cmd_addr, rel_addr[3], fb_addr[FB_PACE_STAGE]}),
      .push_data({cmd_pace_new, pace_value[0+:PACE_WIDTH], fb_pace_new}),
      .search_bank(rel_bank[3]),
      .search_addr(rel_addr[3]),
      .search_stored({pace_bounds(rel_profile_3), rel_raw_pacing_reg[3][0+:PACE_WIDTH]}),
      .search_data(pace_value),
      .write_valid(pacing_wr_valid),
      .write_addr(pacing_wr_addr),
      .write_data(pace_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(32),
      .WRITE_STAGE(PACING_WRITE_STAGE),
      .LAST_STAGE(SCHED_STAGE + PACING_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(3),
      .PUSH_STAGES({8'd2, 8'd9, 8'd9}),
      .SEARCH_STAGES({8'd9, 8'd9, 8'd9})
  ) u_release (
      .clk(clk),
      .rst(rst),
      .push_valid({cmd_write_pacing, rel_valid[9] && !rel_stale[9], fb_event[9]}),
      .push_bank({cmd_bank, rel_bank[9], fb_bank[9]}),
      .push_addr({cmd_addr, rel_addr[9], fb_addr[9]}),
      .push_data({cmd_release_new, rel_release_new, release_value[0+:32]}),
      .search_bank({enq_bank[9], rel_bank[9], fb_bank[9]}),
      .search_addr({enq_addr[9], rel_addr[9], fb_addr[9]}),
      .search_stored({
        enq_raw_pacing_reg[9][32+:32], rel_raw_pacing_reg[9][32+:32], fb_raw_pacing_reg[9][32+:32]
      }),
      .search_data(release_value),
      .write_valid(pacing_aux_valid),
      .write_addr(pacing_aux_addr),
      .write_data(release_write)
  );

  lcc_store_forward #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH(ROW_WIDTH),
      .WRITE_STAGE(PATH_WRITE_STAGE),
      .LAST_STAGE(4 + PATH_WRITE_STAGE),
      .NUM_PUSH(3),
      .NUM_SEARCH(2),
      .PUSH_STAGES({TIMEOUT_ROW_STAGE[7:0], 8'd2, 8'd4}),
      .SEARCH_STAGES({8'd4, 8'd4})
  ) u_path_row (
      .clk(clk),
      .rst(rst),
      .push_valid({tmo_row_push, cmd_write_row, fb_event[4]}),
      .push_bank({tmo_row_bank, cmd_bank, fb_bank[4]}),
      .push_addr({tmo_row_addr, cmd_addr, fb_addr[4]}),
      .push_data({tmo_row_new, cmd_row_new, fb_row_new}),
      .search_bank({rel_bank[4], fb_bank[4]}),
      .search_addr({rel_addr[4], fb_addr[4]}),
      .search_stored({rel_raw_path_reg[4], fb_raw_path_reg[4]}),
      .search_data(path_value),
      .write_valid(path_wr_valid),
      .write_addr(path_wr_addr),
      .write_data(path_wr_data)
  );

  // queue and pacing write data
  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_gather
      assign queue_wr_data[g*QUEUE_WIDTH+:QUEUE_WIDTH] = {
        pending_write[g*COUNT_WIDTH+:COUNT_WIDTH],
        tail_write[g*POOL_WIDTH+:POOL_WIDTH],
        head_write[g*HEAD_WIDTH+:HEAD_WIDTH]
      };
      assign pacing_wr_data[g*PACING_WIDTH+:PACING_WIDTH] = {
        release_write[g*32+:32], pace_write[g*PACE_WIDTH+:PACE_WIDTH]
      };
    end
  endgenerate

endmodule
