// Shared widths, word formats, opcodes, status codes and pipeline schedule
package plm_pkg;

  // Port widths
  localparam int unsigned KEY_W = 128;
  localparam int unsigned V4_KEY_W = 32;
  localparam int unsigned TAG_W = 24;
  localparam int unsigned NH_W = 20;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned CMD_TAG_W = 16;

  // IPv4 address bits sit at the top of the internal key
  localparam int unsigned V4_KEY_LSB = KEY_W - V4_KEY_W;

  // Segment
  localparam int unsigned SEG_BITS = 16;
  localparam int unsigned SEG_DEPTH = 1 << SEG_BITS;
  localparam int unsigned SEG_LEN_W = 5;

  typedef struct packed {
    logic                 valid;
    logic [SEG_LEN_W-1:0] len;
    logic [NH_W-1:0]      nh;
  } seg_prefix_t;

  localparam int unsigned SEG_PREFIX_W = $bits(seg_prefix_t);

  // Trie nodes
  localparam int unsigned STRIDE = 4;
  localparam int unsigned INT_BM_W = 30;
  localparam int unsigned EXT_BM_W = 16;
  localparam int unsigned HASH_BM_W = 30;
  localparam int unsigned PL1_PTR_W = 17;
  localparam int unsigned CHILD_PTR_W = 18;
  localparam int unsigned RES_PTR_W = 20;
  localparam int unsigned NODE_W = 117;
  localparam int unsigned NODE_PAD_W =
      NODE_W - INT_BM_W - EXT_BM_W - HASH_BM_W - CHILD_PTR_W - RES_PTR_W;

  typedef struct packed {
    logic                 valid;
    logic [PL1_PTR_W-1:0] ptr;
  } seg_root_t;

  localparam int unsigned SEG_ROOT_W = $bits(seg_root_t);

  typedef struct packed {
    logic [NODE_PAD_W-1:0]  pad;
    logic [INT_BM_W-1:0]    int_bm;
    logic [EXT_BM_W-1:0]    ext_bm;
    logic [HASH_BM_W-1:0]   hash_bm;
    logic [CHILD_PTR_W-1:0] child_ptr;
    logic [RES_PTR_W-1:0]   result_ptr;
  } node_t;

  // Result words hold three 20-bit lanes, lane 0 in the low bits. Bucket entry
  // e sits in word e / 3, lane e mod 3.
  localparam int unsigned RESULT_LANES = 3;
  localparam int unsigned RESULT_W = RESULT_LANES * NH_W;
  localparam int unsigned RESULT_LANE_W = 2;
  localparam int unsigned MAX_BUCKET_CLASS = 5;
  localparam int unsigned MAX_ARRAY_CLASS = 4;
  localparam int unsigned CLASS_W = 3;

  // A bucket holds the next hops in internal rank order, then one count per
  // hash bit. QL1 buckets are built the same way, because the link counts of
  // plm_ds live in a RAM of plm_update_root.
  localparam int unsigned LINK_SLOTS = 4;
  localparam int unsigned BUCKET_ENTRIES = INT_BM_W + HASH_BM_W;
  localparam int unsigned BUCKET_ENTRY_W = $clog2(BUCKET_ENTRIES + 1);
  localparam int unsigned BUCKET_INDEXES = 1 << BUCKET_ENTRY_W;
  localparam int unsigned BUCKET_WORD_W = BUCKET_ENTRY_W - 1;

  typedef logic [BUCKET_INDEXES-1:0][BUCKET_WORD_W-1:0] entry_word_table_t;
  typedef logic [BUCKET_INDEXES-1:0][RESULT_LANE_W-1:0] entry_lane_table_t;

  // Word and lane of every entry index, and the words that n entries take
  function automatic entry_word_table_t entry_word_build();
    entry_word_table_t table_out;
    int unsigned       word;
    int unsigned       lane;
    word = 0;
    lane = 0;
    for (int unsigned entry = 0; entry < BUCKET_INDEXES; entry++) begin
      table_out[entry] = BUCKET_WORD_W'(word);
      lane++;
      if (lane == RESULT_LANES) begin
        lane = 0;
        word++;
      end
    end
    return table_out;
  endfunction

  function automatic entry_lane_table_t entry_lane_build();
    entry_lane_table_t table_out;
    int unsigned       lane;
    lane = 0;
    for (int unsigned entry = 0; entry < BUCKET_INDEXES; entry++) begin
      table_out[entry] = RESULT_LANE_W'(lane);
      lane = (lane == RESULT_LANES - 1) ? 0 : lane + 1;
    end
    return table_out;
  endfunction

  function automatic entry_word_table_t bucket_words_build();
    entry_word_table_t table_out;
    int unsigned       words;
    int unsigned       lane;
    words = 0;
    lane  = 0;
    for (int unsigned entries = 0; entries < BUCKET_INDEXES; entries++) begin
      table_out[entries] = BUCKET_WORD_W'(words);
      if (lane == 0) words++;
      lane = (lane == RESULT_LANES - 1) ? 0 : lane + 1;
    end
    return table_out;
  endfunction

  localparam entry_word_table_t ENTRY_WORD = entry_word_build();
  localparam entry_lane_table_t ENTRY_LANE = entry_lane_build();
  localparam entry_word_table_t BUCKET_WORDS = bucket_words_build();

  // Word and lane of an internal rank given as two partial sums, the count
  // from the 1- and 2-bit positions of a node (low) and the count from the 3-
  // and 4-bit ones (high). The lookup indexes these tables with both sums
  // instead of adding them first, so the table takes the place of the last
  // adder and the result pointer add stays where it was.
  localparam int unsigned RANK_LOW_W = 3;
  localparam int unsigned RANK_HIGH_W = $clog2(INT_BM_W + 1);
  localparam int unsigned RANK_LOWS = 1 << RANK_LOW_W;
  localparam int unsigned RANK_HIGHS = 1 << RANK_HIGH_W;

  typedef logic [RANK_LOWS-1:0][RANK_HIGHS-1:0][BUCKET_WORD_W-1:0] rank_word_table_t;
  typedef logic [RANK_LOWS-1:0][RANK_HIGHS-1:0][RESULT_LANE_W-1:0] rank_lane_table_t;

  function automatic rank_word_table_t rank_word_build();
    rank_word_table_t table_out;
    for (int unsigned low = 0; low < RANK_LOWS; low++) begin
      for (int unsigned high = 0; high < RANK_HIGHS; high++) begin
        table_out[low][high] = ENTRY_WORD[low+high];
      end
    end
    return table_out;
  endfunction

  function automatic rank_lane_table_t rank_lane_build();
    rank_lane_table_t table_out;
    for (int unsigned low = 0; low < RANK_LOWS; low++) begin
      for (int unsigned high = 0; high < RANK_HIGHS; high++) begin
        table_out[low][high] = ENTRY_LANE[low+high];
      end
    end
    return table_out;
  endfunction

  localparam rank_word_table_t RANK_WORD = rank_word_build();
  localparam rank_lane_table_t RANK_LANE = rank_lane_build();

  // Next hop or count in one lane of a result word
  function automatic logic [NH_W-1:0] result_lane(logic [RESULT_W-1:0] word,
                                                  logic [RESULT_LANE_W-1:0] lane);
    unique case (lane)
      RESULT_LANE_W'(1): return word[NH_W+:NH_W];
      RESULT_LANE_W'(2): return word[2*NH_W+:NH_W];
      default:           return word[NH_W-1:0];
    endcase
  endfunction

  // Bitmap position of a prefix of k bits (1 to 4) below the node, value v
  function automatic int unsigned bitmap_pos(int unsigned k, int unsigned v);
    return (1 << k) - 2 + v;
  endfunction

  // IPv4 long banks, bank b holds /(25 + b)
  localparam int unsigned V4_BANKS = 8;
  localparam int unsigned V4_BANK_FIRST_LEN = 25;
  localparam int unsigned BUCKET_WAYS = 4;
  localparam int unsigned STASH_DEPTH = 16;
  localparam int unsigned STASH_IDX_W = 4;
  localparam int unsigned BANK_IDX_MAX_W = 16;
  localparam int unsigned MAX_CUCKOO_MOVES = 4;

  // Field width of the bank entries registers
  localparam int unsigned BANK_ENTRIES_W = 17;

  typedef struct packed {
    logic                valid;
    logic [V4_KEY_W-1:0] key;
    logic [NH_W-1:0]     nh;
  } v4_entry_t;

  localparam int unsigned V4_ENTRY_W = $bits(v4_entry_t);
  localparam int unsigned V4_BUCKET_W = BUCKET_WAYS * V4_ENTRY_W;

  typedef v4_entry_t [BUCKET_WAYS-1:0] v4_bucket_t;

  // Trie level and node position that carry the hash bit of bank b
  function automatic int unsigned v4_hang_len(int unsigned bank);
    return 2 * 24 + 1 - (V4_BANK_FIRST_LEN + bank);
  endfunction

  // IPv6 long banks, bank b holds /(49 + b) and hangs off part two. An entry
  // keeps the first 64 address bits.
  localparam int unsigned V6_BANKS = 16;
  localparam int unsigned V6_BANK_FIRST_LEN = 49;
  localparam int unsigned V6_BANK_KEY_W = 64;

  typedef struct packed {
    logic                     valid;
    logic [V6_BANK_KEY_W-1:0] key;
    logic [NH_W-1:0]          nh;
  } v6_entry_t;

  localparam int unsigned V6_ENTRY_W = $bits(v6_entry_t);

  function automatic int unsigned v6_hang_len(int unsigned bank);
    return 2 * 48 + 1 - (V6_BANK_FIRST_LEN + bank);
  endfunction

  // Root hash, one entry per /32 that has a longer prefix below it. It points
  // to the QL1 node and lists up to four link lengths (0 for a free slot).
  localparam int unsigned ROOT_KEY_W = 32;
  localparam int unsigned ROOT_DATA_W = CHILD_PTR_W + LINK_SLOTS * LEN_W;

  typedef struct packed {
    logic [CHILD_PTR_W-1:0]           ql1_ptr;
    logic [LINK_SLOTS-1:0][LEN_W-1:0] link_len;
  } root_data_t;

  typedef struct packed {
    logic                  valid;
    logic [ROOT_KEY_W-1:0] key;
    root_data_t            data;
  } root_entry_t;

  localparam int unsigned ROOT_ENTRY_W = $bits(root_entry_t);

  // Link banks, bank j holds the prefixes longer than /64 whose length is in
  // link slot j of their /32. The matched key is the whole masked address
  // followed by the length.
  localparam int unsigned LINK_FIRST_LEN = 65;
  localparam int unsigned LINK_KEY_W = KEY_W + LEN_W;

  typedef struct packed {
    logic                  valid;
    logic [LINK_KEY_W-1:0] key;
    logic [NH_W-1:0]       nh;
  } link_entry_t;

  localparam int unsigned LINK_ENTRY_W = $bits(link_entry_t);

  // Bank numbering of the occupancy ports in plm_ds: IPv4, IPv6, root, link
  localparam int unsigned DS_BANK_V6_BASE = V4_BANKS;
  localparam int unsigned DS_BANK_ROOT = DS_BANK_V6_BASE + V6_BANKS;
  localparam int unsigned DS_BANK_LINK_BASE = DS_BANK_ROOT + 1;
  localparam int unsigned DS_BANK_COUNT = DS_BANK_LINK_BASE + LINK_SLOTS;

  // Part two starts below the first 32 bits
  localparam int unsigned PART2_BASE_LEN = 32;
  localparam int unsigned PART_LEVELS = 4;

  // Bank groups, each with its own H3 rows. The IPv4 rows come first, so the
  // IPv4 hashes are those of plm_v4.
  localparam int unsigned GROUP_V4 = 0;
  localparam int unsigned GROUP_V6 = 1;
  localparam int unsigned GROUP_ROOT = 2;
  localparam int unsigned GROUP_LINK = 3;

  localparam int unsigned H3_V4_BASE = 0;
  localparam int unsigned H3_V6_BASE = H3_V4_BASE + V4_BANKS * 2 * V4_KEY_W;
  localparam int unsigned H3_ROOT_BASE = H3_V6_BASE + V6_BANKS * 2 * V6_BANK_KEY_W;
  localparam int unsigned H3_LINK_BASE = H3_ROOT_BASE + 2 * ROOT_KEY_W;

  // Hash bank index (H3): every key bit owns a 16-bit row, and the index is
  // the low bits of the XOR of the rows of the set bits.
  localparam int unsigned H3_ROWS = H3_LINK_BASE + LINK_SLOTS * 2 * LINK_KEY_W;

  // Index widths of the full-size sub-tables, which the rows are built for
  localparam int unsigned H3_V4_INDEX_W = 9;
  localparam int unsigned H3_V6_INDEX_W = 8;
  localparam int unsigned H3_ROOT_INDEX_W = 12;
  localparam int unsigned H3_LINK_INDEX_W = 8;

  typedef logic [H3_ROWS-1:0][BANK_IDX_MAX_W-1:0] h3_table_t;

  // Row of key bit i (bit 0 is the last key bit) of bank b, sub-table s
  function automatic int unsigned h3_row(int unsigned group, int unsigned bank, int unsigned sub,
                                         int unsigned bit_index);
    unique case (group)
      GROUP_V6:   return H3_V6_BASE + (bank * 2 + sub) * V6_BANK_KEY_W + bit_index;
      GROUP_ROOT: return H3_ROOT_BASE + sub * ROOT_KEY_W + bit_index;
      GROUP_LINK: return H3_LINK_BASE + (bank * 2 + sub) * LINK_KEY_W + bit_index;
      default:    return H3_V4_BASE + (bank * 2 + sub) * V4_KEY_W + bit_index;
    endcase
  endfunction

  function automatic logic [31:0] xorshift32(logic [31:0] state);
    logic [31:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  function automatic int unsigned h3_index_w(int unsigned group);
    unique case (group)
      GROUP_V6:   return H3_V6_INDEX_W;
      GROUP_ROOT: return H3_ROOT_INDEX_W;
      GROUP_LINK: return H3_LINK_INDEX_W;
      default:    return H3_V4_INDEX_W;
    endcase
  endfunction

  function automatic int unsigned h3_key_bits(int unsigned group);
    unique case (group)
      GROUP_V6:   return V6_BANK_KEY_W;
      GROUP_ROOT: return ROOT_KEY_W;
      GROUP_LINK: return LINK_KEY_W;
      default:    return V4_KEY_W;
    endcase
  endfunction

  function automatic int unsigned h3_sub_tables(int unsigned group);
    unique case (group)
      GROUP_V6:   return V6_BANKS * 2;
      GROUP_ROOT: return 2;
      GROUP_LINK: return LINK_SLOTS * 2;
      default:    return V4_BANKS * 2;
    endcase
  endfunction

  // Primitive polynomial of degree h3_index_w, top term left out. The two
  // sub-tables of a bank use different ones.
  function automatic logic [BANK_IDX_MAX_W-1:0] h3_poly(int unsigned group, int unsigned sub);
    int unsigned width;
    width = h3_index_w(group);
    unique case (width)
      8:       return (sub == 0) ? 16'h001d : 16'h002b;
      9:       return (sub == 0) ? 16'h0011 : 16'h001b;
      default: return (sub == 0) ? 16'h0053 : 16'h0069;
    endcase
  endfunction

  // In sub-table s the index bits of key bit i are a_s^(i + c) in GF(2^w), for
  // a random start c per sub-table, and the bits above w are random. Any w
  // consecutive key bits then give independent index bits, and any 2w give
  // independent index pairs of the two sub-tables, so the prefixes of one
  // block that differ only in their last bits fill every bucket evenly. Rows
  // drawn at random fall short of this for some runs of bits, and a block of
  // routes of one length then reaches only part of its bank.
  function automatic h3_table_t h3_build();
    h3_table_t table_out;
    logic [31:0] state;
    logic [BANK_IDX_MAX_W-1:0] index_mask;
    logic [BANK_IDX_MAX_W-1:0] power;
    logic carry;
    state = 32'h9e37_79b9;
    for (int unsigned group = GROUP_V4; group <= GROUP_LINK; group++) begin
      index_mask = BANK_IDX_MAX_W'((1 << h3_index_w(group)) - 1);
      for (int unsigned table_index = 0; table_index < h3_sub_tables(group); table_index++) begin
        state = xorshift32(state);
        power = state[31:16] & index_mask;
        if (power == '0) power = 1;
        for (int unsigned bit_index = 0; bit_index < h3_key_bits(group); bit_index++) begin
          state = xorshift32(state);
          table_out[h3_row(group, table_index/2, table_index%2, bit_index)] =
              (state[31:16] & ~index_mask) | power;
          carry = power[h3_index_w(group)-1];
          power = (power << 1) & index_mask;
          if (carry) power = power ^ h3_poly(group, table_index % 2);
        end
      end
    end
    return table_out;
  endfunction

  localparam h3_table_t H3_TABLE = h3_build();

  // Hash of an entry key of any group, given in the low bits of a link-wide
  // key. Key bits beyond the prefix length must be zero.
  function automatic logic [BANK_IDX_MAX_W-1:0] bank_hash(int unsigned group, int unsigned bank,
                                                          int unsigned sub, int unsigned key_bits,
                                                          logic [LINK_KEY_W-1:0] key);
    logic [BANK_IDX_MAX_W-1:0] hash;
    hash = '0;
    for (int unsigned i = 0; i < key_bits; i++) begin
      if (key[i]) hash = hash ^ H3_TABLE[h3_row(group, bank, sub, i)];
    end
    return hash;
  endfunction

  // Address bits past len cleared, for a 128-bit key
  function automatic logic [KEY_W-1:0] key_mask(logic [KEY_W-1:0] key, int unsigned len);
    logic [KEY_W-1:0] mask;
    mask = (len == 0) ? '0 : ~({KEY_W{1'b1}} >> len);
    return key & mask;
  endfunction

  // Key bits beyond the bank length must be zero on entry
  function automatic logic [BANK_IDX_MAX_W-1:0] v4_bank_hash(int unsigned bank, int unsigned sub,
                                                             logic [V4_KEY_W-1:0] key);
    logic [BANK_IDX_MAX_W-1:0] hash;
    hash = '0;
    for (int unsigned i = 0; i < V4_KEY_W; i++) begin
      if (key[i]) hash = hash ^ H3_TABLE[(bank*2+sub)*V4_KEY_W+i];
    end
    return hash;
  endfunction

  function automatic logic [V4_KEY_W-1:0] v4_mask(logic [V4_KEY_W-1:0] key, int unsigned len);
    logic [V4_KEY_W-1:0] mask;
    mask = (len == 0) ? '0 : ~(32'hffff_ffff >> len);
    return key & mask;
  endfunction

  // Commands and completions
  typedef enum logic [2:0] {
    OP_NOP    = 3'd0,
    OP_INSERT = 3'd1,
    OP_DELETE = 3'd2,
    OP_MODIFY = 3'd3
  } opcode_e;

  typedef enum logic [2:0] {
    ST_OK        = 3'd0,
    ST_EXISTS    = 3'd1,
    ST_NOT_FOUND = 3'd2,
    ST_NO_SPACE  = 3'd3,
    ST_BANK_FULL = 3'd4,
    ST_LINK_FULL = 3'd5,
    ST_BAD_CMD   = 3'd6
  } status_e;

  localparam int unsigned FAMILY_V4 = 0;
  localparam int unsigned FAMILY_V6 = 1;

  typedef struct packed {
    logic [2:0]           opcode;
    logic                 family;
    logic [LEN_W-1:0]     len;
    logic [KEY_W-1:0]     prefix;
    logic [NH_W-1:0]      nh;
    logic [CMD_TAG_W-1:0] tag;
  } cmd_t;

  typedef struct packed {
    status_e              status;
    logic [CMD_TAG_W-1:0] tag;
  } cpl_t;

  // Lookup record and candidates
  typedef struct packed {
    logic             valid;
    logic             family;
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
    logic [KEY_W-1:0] key;
  } lookup_t;

  typedef logic [V4_BANKS-1:0][1:0][BANK_IDX_MAX_W-1:0] v4_hashes_t;

  // Key hashes of an IPv6 lookup that do not depend on the table. The link
  // hashes cover only the first 64 address bits; the probe adds the rest once
  // the root entry has given the link lengths.
  typedef struct packed {
    logic [V6_BANKS-1:0][1:0][BANK_IDX_MAX_W-1:0]   bank;
    logic [1:0][BANK_IDX_MAX_W-1:0]                 root;
    logic [LINK_SLOTS-1:0][1:0][BANK_IDX_MAX_W-1:0] link_head;
  } v6_hashes_t;

  typedef struct packed {
    logic             hit;
    logic [LEN_W-1:0] len;
    logic [NH_W-1:0]  nh;
  } cand_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             hit;
    logic [NH_W-1:0]  nh;
    logic [LEN_W-1:0] len;
  } response_t;

  // RAM latency, in advances from the issue stage to the stage where the word
  // sits in the RAM's output registers. Tiled RAMs above RAM_DIRECT_MACROS
  // macros register their request per row group and take 3, and PL1 takes 3 because
  // its address comes straight from the segment word. Every other lookup RAM
  // takes 2, so that its word is held once. The values follow the full-size
  // depths, so a reduced build keeps the product schedule.
  localparam int unsigned RAM_MACRO_DEPTH = 2048;
  localparam int unsigned RAM_MACRO_WIDTH = 39;
  localparam int unsigned RAM_FLOP_BITS = 4096;
  localparam int unsigned RAM_DIRECT_MACROS = 64;

  // Rows per output register group, a power of two. A build may set a smaller
  // group so that a reduced-depth testbench still has several groups.
`ifdef PLM_RAM_GROUP_ROWS
  localparam int unsigned RAM_GROUP_ROWS = `PLM_RAM_GROUP_ROWS;
`else
  localparam int unsigned RAM_GROUP_ROWS = 8;
`endif

  function automatic int unsigned ram_rows(int unsigned depth);
    return (depth + RAM_MACRO_DEPTH - 1) / RAM_MACRO_DEPTH;
  endfunction

  function automatic bit ram_tiled(int unsigned depth, int unsigned width);
    return depth * width > RAM_FLOP_BITS;
  endfunction

  function automatic int unsigned ram_macros(int unsigned depth, int unsigned width);
    return ram_rows(depth) * ((width + RAM_MACRO_WIDTH - 1) / RAM_MACRO_WIDTH);
  endfunction

  // Lowest latency a RAM of this size may be built with. Above
  // RAM_DIRECT_MACROS macros the request must be registered per row group.
  function automatic int unsigned ram_min_latency(int unsigned depth, int unsigned width);
    return (ram_tiled(depth, width) && ram_macros(depth, width) > RAM_DIRECT_MACROS) ? 3 : 1;
  endfunction

  localparam int unsigned LAT_BANK = 2;
  localparam int unsigned LAT_SEG = 2;
  localparam int unsigned LAT_PL1 = 3;
  localparam int unsigned LAT_PL2 = 3;
  localparam int unsigned LAT_PL3 = 2;
  localparam int unsigned LAT_PL4 = 2;
  localparam int unsigned LAT_QL1 = 2;
  localparam int unsigned LAT_QL2 = 3;
  localparam int unsigned LAT_QL3 = 3;
  localparam int unsigned LAT_QL4 = 3;
  localparam int unsigned LAT_RESULT = 3;

  // A trie level takes its RAM latency, a mask stage and an add stage
  localparam int unsigned LEVEL_EXTRA = 2;

  // A bank's hit is valid four stages after its issue
  localparam int unsigned BANK_STAGES = LAT_BANK + 2;

  // plm_v4 schedule, in advances after the acceptance cycle
  localparam int unsigned ST_SEG_ISSUE = 1;
  localparam int unsigned ST_PL1_ISSUE = ST_SEG_ISSUE + LAT_SEG;
  localparam int unsigned ST_PL2_ISSUE = ST_PL1_ISSUE + LAT_PL1 + LEVEL_EXTRA;
  localparam int unsigned ST_BANK_HI_ISSUE = ST_PL1_ISSUE + LAT_PL1 + 1;
  localparam int unsigned ST_BANK_LO_ISSUE = ST_PL2_ISSUE + LAT_PL2 + 1;
  localparam int unsigned ST_RESULT_ISSUE = ST_PL2_ISSUE + LAT_PL2 + LEVEL_EXTRA;
  localparam int unsigned ST_RESOLVE = ST_RESULT_ISSUE + LAT_RESULT + 1;
  localparam int unsigned ST_PUSH = ST_RESOLVE + 1;

  // plm_ds schedule. Part one runs PL1 to PL4 and part two QL1 to QL4 from the
  // root entry, in parallel. Each IPv6 bank group issues when the hash bits of
  // its QL level are ready. IPv4 lookups take the same stages, so both
  // families leave at the same depth.
  localparam int unsigned DS_ST_ROOT_ISSUE = 2;
  localparam int unsigned DS_ST_PL3_ISSUE = ST_PL2_ISSUE + LAT_PL2 + LEVEL_EXTRA;
  localparam int unsigned DS_ST_PL4_ISSUE = DS_ST_PL3_ISSUE + LAT_PL3 + LEVEL_EXTRA;
  localparam int unsigned DS_ST_QL1_ISSUE = DS_ST_ROOT_ISSUE + BANK_STAGES;
  localparam int unsigned DS_ST_QL2_ISSUE = DS_ST_QL1_ISSUE + LAT_QL1 + LEVEL_EXTRA;
  localparam int unsigned DS_ST_QL3_ISSUE = DS_ST_QL2_ISSUE + LAT_QL2 + LEVEL_EXTRA;
  localparam int unsigned DS_ST_QL4_ISSUE = DS_ST_QL3_ISSUE + LAT_QL3 + LEVEL_EXTRA;
  localparam int unsigned DS_ST_LINK_ISSUE = DS_ST_QL1_ISSUE + 1;
  localparam int unsigned DS_ST_RESULT_ISSUE = DS_ST_QL4_ISSUE + LAT_QL4 + LEVEL_EXTRA;
  localparam int unsigned DS_ST_RESOLVE = DS_ST_RESULT_ISSUE + LAT_RESULT + 1;
  localparam int unsigned DS_ST_PUSH = DS_ST_RESOLVE + 1;

  // QL1 to QL4 by level number
  function automatic int unsigned ds_ql_latency(int unsigned level);
    case (level)
      0: return LAT_QL1;
      1: return LAT_QL2;
      2: return LAT_QL3;
      default: return LAT_QL4;
    endcase
  endfunction

  function automatic int unsigned ds_ql_issue(int unsigned level);
    case (level)
      0: return DS_ST_QL1_ISSUE;
      1: return DS_ST_QL2_ISSUE;
      2: return DS_ST_QL3_ISSUE;
      default: return DS_ST_QL4_ISSUE;
    endcase
  endfunction

  // IPv6 bank b hangs off level QL(4 - b / 4) and issues once that level's
  // hash bits are registered
  function automatic int unsigned ds_v6_bank_issue(int unsigned bank);
    int unsigned level;
    level = PART_LEVELS - 1 - bank / 4;
    return ds_ql_issue(level) + ds_ql_latency(level) + 1;
  endfunction

  function automatic int unsigned st_result_issue(bit dual_stack);
    return dual_stack ? DS_ST_RESULT_ISSUE : ST_RESULT_ISSUE;
  endfunction

  function automatic int unsigned st_resolve(bit dual_stack);
    return dual_stack ? DS_ST_RESOLVE : ST_RESOLVE;
  endfunction

  function automatic int unsigned st_push(bit dual_stack);
    return dual_stack ? DS_ST_PUSH : ST_PUSH;
  endfunction

  // Node and result RAMs, as numbered by the allocator and the occupancy ports
  localparam int unsigned RAM_CODE_W = 4;
  localparam logic [RAM_CODE_W-1:0] RAM_PL1 = 4'd0;
  localparam logic [RAM_CODE_W-1:0] RAM_PL2 = 4'd1;
  localparam logic [RAM_CODE_W-1:0] RAM_RESULT = 4'd2;
  localparam logic [RAM_CODE_W-1:0] RAM_PL3 = 4'd3;
  localparam logic [RAM_CODE_W-1:0] RAM_PL4 = 4'd4;
  localparam logic [RAM_CODE_W-1:0] RAM_QL1 = 4'd5;
  localparam logic [RAM_CODE_W-1:0] RAM_QL2 = 4'd6;
  localparam logic [RAM_CODE_W-1:0] RAM_QL3 = 4'd7;
  localparam logic [RAM_CODE_W-1:0] RAM_QL4 = 4'd8;
  // Latency of a node or result RAM, which is also how many advances after
  // its slot a slot read returns
  function automatic int unsigned ram_code_latency(logic [RAM_CODE_W-1:0] code);
    case (code)
      RAM_PL1: return LAT_PL1;
      RAM_PL2: return LAT_PL2;
      RAM_RESULT: return LAT_RESULT;
      RAM_PL3: return LAT_PL3;
      RAM_PL4: return LAT_PL4;
      RAM_QL1: return LAT_QL1;
      RAM_QL2: return LAT_QL2;
      RAM_QL3: return LAT_QL3;
      default: return LAT_QL4;
    endcase
  endfunction

  localparam int unsigned V4_POOLS = 3;
  localparam int unsigned DS_POOLS = 9;

  // The update bubble enters at slot phase 3 and sits in stage s at phase (s + 3) mod 4
  localparam logic [1:0] SLOT_ACCEPT_PHASE = 2'd3;

  function automatic logic [1:0] slot_phase(int unsigned stage);
    return 2'((stage + 3) % 4);
  endfunction

endpackage
