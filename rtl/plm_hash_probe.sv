// Probe stages of the eight IPv4 long banks. We carry the lookup key, its valid
// bit and the bank hashes from the front end down to the issue stage of each
// bank group (/29 to /32 in ST_BANK_HI_ISSUE, /25 to /28 in ST_BANK_LO_ISSUE).
// The high group is reduced to its longest hit as soon as it is ready and
// waits in registers for the low group, and the merged candidate waits for the
// resolve stage. In plm_ds only IPv4 lookups probe.
module plm_hash_probe
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 0,
    parameter int unsigned BANK_BUCKETS = 512
) (
    input logic clk,
    input logic rst_n,
    plm_pipe_if.stage pipe,
    plm_lookup_if.sink lookup,
    plm_gate_if.probe gate,
    plm_mem_if.ram bank_port[2*V4_BANKS],
    plm_stash_if.bank stash[V4_BANKS],
    plm_cand_if.source cand
);

  localparam int unsigned ADDR_W = $clog2(BANK_BUCKETS);
  localparam int unsigned HI_FIRST_BANK = V4_BANKS / 2;
  localparam int unsigned HI_READY = ST_BANK_HI_ISSUE + BANK_STAGES;
  localparam int unsigned LO_READY = ST_BANK_LO_ISSUE + BANK_STAGES;
  localparam int unsigned FIRST_STAGE = 2;
  localparam int unsigned KEY_LAST_STAGE = ST_BANK_LO_ISSUE + LAT_BANK;
  localparam int unsigned RESOLVE = st_resolve(DUAL_STACK);

  logic                 valid_q    [FIRST_STAGE:ST_BANK_LO_ISSUE];
  logic  [V4_KEY_W-1:0] key_q      [  FIRST_STAGE:KEY_LAST_STAGE];
  cand_t                bank_cand  [                    V4_BANKS];
  cand_t                hi_longest;
  cand_t                hi_q       [         HI_READY+1:LO_READY];
  cand_t                merged;

  if (HI_READY >= LO_READY || LO_READY > RESOLVE) begin : g_schedule_error
    $error("bank groups must be ready in the order high, low, resolve");
  end

  // Lookup valid and key
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = FIRST_STAGE; stage <= ST_BANK_LO_ISSUE; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else if (pipe.advance) begin
      valid_q[FIRST_STAGE] <= lookup.stage1.valid
          && (!DUAL_STACK || lookup.stage1.family == 1'(FAMILY_V4));
      for (int stage = FIRST_STAGE + 1; stage <= ST_BANK_LO_ISSUE; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe.advance) begin
      key_q[FIRST_STAGE] <= lookup.stage1.key[KEY_W-1-:V4_KEY_W];
      for (int stage = FIRST_STAGE + 1; stage <= KEY_LAST_STAGE; stage++) begin
        key_q[stage] <= key_q[stage-1];
      end
    end
  end

  // Banks
  for (genvar b = 0; b < V4_BANKS; b++) begin : g_bank
    localparam int unsigned ISSUE = (b >= HI_FIRST_BANK) ? ST_BANK_HI_ISSUE : ST_BANK_LO_ISSUE;
    localparam int unsigned INDEX_STAGES = ISSUE - FIRST_STAGE;
    localparam int unsigned LEN = V4_BANK_FIRST_LEN + b;

    // Bucket indices from stage 3 to the issue stage
    logic [INDEX_STAGES-1:0][1:0][ADDR_W-1:0] index_q;

    always_ff @(posedge clk) begin
      if (pipe.advance) begin
        for (int sub = 0; sub < 2; sub++) begin
          index_q[0][sub] <= lookup.hashes2[b][sub][ADDR_W-1:0];
        end
        for (int stage = 1; stage < INDEX_STAGES; stage++) begin
          index_q[stage] <= index_q[stage-1];
        end
      end
    end

    plm_hash_bank #(
        .KEY_BITS   (V4_KEY_W),
        .DATA_BITS  (NH_W),
        .BUCKETS    (BANK_BUCKETS),
        .ISSUE_STAGE(ISSUE),
        .PREFIX_LEN (LEN)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .pipe        (pipe),
        .issue_valid (valid_q[ISSUE]),
        .issue_enable(gate.enable[b]),
        .issue_index (index_q[INDEX_STAGES-1]),
        .compare_key (v4_mask(key_q[ISSUE+LAT_BANK], LEN)),
        .sub0_port   (bank_port[2*b]),
        .sub1_port   (bank_port[2*b+1]),
        .stash       (stash[b]),
        .hit         (bank_cand[b].hit),
        .data        (bank_cand[b].nh)
    );

    assign bank_cand[b].len = LEN_W'(LEN);
  end

  // High group longest hit
  always_comb begin
    hi_longest = '0;
    for (int b = HI_FIRST_BANK; b < V4_BANKS; b++) begin
      if (bank_cand[b].hit) hi_longest = bank_cand[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = HI_READY + 1; stage <= LO_READY; stage++) begin
        hi_q[stage] <= '0;
      end
    end else if (pipe.advance) begin
      hi_q[HI_READY+1] <= hi_longest;
      for (int stage = HI_READY + 2; stage <= LO_READY; stage++) begin
        hi_q[stage] <= hi_q[stage-1];
      end
    end
  end

  // Merge when the low group is ready
  always_comb begin
    merged = '0;
    for (int b = 0; b < HI_FIRST_BANK; b++) begin
      if (bank_cand[b].hit) merged = bank_cand[b];
    end
    if (hi_q[LO_READY].hit) merged = hi_q[LO_READY];
  end

  if (RESOLVE > LO_READY) begin : g_resolve_delay
    cand_t merged_q[LO_READY+1:RESOLVE];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int stage = LO_READY + 1; stage <= RESOLVE; stage++) begin
          merged_q[stage] <= '0;
        end
      end else if (pipe.advance) begin
        merged_q[LO_READY+1] <= merged;
        for (int stage = LO_READY + 2; stage <= RESOLVE; stage++) begin
          merged_q[stage] <= merged_q[stage-1];
        end
      end
    end

    assign cand.cand = merged_q[RESOLVE];
  end else begin : g_resolve_now
    assign cand.cand = merged;
  end

endmodule
