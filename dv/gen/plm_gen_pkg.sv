// Route table and update stream generator
package plm_gen_pkg;
  import plm_pkg::*;
  import plm_ref_pkg::*;

  typedef struct {
    int unsigned   len;
    bit [31:0]     prefix;
    bit [NH_W-1:0] nh;
  } route_t;

  // Relative weights of the prefix lengths, shaped like an IPv4 core table:
  // most routes are /24, then /23 to /16, a thin tail past /24 and a few short ones.
  function automatic int unsigned core_weight(int unsigned len);
    case (len)
      8, 9, 10: return 1;
      11: return 2;
      12: return 4;
      13: return 10;
      14: return 20;
      15: return 30;
      16: return 230;
      17: return 150;
      18: return 200;
      19: return 330;
      20: return 420;
      21: return 450;
      22: return 900;
      23: return 1000;
      24: return 5500;
      25, 26: return 20;
      27, 28: return 25;
      29, 30, 31: return 40;
      32: return 30;
      default: return 0;
    endcase
  endfunction

  class plm_route_gen;
    // Two xorshift streams, one for commands and one for lookup keys
    bit [63:0] state;
    bit [63:0] key_state;

    int unsigned weight[MAX_LEN+1];
    int unsigned weight_total;

    // Live routes as the stream intends them, with an index for removal
    route_t live[$];
    int unsigned live_index[route_key_t];
    route_t recent[$];

    // Routes past /16 fall in these /16 regions, and routes past /20 in
    // a few /20 blocks of each region
    bit [15:0] regions[$];
    bit [19:0] blocks[$];
    int unsigned next_tag;

    function new(bit [63:0] seed, int unsigned region_count = 64, int unsigned block_count = 16);
      state = seed ^ 64'h6a09_e667_f3bc_c908;
      if (state == 0) state = 1;
      key_state = ~state;
      weight_total = 0;
      foreach (weight[len]) begin
        weight[len] = core_weight(len);
        weight_total += weight[len];
      end
      for (int unsigned i = 0; i < region_count; i++) begin
        bit [15:0] region;
        region = 16'(below(16'hdf00) + 16'h0100);
        regions.push_back(region);
        for (int unsigned block = 0; block < block_count; block++)
        blocks.push_back({region, 4'(block_count >= 16 ? block : below(16))});
      end
      next_tag = 0;
    endfunction

    // Scale the weight of the lengths past /24, or below /16, for bank or
    // expansion coverage
    function void scale_long(int unsigned percent);
      scale_lengths(25, MAX_LEN, percent);
    endfunction

    function void scale_short(int unsigned percent);
      scale_lengths(0, 15, percent);
    endfunction

    function void scale_lengths(int unsigned first, int unsigned last, int unsigned percent);
      weight_total = 0;
      foreach (weight[len]) begin
        if (len >= first && len <= last) weight[len] = weight[len] * percent / 100;
        weight_total += weight[len];
      end
    endfunction

    // xorshift64*
    function bit [63:0] step(ref bit [63:0] current);
      current ^= current >> 12;
      current ^= current << 25;
      current ^= current >> 27;
      return current * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function bit [63:0] next64();
      return step(state);
    endfunction

    function int unsigned below(int unsigned limit);
      bit [63:0] value;
      if (limit == 0) return 0;
      value = next64();
      return int'(value[63:32] % limit);
    endfunction

    function bit [31:0] bits32();
      bit [63:0] value;
      value = next64();
      return value[63:32];
    endfunction

    function int unsigned pick_len();
      int unsigned point;
      point = below(weight_total);
      foreach (weight[len]) begin
        if (point < weight[len]) return len;
        point -= weight[len];
      end
      return 24;
    endfunction

    function bit is_live(int unsigned len, bit [31:0] prefix);
      return live_index.exists(route_key(len, prefix));
    endfunction

    // A fresh route of the table shape. Half of the routes past /24 sit under
    // a live route of /16 to /24.
    function route_t new_route();
      route_t route;
      for (int attempt = 0; attempt < 64; attempt++) begin
        route.len = pick_len();
        route.prefix = bits32();
        if (route.len > 20) route.prefix[31:12] = blocks[below(blocks.size())];
        else if (route.len > 16) route.prefix[31:16] = regions[below(regions.size())];
        if (route.len > 24 && live.size() > 0 && below(2) == 0) begin
          route_t parent;
          parent = live[below(live.size())];
          if (parent.len >= 16 && parent.len <= 24)
            route.prefix = (parent.prefix & ~(32'hffff_ffff >> parent.len)) |
                           (route.prefix & (32'hffff_ffff >> parent.len));
        end
        if (route.prefix[31:24] == 0 || route.prefix[31:24] >= 224) route.prefix[31:24] = 8'd10;
        route.prefix = v4_mask(route.prefix, route.len);
        route.nh = NH_W'(below(1 << NH_W));
        if (!is_live(route.len, route.prefix)) return route;
      end
      return route;
    endfunction

    function void add_live(route_t route);
      live_index[route_key(route.len, route.prefix)] = live.size();
      live.push_back(route);
      remember(route);
    endfunction

    function void remove_live(int unsigned index);
      route_t last;
      route_t gone;
      gone = live[index];
      last = live[live.size()-1];
      live[index] = last;
      live_index[route_key(last.len, last.prefix)] = index;
      live_index.delete(route_key(gone.len, gone.prefix));
      void'(live.pop_back());
      remember(gone);
    endfunction

    function void remember(route_t route);
      recent.push_back(route);
      if (recent.size() > 8) void'(recent.pop_front());
    endfunction

    function cmd_t make_cmd(opcode_e opcode, int unsigned len, bit [31:0] prefix,
                            bit [NH_W-1:0] nh);
      cmd_t cmd;
      cmd = '0;
      cmd.opcode = opcode;
      cmd.family = 0;
      cmd.len = LEN_W'(len);
      cmd.prefix = {prefix, 96'(0)};
      // bits past the length are ignored, so fill them to check that
      if (len < 32) cmd.prefix[V4_KEY_LSB+:32] = prefix | (bits32() & (32'hffff_ffff >> len));
      cmd.prefix[V4_KEY_LSB-1:0] = {bits32(), bits32(), bits32()};
      cmd.nh = nh;
      cmd.tag = CMD_TAG_W'(next_tag);
      next_tag++;
      return cmd;
    endfunction

    function cmd_t insert_new();
      route_t route;
      route = new_route();
      add_live(route);
      return make_cmd(OP_INSERT, route.len, route.prefix, route.nh);
    endfunction

    // One command of a mixed stream that keeps the table near its target size
    function cmd_t next_update(int unsigned target, int unsigned error_percent);
      int unsigned roll;
      int unsigned index;
      route_t route;

      roll = below(100);
      if (roll < error_percent) return error_cmd();
      if (live.size() == 0) return insert_new();

      roll = below(100);
      if (live.size() < target) roll = roll * 3 / 4;
      else if (live.size() > target) roll = 25 + roll * 3 / 4;
      index = below(live.size());
      route = live[index];
      if (roll < 50) return insert_new();
      if (roll < 80) begin
        remove_live(index);
        return make_cmd(OP_DELETE, route.len, route.prefix, NH_W'(bits32()));
      end
      route.nh = NH_W'(bits32());
      live[index] = route;
      remember(route);
      return make_cmd(OP_MODIFY, route.len, route.prefix, route.nh);
    endfunction

    // Commands that must be refused: duplicates, unknown routes and bad records
    function cmd_t error_cmd();
      route_t route;
      cmd_t   cmd;
      route = new_route();
      case (below(
          6
      ))
        0: begin
          if (live.size() > 0) route = live[below(live.size())];
          return make_cmd(OP_INSERT, route.len, route.prefix, route.nh);
        end
        1: return make_cmd(OP_DELETE, route.len, route.prefix, route.nh);
        2: return make_cmd(OP_MODIFY, route.len, route.prefix, route.nh);
        3: begin
          cmd = make_cmd(OP_INSERT, route.len, route.prefix, route.nh);
          cmd.opcode = (below(2) == 0) ? 3'(OP_NOP) : 3'(4 + below(4));
          return cmd;
        end
        4: begin
          cmd = make_cmd(OP_INSERT, route.len, route.prefix, route.nh);
          cmd.family = 1;
          return cmd;
        end
        default: begin
          cmd = make_cmd(OP_INSERT, route.len, route.prefix, route.nh);
          cmd.len = LEN_W'(33 + below(223));
          return cmd;
        end
      endcase
    endfunction

    // Lookup keys: mostly inside live or recently changed routes, some anywhere
    // Lookup keys draw from their own stream, so lookups never change the commands
    function bit [31:0] key_bits();
      bit [63:0] value;
      value = step(key_state);
      return value[63:32];
    endfunction

    function int unsigned key_below(int unsigned limit);
      return limit == 0 ? 0 : key_bits() % limit;
    endfunction

    function bit [KEY_W-1:0] pick_key(output bit family);
      bit [31:0] address;
      route_t route;
      int unsigned roll;

      family = 0;
      address = key_bits();
      roll = key_below(100);
      if (roll < 60 && live.size() > 0) route = live[key_below(live.size())];
      else if (roll < 85 && recent.size() > 0) route = recent[key_below(recent.size())];
      else route.len = 0;
      if (route.len > 0) address = route.prefix | (address & (32'hffff_ffff >> route.len));
      if (roll >= 97) family = 1;
      return {address, key_bits(), key_bits(), key_bits()};
    endfunction
  endclass

endpackage
