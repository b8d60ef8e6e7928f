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

  // The reset walk clears every entry, because a return predicted from an empty stack feeds the
  // next fetch address. Each entry is clocked only when it is written.
  target_t shared_data;
  assign shared_data = clear ? '0 : repair ? repair_link : push_target;

  for (genvar e = 0; e < RAS_DEPTH; e++) begin : g_entry
    logic write;
    logic top_write;
    logic entry_clk;

    always_comb begin
      top_write = !clear && repair && (repair_pointer == RAS_IDX_W'(e));
      if (clear) write = clear_index == RAS_IDX_W'(e);
      else if (repair)
        write = top_write || (repair_push && (repair_pointer + 1'b1 == RAS_IDX_W'(e)));
      else write = push && (pointer + 1'b1 == RAS_IDX_W'(e));
    end

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (write),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    target_t value;
    always_ff @(posedge entry_clk) value <= top_write ? repair_top : shared_data;
    assign entries[e] = value;
  end

endmodule
