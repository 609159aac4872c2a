// Pipeline control shared by every unit
interface plm_pipe_if;
  import plm_pkg::*;

  // Terms that load every unit's copies
  logic             output_ready;
  logic [1:0]       next_phase;
  logic             init_next;

  // The unit's own copies
  logic             advance;
  logic [1:0]       phase;
  logic             init_busy;

  logic [SEQ_W-1:0] accept_count;
  logic [SEQ_W-1:0] retire_count;

  modport frontend(
      output output_ready,
      output next_phase,
      output advance,
      output phase,
      output accept_count,
      input init_busy
  );

  modport copy(output output_ready, output advance, output phase, output init_busy);

  modport stage(input output_ready, input advance, input phase, input init_busy);

  modport resolver(input advance, output retire_count);

  modport engine(
      input advance,
      input phase,
      input init_busy,
      input accept_count,
      input retire_count,
      output init_next
  );

  modport allocator(input advance, input accept_count, input retire_count);

  modport monitor(
      input output_ready,
      input next_phase,
      input init_next,
      input advance,
      input phase,
      input init_busy,
      input accept_count,
      input retire_count
  );
endinterface
