module dgf_lsu_storeset
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loads and stores accepted by dispatch, DS
    input logic   [RENAME_WIDTH-1:0]                lookup_load,
    input logic   [RENAME_WIDTH-1:0]                lookup_store,
    input logic   [RENAME_WIDTH-1:0][SSIT_PC_W-1:0] lookup_pc,
    input lq_id_t [RENAME_WIDTH-1:0]                next_lq,
    input sq_id_t [RENAME_WIDTH-1:0]                next_sq,

    // kill, flush and commit
    input logic                      kill_valid,
    input lq_id_t                    kill_lq,
    input sq_id_t                    kill_sq,
    input logic                      flush,
    input logic   [COMMIT_WIDTH-1:0] commit_valid,

    // a store address written into the store queue
    input logic                sta_known,
    input logic [SQ_IDX_W-1:0] sta_known_sq,

    // youngest surviving store of a set after a kill
    input logic                restore_valid,
    input logic   [SSID_W-1:0] restore_set,
    input sq_id_t              restore_sq,

    // training at a replay flush
    input logic                  train_valid,
    input logic [ SSIT_PC_W-1:0] train_load_pc,
    input logic [SSIT_IDX_W-1:0] train_store_index,

    // table index of a store, for the violation record
    input  logic [  SQ_IDX_W-1:0] store_index_sq,
    output logic [SSIT_IDX_W-1:0] store_index,

    // named stores and store predecessors, the cycle after DS
    output set_name_t [QUEUE_WRITES-1:0] load_name,
    output set_name_t [QUEUE_WRITES-1:0] store_name
);

  localparam int RowEntries = 8;
  localparam int EntryBits = 8;
  localparam int Rows = SSIT_ENTRIES / RowEntries;
  localparam int RowIndexW = $clog2(Rows);
  localparam int RowEntryW = $clog2(RowEntries);
  localparam int RowBits = RowEntries * EntryBits;
  localparam int SlotW = $clog2(RENAME_WIDTH);

  typedef logic [RowIndexW-1:0] row_index_t;
  typedef logic [RowBits-1:0] row_t;

  typedef struct packed {
    logic              valid;
    logic [SSID_W-1:0] id;
  } ssit_entry_t;

  typedef struct packed {
    logic   valid;
    sq_id_t sq;
  } lfst_entry_t;

  // pc[20:1] folded in two
  function automatic logic [SSIT_IDX_W-1:0] pc_index(logic [SSIT_PC_W-1:0] pc);
    return pc[SSIT_IDX_W-1:0] ^ pc[SSIT_PC_W-1:SSIT_IDX_W];
  endfunction

  function automatic ssit_entry_t row_entry(row_t row, logic [RowEntryW-1:0] at);
    return ssit_entry_t'(row[at*EntryBits+:$bits(ssit_entry_t)]);
  endfunction

  function automatic row_t row_with(row_t row, logic [RowEntryW-1:0] at, ssit_entry_t entry);
    row_t result;
    result = row;
    result[at*EntryBits+:EntryBits] = EntryBits'(entry);
    return result;
  endfunction

  // clear walk, after reset and every SSIT_CLEAR_INTERVAL commits
  logic walking;
  row_index_t walk_row;
  logic [SSIT_CLEAR_W-1:0] commits;
  logic [2:0] commit_count;
  logic [SSIT_CLEAR_W:0] commits_next;

  always_comb begin
    commit_count = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) commit_count = commit_count + 3'(commit_valid[k]);
    commits_next = {1'b0, commits} + (SSIT_CLEAR_W + 1)'(commit_count);
  end

  // training steps
  typedef enum logic [2:0] {
    TRAIN_IDLE        = 3'd0,
    TRAIN_READ_LOAD   = 3'd1,
    TRAIN_READ_STORE  = 3'd2,
    TRAIN_WRITE_LOAD  = 3'd3,
    TRAIN_WRITE_STORE = 3'd4
  } train_state_e;

  train_state_e train_state;
  logic steal;
  logic [SSIT_IDX_W-1:0] train_load;
  logic [SSIT_IDX_W-1:0] train_store;
  row_t load_row;
  row_t load_row_new;
  logic [SSID_W-1:0] next_id;
  logic [SSID_W-1:0] train_id;
  logic train_known;
  row_t store_row_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking     <= 1'b1;
      walk_row    <= '0;
      commits     <= '0;
      train_state <= TRAIN_IDLE;
      next_id     <= '0;
    end else begin
      commits <= commits_next[SSIT_CLEAR_W-1:0];
      if (walking) begin
        walk_row <= walk_row + 1'b1;
        if (&walk_row) walking <= 1'b0;
      end else if (commits_next[SSIT_CLEAR_W] && (train_state == TRAIN_IDLE)) begin
        walking <= 1'b1;
      end

      unique case (train_state)
        TRAIN_IDLE: begin
          if (train_valid && !walking) train_state <= TRAIN_READ_LOAD;
        end
        TRAIN_READ_LOAD:  if (steal) train_state <= TRAIN_READ_STORE;
        TRAIN_READ_STORE: if (steal) train_state <= TRAIN_WRITE_LOAD;
        TRAIN_WRITE_LOAD: train_state <= TRAIN_WRITE_STORE;
        default: begin
          train_state <= TRAIN_IDLE;
          if (!train_known) next_id <= next_id + 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((train_state == TRAIN_IDLE) && train_valid) begin
      train_load  <= pc_index(train_load_pc);
      train_store <= train_store_index;
    end
  end

  // tables: one ssit copy per dispatch slot, all written together
  logic [RENAME_WIDTH-1:0] read_en;
  row_index_t [RENAME_WIDTH-1:0] read_row;
  row_t [RENAME_WIDTH-1:0] read_data;
  logic write_en;
  row_index_t write_row;
  row_t write_data;
  logic [SlotW-1:0] steal_port;
  logic [SlotW-1:0] train_port;
  logic load_read;
  row_t train_data;

  // A training read takes the port of a slot without a lookup and waits while every slot has
  // one. Taking a busy slot would name nothing for its load, and after a replay flush that
  // load is the refetched one in slot 0, which then violates again.
  always_comb begin
    steal = 1'b0;
    steal_port = '0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      read_en[slot]  = lookup_load[slot] || lookup_store[slot];
      read_row[slot] = pc_index(lookup_pc[slot]) [SSIT_IDX_W-1-:RowIndexW];
      if (!read_en[slot]) begin
        steal = 1'b1;
        steal_port = SlotW'(slot);
      end
    end
    steal = steal && ((train_state == TRAIN_READ_LOAD) || (train_state == TRAIN_READ_STORE));
    if (steal) begin
      read_en[steal_port] = 1'b1;
      read_row[steal_port] = (train_state == TRAIN_READ_LOAD) ?
          train_load[SSIT_IDX_W-1-:RowIndexW] : train_store[SSIT_IDX_W-1-:RowIndexW];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) load_read <= 1'b0;
    else load_read <= steal && (train_state == TRAIN_READ_LOAD);
    if (steal) train_port <= steal_port;
  end

  assign train_data = read_data[train_port];

  for (genvar copy = 0; copy < RENAME_WIDTH; copy++) begin : g_ssit
    dgf_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH(RowBits)
    ) u_ssit (
        .clk       (clk),
        .read_en   (read_en[copy]),
        .read_addr (read_row[copy]),
        .read_data (read_data[copy]),
        .write_en  (write_en),
        .write_addr(write_row),
        .write_data(write_data)
    );
  end

  // merge the two entries
  ssit_entry_t load_entry;
  ssit_entry_t store_entry;

  always_ff @(posedge clk) begin
    if (load_read) load_row <= train_data;
    if (train_state == TRAIN_WRITE_LOAD) load_row_new <= write_data;
  end

  assign load_entry = row_entry(load_row, train_load[RowEntryW-1:0]);
  assign store_entry = row_entry(
      (train_state == TRAIN_WRITE_LOAD) ? train_data : store_row_held, train_store[RowEntryW-1:0]
  );
  assign train_known = load_entry.valid || store_entry.valid;

  always_ff @(posedge clk) begin
    if (train_state == TRAIN_WRITE_LOAD) store_row_held <= train_data;
  end

  always_comb begin
    if (load_entry.valid && store_entry.valid) begin
      train_id = (load_entry.id < store_entry.id) ? load_entry.id : store_entry.id;
    end else if (load_entry.valid) begin
      train_id = load_entry.id;
    end else if (store_entry.valid) begin
      train_id = store_entry.id;
    end else begin
      train_id = next_id;
    end
  end

  logic [SSID_W-1:0] train_id_held;

  always_ff @(posedge clk) begin
    if (train_state == TRAIN_WRITE_LOAD) train_id_held <= train_id;
  end

  always_comb begin
    row_t base;
    write_en   = 1'b0;
    write_row  = '0;
    write_data = '0;
    base       = '0;
    if (walking) begin
      write_en  = 1'b1;
      write_row = walk_row;
    end else if (train_state == TRAIN_WRITE_LOAD) begin
      write_en   = 1'b1;
      write_row  = train_load[SSIT_IDX_W-1-:RowIndexW];
      write_data = row_with(load_row, train_load[RowEntryW-1:0], '{valid: 1'b1, id: train_id});
    end else if (train_state == TRAIN_WRITE_STORE) begin
      base = (train_store[SSIT_IDX_W-1-:RowIndexW] == train_load[SSIT_IDX_W-1-:RowIndexW]) ?
          load_row_new : store_row_held;
      write_en = 1'b1;
      write_row = train_store[SSIT_IDX_W-1-:RowIndexW];
      write_data = row_with(base, train_store[RowEntryW-1:0], '{valid: 1'b1, id: train_id_held});
    end
  end

  // lookup stage, the cycle after DS
  typedef struct packed {
    logic [RowEntryW-1:0] at;
    lq_id_t               lq;
    sq_id_t               sq;
  } lookup_t;

  lookup_t [RENAME_WIDTH-1:0] looked;
  logic [RENAME_WIDTH-1:0] looked_load;
  logic [RENAME_WIDTH-1:0] looked_store;
  logic looked_blind;
  logic [SQ_DEPTH-1:0][SSIT_IDX_W-1:0] store_table_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_load  <= '0;
      looked_store <= '0;
      looked_blind <= 1'b1;
    end else begin
      looked_load  <= lookup_load;
      looked_store <= lookup_store;
      looked_blind <= walking;
    end
  end

  // each slot's own lq and sq ids follow the loads and stores before it
  always_ff @(posedge clk) begin
    logic [2:0] loads;
    logic [2:0] stores;
    loads  = '0;
    stores = '0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      looked[slot].at <= pc_index(lookup_pc[slot]) [RowEntryW-1:0];
      looked[slot].lq <= next_lq[loads[1:0]];
      looked[slot].sq <= next_sq[stores[1:0]];
      if (lookup_store[slot]) begin
        store_table_index[next_sq[stores[1:0]].idx] <= pc_index(lookup_pc[slot]);
      end
      loads  = loads + 3'(lookup_load[slot]);
      stores = stores + 3'(lookup_store[slot]);
    end
  end

  assign store_index = store_table_index[store_index_sq];

  lfst_entry_t [SSID_COUNT-1:0] lfst;

  always_comb begin
    logic [1:0] loads;
    logic [1:0] stores;
    lfst_entry_t [SSID_COUNT-1:0] current;
    current    = lfst;
    loads      = '0;
    stores     = '0;
    load_name  = '0;
    store_name = '0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      ssit_entry_t entry;
      lfst_entry_t last;
      entry = row_entry(read_data[slot], looked[slot].at);
      entry.valid = entry.valid && !looked_blind;
      last = current[entry.id];
      if (looked_load[slot] && loads < 2'd2) begin
        load_name[loads[0]].valid = !flush && !(kill_valid && !lq_before(looked[slot].lq, kill_lq));
        load_name[loads[0]].lq = looked[slot].lq.idx;
        load_name[loads[0]].named = entry.valid && last.valid;
        load_name[loads[0]].sq = last.sq;
        loads = loads + 1'b1;
      end
      if (looked_store[slot] && stores < 2'd2) begin
        store_name[stores[0]].valid = !flush &&
            !(kill_valid && !sq_before(looked[slot].sq, kill_sq));
        store_name[stores[0]].lq = '0;
        store_name[stores[0]].named = entry.valid && last.valid;
        store_name[stores[0]].sq = last.sq;
        store_name[stores[0]].self = looked[slot].sq.idx;
        store_name[stores[0]].set = entry.id;
        if (entry.valid) current[entry.id] = '{valid: 1'b1, sq: looked[slot].sq};
        stores = stores + 1'b1;
      end
    end
  end

  // lfst: clears first, then the group's stores that survive
  always_ff @(posedge clk) begin
    for (int set = 0; set < SSID_COUNT; set++) begin
      if (!rst_n || flush) begin
        lfst[set].valid <= 1'b0;
      end else begin
        logic   clear;
        logic   write;
        sq_id_t written;
        clear = (sta_known && (lfst[set].sq.idx == sta_known_sq)) ||
            (kill_valid && !sq_before(lfst[set].sq, kill_sq));
        write = 1'b0;
        written = '0;
        for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
          ssit_entry_t entry;
          entry = row_entry(read_data[slot], looked[slot].at);
          if (looked_store[slot] && entry.valid && !looked_blind &&
              (int'(entry.id) == set) && !(kill_valid && !sq_before(
                  looked[slot].sq, kill_sq
              ))) begin
            write   = 1'b1;
            written = looked[slot].sq;
          end
        end
        if (write) begin
          lfst[set].valid <= 1'b1;
          lfst[set].sq    <= written;
        end else if (clear) begin
          lfst[set].valid <= 1'b0;
        end else if (restore_valid && (int'(restore_set) == set) && !lfst[set].valid &&
                     !(sta_known && (restore_sq.idx == sta_known_sq))) begin
          lfst[set].valid <= 1'b1;
          lfst[set].sq    <= restore_sq;
        end
      end
    end
  end

endmodule
