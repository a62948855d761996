module lcc_path_sel #(
    parameter NUM_PATHS = 16,
    parameter MP_EN     = 1
) (
    input  wire                    clk,
    input  wire                    rst,
    // selection
    input  wire                    in_valid,
    input  wire [NUM_PATHS*16-1:0] in_row,
    input  wire [             4:0] in_path_count,
    input  wire [            12:0] in_conn,
    output wire                    out_valid,
    output wire [             3:0] out_slot,
    output wire [            15:0] out_entropy,
    // score update
    input  wire                    update_valid,
    input  wire [            15:0] update_slot_in,
    input  wire [             2:0] update_type,
    input  wire                    update_marked,
    input  wire                    update_probe_echo,
    input  wire                    update_last_live,
    input  wire [             3:0] ack_step,
    input  wire [             3:0] ecn_penalty,
    input  wire [             3:0] trim_penalty,
    input  wire [             2:0] bad_limit,
    input  wire [             3:0] score_init,
    output reg  [            15:0] update_slot_out,
    output wire                    update_recycled,
    // entropy
    input  wire [            12:0] entropy_conn,
    input  wire [             3:0] entropy_slot,
    input  wire [             3:0] entropy_epoch,
    output wire [            15:0] entropy_value
);

  `include "lcc_defs.vh"

  localparam SLOT_INDEX_WIDTH = PATH_FIELD_WIDTH;
  localparam SUM_WIDTH = 8;
  localparam DRAW_WIDTH = 16;

  function automatic [ENTROPY_WIDTH-1:0] connection_hash;
    input [CONN_FIELD_WIDTH-1:0] connection;
    begin
      connection_hash = connection * ENTROPY_MULTIPLIER;
    end
  endfunction

  function automatic [ENTROPY_WIDTH-1:0] slot_tag;
    input [SLOT_INDEX_WIDTH-1:0] slot_index;
    input [EPOCH_WIDTH-1:0] slot_epoch;
    begin
      slot_tag = {slot_epoch, slot_index, slot_epoch, slot_index};
    end
  endfunction

  // The low half of the scaled draw is dropped by definition.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SUM_WIDTH-1:0] draw_point;
    input [DRAW_WIDTH-1:0] draw;
    input [SUM_WIDTH-1:0] total;
    reg [DRAW_WIDTH+SUM_WIDTH-1:0] scaled;
    begin
      scaled     = draw * total;
      draw_point = scaled[DRAW_WIDTH+:SUM_WIDTH];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // entropy
  assign entropy_value = connection_hash(entropy_conn) ^ slot_tag(entropy_slot, entropy_epoch);

  // score update
  wire [SCORE_WIDTH-1:0] score = update_slot_in[SLOT_SCORE_LSB+:SCORE_WIDTH];
  wire [EPOCH_WIDTH-1:0] epoch = update_slot_in[SLOT_EPOCH_LSB+:EPOCH_WIDTH];
  wire [BAD_COUNT_WIDTH-1:0] bad_count = update_slot_in[SLOT_BAD_LSB+:BAD_COUNT_WIDTH];
  wire probing = update_slot_in[SLOT_PROBING_BIT];

  wire is_acknowledge = update_type == FB_TYPE_ACK || update_type == FB_TYPE_ECN;
  wire is_trim = update_type == FB_TYPE_NACK;
  // An ECN-echo record always carries at least one mark.
  wire marked = update_marked || update_type == FB_TYPE_ECN;
  wire good_event = update_valid && is_acknowledge && !marked;
  wire bad_event = update_valid && (is_acknowledge && marked || is_trim);

  wire [SCORE_WIDTH:0] raised = {1'b0, score} + {1'b0, ack_step};
  wire [SCORE_WIDTH-1:0] penalty = is_trim ? trim_penalty : ecn_penalty;
  wire [SCORE_WIDTH:0] lowered = {1'b0, score} - {1'b0, penalty};
  wire [SCORE_WIDTH-1:0] raised_score = raised[SCORE_WIDTH] ? SCORE_MAX[SCORE_WIDTH-1:0] : raised[SCORE_WIDTH-1:0];
  wire [SCORE_WIDTH-1:0] lowered_score = lowered[SCORE_WIDTH] ? {SCORE_WIDTH{1'b0}} : lowered[SCORE_WIDTH-1:0];
  wire [BAD_COUNT_WIDTH-1:0] bad_raised = &bad_count ? bad_count : bad_count + 1'b1;
  wire [SCORE_WIDTH-1:0] restored_score = score < score_init ? score_init : score;
  // Only the probe's own acknowledgement ends probing, since a late ACK of an
  // older epoch names the same slot. A marked one ends it too, since the path
  // delivered the probe.
  wire probe_answered = update_valid && is_acknowledge && probing && update_probe_echo;

  // Only trims count towards a recycle, since marks from a shared bottleneck
  // reach every path and would keep most slots waiting for probes. The last
  // live slot of several keeps its epoch.
  assign update_recycled = bad_event && is_trim && bad_raised >= bad_limit && !update_last_live;

  always @* begin
    update_slot_out = update_slot_in;
    if (update_recycled) begin
      update_slot_out[SLOT_SCORE_LSB+:SCORE_WIDTH] = {SCORE_WIDTH{1'b0}};
      update_slot_out[SLOT_EPOCH_LSB+:EPOCH_WIDTH] = epoch + 1'b1;
      update_slot_out[SLOT_DORMANT_BIT] = 1'b0;
      update_slot_out[SLOT_BAD_LSB+:BAD_COUNT_WIDTH] = {BAD_COUNT_WIDTH{1'b0}};
    end else if (bad_event) begin
      update_slot_out[SLOT_SCORE_LSB+:SCORE_WIDTH] = lowered_score;
      if (is_trim) begin
        update_slot_out[SLOT_BAD_LSB+:BAD_COUNT_WIDTH] = bad_raised;
      end
    end else if (good_event && probing) begin
      if (update_probe_echo) begin
        update_slot_out[SLOT_SCORE_LSB+:SCORE_WIDTH]   = restored_score;
        update_slot_out[SLOT_BAD_LSB+:BAD_COUNT_WIDTH] = {BAD_COUNT_WIDTH{1'b0}};
      end
    end else if (good_event) begin
      update_slot_out[SLOT_SCORE_LSB+:SCORE_WIDTH]   = raised_score;
      update_slot_out[SLOT_BAD_LSB+:BAD_COUNT_WIDTH] = {BAD_COUNT_WIDTH{1'b0}};
    end
    // a recycled slot waits for its probe like a timed-out one
    update_slot_out[SLOT_PROBING_BIT] = update_recycled || (probing && !probe_answered);
  end

  // selection pipeline
  reg [PATH_SELECT_LATENCY-1:0] valid_reg;
  reg [SUM_WIDTH-1:0] stage1_prefix_reg[0:NUM_PATHS-1];
  reg [SUM_WIDTH-1:0] stage2_prefix_reg[0:NUM_PATHS-1];
  reg [SUM_WIDTH-1:0] stage1_total_reg;
  reg [DRAW_WIDTH-1:0] stage1_draw_reg;
  reg [SUM_WIDTH-1:0] stage2_point_reg;
  reg [CONN_FIELD_WIDTH-1:0] stage1_conn_reg;
  reg [ENTROPY_WIDTH-1:0] stage2_hash_reg;
  reg [NUM_PATHS*EPOCH_WIDTH-1:0] stage1_epoch_reg;
  reg [NUM_PATHS*EPOCH_WIDTH-1:0] stage2_epoch_reg;
  reg [SLOT_INDEX_WIDTH-1:0] out_slot_reg;
  reg [ENTROPY_WIDTH-1:0] out_entropy_reg;

  reg [NUM_PATHS-1:0] used;
  reg [NUM_PATHS-1:0] live;
  reg [NUM_PATHS-1:0] scored;
  reg [SCORE_WIDTH-1:0] weight[0:NUM_PATHS-1];
  reg [SUM_WIDTH-1:0] prefix[0:NUM_PATHS-1];
  reg [NUM_PATHS*EPOCH_WIDTH-1:0] row_epochs;
  reg [NUM_PATHS-1:0] beyond;
  reg [NUM_PATHS-1:0] chosen;
  reg previous;
  reg [SLOT_INDEX_WIDTH-1:0] chosen_slot;
  reg [EPOCH_WIDTH-1:0] chosen_epoch;

  assign out_valid   = valid_reg[PATH_SELECT_LATENCY-1];
  assign out_slot    = out_slot_reg;
  assign out_entropy = out_entropy_reg;

  // stage 1 weights and running sums
  always @* begin : weigh
    integer path;
    integer span;
    for (path = 0; path < NUM_PATHS; path = path + 1) begin
      used[path] = (MP_EN == 0) ? (path == 0) : ({27'd0, in_path_count} > path);
      live[path] = used[path] && !in_row[SLOT_WIDTH*path+SLOT_PROBING_BIT];
      scored[path] = live[path] && in_row[SLOT_WIDTH*path+SLOT_SCORE_LSB+:SCORE_WIDTH] != {SCORE_WIDTH{1'b0}};
      row_epochs[EPOCH_WIDTH*path+:EPOCH_WIDTH] = in_row[SLOT_WIDTH*path+SLOT_EPOCH_LSB+:EPOCH_WIDTH];
    end
    for (path = 0; path < NUM_PATHS; path = path + 1) begin
      // A probing slot carries only its probe, unless every used slot probes.
      if (|scored) begin
        weight[path] = live[path] ? in_row[SLOT_WIDTH*path+SLOT_SCORE_LSB+:SCORE_WIDTH] : {SCORE_WIDTH{1'b0}};
      end else if (|live) begin
        weight[path] = {{(SCORE_WIDTH - 1) {1'b0}}, live[path]};
      end else begin
        weight[path] = {{(SCORE_WIDTH - 1) {1'b0}}, used[path]};
      end
    end
    // Running sums by a Sklansky prefix network, so the adds stack in
    // log2(NUM_PATHS) levels and their ripples overlap.
    for (path = 0; path < NUM_PATHS; path = path + 1) begin
      prefix[path] = {{(SUM_WIDTH - SCORE_WIDTH) {1'b0}}, weight[path]};
    end
    for (span = 1; span < NUM_PATHS; span = span * 2) begin
      for (path = 0; path < NUM_PATHS; path = path + 1) begin
        if ((path & span) != 0) begin
          prefix[path] = prefix[path] + prefix[(path&~(2*span-1))+span-1];
        end
      end
    end
  end

  // stage 3 slot and entropy
  always @* begin : choose
    integer path;
    for (path = 0; path < NUM_PATHS; path = path + 1) begin
      beyond[path] = stage2_prefix_reg[path] > stage2_point_reg;
    end
    // running sums never fall, so the first slot beyond the draw is an edge
    previous     = 1'b0;
    chosen_slot  = {SLOT_INDEX_WIDTH{1'b0}};
    chosen_epoch = {EPOCH_WIDTH{1'b0}};
    for (path = 0; path < NUM_PATHS; path = path + 1) begin
      chosen[path] = beyond[path] && !previous;
      previous = beyond[path];
      if (chosen[path]) begin
        chosen_slot  = chosen_slot | path[SLOT_INDEX_WIDTH-1:0];
        chosen_epoch = chosen_epoch | stage2_epoch_reg[EPOCH_WIDTH*path+:EPOCH_WIDTH];
      end
    end
  end

  // pipeline control
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {PATH_SELECT_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[PATH_SELECT_LATENCY-2:0], in_valid};
    end
  end

  // pipeline data
  always @(posedge clk) begin : carry
    integer path;
    for (path = 0; path < NUM_PATHS; path = path + 1) begin
      stage1_prefix_reg[path] <= prefix[path];
      stage2_prefix_reg[path] <= stage1_prefix_reg[path];
    end
    stage1_total_reg <= prefix[NUM_PATHS-1];
    stage1_conn_reg  <= in_conn;
    stage1_epoch_reg <= row_epochs;
    stage2_point_reg <= draw_point(stage1_draw_reg, stage1_total_reg);
    stage2_hash_reg  <= connection_hash(stage1_conn_reg);
    stage2_epoch_reg <= stage1_epoch_reg;
    out_slot_reg     <= chosen_slot;
    out_entropy_reg  <= stage2_hash_reg ^ slot_tag(chosen_slot, chosen_epoch);
  end

  // draw source
  generate
    if (MP_EN != 0) begin : g_lfsr
      reg [DRAW_WIDTH-1:0] lfsr_reg;

      always @(posedge clk) begin
        if (rst) begin
          lfsr_reg <= LFSR_SEED;
        end else if (in_valid) begin
          lfsr_reg <= (lfsr_reg >> 1) ^ (lfsr_reg[0] ? LFSR_TAPS : {DRAW_WIDTH{1'b0}});
        end
      end

      always @(posedge clk) begin
        stage1_draw_reg <= lfsr_reg;
      end
    end else begin : g_single_path
      always @(posedge clk) begin
        stage1_draw_reg <= {DRAW_WIDTH{1'b0}};
      end
    end
  endgenerate

endmodule
