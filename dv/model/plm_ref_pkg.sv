// Reference longest-prefix match over the route set, with command history
package plm_ref_pkg;
  import plm_pkg::*;

  localparam int unsigned MAX_LEN = 32;

  typedef bit [LEN_W+V4_KEY_W-1:0] route_key_t;

  typedef struct {
    bit            changed;
    int unsigned   len;
    bit [31:0]     prefix;
    bit            old_present;
    bit [NH_W-1:0] old_nh;
    bit            new_present;
    bit [NH_W-1:0] new_nh;
  } change_t;

  function automatic bit [31:0] v4_address(logic [KEY_W-1:0] key);
    return key[KEY_W-1-:V4_KEY_W];
  endfunction

  function automatic route_key_t route_key(int unsigned len, bit [31:0] prefix);
    return {LEN_W'(len), v4_mask(prefix, len)};
  endfunction

  function automatic string status_name(status_e status);
    case (status)
      ST_OK:        return "ok";
      ST_EXISTS:    return "exists";
      ST_NOT_FOUND: return "notfound";
      ST_NO_SPACE:  return "nospace";
      ST_BANK_FULL: return "bankfull";
      ST_LINK_FULL: return "linkfull";
      ST_BAD_CMD:   return "bad";
      default:      return $sformatf("code%0d", status);
    endcase
  endfunction

  function automatic string ip_string(bit [31:0] address);
    return
        $sformatf("%0d.%0d.%0d.%0d", address[31:24], address[23:16], address[15:8], address[7:0]);
  endfunction

  function automatic string answer_string(cand_t answer);
    if (!answer.hit) return "miss";
    return $sformatf("/%0d nh %0d", answer.len, answer.nh);
  endfunction

  // Version v of the table is the table after the first v accepted commands.
  // The model always holds the newest version and walks the history back for
  // older ones.
  class plm_ref_model;
    bit          [NH_W-1:0] routes       [route_key_t];
    int unsigned            count_by_len [  MAX_LEN+1];
    change_t                history      [          $];
    int unsigned            history_base;
    int unsigned            version;

    function new();
      clear();
    endfunction

    function void clear();
      routes.delete();
      history.delete();
      foreach (count_by_len[len]) count_by_len[len] = 0;
      history_base = 0;
      version = 0;
    endfunction

    function int unsigned size();
      return routes.num();
    endfunction

    function bit present(int unsigned len, bit [31:0] prefix);
      return routes.exists(route_key(len, prefix));
    endfunction

    // Predict the status of the next command and move to the next version
    function status_e apply(cmd_t cmd);
      change_t change;
      route_key_t where;
      bit exists;
      status_e status;

      change.changed = 0;
      status = ST_OK;
      if (!(cmd.opcode inside {OP_INSERT, OP_DELETE, OP_MODIFY}) || cmd.family != 0 ||
          cmd.len > MAX_LEN) begin
        status = ST_BAD_CMD;
      end else begin
        change.len = cmd.len;
        change.prefix = v4_mask(v4_address(cmd.prefix), cmd.len);
        where = route_key(cmd.len, change.prefix);
        exists = routes.exists(where);
        change.old_present = exists;
        change.old_nh = exists ? routes[where] : '0;
        change.new_present = exists;
        change.new_nh = change.old_nh;

        case (cmd.opcode)
          OP_INSERT: begin
            if (exists) status = ST_EXISTS;
            else begin
              change.new_present = 1;
              change.new_nh = cmd.nh;
            end
          end
          OP_DELETE: begin
            if (!exists) status = ST_NOT_FOUND;
            else change.new_present = 0;
          end
          default: begin
            if (!exists) status = ST_NOT_FOUND;
            else change.new_nh = cmd.nh;
          end
        endcase

        if (status == ST_OK) begin
          change.changed = 1;
          set_route(change.len, change.prefix, change.new_present, change.new_nh);
        end
      end

      history.push_back(change);
      version++;
      return status;
    endfunction

    // Undo the newest command, for an insert the design refused for space
    function bit revert(int unsigned command_version);
      change_t change;
      if (command_version + 1 != version) return 0;
      change = history[command_version-history_base];
      if (change.changed) set_route(change.len, change.prefix, change.old_present, change.old_nh);
      change.changed = 0;
      history[command_version-history_base] = change;
      return 1;
    endfunction

    function void set_route(int unsigned len, bit [31:0] prefix, bit valid, bit [NH_W-1:0] nh);
      route_key_t where;
      where = route_key(len, prefix);
      if (valid) begin
        if (!routes.exists(where)) count_by_len[len]++;
        routes[where] = nh;
      end else if (routes.exists(where)) begin
        routes.delete(where);
        count_by_len[len]--;
      end
    endfunction

    // Drop history that no lookup in flight can still ask for
    function void forget_before(int unsigned oldest);
      while (history_base < oldest && history.size() > 0) begin
        void'(history.pop_front());
        history_base++;
      end
    endfunction

    function cand_t longest(const ref bit present_by_len[MAX_LEN+1],
                            const ref bit [NH_W-1:0] nh_by_len[MAX_LEN+1]);
      cand_t answer;
      answer = '0;
      for (int len = MAX_LEN; len >= 0; len--) begin
        if (present_by_len[len]) begin
          answer.hit = 1;
          answer.len = LEN_W'(len);
          answer.nh  = nh_by_len[len];
          break;
        end
      end
      return answer;
    endfunction

    function void match_current(bit [31:0] address, ref bit present_by_len[MAX_LEN+1],
                                ref bit [NH_W-1:0] nh_by_len[MAX_LEN+1]);
      route_key_t where;
      for (int unsigned len = 0; len <= MAX_LEN; len++) begin
        where = route_key(len, address);
        present_by_len[len] = routes.exists(where);
        nh_by_len[len] = present_by_len[len] ? routes[where] : '0;
      end
    endfunction

    function cand_t lookup(bit [31:0] address, bit family);
      bit present_by_len[MAX_LEN+1];
      bit [NH_W-1:0] nh_by_len[MAX_LEN+1];
      if (family != 0) return '0;
      match_current(address, present_by_len, nh_by_len);
      return longest(present_by_len, nh_by_len);
    endfunction

    // True when the answer is the longest match in one version from first to
    // last. The answer of the newest allowed version is returned for messages.
    function bit allowed(bit [31:0] address, bit family, int unsigned first, int unsigned last,
                         cand_t observed, output cand_t expected);
      bit present_by_len[MAX_LEN+1];
      bit [NH_W-1:0] nh_by_len[MAX_LEN+1];
      cand_t answer;
      change_t change;
      bit found;
      int base;

      expected = '0;
      if (family != 0) return observed == '0;
      if (first < history_base) $fatal(1, "history for version %0d already dropped", first);

      match_current(address, present_by_len, nh_by_len);
      found = 0;
      base  = int'(history_base);
      for (int v = int'(version); v >= int'(first); v--) begin
        if (v <= int'(last)) begin
          answer = longest(present_by_len, nh_by_len);
          if (v == int'(last)) expected = answer;
          if (answer == observed) found = 1;
        end
        if (v > int'(first)) begin
          change = history[v-1-base];
          if (change.changed && v4_mask(address, change.len) == change.prefix) begin
            present_by_len[change.len] = change.old_present;
            nh_by_len[change.len] = change.old_nh;
          end
        end
      end
      return found;
    endfunction
  endclass

endpackage
