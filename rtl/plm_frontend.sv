// Lookup front end and pipeline control.
// We register the output ready (response ready high or no response waiting) as
// the pipeline advance and step a two-bit slot phase with it. The output-ready
// term and the next phase also load a copy of both registers in every other
// unit (plm_pipe_copy), so every unit sees the same freeze and the same update
// slot, and only a refused response freezes. A request is taken in three
// advancing cycles of four, numbered and loaded into stage 1, and the bank
// hashes of its key are ready one stage later.
module plm_frontend
  import plm_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            req_valid,
    output logic                            req_ready,
    input  logic                [KEY_W-1:0] req_key,
    input  logic                            req_family,
    input  logic                [TAG_W-1:0] req_tag,
    input  logic                            resp_valid,
    input  logic                            resp_ready,
           plm_pipe_if.frontend             pipe,
           plm_lookup_if.source             lookup
);

  logic output_ready;
  logic advance_q;
  logic [1:0] next_phase;
  logic [1:0] phase_q;
  logic [SEQ_W-1:0] accept_count_q;
  logic accepted;

  logic stage1_valid_q;
  logic stage1_family_q;
  logic [SEQ_W-1:0] stage1_seq_q;
  logic [TAG_W-1:0] stage1_tag_q;
  logic [KEY_W-1:0] stage1_key_q;
  logic [V4_KEY_W-1:0] stage1_address;
  v4_hashes_t hashes_next;
  v4_hashes_t hashes2_q;

  // Key bits that feed every hash output bit
  typedef logic [V4_BANKS-1:0][1:0][BANK_IDX_MAX_W-1:0][V4_KEY_W-1:0] h3_taps_t;

  function automatic h3_taps_t h3_taps();
    h3_taps_t taps;
    for (int unsigned bank = 0; bank < V4_BANKS; bank++) begin
      for (int unsigned sub = 0; sub < 2; sub++) begin
        for (int unsigned hash_bit = 0; hash_bit < BANK_IDX_MAX_W; hash_bit++) begin
          for (int unsigned i = 0; i < V4_KEY_W; i++) begin
            taps[bank][sub][hash_bit][i] = H3_TABLE[(bank*2+sub)*V4_KEY_W+i][hash_bit] &&
                (i >= V4_KEY_W - (V4_BANK_FIRST_LEN + bank));
          end
        end
      end
    end
    return taps;
  endfunction

  localparam h3_taps_t H3_TAPS = h3_taps();

  // Pipeline control
  // A bubble at the head of the output buffer counts as taken. Waiting for
  // resp_ready there would hang a sink that raises ready only after valid.
  assign output_ready = resp_ready || !resp_valid;
  assign next_phase = advance_q ? phase_q + 1'b1 : phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
      phase_q   <= '0;
    end else begin
      advance_q <= output_ready;
      phase_q   <= next_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) accept_count_q <= '0;
    else if (advance_q) accept_count_q <= accept_count_q + SEQ_W'(accepted);
  end

  // Reset is part of the gate because advance_q still holds its old value in
  // the first reset cycle, and no request may be taken there.
  assign req_ready = rst_n && advance_q && phase_q != SLOT_ACCEPT_PHASE && !pipe.init_busy;
  assign accepted  = req_valid && req_ready;

  // Stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else if (advance_q) begin
      stage1_valid_q <= accepted;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) begin
      stage1_family_q <= req_family;
      stage1_seq_q <= accept_count_q;
      stage1_tag_q <= req_tag;
      stage1_key_q <= req_key;
    end
  end

  // Bank hashes as constant XOR trees
  assign stage1_address = stage1_key_q[KEY_W-1-:V4_KEY_W];

  for (genvar bank = 0; bank < V4_BANKS; bank++) begin : g_bank
    for (genvar sub = 0; sub < 2; sub++) begin : g_sub
      for (genvar hash_bit = 0; hash_bit < BANK_IDX_MAX_W; hash_bit++) begin : g_bit
        assign hashes_next[bank][sub][hash_bit] = ^(stage1_address & H3_TAPS[bank][sub][hash_bit]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance_q) hashes2_q <= hashes_next;
  end

  // Outputs
  assign pipe.output_ready = output_ready;
  assign pipe.next_phase = next_phase;
  assign pipe.advance = advance_q;
  assign pipe.phase = phase_q;
  assign pipe.accept_count = accept_count_q;

  assign lookup.stage1 = '{
          valid: stage1_valid_q,
          family: stage1_family_q,
          seq: stage1_seq_q,
          tag: stage1_tag_q,
          key: stage1_key_q
      };

  assign lookup.hashes2 = hashes2_q;

endmodule
