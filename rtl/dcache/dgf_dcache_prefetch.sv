module dgf_dcache_prefetch
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // training, in the lookup cycle
    input logic             train_load,
    input logic             train_store,
    input line_addr_t       train_line,
    input logic       [7:0] train_pc_hash,

    // demand hits and installs, for the prefetched-line list
    input  logic    lookup_demand_hit,
    input  dc_set_t lookup_set,
    input  dc_way_t lookup_way,
    output logic    first_hit,

    input logic    install_done,
    input logic    install_prefetch,
    input dc_set_t install_set,
    input dc_way_t install_way,

    // accuracy
    input logic near_allocated,
    input logic late_merge,

    // near prefetches through the tag port, far ones through the l2 request port
    output logic       near_valid,
    output line_addr_t near_line,
    input  logic       near_taken,
    output logic       far_valid,
    output line_addr_t far_line,
    input  logic       far_taken
);

  localparam int LineIndexWidth = PAGE_OFFSET_W - LINE_OFFSET_W;
  localparam int PageWidth = PADDR_W - PAGE_OFFSET_W;
  localparam int TargetWidth = LineIndexWidth + 5;

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic signed [LineIndexWidth:0] line_delta_t;
  typedef logic signed [TargetWidth-1:0] target_t;

  typedef struct packed {
    logic                            valid;
    logic [PfStridePcTagWidth-1:0]   pc_tag;
    logic [PfStridePageTagWidth-1:0] page_tag;
    line_index_t                     index;
    line_delta_t                     stride;
    logic [1:0]                      confidence;
  } stride_entry_t;

  typedef struct packed {
    logic                            valid;
    logic [PfStreamPageTagWidth-1:0] page_tag;
    line_index_t                     index;
    logic                            down;
    logic [1:0]                      confidence;
  } stream_entry_t;

  typedef struct packed {
    logic    valid;
    dc_set_t set;
    dc_way_t way;
  } prefetched_t;

  // training register
  logic train_valid_q;
  logic train_stride_q;
  logic [7:0] train_pc_q;
  logic [PageWidth-1:0] train_page_q;
  line_index_t train_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_valid_q <= 1'b0;
    end else begin
      train_valid_q <= train_load || train_store;
    end
  end

  // the fields load every cycle, because only train_valid_q says that they hold an event, and
  // the event itself is decided late in the lookup cycle
  always_ff @(posedge clk) begin
    train_pc_q <= train_pc_hash;
    // a replayed load arrives with a zero hash, so zero trains the stream table alone rather
    // than every replay landing in stride entry 0
    train_stride_q <= train_load && (train_pc_hash != '0);
    train_page_q <= train_line[PADDR_W-1:PAGE_OFFSET_W];
    train_index_q <= train_line[PAGE_OFFSET_W-1:LINE_OFFSET_W];
  end

  // per-pc stride table
  stride_entry_t [PfStrideEntries-1:0] stride_table;
  logic [PfStrideIndexWidth-1:0] stride_slot;
  logic [PfStridePcTagWidth-1:0] stride_pc_tag;
  stride_entry_t stride_old;
  stride_entry_t stride_new;
  line_delta_t stride_delta;
  logic stride_match;
  logic stride_ready;

  assign stride_slot = train_pc_q[PfStrideIndexWidth-1:0];
  assign stride_pc_tag = train_pc_q[PfStrideIndexWidth+:PfStridePcTagWidth];
  assign stride_old = stride_table[stride_slot];
  assign stride_delta = line_delta_t'({1'b0, train_index_q}) - line_delta_t'({1'b0, stride_old.index});
  assign stride_match = stride_old.valid && (stride_old.pc_tag == stride_pc_tag) &&
      (stride_old.page_tag == train_page_q[PfStridePageTagWidth-1:0]);

  always_comb begin
    stride_new.valid = 1'b1;
    stride_new.pc_tag = stride_pc_tag;
    stride_new.page_tag = train_page_q[PfStridePageTagWidth-1:0];
    stride_new.index = train_index_q;
    stride_new.stride = stride_old.stride;
    stride_new.confidence = '0;
    if (!stride_match) begin
      stride_new.stride = '0;
    end else if (stride_delta == '0) begin
      stride_new.confidence = stride_old.confidence;
    end else if ((stride_delta == stride_old.stride) && (stride_delta != '0)) begin
      stride_new.confidence = (stride_old.confidence == 2'd3) ? 2'd3 : stride_old.confidence + 1'b1;
    end else begin
      stride_new.stride = stride_delta;
    end
  end

  assign stride_ready = train_stride_q && (stride_new.confidence >= PfStrideConfidence);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < PfStrideEntries; e++) stride_table[e].valid <= 1'b0;
    end else if (train_valid_q && train_stride_q) begin
      stride_table[stride_slot] <= stride_new;
    end
  end

  // sequential stream detector
  stream_entry_t [PfStreamEntries-1:0] stream_table;
  logic [PfStreamEntries-1:0] stream_hits;
  logic [PfStreamIndexWidth-1:0] stream_slot;
  logic [PfStreamIndexWidth-1:0] stream_replace;
  logic stream_match;
  line_index_t stream_old_index;
  logic stream_old_down;
  logic [1:0] stream_old_confidence;
  stream_entry_t stream_new;
  line_delta_t stream_delta;
  logic stream_ready;

  always_comb begin
    stream_slot = stream_replace;
    for (int e = PfStreamEntries - 1; e >= 0; e--) begin
      stream_hits[e] = stream_table[e].valid &&
          (stream_table[e].page_tag == train_page_q[PfStreamPageTagWidth-1:0]);
      if (stream_hits[e]) stream_slot = PfStreamIndexWidth'(e);
    end
  end

  assign stream_match = |stream_hits;
  assign stream_old_index = stream_table[stream_slot].index;
  assign stream_old_down = stream_table[stream_slot].down;
  assign stream_old_confidence = stream_table[stream_slot].confidence;
  assign stream_delta = line_delta_t'({1'b0, train_index_q}) - line_delta_t'({1'b0, stream_old_index});

  always_comb begin
    stream_new.valid = 1'b1;
    stream_new.page_tag = train_page_q[PfStreamPageTagWidth-1:0];
    stream_new.index = train_index_q;
    stream_new.down = stream_old_down;
    stream_new.confidence = '0;
    if (stream_match) begin
      if ((stream_delta == line_delta_t'(1)) &&
          (!stream_old_down || (stream_old_confidence == '0))) begin
        stream_new.down = 1'b0;
        stream_new.confidence = (stream_old_confidence == 2'd3) ? 2'd3 : stream_old_confidence + 1'b1;
      end else if ((stream_delta == -line_delta_t'(1)) &&
                   (stream_old_down || (stream_old_confidence == '0))) begin
        stream_new.down = 1'b1;
        stream_new.confidence = (stream_old_confidence == 2'd3) ? 2'd3 : stream_old_confidence + 1'b1;
      end else if (stream_delta == '0) begin
        stream_new.confidence = stream_old_confidence;
      end
    end
  end

  assign stream_ready = (stream_new.confidence >= PfStreamConfidence);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < PfStreamEntries; e++) stream_table[e].valid <= 1'b0;
      stream_replace <= '0;
    end else if (train_valid_q) begin
      stream_table[stream_slot] <= stream_new;
      if (!stream_match) stream_replace <= stream_replace + 1'b1;
    end
  end

  // the step is registered with the event's line, and the targets are formed a cycle later
  line_delta_t step;
  logic step_valid;
  logic step_valid_q;
  line_delta_t step_q;
  logic [PageWidth-1:0] step_page_q;
  line_index_t step_index_q;

  assign step_valid = train_valid_q && (stride_ready || stream_ready);
  assign step = stride_ready ? stride_old.stride :
      (stream_new.down ? -line_delta_t'(1) : line_delta_t'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= step_valid;
    end
  end

  always_ff @(posedge clk) begin
    step_q <= step;
    step_page_q <= train_page_q;
    step_index_q <= train_index_q;
  end

  // targets stay inside the training access's page, which also keeps them out of i/o
  target_t step_wide;
  target_t near_target;
  target_t far_target;
  logic near_in_page;
  logic far_in_page;

  assign step_wide = target_t'(step_q);
  assign near_target = target_t'({1'b0, step_index_q}) + (step_wide <<< PfNearShift);
  assign far_target = target_t'({1'b0, step_index_q}) + (step_wide <<< PfFarShift) +
      (step_wide <<< PfNearShift);
  assign near_in_page = (near_target[TargetWidth-1:LineIndexWidth] == '0);
  assign far_in_page = (far_target[TargetWidth-1:LineIndexWidth] == '0);

  // throttle: the share of near prefetches that demand loads used in the last epoch sets the level
  logic [1:0] level;
  logic [PfEpochWidth-1:0] issued_count;
  logic [PfEpochWidth-1:0] useful_count;
  logic [2:0] sample_count;
  logic useful;
  logic issue_near;
  logic issue_far;

  assign useful = first_hit || late_merge;
  assign issue_near = step_valid_q && near_in_page && ((level != 2'd0) || (sample_count == '0));
  assign issue_far = step_valid_q && far_in_page && (level == 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= 2'd2;
      issued_count <= '0;
      useful_count <= '0;
      sample_count <= '0;
    end else begin
      if (step_valid_q) sample_count <= sample_count + 1'b1;
      if (near_allocated && (issued_count == '1)) begin
        issued_count <= '0;
        useful_count <= '0;
        if ((useful_count >= PfRaiseUseful) && (level != 2'd2)) begin
          level <= level + 1'b1;
        end else if ((useful_count < PfLowerUseful) && (level != 2'd0)) begin
          level <= level - 1'b1;
        end
      end else begin
        if (near_allocated) issued_count <= issued_count + 1'b1;
        if (useful && (useful_count != '1)) useful_count <= useful_count + 1'b1;
      end
    end
  end

  // candidates: a newer one replaces one not yet sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_valid <= 1'b0;
      far_valid  <= 1'b0;
    end else begin
      if (issue_near) begin
        near_valid <= 1'b1;
      end else if (near_taken) begin
        near_valid <= 1'b0;
      end
      if (issue_far) begin
        far_valid <= 1'b1;
      end else if (far_taken) begin
        far_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_near) near_line <= {step_page_q, near_target[LineIndexWidth-1:0]};
    if (issue_far) far_line <= {step_page_q, far_target[LineIndexWidth-1:0]};
  end

  // lines installed by a prefetch and not yet used by a load, named by set and way
  prefetched_t [PfListEntries-1:0] prefetched;
  logic [PfListEntries-1:0] list_hits;
  logic [PfListIndexWidth-1:0] list_pointer;

  always_comb begin
    for (int e = 0; e < PfListEntries; e++) begin
      list_hits[e] = prefetched[e].valid && (prefetched[e].set == lookup_set) &&
          (prefetched[e].way == lookup_way);
    end
  end

  assign first_hit = lookup_demand_hit && (|list_hits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < PfListEntries; e++) prefetched[e].valid <= 1'b0;
      list_pointer <= '0;
    end else begin
      for (int e = 0; e < PfListEntries; e++) begin
        if ((lookup_demand_hit && list_hits[e]) || (install_done &&
            (prefetched[e].set == install_set) && (prefetched[e].way == install_way))) begin
          prefetched[e].valid <= 1'b0;
        end
      end
      if (install_done && install_prefetch) begin
        prefetched[list_pointer] <= '{valid: 1'b1, set: install_set, way: install_way};
        list_pointer <= list_pointer + 1'b1;
      end
    end
  end

endmodule
