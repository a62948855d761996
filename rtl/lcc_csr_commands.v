module lcc_csr_commands #(
    parameter NUM_CONN = 8192
) (
    clk,
    rst,
    init_done,
    field_write,
    field_conn,
    field_class,
    ctrl_write,
    write_op,
    conn_field,
    class_field,
    busy,
    done_flag,
    refused_flag,
    refusal_pulse,
    conn_data,
    cmd_valid,
    cmd_ready,
    cmd_op,
    cmd_conn,
    cmd_class,
    cmd_done,
    cmd_refused,
    cmd_read_data
);

  `include "lcc_defs.vh"
  `include "lcc_csr_defs.vh"

  localparam integer CONN_BOUND = NUM_CONN;
  localparam [CONN_FIELD_WIDTH:0] CONN_LIMIT = CONN_BOUND[CONN_FIELD_WIDTH:0];

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire field_write;
  input wire [CONN_FIELD_WIDTH-1:0] field_conn;
  input wire [CLASS_WIDTH-1:0] field_class;
  input wire ctrl_write;
  input wire [OP_WIDTH-1:0] write_op;
  output wire [CONN_FIELD_WIDTH-1:0] conn_field;
  output wire [CLASS_WIDTH-1:0] class_field;
  output wire busy;
  output wire done_flag;
  output wire refused_flag;
  output wire refusal_pulse;
  output wire [CONN_DATA_WIDTH-1:0] conn_data;
  output wire cmd_valid;
  input wire cmd_ready;
  output wire [OP_WIDTH-1:0] cmd_op;
  output wire [CONN_FIELD_WIDTH-1:0] cmd_conn;
  output wire [CLASS_WIDTH-1:0] cmd_class;
  input wire cmd_done;
  input wire cmd_refused;
  input wire [CONN_DATA_WIDTH-1:0] cmd_read_data;

  // CMD_CONN fields
  reg [CONN_FIELD_WIDTH-1:0] cmd_conn_field_reg;
  reg [CLASS_WIDTH-1:0] cmd_class_field_reg;
  reg [CONN_DATA_WIDTH-1:0] conn_data_reg;

  // command state
  reg cmd_busy_reg;
  reg cmd_done_flag_reg;
  reg cmd_refused_flag_reg;
  reg cmd_valid_reg;
  reg [OP_WIDTH-1:0] cmd_op_reg;
  reg [CONN_FIELD_WIDTH-1:0] cmd_conn_reg;
  reg [CLASS_WIDTH-1:0] cmd_class_reg;
  reg cmd_refusal_pulse_reg;
  reg cmd_refusal_pending_reg;

  // command start and refusal
  wire conn_in_range = {1'b0, cmd_conn_field_reg} < CONN_LIMIT;
  wire cmd_start = ctrl_write && !cmd_busy_reg && init_done && write_op != CMD_NONE && conn_in_range;
  wire cmd_refusal = ctrl_write && !cmd_start;
  wire cmd_finish = cmd_busy_reg && cmd_done;
  wire store_refusal = cmd_finish && cmd_refused;

  assign conn_field = cmd_conn_field_reg;
  assign class_field = cmd_class_field_reg;
  assign busy = cmd_busy_reg;
  assign done_flag = cmd_done_flag_reg;
  assign refused_flag = cmd_refused_flag_reg;
  assign refusal_pulse = cmd_refusal_pulse_reg;
  assign conn_data = conn_data_reg;
  assign cmd_valid = cmd_valid_reg;
  assign cmd_op = cmd_op_reg;
  assign cmd_conn = cmd_conn_reg;
  assign cmd_class = cmd_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmd_conn_field_reg  <= {CONN_FIELD_WIDTH{1'b0}};
      cmd_class_field_reg <= {CLASS_WIDTH{1'b0}};
    end else if (field_write) begin
      cmd_conn_field_reg  <= field_conn;
      cmd_class_field_reg <= field_class;
    end
  end

  // connection commands
  always @(posedge clk) begin
    if (rst) begin
      cmd_busy_reg            <= 1'b0;
      cmd_done_flag_reg       <= 1'b0;
      cmd_refused_flag_reg    <= 1'b0;
      cmd_valid_reg           <= 1'b0;
      cmd_op_reg              <= CMD_NONE;
      cmd_conn_reg            <= {CONN_FIELD_WIDTH{1'b0}};
      cmd_class_reg           <= {CLASS_WIDTH{1'b0}};
      cmd_refusal_pulse_reg   <= 1'b0;
      cmd_refusal_pending_reg <= 1'b0;
      conn_data_reg           <= {CONN_DATA_WIDTH{1'b0}};
    end else begin
      // A refusal while busy can meet the store's refusal of the running
      // command in one cycle. The second count is taken in the next cycle,
      // in which neither kind of refusal can occur.
      cmd_refusal_pulse_reg   <= cmd_refusal || store_refusal || cmd_refusal_pending_reg;
      cmd_refusal_pending_reg <= cmd_refusal && store_refusal;
      if (cmd_valid_reg && cmd_ready) begin
        cmd_valid_reg <= 1'b0;
      end
      if (cmd_start) begin
        cmd_busy_reg         <= 1'b1;
        cmd_done_flag_reg    <= 1'b0;
        cmd_refused_flag_reg <= 1'b0;
        cmd_valid_reg        <= 1'b1;
        cmd_op_reg           <= write_op;
        cmd_conn_reg         <= cmd_conn_field_reg;
        cmd_class_reg        <= cmd_class_field_reg;
      end else begin
        // A refusal while busy only counts, so that CMD_STATUS keeps
        // describing the running command.
        if (cmd_finish) begin
          cmd_busy_reg      <= 1'b0;
          cmd_done_flag_reg <= 1'b1;
        end else if (cmd_refusal && !cmd_busy_reg) begin
          cmd_done_flag_reg <= 1'b1;
        end
        if ((cmd_refusal && !cmd_busy_reg) || store_refusal) begin
          cmd_refused_flag_reg <= 1'b1;
        end
      end
      if (cmd_finish && cmd_op_reg == CMD_READ && !cmd_refused) begin
        conn_data_reg <= cmd_read_data;
      end
    end
  end

endmodule
