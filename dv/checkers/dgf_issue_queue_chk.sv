module dgf_issue_queue_chk
  import dgf_pkg::*;
  import dgf_issue_pkg::*;
#(
    parameter pipe_e PIPE = PIPE_ALU0,
    parameter int DEPTH = 8,
    parameter int SELECTS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [QUEUE_WRITES-1:0] write_valid,
    input uop_t [QUEUE_WRITES-1:0] write_uop,
    input logic [             3:0] used,
    input logic [             3:0] free,

    input logic       [      DEPTH-1:0]            valid_q,
    input logic       [      DEPTH-1:0]            issued_q,
    input logic       [      DEPTH-1:0][DEPTH-1:0] older_q,
    input uop_t       [      DEPTH-1:0]            uop_q,
    input src_state_t [      DEPTH-1:0][ SRCS-1:0] src_q,
    input cancel_t    [INT_CANCELS-1:0]            int_cancel,

    input logic    [SELECTS-1:0][        DEPTH-1:0] request,
    input logic                                     head_valid,
    input rob_id_t                                  head,
    input logic    [SELECTS-1:0]                    select_valid,
    input logic    [SELECTS-1:0][QUEUE_INDEX_W-1:0] select_index,
    input logic    [SELECTS-1:0]                    release_valid,
    input logic    [SELECTS-1:0][QUEUE_INDEX_W-1:0] release_index
);

  // even entries form one bank and odd entries the other, and two writes need one of each
  logic [DEPTH-1:0] even_entries;
  logic [1:0] bank_has_free;
  int expected_free;
  always_comb begin
    for (int i = 0; i < DEPTH; i++) even_entries[i] = (i % 2) == 0;
    bank_has_free[0] = |(~valid_q & even_entries);
    bank_has_free[1] = |(~valid_q & ~even_entries);
    expected_free = DEPTH - $countones(valid_q);
    if (!(&bank_has_free)) expected_free = int'(expected_free != 0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(used) == $countones(
      valid_q
  ) && 32'(free) == expected_free)
  else $error("%m: used %0d and free %0d disagree with the entries", used, free);

  assert property (@(posedge clk) disable iff (!rst_n) write_valid[1] |-> write_valid[0])
  else $error("%m: write port 1 used alone");

  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(write_valid)) <= 32'(free))
  else $error("%m: write into a full queue");

  for (genvar k = 0; k < SELECTS; k++) begin : g_select
    assert property (@(posedge clk) disable iff (!rst_n)
        select_valid[k] |-> valid_q[select_index[k]] && !issued_q[select_index[k]])
    else $error("%m: selected an empty or issued entry");

    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[k] |-> valid_q[release_index[k]] && issued_q[release_index[k]])
    else $error("%m: released an entry that was not issued");
  end

  if (SELECTS > 1) begin : g_two
    assert property (@(posedge clk) disable iff (!rst_n)
        select_valid[0] && select_valid[1] |-> select_index[0] != select_index[1])
    else $error("%m: one entry selected twice");
  end

  // every queue but st reads one register file, and keeps no file flag
  for (genvar w = 0; w < QUEUE_WRITES; w++) begin : g_file
    if (PIPE == PIPE_FP0 || PIPE == PIPE_FP1) begin : g_fp
      assert property (@(posedge clk) disable iff (!rst_n) write_valid[w] |->
          (!write_uop[w].psrc1_valid || write_uop[w].psrc1_fp) &&
          (!write_uop[w].psrc2_valid || write_uop[w].psrc2_fp))
      else $error("%m: integer source written into an fp queue");
    end else if (PIPE != PIPE_ST) begin : g_int
      assert property (@(posedge clk) disable iff (!rst_n) write_valid[w] |->
          (!write_uop[w].psrc1_valid || !write_uop[w].psrc1_fp) &&
          (!write_uop[w].psrc2_valid || !write_uop[w].psrc2_fp))
      else $error("%m: fp source written into an integer queue");
    end
  end

  // a lane cancel found by port and age names the source's own register
  for (genvar i = 0; i < DEPTH; i++) begin : g_cancel_entry
    for (genvar s = 0; s < SRCS; s++) begin : g_cancel_source
      for (genvar c = 1; c < INT_CANCELS; c++) begin : g_cancel
        assert property (@(posedge clk) disable iff (!rst_n) valid_q[i] && !src_fp(
            uop_q[i], s
        ) && int_cancel[c].valid && src_q[i][s].ready && src_q[i][s].age == AGE_EX &&
            src_q[i][s].port == PORT_W'(c - 1) |-> int_cancel[c].pdst == src_preg(
            uop_q[i], s
        ))
        else
          $error(
              "%m: lane cancel %0d would clear entry %0d source %0d of another register", c, i, s
          );
      end
    end
  end

  // every cycle with a request selects
  for (genvar k = 0; k < SELECTS; k++) begin : g_progress
    assert property (@(posedge clk) disable iff (!rst_n) |request[k] |-> select_valid[k])
    else $error("%m: ready entries but no select");
  end

  // alu-br ranks the rob head and entries passed over four times, then branches, then the rest
  if (PIPE == PIPE_ALUBR) begin : g_rank
    localparam int PassLimit = 4;
    int passes[DEPTH];
    logic [DEPTH-1:0] is_branch;
    logic [DEPTH-1:0] urgent_request;
    logic [DEPTH-1:0] branch_request;
    logic [QUEUE_INDEX_W-1:0] chosen;
    logic branch_chosen;

    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        is_branch[i] = uop_q[i].f.fu == FU_BRANCH;
        urgent_request[i] = request[0][i] &&
            ((head_valid && head == uop_q[i].rob) || passes[i] >= PassLimit);
        branch_request[i] = request[0][i] && is_branch[i];
      end
      chosen = select_index[0];
      branch_chosen = select_valid[0] && is_branch[chosen] && !urgent_request[chosen];
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (!rst_n || !valid_q[i]) passes[i] <= 0;
        else if (branch_chosen && request[0][i] && !is_branch[i]) passes[i] <= passes[i] + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) select_valid[0] && |urgent_request |->
        urgent_request[chosen] && !(|(urgent_request & older_q[chosen])))
    else $error("%m: an urgent entry lost to a younger one or to a branch");

    assert property (@(posedge clk) disable iff (!rst_n)
        select_valid[0] && !(|urgent_request) && |branch_request |->
        branch_request[chosen] && !(|(branch_request & older_q[chosen])))
    else $error("%m: a ready branch lost to another micro-op");

    for (genvar i = 0; i < DEPTH; i++) begin : g_bound
      assert property (@(posedge clk) disable iff (!rst_n) passes[i] <= PassLimit)
      else $error("%m: entry %0d passed over more than %0d times", i, PassLimit);
    end
  end

  // the age matrix orders every pair of live entries one way
  for (genvar i = 0; i < DEPTH; i++) begin : g_age
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_q[i] && valid_q[j] |-> older_q[i][j] != older_q[j][i])
      else $error("%m: entries %0d and %0d not ordered", i, j);
    end
  end

endmodule
