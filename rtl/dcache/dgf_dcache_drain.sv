module dgf_dcache_drain
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic walking,

    // committed stores from the lsu
    input  logic                      store_valid,
    output logic                      store_ready,
    input  word_addr_t                store_paddr,
    input  xlen_t                     store_data,
    input  logic       [         7:0] store_mask,
    input  logic                      store_uncached,
    input  logic       [SQ_IDX_W-1:0] store_id,
    output logic                      store_done,
    output logic       [SQ_IDX_W-1:0] store_done_id,

    // issue into the pipe, and replays back to an older entry
    input  logic           issue,
    input  logic           rewind,
    input  drain_pointer_t rewind_entry,
    input  logic           rewind_older,
    output logic           can_issue,
    output drain_pointer_t issue_entry,
    output word_addr_t     issue_addr,

    // a miss blocks the queue until its fill
    input logic     block,
    input mshr_id_t block_mshr,
    input logic     refill_valid,
    input mshr_id_t refill_mshr,
    input logic     refill_error,

    // completion in stage 3, and the entry it writes
    input  logic                          complete,
    input  logic                          in_flight,
    input  logic  [DrainPointerWidth-2:0] write_slot,
    output xlen_t                         write_data,
    output logic  [                  7:0] write_mask,

    // the oldest entry: an i/o store, or a store dropped after a failed fill
    input  logic             io_taken,
    input  logic             io_done,
    output logic             io_pending,
    output logic             drop,
    output word_addr_t       head_addr,
    output xlen_t            head_data,
    output logic       [7:0] head_mask
);

  word_addr_t [DrainDepth-1:0] addr;
  xlen_t [DrainDepth-1:0] data;
  logic [DrainDepth-1:0][7:0] mask;
  logic [DrainDepth-1:0] uncached;
  logic [DrainDepth-1:0][SQ_IDX_W-1:0] id;
  drain_pointer_t head;
  drain_pointer_t tail;
  logic blocked;
  mshr_id_t blocked_on;
  logic failed;
  io_state_e io_state;
  logic push;
  logic pop;
  logic [DrainPointerWidth-2:0] head_slot;
  logic [DrainPointerWidth-2:0] issue_slot;

  assign head_slot = head[DrainPointerWidth-2:0];
  assign issue_slot = issue_entry[DrainPointerWidth-2:0];
  assign store_ready = !walking && ((tail - head) != DrainPointerWidth'(DrainDepth));
  assign push = store_valid && store_ready;
  assign drop = failed && !in_flight;
  assign pop = complete || drop || io_done;
  assign can_issue = (issue_entry != tail) && !blocked && !failed && !uncached[issue_slot] &&
      (io_state == IO_IDLE);
  assign io_pending = (io_state == IO_PENDING);
  assign issue_addr = addr[issue_slot];
  assign write_data = data[write_slot];
  assign write_mask = mask[write_slot];
  assign head_addr = addr[head_slot];
  assign head_data = data[head_slot];
  assign head_mask = mask[head_slot];

  always_ff @(posedge clk) begin
    if (push) begin
      addr[tail[DrainPointerWidth-2:0]] <= store_paddr;
      data[tail[DrainPointerWidth-2:0]] <= store_data;
      mask[tail[DrainPointerWidth-2:0]] <= store_mask;
      uncached[tail[DrainPointerWidth-2:0]] <= store_uncached;
      id[tail[DrainPointerWidth-2:0]] <= store_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      issue_entry <= '0;
      blocked <= 1'b0;
      blocked_on <= '0;
      failed <= 1'b0;
      io_state <= IO_IDLE;
      store_done <= 1'b0;
      store_done_id <= '0;
    end else begin
      if (push) tail <= tail + 1'b1;
      if (pop) head <= head + 1'b1;

      if (rewind) begin
        issue_entry <= rewind_entry;
      end else if (issue || drop || io_done) begin
        issue_entry <= issue_entry + 1'b1;
      end

      // a replay of an older entry lifts the block, and the younger one finds its miss again
      if (rewind_older) begin
        blocked <= 1'b0;
        failed  <= 1'b0;
      end else if (block) begin
        blocked <= 1'b1;
        blocked_on <= block_mshr;
      end else if (blocked && refill_valid && (refill_mshr == blocked_on)) begin
        blocked <= 1'b0;
        failed  <= refill_error;
      end else if (drop) begin
        failed <= 1'b0;
      end

      // an i/o store goes alone, once it is the oldest and nothing is in flight
      case (io_state)
        IO_IDLE:
        if ((issue_entry != tail) && uncached[issue_slot] && (issue_entry == head) && !in_flight) begin
          io_state <= IO_PENDING;
        end
        IO_PENDING: if (io_taken) io_state <= IO_SENT;
        IO_SENT: if (io_done) io_state <= IO_IDLE;
        default: ;
      endcase

      store_done <= pop;
      store_done_id <= id[head_slot];
    end
  end

endmodule
