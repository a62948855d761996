module lcc_top #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096,
    parameter MP_EN     = 1,
    parameter TRIM_EN   = 1
) (
    input  wire         clk,
    input  wire         rst,
    input  wire [ 63:0] time_ns,
    input  wire         s_axis_txreq_tvalid,
    output wire         s_axis_txreq_tready,
    input  wire [ 63:0] s_axis_txreq_tdata,
    output wire         m_axis_txgnt_tvalid,
    input  wire         m_axis_txgnt_tready,
    output wire [ 63:0] m_axis_txgnt_tdata,
    input  wire         s_axis_fb_tvalid,
    output wire         s_axis_fb_tready,
    input  wire [127:0] s_axis_fb_tdata,
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 11:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    output wire [  1:0] s_axil_bresp,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    input  wire [ 11:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp
);

  `include "lcc_defs.vh"

  // reset register
  // Every unit is reset from this register, so that the reset fan-out starts
  // at a flop. The stream skids see rst as well, so that no stream transfer is
  // taken while rst is high, and the AXI4-Lite port sees rst alone, since a
  // transfer it takes in the first cycle after rst falls acts a cycle later.
  reg  reset_reg;
  wire skid_reset = rst || reset_reg;

  always @(posedge clk) begin
    reset_reg <= rst;
  end

  localparam NODE_WIDTH = $clog2(NUM_CONN) + 1;
  localparam POOL_WIDTH = $clog2(NUM_REQ);
  localparam FB_ENTRY_WIDTH = TIME32_WIDTH + FB_WIDTH;
  localparam NUM_SOURCES = 4;

  // engine time
  wire [63:0] engine_time;
  wire [31:0] engine_time_next_low;
  wire        count_time_backward;
  wire        count_time_limited;
  reg         time_bound_reg;

  lcc_engine_time u_engine_time (
      .clk                 (clk),
      .rst                 (reset_reg),
      .bounded             (time_bound_reg),
      .time_ns             (time_ns),
      .engine_time         (engine_time),
      .engine_time_next_low(engine_time_next_low),
      .count_backward      (count_time_backward),
      .count_limited       (count_time_limited)
  );

  // sweep completion
  wire admit_init_done;
  wire store_init_done;
  wire calendar_init_done;
  reg  init_done_reg;

  // The step bound starts with the first cycle in which the stream inputs
  // are ready, which is one cycle after init_done_reg rises.
  always @(posedge clk) begin
    if (reset_reg) begin
      init_done_reg  <= 1'b0;
      time_bound_reg <= 1'b0;
    end else begin
      init_done_reg  <= admit_init_done & store_init_done & calendar_init_done;
      time_bound_reg <= init_done_reg;
    end
  end

  // scrub walker
  localparam NUM_BANKS = 4;
  localparam BANK_ADDR_WIDTH = $clog2(NUM_CONN / NUM_BANKS);

  wire [                NUM_BANKS-1:0] scrub_valid;
  wire [                NUM_BANKS-1:0] scrub_ready;
  wire [                NUM_BANKS-1:0] scrub_urgent;
  wire [NUM_BANKS*BANK_ADDR_WIDTH-1:0] scrub_addr;
  wire                                 count_scrub_skipped;

  lcc_scrub_walk #(
      .NUM_CONN  (NUM_CONN),
      .NUM_BANKS (NUM_BANKS),
      .ADDR_WIDTH(BANK_ADDR_WIDTH)
  ) u_scrub_walk (
      .clk           (clk),
      .rst           (reset_reg),
      .enable        (init_done_reg),
      .m_scrub_valid (scrub_valid),
      .m_scrub_ready (scrub_ready),
      .m_scrub_urgent(scrub_urgent),
      .m_scrub_addr  (scrub_addr),
      .count_skipped (count_scrub_skipped)
  );

  // csr
  wire [                  15:0] lead_ns;
  wire [                  19:0] rtt_horizon;
  wire [                   7:0] profile_select;
  wire [   8*PROFILE_WIDTH-1:0] profile_buffer0;
  wire [   8*PROFILE_WIDTH-1:0] profile_buffer1;
  wire [                  63:0] class_weights;
  wire                          cmd_valid;
  wire                          cmd_ready;
  wire [                   1:0] cmd_op;
  wire [                  12:0] cmd_conn;
  wire [                   2:0] cmd_class;
  wire                          cmd_done;
  wire                          cmd_refused;
  wire [CONN_DATA_WORDS*32-1:0] cmd_read_data;
  wire [  PATH_COUNT_WIDTH-1:0] path_timeout_count;
  wire [      NUM_COUNTERS-1:0] count_increment;
  wire [      NUM_COUNTERS-1:0] store_count_increment;
  wire                          admit_count_range;
  wire                          admit_count_length;

  assign count_increment = store_count_increment
                         | ({{(NUM_COUNTERS - 1) {1'b0}}, admit_count_range} << COUNT_TX_RANGE)
                         | ({{(NUM_COUNTERS - 1) {1'b0}}, admit_count_length} << COUNT_TX_LENGTH)
                         | ({{(NUM_COUNTERS - 1) {1'b0}}, count_time_backward} << COUNT_TIME_BACKWARD)
                         | ({{(NUM_COUNTERS - 1) {1'b0}}, count_time_limited} << COUNT_TIME_STEP_LIMITED)
                         | ({{(NUM_COUNTERS - 1) {1'b0}}, count_scrub_skipped} << COUNT_SCRUB_SKIPPED);

  lcc_csr #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) u_csr (
      .clk               (clk),
      .rst               (reset_reg),
      .port_rst          (rst),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .init_done         (init_done_reg),
      .lead_ns           (lead_ns),
      .rtt_horizon       (rtt_horizon),
      .profile_select    (profile_select),
      .profile_buffer0   (profile_buffer0),
      .profile_buffer1   (profile_buffer1),
      .class_weights     (class_weights),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd_op            (cmd_op),
      .cmd_conn          (cmd_conn),
      .cmd_class         (cmd_class),
      .cmd_done          (cmd_done),
      .cmd_refused       (cmd_refused),
      .cmd_read_data     (cmd_read_data),
      .count_increment   (count_increment),
      .path_timeout_count(path_timeout_count)
  );

  // request intake
  wire                   request_valid;
  wire                   request_ready;
  wire [TXREQ_WIDTH-1:0] request_data;
  wire                   request_behind;
  wire [TXREQ_WIDTH-1:0] request_behind_data;

  lcc_skid #(
      .WIDTH(TXREQ_WIDTH)
  ) u_txreq_skid (
      .clk        (clk),
      .rst        (skid_reset),
      .enable     (init_done_reg),
      .s_valid    (s_axis_txreq_tvalid),
      .s_ready    (s_axis_txreq_tready),
      .s_data     (s_axis_txreq_tdata),
      .m_valid    (request_valid),
      .m_ready    (request_ready),
      .m_data     (request_data),
      .behind     (request_behind),
      .behind_data(request_behind_data)
  );

  wire                    cmd_start;
  wire                    enq_valid;
  wire                    enq_ready;
  wire [            12:0] enq_conn;
  wire [LENGTH_WIDTH-1:0] enq_length;
  wire [ CLASS_WIDTH-1:0] enq_class;
  wire [  POOL_WIDTH-1:0] enq_node;
  wire                    enq_earlier;
  wire                    intake_earlier;
  wire                    intake_reject_valid;
  wire                    intake_reject_ready;
  wire [ TXGNT_WIDTH-1:0] intake_reject_data;
  wire [             2:0] free_valid;
  wire [3*POOL_WIDTH-1:0] free_node;

  assign cmd_start = cmd_valid && cmd_ready;

  lcc_admit #(
      .NUM_CONN(NUM_CONN),
      .NUM_REQ (NUM_REQ)
  ) u_admit (
      .clk           (clk),
      .rst           (reset_reg),
      .init_done     (admit_init_done),
      .s_req_valid   (request_valid),
      .s_req_ready   (request_ready),
      .s_req_data    (request_data),
      .s_req_behind  (request_behind),
      .s_behind_conn (request_behind_data[TXREQ_CONN_LSB+:CONN_FIELD_WIDTH]),
      .m_enq_valid   (enq_valid),
      .m_enq_ready   (enq_ready),
      .m_enq_conn    (enq_conn),
      .m_enq_length  (enq_length),
      .m_enq_class   (enq_class),
      .m_enq_node    (enq_node),
      .cmd_start     (cmd_start),
      .cmd_conn      (cmd_conn),
      .m_enq_earlier (enq_earlier),
      .intake_earlier(intake_earlier),
      .m_reject_valid(intake_reject_valid),
      .m_reject_ready(intake_reject_ready),
      .m_reject_data (intake_reject_data),
      .count_range   (admit_count_range),
      .count_length  (admit_count_length),
      .free_valid    (free_valid),
      .free_node     (free_node),
      .free_count    ()
  );

  // feedback intake, tagged with the event time
  wire                      feedback_valid;
  wire                      feedback_ready;
  wire [FB_ENTRY_WIDTH-1:0] feedback_data;
  wire                      feedback_behind;
  wire                      feedback_hold;
  wire                      feedback_skid_ready;

  // The store stops the handshake itself for a cycle, from a register, so
  // that no record passes it and then waits in the skid.
  assign s_axis_fb_tready = feedback_skid_ready && !feedback_hold;

  lcc_skid #(
      .WIDTH(FB_ENTRY_WIDTH)
  ) u_fb_skid (
      .clk        (clk),
      .rst        (skid_reset),
      .enable     (init_done_reg),
      .s_valid    (s_axis_fb_tvalid && !feedback_hold),
      .s_ready    (feedback_skid_ready),
      .s_data     ({engine_time_next_low, s_axis_fb_tdata}),
      .m_valid    (feedback_valid),
      .m_ready    (feedback_ready),
      .m_data     (feedback_data),
      .behind     (feedback_behind),
      .behind_data()
  );

  // release selection
  wire [           7:0] ready_nonempty;
  wire                  pop_valid;
  wire [           2:0] pop_class;
  wire [NODE_WIDTH-1:0] pop_node;
  wire                  release_ready;

  lcc_wrr u_wrr (
      .clk           (clk),
      .rst           (reset_reg),
      .ready_nonempty(ready_nonempty),
      .weights       (class_weights),
      .enable        (release_ready),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class)
  );

  // pacing calendar
  wire                  insert_valid;
  wire                  insert_ready;
  wire [NODE_WIDTH-1:0] insert_node;
  wire [          31:0] insert_time;
  wire [           2:0] insert_class;

  lcc_calendar #(
      .NUM_CONN(NUM_CONN)
  ) u_calendar (
      .clk           (clk),
      .rst           (reset_reg),
      .init_done     (calendar_init_done),
      .now_ns        (engine_time),
      .lead_ns       (lead_ns),
      .s_insert_valid(insert_valid),
      .s_insert_ready(insert_ready),
      .s_insert_node (insert_node),
      .s_insert_time (insert_time),
      .s_insert_class(insert_class),
      .ready_nonempty(ready_nonempty),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .pop_node      (pop_node),
      .node_count    ()
  );

  // connection store
  wire [              2:0] store_reserve;
  wire [              2:0] store_cancel;
  wire [              2:0] store_push;
  wire [3*TXGNT_WIDTH-1:0] store_push_data;
  wire [              2:0] store_credit_ok;
  wire [              1:0] store_credit_two;

  lcc_conn_store #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ),
      .MP_EN    (MP_EN),
      .TRIM_EN  (TRIM_EN)
  ) u_store (
      .clk               (clk),
      .rst               (reset_reg),
      .init_done         (store_init_done),
      .now_ns            (engine_time),
      .rtt_horizon       (rtt_horizon),
      .profile_select    (profile_select),
      .profile_buffer0   (profile_buffer0),
      .profile_buffer1   (profile_buffer1),
      .s_enq_valid       (enq_valid),
      .s_enq_ready       (enq_ready),
      .s_enq_conn        (enq_conn),
      .s_enq_length      (enq_length),
      .s_enq_class       (enq_class),
      .s_enq_node        (enq_node),
      .s_enq_earlier     (enq_earlier),
      .intake_earlier    (intake_earlier),
      .s_fb_valid        (feedback_valid),
      .s_fb_ready        (feedback_ready),
      .s_fb_data         (feedback_data),
      .s_fb_behind       (feedback_behind),
      .s_fb_hold         (feedback_hold),
      .s_rel_valid       (pop_valid),
      .s_rel_ready       (release_ready),
      .s_rel_node        (pop_node),
      .s_cmd_valid       (cmd_valid),
      .s_cmd_ready       (cmd_ready),
      .s_cmd_op          (cmd_op),
      .s_cmd_conn        (cmd_conn),
      .s_cmd_class       (cmd_class),
      .cmd_done          (cmd_done),
      .cmd_refused       (cmd_refused),
      .cmd_read_data     (cmd_read_data),
      .s_scrub_valid     (scrub_valid),
      .s_scrub_ready     (scrub_ready),
      .s_scrub_urgent    (scrub_urgent),
      .s_scrub_addr      (scrub_addr),
      .m_insert_valid    (insert_valid),
      .m_insert_ready    (insert_ready),
      .m_insert_node     (insert_node),
      .m_insert_time     (insert_time),
      .m_insert_class    (insert_class),
      .out_reserve       (store_reserve),
      .out_cancel        (store_cancel),
      .out_push          (store_push),
      .out_push_data     (store_push_data),
      .out_credit_ok     (store_credit_ok),
      .out_credit_two    (store_credit_two),
      .free_valid        (free_valid),
      .free_node         (free_node),
      .count_increment   (store_count_increment),
      .path_timeout_count(path_timeout_count),
      .fb_window_valid   (),
      .fb_window_sequence()
  );

  // output merge
  wire                   output_valid;
  wire                   output_ready;
  wire [TXGNT_WIDTH-1:0] output_data;
  wire [NUM_SOURCES-1:0] source_credit_ok;

  assign store_credit_ok = source_credit_ok[NUM_SOURCES-1:1];

  lcc_out #(
      .DEPTH(16)
  ) u_out (
      .clk       (clk),
      .rst       (reset_reg),
      .s0_valid  (intake_reject_valid),
      .s0_ready  (intake_reject_ready),
      .s0_data   (intake_reject_data),
      .reserve   (store_reserve),
      .cancel    (store_cancel),
      .push      (store_push),
      .push_data (store_push_data),
      .credit_ok (source_credit_ok),
      .credit_two(store_credit_two),
      .m_valid   (output_valid),
      .m_ready   (output_ready),
      .m_data    (output_data)
  );

  lcc_skid #(
      .WIDTH(TXGNT_WIDTH)
  ) u_txgnt_skid (
      .clk        (clk),
      .rst        (skid_reset),
      .enable     (1'b1),
      .s_valid    (output_valid),
      .s_ready    (output_ready),
      .s_data     (output_data),
      .m_valid    (m_axis_txgnt_tvalid),
      .m_ready    (m_axis_txgnt_tready),
      .m_data     (m_axis_txgnt_tdata),
      .behind     (),
      .behind_data()
  );

endmodule
