package dgf_decode_pkg;
  import dgf_pkg::*;

  // one instruction found by the aligner in D1
  typedef struct packed {
    logic                      valid;
    // the block's predicted exit lands inside this instruction, which is not fetched whole
    logic                      cut;
    logic [31:0]               raw;
    logic                      rvc;
    logic                      start_second;
    logic [FETCH_OFFSET_W-1:1] start_offset;
    logic                      end_second;
    ftq_idx_t                  ftq;
    logic [FETCH_OFFSET_W-1:1] end_offset;
    logic                      exit;
    fetch_fault_t              fault;
  } slot_t;

  // a pc plus a signed byte offset, flagged invalid when the 64-bit sum leaves the 48-bit range
  function automatic vaddr_t pc_add(vaddr_t pc, logic [31:0] offset);
    logic [VADDR_W:0] sum;
    vaddr_t result;
    sum = {pc.addr[VADDR_W-1], pc.addr} + {{(VADDR_W - 31) {offset[31]}}, offset};
    result.addr = sum[VADDR_W-1:0];
    result.invalid = pc.invalid || (sum[VADDR_W] != sum[VADDR_W-1]);
    return result;
  endfunction

  // control transfers seen in the raw bits, before full decode; a parcel reads only its low half
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic raw_is_control(logic [31:0] raw);
    if (raw[1:0] == 2'b11) begin
      return (raw[6:0] == 7'b1100011) || (raw[6:0] == 7'b1100111) || (raw[6:0] == 7'b1101111);
    end
    if (raw[1:0] == 2'b01) begin
      return (raw[15:13] == 3'b101) || (raw[15:14] == 2'b11);
    end
    if (raw[1:0] == 2'b10) begin
      return (raw[15:13] == 3'b100) && (raw[6:2] == '0) && (raw[11:7] != '0);
    end
    return 1'b0;
  endfunction

  // conditional branches and jalr, which take a branch record
  function automatic logic raw_takes_record(logic [31:0] raw);
    if (raw[1:0] == 2'b11) begin
      return (raw[6:0] == 7'b1100011) || ((raw[6:0] == 7'b1100111) && (raw[14:12] == 3'b000));
    end
    if (raw[1:0] == 2'b01) begin
      return (raw[15:14] == 2'b11);
    end
    if (raw[1:0] == 2'b10) begin
      return (raw[15:13] == 3'b100) && (raw[6:2] == '0) && (raw[11:7] != '0);
    end
    return 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
