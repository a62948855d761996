module lcc_ram_1r1w #(
    parameter DEPTH       = 128,
    parameter WIDTH       = 64,
    parameter INPUT_STAGE = 0,
    parameter WRITE_STAGE = 0,
    parameter READ_STAGE  = 0
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FLOP_LIMIT_BITS = 4096;

`ifdef SYNTHESIS
  localparam MACRO_BUILD = 1;
`elsif LCC_RAM_MACRO
  localparam MACRO_BUILD = 1;
`else
  localparam MACRO_BUILD = 0;
`endif

  // An entry narrow enough shares a macro word with one or three others,
  // each in its own lane, which the low address bits choose. Two lanes are
  // kept in place of four, and one in place of two, where that needs no
  // more macro rows.
  function integer word_lanes;
    input integer depth;
    input integer width;
    input integer tile_depth;
    input integer tile_width;
    integer rows_one;
    integer rows_two;
    integer rows_four;
    begin
      rows_one  = (depth + tile_depth - 1) / tile_depth;
      rows_two  = (depth + 2 * tile_depth - 1) / (2 * tile_depth);
      rows_four = (depth + 4 * tile_depth - 1) / (4 * tile_depth);
      if (4 * width <= tile_width && rows_four < rows_two) begin
        word_lanes = 4;
      end else if (2 * width <= tile_width && rows_two < rows_one) begin
        word_lanes = 2;
      end else begin
        word_lanes = 1;
      end
    end
  endfunction

  function integer tile_cost;
    input integer depth;
    input integer width;
    input integer tile_depth;
    input integer tile_width;
    input integer lanes;
    input integer area;
    begin
      tile_cost = ((depth + lanes * tile_depth - 1) / (lanes * tile_depth)) *
          ((lanes * width + tile_width - 1) / tile_width) * area;
    end
  endfunction

  localparam USE_MACRO = MACRO_BUILD && (DEPTH * WIDTH > FLOP_LIMIT_BITS);

  // With INPUT_STAGE set, both ports pass through a register stage before
  // the array, so read data follows rd_en by three cycles instead of two and
  // a write lands one cycle later. Reads and writes keep their order.
  //
  // With WRITE_STAGE set and no input stage, only the write port passes
  // through a register stage, so a write lands one cycle later. A read issued
  // while the write waits in the stage takes the staged data, so reads and
  // writes behave exactly as without the stage.
  localparam STAGED_WRITE = WRITE_STAGE != 0 && INPUT_STAGE == 0;

  // READ_STAGE with WRITE_STAGE also registers the read address and row
  // selects in front of the macros and drops the output register, so the
  // caller's read address drives a few flops in place of every macro pin, at
  // the cost of a reader two cycles on seeing the macro's 218 ps
  // clock-to-output and the row multiplexer. Read data still follows rd_en
  // by two cycles, and since the read reaches the array in the same cycle as
  // a write of the cycle before, no bypass is needed. Read data is valid
  // only in the cycle two after rd_en and is zero in every other cycle, in
  // the flop build as behind the macros, so a reader that relies on held
  // data fails in simulation too.
  localparam STAGED_READ = STAGED_WRITE && READ_STAGE != 0;
  localparam WRITE_BYPASS = STAGED_WRITE && READ_STAGE == 0;

  // The stage's address is kept here for the array write and the bypass, and
  // its data where the array writes from, in the flop array's register or
  // the tiled array's copies. A build without the stage reads none of these,
  // and one with the read stage has no bypass.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  staged_valid;
  wire [ADDR_WIDTH-1:0] staged_addr;
  wire [     WIDTH-1:0] staged_data;
  wire                  bypass_hit;
  wire [     WIDTH-1:0] bypass_data;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (STAGED_WRITE) begin : g_staged_write
      reg                  staged_valid_reg;
      reg [ADDR_WIDTH-1:0] staged_addr_reg;

      always @(posedge clk) begin
        staged_valid_reg <= wr_en;
        if (wr_en) begin
          staged_addr_reg <= wr_addr;
        end
      end

      assign staged_valid = staged_valid_reg;
      assign staged_addr  = staged_addr_reg;
    end else begin : g_direct_write
      assign staged_valid = 1'b0;
      assign staged_addr  = {ADDR_WIDTH{1'b0}};
    end

    if (WRITE_BYPASS) begin : g_bypass
      reg             hit_reg;
      reg [WIDTH-1:0] hit_data_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          hit_reg      <= staged_valid && staged_addr == rd_addr;
          hit_data_reg <= staged_data;
        end
      end

      assign bypass_hit  = hit_reg;
      assign bypass_data = hit_data_reg;
    end else begin : g_no_bypass
      assign bypass_hit  = 1'b0;
      assign bypass_data = {WIDTH{1'b0}};
    end
  endgenerate

  generate
    if (USE_MACRO) begin : g_tiled
      // Macro areas in square nanometres from the platform Liberty. The
      // single macro kind with the least total area is used for the whole
      // array, with as many entries packed into each macro word as it needs.
      localparam AREA_32X46 = 82413;
      localparam AREA_64X64 = 229324;
      localparam AREA_128X64 = 275188;

      // An array without a stage keeps one entry a word, since its lane
      // decode would reach the mask pins of every macro from the caller's
      // address in the cycle of the write.
      localparam PACKED = INPUT_STAGE != 0 || WRITE_STAGE != 0;
      localparam LANES_32X46 = PACKED ? word_lanes(DEPTH, WIDTH, 32, 46) : 1;
      localparam LANES_64X64 = PACKED ? word_lanes(DEPTH, WIDTH, 64, 64) : 1;
      localparam LANES_128X64 = PACKED ? word_lanes(DEPTH, WIDTH, 128, 64) : 1;

      localparam COST_32X46 = tile_cost(DEPTH, WIDTH, 32, 46, LANES_32X46, AREA_32X46);
      localparam COST_64X64 = tile_cost(DEPTH, WIDTH, 64, 64, LANES_64X64, AREA_64X64);
      localparam COST_128X64 = tile_cost(DEPTH, WIDTH, 128, 64, LANES_128X64, AREA_128X64);

      localparam TILE_DEPTH =
          (COST_128X64 <= COST_64X64 && COST_128X64 <= COST_32X46) ? 128 :
          (COST_64X64 <= COST_32X46) ? 64 : 32;
      localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
      localparam LANES =
          (TILE_DEPTH == 128) ? LANES_128X64 : (TILE_DEPTH == 64) ? LANES_64X64 : LANES_32X46;
      localparam LANE_BITS = (LANES == 4) ? 2 : (LANES == 2) ? 1 : 0;
      localparam WORD_ADDR_WIDTH = ADDR_WIDTH - LANE_BITS;
      localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
      localparam ROW_WIDTH = LANES * WIDTH;
      localparam ROWS = (DEPTH + TILE_DEPTH * LANES - 1) / (TILE_DEPTH * LANES);
      localparam SLOTS = ROWS * LANES;
      localparam COLUMNS = (ROW_WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam LAST_WIDTH = ROW_WIDTH - (COLUMNS - 1) * TILE_WIDTH;

      // Each copy of the input stage drives the pins of about eight macros.
      localparam COPY_MACROS = 8;
      localparam COPY_ROWS = (COLUMNS >= COPY_MACROS) ? 1 : COPY_MACROS / COLUMNS;
      localparam COPIES = (ROWS + COPY_ROWS - 1) / COPY_ROWS;

      wire    [     WORD_ADDR_WIDTH-1:0] rd_word;
      wire    [     WORD_ADDR_WIDTH-1:0] wr_word;
      wire    [               LANES-1:0] rd_lanes;
      wire    [               LANES-1:0] wr_lanes;
      wire    [     TILE_ADDR_WIDTH-1:0] tile_rd_addr;
      wire    [     TILE_ADDR_WIDTH-1:0] tile_wr_addr;
      wire    [                ROWS-1:0] rd_select;
      wire    [                ROWS-1:0] wr_select;
      wire    [ROWS*TILE_ADDR_WIDTH-1:0] row_rd_addr;
      wire    [ROWS*TILE_ADDR_WIDTH-1:0] row_wr_addr;
      wire    [          ROWS*WIDTH-1:0] row_wr_data;
      wire    [               SLOTS-1:0] row_wr_lanes;
      wire    [                ROWS-1:0] row_rd_select;
      wire    [               LANES-1:0] row_rd_lanes;
      wire    [                ROWS-1:0] row_wr_select;
      wire    [      ROWS*ROW_WIDTH-1:0] row_wr_word;
      wire    [      ROWS*ROW_WIDTH-1:0] row_wr_mask;
      wire    [      ROWS*ROW_WIDTH-1:0] row_rdata;
      wire    [               SLOTS-1:0] slot_rd_select;
      reg     [               SLOTS-1:0] rd_select_reg;
      reg     [               WIDTH-1:0] rd_mux;
      integer                            mux_row;

      // lane decode
      if (LANES == 1) begin : g_whole_words
        assign rd_word  = rd_addr;
        assign wr_word  = wr_addr;
        assign rd_lanes = 1'b1;
        assign wr_lanes = 1'b1;
      end else begin : g_lanes
        wire [LANE_BITS-1:0] rd_lane = rd_addr[LANE_BITS-1:0];
        wire [LANE_BITS-1:0] wr_lane = wr_addr[LANE_BITS-1:0];
        genvar lane;
        assign rd_word = rd_addr[ADDR_WIDTH-1:LANE_BITS];
        assign wr_word = wr_addr[ADDR_WIDTH-1:LANE_BITS];
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          assign rd_lanes[lane] = rd_lane == lane;
          assign wr_lanes[lane] = wr_lane == lane;
        end
      end

      // row decode
      if (ROWS == 1 && WORD_ADDR_WIDTH == TILE_ADDR_WIDTH) begin : g_one_row
        assign tile_rd_addr = rd_word;
        assign tile_wr_addr = wr_word;
        assign rd_select    = rd_en;
        assign wr_select    = wr_en;
      end else if (ROWS == 1) begin : g_one_short_row
        assign tile_rd_addr = {{(TILE_ADDR_WIDTH - WORD_ADDR_WIDTH) {1'b0}}, rd_word};
        assign tile_wr_addr = {{(TILE_ADDR_WIDTH - WORD_ADDR_WIDTH) {1'b0}}, wr_word};
        assign rd_select    = rd_en;
        assign wr_select    = wr_en;
      end else begin : g_rows
        wire [WORD_ADDR_WIDTH-TILE_ADDR_WIDTH-1:0] rd_row =
            rd_word[WORD_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
        wire [WORD_ADDR_WIDTH-TILE_ADDR_WIDTH-1:0] wr_row =
            wr_word[WORD_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
        genvar row;
        assign tile_rd_addr = rd_word[TILE_ADDR_WIDTH-1:0];
        assign tile_wr_addr = wr_word[TILE_ADDR_WIDTH-1:0];
        for (row = 0; row < ROWS; row = row + 1) begin : g_decode
          assign rd_select[row] = rd_en && (rd_row == row);
          assign wr_select[row] = wr_en && (wr_row == row);
        end
      end

      // read lane
      if (LANES > 1 && (INPUT_STAGE != 0 || STAGED_READ)) begin : g_staged_read_lane
        reg [LANES-1:0] stage_rd_lanes_reg;

        always @(posedge clk) begin
          stage_rd_lanes_reg <= rd_lanes;
        end

        assign row_rd_lanes = stage_rd_lanes_reg;
      end else begin : g_direct_read_lane
        assign row_rd_lanes = rd_lanes;
      end

      // input stage
      genvar copy;
      if (INPUT_STAGE != 0) begin : g_input_stage
        reg [ROWS-1:0] stage_rd_select_reg;
        reg [ROWS-1:0] stage_wr_select_reg;

        always @(posedge clk) begin
          stage_rd_select_reg <= rd_select;
          stage_wr_select_reg <= wr_select;
        end

        assign row_rd_select = stage_rd_select_reg;
        assign row_wr_select = stage_wr_select_reg;
        assign staged_data   = {WIDTH{1'b0}};

        // A copy loads only when one of its rows is selected. That keeps the
        // copies distinct, so synthesis does not merge them back into one
        // register with the full fanout.
        for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
          localparam FIRST_ROW = copy * COPY_ROWS;
          localparam COPY_SIZE = (FIRST_ROW + COPY_ROWS > ROWS) ? ROWS - FIRST_ROW : COPY_ROWS;
          reg [TILE_ADDR_WIDTH-1:0] copy_rd_addr_reg;
          reg [TILE_ADDR_WIDTH-1:0] copy_wr_addr_reg;
          reg [          WIDTH-1:0] copy_wr_data_reg;
          genvar copy_row;

          always @(posedge clk) begin
            if (|rd_select[FIRST_ROW+:COPY_SIZE]) begin
              copy_rd_addr_reg <= tile_rd_addr;
            end
            if (|wr_select[FIRST_ROW+:COPY_SIZE]) begin
              copy_wr_addr_reg <= tile_wr_addr;
              copy_wr_data_reg <= wr_data;
            end
          end

          for (
              copy_row = FIRST_ROW; copy_row < FIRST_ROW + COPY_SIZE; copy_row = copy_row + 1
          ) begin : g_copy_row
            assign row_rd_addr[copy_row*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = copy_rd_addr_reg;
            assign row_wr_addr[copy_row*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = copy_wr_addr_reg;
            assign row_wr_data[copy_row*WIDTH+:WIDTH] = copy_wr_data_reg;
          end
        end
      end else if (STAGED_WRITE) begin : g_write_stage
        // The address copies drive about eight macros each, as in the input
        // stage. A data bit reaches one macro a row, so a data copy serves
        // sixteen rows, and the copy of the staged write's rows gives the
        // bypass its data.
        localparam DATA_COPY_ROWS = 16;
        localparam DATA_COPIES = (ROWS + DATA_COPY_ROWS - 1) / DATA_COPY_ROWS;
        reg  [             ROWS-1:0] stage_wr_select_reg;
        wire [DATA_COPIES*WIDTH-1:0] copy_data;

        always @(posedge clk) begin
          stage_wr_select_reg <= wr_select;
        end

        assign row_wr_select = stage_wr_select_reg;

        if (STAGED_READ) begin : g_read_select
          reg [ROWS-1:0] stage_rd_select_reg;

          always @(posedge clk) begin
            stage_rd_select_reg <= rd_select;
          end

          assign row_rd_select = stage_rd_select_reg;
        end else begin : g_direct_select
          assign row_rd_select = rd_select;
        end

        for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
          localparam FIRST_ROW = copy * COPY_ROWS;
          localparam COPY_SIZE = (FIRST_ROW + COPY_ROWS > ROWS) ? ROWS - FIRST_ROW : COPY_ROWS;
          reg  [TILE_ADDR_WIDTH-1:0] copy_wr_addr_reg;
          wire [TILE_ADDR_WIDTH-1:0] copy_rd_addr;
          genvar copy_row;

          always @(posedge clk) begin
            if (|wr_select[FIRST_ROW+:COPY_SIZE]) begin
              copy_wr_addr_reg <= tile_wr_addr;
            end
          end

          // read address copy
          if (STAGED_READ) begin : g_read_copy
            reg [TILE_ADDR_WIDTH-1:0] copy_rd_addr_reg;

            always @(posedge clk) begin
              if (|rd_select[FIRST_ROW+:COPY_SIZE]) begin
                copy_rd_addr_reg <= tile_rd_addr;
              end
            end

            assign copy_rd_addr = copy_rd_addr_reg;
          end else begin : g_direct_read
            assign copy_rd_addr = tile_rd_addr;
          end

          for (
              copy_row = FIRST_ROW; copy_row < FIRST_ROW + COPY_SIZE; copy_row = copy_row + 1
          ) begin : g_copy_row
            assign row_rd_addr[copy_row*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = copy_rd_addr;
            assign row_wr_addr[copy_row*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = copy_wr_addr_reg;
          end
        end

        for (copy = 0; copy < DATA_COPIES; copy = copy + 1) begin : g_data_copy
          localparam FIRST_ROW = copy * DATA_COPY_ROWS;
          localparam COPY_SIZE =
              (FIRST_ROW + DATA_COPY_ROWS > ROWS) ? ROWS - FIRST_ROW : DATA_COPY_ROWS;
          reg [WIDTH-1:0] copy_wr_data_reg;
          genvar copy_row;

          always @(posedge clk) begin
            if (|wr_select[FIRST_ROW+:COPY_SIZE]) begin
              copy_wr_data_reg <= wr_data;
            end
          end

          assign copy_data[copy*WIDTH+:WIDTH] = copy_wr_data_reg;
          for (
              copy_row = FIRST_ROW; copy_row < FIRST_ROW + COPY_SIZE; copy_row = copy_row + 1
          ) begin : g_copy_row
            assign row_wr_data[copy_row*WIDTH+:WIDTH] = copy_wr_data_reg;
          end
        end

        if (DATA_COPIES == 1) begin : g_one_data_copy
          assign staged_data = copy_data;
        end else begin : g_data_copies
          localparam GROUP_LSB = LANE_BITS + TILE_ADDR_WIDTH + $clog2(DATA_COPY_ROWS);
          wire [ADDR_WIDTH-GROUP_LSB-1:0] staged_group = staged_addr[ADDR_WIDTH-1:GROUP_LSB];
          assign staged_data = copy_data[staged_group*WIDTH+:WIDTH];
        end
      end else begin : g_direct
        assign row_rd_select = rd_select;
        assign row_wr_select = wr_select;
        assign staged_data   = {WIDTH{1'b0}};
        for (copy = 0; copy < ROWS; copy = copy + 1) begin : g_direct_row
          assign row_rd_addr[copy*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = tile_rd_addr;
          assign row_wr_addr[copy*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = tile_wr_addr;
          assign row_wr_data[copy*WIDTH+:WIDTH] = wr_data;
        end
      end

      // Each row keeps its own copy of a staged write's lane, since a lane
      // bit drives the mask pins of a whole entry in every macro it reaches.
      if (LANES == 1) begin : g_one_write_lane
        assign row_wr_lanes = {ROWS{wr_lanes}};
      end else begin : g_write_lanes
        genvar lane_row;
        for (lane_row = 0; lane_row < ROWS; lane_row = lane_row + 1) begin : g_lane_row
          reg [LANES-1:0] row_wr_lanes_reg;

          always @(posedge clk) begin
            if (wr_select[lane_row]) begin
              row_wr_lanes_reg <= wr_lanes;
            end
          end

          assign row_wr_lanes[lane_row*LANES+:LANES] = row_wr_lanes_reg;
        end
      end

      // A write puts its entry in every lane of the word and masks all but
      // its own lane, so the lanes share the data nets and only the mask
      // depends on the low address bits.
      genvar slot;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        localparam SLOT_ROW = slot / LANES;
        assign row_wr_word[slot*WIDTH+:WIDTH] = row_wr_data[SLOT_ROW*WIDTH+:WIDTH];
        assign row_wr_mask[slot*WIDTH+:WIDTH] = {WIDTH{row_wr_lanes[slot]}};
        assign slot_rd_select[slot] = row_rd_select[SLOT_ROW] && row_rd_lanes[slot%LANES];
      end

      // tile array
      genvar tile_row;
      genvar tile_column;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_column = 0; tile_column < COLUMNS; tile_column = tile_column + 1) begin : g_column
          localparam USED_WIDTH = (tile_column == COLUMNS - 1) ? LAST_WIDTH : TILE_WIDTH;
          localparam BASE = tile_row * ROW_WIDTH + tile_column * TILE_WIDTH;
          lcc_ram_tile #(
              .TILE_DEPTH(TILE_DEPTH),
              .TILE_WIDTH(TILE_WIDTH),
              .USED_WIDTH(USED_WIDTH)
          ) u_tile (
              .clk    (clk),
              .rd_en  (row_rd_select[tile_row]),
              .rd_addr(row_rd_addr[tile_row*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH]),
              .rd_data(row_rdata[BASE+:USED_WIDTH]),
              .wr_en  (row_wr_select[tile_row]),
              .wr_addr(row_wr_addr[tile_row*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH]),
              .wr_data(row_wr_word[BASE+:USED_WIDTH]),
              .wr_mask(row_wr_mask[BASE+:USED_WIDTH])
          );
        end
      end

      // The lane of a packed read is folded into the row multiplexer's
      // one-hot select, which is registered with the lane, so the lane adds
      // no gate level of its own after the macros.
      always @* begin
        rd_mux = {WIDTH{1'b0}};
        for (mux_row = 0; mux_row < SLOTS; mux_row = mux_row + 1) begin
          rd_mux = rd_mux | (row_rdata[mux_row*WIDTH+:WIDTH] & {WIDTH{rd_select_reg[mux_row]}});
        end
      end

      always @(posedge clk) begin
        rd_select_reg <= slot_rd_select;
      end

      if (STAGED_READ) begin : g_mux_out
        assign rd_data = rd_mux;
      end else begin : g_registered_out
        reg [WIDTH-1:0] rd_data_reg;

        always @(posedge clk) begin
          if (|rd_select_reg) begin
            rd_data_reg <= bypass_hit ? bypass_data : rd_mux;
          end
        end

        assign rd_data = rd_data_reg;
      end
    end else begin : g_flops
      reg  [     WIDTH-1:0] entry_reg      [0:DEPTH-1];
      reg  [     WIDTH-1:0] read_stage_reg;
      wire                  array_rd_en;
      wire [ADDR_WIDTH-1:0] array_rd_addr;
      wire                  array_wr_en;
      wire [ADDR_WIDTH-1:0] array_wr_addr;
      wire [     WIDTH-1:0] array_wr_data;

      // input stage
      if (INPUT_STAGE != 0) begin : g_input_stage
        reg                  stage_rd_en_reg;
        reg [ADDR_WIDTH-1:0] stage_rd_addr_reg;
        reg                  stage_wr_en_reg;
        reg [ADDR_WIDTH-1:0] stage_wr_addr_reg;
        reg [     WIDTH-1:0] stage_wr_data_reg;

        always @(posedge clk) begin
          stage_rd_en_reg   <= rd_en;
          stage_rd_addr_reg <= rd_addr;
          stage_wr_en_reg   <= wr_en;
          stage_wr_addr_reg <= wr_addr;
          stage_wr_data_reg <= wr_data;
        end

        assign array_rd_en   = stage_rd_en_reg;
        assign array_rd_addr = stage_rd_addr_reg;
        assign array_wr_en   = stage_wr_en_reg;
        assign array_wr_addr = stage_wr_addr_reg;
        assign array_wr_data = stage_wr_data_reg;
        assign staged_data   = {WIDTH{1'b0}};
      end else if (STAGED_WRITE) begin : g_write_stage
        reg [WIDTH-1:0] stage_wr_data_reg;

        always @(posedge clk) begin
          if (wr_en) begin
            stage_wr_data_reg <= wr_data;
          end
        end

        if (STAGED_READ) begin : g_read_stage
          reg                  stage_rd_en_reg;
          reg [ADDR_WIDTH-1:0] stage_rd_addr_reg;

          always @(posedge clk) begin
            stage_rd_en_reg <= rd_en;
            if (rd_en) begin
              stage_rd_addr_reg <= rd_addr;
            end
          end

          assign array_rd_en   = stage_rd_en_reg;
          assign array_rd_addr = stage_rd_addr_reg;
        end else begin : g_direct_read
          assign array_rd_en   = rd_en;
          assign array_rd_addr = rd_addr;
        end

        assign array_wr_en   = staged_valid;
        assign array_wr_addr = staged_addr;
        assign array_wr_data = stage_wr_data_reg;
        assign staged_data   = stage_wr_data_reg;
      end else begin : g_direct
        assign array_rd_en   = rd_en;
        assign array_rd_addr = rd_addr;
        assign array_wr_en   = wr_en;
        assign array_wr_addr = wr_addr;
        assign array_wr_data = wr_data;
        assign staged_data   = {WIDTH{1'b0}};
      end

      always @(posedge clk) begin
        if (array_wr_en) begin
          entry_reg[array_wr_addr] <= array_wr_data;
        end
        if (array_rd_en) begin
          read_stage_reg <= entry_reg[array_rd_addr];
        end
      end

      // The read stage's copy of the array is the flop build's stand-in for
      // the macros, so its read result goes out unregistered as theirs does.
      if (STAGED_READ) begin : g_array_out
        reg read_valid_reg;

        always @(posedge clk) begin
          read_valid_reg <= array_rd_en;
        end

        assign rd_data = read_valid_reg ? read_stage_reg : {WIDTH{1'b0}};
      end else begin : g_registered_out
        reg             read_stage_valid_reg;
        reg [WIDTH-1:0] rd_data_reg;

        always @(posedge clk) begin
          read_stage_valid_reg <= array_rd_en;
          if (read_stage_valid_reg) begin
            rd_data_reg <= bypass_hit ? bypass_data : read_stage_reg;
          end
        end

        assign rd_data = rd_data_reg;
      end
    end
  endgenerate

endmodule
