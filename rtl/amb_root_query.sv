// Root table activity queries

module amb_root_query
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W;
#(
    parameter  int unsigned              LANES       = amb_pkg::LANES,
    parameter  int unsigned              ADDR_W      = amb_pkg::NODE_W,
    parameter  logic        [ADDR_W-1:0] BOUNDARY    = ADDR_W'(amb_pkg::BOUNDARY_NODE),
    parameter  int unsigned              BANK_ADDR_W = 9,
    parameter  int unsigned              GROUPS      = 8,
    parameter  int unsigned              CACHED      = 4,
    parameter  int unsigned              TAG_W       = EPOCH_W,
    localparam int unsigned              BANKS       = 4,
    localparam int unsigned              BANK_W      = 2,
    localparam int unsigned              PORTS       = 2,
    localparam int unsigned              FINDS       = GROUPS * LANES,
    localparam int unsigned              GROUP_W     = $clog2(GROUPS)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_flush,
    input  logic [TAG_W-1:0]                              i_epoch,
    input  logic                                          i_forget,
    // Query groups
    input  logic                                          i_req_valid,
    output logic                                          o_req_ready,
    input  logic [LANES-1:0]                              i_req_lane,
    input  logic [LANES-1:0][ADDR_W-1:0]                  i_req_u,
    input  logic [LANES-1:0][ADDR_W-1:0]                  i_req_v,
    input  logic [LANES-1:0][SLOT_W-1:0]                  i_req_slot,
    // Bank read ports, free while the union stages are idle
    output logic [BANKS-1:0][ PORTS-1:0]                  o_ram_en,
    output logic [BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] o_ram_word,
    input  logic [BANKS-1:0][ PORTS-1:0][      TAG_W-1:0] i_ram_epoch,
    input  logic [BANKS-1:0][ PORTS-1:0][     ADDR_W-1:0] i_ram_parent,
    input  logic [BANKS-1:0][ PORTS-1:0]                  i_ram_parity,
    input  logic [BANKS-1:0][ PORTS-1:0]                  i_ram_capped,
    // Results in request order
    output logic                                          o_res_valid,
    input  logic                                          i_res_take,
    output logic [LANES-1:0]                              o_res_lane,
    output logic [LANES-1:0][ADDR_W-1:0]                  o_res_node,
    output logic [LANES-1:0][ADDR_W-1:0]                  o_res_other,
    output logic [LANES-1:0][SLOT_W-1:0]                  o_res_slot,
    output logic [LANES-1:0]                              o_res_active,
    output logic [LANES-1:0]                              o_res_capped_odd,
    output logic [LANES-1:0][ADDR_W-1:0]                  o_res_root,
    output logic                                          o_empty
);

  typedef enum logic [1:0] {
    FIND_DONE  = 2'd0,
    FIND_READ  = 2'd1,
    FIND_WAIT  = 2'd2,
    FIND_CHECK = 2'd3
  } find_state_e;

  // Rank each request among the earlier ones on its bank, saturated at two
  function automatic logic [FINDS-1:0][1:0] bank_rank(logic [FINDS-1:0] req,
                                                      logic [FINDS-1:0][BANK_W-1:0] bank);
    logic [FINDS-1:0][1:0] rank;
    logic [FINDS-1:0][1:0] scan;
    logic [FINDS-1:0][1:0] step;
    rank = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < FINDS; i++) begin
        scan[i] = {1'b0, req[i] && bank[i] == BANK_W'(b)};
      end
      for (int span = 1; span < FINDS; span = 2 * span) begin
        step = scan;
        for (int i = span; i < FINDS; i++) begin
          step[i][0] = scan[i][0] | scan[i-span][0];
          step[i][1] = scan[i][1] | scan[i-span][1] | (scan[i][0] & scan[i-span][0]);
        end
        scan = step;
      end
      for (int i = 1; i < FINDS; i++) begin
        if (bank[i] == BANK_W'(b)) begin
          rank[i] = scan[i-1];
        end
      end
    end
    return rank;
  endfunction

  // Groups in flight
  logic        [        GROUPS-1:0]                         group_valid_r;
  logic        [        GROUPS-1:0][ LANES-1:0]             group_lane_r;
  logic        [        GROUPS-1:0][ LANES-1:0][ADDR_W-1:0] group_node_r;
  logic        [        GROUPS-1:0][ LANES-1:0][ADDR_W-1:0] group_other_r;
  logic        [        GROUPS-1:0][ LANES-1:0][SLOT_W-1:0] group_slot_r;
  logic        [       GROUP_W-1:0]                         head_r;
  logic        [       GROUP_W-1:0]                         tail_r;
  logic                                                     accept;

  // Finds, one per lane of every group
  find_state_e [         FINDS-1:0]                         find_state_r;
  logic        [         FINDS-1:0][ADDR_W-1:0]             find_ptr_r;
  logic        [         FINDS-1:0][BANK_W-1:0]             find_bank_r;
  logic        [         FINDS-1:0]                         find_port_r;
  logic        [         FINDS-1:0][ADDR_W-1:0]             find_parent_r;
  logic        [         FINDS-1:0]                         find_parity_r;
  logic        [         FINDS-1:0]                         find_capped_r;
  logic        [         FINDS-1:0][ADDR_W-1:0]             find_root_r;
  logic        [         FINDS-1:0]                         find_active_r;
  logic        [         FINDS-1:0]                         find_capped_odd_r;
  logic        [         FINDS-1:0][ADDR_W-1:0]             find_parent;
  logic        [         FINDS-1:0]                         find_parity;
  logic        [         FINDS-1:0]                         find_capped;
  logic        [         FINDS-1:0]                         find_live;
  logic        [         FINDS-1:0]                         find_found;
  logic        [         FINDS-1:0]                         read_req;
  logic        [         FINDS-1:0]                         find_hit;
  logic        [         FINDS-1:0]                         find_hit_active;
  logic        [         FINDS-1:0]                         find_hit_capped_odd;
  logic        [         FINDS-1:0][ADDR_W-1:0]             read_addr;
  logic        [         FINDS-1:0][ADDR_W-1:0]             found_root;
  logic        [         FINDS-1:0]                         found_active;
  logic        [         FINDS-1:0]                         found_capped_odd;
  logic        [         FINDS-1:0]                         find_done;
  logic        [         FINDS-1:0][ADDR_W-1:0]             done_root;
  logic        [         FINDS-1:0]                         done_active;
  logic        [         FINDS-1:0]                         done_capped_odd;
  logic        [         FINDS-1:0][BANK_W-1:0]             read_bank;
  logic        [         FINDS-1:0][       1:0]             read_rank;
  logic        [         FINDS-1:0]                         read_grant;
  logic        [         FINDS-1:0]                         read_port;

  // Roots found since the last union, with their activity
  logic        [        CACHED-1:0]                         cache_valid_r;
  logic        [        CACHED-1:0][ADDR_W-1:0]             cache_root_r;
  logic        [        CACHED-1:0]                         cache_active_r;
  logic        [        CACHED-1:0]                         cache_capped_odd_r;
  logic        [$clog2(CACHED)-1:0]                         cache_next_r;
  logic                                                     cache_fill;
  logic        [        ADDR_W-1:0]                         cache_fill_root;
  logic                                                     cache_fill_active;
  logic                                                     cache_fill_capped_odd;

  assign o_req_ready = !group_valid_r[tail_r];
  assign accept      = i_req_valid && o_req_ready;
  assign o_empty     = group_valid_r == '0;

  // Check the entries read
  always_comb begin
    for (int f = 0; f < FINDS; f++) begin
      find_live[f]           = group_valid_r[f/LANES];
      find_parent[f]         = find_parent_r[f];
      find_parity[f]         = find_parity_r[f];
      find_capped[f]         = find_capped_r[f];
      find_hit[f]            = 1'b0;
      find_hit_active[f]     = 1'b0;
      find_hit_capped_odd[f] = 1'b0;
      for (int c = 0; c < CACHED; c++) begin
        if (cache_valid_r[c] && cache_root_r[c] == find_parent[f]) begin
          find_hit[f]            = 1'b1;
          find_hit_active[f]     = cache_active_r[c];
          find_hit_capped_odd[f] = cache_capped_odd_r[c];
        end
      end
      find_found[f] = find_live[f] && (find_state_r[f] == FIND_CHECK)
          && (find_parent[f] == find_ptr_r[f] || find_parent[f] == BOUNDARY || find_hit[f]);
      read_req[f] = find_live[f] && ((find_state_r[f] == FIND_READ)
          || (find_state_r[f] == FIND_CHECK && !find_found[f]));
      read_addr[f] = (find_state_r[f] == FIND_READ) ? find_ptr_r[f] : find_parent[f];
      read_bank[f] = read_addr[f][BANK_W-1:0];

      // Root and activity where the find ends: at the node itself, at B, or at a cached root
      found_root[f] = find_parent[f];
      found_active[f] = find_hit_active[f];
      found_capped_odd[f] = find_hit_capped_odd[f];
      if (find_parent[f] == find_ptr_r[f]) begin
        found_active[f]     = find_parity[f] && !find_capped[f];
        found_capped_odd[f] = find_parity[f] && find_capped[f];
      end else if (find_parent[f] == BOUNDARY) begin
        found_active[f]     = 1'b0;
        found_capped_odd[f] = 1'b0;
      end

      // Pass a root found in this cycle straight to the result, which saves a cycle of latency
      find_done[f]       = (find_state_r[f] == FIND_DONE) || find_found[f];
      done_root[f]       = find_found[f] ? found_root[f] : find_root_r[f];
      done_active[f]     = find_found[f] ? found_active[f] : find_active_r[f];
      done_capped_odd[f] = find_found[f] ? found_capped_odd[f] : find_capped_odd_r[f];
    end
  end

  // Allocate the bank ports in find order
  assign read_rank = bank_rank(read_req, read_bank);

  always_comb begin
    o_ram_en   = '0;
    o_ram_word = '0;
    for (int f = 0; f < FINDS; f++) begin
      read_grant[f] = read_req[f] && !read_rank[f][1];
      read_port[f]  = read_rank[f][0];
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int f = 0; f < FINDS; f++) begin
          if (read_grant[f] && read_bank[f] == BANK_W'(b) && read_port[f] == p[0]) begin
            o_ram_en[b][p]   = 1'b1;
            o_ram_word[b][p] = o_ram_word[b][p] | BANK_ADDR_W'(read_addr[f] >> BANK_W);
          end
        end
      end
    end
  end

  // Advance the finds
  // A flush leaves the finds as they are, because it empties their groups, which masks them until
  // a new group starts them. This keeps the flush, which comes from the decoder's ports, off the
  // find states.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FINDS; f++) begin
        find_state_r[f] <= FIND_DONE;
      end
    end else begin
      for (int f = 0; f < FINDS; f++) begin
        if (accept && f / LANES == int'(tail_r)) begin
          find_state_r[f] <= (i_req_lane[f%LANES] && i_req_u[f%LANES] != BOUNDARY)
              ? FIND_READ : FIND_DONE;
        end else begin
          case (find_state_r[f])
            FIND_READ: begin
              if (read_grant[f]) begin
                find_state_r[f] <= FIND_WAIT;
              end
            end
            FIND_WAIT: find_state_r[f] <= FIND_CHECK;
            FIND_CHECK: begin
              if (find_found[f]) begin
                find_state_r[f] <= FIND_DONE;
              end else if (read_grant[f]) begin
                find_state_r[f] <= FIND_WAIT;
              end else begin
                find_state_r[f] <= FIND_READ;
              end
            end
            default:   ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FINDS; f++) begin
      if (accept && f / LANES == int'(tail_r)) begin
        find_ptr_r[f]        <= i_req_u[f%LANES];
        find_root_r[f]       <= i_req_u[f%LANES];
        find_active_r[f]     <= 1'b0;
        find_capped_odd_r[f] <= 1'b0;
      end else begin
        if (find_state_r[f] == FIND_CHECK && !find_found[f]) begin
          find_ptr_r[f] <= find_parent[f];
        end
        if (find_found[f]) begin
          find_root_r[f]       <= found_root[f];
          find_active_r[f]     <= found_active[f];
          find_capped_odd_r[f] <= found_capped_odd[f];
        end
      end
      if (read_grant[f]) begin
        find_bank_r[f] <= read_bank[f];
        find_port_r[f] <= read_port[f];
      end
      // Replace a stale entry by a root of its own as it is registered, which keeps the tag
      // compare off the paths into the banks
      if (find_state_r[f] == FIND_WAIT) begin
        if (i_ram_epoch[find_bank_r[f]][find_port_r[f]] != i_epoch) begin
          find_parent_r[f] <= find_ptr_r[f];
          find_parity_r[f] <= 1'b0;
          find_capped_r[f] <= 1'b0;
        end else begin
          find_parent_r[f] <= i_ram_parent[find_bank_r[f]][find_port_r[f]];
          find_parity_r[f] <= i_ram_parity[find_bank_r[f]][find_port_r[f]];
          find_capped_r[f] <= i_ram_capped[find_bank_r[f]][find_port_r[f]];
        end
      end
    end
  end

  // Remember one new root a cycle
  // Activity is fixed between unions, so the cache is dropped at every union and load write.
  always_comb begin
    cache_fill            = 1'b0;
    cache_fill_root       = '0;
    cache_fill_active     = 1'b0;
    cache_fill_capped_odd = 1'b0;
    for (int f = FINDS - 1; f >= 0; f--) begin
      if (find_found[f] && find_parent[f] == find_ptr_r[f] && !find_hit[f]) begin
        cache_fill            = 1'b1;
        cache_fill_root       = find_ptr_r[f];
        cache_fill_active     = find_parity[f] && !find_capped[f];
        cache_fill_capped_odd = find_parity[f] && find_capped[f];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_forget) begin
      cache_valid_r <= '0;
      cache_next_r  <= '0;
    end else if (cache_fill) begin
      cache_valid_r[cache_next_r] <= 1'b1;
      cache_next_r                <= cache_next_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cache_fill) begin
      cache_root_r[cache_next_r]       <= cache_fill_root;
      cache_active_r[cache_next_r]     <= cache_fill_active;
      cache_capped_odd_r[cache_next_r] <= cache_fill_capped_odd;
    end
  end

  // Keep the groups in request order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      group_valid_r <= '0;
      head_r        <= '0;
      tail_r        <= '0;
    end else begin
      if (accept) begin
        group_valid_r[tail_r] <= 1'b1;
        tail_r                <= tail_r + 1'b1;
      end
      if (o_res_valid && i_res_take) begin
        group_valid_r[head_r] <= 1'b0;
        head_r                <= head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      group_lane_r[tail_r]  <= i_req_lane;
      group_node_r[tail_r]  <= i_req_u;
      group_other_r[tail_r] <= i_req_v;
      group_slot_r[tail_r]  <= i_req_slot;
    end
  end

  // Present the oldest group once every lane has its root
  always_comb begin
    o_res_valid = group_valid_r[head_r];
    for (int lane = 0; lane < LANES; lane++) begin
      if (!find_done[int'(head_r)*LANES+lane]) begin
        o_res_valid = 1'b0;
      end
      o_res_root[lane]       = done_root[int'(head_r)*LANES+lane];
      o_res_active[lane]     = done_active[int'(head_r)*LANES+lane];
      o_res_capped_odd[lane] = done_capped_odd[int'(head_r)*LANES+lane];
    end
    o_res_lane  = group_lane_r[head_r];
    o_res_node  = group_node_r[head_r];
    o_res_other = group_other_r[head_r];
    o_res_slot  = group_slot_r[head_r];
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (GROUPS == 2 ** GROUP_W && CACHED == 2 ** $clog2(CACHED))
    else $error("query groups and cached roots must be powers of two");
  end

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_take |-> o_res_valid)
  else $error("query result taken before it was ready");
`endif

endmodule
