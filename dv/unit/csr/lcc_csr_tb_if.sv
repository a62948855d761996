interface lcc_csr_tb_if (
    input logic clk
);

  `include "lcc_defs.vh"

  logic                                        rst;
  int unsigned                                 cycle;

  logic                                        awvalid;
  logic                                        awready;
  logic        [                         11:0] awaddr;
  logic        [                          2:0] awprot;
  logic                                        wvalid;
  logic                                        wready;
  logic        [                         31:0] wdata;
  logic        [                          3:0] wstrb;
  logic                                        bvalid;
  logic                                        bready;
  logic        [                          1:0] bresp;
  logic                                        arvalid;
  logic                                        arready;
  logic        [                         11:0] araddr;
  logic        [                          2:0] arprot;
  logic                                        rvalid;
  logic                                        rready;
  logic        [                         31:0] rdata;
  logic        [                          1:0] rresp;

  logic                                        init_done;
  logic        [                         15:0] lead_ns;
  logic        [                         19:0] rtt_horizon;
  logic        [              NUM_CLASSES-1:0] profile_select;
  logic        [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer0;
  logic        [NUM_CLASSES*PROFILE_WIDTH-1:0] profile_buffer1;
  logic        [ NUM_CLASSES*WEIGHT_WIDTH-1:0] class_weights;

  logic                                        cmd_valid;
  logic                                        cmd_ready;
  logic        [                          1:0] cmd_op;
  logic        [         CONN_FIELD_WIDTH-1:0] cmd_conn;
  logic        [              CLASS_WIDTH-1:0] cmd_class;
  logic                                        cmd_done;
  logic                                        cmd_refused;
  logic        [       CONN_DATA_WORDS*32-1:0] cmd_read_data;

  logic        [             NUM_COUNTERS-1:0] count_increment;
  logic        [         PATH_COUNT_WIDTH-1:0] path_timeout_count;

  // write commit inside the block, for stimulus that must meet it
  logic                                        write_commit_probe;

endinterface
