module dgf_intex_mul
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  start,
    input uop_t  uop,
    input xlen_t a,
    input xlen_t b,

    input logic   kill_valid,
    input brtag_t kill_tag,
    input logic   clear_valid,
    input brtag_t clear_tag_in,
    input logic   flush,

    output logic  result_valid,
    output uop_t  result_uop,
    output xlen_t result
);

  localparam int Chunk = 16;
  localparam int Chunks = XLEN / Chunk;
  localparam int RowW = XLEN + Chunk;

  typedef logic [2*Chunk-1:0] product_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [XLEN-1:0] correction_t;

  brmask_t kill_mask;
  assign kill_mask = kill_valid ? brmask_t'(1) << kill_tag : '0;

  function automatic logic dies(brmask_t mask, brmask_t kill, logic flush_now);
    return flush_now || |(mask & kill);
  endfunction

  // stage 1: sixteen 16x16 products and the signed correction
  logic                              valid1_q;
  uop_t                              uop1_q;
  product_t [Chunks-1:0][Chunks-1:0] product1_q;

  md_op_e                            op;
  assign op = md_op_e'(uop.f.op[3:0]);

  // the signed forms subtract the other operand from the high half for each
  // negative one; the two terms are added in stage 2, off the bypass path
  correction_t correction_b;
  correction_t correction_a;
  correction_t correction1_b_q;
  correction_t correction1_a_q;

  always_comb begin
    correction_b = ((op == MD_MULH || op == MD_MULHSU) && a[XLEN-1]) ? b : '0;
    correction_a = (op == MD_MULH && b[XLEN-1]) ? a : '0;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Chunks; i++) begin
      for (int j = 0; j < Chunks; j++) begin
        product1_q[i][j] <= a[i*Chunk+:Chunk] * b[j*Chunk+:Chunk];
      end
    end
    correction1_b_q <= correction_b;
    correction1_a_q <= correction_a;
    uop1_q <= uop;
    uop1_q.brmask <= clear_tag(uop.brmask, clear_valid, clear_tag_in);
  end

  // stage 2: one row per chunk of a
  logic                     valid2_q;
  uop_t                     uop2_q;
  row_t        [Chunks-1:0] row2_q;
  correction_t              correction2_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Chunks; i++) begin
      row_t row;
      row = '0;
      for (int j = 0; j < Chunks; j++) row += row_t'(product1_q[i][j]) << (j * Chunk);
      row2_q[i] <= row;
    end
    correction2_q <= correction1_b_q + correction1_a_q;
    uop2_q <= uop1_q;
    uop2_q.brmask <= clear_tag(uop1_q.brmask, clear_valid, clear_tag_in);
  end

  // stage 3: sum the rows and pick the half
  logic   [2*XLEN-1:0] full;
  xlen_t               high;
  xlen_t               picked;
  md_op_e              op2;

  assign op2 = md_op_e'(uop2_q.f.op[3:0]);

  always_comb begin
    full = '0;
    for (int i = 0; i < Chunks; i++) full += (2 * XLEN)'(row2_q[i]) << (i * Chunk);
    high = full[2*XLEN-1:XLEN] - correction2_q;
    case (op2)
      MD_MUL:  picked = full[XLEN-1:0];
      MD_MULW: picked = {{32{full[31]}}, full[31:0]};
      default: picked = high;
    endcase
  end

  always_ff @(posedge clk) begin
    result <= picked;
    result_uop <= uop2_q;
    result_uop.brmask <= clear_tag(uop2_q.brmask, clear_valid, clear_tag_in);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q     <= 1'b0;
      valid2_q     <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      valid1_q     <= start && !dies(uop.brmask, kill_mask, flush);
      valid2_q     <= valid1_q && !dies(uop1_q.brmask, kill_mask, flush);
      result_valid <= valid2_q && !dies(uop2_q.brmask, kill_mask, flush);
    end
  end

endmodule
