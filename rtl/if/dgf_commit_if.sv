// commit from the rob: in-order retirement of up to four macro-ops
interface dgf_commit_if;
  import dgf_pkg::*;

  logic    [COMMIT_WIDTH-1:0] valid;
  logic    [COMMIT_WIDTH-1:0] rd_valid;
  logic    [COMMIT_WIDTH-1:0] rd_fp;
  areg_t   [COMMIT_WIDTH-1:0] rd;
  preg_t   [COMMIT_WIDTH-1:0] pdst;
  preg_t   [COMMIT_WIDTH-1:0] old_pdst;
  logic    [COMMIT_WIDTH-1:0] load;
  logic    [COMMIT_WIDTH-1:0] store;
  logic    [COMMIT_WIDTH-1:0] record;

  // oldest macro-op in flight
  logic                       head_valid;
  rob_id_t                    head;

  modport rob(
      output valid,
      output rd_valid,
      output rd_fp,
      output rd,
      output pdst,
      output old_pdst,
      output load,
      output store,
      output record,
      output head_valid,
      output head
  );
  modport sink(
      input valid,
      input rd_valid,
      input rd_fp,
      input rd,
      input pdst,
      input old_pdst,
      input load,
      input store,
      input record,
      input head_valid,
      input head
  );
endinterface
