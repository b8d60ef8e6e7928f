module dgf_l2_reader
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic walking,

    // line fills waiting for their read address
    input logic     [L2_MSHRS-1:0] mshr_send,
    input l2_line_t [L2_MSHRS-1:0] mshr_line,

    // the uncached read taken by the pipe
    input logic                        io_read,
    input logic                        io_port,
    input logic      [L2_REQ_ID_W-1:0] io_id,
    input paddr_t                      io_addr,
    input mem_size_e                   io_size,
    input logic                        uc_response_go,

    output logic                          ar_take,
    output logic                          ar_take_uncached,
    output l2_mshr_id_t                   ar_mshr,
    output logic                          uc_read_busy,
    output logic                          uc_read_port,
    output logic        [L2_REQ_ID_W-1:0] uc_read_id,

    output logic                  arvalid,
    input  logic                  arready,
    output logic   [AXI_ID_W-1:0] arid,
    output paddr_t                araddr,
    output logic   [         7:0] arlen,
    output logic   [         2:0] arsize,
    output logic   [         3:0] arcache
);

  logic uc_read_sent;
  paddr_t uc_read_addr;
  mem_size_e uc_read_size;
  logic ar_valid_q;
  logic [AXI_ID_W-1:0] ar_id_q;
  paddr_t ar_addr_q;
  logic [7:0] ar_len_q;
  logic [2:0] ar_size_q;
  logic [3:0] ar_cache_q;

  always_comb begin
    ar_mshr = '0;
    for (int m = L2_MSHRS - 1; m >= 0; m--) begin
      if (mshr_send[m]) ar_mshr = l2_mshr_id_t'(m);
    end
  end

  assign ar_take_uncached = uc_read_busy && !uc_read_sent;
  assign ar_take = !walking && (!ar_valid_q || arready) && (ar_take_uncached || (|mshr_send));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_take) begin
      ar_valid_q <= 1'b1;
    end else if (arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      if (ar_take_uncached) begin
        ar_id_q <= AXI_UNCACHED_ID;
        ar_addr_q <= uc_read_addr;
        ar_len_q <= '0;
        ar_size_q <= {1'b0, uc_read_size};
        ar_cache_q <= AxiCacheDevice;
      end else begin
        ar_id_q <= AXI_ID_W'(ar_mshr);
        ar_addr_q <= {mshr_line[ar_mshr], 6'd0};
        ar_len_q <= AxiLineLength;
        ar_size_q <= AxiLineSize;
        ar_cache_q <= AxiCacheWriteBack;
      end
    end
  end

  assign arvalid = ar_valid_q;
  assign arid = ar_id_q;
  assign araddr = ar_addr_q;
  assign arlen = ar_len_q;
  assign arsize = ar_size_q;
  assign arcache = ar_cache_q;

  // the uncached read, from the pipe's lookup to its response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_read_busy <= 1'b0;
      uc_read_sent <= 1'b0;
    end else begin
      if (io_read) begin
        uc_read_busy <= 1'b1;
        uc_read_sent <= 1'b0;
      end
      if (ar_take && ar_take_uncached) begin
        uc_read_sent <= 1'b1;
      end
      if (uc_response_go) begin
        uc_read_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (io_read) begin
      uc_read_port <= io_port;
      uc_read_id   <= io_id;
      uc_read_addr <= io_addr;
      uc_read_size <= io_size;
    end
  end

endmodule
