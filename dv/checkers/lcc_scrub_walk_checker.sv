module lcc_scrub_walk_checker #(
    parameter NUM_BANKS  = 4,
    parameter ADDR_WIDTH = 11
) (
    input wire                            clk,
    input wire                            rst,
    input wire                            enable,
    input wire [           NUM_BANKS-1:0] m_scrub_valid,
    input wire [           NUM_BANKS-1:0] m_scrub_ready,
    input wire [           NUM_BANKS-1:0] m_scrub_urgent,
    input wire [NUM_BANKS*ADDR_WIDTH-1:0] m_scrub_addr,
    input wire [           NUM_BANKS-1:0] start_mask,
    input wire [           NUM_BANKS-1:0] pending,
    input wire                            count_skipped
);

  // nothing is checked before the first reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  final begin
    reset_seen_by_end :
    assert (reset_seen)
    else $error("no reset seen, so nothing was checked");
  end

  localparam WINDOW_CYCLES = 64;
  // The store takes a SCRUB up to three cycles after it last saw it offered,
  // so the offer ends three cycles before the window does.
  localparam TAKE_DELAY = 3;
  localparam OFFER_CYCLES = WINDOW_CYCLES - TAKE_DELAY;

  int pending_cycles[NUM_BANKS];

  reset_idle :
  assert property (@(posedge clk) rst |=> m_scrub_valid == '0 && !count_skipped)
  else $error("scrub pending after reset");

  ready_needs_pending :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (m_scrub_ready & ~pending) == '0)
  else $error("SCRUB issued in a bank without a pending SCRUB");

  one_issue_a_cycle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(m_scrub_ready))
  else $error("more than one SCRUB issued in a cycle");

  one_start_a_cycle :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(start_mask))
  else $error("more than one SCRUB started in a cycle");

  urgent_needs_valid :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (m_scrub_urgent & ~m_scrub_valid) == '0)
  else $error("urgent without a pending SCRUB");

  idle_until_enabled :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !enable |-> start_mask == '0)
  else $error("scrub started before the reset sweep ended");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    wire  [ADDR_WIDTH-1:0] addr = m_scrub_addr[b*ADDR_WIDTH+:ADDR_WIDTH];

    // The previous values are kept in registers, because $past of a wire
    // declared in this loop returned another iteration's value in Verilator.
    logic                  held_last;
    logic [ADDR_WIDTH-1:0] addr_last;

    // cycles since the bank's last offer, 0 while it offers
    logic [2:0] since_offer_reg;
    wire  [2:0] since_offer = m_scrub_valid[b] ? 3'd0 : since_offer_reg;

    always @(posedge clk) begin
      held_last <= !rst && m_scrub_valid[b] && !m_scrub_ready[b] && !start_mask[b] &&
          pending_cycles[b] < OFFER_CYCLES - 1;
      addr_last <= addr;
      if (rst) since_offer_reg <= 3'd7;
      else if (m_scrub_valid[b]) since_offer_reg <= 3'd1;
      else if (since_offer_reg != 3'd7) since_offer_reg <= since_offer_reg + 3'd1;
    end

    held_until_issued :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        held_last |-> m_scrub_valid[b] && addr == addr_last)
    else $error("bank %0d SCRUB withdrawn or changed before it issued", b);

    offer_window :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_scrub_valid[b] |-> pending_cycles[b] < OFFER_CYCLES)
    else $error("bank %0d SCRUB offered for more than %0d cycles", b, OFFER_CYCLES);

    // a SCRUB is taken at most three cycles after it was last offered, at
    // the latest in the cycle that starts the bank's next one
    take_after_offer :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_scrub_ready[b] |-> since_offer <= TAKE_DELAY)
    else $error("bank %0d SCRUB taken %0d cycles after its offer ended", b, since_offer);

    urgent_after_half_window :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_scrub_valid[b] |-> m_scrub_urgent[b] == (pending_cycles[b] >= WINDOW_CYCLES / 2))
    else $error("bank %0d urgent after %0d pending cycles", b, pending_cycles[b]);

    within_window :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) pending_cycles[b] < WINDOW_CYCLES)
    else $error("bank %0d SCRUB pending beyond its window", b);

    always @(posedge clk) begin
      if (rst || start_mask[b] || !m_scrub_valid[b] || m_scrub_ready[b]) pending_cycles[b] <= 0;
      else pending_cycles[b] <= pending_cycles[b] + 1;
    end
  end

  skip_only_at_window_end :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) count_skipped |-> $past(
      |(start_mask & pending & ~m_scrub_ready)
  ))
  else $error("SCRUB counted as skipped outside the end of its window");

endmodule

bind lcc_scrub_walk lcc_scrub_walk_checker #(
    .NUM_BANKS (NUM_BANKS),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_lcc_scrub_walk_checker (
    .clk           (clk),
    .rst           (rst),
    .enable        (enable),
    .m_scrub_valid (m_scrub_valid),
    .m_scrub_ready (m_scrub_ready),
    .m_scrub_urgent(m_scrub_urgent),
    .m_scrub_addr  (m_scrub_addr),
    .start_mask    (start_mask),
    .pending       (pending),
    .count_skipped (count_skipped)
);
