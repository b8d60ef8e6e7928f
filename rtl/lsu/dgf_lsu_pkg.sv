package dgf_lsu_pkg;
  import dgf_pkg::*;

  localparam int DW_W = PADDR_W - 3;
  localparam int VDW_W = VADDR_W - 3;

  // store-set predictor
  localparam int SSIT_ENTRIES = 1024;
  localparam int SSIT_IDX_W = 10;
  localparam int SSIT_PC_W = 20;
  localparam int SSID_W = 5;
  localparam int SSID_COUNT = 32;
  localparam int SSIT_CLEAR_W = 16;

  // misaligned split
  localparam int SPLIT_BUFFERS = 4;
  localparam int UPPER_PAGES = 2;
  localparam int UPPER_PAGE_W = $clog2(UPPER_PAGES);

  // a load's named store, or a store's predecessor in its set
  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq;
    logic [SQ_IDX_W-1:0] self;
    logic                named;
    sq_id_t              sq;
    logic [SSID_W-1:0]   set;
  } set_name_t;

  // what a trip down the load pipe does
  typedef enum logic [2:0] {
    PASS_NORMAL    = 3'd0,
    PASS_SPLIT_HI  = 3'd2,
    PASS_HEAD_DATA = 3'd3,
    PASS_FAULT     = 3'd4,
    PASS_ATOMIC    = 3'd5
  } pass_e;

  // why a load sleeps in the load queue
  typedef enum logic [2:0] {
    WAIT_STA       = 3'd0,
    WAIT_STD       = 3'd1,
    WAIT_ATOMIC    = 3'd2,
    WAIT_FILL      = 3'd3,
    WAIT_TLB       = 3'd4,
    WAIT_HEAD      = 3'd5,
    WAIT_HEAD_DATA = 3'd6
  } load_wait_e;

  typedef enum logic [2:0] {
    LQ_IDLE  = 3'd0,  // allocated, not yet issued
    LQ_SLEEP = 3'd1,
    LQ_READY = 3'd2,
    LQ_PIPE  = 3'd3,
    LQ_DONE  = 3'd4
  } lq_state_e;

  // address-side work of a store still to be done
  typedef enum logic [2:0] {
    STA_NONE  = 3'd0,  // not executed, or executed
    STA_TLB   = 3'd1,
    STA_DIRTY = 3'd2,
    STA_SPLIT = 3'd3,
    STA_ORDER = 3'd4   // an older store of its set has no address yet
  } sta_wait_e;

  typedef enum logic [2:0] {
    SPASS_NORMAL   = 3'd0,
    SPASS_RETRY    = 3'd1,
    SPASS_DIRTY    = 3'd2,
    SPASS_SPLIT_HI = 3'd3,
    SPASS_SPLIT_LO = 3'd4
  } store_pass_e;

  // what the load pipe hands to the load queue when a pass ends
  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq;
    lq_state_e           state;
    load_wait_e          reason;
    // store queue id, or the mshr in the low bits
    logic [SQ_IDX_W:0]   wait_tag;
    logic                head_op;
    logic                phase;
    logic                upper;
    logic                clear_mark;
    // the fill that the load now waits for lands in this cycle
    logic                refilled;
  } lq_update_t;

  // fields a load's first pass writes into its entry
  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq;
    logic [VADDR_W-1:0]  vaddr;
    mem_size_e           size;
    logic                unsigned_load;
    logic                lr;
    preg_t               pdst;
    logic                pdst_valid;
    logic                pdst_fp;
    rob_id_t             rob;
    sq_id_t              sq;
    logic [7:0]          pc_hash;
  } lq_fill_t;

  // a load queue entry as the pipe needs it when a replay is picked
  typedef struct packed {
    logic   valid;
    lq_id_t lq;
    pass_e  pass;
    preg_t  pdst;
    logic   pdst_valid;
    logic   pdst_fp;
    logic   woken;
    logic   held;
  } lq_replay_t;

  // the rest of the entry, read from the payload array in the cycle after the pick
  typedef struct packed {
    logic [VADDR_W-1:0] vaddr;
    mem_size_e          size;
    logic               unsigned_load;
    logic               lr;
    rob_id_t            rob;
    sq_id_t             sq;
    logic [7:0]         pc_hash;
  } lq_payload_t;

  // the store-address pass result written into the store queue
  typedef struct packed {
    logic                valid;
    logic [SQ_IDX_W-1:0] sq;
    store_pass_e         pass;
    logic                done;
    sta_wait_e           wait_kind;
    logic [VADDR_W-1:0]  addr;
    logic                io;
    mem_size_e           size;
    logic                atomic;
    amo_op_e             amo;
    rob_id_t             rob;
    preg_t               pdst;
    logic                pdst_valid;
    logic                report;
    logic                hi_fault;
    logic                hi_page_fault;
    // d bit clear on the upper page (hi pass) or the lower one (lo pass)
    logic                hi_clean;
    logic                lo_clean;
  } sq_sta_t;

  // a store pass taken again from the store queue
  typedef struct packed {
    logic                valid;
    logic [SQ_IDX_W-1:0] sq;
    store_pass_e         pass;
    logic                ask_dirty;
    logic                ask_reread;
    logic [VADDR_W-1:0]  vaddr;
    mem_size_e           size;
    logic                atomic;
    amo_op_e             amo;
    rob_id_t             rob;
    preg_t               pdst;
    logic                pdst_valid;
  } sq_retry_t;

  // an atomic at the head of the store queue and the rob
  typedef struct packed {
    logic      valid;
    paddr_t    paddr;
    mem_size_e size;
    amo_op_e   amo;
    xlen_t     data;
    rob_id_t   rob;
    preg_t     pdst;
    logic      pdst_valid;
  } sq_atomic_t;

  // a head access asked for by the load pipe
  typedef struct packed {
    logic                valid;
    logic [LQ_IDX_W-1:0] lq;
    paddr_t              paddr;
    mem_size_e           size;
    logic                lr;
  } head_start_t;

  // byte lanes of an access inside its doubleword
  function automatic logic [7:0] size_lanes(mem_size_e size);
    case (size)
      SIZE_B:  return 8'h01;
      SIZE_H:  return 8'h03;
      SIZE_W:  return 8'h0f;
      default: return 8'hff;
    endcase
  endfunction

  // lanes of the lower doubleword (hi = 0) or the upper one (hi = 1)
  function automatic logic [7:0] access_lanes(logic [2:0] offset, mem_size_e size, logic hi);
    logic [15:0] wide;
    wide = {8'h00, size_lanes(size)} << offset;
    return hi ? wide[15:8] : wide[7:0];
  endfunction

  function automatic logic misaligned(logic [2:0] offset, mem_size_e size);
    case (size)
      SIZE_B:  return 1'b0;
      SIZE_H:  return offset[0];
      SIZE_W:  return |offset[1:0];
      default: return |offset;
    endcase
  endfunction

  // translation of loads and stores, and addresses that no mode can reach
  localparam logic [3:0] SATP_SV39 = 4'd8;
  localparam logic [3:0] SATP_SV48 = 4'd9;
  localparam int SV39_TOP = 38;

  function automatic logic translating(priv_e priv, logic [3:0] satp_mode);
    return (priv != PRIV_M) && ((satp_mode == SATP_SV39) || (satp_mode == SATP_SV48));
  endfunction

  function automatic logic out_of_range(logic [XLEN-1:SV39_TOP] upper, priv_e priv,
                                        logic [3:0] satp_mode);
    if (!translating(priv, satp_mode)) return |upper[XLEN-1:PADDR_W];
    if (satp_mode == SATP_SV39) return !((&upper) || !(|upper));
    return !((&upper[XLEN-1:VADDR_W-1]) || !(|upper[XLEN-1:VADDR_W-1]));
  endfunction

  // first byte of the next page, in full width
  function automatic xlen_t next_page(logic [XLEN-1:PAGE_OFFSET_W] page);
    return {page + (XLEN - PAGE_OFFSET_W)'(1), PAGE_OFFSET_W'(0)};
  endfunction

  // an access that runs past the end of its doubleword takes two passes
  function automatic logic crosses(logic [2:0] offset, mem_size_e size);
    logic [4:0] last;
    last = {2'b00, offset} + (5'd1 << size);
    return last > 5'd8;
  endfunction

  function automatic logic crosses_page(logic [PAGE_OFFSET_W-1:0] offset, mem_size_e size);
    return (&offset[PAGE_OFFSET_W-1:3]) && crosses(offset[2:0], size);
  endfunction

  function automatic xlen_t rotate_left_bytes(xlen_t data, logic [2:0] bytes);
    xlen_t result;
    for (int b = 0; b < 8; b++) result[b*8+:8] = data[((b-int'(bytes))&7)*8+:8];
    return result;
  endfunction

  function automatic xlen_t rotate_right_bytes(xlen_t data, logic [2:0] bytes);
    xlen_t result;
    for (int b = 0; b < 8; b++) result[b*8+:8] = data[((b+int'(bytes))&7)*8+:8];
    return result;
  endfunction

  // sign or zero extension of a right-aligned value; single-precision fp is nan-boxed
  function automatic xlen_t extend_load(xlen_t raw, mem_size_e size, logic unsigned_load, logic fp);
    case (size)
      SIZE_B:  return unsigned_load ? {56'b0, raw[7:0]} : {{56{raw[7]}}, raw[7:0]};
      SIZE_H:  return unsigned_load ? {48'b0, raw[15:0]} : {{48{raw[15]}}, raw[15:0]};
      SIZE_W: begin
        if (fp) return {32'hffff_ffff, raw[31:0]};
        return unsigned_load ? {32'b0, raw[31:0]} : {{32{raw[31]}}, raw[31:0]};
      end
      default: return raw;
    endcase
  endfunction

  // the value an amo leaves in memory, right-aligned, in two steps: the extension, sum and
  // compares, then the result from them as they were registered
  function automatic xlen_t amo_extend(logic word, xlen_t value);
    return word ? {{32{value[31]}}, value[31:0]} : value;
  endfunction

  function automatic logic [1:0] amo_compare(logic word, xlen_t old_value, xlen_t operand);
    xlen_t a;
    xlen_t b;
    logic  less_signed;
    logic  less_unsigned;
    a = word ? {{32{old_value[31]}}, old_value[31:0]} : old_value;
    b = word ? {{32{operand[31]}}, operand[31:0]} : operand;
    less_signed = $signed(a) < $signed(b);
    less_unsigned = word ? (a[31:0] < b[31:0]) : (a < b);
    return {less_signed, less_unsigned};
  endfunction

  // a and b as amo_compare extends them, with their sum
  function automatic xlen_t amo_result(amo_op_e op, logic word, xlen_t a, xlen_t b, xlen_t sum,
                                       logic less_signed, logic less_unsigned);
    xlen_t r;
    case (op)
      AMO_ADD:  r = sum;
      AMO_XOR:  r = a ^ b;
      AMO_AND:  r = a & b;
      AMO_OR:   r = a | b;
      AMO_MIN:  r = less_signed ? a : b;
      AMO_MAX:  r = less_signed ? b : a;
      AMO_MINU: r = less_unsigned ? a : b;
      AMO_MAXU: r = less_unsigned ? b : a;
      default:  r = b;
    endcase
    return word ? {32'b0, r[31:0]} : r;
  endfunction

  // ids one and more steps on; the load queue is not a power of two deep
  function automatic lq_id_t lq_add(lq_id_t id, logic [2:0] steps);
    logic [LQ_IDX_W:0] sum;
    lq_id_t result;
    sum = {1'b0, id.idx} + (LQ_IDX_W + 1)'(steps);
    if (sum >= (LQ_IDX_W + 1)'(LQ_DEPTH)) begin
      result.idx  = LQ_IDX_W'(sum - (LQ_IDX_W + 1)'(LQ_DEPTH));
      result.wrap = !id.wrap;
    end else begin
      result.idx  = sum[LQ_IDX_W-1:0];
      result.wrap = id.wrap;
    end
    return result;
  endfunction

  function automatic sq_id_t sq_add(sq_id_t id, logic [2:0] steps);
    return sq_id_t'(id + (SQ_IDX_W + 1)'(steps));
  endfunction

  // age order that also holds a full queue apart: the head's id and the tail's differ only in
  // the wrap bit, and the head is the older
  function automatic logic lq_before(lq_id_t a, lq_id_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  function automatic logic sq_before(sq_id_t a, sq_id_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  // a store pass that a flush or a kill at or before it takes
  function automatic logic store_dies(sq_id_t id, logic kill_now, sq_id_t kill_id, logic flush_now);
    return flush_now || (kill_now && !sq_before(id, kill_id));
  endfunction

  // store queue picks; an id of a live entry from its index
  function automatic sq_id_t sq_entry_id(logic [SQ_IDX_W-1:0] index, sq_id_t from);
    sq_id_t id;
    id.idx  = index;
    id.wrap = (index >= from.idx) ? from.wrap : !from.wrap;
    return id;
  endfunction

  // prefix ors in log steps, so a pick does not ripple across the queue
  function automatic logic [SQ_DEPTH-1:0] sq_lowest_one(logic [SQ_DEPTH-1:0] bits);
    logic [SQ_DEPTH-1:0] seen;
    seen = bits;
    for (int step = 1; step < SQ_DEPTH; step = step * 2) seen = seen | (seen << step);
    return bits & ~(seen << 1);
  endfunction

  function automatic logic [SQ_DEPTH-1:0] sq_highest_one(logic [SQ_DEPTH-1:0] bits);
    logic [SQ_DEPTH-1:0] seen;
    seen = bits;
    for (int step = 1; step < SQ_DEPTH; step = step * 2) seen = seen | (seen >> step);
    return bits & ~(seen >> 1);
  endfunction

  function automatic logic [SQ_IDX_W-1:0] sq_encode(logic [SQ_DEPTH-1:0] onehot);
    logic [SQ_IDX_W-1:0] index;
    index = '0;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      if (onehot[e]) index = index | SQ_IDX_W'(e);
    end
    return index;
  endfunction

  // the first set bit at or after start, wrapping
  function automatic logic [SQ_DEPTH-1:0] sq_first_from(logic [SQ_DEPTH-1:0] bits,
                                                        logic [SQ_IDX_W-1:0] start);
    logic [SQ_DEPTH-1:0] upper;
    upper = '0;
    for (int e = 0; e < SQ_DEPTH; e++) upper[e] = bits[e] && (e >= int'(start));
    return (|upper) ? sq_lowest_one(upper) : sq_lowest_one(bits);
  endfunction

  // entries from the first id up to the second, as a mask over the queue
  function automatic logic [LQ_DEPTH-1:0] lq_span(lq_id_t from, lq_id_t to);
    logic [LQ_DEPTH-1:0] span;
    for (int e = 0; e < LQ_DEPTH; e++) begin
      if (from.wrap == to.wrap) span[e] = (e >= int'(from.idx)) && (e < int'(to.idx));
      else span[e] = (e >= int'(from.idx)) || (e < int'(to.idx));
    end
    return span;
  endfunction

  function automatic logic [SQ_DEPTH-1:0] sq_span(sq_id_t from, sq_id_t to);
    logic [SQ_DEPTH-1:0] span;
    for (int e = 0; e < SQ_DEPTH; e++) begin
      if (from.wrap == to.wrap) span[e] = (e >= int'(from.idx)) && (e < int'(to.idx));
      else span[e] = (e >= int'(from.idx)) || (e < int'(to.idx));
    end
    return span;
  endfunction

endpackage
