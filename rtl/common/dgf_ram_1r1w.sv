module dgf_ram_1r1w
  import dgf_ram_macro_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    // a small array read at one index a cycle may still be worth a macro
    parameter bit PREFER_MACRO = 1'b0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 read_en,
    input  logic [AddrWidth-1:0] read_addr,
    output logic [    WIDTH-1:0] read_data,
    input  logic                 write_en,
    input  logic [AddrWidth-1:0] write_addr,
    input  logic [    WIDTH-1:0] write_data
);

  // a read of the word written in the same cycle returns the old word
`ifdef DGF_ASAP7
  localparam bit MapToMacros = 1'b1;
`else
  localparam bit MapToMacros = 1'b0;
`endif
  localparam bit UseMacro = MapToMacros && (PREFER_MACRO || (DEPTH * WIDTH > FlopLimitBits));

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = best_register_file(DEPTH, WIDTH);
    localparam macro_shape_t Shape = register_file_shape(Kind);
    localparam int unsigned Rows = tiles(DEPTH, Shape.depth);
    localparam int unsigned Columns = tiles(WIDTH, Shape.width);
    localparam int unsigned MacroAddrWidth = $clog2(Shape.depth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = MacroAddrWidth + RowWidth;
    localparam int unsigned PaddedWidth = Columns * Shape.width;

    logic [FullAddrWidth-1:0] full_read_addr;
    logic [FullAddrWidth-1:0] full_write_addr;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] last_read_row;
    logic [PaddedWidth-1:0] padded_write_data;
    logic [Rows-1:0][PaddedWidth-1:0] row_read_data;
    // the last column pads to the macro width, and its spare bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign full_read_addr    = FullAddrWidth'(read_addr);
    assign full_write_addr   = FullAddrWidth'(write_addr);
    assign read_row          = (Rows > 1) ? full_read_addr[MacroAddrWidth+:RowWidth] : '0;
    assign write_row         = (Rows > 1) ? full_write_addr[MacroAddrWidth+:RowWidth] : '0;
    assign padded_write_data = PaddedWidth'(write_data);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        dgf_ram_1r1w_macro #(
            .KIND(Kind)
        ) tile (
            .clk       (clk),
            .read_en   (read_en && (read_row == RowWidth'(r))),
            .read_addr (full_read_addr[MacroAddrWidth-1:0]),
            .read_data (row_read_data[r][c*Shape.width+:Shape.width]),
            .write_en  (write_en && (write_row == RowWidth'(r))),
            .write_addr(full_write_addr[MacroAddrWidth-1:0]),
            .write_data(padded_write_data[c*Shape.width+:Shape.width])
        );
      end
    end

    // row of the last read picks the output
    always_ff @(posedge clk) begin
      if (read_en) begin
        last_read_row <= read_row;
      end
    end

    assign padded_read_data = row_read_data[last_read_row];
    assign read_data        = padded_read_data[WIDTH-1:0];

  end else if (DEPTH * WIDTH <= FlopLimitBits) begin : g_flops
    // each word and the read register are clocked only when they load, which saves a hold
    // multiplexer in front of every bit
    logic [WIDTH-1:0] words[DEPTH];
    logic read_clk;

    for (genvar w = 0; w < DEPTH; w++) begin : g_word
      logic word_clk;
      logic [WIDTH-1:0] word;

      dgf_clock_gate u_gate (
          .clk        (clk),
          .enable     (write_en && (write_addr == AddrWidth'(w))),
          .test_enable(1'b0),
          .gated_clk  (word_clk)
      );

      always_ff @(posedge word_clk) word <= write_data;
      assign words[w] = word;
    end

    dgf_clock_gate u_read_gate (
        .clk        (clk),
        .enable     (read_en),
        .test_enable(1'b0),
        .gated_clk  (read_clk)
    );

    always_ff @(posedge read_clk) read_data <= words[read_addr];

  end else begin : g_model
    // a large array stands in for its macros in simulation, where a gate per word would only
    // slow the simulator down
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (write_en) begin
        words[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= words[read_addr];
      end
    end
  end

endmodule
