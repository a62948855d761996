module lcc_csr_port (
    clk,
    rst,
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
    write_commit,
    write_word,
    write_data,
    write_strobe,
    write_decode,
    read_word,
    read_decode,
    read_value
);

  `include "lcc_defs.vh"
  `include "lcc_csr_defs.vh"

  localparam [RESP_WIDTH-1:0] RESP_OKAY = 2'b00;
  localparam [RESP_WIDTH-1:0] RESP_SLVERR = 2'b10;

  input wire clk;
  input wire rst;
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
  output wire write_commit;
  output wire [WORD_ADDR_WIDTH-1:0] write_word;
  output wire [DATA_WIDTH-1:0] write_data;
  output wire [STRB_WIDTH-1:0] write_strobe;
  output wire [DECODE_WIDTH-1:0] write_decode;
  output wire [WORD_ADDR_WIDTH-1:0] read_word;
  output wire [DECODE_WIDTH-1:0] read_decode;
  input wire [DATA_WIDTH-1:0] read_value;

  // address decode of a word address
  function automatic [DECODE_WIDTH-1:0] word_decode;
    input [WORD_ADDR_WIDTH-1:0] word;
    reg single;
    reg conn_data;
    reg staging;
    reg active;
    reg counter;
    begin
      case (word)
        ADDRESS_ID[ADDR_WIDTH-1:2], ADDRESS_CONFIG[ADDR_WIDTH-1:2], ADDRESS_STATUS[ADDR_WIDTH-1:2],
            ADDRESS_LEAD[ADDR_WIDTH-1:2], ADDRESS_RTT_HORIZON[ADDR_WIDTH-1:2],
            ADDRESS_CMD_CONN[ADDR_WIDTH-1:2], ADDRESS_CMD_CTRL[ADDR_WIDTH-1:2],
            ADDRESS_CMD_STATUS[ADDR_WIDTH-1:2], ADDRESS_APPLY[ADDR_WIDTH-1:2]:
        single = 1'b1;
        default: single = 1'b0;
      endcase
      conn_data = word[WORD_ADDR_WIDTH-1:CONN_DATA_INDEX_WIDTH]
          == ADDRESS_CONN_DATA[ADDR_WIDTH-1:CONN_DATA_INDEX_WIDTH+2]
          && {1'b0, word[CONN_DATA_INDEX_WIDTH-1:0]} < CONN_DATA_WORDS;
      staging = word[WORD_ADDR_WIDTH-1:PROFILE_INDEX_WIDTH]
          == ADDRESS_STAGING[ADDR_WIDTH-1:PROFILE_INDEX_WIDTH+2]
          && {1'b0, word[PROFILE_INDEX_WIDTH-1:0]} < PROFILE_WORDS;
      active = word[WORD_ADDR_WIDTH-1:ACTIVE_CLASS_LSB+CLASS_WIDTH]
          == ADDRESS_ACTIVE[ADDR_WIDTH-1:ACTIVE_CLASS_LSB+CLASS_WIDTH+2]
          && {1'b0, word[PROFILE_INDEX_WIDTH-1:0]} < PROFILE_WORDS;
      counter = word[WORD_ADDR_WIDTH-1:COUNTER_BLOCK_LSB] == ADDRESS_COUNTER[ADDR_WIDTH-1:COUNTER_BLOCK_LSB+2]
          && word[COUNTER_BLOCK_LSB-1:0] < NUM_COUNTERS;
      word_decode[DECODE_MAPPED] = single || conn_data || staging || active || counter;
      word_decode[DECODE_CONN_DATA] = conn_data;
      word_decode[DECODE_STAGING] = staging;
      word_decode[DECODE_ACTIVE] = active;
      word_decode[DECODE_COUNTER] = counter;
    end
  endfunction

  // write channel state
  reg write_ready_reg;
  reg write_waiting_reg;
  reg [WORD_ADDR_WIDTH-1:0] write_word_reg;
  reg [DATA_WIDTH-1:0] write_data_reg;
  reg [STRB_WIDTH-1:0] write_strobe_reg;
  reg write_stage_reg;
  reg [RESP_WIDTH-1:0] write_resp_reg;
  reg bvalid_reg;
  reg [RESP_WIDTH-1:0] bresp_reg;

  // read channel state
  reg read_address_ready_reg;
  reg [WORD_ADDR_WIDTH-1:0] read_word_reg;
  reg rvalid_reg;
  reg [DATA_WIDTH-1:0] rdata_reg;
  reg [RESP_WIDTH-1:0] rresp_reg;

  wire write_accept = write_ready_reg && !rst;
  wire write_slot_free = !write_waiting_reg || write_commit;
  wire read_issue = !read_address_ready_reg && !rvalid_reg;

  // Byte offsets inside a word are ignored, and the protection attributes
  // carry no meaning for these registers.
  wire unused_address_fields = ^{
    s_axil_awaddr[1:0], s_axil_araddr[1:0], s_axil_awprot, s_axil_arprot
  };

  // Gating with rst keeps a ready or a response valid register that is high
  // in a reset cycle from completing a transfer that the reset drops. The
  // address and data of a write are taken in one handshake, so that a reset
  // never splits a write.
  assign s_axil_awready = write_accept;
  assign s_axil_wready = write_accept;
  assign s_axil_bvalid = bvalid_reg && !rst;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = read_address_ready_reg && !rst;
  assign s_axil_rvalid = rvalid_reg && !rst;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign write_commit = write_waiting_reg && !write_stage_reg && !bvalid_reg;
  assign write_word = write_word_reg;
  assign write_data = write_data_reg;
  assign write_strobe = write_strobe_reg;
  assign write_decode = word_decode(write_word_reg);
  assign read_word = read_word_reg;
  assign read_decode = word_decode(read_word_reg);

  // The write readies rise for one cycle after a cycle in which both valids
  // are high, and a master holds each valid until its handshake, so both are
  // still high when the readies are. The register samples the valids in
  // reset as well, so that a write held across a reset is taken whole in the
  // first cycle after it.
  always @(posedge clk) begin
    if (rst) begin
      write_ready_reg   <= s_axil_awvalid && s_axil_wvalid;
      write_waiting_reg <= 1'b0;
      write_stage_reg   <= 1'b0;
      bvalid_reg        <= 1'b0;
    end else begin
      write_ready_reg <= s_axil_awvalid && s_axil_wvalid && !write_ready_reg && write_slot_free;
      if (write_accept) begin
        write_waiting_reg <= 1'b1;
      end else if (write_commit) begin
        write_waiting_reg <= 1'b0;
      end
      write_stage_reg <= write_commit;
      if (write_stage_reg) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (write_accept) begin
      write_word_reg   <= s_axil_awaddr[ADDR_WIDTH-1:2];
      write_data_reg   <= s_axil_wdata;
      write_strobe_reg <= s_axil_wstrb;
    end
    if (write_commit) begin
      write_resp_reg <= write_decode[DECODE_MAPPED] ? RESP_OKAY : RESP_SLVERR;
    end
    if (write_stage_reg) begin
      bresp_reg <= write_resp_reg;
    end
  end

  // read channels
  always @(posedge clk) begin
    if (rst) begin
      read_address_ready_reg <= 1'b1;
      rvalid_reg             <= 1'b0;
    end else begin
      if (s_axil_arvalid && read_address_ready_reg) begin
        read_address_ready_reg <= 1'b0;
      end else if (read_issue) begin
        read_address_ready_reg <= 1'b1;
      end
      if (read_issue) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && read_address_ready_reg) begin
      read_word_reg <= s_axil_araddr[ADDR_WIDTH-1:2];
    end
    if (read_issue) begin
      rdata_reg <= read_value;
      rresp_reg <= read_decode[DECODE_MAPPED] ? RESP_OKAY : RESP_SLVERR;
    end
  end

endmodule
