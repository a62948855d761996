module lcc_store_release_records #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    enq_valid_3,
    enq_accept_3,
    enq_bank_3,
    enq_addr_3,
    enq_reason_3,
    enq_length_3,
    enq_node_3,
    enq_valid_10,
    enq_insert_10,
    enq_class_10,
    enq_next_release_10,
    enq_time_10,
    enq_incarnation_10,
    enq_bank_10,
    enq_addr_10,
    rel_valid_10,
    rel_grant_10,
    rel_reject_10,
    rel_pop_10,
    rel_insert_10,
    rel_stale_10,
    rel_class_10,
    rel_bank_10,
    rel_addr_10,
    rel_incarnation_10,
    rel_head_10,
    rel_entropy_10,
    rel_release_10,
    rel_next_release_10,
    out_cancel,
    out_push,
    out_push_data,
    free_valid,
    free_node,
    insert_push,
    insert_cancel,
    insert_data,
    count_increment
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire enq_valid_3;
  input wire enq_accept_3;
  input wire [BANK_WIDTH-1:0] enq_bank_3;
  input wire [ADDR_WIDTH-1:0] enq_addr_3;
  input wire [7:0] enq_reason_3;
  input wire [LENGTH_WIDTH-1:0] enq_length_3;
  input wire [POOL_WIDTH-1:0] enq_node_3;
  input wire enq_valid_10;
  input wire enq_insert_10;
  input wire [2:0] enq_class_10;
  input wire [31:0] enq_next_release_10;
  input wire [31:0] enq_time_10;
  input wire enq_incarnation_10;
  input wire [BANK_WIDTH-1:0] enq_bank_10;
  input wire [ADDR_WIDTH-1:0] enq_addr_10;
  input wire rel_valid_10;
  input wire rel_grant_10;
  input wire rel_reject_10;
  input wire rel_pop_10;
  input wire rel_insert_10;
  input wire rel_stale_10;
  input wire [2:0] rel_class_10;
  input wire [BANK_WIDTH-1:0] rel_bank_10;
  input wire [ADDR_WIDTH-1:0] rel_addr_10;
  input wire rel_incarnation_10;
  input wire [HEAD_WIDTH-1:0] rel_head_10;
  input wire [15:0] rel_entropy_10;
  input wire [18:0] rel_release_10;
  input wire [31:0] rel_next_release_10;
  output wire [1:0] out_cancel;
  output wire [1:0] out_push;
  output wire [127:0] out_push_data;
  output wire [1:0] free_valid;
  output wire [2*POOL_WIDTH-1:0] free_node;
  output wire [1:0] insert_push;
  output wire [1:0] insert_cancel;
  output wire [2*INSERT_ENTRY_WIDTH-1:0] insert_data;
  output reg [NUM_COUNTERS-1:0] count_increment;

  // records
  wire enq_at_record = enq_valid_3;
  wire enq_reject = enq_at_record && !enq_accept_3;
  wire [CONN_BITS-1:0] enq_record_conn = {enq_addr_3, enq_bank_3};
  wire rel_at_record = rel_valid_10;
  wire rel_record = rel_at_record && (rel_grant_10 || rel_reject_10);
  wire [CONN_BITS-1:0] rel_record_conn = {rel_addr_10, rel_bank_10};
  wire [LENGTH_WIDTH-1:0] rel_record_length = rel_head_10[POOL_WIDTH+:LENGTH_WIDTH];

  assign out_cancel = {rel_at_record && !rel_record, enq_at_record && !enq_reject};
  assign out_push = {rel_record, enq_reject};
  assign out_push_data = {
    rel_grant_10 ? grant_record(
        KIND_GRANT,
        rel_record_conn,
        rel_entropy_10,
        rel_record_length,
        rel_release_10
    ) : grant_record(
        KIND_REJECT, rel_record_conn, {8'd0, REJECT_WINDOW}, rel_record_length, 19'd0
    ),
    grant_record(
        KIND_REJECT,
        enq_record_conn,
        {
          8'd0, enq_reason_3
        },
        enq_length_3,
        19'd0
    )
  };

  // pool nodes returned
  assign free_valid = {enq_reject, rel_at_record && rel_pop_10};
  assign free_node = {enq_node_3, rel_head_10[0+:POOL_WIDTH]};

  // error counters
  always @* begin
    count_increment = {NUM_COUNTERS{1'b0}};
    if (enq_reject) begin
      count_increment[COUNT_TX_INACTIVE] = enq_reason_3 == REJECT_INACTIVE;
      count_increment[COUNT_TX_CLASS]    = enq_reason_3 == REJECT_CLASS;
      count_increment[COUNT_TX_OVERSIZE] = enq_reason_3 == REJECT_OVERSIZE;
      count_increment[COUNT_TX_PENDING]  = enq_reason_3 == REJECT_PENDING;
    end
    count_increment[COUNT_TX_WINDOW]  = rel_at_record && rel_reject_10;
    count_increment[COUNT_STALE_NODE] = rel_at_record && rel_stale_10;
  end

  // wheel insert
  assign insert_push = {
    rel_at_record && rel_insert_10,
    enq_valid_10 && enq_insert_10
  };
  assign insert_cancel = {
    rel_at_record && !rel_insert_10,
    enq_valid_10 && !enq_insert_10
  };
  assign insert_data = {
    rel_class_10,
    rel_next_release_10,
    rel_incarnation_10,
    rel_addr_10,
    rel_bank_10,
    enq_class_10,
    later_time(enq_next_release_10, enq_time_10),
    enq_incarnation_10,
    enq_addr_10,
    enq_bank_10
  };

endmodule
