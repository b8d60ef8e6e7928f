// an l1 cache to the l2: whole-line requests and responses in one transfer
// every request gets exactly one response; the requester always takes it
// an uncached write's doubleword is in req_data[63:0], and req_mask marks its bytes in the line
// an uncached read's data is in resp_data[127:0], on the byte lanes of its address
interface dgf_mem_if;
  import dgf_pkg::*;

  logic                         req_valid;
  logic                         req_ready;
  mem_kind_e                    req_kind;
  paddr_t                       req_addr;
  logic      [ L2_REQ_ID_W-1:0] req_id;
  mem_size_e                    req_size;
  logic      [LINE_BYTES*8-1:0] req_data;
  logic      [  LINE_BYTES-1:0] req_mask;

  logic                         resp_valid;
  mem_kind_e                    resp_kind;
  logic      [ L2_REQ_ID_W-1:0] resp_id;
  logic      [LINE_BYTES*8-1:0] resp_data;
  logic                         resp_error;

  modport l1(
      output req_valid,
      input req_ready,
      output req_kind,
      output req_addr,
      output req_id,
      output req_size,
      output req_data,
      output req_mask,
      input resp_valid,
      input resp_kind,
      input resp_id,
      input resp_data,
      input resp_error
  );
  modport l2(
      input req_valid,
      output req_ready,
      input req_kind,
      input req_addr,
      input req_id,
      input req_size,
      input req_data,
      input req_mask,
      output resp_valid,
      output resp_kind,
      output resp_id,
      output resp_data,
      output resp_error
  );
endinterface
