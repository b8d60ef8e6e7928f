module dgf_fetch_ftq
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            out_of_reset,
    // redirects
    input  logic            backend_redirect,
    input  logic            any_redirect,
    input  vaddr_t          redirect_pc,
    input  ftq_idx_t        redirect_ftq,
    output ftq_idx_t        redirect_index,
    // allocation in p1, or of a stub in p2
    input  logic            p1_allocate,
    input  vaddr_t          p1_pc,
    input  logic            stub_allocate,
    input  vaddr_t          stub_pc,
    output ftq_idx_t        tail_index,
    output ftq_pointer_t    used,
    // prediction from p2
    input  logic            prediction_write,
    input  ftq_idx_t        prediction_slot,
    input  ftq_prediction_t prediction,
    // release from decode, registered
    input  logic            release_valid,
    input  ftq_idx_t        release_ftq,
    output ftq_entry_t      release_entry,
    // reads for decode
    input  ftq_idx_t        read_ftq,
    output logic            pred_taken,
    output offset_t         pred_offset,
    output target_t         pred_target,
    output ftq_entry_t      redirect_entry,
    input  ftq_idx_t        record_ftq,
    output ftq_entry_t      record_entry,
    // toward the icache
           dgf_ftq_if.fetch ftq
);

  ftq_entry_t entries[FTQ_DEPTH];
  ftq_pointer_t head;
  ftq_pointer_t send;
  ftq_pointer_t tail;
  ftq_pointer_t redirect_slot;
  logic send_from_p1;

  function automatic ftq_pointer_t pointer_of(ftq_idx_t index, ftq_pointer_t base);
    return {(index >= base[FTQ_IDX_W-1:0]) ? base[FTQ_IDX_W] : ~base[FTQ_IDX_W], index};
  endfunction

  // pointers
  assign used = tail - head;
  assign tail_index = tail[FTQ_IDX_W-1:0];
  assign redirect_index = redirect_slot[FTQ_IDX_W-1:0];
  assign redirect_slot = backend_redirect ? tail : pointer_of(redirect_ftq, head) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      send <= '0;
      tail <= '0;
    end else begin
      if (backend_redirect) begin
        head <= redirect_slot;
      end else if (release_valid) begin
        head <= pointer_of(release_ftq, head) + 1'b1;
      end
      if (any_redirect) begin
        tail <= redirect_slot + 1'b1;
        send <= (ftq.ready) ? redirect_slot + 1'b1 : redirect_slot;
      end else begin
        if (p1_allocate || stub_allocate) tail <= tail + 1'b1;
        if (ftq.valid && ftq.ready) send <= send + 1'b1;
      end
    end
  end

  // entry writes: the address when the block is allocated, the prediction from p2. Each half of
  // an entry is clocked only in the cycle that writes it, and the data is shared by every entry.
  logic address_write;
  ftq_idx_t address_slot;
  logic address_invalid;
  target_t address_pc;
  logic [FTQ_DEPTH-1:0] pred_valid_q;

  always_comb begin
    address_write = any_redirect || p1_allocate || stub_allocate;
    address_slot  = any_redirect ? redirect_slot[FTQ_IDX_W-1:0] : tail[FTQ_IDX_W-1:0];
    if (any_redirect) begin
      address_invalid = redirect_pc.invalid;
      address_pc      = redirect_pc.addr[VADDR_W-1:1];
    end else if (p1_allocate) begin
      address_invalid = p1_pc.invalid;
      address_pc      = p1_pc.addr[VADDR_W-1:1];
    end else begin
      address_invalid = stub_pc.invalid;
      address_pc      = stub_pc.addr[VADDR_W-1:1];
    end
  end

  always_ff @(posedge clk) begin
    if (any_redirect) begin
      pred_valid_q[redirect_slot[FTQ_IDX_W-1:0]] <= 1'b0;
    end else if (prediction_write) begin
      pred_valid_q[prediction_slot] <= 1'b1;
    end
  end

  for (genvar i = 0; i < FTQ_DEPTH; i++) begin : g_entry
    logic address_clk;
    logic prediction_clk;
    logic pc_invalid;
    target_t pc;
    ftq_prediction_t stored;

    dgf_clock_gate u_address_gate (
        .clk        (clk),
        .enable     (address_write && (address_slot == ftq_idx_t'(i))),
        .test_enable(1'b0),
        .gated_clk  (address_clk)
    );

    dgf_clock_gate u_prediction_gate (
        .clk        (clk),
        .enable     (prediction_write && (prediction_slot == ftq_idx_t'(i))),
        .test_enable(1'b0),
        .gated_clk  (prediction_clk)
    );

    always_ff @(posedge address_clk) begin
      pc_invalid <= address_invalid;
      pc         <= address_pc;
    end

    always_ff @(posedge prediction_clk) stored <= prediction;

    always_comb begin
      entries[i].pc_invalid   = pc_invalid;
      entries[i].pc           = pc;
      entries[i].pred_valid   = pred_valid_q[i];
      entries[i].pred_taken   = stored.taken;
      entries[i].pred_settled = stored.settled;
      entries[i].pred_offset  = stored.offset;
      entries[i].pred_target  = stored.target;
      entries[i].hist         = stored.hist;
      entries[i].ras_pointer  = stored.ras_pointer;
      entries[i].ras_top      = stored.ras_top;
    end
  end

  // toward the icache
  // no block is offered in reset, the first cycle of which still sees the old queue
  // an empty queue passes the block in p1 straight on, a cycle before its prediction is made
  assign send_from_p1 = p1_allocate && (send == tail);
  assign ftq.valid = rst_n && out_of_reset && (any_redirect || (send != tail) || send_from_p1);

  always_comb begin
    if (any_redirect) begin
      ftq.pc = redirect_pc;
    end else if (send_from_p1) begin
      ftq.pc = p1_pc;
    end else begin
      ftq.pc.invalid = entries[send[FTQ_IDX_W-1:0]].pc_invalid;
      ftq.pc.addr    = {entries[send[FTQ_IDX_W-1:0]].pc, 1'b0};
    end
  end

  assign ftq.ftq   = any_redirect ? redirect_slot[FTQ_IDX_W-1:0] : send[FTQ_IDX_W-1:0];
  assign ftq.flush = out_of_reset && any_redirect;

  // prediction joins its packet in decode; the block sent at a redirect reaches decode while its
  // prediction is still in p2, so that prediction bypasses the queue
  always_comb begin
    if (prediction_write && (read_ftq == prediction_slot)) begin
      pred_taken  = prediction.taken;
      pred_offset = prediction.offset;
      pred_target = prediction.target;
    end else begin
      pred_taken  = entries[read_ftq].pred_taken;
      pred_offset = entries[read_ftq].pred_offset;
      pred_target = entries[read_ftq].pred_target;
    end
  end

  // reads for a decode redirect, a branch record and a release each have their own port
  assign redirect_entry = entries[redirect_ftq];
  assign record_entry   = entries[record_ftq];
  assign release_entry  = entries[release_ftq];

endmodule
