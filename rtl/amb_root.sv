// Root table

module amb_root
  import amb_pkg::EPOCH_W, amb_pkg::NODE_W, amb_pkg::NODE_COUNT, amb_pkg::BOUNDARY_NODE;
  import amb_pkg::SLOT_W;
#(
    parameter  int unsigned LANES          = amb_pkg::LANES,
    parameter  int unsigned ADDR_W         = NODE_W,
    parameter  int unsigned NODES          = NODE_COUNT,
    parameter  int unsigned BOUNDARY_INDEX = int'(BOUNDARY_NODE),
    localparam int unsigned BANKS          = 4,
    localparam int unsigned BANK_W         = 2,
    localparam int unsigned BANK_WORDS     = NODES / BANKS,
    localparam int unsigned BANK_ADDR_W    = $clog2(BANK_WORDS)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [    EPOCH_W-1:0]             i_epoch,
    input  logic [     ADDR_W-1:0]             i_cluster_cap,
    input  logic                               i_flush,
    // Maintenance, only while idle
    input  logic                               i_clear_valid,
    input  logic [BANK_ADDR_W-1:0]             i_clear_word,
    input  logic                               i_scrub_valid,
    input  logic [BANK_ADDR_W-1:0]             i_scrub_word,
    input  logic [    EPOCH_W-1:0]             i_scrub_epoch,
    input  logic [      BANKS-1:0]             i_set_valid,
    input  logic [      BANKS-1:0][ADDR_W-1:0] i_set_node,
    // Union and activity requests
    input  logic                               i_req_valid,
    output logic                               o_req_ready,
    input  logic [      LANES-1:0]             i_req_lane,
    input  logic [      LANES-1:0]             i_req_query,
    input  logic [      LANES-1:0][ADDR_W-1:0] i_req_u,
    input  logic [      LANES-1:0][ADDR_W-1:0] i_req_v,
    input  logic [      LANES-1:0][SLOT_W-1:0] i_req_slot,
    // Results in request order
    output logic                               o_res_valid,
    input  logic                               i_res_ready,
    output logic [      LANES-1:0]             o_res_lane,
    output logic [      LANES-1:0]             o_res_query,
    output logic [      LANES-1:0]             o_res_tree,
    output logic [      LANES-1:0][ADDR_W-1:0] o_res_node,
    output logic [      LANES-1:0][ADDR_W-1:0] o_res_other,
    output logic [      LANES-1:0][SLOT_W-1:0] o_res_slot,
    output logic [      LANES-1:0]             o_res_active,
    output logic [      LANES-1:0]             o_res_capped_odd,
    output logic [      LANES-1:0][ADDR_W-1:0] o_res_root,
    output logic                               o_idle
);

  localparam int unsigned PORTS = 2;
  localparam logic [ADDR_W-1:0] BOUNDARY = ADDR_W'(BOUNDARY_INDEX);
  localparam int unsigned ENDS = 2 * LANES;
  localparam int unsigned WRITES = 2 * LANES;

  // Count one more use of a bank port
  function automatic logic [BANKS-1:0][1:0] count_use(logic [BANKS-1:0][1:0] used,
                                                      logic [BANK_W-1:0] bank);
    logic [BANKS-1:0][1:0] result;
    result = used;
    for (int b = 0; b < BANKS; b++) begin
      if (BANK_W'(b) == bank) begin
        result[b] = used[b] + 1'b1;
      end
    end
    return result;
  endfunction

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

  // One applied union, kept for the next two groups
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] loser;
    root_t             winner;
  } link_t;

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

  // Move a root through one applied union
  function automatic root_t follow(root_t root, link_t link);
    root_t result;
    result = root;
    if (link.valid && root.addr == link.loser) begin
      result = link.winner;
    end else if (link.valid && root.addr == link.winner.addr) begin
      result = link.winner;
    end
    return result;
  endfunction

  // RAM ports
  logic       [      BANKS-1:0][  PORTS-1:0]                  ram_en;
  logic       [      BANKS-1:0][  PORTS-1:0]                  ram_we;
  logic       [      BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] ram_addr;
  logic       [      BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] ram_wdata;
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
  logic                                                       resolve_fire;
  link_t      [      LANES-1:0]                               link_new;
  link_t      [      LANES-1:0]                               link_last_r;
  link_t      [      LANES-1:0]                               link_older_r;
  logic       [      LANES-1:0]                               lane_tree;
  logic       [      LANES-1:0]                               lane_active;
  logic       [      LANES-1:0]                               lane_capped_odd;
  logic       [      LANES-1:0][ ADDR_W-1:0]                  lane_root;
  write_t     [     WRITES-1:0]                               write_new;

  // Write buffer
  write_t     [     WRITES-1:0]                               write_r;
  logic       [     WRITES-1:0]                               write_grant;
  logic                                                       write_empty;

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

  // Banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    amb_ram_2p #(
        .WORDS(BANK_WORDS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_a_en   (ram_en[bank][0]),
        .i_a_we   (ram_we[bank][0]),
        .i_a_addr (ram_addr[bank][0]),
        .i_a_wdata(ram_wdata[bank][0]),
        .i_a_wmask({ENTRY_W{1'b1}}),
        .o_a_rdata(ram_rdata[bank][0]),
        .i_b_en   (ram_en[bank][1]),
        .i_b_we   (ram_we[bank][1]),
        .i_b_addr (ram_addr[bank][1]),
        .i_b_wdata(ram_wdata[bank][1]),
        .i_b_wmask({ENTRY_W{1'b1}}),
        .o_b_rdata(ram_rdata[bank][1])
    );
  end

  // Read entries of the find stage, stale epochs as defaults
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      end_entry[e] = entry_t'(end_data_r[e]);
      if (end_entry[e].epoch != i_epoch) begin
        end_entry[e] = default_entry(end_ptr_r[e], i_epoch, 1'b0);
      end
      end_found[e] = (end_state_r[e] == END_CHECK)
          && (end_entry[e].parent == end_ptr_r[e] || end_entry[e].parent == BOUNDARY);
      end_done[e] = (end_state_r[e] == END_DONE) || end_found[e];
      end_wants_read[e] = (end_state_r[e] == END_READ)
          || ((end_state_r[e] == END_CHECK) && !end_found[e]);
      end_read_addr[e] = (end_state_r[e] == END_READ) ? end_ptr_r[e] : end_entry[e].parent;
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
  assign find_handoff  = find_complete && (!resolve_valid_r || resolve_fire);
  assign o_req_ready   = !find_valid_r || find_handoff;
  assign find_load     = i_req_valid && o_req_ready;

  // Allocate the bank ports: buffered writes, then reads, then compression
  always_comb begin
    logic [      BANKS-1:0][1:0] used;
    logic [     BANK_W-1:0]      bank;
    logic [BANK_ADDR_W-1:0]      word;
    logic                        clash;

    bank           = '0;
    word           = '0;
    clash          = 1'b0;
    ram_en         = '0;
    ram_we         = '0;
    ram_addr       = '0;
    ram_wdata      = '0;
    write_grant    = '0;
    end_read_grant = '0;
    end_grant_bank = '0;
    end_grant_port = '0;
    used           = '0;

    if (maintenance) begin
      // Clear pass, scrub and defect writes own the ports while idle
      for (int b = 0; b < BANKS; b++) begin
        if (i_clear_valid) begin
          ram_en[b] = '1;
          ram_we[b] = '1;
          ram_addr[b][0] = i_clear_word;
          ram_addr[b][1] = i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2);
          ram_wdata[b][0] = default_entry(node_of(i_clear_word, BANK_W'(b)), i_epoch, 1'b0);
          ram_wdata[b][1] = default_entry(
              node_of(i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2), BANK_W'(b)), i_epoch, 1'b0);
        end else begin
          if (i_set_valid[b]) begin
            ram_en[b][0]    = 1'b1;
            ram_we[b][0]    = 1'b1;
            ram_addr[b][0]  = word_of(i_set_node[b]);
            ram_wdata[b][0] = default_entry(i_set_node[b], i_epoch, 1'b1);
          end else if (scrub_check_r && (scrub_entry[b].epoch != i_epoch || scrub_epoch_check_r != i_epoch)) begin
            ram_en[b][0] = 1'b1;
            ram_we[b][0] = 1'b1;
            ram_addr[b][0] = scrub_word_check_r;
            ram_wdata[b][0] = default_entry(node_of(scrub_word_check_r, BANK_W'(b)), i_epoch, 1'b0);
          end
          if (i_scrub_valid) begin
            ram_en[b][1]   = 1'b1;
            ram_addr[b][1] = i_scrub_word;
          end
        end
      end
    end else begin
      for (int w = 0; w < WRITES; w++) begin
        bank = write_r[w].addr[BANK_W-1:0];
        if (write_r[w].valid && used[bank] < 2'(PORTS)) begin
          ram_en[bank][used[bank][0]]    = 1'b1;
          ram_we[bank][used[bank][0]]    = 1'b1;
          ram_addr[bank][used[bank][0]]  = word_of(write_r[w].addr);
          ram_wdata[bank][used[bank][0]] = write_r[w].data;
          write_grant[w]                 = 1'b1;
          used                           = count_use(used, bank);
        end
      end

      // A read of a word written in the same cycle returns unknown data, so it waits
      for (int e = 0; e < ENDS; e++) begin
        bank  = end_read_addr[e][BANK_W-1:0];
        word  = word_of(end_read_addr[e]);
        clash = 1'b0;
        for (int p = 0; p < PORTS; p++) begin
          if (ram_en[bank][p] && ram_we[bank][p] && ram_addr[bank][p] == word) begin
            clash = 1'b1;
          end
        end
        if (find_valid_r && end_wants_read[e] && !clash && used[bank] < 2'(PORTS)) begin
          ram_en[bank][used[bank][0]]   = 1'b1;
          ram_addr[bank][used[bank][0]] = word;
          end_read_grant[e]             = 1'b1;
          end_grant_bank[e]             = bank;
          end_grant_port[e]             = used[bank][0];
          used                          = count_use(used, bank);
        end
      end

      // Compress the start of a deep path when a port is left over
      for (int e = 0; e < ENDS; e++) begin
        bank  = end_start_r[e][BANK_W-1:0];
        word  = word_of(end_start_r[e]);
        clash = 1'b0;
        for (int p = 0; p < PORTS; p++) begin
          if (ram_en[bank][p] && ram_addr[bank][p] == word) begin
            clash = 1'b1;
          end
        end
        if (find_valid_r && compress_want[e] && !clash && used[bank] < 2'(PORTS)) begin
          ram_en[bank][used[bank][0]]    = 1'b1;
          ram_we[bank][used[bank][0]]    = 1'b1;
          ram_addr[bank][used[bank][0]]  = word;
          ram_wdata[bank][used[bank][0]] = default_entry(end_root_final[e].addr, i_epoch, 1'b0);
          used                           = count_use(used, bank);
        end
      end
    end
  end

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
      find_valid_r <= 1'b0;
      for (int e = 0; e < ENDS; e++) begin
        end_state_r[e] <= END_DONE;
      end
    end else begin
      if (find_load) begin
        find_valid_r <= 1'b1;
      end else if (find_handoff) begin
        find_valid_r <= 1'b0;
      end
      end_state_r <= end_state_nxt;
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

  // Resolve the group in lane order, after the unions of the two groups before it
  always_comb begin
    root_t              root_u;
    root_t              root_v;
    root_t              winner;
    logic  [ADDR_W-1:0] loser;
    logic  [ADDR_W-1:0] loser_size;
    logic               loser_parity;
    logic  [  ADDR_W:0] merged_size;
    winner          = '0;
    loser           = '0;
    loser_size      = '0;
    loser_parity    = 1'b0;
    merged_size     = '0;
    link_new        = '0;
    lane_tree       = '0;
    lane_active     = '0;
    lane_capped_odd = '0;
    lane_root       = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      root_u = resolve_root_r[2*lane];
      root_v = resolve_root_r[2*lane+1];
      for (int j = 0; j < LANES; j++) begin
        root_u = follow(root_u, link_older_r[j]);
        root_v = follow(root_v, link_older_r[j]);
      end
      for (int j = 0; j < LANES; j++) begin
        root_u = follow(root_u, link_last_r[j]);
        root_v = follow(root_v, link_last_r[j]);
      end
      for (int j = 0; j < LANES; j++) begin
        if (j < lane) begin
          root_u = follow(root_u, link_new[j]);
          root_v = follow(root_v, link_new[j]);
        end
      end

      lane_root[lane] = root_u.addr;
      if (resolve_lane_r[lane] && resolve_query_r[lane]) begin
        lane_active[lane]     = root_u.parity && !root_u.capped && (root_u.addr != BOUNDARY);
        lane_capped_odd[lane] = root_u.parity && root_u.capped && (root_u.addr != BOUNDARY);
      end else if (resolve_lane_r[lane] && root_u.addr != root_v.addr) begin
        // B always wins, then the larger cluster, then the lower root address
        if (root_v.addr == BOUNDARY || (root_u.addr != BOUNDARY
            && (root_v.size > root_u.size
                || (root_v.size == root_u.size && root_v.addr < root_u.addr)))) begin
          winner       = root_v;
          loser        = root_u.addr;
          loser_size   = root_u.size;
          loser_parity = root_u.parity;
        end else begin
          winner       = root_u;
          loser        = root_v.addr;
          loser_size   = root_v.size;
          loser_parity = root_v.parity;
        end
        merged_size     = {1'b0, winner.size} + {1'b0, loser_size};
        winner.size     = merged_size[ADDR_W] ? '1 : merged_size[ADDR_W-1:0];
        winner.parity   = winner.parity ^ loser_parity;
        winner.capped   = (winner.addr != BOUNDARY) && (winner.size > i_cluster_cap);
        link_new[lane]  = '{valid: 1'b1, loser: loser, winner: winner};
        lane_root[lane] = winner.addr;
        lane_tree[lane] = 1'b1;
      end
    end
  end

  // Write each changed root once, the last lane that touches it wins
  always_comb begin
    write_new = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic later;
      later = 1'b0;
      if (link_new[lane].valid) begin
        write_new[2*lane] = '{
            valid: 1'b1,
            addr: link_new[lane].loser,
            data: '{
                epoch: i_epoch,
                parent: link_new[lane].winner.addr,
                size: ADDR_W'(1),
                parity: 1'b0,
                capped: 1'b0
            }
        };
        later = 1'b0;
        for (int j = 0; j < LANES; j++) begin
          if (j > lane && link_new[j].valid
              && (link_new[j].winner.addr == link_new[lane].winner.addr
                  || link_new[j].loser == link_new[lane].winner.addr)) begin
            later = 1'b1;
          end
        end
        if (!later && link_new[lane].winner.addr != BOUNDARY) begin
          write_new[2*lane+1] = '{
              valid: 1'b1,
              addr: link_new[lane].winner.addr,
              data: '{
                  epoch: i_epoch,
                  parent: link_new[lane].winner.addr,
                  size: link_new[lane].winner.size,
                  parity: link_new[lane].winner.parity,
                  capped: link_new[lane].winner.capped
              }
          };
        end
      end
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
  assign resolve_fire = resolve_valid_r && write_empty && (!res_valid_r || i_res_ready);

  // Resolve, write buffer and result registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      resolve_valid_r <= 1'b0;
      link_last_r     <= '0;
      link_older_r    <= '0;
      write_r         <= '0;
      res_valid_r     <= 1'b0;
    end else begin
      if (find_handoff) begin
        resolve_valid_r <= 1'b1;
      end else if (resolve_fire) begin
        resolve_valid_r <= 1'b0;
      end
      if (resolve_fire) begin
        link_last_r  <= link_new;
        link_older_r <= link_last_r;
        write_r      <= write_new;
        res_valid_r  <= 1'b1;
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

  assign o_idle = !find_valid_r && !resolve_valid_r && write_empty && !res_valid_r
      && !scrub_read_r && !scrub_check_r;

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
