module dgf_l2_banks
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
#(
    parameter int INDEX_W = 13
) (
    input logic clk,
    input logic rst_n,

    // the pipe's access in the next cycle
    input logic                    pipe_valid,
    input logic                    pipe_write,
    input logic [     INDEX_W-1:0] pipe_index,
    input logic [LINE_BYTES*8-1:0] pipe_data,

    // one fill-buffer beat, granted when the pipe leaves the next cycle free; its data comes a
    // cycle after the grant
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

  // the address and enables reach the macros straight from registers, set in the cycle before
  // the access. the pipe decides in its lookup and takes every bank, and a fill-buffer beat takes
  // its own bank in a cycle that the pipe leaves free
  logic [BEATS_PER_LINE-1:0] select_pipe;
  logic [BEATS_PER_LINE-1:0] en_q;
  logic [BEATS_PER_LINE-1:0] we_q;
  logic [BEATS_PER_LINE-1:0][INDEX_W-1:0] addr_q;
  logic [BEATS_PER_LINE-1:0] pipe_q;

  // outside the pipe's accesses only the beat's own bank takes the buffer's fields, granted or
  // not. this keeps the four banks' registers different, so synthesis cannot merge them into
  // one driver of all 64 macros
  always_comb begin
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      select_pipe[b] = pipe_valid || (buffer_beat != BeatWidth'(b));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q   <= '0;
      pipe_q <= '0;
    end else begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        en_q[b]   <= pipe_valid || (buffer_write && (buffer_beat == BeatWidth'(b)));
        pipe_q[b] <= pipe_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      we_q[b]   <= select_pipe[b] ? pipe_write : 1'b1;
      addr_q[b] <= select_pipe[b] ? pipe_index : buffer_index;
    end
  end

  assign busy = pipe_valid;

  // the pipe's write data is the d-cache's request, held until its ready in the access cycle
  always_comb begin
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      bank_en[b] = en_q[b];
      bank_we[b] = we_q[b];
      bank_addr[b] = addr_q[b];
      bank_wdata[b] = pipe_q[b] ? pipe_data[b*AXI_DATA_W+:AXI_DATA_W] : buffer_data;
    end
  end

endmodule
