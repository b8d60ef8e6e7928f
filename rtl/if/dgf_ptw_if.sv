// page walkers to the d-cache: pte reads and atomic a/d updates
// an update writes expected | set_bits only while the pte still equals
// expected, and returns the pte it found
interface dgf_ptw_if;
  import dgf_pkg::*;

  logic                req_valid;
  logic                req_ready;
  logic                req_id;
  logic  [PADDR_W-1:3] req_paddr;
  logic                req_update;
  xlen_t               req_expected;
  logic  [        7:0] req_set_bits;

  logic                resp_valid;
  logic                resp_id;
  xlen_t               resp_data;
  logic                resp_error;

  modport walker(
      output req_valid,
      input req_ready,
      output req_id,
      output req_paddr,
      output req_update,
      output req_expected,
      output req_set_bits,
      input resp_valid,
      input resp_id,
      input resp_data,
      input resp_error
  );
  modport dcache(
      input req_valid,
      output req_ready,
      input req_id,
      input req_paddr,
      input req_update,
      input req_expected,
      input req_set_bits,
      output resp_valid,
      output resp_id,
      output resp_data,
      output resp_error
  );
endinterface
