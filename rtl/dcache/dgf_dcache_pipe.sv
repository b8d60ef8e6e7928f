module dgf_dcache_pipe
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // issue from the drain queue, the rob head and the walkers
    input  logic           issue,
    input  pipe_kind_e     issue_kind,
    input  word_addr_t     issue_addr,
    input  drain_pointer_t issue_entry,
    input  logic           head_writes,
    input  logic           ptw_writes,
    output logic           kill_issue,

    // stage 1: the lookup of the access
    input  logic       lookup_pipe,
    input  logic       lookup_hit,
    input  dc_way_t    hit_way,
    input  logic       lookup_match,
    input  logic       match_filling,
    input  logic       allocate,
    output logic       s1_valid,
    output pipe_kind_e s1_kind,
    output line_addr_t s1_line,
    output logic       kill_s1,
    output logic       s1_wait,

    // accesses that leave the pipe unfinished
    output logic           rewind,
    output drain_pointer_t rewind_entry,
    output logic           rewind_older,
    output logic           replay_head,
    output logic           replay_ptw,
    output logic           drains_in_flight,

    // stages 2 and 3, beside the install that owns its way's port
    input  logic                                   install_writes,
    input  dc_way_t                                install_way,
    output logic                                   s2_valid,
    output logic                                   s2_bypass,
    output dc_way_t                                s2_way,
    output logic       [DcSetWidth+DcRowWidth-1:0] s2_row_addr,
    output logic                                   s3_valid,
    output pipe_kind_e                             s3_kind,
    output logic                                   s3_writes,
    output dc_way_t                                s3_way,
    output logic       [DcSetWidth+DcRowWidth-1:0] s3_row_addr,
    output logic       [    DrainPointerWidth-2:0] s3_slot,

    // stage 3: the row read and the write of each source
    input  dc_row_t       way_row,
    input  logic    [7:0] drain_write_mask,
    input  xlen_t         drain_write_data,
    input  logic          head_write_ok,
    input  logic    [7:0] head_write_mask,
    input  xlen_t         head_write_data,
    input  logic          ptw_write_ok,
    input  xlen_t         ptw_write_data,
    output xlen_t         s3_word,
    output logic          s3_write,
    output logic          s3_done,
    output dc_row_t       s3_merged_row
);

  pipe_op_t s1;
  pipe_op_t s2;
  pipe_op_t s3;

  assign s1_valid  = s1.valid;
  assign s1_kind   = s1.kind;
  assign s1_line   = s1.addr[PADDR_W-1:LINE_OFFSET_W];
  assign s2_valid  = s2.valid;
  assign s2_way    = s2.way;
  assign s2_row_addr = row_addr_of(s2.addr);
  assign s3_valid  = s3.valid;
  assign s3_kind   = s3.kind;
  assign s3_writes = s3.writes;
  assign s3_way    = s3.way;
  assign s3_row_addr = row_addr_of(s3.addr);
  assign s3_slot   = s3.entry[DrainPointerWidth-2:0];

  // pipe kills: the install owns its way's port, and an access that loses
  // the port replays with every younger one
  logic kill_s3;
  logic kill_s2;
  logic s1_drain_leaves;

  // the install and stage 3 share one write-data path, so stage 3 yields in every install cycle
  assign kill_s3 = s3.valid && s3.writes && install_writes;
  // only a drain forwards its row, because it always writes; an atomic or walker write
  // ahead in the same way sends the next access round again
  assign s2_bypass = s3.valid && (s3.kind == OP_DRAIN) && (s3.way == s2.way) && (row_addr_of(
      s3.addr
  ) == row_addr_of(
      s2.addr
  ));
  assign kill_s2 = kill_s3 || (s2.valid && !s2_bypass &&
      ((install_writes && (install_way == s2.way)) ||
       (s3.valid && s3.writes && (s3.way == s2.way))));
  assign kill_s1 = kill_s2;
  assign s1_wait = lookup_pipe && !lookup_hit && ((lookup_match && !match_filling) || allocate);
  assign s1_drain_leaves = s1.valid && (s1.kind == OP_DRAIN) && (kill_s1 || !lookup_hit);

  always_comb begin
    rewind = 1'b0;
    rewind_entry = issue_entry;
    if (kill_s3 && (s3.kind == OP_DRAIN)) begin
      rewind = 1'b1;
      rewind_entry = s3.entry;
    end else if (kill_s2 && s2.valid && (s2.kind == OP_DRAIN)) begin
      rewind = 1'b1;
      rewind_entry = s2.entry;
    end else if (s1_drain_leaves) begin
      rewind = 1'b1;
      rewind_entry = s1.entry;
    end else if (kill_s1 && issue && (issue_kind == OP_DRAIN)) begin
      rewind = 1'b1;
      rewind_entry = issue_entry;
    end
  end

  assign rewind_older = (kill_s3 && (s3.kind == OP_DRAIN)) ||
      (kill_s2 && s2.valid && (s2.kind == OP_DRAIN));

  // a younger drain issued behind one that leaves the pipe must not go on
  assign kill_issue = kill_s1 || (s1_drain_leaves && (issue_kind == OP_DRAIN));

  // a request that leaves the pipe without finishing goes round again
  assign replay_head = (kill_s3 && (s3.kind == OP_HEAD)) ||
      (kill_s2 && s2.valid && (s2.kind == OP_HEAD)) ||
      (s1.valid && (s1.kind == OP_HEAD) && (kill_s1 || !lookup_hit));
  assign replay_ptw = (kill_s3 && (s3.kind == OP_PTW)) ||
      (kill_s2 && s2.valid && (s2.kind == OP_PTW)) ||
      (s1.valid && (s1.kind == OP_PTW) && (kill_s1 || !lookup_hit));

  assign drains_in_flight = (s1.valid && (s1.kind == OP_DRAIN)) ||
      (s2.valid && (s2.kind == OP_DRAIN)) || (s3.valid && (s3.kind == OP_DRAIN));

  // stage 3: merge, atomic alu and write
  dc_row_t bypass_row;
  dc_row_t s3_row;

  assign s3_row  = s3.bypass ? bypass_row : way_row;
  assign s3_word = s3.addr[3] ? s3_row[127:64] : s3_row[63:0];

  // every write is a byte pattern from held sources over the row just read, which
  // keeps the read data one select away from the array
  logic [7:0] word_mask;
  xlen_t word_data;
  logic [DcRowBits/8-1:0] row_mask;

  always_comb begin
    case (s3.kind)
      OP_DRAIN: begin
        word_mask = drain_write_mask;
        word_data = drain_write_data;
      end
      OP_PTW: begin
        word_mask = '1;
        word_data = ptw_write_data;
      end
      default: begin
        word_mask = head_write_mask;
        word_data = head_write_data;
      end
    endcase
    row_mask = s3.addr[3] ? {word_mask, 8'h00} : {8'h00, word_mask};
  end

  always_comb begin
    case (s3.kind)
      OP_DRAIN: s3_write = 1'b1;
      OP_PTW:   s3_write = ptw_write_ok;
      default:  s3_write = head_write_ok;
    endcase
    s3_write = s3_write && s3.valid && s3.writes && !kill_s3;
  end

  assign s3_done = s3.valid && !kill_s3;

  always_comb begin
    for (int b = 0; b < DcRowBits / 8; b++) begin
      s3_merged_row[b*8+:8] = row_mask[b] ? word_data[(b%8)*8+:8] : s3_row[b*8+:8];
    end
  end

  // stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1 <= '0;
      s2 <= '0;
      s3 <= '0;
    end else begin
      s1 <= '0;
      if (issue && !kill_issue) begin
        s1.valid <= 1'b1;
        s1.kind <= issue_kind;
        s1.addr <= issue_addr;
        s1.entry <= issue_entry;
        s1.writes <= (issue_kind == OP_DRAIN) || ((issue_kind == OP_PTW) && ptw_writes) ||
            ((issue_kind == OP_HEAD) && head_writes);
      end

      s2 <= '0;
      if (s1.valid && !kill_s1 && lookup_hit) begin
        s2 <= s1;
        s2.way <= hit_way;
      end

      s3 <= '0;
      if (s2.valid && !kill_s2) begin
        s3 <= s2;
        s3.bypass <= s2_bypass;
      end
    end
  end

  // only a row that stage 3 held in the last cycle is ever forwarded
  always_ff @(posedge clk) begin
    bypass_row <= s3_merged_row;
  end

endmodule
