module dgf_decode_chk
  import dgf_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         packet_valid,
    input logic                         packet_ready,
    input logic      [DECODE_WIDTH-1:0] macro_valid,
    input logic                         macro_ready,
    input macro_op_t [DECODE_WIDTH-1:0] macro_op,
    input logic      [DECODE_WIDTH-1:0] record_valid,
    input logic      [DECODE_WIDTH-1:0] record_ready,
    input logic                         redirect_valid,
    input logic                         kill,
    input logic      [             2:0] buffer_present
);

  // output group
  property p_contiguous;
    @(posedge clk) disable iff (!rst_n) (macro_valid != '0) |-> ((macro_valid & (macro_valid + 1'b1)) == '0);
  endproperty
  a_contiguous :
  assert property (p_contiguous)
  else $error("macro-op valid bits are not a prefix");

  property p_group_held;
    @(posedge clk) disable iff (!rst_n)
        ((macro_valid != '0) && !macro_ready && !kill) |=>
        ((macro_valid == $past(
        macro_valid
    )) && (macro_op == $past(
        macro_op
    ))) || ((macro_valid == '0) && !record_ready[0]);
  endproperty
  a_group_held :
  assert property (p_group_held)
  else $error("macro-op group changed while rename held it");

  // branch records
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(record_valid))
  else $error("more than one branch record asked in a cycle");

  a_record_with_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      (record_valid != '0) |-> (macro_ready && ((record_valid & ~macro_valid) == '0)))
  else $error("branch record asked without rename taking its macro-op");

  a_record_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n) kill |-> (record_valid == '0))
  else $error("branch record asked in a kill cycle");

  // redirects and packets
  a_redirect_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) redirect_valid |=> !redirect_valid)
  else $error("decode redirect held for two cycles");

  a_no_packet_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n) (redirect_valid || kill) |-> !packet_ready)
  else $error("packet taken while fetch restarts");

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) packet_ready |-> packet_valid)
  else $error("packet ready without a packet");

  // the fetch buffer fills from its first place and takes a packet only into room it had at
  // the start of the cycle
  a_buffer_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!buffer_present[2] || buffer_present[1]) && (!buffer_present[1] || buffer_present[0]))
  else $error("fetch buffer places not filled from the first");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) packet_ready |-> !buffer_present[2])
  else $error("packet taken into a full fetch buffer");

  // reset leaves the output empty
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> (macro_valid == '0) && !redirect_valid)
  else $error("decode output valid after reset");

  c_fused_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      macro_ready && macro_valid[0] && (macro_op[0].f.fuse != FUSE_NONE));

endmodule
