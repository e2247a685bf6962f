// Root table invariants for the induction proof

module amb_root_flight_harness
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W, amb_pkg::joined_t;
#(
    parameter  int unsigned              LANES        = 2,
    parameter  int unsigned              NODES        = 16,
    parameter  int unsigned              QUERY_GROUPS = 2,
    parameter  int unsigned              FIND_SLOTS   = 2,
    parameter  bit                       QUERIES      = 1'b0,
    parameter  int unsigned              GOALS        = '1,
    localparam int unsigned              ADDR_W       = $clog2(NODES) + 1,
    localparam int unsigned              BANKS        = 4,
    localparam int unsigned              BANK_WORDS   = NODES / BANKS,
    localparam logic        [ADDR_W-1:0] BOUNDARY     = ADDR_W'(NODES)
) (
    input logic                           i_clk,
    input logic                           i_start_n,
    input logic [EPOCH_W-1:0]             i_epoch,
    input logic [ ADDR_W-1:0]             i_cluster_cap,
    input logic                           i_req_valid,
    input logic [  LANES-1:0]             i_req_lane,
    input logic [  LANES-1:0]             i_req_query,
    input logic [  LANES-1:0][ADDR_W-1:0] i_req_u,
    input logic [  LANES-1:0][ADDR_W-1:0] i_req_v,
    input logic [  LANES-1:0][SLOT_W-1:0] i_req_slot,
    input logic                           i_res_ready
);

  localparam int unsigned ENTRIES = NODES + 1;
  localparam int unsigned ENDS = 2 * LANES;
  localparam int unsigned WRITES = 2 * LANES;
  localparam int unsigned HALF = (LANES + 1) / 2;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [ADDR_W-1:0]  parent;
    logic [ADDR_W-1:0]  size;
    logic               parity;
    logic               capped;
  } entry_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } root_t;

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    entry_t            data;
  } write_t;

  // Phase: reset, start, then requests
  logic [1:0] phase_r;
  logic       rst_n;
  logic       start;
  logic       running;

  assign rst_n   = phase_r != 2'd0;
  assign start   = phase_r == 2'd1;
  assign running = phase_r[1];

  always_ff @(posedge i_clk) begin
    if (!i_start_n) begin
      phase_r <= 2'd0;
    end else if (phase_r != 2'd3) begin
      phase_r <= phase_r + 1'b1;
    end
  end

`ifdef FORMAL
  initial phase_r = 2'd0;

  always_comb begin
    assume (i_start_n);
  end
`endif

  // Root table
  logic                            req_valid;
  logic                            req_ready;
  logic                            res_valid;
  logic    [LANES-1:0]             res_lane;
  logic    [LANES-1:0]             res_query;
  logic    [LANES-1:0]             res_tree;
  logic    [LANES-1:0][ADDR_W-1:0] res_node;
  logic    [LANES-1:0][ADDR_W-1:0] res_other;
  logic    [LANES-1:0][SLOT_W-1:0] res_slot;
  logic    [LANES-1:0]             res_active;
  logic    [LANES-1:0]             res_capped_odd;
  logic    [LANES-1:0][ADDR_W-1:0] res_root;
  joined_t [LANES-1:0]             res_joined;
  logic                            idle;

  assign req_valid = i_req_valid && rst_n;

  `include "amb_root_instance.svh"

  // Design state that the invariants name
  localparam int unsigned WALKS = FIND_SLOTS * ENDS;
  localparam int unsigned BUFFER_ROWS = 2;
  localparam int unsigned TOUCHED_ROWS = 2 * FIND_SLOTS + 4;
  localparam int unsigned TROW_W = $clog2(TOUCHED_ROWS);
  localparam int unsigned STAMP_W = $clog2((TOUCHED_ROWS + 2) * WRITES) + 1;
  localparam logic [2:0] END_DONE = 3'd0;
  localparam logic [2:0] END_READ = 3'd1;
  localparam logic [2:0] END_CHECK = 3'd3;
  localparam logic [2:0] END_SHARE = 3'd4;

  entry_t [       BANKS-1:0][  BANK_WORDS-1:0]             bank_word;
  write_t [ BUFFER_ROWS-1:0][      WRITES-1:0]             buffer;
  logic   [ BUFFER_ROWS-1:0]                               buffer_fresh;
  logic                                                    buffer_young;
  logic                                                    load;
  logic   [       LANES-1:0]                               load_lane;
  logic   [       LANES-1:0]                               load_query;
  logic   [       LANES-1:0][      ADDR_W-1:0]             load_u;
  logic   [       LANES-1:0][      ADDR_W-1:0]             load_v;
  logic                                                    fire;
  logic   [  FIND_SLOTS-1:0]                               slot_valid;
  logic   [  FIND_SLOTS-1:0][       LANES-1:0]             slot_lane;
  logic   [  FIND_SLOTS-1:0][       LANES-1:0]             slot_query;
  logic   [  FIND_SLOTS-1:0][       LANES-1:0][ADDR_W-1:0] slot_node;
  logic   [  FIND_SLOTS-1:0][       LANES-1:0][ADDR_W-1:0] slot_other;
  logic   [       WALKS-1:0][             2:0]             walk_state;
  logic   [       WALKS-1:0]                               walk_live;
  logic   [       WALKS-1:0]                               walk_own;
  logic   [       WALKS-1:0][      ADDR_W-1:0]             walk_start;
  logic   [       WALKS-1:0][      ADDR_W-1:0]             walk_ptr;
  logic   [       WALKS-1:0]                               walk_hop;
  logic   [       WALKS-1:0]                               walk_deep;
  entry_t [       WALKS-1:0]                               walk_entry;
  entry_t [       WALKS-1:0]                               walk_read;
  root_t  [       WALKS-1:0]                               walk_root;
  logic   [       WALKS-1:0][     STAMP_W-1:0]             walk_stamp;
  logic   [       WALKS-1:0]                               walk_walked;
  logic   [       WALKS-1:0][$clog2(ENDS)-1:0]             walk_leader;
  logic   [       WALKS-1:0]                               compress_valid;
  logic   [       WALKS-1:0][      ADDR_W-1:0]             compress_addr;
  logic   [       WALKS-1:0][      ADDR_W-1:0]             compress_root;
  logic                                                    correct_valid;
  logic   [       LANES-1:0]                               correct_lane;
  logic   [       LANES-1:0]                               correct_query;
  logic   [       LANES-1:0][      ADDR_W-1:0]             correct_node;
  logic   [       LANES-1:0][      ADDR_W-1:0]             correct_other;
  root_t  [        ENDS-1:0]                               correct_root;
  logic                                                    resolve_valid;
  logic   [       LANES-1:0]                               resolve_lane;
  logic   [       LANES-1:0]                               resolve_query;
  logic   [       LANES-1:0][      ADDR_W-1:0]             resolve_node;
  logic   [       LANES-1:0][      ADDR_W-1:0]             resolve_other;
  root_t  [        ENDS-1:0]                               resolve_root;
  logic                                                    half;
  logic   [        HALF-1:0]                               half_valid;
  logic   [        HALF-1:0][      ADDR_W-1:0]             half_loser;
  root_t  [        HALF-1:0]                               half_winner;
  logic   [        HALF-1:0]                               half_tree;
  logic   [        HALF-1:0][      ADDR_W-1:0]             half_root;
  logic   [        HALF-1:0]                               half_active;
  logic   [        HALF-1:0]                               half_capped_odd;
  logic   [        HALF-1:0]                               half_joined_active;
  logic   [        HALF-1:0]                               half_joined_inactive;
  root_t  [        ENDS-1:0]                               half_start;
  logic   [       LANES-1:0]                               kept_valid;
  logic   [       LANES-1:0][      ADDR_W-1:0]             kept_loser;
  logic   [       LANES-1:0][      ADDR_W-1:0]             kept_winner;
  root_t  [       LANES-1:0]                               kept_closed;
  logic                                                    record_valid;
  logic   [TOUCHED_ROWS-1:0]                               row_valid;
  logic   [TOUCHED_ROWS-1:0][       LANES-1:0]             row_link;
  logic   [TOUCHED_ROWS-1:0][       LANES-1:0][ADDR_W-1:0] row_loser;
  logic   [TOUCHED_ROWS-1:0][       LANES-1:0][ADDR_W-1:0] row_winner;
  root_t  [TOUCHED_ROWS-1:0][       LANES-1:0]             row_root;
  logic   [TOUCHED_ROWS-1:0]                               row_landed;
  logic   [TOUCHED_ROWS-1:0][     STAMP_W-1:0]             row_stamp;
  logic   [     STAMP_W-1:0]                               stamp;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bind_bank
    for (genvar word = 0; word < BANK_WORDS; word++) begin : g_bind_word
      assign bank_word[bank][word] = u_root.u_banks.g_bank[bank].u_ram.g_array.memory_r[word];
    end
  end

  always_comb begin
    buffer        = u_root.u_writes.write_r;
    buffer_fresh  = {u_root.u_writes.write_fresh_r, 1'b0};
    buffer_young  = 1'b1;
    fire          = u_root.resolve_fire;
    resolve_valid = u_root.resolve_valid_r;
    resolve_lane  = u_root.resolve_lane_r;
    resolve_query = u_root.resolve_query_r;
    resolve_node  = u_root.resolve_node_r;
    resolve_other = u_root.resolve_other_r;
    resolve_root  = u_root.resolve_root_r;
    correct_valid = u_root.correct_valid_r;
    correct_lane  = u_root.correct_lane_r;
    correct_query = u_root.correct_query_r;
    correct_node  = u_root.correct_node_r;
    correct_other = u_root.correct_other_r;
    correct_root  = u_root.correct_root_r;
    load          = u_root.resolve_fire || u_root.query_take;
    load_lane     = resolve_valid ? resolve_lane : u_root.query_res_lane;
    load_query    = resolve_valid ? resolve_query : u_root.query_res_lane;
    load_u        = resolve_valid ? resolve_node : u_root.query_res_node;
    load_v        = resolve_valid ? resolve_other : u_root.query_res_other;
    half          = u_root.resolve_half_r;
    for (int lane = 0; lane < HALF; lane++) begin
      half_valid[lane]           = u_root.u_resolve.half_link_r[lane].valid;
      half_loser[lane]           = u_root.u_resolve.half_link_r[lane].loser;
      half_winner[lane]          = u_root.u_resolve.half_link_r[lane].winner;
      half_tree[lane]            = u_root.u_resolve.half_result_r[lane].tree;
      half_root[lane]            = u_root.u_resolve.half_result_r[lane].root;
      half_active[lane]          = u_root.u_resolve.half_result_r[lane].active;
      half_capped_odd[lane]      = u_root.u_resolve.half_result_r[lane].capped_odd;
      half_joined_active[lane]   = u_root.u_resolve.half_result_r[lane].joined_active;
      half_joined_inactive[lane] = u_root.u_resolve.half_result_r[lane].joined_inactive;
    end
    for (int e = 0; e < ENDS; e++) begin
      half_start[e] = u_root.u_resolve.half_root_r[e];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      kept_valid[lane]  = u_root.u_resolve.link_last_r[lane].valid;
      kept_loser[lane]  = u_root.u_resolve.link_last_r[lane].loser;
      kept_winner[lane] = u_root.u_resolve.link_last_r[lane].winner.addr;
      kept_closed[lane] = u_root.u_resolve.closed_last_r[lane];
    end
    slot_valid = u_root.u_find.find_valid_r;
    slot_lane  = u_root.u_find.find_lane_r;
    slot_query = u_root.u_find.find_query_r;
    slot_node  = u_root.u_find.find_node_r;
    slot_other = u_root.u_find.find_other_r;
    for (int w = 0; w < WALKS; w++) begin
      walk_state[w] = u_root.u_find.end_state_r[w];
      walk_live[w] = u_root.u_find.end_live_r[w];
      walk_own[w] = u_root.u_find.end_own_r[w];
      walk_start[w] = u_root.u_find.end_start_r[w];
      walk_ptr[w] = u_root.u_find.end_ptr_r[w];
      walk_hop[w] = u_root.u_find.end_hop_r[w];
      walk_deep[w] = u_root.u_find.end_deep_r[w];
      walk_entry[w] = u_root.u_find.end_data_r[w];
      walk_read[w] = u_root.ram_rdata[u_root.u_find.end_bank_r[w]][u_root.u_find.end_port_r[w]];
      walk_root[w] = u_root.u_find.end_root_r[w];
      walk_stamp[w] = u_root.u_find.end_stamp_r[w];
      walk_walked[w] = u_root.u_find.end_walked_r[w];
      walk_leader[w] = u_root.u_find.end_leader_r[w];
      compress_valid[w] = u_root.u_find.compress_valid_r[w];
      compress_addr[w] = u_root.u_find.compress_addr_r[w];
      compress_root[w] = u_root.u_find.compress_root_r[w];
    end
    record_valid = u_root.record_valid_r;
    row_valid    = u_root.u_touched.row_valid_r;
    row_link     = u_root.u_touched.row_link_r;
    row_loser    = u_root.u_touched.row_loser_r;
    row_winner   = u_root.u_touched.row_winner_r;
    row_landed   = u_root.u_touched.row_landed_r;
    row_stamp    = u_root.u_touched.row_stamp_r;
    stamp        = u_root.u_touched.stamp_r;
    for (int r = 0; r < TOUCHED_ROWS; r++) begin
      for (int j = 0; j < LANES; j++) begin
        row_root[r][j] = '{
            addr: u_root.u_touched.row_root_addr_r[r][j],
            size: u_root.u_touched.row_root_size_r[r][j],
            parity: u_root.u_touched.row_root_parity_r[r][j],
            capped: u_root.u_touched.row_root_capped_r[r][j]
        };
      end
    end
  end

  // Lane-order reference, applied when the design loads a result
  logic [ENTRIES-1:0][ADDR_W-1:0] ref_root;
  logic [ENTRIES-1:0][ADDR_W-1:0] ref_size;
  logic [ENTRIES-1:0]             ref_parity;
  logic [ENTRIES-1:0]             ref_capped;
  logic [   ENDS-1:0][ADDR_W-1:0] ref_current_addr;
  logic [   ENDS-1:0][ADDR_W-1:0] ref_current_size;
  logic [   ENDS-1:0]             ref_current_parity;
  logic [   ENDS-1:0]             ref_current_capped;
  logic [  LANES-1:0]             ref_tree;
  logic [  LANES-1:0]             ref_active;
  logic [  LANES-1:0]             ref_capped_odd;
  logic [  LANES-1:0][ADDR_W-1:0] ref_res_root;
  logic [  LANES-1:0]             ref_joined_active;
  logic [  LANES-1:0]             ref_joined_inactive;
  logic [   ENDS-1:0][ADDR_W-1:0] ref_midway_addr;
  logic [   ENDS-1:0][ADDR_W-1:0] ref_midway_size;
  logic [   ENDS-1:0]             ref_midway_parity;
  logic [   ENDS-1:0]             ref_midway_capped;
  logic [  LANES-1:0][ADDR_W-1:0] ref_joined_size;
  logic [  LANES-1:0]             ref_joined_parity;
  logic [  LANES-1:0]             ref_joined_capped;
  logic [  LANES-1:0][ADDR_W-1:0] ref_loser;
  logic [  LANES-1:0][ADDR_W-1:0] ref_winner;
  logic [  LANES-1:0][ADDR_W-1:0] ref_closed_addr;
  logic [  LANES-1:0][ADDR_W-1:0] ref_closed_size;
  logic [  LANES-1:0]             ref_closed_parity;
  logic [  LANES-1:0]             ref_closed_capped;

  amb_root_reference #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_reference (
      .i_clk            (i_clk),
      .i_apply          (load && running),
      .i_lane           (load_lane),
      .i_query          (load_query),
      .i_u              (load_u),
      .i_v              (load_v),
      .i_cluster_cap    (i_cluster_cap),
      .o_root           (ref_root),
      .o_size           (ref_size),
      .o_parity         (ref_parity),
      .o_capped         (ref_capped),
      .o_current_addr   (ref_current_addr),
      .o_current_size   (ref_current_size),
      .o_current_parity (ref_current_parity),
      .o_current_capped (ref_current_capped),
      .o_tree           (ref_tree),
      .o_active         (ref_active),
      .o_capped_odd     (ref_capped_odd),
      .o_res_root       (ref_res_root),
      .o_joined_active  (ref_joined_active),
      .o_joined_inactive(ref_joined_inactive),
      .o_midway_addr    (ref_midway_addr),
      .o_midway_size    (ref_midway_size),
      .o_midway_parity  (ref_midway_parity),
      .o_midway_capped  (ref_midway_capped),
      .o_joined_size    (ref_joined_size),
      .o_joined_parity  (ref_joined_parity),
      .o_joined_capped  (ref_joined_capped),
      .o_loser          (ref_loser),
      .o_winner         (ref_winner),
      .o_closed_addr    (ref_closed_addr),
      .o_closed_size    (ref_closed_size),
      .o_closed_parity  (ref_closed_parity),
      .o_closed_capped  (ref_closed_capped)
  );

  // Expected result and the last group applied
  logic                          expect_valid_r;
  logic  [LANES-1:0]             expect_lane_r;
  logic  [LANES-1:0]             expect_tree_r;
  logic  [LANES-1:0]             expect_active_r;
  logic  [LANES-1:0]             expect_capped_odd_r;
  logic  [LANES-1:0][ADDR_W-1:0] expect_root_r;
  logic  [LANES-1:0][ADDR_W-1:0] expect_node_r;
  logic  [LANES-1:0]             expect_joined_active_r;
  logic  [LANES-1:0]             expect_joined_inactive_r;
  logic  [LANES-1:0]             last_tree_r;
  logic  [LANES-1:0][ADDR_W-1:0] last_loser_r;
  logic  [LANES-1:0][ADDR_W-1:0] last_winner_r;
  root_t [LANES-1:0]             last_closed_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      expect_valid_r <= 1'b0;
      last_tree_r    <= '0;
    end else begin
      if (load) begin
        expect_valid_r <= 1'b1;
      end else if (i_res_ready) begin
        expect_valid_r <= 1'b0;
      end
      if (fire) begin
        last_tree_r <= ref_tree;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      expect_lane_r            <= load_lane;
      expect_node_r            <= load_u;
      expect_tree_r            <= ref_tree;
      expect_active_r          <= ref_active;
      expect_capped_odd_r      <= ref_capped_odd;
      expect_root_r            <= ref_res_root;
      expect_joined_active_r   <= ref_joined_active;
      expect_joined_inactive_r <= ref_joined_inactive;
    end
    if (fire) begin
      last_loser_r  <= ref_loser;
      last_winner_r <= ref_winner;
      for (int lane = 0; lane < LANES; lane++) begin
        last_closed_r[lane] <= '{
            addr: ref_closed_addr[lane],
            size: ref_closed_size[lane],
            parity: ref_closed_parity[lane],
            capped: ref_closed_capped[lane]
        };
      end
    end
  end

  // Two roots that name one cluster, whose fields count only away from B
  function automatic logic same_root(root_t a, root_t b);
    return a.addr == b.addr && (a.addr == BOUNDARY
        || (a.size == b.size && a.parity == b.parity && a.capped == b.capped));
  endfunction

  function automatic root_t ref_root_of(logic [ADDR_W-1:0] node);
    root_t root;
    root.addr   = ref_root[node];
    root.size   = ref_size[root.addr];
    root.parity = ref_parity[root.addr];
    root.capped = ref_capped[root.addr];
    return root;
  endfunction

  function automatic logic end_used(logic [LANES-1:0] lane, logic [LANES-1:0] query, int e);
    return lane[e/2] && (e % 2 == 0 || !query[e/2]);
  endfunction

  function automatic logic [ADDR_W-1:0] end_node(logic [LANES-1:0][ADDR_W-1:0] node,
                                                 logic [LANES-1:0][ADDR_W-1:0] other, int e);
    return (e % 2 == 0) ? node[e/2] : other[e/2];
  endfunction

  // A root handed to the resolve is current, or one that a union of the last request joined
  // when the current root is the one that union ended at
  function automatic logic found_ok(logic [ADDR_W-1:0] start, root_t found, logic strict);
    logic ok;
    ok = same_root(found, ref_root_of(start));
    if (strict) begin
      return ok;
    end
    for (int j = 0; j < LANES; j++) begin
      if (last_tree_r[j] && (found.addr == last_loser_r[j] || found.addr == last_winner_r[j])
          && ref_root[start] == last_closed_r[j].addr) begin
        ok = 1'b1;
      end
    end
    return ok;
  endfunction

  // Move a row's root through the record not yet applied
  function automatic root_t row_now(root_t root);
    root_t result;
    result = root;
    if (record_valid) begin
      for (int j = LANES - 1; j >= 0; j--) begin
        if (last_tree_r[j] && (root.addr == last_loser_r[j] || root.addr == last_winner_r[j])) begin
          result = last_closed_r[j];
        end
      end
    end
    return result;
  endfunction

  function automatic logic stamp_before(logic [STAMP_W-1:0] walk, logic [STAMP_W-1:0] row);
    logic [STAMP_W-1:0] ahead;
    ahead = row - walk;
    return !ahead[STAMP_W-1];
  endfunction

  // A root found in the find stage is current, or it is a key of the record not yet applied or
  // of a row that holds it for this walk, and the row gives the current root
  root_t [TOUCHED_ROWS-1:0][LANES-1:0] row_current;
  root_t [       WALKS-1:0]            walk_current;

  always_comb begin
    for (int r = 0; r < TOUCHED_ROWS; r++) begin
      for (int j = 0; j < LANES; j++) begin
        row_current[r][j] = row_now(row_root[r][j]);
      end
    end
    for (int w = 0; w < WALKS; w++) begin
      walk_current[w] = ref_root_of(walk_start[w]);
    end
  end

  function automatic logic touched_ok(int w, root_t found);
    logic ok;
    ok = same_root(found, walk_current[w]);
    if (record_valid) begin
      for (int j = 0; j < LANES; j++) begin
        if (last_tree_r[j] && (found.addr == last_loser_r[j] || found.addr == last_winner_r[j])
            && walk_current[w].addr == last_closed_r[j].addr) begin
          ok = 1'b1;
        end
      end
    end
    for (int r = 0; r < TOUCHED_ROWS; r++) begin
      for (int j = 0; j < LANES; j++) begin
        if (row_valid[r] && row_link[r][j]
            && (found.addr == row_loser[r][j] || found.addr == row_winner[r][j])
            && row_current[r][j].addr == walk_current[w].addr
            && (!row_landed[r] || (walk_walked[w] && stamp_before(
                walk_stamp[w], row_stamp[r]
            )))) begin
          ok = 1'b1;
        end
      end
    end
    return ok;
  endfunction

  // A request leaving the find stage with a root that missed a union, which the table corrects
  logic touched_hit;

  always_comb begin
    touched_hit = 1'b0;
    for (int e = 0; e < ENDS; e++) begin
      if (u_root.correct_load && walk_live[e] && !same_root(walk_root[e], walk_current[e])) begin
        touched_hit = 1'b1;
      end
    end
  end

  // Ghost ranks: a parent always ranks above its child, so walks never meet their start again
  localparam int unsigned RANK_W = $clog2($clog2(NODES) + 2);

  logic [NODES-1:0][RANK_W-1:0] rank_r;
  logic [NODES-1:0][RANK_W-1:0] rank_nxt;

  always_comb begin
    rank_nxt = rank_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ref_tree[lane] && ref_winner[lane] < BOUNDARY && ref_loser[lane] < BOUNDARY
          && rank_nxt[ref_winner[lane]] <= rank_nxt[ref_loser[lane]]) begin
        rank_nxt[ref_winner[lane]] = rank_nxt[ref_loser[lane]] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && rst_n) begin
      rank_r <= rank_nxt;
    end
  end

  function automatic logic ranks_above(logic [ADDR_W-1:0] upper, logic [ADDR_W-1:0] lower);
    return upper == BOUNDARY || (upper < BOUNDARY && lower < BOUNDARY
        && rank_r[upper] > rank_r[lower]);
  endfunction

  // Reference clusters: every node under a root of its own, whose size counts its nodes
  logic ref_ok;

  always_comb begin
    logic [ADDR_W-1:0] members;
    ref_ok = ref_root[BOUNDARY] == BOUNDARY;
    for (int n = 0; n < NODES; n++) begin
      if (rank_r[n] > RANK_W'($clog2(NODES))) begin
        ref_ok = 1'b0;
      end
      if (ref_root[n] > BOUNDARY || ref_root[ref_root[n]] != ref_root[n]) begin
        ref_ok = 1'b0;
      end
      if (ref_root[n] == ADDR_W'(n)) begin
        members = '0;
        for (int m = 0; m < NODES; m++) begin
          members = members + ADDR_W'(ref_root[m] == ADDR_W'(n));
        end
        if (ref_size[n] != members || (ADDR_W'(1) << rank_r[n]) > ref_size[n]) begin
          ref_ok = 1'b0;
        end
      end
    end
  end

  // Table as the banks hold it with the buffered writes applied, the younger row last
  entry_t [NODES-1:0] table_entry;
  logic   [NODES-1:0] table_ok;
  logic   [NODES-1:0] bank_ok;

  function automatic logic entry_ok(logic [ADDR_W-1:0] node, entry_t entry);
    entry_t seen;
    root_t  root;
    seen = entry;
    if (seen.epoch != i_epoch) begin
      seen = '{epoch: i_epoch, parent: node, size: ADDR_W'(1), parity: 1'b0, capped: 1'b0};
    end
    root = '{addr: node, size: seen.size, parity: seen.parity, capped: seen.capped};
    if (seen.parent == node) begin
      return same_root(root, ref_root_of(node));
    end
    return seen.parent <= BOUNDARY && ref_root[node] != node
        && ref_root[seen.parent] == ref_root[node] && ranks_above(
        seen.parent, node
    );
  endfunction

  always_comb begin
    logic row;
    for (int n = 0; n < NODES; n++) begin
      table_entry[n] = bank_word[n%BANKS][n/BANKS];
      bank_ok[n]     = entry_ok(ADDR_W'(n), table_entry[n]);
      for (int k = 0; k < BUFFER_ROWS; k++) begin
        row = (k == 0) ? !buffer_young : buffer_young;
        for (int w = 0; w < WRITES; w++) begin
          if (buffer[row][w].valid && buffer[row][w].addr == ADDR_W'(n)) begin
            table_entry[n] = buffer[row][w].data;
          end
        end
      end
      table_ok[n] = entry_ok(ADDR_W'(n), table_entry[n]);
    end
  end

  // Buffered writes: to nodes in the current window, one per word in a row, and one per word
  // across rows unless the younger row is fresh and replaces the older write
  logic buffer_ok;

  always_comb begin
    buffer_ok = !buffer_fresh[!buffer_young];
    for (int row = 0; row < BUFFER_ROWS; row++) begin
      for (int w = 0; w < WRITES; w++) begin
        if (buffer[row][w].valid) begin
          if (buffer[row][w].addr >= BOUNDARY || buffer[row][w].data.epoch != i_epoch) begin
            buffer_ok = 1'b0;
          end
          for (int k = 0; k < WRITES; k++) begin
            if (k < w && buffer[row][k].valid && buffer[row][k].addr == buffer[row][w].addr) begin
              buffer_ok = 1'b0;
            end
            if (row == 0 && !buffer_fresh[buffer_young] && buffer[1][k].valid
                && buffer[1][k].addr == buffer[0][w].addr) begin
              buffer_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // Find stage: slots packed from slot 0, union requests on nodes, walks in their own slot
  logic             slots_ok;
  logic [WALKS-1:0] walk_ok;
  logic [WALKS-1:0] compress_ok;

  always_comb begin
    slots_ok = ((slot_valid + 1'b1) & slot_valid) == '0;
    for (int q = 0; q < FIND_SLOTS; q++) begin
      if (slot_valid[q] && (slot_lane[q] & ~slot_query[q]) == '0) begin
        slots_ok = 1'b0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (slot_valid[q] && (slot_node[q][lane] >= BOUNDARY
            || slot_other[q][lane] > BOUNDARY)) begin
          slots_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    entry_t              seen;
    root_t               found;
    int                  q;
    int                  leader;
    logic   [ADDR_W-1:0] node;
    for (int w = 0; w < WALKS; w++) begin
      q          = w / ENDS;
      leader     = q * ENDS + int'(walk_leader[w]);
      node       = end_node(slot_node[q], slot_other[q], w % ENDS);
      walk_ok[w] = 1'b1;
      if (!slot_valid[q] || !walk_live[w]) begin
        walk_ok[w] = walk_state[w] == END_DONE;
      end
      if (slot_valid[q] && (walk_start[w] != node || walk_live[w] != (end_used(
              slot_lane[q], slot_query[q], w % ENDS
          ) && node != BOUNDARY))) begin
        walk_ok[w] = 1'b0;
      end
      if (walk_state[w] > END_SHARE) begin
        walk_ok[w] = 1'b0;
      end
      if (slot_valid[q] && walk_own[w] && !walk_live[w]) begin
        walk_ok[w] = 1'b0;
      end
      if (slot_valid[q] && end_used(slot_lane[q], slot_query[q], w % ENDS) && node == BOUNDARY
          && walk_root[w].addr != BOUNDARY) begin
        walk_ok[w] = 1'b0;
      end

      // A walk reaches only nodes of its start's cluster, each ranked above the last
      if (walk_state[w] != END_DONE && walk_state[w] != END_SHARE) begin
        if (!walk_own[w] || walk_ptr[w] >= BOUNDARY
            || ref_root[walk_ptr[w]] != ref_root[walk_start[w]]
            || !(walk_hop[w] ? ranks_above(
                walk_ptr[w], walk_start[w]
            ) : walk_ptr[w] == walk_start[w]) || (walk_deep[w] && !walk_hop[w]) ||
                (walk_state[w] != 3'd1 && !walk_walked[w])) begin
          walk_ok[w] = 1'b0;
        end
      end
      if (walk_state[w] == END_CHECK || walk_state[w] == 3'd2) begin
        seen = (walk_state[w] == END_CHECK) ? walk_entry[w] : walk_read[w];
        if (seen.epoch != i_epoch) begin
          seen = '{
              epoch: i_epoch,
              parent: walk_ptr[w],
              size: ADDR_W'(1),
              parity: 1'b0,
              capped: 1'b0
          };
        end
        if (seen.parent > BOUNDARY || ref_root[seen.parent] != ref_root[walk_start[w]]
            || (seen.parent != walk_ptr[w] && !ranks_above(
                seen.parent, walk_ptr[w]
            ))) begin
          walk_ok[w] = 1'b0;
        end
        if (seen.parent == walk_ptr[w]) begin
          found = '{
              addr: walk_ptr[w],
              size: seen.size,
              parity: seen.parity,
              capped: seen.capped
          };
          if (!touched_ok(w, found)) begin
            walk_ok[w] = 1'b0;
          end
        end
      end

      // An end that follows a walk of its own request names an earlier end with its node
      if (walk_state[w] == END_SHARE && (walk_leader[w] >= ($clog2(
              ENDS
          ))'(w % ENDS) || !walk_live[leader] || walk_start[leader] != walk_start[w] ||
              walk_own[w])) begin
        walk_ok[w] = 1'b0;
      end

      // A finished end holds a root that is current or touched, and a walk of its own never
      // ends at its start after a step
      if (slot_valid[q] && walk_live[w] && walk_state[w] == END_DONE) begin
        if (!walk_walked[w] || !touched_ok(w, walk_root[w])) begin
          walk_ok[w] = 1'b0;
        end
        if (walk_own[w] && (walk_hop[w] ? !ranks_above(
                walk_root[w].addr, walk_start[w]
            ) : (walk_root[w].addr != walk_start[w] && walk_root[w].addr != BOUNDARY))) begin
          walk_ok[w] = 1'b0;
        end
      end
      compress_ok[w] = !compress_valid[w] || (compress_addr[w] < BOUNDARY
          && compress_root[w] <= BOUNDARY && compress_root[w] != compress_addr[w]
          && ref_root[compress_addr[w]] != compress_addr[w]
          && ref_root[compress_root[w]] == ref_root[compress_addr[w]]
          && ranks_above(compress_root[w], compress_addr[w]));
    end
  end

  // Correct and resolve stages: union requests on nodes, with roots the resolve can correct
  logic [ENDS-1:0] correct_ok;
  logic [ENDS-1:0] resolve_ok;
  logic            stages_ok;

  always_comb begin
    stages_ok = (!correct_valid || (correct_lane & ~correct_query) != '0)
        && (!resolve_valid || (resolve_lane & ~resolve_query) != '0);
    for (int lane = 0; lane < LANES; lane++) begin
      if (correct_valid && (correct_node[lane] >= BOUNDARY || correct_other[lane] > BOUNDARY)) begin
        stages_ok = 1'b0;
      end
      if (resolve_valid && (resolve_node[lane] >= BOUNDARY || resolve_other[lane] > BOUNDARY)) begin
        stages_ok = 1'b0;
      end
    end
    for (int e = 0; e < ENDS; e++) begin
      correct_ok[e] = !correct_valid || !end_used(correct_lane, correct_query, e) ||
          found_ok(end_node(correct_node, correct_other, e), correct_root[e], resolve_valid);
      resolve_ok[e] = !resolve_valid || !end_used(resolve_lane, resolve_query, e) ||
          found_ok(end_node(resolve_node, resolve_other, e), resolve_root[e], 1'b0);
    end
  end

  // The resolve keeps the unions of the request that it fired last, which the table takes in
  // the next cycle
  logic kept_ok;

  always_comb begin
    kept_ok = !record_valid || !half;
    for (int lane = 0; lane < LANES; lane++) begin
      if (kept_valid[lane] != last_tree_r[lane]) begin
        kept_ok = 1'b0;
      end
      if (kept_valid[lane] && (kept_loser[lane] != last_loser_r[lane]
          || kept_winner[lane] != last_winner_r[lane]
          || !same_root(
              kept_closed[lane], last_closed_r[lane]
          ))) begin
        kept_ok = 1'b0;
      end
      if (last_tree_r[lane] && (last_loser_r[lane] >= BOUNDARY
          || last_winner_r[lane] > BOUNDARY || last_closed_r[lane].addr > BOUNDARY
          || ref_root[last_loser_r[lane]] != last_closed_r[lane].addr
          || ref_root[last_winner_r[lane]] != last_closed_r[lane].addr
          || !same_root(
              last_closed_r[lane], ref_root_of(last_closed_r[lane].addr)
          ))) begin
        kept_ok = 1'b0;
      end
    end
  end

  // Touched roots: every key of a row is a node whose cluster the row names as it stands
  logic rows_ok;

  always_comb begin
    rows_ok = 1'b1;
    for (int r = 0; r < TOUCHED_ROWS; r++) begin
      for (int j = 0; j < LANES; j++) begin
        if (row_valid[r] && row_link[r][j] && (row_loser[r][j] >= BOUNDARY
            || row_winner[r][j] > BOUNDARY
            || ref_root[row_winner[r][j]] != ref_root[row_loser[r][j]]
            || !same_root(
                row_current[r][j], ref_root_of(row_loser[r][j])
            ))) begin
          rows_ok = 1'b0;
        end
      end
      if (row_valid[r] && row_link[r] == '0) begin
        rows_ok = 1'b0;
      end
    end
    if (record_valid && last_tree_r != '0 && row_valid[u_root.u_touched.alloc_row_r]) begin
      rows_ok = 1'b0;
    end
  end

  // Landings: a walk in slot q sees at most the landings of the writes waiting and of the
  // requests ahead of it, so its stamp stays within half the stamp range of the counter
  localparam int unsigned LIMIT_OWN = BUFFER_ROWS * WRITES + WRITES * (FIND_SLOTS + 1);
  localparam int unsigned LIMIT_COPY = LIMIT_OWN + WRITES * (FIND_SLOTS - 1);

  logic [$clog2(BUFFER_ROWS * WRITES + 1)-1:0] pending;
  logic [                           WALKS-1:0] stamp_ok;
  logic                                        landing_ok;

  always_comb begin
    logic [STAMP_W-1:0] elapsed;
    logic [STAMP_W+1:0] total;
    int                 q;
    pending = '0;
    for (int row = 0; row < BUFFER_ROWS; row++) begin
      for (int w = 0; w < WRITES; w++) begin
        pending = pending + buffer[row][w].valid;
      end
    end
    for (int w = 0; w < WALKS; w++) begin
      q = w / ENDS;
      elapsed = stamp - walk_stamp[w];
      total   = (STAMP_W + 2)'(elapsed) + (STAMP_W + 2)'(pending)
          + (STAMP_W + 2)'(WRITES * (q + int'(correct_valid) + int'(resolve_valid)));
      stamp_ok[w] = !slot_valid[q] || !walk_walked[w]
          || total <= (STAMP_W + 2)'(walk_own[w] ? LIMIT_OWN : LIMIT_COPY);
    end
  end

  // Every row of writes that waits names a touched row that waits for its landing
  always_comb begin
    logic [TROW_W-1:0] trow;
    logic              busy;
    landing_ok = 1'b1;
    for (int row = 0; row < BUFFER_ROWS; row++) begin
      trow = u_root.u_writes.write_trow_r[row];
      busy = 1'b0;
      for (int w = 0; w < WRITES; w++) begin
        busy = busy | buffer[row][w].valid;
      end
      if (busy && !(row_valid[trow] && !row_landed[trow])
          && !(record_valid && row == int'(buffer_young) && buffer_fresh[row]
               && trow == u_root.u_touched.alloc_row_r && !row_valid[trow])) begin
        landing_ok = 1'b0;
      end
      if (buffer_fresh[row] && !record_valid) begin
        landing_ok = 1'b0;
      end
    end
  end

  // The first half of the resolve holds the unions and results of its lanes in lane order
  logic half_ok;

  always_comb begin
    root_t midway;
    root_t joined;
    half_ok = resolve_valid || !half;
    if (resolve_valid && half) begin
      for (int lane = 0; lane < HALF; lane++) begin
        joined = '{
            addr: ref_winner[lane],
            size: ref_joined_size[lane],
            parity: ref_joined_parity[lane],
            capped: ref_joined_capped[lane]
        };
        if (half_valid[lane] != ref_tree[lane] || (ref_tree[lane]
            && (half_loser[lane] != ref_loser[lane] || !same_root(
                half_winner[lane], joined
            )))) begin
          half_ok = 1'b0;
        end
        if (resolve_lane[lane] && (half_tree[lane] != ref_tree[lane]
            || half_root[lane] != ref_res_root[lane] || half_active[lane] != ref_active[lane]
            || half_capped_odd[lane] != ref_capped_odd[lane]
            || half_joined_active[lane] != ref_joined_active[lane]
            || half_joined_inactive[lane] != ref_joined_inactive[lane])) begin
          half_ok = 1'b0;
        end
      end
      for (int e = 2 * HALF; e < ENDS; e++) begin
        midway = '{
            addr: ref_midway_addr[e],
            size: ref_midway_size[e],
            parity: ref_midway_parity[e],
            capped: ref_midway_capped[e]
        };
        if (end_used(resolve_lane, resolve_query, e) && !same_root(half_start[e], midway)) begin
          half_ok = 1'b0;
        end
      end
    end
  end

  // Registers set a cycle ahead: the request in the entry register, the stale flags of the entries
  // read, the compressions' ranks, the write ports and the key hits of the oldest request
  localparam int unsigned PORTS = 2;
  localparam int unsigned BUFFER = BUFFER_ROWS * WRITES;

  logic enter_ok;
  logic stale_ok;
  logic next_ok;
  logic rank_ok;
  logic ports_ok;
  logic hits_ok;

  always_comb begin
    enter_ok = !u_root.u_find.enter_valid_r
        || (u_root.u_find.enter_lane_r & ~u_root.u_find.enter_query_r) != '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (u_root.u_find.enter_valid_r && (u_root.u_find.enter_u_r[lane] >= BOUNDARY
          || u_root.u_find.enter_v_r[lane] > BOUNDARY)) begin
        enter_ok = 1'b0;
      end
    end
  end

  always_comb begin
    stale_ok = 1'b1;
    for (int w = 0; w < WALKS; w++) begin
      if (slot_valid[w/ENDS] && walk_state[w] == END_CHECK
          && u_root.u_find.end_stale_r[w] != (walk_entry[w].epoch != i_epoch)) begin
        stale_ok = 1'b0;
      end
    end
  end

  // Registered checks of each end agree with its pointer and entry
  always_comb begin
    next_ok = 1'b1;
    for (int w = 0; w < WALKS; w++) begin
      if (slot_valid[w/ENDS] && walk_state[w] == END_READ
          && u_root.u_find.end_next_r[w] != walk_ptr[w]) begin
        next_ok = 1'b0;
      end
      if (slot_valid[w/ENDS] && walk_state[w] == END_CHECK
          && (u_root.u_find.end_next_r[w] != walk_entry[w].parent
          || u_root.u_find.end_edge_r[w] != (walk_entry[w].epoch == i_epoch
          && walk_entry[w].parent == BOUNDARY)
          || u_root.u_find.end_last_r[w] != (walk_entry[w].epoch != i_epoch
          || walk_entry[w].parent == walk_ptr[w] || walk_entry[w].parent == BOUNDARY))) begin
        next_ok = 1'b0;
      end
    end
  end

  // Each valid compression ranks by the valid compressions ahead of it on its bank, and none meets
  // an earlier one's word
  always_comb begin
    int earlier;
    rank_ok = 1'b1;
    for (int w = 0; w < WALKS; w++) begin
      earlier = 0;
      for (int k = 0; k < w; k++) begin
        if (compress_valid[k] && compress_addr[k][1:0] == compress_addr[w][1:0]) begin
          earlier++;
        end
        if (compress_valid[w] && compress_valid[k] && compress_addr[k] == compress_addr[w]) begin
          rank_ok = 1'b0;
        end
      end
      if (compress_valid[w]
          && u_root.u_find.compress_rank_r[w] != 2'((earlier > 2) ? 2 : earlier)) begin
        rank_ok = 1'b0;
      end
    end
  end

  // Granted writes wait and can be granted, two at most on a bank, and hold its ports in order
  always_comb begin
    write_t granted;
    int     count;
    ports_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      count = 0;
      for (int i = 0; i < BUFFER; i++) begin
        granted = buffer[i/WRITES][i%WRITES];
        if (u_root.u_writes.grant_r[i]) begin
          if (!granted.valid || (i / WRITES == 1 && buffer_fresh[1])) begin
            ports_ok = 1'b0;
          end
          if (granted.addr[1:0] == 2'(b)) begin
            if (count >= PORTS || !u_root.u_writes.port_en_r[b][count]
                || u_root.u_writes.port_word_r[b][count] != granted.addr[ADDR_W-1:2]
                || u_root.u_writes.port_data_r[b][count] != granted.data) begin
              ports_ok = 1'b0;
            end
            count++;
          end
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (u_root.u_writes.port_en_r[b][port] && port >= count) begin
          ports_ok = 1'b0;
        end
      end
    end
  end

  // The key hits were taken from the oldest request's roots, which have not changed since
  always_comb begin
    hits_ok = 1'b1;
    if (u_root.lookup_ready_r) begin
      if (!slot_valid[0]) begin
        hits_ok = 1'b0;
      end
      for (int e = 0; e < ENDS; e++) begin
        if (walk_state[e] != END_DONE) begin
          hits_ok = 1'b0;
        end
        for (int r = 0; r < TOUCHED_ROWS; r++) begin
          for (int j = 0; j < LANES; j++) begin
            if (row_valid[r] && u_root.u_touched.hit_r[e][r][j] != (row_link[r][j]
                && (walk_root[e].addr == row_loser[r][j] || walk_root[e].addr == row_winner[r][j])))
            begin
              hits_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // Activity queries run only while no union is in flight
  logic query_ok;

  assign query_ok = (u_root.query_empty || u_root.union_idle)
      && (QUERIES || (u_root.query_empty && u_root.u_query.find_state_r == '0))
      && (u_root.union_idle || u_root.query_ram_en == '0);

  // Result against the expected one
  logic match;

  always_comb begin
    match = res_valid == expect_valid_r;
    if (res_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (res_lane[lane] != expect_lane_r[lane]) begin
          match = 1'b0;
        end
        if (expect_lane_r[lane] && (res_tree[lane] != expect_tree_r[lane]
            || res_node[lane] != expect_node_r[lane] || res_root[lane] != expect_root_r[lane]
            || res_active[lane] != expect_active_r[lane]
            || res_capped_odd[lane] != expect_capped_odd_r[lane]
            || res_joined[lane].active != expect_joined_active_r[lane]
            || res_joined[lane].inactive != expect_joined_inactive_r[lane])) begin
          match = 1'b0;
        end
      end
    end
  end

  // Inputs: the window's epoch and cap hold, requests name nodes, and the first never B
  logic [EPOCH_W-1:0] epoch_r;
  logic [ ADDR_W-1:0] cap_r;

  always_ff @(posedge i_clk) begin
    epoch_r <= i_epoch;
    cap_r   <= i_cluster_cap;
  end

  always_comb begin
    if (rst_n) begin
      assume (i_epoch == epoch_r);
      assume (i_cluster_cap == cap_r);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n) begin
        assume (i_req_u[lane] < BOUNDARY);
        assume (i_req_v[lane] <= BOUNDARY);
      end
    end
    if (!QUERIES && rst_n) begin
      assume (!i_req_valid || (i_req_lane & ~i_req_query) != '0);
    end
  end

  // Condition: a fire always finds a free row of touched roots
  always_comb begin
    if (rst_n) begin
      assume (!fire || u_root.u_touched.alloc_free);
    end
  end

  // Start from any table that the reference agrees with
  always_comb begin
    if (start) begin
      assume (ref_ok);
      assume (&bank_ok);
    end
  end

  // Properties for the formal tools
  // GOALS selects the groups to prove. The others are then taken as held in the cycle before,
  // so that a job can prove the groups one by one, each from all of them. The checks are not
  // clocked, so a check sees its own cycle, and a group is never assumed where it is proved.
  localparam int unsigned GROUPS = 6;

  logic [GROUPS-1:0] group_ok;
  logic [GROUPS-1:0] group_ok_r;
  logic              checked_r;

  assign group_ok = {
    match && half_ok && kept_ok,
    &correct_ok && &resolve_ok && stages_ok,
    rows_ok && landing_ok && &stamp_ok && hits_ok,
    &walk_ok && slots_ok && &compress_ok && enter_ok && stale_ok && next_ok && rank_ok,
    &table_ok && buffer_ok && ports_ok,
    ref_ok && u_root.epoch_r == i_epoch && query_ok
  };

  always_ff @(posedge i_clk) begin
    checked_r  <= rst_n;
    group_ok_r <= group_ok;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (GOALS[g]) begin
          assert (group_ok[g]);
        end
      end
      if (~GOALS[GROUPS-1:0] != '0) begin
        assume (!checked_r || &(group_ok_r | GOALS[GROUPS-1:0]));
      end
    end
  end
`endif

  // The same properties for the simulator
`ifndef SYNTHESIS
  p_reference_clusters :
  assert property (@(posedge i_clk) disable iff (!rst_n) ref_ok);

  p_epoch_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) u_root.epoch_r == i_epoch);

  p_table_current :
  assert property (@(posedge i_clk) disable iff (!rst_n) &table_ok);

  p_buffer_one_write :
  assert property (@(posedge i_clk) disable iff (!rst_n) buffer_ok);

  p_find_slots :
  assert property (@(posedge i_clk) disable iff (!rst_n) slots_ok);

  p_walks :
  assert property (@(posedge i_clk) disable iff (!rst_n) &walk_ok);

  p_compress_ancestor :
  assert property (@(posedge i_clk) disable iff (!rst_n) &compress_ok);

  p_stage_requests :
  assert property (@(posedge i_clk) disable iff (!rst_n) stages_ok);

  p_correct_roots :
  assert property (@(posedge i_clk) disable iff (!rst_n) &correct_ok);

  p_resolve_roots :
  assert property (@(posedge i_clk) disable iff (!rst_n) &resolve_ok);

  p_union_record :
  assert property (@(posedge i_clk) disable iff (!rst_n) kept_ok);

  p_touched_rows :
  assert property (@(posedge i_clk) disable iff (!rst_n) rows_ok);

  p_first_half :
  assert property (@(posedge i_clk) disable iff (!rst_n) half_ok);

  p_queries_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n) query_ok);

  p_stamp_window :
  assert property (@(posedge i_clk) disable iff (!rst_n) &stamp_ok);

  p_landing_rows :
  assert property (@(posedge i_clk) disable iff (!rst_n) landing_ok);

  p_entry_request :
  assert property (@(posedge i_clk) disable iff (!rst_n) enter_ok);

  p_stale_flags :
  assert property (@(posedge i_clk) disable iff (!rst_n) stale_ok);

  p_next_reads :
  assert property (@(posedge i_clk) disable iff (!rst_n) next_ok);

  p_compress_ranks :
  assert property (@(posedge i_clk) disable iff (!rst_n) rank_ok);

  p_write_ports :
  assert property (@(posedge i_clk) disable iff (!rst_n) ports_ok);

  p_key_hits :
  assert property (@(posedge i_clk) disable iff (!rst_n) hits_ok);

  p_lane_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) match);

  p_touched_room :
  assert property (@(posedge i_clk) disable iff (!rst_n) fire |-> u_root.u_touched.alloc_free);
`endif

endmodule
