module lcc_admit #(
    parameter NUM_CONN   = 8192,
    parameter NUM_REQ    = 4096,
    parameter POOL_WIDTH = $clog2(NUM_REQ)
) (
    input  wire                    clk,
    input  wire                    rst,
    output wire                    init_done,
    // requests
    input  wire                    s_req_valid,
    output wire                    s_req_ready,
    // bits 63:30 are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            63:0] s_req_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // the request skid holds a second request, of this connection, behind
    // the one offered
    input  wire                    s_req_behind,
    input  wire [            12:0] s_behind_conn,
    // arrivals for the store
    output wire                    m_enq_valid,
    input  wire                    m_enq_ready,
    output wire [            12:0] m_enq_conn,
    output wire [            13:0] m_enq_length,
    output wire [             2:0] m_enq_class,
    output wire [  POOL_WIDTH-1:0] m_enq_node,
    // requests taken before the last command started: the arrival offered
    // is one of them, and one of the command's connection is still in the
    // intake
    input  wire                    cmd_start,
    input  wire [            12:0] cmd_conn,
    output wire                    m_enq_earlier,
    output wire                    intake_earlier,
    // intake rejects
    output wire                    m_reject_valid,
    input  wire                    m_reject_ready,
    output wire [            63:0] m_reject_data,
    output wire                    count_range,
    output wire                    count_length,
    // nodes returned by the store
    input  wire [             2:0] free_valid,
    input  wire [3*POOL_WIDTH-1:0] free_node,
    output wire [    POOL_WIDTH:0] free_count
);

  `include "lcc_defs.vh"

  localparam NUM_FREES = 3;
  localparam BIT_WIDTH = (POOL_WIDTH + 1) / 2;
  localparam GROUP_INDEX_WIDTH = POOL_WIDTH - BIT_WIDTH;
  localparam GROUP_WIDTH = 1 << BIT_WIDTH;
  localparam NUM_GROUPS = 1 << GROUP_INDEX_WIDTH;
  localparam PREFETCH_DEPTH = 4;
  localparam PREFETCH_COUNT_WIDTH = $clog2(PREFETCH_DEPTH + 1);
  localparam ARRIVAL_WIDTH = CONN_FIELD_WIDTH + LENGTH_WIDTH + CLASS_WIDTH + POOL_WIDTH;
  localparam [PREFETCH_COUNT_WIDTH-1:0] PREFETCH_ONE = 1;
  localparam [POOL_WIDTH:0] POOL_SIZE = NUM_REQ[POOL_WIDTH:0];
  localparam [LENGTH_WIDTH-1:0] LENGTH_LIMIT = LENGTH_MAX;

  // request fields and intake checks
  wire [CONN_FIELD_WIDTH-1:0] req_conn = s_req_data[TXREQ_CONN_LSB+:CONN_FIELD_WIDTH];
  wire [LENGTH_WIDTH-1:0] req_length = s_req_data[TXREQ_LENGTH_LSB+:LENGTH_WIDTH];
  wire [CLASS_WIDTH-1:0] req_class = s_req_data[TXREQ_CLASS_LSB+:CLASS_WIDTH];
  wire req_range = {1'b0, req_conn} >= NUM_CONN[CONN_FIELD_WIDTH:0];
  wire req_length_bad = req_length == {LENGTH_WIDTH{1'b0}} || req_length > LENGTH_LIMIT;
  wire req_reject = req_range || req_length_bad;
  wire [TXGNT_WIDTH-1:0] reject_record;

  assign reject_record[TXGNT_KIND_LSB+:KIND_WIDTH] = KIND_REJECT;
  assign reject_record[TXGNT_CONN_LSB+:CONN_FIELD_WIDTH] = req_conn;
  assign reject_record[TXGNT_ENTROPY_LSB+:ENTROPY_WIDTH] = {
    {(ENTROPY_WIDTH - REASON_WIDTH) {1'b0}}, req_range ? REJECT_RANGE : REJECT_LENGTH
  };
  assign reject_record[TXGNT_LENGTH_LSB+:LENGTH_WIDTH] = req_length;
  assign reject_record[TXGNT_RELEASE_LSB+:RELEASE_FIELD_WIDTH] = {RELEASE_FIELD_WIDTH{1'b0}};

  // intake handshake
  reg node_ready_reg;
  reg init_done_reg;
  reg count_range_reg;
  reg count_length_reg;
  wire enq_room;
  wire reject_room;
  wire s_req_ready_wire = node_ready_reg && enq_room && reject_room;
  wire req_fire = s_req_valid && s_req_ready_wire;
  wire to_reject = req_fire && req_reject;
  wire to_enq = req_fire && !req_reject;

  // prefetched nodes
  wire prefetch_in_valid;
  wire prefetch_in_ready;
  wire [POOL_WIDTH-1:0] prefetch_in_node;
  wire prefetch_valid;
  wire [POOL_WIDTH-1:0] prefetch_node;
  wire [PREFETCH_COUNT_WIDTH-1:0] prefetch_count;
  wire prefetch_push = prefetch_in_valid && prefetch_in_ready;
  reg node_available_next;

  lcc_fifo #(
      .WIDTH(POOL_WIDTH),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk    (clk),
      .rst    (rst),
      .s_valid(prefetch_in_valid),
      .s_ready(prefetch_in_ready),
      .s_data (prefetch_in_node),
      .m_valid(prefetch_valid),
      .m_ready(to_enq),
      .m_data (prefetch_node),
      .count  (prefetch_count)
  );

  // A node is held for the next request as soon as the prefetch queue
  // keeps at least one after this cycle.
  always @* begin
    if (prefetch_count > PREFETCH_ONE) begin
      node_available_next = 1'b1;
    end else if (prefetch_valid) begin
      node_available_next = prefetch_push || !to_enq;
    end else begin
      node_available_next = prefetch_push;
    end
  end

  // arrival and reject outputs, two entries each
  wire [ARRIVAL_WIDTH-1:0] arrival = {req_conn, req_length, req_class, prefetch_node};
  wire [ARRIVAL_WIDTH-1:0] enq_data;

  assign {m_enq_conn, m_enq_length, m_enq_class, m_enq_node} = enq_data;

  wire                     enq_behind;
  wire [ARRIVAL_WIDTH-1:0] enq_behind_data;

  lcc_skid #(
      .WIDTH(ARRIVAL_WIDTH)
  ) u_enq_buffer (
      .clk        (clk),
      .rst        (rst),
      .enable     (1'b1),
      .s_valid    (to_enq),
      .s_ready    (enq_room),
      .s_data     (arrival),
      .m_valid    (m_enq_valid),
      .m_ready    (m_enq_ready),
      .m_data     (enq_data),
      .behind     (enq_behind),
      .behind_data(enq_behind_data)
  );

  lcc_skid #(
      .WIDTH(TXGNT_WIDTH)
  ) u_reject_buffer (
      .clk        (clk),
      .rst        (rst),
      .enable     (1'b1),
      .s_valid    (to_reject),
      .s_ready    (reject_room),
      .s_data     (reject_record),
      .m_valid    (m_reject_valid),
      .m_ready    (m_reject_ready),
      .m_data     (m_reject_data),
      .behind     (),
      .behind_data()
  );

  // requests taken before the last command start
  // Those in the request skid and those in the ENQ buffer are counted apart,
  // since a reject leaves the skid ahead of arrivals still in the buffer.
  // Each part is a queue, so they stay at its front, and a flag for each,
  // front first, says whether it is of the command's connection. An arrival
  // that leaves in the cycle of the start is not counted, since it is in its
  // client queue when the store first sees the command.
  reg [1:0] earlier_skid_reg;
  reg [1:0] earlier_enq_reg;
  reg [1:0] own_skid_reg;
  reg [1:0] own_enq_reg;
  reg [1:0] earlier_skid_next;
  reg [1:0] earlier_enq_next;
  reg [1:0] own_skid_next;
  reg [1:0] own_enq_next;
  wire [CONN_FIELD_WIDTH-1:0] enq_behind_conn = enq_behind_data[ARRIVAL_WIDTH-1-:CONN_FIELD_WIDTH];
  wire enq_leave = m_enq_valid && m_enq_ready;
  wire [1:0] own_skid_now = {
    s_req_behind && s_behind_conn == cmd_conn, s_req_valid && req_conn == cmd_conn
  };
  wire [1:0] own_enq_now = {
    enq_behind && enq_behind_conn == cmd_conn, m_enq_valid && m_enq_conn == cmd_conn
  };

  always @* begin
    earlier_skid_next = earlier_skid_reg;
    earlier_enq_next  = earlier_enq_reg;
    own_skid_next     = own_skid_reg;
    own_enq_next      = own_enq_reg;
    if (cmd_start) begin
      earlier_skid_next = {1'b0, s_req_valid} + {1'b0, s_req_behind};
      earlier_enq_next  = {1'b0, m_enq_valid} + {1'b0, enq_behind};
      own_skid_next     = own_skid_now;
      own_enq_next      = own_enq_now;
    end
    // the buffer's front leaves first, and the checked request joins it
    if (enq_leave && earlier_enq_next != 2'd0) begin
      earlier_enq_next = earlier_enq_next - 2'd1;
      own_enq_next     = own_enq_next >> 1;
    end
    if (req_fire && earlier_skid_next != 2'd0) begin
      if (!req_reject) begin
        own_enq_next[earlier_enq_next[0]] = own_skid_next[0];
        earlier_enq_next = earlier_enq_next + 2'd1;
      end
      earlier_skid_next = earlier_skid_next - 2'd1;
      own_skid_next     = own_skid_next >> 1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      earlier_skid_reg <= 2'd0;
      earlier_enq_reg  <= 2'd0;
      own_skid_reg     <= 2'd0;
      own_enq_reg      <= 2'd0;
    end else begin
      earlier_skid_reg <= earlier_skid_next;
      earlier_enq_reg  <= earlier_enq_next;
      own_skid_reg     <= own_skid_next;
      own_enq_reg      <= own_enq_next;
    end
  end

  assign m_enq_earlier  = earlier_enq_reg != 2'd0;
  assign intake_earlier = own_skid_reg != 2'd0 || own_enq_reg != 2'd0;

  // Both buffers keep their ready in a flop, so the intake ready stays an AND
  // of flops.
  always @(posedge clk) begin
    if (rst) begin
      node_ready_reg   <= 1'b0;
      init_done_reg    <= 1'b0;
      count_range_reg  <= 1'b0;
      count_length_reg <= 1'b0;
    end else begin
      node_ready_reg   <= node_available_next;
      init_done_reg    <= init_done_reg || node_available_next;
      count_range_reg  <= to_reject && req_range;
      count_length_reg <= to_reject && !req_range;
    end
  end

  assign s_req_ready  = s_req_ready_wire;
  assign init_done    = init_done_reg;
  assign count_range  = count_range_reg;
  assign count_length = count_length_reg;

  // free map, one bit a node, set while the node is free
  reg [NUM_REQ-1:0] free_map_reg;
  reg [NUM_REQ-1:0] free_map_next;
  reg [NUM_FREES-1:0] release_valid_reg;
  reg [NUM_FREES*POOL_WIDTH-1:0] release_node_reg;
  reg [POOL_WIDTH:0] free_count_reg;
  reg [POOL_WIDTH:0] free_count_next;

  // group pick, then word pick
  reg pick_valid_reg;
  reg [GROUP_INDEX_WIDTH-1:0] pick_reg;
  wire [NUM_GROUPS-1:0] group_open;
  reg [NUM_GROUPS-1:0] group_seen;
  reg [NUM_GROUPS-1:0] group_first;
  reg [GROUP_INDEX_WIDTH-1:0] group_choice;
  reg [GROUP_WIDTH-1:0] word;
  reg [GROUP_WIDTH-1:0] word_seen;
  reg [GROUP_WIDTH-1:0] word_first;
  reg [BIT_WIDTH-1:0] bit_choice;

  // Each group reports whether it holds any free node and whether it holds
  // two. The group under the word pick gives up one node this cycle, so it
  // is offered again only if it holds two; the word pick then never finds
  // an empty word.
  genvar group_index;
  generate
    for (group_index = 0; group_index < NUM_GROUPS; group_index = group_index + 1) begin : g_group
      reg [GROUP_WIDTH-1:0] tree_any;
      reg [GROUP_WIDTH-1:0] tree_several;
      integer step;
      integer node;

      always @* begin
        tree_any     = free_map_reg[group_index*GROUP_WIDTH+:GROUP_WIDTH];
        tree_several = {GROUP_WIDTH{1'b0}};
        for (step = 1; step < GROUP_WIDTH; step = step * 2) begin
          for (node = 0; node < GROUP_WIDTH; node = node + 2 * step) begin
            tree_several[node] = tree_several[node] || tree_several[node+step]
                || (tree_any[node] && tree_any[node+step]);
            tree_any[node] = tree_any[node] || tree_any[node+step];
          end
        end
      end

      assign group_open[group_index] = (pick_valid_reg && pick_reg == group_index) ? tree_several[0] : tree_any[0];
    end
  endgenerate

  always @* begin : pick
    integer group;
    integer position;
    integer span;
    // first open group
    group_seen = group_open;
    for (span = 1; span < NUM_GROUPS; span = span * 2) begin
      group_seen = group_seen | (group_seen << span);
    end
    group_first  = group_open & ~(group_seen << 1);
    group_choice = {GROUP_INDEX_WIDTH{1'b0}};
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      if (group_first[group]) begin
        group_choice = group_choice | group[GROUP_INDEX_WIDTH-1:0];
      end
    end

    // first free node of the picked group
    word      = free_map_reg[pick_reg*GROUP_WIDTH+:GROUP_WIDTH];
    word_seen = word;
    for (span = 1; span < GROUP_WIDTH; span = span * 2) begin
      word_seen = word_seen | (word_seen << span);
    end
    word_first = word & ~(word_seen << 1);
    bit_choice = {BIT_WIDTH{1'b0}};
    for (position = 0; position < GROUP_WIDTH; position = position + 1) begin
      if (word_first[position]) begin
        bit_choice = bit_choice | position[BIT_WIDTH-1:0];
      end
    end
  end

  assign prefetch_in_valid = pick_valid_reg;
  assign prefetch_in_node  = {pick_reg, bit_choice};

  // map update, frees one cycle after they arrive
  always @* begin : update
    integer group;
    integer slot;
    free_map_next   = free_map_reg;
    free_count_next = free_count_reg;
    // the taken node is cleared from the one-hot pick, not the encoded node
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      if (prefetch_push && pick_reg == group[GROUP_INDEX_WIDTH-1:0]) begin
        free_map_next[group*GROUP_WIDTH+:GROUP_WIDTH] = free_map_reg[group*GROUP_WIDTH+:GROUP_WIDTH] & ~word_first;
      end
    end
    for (slot = 0; slot < NUM_FREES; slot = slot + 1) begin
      if (release_valid_reg[slot]) begin
        free_map_next[release_node_reg[slot*POOL_WIDTH+:POOL_WIDTH]] = 1'b1;
      end
      free_count_next = free_count_next + {{POOL_WIDTH{1'b0}}, release_valid_reg[slot]};
    end
    free_count_next = free_count_next - {{POOL_WIDTH{1'b0}}, to_enq};
  end

  always @(posedge clk) begin
    if (rst) begin
      free_map_reg      <= {NUM_REQ{1'b1}};
      release_valid_reg <= {NUM_FREES{1'b0}};
      free_count_reg    <= POOL_SIZE;
      pick_valid_reg    <= 1'b0;
      pick_reg          <= {GROUP_INDEX_WIDTH{1'b0}};
    end else begin
      free_map_reg      <= free_map_next;
      release_valid_reg <= free_valid;
      free_count_reg    <= free_count_next;
      if (!pick_valid_reg || prefetch_push) begin
        pick_valid_reg <= |group_open;
        pick_reg       <= group_choice;
      end
    end
  end

  always @(posedge clk) begin
    release_node_reg <= free_node;
  end

  assign free_count = free_count_reg;

endmodule
