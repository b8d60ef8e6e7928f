module dgf_rob_array
  import dgf_pkg::*;
  import dgf_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation, already accepted
    input logic       [RENAME_WIDTH-1:0] alloc_valid,
    input rob_id_t    [RENAME_WIDTH-1:0] alloc_id,
    input rob_entry_t [RENAME_WIDTH-1:0] alloc_entry,
    input logic       [RENAME_WIDTH-1:0] alloc_complete,
    input rob_event_t                    alloc_event,

    // completions inside the window
    input logic      [NumDonePorts-1:0]      done_valid,
    input rob_id_t   [NumDonePorts-1:0]      done_rob,
    input uop_part_e [NumDonePorts-1:0]      done_part,
    input exc_t      [NumDonePorts-1:0]      done_exc,
    input xlen_t     [NumDonePorts-1:0]      done_tval,
    input logic      [NumDonePorts-1:0]      done_replay,
    input logic      [NumDonePorts-1:0][4:0] done_fflags,

    // event removal
    input logic    squash_valid,
    input rob_id_t squash_rob,
    input logic    event_clear,

    // head entries
    input  logic       [   ROB_IDX_W-1:0]      read_idx,
    input  logic       [   ROB_IDX_W-1:0]      head_idx,
    output rob_entry_t [COMMIT_WIDTH-1:0]      slot_entry,
    output logic       [COMMIT_WIDTH-1:0]      slot_done,
    output logic       [COMMIT_WIDTH-1:0][4:0] slot_fflags,
    output rob_event_t                         event_q
);

  localparam int EntryW = $bits(rob_entry_t);
  localparam int Candidates = NumDonePorts + 1;

  // bank writes
  // consecutive ids fall in consecutive banks because the depth is a multiple of the bank count
  logic       [RobBanks-1:0]              bank_write;
  logic       [RobBanks-1:0][RobRowW-1:0] bank_write_row;
  rob_entry_t [RobBanks-1:0]              bank_write_entry;
  logic       [RobBanks-1:0][RobRowW-1:0] bank_read_row;
  rob_entry_t [RobBanks-1:0]              bank_read_entry;

  always_comb begin
    for (int b = 0; b < RobBanks; b++) begin
      bank_write[b]       = 1'b0;
      bank_write_row[b]   = '0;
      bank_write_entry[b] = alloc_entry[0];
      for (int j = 0; j < RENAME_WIDTH; j++) begin
        if (alloc_valid[j] && (alloc_id[j].idx[RobBankW-1:0] == RobBankW'(b))) begin
          bank_write[b]       = 1'b1;
          bank_write_row[b]   = alloc_id[j].idx[ROB_IDX_W-1:RobBankW];
          bank_write_entry[b] = alloc_entry[j];
        end
      end
    end
  end

  // bank reads for the next head
  logic [RobRowW-1:0] read_row;
  logic [RobRowW-1:0] read_next_row;

  assign read_row      = read_idx[ROB_IDX_W-1:RobBankW];
  assign read_next_row = (read_row == RobRowW'(RobRows - 1)) ? '0 : read_row + 1'b1;

  always_comb begin
    for (int b = 0; b < RobBanks; b++) begin
      bank_read_row[b] = (RobBankW'(b) >= read_idx[RobBankW-1:0]) ? read_row : read_next_row;
    end
  end

  for (genvar b = 0; b < RobBanks; b++) begin : g_bank
    logic [EntryW-1:0] read_data;

    dgf_ram_1r1w #(
        .DEPTH(RobRows),
        .WIDTH(EntryW)
    ) u_bank (
        .clk       (clk),
        .read_en   (1'b1),
        .read_addr (bank_read_row[b]),
        .read_data (read_data),
        .write_en  (bank_write[b]),
        .write_addr(bank_write_row[b]),
        .write_data(bank_write_entry[b])
    );

    assign bank_read_entry[b] = read_data;
  end

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      slot_entry[k] = bank_read_entry[RobBankW'(head_idx[RobBankW-1:0]+RobBankW'(k))];
    end
  end

  // completion state
  // a store or amo waits for both halves; the second flag is preset for everything else
  logic [ROB_DEPTH-1:0]      done_first;
  logic [ROB_DEPTH-1:0]      done_second;
  logic [ROB_DEPTH-1:0][4:0] entry_fflags;

  logic [ROB_DEPTH-1:0]      set_first;
  logic [ROB_DEPTH-1:0]      set_second;
  logic [ROB_DEPTH-1:0][4:0] set_fflags;
  logic [ROB_DEPTH-1:0]      allocated;
  logic [ROB_DEPTH-1:0]      allocated_complete;
  logic [ROB_DEPTH-1:0]      allocated_single;

  always_comb begin
    set_first          = '0;
    set_second         = '0;
    set_fflags         = '0;
    allocated          = '0;
    allocated_complete = '0;
    allocated_single   = '0;
    for (int e = 0; e < ROB_DEPTH; e++) begin
      for (int p = 0; p < NumDonePorts; p++) begin
        if (done_valid[p] && (done_rob[p].idx == ROB_IDX_W'(e))) begin
          if (done_part[p] == UOP_STD) set_second[e] = 1'b1;
          else set_first[e] = 1'b1;
          if (p == PortMulDiv || p == PortFp0 || p == PortFp1) begin
            set_fflags[e] = set_fflags[e] | done_fflags[p];
          end
        end
      end
      for (int j = 0; j < RENAME_WIDTH; j++) begin
        if (alloc_valid[j] && (alloc_id[j].idx == ROB_IDX_W'(e))) begin
          allocated[e]          = 1'b1;
          allocated_complete[e] = alloc_complete[j];
          allocated_single[e]   = !alloc_entry[j].store;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ROB_DEPTH; e++) begin
      if (allocated[e]) begin
        done_first[e]   <= allocated_complete[e];
        done_second[e]  <= allocated_complete[e] || allocated_single[e];
        entry_fflags[e] <= '0;
      end else begin
        done_first[e]   <= done_first[e] || set_first[e];
        done_second[e]  <= done_second[e] || set_second[e];
        entry_fflags[e] <= entry_fflags[e] | set_fflags[e];
      end
    end
  end

  // head slots, read by bank as the entries are; a bank below the head's gives the next row
  logic [ RobRowW-1:0]      head_row;
  logic [ RobRowW-1:0]      head_next_row;
  logic [RobBanks-1:0]      bank_done;
  logic [RobBanks-1:0][4:0] bank_fflags;

  assign head_row      = head_idx[ROB_IDX_W-1:RobBankW];
  assign head_next_row = (head_row == RobRowW'(RobRows - 1)) ? '0 : head_row + 1'b1;

  always_comb begin
    for (int b = 0; b < RobBanks; b++) begin
      logic [ROB_IDX_W-1:0] idx;
      idx = {(RobBankW'(b) >= head_idx[RobBankW-1:0]) ? head_row : head_next_row, RobBankW'(b)};
      bank_done[b] = done_first[idx] && done_second[idx];
      bank_fflags[b] = entry_fflags[idx];
    end
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      slot_done[k]   = bank_done[RobBankW'(head_idx[RobBankW-1:0]+RobBankW'(k))];
      slot_fflags[k] = bank_fflags[RobBankW'(head_idx[RobBankW-1:0]+RobBankW'(k))];
    end
  end

  // oldest event
  rob_event_t [Candidates-1:0] candidate;
  rob_event_t                  current;
  rob_event_t                  oldest;

  always_comb begin
    current = event_q;
    if (squash_valid && rob_older(squash_rob, event_q.rob)) current.valid = 1'b0;

    for (int p = 0; p < NumDonePorts; p++) begin
      candidate[p].valid  = done_valid[p] && (done_exc[p].valid || done_replay[p]);
      candidate[p].rob    = done_rob[p];
      candidate[p].replay = !done_exc[p].valid;
      candidate[p].cause  = done_exc[p].cause;
      candidate[p].tval   = done_tval[p];
    end
    candidate[NumDonePorts] = alloc_event;

  end

  // every pair of entrants is compared at once and the one that beats all others is taken
  // by an and-or, because a tree of compare-and-select levels missed the clock. On equal
  // ids the held event wins, then the ports in order, then the allocation.
  localparam int Entrants = Candidates + 1;

  rob_event_t [Entrants-1:0] entrant;
  logic [Entrants-1:0][Entrants-1:0] beats;
  logic [Entrants-1:0] wins;

  always_comb begin
    entrant[0] = current;
    for (int k = 0; k < Candidates; k++) entrant[k+1] = candidate[k];

    beats = '1;
    for (int k = 0; k < Entrants; k++) begin
      for (int m = k + 1; m < Entrants; m++) begin
        beats[k][m] = !rob_older(entrant[m].rob, entrant[k].rob);
        beats[m][k] = !beats[k][m];
      end
    end

    for (int k = 0; k < Entrants; k++) begin
      wins[k] = entrant[k].valid;
      for (int m = 0; m < Entrants; m++) begin
        if (m != k) wins[k] = wins[k] && (!entrant[m].valid || beats[k][m]);
      end
    end

    oldest = '0;
    for (int k = 0; k < Entrants; k++) oldest |= wins[k] ? entrant[k] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || event_clear) begin
      event_q.valid <= 1'b0;
    end else begin
      event_q.valid <= oldest.valid;
    end
    event_q.rob    <= oldest.rob;
    event_q.replay <= oldest.replay;
    event_q.cause  <= oldest.cause;
    event_q.tval   <= oldest.tval;
  end

endmodule
