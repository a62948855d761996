module lcc_store_insert #(
    parameter NODE_WIDTH   = 14,
    parameter INSERT_DEPTH = 64
) (
    clk,
    rst,
    insert_push,
    insert_cancel,
    insert_data,
    issue_fb,
    issue_enq,
    issue_rel,
    issue_timeout,
    free_count,
    m_insert_valid,
    m_insert_ready,
    m_insert_node,
    m_insert_time,
    m_insert_class
);

  localparam ENTRY_WIDTH = NODE_WIDTH + 32 + 3;
  localparam POINTER_WIDTH = $clog2(INSERT_DEPTH);
  localparam NUM_SOURCES = 4;

  input wire clk;
  input wire rst;
  input wire [NUM_SOURCES-1:0] insert_push;
  input wire [NUM_SOURCES-1:0] insert_cancel;
  input wire [NUM_SOURCES*ENTRY_WIDTH-1:0] insert_data;
  input wire issue_fb;
  input wire issue_enq;
  input wire issue_rel;
  input wire issue_timeout;
  output wire [POINTER_WIDTH:0] free_count;
  output wire m_insert_valid;
  input wire m_insert_ready;
  output wire [NODE_WIDTH-1:0] m_insert_node;
  output wire [31:0] m_insert_time;
  output wire [2:0] m_insert_class;

  reg [ENTRY_WIDTH-1:0] insert_entry_reg[0:INSERT_DEPTH-1];
  reg [POINTER_WIDTH-1:0] insert_read_reg;
  reg [POINTER_WIDTH-1:0] insert_write_reg;
  reg [POINTER_WIDTH:0] insert_count_reg;
  reg [POINTER_WIDTH:0] insert_free_reg;
  reg [NUM_SOURCES-1:0] issued_reg;
  wire [POINTER_WIDTH:0] issued_count = {{POINTER_WIDTH{1'b0}}, issued_reg[0]} + issued_reg[1] +
      issued_reg[2] + issued_reg[3];
  wire [POINTER_WIDTH:0] issuing_count = {{POINTER_WIDTH{1'b0}}, issue_fb} + issue_enq +
      issue_rel + issue_timeout;
  wire insert_pop = insert_count_reg != 0 && m_insert_ready;
  wire [ENTRY_WIDTH-1:0] insert_head = insert_entry_reg[insert_read_reg];

  // The held count subtracts the issue flags a cycle after their issue. The
  // free count is for the ops picked in this cycle, which issue in the next
  // one, so it leaves out the ops of the cycle before and of this cycle.
  assign free_count = insert_free_reg - issued_count - issuing_count;
  assign m_insert_valid = insert_count_reg != 0;
  assign m_insert_node = insert_head[0+:NODE_WIDTH];
  assign m_insert_time = insert_head[NODE_WIDTH+:32];
  assign m_insert_class = insert_head[NODE_WIDTH+32+:3];

  // Sources write in order FB, ENQ, REL, TMO into consecutive entries, and a
  // cancelled reservation returns its credit without an entry.
  always @(posedge clk) begin : l_insert
    reg     [POINTER_WIDTH-1:0] write_pointer;
    reg     [  POINTER_WIDTH:0] pushes;
    reg     [  POINTER_WIDTH:0] returns;
    integer                     c;
    write_pointer = insert_write_reg;
    pushes = 0;
    for (c = 0; c < NUM_SOURCES; c = c + 1) begin
      if (insert_push[c]) begin
        insert_entry_reg[write_pointer] <= insert_data[c*ENTRY_WIDTH+:ENTRY_WIDTH];
        write_pointer = write_pointer + 1'b1;
        pushes = pushes + 1'b1;
      end
    end
    returns = {{$clog2(INSERT_DEPTH) {1'b0}}, insert_pop} + insert_cancel[0] + insert_cancel[1] +
        insert_cancel[2] + insert_cancel[3];
    if (rst) begin
      insert_read_reg  <= 0;
      insert_write_reg <= 0;
      insert_count_reg <= 0;
      insert_free_reg  <= INSERT_DEPTH;
      issued_reg       <= {NUM_SOURCES{1'b0}};
    end else begin
      insert_write_reg <= write_pointer;
      if (insert_pop) insert_read_reg <= insert_read_reg + 1'b1;
      insert_count_reg <= insert_count_reg + pushes - insert_pop;
      insert_free_reg  <= insert_free_reg + returns - issued_count;
      issued_reg       <= {issue_timeout, issue_rel, issue_enq, issue_fb};
    end
  end

endmodule
