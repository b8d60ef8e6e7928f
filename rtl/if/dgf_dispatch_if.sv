// dispatch to the issue queues: at most two micro-ops into each queue a cycle
interface dgf_dispatch_if;
  import dgf_pkg::*;

  logic [NUM_PIPES-1:0][QUEUE_WRITES-1:0] valid;
  uop_t [NUM_PIPES-1:0][QUEUE_WRITES-1:0] uop;

  // free entries of each queue, registered
  logic [NUM_PIPES-1:0][             3:0] free;
  logic [NUM_PIPES-1:0][             3:0] used;

  modport dispatch(output valid, output uop, input free, input used);
  modport issue(input valid, input uop, output free, output used);
endinterface
