// Root table find stage

module amb_root_find
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W;
#(
    parameter  int unsigned              LANES      = amb_pkg::LANES,
    parameter  int unsigned              ADDR_W     = amb_pkg::NODE_W,
    parameter  logic        [ADDR_W-1:0] BOUNDARY   = ADDR_W'(amb_pkg::BOUNDARY_NODE),
    parameter  int unsigned              FIND_SLOTS = 4,
    parameter  int unsigned              TAG_W      = EPOCH_W,
    parameter  int unsigned              STAMP_W    = 8,
    parameter  int unsigned              ENTRY_W    = TAG_W + 2 * ADDR_W + 2,
    parameter  int unsigned              HELD       = 4 * LANES,
    localparam int unsigned              BANKS      = 4,
    localparam int unsigned              BANK_W     = 2,
    localparam int unsigned              PORTS      = 2,
    localparam int unsigned              ENDS       = 2 * LANES,
    localparam int unsigned              WALKS      = FIND_SLOTS * ENDS,
    localparam int unsigned              LEADER_W   = (ENDS > 1) ? $clog2(ENDS) : 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_flush,
    input  logic [  TAG_W-1:0]                           i_epoch,
    input  logic                                         i_maintenance,
    input  logic [STAMP_W-1:0]                           i_stamp,
    // Requests taken into the first free slot
    input  logic                                         i_take,
    output logic                                         o_room,
    input  logic [  LANES-1:0]                           i_req_lane,
    input  logic [  LANES-1:0]                           i_req_query,
    input  logic [  LANES-1:0][ ADDR_W-1:0]              i_req_u,
    input  logic [  LANES-1:0][ ADDR_W-1:0]              i_req_v,
    input  logic [  LANES-1:0][ SLOT_W-1:0]              i_req_slot,
    // Oldest request, once every end has its root
    output logic                                         o_head_done,
    input  logic                                         i_leave,
    output logic [  LANES-1:0]                           o_head_lane,
    output logic [  LANES-1:0]                           o_head_query,
    output logic [  LANES-1:0][ ADDR_W-1:0]              o_head_node,
    output logic [  LANES-1:0][ ADDR_W-1:0]              o_head_other,
    output logic [  LANES-1:0][ SLOT_W-1:0]              o_head_slot,
    output logic [   ENDS-1:0][ ADDR_W-1:0]              o_head_root_addr,
    output logic [   ENDS-1:0][ ADDR_W-1:0]              o_head_root_size,
    output logic [   ENDS-1:0]                           o_head_root_parity,
    output logic [   ENDS-1:0]                           o_head_root_capped,
    // Walks for the leave rule of the touched roots
    output logic [  WALKS-1:0]                           o_walk_valid,
    output logic [  WALKS-1:0][STAMP_W-1:0]              o_walk_stamp,
    // Bank reads and compression writes
    output logic [  WALKS-1:0]                           o_read_want,
    output logic [  WALKS-1:0]                           o_read_busy,
    output logic [  WALKS-1:0][ ADDR_W-1:0]              o_read_addr,
    input  logic [  WALKS-1:0]                           i_read_grant,
    input  logic [  WALKS-1:0][ BANK_W-1:0]              i_read_bank,
    input  logic [  WALKS-1:0]                           i_read_port,
    output logic [  WALKS-1:0]                           o_compress_valid,
    output logic [  WALKS-1:0][ ADDR_W-1:0]              o_compress_addr,
    output logic [  WALKS-1:0][ENTRY_W-1:0]              o_compress_data,
    output logic [  WALKS-1:0][        1:0]              o_compress_rank,
    // Buffered writes that wait, which no compression may meet
    input  logic [   HELD-1:0]                           i_write_wait,
    input  logic [   HELD-1:0][ ADDR_W-1:0]              i_write_addr,
    input  logic [  BANKS-1:0][  PORTS-1:0][ENTRY_W-1:0] i_rdata,
    output logic                                         o_empty
);

  typedef struct packed {
    logic [TAG_W-1:0]  epoch;
    logic [ADDR_W-1:0] parent;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } entry_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } root_t;

  typedef enum logic [2:0] {
    END_DONE  = 3'd0,
    END_READ  = 3'd1,
    END_WAIT  = 3'd2,
    END_CHECK = 3'd3,
    END_SHARE = 3'd4
  } end_state_e;

  function automatic entry_t default_entry(logic [ADDR_W-1:0] addr, logic [TAG_W-1:0] epoch);
    entry_t entry;
    entry.epoch  = epoch;
    entry.parent = addr;
    entry.size   = ADDR_W'(1);
    entry.parity = 1'b0;
    entry.capped = 1'b0;
    return entry;
  endfunction

  // Request taken, before it enters a slot
  logic                                                       enter_valid_r;
  logic       [     LANES-1:0]                                enter_lane_r;
  logic       [     LANES-1:0]                                enter_query_r;
  logic       [     LANES-1:0][       ADDR_W-1:0]             enter_u_r;
  logic       [     LANES-1:0][       ADDR_W-1:0]             enter_v_r;
  logic       [     LANES-1:0][       SLOT_W-1:0]             enter_slot_r;
  logic                                                       enter;

  // Requests, slot 0 the oldest
  logic       [FIND_SLOTS-1:0]                                find_valid_r;
  logic       [FIND_SLOTS-1:0][        LANES-1:0]             find_lane_r;
  logic       [FIND_SLOTS-1:0][        LANES-1:0]             find_query_r;
  logic       [FIND_SLOTS-1:0][        LANES-1:0][ADDR_W-1:0] find_node_r;
  logic       [FIND_SLOTS-1:0][        LANES-1:0][ADDR_W-1:0] find_other_r;
  logic       [FIND_SLOTS-1:0][        LANES-1:0][SLOT_W-1:0] find_slot_r;

  // Ends, ENDS a slot
  end_state_e [     WALKS-1:0]                                end_state_r;
  logic       [     WALKS-1:0]                                end_live_r;
  logic       [     WALKS-1:0]                                end_own_r;
  logic       [     WALKS-1:0][       ADDR_W-1:0]             end_start_r;
  logic       [     WALKS-1:0][       ADDR_W-1:0]             end_ptr_r;
  logic       [     WALKS-1:0]                                end_hop_r;
  logic       [     WALKS-1:0]                                end_deep_r;
  logic       [     WALKS-1:0][       BANK_W-1:0]             end_bank_r;
  logic       [     WALKS-1:0]                                end_port_r;
  logic       [     WALKS-1:0][      ENTRY_W-1:0]             end_data_r;
  logic       [     WALKS-1:0]                                end_stale_r;
  logic       [     WALKS-1:0]                                end_last_r;
  logic       [     WALKS-1:0]                                end_edge_r;
  logic       [     WALKS-1:0][       ADDR_W-1:0]             end_next_r;
  root_t      [     WALKS-1:0]                                end_root_r;
  logic       [     WALKS-1:0][      STAMP_W-1:0]             end_stamp_r;
  logic       [     WALKS-1:0]                                end_walked_r;
  logic       [     WALKS-1:0][     LEADER_W-1:0]             end_leader_r;

  // Ends after this cycle's step, before the slots move
  end_state_e [     WALKS-1:0]                                step_state;
  logic       [     WALKS-1:0][       ADDR_W-1:0]             step_ptr;
  logic       [     WALKS-1:0]                                step_hop;
  logic       [     WALKS-1:0]                                step_deep;
  logic       [     WALKS-1:0][       BANK_W-1:0]             step_bank;
  logic       [     WALKS-1:0]                                step_port;
  logic       [     WALKS-1:0][      ENTRY_W-1:0]             step_data;
  logic       [     WALKS-1:0]                                step_stale;
  logic       [     WALKS-1:0]                                step_last;
  logic       [     WALKS-1:0]                                step_edge;
  logic       [     WALKS-1:0][       ADDR_W-1:0]             step_next;
  root_t      [     WALKS-1:0]                                step_root;
  logic       [     WALKS-1:0][      STAMP_W-1:0]             step_stamp;
  logic       [     WALKS-1:0]                                step_walked;

  // Ends of the request taken
  end_state_e [      ENDS-1:0]                                new_state;
  logic       [      ENDS-1:0]                                new_live;
  logic       [      ENDS-1:0]                                new_own;
  logic       [      ENDS-1:0][       ADDR_W-1:0]             new_start;
  root_t      [      ENDS-1:0]                                new_root;
  logic       [      ENDS-1:0][      STAMP_W-1:0]             new_stamp;
  logic       [      ENDS-1:0]                                new_walked;
  logic       [      ENDS-1:0][     LEADER_W-1:0]             new_leader;
  logic       [      ENDS-1:0]                                new_copy;
  logic       [      ENDS-1:0][$clog2(WALKS)-1:0]             new_source;

  entry_t     [     WALKS-1:0]                                end_stored;
  entry_t     [     WALKS-1:0]                                end_entry;
  logic       [     WALKS-1:0]                                end_found;
  root_t      [     WALKS-1:0]                                end_root_final;
  logic       [     WALKS-1:0]                                compress_want;
  logic       [     WALKS-1:0]                                compress_next;
  logic       [     WALKS-1:0][              1:0]             compress_rank_r;
  logic       [     WALKS-1:0][              1:0]             compress_rank_next;
  logic       [     WALKS-1:0]                                compress_valid_r;
  logic       [     WALKS-1:0][       ADDR_W-1:0]             compress_addr_r;
  logic       [     WALKS-1:0][       ADDR_W-1:0]             compress_root_r;
  logic                                                       head_done;
  logic       [FIND_SLOTS-1:0]                                valid_moved;
  logic       [FIND_SLOTS-1:0]                                take_slot;

  // Check the entries read, stale window tags as defaults
  // The tag, the end of the walk and the next address are found as the entry is registered
  // (end_stale_r, end_last_r, end_edge_r, end_next_r), which keeps the compares off the paths into
  // the banks.
  always_comb begin
    for (int e = 0; e < WALKS; e++) begin
      end_stored[e] = entry_t'(end_data_r[e]);
      end_entry[e]  = end_stored[e];
      if (end_stale_r[e]) begin
        end_entry[e] = default_entry(end_ptr_r[e], i_epoch);
      end
      end_found[e] = (end_state_r[e] == END_CHECK) && end_last_r[e];
      o_read_want[e] = find_valid_r[e/ENDS] && ((end_state_r[e] == END_READ)
          || ((end_state_r[e] == END_CHECK) && !end_last_r[e]));
      o_read_addr[e] = end_next_r[e];
      o_read_busy[e] = find_valid_r[e/ENDS]
          && (end_state_r[e] == END_READ || end_state_r[e] == END_CHECK);
      compress_want[e] = end_found[e] && (end_deep_r[e] || (end_hop_r[e] && end_edge_r[e]));
      end_root_final[e] = end_root_r[e];
      if (end_found[e] && end_edge_r[e]) begin
        end_root_final[e] = '{addr: BOUNDARY, size: ADDR_W'(1), parity: 1'b0, capped: 1'b0};
      end else if (end_found[e]) begin
        end_root_final[e] = '{
            addr: end_ptr_r[e],
            size: end_entry[e].size,
            parity: end_entry[e].parity,
            capped: end_entry[e].capped
        };
      end
    end
  end

  // Step every end one cycle
  always_comb begin
    step_state  = end_state_r;
    step_ptr    = end_ptr_r;
    step_hop    = end_hop_r;
    step_deep   = end_deep_r;
    step_bank   = end_bank_r;
    step_port   = end_port_r;
    step_data   = end_data_r;
    step_stale  = end_stale_r;
    step_last   = end_last_r;
    step_edge   = end_edge_r;
    step_next   = end_next_r;
    step_root   = end_root_r;
    step_stamp  = end_stamp_r;
    step_walked = end_walked_r;
    for (int e = 0; e < WALKS; e++) begin
      int leader;
      leader = (e / ENDS) * ENDS + int'(end_leader_r[e]);
      case (end_state_r[e])
        END_READ: begin
          if (i_read_grant[e]) begin
            step_state[e] = END_WAIT;
            step_bank[e]  = i_read_bank[e];
            step_port[e]  = i_read_port[e];
            if (!end_walked_r[e]) begin
              step_stamp[e]  = i_stamp;
              step_walked[e] = 1'b1;
            end
          end
        end
        END_WAIT: begin
          step_state[e] = END_CHECK;
          step_data[e]  = i_rdata[end_bank_r[e]][end_port_r[e]];
          step_stale[e] = step_data[e][ENTRY_W-1-:TAG_W] != i_epoch;
          step_next[e]  = step_data[e][ENTRY_W-1-TAG_W-:ADDR_W];
          step_edge[e]  = !step_stale[e] && step_next[e] == BOUNDARY;
          step_last[e]  = step_stale[e] || step_next[e] == end_ptr_r[e] || step_next[e] == BOUNDARY;
        end
        END_CHECK: begin
          if (end_found[e]) begin
            step_state[e] = END_DONE;
            step_root[e]  = end_root_final[e];
          end else begin
            step_ptr[e]  = end_entry[e].parent;
            step_hop[e]  = 1'b1;
            step_deep[e] = end_hop_r[e];
            if (i_read_grant[e]) begin
              step_state[e] = END_WAIT;
              step_bank[e]  = i_read_bank[e];
              step_port[e]  = i_read_port[e];
            end else begin
              step_state[e] = END_READ;
            end
          end
        end
        END_SHARE: begin
          if (end_state_r[leader] == END_DONE || end_found[leader]) begin
            step_state[e]  = END_DONE;
            step_root[e]   = end_root_final[leader];
            step_stamp[e]  = end_stamp_r[leader];
            step_walked[e] = end_walked_r[leader];
          end
        end
        default: ;
      endcase
    end
  end

  // Share a walk of the same node: an earlier end of the request, else a finished walk in flight
  // Only an end that walked itself is copied, so a stamp never outlives the find stage of the
  // request that walked. The youngest is copied, because its stamp holds the touched roots the
  // shortest.
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      logic                used;
      logic                follow;
      logic  [ ADDR_W-1:0] node;
      logic  [  WALKS-1:0] match;
      logic  [  WALKS-1:0] younger;
      root_t               copy_root;
      logic  [STAMP_W-1:0] copy_stamp;
      logic                copy_walked;
      node          = (e % 2 == 0) ? enter_u_r[e/2] : enter_v_r[e/2];
      used          = enter_lane_r[e/2] && ((e % 2 == 0) || !enter_query_r[e/2]);
      new_start[e]  = node;
      new_live[e]   = used && node != BOUNDARY;
      new_root[e]   = '{addr: node, size: ADDR_W'(1), parity: 1'b0, capped: 1'b0};
      new_stamp[e]  = i_stamp;
      new_walked[e] = 1'b0;
      new_leader[e] = '0;
      new_copy[e]   = 1'b0;
      new_source[e] = '0;
      new_own[e]    = 1'b0;
      follow        = 1'b0;
      for (int k = ENDS - 1; k >= 0; k--) begin
        logic              k_used;
        logic [ADDR_W-1:0] k_node;
        k_node = (k % 2 == 0) ? enter_u_r[k/2] : enter_v_r[k/2];
        k_used = enter_lane_r[k/2] && ((k % 2 == 0) || !enter_query_r[k/2]);
        if (k < e && k_used && k_node == node) begin
          follow        = 1'b1;
          new_leader[e] = LEADER_W'(k);
        end
      end
      for (int j = 0; j < WALKS; j++) begin
        match[j] = find_valid_r[j/ENDS] && end_state_r[j] == END_DONE && end_own_r[j]
            && end_start_r[j] == node;
      end
      younger = match;
      for (int span = 1; span < WALKS; span = 2 * span) begin
        younger = younger | (younger >> span);
      end
      younger     = younger >> 1;
      copy_root   = '0;
      copy_stamp  = '0;
      copy_walked = 1'b0;
      for (int j = 0; j < WALKS; j++) begin
        logic pick;
        pick          = match[j] && !younger[j];
        new_source[e] = new_source[e] | ({$clog2(WALKS) {pick}} & ($clog2(WALKS))'(j));
        copy_root     = copy_root | ({$bits(root_t) {pick}} & end_root_r[j]);
        copy_stamp    = copy_stamp | ({STAMP_W{pick}} & end_stamp_r[j]);
        copy_walked   = copy_walked | (pick && end_walked_r[j]);
      end
      new_copy[e] = match != '0;
      if (!new_live[e]) begin
        new_state[e] = END_DONE;
        new_copy[e]  = 1'b0;
      end else if (follow) begin
        new_state[e] = END_SHARE;
        new_copy[e]  = 1'b0;
      end else if (new_copy[e]) begin
        new_state[e]  = END_DONE;
        new_root[e]   = copy_root;
        new_stamp[e]  = copy_stamp;
        new_walked[e] = copy_walked;
      end else begin
        new_state[e] = END_READ;
        new_own[e]   = 1'b1;
      end
    end
  end

  // Slot bookkeeping
  always_comb begin
    head_done = find_valid_r[0];
    for (int e = 0; e < ENDS; e++) begin
      if (end_state_r[e] != END_DONE) begin
        head_done = 1'b0;
      end
    end
    for (int q = 0; q < FIND_SLOTS; q++) begin
      if (i_leave) begin
        valid_moved[q] = (q + 1 < FIND_SLOTS) ? find_valid_r[q+1] : 1'b0;
      end else begin
        valid_moved[q] = find_valid_r[q];
      end
    end
    for (int q = 0; q < FIND_SLOTS; q++) begin
      take_slot[q] = enter && !valid_moved[q] && (q == 0 || valid_moved[q-1]);
    end
  end

  // Take a request only while the entry register is free or moves into a slot
  assign enter       = enter_valid_r && (!find_valid_r[FIND_SLOTS-1] || i_leave);
  assign o_room      = !enter_valid_r || !find_valid_r[FIND_SLOTS-1];
  assign o_head_done = head_done;
  assign o_empty     = !enter_valid_r && find_valid_r == '0 && compress_valid_r == '0;

  // Register the request before its nodes are compared with the ends in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      enter_valid_r <= 1'b0;
    end else if (i_take) begin
      enter_valid_r <= 1'b1;
    end else if (enter) begin
      enter_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      enter_lane_r  <= i_req_lane;
      enter_query_r <= i_req_query;
      enter_u_r     <= i_req_u;
      enter_v_r     <= i_req_v;
      enter_slot_r  <= i_req_slot;
    end
  end

  // Move the slots down when the oldest leaves, then take the new request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      find_valid_r <= '0;
      for (int e = 0; e < WALKS; e++) begin
        end_state_r[e] <= END_DONE;
      end
    end else begin
      for (int q = 0; q < FIND_SLOTS; q++) begin
        find_valid_r[q] <= valid_moved[q] || take_slot[q];
        for (int e = 0; e < ENDS; e++) begin
          if (take_slot[q]) begin
            end_state_r[q*ENDS+e] <= new_state[e];
          end else if (!i_leave) begin
            end_state_r[q*ENDS+e] <= step_state[q*ENDS+e];
          end else if (q + 1 < FIND_SLOTS) begin
            end_state_r[q*ENDS+e] <= step_state[(q+1)*ENDS+e];
          end else begin
            end_state_r[q*ENDS+e] <= END_DONE;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < FIND_SLOTS; q++) begin
      int src;
      src = (i_leave && q + 1 < FIND_SLOTS) ? q + 1 : q;
      if (take_slot[q]) begin
        find_lane_r[q]  <= enter_lane_r;
        find_query_r[q] <= enter_query_r;
        find_node_r[q]  <= enter_u_r;
        find_other_r[q] <= enter_v_r;
        find_slot_r[q]  <= enter_slot_r;
      end else if (i_leave) begin
        find_lane_r[q]  <= find_lane_r[src];
        find_query_r[q] <= find_query_r[src];
        find_node_r[q]  <= find_node_r[src];
        find_other_r[q] <= find_other_r[src];
        find_slot_r[q]  <= find_slot_r[src];
      end
      for (int e = 0; e < ENDS; e++) begin
        if (take_slot[q]) begin
          end_live_r[q*ENDS+e]   <= new_live[e];
          end_own_r[q*ENDS+e]    <= new_own[e];
          end_start_r[q*ENDS+e]  <= new_start[e];
          end_ptr_r[q*ENDS+e]    <= new_start[e];
          end_next_r[q*ENDS+e]   <= new_start[e];
          end_hop_r[q*ENDS+e]    <= 1'b0;
          end_deep_r[q*ENDS+e]   <= 1'b0;
          end_root_r[q*ENDS+e]   <= new_root[e];
          end_stamp_r[q*ENDS+e]  <= new_stamp[e];
          end_walked_r[q*ENDS+e] <= new_walked[e];
          end_leader_r[q*ENDS+e] <= new_leader[e];
        end else begin
          end_live_r[q*ENDS+e]   <= end_live_r[src*ENDS+e];
          end_own_r[q*ENDS+e]    <= end_own_r[src*ENDS+e];
          end_start_r[q*ENDS+e]  <= end_start_r[src*ENDS+e];
          end_ptr_r[q*ENDS+e]    <= step_ptr[src*ENDS+e];
          end_hop_r[q*ENDS+e]    <= step_hop[src*ENDS+e];
          end_deep_r[q*ENDS+e]   <= step_deep[src*ENDS+e];
          end_bank_r[q*ENDS+e]   <= step_bank[src*ENDS+e];
          end_port_r[q*ENDS+e]   <= step_port[src*ENDS+e];
          end_data_r[q*ENDS+e]   <= step_data[src*ENDS+e];
          end_stale_r[q*ENDS+e]  <= step_stale[src*ENDS+e];
          end_last_r[q*ENDS+e]   <= step_last[src*ENDS+e];
          end_edge_r[q*ENDS+e]   <= step_edge[src*ENDS+e];
          end_next_r[q*ENDS+e]   <= step_next[src*ENDS+e];
          end_root_r[q*ENDS+e]   <= step_root[src*ENDS+e];
          end_stamp_r[q*ENDS+e]  <= step_stamp[src*ENDS+e];
          end_walked_r[q*ENDS+e] <= step_walked[src*ENDS+e];
          end_leader_r[q*ENDS+e] <= end_leader_r[src*ENDS+e];
        end
      end
    end
  end

  // Compress a deep path in the next cycle, when the ports are free
  // The root written may lose a union in the meantime, which only leaves the path one step
  // longer, because the start node is no longer a root and no union writes it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      compress_valid_r <= '0;
    end else begin
      compress_valid_r <= compress_next;
    end
  end

  // Drop a compression of a word with a buffered write or an earlier compression, and rank the
  // others on their banks, a cycle ahead
  // Writes that wait in the next cycle waited in this one, or are fresh and cannot be granted then.
  always_comb begin
    for (int e = 0; e < WALKS; e++) begin
      logic blocked;
      blocked = i_maintenance;
      for (int w = 0; w < HELD; w++) begin
        if (i_write_wait[w] && i_write_addr[w] == end_start_r[e]) begin
          blocked = 1'b1;
        end
      end
      for (int j = 0; j < e; j++) begin
        if (compress_want[j] && end_start_r[j] == end_start_r[e]) begin
          blocked = 1'b1;
        end
      end
      compress_next[e] = compress_want[e] && !blocked;
    end
    compress_rank_next = '0;
    for (int b = 0; b < BANKS; b++) begin
      logic [WALKS-1:0] on_bank;
      logic [WALKS-1:0] one_before;
      logic [WALKS-1:0] two_before;
      for (int e = 0; e < WALKS; e++) begin
        on_bank[e] = compress_next[e] && end_start_r[e][BANK_W-1:0] == BANK_W'(b);
      end
      one_before = '0;
      two_before = '0;
      for (int e = 1; e < WALKS; e++) begin
        one_before[e] = one_before[e-1] | on_bank[e-1];
        two_before[e] = two_before[e-1] | (on_bank[e-1] & one_before[e-1]);
      end
      for (int e = 0; e < WALKS; e++) begin
        if (end_start_r[e][BANK_W-1:0] == BANK_W'(b)) begin
          compress_rank_next[e] = {two_before[e], one_before[e] && !two_before[e]};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    compress_rank_r <= compress_rank_next;
  end

  always_ff @(posedge i_clk) begin
    compress_addr_r <= end_start_r;
    for (int e = 0; e < WALKS; e++) begin
      compress_root_r[e] <= end_root_final[e].addr;
    end
  end

  always_comb begin
    for (int e = 0; e < WALKS; e++) begin
      o_compress_data[e] = default_entry(compress_root_r[e], i_epoch);
      o_walk_valid[e]    = find_valid_r[e/ENDS] && end_walked_r[e];
      o_walk_stamp[e]    = end_stamp_r[e];
    end
  end
  assign o_compress_valid = compress_valid_r;
  assign o_compress_rank  = compress_rank_r;
  assign o_compress_addr  = compress_addr_r;

  // Oldest request
  assign o_head_lane      = find_lane_r[0];
  assign o_head_query     = find_query_r[0];
  assign o_head_node      = find_node_r[0];
  assign o_head_other     = find_other_r[0];
  assign o_head_slot      = find_slot_r[0];

  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      o_head_root_addr[e]   = end_root_r[e].addr;
      o_head_root_size[e]   = end_root_r[e].size;
      o_head_root_parity[e] = end_root_r[e].parity;
      o_head_root_capped[e] = end_root_r[e].capped;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_slots_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((find_valid_r + 1'b1) & find_valid_r) == '0)
  else $error("root table find slots are not packed from slot 0");

  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_take |-> o_room)
  else $error("root table find stage took a request without a free slot");

  a_leave_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_leave |-> o_head_done)
  else $error("root table find stage let a request leave before its roots were found");

  logic shares_own_request;
  logic walks_in_slots;
  logic copies_own_walks;

  always_comb begin
    shares_own_request = 1'b1;
    walks_in_slots     = 1'b1;
    for (int walk = 0; walk < WALKS; walk++) begin
      int leader;
      leader = (walk / ENDS) * ENDS + int'(end_leader_r[walk]);
      if (end_state_r[walk] == END_SHARE && !(find_valid_r[walk/ENDS] && leader < walk
          && end_live_r[leader] && end_start_r[leader] == end_start_r[walk])) begin
        shares_own_request = 1'b0;
      end
      if (end_state_r[walk] != END_DONE && !find_valid_r[walk/ENDS]) begin
        walks_in_slots = 1'b0;
      end
    end
    copies_own_walks = 1'b1;
    for (int side = 0; side < ENDS; side++) begin
      if (new_copy[side] && !(find_valid_r[int'(new_source[side])/ENDS]
          && end_state_r[new_source[side]] == END_DONE && end_own_r[new_source[side]])) begin
        copies_own_walks = 1'b0;
      end
    end
  end

  a_share_in_find :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      shares_own_request && (!enter || copies_own_walks))
  else $error("root table end shares a walk that is not in the find stage");

  logic checks_registered;

  always_comb begin
    checks_registered = 1'b1;
    for (int walk = 0; walk < WALKS; walk++) begin
      if (find_valid_r[walk/ENDS] && end_state_r[walk] == END_READ
          && end_next_r[walk] != end_ptr_r[walk]) begin
        checks_registered = 1'b0;
      end
      if (find_valid_r[walk/ENDS] && end_state_r[walk] == END_CHECK
          && (end_next_r[walk] != end_stored[walk].parent
          || end_edge_r[walk] != (end_entry[walk].parent == BOUNDARY)
          || end_last_r[walk] != (end_entry[walk].parent == end_ptr_r[walk]
          || end_entry[walk].parent == BOUNDARY))) begin
        checks_registered = 1'b0;
      end
    end
  end

  a_checks_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) checks_registered)
  else $error("root table end's registered checks differ from its entry");

  a_walk_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) walks_in_slots)
  else $error("root table end walks in an empty slot");
`endif

endmodule
