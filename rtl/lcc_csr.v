module lcc_csr #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1,
    parameter TRIM_EN   = 1
) (
    clk,
    rst,
    port_rst,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    init_done,
    lead_ns,
    rtt_horizon,
    profile_select,
    profile_buffer0,
    profile_buffer1,
    class_weights,
    cmd_valid,
    cmd_ready,
    cmd_op,
    cmd_conn,
    cmd_class,
    cmd_done,
    cmd_refused,
    cmd_read_data,
    count_increment,
    path_timeout_count
);

  `include "lcc_defs.vh"
  `include "lcc_csr_defs.vh"

  // register field positions
  localparam CMD_CONN_CLASS_LSB = 16;
  localparam CONFIG_PATHS_LSB = 8;
  localparam CONFIG_MP_EN_BIT = 16;
  localparam CONFIG_TRIM_EN_BIT = 17;
  localparam CONFIG_REQ_LSB = 24;
  localparam STATUS_INIT_DONE_BIT = 0;
  localparam STATUS_CMD_BUSY_BIT = 1;
  localparam STATUS_APPLY_BUSY_BIT = 2;
  localparam STATUS_APPLY_REFUSED_BIT = 3;
  localparam CMD_STATUS_BUSY_BIT = 0;
  localparam CMD_STATUS_DONE_BIT = 1;
  localparam CMD_STATUS_REFUSED_BIT = 2;

  localparam [DATA_WIDTH-1:0] ID_VALUE = 32'h4C43_0100;
  localparam [DATA_WIDTH-1:0] CONFIG_VALUE = (($clog2(
      NUM_REQ
  ) % 32) << CONFIG_REQ_LSB) | ((TRIM_EN != 0 ? 1 : 0) << CONFIG_TRIM_EN_BIT) |
      ((MP_EN != 0 ? 1 : 0) << CONFIG_MP_EN_BIT) | ((NUM_PATHS % 32) << CONFIG_PATHS_LSB) | ($clog2(
      NUM_CONN
  ) % 32);

  // register reset values
  localparam [LEAD_WIDTH-1:0] LEAD_RESET = 16'd256;
  localparam [RTT_WIDTH-1:0] RTT_HORIZON_RESET = 20'd500000;

  input wire clk;
  input wire rst;
  input wire port_rst;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [ADDR_WIDTH-1:0] s_axil_awaddr;
  input wire [PROT_WIDTH-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DATA_WIDTH-1:0] s_axil_wdata;
  input wire [STRB_WIDTH-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [RESP_WIDTH-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ADDR_WIDTH-1:0] s_axil_araddr;
  input wire [PROT_WIDTH-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [DATA_WIDTH-1:0] s_axil_rdata;
  output wire [RESP_WIDTH-1:0] s_axil_rresp;
  input wire init_done;
  output wire [LEAD_WIDTH-1:0] lead_ns;
  output wire [RTT_WIDTH-1:0] rtt_horizon;
  output wire [NUM_CLASSES-1:0] profile_select;
  output wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  output wire [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  output wire [NUM_CLASSES*WEIGHT_WIDTH-1:0] class_weights;
  output wire cmd_valid;
  input wire cmd_ready;
  output wire [OP_WIDTH-1:0] cmd_op;
  output wire [CONN_FIELD_WIDTH-1:0] cmd_conn;
  output wire [CLASS_WIDTH-1:0] cmd_class;
  input wire cmd_done;
  input wire cmd_refused;
  input wire [CONN_DATA_WIDTH-1:0] cmd_read_data;
  input wire [NUM_COUNTERS-1:0] count_increment;
  input wire [PATH_COUNT_WIDTH-1:0] path_timeout_count;

  // byte strobes applied to a register word
  function automatic [DATA_WIDTH-1:0] strobe_merge;
    input [DATA_WIDTH-1:0] current;
    input [DATA_WIDTH-1:0] data;
    input [STRB_WIDTH-1:0] strobe;
    integer byte_index;
    begin
      strobe_merge = current;
      for (byte_index = 0; byte_index < STRB_WIDTH; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) begin
          strobe_merge[8*byte_index+:8] = data[8*byte_index+:8];
        end
      end
    end
  endfunction

  // register port
  wire write_commit;
  wire [WORD_ADDR_WIDTH-1:0] write_word;
  wire [DATA_WIDTH-1:0] write_data;
  wire [STRB_WIDTH-1:0] write_strobe;
  wire [DECODE_WIDTH-1:0] write_decode;
  wire [WORD_ADDR_WIDTH-1:0] read_word;
  wire [DECODE_WIDTH-1:0] read_decode;
  reg [DATA_WIDTH-1:0] read_value;

  // registers
  reg [LEAD_WIDTH-1:0] lead_reg;
  reg [RTT_WIDTH-1:0] rtt_horizon_reg;

  // command sequencer
  wire [CONN_FIELD_WIDTH-1:0] cmd_conn_field;
  wire [CLASS_WIDTH-1:0] cmd_class_field;
  wire cmd_busy;
  wire cmd_done_flag;
  wire cmd_refused_flag;
  wire cmd_refusal_pulse;
  wire [CONN_DATA_WIDTH-1:0] conn_data;

  // profiles
  wire [DATA_WIDTH-1:0] staging_current;
  wire [DATA_WIDTH-1:0] staging_read_word;
  wire [DATA_WIDTH-1:0] active_read_word;
  wire apply_busy;
  wire apply_refused_flag;
  wire apply_refusal_pulse;

  // counters
  wire [NUM_COUNTERS*COUNTER_WIDTH-1:0] counter_values;
  wire [COUNTER_SLOTS*COUNTER_WIDTH-1:0] counter_space;
  wire [NUM_COUNTERS-1:0] counter_clear;
  wire [NUM_COUNTERS-1:0] internal_increment;

  // write decode
  wire write_lead = write_word == ADDRESS_LEAD[ADDR_WIDTH-1:2];
  wire write_rtt_horizon = write_word == ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2];
  wire write_cmd_conn = write_word == ADDRESS_CMD_CONN[ADDR_WIDTH-1:2];
  wire write_cmd_ctrl = write_word == ADDRESS_CMD_CTRL[ADDR_WIDTH-1:2];
  wire write_apply = write_word == ADDRESS_APPLY[ADDR_WIDTH-1:2];
  wire write_staging = write_decode[DECODE_STAGING];
  wire write_counter = write_decode[DECODE_COUNTER];
  reg [DATA_WIDTH-1:0] write_current_word;
  wire [DATA_WIDTH-1:0] write_register_word = strobe_merge(
      write_current_word, write_data, write_strobe
  );

  assign lead_ns = lead_reg;
  assign rtt_horizon = rtt_horizon_reg;

  lcc_csr_port u_port (
      .clk           (clk),
      .rst           (port_rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .write_commit  (write_commit),
      .write_word    (write_word),
      .write_data    (write_data),
      .write_strobe  (write_strobe),
      .write_decode  (write_decode),
      .read_word     (read_word),
      .read_decode   (read_decode),
      .read_value    (read_value)
  );

  // read data
  always @* begin
    read_value = {DATA_WIDTH{1'b0}};
    case (read_word)
      ADDRESS_ID[ADDR_WIDTH-1:2]: read_value = ID_VALUE;
      ADDRESS_CONFIG[ADDR_WIDTH-1:2]: read_value = CONFIG_VALUE;
      ADDRESS_STATUS[ADDR_WIDTH-1:2]: begin
        read_value[STATUS_INIT_DONE_BIT] = init_done;
        read_value[STATUS_CMD_BUSY_BIT] = cmd_busy;
        read_value[STATUS_APPLY_BUSY_BIT] = apply_busy;
        read_value[STATUS_APPLY_REFUSED_BIT] = apply_refused_flag;
      end
      ADDRESS_LEAD[ADDR_WIDTH-1:2]: read_value[LEAD_WIDTH-1:0] = lead_reg;
      ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2]: read_value[RTT_WIDTH-1:0] = rtt_horizon_reg;
      ADDRESS_CMD_CONN[ADDR_WIDTH-1:2]: begin
        read_value[CONN_FIELD_WIDTH-1:0] = cmd_conn_field;
        read_value[CMD_CONN_CLASS_LSB+:CLASS_WIDTH] = cmd_class_field;
      end
      ADDRESS_CMD_STATUS[ADDR_WIDTH-1:2]: begin
        read_value[CMD_STATUS_BUSY_BIT] = cmd_busy;
        read_value[CMD_STATUS_DONE_BIT] = cmd_done_flag;
        read_value[CMD_STATUS_REFUSED_BIT] = cmd_refused_flag;
      end
      default: begin
        if (read_decode[DECODE_CONN_DATA]) begin
          read_value = conn_data[DATA_WIDTH*read_word[CONN_DATA_INDEX_WIDTH-1:0]+:DATA_WIDTH];
        end else if (read_decode[DECODE_STAGING]) begin
          read_value = staging_read_word;
        end else if (read_decode[DECODE_ACTIVE]) begin
          read_value = active_read_word;
        end else if (read_decode[DECODE_COUNTER]) begin
          read_value = counter_space[COUNTER_WIDTH*read_word[COUNTER_INDEX_WIDTH-1:0]+:COUNTER_WIDTH];
        end
      end
    endcase
  end

  // current value of the addressed read-write register
  always @* begin
    write_current_word = {DATA_WIDTH{1'b0}};
    case (write_word)
      ADDRESS_LEAD[ADDR_WIDTH-1:2]: write_current_word[LEAD_WIDTH-1:0] = lead_reg;
      ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2]: write_current_word[RTT_WIDTH-1:0] = rtt_horizon_reg;
      ADDRESS_CMD_CONN[ADDR_WIDTH-1:2]: begin
        write_current_word[CONN_FIELD_WIDTH-1:0] = cmd_conn_field;
        write_current_word[CMD_CONN_CLASS_LSB+:CLASS_WIDTH] = cmd_class_field;
      end
      default: write_current_word = staging_current;
    endcase
  end

  // read-write registers
  always @(posedge clk) begin
    if (rst) begin
      lead_reg        <= LEAD_RESET;
      rtt_horizon_reg <= RTT_HORIZON_RESET;
    end else if (write_commit) begin
      if (write_lead) begin
        lead_reg <= write_register_word[LEAD_WIDTH-1:0];
      end
      if (write_rtt_horizon) begin
        rtt_horizon_reg <= write_register_word[RTT_WIDTH-1:0];
      end
    end
  end

  lcc_csr_commands #(
      .NUM_CONN(NUM_CONN)
  ) u_commands (
      .clk          (clk),
      .rst          (rst),
      .init_done    (init_done),
      .field_write  (write_commit && write_cmd_conn),
      .field_conn   (write_register_word[CONN_FIELD_WIDTH-1:0]),
      .field_class  (write_register_word[CMD_CONN_CLASS_LSB+:CLASS_WIDTH]),
      .ctrl_write   (write_commit && write_cmd_ctrl),
      .write_op     (write_data[OP_WIDTH-1:0]),
      .conn_field   (cmd_conn_field),
      .class_field  (cmd_class_field),
      .busy         (cmd_busy),
      .done_flag    (cmd_done_flag),
      .refused_flag (cmd_refused_flag),
      .refusal_pulse(cmd_refusal_pulse),
      .conn_data    (conn_data),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd_op       (cmd_op),
      .cmd_conn     (cmd_conn),
      .cmd_class    (cmd_class),
      .cmd_done     (cmd_done),
      .cmd_refused  (cmd_refused),
      .cmd_read_data(cmd_read_data)
  );

  lcc_csr_profiles #(
      .NUM_PATHS(NUM_PATHS),
      .MP_EN    (MP_EN)
  ) u_profiles (
      .clk                (clk),
      .rst                (rst),
      .staging_write      (write_commit && write_staging),
      .staging_index      (write_word[PROFILE_INDEX_WIDTH-1:0]),
      .staging_word       (write_register_word),
      .staging_current    (staging_current),
      .apply_write        (write_commit && write_apply),
      .apply_class        (write_data[CLASS_WIDTH-1:0]),
      .read_index         (read_word[PROFILE_INDEX_WIDTH-1:0]),
      .read_class         (read_word[ACTIVE_CLASS_LSB+:CLASS_WIDTH]),
      .staging_read_word  (staging_read_word),
      .active_read_word   (active_read_word),
      .apply_busy         (apply_busy),
      .apply_refused_flag (apply_refused_flag),
      .apply_refusal_pulse(apply_refusal_pulse),
      .profile_select     (profile_select),
      .profile_buffer0    (profile_buffer0),
      .profile_buffer1    (profile_buffer1),
      .class_weights      (class_weights)
  );

  // error counters
  assign counter_space = {
    {((COUNTER_SLOTS - NUM_COUNTERS) * COUNTER_WIDTH) {1'b0}}, counter_values
  };
  assign internal_increment = ({{(NUM_COUNTERS - 1) {1'b0}}, cmd_refusal_pulse}
      << COUNT_CMD_REFUSED) | ({{(NUM_COUNTERS - 1) {1'b0}}, apply_refusal_pulse}
      << COUNT_APPLY_REFUSED);

  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < NUM_COUNTERS; counter_index = counter_index + 1
    ) begin : counter_decode
      assign counter_clear[counter_index] = write_commit && write_counter
          && write_word[COUNTER_INDEX_WIDTH-1:0] == counter_index;
    end
  endgenerate

  lcc_csr_counters u_counters (
      .clk               (clk),
      .rst               (rst),
      .increment         (count_increment | internal_increment),
      .path_timeout_count(path_timeout_count),
      .clear             (counter_clear),
      .counter_values    (counter_values)
  );

endmodule
