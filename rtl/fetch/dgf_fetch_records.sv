module dgf_fetch_records
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // allocation from decode, written the cycle after decode takes its index
    input  logic                        allocate,
    input  logic                        reserved,
    input  record_t                     allocate_record,
    output brq_idx_t                    write_index,
    output logic                        full,
    output brq_idx_t                    allocate_index,
    // resolution from the branch unit
    input  logic                        resolve,
    input  brq_idx_t                    resolve_index,
    input  logic                        resolve_taken,
    input  target_t                     resolve_target,
    input  logic                        mispredict,
    input  logic                        flush,
    // release at commit
    input  logic     [COMMIT_WIDTH-1:0] commit,
    // repair read, one cycle after mispredict
    output record_t                     read_record,
    // training, in order
    output logic                        train_available,
    input  logic                        train_read,
    output logic                        train_data_valid,
    output logic                        train_taken,
    output logic                        train_mispredicted,
    output target_t                     train_target,
    input  logic                        train_done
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

  always_comb begin
    commit_count = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      commit_count = commit_count + 3'(commit[i]);
    end
  end

  // a record taken but not yet written counts as allocated
  assign full            = (tail - head + pointer_t'(reserved)) == pointer_t'(BRQ_DEPTH);
  assign write_index     = tail[BRQ_IDX_W-1:0];
  assign allocate_index  = tail[BRQ_IDX_W-1:0] + BRQ_IDX_W'(reserved);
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
      if (train_read && !mispredict) begin
        read_next <= read_next + 1'b1;
      end
      if (train_done) begin
        head <= head + 1'b1;
      end
    end
  end

endmodule
