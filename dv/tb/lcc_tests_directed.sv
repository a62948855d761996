import lcc_tb_pkg::*;

// Directed tests. Each is short and checks its own expectation on top of
// the scoreboard, which checks every answer against the reference model.

class lcc_directed_test extends lcc_base_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task open_checked(int conn, int class_id);
    bit refused;
    env.open_connection(conn, class_id, refused);
    check(!refused, $sformatf("open of conn %0d refused", conn));
  endtask

  task close_checked(int conn);
    bit refused;
    env.close_connection(conn, refused);
    check(!refused, $sformatf("close of conn %0d refused", conn));
  endtask

  task expect_counter(int index, int value);
    bit [31:0] seen;
    env.read_counter(index, seen);
    check(seen == value, $sformatf("counter %0d reads %0d, expected %0d", index, seen, value));
  endtask

  // one feedback event whose RTT sample is `rtt` ns at handshake time;
  // the echo is taken from the time the record is presented, so an
  // immediate handshake gives the exact sample
  task send_ack(int conn, int path, int acked_bytes, int rtt, int fb_type = FB_TYPE_ACK,
                int packets = 1, int ecn = 0);
    lcc_feedback feedback;
    env.wait_inputs_sent();
    feedback = env.make_feedback(conn, path, fb_type, acked_bytes, packets, ecn, 0);
    feedback.echo = 32'(env.clock_vif.time_ns + 3 - rtt);
    env.send_feedback(feedback);
    env.wait_inputs_sent();
  endtask

  // the last grant seen of a connection
  lcc_output_record last_grant[int];
  lcc_output_record outputs[$];

  virtual function void on_output(lcc_output_record record);
    outputs.push_back(record);
    if (record.kind == KIND_GRANT) last_grant[record.conn] = record;
  endfunction

  function int count_outputs(int conn, int kind, int reason = -1);
    int total = 0;
    foreach (outputs[i])
    if (outputs[i].conn == conn && outputs[i].kind == kind &&
        (reason < 0 || outputs[i].reason == reason))
      total++;
    return total;
  endfunction
endclass

// reset values and register access through the top level
class test_reset_values extends lcc_directed_test;
  function new(lcc_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] value;
    bit [1:0] response;
    bit [31:0] words[PROFILE_WORDS];
    lcc_profile defaults = new();
    env.read_register(REG_ID, value);
    check(value == ID_VALUE, $sformatf("ID reads %h", value));
    env.read_register(REG_CONFIG, value);
    check(value[4:0] == log2_of(NUM_CONN
          ) && value[12:8] == NUM_PATHS && value[16] == MP_EN && value[17] == TRIM_EN &&
              value[28:24] == log2_of(
          NUM_REQ), $sformatf("CONFIG reads %h", value));
    env.read_register(REG_STATUS, value);
    check(value[3:0] == 4'b0001, $sformatf("STATUS reads %h after the sweep", value));
    env.read_register(REG_LEAD, value);
    check(value == LEAD_RESET, $sformatf("LEAD reads %0d", value));
    env.read_register(REG_RTT_HORIZON, value);
    check(value == HORIZON_RESET, $sformatf("RTT_HORIZON reads %0d", value));
    env.read_register(REG_CMD_STATUS, value);
    check(value[2:0] == 0, $sformatf("CMD_STATUS reads %h", value));
    env.read_register(REG_CMD_CTRL, value);
    check(value == 0, $sformatf("CMD_CTRL reads %h", value));

    // profiles: staging and every class's active copy
    defaults.to_words_array(words);
    for (int i = 0; i < PROFILE_WORDS; i++) begin
      env.read_register(REG_STAGING + 12'(4 * i), value);
      check(value == words[i], $sformatf(
            "staging word %0d reads %h, expected %h", i, value, words[i]));
      for (int c = 0; c < NUM_CLASSES; c++) begin
        env.read_register(REG_ACTIVE + 12'(64 * c + 4 * i), value);
        check(value == words[i], $sformatf(
              "class %0d active word %0d reads %h, expected %h", c, i, value, words[i]));
      end
    end
    for (int i = 0; i < NUM_COUNTERS; i++) expect_counter(i, 0);

    // read-write registers keep their field bits and honour strobes
    env.write_register(REG_LEAD, 32'hFFFF_FFFF);
    env.read_register(REG_LEAD, value);
    check(value == 32'h0000_FFFF, $sformatf("LEAD after all ones reads %h", value));
    env.write_register(REG_LEAD, 32'h0000_1234, 4'b0010);
    env.read_register(REG_LEAD, value);
    check(value == 32'h0000_12FF, $sformatf("LEAD after a byte write reads %h", value));
    env.write_register(REG_LEAD, LEAD_RESET);
    env.write_register(REG_STAGING + 12'h8, 32'hFFFF_FFFF);
    env.read_register(REG_STAGING + 12'h8, value);
    check(value == 32'h003F_FFFF, $sformatf("CWND_INIT after all ones reads %h", value));
    env.write_register(REG_STAGING + 12'h8, words[2]);

    // read-only and unlisted addresses
    env.axil.write(REG_ID, 32'h0, response);
    check(response == RESP_OKAY, $sformatf("write to ID answered %0d", response));
    env.read_register(REG_ID, value);
    check(value == ID_VALUE, "ID changed by a write");
    env.axil.read(12'h00C, value, response);
    check(response == RESP_SLVERR && value == 0, $sformatf(
          "unlisted 0x00C read answered %0d data %h", response, value));
    env.axil.write(12'h00C, 32'h1, response);
    check(response == RESP_SLVERR, $sformatf("unlisted 0x00C write answered %0d", response));
    env.axil.read(REG_COUNTER + 12'(4 * NUM_COUNTERS), value, response);
    check(response == RESP_SLVERR, "read past the last counter not answered SLVERR");
  endtask
endclass

function automatic lcc_base_test lcc_create_directed_test(string name, lcc_env env);
  case (name)
    "reset_values": begin
      test_reset_values test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
