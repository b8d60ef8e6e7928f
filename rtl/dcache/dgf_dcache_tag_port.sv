module dgf_dcache_tag_port
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loads and the store and atomic pipe
    input  logic       load_valid,
    input  dc_set_t    load_set,
    input  logic       head_can_issue,
    input  logic       ptw_can_issue,
    input  logic       drain_can_issue,
    input  word_addr_t head_issue_addr,
    input  word_addr_t ptw_issue_addr,
    input  word_addr_t drain_issue_addr,
    output pipe_kind_e issue_kind,
    output word_addr_t issue_addr,

    // refill install, eviction and near prefetch
    input logic                        install_active,
    input logic       [DcRowWidth-1:0] install_phase,
    input logic                        install_error,
    input dc_set_t                     install_set,
    input dc_way_t                     install_way,
    input dc_tag_t                     install_tag,
    input logic                        evict_wanted,
    input dc_set_t                     evict_set,
    input logic                        near_valid,
    input line_addr_t                  near_line,

    // tag array
    output logic                       tag_en,
    output logic                       tag_we,
    output dc_set_t                    tag_addr,
    output dc_tag_entry_t [DcWays-1:0] tag_wdata,
    input  dc_tag_entry_t [DcWays-1:0] tag_rdata,

    // owner now and in the last cycle, and what the last owner looked up
    output logic       walking,
    output tag_owner_e owner,
    output tag_owner_e owner_q,
    output dc_set_t    lookup_set,
    output dc_tag_t    near_tag
);

  dc_set_t walk_set;
  logic [$clog2(StarveLimit+1)-1:0] starve_count;
  logic [$clog2(PfWaitLimit+1)-1:0] near_wait;
  logic pipe_wants;
  logic starved;
  logic near_urgent;

  assign pipe_wants = head_can_issue || ptw_can_issue || drain_can_issue;
  assign starved = (starve_count == StarveLimit[$bits(starve_count)-1:0]);

  always_comb begin
    if (head_can_issue) begin
      issue_kind = OP_HEAD;
      issue_addr = head_issue_addr;
    end else if (ptw_can_issue) begin
      issue_kind = OP_PTW;
      issue_addr = ptw_issue_addr;
    end else begin
      issue_kind = OP_DRAIN;
      issue_addr = drain_issue_addr;
    end
  end

  // the install holds the port for its read and write; evictions are rare and go next
  always_comb begin
    if (walking) begin
      owner = TAG_WALK;
    end else if (install_active && (install_phase == 2'd0)) begin
      owner = TAG_INSTALL_READ;
    end else if (install_active && (install_phase == 2'd1)) begin
      owner = TAG_INSTALL_WRITE;
    end else if (evict_wanted) begin
      owner = TAG_EVICT;
    end else if (pipe_wants && (starved || !load_valid)) begin
      owner = TAG_PIPE;
    end else if (near_valid && (near_urgent || !load_valid)) begin
      owner = TAG_PREFETCH;
    end else if (load_valid) begin
      owner = TAG_LOAD;
    end else begin
      owner = TAG_IDLE;
    end
  end

  always_comb begin
    // a failed fill leaves its way empty, because the old line may have been fetched again
    tag_wdata = tag_rdata;
    tag_wdata[install_way] = '{valid: !install_error, tag: install_tag};
    if (walking) tag_wdata = '0;
    tag_en = (owner != TAG_IDLE);
    tag_we = (owner == TAG_INSTALL_WRITE) || (owner == TAG_WALK);
    case (owner)
      TAG_WALK: tag_addr = walk_set;
      TAG_LOAD: tag_addr = load_set;
      TAG_PIPE: tag_addr = set_of(issue_addr);
      TAG_EVICT: tag_addr = evict_set;
      TAG_PREFETCH: tag_addr = near_line[PAGE_OFFSET_W-1:LINE_OFFSET_W];
      default: tag_addr = install_set;
    endcase
  end

  // valid bits cleared after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking  <= 1'b1;
      walk_set <= '0;
    end else if (walking) begin
      walk_set <= walk_set + 1'b1;
      if (walk_set == dc_set_t'(DcSets - 1)) walking <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q      <= TAG_IDLE;
      lookup_set   <= '0;
      starve_count <= '0;
    end else begin
      owner_q    <= owner;
      lookup_set <= tag_addr;
      if (owner == TAG_PIPE) begin
        starve_count <= '0;
      end else if (pipe_wants && (owner == TAG_LOAD) && !starved) begin
        starve_count <= starve_count + 1'b1;
      end
    end
  end

  // a waiting near prefetch takes the port from a load after a few cycles; the load is nacked
  assign near_urgent = (near_wait == PfWaitLimit[$bits(near_wait)-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_wait <= '0;
    end else if (!near_valid || (owner == TAG_PREFETCH)) begin
      near_wait <= '0;
    end else if (!near_urgent) begin
      near_wait <= near_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    near_tag <= near_line[PADDR_W-1:PAGE_OFFSET_W];
  end

endmodule
