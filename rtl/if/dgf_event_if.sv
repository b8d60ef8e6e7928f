// performance events, one-cycle pulses counted by the hpm counters
interface dgf_event_if;
  logic icache_miss;
  logic itlb_miss;
  logic dcache_miss;
  logic dtlb_miss;
  logic l2_miss;
  logic load_replay;
  logic dispatch_stall;
  logic fetch_stall;

  modport fetch(output fetch_stall);
  modport icache(output icache_miss, output itlb_miss);
  modport dcache(output dcache_miss);
  modport lsu(output dtlb_miss, output load_replay);
  modport l2(output l2_miss);
  modport dispatch(output dispatch_stall);
  modport rob(
      input icache_miss,
      input itlb_miss,
      input dcache_miss,
      input dtlb_miss,
      input l2_miss,
      input load_replay,
      input dispatch_stall,
      input fetch_stall
  );
endinterface
