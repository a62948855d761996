`timescale 1ns / 1ps

module tb_axil_no_comb_path;
  localparam NUM_CONN = 64;
  localparam RESPONSE_LIMIT = 60;
  localparam BRING_UP_CYCLES = 4;
  localparam IDLE_CYCLES = 4;
  localparam HALF_LEAD = 2;
  localparam HOLD_CYCLES = 3;
  localparam NEVER = 1000;
  localparam RESET_CYCLES = 3;
  localparam SHOWN_LIMIT = 60;
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] LEAD = 12'h010;
  localparam bit [11:0] UNLISTED = 12'hFFC;
  localparam bit [31:0] ID_VALUE = 32'h4C43_0100;
  localparam bit [31:0] LEAD_RESET = 256;
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  // the probe runs between the falling edge and the sample before the rising
  // edge, one settle step after each flip and each restore
  localparam realtime HALF_PERIOD = 5.0;
  localparam realtime PROBE_START = 1.0;
  localparam realtime SETTLE = 0.1;
  localparam realtime SAMPLE_LEAD = 0.5;

  typedef enum int {
    AWVALID,
    AWADDR,
    AWPROT,
    WVALID,
    WDATA,
    WSTRB,
    BREADY,
    ARVALID,
    ARADDR,
    ARPROT,
    RREADY,
    INPUTS
  } input_t;

  typedef enum int {
    AWREADY,
    WREADY,
    BVALID,
    BRESP,
    ARREADY,
    RVALID,
    RDATA,
    RRESP,
    OUTPUTS
  } output_t;

  typedef enum int {
    IDLE,
    ADDRESS_ONLY,
    DATA_ONLY,
    WRITE_PRESENTED,
    WRITE_WAITING,
    RESPONSE_HELD,
    READ_ADDRESS_WAITING,
    READ_WAITING,
    READ_DATA_HELD,
    WRITES_BACK_TO_BACK,
    READS_BACK_TO_BACK,
    READ_WITH_WRITE,
    RESET_VALIDS_HELD,
    RESET_ACCESS_OPEN,
    AFTER_RESET_VALIDS_HELD,
    STATES
  } state_t;

  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
  } access_t;

  bit clk;
  bit rst;
  always #(HALF_PERIOD) clk = !clk;

  logic [63:0] time_ns;
  wire s_axis_txreq_tready;
  wire s_axis_fb_tready;
  wire m_axis_txgnt_tvalid;
  wire [63:0] m_axis_txgnt_tdata;
  logic s_axil_awvalid;
  wire s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  logic s_axil_bready;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  wire s_axil_rvalid;
  logic s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;

  lcc_top #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(4),
      .NUM_REQ  (64)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .time_ns            (time_ns),
      .s_axis_txreq_tvalid(1'b0),
      .s_axis_txreq_tready(s_axis_txreq_tready),
      .s_axis_txreq_tdata (64'd0),
      .m_axis_txgnt_tvalid(m_axis_txgnt_tvalid),
      .m_axis_txgnt_tready(1'b1),
      .m_axis_txgnt_tdata (m_axis_txgnt_tdata),
      .s_axis_fb_tvalid   (1'b0),
      .s_axis_fb_tready   (s_axis_fb_tready),
      .s_axis_fb_tdata    (128'd0),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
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
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp)
  );

  lcc_axil_checker #(
      .ADDR_WIDTH(12),
      .DATA_WIDTH(32)
  ) u_axil_protocol (
      .clk    (clk),
      .rst    (rst),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  int errors;
  int shown;
  int cycle;
  string round;
  int flips;
  int flips_of[INPUTS];
  int followed[INPUTS][OUTPUTS];
  bit reported[INPUTS][OUTPUTS];
  int cycles_in[STATES];
  int flips_in[STATES];
  bit in_state[STATES];
  // the master's bookkeeping, in accesses taken and answered
  access_t writes_open[$];
  access_t reads_open[$];
  int writes_taken;
  int writes_answered;
  int reads_taken;
  int reads_answered;
  logic [31:0] lead_value;
  // handshakes of the last sampled cycle
  bit write_handshake;
  bit read_handshake;
  bit last_write_handshake;
  bit last_read_handshake;
  bit last_rst;
  // cycles a response has waited for its ready, and how long the master holds
  // its ready low
  int response_waited;
  int read_data_waited;
  int response_hold;
  int read_data_hold;

  function automatic void error(string text);
    errors++;
    shown++;
    if (shown <= SHOWN_LIMIT) $display("ERROR cycle %0d, %s: %s", cycle, round, text);
  endfunction

  function automatic void start_round(string name);
    round = name;
    foreach (reported[i, o]) reported[i][o] = 1'b0;
  endfunction

  function automatic string input_name(int index);
    input_t which = input_t'(index);
    return which.name();
  endfunction

  function automatic string output_name(int index);
    output_t which = output_t'(index);
    return which.name();
  endfunction

  function automatic string state_name(int index);
    state_t which = state_t'(index);
    return which.name();
  endfunction

  function automatic logic [OUTPUTS-1:0][31:0] outputs();
    logic [OUTPUTS-1:0][31:0] seen;
    seen[AWREADY] = 32'(s_axil_awready);
    seen[WREADY]  = 32'(s_axil_wready);
    seen[BVALID]  = 32'(s_axil_bvalid);
    seen[BRESP]   = 32'(s_axil_bresp);
    seen[ARREADY] = 32'(s_axil_arready);
    seen[RVALID]  = 32'(s_axil_rvalid);
    seen[RDATA]   = s_axil_rdata;
    seen[RRESP]   = 32'(s_axil_rresp);
    return seen;
  endfunction

  function automatic logic [31:0] input_value(input_t which);
    case (which)
      AWVALID: return 32'(s_axil_awvalid);
      AWADDR:  return 32'(s_axil_awaddr);
      AWPROT:  return 32'(s_axil_awprot);
      WVALID:  return 32'(s_axil_wvalid);
      WDATA:   return s_axil_wdata;
      WSTRB:   return 32'(s_axil_wstrb);
      BREADY:  return 32'(s_axil_bready);
      ARVALID: return 32'(s_axil_arvalid);
      ARADDR:  return 32'(s_axil_araddr);
      ARPROT:  return 32'(s_axil_arprot);
      RREADY:  return 32'(s_axil_rready);
      default: return 32'd0;
    endcase
  endfunction

  // every bit of the input inverted
  task automatic flip(input_t which);
    case (which)
      AWVALID: s_axil_awvalid = !s_axil_awvalid;
      AWADDR:  s_axil_awaddr = ~s_axil_awaddr;
      AWPROT:  s_axil_awprot = ~s_axil_awprot;
      WVALID:  s_axil_wvalid = !s_axil_wvalid;
      WDATA:   s_axil_wdata = ~s_axil_wdata;
      WSTRB:   s_axil_wstrb = ~s_axil_wstrb;
      BREADY:  s_axil_bready = !s_axil_bready;
      ARVALID: s_axil_arvalid = !s_axil_arvalid;
      ARADDR:  s_axil_araddr = ~s_axil_araddr;
      ARPROT:  s_axil_arprot = ~s_axil_arprot;
      RREADY:  s_axil_rready = !s_axil_rready;
      default: ;
    endcase
  endtask

  function automatic string state_list();
    string text = "";
    for (int s = 0; s < STATES; s++) begin
      if (in_state[s]) text = {text, (text == "") ? "" : " ", state_name(s)};
    end
    return (text == "") ? "no listed state" : text;
  endfunction

  function automatic string port_summary();
    return $sformatf(
        "awvalid %0d wvalid %0d bready %0d arvalid %0d rready %0d rst %0d",
        s_axil_awvalid,
        s_axil_wvalid,
        s_axil_bready,
        s_axil_arvalid,
        s_axil_rready,
        rst
    );
  endfunction

  function automatic void classify();
    int response_shown = s_axil_bvalid ? 1 : 0;
    int read_data_shown = s_axil_rvalid ? 1 : 0;
    bit any_valid = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;
    foreach (in_state[s]) in_state[s] = 1'b0;
    if (rst) begin
      in_state[RESET_VALIDS_HELD] = s_axil_awvalid && s_axil_wvalid && s_axil_arvalid;
      in_state[RESET_ACCESS_OPEN] = writes_open.size() > 0 && reads_open.size() > 0;
    end else begin
      in_state[IDLE] = !any_valid && !s_axil_bvalid && !s_axil_rvalid && writes_open.size() == 0
          && reads_open.size() == 0;
      in_state[ADDRESS_ONLY] = s_axil_awvalid && !s_axil_wvalid;
      in_state[DATA_ONLY] = s_axil_wvalid && !s_axil_awvalid;
      in_state[WRITE_PRESENTED] = s_axil_awvalid && s_axil_wvalid;
      in_state[WRITE_WAITING] = writes_open.size() > response_shown;
      in_state[RESPONSE_HELD] = s_axil_bvalid && !s_axil_bready;
      in_state[READ_ADDRESS_WAITING] = s_axil_arvalid && !s_axil_arready;
      in_state[READ_WAITING] = reads_open.size() > read_data_shown;
      in_state[READ_DATA_HELD] = s_axil_rvalid && !s_axil_rready;
      in_state[WRITES_BACK_TO_BACK] = s_axil_awvalid && s_axil_wvalid && last_write_handshake;
      in_state[READS_BACK_TO_BACK] = s_axil_arvalid && last_read_handshake;
      in_state[READ_WITH_WRITE] = s_axil_arvalid && s_axil_awvalid && s_axil_wvalid;
      in_state[AFTER_RESET_VALIDS_HELD] = last_rst && any_valid;
    end
    for (int s = 0; s < STATES; s++) begin
      if (in_state[s]) cycles_in[s]++;
    end
  endfunction

  // Each input is inverted alone and put back, and every output must keep
  // the value it had before the flip. A path shows in many cycles, so only
  // its first flip of each round is printed, and every one is counted.
  task automatic probe();
    logic [OUTPUTS-1:0][31:0] settled;
    logic [OUTPUTS-1:0][31:0] seen;
    logic [31:0] held;
    string ports;
    settled = outputs();
    ports   = port_summary();
    for (int i = 0; i < INPUTS; i++) begin
      held = input_value(input_t'(i));
      flip(input_t'(i));
      #(SETTLE);
      seen = outputs();
      flips++;
      flips_of[i]++;
      for (int s = 0; s < STATES; s++) begin
        if (in_state[s]) flips_in[s]++;
      end
      for (int o = 0; o < OUTPUTS; o++) begin
        if (seen[o] !== settled[o]) begin
          followed[i][o]++;
          if (reported[i][o]) errors++;
          else begin
            reported[i][o] = 1'b1;
            error($sformatf(
                  "in %s with %s, %s flipped from %0h to %0h: %s expected %0h, seen %0h",
                  state_list(),
                  ports,
                  input_name(
                      i
                  ),
                  held,
                  input_value(
                      input_t'(i)
                  ),
                  output_name(
                      o
                  ),
                  settled[o],
                  seen[o]
                  ));
          end
        end
      end
      flip(input_t'(i));
      #(SETTLE);
    end
    seen = outputs();
    for (int o = 0; o < OUTPUTS; o++) begin
      if (seen[o] !== settled[o])
        error($sformatf(
              "%s changed from %0h to %0h within the cycle with every input restored",
              output_name(
                  o
              ),
              settled[o],
              seen[o]
              ));
    end
  endtask

  function automatic logic [1:0] expected_response(logic [11:0] address);
    return (address == UNLISTED) ? SLVERR : OKAY;
  endfunction

  // The handshakes of the cycle, taken before the rising edge. A reset
  // drops every access in flight and restores LEAD.
  function automatic void take_handshakes();
    access_t access;
    logic [31:0] expected_data;
    write_handshake = 1'b0;
    read_handshake  = 1'b0;
    if (rst) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready)
        error($sformatf(
              "readies aw %0d w %0d ar %0d while rst is high",
              s_axil_awready,
              s_axil_wready,
              s_axil_arready
              ));
      if (s_axil_bvalid || s_axil_rvalid)
        error($sformatf("bvalid %0d rvalid %0d while rst is high", s_axil_bvalid, s_axil_rvalid));
      writes_open.delete();
      reads_open.delete();
      lead_value = LEAD_RESET;
      response_waited = 0;
      read_data_waited = 0;
      return;
    end
    if ((s_axil_awvalid && s_axil_awready) != (s_axil_wvalid && s_axil_wready))
      error($sformatf(
            "write split: address handshake %0d, data handshake %0d",
            s_axil_awvalid && s_axil_awready,
            s_axil_wvalid && s_axil_wready
            ));
    if (s_axil_bvalid && writes_open.size() == 0) error("write response without a write in flight");
    if (s_axil_rvalid && reads_open.size() == 0) error("read data without a read in flight");
    if (s_axil_arvalid && s_axil_arready) begin
      if (s_axil_araddr == LEAD && writes_open.size() > 0)
        error("read of LEAD taken with a write in flight, its value is open");
      reads_open.push_back(access_t'{s_axil_araddr, 32'd0});
      reads_taken++;
      read_handshake = 1'b1;
    end
    if (s_axil_rvalid && s_axil_rready && reads_open.size() > 0) begin
      access = reads_open.pop_front();
      case (access.address)
        ID: expected_data = ID_VALUE;
        LEAD: expected_data = lead_value;
        default: expected_data = 32'd0;
      endcase
      if (s_axil_rdata !== expected_data || s_axil_rresp !== expected_response(access.address))
        error($sformatf(
              "read of %h answered %h with response %0d, expected %h with %0d",
              access.address,
              s_axil_rdata,
              s_axil_rresp,
              expected_data,
              expected_response(
                  access.address
              )
              ));
      reads_answered++;
    end
    if (s_axil_bvalid && s_axil_bready && writes_open.size() > 0) begin
      access = writes_open.pop_front();
      if (s_axil_bresp !== expected_response(access.address))
        error($sformatf(
              "write of %h answered %0d, expected %0d",
              access.address,
              s_axil_bresp,
              expected_response(
                  access.address
              )
              ));
      if (access.address == LEAD) lead_value = access.data;
      writes_answered++;
    end
    if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
      writes_open.push_back(access_t'{s_axil_awaddr, s_axil_wdata});
      writes_taken++;
      write_handshake = 1'b1;
    end
    response_waited  = (s_axil_bvalid && !s_axil_bready) ? response_waited + 1 : 0;
    read_data_waited = (s_axil_rvalid && !s_axil_rready) ? read_data_waited + 1 : 0;
  endfunction

  // One cycle: the probe after the master's values have settled, the sample
  // before the rising edge, then at the falling edge the master drops the
  // valids just taken and sets its response readies.
  task automatic clock();
    realtime sample_at = $realtime + HALF_PERIOD - SAMPLE_LEAD;
    #(PROBE_START);
    classify();
    probe();
    if ($realtime >= sample_at) error("the probe ran into the sample");
    else #(sample_at - $realtime);
    take_handshakes();
    @(posedge clk);
    cycle++;
    last_write_handshake = write_handshake;
    last_read_handshake = read_handshake;
    last_rst = rst;
    @(negedge clk);
    if (write_handshake) begin
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
    end
    if (read_handshake) s_axil_arvalid = 1'b0;
    s_axil_bready = response_waited >= response_hold;
    s_axil_rready = read_data_waited >= read_data_hold;
  endtask

  task automatic present_address(logic [11:0] address);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address;
    s_axil_awprot  = 3'(address[4:2]);
  endtask

  task automatic present_data(logic [31:0] data);
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = 4'hF;
  endtask

  task automatic present_write(logic [11:0] address, logic [31:0] data);
    present_address(address);
    present_data(data);
  endtask

  task automatic present_read(logic [11:0] address);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    s_axil_arprot  = 3'(address[4:2]) ^ 3'b101;
  endtask

  task automatic set_holds(int response, int read_data);
    response_hold  = response;
    read_data_hold = read_data;
    s_axil_bready  = response_hold == 0;
    s_axil_rready  = read_data_hold == 0;
  endtask

  // until `writes` writes and `reads` reads of the run have been taken
  task automatic wait_taken(int writes, int reads);
    for (int k = 0; k < RESPONSE_LIMIT && (writes_taken < writes || reads_taken < reads); k++)
      clock();
    if (writes_taken < writes || reads_taken < reads)
      error($sformatf(
            "%0d writes and %0d reads taken, expected %0d and %0d",
            writes_taken,
            reads_taken,
            writes,
            reads
            ));
  endtask

  task automatic wait_answers();
    for (int k = 0; k < RESPONSE_LIMIT && (writes_open.size() > 0 || reads_open.size() > 0); k++)
      clock();
    if (writes_open.size() > 0 || reads_open.size() > 0)
      error($sformatf(
            "unanswered after %0d cycles: %0d writes, %0d reads",
            RESPONSE_LIMIT,
            writes_open.size(),
            reads_open.size()
            ));
  endtask

  task automatic idle(int cycles);
    set_holds(0, 0);
    repeat (cycles) clock();
  endtask

  task automatic write_halves(bit address_first, logic [31:0] data);
    int target = writes_taken + 1;
    start_round(address_first ? "address before data" : "data before address");
    set_holds(address_first ? HOLD_CYCLES : 0, 0);
    if (address_first) present_address(LEAD);
    else present_data(data);
    repeat (HALF_LEAD) clock();
    present_write(LEAD, data);
    wait_taken(target, reads_taken);
    wait_answers();
    idle(IDLE_CYCLES);
  endtask

  // Each write or read is presented at the falling edge after the handshake
  // of the one before.
  task automatic writes_back_to_back(int hold, logic [31:0] first_data);
    int target = writes_taken;
    start_round($sformatf("writes back to back, responses held %0d cycles", hold));
    set_holds(hold, 0);
    present_write(LEAD, first_data);
    target++;
    wait_taken(target, reads_taken);
    present_write(UNLISTED, first_data + 1);
    target++;
    wait_taken(target, reads_taken);
    present_write(LEAD, first_data + 2);
    target++;
    wait_taken(target, reads_taken);
    wait_answers();
    idle(IDLE_CYCLES);
  endtask

  task automatic reads_back_to_back(int hold);
    int target = reads_taken;
    start_round($sformatf("reads back to back, read data held %0d cycles", hold));
    set_holds(0, hold);
    present_read(ID);
    target++;
    wait_taken(writes_taken, target);
    present_read(UNLISTED);
    target++;
    wait_taken(writes_taken, target);
    present_read(LEAD);
    target++;
    wait_taken(writes_taken, target);
    wait_answers();
    idle(IDLE_CYCLES);
  endtask

  task automatic read_with_write(logic [31:0] data);
    int writes = writes_taken + 1;
    int reads = reads_taken + 1;
    start_round("read with write");
    set_holds(HOLD_CYCLES, HOLD_CYCLES);
    present_write(LEAD, data);
    present_read(ID);
    wait_taken(writes, reads);
    wait_answers();
    idle(IDLE_CYCLES);
    check_lead(data);
  endtask

  task automatic check_lead(logic [31:0] expected);
    int reads = reads_taken + 1;
    if (lead_value != expected)
      error($sformatf("the master's LEAD is %0d, expected %0d", lead_value, expected));
    set_holds(0, 0);
    present_read(LEAD);
    wait_taken(writes_taken, reads);
    wait_answers();
    idle(IDLE_CYCLES);
  endtask

  // A write and a read presented as rst rises and held through the reset
  // are taken after it, the write whole.
  task automatic reset_with_valids(logic [31:0] data);
    int writes = writes_taken + 1;
    int reads = reads_taken + 1;
    start_round("reset with valids held");
    set_holds(0, 0);
    rst = 1'b1;
    present_write(LEAD, data);
    present_read(ID);
    repeat (RESET_CYCLES) clock();
    rst = 1'b0;
    wait_taken(writes, reads);
    wait_answers();
    idle(IDLE_CYCLES);
    check_lead(data);
  endtask

  task automatic reset_with_address_held(logic [31:0] data);
    int writes = writes_taken + 1;
    start_round("reset with the write address held, data after it");
    set_holds(0, 0);
    rst = 1'b1;
    present_address(LEAD);
    repeat (RESET_CYCLES) clock();
    rst = 1'b0;
    present_data(data);
    wait_taken(writes, reads_taken);
    wait_answers();
    idle(IDLE_CYCLES);
    check_lead(data);
  endtask

  // Responses held into the reset are dropped with their accesses, and
  // LEAD is back to its reset value.
  task automatic reset_with_responses_held(logic [31:0] data);
    int writes = writes_taken + 1;
    int reads = reads_taken + 1;
    start_round("reset with responses held");
    set_holds(NEVER, NEVER);
    present_write(LEAD, data);
    present_read(ID);
    wait_taken(writes, reads);
    for (int k = 0; k < RESPONSE_LIMIT && !(s_axil_bvalid && s_axil_rvalid); k++) clock();
    if (!(s_axil_bvalid && s_axil_rvalid)) error("no write response and read data to hold");
    repeat (HOLD_CYCLES) clock();
    rst = 1'b1;
    repeat (RESET_CYCLES) clock();
    rst = 1'b0;
    idle(IDLE_CYCLES);
    check_lead(LEAD_RESET);
  endtask

  initial begin
    time_ns = 64'd5000;
    rst = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = LEAD;
    s_axil_awprot = 3'd0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = 32'd0;
    s_axil_wstrb = 4'hF;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = ID;
    s_axil_arprot = 3'd0;
    set_holds(0, 0);
    lead_value = LEAD_RESET;
    start_round("bring-up");
    @(negedge clk);
    repeat (BRING_UP_CYCLES) clock();
    rst = 1'b0;
    start_round("idle");
    idle(IDLE_CYCLES);
    write_halves(1'b1, 32'd1001);
    write_halves(1'b0, 32'd1002);
    writes_back_to_back(HOLD_CYCLES, 32'd2001);
    check_lead(32'd2003);
    writes_back_to_back(0, 32'd3001);
    check_lead(32'd3003);
    reads_back_to_back(HOLD_CYCLES);
    reads_back_to_back(0);
    read_with_write(32'd4001);
    reset_with_valids(32'd5001);
    reset_with_address_held(32'd6001);
    reset_with_responses_held(32'd7001);
    start_round("summary");
    $display("%0d cycles, %0d flips, %0d writes and %0d reads answered", cycle, flips,
             writes_answered, reads_answered);
    for (int i = 0; i < INPUTS; i++) begin
      $display("  %-8s flipped %0d times", input_name(i), flips_of[i]);
      if (flips_of[i] != cycle)
        error($sformatf("%s flipped in %0d of %0d cycles", input_name(i), flips_of[i], cycle));
    end
    for (int s = 0; s < STATES; s++) begin
      $display("  state %-24s %4d cycles, %5d flips", state_name(s), cycles_in[s], flips_in[s]);
      if (cycles_in[s] == 0) error($sformatf("state %s never reached", state_name(s)));
    end
    for (int i = 0; i < INPUTS; i++) begin
      for (int o = 0; o < OUTPUTS; o++) begin
        if (followed[i][o] > 0)
          $display(
              "  %s changed with %s in %0d flips", output_name(o), input_name(i), followed[i][o]
          );
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
