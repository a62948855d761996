module lcc_ram_1r1w #(
    parameter DEPTH       = 128,
    parameter WIDTH       = 64,
    parameter INPUT_STAGE = 0,
    parameter WRITE_STAGE = 0,
    parameter READ_STAGE  = 0,
    parameter WIDE_LANES  = 0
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

  // The read stage works only behind the write stage of a wrapper without
  // the input stage, so any other combination is refused rather than built
  // without it.
  generate
    if (READ_STAGE != 0 && (WRITE_STAGE == 0 || INPUT_STAGE != 0)) begin : g_read_stage_refused
      $error("lcc_ram_1r1w: READ_STAGE needs WRITE_STAGE and no INPUT_STAGE");
    end
  endgenerate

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

  // With WIDE_LANES set, a row of macros holds any power of two of entries
  // side by side, an entry may cross from one macro column into the next,
  // and the lane count of fewest macros is taken, the smaller one on a tie.
  // The array then comes to its bits over the macro size, rounded up to
  // whole rows and columns.
  function integer wide_lanes;
    input integer depth;
    input integer width;
    input integer tile_depth;
    input integer tile_width;
    integer lanes;
    integer best_lanes;
    integer best_cost;
    integer cost;
    begin
      best_lanes = 1;
      best_cost  = tile_cost(depth, width, tile_depth, tile_width, 1, 1);
      for (lanes = 2; lanes <= 128 && 2 * lanes <= depth; lanes = lanes * 2) begin
        cost = tile_cost(depth, width, tile_depth, tile_width, lanes, 1);
        if (cost < best_cost) begin
          best_cost  = cost;
          best_lanes = lanes;
        end
      end
      wide_lanes = best_lanes;
    end
  endfunction

  // whether the bits of a lane reach into a chunk of macro columns
  function integer lane_in_chunk;
    input integer lane;
    input integer width;
    input integer chunk;
    input integer chunk_width;
    begin
      lane_in_chunk = (lane * width < (chunk + 1) * chunk_width &&
                       (lane + 1) * width > chunk * chunk_width) ? 1 : 0;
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

  // The write stage's valid and address serve the flop array's write and the
  // bypass, which read these registers by name. The tiled array writes from
  // copies of its own, so a tiled build without the bypass has none. A read of the entry whose write waits in the stage takes that
  // write's data, which the bypass keeps in a register of its own, so that
  // no build has to offer its staged data to the bypass. Builds without the
  // stage or with the read stage have no bypass, and their output register
  // takes the array's data alone.
  generate
    if (STAGED_WRITE && (WRITE_BYPASS || !USE_MACRO)) begin : g_staged_write
      reg                  staged_valid_reg;
      reg [ADDR_WIDTH-1:0] staged_addr_reg;

      always @(posedge clk) begin
        staged_valid_reg <= wr_en;
        if (wr_en) begin
          staged_addr_reg <= wr_addr;
        end
      end
    end

    if (WRITE_BYPASS) begin : g_bypass
      reg [WIDTH-1:0] staged_data_reg;
      reg             hit_reg;
      reg [WIDTH-1:0] hit_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          staged_data_reg <= wr_data;
        end
        if (rd_en) begin
          hit_reg      <= g_staged_write.staged_valid_reg && g_staged_write.staged_addr_reg == rd_addr;
          hit_data_reg <= staged_data_reg;
        end
      end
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
      localparam LANES_32X46 = !PACKED ? 1 : (WIDE_LANES != 0) ? wide_lanes(DEPTH, WIDTH, 32, 46) :
          word_lanes(DEPTH, WIDTH, 32, 46);
      localparam LANES_64X64 = !PACKED ? 1 : (WIDE_LANES != 0) ? wide_lanes(DEPTH, WIDTH, 64, 64) :
          word_lanes(DEPTH, WIDTH, 64, 64);
      localparam LANES_128X64 = !PACKED ? 1 : (WIDE_LANES != 0) ?
          wide_lanes(DEPTH, WIDTH, 128, 64) : word_lanes(DEPTH, WIDTH, 128, 64);

      localparam COST_32X46 = tile_cost(DEPTH, WIDTH, 32, 46, LANES_32X46, AREA_32X46);
      localparam COST_64X64 = tile_cost(DEPTH, WIDTH, 64, 64, LANES_64X64, AREA_64X64);
      localparam COST_128X64 = tile_cost(DEPTH, WIDTH, 128, 64, LANES_128X64, AREA_128X64);

      localparam TILE_DEPTH =
          (COST_128X64 <= COST_64X64 && COST_128X64 <= COST_32X46) ? 128 :
          (COST_64X64 <= COST_32X46) ? 64 : 32;
      localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
      localparam LANES =
          (TILE_DEPTH == 128) ? LANES_128X64 : (TILE_DEPTH == 64) ? LANES_64X64 : LANES_32X46;
      localparam LANE_BITS = $clog2(LANES);
      localparam WORD_ADDR_WIDTH = ADDR_WIDTH - LANE_BITS;
      localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
      localparam ROW_WIDTH = LANES * WIDTH;
      localparam ROWS = (DEPTH + TILE_DEPTH * LANES - 1) / (TILE_DEPTH * LANES);
      localparam SLOTS = ROWS * LANES;
      localparam COLUMNS = (ROW_WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam LAST_WIDTH = ROW_WIDTH - (COLUMNS - 1) * TILE_WIDTH;

      // Each copy of a stage's address, data and lane registers drives the
      // pins of about eight macros: whole rows where a row has at most eight
      // columns, and otherwise a chunk of the columns of one row. A packed
      // row of more than eight columns is cut into chunks, each of which only
      // takes the reads and writes of the lanes whose bits it holds, and a
      // macro of a chunk that the lane misses sees neither its read nor its
      // write. Those enables keep the copies of one row distinct, so that
      // synthesis does not merge them back into one register.
      localparam COPY_MACROS = 8;
      localparam CHUNKS = (LANES > 1) ? (COLUMNS + COPY_MACROS - 1) / COPY_MACROS : 1;
      localparam CHUNK_COLUMNS = (COLUMNS + CHUNKS - 1) / CHUNKS;
      localparam COPY_ROWS = (CHUNKS > 1 || COLUMNS >= COPY_MACROS) ? 1 : COPY_MACROS / COLUMNS;
      localparam COPIES = (ROWS + COPY_ROWS - 1) / COPY_ROWS;
      // A data bit of the write stage reaches one macro a row, or one a lane,
      // so a data copy serves sixteen rows. The input stage keeps a data copy
      // beside each address copy.
      localparam DATA_COPY_ROWS = (INPUT_STAGE != 0) ? COPY_ROWS : (CHUNKS > 1) ? 1 : 16;
      localparam DATA_COPIES = (ROWS + DATA_COPY_ROWS - 1) / DATA_COPY_ROWS;

      wire    [        WORD_ADDR_WIDTH-1:0] rd_word;
      wire    [        WORD_ADDR_WIDTH-1:0] wr_word;
      wire    [                  LANES-1:0] rd_lanes;
      wire    [                  LANES-1:0] wr_lanes;
      wire    [        TILE_ADDR_WIDTH-1:0] tile_rd_addr;
      wire    [        TILE_ADDR_WIDTH-1:0] tile_wr_addr;
      wire    [                   ROWS-1:0] rd_select;
      wire    [                   ROWS-1:0] wr_select;
      // per row and chunk
      wire    [        ROWS*CHUNKS-1:0] chunk_rd_hit;
      wire    [        ROWS*CHUNKS-1:0] chunk_wr_hit;
      wire    [        ROWS*CHUNKS-1:0] chunk_rd_en;
      wire    [        ROWS*CHUNKS-1:0] chunk_wr_en;
      wire    [ROWS*CHUNKS*TILE_ADDR_WIDTH-1:0] chunk_rd_addr;
      wire    [ROWS*CHUNKS*TILE_ADDR_WIDTH-1:0] chunk_wr_addr;
      wire    [      ROWS*CHUNKS*WIDTH-1:0] chunk_wr_data;
      wire    [      ROWS*CHUNKS*LANES-1:0] chunk_wr_lanes;
      // per row
      wire    [                   ROWS-1:0] row_rd_select;
      wire    [                  LANES-1:0] row_rd_lanes;
      // A chunk's word and mask span the whole row, and its macros take only
      // their own columns.
      /* verilator lint_off UNUSEDSIGNAL */
      wire    [     ROWS*CHUNKS*ROW_WIDTH-1:0] chunk_wr_word;
      wire    [     ROWS*CHUNKS*ROW_WIDTH-1:0] chunk_wr_mask;
      /* verilator lint_on UNUSEDSIGNAL */
      wire    [         ROWS*ROW_WIDTH-1:0] row_rdata;
      wire    [                  SLOTS-1:0] slot_rd_select;
      reg     [                  SLOTS-1:0] rd_select_reg;
      reg     [                  WIDTH-1:0] rd_mux;
      integer                               mux_row;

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

      // A chunk takes a read or write of its row only where the lane has
      // bits in it. With one chunk to a row, that is every read and write of
      // the row.
      genvar hit_row;
      genvar hit_chunk;
      for (hit_row = 0; hit_row < ROWS; hit_row = hit_row + 1) begin : g_hit_row
        for (hit_chunk = 0; hit_chunk < CHUNKS; hit_chunk = hit_chunk + 1) begin : g_hit_chunk
          if (CHUNKS == 1) begin : g_whole_row
            assign chunk_rd_hit[hit_row*CHUNKS+hit_chunk] = rd_select[hit_row];
            assign chunk_wr_hit[hit_row*CHUNKS+hit_chunk] = wr_select[hit_row];
          end else begin : g_part_row
            wire [LANES-1:0] in_chunk;
            genvar chunk_lane;
            for (chunk_lane = 0; chunk_lane < LANES; chunk_lane = chunk_lane + 1) begin : g_lane
              localparam IN_CHUNK =
                  lane_in_chunk(chunk_lane, WIDTH, hit_chunk, CHUNK_COLUMNS * TILE_WIDTH);
              assign in_chunk[chunk_lane] = IN_CHUNK != 0;
            end
            assign chunk_rd_hit[hit_row*CHUNKS+hit_chunk] =
                rd_select[hit_row] && |(rd_lanes & in_chunk);
            assign chunk_wr_hit[hit_row*CHUNKS+hit_chunk] =
                wr_select[hit_row] && |(wr_lanes & in_chunk);
          end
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

      // input and write stages
      // The input stage registers both ports ahead of the macros, the write
      // stage the write port and, with the read stage, the read address and
      // selects. A copy loads only when one of its rows is selected. That
      // keeps the copies distinct, so synthesis does not merge them back into
      // one register with the full fanout.
      genvar copy;
      genvar copy_chunk;
      if (INPUT_STAGE != 0 || STAGED_WRITE) begin : g_stage
        localparam READ_COPIES = INPUT_STAGE != 0 || STAGED_READ;
        reg [ROWS*CHUNKS-1:0] stage_wr_en_reg;

        always @(posedge clk) begin
          stage_wr_en_reg <= chunk_wr_hit;
        end

        assign chunk_wr_en = stage_wr_en_reg;

        if (READ_COPIES) begin : g_read_select
          reg [ROWS-1:0] stage_rd_select_reg;
          reg [ROWS*CHUNKS-1:0] stage_rd_en_reg;

          always @(posedge clk) begin
            stage_rd_select_reg <= rd_select;
            stage_rd_en_reg     <= chunk_rd_hit;
          end

          assign row_rd_select = stage_rd_select_reg;
          assign chunk_rd_en   = stage_rd_en_reg;
        end else begin : g_direct_select
          assign row_rd_select = rd_select;
          assign chunk_rd_en   = chunk_rd_hit;
        end

        for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
          for (copy_chunk = 0; copy_chunk < CHUNKS; copy_chunk = copy_chunk + 1) begin : g_chunk
            localparam FIRST_ROW = copy * COPY_ROWS;
            localparam COPY_SIZE = (FIRST_ROW + COPY_ROWS > ROWS) ? ROWS - FIRST_ROW : COPY_ROWS;
            reg  [TILE_ADDR_WIDTH-1:0] copy_wr_addr_reg;
            wire [TILE_ADDR_WIDTH-1:0] copy_rd_addr;
            wire [ROWS*CHUNKS-1:0] copy_rd_hits = chunk_rd_hit >> (FIRST_ROW * CHUNKS);
            wire [ROWS*CHUNKS-1:0] copy_wr_hits = chunk_wr_hit >> (FIRST_ROW * CHUNKS);
            reg copy_rd_load;
            reg copy_wr_load;
            integer hit_index;
            genvar copy_row;

            always @* begin
              copy_rd_load = 1'b0;
              copy_wr_load = 1'b0;
              for (hit_index = 0; hit_index < COPY_SIZE; hit_index = hit_index + 1) begin
                copy_rd_load = copy_rd_load || copy_rd_hits[hit_index*CHUNKS+copy_chunk];
                copy_wr_load = copy_wr_load || copy_wr_hits[hit_index*CHUNKS+copy_chunk];
              end
            end

            always @(posedge clk) begin
              if (copy_wr_load) begin
                copy_wr_addr_reg <= tile_wr_addr;
              end
            end

            // read address copy
            if (READ_COPIES) begin : g_read_copy
              reg [TILE_ADDR_WIDTH-1:0] copy_rd_addr_reg;

              always @(posedge clk) begin
                if (copy_rd_load) begin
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
              localparam CHUNK_INDEX = copy_row * CHUNKS + copy_chunk;
              assign chunk_rd_addr[CHUNK_INDEX*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = copy_rd_addr;
              assign chunk_wr_addr[CHUNK_INDEX*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = copy_wr_addr_reg;
            end
          end
        end

        for (copy = 0; copy < DATA_COPIES; copy = copy + 1) begin : g_data_copy
          for (copy_chunk = 0; copy_chunk < CHUNKS; copy_chunk = copy_chunk + 1) begin : g_chunk
            localparam FIRST_ROW = copy * DATA_COPY_ROWS;
            localparam COPY_SIZE =
                (FIRST_ROW + DATA_COPY_ROWS > ROWS) ? ROWS - FIRST_ROW : DATA_COPY_ROWS;
            reg [WIDTH-1:0] copy_wr_data_reg;
            wire [ROWS*CHUNKS-1:0] copy_wr_hits = chunk_wr_hit >> (FIRST_ROW * CHUNKS);
            reg copy_wr_load;
            integer hit_index;
            genvar copy_row;

            always @* begin
              copy_wr_load = 1'b0;
              for (hit_index = 0; hit_index < COPY_SIZE; hit_index = hit_index + 1) begin
                copy_wr_load = copy_wr_load || copy_wr_hits[hit_index*CHUNKS+copy_chunk];
              end
            end

            always @(posedge clk) begin
              if (copy_wr_load) begin
                copy_wr_data_reg <= wr_data;
              end
            end

            for (
                copy_row = FIRST_ROW; copy_row < FIRST_ROW + COPY_SIZE; copy_row = copy_row + 1
            ) begin : g_copy_row
              assign chunk_wr_data[(copy_row*CHUNKS+copy_chunk)*WIDTH+:WIDTH] = copy_wr_data_reg;
            end
          end
        end
      end else begin : g_direct
        genvar direct_index;
        assign row_rd_select = rd_select;
        assign chunk_rd_en   = chunk_rd_hit;
        assign chunk_wr_en   = chunk_wr_hit;
        for (direct_index = 0; direct_index < ROWS * CHUNKS; direct_index = direct_index + 1)
        begin : g_direct_chunk
          assign chunk_rd_addr[direct_index*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = tile_rd_addr;
          assign chunk_wr_addr[direct_index*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH] = tile_wr_addr;
          assign chunk_wr_data[direct_index*WIDTH+:WIDTH] = wr_data;
        end
      end

      // Each row, and each chunk of a row, keeps its own copy of a staged
      // write's lane, since a lane bit drives the mask pins of a whole entry
      // in every macro it reaches.
      genvar lane_index;
      if (LANES == 1) begin : g_one_write_lane
        assign chunk_wr_lanes = {(ROWS * CHUNKS) {wr_lanes}};
      end else begin : g_write_lanes
        for (
            lane_index = 0; lane_index < ROWS * CHUNKS; lane_index = lane_index + 1
        ) begin : g_lane_chunk
          reg [LANES-1:0] chunk_wr_lanes_reg;

          always @(posedge clk) begin
            if (chunk_wr_hit[lane_index]) begin
              chunk_wr_lanes_reg <= wr_lanes;
            end
          end

          assign chunk_wr_lanes[lane_index*LANES+:LANES] = chunk_wr_lanes_reg;
        end
      end

      // A write puts its entry in every lane of the word and masks all but
      // its own lane, so the lanes share the data nets and only the mask
      // depends on the low address bits.
      genvar word_chunk;
      genvar slot;
      for (word_chunk = 0; word_chunk < ROWS * CHUNKS; word_chunk = word_chunk + 1) begin : g_word
        for (slot = 0; slot < LANES; slot = slot + 1) begin : g_slot
          assign chunk_wr_word[word_chunk*ROW_WIDTH+slot*WIDTH+:WIDTH] =
              chunk_wr_data[word_chunk*WIDTH+:WIDTH];
          assign chunk_wr_mask[word_chunk*ROW_WIDTH+slot*WIDTH+:WIDTH] =
              {WIDTH{chunk_wr_lanes[word_chunk*LANES+slot]}};
        end
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_select
        assign slot_rd_select[slot] = row_rd_select[slot/LANES] && row_rd_lanes[slot%LANES];
      end

      // tile array
      genvar tile_row;
      genvar tile_column;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        for (tile_column = 0; tile_column < COLUMNS; tile_column = tile_column + 1) begin : g_column
          localparam USED_WIDTH = (tile_column == COLUMNS - 1) ? LAST_WIDTH : TILE_WIDTH;
          localparam BASE = tile_row * ROW_WIDTH + tile_column * TILE_WIDTH;
          localparam CHUNK_INDEX = tile_row * CHUNKS + tile_column / CHUNK_COLUMNS;
          localparam CHUNK_BASE = CHUNK_INDEX * ROW_WIDTH + tile_column * TILE_WIDTH;
          lcc_ram_tile #(
              .TILE_DEPTH(TILE_DEPTH),
              .TILE_WIDTH(TILE_WIDTH),
              .USED_WIDTH(USED_WIDTH)
          ) u_tile (
              .clk    (clk),
              .rd_en  (chunk_rd_en[CHUNK_INDEX]),
              .rd_addr(chunk_rd_addr[CHUNK_INDEX*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH]),
              .rd_data(row_rdata[BASE+:USED_WIDTH]),
              .wr_en  (chunk_wr_en[CHUNK_INDEX]),
              .wr_addr(chunk_wr_addr[CHUNK_INDEX*TILE_ADDR_WIDTH+:TILE_ADDR_WIDTH]),
              .wr_data(chunk_wr_word[CHUNK_BASE+:USED_WIDTH]),
              .wr_mask(chunk_wr_mask[CHUNK_BASE+:USED_WIDTH])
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
      end else if (WRITE_BYPASS) begin : g_bypassed_out
        reg [WIDTH-1:0] rd_data_reg;

        always @(posedge clk) begin
          if (|rd_select_reg) begin
            rd_data_reg <= g_bypass.hit_reg ? g_bypass.hit_data_reg : rd_mux;
          end
        end

        assign rd_data = rd_data_reg;
      end else begin : g_registered_out
        reg [WIDTH-1:0] rd_data_reg;

        always @(posedge clk) begin
          if (|rd_select_reg) begin
            rd_data_reg <= rd_mux;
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

        assign array_wr_en   = g_staged_write.staged_valid_reg;
        assign array_wr_addr = g_staged_write.staged_addr_reg;
        assign array_wr_data = stage_wr_data_reg;
      end else begin : g_direct
        assign array_rd_en   = rd_en;
        assign array_rd_addr = rd_addr;
        assign array_wr_en   = wr_en;
        assign array_wr_addr = wr_addr;
        assign array_wr_data = wr_data;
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
        wire [WIDTH-1:0] read_data;

        if (WRITE_BYPASS) begin : g_bypassed
          assign read_data = g_bypass.hit_reg ? g_bypass.hit_data_reg : read_stage_reg;
        end else begin : g_array_data
          assign read_data = read_stage_reg;
        end

        always @(posedge clk) begin
          read_stage_valid_reg <= array_rd_en;
          if (read_stage_valid_reg) begin
            rd_data_reg <= read_data;
          end
        end

        assign rd_data = rd_data_reg;
      end
    end
  endgenerate

endmodule
