module lcc_store_issue #(
    parameter NUM_CONN     = 8192,
    parameter NUM_PATHS    = 16,
    parameter NUM_REQ      = 4096,
    parameter INSERT_DEPTH = 64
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
    intake_earlier,
    s_fb_valid,
    s_fb_ready,
    s_fb_data,
    s_fb_behind,
    s_fb_hold,
    s_rel_valid,
    s_rel_ready,
    s_rel_node,
    cmd_pending,
    cmd_conn,
    tmo_pending,
    tmo_conn,
    tmo_credit_ok,
    s_scrub_valid,
    s_scrub_ready,
    s_scrub_urgent,
    s_scrub_addr,
    out_credit_ok,
    out_credit_two,
    insert_free,
    fb_issue,
    fb_issue_bank,
    fb_issue_data,
    fb_issue_sequence,
    enq_issue,
    enq_issue_bank,
    enq_issue_entry,
    rel_issue,
    rel_issue_bank,
    rel_issue_node,
    cmd_issue,
    tmo_issue,
    scrub_issue,
    scrub_issue_bank,
    scrub_issue_addr,
    bank_rd_en,
    bank_rd_addr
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
  input wire s_enq_earlier;
  input wire intake_earlier;
  input wire s_fb_valid;
  output wire s_fb_ready;
  input wire [159:0] s_fb_data;
  input wire s_fb_behind;
  output wire s_fb_hold;
  input wire s_rel_valid;
  output wire s_rel_ready;
  input wire [NODE_WIDTH-1:0] s_rel_node;
  input wire cmd_pending;
  input wire [CONN_BITS-1:0] cmd_conn;
  input wire tmo_pending;
  input wire [CONN_BITS-1:0] tmo_conn;
  input wire tmo_credit_ok;
  input wire [NUM_BANKS-1:0] s_scrub_valid;
  output wire [NUM_BANKS-1:0] s_scrub_ready;
  input wire [NUM_BANKS-1:0] s_scrub_urgent;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] s_scrub_addr;
  // Output credits of ENQ and REL: room for one more record, and for two
  input wire [1:0] out_credit_ok;
  input wire [1:0] out_credit_two;
  // free insert credits after the ops issuing in this cycle
  input wire [$clog2(INSERT_DEPTH):0] insert_free;
  // The ops issuing in this cycle, all from registers. They were picked in
  // the cycle before.
  output wire fb_issue;
  output wire [BANK_WIDTH-1:0] fb_issue_bank;
  output wire [159:0] fb_issue_data;
  output wire [15:0] fb_issue_sequence;
  output wire enq_issue;
  output wire [BANK_WIDTH-1:0] enq_issue_bank;
  output wire [ENQ_ENTRY_WIDTH-1:0] enq_issue_entry;
  output wire rel_issue;
  output wire [BANK_WIDTH-1:0] rel_issue_bank;
  output wire [NODE_WIDTH-1:0] rel_issue_node;
  output wire cmd_issue;
  output wire tmo_issue;
  output wire scrub_issue;
  output wire [BANK_WIDTH-1:0] scrub_issue_bank;
  output wire [ADDR_WIDTH-1:0] scrub_issue_addr;
  output wire [NUM_BANKS-1:0] bank_rd_en;
  output wire [NUM_BANKS*ADDR_WIDTH-1:0] bank_rd_addr;

  // the ops issuing now as they enter the issue history
  wire [NUM_BANKS-1:0] op_valid;
  wire [2*NUM_BANKS-1:0] op_type;
  wire [NUM_BANKS-1:0] op_timeout;
  wire [NUM_BANKS-1:0] rel_rotate;

  // front entries of the client queues in the next cycle, and their holds
  wire [2*NUM_BANKS*ENQ_ENTRY_WIDTH-1:0] enq_next;
  wire [2*NUM_BANKS-1:0] enq_next_valid;
  wire [2*NUM_BANKS-1:0] enq_next_hold;
  wire [2*NUM_BANKS*NODE_WIDTH-1:0] rel_next;
  wire [2*NUM_BANKS-1:0] rel_next_valid;
  wire [2*NUM_BANKS-1:0] rel_next_hold;
  wire [CLIENT_COUNT_WIDTH-1:0] cmd_enq_older;
  wire cmd_enq_before;

  // maintenance candidates and the chosen op
  wire cmd_probe_hold;
  wire tmo_probe_hold;
  wire [NUM_BANKS-1:0] scrub_probe_hold;
  wire cmd_head_behind_tmo;
  wire m_valid;
  wire [1:0] m_kind;
  wire [BANK_WIDTH-1:0] m_bank;
  wire [ADDR_WIDTH-1:0] m_addr;
  wire m_takes_fb;
  wire cmd_cand_valid;
  wire [CONN_BITS-1:0] cmd_cand_conn;
  wire cmd_holds_fb;
  wire tmo_cand_valid;
  wire [CONN_BITS-1:0] tmo_cand_conn;
  wire tmo_holds_fb;

  lcc_issue_queues #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_queues (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .s_enq_valid   (s_enq_valid),
      .s_enq_ready   (s_enq_ready),
      .s_enq_conn    (s_enq_conn),
      .s_enq_length  (s_enq_length),
      .s_enq_class   (s_enq_class),
      .s_enq_node    (s_enq_node),
      .s_enq_earlier (s_enq_earlier),
      .s_rel_valid   (s_rel_valid),
      .s_rel_ready   (s_rel_ready),
      .s_rel_node    (s_rel_node),
      .enq_pop       (enq_issue),
      .enq_pop_bank  (enq_issue_bank),
      .rel_pop       (rel_issue),
      .rel_pop_bank  (rel_issue_bank),
      .rel_rotate    (rel_rotate),
      .cmd_pending   (cmd_pending),
      .cmd_conn      (cmd_conn),
      .cmd_issue     (cmd_issue),
      .enq_next      (enq_next),
      .enq_next_valid(enq_next_valid),
      .rel_next      (rel_next),
      .rel_next_valid(rel_next_valid),
      .cmd_enq_older (cmd_enq_older),
      .cmd_enq_before(cmd_enq_before)
  );

  // entries of the queues' next front entries, for the holds
  reg [2*NUM_BANKS*ADDR_WIDTH-1:0] enq_probe_addr;
  reg [2*NUM_BANKS*ADDR_WIDTH-1:0] rel_probe_addr;

  always @* begin : l_probes
    integer i;
    for (i = 0; i < 2 * NUM_BANKS; i = i + 1) begin
      enq_probe_addr[i*ADDR_WIDTH+:ADDR_WIDTH] = enq_next[i*ENQ_ENTRY_WIDTH+:ADDR_WIDTH];
      rel_probe_addr[i*ADDR_WIDTH+:ADDR_WIDTH] = rel_next[i*NODE_WIDTH+BANK_WIDTH+:ADDR_WIDTH];
    end
  end

  lcc_issue_history #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_history (
      .clk             (clk),
      .rst             (rst),
      .op_valid        (op_valid),
      .op_type         (op_type),
      .op_addr         (bank_rd_addr),
      .op_timeout      (op_timeout),
      .enq_probe_addr  (enq_probe_addr),
      .enq_probe_hold  (enq_next_hold),
      .rel_probe_addr  (rel_probe_addr),
      .rel_probe_hold  (rel_next_hold),
      .cmd_probe       (cmd_conn),
      .cmd_probe_hold  (cmd_probe_hold),
      .tmo_probe       (tmo_conn),
      .tmo_probe_hold  (tmo_probe_hold),
      .scrub_probe_addr(s_scrub_addr),
      .scrub_probe_hold(scrub_probe_hold)
  );

  lcc_issue_maint #(
      .NUM_CONN (NUM_CONN),
      .NUM_PATHS(NUM_PATHS),
      .NUM_REQ  (NUM_REQ)
  ) u_maint (
      .clk                (clk),
      .rst                (rst),
      .cmd_pending        (cmd_pending),
      .cmd_conn           (cmd_conn),
      .cmd_probe_hold     (cmd_probe_hold),
      .tmo_pending        (tmo_pending),
      .tmo_conn           (tmo_conn),
      .tmo_probe_hold     (tmo_probe_hold),
      .tmo_credit_ok      (tmo_credit_ok),
      .s_scrub_valid      (s_scrub_valid),
      .s_scrub_urgent     (s_scrub_urgent),
      .s_scrub_addr       (s_scrub_addr),
      .scrub_probe_hold   (scrub_probe_hold),
      .cmd_enq_before     (cmd_enq_before),
      .intake_earlier     (intake_earlier),
      .arrival_credit_ok  (out_credit_ok[0]),
      .cmd_head_behind_tmo(cmd_head_behind_tmo),
      .op_valid           (op_valid),
      .op_addr            (bank_rd_addr),
      .cmd_issue          (cmd_issue),
      .tmo_issue          (tmo_issue),
      .scrub_issue        (scrub_issue),
      .scrub_issue_bank   (scrub_issue_bank),
      .m_valid            (m_valid),
      .m_kind             (m_kind),
      .m_bank             (m_bank),
      .m_addr             (m_addr),
      .m_takes_fb         (m_takes_fb),
      .cmd_cand_valid     (cmd_cand_valid),
      .cmd_cand_conn      (cmd_cand_conn),
      .cmd_holds_fb       (cmd_holds_fb),
      .tmo_cand_valid     (tmo_cand_valid),
      .tmo_cand_conn      (tmo_cand_conn),
      .tmo_holds_fb       (tmo_holds_fb)
  );

  lcc_issue_pick #(
      .NUM_CONN    (NUM_CONN),
      .NUM_PATHS   (NUM_PATHS),
      .NUM_REQ     (NUM_REQ),
      .INSERT_DEPTH(INSERT_DEPTH)
  ) u_pick (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .s_fb_valid         (s_fb_valid),
      .s_fb_ready         (s_fb_ready),
      .s_fb_data          (s_fb_data),
      .s_fb_behind        (s_fb_behind),
      .s_fb_hold          (s_fb_hold),
      .enq_credit_one     (out_credit_ok[0]),
      .enq_credit_two     (out_credit_two[0]),
      .rel_credit_one     (out_credit_ok[1]),
      .rel_credit_two     (out_credit_two[1]),
      .tmo_credit_ok      (tmo_credit_ok),
      .insert_free        (insert_free),
      .enq_next           (enq_next),
      .enq_next_valid     (enq_next_valid),
      .enq_next_hold      (enq_next_hold),
      .rel_next           (rel_next),
      .rel_next_valid     (rel_next_valid),
      .rel_next_hold      (rel_next_hold),
      .cmd_enq_older      (cmd_enq_older),
      .intake_earlier     (intake_earlier),
      .cmd_conn           (cmd_conn),
      .tmo_pending        (tmo_pending),
      .tmo_conn           (tmo_conn),
      .cmd_head_behind_tmo(cmd_head_behind_tmo),
      .m_valid            (m_valid),
      .m_kind             (m_kind),
      .m_bank             (m_bank),
      .m_addr             (m_addr),
      .m_takes_fb         (m_takes_fb),
      .cmd_cand_valid     (cmd_cand_valid),
      .cmd_cand_conn      (cmd_cand_conn),
      .cmd_holds_fb       (cmd_holds_fb),
      .tmo_cand_valid     (tmo_cand_valid),
      .tmo_cand_conn      (tmo_cand_conn),
      .tmo_holds_fb       (tmo_holds_fb),
      .fb_issue           (fb_issue),
      .fb_issue_bank      (fb_issue_bank),
      .fb_issue_data      (fb_issue_data),
      .fb_issue_sequence  (fb_issue_sequence),
      .enq_issue          (enq_issue),
      .enq_issue_bank     (enq_issue_bank),
      .enq_issue_entry    (enq_issue_entry),
      .rel_issue          (rel_issue),
      .rel_issue_bank     (rel_issue_bank),
      .rel_issue_node     (rel_issue_node),
      .rel_rotate         (rel_rotate),
      .cmd_issue          (cmd_issue),
      .tmo_issue          (tmo_issue),
      .scrub_issue        (scrub_issue),
      .scrub_issue_bank   (scrub_issue_bank),
      .scrub_issue_addr   (scrub_issue_addr),
      .op_valid           (op_valid),
      .op_type            (op_type),
      .op_timeout         (op_timeout),
      .bank_rd_en         (bank_rd_en),
      .bank_rd_addr       (bank_rd_addr)
  );

  assign s_scrub_ready = {{(NUM_BANKS - 1) {1'b0}}, scrub_issue} << scrub_issue_bank;

endmodule
