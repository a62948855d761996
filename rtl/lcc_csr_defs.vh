// Included inside a CSR module body after lcc_defs.vh. Each module uses only
// some of the localparams, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

localparam ADDR_WIDTH = 12;
localparam DATA_WIDTH = 32;
localparam STRB_WIDTH = DATA_WIDTH / 8;
localparam WORD_ADDR_WIDTH = ADDR_WIDTH - 2;
localparam PROT_WIDTH = 3;
localparam RESP_WIDTH = 2;
localparam LEAD_WIDTH = 16;
localparam CONN_DATA_WIDTH = CONN_DATA_WORDS * DATA_WIDTH;
localparam CONN_DATA_INDEX_WIDTH = 4;
localparam PROFILE_INDEX_WIDTH = 4;
localparam COUNTER_WIDTH = 32;
localparam DRAIN_WIDTH = 7;
localparam OP_WIDTH = 2;

// register offsets
localparam [ADDR_WIDTH-1:0] ADDRESS_ID = 12'h000;
localparam [ADDR_WIDTH-1:0] ADDRESS_CONFIG = 12'h004;
localparam [ADDR_WIDTH-1:0] ADDRESS_STATUS = 12'h008;
localparam [ADDR_WIDTH-1:0] ADDRESS_LEAD = 12'h010;
localparam [ADDR_WIDTH-1:0] ADDRESS_RTT_HORIZON = 12'h014;
localparam [ADDR_WIDTH-1:0] ADDRESS_CMD_CONN = 12'h020;
localparam [ADDR_WIDTH-1:0] ADDRESS_CMD_CTRL = 12'h024;
localparam [ADDR_WIDTH-1:0] ADDRESS_CMD_STATUS = 12'h028;
localparam [ADDR_WIDTH-1:0] ADDRESS_CONN_DATA = 12'h040;
localparam [ADDR_WIDTH-1:0] ADDRESS_APPLY = 12'h080;
localparam [ADDR_WIDTH-1:0] ADDRESS_STAGING = 12'h100;
localparam [ADDR_WIDTH-1:0] ADDRESS_ACTIVE = 12'h200;
localparam [ADDR_WIDTH-1:0] ADDRESS_COUNTER = 12'h400;

// register blocks
localparam ACTIVE_CLASS_LSB = PROFILE_INDEX_WIDTH;
localparam COUNTER_INDEX_WIDTH = $clog2(NUM_COUNTERS);
localparam COUNTER_SLOTS = 1 << COUNTER_INDEX_WIDTH;
localparam COUNTER_BLOCK_LSB = 8;

// address decode bits
localparam DECODE_WIDTH = 5;
localparam DECODE_MAPPED = 0;
localparam DECODE_CONN_DATA = 1;
localparam DECODE_STAGING = 2;
localparam DECODE_ACTIVE = 3;
localparam DECODE_COUNTER = 4;

/* verilator lint_on UNUSEDPARAM */
