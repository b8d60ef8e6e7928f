// wakeups and cancels of physical registers, broadcast by issue
// rename's scoreboard and every stage up to the queue write apply them in
// the cycle they appear
interface dgf_ready_if;
  import dgf_pkg::*;

  localparam int IntWakes = 6;
  localparam int FpWakes = 3;
  localparam int Cancels = 5;

  logic  [IntWakes-1:0] int_wake_valid;
  preg_t [IntWakes-1:0] int_wake_pdst;
  logic  [ FpWakes-1:0] fp_wake_valid;
  preg_t [ FpWakes-1:0] fp_wake_pdst;
  logic  [ Cancels-1:0] cancel_valid;
  logic  [ Cancels-1:0] cancel_fp;
  preg_t [ Cancels-1:0] cancel_pdst;

  modport source(
      output int_wake_valid,
      output int_wake_pdst,
      output fp_wake_valid,
      output fp_wake_pdst,
      output cancel_valid,
      output cancel_fp,
      output cancel_pdst
  );
  modport sink(
      input int_wake_valid,
      input int_wake_pdst,
      input fp_wake_valid,
      input fp_wake_pdst,
      input cancel_valid,
      input cancel_fp,
      input cancel_pdst
  );
endinterface
