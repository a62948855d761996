module lcc_ecn_est (
    input  wire        clk,
    input  wire [ 2:0] fb_type,
    input  wire [ 7:0] acked_packets,
    input  wire [ 7:0] ecn_count,
    output wire        ecn_sample_valid,
    output wire [15:0] ecn_sample,
    output wire        marked,
    input  wire        average_valid,
    input  wire [15:0] average_sample,
    input  wire [15:0] fraction_in,
    input  wire [ 2:0] ecn_shift,
    output wire [15:0] fraction_out
);

  `include "lcc_defs.vh"

  localparam TABLE_SIZE = 1 << ACKED_PACKETS_WIDTH;
  localparam FULL_SCALE = (1 << ECN_FRACTION_WIDTH) - 1;

  // share tables
  // ratio_table[p] is R[p] = floor(65535 / p) and full_table[p] is p * R[p],
  // the sample when every packet is marked. Entry 0 gives no sample.
  wire [ECN_FRACTION_WIDTH-1:0] ratio_table[0:TABLE_SIZE-1];
  wire [ECN_FRACTION_WIDTH-1:0] full_table [0:TABLE_SIZE-1];

  genvar index;
  generate
    for (index = 0; index < TABLE_SIZE; index = index + 1) begin : g_table
      localparam [ECN_FRACTION_WIDTH-1:0] RATIO = index == 0 ? 0 : FULL_SCALE / (index == 0 ? 1 : index);
      localparam [ECN_FRACTION_WIDTH-1:0] FULL = RATIO * index;
      assign ratio_table[index] = RATIO;
      assign full_table[index]  = FULL;
    end
  endgenerate

  // step input registers
  // Both steps start from registers loaded in the stage before.
  reg [FB_TYPE_WIDTH-1:0] fb_type_reg;
  reg [ACKED_PACKETS_WIDTH-1:0] acked_packets_reg;
  reg [ECN_COUNT_WIDTH-1:0] ecn_count_reg;
  reg average_valid_reg;
  reg [ECN_FRACTION_WIDTH-1:0] average_sample_reg;
  reg [SHIFT_WIDTH-1:0] ecn_shift_reg;
  reg [ECN_FRACTION_WIDTH-1:0] fraction_reg;

  always @(posedge clk) begin
    fb_type_reg        <= fb_type;
    acked_packets_reg  <= acked_packets;
    ecn_count_reg      <= ecn_count;
    average_valid_reg  <= average_valid;
    average_sample_reg <= average_sample;
    ecn_shift_reg      <= ecn_shift;
    fraction_reg       <= fraction_in;
  end

  // sample
  // The product count * R[p] runs beside the compare of the count with p,
  // and the compare then picks the product, the full table entry or, for an
  // unmarked ECN-echo, R[p] alone.
  wire acknowledges = fb_type_reg == FB_TYPE_ACK || fb_type_reg == FB_TYPE_ECN;
  wire echo_type = fb_type_reg == FB_TYPE_ECN;
  wire has_packets = acked_packets_reg != {ACKED_PACKETS_WIDTH{1'b0}};
  wire has_marks = ecn_count_reg != {ECN_COUNT_WIDTH{1'b0}};
  wire all_marked = ecn_count_reg >= acked_packets_reg;
  wire [ECN_FRACTION_WIDTH-1:0] ratio = ratio_table[acked_packets_reg];
  wire [ECN_FRACTION_WIDTH-1:0] partial_share = ecn_count_reg * ratio;

  assign ecn_sample_valid = acknowledges && has_packets;
  assign ecn_sample = all_marked ? full_table[acked_packets_reg] :
                      has_marks ? partial_share :
                      echo_type ? ratio : {ECN_FRACTION_WIDTH{1'b0}};
  assign marked = acknowledges && (echo_type || (has_marks && has_packets));

  // moving average
  wire [ECN_FRACTION_WIDTH-1:0] fraction_blend = fraction_reg - (fraction_reg >> ecn_shift_reg) + (average_sample_reg >> ecn_shift_reg);

  assign fraction_out = average_valid_reg ? fraction_blend : fraction_reg;

endmodule
