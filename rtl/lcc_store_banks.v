module lcc_store_banks #(
    parameter NUM_CONN  = 8192,
    parameter NUM_PATHS = 16,
    parameter NUM_REQ   = 4096
) (
    clk,
    rst,
    init_done,
    bank_rd_en,
    bank_rd_addr,
    record_rd_data,
    queue_rd_data,
    pacing_rd_data,
    path_rd_data,
    record_wr_valid,
    record_wr_addr,
    record_wr_data,
    queue_wr_valid,
    queue_wr_addr,
    queue_wr_data,
    pacing_wr_valid,
    pacing_wr_addr,
    pacing_wr_data,
    path_wr_valid,
    path_wr_addr,
    path_wr_data
);

  `include "lcc_defs.vh"
  `include "lcc_store_defs.vh"

  input wire clk;
  input wire rst;
  output wire init_done;
  input wire [NUM_BANKS-1:0] bank_rd_en;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] bank_rd_addr;
  output wire [NUM_BANKS*RECORD_WIDTH-1:0] record_rd_data;
  output wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_rd_data;
  output wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_rd_data;
  output wire [NUM_BANKS*ROW_WIDTH-1:0] path_rd_data;
  input wire [NUM_BANKS-1:0] record_wr_valid;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] record_wr_addr;
  input wire [NUM_BANKS*RECORD_WIDTH-1:0] record_wr_data;
  input wire [NUM_BANKS-1:0] queue_wr_valid;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] queue_wr_addr;
  input wire [NUM_BANKS*QUEUE_WIDTH-1:0] queue_wr_data;
  input wire [NUM_BANKS-1:0] pacing_wr_valid;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] pacing_wr_addr;
  input wire [NUM_BANKS*PACING_WIDTH-1:0] pacing_wr_data;
  input wire [NUM_BANKS-1:0] path_wr_valid;
  input wire [NUM_BANKS*ADDR_WIDTH-1:0] path_wr_addr;
  input wire [NUM_BANKS*ROW_WIDTH-1:0] path_wr_data;

  localparam SWEEP_LAST = BANK_DEPTH - 1;

  // reset sweep
  reg  [ADDR_WIDTH:0] sweep_reg;
  reg                 init_done_reg;
  wire                sweeping = !init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg     <= {(ADDR_WIDTH + 1) {1'b0}};
      init_done_reg <= 1'b0;
    end else if (sweeping) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == SWEEP_LAST[ADDR_WIDTH:0]) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // bank arrays
  // Each write and each read goes through a register stage of
  // lcc_ram_1r1w, whose copies keep the address and data nets to a few
  // macros. A read still returns two cycles after it issues and sees every
  // write of an earlier cycle, but its data now comes straight from the
  // macros through the row multiplexer.
  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank
      wire [ADDR_WIDTH-1:0] sweep_addr = sweep_reg[ADDR_WIDTH-1:0];
      lcc_ram_1r1w #(
          .DEPTH      (BANK_DEPTH),
          .WIDTH      (RECORD_WIDTH),
          .WRITE_STAGE(1),
          .READ_STAGE (1)
      ) u_record (
          .clk    (clk),
          .rd_en  (bank_rd_en[g]),
          .rd_addr(bank_rd_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .rd_data(record_rd_data[g*RECORD_WIDTH+:RECORD_WIDTH]),
          .wr_en  (sweeping || record_wr_valid[g]),
          .wr_addr(sweeping ? sweep_addr : record_wr_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .wr_data(sweeping ? {RECORD_WIDTH{1'b0}} : record_wr_data[g*RECORD_WIDTH+:RECORD_WIDTH])
      );
      lcc_ram_1r1w #(
          .DEPTH      (BANK_DEPTH),
          .WIDTH      (QUEUE_WIDTH),
          .WRITE_STAGE(1),
          .READ_STAGE (1)
      ) u_queue (
          .clk    (clk),
          .rd_en  (bank_rd_en[g]),
          .rd_addr(bank_rd_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .rd_data(queue_rd_data[g*QUEUE_WIDTH+:QUEUE_WIDTH]),
          .wr_en  (sweeping || queue_wr_valid[g]),
          .wr_addr(sweeping ? sweep_addr : queue_wr_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .wr_data(sweeping ? {QUEUE_WIDTH{1'b0}} : queue_wr_data[g*QUEUE_WIDTH+:QUEUE_WIDTH])
      );
      lcc_ram_1r1w #(
          .DEPTH      (BANK_DEPTH),
          .WIDTH      (PACING_WIDTH),
          .WRITE_STAGE(1),
          .READ_STAGE (1)
      ) u_pacing (
          .clk    (clk),
          .rd_en  (bank_rd_en[g]),
          .rd_addr(bank_rd_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .rd_data(pacing_rd_data[g*PACING_WIDTH+:PACING_WIDTH]),
          .wr_en  (sweeping || pacing_wr_valid[g]),
          .wr_addr(sweeping ? sweep_addr : pacing_wr_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .wr_data(sweeping ? {PACING_WIDTH{1'b0}} : pacing_wr_data[g*PACING_WIDTH+:PACING_WIDTH])
      );
      lcc_ram_1r1w #(
          .DEPTH      (BANK_DEPTH),
          .WIDTH      (ROW_WIDTH),
          .WRITE_STAGE(1),
          .READ_STAGE (1)
      ) u_path (
          .clk    (clk),
          .rd_en  (bank_rd_en[g]),
          .rd_addr(bank_rd_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .rd_data(path_rd_data[g*ROW_WIDTH+:ROW_WIDTH]),
          .wr_en  (sweeping || path_wr_valid[g]),
          .wr_addr(sweeping ? sweep_addr : path_wr_addr[g*ADDR_WIDTH+:ADDR_WIDTH]),
          .wr_data(sweeping ? {ROW_WIDTH{1'b0}} : path_wr_data[g*ROW_WIDTH+:ROW_WIDTH])
      );
    end
  endgenerate

endmodule
