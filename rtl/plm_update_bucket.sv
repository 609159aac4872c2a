// Copy buffer of one result bucket, read out with one entry inserted or removed
module plm_update_bucket
  import plm_pkg::*;
#(
    localparam int unsigned MAX_ENTRIES = INT_BM_W + HASH_BM_W,
    localparam int unsigned ENTRY_W = $clog2(MAX_ENTRIES + 1),
    localparam int unsigned STEP_W = ENTRY_W - 1
) (
    input  logic                clk,
    input  logic                fill,
    input  logic [  STEP_W-1:0] fill_index,
    input  logic [RESULT_W-1:0] fill_word,
    input  logic                insert,
    input  logic [ ENTRY_W-1:0] edit_entry,
    input  logic [    NH_W-1:0] edit_value,
    input  logic [ ENTRY_W-1:0] new_entries,
    input  logic [  STEP_W-1:0] word_index,
    output logic [RESULT_W-1:0] word,
    output logic [  STEP_W-1:0] word_index_q
);

  logic [MAX_ENTRIES-1:0][NH_W-1:0] entries_q;
  logic [RESULT_W-1:0] edited;

  always_ff @(posedge clk) begin
    if (fill) begin
      entries_q[{fill_index, 1'b0}] <= fill_word[NH_W-1:0];
      entries_q[{fill_index, 1'b1}] <= fill_word[RESULT_W-1:NH_W];
    end
  end

  // Entries past the edit come from one place later (delete) or earlier (insert)
  always_comb begin
    edited = '0;
    for (int half = 0; half < 2; half++) begin
      logic [ENTRY_W-1:0] index;
      logic [ENTRY_W-1:0] source;
      logic [NH_W-1:0] value;
      index = {word_index, 1'(half)};
      if (index < edit_entry) source = index;
      else if (insert) source = index - ENTRY_W'(1);
      else source = index + ENTRY_W'(1);
      value = (source < ENTRY_W'(MAX_ENTRIES)) ? entries_q[source] : '0;
      if (index >= new_entries) value = '0;
      else if (insert && index == edit_entry) value = edit_value;
      edited[half*NH_W+:NH_W] = value;
    end
  end

  // The word is registered to keep the 60-way select off the port path, so it
  // follows its index by one cycle and word_index_q says which word it is.
  always_ff @(posedge clk) begin
    word         <= edited;
    word_index_q <= word_index;
  end

endmodule
