// issue to one pipe: the micro-op and its operands at the start of EX
interface dgf_exec_if;
  import dgf_pkg::*;

  logic valid;
  uop_t uop;
  xlen_t src1;
  xlen_t src2;
  xlen_t src3;
  // take the operand from the named write port in the EX cycle, four cycles after the wakeup
  logic src1_bypass;
  logic [2:0] src1_port;
  logic src2_bypass;
  logic [2:0] src2_port;
  logic src3_bypass;
  logic [2:0] src3_port;
  // the pipe cannot take a micro-op next cycle (divider busy)
  logic busy;

  modport issue(
      output valid,
      output uop,
      output src1,
      output src2,
      output src3,
      output src1_bypass,
      output src1_port,
      output src2_bypass,
      output src2_port,
      output src3_bypass,
      output src3_port,
      input busy
  );
  modport pipe(
      input valid,
      input uop,
      input src1,
      input src2,
      input src3,
      input src1_bypass,
      input src1_port,
      input src2_bypass,
      input src2_port,
      input src3_bypass,
      input src3_port,
      output busy
  );
endinterface
