// The calendar and timer wheel checkers include this file and the top-level
// harness also compiles it, so the guard keeps a single definition.
`ifndef LCC_TRACKED_NODE_SVH
`define LCC_TRACKED_NODE_SVH

module lcc_tracked_node #(
    parameter TIME_WIDTH     = 60,
    parameter TAG_WIDTH      = 3,
    parameter LIST_WIDTH     = 4,
    parameter COUNT_WIDTH    = 8,
    parameter BOUND_FIXED    = 48,
    parameter BOUND_PER_NODE = 6
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [ TIME_WIDTH-1:0] present,
    input  wire                   insert,
    input  wire [ TIME_WIDTH-1:0] insert_due,
    input  wire [  TAG_WIDTH-1:0] insert_tag,
    input  wire                   unsteady,
    input  wire                   release_valid,
    input  wire                   other_release,
    input  wire [ LIST_WIDTH-1:0] list_length,
    input  wire                   list_take,
    input  wire                   take,
    output reg                    held,
    output reg                    released,
    output reg                    waiting,
    output reg                    bounded,
    output reg  [ TIME_WIDTH-1:0] due_time,
    output reg  [  TAG_WIDTH-1:0] tag,
    output reg  [COUNT_WIDTH-1:0] wait_count,
    output reg  [COUNT_WIDTH-1:0] between,
    output reg  [ LIST_WIDTH-1:0] ahead,
    output wire                   due_now,
    output wire                   within_bound
);

  localparam BOUND_WIDTH = COUNT_WIDTH + 4;
  localparam [COUNT_WIDTH-1:0] COUNT_MAX = {COUNT_WIDTH{1'b1}};
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [LIST_WIDTH-1:0] LIST_ONE = 1;
  localparam [BOUND_WIDTH-1:0] FIXED = BOUND_FIXED;
  localparam [BOUND_WIDTH-1:0] PER_NODE = BOUND_PER_NODE;

  // counters stop at their largest value
  function automatic [COUNT_WIDTH-1:0] count_up(input [COUNT_WIDTH-1:0] count, input increment);
    count_up = (increment && count != COUNT_MAX) ? count + COUNT_ONE : count;
  endfunction

  wire [BOUND_WIDTH-1:0] wait_wide = {{(BOUND_WIDTH - COUNT_WIDTH) {1'b0}}, wait_count};
  wire [BOUND_WIDTH-1:0] between_wide = {{(BOUND_WIDTH - COUNT_WIDTH) {1'b0}}, between};

  assign due_now = present >= due_time;
  // A node that waits counts its cycles from the later of its insert and its
  // due time, and may wait the fixed part plus a share for every other node
  // released meanwhile.
  assign within_bound = !(held && !released && waiting && bounded) ||
      wait_wide <= FIXED + PER_NODE * between_wide;

  always @(posedge clk) begin
    if (rst) begin
      held     <= 1'b0;
      released <= 1'b0;
      waiting  <= 1'b0;
      bounded  <= 1'b0;
    end else begin
      // waiting
      if (held && !released) begin
        if (unsteady) bounded <= 1'b0;
        if (waiting) begin
          wait_count <= count_up(wait_count, 1'b1);
          between    <= count_up(between, other_release);
        end else if (due_now) begin
          waiting    <= 1'b1;
          wait_count <= COUNT_ONE;
          between    <= other_release ? COUNT_ONE : {COUNT_WIDTH{1'b0}};
        end
      end
      // release to the list
      if (release_valid) begin
        released <= 1'b1;
        waiting  <= 1'b0;
        ahead    <= list_length;
      end
      if (list_take && released && !release_valid) ahead <= ahead - LIST_ONE;
      // taken from the list
      if (take) begin
        held     <= 1'b0;
        released <= 1'b0;
      end
      // insert
      if (insert) begin
        held       <= 1'b1;
        released   <= 1'b0;
        bounded    <= !unsteady;
        due_time   <= insert_due;
        tag        <= insert_tag;
        waiting    <= present >= insert_due;
        wait_count <= COUNT_ONE;
        between    <= other_release ? COUNT_ONE : {COUNT_WIDTH{1'b0}};
      end
    end
  end

endmodule

`endif
