module dgf_fpu_fp1_chk (
    input logic clk,
    input logic rst_n,

    input logic add_valid,
    input logic f2f_valid,
    input logic i2f_valid,
    input logic div_present,
    input logic rnd_valid,
    input logic f2i_valid,
    input logic misc_fp_valid,
    input logic misc_int_valid,
    input logic div_busy,
    input logic div_request
);

  // the write-slot reservations keep every write port to one source a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {add_valid, f2f_valid, i2f_valid, div_present}
  ))
  else $error("%m: two results enter the rounding stage together");

  assert property (@(posedge clk) disable iff (!rst_n) !(rnd_valid && misc_fp_valid))
  else $error("%m: two fp results for one write");

  assert property (@(posedge clk) disable iff (!rst_n) !(f2i_valid && misc_int_valid))
  else $error("%m: two integer results for one write");

  // the divider asks for a slot only while it holds an operation
  assert property (@(posedge clk) disable iff (!rst_n) div_request |-> div_busy)
  else $error("%m: slot request from an idle divider");

  assert property (@(posedge clk) disable iff (!rst_n) div_present |-> div_busy)
  else $error("%m: divider result from an idle divider");

endmodule
