module lcc_issue_queues #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    init_done,
    s_enq_valid,
    s_enq_ready,
    s_enq_conn,
    s_enq_length,
    s_enq_class,
    s_enq_node,
    s_enq_earlier,
    s_rel_valid,
    s_rel_ready,
    s_rel_node,
    enq_pop,
    enq_pop_bank,
    rel_pop,
    rel_pop_bank,
    rel_rotate,
    cmd_pending,
    cmd_conn,
    cmd_issue,
    enq_next,
    enq_next_valid,
    rel_next,
    rel_next_valid,
    cmd_enq_older,
    cmd_enq_before
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"
  `include "lcc_issue_defs.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire s_enq_valid;
  output wire s_enq_ready;
  input wire [CONN_FIELD_WIDTH-1:0] s_enq_conn;
  input wire [LENGTH_WIDTH-1:0] s_enq_length;
  input wire [CLASS_WIDTH-1:0] s_enq_class;
  input wire [POOL_WIDTH-1:0] s_enq_node;
  // the arrival was taken before the pending command started
  input wire s_enq_earlier;
  input wire s_rel_valid;
  output wire s_rel_ready;
  input wire [NODE_WIDTH-1:0] s_rel_node;
  // ops issued in this cycle, which leave their queues at its end
  input wire enq_pop;
  input wire [BANK_WIDTH-1:0] enq_pop_bank;
  input wire rel_pop;
  input wire [BANK_WIDTH-1:0] rel_pop_bank;
  // held REL heads that move to the back at the end of this cycle
  input wire [NUM_BANKS-1:0] rel_rotate;
  input wire cmd_pending;
  input wire [CONN_BITS-1:0] cmd_conn;
  input wire cmd_issue;
  // the two front entries of each queue in the next cycle, entry k of bank b
  // at index 2 * b + k
  output reg [2*NUM_BANKS*ENQ_ENTRY_WIDTH-1:0] enq_next;
  output reg [2*NUM_BANKS-1:0] enq_next_valid;
  output reg [2*NUM_BANKS*NODE_WIDTH-1:0] rel_next;
  output reg [2*NUM_BANKS-1:0] rel_next_valid;
  // ENQs at the front of the command's bank queue that came before the
  // command, and whether one of them is of its connection
  output wire [CLIENT_COUNT_WIDTH-1:0] cmd_enq_older;
  output wire cmd_enq_before;

  reg [ENQ_ENTRY_WIDTH-1:0] enq_queue_reg[0:NUM_BANKS-1][0:CLIENT_DEPTH-1];
  reg [CLIENT_COUNT_WIDTH-1:0] enq_count_reg[0:NUM_BANKS-1];
  reg [CLIENT_INDEX_WIDTH-1:0] enq_read_reg[0:NUM_BANKS-1];
  reg [CLIENT_INDEX_WIDTH-1:0] enq_write_reg[0:NUM_BANKS-1];
  reg [NODE_WIDTH-1:0] rel_queue_reg[0:NUM_BANKS-1][0:CLIENT_DEPTH-1];
  reg [CLIENT_COUNT_WIDTH-1:0] rel_count_reg[0:NUM_BANKS-1];
  reg [CLIENT_INDEX_WIDTH-1:0] rel_read_reg[0:NUM_BANKS-1];
  reg [CLIENT_INDEX_WIDTH-1:0] rel_write_reg[0:NUM_BANKS-1];
  reg enq_ready_reg;
  reg rel_ready_reg;
  reg cmd_started_reg;
  reg [CLIENT_COUNT_WIDTH-1:0] cmd_enq_older_reg;
  reg cmd_enq_before_reg;

  assign s_enq_ready = enq_ready_reg;
  assign s_rel_ready = rel_ready_reg;
  assign cmd_enq_older = cmd_enq_older_reg;
  assign cmd_enq_before = cmd_enq_before_reg;

  wire enq_accept_in = s_enq_valid && enq_ready_reg;
  wire rel_accept_in = s_rel_valid && rel_ready_reg;
  wire [ENQ_ENTRY_WIDTH-1:0] enq_in = {
    s_enq_node, s_enq_class, s_enq_length, s_enq_conn[CONN_BITS-1:BANK_WIDTH]
  };
  wire [BANK_WIDTH-1:0] cmd_bank = cmd_conn[BANK_WIDTH-1:0];

  // Entries leave and enter at the end of the cycle: the issued or rotated
  // head leaves the front, and the arrival, then a rotated head, join the
  // back. The next front entries come from the entries that stay, then from
  // the ones that join.
  reg [NUM_BANKS-1:0] enq_pop_in;
  reg [NUM_BANKS-1:0] enq_arrive;
  reg [NUM_BANKS-1:0] rel_pop_in;
  reg [NUM_BANKS-1:0] rel_arrive;
  reg [CLIENT_COUNT_WIDTH-1:0] enq_count_next[0:NUM_BANKS-1];
  reg [CLIENT_COUNT_WIDTH-1:0] rel_count_next[0:NUM_BANKS-1];

  always @* begin : l_next
    integer b;
    integer k;
    reg [CLIENT_COUNT_WIDTH-1:0] stay;
    reg [CLIENT_INDEX_WIDTH-1:0] index;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      enq_pop_in[b] = enq_pop && enq_pop_bank == b[BANK_WIDTH-1:0];
      enq_arrive[b] = enq_accept_in && s_enq_conn[BANK_WIDTH-1:0] == b[BANK_WIDTH-1:0];
      rel_pop_in[b] = rel_pop && rel_pop_bank == b[BANK_WIDTH-1:0];
      rel_arrive[b] = rel_accept_in && s_rel_node[BANK_WIDTH-1:0] == b[BANK_WIDTH-1:0];
      enq_count_next[b] = enq_count_reg[b] - {{CLIENT_INDEX_WIDTH{1'b0}}, enq_pop_in[b]} +
          {{CLIENT_INDEX_WIDTH{1'b0}}, enq_arrive[b]};
      rel_count_next[b] = rel_count_reg[b] - {{CLIENT_INDEX_WIDTH{1'b0}}, rel_pop_in[b]} +
          {{CLIENT_INDEX_WIDTH{1'b0}}, rel_arrive[b]};
      stay = enq_count_reg[b] - {{CLIENT_INDEX_WIDTH{1'b0}}, enq_pop_in[b]};
      for (k = 0; k < 2; k = k + 1) begin
        index = enq_read_reg[b] + {{(CLIENT_INDEX_WIDTH - 1) {1'b0}}, enq_pop_in[b]} +
            k[CLIENT_INDEX_WIDTH-1:0];
        enq_next[(2*b+k)*ENQ_ENTRY_WIDTH+:ENQ_ENTRY_WIDTH] =
            k < stay ? enq_queue_reg[b][index] : enq_in;
        enq_next_valid[2*b+k] = k < enq_count_next[b];
      end
      stay = rel_count_reg[b] - {{CLIENT_INDEX_WIDTH{1'b0}}, rel_pop_in[b] || rel_rotate[b]};
      for (k = 0; k < 2; k = k + 1) begin
        index = rel_read_reg[b] +
            {{(CLIENT_INDEX_WIDTH - 1) {1'b0}}, rel_pop_in[b] || rel_rotate[b]} +
            k[CLIENT_INDEX_WIDTH-1:0];
        if (k < stay) rel_next[(2*b+k)*NODE_WIDTH+:NODE_WIDTH] = rel_queue_reg[b][index];
        else if (k[CLIENT_COUNT_WIDTH-1:0] == stay && rel_arrive[b]) rel_next[(2*b+k)*NODE_WIDTH+:NODE_WIDTH] = s_rel_node;
        else rel_next[(2*b+k)*NODE_WIDTH+:NODE_WIDTH] = rel_queue_reg[b][rel_read_reg[b]];
        rel_next_valid[2*b+k] = k < rel_count_next[b];
      end
    end
  end

  // client queues
  always @(posedge clk) begin : l_queues
    integer b;
    reg all_enq_room;
    reg all_rel_room;
    reg [CLIENT_INDEX_WIDTH-1:0] rel_write_index;
    all_enq_room = 1'b1;
    all_rel_room = 1'b1;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (enq_arrive[b]) begin
        enq_queue_reg[b][enq_write_reg[b]] <= enq_in;
        enq_write_reg[b] <= enq_write_reg[b] + 1'b1;
      end
      if (enq_pop_in[b]) enq_read_reg[b] <= enq_read_reg[b] + 1'b1;
      enq_count_reg[b] <= enq_count_next[b];
      if (enq_count_next[b] >= CLIENT_DEPTH) all_enq_room = 1'b0;
      rel_write_index = rel_write_reg[b];
      if (rel_arrive[b]) begin
        rel_queue_reg[b][rel_write_index] <= s_rel_node;
        rel_write_index = rel_write_index + 1'b1;
      end
      if (rel_rotate[b]) begin
        rel_queue_reg[b][rel_write_index] <= rel_queue_reg[b][rel_read_reg[b]];
        rel_write_index = rel_write_index + 1'b1;
      end
      rel_write_reg[b] <= rel_write_index;
      if (rel_pop_in[b] || rel_rotate[b]) rel_read_reg[b] <= rel_read_reg[b] + 1'b1;
      rel_count_reg[b] <= rel_count_next[b];
      if (rel_count_next[b] >= CLIENT_DEPTH) all_rel_room = 1'b0;
    end
    enq_ready_reg <= init_done && all_enq_room;
    rel_ready_reg <= init_done && all_rel_room;
    if (rst) begin
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        enq_count_reg[b] <= 0;
        enq_read_reg[b]  <= 0;
        enq_write_reg[b] <= 0;
        rel_count_reg[b] <= 0;
        rel_read_reg[b]  <= 0;
        rel_write_reg[b] <= 0;
      end
      enq_ready_reg <= 1'b0;
      rel_ready_reg <= 1'b0;
    end
  end

  // A command waits for the ENQs that were in its bank's queue in the first
  // cycle it was pending, since they may be older than the CMD_CTRL write
  // by more than the reordering window, and for those that the intake still
  // held then, which arrive marked as earlier. Every entry ahead of an
  // earlier arrival is older, so they stay at the front, and the count
  // falls as they issue. The flag of the next cycle is made from the
  // entries that stay and the arrival.
  wire cmd_fresh = cmd_pending && !cmd_started_reg;
  wire [CLIENT_COUNT_WIDTH-1:0] older_now = cmd_fresh ? enq_count_reg[cmd_bank] : cmd_enq_older_reg;
  wire older_pop = enq_pop_in[cmd_bank] && older_now != 0;
  wire older_arrive = cmd_pending && s_enq_earlier && enq_arrive[cmd_bank];
  wire [CLIENT_COUNT_WIDTH-1:0] older_kept = older_now - {{CLIENT_INDEX_WIDTH{1'b0}}, older_pop};
  wire [CLIENT_COUNT_WIDTH-1:0] older_next = older_kept +
      {{CLIENT_INDEX_WIDTH{1'b0}}, older_arrive};
  reg before_next;

  always @* begin : l_before
    integer k;
    reg [CLIENT_INDEX_WIDTH-1:0] index;
    before_next = older_arrive && enq_in[0+:ADDR_WIDTH] == cmd_conn[CONN_BITS-1:BANK_WIDTH];
    for (k = 0; k < CLIENT_DEPTH; k = k + 1) begin
      index = enq_read_reg[cmd_bank] + {{(CLIENT_INDEX_WIDTH - 1) {1'b0}}, older_pop} +
          k[CLIENT_INDEX_WIDTH-1:0];
      if (k < older_kept &&
          enq_queue_reg[cmd_bank][index][0+:ADDR_WIDTH] == cmd_conn[CONN_BITS-1:BANK_WIDTH]) begin
        before_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    cmd_started_reg <= cmd_pending && !cmd_issue;
    cmd_enq_older_reg <= older_next;
    cmd_enq_before_reg <= cmd_pending && !cmd_issue && before_next;
    if (rst) begin
      cmd_started_reg <= 1'b0;
      cmd_enq_older_reg <= 0;
      cmd_enq_before_reg <= 1'b0;
    end
  end

endmodule
