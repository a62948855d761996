module lcc_store_path_update #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1
) (
    clk,
    rst,
    event_4,
    path_4,
    type_4,
    marked_4,
    probe_echo,
    answers_period,
    answers_exposed,
    profile_4,
    row_in,
    row_new
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  input wire event_4;
  input wire [PATH_FIELD_WIDTH-1:0] path_4;
  input wire [FB_TYPE_WIDTH-1:0] type_4;
  input wire marked_4;
  input wire probe_echo;
  input wire answers_period;
  input wire answers_exposed;
  input wire [PW-1:0] profile_4;
  input wire [ROW_WIDTH-1:0] row_in;
  output reg [ROW_WIDTH-1:0] row_new;

  wire [3:0] path_index = path_4;
  wire [15:0] slot_in = row_in[path_index*SLOT_WIDTH+:SLOT_WIDTH];
  wire [15:0] slot_scored;
  reg  [15:0] slot_out;

  // heard and exposed marks, by the period of the answered grant
  always @* begin
    slot_out = slot_scored;
    if (answers_period) slot_out[SLOT_HEARD_BIT] = 1'b1;
    if (answers_exposed) slot_out[SLOT_EXPOSED_BIT] = 1'b0;
  end

  always @* begin
    row_new = row_in;
    row_new[path_index*SLOT_WIDTH+:SLOT_WIDTH] = slot_out;
  end

  // whether the event's slot is the last of several used slots not probing
  wire [PATH_COUNT_WIDTH-1:0] path_count = profile_4[PROFILE_PATH_COUNT_LSB+:PATH_COUNT_WIDTH];
  reg [NUM_PATHS-1:0] live_slots;
  reg [NUM_PATHS-1:0] event_slot;

  always @* begin : l_live
    integer slot;
    for (slot = 0; slot < NUM_PATHS; slot = slot + 1) begin
      live_slots[slot] = {{(32 - PATH_COUNT_WIDTH) {1'b0}}, path_count} > slot
          && !row_in[slot*SLOT_WIDTH+SLOT_PROBING_BIT];
      event_slot[slot] = {28'd0, path_index} == slot;
    end
  end

  wire last_live = MP_EN != 0 && NUM_PATHS > 1 && path_count > 1 && live_slots == event_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  lcc_path_sel #(
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN)
  ) u_path (
      .clk              (clk),
      .rst              (rst),
      .in_valid         (1'b0),
      .in_row           ({ROW_WIDTH{1'b0}}),
      .in_path_count    (5'd0),
      .in_conn          (13'd0),
      .out_valid        (),
      .out_slot         (),
      .out_entropy      (),
      .update_valid     (event_4),
      .update_slot_in   (slot_in),
      .update_type      (type_4),
      .update_marked    (marked_4),
      .update_probe_echo(probe_echo),
      .update_last_live (last_live),
      .ack_step         (profile_4[PROFILE_ACK_STEP_LSB+:4]),
      .ecn_penalty      (profile_4[PROFILE_ECN_PENALTY_LSB+:4]),
      .trim_penalty     (profile_4[PROFILE_TRIM_PENALTY_LSB+:4]),
      .bad_limit        (profile_4[PROFILE_BAD_LIMIT_LSB+:3]),
      .score_init       (profile_4[PROFILE_SCORE_INIT_LSB+:4]),
      .update_slot_out  (slot_scored),
      .update_recycled  (),
      .entropy_conn     (13'd0),
      .entropy_slot     (4'd0),
      .entropy_epoch    (4'd0),
      .entropy_value    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
