// Growth engine read stage

module amb_grow_read
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W, amb_pkg::SLOT_COUNT;
  import amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_BOUND, amb_pkg::SLOT_DOWN, amb_pkg::SLOT_UP;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::COUNT_W;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::geom_shape_t;
  import amb_pkg::node_entry_t, amb_pkg::NODE_ENTRY_W, amb_pkg::cal_row_t;
#(
    parameter  stab_type_e  TYPE    = TYPE_X,
    parameter  int unsigned LANES   = amb_pkg::LANES,
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned ISSUE   = 2,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned SCAN_W  = 4,
    localparam int unsigned LANE_W  = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int unsigned BANKS   = 4,
    localparam int unsigned PORTS   = 2,
    localparam int unsigned BANK_W  = 2,
    localparam int unsigned READS   = SLOT_COUNT + 1,
    localparam int unsigned ENTRY_W = NODE_ENTRY_W
) (
    input  logic                                                                  i_clk,
    input  logic                                                                  i_rst_n,
    input  logic                                                                  i_flush,
    // Scan state
    input  geom_shape_t                                                           i_geom,
    input  logic        [   LAYER_W-1:0]                                          i_first_layer,
    input  logic        [   LAYER_W-1:0]                                          i_top_layer,
    input  logic                                                                  i_bottom_open,
    input  logic                                                                  i_top_open,
    input  logic        [MAX_LAYERS-1:0][ ANC_SLOTS-1:0]                          i_front,
    input  logic                                                                  i_scan_start,
    // Group offer
    input  logic                                                                  i_group_valid,
    output logic                                                                  o_group_take,
    input  logic        [   LAYER_W-1:0]                                          i_group_row,
    input  logic        [     LANES-1:0]                                          i_group_lane,
    input  logic        [     LANES-1:0][     ANC_W-1:0]                          i_group_anc,
    input  cal_row_t    [     LANES-1:0]                                          i_group_weight,
    input  logic                                                                  i_group_zero,
    input  logic                                                                  i_group_limit,
    input  logic                                                                  i_group_grow,
    input  logic                                                                  i_group_first,
    // Node store reads, oldest group first
    output logic        [     ISSUE-1:0]                                          o_read_valid,
    output logic        [     ISSUE-1:0][     LANES-1:0][  READS-1:0]             o_read_need,
    output logic        [     ISSUE-1:0][     LANES-1:0][  READS-1:0][NODE_W-1:0] o_read_node,
    input  logic        [     ISSUE-1:0][     LANES-1:0][  READS-1:0]             i_read_grant,
    input  logic        [     ISSUE-1:0][     LANES-1:0][  READS-1:0][BANK_W-1:0] i_read_bank,
    input  logic        [     ISSUE-1:0][     LANES-1:0][  READS-1:0]             i_read_port,
    input  logic        [     BANKS-1:0][     PORTS-1:0][ENTRY_W-1:0]             i_acc_rdata,
    // Group in the write stage
    input  logic                                                                  i_post_valid,
    input  logic                                                                  i_post_free,
    input  logic        [   INDEX_W-1:0]                                          i_post_index,
    input  logic                                                                  i_post_writes,
    input  logic        [     LANES-1:0]                                          i_post_lane,
    input  logic        [     LANES-1:0][    NODE_W-1:0]                          i_post_node,
    input  logic        [     LANES-1:0][SLOT_COUNT-1:0]                          i_post_edge,
    input  logic        [     LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0]             i_post_other,
    input  node_entry_t [     LANES-1:0]                                          i_post_entry,
    // Oldest group to the write stage
    output logic                                                                  o_advance,
    output logic                                                                  o_idle,
    output logic        [   INDEX_W-1:0]                                          o_index,
    output logic        [    SCAN_W-1:0]                                          o_scan,
    output logic                                                                  o_zero,
    output logic                                                                  o_limit,
    output logic                                                                  o_first,
    output logic        [   LAYER_W-1:0]                                          o_row,
    output logic        [     LANES-1:0]                                          o_lane,
    output logic        [     LANES-1:0][    NODE_W-1:0]                          o_node,
    output cal_row_t    [     LANES-1:0]                                          o_weight,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]                          o_exists,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]                          o_boundary,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]                          o_front,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]                          o_below,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]                          o_peer,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0]             o_other,
    output node_entry_t [     LANES-1:0]                                          o_own,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0][COUNT_W-1:0]             o_far_count,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]                          o_far_fused
);

  localparam int unsigned OWN = SLOT_COUNT;

  function automatic int opposite(int slot);
    if (slot < SPACE_SLOTS) begin
      return SPACE_SLOTS - 1 - slot;
    end
    return (slot == int'(SLOT_DOWN)) ? int'(SLOT_UP) : int'(SLOT_DOWN);
  endfunction

  // Slots of the offered group
  logic        [  LANES-1:0][SLOT_COUNT-1:0]                              slot_exists;
  logic        [  LANES-1:0][SLOT_COUNT-1:0]                              slot_boundary;
  logic        [  LANES-1:0][SLOT_COUNT-1:0]                              slot_front;
  logic        [  LANES-1:0][SLOT_COUNT-1:0]                              slot_below;
  logic        [  LANES-1:0][SLOT_COUNT-1:0][    NODE_W-1:0]              slot_node;
  logic        [  LANES-1:0][SLOT_COUNT-1:0][     LANES-1:0]              slot_peer;
  logic        [  LANES-1:0][     READS-1:0]                              read_want;

  // Forwarding found at the take
  logic        [  LANES-1:0][     READS-1:0]                              take_forward;
  logic        [  LANES-1:0][     READS-1:0][   INDEX_W-1:0]              take_source;
  logic        [  LANES-1:0][     READS-1:0][    LANE_W-1:0]              take_source_lane;
  logic                                                                   take;

  // Ring of groups in flight, oldest at the head
  logic        [INDEX_W-1:0]                                              head_r;
  logic        [INDEX_W-1:0]                                              tail_r;
  logic        [  INDEX_W:0]                                              count_r;
  logic        [  DEPTH-1:0]                                              live;
  logic        [  DEPTH-1:0][   INDEX_W-1:0]                              age;
  logic        [ SCAN_W-1:0]                                              scan_r;
  logic        [  DEPTH-1:0][    SCAN_W-1:0]                              entry_scan_r;
  logic        [  DEPTH-1:0]                                              entry_zero_r;
  logic        [  DEPTH-1:0]                                              entry_limit_r;
  logic        [  DEPTH-1:0]                                              entry_first_r;
  logic        [  DEPTH-1:0]                                              entry_grow_r;
  logic        [  DEPTH-1:0][   LAYER_W-1:0]                              entry_row_r;
  logic        [  DEPTH-1:0][     LANES-1:0]                              entry_lane_r;
  logic        [  DEPTH-1:0][     LANES-1:0][     ANC_W-1:0]              entry_anc_r;
  cal_row_t    [  DEPTH-1:0][     LANES-1:0]                              entry_weight_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0]              entry_exists_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0]              entry_boundary_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0]              entry_front_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0]              entry_below_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0]              entry_peer_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] entry_other_r;
  logic        [  DEPTH-1:0][     LANES-1:0][     READS-1:0]              need_r;
  logic        [  DEPTH-1:0][     LANES-1:0][     READS-1:0]              forward_r;
  logic        [  DEPTH-1:0][     LANES-1:0][     READS-1:0][INDEX_W-1:0] source_r;
  logic        [  DEPTH-1:0][     LANES-1:0][     READS-1:0][ LANE_W-1:0] source_lane_r;
  node_entry_t [  DEPTH-1:0][     LANES-1:0]                              own_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0][COUNT_W-1:0] far_count_r;
  logic        [  DEPTH-1:0][     LANES-1:0][SLOT_COUNT-1:0]              far_fused_r;

  // Read issue and return
  logic        [INDEX_W-1:0]                                              issue_r;
  logic        [  ISSUE-1:0]                                              issue_valid;
  logic        [  ISSUE-1:0]                                              issue_done;
  logic        [  INDEX_W:0]                                              issue_step;
  logic        [  ISSUE-1:0][   INDEX_W-1:0]                              issue_entry;
  logic        [  ISSUE-1:0][     LANES-1:0][     READS-1:0]              wait_r;
  logic        [  ISSUE-1:0][   INDEX_W-1:0]                              wait_entry_r;
  logic        [  ISSUE-1:0][     LANES-1:0][     READS-1:0][ BANK_W-1:0] wait_bank_r;
  logic        [  ISSUE-1:0][     LANES-1:0][     READS-1:0]              wait_port_r;
  logic        [  DEPTH-1:0][     LANES-1:0][     READS-1:0]              forward_hit;
  node_entry_t [  ISSUE-1:0][     LANES-1:0][     READS-1:0]              return_word;
  node_entry_t [  DEPTH-1:0][     LANES-1:0][     READS-1:0]              forward_word;

  // Oldest group
  logic                                                                   head_waits;
  logic                                                                   complete;

  amb_grow_slots #(
      .TYPE (TYPE),
      .LANES(LANES)
  ) u_slots (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_shape      (i_geom),
      .i_grow       (i_group_grow),
      .i_limit      (i_group_limit),
      .i_first_pass (i_group_first),
      .i_first_layer(i_first_layer),
      .i_top_layer  (i_top_layer),
      .i_bottom_open(i_bottom_open),
      .i_top_open   (i_top_open),
      .i_front      (i_front),
      .i_row        (i_group_row),
      .i_lane       (i_group_valid ? i_group_lane : '0),
      .i_anc        (i_group_anc),
      .o_exists     (slot_exists),
      .o_boundary   (slot_boundary),
      .o_front      (slot_front),
      .o_below      (slot_below),
      .o_node       (slot_node),
      .o_peer       (slot_peer),
      .o_read_want  (read_want)
  );

  // Age of every entry from the head
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      age[e]  = INDEX_W'(e) - head_r;
      live[e] = {1'b0, age[e]} < count_r;
    end
  end

  assign take         = i_group_valid && count_r != (INDEX_W + 1)'(DEPTH);
  assign o_group_take = take;

  // Find every read of the offered group whose node a group in flight will write
  // The far end is found from the writer's own far ends, which keeps the geometry of the offered
  // group off the path. A writer that leaves the write stage in this cycle has written, so the node
  // store read that follows sees its entry. Younger writers take precedence.
  // The control part changes phase only once the pipeline is idle, so every writer in flight is
  // an older group of the same growth scan. Such a writer is a grower below the reader, never the
  // reader's own node or the far end of its slot above, so those reads are not compared
  // (a_own_not_in_flight, a_above_not_in_flight).
  always_comb begin
    logic hit;
    hit              = 1'b0;
    take_forward     = '0;
    take_source      = '0;
    take_source_lane = '0;
    for (int source = 0; source <= DEPTH; source++) begin
      logic                                           writes;
      logic [INDEX_W-1:0]                             index;
      logic [  LANES-1:0]                             lane;
      logic [  LANES-1:0][SLOT_COUNT-1:0]             linked;
      logic [  LANES-1:0][SLOT_COUNT-1:0][NODE_W-1:0] other;
      if (source == 0) begin
        writes = i_post_valid && !i_post_free && i_post_writes;
        index  = i_post_index;
        lane   = i_post_lane;
        linked = i_post_edge;
        other  = i_post_other;
      end else begin
        index  = head_r + INDEX_W'(source - 1);
        writes = live[index] && entry_grow_r[index];
        lane   = entry_lane_r[index];
        linked = entry_exists_r[index] & ~entry_boundary_r[index];
        other  = entry_other_r[index];
      end
      for (int lane_own = 0; lane_own < LANES; lane_own++) begin
        logic [NODE_W-1:0] own_node;
        own_node = {i_group_row, i_group_anc[lane_own]};
        for (int p = 0; p < LANES; p++) begin
          if (i_group_valid && writes && lane[p]) begin
            for (int k = 0; k < READS; k++) begin
              if (k == OWN || k == int'(SLOT_BOUND) || k == int'(SLOT_UP)) begin
                hit = 1'b0;
              end else begin
                hit = linked[p][opposite(k)] && other[p][opposite(k)] == own_node;
              end
              if (hit && read_want[lane_own][k]) begin
                take_forward[lane_own][k]     = 1'b1;
                take_source[lane_own][k]      = index;
                take_source_lane[lane_own][k] = LANE_W'(p);
              end
            end
          end
        end
      end
    end
  end

  // Issue from the oldest groups that may have reads left, which share the ports in age order
  // Every entry with reads left is in flight, so the pointer selects without a search.
  always_comb begin
    for (int i = 0; i < ISSUE; i++) begin
      issue_entry[i] = issue_r + INDEX_W'(i);
      issue_valid[i] = live[issue_entry[i]];
      issue_done[i]  = (need_r[issue_entry[i]] & ~i_read_grant[i]) == '0;
    end
    issue_step = '0;
    for (int i = ISSUE - 1; i >= 0; i--) begin
      if (issue_valid[i] && issue_done[i]) begin
        issue_step = issue_step + 1'b1;
      end else begin
        issue_step = '0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ISSUE; i++) begin
      o_read_valid[i] = issue_valid[i];
      o_read_need[i]  = need_r[issue_entry[i]];
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          o_read_node[i][lane][k] = (k == OWN) ?
              {entry_row_r[issue_entry[i]], entry_anc_r[issue_entry[i]][lane]} :
              entry_other_r[issue_entry[i]][lane][k%SLOT_COUNT];
        end
      end
    end
  end

  // Forwards that the write stage serves in this cycle
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          forward_hit[e][lane][k] = forward_r[e][lane][k] && i_post_valid
              && i_post_index == source_r[e][lane][k];
        end
      end
    end
  end

  // Ring control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r    <= '0;
      tail_r    <= '0;
      issue_r   <= '0;
      count_r   <= '0;
      need_r    <= '0;
      forward_r <= '0;
      wait_r    <= '0;
      scan_r    <= '0;
    end else begin
      if (take) begin
        tail_r <= tail_r + 1'b1;
      end
      if (o_advance) begin
        head_r <= head_r + 1'b1;
      end
      issue_r <= issue_r + INDEX_W'(issue_step);
      count_r <= count_r + (INDEX_W + 1)'(take) - (INDEX_W + 1)'(o_advance);
      if (i_scan_start) begin
        scan_r <= scan_r + 1'b1;
      end
      forward_r <= forward_r & ~forward_hit;
      for (int i = 0; i < ISSUE; i++) begin
        if (issue_valid[i]) begin
          need_r[issue_entry[i]] <= need_r[issue_entry[i]] & ~i_read_grant[i];
        end
        wait_r[i] <= issue_valid[i] ? i_read_grant[i] : '0;
      end
      if (take) begin
        need_r[tail_r]    <= read_want & ~take_forward;
        forward_r[tail_r] <= take_forward;
      end
    end
  end

  // Group fields at the take
  always_ff @(posedge i_clk) begin
    if (take) begin
      entry_scan_r[tail_r]     <= scan_r;
      entry_zero_r[tail_r]     <= i_group_zero;
      entry_limit_r[tail_r]    <= i_group_limit;
      entry_first_r[tail_r]    <= i_group_first;
      entry_grow_r[tail_r]     <= i_group_grow;
      entry_row_r[tail_r]      <= i_group_row;
      entry_lane_r[tail_r]     <= i_group_lane;
      entry_anc_r[tail_r]      <= i_group_anc;
      entry_exists_r[tail_r]   <= slot_exists;
      entry_boundary_r[tail_r] <= slot_boundary;
      entry_front_r[tail_r]    <= slot_front;
      entry_below_r[tail_r]    <= slot_below;
      entry_other_r[tail_r]    <= slot_node;
      source_r[tail_r]         <= take_source;
      source_lane_r[tail_r]    <= take_source_lane;
      for (int lane = 0; lane < LANES; lane++) begin
        entry_weight_r[tail_r][lane] <= i_group_weight[lane];
        for (int s = 0; s < SLOT_COUNT; s++) begin
          entry_peer_r[tail_r][lane][s] <= (slot_peer[lane][s] != '0);
        end
      end
    end
  end

  // Select the returned words and the forwarded entries
  always_comb begin
    for (int i = 0; i < ISSUE; i++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          return_word[i][lane][k] = i_acc_rdata[wait_bank_r[i][lane][k]][wait_port_r[i][lane][k]];
        end
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          forward_word[e][lane][k] = i_post_entry[source_lane_r[e][lane][k]];
        end
      end
    end
  end

  // Capture read data through the bank and port mux, and forwards from the write stage
  // A far end keeps only the count and fused flag of the slot that points back.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ISSUE; i++) begin
      wait_entry_r[i] <= issue_entry[i];
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          if (i_read_grant[i][lane][k]) begin
            wait_bank_r[i][lane][k] <= i_read_bank[i][lane][k];
            wait_port_r[i][lane][k] <= i_read_port[i][lane][k];
          end
          if (wait_r[i][lane][k] && k == OWN) begin
            own_r[wait_entry_r[i]][lane] <= return_word[i][lane][k];
          end else if (wait_r[i][lane][k]) begin
            far_count_r[wait_entry_r[i]][lane][k%SLOT_COUNT] <=
                return_word[i][lane][k].count[opposite(
                k
            )];
            far_fused_r[wait_entry_r[i]][lane][k%SLOT_COUNT] <=
                return_word[i][lane][k].fused[opposite(
                k
            )];
          end
        end
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          if (forward_hit[e][lane][k] && k != OWN) begin
            far_count_r[e][lane][k%SLOT_COUNT] <= forward_word[e][lane][k].count[opposite(k)];
            far_fused_r[e][lane][k%SLOT_COUNT] <= forward_word[e][lane][k].fused[opposite(k)];
          end
        end
      end
    end
  end

  // Oldest group
  always_comb begin
    head_waits = 1'b0;
    for (int i = 0; i < ISSUE; i++) begin
      if (wait_r[i] != '0 && wait_entry_r[i] == head_r) begin
        head_waits = 1'b1;
      end
    end
  end

  assign complete = count_r != '0 && need_r[head_r] == '0 && !head_waits && forward_r[head_r] == '0;
  assign o_advance = complete && i_post_free;
  assign o_idle = (count_r == '0);

  always_comb begin
    o_index    = head_r;
    o_scan     = entry_scan_r[head_r];
    o_zero     = entry_zero_r[head_r];
    o_limit    = entry_limit_r[head_r];
    o_first    = entry_first_r[head_r];
    o_row      = entry_row_r[head_r];
    o_lane     = entry_lane_r[head_r];
    o_weight   = entry_weight_r[head_r];
    o_exists   = entry_exists_r[head_r];
    o_boundary = entry_boundary_r[head_r];
    o_front    = entry_front_r[head_r];
    o_below    = entry_below_r[head_r];
    o_peer     = entry_peer_r[head_r];
    o_other    = entry_other_r[head_r];
    for (int lane = 0; lane < LANES; lane++) begin
      o_node[lane] = {entry_row_r[head_r], entry_anc_r[head_r][lane]};
      o_own[lane]  = own_r[head_r][lane];
      for (int s = 0; s < SLOT_COUNT; s++) begin
        o_far_count[lane][s] = far_count_r[head_r][lane][s];
        o_far_fused[lane][s] = far_fused_r[head_r][lane][s];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [ISSUE-1:0] read_in_flight;
  logic [DEPTH-1:0] forward_orphan;
  logic [DEPTH-1:0] forward_wrong;

  // Node store reads against every write still in flight ahead of the reading group
  always_comb begin
    read_in_flight = '0;
    for (int i = 0; i < ISSUE; i++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          if (issue_valid[i] && i_read_grant[i][lane][k]) begin
            for (int p = 0; p < LANES; p++) begin
              if (i_post_valid && i_post_writes && i_post_lane[p]
                  && i_post_node[p] == o_read_node[i][lane][k]) begin
                read_in_flight[i] = 1'b1;
              end
              for (int e = 0; e < DEPTH; e++) begin
                if (live[e] && age[e] < age[issue_entry[i]] && entry_grow_r[e] && entry_lane_r[e][p]
                    && {entry_row_r[e], entry_anc_r[e][p]} == o_read_node[i][lane][k]) begin
                  read_in_flight[i] = 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  // Every pending forward names an older group that is still in flight
  always_comb begin
    forward_orphan = '0;
    forward_wrong  = '0;
    for (int e = 0; e < DEPTH; e++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          logic [INDEX_W-1:0] source;
          logic [ NODE_W-1:0] address;
          source = source_r[e][lane][k];
          address = (k == OWN) ? {entry_row_r[e], entry_anc_r[e][lane]} :
              entry_other_r[e][lane][k%SLOT_COUNT];
          if (live[e] && forward_r[e][lane][k] && !(i_post_valid && i_post_index == source)
              && !(live[source] && age[source] < age[e] && entry_grow_r[source])) begin
            forward_orphan[e] = 1'b1;
          end
          if (live[e] && forward_hit[e][lane][k]
              && (!i_post_writes || i_post_node[source_lane_r[e][lane][k]] != address)) begin
            forward_wrong[e] = 1'b1;
          end
        end
      end
    end
  end

  // Reads that no writer in flight can serve while groups of one growth scan alone are in flight
  logic own_in_flight;
  logic above_in_flight;
  logic kinds_mixed;

  always_comb begin
    own_in_flight   = 1'b0;
    above_in_flight = 1'b0;
    for (int source = 0; source <= DEPTH; source++) begin
      logic                                         writes;
      logic [LANES-1:0]                             lane;
      logic [LANES-1:0][    NODE_W-1:0]             node;
      logic [LANES-1:0][SLOT_COUNT-1:0]             linked;
      logic [LANES-1:0][SLOT_COUNT-1:0][NODE_W-1:0] other;
      if (source == 0) begin
        writes = i_post_valid && !i_post_free && i_post_writes;
        lane   = i_post_lane;
        node   = i_post_node;
        linked = i_post_edge;
        other  = i_post_other;
      end else begin
        logic [INDEX_W-1:0] index;
        index  = head_r + INDEX_W'(source - 1);
        writes = live[index] && entry_grow_r[index];
        lane   = entry_lane_r[index];
        for (int p = 0; p < LANES; p++) begin
          node[p] = {entry_row_r[index], entry_anc_r[index][p]};
        end
        linked = entry_exists_r[index] & ~entry_boundary_r[index];
        other  = entry_other_r[index];
      end
      for (int lane_own = 0; lane_own < LANES; lane_own++) begin
        logic [NODE_W-1:0] own_node;
        own_node = {i_group_row, i_group_anc[lane_own]};
        for (int p = 0; p < LANES; p++) begin
          if (i_group_valid && writes && lane[p]) begin
            if (read_want[lane_own][OWN] && node[p] == own_node) begin
              own_in_flight = 1'b1;
            end
            if (read_want[lane_own][SLOT_UP] && linked[p][SLOT_DOWN]
                && other[p][SLOT_DOWN] == own_node) begin
              above_in_flight = 1'b1;
            end
          end
        end
      end
    end
  end

  // Every group in the ring belongs to the scan and kind of the offered group
  always_comb begin
    kinds_mixed = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (live[e] && (entry_scan_r[e] != scan_r || entry_zero_r[e] != i_group_zero
          || entry_limit_r[e] != i_group_limit || entry_grow_r[e] != i_group_grow)) begin
        kinds_mixed = 1'b1;
      end
    end
  end

  a_own_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !own_in_flight)
  else $error("offered group reads its own node while a group in flight writes it");

  a_above_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !above_in_flight)
  else $error("offered group reads the node above it while a group in flight writes it");

  a_one_scan_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !kinds_mixed)
  else $error("groups of two scans or kinds in flight together");

  a_read_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_in_flight == '0)
  else $error("node store read of a node with a write in flight");

  a_forward_source_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forward_orphan == '0)
  else $error("forwarded read waits for a group that is no longer in flight");

  a_forward_right_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forward_wrong == '0)
  else $error("forwarded entry belongs to another node");

  a_head_forwards_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r != '0 |-> (forward_r[head_r] & ~forward_hit[head_r]) == '0)
  else $error("oldest group waits for a forward that the write stage does not hold");

  a_issue_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, issue_r - head_r} <= count_r)
  else $error("read issue pointer outside the groups in flight");

  for (genvar e = 0; e < DEPTH; e++) begin : g_entry_assertions
    a_need_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        need_r[e] != '0 |-> live[e] && age[e] >= issue_r - head_r)
    else $error("ring entry %0d has reads left but is not in flight", e);
  end

  a_take_in_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (INDEX_W + 1)'(DEPTH))
  else $error("read stage holds more groups than its depth");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_assertions
    for (genvar k = 0; k < SLOT_COUNT; k++) begin : g_slot_assertions
      a_forward_lower_grower :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          take && take_forward[lane][k] |-> i_group_grow && slot_exists[lane][k]
          && !slot_boundary[lane][k] && slot_front[lane][k] && slot_below[lane][k]
          && slot_peer[lane][k] == '0)
      else $error("lane %0d slot %0d forwards from a node that is no grower below", lane, k);
    end
  end
`endif

endmodule
