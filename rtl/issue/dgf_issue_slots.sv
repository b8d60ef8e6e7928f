module dgf_issue_slots
  import dgf_pkg::*;
  import dgf_issue_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic int_div_request,
    input  logic fp_div_request,
    input  logic fp_div_to_int,
    output logic int_div_grant,
    output logic fp_div_grant,

    input logic muldiv_busy,
    input logic fp1_busy,
    input logic muldiv_valid,
    input fu_e  muldiv_fu,
    input logic fp1_valid,
    input fu_e  fp1_fu,
    input logic fp1_int_dest,
    input logic muldiv_want_int,
    input logic muldiv_want_fp,

    output logic [NUM_PIPES-1:0] divide_ok,
    output logic [NUM_PIPES-1:0] int_short_ok,
    output logic [NUM_PIPES-1:0] int_long_ok,
    output logic [NUM_PIPES-1:0] fp_short_ok,
    output logic [NUM_PIPES-1:0] fp_long_ok
);

  // bit k is set when a result writes the port k cycles from now
  logic [SLOT_AHEAD:1] int_slot_q;
  logic [SLOT_AHEAD:1] fp_slot_q;
  logic [SLOT_AHEAD:1] int_slot_d;
  logic [SLOT_AHEAD:1] fp_slot_d;
  logic                int_long_by_divider;
  logic                fp_long_by_divider;
  logic                fp1_short_op;

  // nothing else books six cycles ahead at the start of a cycle, so a
  // divider asking for its slot always wins it, unless both dividers want
  // the integer port at once
  assign int_div_grant = int_div_request;
  assign fp_div_grant = fp_div_request && !(fp_div_to_int && int_div_request);
  assign int_long_by_divider = int_div_request || (fp_div_request && fp_div_to_int);
  assign fp_long_by_divider = fp_div_request && !fp_div_to_int;
  assign fp1_short_op = fp1_fu == FU_FMISC;

  // the mul-div queue comes first for the six-ahead slots
  always_comb begin
    divide_ok = '0;
    int_short_ok = '1;
    int_long_ok = '1;
    fp_short_ok = '1;
    fp_long_ok = '1;
    divide_ok[PIPE_MULDIV] = !muldiv_busy;
    int_long_ok[PIPE_MULDIV] = !int_long_by_divider;
    fp_long_ok[PIPE_MULDIV] = !fp_long_by_divider;
    divide_ok[PIPE_FP1] = !fp1_busy;
    int_short_ok[PIPE_FP1] = !int_slot_q[SLOT_AHEAD-1];
    fp_short_ok[PIPE_FP1] = !fp_slot_q[SLOT_AHEAD-1];
    int_long_ok[PIPE_FP1] = !int_long_by_divider && !muldiv_want_int;
    fp_long_ok[PIPE_FP1] = !fp_long_by_divider && !muldiv_want_fp;
  end

  always_comb begin
    logic [SLOT_AHEAD:1] int_reserve;
    logic [SLOT_AHEAD:1] fp_reserve;
    int_reserve = '0;
    fp_reserve  = '0;
    if (int_div_grant) int_reserve[SLOT_AHEAD] = 1'b1;
    if (fp_div_grant && fp_div_to_int) int_reserve[SLOT_AHEAD] = 1'b1;
    if (fp_div_grant && !fp_div_to_int) fp_reserve[SLOT_AHEAD] = 1'b1;
    if (muldiv_valid && muldiv_fu == FU_MUL) int_reserve[SLOT_AHEAD] = 1'b1;
    if (muldiv_valid && muldiv_fu == FU_I2F) fp_reserve[SLOT_AHEAD] = 1'b1;
    if (fp1_valid && fp1_fu != FU_FDIV) begin
      if (fp1_int_dest) begin
        if (fp1_short_op) int_reserve[SLOT_AHEAD-1] = 1'b1;
        else int_reserve[SLOT_AHEAD] = 1'b1;
      end else begin
        if (fp1_short_op) fp_reserve[SLOT_AHEAD-1] = 1'b1;
        else fp_reserve[SLOT_AHEAD] = 1'b1;
      end
    end
    for (int k = 1; k < SLOT_AHEAD; k++) begin
      int_slot_d[k] = int_slot_q[k+1] | int_reserve[k+1];
      fp_slot_d[k]  = fp_slot_q[k+1] | fp_reserve[k+1];
    end
    int_slot_d[SLOT_AHEAD] = 1'b0;
    fp_slot_d[SLOT_AHEAD]  = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_slot_q <= '0;
      fp_slot_q  <= '0;
    end else begin
      int_slot_q <= int_slot_d;
      fp_slot_q  <= fp_slot_d;
    end
  end

endmodule
