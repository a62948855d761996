module lcc_cal_ready_planted_proof (
    input wire       clk,
    input wire       rst,
    input wire       append_valid,
    input wire [2:0] append_node,
    input wire [2:0] append_class,
    input wire       pop_valid,
    input wire [2:0] pop_class
);

  localparam NODE_WIDTH = 3;
  localparam NUM_NODES = 1 << NODE_WIDTH;
  localparam NUM_LISTS = 32;
  localparam NUM_CLASSES = 8;

  wire [           7:0] original_nonempty;
  wire [           7:0] planted_nonempty;
  wire [NODE_WIDTH-1:0] original_node;
  wire [NODE_WIDTH-1:0] planted_node;

  lcc_cal_ready #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_original (
      .clk           (clk),
      .rst           (rst),
      .append_valid  (append_valid),
      .append_node   (append_node),
      .append_class  (append_class),
      .ready_nonempty(original_nonempty),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .pop_node      (original_node)
  );

  lcc_cal_ready_planted #(
      .NODE_WIDTH(NODE_WIDTH)
  ) u_planted (
      .clk           (clk),
      .rst           (rst),
      .append_valid  (append_valid),
      .append_node   (append_node),
      .append_class  (append_class),
      .ready_nonempty(planted_nonempty),
      .pop_valid     (pop_valid),
      .pop_class     (pop_class),
      .pop_node      (planted_node)
  );

  // cycles since the last reset, saturating
  reg [1:0] after_reset_reg = 2'd3;
  reg       first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (rst) begin
      after_reset_reg <= 2'd0;
    end else if (after_reset_reg != 2'd3) begin
      after_reset_reg <= after_reset_reg + 2'd1;
    end
  end

  // Both users pop only a class that is not empty. The drain's release,
  // which appends, stays low for the first cycles after a reset
  // (lcc_cal_drain_quiet_proof).
  always @* begin
    assume (!pop_valid || original_nonempty[pop_class]);
    if (after_reset_reg <= 2'd1) assume (!append_valid);
  end

  // both copies start in one arbitrary state, in reset
  integer index;
  always @* begin
    if (first_reg) begin
      assume (rst);
      assume (u_planted.has_reg == u_original.has_reg);
      assume (u_planted.fetch_reg == u_original.fetch_reg);
      assume (u_planted.fetch1_valid_reg == u_original.fetch1_valid_reg);
      assume (u_planted.fetch2_valid_reg == u_original.fetch2_valid_reg);
      assume (u_planted.fetch3_valid_reg == u_original.fetch3_valid_reg);
      assume (u_planted.fetch1_list_reg == u_original.fetch1_list_reg);
      assume (u_planted.fetch2_list_reg == u_original.fetch2_list_reg);
      assume (u_planted.fetch3_list_reg == u_original.fetch3_list_reg);
      for (index = 0; index < NUM_LISTS; index = index + 1) begin
        assume (u_planted.head_reg[index] == u_original.head_reg[index]);
        assume (u_planted.tail_reg[index] == u_original.tail_reg[index]);
      end
      for (index = 0; index < NUM_CLASSES; index = index + 1) begin
        assume (u_planted.append_turn_reg[index] == u_original.append_turn_reg[index]);
        assume (u_planted.pop_turn_reg[index] == u_original.pop_turn_reg[index]);
      end
      for (index = 0; index < NUM_NODES; index = index + 1) begin
        assume (u_planted.u_links.g_flops.entry_reg[index] ==
                u_original.u_links.g_flops.entry_reg[index]);
      end
      assume (u_planted.u_links.g_flops.g_input_stage.stage_rd_en_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_rd_en_reg);
      assume (u_planted.u_links.g_flops.g_input_stage.stage_rd_addr_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_rd_addr_reg);
      assume (u_planted.u_links.g_flops.g_input_stage.stage_wr_en_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_wr_en_reg);
      assume (u_planted.u_links.g_flops.g_input_stage.stage_wr_addr_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_wr_addr_reg);
      assume (u_planted.u_links.g_flops.g_input_stage.stage_wr_data_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_wr_data_reg);
      assume (u_planted.u_links.g_flops.read_stage_reg ==
              u_original.u_links.g_flops.read_stage_reg);
      assume (u_planted.u_links.g_flops.g_registered_out.read_stage_valid_reg ==
              u_original.u_links.g_flops.g_registered_out.read_stage_valid_reg);
      assume (u_planted.u_links.g_flops.g_registered_out.rd_data_reg ==
              u_original.u_links.g_flops.g_registered_out.rd_data_reg);
    end
  end

  // the outputs that a user may read
  always @* begin
    if (!first_reg) assert (planted_nonempty == original_nonempty);
    if (!first_reg && original_nonempty[pop_class]) assert (planted_node == original_node);
  end

  // The states agree but for the fetch flags in the first cycles after a
  // reset and the heads of empty lists.
  always @* begin
    if (!first_reg) begin
    assert (u_planted.has_reg == u_original.has_reg);
    assert (u_planted.fetch_reg == u_original.fetch_reg);
    if (after_reset_reg <= 2'd2) begin
      assert (u_original.has_reg == {NUM_LISTS{1'b0}});
      assert (u_original.fetch_reg == {NUM_LISTS{1'b0}});
      assert (!u_original.fetch1_valid_reg);
      assert (!u_original.fetch2_valid_reg);
      assert (!u_original.fetch3_valid_reg);
    end else begin
      assert (u_planted.fetch1_valid_reg == u_original.fetch1_valid_reg);
      assert (u_planted.fetch2_valid_reg == u_original.fetch2_valid_reg);
      assert (u_planted.fetch3_valid_reg == u_original.fetch3_valid_reg);
    end
    assert (u_planted.fetch1_list_reg == u_original.fetch1_list_reg);
    assert (u_planted.fetch2_list_reg == u_original.fetch2_list_reg);
    assert (u_planted.fetch3_list_reg == u_original.fetch3_list_reg);
    for (index = 0; index < NUM_LISTS; index = index + 1) begin
      if (u_original.has_reg[index])
        assert (u_planted.head_reg[index] == u_original.head_reg[index]);
      assert (u_planted.tail_reg[index] == u_original.tail_reg[index]);
    end
    for (index = 0; index < NUM_CLASSES; index = index + 1) begin
      assert (u_planted.append_turn_reg[index] == u_original.append_turn_reg[index]);
      assert (u_planted.pop_turn_reg[index] == u_original.pop_turn_reg[index]);
    end
    for (index = 0; index < NUM_NODES; index = index + 1) begin
      assert (u_planted.u_links.g_flops.entry_reg[index] ==
              u_original.u_links.g_flops.entry_reg[index]);
    end
    assert (u_planted.u_links.g_flops.g_input_stage.stage_rd_en_reg ==
            u_original.u_links.g_flops.g_input_stage.stage_rd_en_reg);
    if (u_original.u_links.g_flops.g_input_stage.stage_rd_en_reg)
      assert (u_planted.u_links.g_flops.g_input_stage.stage_rd_addr_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_rd_addr_reg);
    assert (u_planted.u_links.g_flops.g_input_stage.stage_wr_en_reg ==
            u_original.u_links.g_flops.g_input_stage.stage_wr_en_reg);
    if (u_original.u_links.g_flops.g_input_stage.stage_wr_en_reg) begin
      assert (u_planted.u_links.g_flops.g_input_stage.stage_wr_addr_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_wr_addr_reg);
      assert (u_planted.u_links.g_flops.g_input_stage.stage_wr_data_reg ==
              u_original.u_links.g_flops.g_input_stage.stage_wr_data_reg);
    end
    assert (u_planted.u_links.g_flops.g_registered_out.read_stage_valid_reg ==
            u_original.u_links.g_flops.g_registered_out.read_stage_valid_reg);
    if (u_original.u_links.g_flops.g_registered_out.read_stage_valid_reg)
      assert (u_planted.u_links.g_flops.read_stage_reg ==
              u_original.u_links.g_flops.read_stage_reg);
    if (u_original.fetch3_valid_reg)
      assert (u_planted.u_links.g_flops.g_registered_out.rd_data_reg ==
              u_original.u_links.g_flops.g_registered_out.rd_data_reg);
    // the link pipeline of the original follows its fetch flags
    if (u_original.fetch1_valid_reg)
      assert (u_original.u_links.g_flops.g_input_stage.stage_rd_en_reg);
    if (u_original.fetch2_valid_reg)
      assert (u_original.u_links.g_flops.g_registered_out.read_stage_valid_reg);
    end
  end

endmodule
