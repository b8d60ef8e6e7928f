module dgf_l2_banks
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
#(
    parameter int INDEX_W = 13
) (
    input logic clk,
    input logic rst_n,

    // the pipe's access, decided in the cycle before it
    input logic                    pipe_valid,
    input logic                    pipe_write,
    input logic [     INDEX_W-1:0] pipe_index,
    input logic [LINE_BYTES*8-1:0] pipe_data,

    // one fill-buffer beat in a cycle the pipe leaves free
    input logic                 buffer_write,
    input logic [BeatWidth-1:0] buffer_beat,
    input logic [  INDEX_W-1:0] buffer_index,
    input beat_t                buffer_data,

    output logic                    busy,
    output logic [LINE_BYTES*8-1:0] rdata
);

  localparam int DataDepth = (1 << INDEX_W);
  localparam int DataMacroRows = 4;

  logic [BEATS_PER_LINE-1:0] bank_en;
  logic [BEATS_PER_LINE-1:0] bank_we;
  logic [BEATS_PER_LINE-1:0][INDEX_W-1:0] bank_addr;
  beat_t [BEATS_PER_LINE-1:0] bank_wdata;
  beat_t [BEATS_PER_LINE-1:0] bank_rdata;

  // four rows at most puts the banks on the 2048-word macros, which keeps the read select and
  // the enable decode small at the cost of unused macro columns
  for (genvar b = 0; b < BEATS_PER_LINE; b++) begin : g_bank
    dgf_ram_1p #(
        .DEPTH   (DataDepth),
        .WIDTH   (AXI_DATA_W),
        .MAX_ROWS(DataMacroRows)
    ) data_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  assign rdata = bank_rdata;

  logic valid_q;
  logic [BEATS_PER_LINE-1:0] pipe_q;
  logic write_q;
  logic [INDEX_W-1:0] index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      pipe_q  <= '0;
      write_q <= 1'b0;
    end else begin
      valid_q <= pipe_valid;
      pipe_q  <= {BEATS_PER_LINE{pipe_valid}};
      write_q <= pipe_write;
    end
  end

  always_ff @(posedge clk) begin
    index_q <= pipe_index;
  end

  assign busy = valid_q;

  // a bank's address and data follow the buffer's beat whenever the pipe leaves the banks
  // alone, and only the enable waits for the beat's bank. each bank selects on its own copy of
  // the pipe's flag, which splits the fan-out to the macro pins
  always_comb begin
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      bank_en[b] = pipe_q[b] || (buffer_write && (buffer_beat == BeatWidth'(b)));
      bank_we[b] = write_q;
      bank_addr[b] = index_q;
      bank_wdata[b] = pipe_data[b*AXI_DATA_W+:AXI_DATA_W];
      if (!pipe_q[b]) begin
        bank_we[b] = 1'b1;
        bank_addr[b] = buffer_index;
        bank_wdata[b] = buffer_data;
      end
    end
  end

endmodule
