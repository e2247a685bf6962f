// Root table

module amb_root
  import amb_pkg::EPOCH_W, amb_pkg::NODE_W, amb_pkg::NODE_COUNT, amb_pkg::BOUNDARY_NODE;
  import amb_pkg::SLOT_W, amb_pkg::joined_t;
#(
    parameter  int unsigned LANES          = amb_pkg::LANES,
    parameter  int unsigned ADDR_W         = NODE_W,
    parameter  int unsigned NODES          = NODE_COUNT,
    parameter  int unsigned BOUNDARY_INDEX = int'(BOUNDARY_NODE),
    parameter  int unsigned QUERY_GROUPS   = 8,
    parameter  int unsigned FIND_SLOTS     = 4,
    parameter  int unsigned TAG_W          = EPOCH_W,
    localparam int unsigned BANKS          = 4,
    localparam int unsigned BANK_W         = 2,
    localparam int unsigned BANK_WORDS     = NODES / BANKS,
    localparam int unsigned BANK_ADDR_W    = $clog2(BANK_WORDS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic    [      TAG_W-1:0]             i_epoch,
    input  logic    [     ADDR_W-1:0]             i_cluster_cap,
    input  logic                                  i_flush,
    // Maintenance, only while idle
    input  logic                                  i_clear_valid,
    input  logic    [BANK_ADDR_W-1:0]             i_clear_word,
    input  logic                                  i_scrub_valid,
    input  logic    [BANK_ADDR_W-1:0]             i_scrub_word,
    input  logic    [      TAG_W-1:0]             i_scrub_epoch,
    input  logic    [      BANKS-1:0]             i_set_valid,
    input  logic    [      BANKS-1:0][ADDR_W-1:0] i_set_node,
    // Union and activity requests
    input  logic                                  i_req_valid,
    output logic                                  o_req_ready,
    input  logic    [      LANES-1:0]             i_req_lane,
    input  logic    [      LANES-1:0]             i_req_query,
    input  logic    [      LANES-1:0][ADDR_W-1:0] i_req_u,
    input  logic    [      LANES-1:0][ADDR_W-1:0] i_req_v,
    input  logic    [      LANES-1:0][SLOT_W-1:0] i_req_slot,
    // Results in request order
    output logic                                  o_res_valid,
    input  logic                                  i_res_ready,
    output logic    [      LANES-1:0]             o_res_lane,
    output logic    [      LANES-1:0]             o_res_query,
    output logic    [      LANES-1:0]             o_res_tree,
    output logic    [      LANES-1:0][ADDR_W-1:0] o_res_node,
    output logic    [      LANES-1:0][ADDR_W-1:0] o_res_other,
    output logic    [      LANES-1:0][SLOT_W-1:0] o_res_slot,
    output logic    [      LANES-1:0]             o_res_active,
    output logic    [      LANES-1:0]             o_res_capped_odd,
    output logic    [      LANES-1:0][ADDR_W-1:0] o_res_root,
    output joined_t [      LANES-1:0]             o_res_joined,
    output logic                                  o_idle
);

  localparam int unsigned PORTS = 2;
  localparam logic [ADDR_W-1:0] BOUNDARY = ADDR_W'(BOUNDARY_INDEX);
  localparam int unsigned ENDS = 2 * LANES;
  localparam int unsigned WRITES = 2 * LANES;
  localparam int unsigned BUFFER = 2 * WRITES;
  localparam int unsigned WALKS = FIND_SLOTS * ENDS;
  // Rows held at once, and one for the record being applied
  localparam int unsigned TOUCHED_ROWS = 2 * FIND_SLOTS + 4;
  localparam int unsigned TROW_W = $clog2(TOUCHED_ROWS);
  // Landings between the oldest live stamp and the counter, with a factor of two to spare
  localparam int unsigned STAMP_W = $clog2((TOUCHED_ROWS + 2) * WRITES) + 1;

  typedef struct packed {
    logic [TAG_W-1:0]  epoch;
    logic [ADDR_W-1:0] parent;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } entry_t;
  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Root of one endpoint and its cluster
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } root_t;

  // Window tag of the request side
  logic    [  TAG_W-1:0]                               epoch_r;

  // Bank read data
  logic    [  BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] ram_rdata;

  // Find stage
  logic                                                find_take;
  logic                                                find_room;
  logic                                                find_empty;
  logic                                                head_done;
  logic    [  LANES-1:0]                               head_lane;
  logic    [  LANES-1:0]                               head_query;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  head_node;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  head_other;
  logic    [  LANES-1:0][ SLOT_W-1:0]                  head_slot;
  logic    [   ENDS-1:0][ ADDR_W-1:0]                  head_root_addr;
  logic    [   ENDS-1:0][ ADDR_W-1:0]                  head_root_size;
  logic    [   ENDS-1:0]                               head_root_parity;
  logic    [   ENDS-1:0]                               head_root_capped;
  logic    [  WALKS-1:0]                               walk_valid;
  logic    [  WALKS-1:0][STAMP_W-1:0]                  walk_stamp;
  logic    [  WALKS-1:0]                               read_want;
  logic    [  WALKS-1:0]                               read_busy;
  logic    [  WALKS-1:0][ ADDR_W-1:0]                  read_addr;
  logic    [  WALKS-1:0]                               read_grant;
  logic    [  WALKS-1:0][ BANK_W-1:0]                  read_bank;
  logic    [  WALKS-1:0]                               read_port;
  logic    [  WALKS-1:0]                               compress_valid;
  logic    [  WALKS-1:0][ ADDR_W-1:0]                  compress_addr;
  logic    [  WALKS-1:0][ENTRY_W-1:0]                  compress_data;
  logic    [  WALKS-1:0][        1:0]                  compress_rank;

  // Correct stage
  logic                                                correct_load;
  logic                                                correct_handoff;
  logic                                                correct_skip;
  logic                                                resolve_free;
  logic                                                resolve_load;
  root_t   [   ENDS-1:0]                               lookup_root;
  logic                                                correct_valid_r;
  logic                                                lookup_ready_r;
  logic    [  LANES-1:0]                               correct_lane_r;
  logic    [  LANES-1:0]                               correct_query_r;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  correct_node_r;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  correct_other_r;
  logic    [  LANES-1:0][ SLOT_W-1:0]                  correct_slot_r;
  root_t   [   ENDS-1:0]                               correct_root_r;
  logic    [   ENDS-1:0][ ADDR_W-1:0]                  lookup_addr;
  logic    [   ENDS-1:0][ ADDR_W-1:0]                  lookup_size;
  logic    [   ENDS-1:0]                               lookup_parity;
  logic    [   ENDS-1:0]                               lookup_capped;

  // Touched roots
  logic    [ TROW_W-1:0]                               alloc_row;
  logic    [STAMP_W-1:0]                               stamp;
  logic                                                record_valid_r;
  logic    [  LANES-1:0]                               record_link;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  record_loser;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  record_winner;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  record_root_addr;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  record_root_size;
  logic    [  LANES-1:0]                               record_root_parity;
  logic    [  LANES-1:0]                               record_root_capped;

  // Resolve stage
  logic                                                resolve_valid_r;
  logic    [  LANES-1:0]                               resolve_lane_r;
  logic    [  LANES-1:0]                               resolve_query_r;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  resolve_node_r;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  resolve_other_r;
  logic    [  LANES-1:0][ SLOT_W-1:0]                  resolve_slot_r;
  root_t   [   ENDS-1:0]                               resolve_root_r;
  logic                                                resolve_half_r;
  logic                                                resolve_first;
  logic                                                resolve_fire;
  logic    [   ENDS-1:0][ ADDR_W-1:0]                  resolve_root_addr;
  logic    [   ENDS-1:0][ ADDR_W-1:0]                  resolve_root_size;
  logic    [   ENDS-1:0]                               resolve_root_parity;
  logic    [   ENDS-1:0]                               resolve_root_capped;
  logic    [ WRITES-1:0]                               new_write_valid;
  logic    [ WRITES-1:0][ ADDR_W-1:0]                  new_write_addr;
  logic    [ WRITES-1:0][ ADDR_W-1:0]                  new_write_parent;
  logic    [ WRITES-1:0][ ADDR_W-1:0]                  new_write_size;
  logic    [ WRITES-1:0]                               new_write_parity;
  logic    [ WRITES-1:0]                               new_write_capped;
  logic    [ WRITES-1:0][ENTRY_W-1:0]                  new_write_data;
  logic    [  LANES-1:0]                               lane_tree;
  logic    [  LANES-1:0]                               lane_active;
  logic    [  LANES-1:0]                               lane_capped_odd;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  lane_root;
  logic    [  LANES-1:0]                               lane_joined_active;
  logic    [  LANES-1:0]                               lane_joined_inactive;

  // Write buffer
  logic                                                write_free;
  logic                                                write_empty;
  logic    [ BUFFER-1:0]                               write_wait;
  logic    [ BUFFER-1:0][ ADDR_W-1:0]                  write_addr;
  logic    [  BANKS-1:0][  PORTS-1:0]                  write_port_en;
  logic    [  BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] write_port_word;
  logic    [  BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] write_port_data;
  logic                                                land;
  logic    [        1:0]                               land_valid;
  logic    [        1:0]                               land_done;
  logic    [        1:0][ TROW_W-1:0]                  land_row;

  // Bank ports
  logic    [  BANKS-1:0][  PORTS-1:0]                  maint_en;
  logic    [  BANKS-1:0][  PORTS-1:0]                  maint_we;
  logic    [  BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] maint_word;
  logic    [  BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] maint_data;

  // Query finds
  logic                                                req_query_group;
  logic                                                union_idle;
  logic                                                query_valid;
  logic                                                query_ready;
  logic                                                query_empty;
  logic                                                query_take;
  entry_t  [  BANKS-1:0][  PORTS-1:0]                  ram_entry;
  logic    [  BANKS-1:0][  PORTS-1:0]                  query_ram_en;
  logic    [  BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] query_ram_word;
  logic    [  BANKS-1:0][  PORTS-1:0][      TAG_W-1:0] query_ram_epoch;
  logic    [  BANKS-1:0][  PORTS-1:0][     ADDR_W-1:0] query_ram_parent;
  logic    [  BANKS-1:0][  PORTS-1:0]                  query_ram_parity;
  logic    [  BANKS-1:0][  PORTS-1:0]                  query_ram_capped;
  logic                                                query_res_valid;
  logic    [  LANES-1:0]                               query_res_lane;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  query_res_node;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  query_res_other;
  logic    [  LANES-1:0][ SLOT_W-1:0]                  query_res_slot;
  logic    [  LANES-1:0]                               query_res_active;
  logic    [  LANES-1:0]                               query_res_capped_odd;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  query_res_root;

  // Result register
  logic                                                res_valid_r;
  logic    [  LANES-1:0]                               res_lane_r;
  logic    [  LANES-1:0]                               res_query_r;
  logic    [  LANES-1:0]                               res_tree_r;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  res_node_r;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  res_other_r;
  logic    [  LANES-1:0][ SLOT_W-1:0]                  res_slot_r;
  logic    [  LANES-1:0]                               res_active_r;
  logic    [  LANES-1:0]                               res_capped_odd_r;
  logic    [  LANES-1:0][ ADDR_W-1:0]                  res_root_r;
  joined_t [  LANES-1:0]                               res_joined_r;

  // Maintenance
  logic                                                scrub_busy;
  logic                                                maintenance;
  logic                                                maintenance_held;

  // Register the window tag for the finds, compression and root writes
  // The tag changes only when a window opens or a second pass starts. The flush that opens a
  // window empties the request side, and a second pass starts only while the table is idle, so no
  // find, compression or root write sees the one cycle in which this copy lags.
  always_ff @(posedge i_clk) begin
    epoch_r <= i_epoch;
  end

  // Keep the scrub request of this cycle away from the finds and the query cache
  // It comes from the decoder's ports late in the cycle. Every request stage is empty while it is
  // asserted, and the scrub read that follows it holds the requests off by itself.
  assign maintenance_held = scrub_busy || i_clear_valid || (|i_set_valid);

  // Send groups of queries alone to the query finds, and only while no union is in flight
  assign req_query_group = (i_req_lane & ~i_req_query) == '0;
  assign union_idle = find_empty && !correct_valid_r && !resolve_valid_r && write_empty;
  assign query_valid = i_req_valid && req_query_group && union_idle && !maintenance_held;
  // Hold requests while the scrubber's read and rewrite own the bank ports. A query read granted
  // in those cycles would capture the scrubber's word instead of its own.
  assign o_req_ready = !maintenance
      && (req_query_group ? (union_idle && query_ready) : (query_empty && find_room));
  assign find_take = i_req_valid && o_req_ready && !req_query_group;

  amb_root_find #(
      .LANES     (LANES),
      .ADDR_W    (ADDR_W),
      .BOUNDARY  (BOUNDARY),
      .FIND_SLOTS(FIND_SLOTS),
      .STAMP_W   (STAMP_W),
      .ENTRY_W   (ENTRY_W),
      .HELD      (BUFFER),
      .TAG_W     (TAG_W)
  ) u_find (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_epoch           (epoch_r),
      .i_maintenance     (maintenance_held),
      .i_stamp           (stamp),
      .i_take            (find_take),
      .o_room            (find_room),
      .i_req_lane        (i_req_lane),
      .i_req_query       (i_req_query),
      .i_req_u           (i_req_u),
      .i_req_v           (i_req_v),
      .i_req_slot        (i_req_slot),
      .o_head_done       (head_done),
      .i_leave           (correct_load),
      .o_head_lane       (head_lane),
      .o_head_query      (head_query),
      .o_head_node       (head_node),
      .o_head_other      (head_other),
      .o_head_slot       (head_slot),
      .o_head_root_addr  (head_root_addr),
      .o_head_root_size  (head_root_size),
      .o_head_root_parity(head_root_parity),
      .o_head_root_capped(head_root_capped),
      .o_walk_valid      (walk_valid),
      .o_walk_stamp      (walk_stamp),
      .o_read_want       (read_want),
      .o_read_busy       (read_busy),
      .o_read_addr       (read_addr),
      .i_read_grant      (read_grant),
      .i_read_bank       (read_bank),
      .i_read_port       (read_port),
      .o_compress_valid  (compress_valid),
      .o_compress_addr   (compress_addr),
      .o_compress_data   (compress_data),
      .o_compress_rank   (compress_rank),
      .i_write_wait      (write_wait),
      .i_write_addr      (write_addr),
      .i_rdata           (ram_rdata),
      .o_empty           (find_empty)
  );

  // Correct stage, loaded only when it was empty at the start of the cycle
  // Request i then enters only after request i-2 has fired, so the lookup sees every union before
  // those of request i-1, which the resolve corrects for. A request whose resolve is free at the
  // load goes straight to the resolve, which then holds what the correct stage would have held.
  assign resolve_free    = !resolve_valid_r || resolve_fire;
  assign correct_load    = head_done && !correct_valid_r && lookup_ready_r;
  assign correct_skip    = correct_load && resolve_free;
  assign correct_handoff = correct_valid_r && (!resolve_valid_r || resolve_fire);
  assign resolve_load    = correct_handoff || correct_skip;

  amb_root_touched #(
      .LANES       (LANES),
      .ADDR_W      (ADDR_W),
      .TOUCHED_ROWS(TOUCHED_ROWS),
      .STAMP_W     (STAMP_W),
      .WALKS       (WALKS)
  ) u_touched (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_flush             (i_flush),
      .i_fire              (resolve_fire),
      .o_alloc_row         (alloc_row),
      .i_record_valid      (record_valid_r),
      .i_record_link       (record_link),
      .i_record_loser      (record_loser),
      .i_record_winner     (record_winner),
      .i_record_root_addr  (record_root_addr),
      .i_record_root_size  (record_root_size),
      .i_record_root_parity(record_root_parity),
      .i_record_root_capped(record_root_capped),
      .i_land              (land),
      .i_land_valid        (land_valid),
      .i_done_valid        (land_done),
      .i_land_row          (land_row),
      .o_stamp             (stamp),
      .i_walk_valid        (walk_valid),
      .i_walk_stamp        (walk_stamp),
      .i_found_addr        (head_root_addr),
      .i_found_size        (head_root_size),
      .i_found_parity      (head_root_parity),
      .i_found_capped      (head_root_capped),
      .o_root_addr         (lookup_addr),
      .o_root_size         (lookup_size),
      .o_root_parity       (lookup_parity),
      .o_root_capped       (lookup_capped)
  );

  // The oldest request was done and stayed in slot 0, so its keys have been compared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lookup_ready_r <= 1'b0;
    end else begin
      lookup_ready_r <= head_done && !correct_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      correct_valid_r <= 1'b0;
      record_valid_r  <= 1'b0;
    end else begin
      if (correct_load && !correct_skip) begin
        correct_valid_r <= 1'b1;
      end else if (correct_handoff) begin
        correct_valid_r <= 1'b0;
      end
      record_valid_r <= resolve_fire;
    end
  end

  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      lookup_root[e] = '{
          addr: lookup_addr[e],
          size: lookup_size[e],
          parity: lookup_parity[e],
          capped: lookup_capped[e]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (correct_load) begin
      correct_lane_r  <= head_lane;
      correct_query_r <= head_query;
      correct_node_r  <= head_node;
      correct_other_r <= head_other;
      correct_slot_r  <= head_slot;
      correct_root_r  <= lookup_root;
    end
  end

  // Buffered writes, find reads and compression share the bank ports
  amb_root_banks #(
      .ADDR_W    (ADDR_W),
      .BANK_WORDS(BANK_WORDS),
      .ENTRY_W   (ENTRY_W),
      .WRITES    (BUFFER),
      .ENDS      (WALKS)
  ) u_banks (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_maintenance   (maintenance),
      .i_maint_en      (maint_en),
      .i_maint_we      (maint_we),
      .i_maint_word    (maint_word),
      .i_maint_data    (maint_data),
      .i_write_wait    (write_wait),
      .i_write_addr    (write_addr),
      .i_write_en      (write_port_en),
      .i_write_word    (write_port_word),
      .i_write_data    (write_port_data),
      .i_find_valid    (1'b1),
      .i_read_want     (read_want),
      .i_read_busy     (read_busy),
      .i_read_addr     (read_addr),
      .o_read_grant    (read_grant),
      .o_read_bank     (read_bank),
      .o_read_port     (read_port),
      .i_compress_valid(compress_valid),
      .i_compress_addr (compress_addr),
      .i_compress_data (compress_data),
      .i_compress_rank (compress_rank),
      .i_query_en      (query_ram_en),
      .i_query_word    (query_ram_word),
      .o_rdata         (ram_rdata)
  );

  // Query finds
  assign ram_entry = ram_rdata;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        query_ram_epoch[b][p]  = ram_entry[b][p].epoch;
        query_ram_parent[b][p] = ram_entry[b][p].parent;
        query_ram_parity[b][p] = ram_entry[b][p].parity;
        query_ram_capped[b][p] = ram_entry[b][p].capped;
      end
    end
  end

  assign query_take = query_res_valid && !resolve_valid_r && (!res_valid_r || i_res_ready);

  amb_root_query #(
      .LANES      (LANES),
      .ADDR_W     (ADDR_W),
      .BOUNDARY   (BOUNDARY),
      .BANK_ADDR_W(BANK_ADDR_W),
      .GROUPS     (QUERY_GROUPS),
      .TAG_W      (TAG_W)
  ) u_query (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_epoch         (epoch_r),
      .i_forget        (find_take || maintenance_held || i_epoch != epoch_r),
      .i_req_valid     (query_valid),
      .o_req_ready     (query_ready),
      .i_req_lane      (i_req_lane),
      .i_req_u         (i_req_u),
      .i_req_v         (i_req_v),
      .i_req_slot      (i_req_slot),
      .o_ram_en        (query_ram_en),
      .o_ram_word      (query_ram_word),
      .i_ram_epoch     (query_ram_epoch),
      .i_ram_parent    (query_ram_parent),
      .i_ram_parity    (query_ram_parity),
      .i_ram_capped    (query_ram_capped),
      .o_res_valid     (query_res_valid),
      .i_res_take      (query_take),
      .o_res_lane      (query_res_lane),
      .o_res_node      (query_res_node),
      .o_res_other     (query_res_other),
      .o_res_slot      (query_res_slot),
      .o_res_active    (query_res_active),
      .o_res_capped_odd(query_res_capped_odd),
      .o_res_root      (query_res_root),
      .o_empty         (query_empty)
  );

  amb_root_resolve #(
      .LANES   (LANES),
      .ADDR_W  (ADDR_W),
      .BOUNDARY(BOUNDARY)
  ) u_resolve (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_flush             (i_flush),
      .i_cluster_cap       (i_cluster_cap),
      .i_first             (resolve_first),
      .i_fire              (resolve_fire),
      .i_lane              (resolve_lane_r),
      .i_query             (resolve_query_r),
      .i_root_addr         (resolve_root_addr),
      .i_root_size         (resolve_root_size),
      .i_root_parity       (resolve_root_parity),
      .i_root_capped       (resolve_root_capped),
      .o_tree              (lane_tree),
      .o_active            (lane_active),
      .o_capped_odd        (lane_capped_odd),
      .o_root              (lane_root),
      .o_joined_active     (lane_joined_active),
      .o_joined_inactive   (lane_joined_inactive),
      .o_write_valid       (new_write_valid),
      .o_write_addr        (new_write_addr),
      .o_write_parent      (new_write_parent),
      .o_write_size        (new_write_size),
      .o_write_parity      (new_write_parity),
      .o_write_capped      (new_write_capped),
      .o_record_link       (record_link),
      .o_record_loser      (record_loser),
      .o_record_winner     (record_winner),
      .o_record_root_addr  (record_root_addr),
      .o_record_root_size  (record_root_size),
      .o_record_root_parity(record_root_parity),
      .o_record_root_capped(record_root_capped)
  );

  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      resolve_root_addr[e]   = resolve_root_r[e].addr;
      resolve_root_size[e]   = resolve_root_r[e].size;
      resolve_root_parity[e] = resolve_root_r[e].parity;
      resolve_root_capped[e] = resolve_root_r[e].capped;
    end
    for (int w = 0; w < WRITES; w++) begin
      new_write_data[w] = {
        epoch_r, new_write_parent[w], new_write_size[w], new_write_parity[w], new_write_capped[w]
      };
    end
  end

  amb_root_writes #(
      .ADDR_W (ADDR_W),
      .ENTRY_W(ENTRY_W),
      .WRITES (WRITES),
      .TROW_W (TROW_W),
      .WORD_W (BANK_ADDR_W)
  ) u_writes (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_fire      (resolve_fire),
      .i_new_valid (new_write_valid),
      .i_new_addr  (new_write_addr),
      .i_new_data  (new_write_data),
      .i_new_trow  (alloc_row),
      .o_free      (write_free),
      .o_empty     (write_empty),
      .o_wait      (write_wait),
      .o_addr      (write_addr),
      .o_port_en   (write_port_en),
      .o_port_word (write_port_word),
      .o_port_data (write_port_data),
      .o_land      (land),
      .o_land_valid(land_valid),
      .o_done_valid(land_done),
      .o_trow      (land_row)
  );

  assign resolve_first = resolve_valid_r && !resolve_half_r;
  assign resolve_fire = resolve_valid_r && resolve_half_r && write_free
      && (!res_valid_r || i_res_ready);

  // Resolve and result registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      resolve_valid_r <= 1'b0;
      resolve_half_r  <= 1'b0;
      res_valid_r     <= 1'b0;
    end else begin
      if (resolve_load) begin
        resolve_valid_r <= 1'b1;
      end else if (resolve_fire) begin
        resolve_valid_r <= 1'b0;
      end
      if (resolve_fire) begin
        resolve_half_r <= 1'b0;
      end else if (resolve_first) begin
        resolve_half_r <= 1'b1;
      end
      if (resolve_fire || query_take) begin
        res_valid_r <= 1'b1;
      end else if (i_res_ready) begin
        res_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Select on the correct stage's own flag, which is known early in the cycle
    if (resolve_load && correct_valid_r) begin
      resolve_lane_r  <= correct_lane_r;
      resolve_query_r <= correct_query_r;
      resolve_node_r  <= correct_node_r;
      resolve_other_r <= correct_other_r;
      resolve_slot_r  <= correct_slot_r;
      resolve_root_r  <= correct_root_r;
    end else if (resolve_load) begin
      resolve_lane_r  <= head_lane;
      resolve_query_r <= head_query;
      resolve_node_r  <= head_node;
      resolve_other_r <= head_other;
      resolve_slot_r  <= head_slot;
      resolve_root_r  <= lookup_root;
    end
    if (resolve_fire) begin
      res_lane_r       <= resolve_lane_r;
      res_query_r      <= resolve_query_r;
      res_tree_r       <= lane_tree;
      res_node_r       <= resolve_node_r;
      res_other_r      <= resolve_other_r;
      res_slot_r       <= resolve_slot_r;
      res_active_r     <= lane_active;
      res_capped_odd_r <= lane_capped_odd;
      res_root_r       <= lane_root;
      for (int lane = 0; lane < LANES; lane++) begin
        res_joined_r[lane] <= '{
            inactive: lane_joined_inactive[lane],
            active: lane_joined_active[lane]
        };
      end
    end else if (query_take) begin
      res_lane_r       <= query_res_lane;
      res_query_r      <= query_res_lane;
      res_tree_r       <= '0;
      res_node_r       <= query_res_node;
      res_other_r      <= query_res_other;
      res_slot_r       <= query_res_slot;
      res_active_r     <= query_res_active;
      res_capped_odd_r <= query_res_capped_odd;
      res_root_r       <= query_res_root;
      res_joined_r     <= '0;
    end
  end

  assign o_res_valid      = res_valid_r;
  assign o_res_lane       = res_lane_r;
  assign o_res_query      = res_query_r;
  assign o_res_tree       = res_tree_r;
  assign o_res_node       = res_node_r;
  assign o_res_other      = res_other_r;
  assign o_res_slot       = res_slot_r;
  assign o_res_active     = res_active_r;
  assign o_res_capped_odd = res_capped_odd_r;
  assign o_res_root       = res_root_r;
  assign o_res_joined     = res_joined_r;

  amb_root_maint #(
      .ADDR_W    (ADDR_W),
      .BANK_WORDS(BANK_WORDS),
      .ENTRY_W   (ENTRY_W),
      .TAG_W     (TAG_W)
  ) u_maint (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_epoch      (i_epoch),
      .i_clear_valid(i_clear_valid),
      .i_clear_word (i_clear_word),
      .i_scrub_valid(i_scrub_valid),
      .i_scrub_word (i_scrub_word),
      .i_scrub_epoch(i_scrub_epoch),
      .i_set_valid  (i_set_valid),
      .i_set_node   (i_set_node),
      .i_rdata      (ram_rdata),
      .o_maintenance(maintenance),
      .o_busy       (scrub_busy),
      .o_en         (maint_en),
      .o_we         (maint_we),
      .o_word       (maint_word),
      .o_data       (maint_data)
  );

  assign o_idle = union_idle && !res_valid_r && query_empty && !scrub_busy;

  // Assertions
`ifndef SYNTHESIS
  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             query;
    logic [LANES-1:0][ADDR_W-1:0] node;
    logic [LANES-1:0][ADDR_W-1:0] other;
  } taken_t;

  taken_t taken_q       [$];
  logic   fire_in_order;

  // Keep the requests taken, to check that they fire in that order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      taken_q.delete();
    end else begin
      if (resolve_fire && taken_q.size() != 0) begin
        void'(taken_q.pop_front());
      end
      if (find_take) begin
        taken_q.push_back('{lane: i_req_lane, query: i_req_query, node: i_req_u, other: i_req_v
                          });
      end
    end
  end

  always_comb begin
    fire_in_order = taken_q.size() != 0
        && taken_q[0] == {resolve_lane_r, resolve_query_r, resolve_node_r, resolve_other_r};
  end

  initial begin
    assert (BANK_WORDS * BANKS == NODES && BANK_WORDS % 2 == 0)
    else $error("root table needs an even number of words in each of its banks");
  end

  a_resolve_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) resolve_fire |-> fire_in_order)
  else $error("root table resolved a request out of the order in which it was taken");

  a_maintenance_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear_valid || i_scrub_valid || (|i_set_valid))
      |-> (union_idle && query_empty && !i_req_valid))
  else $error("root table maintenance while requests are in flight");

  a_epoch_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_epoch != epoch_r |-> union_idle && query_empty)
  else $error("root table window tag changed while requests are in flight");

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> !$isunknown(
      {i_req_lane, i_req_query, i_req_u, i_req_v, i_req_slot}
  ))
  else $error("root table request with unknown fields");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_assertions
    a_reporter_not_boundary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid && i_req_lane[lane] |-> i_req_u[lane] != BOUNDARY)
    else $error("root table request %0d names B as its first node", lane);
  end

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      {o_res_lane, o_res_tree, o_res_node}
  ))
  else $error("root table result changed while stalled");

  a_found_root_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resolve_fire |-> !$isunknown(
      resolve_root_r
  ))
  else $error("root table resolved an unknown root");
`endif

endmodule
