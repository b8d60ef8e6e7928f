module tb_mmu #(
    parameter int unsigned REQUESTS = 8000
);
  import dgf_pkg::*;

  localparam logic [PADDR_W-1:0] Main0Base = 40'h00_8000_0000;
  localparam logic [PADDR_W-1:0] Main0Size = 40'h00_1000_0000;
  localparam logic [PADDR_W-1:0] Main1Base = 40'h00_0010_0000;
  localparam logic [PADDR_W-1:0] Main1Size = 40'h00_0010_0000;
  localparam longint unsigned PaLimit = 64'h100_0000_0000;
  localparam longint unsigned PteV = 64'h01;
  localparam longint unsigned PteR = 64'h02;
  localparam longint unsigned PteW = 64'h04;
  localparam longint unsigned PteX = 64'h08;
  localparam longint unsigned PteU = 64'h10;
  localparam longint unsigned PteA = 64'h40;
  localparam longint unsigned PteD = 64'h80;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  dgf_tlb_if itlb ();
  dgf_tlb_if dtlb ();
  dgf_ptw_if ptw ();
  dgf_csr_if csr ();
  dgf_fence_if fence ();
  dgf_event_if events ();

  dgf_mmu #(
      .MAIN0_BASE(Main0Base),
      .MAIN0_SIZE(Main0Size),
      .MAIN1_BASE(Main1Base),
      .MAIN1_SIZE(Main1Size)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .itlb (itlb.mmu),
      .dtlb (dtlb.mmu),
      .ptw  (ptw.walker),
      .csr   (csr.sink),
      .fence (fence.mmu),
      .events(events.mmu)
  );

  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned page_faults = 0;
  int unsigned access_faults = 0;
  int unsigned fills = 0;
  int unsigned superpages = 0;
  int unsigned splits = 0;
  int unsigned updates = 0;
  int unsigned dropped = 0;
  int unsigned sfences = 0;
  int unsigned busy_fences = 0;
  int unsigned pte_changes = 0;
  int unsigned bus_errors = 0;
  int unsigned resets = 0;
  int unsigned busy_resets = 0;
  int unsigned shared_misses = 0;
  int unsigned shared_walks = 0;
  int unsigned duplicate_walks = 0;
  bit duplicates_fail;
  bit request_in_reset;
  int unsigned l2_misses = 0;
  int unsigned walks = 0;
  int unsigned cached_walks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      l2_misses += events.l2tlb_miss;
      walks += events.walk;
      cached_walks += events.walk_cache_hit;
    end
  end

  task automatic fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  // memory
  longint unsigned memory[longint unsigned];
  int table_level[longint unsigned];
  longint unsigned next_table = 64'h8800_0000 >> 12;
  longint unsigned error_page = 64'h8fff_f000 >> 12;

  function automatic logic is_main(longint unsigned pa);
    return (pa >= Main0Base && pa < Main0Base + Main0Size) ||
        (pa >= Main1Base && pa < Main1Base + Main1Size);
  endfunction

  function automatic longint unsigned random_leaf_ppn(int level);
    longint unsigned ppn;
    int pick = $urandom_range(99);
    if (pick < 70) ppn = (Main0Base >> 12) + $urandom_range(32'h0fff_f);
    else if (pick < 78) ppn = (Main1Base >> 12) + $urandom_range(32'hff);
    else if (pick < 94) ppn = {$urandom} & 64'h0fff_ffff;
    else ppn = {$urandom, $urandom} & 64'h0fff_ffff_ffff;
    if (level > 0 && $urandom_range(99) < 90) ppn &= ~((64'd1 << (9 * level)) - 1);
    return ppn;
  endfunction

  // a read of a table in one of these pages is answered with a bus error
  bit error_table[longint unsigned];

  function automatic longint unsigned new_table(int level);
    longint unsigned page = next_table++;
    table_level[page] = level;
    if ($urandom_range(99) < 4) error_table[page] = 1;
    return page;
  endfunction

  function automatic logic bus_error(longint unsigned pa);
    return (pa >> 12) == error_page || error_table.exists(pa >> 12);
  endfunction

  // page tables grow on first read of each entry
  function automatic longint unsigned make_pte(longint unsigned pa);
    longint unsigned pte;
    int level = table_level.exists(pa >> 12) ? table_level[pa>>12] : 0;
    int pick = $urandom_range(99);
    if (pick < 4) return {$urandom, $urandom} & ~PteV;
    if (pick < 6) return PteV | PteW | (64'(new_table(0)) << 10);
    if (pick < 8) return PteV | PteR | (64'($urandom_range(7)) << 54);
    if (level > 0 && pick < 55) begin
      longint unsigned target = new_table(level - 1);
      if ($urandom_range(99) < 4) target = 64'h0000_2000 + $urandom_range(255);
      if ($urandom_range(99) < 2) target |= 64'h1 << 30;
      pte = PteV | (target << 10);
      if ($urandom_range(99) < 4) pte |= ($urandom_range(1) ? PteA : PteU);
      return pte;
    end
    pte = PteV | (random_leaf_ppn(level) << 10);
    case ($urandom_range(
        5
    ))
      0: pte |= PteR;
      1: pte |= PteR | PteW;
      2: pte |= PteX;
      3: pte |= PteR | PteX;
      default: pte |= PteR | PteW | PteX;
    endcase
    if ($urandom_range(99) < 40) pte |= PteU;
    if ($urandom_range(99) < 40) pte |= PteA;
    if ($urandom_range(99) < 40) pte |= PteD;
    if ($urandom_range(99) < 10) pte |= 64'h300;
    return pte;
  endfunction

  function automatic longint unsigned read_word(longint unsigned pa);
    longint unsigned key = pa >> 3;
    if (!memory.exists(key)) memory[key] = make_pte(pa & ~64'h7);
    return memory[key];
  endfunction

  // context
  priv_e mode_priv;
  logic [3:0] satp_mode;
  longint unsigned satp_ppn;
  logic sum;
  logic mxr;
  logic adue;
  logic [NUM_PMP-1:0][7:0] pmpcfg;
  logic [NUM_PMP-1:0][53:0] pmpaddr;

  always_comb begin
    csr.priv      = mode_priv;
    csr.ls_priv   = mode_priv;
    csr.sum       = sum;
    csr.mxr       = mxr;
    csr.satp_mode = satp_mode;
    csr.satp_asid = '0;
    csr.satp_ppn  = satp_ppn[43:0];
    csr.adue      = adue;
    csr.frm       = '0;
    csr.fs        = '0;
    csr.pmpcfg    = pmpcfg;
    csr.pmpaddr   = pmpaddr;
  end

  // pmp as the privileged specification states it, one page at a time
  function automatic void pmp_range(int i, output longint unsigned low,
                                    output longint unsigned high);
    longint unsigned grain = (64'd1 << 10) - 1;
    if (pmpcfg[i][4:3] == 2'd1) begin
      low  = (i > 0) ? ((64'(pmpaddr[i-1]) & ~grain) << 2) : 0;
      high = (64'(pmpaddr[i]) & ~grain) << 2;
    end else begin
      longint unsigned address = 64'(pmpaddr[i]) | (grain >> 1);
      int ones = 0;
      while (ones < 64 && address[ones]) ones++;
      low  = (address & ~((64'd1 << ones) - 1)) << 2;
      high = (ones >= 61) ? '1 : low + (64'd1 << (ones + 3));
    end
  endfunction

  function automatic logic [2:0] pmp_page(longint unsigned page, logic machine);
    longint unsigned pa = page << 12;
    for (int i = 0; i < NUM_PMP; i++) begin
      longint unsigned low, high;
      if (pmpcfg[i][4:3] == 2'd0) continue;
      pmp_range(i, low, high);
      if (!(pa < high && pa + 4096 > low)) continue;
      if (machine && !pmpcfg[i][7]) return 3'b111;
      return {pmpcfg[i][2], pmpcfg[i][1], pmpcfg[i][0]};
    end
    return machine ? 3'b111 : 3'b000;
  endfunction

  // pmp x, w, r and io of a page as the entry must hold them
  function automatic logic [3:0] page_rights(longint unsigned page, logic machine);
    logic [2:0] rights = pmp_page(page, machine);
    logic io = !is_main(page << 12);
    if (io) rights[2] = 1'b0;
    return {io, rights};
  endfunction

  // every page where the rights can change, inside a region
  function automatic logic region_uniform(longint unsigned first, longint unsigned pages,
                                          logic machine);
    longint unsigned edges[$];
    logic [3:0] rights = page_rights(first, machine);
    edges.push_back(first + pages - 1);
    edges.push_back(Main0Base >> 12);
    edges.push_back((Main0Base + Main0Size) >> 12);
    edges.push_back(Main1Base >> 12);
    edges.push_back((Main1Base + Main1Size) >> 12);
    for (int i = 0; i < NUM_PMP; i++) begin
      longint unsigned low, high;
      if (pmpcfg[i][4:3] == 2'd0) continue;
      pmp_range(i, low, high);
      edges.push_back(low >> 12);
      edges.push_back(high >> 12);
    end
    foreach (edges[e]) begin
      for (longint unsigned page = edges[e] - 1; page <= edges[e]; page++) begin
        if (page >= first && page < first + pages && page_rights(page, machine) != rights) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // reference walk
  typedef struct {
    logic page_fault;
    logic access_fault;
    logic identity;
    longint unsigned page;
    logic out_of_range;
    logic [3:0] rights;
    longint unsigned pte;
    longint unsigned pte_address;
    int level;
    longint unsigned set_bits;
    // the last pte the walk reads, where the walk ends
    logic read_any;
    longint unsigned last_read;
  } expect_t;

  function automatic expect_t reference(logic [VPN_W-1:0] vpn, access_e access, logic dirty,
                                        priv_e priv);
    expect_t result;
    int levels;
    longint unsigned ppn;
    logic store = (access == ACCESS_STORE);
    result = '{default: 0};
    if (priv == PRIV_M || !(satp_mode == 4'd8 || satp_mode == 4'd9)) begin
      result.identity = 1'b1;
      result.page = 64'(vpn);
      if (result.page >= (PaLimit >> 12)) begin
        result.out_of_range = 1'b1;
      end else begin
        result.rights = page_rights(result.page, priv == PRIV_M);
      end
      return result;
    end
    levels = (satp_mode == 4'd8) ? 3 : 4;
    if (levels == 3 && !(vpn[35:26] == '0 || vpn[35:26] == '1)) begin
      result.page_fault = 1'b1;
      return result;
    end
    ppn = satp_ppn;
    for (int level = levels - 1; level >= 0; level--) begin
      longint unsigned index = (64'(vpn) >> (9 * level)) & 511;
      longint unsigned pte_address = ppn * 4096 + index * 8;
      longint unsigned pte;
      logic [2:0] table_rights;
      if (pte_address >= PaLimit || !is_main(pte_address)) begin
        result.access_fault = 1'b1;
        return result;
      end
      table_rights = pmp_page(pte_address >> 12, 1'b0);
      if (!table_rights[0]) begin
        result.access_fault = 1'b1;
        return result;
      end
      result.read_any  = 1'b1;
      result.last_read = pte_address;
      if (bus_error(pte_address)) begin
        result.access_fault = 1'b1;
        return result;
      end
      pte = read_word(pte_address);
      if (!(pte & PteV) || (!(pte & PteR) && (pte & PteW)) || (pte >> 54) != 0) begin
        result.page_fault = 1'b1;
        return result;
      end
      if (!(pte & (PteR | PteX))) begin
        if (pte & (PteD | PteA | PteU)) begin
          result.page_fault = 1'b1;
          return result;
        end
        ppn = (pte >> 10) & 64'hfff_ffff_ffff;
        continue;
      end
      if ((priv == PRIV_U && !(pte & PteU)) ||
          (priv == PRIV_S && (pte & PteU) && (access == ACCESS_FETCH || !sum)) ||
          (access == ACCESS_FETCH && !(pte & PteX)) ||
          (access == ACCESS_LOAD && !(pte & PteR) && !(mxr && (pte & PteX))) ||
          (store && !(pte & PteW))) begin
        result.page_fault = 1'b1;
        return result;
      end
      begin
        longint unsigned leaf = (pte >> 10) & 64'hfff_ffff_ffff;
        longint unsigned low_mask = (64'd1 << (9 * level)) - 1;
        if (leaf & low_mask) begin
          result.page_fault = 1'b1;
          return result;
        end
        if (!adue && (!(pte & PteA) || (store && !(pte & PteD)))) begin
          result.page_fault = 1'b1;
          return result;
        end
        result.set_bits = ((pte & PteA) ? 0 : PteA) | ((store && dirty && !(pte & PteD)) ? PteD : 0);
        if (result.set_bits != 0 && !table_rights[1]) begin
          result.access_fault = 1'b1;
          return result;
        end
        result.pte = pte;
        result.pte_address = pte_address;
        result.level = level;
        result.page = leaf | (64'(vpn) & low_mask);
        if (leaf >= (PaLimit >> 12)) begin
          result.out_of_range = 1'b1;
        end else begin
          result.rights = page_rights(result.page, 1'b0);
        end
        return result;
      end
    end
    result.page_fault = 1'b1;
    return result;
  endfunction

  // checks of one answer
  function automatic longint unsigned entry_page(tlb_entry_t entry, logic [VPN_W-1:0] vpn);
    longint unsigned low_mask = (64'd1 << (9 * entry.level)) - 1;
    return (64'(entry.ppn) & ~low_mask) | (64'(vpn) & low_mask);
  endfunction

  task automatic check_answer(string side, logic [VPN_W-1:0] vpn, access_e access, logic dirty,
                              priv_e priv, expect_t want, tlb_entry_t entry, logic page_fault,
                              logic access_fault);
    string tag;
    tag = $sformatf("%s vpn %h access %0d priv %0d", side, vpn, access, priv);
    checked++;
    if (page_fault !== want.page_fault || access_fault !== want.access_fault) begin
      fail($sformatf(
           "%s: faults page %b access %b, expected %b %b",
           tag,
           page_fault,
           access_fault,
           want.page_fault,
           want.access_fault
           ));
      return;
    end
    if (want.page_fault) begin
      page_faults++;
      return;
    end
    if (want.access_fault) begin
      access_faults++;
      return;
    end
    fills++;
    if (entry.identity !== want.identity) fail($sformatf("%s: identity %b", tag, entry.identity));
    if (want.out_of_range) begin
      if ({entry.pmp_r, entry.pmp_w, entry.pmp_x} !== 3'b000) begin
        fail($sformatf("%s: access above the physical range is allowed", tag));
      end
      if (entry_page(entry, vpn) % (64'd1 << 28) !== want.page % (64'd1 << 28)) begin
        fail($sformatf("%s: ppn %h", tag, entry.ppn));
      end
      return;
    end
    if (entry_page(entry, vpn) !== want.page) begin
      fail($sformatf("%s: page %h, expected %h", tag, entry_page(entry, vpn), want.page));
    end
    if ({entry.io, entry.pmp_x, entry.pmp_w, entry.pmp_r} !== want.rights) begin
      fail($sformatf(
           "%s: io and pmp xwr %b, expected %b",
           tag,
           {
             entry.io, entry.pmp_x, entry.pmp_w, entry.pmp_r
           },
           want.rights
           ));
    end
    if (want.identity) begin
      if (entry.split) fail($sformatf("%s: identity entry marked split", tag));
      if (entry.level > 1) fail($sformatf("%s: identity level %0d", tag, entry.level));
      if (entry.level == 1 && !region_uniform(want.page & ~64'h1ff, 512, priv == PRIV_M)) begin
        fail($sformatf("%s: 2 MiB identity entry over a region that is not uniform", tag));
      end
      if (entry.level == 1) superpages++;
      return;
    end
    if ({entry.r, entry.w, entry.x, entry.u} !== {
            want.pte[1] == 1'b1, want.pte[2] == 1'b1, want.pte[3] == 1'b1, want.pte[4] == 1'b1
        }) begin
      fail($sformatf("%s: rwxu %b, pte %h", tag, {entry.r, entry.w, entry.x, entry.u}, want.pte));
    end
    if (!entry.a) fail($sformatf("%s: a clear in a fill", tag));
    if (access == ACCESS_STORE && dirty && !entry.d) fail($sformatf("%s: d clear", tag));
    if (want.set_bits != 0) begin
      longint unsigned now = memory[want.pte_address>>3];
      updates++;
      if ((now & want.set_bits) != want.set_bits) begin
        fail($sformatf("%s: pte %h lacks bits %h", tag, now, want.set_bits));
      end
    end
    if (want.level > 0) begin
      longint unsigned pages = 64'd1 << (9 * want.level);
      logic uniform = region_uniform(want.page & ~(pages - 1), pages, 1'b0);
      if ((!entry.split && !uniform) || (entry.split && entry.level != 0) ||
          (!entry.split && entry.level != 2'(want.level))) begin
        fail($sformatf(
             "%s: level %0d split %b for a level %0d leaf, uniform %b",
             tag,
             entry.level,
             entry.split,
             want.level,
             uniform
             ));
      end
      if (entry.split) splits++;
      else superpages++;
    end else if (entry.split || entry.level != 0) begin
      fail($sformatf("%s: level %0d split %b for a 4 KiB leaf", tag, entry.level, entry.split));
    end
  endtask

  // page-table port
  typedef struct {
    logic id;
    longint unsigned data;
    logic error;
    int delay;
  } ptw_answer_t;

  ptw_answer_t pending[$];
  int ptw_ready_percent = 70;
  logic ptw_gate;

  // in serial phases the port takes one read at a time, as the d-cache does
  // while a pte read misses
  logic ptw_serial = 1'b0;
  logic slow_reads = 1'b0;
  logic ptw_one_out = 1'b0;

  assign ptw.req_ready = rst_n && ptw_gate && !ptw_one_out;

  logic ptw_resp_valid;
  logic ptw_resp_id;
  longint unsigned ptw_resp_data;
  logic ptw_resp_error;

  assign ptw.resp_valid = ptw_resp_valid;
  assign ptw.resp_id = ptw_resp_id;
  assign ptw.resp_data = ptw_resp_data;
  assign ptw.resp_error = ptw_resp_error;

  always @(posedge clk) begin
    ptw_answer_t answer;
    int pick;
    longint unsigned pa;
    ptw_resp_valid <= 1'b0;
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (ptw.req_valid && ptw.req_ready) begin
        pa = 64'(ptw.req_paddr) << 3;
        answer.id = ptw.req_id;
        answer.error = bus_error(pa);
        if (answer.error) bus_errors++;
        answer.data = read_word(pa);
        answer.delay = ($urandom_range(99) < (ptw_serial ? 50 : 15)) ? $urandom_range(40, 10) :
            $urandom_range(6, 1);
        // a read that goes to memory behind a slow device
        if (ptw_serial && $urandom_range(99) < 5) answer.delay = $urandom_range(400, 150);
        if (slow_reads) answer.delay = 400;
        if (ptw.req_update && !answer.error) begin
          if (memory[pa>>3] == ptw.req_expected) begin
            memory[pa>>3] = ptw.req_expected | 64'(ptw.req_set_bits);
          end
        end
        pending.push_back(answer);
      end
      foreach (pending[i]) pending[i].delay--;
      pick = -1;
      foreach (pending[i]) begin
        if (pick < 0 && pending[i].delay <= 0) pick = i;
      end
      if (pick >= 0) begin
        ptw_resp_valid <= 1'b1;
        ptw_resp_id    <= pending[pick].id;
        ptw_resp_data  <= pending[pick].data;
        ptw_resp_error <= pending[pick].error;
        pending.delete(pick);
      end
    end
    ptw_gate <= ($urandom_range(99) < ptw_ready_percent);
    ptw_one_out <= ptw_serial && pending.size() != 0;
  end

  // walkers with a pte read out
  logic [1:0] walker_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      walker_busy <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        if (ptw.req_valid && ptw.req_ready && ptw.req_id == 1'(w)) walker_busy[w] <= 1'b1;
        else if (ptw.resp_valid && ptw.resp_id == 1'(w)) walker_busy[w] <= 1'b0;
      end
    end
  end

  // requesters
  logic [VPN_W-1:0] pool[$];
  logic [VPN_W-1:0] last_pick;
  logic flushing;
  int unsigned config_changes = 0;

  function automatic logic [VPN_W-1:0] pick_vpn();
    logic [VPN_W-1:0] vpn;
    int pick = $urandom_range(99);
    if (pick < 25) return last_pick;
    pick = $urandom_range(99);
    if (pool.size() > 8 && pick < 60) begin
      vpn = pool[$urandom_range(pool.size()-1)];
      last_pick = vpn;
      return vpn;
    end
    if (pick < 75 && pool.size() > 0) begin
      vpn = pool[$urandom_range(pool.size()-1)];
      vpn[8:0] = 9'($urandom);
    end else if (pick < 85) begin
      vpn = VPN_W'((Main0Base >> 12) + $urandom_range(32'h0fff_f));
    end else if (pick < 90) begin
      vpn = VPN_W'((Main1Base >> 12) + $urandom_range(32'hff));
    end else begin
      vpn = VPN_W'({$urandom, $urandom});
      vpn[35:26] = ($urandom_range(99) < 90) ? (vpn[26] ? '1 : '0) : vpn[35:26];
      if ($urandom_range(99) < 50) vpn[35:20] = '0;
    end
    if (pool.size() < 64) pool.push_back(vpn);
    else pool[$urandom_range(63)] = vpn;
    last_pick = vpn;
    return vpn;
  endfunction

  int unsigned outstanding = 0;
  int unsigned issued = 0;

  // slots 0 and 1 are the dtlb's two miss registers, slot 2 the itlb's one
  localparam int Slots = 3;

  function automatic int slot_side(int slot);
    return (slot == 2) ? 1 : 0;
  endfunction

  function automatic logic slot_id(int slot);
    return (slot == 1);
  endfunction

  // a request out in each slot, for the duplicate-walk check: two requests
  // for one page that needs no fault and no d update must share one walk,
  // so its leaf pte is read by one walker before the first answer
  typedef struct {
    logic out;
    logic [VPN_W-1:0] vpn;
    logic dirty;
    logic walks;
    logic faults;
    longint unsigned last_read;
    int unsigned config_seen;
    int unsigned reset_seen;
    logic [1:0] leaf_readers;
  } slot_t;

  slot_t slots[Slots];
  semaphore dtlb_port = new(1);

  always @(posedge clk) begin
    logic [Slots-1:0] answering;
    // a read of a superpage leaf that two pages out share is not counted
    if (rst_n && ptw.req_valid && ptw.req_ready && !ptw.req_update) begin
      longint unsigned address = 64'(ptw.req_paddr) << 3;
      logic [Slots-1:0] reading = '0;
      logic shared_leaf = 1'b0;
      for (int k = 0; k < Slots; k++) begin
        reading[k] = slots[k].out && slots[k].walks && slots[k].last_read == address;
      end
      for (int j = 0; j < Slots; j++) begin
        for (int k = 0; k < Slots; k++) begin
          if (reading[j] && reading[k] && slots[j].vpn != slots[k].vpn) shared_leaf = 1'b1;
        end
      end
      for (int k = 0; k < Slots; k++) begin
        if (reading[k] && !shared_leaf) slots[k].leaf_readers[ptw.req_id] = 1'b1;
      end
    end
    answering[0] = dtlb.resp_valid && !dtlb.resp_id;
    answering[1] = dtlb.resp_valid && dtlb.resp_id;
    answering[2] = itlb.resp_valid;
    for (int j = 0; j < Slots; j++) begin
      for (int k = j + 1; k < Slots; k++) begin
        if (rst_n && (answering[j] || answering[k]) && slots[j].out && slots[k].out &&
            slots[j].walks && slots[j].vpn == slots[k].vpn && !slots[j].dirty && !slots[k].dirty &&
            slots[j].config_seen == config_changes && slots[k].config_seen == config_changes &&
            slots[j].reset_seen == resets && slots[k].reset_seen == resets) begin
          shared_misses++;
          if (!slots[j].faults && !slots[k].faults) begin
            shared_walks++;
            if ((slots[j].leaf_readers | slots[k].leaf_readers) == 2'b11) begin
              duplicate_walks++;
              if (duplicates_fail) begin
                fail($sformatf(
                     "vpn %h walked by both walkers at once (slots %0d and %0d, pte %h)",
                     slots[j].vpn,
                     j,
                     k,
                     slots[j].last_read
                     ));
              end
            end
          end
        end
      end
    end
  end

  function automatic logic answered_now(int slot);
    if (slot == 2) return itlb.resp_valid;
    return dtlb.resp_valid && (dtlb.resp_id == slot_id(slot));
  endfunction

  task automatic check_slot(int slot, logic [VPN_W-1:0] vpn, access_e access, logic dirty,
                            priv_e priv, expect_t want);
    if (slot == 2) begin
      check_answer("itlb", vpn, access, dirty, priv, want, itlb.resp_entry, itlb.resp_page_fault,
                   itlb.resp_access_fault);
      if (itlb.resp_vpn !== vpn) fail("itlb response names another vpn");
    end else begin
      check_answer($sformatf("dtlb %0d", slot), vpn, access, dirty, priv, want, dtlb.resp_entry,
                   dtlb.resp_page_fault, dtlb.resp_access_fault);
      if (dtlb.resp_vpn !== vpn) fail($sformatf("dtlb %0d response names another vpn", slot));
    end
  endtask

  logic slot_dropped[Slots] = '{default: 1'b0};

  task automatic request(int slot, logic [VPN_W-1:0] vpn, access_e access, logic dirty,
                         logic always_check = 1'b0, logic early = 1'b0, int watch_after_flush = -1);
    int side = slot_side(slot);
    priv_e priv = mode_priv;
    logic unchecked;
    int unsigned config_seen;
    int unsigned reset_seen;
    expect_t want;
    bit answered;
    bit gone;
    reset_seen = resets;
    if (side == 0) dtlb_port.get(1);
    if (!rst_n && !early) begin
      if (side == 0) dtlb_port.put(1);
      return;
    end
    if (side) begin
      itlb.req_valid = 1'b1;
      itlb.req_id = 1'b0;
      itlb.req_vpn = vpn;
      itlb.req_access = access;
      itlb.req_dirty = dirty;
      itlb.req_priv = priv;
    end else begin
      dtlb.req_valid = 1'b1;
      dtlb.req_id = slot_id(slot);
      dtlb.req_vpn = vpn;
      dtlb.req_access = access;
      dtlb.req_dirty = dirty;
      dtlb.req_priv = priv;
    end
    #1;
    if (early) begin
      while (!rst_n) @(negedge clk);
      #1;
    end
    while (!(side ? itlb.req_ready : dtlb.req_ready) && rst_n) @(negedge clk);
    if (!rst_n || reset_seen != resets) begin
      if (side) itlb.req_valid = 1'b0;
      else dtlb.req_valid = 1'b0;
      if (side == 0) dtlb_port.put(1);
      return;
    end

    // a request taken around a csr write may be answered from either setting
    unchecked   = flushing && !always_check;
    config_seen = config_changes;
    @(posedge clk);
    want = reference(vpn, access, dirty, priv);
    slots[slot] = '{
        out: 1'b1,
        vpn: vpn,
        dirty: dirty,
        walks: want.read_any,
        faults: want.page_fault || want.access_fault,
        last_read: want.last_read,
        config_seen: config_seen,
        reset_seen: reset_seen,
        leaf_readers: '0
    };
    @(negedge clk);
    if (side) itlb.req_valid = 1'b0;
    else dtlb.req_valid = 1'b0;
    if (side == 0) dtlb_port.put(1);
    answered = 0;
    gone = 0;
    while (!answered && !gone) begin
      if (reset_seen != resets) begin
        slots[slot].out = 1'b0;
        return;
      end
      if (itlb.flush_all || itlb.flush_vpn_valid) begin
        gone = 1;
      end else if (answered_now(slot)) begin
        answered = 1;
        if (unchecked || config_seen != config_changes) dropped++;
        else check_slot(slot, vpn, access, dirty, priv, want);
      end
      @(negedge clk);
    end
    slots[slot].out = 1'b0;
    slot_dropped[slot] = gone;

    // nothing may answer a request that a flush dropped, and a new request
    // may follow it soon, while the aborted walks still wait for their ptes
    if (gone) begin
      dropped++;
      if (watch_after_flush < 0) watch_after_flush = $urandom_range(30, 1);
      repeat (watch_after_flush) begin
        if (reset_seen != resets || slots[slot].out) break;
        if (answered_now(slot)) fail($sformatf("slot %0d answered after a flush", slot));
        @(negedge clk);
      end
    end
  endtask

  // the dtlb never sends a second miss for a page that it has out
  logic [VPN_W-1:0] dtlb_vpn[2];
  logic dtlb_busy[2] = '{1'b0, 1'b0};

  task automatic requester(int slot);
    forever begin
      access_e access;
      logic [VPN_W-1:0] vpn;
      @(negedge clk);
      repeat ($urandom_range(3)) @(negedge clk);
      while (flushing || !rst_n) @(negedge clk);
      if (issued >= REQUESTS) break;
      // a refetched instruction asks again for the page whose walk was aborted
      if (slot_dropped[slot] && $urandom_range(99) < 60) vpn = slots[slot].vpn;
      else vpn = pick_vpn();
      if (slot < 2) begin
        if (dtlb_busy[1-slot] && dtlb_vpn[1-slot] == vpn) continue;
        dtlb_busy[slot] = 1'b1;
        dtlb_vpn[slot]  = vpn;
      end
      issued++;
      access = (slot == 2) ? ACCESS_FETCH : access_e'($urandom_range(1, 2));
      request(slot, vpn, access, (access == ACCESS_STORE) && ($urandom_range(99) < 30));
      if (slot < 2) dtlb_busy[slot] = 1'b0;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && (itlb.flush_all || itlb.flush_vpn_valid) &&
        (itlb.resp_valid || dtlb.resp_valid)) begin
      fail("response in a flush cycle");
    end
  end

  // no request is taken at an edge in reset, and nothing is sent once the
  // first reset edge has passed
  logic rst_n_last;

  always @(posedge clk) begin
    if (!rst_n && ((itlb.req_valid && itlb.req_ready) || (dtlb.req_valid && dtlb.req_ready))) begin
      fail("the mmu takes a request in reset");
    end
    if (!rst_n && !rst_n_last && (itlb.resp_valid || dtlb.resp_valid || ptw.req_valid)) begin
      fail($sformatf(
           "the mmu sends in reset: answers %b%b, pte read %b",
           itlb.resp_valid,
           dtlb.resp_valid,
           ptw.req_valid
           ));
    end
    rst_n_last <= rst_n;
  end

  task automatic reconfigure();
    for (int i = 0; i < NUM_PMP; i++) begin
      int kind = $urandom_range(99);
      longint unsigned page;
      pmpcfg[i]  = 8'($urandom) & 8'h87;
      pmpaddr[i] = '0;
      if (kind < 70) begin
        pmpcfg[i][4:3] = 2'd0;
        pmpaddr[i] = 54'($urandom);
      end else if (kind < 85) begin
        pmpcfg[i][4:3] = 2'd1;
        page = (Main0Base >> 12) + $urandom_range(32'h1_0000);
        if ($urandom_range(3) == 0) page = $urandom_range(32'h1000);
        pmpaddr[i] = 54'(page << 10);
      end else begin
        int size = $urandom_range(18, 0);
        pmpcfg[i][4:3] = ($urandom_range(9) == 0) ? 2'd2 : 2'd3;
        page = ((Main0Base >> 12) + $urandom_range(32'h1_0000)) & ~((64'd1 << size) - 1);
        if ($urandom_range(3) == 0) page = $urandom_range(32'h1000) & ~((64'd1 << size) - 1);
        pmpaddr[i] = 54'((page << 10) | ((64'd1 << (size + 9)) - 1));
      end
    end
    if ($urandom_range(99) < 90) begin
      // the last entry opens everything, so more walks reach their leaf
      pmpcfg[NUM_PMP-1]  = 8'h1f;
      pmpaddr[NUM_PMP-1] = '1;
    end
    case ($urandom_range(
        5
    ))
      0: mode_priv = PRIV_M;
      1, 2: mode_priv = PRIV_U;
      default: mode_priv = PRIV_S;
    endcase
    case ($urandom_range(
        4
    ))
      0: satp_mode = 4'd0;
      1, 2: satp_mode = 4'd8;
      default: satp_mode = 4'd9;
    endcase
    sum = $urandom_range(1);
    mxr = $urandom_range(1);
    adue = ($urandom_range(9) != 0);
    satp_ppn = new_table(satp_mode == 4'd9 ? 3 : 2);
    if ($urandom_range(49) == 0) satp_ppn = 64'h0000_3000 >> 12;
  endtask

  // sfence: request held until done, which must follow the flush of both tlbs
  task automatic sfence(logic by_address, logic [VPN_W-1:0] vpn);
    int   cycles = 0;
    logic saw_flush = 0;
    sfences++;
    @(negedge clk);
    if (walker_busy == 2'b11) busy_fences++;
    fence.sfence_request = 1'b1;
    fence.sfence_vaddr_valid = by_address;
    fence.sfence_vaddr = {vpn, 12'($urandom)};
    fence.sfence_asid_valid = $urandom_range(1);
    fence.sfence_asid = 16'($urandom);
    do begin
      @(negedge clk);
      cycles++;
      if (itlb.flush_all || itlb.flush_vpn_valid) begin
        saw_flush = 1;
        if (fence.sfence_vaddr_valid && !itlb.flush_vpn_valid)
          fail("sfence by address flushed all");
        if (fence.sfence_vaddr_valid && itlb.flush_vpn !== fence.sfence_vaddr[47:12]) begin
          fail("sfence flushes another page");
        end
        if (!fence.sfence_vaddr_valid && !itlb.flush_all)
          fail("sfence without address flushed one page");
        if (dtlb.flush_all !== itlb.flush_all || dtlb.flush_vpn_valid !== itlb.flush_vpn_valid) begin
          fail("the two tlbs see different flushes");
        end
      end
      if (cycles > 20) begin
        fail("sfence not done within 20 cycles");
        break;
      end
    end while (!fence.sfence_done);
    if (!saw_flush) fail("sfence done without a flush");
    @(negedge clk);
    fence.sfence_request = 1'b0;
    @(negedge clk);
  endtask

  // wait up to a limit for both walkers to have a pte read out
  task automatic wait_both_busy(int limit);
    for (int i = 0; i < limit && walker_busy != 2'b11; i++) @(negedge clk);
  endtask

  // the csr file changes its outputs, then pulses tlb_flush the next cycle
  task automatic csr_write();
    @(negedge clk);
    flushing = 1;
    @(negedge clk);
    reconfigure();
    config_changes++;
    @(negedge clk);
    csr.tlb_flush = 1'b1;
    @(negedge clk);
    csr.tlb_flush = 1'b0;
    repeat (2) @(negedge clk);
    flushing = 0;
  endtask

  // rewrite one pte on the walk of a recent page; returns whether it was a leaf
  function automatic logic change_pte(logic [VPN_W-1:0] vpn);
    expect_t walk = reference(vpn, ACCESS_LOAD, 1'b0, PRIV_S);
    longint unsigned address;
    longint unsigned pte;
    int level;
    if (!walk.read_any || bus_error(walk.last_read)) return 1'b1;
    address = walk.last_read;
    pte = read_word(address);
    level = table_level.exists(address >> 12) ? table_level[address>>12] : 0;
    if ((pte & PteV) && !(pte & (PteR | PteX)) && level > 0) begin
      // a pointer: move it to a new table, or drop it
      if ($urandom_range(1)) pte = PteV | (64'(new_table(level - 1)) << 10);
      else pte &= ~PteV;
      memory[address>>3] = pte;
      return 1'b0;
    end
    case ($urandom_range(
        3
    ))
      0: pte ^= PteV;
      1: pte ^= PteW | PteR;
      2: pte = (pte & 64'h3ff) | (random_leaf_ppn(level) << 10);
      default: pte ^= PteU | PteX;
    endcase
    memory[address>>3] = pte;
    return 1'b1;
  endfunction

  // a changed pte, then the sfence that makes it visible
  task automatic pte_change();
    logic [VPN_W-1:0] vpn;
    logic leaf;
    if (pool.size() == 0) return;
    vpn = pool[$urandom_range(pool.size()-1)];
    @(negedge clk);
    flushing = 1;
    leaf = change_pte(vpn);
    pte_changes++;
    config_changes++;
    if ($urandom_range(1)) wait_both_busy(50);
    sfence(leaf && $urandom_range(1), vpn);
    flushing = 0;
  endtask

  // both walkers on slow reads, one of them still waiting for the port, when
  // sfence.vma drops their requests; the same pages are asked for again at
  // once and must be answered after the aborted walks end
  task automatic fence_over_slow_walks(int round);
    logic [VPN_W-1:0] fetch_page;
    logic [VPN_W-1:0] load_page;
    bit fetch_done = 0;
    bit load_done = 0;
    mode_priv = PRIV_S;
    satp_mode = 4'd8;
    satp_ppn = new_table(2);
    pmpcfg = '0;
    pmpcfg[NUM_PMP-1] = 8'h1f;
    pmpaddr[NUM_PMP-1] = '1;
    config_changes++;
    csr.tlb_flush = 1'b1;
    @(negedge clk);
    csr.tlb_flush = 1'b0;
    fetch_page = VPN_W'((Main0Base >> 12) + 64'h100 * round + 1);
    load_page = VPN_W'((Main0Base >> 12) + 64'h100 * round + 2);
    ptw_serial = 1'b1;
    slow_reads = 1'b1;
    fork
      request(2, fetch_page, ACCESS_FETCH, 1'b0, 1'b0, 1'b0, 0);
      request(0, load_page, ACCESS_LOAD, 1'b0, 1'b0, 1'b0, 0);
    join_none
    for (int i = 0; i < 2000 && !(walker_busy != '0 && ptw.req_valid && !ptw.req_ready); i++) begin
      @(negedge clk);
    end
    sfence(1'b0, '0);
    wait fork;
    slow_reads = 1'b0;
    fork
      begin
        request(2, fetch_page, ACCESS_FETCH, 1'b0);
        fetch_done = 1;
      end
      begin
        request(0, load_page, ACCESS_LOAD, 1'b0);
        load_done = 1;
      end
    join_none
    for (int i = 0; i < 4000 && !(fetch_done && load_done); i++) @(negedge clk);
    if (!(fetch_done && load_done)) begin
      fail($sformatf(
           "no answer after sfence.vma dropped two slow walks (fetch %b, load %b)",
           fetch_done,
           load_done
           ));
      disable fork;
      itlb.req_valid = 1'b0;
      dtlb.req_valid = 1'b0;
      dtlb_port = new(1);
    end
    ptw_serial = 1'b0;
  endtask

  // reset in mid-walk, with a changed pte that no tlb may remember, then a
  // request in the first cycle after reset
  task automatic reset_mid_walk();
    logic [VPN_W-1:0] vpn;
    wait_both_busy(200);
    @(negedge clk);
    if (walker_busy != '0) busy_resets++;
    resets++;
    flushing = 1;
    rst_n = 1'b0;
    itlb.req_valid = 1'b0;
    dtlb.req_valid = 1'b0;
    vpn = (pool.size() > 0) ? pool[$urandom_range(pool.size()-1)] : '0;
    void'(change_pte(vpn));
    pte_changes++;
    config_changes++;
    repeat ($urandom_range(6, 2)) @(negedge clk);

    // with +request_in_reset the request is presented a cycle before reset
    // ends, and must not be taken until it has ended
    if (request_in_reset) begin
      fork
        if ($urandom_range(1)) request(2, vpn, ACCESS_FETCH, 1'b0, 1'b1, 1'b1);
        else request($urandom_range(1), vpn, ACCESS_LOAD, 1'b0, 1'b1, 1'b1);
      join_none
      @(negedge clk);
      rst_n = 1'b1;
      wait fork;
    end else begin
      rst_n = 1'b1;
      if ($urandom_range(1)) request(2, vpn, ACCESS_FETCH, 1'b0, 1'b1);
      else request($urandom_range(1), vpn, ACCESS_LOAD, 1'b0, 1'b1);
    end
    flushing = 0;
  endtask

  initial begin
    duplicates_fail = $test$plusargs("duplicate_walks_fail");
    request_in_reset = $test$plusargs("request_in_reset");
    rst_n = 1'b0;
    flushing = 0;
    last_pick = '0;
    foreach (slots[k]) slots[k].out = 1'b0;
    itlb.req_valid = 0;
    itlb.req_id = 0;
    dtlb.req_id = 0;
    dtlb.req_valid = 0;
    itlb.req_vpn = '0;
    dtlb.req_vpn = '0;
    itlb.req_access = ACCESS_FETCH;
    dtlb.req_access = ACCESS_LOAD;
    itlb.req_dirty = 0;
    dtlb.req_dirty = 0;
    itlb.req_reread = 0;
    dtlb.req_reread = 0;
    itlb.req_priv = PRIV_M;
    dtlb.req_priv = PRIV_M;
    csr.tlb_flush = 0;
    fence.sfence_request = 0;
    fence.sfence_vaddr_valid = 0;
    fence.sfence_vaddr = '0;
    fence.sfence_asid_valid = 0;
    fence.sfence_asid = '0;
    fence.dcache_clean_done = 0;
    fence.icache_invalidate_done = 0;
    fence.sq_empty = 1;
    fence.side_effect_pending = 0;
    reconfigure();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("fence_over_slow_walks")) begin
      for (int round = 0; round < 4; round++) fence_over_slow_walks(round);
      csr_write();
    end

    fork
      requester(0);
      requester(1);
      requester(2);
      begin
        while (issued < REQUESTS) begin
          int pick;
          logic [VPN_W-1:0] vpn;
          repeat ($urandom_range(300, 30)) @(posedge clk);
          pick = $urandom_range(99);
          vpn = (pool.size() > 0) ? pool[$urandom_range(pool.size()-1)] : '0;
          ptw_serial = ($urandom_range(99) < 40);
          if (pick < 15) begin
            sfence($urandom_range(1), vpn);
          end else if (pick < 30) begin
            wait_both_busy(100);
            sfence($urandom_range(1), vpn);
          end else if (pick < 50) begin
            pte_change();
          end else if (pick < 60) begin
            reset_mid_walk();
          end else begin
            csr_write();
          end
        end
      end
    join
    repeat (50) @(posedge clk);

    $display(
        "tb_mmu: %0d answers checked: %0d fills (%0d superpages, %0d split), %0d page faults, %0d access faults, %0d a/d updates",
        checked, fills, superpages, splits, page_faults, access_faults, updates);
    $display(
        "tb_mmu: %0d dropped by %0d sfences (%0d with both walkers busy) and csr writes, %0d pte changes, %0d bus errors, %0d resets (%0d in a walk)",
        dropped, sfences, busy_fences, pte_changes, bus_errors, resets, busy_resets);
    $display(
        "tb_mmu: %0d misses to one page in two slots, %0d of them without a fault, %0d walked twice",
        shared_misses, shared_walks, duplicate_walks);
    $display("tb_mmu: events: %0d l2 tlb misses, %0d walks, %0d from the page-walk cache",
             l2_misses, walks, cached_walks);
    // every kind of stimulus must have happened
    begin
      string thin = "";
      if (fills < REQUESTS / 10) thin = {thin, " fills"};
      if (page_faults < 50) thin = {thin, " page-faults"};
      if (access_faults < 20) thin = {thin, " access-faults"};
      if (updates < 10) thin = {thin, " a/d-updates"};
      if (superpages < 20) thin = {thin, " superpages"};
      if (splits < 5) thin = {thin, " splits"};
      if (dropped == 0) thin = {thin, " dropped"};
      if (busy_fences == 0) thin = {thin, " busy-fences"};
      if (pte_changes < 5) thin = {thin, " pte-changes"};
      if (bus_errors == 0) thin = {thin, " bus-errors"};
      if (busy_resets == 0) thin = {thin, " resets-in-a-walk"};
      if (shared_misses < 10 || shared_walks == 0) thin = {thin, " shared-misses"};
      if (walks == 0 || l2_misses == 0 || walks >= checked) thin = {thin, " walk-events"};
      if (cached_walks == 0 || cached_walks > walks) thin = {thin, " walk-cache-events"};
      if (thin != "") fail({"coverage too thin:", thin});
    end
    if (errors == 0) $display("PASS tb_mmu");
    else $fatal(1, "FAIL tb_mmu: %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "FAIL tb_mmu: time-out");
  end

endmodule
