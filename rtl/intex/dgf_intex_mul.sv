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

  // a is cut into 16-bit chunks and b into 8-bit ones, so each stage-1 product is 16x8
  localparam int ChunkA = 16;
  localparam int ChunkB = 8;
  localparam int ChunksA = XLEN / ChunkA;
  localparam int ChunksB = XLEN / ChunkB;
  localparam int Halves = 2;
  localparam int PerHalf = ChunksB / Halves;
  localparam int HalfW = ChunkA + ChunkB * PerHalf;
  // 4-bit chunks in the stage-1 adders, whose carry chain follows the operand bypass
  localparam int ProductChunks = 6;

  typedef logic [ChunkA+ChunkB-1:0] product_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [XLEN-1:0] correction_t;

  brmask_t kill_mask;
  assign kill_mask = kill_valid ? brmask_t'(1) << kill_tag : '0;

  function automatic logic dies(brmask_t mask, brmask_t kill, logic flush_now);
    return flush_now || |(mask & kill);
  endfunction

  // stage 1: thirty-two 16x8 products and the signed correction
  logic                                valid1_q;
  uop_t                                uop1_q;
  product_t [ChunksA-1:0][ChunksB-1:0] product1_q;

  md_op_e                              op;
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

  // each product is its eight rows reduced by carry-save adders and then one carry-select
  // add, because a plain product maps to a ripple array
  typedef struct packed {
    product_t sum_word;
    product_t carry_word;
  } csa_t;

  function automatic csa_t csa(product_t x, product_t y, product_t z);
    return '{sum_word: x ^ y ^ z, carry_word: ((x & y) | (x & z) | (y & z)) << 1};
  endfunction

  function automatic csa_t reduce_rows(logic [ChunkA-1:0] x, logic [ChunkB-1:0] y);
    product_t [ChunkB-1:0] row;
    csa_t first;
    csa_t second;
    csa_t third;
    csa_t fourth;
    csa_t fifth;
    csa_t last;
    for (int r = 0; r < ChunkB; r++) row[r] = y[r] ? product_t'(x) << r : '0;
    first  = csa(row[0], row[1], row[2]);
    second = csa(row[3], row[4], row[5]);
    third  = csa(first.sum_word, first.carry_word, second.sum_word);
    fourth = csa(second.carry_word, row[6], row[7]);
    fifth  = csa(third.sum_word, third.carry_word, fourth.sum_word);
    last   = csa(fifth.sum_word, fifth.carry_word, fourth.carry_word);
    return last;
  endfunction

  product_t [ChunksA-1:0][ChunksB-1:0] product;

  for (genvar i = 0; i < ChunksA; i++) begin : g_row
    for (genvar j = 0; j < ChunksB; j++) begin : g_column
      csa_t reduced;
      assign reduced = reduce_rows(a[i*ChunkA+:ChunkA], b[j*ChunkB+:ChunkB]);
      // the carry out is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      dgf_intex_adder #(
          .WIDTH (ChunkA + ChunkB),
          .CHUNKS(ProductChunks)
      ) u_product (
          .a        (reduced.sum_word),
          .b        (reduced.carry_word),
          .carry_in (1'b0),
          .sum      (product[i][j]),
          .carry_out()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  always_ff @(posedge clk) begin
    product1_q <= product;
    correction1_b_q <= correction_b;
    correction1_a_q <= correction_a;
    uop1_q <= uop;
    uop1_q.brmask <= clear_tag(uop.brmask, clear_valid, clear_tag_in);
  end

  // stage 2: two half rows per chunk of a, each over four chunks of b
  logic                                  valid2_q;
  uop_t                                  uop2_q;
  half_t       [ChunksA-1:0][Halves-1:0] half2_q;
  correction_t                           correction2_b_q;
  correction_t                           correction2_a_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ChunksA; i++) begin
      for (int h = 0; h < Halves; h++) begin
        half_t half;
        half = '0;
        for (int j = 0; j < PerHalf; j++) begin
          half += half_t'(product1_q[i][h*PerHalf+j]) << (j * ChunkB);
        end
        half2_q[i][h] <= half;
      end
    end
    correction2_b_q <= correction1_b_q;
    correction2_a_q <= correction1_a_q;
    uop2_q <= uop1_q;
    uop2_q.brmask <= clear_tag(uop1_q.brmask, clear_valid, clear_tag_in);
  end

  // stage 3: sum the half rows and the negated corrections in carry-save form, then one
  // carry-select add, and pick the half
  localparam int Terms = ChunksA * Halves + 3;

  typedef logic [2*XLEN-1:0] wide_t;

  typedef struct packed {
    wide_t sum_word;
    wide_t carry_word;
  } wide_csa_t;

  function automatic wide_csa_t wide_csa(wide_t x, wide_t y, wide_t z);
    return '{sum_word: x ^ y ^ z, carry_word: ((x & y) | (x & z) | (y & z)) << 1};
  endfunction

  wide_t [Terms-1:0] term;
  wide_csa_t [8:0] level;
  wide_t full;
  xlen_t picked;
  md_op_e op2;

  assign op2 = md_op_e'(uop2_q.f.op[3:0]);

  // each correction is subtracted from the high half as its complement plus one
  always_comb begin
    for (int i = 0; i < ChunksA; i++) begin
      for (int h = 0; h < Halves; h++) begin
        term[i*Halves+h] = wide_t'(half2_q[i][h]) << (i * ChunkA + h * PerHalf * ChunkB);
      end
    end
    term[Terms-3] = {~correction2_b_q, {XLEN{1'b0}}};
    term[Terms-2] = {~correction2_a_q, {XLEN{1'b0}}};
    term[Terms-1] = wide_t'(2) << XLEN;
    level[0] = wide_csa(term[0], term[1], term[2]);
    level[1] = wide_csa(term[3], term[4], term[5]);
    level[2] = wide_csa(term[6], term[7], term[8]);
    level[3] = wide_csa(level[0].sum_word, level[0].carry_word, level[1].sum_word);
    level[4] = wide_csa(level[1].carry_word, level[2].sum_word, level[2].carry_word);
    level[5] = wide_csa(level[3].sum_word, level[3].carry_word, level[4].sum_word);
    level[6] = wide_csa(level[4].carry_word, term[9], term[10]);
    level[7] = wide_csa(level[5].sum_word, level[5].carry_word, level[6].sum_word);
    level[8] = wide_csa(level[7].sum_word, level[7].carry_word, level[6].carry_word);
  end

  // the carry out is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  dgf_intex_adder #(
      .WIDTH (2 * XLEN),
      .CHUNKS(8)
  ) u_sum (
      .a        (level[8].sum_word),
      .b        (level[8].carry_word),
      .carry_in (1'b0),
      .sum      (full),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    case (op2)
      MD_MUL:  picked = full[XLEN-1:0];
      MD_MULW: picked = {{32{full[31]}}, full[31:0]};
      default: picked = full[2*XLEN-1:XLEN];
    endcase
  end

  // the result is zero when no product leaves, for the shared port's or of its writers
  always_ff @(posedge clk) begin
    result <= valid2_q ? picked : '0;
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
