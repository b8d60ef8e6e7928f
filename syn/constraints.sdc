set clock_period 2500
set clock_port [get_ports clk]

# unit outputs are registered where the stage table allows, so a port carries a clock-to-q
# plus wire on the driving side and the same on the receiving side
set input_delay_max 500
set input_delay_min 30
set output_delay_max 500
set output_delay_min -20

create_clock -name clk -period $clock_period $clock_port

# Ports are timed against a virtual copy of the clock, so that layout can give it the latency
# of the clock tree at the neighbouring unit's registers. On the real clock, a port would
# launch at the root while its capture waits behind the tree, and every input would need
# hold buffers for the whole insertion delay.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $input_delay_max $data_inputs
set_input_delay -clock clk_ports -min $input_delay_min $data_inputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# A unit synthesized alone gives a port that a register drives directly, in the unit on the
# other side, the register's clock-to-q and the wire between units in place of the flat budget.
# The whole core has no such ports, so nothing here applies to it.
set registered_input_delay_max 250

# port pattern, then the register that drives it
set registered_inputs {
  {commit.head[*]}        {head pointer of the rob's commit stage}
  {commit.head_valid}     {head valid flag of the rob's commit stage}
  {branch.tag[*]}         {alu-br's WB micro-op register in dgf_intex}
  {branch.mispredict}     {alu-br's WB mispredict flag in dgf_intex}
  {branch.rob[*]}         {alu-br's WB micro-op register in dgf_intex}
  {branch.lq[*]}          {alu-br's WB micro-op register in dgf_intex}
  {branch.sq[*]}          {alu-br's WB micro-op register in dgf_intex}
  {done_alu0.rob[*]}      {alu0's WB micro-op register in dgf_intex}
  {done_alu0.part[*]}     {alu0's WB micro-op register in dgf_intex}
  {done_alu1.rob[*]}      {alu1's WB micro-op register in dgf_intex}
  {done_alu1.part[*]}     {alu1's WB micro-op register in dgf_intex}
  {done_alubr.rob[*]}     {alu-br's WB micro-op register in dgf_intex}
  {done_alubr.part[*]}    {alu-br's WB micro-op register in dgf_intex}
  {exec_*.uop*}           {the EX micro-op registers in dgf_issue}
  {exec_*.src*}           {the EX operand, bypass and port registers in dgf_issue}
  {exec_alu0.valid}       {the EX valid registers in dgf_issue}
  {exec_alu1.valid}       {the EX valid registers in dgf_issue}
  {exec_alubr.valid}      {the EX valid registers in dgf_issue}
  {exec_ld.valid}         {the EX valid registers in dgf_issue}
  {exec_sta.valid}        {the EX valid registers in dgf_issue}
  {exec_std.valid}        {the EX valid registers in dgf_issue}
  {exec_fp0.valid}        {the EX valid registers in dgf_issue}
  {exec_fp1.valid}        {the EX valid registers in dgf_issue}
  {wb_ld.*}               {the load write-back register in dgf_lsu}
  {wb_ld_fp.*}            {the FP load write-back register in dgf_lsu}
  {wb_fp1_int.data[*]}    {fp1's integer result register in dgf_fpu}
  {wb_fp1_int.pdst[*]}    {fp1's integer result register in dgf_fpu}
  {flush.valid}           {the rob's flush register}
  {flush.pc[*]}           {the rob's flush target register}
}

foreach {pattern driver} $registered_inputs {
  set ports [get_ports -quiet -filter "direction == input" $pattern]
  if {[llength $ports] > 0} {
    set_input_delay -clock clk_ports -max $registered_input_delay_max $ports
  }
}
