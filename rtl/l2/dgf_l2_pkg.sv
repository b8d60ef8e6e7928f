package dgf_l2_pkg;
  import dgf_pkg::*;

  localparam int L2Ways = 8;
  localparam int L2WayWidth = 3;
  localparam int L2Ports = 2;
  localparam int L2MshrWidth = 4;
  localparam int WritebackSlots = 6;
  localparam int WritebackSlotWidth = 3;
  localparam int BeatWidth = 2;

  // miss registers that a far prefetch leaves free for demand
  localparam int L2PrefetchReserve = 4;

  // a line response to one requester follows the previous one by at least this many cycles
  localparam int LineResponseGap = 4;

  localparam logic [2:0] AxiLineSize = 3'd4;
  localparam logic [7:0] AxiLineLength = 8'(BEATS_PER_LINE - 1);
  localparam logic [3:0] AxiCacheWriteBack = 4'b1111;
  localparam logic [3:0] AxiCacheDevice = 4'b0000;
  localparam logic [2:0] AxiProt = 3'b010;

  typedef logic [PADDR_W-1:LINE_OFFSET_W] l2_line_t;
  typedef logic [L2WayWidth-1:0] l2_way_t;
  typedef logic [L2MshrWidth-1:0] l2_mshr_id_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;

  // FILLED holds a failed fill for the pipe, BUFFERED a good one in the fill buffer
  typedef enum logic [2:0] {
    L2_MSHR_FREE,
    L2_MSHR_SEND,
    L2_MSHR_WAIT,
    L2_MSHR_FILLED,
    L2_MSHR_BUFFERED
  } l2_mshr_state_e;

  typedef enum logic [1:0] {
    PIPE_IDLE,
    PIPE_LOOKUP,
    PIPE_WRITE
  } l2_pipe_state_e;

  typedef enum logic [1:0] {
    OP_FILL,
    OP_PORT
  } l2_op_e;

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_WRITEBACK,
    WRITER_UNCACHED
  } writer_state_e;

endpackage
