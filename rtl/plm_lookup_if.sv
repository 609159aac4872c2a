// Lookup record from the front end, with its key hashes one stage later
interface plm_lookup_if;
  import plm_pkg::*;

  lookup_t    stage1;
  v4_hashes_t hashes2;

  modport source(output stage1, output hashes2);
  modport sink(input stage1, input hashes2);
endinterface
