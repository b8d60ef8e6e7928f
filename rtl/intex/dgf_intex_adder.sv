module dgf_intex_adder #(
    parameter int WIDTH  = 64,
    parameter int CHUNKS = 4
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int ChunkW = (WIDTH + CHUNKS - 1) / CHUNKS;

  // carry select: every chunk above the first is summed for both carries
  // and picked by the carry out of the chunk below
  always_comb begin
    logic carry;
    carry = carry_in;
    for (int c = 0; c < CHUNKS; c++) begin
      logic [  ChunkW:0] plain;
      logic [  ChunkW:0] plus_one;
      logic [ChunkW-1:0] chunk_a;
      logic [ChunkW-1:0] chunk_b;
      chunk_a = '0;
      chunk_b = '0;
      for (int i = 0; i < ChunkW; i++) begin
        if (c * ChunkW + i < WIDTH) begin
          chunk_a[i] = a[c*ChunkW+i];
          chunk_b[i] = b[c*ChunkW+i];
        end
      end
      plain = {1'b0, chunk_a} + {1'b0, chunk_b};
      plus_one = {1'b0, chunk_a} + {1'b0, chunk_b} + {{ChunkW{1'b0}}, 1'b1};
      for (int i = 0; i < ChunkW; i++) begin
        if (c * ChunkW + i < WIDTH) sum[c*ChunkW+i] = carry ? plus_one[i] : plain[i];
      end
      if (c * ChunkW + ChunkW - 1 < WIDTH) carry = carry ? plus_one[ChunkW] : plain[ChunkW];
      else carry = carry ? plus_one[WIDTH-c*ChunkW] : plain[WIDTH-c*ChunkW];
    end
    carry_out = carry;
  end

endmodule
