module dgf_rob_counters
  import dgf_pkg::*;
  import dgf_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [       8:0] count_inhibit,
    input hpm_event_t [NumHpm-1:0] hpm_event,

    // instructions retired, fused pairs counting two
    input logic [3:0] retired,

    input logic mispredict,
    input logic [COMMIT_WIDTH-1:0] committed,
    dgf_event_if.rob events,

    // the csr read port (the low bits of the number read), and whether a write sets or clears
    // bits of the value that was read
    input logic       read_valid,
    input logic [4:0] read_index,

    input logic         write_valid,
    input logic  [11:0] write_addr,
    input xlen_t        write_data,
    input logic         write_keep,

    output xlen_t              mcycle,
    output xlen_t              minstret,
    output xlen_t [NumHpm-1:0] hpm_counter
);

  // event numbers as mhpmevent selects them
  localparam int NumEvents = 30;
  localparam int EventSelectWidth = $clog2(NumEvents);

  logic [NumEvents-1:0] event_pulse;

  // events from 30 up add up to four a cycle: dispatch slots by class, then committed macro-ops
  localparam int SlotEventFirst = 30;
  localparam int CountEvents = SLOT_CLASSES + 1;

  logic [CountEvents-1:0][2:0] event_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count <= '0;
    end else begin
      event_count[SLOT_CLASSES-1:0] <= events.slots;
      event_count[SLOT_CLASSES] <= 3'($countones(committed));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pulse <= '0;
    end else begin
      event_pulse[0]  <= 1'b0;
      event_pulse[1]  <= mispredict;
      event_pulse[2]  <= events.icache_miss;
      event_pulse[3]  <= events.itlb_miss;
      event_pulse[4]  <= events.dcache_miss;
      event_pulse[5]  <= events.dtlb_miss;
      event_pulse[6]  <= events.l2_miss;
      event_pulse[7]  <= events.load_replay;
      event_pulse[8]  <= events.dispatch_stall;
      event_pulse[9]  <= events.fetch_stall;
      event_pulse[10] <= events.indirect_hit;
      event_pulse[11] <= events.indirect_jump;
      event_pulse[12] <= events.return_hit;
      event_pulse[13] <= events.return_jump;
      event_pulse[14] <= events.filter_gated;
      event_pulse[15] <= events.order_violation;
      event_pulse[16] <= events.store_set_wait;
      event_pulse[17] <= events.store_data_wait;
      event_pulse[18] <= events.l2tlb_miss;
      event_pulse[19] <= events.walk;
      event_pulse[20] <= events.walk_cache_hit;
      event_pulse[21] <= events.prefetch_near;
      event_pulse[22] <= events.prefetch_far;
      event_pulse[23] <= events.prefetch_useful;
      event_pulse[24] <= events.prefetch_late;
      event_pulse[25] <= events.redirect_stall;
      event_pulse[26] <= events.rob_full;
      event_pulse[27] <= events.lsq_full;
      event_pulse[28] <= events.ubtb_redirect;
      event_pulse[29] <= events.ubtb_override;
    end
  end

  logic [NumHpm-1:0][2:0] hpm_count;

  always_comb begin
    for (int i = 0; i < NumHpm; i++) begin
      hpm_count[i] = '0;
      if (hpm_event[i] < hpm_event_t'(NumEvents)) begin
        hpm_count[i] = 3'(event_pulse[EventSelectWidth'(hpm_event[i])]);
      end
      for (int index = 0; index < CountEvents; index++) begin
        if (hpm_event[i] == hpm_event_t'(SlotEventFirst + index)) hpm_count[i] = event_count[index];
      end
    end
  end

  // Each counter adds in two halves. The upper half takes a carry from the lower half's sum in
  // the same cycle, chosen between its held and incremented values, so a read is exact.
  localparam int HalfW = XLEN / 2;
  localparam int SinceW = 6;

  function automatic xlen_t advance(xlen_t value, logic [SinceW-1:0] amount);
    logic [  HalfW:0] low_sum;
    logic [HalfW-1:0] high_next;
    low_sum   = {1'b0, value[HalfW-1:0]} + (HalfW + 1)'(amount);
    high_next = value[XLEN-1:HalfW] + 1'b1;
    return {low_sum[HalfW] ? high_next : value[XLEN-1:HalfW], low_sum[HalfW-1:0]};
  endfunction

  // what each counter adds this cycle, by its number in the csr space
  function automatic logic [2:0] step_of(logic [4:0] index, logic [8:0] inhibit,
                                         logic [NumHpm-1:0][2:0] count);
    logic [2:0] step;
    step = '0;
    if (index == 5'd0) step = 3'(!inhibit[0]);
    for (int i = 0; i < NumHpm; i++) begin
      if (index == 5'(HpmFirst + i)) step = inhibit[HpmFirst+i] ? 3'd0 : count[i];
    end
    return step;
  endfunction

  // A csr instruction writes four cycles after its read. The counts that the counter read last
  // makes from the read's cycle on are kept here. A write replaces the counter, and when it sets
  // or clears bits of the value read, the counts from the read up to the write's own cycle are
  // added in the next cycle with that cycle's own.
  logic [       4:0] since_index;
  logic [SinceW-1:0] since_count;
  logic [SinceW-1:0] since_next;

  assign since_next = since_count + SinceW'(step_of(since_index, count_inhibit, hpm_count));

  always_ff @(posedge clk) begin
    if (read_valid) begin
      since_index <= read_index;
      since_count <= SinceW'(step_of(read_index, count_inhibit, hpm_count));
    end else begin
      since_count <= since_next;
    end
  end

  logic              write_counter;
  logic [  NumHpm:0] catch_up;
  logic [SinceW-1:0] catch_count;

  assign write_counter = write_valid && (write_addr[11:5] == 7'b1011_000);

  // one flag for mcycle, then one for each programmable counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      catch_up <= '0;
    end else begin
      catch_up <= '0;
      if (write_counter && write_keep && (write_addr[4:0] == since_index)) begin
        catch_up[0] <= (write_addr[4:0] == 5'd0);
        for (int i = 0; i < NumHpm; i++) catch_up[i+1] <= (write_addr[4:0] == 5'(HpmFirst + i));
      end
    end
    catch_count <= since_next;
  end

  logic [SinceW-1:0] cycle_amount;
  logic [NumHpm-1:0][SinceW-1:0] hpm_amount;

  always_comb begin
    cycle_amount = SinceW'(!count_inhibit[0]) + (catch_up[0] ? catch_count : '0);
    for (int i = 0; i < NumHpm; i++) begin
      hpm_amount[i] = (count_inhibit[HpmFirst+i] ? '0 : SinceW'(hpm_count[i])) +
                      (catch_up[i+1] ? catch_count : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mcycle      <= '0;
      minstret    <= '0;
      hpm_counter <= '0;
    end else begin
      if (write_counter && (write_addr[4:0] == 5'd0)) mcycle <= write_data;
      else mcycle <= advance(mcycle, cycle_amount);

      // nothing retires between a csr instruction's read and its write
      if (write_counter && (write_addr[4:0] == 5'd2)) minstret <= write_data;
      else if (!count_inhibit[2]) minstret <= advance(minstret, SinceW'(retired));

      for (int i = 0; i < NumHpm; i++) begin
        if (write_counter && (write_addr[4:0] == 5'(HpmFirst + i))) begin
          hpm_counter[i] <= write_data;
        end else if (hpm_amount[i] != '0) begin
          hpm_counter[i] <= advance(hpm_counter[i], hpm_amount[i]);
        end
      end
    end
  end

endmodule
