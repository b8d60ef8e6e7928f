package dgf_icache_pkg;
  import dgf_pkg::*;

  // geometry
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned SETS = 128;
  localparam int unsigned SET_W = 7;
  localparam int unsigned TAG_W = PPN_W;
  localparam int unsigned HALF_BITS = FETCH_BYTES * 8;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  // a data row is one half line of one set
  localparam int unsigned ROW_W = SET_W + 1;

  // refill sources: two miss registers, then the prefetch
  localparam int unsigned SOURCES = 3;
  localparam int unsigned MISS_REGISTERS = 2;
  localparam int unsigned PREFETCH = 2;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SOURCES-1:0] sources_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
  } tag_entry_t;

  typedef tag_entry_t [WAYS-1:0] tag_row_t;

endpackage
