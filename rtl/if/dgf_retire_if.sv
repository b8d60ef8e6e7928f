// retire report for the commit monitor
// slot i is valid when valid[i]; slots retire in order 0..3 within a cycle.
// a fused pair is one slot with fused set; insn2 is its second instruction,
// at pc + 2 or 4 (insn2_pc), and rd_value is the state after the pair.
// a trap or interrupt is reported in trap_* in the cycle it is taken; it is
// older than nothing retiring in that cycle's later slots.
interface dgf_retire_if;
  localparam int Slots = 4;

  logic [Slots-1:0]       valid;
  logic [Slots-1:0][63:0] pc;
  logic [Slots-1:0][31:0] insn;
  logic [Slots-1:0]       fused;
  logic [Slots-1:0][63:0] insn2_pc;
  logic [Slots-1:0][31:0] insn2;
  logic [Slots-1:0]       rd_valid;
  logic [Slots-1:0]       rd_fp;
  logic [Slots-1:0][ 4:0] rd;
  logic [Slots-1:0][63:0] rd_value;
  logic [Slots-1:0]       store_valid;
  logic [Slots-1:0][39:0] store_paddr;
  logic [Slots-1:0][63:0] store_data;
  logic [Slots-1:0][ 3:0] store_size;
  logic [Slots-1:0]       csr_valid;
  logic [Slots-1:0][11:0] csr_addr;
  logic [Slots-1:0][63:0] csr_value;

  // trap taken this cycle, after the valid slots
  logic                   trap_valid;
  logic                   trap_interrupt;
  logic [     63:0]       trap_cause;
  logic [     63:0]       trap_tval;
  logic [     63:0]       trap_epc;
  logic [     31:0]       trap_insn;

  modport source(
      output valid,
      output pc,
      output insn,
      output fused,
      output insn2_pc,
      output insn2,
      output rd_valid,
      output rd_fp,
      output rd,
      output rd_value,
      output store_valid,
      output store_paddr,
      output store_data,
      output store_size,
      output csr_valid,
      output csr_addr,
      output csr_value,
      output trap_valid,
      output trap_interrupt,
      output trap_cause,
      output trap_tval,
      output trap_epc,
      output trap_insn
  );

  modport monitor(
      input valid,
      input pc,
      input insn,
      input fused,
      input insn2_pc,
      input insn2,
      input rd_valid,
      input rd_fp,
      input rd,
      input rd_value,
      input store_valid,
      input store_paddr,
      input store_data,
      input store_size,
      input csr_valid,
      input csr_addr,
      input csr_value,
      input trap_valid,
      input trap_interrupt,
      input trap_cause,
      input trap_tval,
      input trap_epc,
      input trap_insn
  );
endinterface
