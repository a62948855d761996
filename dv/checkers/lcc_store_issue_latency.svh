// The store issue checker and the store issue formal checker include this
// file, so the guard keeps a single definition.
`ifndef LCC_STORE_ISSUE_LATENCY_SVH
`define LCC_STORE_ISSUE_LATENCY_SVH

// Feedback latency. late rises in the cycle after a record issues more than
// PICK_BOUND + 1 cycles after its s_axis_fb handshake, unless it, or a
// record no younger than it that waited at issue behind a command, a
// timeout operation or insert credit (a held record), issued since the
// handshake or has yet to issue. Handshakes are told by the records that
// appear on s_fb and behind it, since the intake skid shows a record the
// cycle after its handshake, and records are numbered in that order.
module lcc_store_issue_latency #(
    parameter int PICK_BOUND = 3
) (
    input  wire         clk,
    input  wire         rst,
    input  wire [  2:0] fb_valid,
    input  wire [  2:0] fb_ok,
    input  wire [ 15:0] fb_sequence0,
    input  wire [ 15:0] fb_sequence1,
    input  wire [ 15:0] fb_sequence2,
    input  wire         s_fb_valid,
    input  wire         s_fb_ready,
    input  wire         s_fb_behind,
    input  wire [ 15:0] fb_accept_sequence,
    input  wire         fb_issue,
    input  wire [ 15:0] fb_issue_sequence,
    output logic        late,
    output logic [15:0] late_sequence,
    output longint      latency
);

  longint cycle;
  longint handshake_queue[$];
  longint handshake_of[int];
  bit held[int];
  bit excused[int];
  longint held_issue_last;
  int visible_last;
  int accepted_last;
  int appeared;

  always @(posedge clk) begin : l_latency
    int number;
    bit held_issue;
    bit held_older;
    if (rst) begin
      cycle <= 0;
      handshake_queue.delete();
      handshake_of.delete();
      held.delete();
      excused.delete();
      held_issue_last <= -1;
      visible_last <= 0;
      accepted_last <= 0;
      late <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      appeared = int'(s_fb_valid) + int'(s_fb_behind) - visible_last + accepted_last;
      visible_last <= int'(s_fb_valid) + int'(s_fb_behind);
      accepted_last <= int'(s_fb_valid && s_fb_ready);
      if (appeared == 1) handshake_queue.push_back(cycle - 1);
      // records that wait at issue while they could not issue
      if (fb_valid[0] && !fb_ok[0]) held[int'(fb_sequence0)] = 1'b1;
      if (fb_valid[1] && !fb_ok[1]) held[int'(fb_sequence1)] = 1'b1;
      if (fb_valid[2] && !fb_ok[2]) held[int'(fb_sequence2)] = 1'b1;
      late <= 1'b0;
      held_issue = 1'b0;
      if (fb_issue) begin
        number = int'(fb_issue_sequence);
        // A held record still waiting issues after the handshake, since
        // every record older than the one issuing that is still in the
        // store was held in its pick.
        held_older = 1'b0;
        foreach (held[other]) begin
          if (16'(number - other) < 16'h8000) held_older = 1'b1;
        end
        if (handshake_of.exists(number)) begin
          late <= !held_older && !excused.exists(number) &&
              cycle - handshake_of[number] > PICK_BOUND + 1;
          late_sequence <= fb_issue_sequence;
          latency <= cycle - handshake_of[number];
        end
        // A held record that issues excuses itself and every younger record
        // past its handshake: those accepted, and those accepted later.
        if (held.exists(number)) begin
          held_issue = 1'b1;
          held_issue_last <= cycle;
          foreach (handshake_of[other]) begin
            if (16'(other - number) < 16'h8000) excused[other] = 1'b1;
          end
        end
        handshake_of.delete(number);
        held.delete(number);
        excused.delete(number);
      end
      if (s_fb_valid && s_fb_ready) begin
        number = int'(fb_accept_sequence);
        if (handshake_queue.size() != 0) handshake_of[number] = handshake_queue.pop_front();
        else handshake_of[number] = cycle - 1;
        if (held_issue_last >= handshake_of[number] || held_issue) excused[number] = 1'b1;
      end
    end
  end

endmodule

`endif
