module dgf_icache_refill
  import dgf_pkg::*;
  import dgf_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // demand miss seen in f2
    input  logic                miss_valid,
    input  set_t                miss_set,
    input  tag_t                miss_tag,
    input  logic     [WAYS-1:0] miss_row_valid,
    input  logic                allocate_enable,
    output sources_t            miss_wait,
    output logic                miss_exact,
    output logic                miss_fault,
    output logic                demand_allocate,

    // source events of this cycle
    output sources_t complete,
    output sources_t error,

    // line write into the data arrays, in the cycle of the response
    output logic                 fill_valid,
    output set_t                 fill_set,
    output way_t                 fill_way,
    output logic [LINE_BITS-1:0] fill_data,

    // tag install: read the row, then write it back merged
    output logic install_read,
    output logic install_write,
    output set_t install_set,
    output tag_t install_tag,
    output way_t install_way,
    output logic install_busy,

    output logic busy,

    dgf_mem_if.l1 mem
);

  localparam sources_t MissRegisters = sources_t'((1 << MISS_REGISTERS) - 1);

  typedef enum logic [1:0] {
    SOURCE_IDLE,
    SOURCE_SEND,
    SOURCE_WAIT,
    SOURCE_INSTALL
  } source_state_e;

  source_state_e [SOURCES-1:0] state;
  set_t [SOURCES-1:0] line_set;
  tag_t [SOURCES-1:0] line_tag;
  way_t [SOURCES-1:0] line_way;

  logic [SOURCES-1:0] active;
  logic [SOURCES-1:0] installing;
  logic [SOURCES-1:0] sending;

  for (genvar s = 0; s < SOURCES; s++) begin : g_status
    assign active[s]     = (state[s] != SOURCE_IDLE);
    assign installing[s] = (state[s] == SOURCE_INSTALL);
    assign sending[s]    = (state[s] == SOURCE_SEND);
  end

  assign busy = |active;

  // ways claimed by sources still filling a set
  function automatic logic [WAYS-1:0] reserved_ways(set_t set);
    logic [WAYS-1:0] ways;
    ways = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (active[s] && (line_set[s] == set)) begin
        ways[line_way[s]] = 1'b1;
      end
    end
    return ways;
  endfunction

  // first candidate at or after the rotating pointer
  function automatic way_t rotate_pick(logic [WAYS-1:0] candidates, way_t start);
    way_t pick;
    pick = start;
    for (int i = WAYS - 1; i >= 0; i--) begin
      if (candidates[WAY_W'(start+WAY_W'(i))]) begin
        pick = WAY_W'(start + WAY_W'(i));
      end
    end
    return pick;
  endfunction

  // victims: an invalid way first, else round robin, never a way another source has claimed
  way_t replace_pointer;
  logic [WAYS-1:0] demand_reserved;
  logic [WAYS-1:0] demand_free;
  way_t demand_way;
  way_t prefetch_way;
  set_t prefetch_set;

  assign demand_reserved = reserved_ways(miss_set);
  assign demand_free = ~miss_row_valid & ~demand_reserved;
  assign demand_way = (demand_free != '0) ? rotate_pick(
      demand_free, '0
  ) : rotate_pick(
      ~demand_reserved, replace_pointer
  );
  assign prefetch_set = {miss_set[SET_W-1], miss_set[SET_W-2:0] + 1'b1};
  assign prefetch_way = rotate_pick(~reserved_ways(prefetch_set), replace_pointer + 1'b1);

  // lookup of the missed line among the sources
  sources_t done;
  sources_t match;
  logic [MISS_REGISTERS-1:0] miss_free;
  sources_t allocate;
  logic prefetch_allocate;

  assign done = complete | error;

  for (genvar s = 0; s < SOURCES; s++) begin : g_match
    assign match[s] = active[s] && (line_set[s] == miss_set) && (line_tag[s] == miss_tag);
  end

  for (genvar m = 0; m < MISS_REGISTERS; m++) begin : g_free
    assign miss_free[m] = !active[m];
  end

  logic [MISS_REGISTERS-1:0] demand_select;

  always_comb begin
    demand_select = '0;
    if (miss_valid && allocate_enable && (match == '0)) begin
      if (miss_free[0]) begin
        demand_select[0] = 1'b1;
      end else if (miss_free[1]) begin
        demand_select[1] = 1'b1;
      end
    end
  end

  assign demand_allocate = |demand_select;

  // the next line in the same page; a line already present or in flight is dropped at install
  assign prefetch_allocate = demand_allocate && !active[PREFETCH] && (miss_set[SET_W-2:0] != '1);
  assign allocate = {prefetch_allocate, demand_select};

  // what the missing block waits for; with no register free it waits for either to finish
  always_comb begin
    miss_exact = 1'b1;
    miss_fault = 1'b0;
    if (match != '0) begin
      miss_wait  = match & ~done;
      miss_fault = |(match & error);
    end else if (demand_allocate) begin
      miss_wait = allocate & MissRegisters;
    end else begin
      // a register that finishes now is free for the replay
      miss_exact = 1'b0;
      miss_wait  = (|(done & MissRegisters)) ? '0 : (active & MissRegisters);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replace_pointer <= '0;
    end else if (demand_allocate) begin
      replace_pointer <= replace_pointer + 1'b1;
    end
  end

  // request port: a request shown to the l2 stays until it is taken
  logic locked;
  logic [1:0] locked_source;
  logic [1:0] request_source;
  logic request_taken;

  always_comb begin
    request_source = 2'(PREFETCH);
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (sending[s]) begin
        request_source = 2'(s);
      end
    end
    if (locked) begin
      request_source = locked_source;
    end
  end

  assign mem.req_valid = locked || (sending != '0);
  assign mem.req_kind = MEM_READ_LINE;
  assign mem.req_addr = {
    line_tag[request_source], line_set[request_source][SET_W-2:0], LINE_OFFSET_W'(0)
  };
  assign mem.req_id = L2_REQ_ID_W'(request_source);
  assign mem.req_size = SIZE_D;
  assign mem.req_data = '0;
  assign mem.req_mask = '0;
  assign request_taken = mem.req_valid && mem.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
    end else begin
      locked <= mem.req_valid && !mem.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    locked_source <= request_source;
  end

  // responses
  logic response;
  logic [1:0] response_source;

  assign response_source = mem.resp_id[1:0];
  assign response = mem.resp_valid && (32'(response_source) < SOURCES) &&
      (state[response_source] == SOURCE_WAIT);

  assign fill_valid = response && !mem.resp_error;
  assign fill_set = line_set[response_source];
  assign fill_way = line_way[response_source];
  assign fill_data = mem.resp_data;

  // tag installs, one source at a time: read the row, then write it
  logic write_phase;
  logic [1:0] write_source;
  logic [1:0] read_source;

  always_comb begin
    read_source = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (installing[s]) begin
        read_source = 2'(s);
      end
    end
  end

  assign install_read  = !write_phase && (installing != '0);
  assign install_write = write_phase;
  assign install_busy  = write_phase || (installing != '0);
  assign install_set   = line_set[write_phase?write_source : read_source];
  assign install_tag   = line_tag[write_phase?write_source : read_source];
  assign install_way   = line_way[write_phase?write_source : read_source];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_phase <= 1'b0;
    end else begin
      write_phase <= install_read;
    end
  end

  always_ff @(posedge clk) begin
    if (install_read) begin
      write_source <= read_source;
    end
  end

  // source state
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign complete[s] = write_phase && (write_source == 2'(s));
    assign error[s]    = response && mem.resp_error && (response_source == 2'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[s] <= SOURCE_IDLE;
      end else begin
        case (state[s])
          SOURCE_IDLE: begin
            if (allocate[s]) begin
              state[s] <= SOURCE_SEND;
            end
          end
          SOURCE_SEND: begin
            if (request_taken && (request_source == 2'(s))) begin
              state[s] <= SOURCE_WAIT;
            end
          end
          SOURCE_WAIT: begin
            if (response && (response_source == 2'(s))) begin
              state[s] <= mem.resp_error ? SOURCE_IDLE : SOURCE_INSTALL;
            end
          end
          default: begin
            if (complete[s]) begin
              state[s] <= SOURCE_IDLE;
            end
          end
        endcase
      end
    end
  end

  // line registers load on gated clocks
  for (genvar s = 0; s < SOURCES; s++) begin : g_line
    logic line_clk;

    dgf_clock_gate u_line_gate (
        .clk        (clk),
        .enable     (allocate[s]),
        .test_enable(1'b0),
        .gated_clk  (line_clk)
    );

    set_t set_q;
    tag_t tag_q;
    way_t way_q;

    always_ff @(posedge line_clk) begin
      set_q <= (s == PREFETCH) ? prefetch_set : miss_set;
      tag_q <= miss_tag;
      way_q <= (s == PREFETCH) ? prefetch_way : demand_way;
    end

    assign line_set[s] = set_q;
    assign line_tag[s] = tag_q;
    assign line_way[s] = way_q;
  end

endmodule
