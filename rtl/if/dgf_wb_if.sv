// one register-file write port; the result also feeds the bypass network
interface dgf_wb_if;
  import dgf_pkg::*;

  logic  valid;
  preg_t pdst;
  xlen_t data;

  modport source(output valid, output pdst, output data);
  modport sink(input valid, input pdst, input data);
endinterface
