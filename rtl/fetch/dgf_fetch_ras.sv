module dgf_fetch_ras
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic    [RAS_IDX_W-1:0] clear_index,
    input  logic                    push,
    input  logic                    pop,
    input  target_t                 push_target,
    input  logic                    repair,
    input  logic    [RAS_IDX_W-1:0] repair_pointer,
    input  target_t                 repair_top,
    input  logic                    repair_push,
    input  logic                    repair_pop,
    input  target_t                 repair_link,
    output logic    [RAS_IDX_W-1:0] pointer,
    output target_t                 top
);

  target_t entries[RAS_DEPTH];

  assign top = entries[pointer];

  // the stack wraps, so a deep call chain overwrites its oldest return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (repair) begin
      if (repair_push) pointer <= repair_pointer + 1'b1;
      else if (repair_pop) pointer <= repair_pointer - 1'b1;
      else pointer <= repair_pointer;
    end else if (push) begin
      pointer <= pointer + 1'b1;
    end else if (pop) begin
      pointer <= pointer - 1'b1;
    end
  end

  // the reset walk clears every entry, because a return predicted from an empty stack feeds the
  // next fetch address
  always_ff @(posedge clk) begin
    if (clear) begin
      entries[clear_index] <= '0;
    end else if (repair) begin
      entries[repair_pointer] <= repair_top;
      if (repair_push) entries[repair_pointer+1'b1] <= repair_link;
    end else if (push) begin
      entries[pointer+1'b1] <= push_target;
    end
  end

endmodule
