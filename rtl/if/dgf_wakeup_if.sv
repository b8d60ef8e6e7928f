// events from the pipes into issue: load cancels, replays, divider slots
// a load issued in cycle t is cancelled in cycle t+5, in its DC2 stage.
// a load-queue replay announced in cycle t takes the LD pipe's AG slot in
// t+1 and wakes its destination as an issue in t-2 would.
// a divider requests its write slot six cycles ahead (request in t, write in
// t+6); without a grant it holds its result and asks again next cycle.
interface dgf_wakeup_if;
  import dgf_pkg::*;

  logic  load_cancel;
  preg_t load_cancel_pdst;
  logic  load_cancel_fp;

  logic  replay_announce;
  preg_t replay_pdst;
  logic  replay_pdst_valid;
  logic  replay_fp;

  logic  int_div_request;
  logic  int_div_grant;
  preg_t int_div_pdst;
  logic  fp_div_request;
  logic  fp_div_grant;
  preg_t fp_div_pdst;
  logic  fp_div_to_int;

  modport issue(
      input load_cancel,
      input load_cancel_pdst,
      input load_cancel_fp,
      input replay_announce,
      input replay_pdst,
      input replay_pdst_valid,
      input replay_fp,
      input int_div_request,
      output int_div_grant,
      input int_div_pdst,
      input fp_div_request,
      output fp_div_grant,
      input fp_div_pdst,
      input fp_div_to_int
  );
  modport lsu(
      output load_cancel,
      output load_cancel_pdst,
      output load_cancel_fp,
      output replay_announce,
      output replay_pdst,
      output replay_pdst_valid,
      output replay_fp
  );
  modport intdiv(output int_div_request, input int_div_grant, output int_div_pdst);
  modport fpdiv(
      output fp_div_request,
      input fp_div_grant,
      output fp_div_pdst,
      output fp_div_to_int
  );
endinterface
