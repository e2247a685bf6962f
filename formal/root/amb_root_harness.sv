// Root table check against a lane-order reference

module amb_root_harness
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W, amb_pkg::joined_t;
#(
    parameter  int unsigned              LANES        = 2,
    parameter  int unsigned              NODES        = 16,
    parameter  bit                       FIND_CHECK   = 1'b1,
    parameter  int unsigned              QUERY_GROUPS = 8,
    parameter  int unsigned              FIND_SLOTS   = 4,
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
  localparam int unsigned QUEUE = QUERY_GROUPS + 4;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned PATIENCE = 24;
  // Union groups between the request and the fire: the entry register, the find slots, the correct
  // stage and the resolve
  localparam int unsigned UNION_DEPTH = FIND_SLOTS + 3;
  localparam int unsigned UNION_COUNT_W = $clog2(UNION_DEPTH + 1);

  // Union by size keeps a cluster of n nodes at most log2(n) levels deep, and B adds one level
  localparam int unsigned HEIGHT = $clog2(NODES) + 1;

  // Table entry as the root table stores it
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [ADDR_W-1:0]  parent;
    logic [ADDR_W-1:0]  size;
    logic               parity;
    logic               capped;
  } entry_t;

  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             tree;
    logic [LANES-1:0]             active;
    logic [LANES-1:0]             capped_odd;
    logic [LANES-1:0][ADDR_W-1:0] root;
    logic [LANES-1:0][ADDR_W-1:0] node;
    logic [LANES-1:0]             joined_active;
    logic [LANES-1:0]             joined_inactive;
  } expect_t;

  // Union group between its request and its resolve, as the reference saw it
  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             query;
    logic [ENDS-1:0][ADDR_W-1:0]  current_addr;
    logic [ENDS-1:0][ADDR_W-1:0]  current_size;
    logic [ENDS-1:0]              current_parity;
    logic [ENDS-1:0]              current_capped;
    logic [LANES-1:0]             tree;
    logic [LANES-1:0][ADDR_W-1:0] loser;
    logic [LANES-1:0][ADDR_W-1:0] winner;
    logic [LANES-1:0][ADDR_W-1:0] closed_addr;
    logic [LANES-1:0][ADDR_W-1:0] closed_size;
    logic [LANES-1:0]             closed_parity;
    logic [LANES-1:0]             closed_capped;
  } group_t;

  logic    [                3:0]                 cycle_r;
  logic                                          rst_n;
  logic                                          start;
  logic                                          req_valid;
  logic                                          req_ready;
  logic                                          res_valid;
  logic    [          LANES-1:0]                 res_lane;
  logic    [          LANES-1:0]                 res_query;
  logic    [          LANES-1:0]                 res_tree;
  logic    [          LANES-1:0][    ADDR_W-1:0] res_node;
  logic    [          LANES-1:0][    SLOT_W-1:0] res_slot;
  logic    [          LANES-1:0]                 res_active;
  logic    [          LANES-1:0]                 res_capped_odd;
  logic    [          LANES-1:0][    ADDR_W-1:0] res_root;
  logic    [          LANES-1:0][    ADDR_W-1:0] res_other;
  joined_t [          LANES-1:0]                 res_joined;
  logic                                          idle;

  // Start state read from the table
  entry_t  [          BANKS-1:0][BANK_WORDS-1:0] table_word;
  entry_t  [        ENTRIES-1:0]                 table_entry;
  logic    [          NODES-1:0][    ADDR_W-1:0] table_root;
  logic    [          NODES-1:0]                 table_node_ok;

  // Reference state, changed in lane order when a group is accepted
  logic    [        ENTRIES-1:0][    ADDR_W-1:0] parent_r;
  logic    [        ENTRIES-1:0][    ADDR_W-1:0] size_r;
  logic    [        ENTRIES-1:0]                 parity_r;
  logic    [        ENTRIES-1:0]                 capped_r;
  logic    [        ENTRIES-1:0][    ADDR_W-1:0] parent_now;
  logic    [        ENTRIES-1:0][    ADDR_W-1:0] size_now;
  logic    [        ENTRIES-1:0]                 parity_now;
  logic    [        ENTRIES-1:0]                 capped_now;
  logic    [        ENTRIES-1:0][    ADDR_W-1:0] parent_nxt;
  logic    [        ENTRIES-1:0][    ADDR_W-1:0] size_nxt;
  logic    [        ENTRIES-1:0]                 parity_nxt;
  logic    [        ENTRIES-1:0]                 capped_nxt;
  expect_t [          QUEUE-1:0]                 queue_r;
  logic    [$clog2(QUEUE+1)-1:0]                 count_r;
  logic    [          AGE_W-1:0]                 age_r;
  logic    [          AGE_W-1:0]                 streak_r;
  expect_t                                       want;
  logic    [        EPOCH_W-1:0]                 epoch_first_r;
  logic    [         ADDR_W-1:0]                 cap_first_r;
  logic                                          accept;
  logic                                          retire;
  logic                                          match;

  // Union groups on their way to the resolve, and the group it resolved last
  group_t                                        union_new;
  group_t  [    UNION_DEPTH-1:0]                 unions_r;
  logic    [  UNION_COUNT_W-1:0]                 unions_count_r;
  group_t                                        union_last_r;
  logic                                          union_last_valid_r;
  logic                                          union_push;
  logic                                          resolve_first;
  logic                                          resolve_fire;
  logic                                          resolve_half_r;
  logic    [          LANES-1:0]                 held_lane_r;
  logic    [          LANES-1:0]                 held_query_r;
  logic    [           ENDS-1:0][    ADDR_W-1:0] held_addr_r;
  logic    [           ENDS-1:0][    ADDR_W-1:0] held_size_r;
  logic    [           ENDS-1:0]                 held_parity_r;
  logic    [           ENDS-1:0]                 held_capped_r;
  logic                                          handoff_ok;
  logic                                          held_ok;
  logic                                          found_in_table;
  logic                                          found_sizes_count;
  logic                                          found_roots_agree;
  logic                                          found_roots_left;
  logic                                          found_current;

  // Reset for one cycle, then requests on the table as it stands
  assign rst_n     = (cycle_r != 0);
  assign start     = (cycle_r == 1);
  assign req_valid = i_req_valid && rst_n;
  assign accept    = req_valid && req_ready;
  assign retire    = res_valid && i_res_ready;

  always_ff @(posedge i_clk) begin
    if (!i_start_n) begin
      cycle_r <= '0;
    end else if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

`ifdef FORMAL
  // The proof starts in reset, so the start input stays high
  initial cycle_r = '0;

  always_comb begin
    assume (i_start_n);
  end
`endif

  `include "amb_root_instance.svh"

  // Read the table words where the banks hold them
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_table_bank
    for (genvar word = 0; word < BANK_WORDS; word++) begin : g_table_word
      assign table_word[bank][word] = u_root.u_banks.g_bank[bank].u_ram.g_array.memory_r[word];
    end
  end

  // Follow every node to its root, stale tags reading as roots of their own
  always_comb begin
    logic [ADDR_W-1:0] node;
    for (int n = 0; n < ENTRIES; n++) begin
      table_entry[n] = '{
          epoch: i_epoch,
          parent: ADDR_W'(n),
          size: ADDR_W'(1),
          parity: 1'b0,
          capped: 1'b0
      };
      if (n < NODES && table_word[n%BANKS][n/BANKS].epoch == i_epoch) begin
        table_entry[n] = table_word[n%BANKS][n/BANKS];
      end
    end
    for (int n = 0; n < NODES; n++) begin
      node = ADDR_W'(n);
      for (int step = 0; step < HEIGHT; step++) begin
        if (node < BOUNDARY) begin
          node = table_entry[node].parent;
        end
      end
      table_root[n] = node;
      table_node_ok[n] = table_entry[n].parent <= BOUNDARY
          && (node == BOUNDARY || table_entry[node].parent == node);
    end
  end

  // Start from any table that union by size can leave: a forest no more than HEIGHT steps
  // deep whose root sizes count their nodes, with free defects, capped flags and stale tags
  always_comb begin
    logic [ADDR_W-1:0] members;
    if (start) begin
      for (int n = 0; n < NODES; n++) begin
        assume (table_node_ok[n]);
        if (table_entry[n].parent == ADDR_W'(n)) begin
          members = '0;
          for (int m = 0; m < NODES; m++) begin
            members = members + ADDR_W'(table_root[m] == ADDR_W'(n));
          end
          assume (table_entry[n].size == members);
        end
      end
    end
  end

  // The reference takes the table as its start state
  always_comb begin
    parent_now = parent_r;
    size_now   = size_r;
    parity_now = parity_r;
    capped_now = capped_r;
    if (start) begin
      for (int n = 0; n < ENTRIES; n++) begin
        parent_now[n] = (n < NODES) ? table_root[n] : BOUNDARY;
        size_now[n]   = table_entry[n].size;
        parity_now[n] = table_entry[n].parity;
        capped_now[n] = table_entry[n].capped;
      end
    end
  end

  // Apply an accepted group one lane at a time
  always_comb begin
    logic [ADDR_W-1:0] root_u;
    logic [ADDR_W-1:0] root_v;
    logic [ADDR_W-1:0] winner;
    logic [ADDR_W-1:0] loser;
    logic [ADDR_W-1:0] node;
    parent_nxt = parent_now;
    size_nxt   = size_now;
    parity_nxt = parity_now;
    capped_nxt = capped_now;
    want       = '0;
    union_new  = '0;
    node       = '0;
    root_u     = '0;
    root_v     = '0;
    winner     = '0;
    loser      = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      want.lane[lane] = i_req_lane[lane];
      want.node[lane] = i_req_u[lane];
      root_u          = parent_nxt[i_req_u[lane]];
      root_v          = parent_nxt[i_req_v[lane]];
      want.root[lane] = root_u;
      if (i_req_lane[lane] && i_req_query[lane]) begin
        want.active[lane]     = parity_nxt[root_u] && !capped_nxt[root_u] && root_u != BOUNDARY;
        want.capped_odd[lane] = parity_nxt[root_u] && capped_nxt[root_u] && root_u != BOUNDARY;
      end else if (i_req_lane[lane] && root_u != root_v) begin
        for (int side = 0; side < 2; side++) begin
          logic [ADDR_W-1:0] joined;
          logic              joined_active;
          joined        = (side == 0) ? root_u : root_v;
          joined_active = parity_nxt[joined] && !capped_nxt[joined] && joined != BOUNDARY;
          if (joined_active) begin
            want.joined_active[lane] = 1'b1;
          end
          if (joined != BOUNDARY && !joined_active && !(size_nxt[joined] == ADDR_W'(1)
              && !parity_nxt[joined] && !capped_nxt[joined])) begin
            want.joined_inactive[lane] = 1'b1;
          end
        end
        if (root_v == BOUNDARY || (root_u != BOUNDARY && (size_nxt[root_v] > size_nxt[root_u]
            || (size_nxt[root_v] == size_nxt[root_u] && root_v < root_u)))) begin
          winner = root_v;
          loser  = root_u;
        end else begin
          winner = root_u;
          loser  = root_v;
        end
        for (int n = 0; n < ENTRIES; n++) begin
          if (parent_nxt[n] == loser) begin
            parent_nxt[n] = winner;
          end
        end
        size_nxt[winner]       = size_nxt[winner] + size_nxt[loser];
        parity_nxt[winner]     = parity_nxt[winner] ^ parity_nxt[loser];
        capped_nxt[winner]     = (winner != BOUNDARY) && (size_nxt[winner] > i_cluster_cap);
        want.tree[lane]        = 1'b1;
        want.root[lane]        = winner;
        union_new.loser[lane]  = loser;
        union_new.winner[lane] = winner;
      end
    end

    // Keep the group as the resolve must see it: the roots before it and where each winner ended
    union_new.lane  = i_req_lane;
    union_new.query = i_req_query;
    union_new.tree  = want.tree;
    for (int e = 0; e < ENDS; e++) begin
      node                        = (e % 2 == 0) ? i_req_u[e/2] : i_req_v[e/2];
      root_u                      = parent_now[node];
      union_new.current_addr[e]   = root_u;
      union_new.current_size[e]   = size_now[root_u];
      union_new.current_parity[e] = parity_now[root_u];
      union_new.current_capped[e] = capped_now[root_u];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      winner                        = parent_nxt[union_new.winner[lane]];
      union_new.closed_addr[lane]   = winner;
      union_new.closed_size[lane]   = size_nxt[winner];
      union_new.closed_parity[lane] = parity_nxt[winner];
      union_new.closed_capped[lane] = capped_nxt[winner];
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      parent_r <= parent_nxt;
      size_r   <= size_nxt;
      parity_r <= parity_nxt;
      capped_r <= capped_nxt;
    end else begin
      parent_r <= parent_now;
      size_r   <= size_now;
      parity_r <= parity_now;
      capped_r <= capped_now;
    end
  end

  // Queue the expected results in request order
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r  <= '0;
      age_r    <= '0;
      streak_r <= '0;
    end else begin
      case ({
        accept, retire
      })
        2'b10: begin
          queue_r[count_r[$clog2(QUEUE)-1:0]] <= want;
          count_r                             <= count_r + 1'b1;
        end
        2'b01: begin
          for (int k = 0; k < QUEUE - 1; k++) begin
            queue_r[k] <= queue_r[k+1];
          end
          count_r <= count_r - 1'b1;
        end
        2'b11: begin
          for (int k = 0; k < QUEUE - 1; k++) begin
            queue_r[k] <= queue_r[k+1];
          end
          queue_r[count_r[$clog2(QUEUE)-1:0]-1'b1] <= want;
        end
        default: ;
      endcase
      age_r    <= (count_r == 0 || retire) ? '0 : (age_r == '1 ? age_r : age_r + 1'b1);
      streak_r <= !i_res_ready ? '0 : (streak_r == '1 ? streak_r : streak_r + 1'b1);
    end
  end

  // Follow the union groups to the resolve
  assign union_push    = accept && (i_req_lane & ~i_req_query) != '0;
  assign resolve_first = u_root.resolve_first;
  assign resolve_fire  = u_root.resolve_fire;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      unions_count_r     <= '0;
      union_last_valid_r <= 1'b0;
      resolve_half_r     <= 1'b0;
    end else begin
      case ({
        union_push, resolve_fire
      })
        2'b10: begin
          unions_r[unions_count_r] <= union_new;
          unions_count_r           <= unions_count_r + 1'b1;
        end
        2'b01: begin
          for (int k = 0; k < UNION_DEPTH - 1; k++) begin
            unions_r[k] <= unions_r[k+1];
          end
          unions_count_r <= unions_count_r - 1'b1;
        end
        2'b11: begin
          for (int k = 0; k < UNION_DEPTH - 1; k++) begin
            unions_r[k] <= unions_r[k+1];
          end
          unions_r[unions_count_r-1'b1] <= union_new;
        end
        default: ;
      endcase
      if (resolve_fire) begin
        union_last_r       <= unions_r[0];
        union_last_valid_r <= 1'b1;
      end
      if (resolve_first) begin
        resolve_half_r <= 1'b1;
      end else if (resolve_fire) begin
        resolve_half_r <= 1'b0;
      end
    end
  end

  // Hold what the find stage handed over from the first half until the group fires
  always_ff @(posedge i_clk) begin
    if (resolve_first) begin
      held_lane_r   <= u_root.resolve_lane_r;
      held_query_r  <= u_root.resolve_query_r;
      held_addr_r   <= u_root.resolve_root_addr;
      held_size_r   <= u_root.resolve_root_size;
      held_parity_r <= u_root.resolve_root_parity;
      held_capped_r <= u_root.resolve_root_capped;
    end
  end

  assign handoff_ok = !(resolve_first && resolve_fire) && (!resolve_first || !resolve_half_r)
      && (!resolve_fire || resolve_half_r) && unions_count_r <= UNION_COUNT_W'(UNION_DEPTH)
      && (!union_push || resolve_fire || unions_count_r < UNION_COUNT_W'(UNION_DEPTH))
      && (!resolve_first || (unions_count_r != 0 && unions_r[0].lane == u_root.resolve_lane_r
                             && unions_r[0].query == u_root.resolve_query_r));
  assign held_ok = !resolve_half_r || (held_lane_r == u_root.resolve_lane_r
      && held_query_r == u_root.resolve_query_r && held_addr_r == u_root.resolve_root_addr
      && held_size_r == u_root.resolve_root_size && held_parity_r == u_root.resolve_root_parity
      && held_capped_r == u_root.resolve_root_capped);

  // The roots handed to the resolve, as its own proof takes them
  amb_root_found_check #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_found_check (
      .i_lane              (unions_r[0].lane),
      .i_query             (unions_r[0].query),
      .i_found_addr        (u_root.resolve_root_addr),
      .i_found_size        (u_root.resolve_root_size),
      .i_found_parity      (u_root.resolve_root_parity),
      .i_found_capped      (u_root.resolve_root_capped),
      .i_current_addr      (unions_r[0].current_addr),
      .i_current_size      (unions_r[0].current_size),
      .i_current_parity    (unions_r[0].current_parity),
      .i_current_capped    (unions_r[0].current_capped),
      .i_last_valid        (union_last_valid_r),
      .i_last_tree         (union_last_r.tree),
      .i_last_loser        (union_last_r.loser),
      .i_last_winner       (union_last_r.winner),
      .i_last_closed_addr  (union_last_r.closed_addr),
      .i_last_closed_size  (union_last_r.closed_size),
      .i_last_closed_parity(union_last_r.closed_parity),
      .i_last_closed_capped(union_last_r.closed_capped),
      .o_in_table          (found_in_table),
      .o_sizes_count       (found_sizes_count),
      .o_roots_agree       (found_roots_agree),
      .o_roots_left        (found_roots_left),
      .o_found_ok          (found_current),
      .o_ok                ()
  );

  // Compare a result with the oldest expected group
  always_comb begin
    match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (res_lane[lane] != queue_r[0].lane[lane]) begin
        match = 1'b0;
      end
      if (queue_r[0].lane[lane] && (res_tree[lane] != queue_r[0].tree[lane]
          || res_node[lane] != queue_r[0].node[lane] || res_root[lane] != queue_r[0].root[lane]
          || res_active[lane] != queue_r[0].active[lane]
          || res_capped_odd[lane] != queue_r[0].capped_odd[lane]
          || res_joined[lane].active != queue_r[0].joined_active[lane]
          || res_joined[lane].inactive != queue_r[0].joined_inactive[lane])) begin
        match = 1'b0;
      end
    end
  end

  // The epoch and the cap hold for the whole window
  always_ff @(posedge i_clk) begin
    if (cycle_r == 0) begin
      epoch_first_r <= i_epoch;
      cap_first_r   <= i_cluster_cap;
    end
  end

  always_comb begin
    if (cycle_r != 0) begin
      assume (i_epoch == epoch_first_r);
      assume (i_cluster_cap == cap_first_r);
    end
  end

  // Requests stay within the table, and the first node is never B
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      assume (i_req_u[lane] < BOUNDARY);
      assume (i_req_v[lane] <= BOUNDARY);
    end
  end

  // Properties for the formal tools
  always @(posedge i_clk) begin
    if (rst_n) begin
      assert (!res_valid || count_r != 0);
      assert (!res_valid || match);
      assert (count_r < QUEUE);
      assert (!(age_r > AGE_W'(PATIENCE) && streak_r > AGE_W'(PATIENCE)));
    end
  end

  // The resolve proof's assumptions, checked where the find stage hands over its roots
  always @(posedge i_clk) begin
    if (rst_n && FIND_CHECK) begin
      assert (handoff_ok);
      assert (held_ok);
      assert (!resolve_first || found_in_table);
      assert (!resolve_first || found_sizes_count);
      assert (!resolve_first || found_roots_agree);
      assert (!resolve_first || found_roots_left);
      assert (!resolve_first || found_current);
    end
  end

  // The same properties for the simulator
`ifndef SYNTHESIS
  p_no_extra_result :
  assert property (@(posedge i_clk) disable iff (!rst_n) res_valid |-> count_r != 0);

  p_lane_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) res_valid |-> match);

  p_bounded_flight :
  assert property (@(posedge i_clk) disable iff (!rst_n) count_r < QUEUE);

  p_progress :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(age_r > AGE_W'(PATIENCE) && streak_r > AGE_W'(PATIENCE)));

  p_resolve_handoff :
  assert property (@(posedge i_clk) disable iff (!rst_n) handoff_ok);

  p_resolve_group_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) held_ok);

  p_found_in_table :
  assert property (@(posedge i_clk) disable iff (!rst_n) resolve_first |-> found_in_table);

  p_found_sizes_count :
  assert property (@(posedge i_clk) disable iff (!rst_n) resolve_first |-> found_sizes_count);

  p_found_roots_agree :
  assert property (@(posedge i_clk) disable iff (!rst_n) resolve_first |-> found_roots_agree);

  p_found_roots_left :
  assert property (@(posedge i_clk) disable iff (!rst_n) resolve_first |-> found_roots_left);

  p_found_current :
  assert property (@(posedge i_clk) disable iff (!rst_n) resolve_first |-> found_current);
`endif

endmodule
