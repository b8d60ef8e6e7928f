module dgf_rename_checkpoint
  import dgf_pkg::*;
#(
    parameter int unsigned WIDTH = 488
) (
    input logic clk,
    input logic rst_n,

    // tags in use, and the one the next branch takes
    output brmask_t live,
    output logic    free_valid,
    output brtag_t  free_tag,

    // a branch leaves R1 with free_tag
    input logic allocate,

    // the map state after the branch's group, one cycle after R2
    input logic               save,
    input brtag_t             save_tag,
    input logic   [WIDTH-1:0] save_state,

    // resolution; a mispredict reads the checkpoint for the next cycle
    input  logic               resolve,
    input  brtag_t             resolve_tag,
    input  logic               mispredict,
    input  logic               flush,
    output logic   [WIDTH-1:0] restore_state
);

  brmask_t live_q;
  logic read;
  brmask_t clear;
  brmask_t [NUM_CHECKPOINTS-1:0] older;

  assign live  = live_q;
  assign clear = resolve ? brmask_t'(1) << resolve_tag : '0;

  // lowest free tag
  always_comb begin
    free_valid = 1'b0;
    free_tag   = '0;
    for (int tag = NUM_CHECKPOINTS - 1; tag >= 0; tag--) begin
      if (!live_q[tag]) begin
        free_valid = 1'b1;
        free_tag   = CHECKPOINT_W'(tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      live_q <= '0;
    end else if (resolve && mispredict) begin
      live_q <= live_q & older[resolve_tag] & ~clear;
    end else begin
      live_q <= (live_q & ~clear) | ((allocate && free_valid) ? brmask_t'(1) << free_tag : '0);
    end
  end

  // branches older than each live tag
  always_ff @(posedge clk) begin
    for (int tag = 0; tag < NUM_CHECKPOINTS; tag++) begin
      older[tag] <= older[tag] & ~clear;
    end
    if (allocate && free_valid) begin
      older[free_tag] <= live_q & ~clear;
    end
  end

  // one port: a mispredict reads instead of a save in the same cycle, which
  // can only belong to a younger branch that the mispredict squashes
  assign read = resolve && mispredict;

  dgf_ram_1p #(
      .DEPTH(NUM_CHECKPOINTS),
      .WIDTH(WIDTH)
  ) states (
      .clk  (clk),
      .en   (read || save),
      .we   (!read),
      .addr (read ? resolve_tag : save_tag),
      .wdata(save_state),
      .rdata(restore_state)
  );

endmodule
