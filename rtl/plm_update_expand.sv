// Expansion unit for /0 to /16 prefixes. A command first reads our private
// copy (the stored lengths of the segment and the sixteen /0 to /15 next-hop
// tables) to check existence and to find the covering prefix in one read. The
// run then scans the 2^(16-L) entries of the range four at a time, one length
// word per advancing cycle, and writes each entry that changes through the
// segment slot port. A word is written back once, after its last entry went out.
// In plm_ds the segment and our private copy have one half per family, picked
// by the top address bit.
module plm_update_expand
  import plm_pkg::*;
#(
    parameter bit DUAL_STACK = 1'b0
) (
    input  logic                clk,
    input  logic                rst_n,
           plm_pipe_if.stage    pipe,
           plm_short_op_if.unit op,
           plm_mem_if.master    prefix_port,
    output logic                sweep_busy
);

  localparam int unsigned SHORT_LENS = SEG_BITS;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_ADDR_W = SEG_BITS - LANE_W;
  localparam int unsigned WORD_COUNT_W = WORD_ADDR_W + 1;
  localparam int unsigned PORT_ADDR_W = SEG_BITS + int'(DUAL_STACK);
  localparam int unsigned LEN_ADDR_W = PORT_ADDR_W - LANE_W;

  typedef struct packed {
    logic                 valid;
    logic [SEG_LEN_W-1:0] len;
  } stored_len_t;

  typedef stored_len_t [LANES-1:0] len_word_t;

  typedef struct packed {
    logic            valid;
    logic [NH_W-1:0] nh;
  } short_entry_t;

  typedef enum logic [2:0] {
    S_SWEEP,
    S_IDLE,
    S_LOOKUP,
    S_CHECK,
    S_DECIDE,
    S_RUN,
    S_DONE
  } state_e;

  state_e                          state_q;
  logic                            sweep_busy_q;
  logic         [             2:0] opcode_q;
  logic         [   SEG_LEN_W-1:0] len_q;
  logic                            family_q;
  logic         [    SEG_BITS-1:0] segment_q;
  logic         [        NH_W-1:0] nh_q;
  logic                            present_q;
  seg_prefix_t                     covering_q;
  seg_prefix_t                     run_word_q;
  stored_len_t                     run_len_q;
  status_e                         status_q;
  logic                            done_q;

  // Scan state
  logic         [       LANES-1:0] lane_mask_q;
  logic         [  LEN_ADDR_W-1:0] scan_word_q;
  logic         [WORD_COUNT_W-1:0] scan_left_q;
  logic                            have_word_q;
  logic         [  LEN_ADDR_W-1:0] word_addr_q;
  logic         [       LANES-1:0] handled_q;

  // Segment port registers
  logic                            port_req_q;
  logic         [ PORT_ADDR_W-1:0] port_addr_q;
  seg_prefix_t                     port_wdata_q;

  // Private RAM read data
  logic         [  LEN_ADDR_W-1:0] own_word;
  len_word_t                       len_rdata;
  stored_len_t                     own_len;
  short_entry_t                    short_rdata   [SHORT_LENS];

  logic                            port_accept;
  logic                            port_free;
  logic         [       LANES-1:0] lane_need;
  logic         [      LANE_W-1:0] first_lane;
  logic                            issue_write;
  logic         [       LANES-1:0] written;
  logic                            retire;
  len_word_t                       written_word;
  logic                            private_write;
  logic                            issue_read;
  logic                            run_finished;
  logic                            decide_ok;
  status_e                         decide_status;
  logic                            present;
  seg_prefix_t                     covering;

  assign prefix_port.req = port_req_q;
  assign prefix_port.write = 1'b1;
  assign prefix_port.addr = port_addr_q;
  assign prefix_port.wdata = port_wdata_q;

  assign sweep_busy = sweep_busy_q;
  assign op.done = done_q;
  assign op.status = status_q;

  // The engine answers the tag itself, we never read the segment, and plm_v4
  // has one family
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{family_q, op.cmd.tag, prefix_port.rvalid, prefix_port.rdata};
  // verilator lint_on UNUSEDSIGNAL

  if (DUAL_STACK) begin : g_family
    assign own_word = {family_q, segment_q[SEG_BITS-1:LANE_W]};
  end else begin : g_one_family
    assign own_word = segment_q[SEG_BITS-1:LANE_W];
  end

  assign port_accept = prefix_port.slot && port_req_q;
  assign port_free = !port_req_q || prefix_port.slot;

  // Existence and covering prefix
  assign own_len = len_rdata[segment_q[LANE_W-1:0]];

  always_comb begin
    present  = (len_q == SEG_LEN_W'(SEG_BITS)) ? own_len.valid && own_len.len == len_q : 1'b0;
    covering = '0;
    for (int unsigned k = 0; k < SHORT_LENS; k++) begin
      if (len_q == SEG_LEN_W'(k)) present = short_rdata[k].valid;
      if (SEG_LEN_W'(k) < len_q && short_rdata[k].valid) begin
        covering.valid = 1'b1;
        covering.len = SEG_LEN_W'(k);
        covering.nh = short_rdata[k].nh;
      end
    end
  end

  always_comb begin
    decide_status = ST_OK;
    unique case (opcode_q)
      OP_INSERT: if (present_q) decide_status = ST_EXISTS;
      OP_DELETE, OP_MODIFY: if (!present_q) decide_status = ST_NOT_FOUND;
      default: decide_status = ST_BAD_CMD;
    endcase
  end

  assign decide_ok = state_q == S_DECIDE && decide_status == ST_OK;

  // Run step over the word on the length RAM output
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (opcode_q == OP_INSERT)
        lane_need[lane] = !len_rdata[lane].valid || len_rdata[lane].len < len_q;
      else lane_need[lane] = len_rdata[lane].valid && len_rdata[lane].len == len_q;
    end
    lane_need  = lane_need & lane_mask_q & ~handled_q;

    first_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_need[lane]) first_lane = LANE_W'(lane);
    end
  end

  assign issue_write = state_q == S_RUN && have_word_q && lane_need != '0 && port_free;
  assign written = handled_q | (issue_write ? LANES'(1) << first_lane : '0);
  assign retire = state_q == S_RUN && have_word_q && (lane_need & ~written) == '0;
  assign private_write = retire && written != '0 && opcode_q != OP_MODIFY;
  assign issue_read = state_q == S_RUN && scan_left_q != '0 && (!have_word_q || retire)
      && !private_write;
  assign run_finished = state_q == S_RUN && scan_left_q == '0 && !have_word_q && !port_req_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      written_word[lane] = written[lane] ? run_len_q : len_rdata[lane];
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_SWEEP;
      sweep_busy_q <= 1'b1;
      opcode_q <= '0;
      len_q <= '0;
      family_q <= 1'b0;
      segment_q <= '0;
      nh_q <= '0;
      present_q <= 1'b0;
      covering_q <= '0;
      run_word_q <= '0;
      run_len_q <= '0;
      status_q <= ST_OK;
      done_q <= 1'b0;
      lane_mask_q <= '0;
      scan_word_q <= '0;
      scan_left_q <= '0;
      have_word_q <= 1'b0;
      word_addr_q <= '0;
      handled_q <= '0;
      port_req_q <= 1'b1;
      port_addr_q <= '0;
      port_wdata_q <= '0;
    end else if (pipe.advance) begin
      done_q <= 1'b0;

      unique case (state_q)
        S_SWEEP: begin
          if (port_accept) begin
            if (port_addr_q == '1) begin
              port_req_q <= 1'b0;
              sweep_busy_q <= 1'b0;
              state_q <= S_IDLE;
            end else begin
              port_addr_q <= port_addr_q + 1'b1;
            end
          end
        end

        S_IDLE: begin
          if (op.req) begin
            opcode_q <= op.cmd.opcode;
            len_q <= SEG_LEN_W'(op.cmd.len);
            family_q <= op.cmd.family;
            segment_q <= op.cmd.prefix[KEY_W-1-:SEG_BITS];
            nh_q <= op.cmd.nh;
            state_q <= S_LOOKUP;
          end
        end

        S_LOOKUP: state_q <= S_CHECK;

        S_CHECK: begin
          present_q <= present;
          covering_q <= covering;
          state_q <= S_DECIDE;
        end

        S_DECIDE: begin
          if (decide_ok) begin
            if (opcode_q == OP_DELETE) begin
              run_word_q <= covering_q;
              run_len_q  <= '{valid: covering_q.valid, len: covering_q.len};
            end else begin
              run_word_q <= '{valid: 1'b1, len: len_q, nh: nh_q};
              run_len_q  <= '{valid: 1'b1, len: len_q};
            end
            // Ranges shorter than a word use only some lanes of one word
            if (len_q > SEG_LEN_W'(WORD_ADDR_W)) begin
              scan_left_q <= WORD_COUNT_W'(1);
              for (int lane = 0; lane < LANES; lane++) begin
                lane_mask_q[lane] <= (LANE_W'(lane) >> (SEG_LEN_W'(SEG_BITS) - len_q))
                    == (segment_q[LANE_W-1:0] >> (SEG_LEN_W'(SEG_BITS) - len_q));
              end
            end else begin
              scan_left_q <= WORD_COUNT_W'(1) << (SEG_LEN_W'(WORD_ADDR_W) - len_q);
              lane_mask_q <= '1;
            end
            scan_word_q <= own_word;
            have_word_q <= 1'b0;
            handled_q <= '0;
            state_q <= S_RUN;
          end else begin
            status_q <= decide_status;
            done_q   <= 1'b1;
            state_q  <= S_DONE;
          end
        end

        S_RUN: begin
          if (issue_write) begin
            port_req_q   <= 1'b1;
            port_addr_q  <= {word_addr_q, first_lane};
            port_wdata_q <= run_word_q;
          end else if (port_accept) begin
            port_req_q <= 1'b0;
          end

          if (retire) handled_q <= '0;
          else handled_q <= written;

          if (issue_read) begin
            have_word_q <= 1'b1;
            word_addr_q <= scan_word_q;
            scan_word_q <= scan_word_q + 1'b1;
            scan_left_q <= scan_left_q - 1'b1;
          end else if (retire) begin
            have_word_q <= 1'b0;
          end

          if (run_finished) begin
            status_q <= ST_OK;
            done_q   <= 1'b1;
            state_q  <= S_DONE;
          end
        end

        S_DONE: state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Private stored lengths, four entries per word
  logic                       len_en;
  logic                       len_write;
  logic      [LEN_ADDR_W-1:0] len_addr;
  len_word_t                  len_wdata;

  always_comb begin
    len_en = 1'b0;
    len_write = 1'b0;
    len_addr = scan_word_q;
    len_wdata = '0;
    unique case (state_q)
      S_SWEEP: begin
        len_en = port_accept && port_addr_q[LANE_W-1:0] == '0;
        len_write = 1'b1;
        len_addr = port_addr_q[PORT_ADDR_W-1:LANE_W];
      end
      S_LOOKUP: begin
        len_en   = 1'b1;
        len_addr = own_word;
      end
      S_RUN: begin
        if (private_write) begin
          len_en = 1'b1;
          len_write = 1'b1;
          len_addr = word_addr_q;
          len_wdata = written_word;
        end else begin
          len_en = issue_read;
        end
      end
      default: ;
    endcase
  end

  plm_ram #(
      .DEPTH(1 << LEN_ADDR_W),
      .WIDTH($bits(len_word_t))
  ) u_len_ram (
      .clk  (clk),
      .rst_n  (rst_n),
      .advance_next(pipe.output_ready),
      .en   (len_en && pipe.advance),
      .write(len_write),
      .addr (len_addr),
      .wdata(len_wdata),
      .rdata(len_rdata)
  );

  // Private next hops, one RAM per length below 16 with the family on top
  for (genvar k = 0; k < SHORT_LENS; k++) begin : g_short
    localparam int unsigned INDEX_W = k + int'(DUAL_STACK);
    localparam int unsigned DEPTH = 1 << INDEX_W;
    localparam int unsigned ADDR_W = (INDEX_W > 0) ? INDEX_W : 1;

    logic                      en;
    logic                      write;
    logic         [ADDR_W-1:0] addr;
    logic         [ADDR_W-1:0] own_addr;
    logic         [ADDR_W-1:0] sweep_addr;
    logic                      sweep_hit;
    short_entry_t              wdata;

    if (DUAL_STACK && k == 0) begin : g_family_default
      assign own_addr   = family_q;
      assign sweep_addr = port_addr_q[SEG_BITS];
    end else if (DUAL_STACK) begin : g_family_indexed
      assign own_addr   = {family_q, segment_q[SEG_BITS-1-:k]};
      assign sweep_addr = {port_addr_q[SEG_BITS], port_addr_q[k-1:0]};
    end else if (k == 0) begin : g_default_route
      assign own_addr   = '0;
      assign sweep_addr = '0;
    end else begin : g_indexed
      assign own_addr   = segment_q[SEG_BITS-1-:k];
      assign sweep_addr = port_addr_q[k-1:0];
    end

    assign sweep_hit = (port_addr_q[SEG_BITS-1:0] >> k) == '0;

    always_comb begin
      en = 1'b0;
      write = 1'b0;
      addr = own_addr;
      wdata = '0;
      unique case (state_q)
        S_SWEEP: begin
          en = port_accept && sweep_hit;
          write = 1'b1;
          addr = sweep_addr;
        end
        S_LOOKUP: en = 1'b1;
        S_DECIDE: begin
          en = decide_ok && len_q == SEG_LEN_W'(k);
          write = 1'b1;
          wdata = (opcode_q == OP_DELETE) ? '0 : '{valid: 1'b1, nh: nh_q};
        end
        default:  ;
      endcase
    end

    plm_ram #(
        .DEPTH(DEPTH),
        .WIDTH($bits(short_entry_t))
    ) u_ram (
        .clk  (clk),
        .rst_n  (rst_n),
        .advance_next(pipe.output_ready),
        .en   (en && pipe.advance),
        .write(write),
        .addr (addr),
        .wdata(wdata),
        .rdata(short_rdata[k])
    );
  end

endmodule
