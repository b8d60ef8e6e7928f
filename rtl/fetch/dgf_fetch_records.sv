module dgf_fetch_records
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // allocation from decode, written the cycle after decode takes its index
    input  logic                                         cancel,
    input  logic       [DECODE_WIDTH-1:0]                record_valid,
    input  logic       [DECODE_WIDTH-1:0][ OFFSET_W-1:0] record_offset,
    input  logic       [DECODE_WIDTH-1:0]                record_straddle,
    input  logic       [DECODE_WIDTH-1:0]                record_jalr,
    input  logic       [DECODE_WIDTH-1:0]                record_call,
    input  logic       [DECODE_WIDTH-1:0]                record_return,
    input  logic       [DECODE_WIDTH-1:0][FTQ_IDX_W-1:0] record_ftq,
    output logic                                         pending_valid,
    output ftq_idx_t                                     pending_ftq,
    // the block's entry supplies the address and repair state
    /* verilator lint_off UNUSEDSIGNAL */
    input  ftq_entry_t                                   pending_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         full,
    output brq_idx_t                                     allocate_index,
    // resolution from the branch unit
    input  logic                                         resolve,
    input  brq_idx_t                                     resolve_index,
    input  logic                                         resolve_taken,
    input  target_t                                      resolve_target,
    input  logic                                         mispredict,
    input  logic                                         flush,
    // release at commit
    input  logic       [COMMIT_WIDTH-1:0]                commit,
    // history of the resolving branch's record
    output hist_t                                        resolve_hist,
    output logic       [             1:0]                resolve_end,
    // repair read, one cycle after mispredict
    output record_t                                      read_record,
    // training, in order
    output logic                                         train_available,
    output logic                                         train_quiet,
    input  logic                                         train_read,
    output logic                                         train_data_valid,
    output logic                                         train_data_quiet,
    output logic                                         train_taken,
    output logic                                         train_mispredicted,
    output target_t                                      train_target
);

  localparam int PointerWidth = BRQ_IDX_W + 1;

  typedef logic [PointerWidth-1:0] pointer_t;

  pointer_t tail;
  pointer_t committed;
  pointer_t read_next;
  pointer_t head;
  logic [2:0] commit_count;
  logic [BRQ_IDX_W-1:0] read_address;
  logic read_enable;
  logic [TARGET_W+1:0] outcome;
  logic [BRQ_DEPTH-1:0] settled;
  logic allocate_settled;

  always_comb begin
    commit_count = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      commit_count = commit_count + 3'(commit[i]);
    end
  end

  // Records are taken from decode into registers and written a cycle later, so rename's ready,
  // which is part of record_valid, ends at these registers. The lanes' fields load every cycle
  // and the registered valid bits pick the lane.
  logic [DECODE_WIDTH-1:0] pending_lanes;
  logic pending;
  logic allocate;
  record_t allocate_record;
  logic [DECODE_WIDTH-1:0][OFFSET_W-1:0] lane_offset;
  logic [DECODE_WIDTH-1:0] lane_straddle;
  logic [DECODE_WIDTH-1:0] lane_jalr;
  logic [DECODE_WIDTH-1:0] lane_call;
  logic [DECODE_WIDTH-1:0] lane_return;
  logic [DECODE_WIDTH-1:0][FTQ_IDX_W-1:0] lane_ftq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_lanes <= '0;
    end else begin
      pending_lanes <= (full || cancel) ? '0 : record_valid;
    end
  end

  always_ff @(posedge clk) begin
    lane_offset   <= record_offset;
    lane_straddle <= record_straddle;
    lane_jalr     <= record_jalr;
    lane_call     <= record_call;
    lane_return   <= record_return;
    lane_ftq      <= record_ftq;
  end

  // a younger back-end redirect drops the pending record with its group
  assign pending  = pending_lanes != '0;
  assign allocate = pending && !cancel;

  assign pending_valid = pending;

  always_comb begin
    allocate_record = '0;
    pending_ftq = '0;
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      if (pending_lanes[i]) begin
        allocate_record.offset   = lane_offset[i];
        allocate_record.straddle = lane_straddle[i];
        allocate_record.jalr     = lane_jalr[i];
        allocate_record.call     = lane_call[i];
        allocate_record.ret      = lane_return[i];
        pending_ftq              = lane_ftq[i];
      end
    end
    allocate_record.block       = pending_entry.pc[TARGET_W-1:OFFSET_W];
    allocate_record.hist        = pending_entry.hist;
    allocate_record.ras_pointer = pending_entry.ras_pointer;
    allocate_record.ras_top     = pending_entry.ras_top;
  end

  // a record taken but not yet written counts as allocated
  assign full = (tail - head + pointer_t'(pending)) == pointer_t'(BRQ_DEPTH);
  assign allocate_index = tail[BRQ_IDX_W-1:0] + BRQ_IDX_W'(pending);

  // the record of the block's settled exit
  assign allocate_settled = pending_entry.pred_settled &&
      (allocate_record.offset == pending_entry.pred_offset) && !allocate_record.jalr &&
      !allocate_record.straddle;

  // history of each record, kept in flops so a mispredict repairs it in its own cycle
  hist_t record_hist[BRQ_DEPTH];
  logic [1:0] record_end[BRQ_DEPTH];

  for (genvar r = 0; r < BRQ_DEPTH; r++) begin : g_record
    logic record_clk;
    hist_t hist;
    logic [1:0] end_bits;

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (allocate && (tail[BRQ_IDX_W-1:0] == brq_idx_t'(r))),
        .test_enable(1'b0),
        .gated_clk  (record_clk)
    );

    always_ff @(posedge record_clk) begin
      hist     <= allocate_record.hist;
      end_bits <= allocate_record.offset[1:0];
    end

    assign record_hist[r] = hist;
    assign record_end[r]  = end_bits;
  end

  // A record of a settled exit would write the arrays with what they hold, so when it resolves as
  // predicted it skips the array read and leaves as soon as the record is read. A mispredict clears
  // the flag.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (allocate) begin
      settled[tail[BRQ_IDX_W-1:0]] <= allocate_settled;
    end else if (mispredict) begin
      settled[resolve_index] <= 1'b0;
    end
  end

  assign train_quiet     = settled[read_next[BRQ_IDX_W-1:0]];
  assign resolve_hist    = record_hist[resolve_index];
  assign resolve_end     = record_end[resolve_index];
  assign train_available = (read_next != committed) && !mispredict;
  assign read_enable     = mispredict || train_read;
  assign read_address    = mispredict ? resolve_index : read_next[BRQ_IDX_W-1:0];

  // payload written once at allocation
  dgf_ram_1r1w #(
      .DEPTH(BRQ_DEPTH),
      .WIDTH($bits(record_t))
  ) u_payload (
      .clk       (clk),
      .read_en   (read_enable),
      .read_addr (read_address),
      .read_data (read_record),
      .write_en  (allocate),
      .write_addr(tail[BRQ_IDX_W-1:0]),
      .write_data(allocate_record)
  );

  // outcome written at resolution
  dgf_ram_1r1w #(
      .DEPTH(BRQ_DEPTH),
      .WIDTH(TARGET_W + 2)
  ) u_outcome (
      .clk       (clk),
      .read_en   (train_read && !mispredict),
      .read_addr (read_next[BRQ_IDX_W-1:0]),
      .read_data (outcome),
      .write_en  (resolve),
      .write_addr(resolve_index),
      .write_data({mispredict, resolve_taken, resolve_target})
  );

  assign train_mispredicted = outcome[TARGET_W+1];
  assign train_taken = outcome[TARGET_W];
  assign train_target = outcome[TARGET_W-1:0];

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail             <= '0;
      committed        <= '0;
      read_next        <= '0;
      head             <= '0;
      train_data_valid <= 1'b0;
      train_data_quiet <= 1'b0;
    end else begin
      if (flush) begin
        tail <= committed + pointer_t'(commit_count);
      end else if (mispredict) begin
        // the mispredicted branch keeps its record, and younger ones go
        tail <= {(resolve_index < tail[BRQ_IDX_W-1:0]) ? tail[BRQ_IDX_W] : ~tail[BRQ_IDX_W],
                 resolve_index} + 1'b1;
      end else if (allocate) begin
        tail <= tail + 1'b1;
      end
      committed        <= committed + pointer_t'(commit_count);
      train_data_valid <= train_read && !mispredict;
      train_data_quiet <= train_read && !mispredict && train_quiet;
      if (train_read && !mispredict) begin
        read_next <= read_next + 1'b1;
      end
      // the training stage holds all it needs once the record is read
      if (train_data_valid) begin
        head <= head + 1'b1;
      end
    end
  end

endmodule
