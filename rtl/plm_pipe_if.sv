// Pipeline control shared by every unit
interface plm_pipe_if;
  import plm_pkg::*;

  logic             output_ready;
  logic             advance;
  logic [1:0]       phase;
  logic             init_busy;
  logic [SEQ_W-1:0] accept_count;
  logic [SEQ_W-1:0] retire_count;

  modport frontend(
      output output_ready,
      output advance,
      output phase,
      output accept_count,
      input init_busy
  );

  modport copy(output advance, output phase);

  modport stage(input advance, input phase, input init_busy);

  modport resolver(input advance, output retire_count);

  modport engine(
      input advance,
      input phase,
      input accept_count,
      input retire_count,
      output init_busy
  );

  modport allocator(input advance, input accept_count, input retire_count);

  modport monitor(
      input output_ready,
      input advance,
      input phase,
      input init_busy,
      input accept_count,
      input retire_count
  );
endinterface
