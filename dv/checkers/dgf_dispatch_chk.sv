module dgf_dispatch_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RENAME_WIDTH-1:0] renamed_valid,
    input renamed_op_t [RENAME_WIDTH-1:0] renamed_op,
    input steer_t [RENAME_WIDTH-1:0] renamed_steer,
    input logic [2:0] renamed_taken,
    input logic [NUM_PIPES-1:0][QUEUE_WRITES-1:0] queue_valid,
    input uop_t [NUM_PIPES-1:0][QUEUE_WRITES-1:0] queue_uop,
    input logic [NUM_PIPES-1:0][3:0] queue_free,
    input logic [RENAME_WIDTH-1:0] rob_valid,
    input logic [ROB_IDX_W:0] rob_free,
    input logic kill,
    input logic [SLOT_CLASSES-1:0][2:0] slots
);

  int unsigned uops;
  always_comb begin
    uops = 0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) uops += $countones(queue_valid[pipe]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) uops <= DISPATCH_UOPS)
  else $error("%m: %0d micro-ops in one cycle", uops);

  assert property (@(posedge clk) disable iff (!rst_n) kill |-> queue_valid == '0 && rob_valid == '0)
  else $error("%m: dispatch in a cycle that kills");

  assert property (@(posedge clk) disable iff (!rst_n)
      (rob_valid & (rob_valid + 1'b1)) == '0 && int'(renamed_taken) == $countones(
      rob_valid
  ))
  else $error("%m: rob allocation is not the taken prefix");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(rob_valid) <= int'(rob_free))
  else $error("%m: rob overfilled");

  assert property (@(posedge clk) disable iff (!rst_n) (rob_valid & ~renamed_valid) == '0)
  else $error("%m: allocated an empty slot");

  // rename's classes of each op agree with the op
  for (genvar slot = 0; slot < RENAME_WIDTH; slot++) begin : g_steer
    logic none;
    logic load;
    logic store;
    pipe_e pipe;
    always_comb begin
      case (renamed_op[slot].m.f.fu)
        FU_BRANCH, FU_CSR, FU_SYSTEM: pipe = PIPE_ALUBR;
        FU_MUL, FU_DIV, FU_I2F: pipe = PIPE_MULDIV;
        FU_LOAD, FU_STORE, FU_AMO: pipe = load ? PIPE_LD : PIPE_ST;
        FU_FMA: pipe = PIPE_FP0;
        FU_FADD, FU_FMISC, FU_FCVT, FU_FDIV: pipe = PIPE_FP1;
        default: pipe = PIPE_ALU0;
      endcase
    end
    assign none = renamed_op[slot].m.f.zero_idiom || renamed_op[slot].m.fault.valid ||
        renamed_op[slot].m.f.fu inside {FU_NONE} ||
        (renamed_op[slot].m.f.fu == FU_SYSTEM && renamed_op[slot].m.f.op != 6'(SYS_SFENCE_VMA));
    assign load = !none && (renamed_op[slot].m.f.fu == FU_LOAD ||
        (renamed_op[slot].m.f.fu == FU_AMO && renamed_op[slot].m.f.op == 6'(AMO_LR)));
    assign store = !none && !load && renamed_op[slot].m.f.fu inside {FU_STORE, FU_AMO};

    assert property (@(posedge clk) disable iff (!rst_n)
        renamed_valid[slot] |-> renamed_steer[slot].no_uop == none &&
        renamed_steer[slot].load == load && renamed_steer[slot].store == store &&
        (none || (renamed_steer[slot].pipe == pipe &&
                  (pipe == PIPE_ALU0) == renamed_steer[slot].alu)))
    else $error("%m: rename's classes disagree with the op");
  end

  // slot classes count the cycle two before
  int unsigned slot_total;
  always_comb begin
    slot_total = 0;
    for (int index = 0; index < SLOT_CLASSES; index++) slot_total += slots[index];
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) |-> slot_total == RENAME_WIDTH)
  else $error("%m: %0d slots counted in one cycle", slot_total);

  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) |-> int'(slots[SLOT_FILLED]) ==
      $past(kill ? $countones(renamed_valid) : int'(renamed_taken), 2))
  else $error("%m: filled slots are not the taken or killed macro-ops");

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[pipe][1] |-> queue_valid[pipe][0])
    else $error("%m: second queue slot without the first");

    assert property (@(posedge clk) disable iff (!rst_n) 4'($countones(
        queue_valid[pipe]
    )) <= queue_free[pipe])
    else $error("%m: queue overfilled");

    for (genvar write = 0; write < QUEUE_WRITES; write++) begin : g_write
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid[pipe][write] |-> int'(queue_uop[pipe][write].pipe) == pipe)
      else $error("%m: micro-op names another pipe");
    end
  end

endmodule
