package dgf_dcache_pkg;
  import dgf_pkg::*;

  // geometry
  localparam int DcSets = 64;
  localparam int DcSetWidth = 6;
  localparam int DcWays = 8;
  localparam int DcWayWidth = 3;
  localparam int DcTagWidth = PADDR_W - PAGE_OFFSET_W;
  localparam int DcRowBits = 128;
  localparam int DcRowsPerLine = LINE_BYTES * 8 / DcRowBits;
  localparam int DcRowWidth = 2;
  localparam int DcDataDepth = DcSets * DcRowsPerLine;

  // queues and limits
  localparam int DrainDepth = 4;
  localparam int DrainPointerWidth = 3;
  localparam int StarveLimit = 8;
  localparam int ReservationHold = 128;
  // cycles a demand fill keeps its way after the install, for its loads to replay
  localparam int FillHold = 16;
  localparam int FillHoldWidth = 4;
  // cycles a load that found no way or miss register keeps the others from allocating
  localparam int StarveHold = 255;
  localparam int StarveHoldWidth = 8;

  // prefetcher
  localparam int PfStrideEntries = 8;
  localparam int PfStrideIndexWidth = 3;
  localparam int PfStridePcTagWidth = 5;
  localparam int PfStridePageTagWidth = 6;
  localparam logic [1:0] PfStrideConfidence = 2'd1;
  localparam int PfStreamEntries = 4;
  localparam int PfStreamIndexWidth = 2;
  localparam int PfStreamPageTagWidth = 10;
  localparam logic [1:0] PfStreamConfidence = 2'd1;
  localparam int PfListEntries = 8;
  localparam int PfListIndexWidth = 3;
  // near distance 4 steps, far distance 12 steps
  localparam int PfNearShift = 2;
  localparam int PfFarShift = 3;
  localparam int PfNearMshrs = 4;
  localparam int PfWaitLimit = 4;
  localparam int PfEpochWidth = 5;
  localparam logic [PfEpochWidth-1:0] PfRaiseUseful = 5'd16;
  localparam logic [PfEpochWidth-1:0] PfLowerUseful = 5'd8;

  // request ids on the l2 port besides the mshr numbers
  localparam logic [L2_REQ_ID_W-1:0] WritebackReqId = 4'd10;
  localparam logic [L2_REQ_ID_W-1:0] IoStoreReqId = 4'd11;
  localparam logic [L2_REQ_ID_W-1:0] IoLoadReqId = 4'd12;
  localparam logic [L2_REQ_ID_W-1:0] PrefetchReqId = 4'd13;

  typedef logic [PADDR_W-1:LINE_OFFSET_W] line_addr_t;
  typedef logic [PADDR_W-1:3] word_addr_t;
  typedef logic [DcTagWidth-1:0] dc_tag_t;
  typedef logic [DcSetWidth-1:0] dc_set_t;
  typedef logic [DcWayWidth-1:0] dc_way_t;
  typedef logic [DcRowBits-1:0] dc_row_t;
  typedef logic [DC_MSHR_W-1:0] mshr_id_t;
  typedef logic [DrainPointerWidth-1:0] drain_pointer_t;

  // owner of the tag port in a cycle; its reader compares in the next
  // a way of the tag array; the valid bits live beside the tags and are cleared by a
  // walk after reset
  typedef struct packed {
    logic    valid;
    dc_tag_t tag;
  } dc_tag_entry_t;

  typedef enum logic [2:0] {
    TAG_IDLE,
    TAG_WALK,
    TAG_INSTALL_READ,
    TAG_INSTALL_WRITE,
    TAG_LOAD,
    TAG_PIPE,
    TAG_EVICT,
    TAG_PREFETCH
  } tag_owner_e;

  typedef enum logic [2:0] {
    MSHR_FREE,
    MSHR_CHECK,
    MSHR_EVICT,
    MSHR_SEND,
    MSHR_WAIT,
    MSHR_FILL,
    MSHR_HOLD
  } mshr_state_e;

  typedef enum logic [1:0] {
    LOAD_HIT,
    LOAD_MISS,
    LOAD_NACK
  } load_result_e;

  typedef enum logic [1:0] {
    OP_DRAIN,
    OP_PTW,
    OP_HEAD
  } pipe_kind_e;

  // one access in the store and atomic pipe
  typedef struct packed {
    logic           valid;
    pipe_kind_e     kind;
    word_addr_t     addr;
    drain_pointer_t entry;
    dc_way_t        way;
    logic           writes;
    logic           bypass;
  } pipe_op_t;

  typedef enum logic [2:0] {
    EVICT_IDLE,
    EVICT_TAG,
    EVICT_TAG_READ,
    EVICT_ROWS,
    EVICT_LAST
  } evict_state_e;

  typedef enum logic [1:0] {
    WB_IDLE,
    WB_FILL,
    WB_PENDING,
    WB_SENT
  } writeback_state_e;

  typedef enum logic [1:0] {
    CLEAN_IDLE,
    CLEAN_SCAN,
    CLEAN_FINISH,
    CLEAN_RELEASE
  } clean_state_e;

  typedef enum logic [2:0] {
    REQUEST_WRITEBACK,
    REQUEST_MSHR,
    REQUEST_IO_STORE,
    REQUEST_IO_LOAD,
    REQUEST_PREFETCH
  } request_source_e;

  typedef enum logic [1:0] {
    IO_IDLE,
    IO_PENDING,
    IO_SENT
  } io_state_e;

  // each helper picks one field of a word address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dc_set_t set_of(word_addr_t addr);
    return addr[PAGE_OFFSET_W-1:LINE_OFFSET_W];
  endfunction

  function automatic dc_tag_t tag_of(word_addr_t addr);
    return addr[PADDR_W-1:PAGE_OFFSET_W];
  endfunction

  // set and row: the address of a row in a way's data array
  function automatic logic [DcSetWidth+DcRowWidth-1:0] row_addr_of(word_addr_t addr);
    return addr[PAGE_OFFSET_W-1:4];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
