module dgf_ram_1p
  import dgf_ram_macro_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    // most rows of macros an array may take, 0 for no limit; every row widens the read select
    parameter int unsigned MAX_ROWS = 0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // every enabled cycle loads rdata with the word as it was before that cycle's write
`ifdef DGF_ASAP7
  localparam bit MapToMacros = 1'b1;
`else
  localparam bit MapToMacros = 1'b0;
`endif
  localparam bit UseMacro = MapToMacros && (DEPTH * WIDTH > FlopLimitBits);

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = best_single_port(DEPTH, WIDTH, MAX_ROWS);
    localparam macro_shape_t Shape = single_port_shape(Kind);
    localparam int unsigned Rows = tiles(DEPTH, Shape.depth);
    localparam int unsigned Columns = tiles(WIDTH, Shape.width);
    localparam int unsigned MacroAddrWidth = $clog2(Shape.depth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = MacroAddrWidth + RowWidth;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [FullAddrWidth-1:0] full_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;
    // the last column pads to the macro width, and its spare bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign full_addr    = FullAddrWidth'(addr);
    assign row          = (Rows > 1) ? full_addr[MacroAddrWidth+:RowWidth] : '0;
    assign padded_wdata = PaddedWidth'(wdata);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        dgf_ram_1p_macro #(
            .KIND(Kind)
        ) tile (
            .clk  (clk),
            .en   (en && (row == RowWidth'(r))),
            .we   (we),
            .addr (full_addr[MacroAddrWidth-1:0]),
            .wdata(padded_wdata[c*Shape.width+:Shape.width]),
            .rdata(row_rdata[r][c*Shape.width+:Shape.width])
        );
      end
    end

    // row of the last access picks the output
    always_ff @(posedge clk) begin
      if (en) begin
        read_row <= row;
      end
    end

    assign padded_rdata = row_rdata[read_row];
    assign rdata        = padded_rdata[WIDTH-1:0];

  end else begin : g_flops
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          words[addr] <= wdata;
        end
        rdata <= words[addr];
      end
    end
  end

endmodule
