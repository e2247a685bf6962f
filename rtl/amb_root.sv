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
    localparam int unsigned BANKS          = 4,
    localparam int unsigned BANK_W         = 2,
    localparam int unsigned BANK_WORDS     = NODES / BANKS,
    localparam int unsigned BANK_ADDR_W    = $clog2(BANK_WORDS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic    [    EPOCH_W-1:0]             i_epoch,
    input  logic    [     ADDR_W-1:0]             i_cluster_cap,
    input  logic                                  i_flush,
    // Maintenance, only while idle
    input  logic                                  i_clear_valid,
    input  logic    [BANK_ADDR_W-1:0]             i_clear_word,
    input  logic                                  i_scrub_valid,
    input  logic    [BANK_ADDR_W-1:0]             i_scrub_word,
    input  logic    [    EPOCH_W-1:0]             i_scrub_epoch,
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

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [ADDR_W-1:0]  parent;
    logic [ADDR_W-1:0]  size;
    logic               parity;
    logic               capped;
  } entry_t;
  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Root of one endpoint and its cluster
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

  typedef enum logic [1:0] {
    END_DONE  = 2'd0,
    END_READ  = 2'd1,
    END_WAIT  = 2'd2,
    END_CHECK = 2'd3
  } end_state_e;

  function automatic logic [ADDR_W-1:0] node_of(logic [BANK_ADDR_W-1:0] word,
                                                logic [BANK_W-1:0] bank);
    return (ADDR_W'(word) << BANK_W) | ADDR_W'(bank);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] word_of(logic [ADDR_W-1:0] addr);
    return BANK_ADDR_W'(addr >> BANK_W);
  endfunction

  function automatic entry_t default_entry(logic [ADDR_W-1:0] addr, logic [EPOCH_W-1:0] epoch,
                                           logic parity);
    entry_t entry;
    entry.epoch  = epoch;
    entry.parent = addr;
    entry.size   = ADDR_W'(1);
    entry.parity = parity;
    entry.capped = 1'b0;
    return entry;
  endfunction

  // Window tag of the request side
  logic       [    EPOCH_W-1:0]                               epoch_r;

  // Bank read data
  logic       [      BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] ram_rdata;

  // Find stage
  logic                                                       find_valid_r;
  logic       [      LANES-1:0]                               find_lane_r;
  logic       [      LANES-1:0]                               find_query_r;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  find_node_r;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  find_other_r;
  logic       [      LANES-1:0][ SLOT_W-1:0]                  find_slot_r;
  end_state_e [       ENDS-1:0]                               end_state_r;
  end_state_e [       ENDS-1:0]                               end_state_nxt;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  end_ptr_r;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  end_ptr_nxt;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  end_start_r;
  logic       [       ENDS-1:0]                               end_hop_r;
  logic       [       ENDS-1:0]                               end_hop_nxt;
  logic       [       ENDS-1:0]                               end_deep_r;
  logic       [       ENDS-1:0]                               end_deep_nxt;
  logic       [       ENDS-1:0][ BANK_W-1:0]                  end_bank_r;
  logic       [       ENDS-1:0]                               end_port_r;
  logic       [       ENDS-1:0][ BANK_W-1:0]                  end_bank_nxt;
  logic       [       ENDS-1:0]                               end_port_nxt;
  logic       [       ENDS-1:0][ENTRY_W-1:0]                  end_data_r;
  root_t      [       ENDS-1:0]                               end_root_r;
  root_t      [       ENDS-1:0]                               end_root_nxt;
  root_t      [       ENDS-1:0]                               end_root_final;
  entry_t     [       ENDS-1:0]                               end_entry;
  entry_t     [       ENDS-1:0]                               end_stored;
  logic       [       ENDS-1:0]                               end_found;
  logic       [       ENDS-1:0]                               end_done;
  logic       [       ENDS-1:0]                               end_wants_read;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  end_read_addr;
  logic       [       ENDS-1:0]                               end_read_grant;
  logic       [       ENDS-1:0][ BANK_W-1:0]                  end_grant_bank;
  logic       [       ENDS-1:0]                               end_grant_port;
  logic       [       ENDS-1:0]                               compress_want;
  logic                                                       find_complete;
  logic                                                       find_handoff;
  logic                                                       find_load;

  // Resolve stage
  logic                                                       resolve_valid_r;
  logic       [      LANES-1:0]                               resolve_lane_r;
  logic       [      LANES-1:0]                               resolve_query_r;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  resolve_node_r;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  resolve_other_r;
  logic       [      LANES-1:0][ SLOT_W-1:0]                  resolve_slot_r;
  root_t      [       ENDS-1:0]                               resolve_root_r;
  logic                                                       resolve_half_r;
  logic                                                       resolve_first;
  logic                                                       resolve_fire;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  resolve_root_addr;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  resolve_root_size;
  logic       [       ENDS-1:0]                               resolve_root_parity;
  logic       [       ENDS-1:0]                               resolve_root_capped;
  logic       [     WRITES-1:0]                               new_write_valid;
  logic       [     WRITES-1:0][ ADDR_W-1:0]                  new_write_addr;
  logic       [     WRITES-1:0][ ADDR_W-1:0]                  new_write_parent;
  logic       [     WRITES-1:0][ ADDR_W-1:0]                  new_write_size;
  logic       [     WRITES-1:0]                               new_write_parity;
  logic       [     WRITES-1:0]                               new_write_capped;
  logic       [      LANES-1:0]                               lane_tree;
  logic       [      LANES-1:0]                               lane_active;
  logic       [      LANES-1:0]                               lane_capped_odd;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  lane_root;
  logic       [      LANES-1:0]                               lane_joined_active;
  logic       [      LANES-1:0]                               lane_joined_inactive;
  write_t     [     WRITES-1:0]                               write_new;

  // Bank ports
  logic       [       ENDS-1:0]                               compress_valid_r;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  compress_addr_r;
  logic       [       ENDS-1:0][ ADDR_W-1:0]                  compress_root_r;
  logic       [       ENDS-1:0][ENTRY_W-1:0]                  compress_data;
  logic       [     WRITES-1:0]                               write_valid;
  logic       [     WRITES-1:0][ ADDR_W-1:0]                  write_addr;
  logic       [     WRITES-1:0][ENTRY_W-1:0]                  write_data;
  logic       [      BANKS-1:0][  PORTS-1:0]                  maint_en;
  logic       [      BANKS-1:0][  PORTS-1:0]                  maint_we;
  logic       [      BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] maint_word;
  logic       [      BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] maint_data;

  // Write buffer
  write_t     [     WRITES-1:0]                               write_r;
  logic       [     WRITES-1:0]                               write_grant;
  logic                                                       write_empty;

  // Query finds
  logic                                                       req_query_group;
  logic                                                       union_idle;
  logic                                                       query_valid;
  logic                                                       query_ready;
  logic                                                       query_empty;
  logic                                                       query_take;
  entry_t     [      BANKS-1:0][  PORTS-1:0]                  ram_entry;
  logic       [      BANKS-1:0][  PORTS-1:0]                  query_ram_en;
  logic       [      BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] query_ram_word;
  logic       [      BANKS-1:0][  PORTS-1:0][    EPOCH_W-1:0] query_ram_epoch;
  logic       [      BANKS-1:0][  PORTS-1:0][     ADDR_W-1:0] query_ram_parent;
  logic       [      BANKS-1:0][  PORTS-1:0]                  query_ram_parity;
  logic       [      BANKS-1:0][  PORTS-1:0]                  query_ram_capped;
  logic                                                       query_res_valid;
  logic       [      LANES-1:0]                               query_res_lane;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  query_res_node;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  query_res_other;
  logic       [      LANES-1:0][ SLOT_W-1:0]                  query_res_slot;
  logic       [      LANES-1:0]                               query_res_active;
  logic       [      LANES-1:0]                               query_res_capped_odd;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  query_res_root;

  // Result register
  logic                                                       res_valid_r;
  logic       [      LANES-1:0]                               res_lane_r;
  logic       [      LANES-1:0]                               res_query_r;
  logic       [      LANES-1:0]                               res_tree_r;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  res_node_r;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  res_other_r;
  logic       [      LANES-1:0][ SLOT_W-1:0]                  res_slot_r;
  logic       [      LANES-1:0]                               res_active_r;
  logic       [      LANES-1:0]                               res_capped_odd_r;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  res_root_r;
  joined_t    [      LANES-1:0]                               res_joined_r;

  // Scrub pipeline
  logic                                                       scrub_read_r;
  logic                                                       scrub_check_r;
  logic       [BANK_ADDR_W-1:0]                               scrub_word_read_r;
  logic       [BANK_ADDR_W-1:0]                               scrub_word_check_r;
  logic       [    EPOCH_W-1:0]                               scrub_epoch_read_r;
  logic       [    EPOCH_W-1:0]                               scrub_epoch_check_r;
  logic       [      BANKS-1:0][ENTRY_W-1:0]                  scrub_data_r;
  entry_t     [      BANKS-1:0]                               scrub_entry;
  logic                                                       maintenance;

  // Register the window tag for the finds, compression and root writes
  // The tag changes only when a window opens, and the flush that opens it empties the request
  // side, so no find, compression or root write sees the one cycle in which this copy lags.
  always_ff @(posedge i_clk) begin
    epoch_r <= i_epoch;
  end

  // Read entries of the find stage, stale epochs as defaults
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      end_stored[e] = entry_t'(end_data_r[e]);
      end_entry[e]  = end_stored[e];
      if (end_entry[e].epoch != epoch_r) begin
        end_entry[e] = default_entry(end_ptr_r[e], epoch_r, 1'b0);
      end
      end_found[e] = (end_state_r[e] == END_CHECK)
          && (end_entry[e].parent == end_ptr_r[e] || end_entry[e].parent == BOUNDARY);
      end_done[e] = (end_state_r[e] == END_DONE) || end_found[e];
      end_wants_read[e] = (end_state_r[e] == END_READ)
          || ((end_state_r[e] == END_CHECK) && !end_found[e]);
      end_read_addr[e] = (end_state_r[e] == END_READ) ? end_ptr_r[e] : end_stored[e].parent;
      compress_want[e] = end_found[e] && (end_deep_r[e] || (end_hop_r[e] && end_entry[e].parent == BOUNDARY));
      end_root_final[e] = end_root_r[e];
      if (end_found[e] && end_entry[e].parent == BOUNDARY) begin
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

  assign find_complete = find_valid_r && (&end_done);
  assign find_handoff = find_complete && (!resolve_valid_r || resolve_fire);

  // Send groups of queries alone to the query finds, and only while no union is in flight
  assign req_query_group = (i_req_lane & ~i_req_query) == '0;
  assign union_idle = !find_valid_r && !resolve_valid_r && write_empty && compress_valid_r == '0;
  assign query_valid = i_req_valid && req_query_group && union_idle;
  assign o_req_ready = req_query_group ? (union_idle && query_ready)
      : (query_empty && (!find_valid_r || find_handoff));
  assign find_load = i_req_valid && o_req_ready && !req_query_group;

  // Maintenance accesses: clear, defect set, scrub read and rewrite
  always_comb begin
    maint_en   = '0;
    maint_we   = '0;
    maint_word = '0;
    maint_data = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (i_clear_valid) begin
        maint_en[b] = '1;
        maint_we[b] = '1;
        maint_word[b][0] = i_clear_word;
        maint_word[b][1] = i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2);
        maint_data[b][0] = default_entry(node_of(i_clear_word, BANK_W'(b)), i_epoch, 1'b0);
        maint_data[b][1] = default_entry(
            node_of(i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2), BANK_W'(b)), i_epoch, 1'b0);
      end else begin
        if (i_set_valid[b]) begin
          maint_en[b][0]   = 1'b1;
          maint_we[b][0]   = 1'b1;
          maint_word[b][0] = word_of(i_set_node[b]);
          maint_data[b][0] = default_entry(i_set_node[b], i_epoch, 1'b1);
        end else if (scrub_check_r && (scrub_entry[b].epoch != i_epoch || scrub_epoch_check_r != i_epoch)) begin
          maint_en[b][0]   = 1'b1;
          maint_we[b][0]   = 1'b1;
          maint_word[b][0] = scrub_word_check_r;
          maint_data[b][0] = default_entry(node_of(scrub_word_check_r, BANK_W'(b)), i_epoch, 1'b0);
        end
        if (i_scrub_valid) begin
          maint_en[b][1]   = 1'b1;
          maint_word[b][1] = i_scrub_word;
        end
      end
    end
  end

  // Buffered writes, find reads and compression share the bank ports
  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      write_valid[w] = write_r[w].valid;
      write_addr[w]  = write_r[w].addr;
      write_data[w]  = write_r[w].data;
    end
    for (int e = 0; e < ENDS; e++) begin
      compress_data[e] = default_entry(compress_root_r[e], epoch_r, 1'b0);
    end
  end

  amb_root_banks #(
      .ADDR_W    (ADDR_W),
      .BANK_WORDS(BANK_WORDS),
      .ENTRY_W   (ENTRY_W),
      .WRITES    (WRITES),
      .ENDS      (ENDS)
  ) u_banks (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_maintenance   (maintenance),
      .i_maint_en      (maint_en),
      .i_maint_we      (maint_we),
      .i_maint_word    (maint_word),
      .i_maint_data    (maint_data),
      .i_write_valid   (write_valid),
      .i_write_addr    (write_addr),
      .i_write_data    (write_data),
      .o_write_grant   (write_grant),
      .i_find_valid    (find_valid_r),
      .i_read_want     (end_wants_read),
      .i_read_addr     (end_read_addr),
      .o_read_grant    (end_read_grant),
      .o_read_bank     (end_grant_bank),
      .o_read_port     (end_grant_port),
      .i_compress_valid(compress_valid_r),
      .i_compress_addr (compress_addr_r),
      .i_compress_data (compress_data),
      .i_query_en      (query_ram_en),
      .i_query_word    (query_ram_word),
      .o_rdata         (ram_rdata)
  );

  // Advance the endpoints
  always_comb begin
    end_state_nxt = end_state_r;
    end_ptr_nxt   = end_ptr_r;
    end_hop_nxt   = end_hop_r;
    end_deep_nxt  = end_deep_r;
    end_bank_nxt  = end_bank_r;
    end_port_nxt  = end_port_r;
    end_root_nxt  = end_root_r;
    if (find_load) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int side = 0; side < 2; side++) begin
          logic [ADDR_W-1:0] node;
          logic              used_end;
          node                       = (side == 0) ? i_req_u[lane] : i_req_v[lane];
          used_end                   = i_req_lane[lane] && ((side == 0) || !i_req_query[lane]);
          end_ptr_nxt[2*lane+side]   = node;
          end_hop_nxt[2*lane+side]   = 1'b0;
          end_deep_nxt[2*lane+side]  = 1'b0;
          end_root_nxt[2*lane+side]  = '{addr: node, size: ADDR_W'(1), parity: 1'b0, capped: 1'b0};
          end_state_nxt[2*lane+side] = (used_end && node != BOUNDARY) ? END_READ : END_DONE;
        end
      end
    end else begin
      for (int e = 0; e < ENDS; e++) begin
        case (end_state_r[e])
          END_READ: begin
            if (end_read_grant[e]) begin
              end_state_nxt[e] = END_WAIT;
              end_bank_nxt[e]  = end_grant_bank[e];
              end_port_nxt[e]  = end_grant_port[e];
            end
          end
          END_WAIT: begin
            end_state_nxt[e] = END_CHECK;
          end
          END_CHECK: begin
            if (end_found[e]) begin
              end_state_nxt[e] = END_DONE;
              end_root_nxt[e]  = end_root_final[e];
            end else begin
              end_ptr_nxt[e]  = end_entry[e].parent;
              end_hop_nxt[e]  = 1'b1;
              end_deep_nxt[e] = end_hop_r[e];
              if (end_read_grant[e]) begin
                end_state_nxt[e] = END_WAIT;
                end_bank_nxt[e]  = end_grant_bank[e];
                end_port_nxt[e]  = end_grant_port[e];
              end else begin
                end_state_nxt[e] = END_READ;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Find stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      find_valid_r     <= 1'b0;
      compress_valid_r <= '0;
      for (int e = 0; e < ENDS; e++) begin
        end_state_r[e] <= END_DONE;
      end
    end else begin
      if (find_load) begin
        find_valid_r <= 1'b1;
      end else if (find_handoff) begin
        find_valid_r <= 1'b0;
      end
      end_state_r      <= end_state_nxt;
      compress_valid_r <= compress_want & ~{ENDS{maintenance}};
    end
  end

  // Compress a deep path in the next cycle, when the ports are free
  // The root written may lose a union in the meantime, which only leaves the path one step
  // longer, because the start node is no longer a root and no union writes it.
  always_ff @(posedge i_clk) begin
    compress_addr_r <= end_start_r;
    for (int e = 0; e < ENDS; e++) begin
      compress_root_r[e] <= end_root_final[e].addr;
    end
  end

  always_ff @(posedge i_clk) begin
    end_ptr_r  <= end_ptr_nxt;
    end_hop_r  <= end_hop_nxt;
    end_deep_r <= end_deep_nxt;
    end_bank_r <= end_bank_nxt;
    end_port_r <= end_port_nxt;
    end_root_r <= end_root_nxt;
    if (find_load) begin
      find_lane_r  <= i_req_lane;
      find_query_r <= i_req_query;
      find_node_r  <= i_req_u;
      find_other_r <= i_req_v;
      find_slot_r  <= i_req_slot;
      for (int lane = 0; lane < LANES; lane++) begin
        end_start_r[2*lane]   <= i_req_u[lane];
        end_start_r[2*lane+1] <= i_req_v[lane];
      end
    end
    for (int e = 0; e < ENDS; e++) begin
      if (end_state_r[e] == END_WAIT) begin
        end_data_r[e] <= ram_rdata[end_bank_r[e]][end_port_r[e]];
      end
    end
  end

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
      .GROUPS     (QUERY_GROUPS)
  ) u_query (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_epoch         (epoch_r),
      .i_forget        (find_load || maintenance),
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
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_cluster_cap    (i_cluster_cap),
      .i_first          (resolve_first),
      .i_fire           (resolve_fire),
      .i_lane           (resolve_lane_r),
      .i_query          (resolve_query_r),
      .i_root_addr      (resolve_root_addr),
      .i_root_size      (resolve_root_size),
      .i_root_parity    (resolve_root_parity),
      .i_root_capped    (resolve_root_capped),
      .o_tree           (lane_tree),
      .o_active         (lane_active),
      .o_capped_odd     (lane_capped_odd),
      .o_root           (lane_root),
      .o_joined_active  (lane_joined_active),
      .o_joined_inactive(lane_joined_inactive),
      .o_write_valid    (new_write_valid),
      .o_write_addr     (new_write_addr),
      .o_write_parent   (new_write_parent),
      .o_write_size     (new_write_size),
      .o_write_parity   (new_write_parity),
      .o_write_capped   (new_write_capped)
  );

  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      resolve_root_addr[e]   = resolve_root_r[e].addr;
      resolve_root_size[e]   = resolve_root_r[e].size;
      resolve_root_parity[e] = resolve_root_r[e].parity;
      resolve_root_capped[e] = resolve_root_r[e].capped;
    end
    for (int w = 0; w < WRITES; w++) begin
      write_new[w] = '{
          valid: new_write_valid[w],
          addr: new_write_addr[w],
          data: '{
              epoch: epoch_r,
              parent: new_write_parent[w],
              size: new_write_size[w],
              parity: new_write_parity[w],
              capped: new_write_capped[w]
          }
      };
    end
  end

  always_comb begin
    write_empty = 1'b1;
    for (int w = 0; w < WRITES; w++) begin
      if (write_r[w].valid) begin
        write_empty = 1'b0;
      end
    end
  end
  assign resolve_first = resolve_valid_r && !resolve_half_r;
  assign resolve_fire = resolve_valid_r && resolve_half_r && write_empty
      && (!res_valid_r || i_res_ready);

  // Resolve, write buffer and result registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      resolve_valid_r <= 1'b0;
      resolve_half_r  <= 1'b0;
      write_r         <= '0;
      res_valid_r     <= 1'b0;
    end else begin
      if (find_handoff) begin
        resolve_valid_r <= 1'b1;
      end else if (resolve_fire) begin
        resolve_valid_r <= 1'b0;
      end
      if (resolve_fire) begin
        resolve_half_r <= 1'b0;
      end else if (resolve_first) begin
        resolve_half_r <= 1'b1;
      end
      if (resolve_fire) begin
        write_r     <= write_new;
        res_valid_r <= 1'b1;
      end else if (query_take) begin
        res_valid_r <= 1'b1;
      end else begin
        for (int w = 0; w < WRITES; w++) begin
          if (write_grant[w]) begin
            write_r[w].valid <= 1'b0;
          end
        end
        if (i_res_ready) begin
          res_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (find_handoff) begin
      resolve_lane_r  <= find_lane_r;
      resolve_query_r <= find_query_r;
      resolve_node_r  <= find_node_r;
      resolve_other_r <= find_other_r;
      resolve_slot_r  <= find_slot_r;
      resolve_root_r  <= end_root_final;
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

  assign o_res_valid = res_valid_r;
  assign o_res_lane = res_lane_r;
  assign o_res_query = res_query_r;
  assign o_res_tree = res_tree_r;
  assign o_res_node = res_node_r;
  assign o_res_other = res_other_r;
  assign o_res_slot = res_slot_r;
  assign o_res_active = res_active_r;
  assign o_res_capped_odd = res_capped_odd_r;
  assign o_res_root = res_root_r;
  assign o_res_joined = res_joined_r;

  // Scrub pipeline: read, capture, rewrite if stale
  // A word scrubbed for an earlier window is rewritten whatever its tag, because a tag equal to
  // the current one can then only be left from 2^EPOCH_W windows before.
  assign scrub_entry = scrub_data_r;
  assign maintenance = i_clear_valid || i_scrub_valid || scrub_read_r || scrub_check_r
      || (|i_set_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_read_r  <= 1'b0;
      scrub_check_r <= 1'b0;
    end else begin
      scrub_read_r  <= i_scrub_valid;
      scrub_check_r <= scrub_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scrub_word_read_r   <= i_scrub_word;
    scrub_word_check_r  <= scrub_word_read_r;
    scrub_epoch_read_r  <= i_scrub_epoch;
    scrub_epoch_check_r <= scrub_epoch_read_r;
    if (scrub_read_r) begin
      for (int b = 0; b < BANKS; b++) begin
        scrub_data_r[b] <= ram_rdata[b][1];
      end
    end
  end

  assign o_idle = !find_valid_r && !resolve_valid_r && write_empty && !res_valid_r && query_empty
      && compress_valid_r == '0 && !scrub_read_r && !scrub_check_r;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (BANK_WORDS * BANKS == NODES && BANK_WORDS % 2 == 0)
    else $error("root table needs an even number of words in each of its banks");
  end

  a_maintenance_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear_valid || i_scrub_valid || (|i_set_valid))
      |-> (!find_valid_r && !resolve_valid_r && write_empty && !i_req_valid))
  else $error("root table maintenance while requests are in flight");

  a_epoch_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_epoch != epoch_r |-> !find_valid_r && !resolve_valid_r && compress_valid_r == '0
      && query_empty)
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

  a_one_write_per_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resolve_fire |-> write_empty)
  else $error("root table write buffer overrun");
`endif

endmodule
