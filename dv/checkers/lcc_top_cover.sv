module lcc_top_cover #(
    parameter NUM_CONN = 8192
) (
    input wire         clk,
    input wire         rst,
    input wire [ 63:0] time_ns,
    input wire         s_axis_txreq_tvalid,
    input wire         s_axis_txreq_tready,
    input wire [ 63:0] s_axis_txreq_tdata,
    input wire         m_axis_txgnt_tvalid,
    input wire         m_axis_txgnt_tready,
    input wire [ 63:0] m_axis_txgnt_tdata,
    input wire         s_axis_fb_tvalid,
    input wire         s_axis_fb_tready,
    input wire [127:0] s_axis_fb_tdata,
    input wire         s_axil_awvalid,
    input wire         s_axil_awready,
    input wire [ 11:0] s_axil_awaddr,
    input wire         s_axil_wvalid,
    input wire         s_axil_wready,
    input wire [ 31:0] s_axil_wdata,
    input wire [  3:0] s_axil_wstrb,
    input wire         s_axil_bvalid,
    input wire         s_axil_bready,
    input wire [  1:0] s_axil_bresp,
    input wire         s_axil_arvalid,
    input wire         s_axil_arready,
    input wire [ 11:0] s_axil_araddr,
    input wire         s_axil_rvalid,
    input wire         s_axil_rready,
    input wire [ 31:0] s_axil_rdata,
    input wire [  1:0] s_axil_rresp
);

  localparam NUM_COUNTERS = 30;
  localparam longint unsigned STEP_CREDIT_MAX = 64'h2_0000;

  // record fields
  localparam KIND_GRANT = 2'd0;
  localparam KIND_PROBE = 2'd1;
  localparam KIND_REJECT = 2'd2;
  localparam FB_ACK = 3'd0;
  localparam FB_ECN = 3'd1;
  localparam FB_NACK = 3'd2;
  localparam STATE_PARKED = 2'd2;
  localparam RESPONSE_SLVERR = 2'd2;

  // register offsets
  localparam REG_STATUS = 12'h008;
  localparam REG_CMD_CTRL = 12'h024;
  localparam REG_CMD_STATUS = 12'h028;
  localparam REG_CONN_DATA0 = 12'h040;
  localparam REG_CONN_DATA9 = 12'h064;
  localparam REG_APPLY = 12'h080;
  localparam REG_COUNTER = 12'h400;

  wire request_taken = s_axis_txreq_tvalid && s_axis_txreq_tready;
  wire record_taken = m_axis_txgnt_tvalid && m_axis_txgnt_tready;
  wire feedback_taken = s_axis_fb_tvalid && s_axis_fb_tready;

  wire [12:0] request_connection = s_axis_txreq_tdata[12:0];
  wire [1:0] record_kind = m_axis_txgnt_tdata[1:0];
  wire [12:0] record_connection = m_axis_txgnt_tdata[14:2];
  wire [7:0] record_reason = m_axis_txgnt_tdata[22:15];
  wire [12:0] feedback_connection = s_axis_fb_tdata[12:0];
  wire [2:0] feedback_type = s_axis_fb_tdata[27:25];
  wire [31:0] feedback_echo = s_axis_fb_tdata[95:64];
  wire [31:0] feedback_age = time_ns[31:0] - feedback_echo;
  wire feedback_sample = feedback_type == FB_ACK || feedback_type == FB_ECN;

  wire grant_taken = record_taken && record_kind == KIND_GRANT;
  wire reject_taken = record_taken && record_kind == KIND_REJECT;
  wire grant_stalled = m_axis_txgnt_tvalid && !m_axis_txgnt_tready;

  // port history since reset
  reg [63:0] time_previous_reg;
  reg request_previous_reg;
  reg [12:0] request_previous_connection_reg;
  reg request_ready_seen_reg;
  reg feedback_ready_seen_reg;
  reg [31:0] unanswered_reg;

  wire time_step = time_ns > time_previous_reg && time_ns - time_previous_reg > STEP_CREDIT_MAX;

  // The reset cover looks at this register in the first cycle of a reset,
  // so it starts set to keep the power-on reset from counting.
  logic in_reset_reg = 1'b1;

  always @(posedge clk) begin
    in_reset_reg <= rst;
    time_previous_reg <= time_ns;
    if (rst) begin
      request_previous_reg <= 1'b0;
      request_previous_connection_reg <= '0;
      request_ready_seen_reg <= 1'b0;
      feedback_ready_seen_reg <= 1'b0;
      unanswered_reg <= '0;
    end else begin
      request_previous_reg <= request_taken;
      request_previous_connection_reg <= request_connection;
      request_ready_seen_reg <= request_ready_seen_reg || s_axis_txreq_tready;
      feedback_ready_seen_reg <= feedback_ready_seen_reg || s_axis_fb_tready;
      unanswered_reg <= unanswered_reg + 32'(request_taken) - 32'(grant_taken || reject_taken);
    end
  end

  // AXI4-Lite writes and reads, paired in order
  logic [11:0] write_addresses   [$];
  logic [35:0] write_data        [$];
  logic [11:0] read_addresses    [$];
  reg          write_done_reg;
  reg   [11:0] write_address_reg;
  reg   [31:0] write_data_reg;
  reg   [ 3:0] write_strobe_reg;
  reg          read_done_reg;
  reg   [11:0] read_address_reg;
  reg   [31:0] read_data_reg;

  always @(posedge clk) begin
    write_done_reg <= 1'b0;
    read_done_reg  <= 1'b0;
    if (rst) begin
      write_addresses.delete();
      write_data.delete();
      read_addresses.delete();
    end else begin
      if (s_axil_awvalid && s_axil_awready) write_addresses.push_back({s_axil_awaddr[11:2], 2'b00});
      if (s_axil_wvalid && s_axil_wready) write_data.push_back({s_axil_wstrb, s_axil_wdata});
      if (write_addresses.size() > 0 && write_data.size() > 0) begin
        write_done_reg <= 1'b1;
        write_address_reg <= write_addresses.pop_front();
        {write_strobe_reg, write_data_reg} <= write_data.pop_front();
      end
      if (s_axil_arvalid && s_axil_arready) read_addresses.push_back({s_axil_araddr[11:2], 2'b00});
      if (s_axil_rvalid && s_axil_rready && read_addresses.size() > 0) begin
        read_done_reg <= 1'b1;
        read_address_reg <= read_addresses.pop_front();
        read_data_reg <= s_axil_rdata;
      end
    end
  end

  // output records
  grant_record :
  cover property (@(posedge clk) !rst && grant_taken);

  probe_record :
  cover property (@(posedge clk) !rst && record_taken && record_kind == KIND_PROBE);

  reject_range :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd1);

  reject_length :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd2);

  reject_inactive :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd3);

  reject_class :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd4);

  reject_oversize :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd5);

  reject_pending :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd6);

  reject_window :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd7);

  reject_closed :
  cover property (@(posedge clk) !rst && reject_taken && record_reason == 8'd8);

  grant_output_stalled :
  cover property (@(posedge clk) !rst && grant_stalled);

  time_step_while_stalled :
  cover property (@(posedge clk) !rst && grant_stalled && time_step);

  // requests
  request_stalled :
  cover property (@(posedge clk) !rst && request_ready_seen_reg && s_axis_txreq_tvalid &&
      !s_axis_txreq_tready);

  request_in_first_ready_cycle :
  cover property (@(posedge clk) !rst && !request_ready_seen_reg && request_taken);

  requests_back_to_back :
  cover property (@(posedge clk) !rst && request_taken && request_previous_reg &&
      request_connection == request_previous_connection_reg);

  // feedback
  feedback_ack :
  cover property (@(posedge clk) !rst && feedback_taken && feedback_type == FB_ACK);

  feedback_ecn :
  cover property (@(posedge clk) !rst && feedback_taken && feedback_type == FB_ECN);

  feedback_nack :
  cover property (@(posedge clk) !rst && feedback_taken && feedback_type == FB_NACK);

  feedback_reserved_type :
  cover property (@(posedge clk) !rst && feedback_taken && feedback_type > FB_NACK);

  feedback_range :
  cover property (@(posedge clk) !rst && feedback_taken && 32'(feedback_connection) >= NUM_CONN);

  feedback_stalled :
  cover property (@(posedge clk) !rst && feedback_ready_seen_reg && s_axis_fb_tvalid &&
      !s_axis_fb_tready);

  feedback_in_first_ready_cycle :
  cover property (@(posedge clk) !rst && !feedback_ready_seen_reg && feedback_taken);

  feedback_with_grant_same_connection :
  cover property (@(posedge clk) !rst && feedback_taken && grant_taken &&
      feedback_connection == record_connection);

  feedback_echo_before_wrap :
  cover property (@(posedge clk) !rst && feedback_taken && feedback_sample &&
      feedback_echo > time_ns[31:0] && !feedback_age[31]);

  feedback_echo_future :
  cover property (@(posedge clk) !rst && feedback_taken && feedback_sample && feedback_age[31]);

  feedback_echo_now :
  cover property (@(posedge clk) !rst && feedback_taken && feedback_sample && feedback_age == 0);

  // time and reset
  time_forward_step :
  cover property (@(posedge clk) !rst && feedback_ready_seen_reg && time_step);

  time_backward :
  cover property (@(posedge clk) !rst && feedback_ready_seen_reg && time_ns < time_previous_reg);

  reset_with_requests_unanswered :
  cover property (@(posedge clk) rst && !in_reset_reg && unanswered_reg != 0);

  // register accesses
  command_open :
  cover property (@(posedge clk) !rst && write_done_reg && write_address_reg == REG_CMD_CTRL &&
      write_data_reg[1:0] == 2'd1);

  command_close :
  cover property (@(posedge clk) !rst && write_done_reg && write_address_reg == REG_CMD_CTRL &&
      write_data_reg[1:0] == 2'd2);

  command_read :
  cover property (@(posedge clk) !rst && write_done_reg && write_address_reg == REG_CMD_CTRL &&
      write_data_reg[1:0] == 2'd3);

  command_op_zero :
  cover property (@(posedge clk) !rst && write_done_reg && write_address_reg == REG_CMD_CTRL &&
      write_data_reg[1:0] == 2'd0);

  command_refused :
  cover property (@(posedge clk) !rst && read_done_reg && read_address_reg == REG_CMD_STATUS &&
      read_data_reg[2]);

  profile_apply :
  cover property (@(posedge clk) !rst && write_done_reg && write_address_reg == REG_APPLY);

  profile_apply_refused :
  cover property (@(posedge clk) !rst && read_done_reg && read_address_reg == REG_STATUS &&
      read_data_reg[3]);

  write_partial_strobes :
  cover property (@(posedge clk) !rst && write_done_reg && write_strobe_reg != 4'hF &&
      write_strobe_reg != 4'h0);

  write_read_only :
  cover property (@(posedge clk) !rst && write_done_reg && write_address_reg <= REG_STATUS);

  write_error_response :
  cover property (@(posedge clk) !rst && s_axil_bvalid && s_axil_bready &&
      s_axil_bresp == RESPONSE_SLVERR);

  read_error_response :
  cover property (@(posedge clk) !rst && s_axil_rvalid && s_axil_rready &&
      s_axil_rresp == RESPONSE_SLVERR);

  counter_clear :
  cover property (@(posedge clk) !rst && write_done_reg && write_address_reg >= REG_COUNTER &&
      write_address_reg < REG_COUNTER + 12'(4 * NUM_COUNTERS));

  read_parked_connection :
  cover property (@(posedge clk) !rst && read_done_reg && read_address_reg == REG_CONN_DATA0 &&
      read_data_reg[0] && read_data_reg[14:13] == STATE_PARKED);

  read_timer_backoff :
  cover property (@(posedge clk) !rst && read_done_reg && read_address_reg == REG_CONN_DATA9 &&
      read_data_reg[2:0] != 3'd0);

  // every error counter read back above zero
  wire counter_nonzero = read_done_reg && read_data_reg != 0;

  counter_tx_range :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h400);

  counter_tx_length :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h404);

  counter_tx_inactive :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h408);

  counter_tx_class :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h40C);

  counter_tx_oversize :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h410);

  counter_tx_pending :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h414);

  counter_tx_window :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h418);

  counter_tx_closed :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h41C);

  counter_fb_range :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h420);

  counter_fb_type :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h424);

  counter_fb_trim_disabled :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h428);

  counter_fb_ts_future :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h42C);

  counter_fb_ts_old :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h430);

  counter_fb_inactive :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h434);

  counter_fb_generation :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h438);

  counter_fb_path :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h43C);

  counter_fb_acked_clamp :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h440);

  counter_rtt_floor :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h444);

  counter_rtt_outlier :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h448);

  counter_stale_node :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h44C);

  counter_time_backward :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h450);

  counter_cmd_refused :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h454);

  counter_apply_refused :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h458);

  counter_timeout :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h45C);

  counter_path_timeout :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h460);

  counter_probe :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h464);

  counter_fb_written_off :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h468);

  counter_time_step_limited :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h46C);

  counter_scrub_raised :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h470);

  counter_scrub_skipped :
  cover property (@(posedge clk) !rst && counter_nonzero && read_address_reg == 12'h474);

endmodule

bind lcc_top lcc_top_cover #(
    .NUM_CONN(NUM_CONN)
) u_lcc_top_cover (
    .clk                (clk),
    .rst                (rst),
    .time_ns            (time_ns),
    .s_axis_txreq_tvalid(s_axis_txreq_tvalid),
    .s_axis_txreq_tready(s_axis_txreq_tready),
    .s_axis_txreq_tdata (s_axis_txreq_tdata),
    .m_axis_txgnt_tvalid(m_axis_txgnt_tvalid),
    .m_axis_txgnt_tready(m_axis_txgnt_tready),
    .m_axis_txgnt_tdata (m_axis_txgnt_tdata),
    .s_axis_fb_tvalid   (s_axis_fb_tvalid),
    .s_axis_fb_tready   (s_axis_fb_tready),
    .s_axis_fb_tdata    (s_axis_fb_tdata),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp)
);
