// Scoreboard shared by the monitors and the tests
package plm_tb_pkg;
  import plm_pkg::*;
  import plm_ref_pkg::*;

  localparam int unsigned LATENCY_READY_CYCLES = 20;
  localparam int unsigned LATENCY_CYCLES = 19;
  localparam int unsigned MAX_PRINTED_ERRORS = 30;

  typedef struct {
    bit [TAG_W-1:0] tag;
    bit [31:0]      address;
    bit [KEY_W-1:0] key;
    bit             family;
    int unsigned    first_version;
    longint         cycle;
  } lookup_rec_t;

  typedef struct {
    cmd_t        cmd;
    status_e     expected;
    int unsigned version;
    longint      cycle;
    longint      advances;
  } command_rec_t;

  class plm_scoreboard;
    plm_ref_model model;
    lookup_rec_t  lookups                  [        $];
    command_rec_t commands                 [        $];

    // Counts since the last reset
    int unsigned  accepted_commands;
    int unsigned  completions;
    longint       last_command_cycle;
    longint       last_completion_cycle;
    longint       last_completion_advances;
    longint       advances;

    // Members from here to trace are set or read by the tests through the
    // board handle, which the lint does not follow
    /* verilator lint_off UNDRIVEN */
    /* verilator lint_off UNUSEDSIGNAL */

    // Results
    int unsigned  errors;
    int unsigned  responses;
    int unsigned  accepted_lookups;
    int unsigned  latency_min;
    int unsigned  latency_max;
    longint       cycles_min;
    longint       cycles_max;
    status_e      last_status;
    status_e      last_expected;

    int unsigned  status_count             [        8];
    int unsigned  bank_checks;
    real          last_slots;

    // Responses of lookups in flight while a command completed, and those
    // of them that were also frozen by a refused response
    int unsigned  spanning_responses;
    int unsigned  frozen_spanning_responses;

    // Answers of every response, in order, while record_answers is set
    bit           record_answers;
    cand_t        answers                  [        $];

    // Slots per command, by prefix length
    bit           measure_slots;

    int unsigned  slot_commands            [MAX_LEN+1];
    real          slot_max                 [MAX_LEN+1];
    real          slot_sum                 [MAX_LEN+1];

    // Inserts refused for space are accepted and undone in the model
    bit           allow_capacity;

    // Statuses of an earlier run of the same commands. An insert refused
    // there for space is undone in the model as soon as it is accepted, so
    // commands can be queued behind it.
    status_e      capacity_plan            [        $];

    // Status of every completion, in order, while record_statuses is set
    bit           record_statuses;
    status_e      statuses                 [        $];

    // Print every command and completion, with +TRACE
    bit           trace;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_on UNDRIVEN */

    // Counted latency of every response (32 in the dual-stack core)
    int unsigned  latency_ready_cycles;

    // Slots per IPv6 command of the dual-stack core, by prefix length
    int unsigned  slot6_commands           [V6_MAX_LEN+1];
    real          slot6_max                [V6_MAX_LEN+1];

    function new();
      model  = new();
      errors = 0;
      latency_ready_cycles = LATENCY_READY_CYCLES;
      clear_stats();
      reset();
    endfunction

    function void reset();
      model.clear();
      lookups.delete();
      commands.delete();
      accepted_commands = 0;
      completions = 0;
      last_command_cycle = -1;
      last_completion_cycle = -1;
      last_completion_advances = 0;
      advances = 0;
    endfunction

    function void clear_stats();
      responses = 0;
      accepted_lookups = 0;
      latency_min = '1;
      latency_max = 0;
      cycles_min = 64'h7fff_ffff_ffff_ffff;
      cycles_max = 0;
      foreach (status_count[i]) status_count[i] = 0;
      bank_checks = 0;
      spanning_responses = 0;
      frozen_spanning_responses = 0;
      answers.delete();
      foreach (slot_commands[len]) begin
        slot_commands[len] = 0;
        slot_max[len] = 0.0;
        slot_sum[len] = 0.0;
      end
      foreach (slot6_commands[len]) begin
        slot6_commands[len] = 0;
        slot6_max[len] = 0.0;
      end
    endfunction

    function void error(longint cycle, string message);
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ERROR cycle %0d: %s", cycle, message);
      if (errors == MAX_PRINTED_ERRORS) $display("further errors not printed");
    endfunction

    function int unsigned in_flight_lookups();
      return lookups.size();
    endfunction

    function int unsigned in_flight_commands();
      return commands.size();
    endfunction

    function void advance_seen();
      advances++;
    endfunction

    function void lookup_accepted(longint cycle, bit [TAG_W-1:0] tag, bit [KEY_W-1:0] key,
                                  bit family);
      lookup_rec_t lookup;
      lookup.tag = tag;
      lookup.address = v4_address(key);
      lookup.key = key;
      lookup.family = family;
      lookup.first_version = completions - ((last_completion_cycle == cycle) ? 1 : 0);
      lookup.cycle = cycle;
      lookups.push_back(lookup);
      accepted_lookups++;
    endfunction

    function void response(longint cycle, bit [TAG_W-1:0] tag, bit hit, bit [NH_W-1:0] nh,
                           bit [LEN_W-1:0] len, int unsigned ready_cycles);
      lookup_rec_t lookup;
      cand_t observed;
      cand_t expected;
      int unsigned last_version;
      longint cycles;

      if (lookups.size() == 0) begin
        error(cycle, $sformatf("response tag %06h with no lookup in flight", tag));
        return;
      end
      lookup = lookups.pop_front();
      responses++;
      cycles = cycle - lookup.cycle;

      if (ready_cycles < latency_min) latency_min = ready_cycles;
      if (ready_cycles > latency_max) latency_max = ready_cycles;
      if (cycles < cycles_min) cycles_min = cycles;
      if (cycles > cycles_max) cycles_max = cycles;

      if (tag != lookup.tag)
        error(cycle, $sformatf("response tag %06h, expected %06h (order)", tag, lookup.tag));
      if (ready_cycles != latency_ready_cycles)
        error(cycle, $sformatf(
              "tag %06h latency %0d counted cycles, expected %0d",
              tag,
              ready_cycles,
              latency_ready_cycles
              ));

      observed.hit = hit;
      observed.nh  = nh;
      observed.len = len;
      if (record_answers) answers.push_back(observed);
      last_version = accepted_commands - ((last_command_cycle == cycle) ? 1 : 0);
      if (last_version < lookup.first_version) last_version = lookup.first_version;
      if (completions > lookup.first_version) begin
        spanning_responses++;
        if (cycles >= longint'(latency_ready_cycles)) frozen_spanning_responses++;
      end
      if (!model.allowed_key(
              lookup.key, lookup.family, lookup.first_version, last_version, observed, expected
          )) begin
        error(cycle, $sformatf(
              "lookup %s%s tag %06h accepted cycle %0d: got %s, expected %s (versions %0d to %0d)",
              model.dual_stack ? key_string(lookup.key, lookup.family) : ip_string(lookup.address),
              lookup.family && !model.dual_stack ? " family 1" : "",
              tag,
              lookup.cycle,
              answer_string(
                  observed
              ),
              answer_string(
                  expected
              ),
              lookup.first_version,
              last_version
              ));
      end
      forget_history();
    endfunction

    function void forget_history();
      int unsigned oldest;
      oldest = completions;
      if (lookups.size() > 0 && lookups[0].first_version < oldest)
        oldest = lookups[0].first_version;
      if (oldest > 0) model.forget_before(oldest - 1);
    endfunction

    function void command_accepted(longint cycle, cmd_t cmd);
      command_rec_t command;
      command.cmd = cmd;
      command.version = model.version;
      command.expected = model.apply(cmd);
      if (capacity_plan.size() > 0) begin
        status_e planned;
        planned = capacity_plan.pop_front();
        if (planned inside {ST_NO_SPACE, ST_BANK_FULL} && command.expected == ST_OK &&
            cmd.opcode == OP_INSERT) begin
          void'(model.revert(command.version));
          command.expected = planned;
        end
      end
      if (trace)
        $display(
            "cycle %0d: command %0d %s %s/%0d nh %0d tag %04h, expected %s",
            cycle,
            command.version,
            opcode_name(
                cmd.opcode
            ),
            command_prefix(cmd),
            cmd.len,
            cmd.nh,
            cmd.tag,
            status_name(
                command.expected
            )
        );
      command.cycle = cycle;
      command.advances = advances;
      commands.push_back(command);
      accepted_commands++;
      last_command_cycle = cycle;
    endfunction

    function void completion(longint cycle, cpl_t cpl);
      command_rec_t command;
      int unsigned len;
      real slots;
      longint start;

      if (commands.size() == 0) begin
        error(cycle, $sformatf("completion tag %04h with no command in flight", cpl.tag));
        return;
      end
      command = commands.pop_front();
      if (trace)
        $display(
            "cycle %0d: completion %0d tag %04h %s",
            cycle,
            command.version,
            cpl.tag,
            status_name(
                cpl.status
            )
        );
      completions++;
      last_completion_cycle = cycle;
      last_status = cpl.status;
      last_expected = command.expected;
      status_count[cpl.status]++;
      if (record_statuses) statuses.push_back(cpl.status);

      if (cpl.tag != command.cmd.tag)
        error(cycle, $sformatf("completion tag %04h, expected %04h", cpl.tag, command.cmd.tag));

      if (cpl.status != command.expected) begin
        if (allow_capacity && command.expected == ST_OK && command.cmd.opcode == OP_INSERT &&
            cpl.status inside {ST_NO_SPACE, ST_BANK_FULL}) begin
          if (!model.revert(command.version))
            error(cycle, "insert refused for space while later commands were queued");
          last_expected = cpl.status;
        end else begin
          error(cycle, $sformatf(
                "%s %s/%0d tag %04h: status %s, expected %s",
                opcode_name(
                    command.cmd.opcode
                ),
                command_prefix(command.cmd),
                command.cmd.len,
                cpl.tag,
                status_name(
                    cpl.status
                ),
                status_name(
                    command.expected
                )
                ));
        end
      end

      // A command starts when it is accepted or when the one before completes
      start = command.advances;
      if (start < last_completion_advances) start = last_completion_advances;
      slots = real'(advances - start) / 4.0;
      last_slots = slots;
      if (measure_slots && model.dual_stack && command.cmd.family &&
          32'(command.cmd.len) <= V6_MAX_LEN) begin
        len = 32'(command.cmd.len);
        slot6_commands[len]++;
        if (slots > slot6_max[len]) slot6_max[len] = slots;
      end else if (measure_slots && 32'(command.cmd.len) <= MAX_LEN) begin
        len = 32'(command.cmd.len);
        slot_commands[len]++;
        slot_sum[len] += slots;
        if (slots > slot_max[len]) slot_max[len] = slots;
      end
      last_completion_advances = advances;
    endfunction

    function string command_prefix(cmd_t cmd);
      if (model.dual_stack && cmd.family)
        return ip6_string(key_mask(cmd.prefix, 32'(cmd.len) > V6_MAX_LEN ? V6_MAX_LEN : 32'(cmd.len)));
      return ip_string(v4_address(cmd.prefix));
    endfunction

    function string opcode_name(logic [2:0] opcode);
      case (opcode)
        OP_INSERT: return "insert";
        OP_DELETE: return "delete";
        OP_MODIFY: return "modify";
        default:   return $sformatf("opcode%0d", opcode);
      endcase
    endfunction
  endclass

  plm_scoreboard board;

endpackage
